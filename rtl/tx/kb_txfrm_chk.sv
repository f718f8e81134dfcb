module kb_txfrm_chk #(
    parameter ROWS        = 510,
    parameter PACE_LONG   = 975,
    parameter PACE_SHORT  = 974,
    parameter PACE_PERIOD = 5,
    parameter CREDITS     = 8,
    parameter CLIENT_W    = 256,
    parameter CREDIT_W    = 4,
    parameter ROW_W       = 9,
    parameter HEADER_LAG  = 12
) (
    input wire                clk,
    input wire                rst_n,
    input wire                tx_enable,
    input wire [CLIENT_W-1:0] s_axis_tdata,
    input wire                s_axis_tvalid,
    input wire                s_axis_tready,
    input wire                block_start,
    input wire                justify_start,
    input wire                busy,
    input wire                step_go,
    input wire                step_completes,
    input wire                step_underrun,
    input wire                fifo_empty,
    input wire [CREDIT_W-1:0] credit,
    input wire                info_credit,
    input wire                info_valid,
    input wire [   ROW_W-1:0] info_row,
    input wire                tx_underrun,
    input wire                tx_justify
);

  localparam INFO_W = ROWS - 32;
  localparam BLOCK_WORDS = (ROWS * INFO_W - 68) / CLIENT_W;

  default clocking cb @(posedge clk);
  endclocking

  // frame geometry
  initial begin
    geometry_words :
    assert ((ROWS * INFO_W - 68) % CLIENT_W == 0)
    else $error("kb_txfrm: a block must hold whole client words");
    geometry_row :
    assert (INFO_W >= CLIENT_W)
    else $error("kb_txfrm: a client word must fit in one row");
  end

  // client port
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  ready_low_when_disabled :
  assert property (disable iff (!rst_n) !tx_enable |-> !s_axis_tready);

  reg                waiting;
  reg [CLIENT_W-1:0] waiting_data;
  reg                enabled;
  always @(posedge clk) begin
    waiting      <= rst_n && s_axis_tvalid && !s_axis_tready;
    waiting_data <= s_axis_tdata;
    enabled      <= tx_enable;
  end

  client_holds_word :
  assert property (disable iff (!rst_n) waiting |-> s_axis_tvalid && s_axis_tdata == waiting_data)
  else $error("client withdrew or changed a word before it was taken");

  // framer
  block_starts_idle :
  assert property (disable iff (!rst_n) block_start |-> !busy)
  else $error("kb_txfrm: a block started before the previous one was framed");

  credit_in_range :
  assert property (disable iff (!rst_n) int'(credit) <= CREDITS);

  credit_returned_only_when_owed :
  assert property (disable iff (!rst_n || !tx_enable) info_credit |-> int'(credit) < CREDITS ||
                                                       (step_go && step_completes));

  credit_spent_only_when_held :
  assert property (disable iff (!rst_n) step_go && step_completes |-> credit != 0);

  fill_only_when_empty :
  assert property (disable iff (!rst_n) step_underrun |-> fifo_empty);

  steps_only_when_enabled :
  assert property (disable iff (!rst_n) !tx_enable |-> !block_start && !step_go);

  // a step of the last enabled cycle is still reported in the next one
  events_only_when_enabled :
  assert property (disable iff (!rst_n) !tx_enable && !enabled |-> !tx_underrun && !tx_justify);

  // a justified block is reported in the cycle after the line word with the
  // end of its header, which leaves HEADER_LAG or HEADER_LAG + 1 cycles after
  // the block start
  integer since_justify;
  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      since_justify <= 0;
    end else if (justify_start) begin
      since_justify <= 1;
    end else if (since_justify != 0 && since_justify <= HEADER_LAG + 2) begin
      since_justify <= since_justify + 1;
    end
  end

  justify_after_header :
  assert property (disable iff (!rst_n) tx_justify |->
                   since_justify == HEADER_LAG + 1 || since_justify == HEADER_LAG + 2)
  else $error("kb_txfrm: justified block reported %0d cycles after its start", since_justify);

  // block pacing and row order
  integer gap;
  integer phase;
  integer steps;
  integer next_row;
  reg paced;

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      gap      <= 0;
      phase    <= 0;
      steps    <= 0;
      next_row <= 0;
      paced    <= 1'b0;
    end else begin
      gap <= gap + 1;
      if (step_go) begin
        steps <= steps + 1;
      end
      if (block_start) begin
        gap   <= 1;
        paced <= 1'b1;
        steps <= step_go ? 1 : 0;
        phase <= (phase == PACE_PERIOD - 1) ? 0 : phase + 1;
        if (paced) begin
          block_interval :
          assert (gap == ((phase == 0) ? PACE_SHORT : PACE_LONG))
          else $error("kb_txfrm: block interval %0d in pacing phase %0d", gap, phase);
          block_steps :
          assert (steps == BLOCK_WORDS)
          else $error("kb_txfrm: %0d word steps in a block", steps);
        end
      end
      if (info_valid) begin
        row_order :
        assert (int'(info_row) == next_row)
        else $error("kb_txfrm: row %0d sent, %0d expected", info_row, next_row);
        next_row <= (next_row == ROWS - 1) ? 0 : next_row + 1;
      end
    end
  end

endmodule

bind kb_txfrm kb_txfrm_chk #(
    .ROWS       (ROWS),
    .PACE_LONG  (PACE_LONG),
    .PACE_SHORT (PACE_SHORT),
    .PACE_PERIOD(PACE_PERIOD),
    .CREDITS    (CREDITS),
    .CLIENT_W   (CLIENT_W),
    .CREDIT_W   (CREDIT_W),
    .ROW_W      (ROW_W),
    .HEADER_LAG (HEADER_LAG)
) u_kb_txfrm_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tx_enable     (tx_enable),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .block_start   (block_start),
    .justify_start (justify_start),
    .busy          (busy_reg),
    .step_go       (step_go),
    .step_completes(step_completes),
    .step_underrun (step_underrun),
    .fifo_empty    (fifo_empty),
    .credit        (credit_reg),
    .info_credit   (info_credit),
    .info_valid    (info_valid),
    .info_row      (info_row),
    .tx_underrun   (tx_underrun),
    .tx_justify    (tx_justify)
);
