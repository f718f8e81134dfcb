`include "kb_defs.vh"

module kb_regs_chk #(
    parameter CARRIERS    = `KB_CARRIERS,
    parameter ALARMS      = 8,
    parameter STATE_W     = 2,
    parameter BP_LIMIT_W  = 16,
    parameter ROW_COUNT_W = $clog2(`KB_ROWS + 1)
) (
    input wire clk,
    input wire rst_n,

    input wire                        s_apb_psel,
    input wire                        s_apb_penable,
    input wire                        s_apb_pwrite,
    input wire [  `KB_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [  `KB_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`KB_APB_DATA_W/8-1:0] s_apb_pstrb,
    input wire                        s_apb_pready,
    input wire                        s_apb_pslverr,
    input wire                        irq,

    input wire                             interval_start,
    input wire [             CARRIERS-1:0] mark_valid,
    input wire [             CARRIERS-1:0] tx_block_start,
    input wire [     CARRIERS*STATE_W-1:0] rx_state,
    input wire [             CARRIERS-1:0] tx_running,
    input wire [             CARRIERS-1:0] rx_enable,
    input wire [             CARRIERS-1:0] skip_off,
    input wire [  CARRIERS*BP_LIMIT_W-1:0] bp_limit,
    input wire [             CARRIERS-1:0] tx_enable,
    input wire [CARRIERS*`KB_WEIGHT_W-1:0] weight,

    input wire [            CARRIERS-1:0] flush,
    input wire [          CARRIERS*2-1:0] flush_cause,
    input wire [            CARRIERS-1:0] lock_event,
    input wire [            CARRIERS-1:0] backpressure,
    input wire [          CARRIERS*2-1:0] client_drop,
    input wire [            CARRIERS-1:0] tx_underrun,
    input wire [CARRIERS*ROW_COUNT_W-1:0] leave_nonzero,
    input wire [            CARRIERS-1:0] rx_lock,
    input wire [     CARRIERS*ALARMS-1:0] alarm_event,
    input wire [     CARRIERS*ALARMS-1:0] alarm_level,

    input wire [CARRIERS*ALARMS-1:0] irq_status_reg,
    input wire [CARRIERS*ALARMS-1:0] irq_enable_reg,
    input wire [     CARRIERS*4-1:0] pending
);

  localparam WEIGHT_W = `KB_WEIGHT_W;
  localparam [STATE_W-1:0] STATE_LOCK = `KB_RX_LOCK;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // reset outputs
  no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_apb_pready && !irq);

  // host side of the bus
  enable_needs_select :
  assert property (s_apb_penable |-> s_apb_psel);

  setup_then_access :
  assert property (s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  access_after_setup :
  assert property (s_apb_psel && s_apb_penable |-> $past(
      s_apb_psel
  ) && (!$past(
      s_apb_penable
  ) || !$past(
      s_apb_pready
  )));

  access_holds_request :
  assert property (s_apb_psel && s_apb_penable |-> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && (!s_apb_pwrite || ($stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ))));

  // register side of the bus
  ready_in_access :
  assert property (s_apb_psel && s_apb_penable |-> s_apb_pready);

  error_only_in_access :
  assert property (s_apb_pslverr |-> s_apb_psel && s_apb_penable);

  // interrupt
  irq_is_enabled_status :
  assert property (irq == |(irq_status_reg & irq_enable_reg));

  // a status bit rises only from its event, and every event sets its bit
  status_takes_event :
  assert property ($past(rst_n) |-> (irq_status_reg & $past(alarm_event)) == $past(alarm_event));

  status_rises_on_event :
  assert property ($past(rst_n) |-> (irq_status_reg & ~$past(irq_status_reg | alarm_event)) == 0);

  // backpressure is an event at its rise, also in the first cycle after
  // reset, and a level while it lasts
  wire [CARRIERS-1:0] backpressure_event;
  wire [CARRIERS-1:0] backpressure_level;

  backpressure_event_at_rise :
  assert property ($past(rst_n) |-> backpressure_event == (backpressure & ~$past(backpressure)));

  backpressure_event_after_reset :
  assert property (!$past(rst_n) |-> backpressure_event == backpressure);

  backpressure_level_held :
  assert property (backpressure_level == backpressure);

  // per-carrier properties compare with registered copies and use ##1 only,
  // because Verilator samples $past, $stable and |=> of the wrong loop
  // iteration inside a generate loop
  genvar c;
  genvar k;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
      wire locked = rx_state[c*STATE_W+:STATE_W] == STATE_LOCK;
      wire rx_apply = (rx_enable[c] && locked) ? mark_valid[c] : interval_start;
      wire tx_apply = (tx_enable[c] && tx_running[c]) ? tx_block_start[c] : interval_start;
      wire [3:0] apply = {rx_apply, interval_start, tx_apply, rx_apply};
      wire [3:0] bits = pending[c*4+:4];
      wire [BP_LIMIT_W+1:0] rx_settings = {
        rx_enable[c], skip_off[c], bp_limit[c*BP_LIMIT_W+:BP_LIMIT_W]
      };
      wire [WEIGHT_W-1:0] weight_setting = weight[c*WEIGHT_W+:WEIGHT_W];

      reg rx_apply_q;
      reg tx_apply_q;
      reg interval_q;
      reg [BP_LIMIT_W+1:0] rx_settings_q;
      reg tx_enable_q;
      reg [WEIGHT_W-1:0] weight_q;

      always @(posedge clk) begin
        rx_apply_q    <= rx_apply;
        tx_apply_q    <= tx_apply;
        interval_q    <= interval_start;
        rx_settings_q <= rx_settings;
        tx_enable_q   <= tx_enable[c];
        weight_q      <= weight_setting;
      end

      for (k = 0; k < 4; k = k + 1) begin : g_pending
        pending_clears_at_apply :
        assert property (bits[k] && !apply[k] |-> ##1 bits[k]);
      end

      rx_cfg_moves_at_apply :
      assert property (!rx_apply_q |-> rx_settings == rx_settings_q);

      tx_cfg_moves_at_apply :
      assert property (!tx_apply_q |-> tx_enable[c] == tx_enable_q);

      weight_moves_at_interval :
      assert property (!interval_q |-> weight_setting == weight_q);

      // alarms of the carrier
      wire [ALARMS-1:0] events = alarm_event[c*ALARMS+:ALARMS];
      wire [ALARMS-1:0] levels = alarm_level[c*ALARMS+:ALARMS];
      wire [1:0] cause = flush_cause[c*2+:2];
      wire [2:0] flush_events = {
        events[`KB_ALARM_LINE_STOP], events[`KB_ALARM_RATE], events[`KB_ALARM_LOL]
      };
      wire [2:0] cause_events = (cause == `KB_CAUSE_DISABLE) ? 3'b000 : 3'b001 << cause;

      assign backpressure_event[c] = events[`KB_ALARM_BACKPRESSURE];
      assign backpressure_level[c] = levels[`KB_ALARM_BACKPRESSURE];

      rx_lock_is_lock_state :
      assert property (rx_lock[c] == locked);

      flush_event_of_cause :
      assert property (flush_events == (flush[c] ? cause_events : 3'b000));

      strobe_events :
      assert property (events[`KB_ALARM_DROP] == |client_drop[c*2+:2] &&
          events[`KB_ALARM_UNDERRUN] == tx_underrun[c] &&
          events[`KB_ALARM_UNCORR] == |leave_nonzero[c*ROW_COUNT_W+:ROW_COUNT_W] &&
          events[`KB_ALARM_LOCK] == lock_event[c]);

      strobe_levels_with_event :
      assert property (levels[`KB_ALARM_RATE] == events[`KB_ALARM_RATE] &&
          levels[`KB_ALARM_LINE_STOP] == events[`KB_ALARM_LINE_STOP] &&
          levels[`KB_ALARM_DROP] == events[`KB_ALARM_DROP] &&
          levels[`KB_ALARM_UNDERRUN] == events[`KB_ALARM_UNDERRUN] &&
          levels[`KB_ALARM_UNCORR] == events[`KB_ALARM_UNCORR]);

      lock_levels_follow_state :
      assert property (levels[`KB_ALARM_LOCK] == locked &&
          levels[`KB_ALARM_LOL] == (rx_enable[c] && !locked));
    end
  endgenerate

endmodule

bind kb_regs kb_regs_chk #(
    .CARRIERS   (CARRIERS),
    .ALARMS     (ALARMS),
    .STATE_W    (STATE_W),
    .BP_LIMIT_W (BP_LIMIT_W),
    .ROW_COUNT_W(ROW_COUNT_W)
) u_kb_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr),
    .s_apb_pwdata  (s_apb_pwdata),
    .s_apb_pstrb   (s_apb_pstrb),
    .s_apb_pready  (s_apb_pready),
    .s_apb_pslverr (s_apb_pslverr),
    .irq           (irq),
    .interval_start(interval_start),
    .mark_valid    (mark_valid),
    .tx_block_start(tx_block_start),
    .rx_state      (rx_state),
    .tx_running    (tx_running),
    .rx_enable     (rx_enable),
    .skip_off      (skip_off),
    .bp_limit      (bp_limit),
    .tx_enable     (tx_enable),
    .weight        (weight),
    .flush         (flush),
    .flush_cause   (flush_cause),
    .lock_event    (lock_event),
    .backpressure  (backpressure),
    .client_drop   (client_drop),
    .tx_underrun   (tx_underrun),
    .leave_nonzero (leave_nonzero),
    .rx_lock       (rx_lock),
    .alarm_event   (alarm_event),
    .alarm_level   (alarm_level),
    .irq_status_reg(irq_status_reg),
    .irq_enable_reg(irq_enable_reg),
    .pending       (pending)
);
