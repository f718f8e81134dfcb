`include "kb_defs.vh"

module kb_top_chk #(
    parameter CARRIERS   = `KB_CARRIERS,
    parameter LANES      = `KB_LANES,
    parameter ADDR_W     = 8,
    parameter FLIP_BANKS = `KB_BLOCK_SLOTS * 4
) (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire [               CARRIERS*LANES-1:0] supd_sd_valid,
    input wire [        CARRIERS*LANES*ADDR_W-1:0] supd_sd_addr,
    input wire [     CARRIERS*LANES*`KB_GEN_W-1:0] supd_sd_gen,
    input wire [     CARRIERS*LANES*`KB_SYN_W-1:0] supd_sd_delta,
    input wire [          CARRIERS*FLIP_BANKS-1:0] supd_ft_valid,
    input wire [CARRIERS*FLIP_BANKS*`KB_ROW_W-1:0] supd_ft_row,
    input wire [CARRIERS*FLIP_BANKS*`KB_ROW_W-1:0] supd_ft_col,
    input wire [               CARRIERS*LANES-1:0] sched_rd_valid,
    input wire [        CARRIERS*LANES*ADDR_W-1:0] sched_rd_addr,
    input wire [               CARRIERS*LANES-1:0] sched_wr_valid,
    input wire [        CARRIERS*LANES*ADDR_W-1:0] sched_wr_addr,
    input wire [               CARRIERS*LANES-1:0] sched_wr_nonzero
);

  localparam GEN_W = `KB_GEN_W;
  localparam SYN_W = `KB_SYN_W;
  localparam ROW_W = `KB_ROW_W;

  default clocking check_clock @(posedge clk);
  endclocking

  // Every write port of a window memory is compared with the slice of its own
  // carrier at the driving unit, so a write can reach no other carrier.
  genvar c;

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier_check
      wire [LANES-1:0] sd_valid = g_carrier[c].u_wmem.sd_valid;
      wire [LANES*ADDR_W-1:0] sd_addr = g_carrier[c].u_wmem.sd_addr;
      wire [LANES*GEN_W-1:0] sd_gen = g_carrier[c].u_wmem.sd_gen;
      wire [LANES*SYN_W-1:0] sd_delta = g_carrier[c].u_wmem.sd_delta;
      wire [FLIP_BANKS-1:0] ft_valid = g_carrier[c].u_wmem.ft_valid;
      wire [FLIP_BANKS*ROW_W-1:0] ft_row = g_carrier[c].u_wmem.ft_row;
      wire [FLIP_BANKS*ROW_W-1:0] ft_col = g_carrier[c].u_wmem.ft_col;
      wire [LANES-1:0] rd_valid = g_carrier[c].u_wmem.rd_valid;
      wire [LANES*ADDR_W-1:0] rd_addr = g_carrier[c].u_wmem.rd_addr;
      wire [LANES-1:0] wr_valid = g_carrier[c].u_wmem.wr_valid;
      wire [LANES*ADDR_W-1:0] wr_addr = g_carrier[c].u_wmem.wr_addr;
      wire [LANES-1:0] wr_nonzero = g_carrier[c].u_wmem.wr_nonzero;

      // syndrome deltas
      assert property (disable iff (!rst_n) sd_valid == supd_sd_valid[c*LANES+:LANES]);
      assert property (disable iff (!rst_n)
          (sd_addr == supd_sd_addr[c*LANES*ADDR_W+:LANES*ADDR_W])
          && (sd_gen == supd_sd_gen[c*LANES*GEN_W+:LANES*GEN_W])
          && (sd_delta == supd_sd_delta[c*LANES*SYN_W+:LANES*SYN_W]));

      // flip toggles
      assert property (disable iff (!rst_n) ft_valid == supd_ft_valid[c*FLIP_BANKS+:FLIP_BANKS]);
      assert property (disable iff (!rst_n)
          (ft_row == supd_ft_row[c*FLIP_BANKS*ROW_W+:FLIP_BANKS*ROW_W])
          && (ft_col == supd_ft_col[c*FLIP_BANKS*ROW_W+:FLIP_BANKS*ROW_W]));

      // syndrome reads and dirty writes of the scheduler
      assert property (disable iff (!rst_n) rd_valid == sched_rd_valid[c*LANES+:LANES]);
      assert property (disable iff (!rst_n) rd_addr == sched_rd_addr[c*LANES*ADDR_W+:LANES*ADDR_W]);
      assert property (disable iff (!rst_n)
          (wr_valid == sched_wr_valid[c*LANES+:LANES])
          && (wr_addr == sched_wr_addr[c*LANES*ADDR_W+:LANES*ADDR_W])
          && (wr_nonzero == sched_wr_nonzero[c*LANES+:LANES]));
    end
  endgenerate

endmodule

bind kb_top kb_top_chk #(
    .CARRIERS  (CARRIERS),
    .LANES     (LANES),
    .ADDR_W    (ADDR_W),
    .FLIP_BANKS(FLIP_BANKS)
) u_kb_top_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .supd_sd_valid   (u_supd.sd_valid),
    .supd_sd_addr    (u_supd.sd_addr),
    .supd_sd_gen     (u_supd.sd_gen),
    .supd_sd_delta   (u_supd.sd_delta),
    .supd_ft_valid   (u_supd.ft_valid),
    .supd_ft_row     (u_supd.ft_row),
    .supd_ft_col     (u_supd.ft_col),
    .sched_rd_valid  (u_sched.rd_valid),
    .sched_rd_addr   (u_sched.rd_addr),
    .sched_wr_valid  (u_sched.wr_valid),
    .sched_wr_addr   (u_sched.wr_addr),
    .sched_wr_nonzero(u_sched.wr_nonzero)
);
