`include "kb_defs.vh"

// The results applied in one judgment fit the room of every bank and the flip credit.
// kb_supd_judge has no clock, so kb_supd_carrier_chk.sv binds this checker to the apply path.
module kb_supd_judge_chk #(
    parameter LANES  = `KB_LANES,
    parameter LANE_W = `KB_LANE_W,
    parameter JUDGE  = `KB_JUDGE,
    parameter ROOM_W = 3,
    parameter FLIP_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [                JUDGE-1:0] cand_valid,
    input wire [                JUDGE-1:0] judged,
    input wire [                JUDGE-1:0] applied,
    input wire [      $clog2(JUDGE+1)-1:0] judge_count,
    input wire [         JUDGE*LANE_W-1:0] cand_lane,
    input wire [              JUDGE*2-1:0] cand_count,
    input wire [              JUDGE*3-1:0] cand_flip_valid,
    input wire [JUDGE*3*`KB_FT_BANK_W-1:0] cand_tog_bank,
    input wire [       JUDGE*3*LANE_W-1:0] cand_cross_lane,
    input wire [              JUDGE*3-1:0] cross_exists,
    input wire [  `KB_FT_BANKS*ROOM_W-1:0] ft_room,
    input wire [         LANES*ROOM_W-1:0] sd_room,
    input wire [               FLIP_W-1:0] flip_credit,
    input wire [               FLIP_W-1:0] flip_spend
);

  localparam BANK_W = `KB_FT_BANK_W;
  localparam FT_BANKS = `KB_FT_BANKS;
  localparam COUNT_W = 5;

  reg [COUNT_W-1:0] flips;
  integer index;

  always @(*) begin
    flips = {COUNT_W{1'b0}};
    for (index = 0; index < JUDGE; index = index + 1) begin
      if (applied[index]) begin
        flips = flips + {{(COUNT_W - 2) {1'b0}}, cand_count[index*2+:2]};
      end
    end
  end

  // the judged results are a prefix of the valid candidates, the applied ones are judged, and
  // every crossing belongs to a flip
  reg [COUNT_W-1:0] judged_total;

  always @(*) begin
    judged_total = {COUNT_W{1'b0}};
    for (index = 0; index < JUDGE; index = index + 1) begin
      judged_total = judged_total + {{(COUNT_W - 1) {1'b0}}, judged[index]};
    end
  end

  a_judged_prefix :
  assert property (@(posedge clk) !rst_n
      || ((judged & (judged + 1'b1)) == {JUDGE{1'b0}} && (judged & ~cand_valid) == {JUDGE{1'b0}}));

  a_applied_judged :
  assert property (@(posedge clk) !rst_n || (applied & ~judged) == {JUDGE{1'b0}});

  a_judge_count :
  assert property (@(posedge clk) !rst_n || judged_total == {{(COUNT_W - $clog2(
      JUDGE + 1
  )) {1'b0}}, judge_count});

  a_crossing_flips :
  assert property (@(posedge clk) !rst_n || (cross_exists & ~cand_flip_valid) == {(JUDGE * 3) {1'b0}});

  a_flips_credited :
  assert property (@(posedge clk) !rst_n || (flips <= {{(COUNT_W - FLIP_W) {1'b0}}, flip_credit}
      && flips == {{(COUNT_W - FLIP_W) {1'b0}}, flip_spend}));

  genvar bank;
  generate
    for (bank = 0; bank < FT_BANKS; bank = bank + 1) begin : g_flip_bank
      localparam [BANK_W-1:0] BANK = bank;

      reg [COUNT_W-1:0] uses;
      integer source;

      always @(*) begin
        uses = {COUNT_W{1'b0}};
        for (source = 0; source < JUDGE * 3; source = source + 1) begin
          uses = uses + {{(COUNT_W - 1) {1'b0}}, applied[source/3] && cand_flip_valid[source]
              && cand_tog_bank[source*BANK_W+:BANK_W] == BANK};
        end
      end

      a_flip_room_kept :
      assert property (@(posedge clk) !rst_n
          || uses <= {{(COUNT_W - ROOM_W) {1'b0}}, ft_room[bank*ROOM_W+:ROOM_W]});
    end

    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_lane
      localparam [LANE_W-1:0] LANE = bank;

      reg [COUNT_W-1:0] uses;
      integer source;

      always @(*) begin
        uses = {COUNT_W{1'b0}};
        for (source = 0; source < JUDGE; source = source + 1) begin
          uses = uses + {{(COUNT_W - 1) {1'b0}}, applied[source]
              && cand_lane[source*LANE_W+:LANE_W] == LANE};
        end
        for (source = 0; source < JUDGE * 3; source = source + 1) begin
          uses = uses + {{(COUNT_W - 1) {1'b0}}, applied[source/3] && cross_exists[source]
              && cand_cross_lane[source*LANE_W+:LANE_W] == LANE};
        end
      end

      a_lane_room_kept :
      assert property (@(posedge clk) !rst_n
          || uses <= {{(COUNT_W - ROOM_W) {1'b0}}, sd_room[bank*ROOM_W+:ROOM_W]});
    end
  endgenerate

endmodule

// The flip credit of every carrier stays within FLIP_BANK, whatever the carriers spend.
/* verilator lint_off DECLFILENAME */
module kb_supd_flip_chk #(
    parameter CARRIERS = `KB_CARRIERS,
    parameter FLIP_W   = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [CARRIERS*FLIP_W-1:0] credit
);

  localparam [FLIP_W-1:0] FLIP_BANK = `KB_FLIP_BANK;

  reg in_range;

  always @(*) begin : range
    integer carrier;
    in_range = 1'b1;
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      if (credit[carrier*FLIP_W+:FLIP_W] > FLIP_BANK) in_range = 1'b0;
    end
  end

  a_flip_bank :
  assert property (@(posedge clk) !rst_n || in_range);

endmodule

// The candidates are a prefix of the serial order and each one flips as many bits as it counts,
// fed by a prefix of head results. a_candidates_prefix and a_flips_counted of
// kb_supd_carrier_chk say the same, in a form that the proofs of kb_supd cannot read.
module kb_supd_candidate_chk (
    input wire clk,
    input wire rst_n,

    input wire [  `KB_JUDGE-1:0] cand_valid_reg,
    input wire [`KB_JUDGE*2-1:0] cand_count,
    input wire [`KB_JUDGE*3-1:0] cand_flip_valid_reg,
    input wire [  `KB_JUDGE-1:0] head_valid
);

  localparam V = `KB_JUDGE;

  a_head_prefix :
  assert property (@(posedge clk) !rst_n || (head_valid & (head_valid + 1'b1)) == {V{1'b0}});

  a_cand_prefix :
  assert property (@(posedge clk) !rst_n
      || (cand_valid_reg & (cand_valid_reg + 1'b1)) == {V{1'b0}});

  reg counted;

  always @(*) begin : count_check
    integer index;
    integer flip;
    counted = 1'b1;
    for (index = 0; index < V; index = index + 1) begin
      for (flip = 0; flip < 3; flip = flip + 1) begin
        if (cand_valid_reg[index]
            && cand_flip_valid_reg[index*3+flip] != (cand_count[index*2+:2] > flip[1:0])) begin
          counted = 1'b0;
        end
      end
    end
  end

  a_cand_flips_counted :
  assert property (@(posedge clk) !rst_n || counted);

endmodule
