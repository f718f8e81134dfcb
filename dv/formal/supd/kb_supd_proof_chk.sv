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

  reg [SUM_W-1:0] ft_in[0:FT_BANKS-1];
  reg [SUM_W-1:0] sd_in[0:LANES-1];
  reg [SUM_W-1:0] flips;

  integer bank;
  integer index;
  integer flip;

  always @(*) begin
    flips = 0;
    for (bank = 0; bank < FT_BANKS; bank = bank + 1) ft_in[bank] = 0;
    for (bank = 0; bank < LANES; bank = bank + 1) sd_in[bank] = 0;
    for (index = 0; index < V; index = index + 1) begin
      if (applied[index]) begin
        flips = flips + cand_count[index*2+:2];
        sd_in[cand_lane[index*LANE_W+:LANE_W]] = sd_in[cand_lane[index*LANE_W+:LANE_W]] + 1'b1;
        for (flip = 0; flip < 3; flip = flip + 1) begin
          if (cand_flip_valid_reg[index*3+flip]) begin
            ft_in[cand_tog_bank_reg[(index*3+flip)*BANK_W+:BANK_W]] =
                ft_in[cand_tog_bank_reg[(index*3+flip)*BANK_W+:BANK_W]] + 1'b1;
          end
          if (cross_exists[index*3+flip]) begin
            sd_in[cand_cross_lane_reg[(index*3+flip)*LANE_W+:LANE_W]] =
                sd_in[cand_cross_lane_reg[(index*3+flip)*LANE_W+:LANE_W]] + 1'b1;
          end
        end
      end
    end
  end

  // what each bank must hold in the next cycle
  reg [SUM_W-1:0] ft_expect_reg    [0:FT_BANKS-1];
  reg [SUM_W-1:0] sd_expect_reg    [   0:LANES-1];
  reg             check_reg = 1'b0;

  always @(posedge clk) begin
    check_reg <= rst_n && !flush;
    for (bank = 0; bank < FT_BANKS; bank = bank + 1) begin
      ft_expect_reg[bank] <= ft_held[bank*ROOM_W+:ROOM_W] + ft_in[bank] - ft_valid[bank];
    end
    for (bank = 0; bank < LANES; bank = bank + 1) begin
      sd_expect_reg[bank] <= sd_held[bank*ROOM_W+:ROOM_W] + sd_in[bank] - sd_valid[bank];
    end
  end

  // one property per kind for all banks, because the bounded engine checks each property on
  // its own
  reg one_for_one;
  reg within_depth;

  always @(*) begin
    one_for_one  = 1'b1;
    within_depth = 1'b1;
    for (bank = 0; bank < FT_BANKS; bank = bank + 1) begin
      if (ft_held[bank*ROOM_W+:ROOM_W] != ft_expect_reg[bank]) one_for_one = 1'b0;
      if (ft_held[bank*ROOM_W+:ROOM_W] > `KB_WRITE_DEPTH) within_depth = 1'b0;
    end
    for (bank = 0; bank < LANES; bank = bank + 1) begin
      if (sd_held[bank*ROOM_W+:ROOM_W] != sd_expect_reg[bank]) one_for_one = 1'b0;
      if (sd_held[bank*ROOM_W+:ROOM_W] > `KB_WRITE_DEPTH) within_depth = 1'b0;
    end
    if (rst_n) begin
      a_flips_within_bank : assert (flips <= `KB_FLIP_BANK);
      a_within_depth : assert (within_depth);
    end
    if (check_reg && rst_n && !flush) begin
      a_one_for_one : assert (one_for_one);
    end
  end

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
