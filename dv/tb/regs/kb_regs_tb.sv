`include "kb_defs.vh"

module kb_regs_tb #(
    parameter CARRIERS         = `KB_CARRIERS,
    parameter LANES            = `KB_LANES,
    parameter ROWS             = `KB_ROWS,
    parameter INTERVAL         = `KB_INTERVAL,
    parameter COUNTER_W        = 32,
    parameter SLOTS_W          = 48,
    parameter ROW_COUNT_W      = $clog2(ROWS + 1),
    parameter LANE_COUNT_W     = $clog2(LANES + 1),
    parameter INTERVAL_COUNT_W = $clog2(LANES * INTERVAL + 1)
) (
    input wire clk,
    input wire rst_n,

    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [  `KB_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [  `KB_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`KB_APB_DATA_W/8-1:0] s_apb_pstrb,
    input  wire [                 2:0] s_apb_pprot,
    output wire [  `KB_APB_DATA_W-1:0] s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,
    output wire                        irq,

    input wire                interval_start,
    input wire [CARRIERS-1:0] mark_valid,
    input wire [CARRIERS-1:0] tx_block_start,

    input  wire [           CARRIERS*2-1:0] rx_state,
    input  wire [             CARRIERS-1:0] tx_running,
    input  wire [             CARRIERS-1:0] win_clearing,
    input  wire [CARRIERS*`KB_HEADER_W-1:0] rx_header,
    input  wire [           CARRIERS*2-1:0] flush_cause,
    input  wire [             CARRIERS-1:0] lock_event,
    input  wire [             CARRIERS-1:0] backpressure,
    output wire [             CARRIERS-1:0] rx_lock,

    output wire [             CARRIERS-1:0] rx_enable,
    output wire [             CARRIERS-1:0] skip_off,
    output wire [          CARRIERS*16-1:0] bp_limit,
    output wire [             CARRIERS-1:0] tx_enable,
    output wire [CARRIERS*`KB_WEIGHT_W-1:0] weight,

    input wire [ CARRIERS*ROW_COUNT_W-1:0] corr_ones,
    input wire [ CARRIERS*ROW_COUNT_W-1:0] corr_zeros,
    input wire [CARRIERS*LANE_COUNT_W-1:0] rejected,
    input wire [ CARRIERS*ROW_COUNT_W-1:0] leave_nonzero,
    input wire [CARRIERS*LANE_COUNT_W-1:0] slots_used,
    input wire [             CARRIERS-1:0] block_delivered,
    input wire [             CARRIERS-1:0] block_priming,
    input wire [           CARRIERS*2-1:0] client_drop,
    input wire [             CARRIERS-1:0] tx_underrun,
    input wire [             CARRIERS-1:0] tx_justify,
    input wire [             CARRIERS-1:0] flush,

    input wire [CARRIERS*INTERVAL_COUNT_W-1:0] interval_slots,
    input wire [                 CARRIERS-1:0] interval_active
);

  localparam DATA_W = `KB_APB_DATA_W;

  wire                          snap;
  wire                          snap_clear;
  wire [CARRIERS*COUNTER_W-1:0] snap_corr_ones;
  wire [CARRIERS*COUNTER_W-1:0] snap_corr_zeros;
  wire [CARRIERS*COUNTER_W-1:0] snap_uncorr;
  wire [CARRIERS*COUNTER_W-1:0] snap_nonzero;
  wire [  CARRIERS*SLOTS_W-1:0] snap_slots;
  wire [   CARRIERS*DATA_W-1:0] snap_slots_min;
  wire [CARRIERS*COUNTER_W-1:0] snap_blocks;
  wire [CARRIERS*COUNTER_W-1:0] snap_priming;
  wire [CARRIERS*COUNTER_W-1:0] snap_client_drop;
  wire [CARRIERS*COUNTER_W-1:0] snap_tx_underrun;
  wire [CARRIERS*COUNTER_W-1:0] snap_tx_justify;
  wire [CARRIERS*COUNTER_W-1:0] snap_lock_loss;

  kb_regs #(
      .CARRIERS (CARRIERS),
      .LANES    (LANES),
      .ROWS     (ROWS),
      .COUNTER_W(COUNTER_W),
      .SLOTS_W  (SLOTS_W)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq),
      .interval_start  (interval_start),
      .mark_valid      (mark_valid),
      .tx_block_start  (tx_block_start),
      .rx_state        (rx_state),
      .tx_running      (tx_running),
      .win_clearing    (win_clearing),
      .rx_header       (rx_header),
      .flush           (flush),
      .flush_cause     (flush_cause),
      .lock_event      (lock_event),
      .backpressure    (backpressure),
      .client_drop     (client_drop),
      .tx_underrun     (tx_underrun),
      .leave_nonzero   (leave_nonzero),
      .rx_lock         (rx_lock),
      .rx_enable       (rx_enable),
      .skip_off        (skip_off),
      .bp_limit        (bp_limit),
      .tx_enable       (tx_enable),
      .weight          (weight),
      .snap            (snap),
      .snap_clear      (snap_clear),
      .snap_corr_ones  (snap_corr_ones),
      .snap_corr_zeros (snap_corr_zeros),
      .snap_uncorr     (snap_uncorr),
      .snap_nonzero    (snap_nonzero),
      .snap_slots      (snap_slots),
      .snap_slots_min  (snap_slots_min),
      .snap_blocks     (snap_blocks),
      .snap_priming    (snap_priming),
      .snap_client_drop(snap_client_drop),
      .snap_tx_underrun(snap_tx_underrun),
      .snap_tx_justify (snap_tx_justify),
      .snap_lock_loss  (snap_lock_loss)
  );

  kb_stat #(
      .CARRIERS (CARRIERS),
      .LANES    (LANES),
      .ROWS     (ROWS),
      .INTERVAL (INTERVAL),
      .COUNTER_W(COUNTER_W),
      .SLOTS_W  (SLOTS_W)
  ) u_stat (
      .clk             (clk),
      .rst_n           (rst_n),
      .snap            (snap),
      .snap_clear      (snap_clear),
      .corr_ones       (corr_ones),
      .corr_zeros      (corr_zeros),
      .rejected        (rejected),
      .leave_nonzero   (leave_nonzero),
      .slots_used      (slots_used),
      .block_delivered (block_delivered),
      .block_priming   (block_priming),
      .client_drop     (client_drop),
      .tx_underrun     (tx_underrun),
      .tx_justify      (tx_justify),
      .lock_loss       (flush),
      .interval_start  (interval_start),
      .interval_slots  (interval_slots),
      .interval_active (interval_active),
      .snap_corr_ones  (snap_corr_ones),
      .snap_corr_zeros (snap_corr_zeros),
      .snap_uncorr     (snap_uncorr),
      .snap_nonzero    (snap_nonzero),
      .snap_slots      (snap_slots),
      .snap_slots_min  (snap_slots_min),
      .snap_blocks     (snap_blocks),
      .snap_priming    (snap_priming),
      .snap_client_drop(snap_client_drop),
      .snap_tx_underrun(snap_tx_underrun),
      .snap_tx_justify (snap_tx_justify),
      .snap_lock_loss  (snap_lock_loss)
  );

endmodule
