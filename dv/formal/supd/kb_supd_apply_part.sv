`include "kb_defs.vh"

// kb_supd_apply alone at the proof size, every input free, reset in the first cycle and free
// later
module kb_supd_apply_part #(
    parameter LANE_W = 2,
    parameter ADDR_W = `KB_SLOT_W + 1,
    parameter JUDGE  = `KB_JUDGE,
    parameter FLIPS  = `KB_FLIP_BANK
) (
    input wire clk,
    input wire rst_in,
    input wire flush,

    input wire [                JUDGE-1:0] applied,
    input wire [         JUDGE*LANE_W-1:0] own_lane,
    input wire [         JUDGE*ADDR_W-1:0] own_addr,
    input wire [      JUDGE*`KB_GEN_W-1:0] own_gen,
    input wire [              JUDGE*3-1:0] flip_valid,
    input wire [    JUDGE*3*`KB_POS_W-1:0] pos,
    input wire [    JUDGE*3*`KB_POS_W-1:0] cross_pos,
    input wire [JUDGE*3*`KB_FT_BANK_W-1:0] tog_bank,
    input wire [    JUDGE*3*`KB_ROW_W-1:0] tog_row,
    input wire [    JUDGE*3*`KB_ROW_W-1:0] tog_col,
    input wire [    JUDGE*3*`KB_GEN_W-1:0] tog_gen,
    input wire [              JUDGE*3-1:0] cross_valid,
    input wire [       JUDGE*3*LANE_W-1:0] cross_lane,
    input wire [       JUDGE*3*ADDR_W-1:0] cross_addr,
    input wire [    JUDGE*3*`KB_GEN_W-1:0] cross_gen
);

  localparam SD_W = ADDR_W + `KB_GEN_W + `KB_SYN_W;
  localparam FT_W = `KB_GEN_W + 2 * `KB_ROW_W;

  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire                            rst_n = started_reg && rst_in;

  wire [         JUDGE+FLIPS-1:0] sd_src_valid;
  wire [(JUDGE+FLIPS)*LANE_W-1:0] sd_src_lane;
  wire [  (JUDGE+FLIPS)*SD_W-1:0] sd_src_data;
  wire [               FLIPS-1:0] ft_src_valid;
  wire [ FLIPS*`KB_FT_BANK_W-1:0] ft_src_bank;
  wire [          FLIPS*FT_W-1:0] ft_src_data;
  wire [         JUDGE+FLIPS-1:0] sd_src_held;
  wire [               FLIPS-1:0] ft_src_held;

  kb_supd_apply #(
      .LANE_W(LANE_W),
      .ADDR_W(ADDR_W),
      .JUDGE (JUDGE),
      .FLIPS (FLIPS)
  ) u_apply (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .applied     (applied),
      .own_lane    (own_lane),
      .own_addr    (own_addr),
      .own_gen     (own_gen),
      .flip_valid  (flip_valid),
      .pos         (pos),
      .cross_pos   (cross_pos),
      .tog_bank    (tog_bank),
      .tog_row     (tog_row),
      .tog_col     (tog_col),
      .tog_gen     (tog_gen),
      .cross_valid (cross_valid),
      .cross_lane  (cross_lane),
      .cross_addr  (cross_addr),
      .cross_gen   (cross_gen),
      .sd_src_valid(sd_src_valid),
      .sd_src_lane (sd_src_lane),
      .sd_src_data (sd_src_data),
      .ft_src_valid(ft_src_valid),
      .ft_src_bank (ft_src_bank),
      .ft_src_data (ft_src_data),
      .sd_src_held (sd_src_held),
      .ft_src_held (ft_src_held)
  );

  wire unused_outputs = ^{sd_src_data, ft_src_data, sd_src_held, ft_src_held};

endmodule
