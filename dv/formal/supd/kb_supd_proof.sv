`include "kb_defs.vh"

// kb_supd at the proof size with every input free, except that kb_wmem returns a credit only
// for a write it holds
module kb_supd_proof #(
    parameter CARRIERS   = `KB_PROOF_CARRIERS,
    parameter LANES      = `KB_PROOF_LANES,
    parameter ROWS       = `KB_PROOF_ROWS,
    parameter ENTRIES    = 4,
    parameter CARRIER_W  = 1,
    parameter Q_W        = $clog2((ROWS + LANES - 1) / LANES),
    parameter ADDR_W     = `KB_SLOT_W + Q_W,
    parameter SIDE_W     = CARRIER_W + `KB_EPOCH_W + `KB_SLOT_W + `KB_GEN_W + Q_W,
    parameter COUNT_W    = $clog2(LANES + 1),
    parameter FT_BANKS   = `KB_FT_BANKS,
    parameter SD_CREDITS = `KB_SD_CREDITS,
    parameter FT_CREDITS = `KB_FT_CREDITS
) (
    input wire clk,

    input wire [          LANES-1:0] res_valid,
    input wire [        LANES*2-1:0] res_status,
    input wire [        LANES*2-1:0] res_count,
    input wire [LANES*`KB_POS_W-1:0] res_pos0,
    input wire [LANES*`KB_POS_W-1:0] res_pos1,
    input wire [LANES*`KB_POS_W-1:0] res_pos2,
    input wire [   LANES*SIDE_W-1:0] res_side,

    input wire [          LANES-1:0] iss_valid,
    input wire [LANES*CARRIER_W-1:0] iss_carrier,
    input wire [   LANES*ADDR_W-1:0] iss_addr,

    input wire [            CARRIERS*`KB_EPOCH_W-1:0] win_epoch,
    input wire [CARRIERS*`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    input wire [          CARRIERS*`KB_SET_SLOTS-1:0] win_active,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_forming,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_oldest,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_retire_slot,
    input wire [          CARRIERS*(`KB_ROW_W+1)-1:0] win_retire_ng,
    input wire [                        CARRIERS-1:0] win_leave,
    input wire [                        CARRIERS-1:0] skip_off,

    input wire [   CARRIERS*LANES-1:0] sd_credit,
    input wire [CARRIERS*FT_BANKS-1:0] ft_credit
);

  // reset in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  wire                                   rst_n = started_reg;

  wire [             CARRIERS*LANES-1:0] sd_valid;
  wire [      CARRIERS*LANES*ADDR_W-1:0] sd_addr;
  wire [   CARRIERS*LANES*`KB_GEN_W-1:0] sd_gen;
  wire [   CARRIERS*LANES*`KB_SYN_W-1:0] sd_delta;
  wire [          CARRIERS*FT_BANKS-1:0] ft_valid;
  wire [CARRIERS*FT_BANKS*`KB_ROW_W-1:0] ft_row;
  wire [CARRIERS*FT_BANKS*`KB_ROW_W-1:0] ft_col;
  wire [CARRIERS*FT_BANKS*`KB_GEN_W-1:0] ft_gen;
  wire [                      LANES-1:0] rel_valid;
  wire [            LANES*CARRIER_W-1:0] rel_carrier;
  wire [               LANES*ADDR_W-1:0] rel_addr;
  wire [                      LANES-1:0] rel_dirty;
  wire [             CARRIERS*LANES-1:0] judged_rel_valid;
  wire [      CARRIERS*LANES*ADDR_W-1:0] judged_rel_addr;
  wire [             CARRIERS*LANES-1:0] judged_rel_dirty;
  wire [                   CARRIERS-1:0] credit_ok;
  wire [           CARRIERS*COUNT_W-1:0] rejected;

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
      .rejected        (rejected)
  );

  // kb_wmem: writes taken and not yet credited back, at most the credits of a bank
  reg [3:0] sd_taken_reg[0:CARRIERS*LANES-1];
  reg [3:0] ft_taken_reg[0:CARRIERS*FT_BANKS-1];

  integer bank;
  always @(posedge clk) begin
    for (bank = 0; bank < CARRIERS * LANES; bank = bank + 1) begin
      if (!rst_n) begin
        sd_taken_reg[bank] <= 4'd0;
      end else begin
        sd_taken_reg[bank] <= sd_taken_reg[bank] + sd_valid[bank] - sd_credit[bank];
      end
    end
    for (bank = 0; bank < CARRIERS * FT_BANKS; bank = bank + 1) begin
      if (!rst_n) begin
        ft_taken_reg[bank] <= 4'd0;
      end else begin
        ft_taken_reg[bank] <= ft_taken_reg[bank] + ft_valid[bank] - ft_credit[bank];
      end
    end
  end

  // one property for all banks, because the bounded engine checks each property on its own
  reg credits_ok;

  always @(*) begin
    credits_ok = 1'b1;
    for (bank = 0; bank < CARRIERS * LANES; bank = bank + 1) begin
      assume (!sd_credit[bank] || (rst_n && sd_taken_reg[bank] != 0));
      if (sd_taken_reg[bank] > SD_CREDITS) credits_ok = 1'b0;
    end
    for (bank = 0; bank < CARRIERS * FT_BANKS; bank = bank + 1) begin
      assume (!ft_credit[bank] || (rst_n && ft_taken_reg[bank] != 0));
      if (ft_taken_reg[bank] > FT_CREDITS) credits_ok = 1'b0;
    end
    if (rst_n) begin
      a_credits_held : assert (credits_ok);
    end
  end

  // every credit of a bank is either in its credit register or held by kb_wmem
  localparam SD_CREDIT_W = $clog2(SD_CREDITS + 1);
  localparam FT_CREDIT_W = $clog2(FT_CREDITS + 1);

  wire [CARRIERS*LANES-1:0] sd_unbalanced;
  wire [CARRIERS*FT_BANKS-1:0] ft_unbalanced;

  genvar carrier;
  genvar lane;
  generate
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin : g_balance
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam INDEX = carrier * LANES + lane;
        wire [SD_CREDIT_W-1:0] credit = u_supd.g_carrier[carrier].u_carrier.g_lane[lane].u_bank.credit_reg;

        assign sd_unbalanced[INDEX] = {{(4 - SD_CREDIT_W) {1'b0}}, credit} + sd_taken_reg[INDEX]
            != SD_CREDITS;
      end

      for (lane = 0; lane < FT_BANKS; lane = lane + 1) begin : g_flip
        localparam INDEX = carrier * FT_BANKS + lane;
        wire [FT_CREDIT_W-1:0] credit = u_supd.g_carrier[carrier].u_carrier.g_flip[lane].u_bank.credit_reg;

        assign ft_unbalanced[INDEX] = {{(4 - FT_CREDIT_W) {1'b0}}, credit} + ft_taken_reg[INDEX]
            != FT_CREDITS;
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      a_credits_balanced : assert (sd_unbalanced == 0 && ft_unbalanced == 0);
    end
  end

  // where the bound stands: the first delta and the first toggle held by carrier 0, and its
  // write and result queues full
  localparam integer RESULT_COUNT_W = $clog2(ENTRIES) + 2;
  localparam [RESULT_COUNT_W-1:0] RESULT_FULL = ENTRIES;
  localparam [2:0] QUEUE_FULL = `KB_WRITE_DEPTH;

  wire [RESULT_COUNT_W-1:0] results_held = u_supd.g_carrier[0].u_carrier.entry_count;
  wire [2:0] lane_queue_used = u_supd.g_carrier[0].u_carrier.g_lane[0].u_bank.used;
  wire [2:0] flip_queue_used = u_supd.g_carrier[0].u_carrier.g_flip[0].u_bank.used;

  wire [`KB_FT_BANKS*3-1:0] toggles_held = u_supd.g_carrier[0].u_carrier.ft_held;
  wire [LANES*3-1:0] deltas_held = u_supd.g_carrier[0].u_carrier.sd_held;

  c_delta_held :
  cover property (@(posedge clk) rst_n && deltas_held != 0);

  c_toggle_held :
  cover property (@(posedge clk) rst_n && toggles_held != 0);

  c_result_queue_full :
  cover property (@(posedge clk) rst_n && results_held == RESULT_FULL);

  c_lane_queue_full :
  cover property (@(posedge clk) rst_n && lane_queue_used == QUEUE_FULL);

  c_flip_queue_full :
  cover property (@(posedge clk) rst_n && flip_queue_used == QUEUE_FULL);

endmodule
