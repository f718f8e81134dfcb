`include "kb_defs.vh"

// The apply stage offers, one cycle after the judgment, exactly as many writes to each bank as
// the applied results send there.
module kb_supd_apply_chk #(
    parameter LANE_W = `KB_LANE_W,
    parameter JUDGE  = `KB_JUDGE,
    parameter FLIPS  = `KB_FLIP_BANK
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire [                JUDGE-1:0] applied,
    input wire [         JUDGE*LANE_W-1:0] own_lane,
    input wire [              JUDGE*3-1:0] flip_valid,
    input wire [JUDGE*3*`KB_FT_BANK_W-1:0] tog_bank,
    input wire [              JUDGE*3-1:0] cross_valid,
    input wire [       JUDGE*3*LANE_W-1:0] cross_lane,

    input wire [         JUDGE+FLIPS-1:0] sd_src_valid,
    input wire [(JUDGE+FLIPS)*LANE_W-1:0] sd_src_lane,
    input wire [               FLIPS-1:0] ft_src_valid,
    input wire [ FLIPS*`KB_FT_BANK_W-1:0] ft_src_bank,
    input wire [         JUDGE+FLIPS-1:0] sd_src_held,
    input wire [               FLIPS-1:0] ft_src_held
);

  localparam BANK_W = `KB_FT_BANK_W;
  localparam FT_BANKS = `KB_FT_BANKS;
  localparam SD_BANKS = 1 << LANE_W;
  localparam SOURCES = JUDGE + FLIPS;
  localparam COUNT_W = 5;
  localparam [COUNT_W-1:0] FLIP_LANES = FLIPS;

  // flips of the applied results: a prefix mask each, and no more than the flip lanes
  reg [COUNT_W-1:0] flips;
  reg masks_ok;
  integer index;

  always @(*) begin
    flips = {COUNT_W{1'b0}};
    masks_ok = 1'b1;
    for (index = 0; index < JUDGE; index = index + 1) begin
      if (applied[index]) begin
        flips = flips + {{(COUNT_W - 1) {1'b0}}, flip_valid[index*3]}
            + {{(COUNT_W - 1) {1'b0}}, flip_valid[index*3+1]}
            + {{(COUNT_W - 1) {1'b0}}, flip_valid[index*3+2]};
        if ((flip_valid[index*3+1] && !flip_valid[index*3])
            || (flip_valid[index*3+2] && !flip_valid[index*3+1])) begin
          masks_ok = 1'b0;
        end
      end
    end
  end

  wire fits = masks_ok && flips <= FLIP_LANES;

  a_flips_fit :
  assert property (@(posedge clk) !rst_n || (fits));

  reg routed_reg;
  reg live_reg;

  always @(posedge clk) begin
    routed_reg <= rst_n && !flush && fits;
    live_reg   <= rst_n && !flush;
  end

  // nothing is offered in a flush cycle or in the cycle after a reset or a flush
  a_quiet :
  assert property (@(posedge clk) !rst_n || (live_reg && !flush)
      || (sd_src_valid == {SOURCES{1'b0}} && ft_src_valid == {FLIPS{1'b0}}));

  // the stage holds nothing after a reset or a flush, and a write is offered while it is held
  // and no flush comes
  a_held_quiet :
  assert property (@(posedge clk) !rst_n || live_reg
      || (sd_src_held == {SOURCES{1'b0}} && ft_src_held == {FLIPS{1'b0}}));

  a_held_offered :
  assert property (@(posedge clk) !rst_n
      || (sd_src_valid == (sd_src_held & {SOURCES{!flush}})
          && ft_src_valid == (ft_src_held & {FLIPS{!flush}})));

  // toggles per flip bank
  genvar bank;
  generate
    for (bank = 0; bank < FT_BANKS; bank = bank + 1) begin : g_flip_bank
      localparam [BANK_W-1:0] BANK = bank;

      reg [COUNT_W-1:0] sent;
      reg [COUNT_W-1:0] offered;
      reg [COUNT_W-1:0] held;
      reg [COUNT_W-1:0] sent_reg;
      integer source;

      always @(*) begin
        sent = {COUNT_W{1'b0}};
        offered = {COUNT_W{1'b0}};
        held = {COUNT_W{1'b0}};
        for (source = 0; source < JUDGE * 3; source = source + 1) begin
          sent = sent + {{(COUNT_W - 1) {1'b0}}, applied[source/3] && flip_valid[source]
              && tog_bank[source*BANK_W+:BANK_W] == BANK};
        end
        for (source = 0; source < FLIPS; source = source + 1) begin
          offered = offered + {{(COUNT_W - 1) {1'b0}}, ft_src_valid[source]
              && ft_src_bank[source*BANK_W+:BANK_W] == BANK};
          held = held + {{(COUNT_W - 1) {1'b0}}, ft_src_held[source]
              && ft_src_bank[source*BANK_W+:BANK_W] == BANK};
        end
      end

      always @(posedge clk) begin
        sent_reg <= sent;
      end

      a_flips_routed :
      assert property (@(posedge clk) !rst_n || (!routed_reg || flush || offered == sent_reg));

      // also in a flush cycle, where the bank room still counts them
      a_flips_held :
      assert property (@(posedge clk) !rst_n || (!routed_reg || held == sent_reg));
    end

    // own and crossing deltas per syndrome lane
    for (bank = 0; bank < SD_BANKS; bank = bank + 1) begin : g_lane
      localparam [LANE_W-1:0] LANE = bank;

      reg [COUNT_W-1:0] sent;
      reg [COUNT_W-1:0] offered;
      reg [COUNT_W-1:0] held;
      reg [COUNT_W-1:0] sent_reg;
      integer source;

      always @(*) begin
        sent = {COUNT_W{1'b0}};
        offered = {COUNT_W{1'b0}};
        held = {COUNT_W{1'b0}};
        for (source = 0; source < JUDGE; source = source + 1) begin
          sent = sent + {{(COUNT_W - 1) {1'b0}}, applied[source]
              && own_lane[source*LANE_W+:LANE_W] == LANE};
        end
        for (source = 0; source < JUDGE * 3; source = source + 1) begin
          sent = sent + {{(COUNT_W - 1) {1'b0}}, applied[source/3] && flip_valid[source]
              && cross_valid[source] && cross_lane[source*LANE_W+:LANE_W] == LANE};
        end
        for (source = 0; source < SOURCES; source = source + 1) begin
          offered = offered + {{(COUNT_W - 1) {1'b0}}, sd_src_valid[source]
              && sd_src_lane[source*LANE_W+:LANE_W] == LANE};
          held = held + {{(COUNT_W - 1) {1'b0}}, sd_src_held[source]
              && sd_src_lane[source*LANE_W+:LANE_W] == LANE};
        end
      end

      always @(posedge clk) begin
        sent_reg <= sent;
      end

      a_deltas_routed :
      assert property (@(posedge clk) !rst_n || (!routed_reg || flush || offered == sent_reg));

      a_deltas_held :
      assert property (@(posedge clk) !rst_n || (!routed_reg || held == sent_reg));
    end
  endgenerate

endmodule

bind kb_supd_apply kb_supd_apply_chk #(
    .LANE_W(LANE_W),
    .JUDGE (JUDGE),
    .FLIPS (FLIPS)
) u_kb_supd_apply_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .applied     (applied),
    .own_lane    (own_lane),
    .flip_valid  (flip_valid),
    .tog_bank    (tog_bank),
    .cross_valid (cross_valid),
    .cross_lane  (cross_lane),
    .sd_src_valid(sd_src_valid),
    .sd_src_lane (sd_src_lane),
    .ft_src_valid(ft_src_valid),
    .ft_src_bank (ft_src_bank),
    .sd_src_held (sd_src_held),
    .ft_src_held (ft_src_held)
);
