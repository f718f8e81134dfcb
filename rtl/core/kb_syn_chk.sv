`include "kb_defs.vh"

module kb_syn_chk #(
    parameter ROWS = `KB_ROWS
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                 row_valid,
    input wire                 row_ready,
    input wire [`KB_ROW_W-1:0] row_index,
    input wire                 row_block0,

    input wire                 syn_valid,
    input wire [`KB_ROW_W-1:0] syn_row,
    input wire                 syn_last,

    input wire s1_valid_reg,
    input wire s1_block0_reg,
    input wire previous_full
);

  localparam ROW_W = `KB_ROW_W;
  localparam integer LAST_ROW_VALUE = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_VALUE[ROW_W-1:0];
  localparam LATENCY = 3;

  wire             row_move = row_valid & row_ready;

  // row order seen since the last flush
  reg              started_reg;
  reg  [ROW_W-1:0] next_index_reg;
  reg              next_block0_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      started_reg     <= 1'b0;
      next_index_reg  <= {ROW_W{1'b0}};
      next_block0_reg <= 1'b1;
    end else if (row_move) begin
      started_reg <= 1'b1;
      if (row_index == LAST_ROW) begin
        next_index_reg  <= {ROW_W{1'b0}};
        next_block0_reg <= 1'b0;
      end else begin
        next_index_reg  <= row_index + 1'b1;
        next_block0_reg <= row_block0;
      end
    end
  end

  // expected delta timing
  reg     [LATENCY-1:0] expect_valid_reg;
  reg     [  ROW_W-1:0] expect_row_reg   [0:LATENCY-1];
  integer               stage;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      expect_valid_reg <= {LATENCY{1'b0}};
    end else begin
      expect_valid_reg <= {expect_valid_reg[LATENCY-2:0], row_move & ~row_block0};
    end
    expect_row_reg[0] <= row_index;
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      expect_row_reg[stage] <= expect_row_reg[stage-1];
    end
  end

  // input order
  a_first_row_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      row_move && !started_reg |-> row_index == {ROW_W{1'b0}} && row_block0);

  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      row_move && started_reg |-> row_index == next_index_reg && row_block0 == next_block0_reg);

  a_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) row_move |-> row_index <= LAST_ROW);

  // a set row never meets an incomplete column bank
  a_previous_block_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid_reg && !s1_block0_reg |-> previous_full);

  // outputs
  a_delta_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_valid == (expect_valid_reg[LATENCY-1] && !flush));

  a_delta_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_valid |-> syn_row == expect_row_reg[LATENCY-1]);

  a_last_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_last == (syn_valid && syn_row == LAST_ROW));

  a_no_delta_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !syn_valid);

endmodule

bind kb_syn kb_syn_chk #(
    .ROWS(ROWS)
) u_kb_syn_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .row_valid(row_valid),
    .row_ready(row_ready),
    .row_index(row_index),
    .row_block0(row_block0),
    .syn_valid(syn_valid),
    .syn_row(syn_row),
    .syn_last(syn_last),
    .s1_valid_reg(s1_valid_reg),
    .s1_block0_reg(s1_block0_reg),
    .previous_full(previous_full)
);
