`include "kb_defs.vh"

// the write queues of kb_supd_carrier store the data of a source only in a cycle where it is
// valid, so the data of an idle source is masked here as the queues would ignore it
module kb_supd_apply_seen #(
    parameter LANE_W = 2,
    parameter ADDR_W = `KB_SLOT_W + 1,
    parameter JUDGE  = `KB_JUDGE,
    parameter FLIPS  = `KB_FLIP_BANK
) (
    input wire clk,
    input wire rst_n,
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
    input wire [    JUDGE*3*`KB_GEN_W-1:0] cross_gen,

    output wire [                               JUDGE+FLIPS-1:0] sd_src_valid,
    output wire [                      (JUDGE+FLIPS)*LANE_W-1:0] sd_src_lane,
    output wire [(JUDGE+FLIPS)*(ADDR_W+`KB_GEN_W+`KB_SYN_W)-1:0] sd_src_data,
    output wire [                                     FLIPS-1:0] ft_src_valid,
    output wire [                       FLIPS*`KB_FT_BANK_W-1:0] ft_src_bank,
    output wire [             FLIPS*(`KB_GEN_W+2*`KB_ROW_W)-1:0] ft_src_data
);

  localparam SD_W = ADDR_W + `KB_GEN_W + `KB_SYN_W;
  localparam FT_W = `KB_GEN_W + 2 * `KB_ROW_W;

  wire [(JUDGE+FLIPS)*SD_W-1:0] sd_data;
  wire [        FLIPS*FT_W-1:0] ft_data;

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
      .sd_src_data (sd_data),
      .ft_src_valid(ft_src_valid),
      .ft_src_bank (ft_src_bank),
      .ft_src_data (ft_data)
  );

  genvar source;
  generate
    for (source = 0; source < JUDGE + FLIPS; source = source + 1) begin : g_sd
      assign sd_src_data[source*SD_W+:SD_W] = sd_data[source*SD_W+:SD_W] & {SD_W{sd_src_valid[source]}};
    end

    for (source = 0; source < FLIPS; source = source + 1) begin : g_ft
      assign ft_src_data[source*FT_W+:FT_W] = ft_data[source*FT_W+:FT_W] & {FT_W{ft_src_valid[source]}};
    end
  endgenerate

endmodule
