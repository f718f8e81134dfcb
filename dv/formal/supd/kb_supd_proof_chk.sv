`include "kb_defs.vh"

// per apply path: every flip and delta of an applied result is held in kb_supd until it leaves
// on its bank's port, one for one, and a bank never holds more than its queue
module kb_supd_proof_chk #(
    parameter LANES  = `KB_PROOF_LANES,
    parameter LANE_W = 2,
    parameter ROOM_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire [                `KB_JUDGE-1:0] applied,
    input wire [              `KB_JUDGE*2-1:0] cand_count,
    input wire [              `KB_JUDGE*3-1:0] cand_flip_valid_reg,
    input wire [`KB_JUDGE*3*`KB_FT_BANK_W-1:0] cand_tog_bank_reg,
    input wire [              `KB_JUDGE*3-1:0] cross_exists,
    input wire [       `KB_JUDGE*3*LANE_W-1:0] cand_cross_lane_reg,
    input wire [         `KB_JUDGE*LANE_W-1:0] cand_lane,

    input wire [       LANES*ROOM_W-1:0] sd_held,
    input wire [`KB_FT_BANKS*ROOM_W-1:0] ft_held,
    input wire [              LANES-1:0] sd_valid,
    input wire [       `KB_FT_BANKS-1:0] ft_valid
);

  localparam V = `KB_JUDGE;
  localparam FT_BANKS = `KB_FT_BANKS;
  localparam BANK_W = `KB_FT_BANK_W;
  localparam SUM_W = ROOM_W + 4;

  // flips of the applied results
  reg [SUM_W-1:0] flips;

  always @(*) begin : flip_count
    integer index;
    flips = {SUM_W{1'b0}};
    for (index = 0; index < V; index = index + 1) begin
      if (applied[index]) begin
        flips = flips + {{(SUM_W - 2) {1'b0}}, cand_count[index*2+:2]};
      end
    end
  end

  reg check_reg;

  always @(posedge clk) begin
    check_reg <= rst_n && !flush;
  end

  // what each bank must hold in the next cycle: what it holds, plus what the applied results
  // send there, less what leaves on its port
  wire [FT_BANKS-1:0] ft_kept;
  wire [FT_BANKS-1:0] ft_within;
  wire [LANES-1:0] sd_kept;
  wire [LANES-1:0] sd_within;

  genvar bank;
  generate
    for (bank = 0; bank < FT_BANKS; bank = bank + 1) begin : g_flip_bank
      localparam [BANK_W-1:0] BANK = bank;

      wire [SUM_W-1:0] held = {{(SUM_W - ROOM_W) {1'b0}}, ft_held[bank*ROOM_W+:ROOM_W]};
      reg  [SUM_W-1:0] sent;
      reg  [SUM_W-1:0] expect_reg;

      always @(*) begin : count
        integer source;
        sent = {SUM_W{1'b0}};
        for (source = 0; source < V * 3; source = source + 1) begin
          sent = sent + {{(SUM_W - 1) {1'b0}}, applied[source/3] && cand_flip_valid_reg[source]
              && cand_tog_bank_reg[source*BANK_W+:BANK_W] == BANK};
        end
      end

      always @(posedge clk) begin
        expect_reg <= held + sent - {{(SUM_W - 1) {1'b0}}, ft_valid[bank]};
      end

      assign ft_kept[bank]   = held == expect_reg;
      assign ft_within[bank] = held <= `KB_WRITE_DEPTH;
    end

    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_lane
      localparam [LANE_W-1:0] LANE = bank;

      wire [SUM_W-1:0] held = {{(SUM_W - ROOM_W) {1'b0}}, sd_held[bank*ROOM_W+:ROOM_W]};
      reg  [SUM_W-1:0] sent;
      reg  [SUM_W-1:0] expect_reg;

      always @(*) begin : count
        integer source;
        sent = {SUM_W{1'b0}};
        for (source = 0; source < V; source = source + 1) begin
          sent = sent + {{(SUM_W - 1) {1'b0}}, applied[source]
              && cand_lane[source*LANE_W+:LANE_W] == LANE};
        end
        for (source = 0; source < V * 3; source = source + 1) begin
          sent = sent + {{(SUM_W - 1) {1'b0}}, applied[source/3] && cross_exists[source]
              && cand_cross_lane_reg[source*LANE_W+:LANE_W] == LANE};
        end
      end

      always @(posedge clk) begin
        expect_reg <= held + sent - {{(SUM_W - 1) {1'b0}}, sd_valid[bank]};
      end

      assign sd_kept[bank]   = held == expect_reg;
      assign sd_within[bank] = held <= `KB_WRITE_DEPTH;
    end
  endgenerate

  // one property per kind for all banks
  a_flips_within_bank :
  assert property (@(posedge clk) !rst_n || flips <= `KB_FLIP_BANK);

  a_within_depth :
  assert property (@(posedge clk) !rst_n || (&{ft_within, sd_within}));

  a_one_for_one :
  assert property (@(posedge clk) !rst_n || !check_reg || flush || (&{ft_kept, sd_kept}));

endmodule

bind kb_supd_carrier kb_supd_proof_chk #(
    .LANES (LANES),
    .LANE_W(LANE_W),
    .ROOM_W(ROOM_W)
) u_proof (
    .clk                (clk),
    .rst_n              (rst_n),
    .flush              (flush),
    .applied            (applied),
    .cand_count         (cand_count),
    .cand_flip_valid_reg(cand_flip_valid_reg),
    .cand_tog_bank_reg  (cand_tog_bank_reg),
    .cross_exists       (cross_exists),
    .cand_cross_lane_reg(cand_cross_lane_reg),
    .cand_lane          (cand_lane),
    .sd_held            (sd_held),
    .ft_held            (ft_held),
    .sd_valid           (sd_valid),
    .ft_valid           (ft_valid)
);
