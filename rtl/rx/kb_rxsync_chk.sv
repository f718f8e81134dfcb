`include "kb_defs.vh"

module kb_rxsync_chk #(
    parameter ROWS  = 510,
    parameter ROW_W = 9
) (
    input wire             clk,
    input wire             rst_n,
    input wire             rx_enable,
    input wire             row_valid,
    input wire             row_ready,
    input wire [ ROWS-1:0] row_data,
    input wire [ROW_W-1:0] row_index,
    input wire             row_block0,
    input wire             win_clearing,
    input wire             mark_valid,
    input wire [      1:0] mark_block,
    input wire             flush,
    input wire [      1:0] flush_cause,
    input wire             lock_event,
    input wire [      1:0] rx_state,
    input wire             gear_push,
    input wire             fifo_full
);

  localparam [1:0] STATE_LOCK = `KB_RX_LOCK;
  localparam [ROW_W-1:0] LAST_ROW = ROWS - 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // geometry
  initial begin
    one_row_per_word :
    assert (ROWS >= 320)
    else $error("kb_rxsync: the gearbox completes at most one row per line word");
  end

  // rows toward the window
  no_row_while_clearing :
  assert property (win_clearing |-> !row_valid)
  else $error("kb_rxsync: row offered during the syndrome store clear");

  rows_only_in_lock :
  assert property (row_valid |-> rx_state == STATE_LOCK);

  row_held_until_taken :
  assert property (row_valid && !row_ready |=> flush || win_clearing || (row_valid && $stable(
      row_data
  ) && $stable(
      row_index
  ) && $stable(
      row_block0
  )))
  else $error("kb_rxsync: row withdrawn or changed before it was taken");

  // ingress buffer
  overflow_flushes :
  assert property (gear_push && fifo_full |=> flush)
  else $error("kb_rxsync: row lost to a full ingress buffer without a flush");

  overflow_only_in_lock :
  assert property (gear_push && fifo_full |-> rx_state == STATE_LOCK);

  overflow_is_rate :
  assert property (gear_push && fifo_full && rx_enable |=> flush_cause != `KB_CAUSE_DISABLE &&
                   (flush_cause <= `KB_CAUSE_RATE));

  // strobes
  marks_only_in_lock :
  assert property (mark_valid |-> rx_state == STATE_LOCK);

  flush_is_a_pulse :
  assert property (flush |=> !flush);

  flush_leaves_lock :
  assert property (flush |-> rx_state != STATE_LOCK);

  lock_event_enters_lock :
  assert property (lock_event |-> rx_state == STATE_LOCK && $past(rx_state) != STATE_LOCK);

  // row and block order since the last lock
  reg             moved_reg;
  reg [ROW_W-1:0] last_index_reg;
  reg [      1:0] marks_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      moved_reg <= 1'b0;
      last_index_reg <= LAST_ROW;
      marks_reg <= 2'd0;
    end else begin
      if (row_valid && row_ready) begin
        moved_reg <= 1'b1;
        last_index_reg <= row_index;
      end
      if (mark_valid && marks_reg != 2'd3) begin
        marks_reg <= marks_reg + 1'b1;
      end
    end
  end

  rows_in_order :
  assert property (row_valid && row_ready |->
                   row_index == ((last_index_reg == LAST_ROW) ? '0 : last_index_reg + 1'b1))
  else $error("kb_rxsync: row %0d after row %0d", row_index, last_index_reg);

  block0_first :
  assert property (row_valid && row_ready && !moved_reg |-> row_block0 && row_index == '0);

  block0_once :
  assert property (row_valid && row_ready && moved_reg && row_index == '0 |-> !row_block0);

  mark_blocks_count :
  assert property (mark_valid |-> mark_block == marks_reg);

endmodule

bind kb_rxsync kb_rxsync_chk #(
    .ROWS (ROWS),
    .ROW_W(ROW_W)
) u_kb_rxsync_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rx_enable   (rx_enable),
    .row_valid   (row_valid),
    .row_ready   (row_ready),
    .row_data    (row_data),
    .row_index   (row_index),
    .row_block0  (row_block0),
    .win_clearing(win_clearing),
    .mark_valid  (mark_valid),
    .mark_block  (mark_block),
    .flush       (flush),
    .flush_cause (flush_cause),
    .lock_event  (lock_event),
    .rx_state    (rx_state),
    .gear_push   (gear_push),
    .fifo_full   (fifo_full)
);
