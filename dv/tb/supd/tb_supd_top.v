`include "kb_defs.vh"

module tb_supd_top #(
    parameter CARRIERS   = 2,
    parameter LANES      = `KB_LANES,
    parameter ROWS       = 64,
    parameter SD_CREDITS = `KB_SD_CREDITS,
    parameter FT_CREDITS = `KB_FT_CREDITS,
    parameter ENTRIES    = `KB_RESULT_ENTRIES
) (
    input wire clk,
    input wire rst_n,

    // engine results
    input wire [LANES-1:0] res_valid,
    input wire [LANES*2-1:0] res_status,
    input wire [LANES*2-1:0] res_count,
    input wire [LANES*`KB_POS_W-1:0] res_pos0,
    input wire [LANES*`KB_POS_W-1:0] res_pos1,
    input wire [LANES*`KB_POS_W-1:0] res_pos2,
    input wire [LANES*((CARRIERS>1?$clog2(
CARRIERS
) : 1)+`KB_EPOCH_W+`KB_SLOT_W+`KB_GEN_W+$clog2(
(ROWS+LANES-1)/LANES
))-1:0] res_side,

    // issues
    input wire [                                          LANES-1:0] iss_valid,
    input wire [        LANES*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] iss_carrier,
    input wire [LANES*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] iss_addr,

    // releases and credits toward the scheduler
    output wire [                                                   LANES-1:0] rel_valid,
    output wire [                 LANES*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] rel_carrier,
    output wire [         LANES*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] rel_addr,
    output wire [                                                   LANES-1:0] rel_dirty,
    output wire [                                          CARRIERS*LANES-1:0] judged_rel_valid,
    output wire [CARRIERS*LANES*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] judged_rel_addr,
    output wire [                                          CARRIERS*LANES-1:0] judged_rel_dirty,
    output wire [                                                CARRIERS-1:0] credit_ok,
    output wire [                                CARRIERS*$clog2(LANES+1)-1:0] rejected,

    // window memories
    input  wire [                                                CARRIERS-1:0] flush,
    input  wire [                                                CARRIERS-1:0] skip_off,
    input  wire [                                                CARRIERS-1:0] row_valid,
    output wire [                                                CARRIERS-1:0] row_ready,
    input  wire [                                           CARRIERS*ROWS-1:0] row_data,
    input  wire [                                      CARRIERS*`KB_ROW_W-1:0] row_index,
    input  wire [                                                CARRIERS-1:0] row_block0,
    input  wire [                                                CARRIERS-1:0] guard_valid,
    input  wire [                                     CARRIERS*`KB_SLOT_W-1:0] guard_slot,
    input  wire [                                      CARRIERS*`KB_ROW_W-1:0] guard_row,
    input  wire [                                                CARRIERS-1:0] ret_valid,
    input  wire [                                     CARRIERS*`KB_SLOT_W-1:0] ret_slot,
    input  wire [                                      CARRIERS*`KB_ROW_W-1:0] ret_row,
    output wire [                                           CARRIERS*ROWS-1:0] ret_data,
    output wire [                                           CARRIERS*ROWS-1:0] ret_flip,
    input  wire [                                                CARRIERS-1:0] syn_valid,
    input  wire [                                      CARRIERS*`KB_ROW_W-1:0] syn_row,
    input  wire [                                     CARRIERS*`KB_SLOT_W-1:0] syn_slot,
    input  wire [                                      CARRIERS*`KB_GEN_W-1:0] syn_gen,
    input  wire [                                      CARRIERS*`KB_SYN_W-1:0] syn_delta,
    input  wire [                                                CARRIERS-1:0] syn_last,
    input  wire [                                          CARRIERS*LANES-1:0] rd_valid,
    input  wire [CARRIERS*LANES*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] rd_addr,
    output wire [                                CARRIERS*LANES*`KB_SYN_W-1:0] rd_data,
    output wire [                                          CARRIERS*LANES-1:0] wr_valid,
    output wire [CARRIERS*LANES*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] wr_addr,
    output wire [                                          CARRIERS*LANES-1:0] wr_nonzero,

    // window state and writes, for the scoreboard
    output wire [                                    CARRIERS*`KB_EPOCH_W-1:0] win_epoch,
    output wire [                        CARRIERS*`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    output wire [                                  CARRIERS*`KB_SET_SLOTS-1:0] win_active,
    output wire [                                     CARRIERS*`KB_SLOT_W-1:0] win_forming,
    output wire [                                     CARRIERS*`KB_SLOT_W-1:0] win_oldest,
    output wire [                                     CARRIERS*`KB_SLOT_W-1:0] win_retire_slot,
    output wire [                                  CARRIERS*(`KB_ROW_W+1)-1:0] win_retire_ng,
    output wire [                                                CARRIERS-1:0] win_leave,
    output wire [                                                CARRIERS-1:0] win_clearing,
    output wire [                                          CARRIERS*LANES-1:0] sd_valid,
    output wire [CARRIERS*LANES*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] sd_addr,
    output wire [                                CARRIERS*LANES*`KB_GEN_W-1:0] sd_gen,
    output wire [                                CARRIERS*LANES*`KB_SYN_W-1:0] sd_delta,
    output wire [                                             CARRIERS*24-1:0] ft_valid,
    output wire [                                   CARRIERS*24*`KB_ROW_W-1:0] ft_row,
    output wire [                                   CARRIERS*24*`KB_ROW_W-1:0] ft_col,
    output wire [                                   CARRIERS*24*`KB_GEN_W-1:0] ft_gen,

    // candidates and results judged in this cycle, read from each apply path
    output wire [                                          CARRIERS*`KB_JUDGE-1:0] cand_valid,
    output wire [                                          CARRIERS*`KB_JUDGE-1:0] judged,
    output wire [                            CARRIERS*`KB_JUDGE*$clog2(LANES)-1:0] judged_lane,
    output wire [CARRIERS*`KB_JUDGE*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] judged_addr
);

  localparam ADDR_W = `KB_SLOT_W + $clog2((ROWS + LANES - 1) / LANES);
  localparam SLOTS = `KB_SET_SLOTS;
  localparam LANE_W = $clog2(LANES);

  wire [CARRIERS*LANES-1:0] sd_credit;
  wire [   CARRIERS*24-1:0] ft_credit;

  kb_supd #(
      .CARRIERS  (CARRIERS),
      .LANES     (LANES),
      .ROWS      (ROWS),
      .SD_CREDITS(SD_CREDITS),
      .FT_CREDITS(FT_CREDITS),
      .ENTRIES   (ENTRIES)
  ) u_supd (
      .clk             (clk),
      .rst_n           (rst_n),
      .res_valid       (res_valid),
      .res_status      (res_status),
      .res_count       (res_count),
      .res_pos0        (res_pos0),
      .res_pos1        (res_pos1),
      .res_pos2        (res_pos2),
      .res_side        (res_side),
      .iss_valid       (iss_valid),
      .iss_carrier     (iss_carrier),
      .iss_addr        (iss_addr),
      .win_epoch       (win_epoch),
      .win_gen         (win_gen),
      .win_active      (win_active),
      .win_forming     (win_forming),
      .win_oldest      (win_oldest),
      .win_retire_slot (win_retire_slot),
      .win_retire_ng   (win_retire_ng),
      .win_leave       (win_leave),
      .skip_off        (skip_off),
      .sd_valid        (sd_valid),
      .sd_addr         (sd_addr),
      .sd_gen          (sd_gen),
      .sd_delta        (sd_delta),
      .sd_credit       (sd_credit),
      .ft_valid        (ft_valid),
      .ft_row          (ft_row),
      .ft_col          (ft_col),
      .ft_gen          (ft_gen),
      .ft_credit       (ft_credit),
      .rel_valid       (rel_valid),
      .rel_carrier     (rel_carrier),
      .rel_addr        (rel_addr),
      .rel_dirty       (rel_dirty),
      .judged_rel_valid(judged_rel_valid),
      .judged_rel_addr (judged_rel_addr),
      .judged_rel_dirty(judged_rel_dirty),
      .credit_ok       (credit_ok),
      .rejected        (rejected),
      .result_backlog  ()
  );

  genvar c;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_wmem
      kb_wmem #(
          .ROWS      (ROWS),
          .LANES     (LANES),
          .SD_CREDITS(SD_CREDITS),
          .FT_CREDITS(FT_CREDITS)
      ) u_wmem (
          .clk            (clk),
          .rst_n          (rst_n),
          .flush          (flush[c]),
          .row_valid      (row_valid[c]),
          .row_ready      (row_ready[c]),
          .row_data       (row_data[c*ROWS+:ROWS]),
          .row_index      (row_index[c*`KB_ROW_W+:`KB_ROW_W]),
          .row_block0     (row_block0[c]),
          .ret_valid      (ret_valid[c]),
          .ret_slot       (ret_slot[c*`KB_SLOT_W+:`KB_SLOT_W]),
          .ret_row        (ret_row[c*`KB_ROW_W+:`KB_ROW_W]),
          .ret_data       (ret_data[c*ROWS+:ROWS]),
          .ret_flip       (ret_flip[c*ROWS+:ROWS]),
          .guard_valid    (guard_valid[c]),
          .guard_slot     (guard_slot[c*`KB_SLOT_W+:`KB_SLOT_W]),
          .guard_row      (guard_row[c*`KB_ROW_W+:`KB_ROW_W]),
          .syn_valid      (syn_valid[c]),
          .syn_row        (syn_row[c*`KB_ROW_W+:`KB_ROW_W]),
          .syn_slot       (syn_slot[c*`KB_SLOT_W+:`KB_SLOT_W]),
          .syn_gen        (syn_gen[c*`KB_GEN_W+:`KB_GEN_W]),
          .syn_delta      (syn_delta[c*`KB_SYN_W+:`KB_SYN_W]),
          .syn_last       (syn_last[c]),
          .sd_valid       (sd_valid[c*LANES+:LANES]),
          .sd_addr        (sd_addr[c*LANES*ADDR_W+:LANES*ADDR_W]),
          .sd_gen         (sd_gen[c*LANES*`KB_GEN_W+:LANES*`KB_GEN_W]),
          .sd_delta       (sd_delta[c*LANES*`KB_SYN_W+:LANES*`KB_SYN_W]),
          .sd_credit      (sd_credit[c*LANES+:LANES]),
          .ft_valid       (ft_valid[c*24+:24]),
          .ft_row         (ft_row[c*24*`KB_ROW_W+:24*`KB_ROW_W]),
          .ft_col         (ft_col[c*24*`KB_ROW_W+:24*`KB_ROW_W]),
          .ft_gen         (ft_gen[c*24*`KB_GEN_W+:24*`KB_GEN_W]),
          .ft_credit      (ft_credit[c*24+:24]),
          .rd_valid       (rd_valid[c*LANES+:LANES]),
          .rd_addr        (rd_addr[c*LANES*ADDR_W+:LANES*ADDR_W]),
          .rd_data        (rd_data[c*LANES*`KB_SYN_W+:LANES*`KB_SYN_W]),
          .wr_valid       (wr_valid[c*LANES+:LANES]),
          .wr_addr        (wr_addr[c*LANES*ADDR_W+:LANES*ADDR_W]),
          .wr_nonzero     (wr_nonzero[c*LANES+:LANES]),
          .win_epoch      (win_epoch[c*`KB_EPOCH_W+:`KB_EPOCH_W]),
          .win_gen        (win_gen[c*SLOTS*`KB_GEN_W+:SLOTS*`KB_GEN_W]),
          .win_active     (win_active[c*SLOTS+:SLOTS]),
          .win_forming    (win_forming[c*`KB_SLOT_W+:`KB_SLOT_W]),
          .win_oldest     (win_oldest[c*`KB_SLOT_W+:`KB_SLOT_W]),
          .win_retire_slot(win_retire_slot[c*`KB_SLOT_W+:`KB_SLOT_W]),
          .win_retire_ng  (win_retire_ng[c*(`KB_ROW_W+1)+:`KB_ROW_W+1]),
          .win_leave      (win_leave[c]),
          .win_leave_next (),
          .win_clearing   (win_clearing[c])
      );

      assign cand_valid[c*`KB_JUDGE+:`KB_JUDGE] = u_supd.g_carrier[c].u_carrier.cand_valid_reg;
      assign judged[c*`KB_JUDGE+:`KB_JUDGE] = u_supd.g_carrier[c].u_carrier.judged;
      assign judged_lane[c*`KB_JUDGE*LANE_W+:`KB_JUDGE*LANE_W] =
          u_supd.g_carrier[c].u_carrier.cand_lane;
      assign judged_addr[c*`KB_JUDGE*ADDR_W+:`KB_JUDGE*ADDR_W] =
          u_supd.g_carrier[c].u_carrier.cand_own_addr_reg;
    end
  endgenerate

endmodule
