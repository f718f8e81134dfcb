`include "kb_defs.vh"

module kb_stat #(
    parameter CARRIERS         = `KB_CARRIERS,
    parameter LANES            = `KB_LANES,
    parameter ROWS             = `KB_ROWS,
    parameter INTERVAL         = `KB_INTERVAL,
    parameter COUNTER_W        = 32,
    parameter SLOTS_W          = 48,
    // derived widths
    parameter ROW_COUNT_W      = $clog2(ROWS + 1),
    parameter LANE_COUNT_W     = $clog2(LANES + 1),
    parameter INTERVAL_COUNT_W = $clog2(LANES * INTERVAL + 1)
) (
    input wire clk,
    input wire rst_n,

    input wire snap,
    input wire snap_clear,

    // increments of one cycle, carrier c in slice c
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
    input wire [             CARRIERS-1:0] lock_loss,

    // slots of the interval that has just ended
    input wire                                 interval_start,
    input wire [CARRIERS*INTERVAL_COUNT_W-1:0] interval_slots,
    input wire [                 CARRIERS-1:0] interval_active,

    // snapshot values
    output wire [     CARRIERS*COUNTER_W-1:0] snap_corr_ones,
    output wire [     CARRIERS*COUNTER_W-1:0] snap_corr_zeros,
    output wire [     CARRIERS*COUNTER_W-1:0] snap_uncorr,
    output wire [     CARRIERS*COUNTER_W-1:0] snap_nonzero,
    output wire [       CARRIERS*SLOTS_W-1:0] snap_slots,
    output wire [CARRIERS*`KB_APB_DATA_W-1:0] snap_slots_min,
    output wire [     CARRIERS*COUNTER_W-1:0] snap_blocks,
    output wire [     CARRIERS*COUNTER_W-1:0] snap_priming,
    output wire [     CARRIERS*COUNTER_W-1:0] snap_client_drop,
    output wire [     CARRIERS*COUNTER_W-1:0] snap_tx_underrun,
    output wire [     CARRIERS*COUNTER_W-1:0] snap_tx_justify,
    output wire [     CARRIERS*COUNTER_W-1:0] snap_lock_loss
);

  localparam DATA_W = `KB_APB_DATA_W;
  localparam SLOTS_LOW_W = SLOTS_W / 2;

  genvar c;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier

      // event counters
      kb_stat_counter #(
          .WIDTH(COUNTER_W),
          .INC_W(ROW_COUNT_W)
      ) u_corr_ones (
          .clk       (clk),
          .rst_n     (rst_n),
          .snap      (snap),
          .snap_clear(snap_clear),
          .increment (corr_ones[c*ROW_COUNT_W+:ROW_COUNT_W]),
          .value     (snap_corr_ones[c*COUNTER_W+:COUNTER_W])
      );

      kb_stat_counter #(
          .WIDTH(COUNTER_W),
          .INC_W(ROW_COUNT_W)
      ) u_corr_zeros (
          .clk       (clk),
          .rst_n     (rst_n),
          .snap      (snap),
          .snap_clear(snap_clear),
          .increment (corr_zeros[c*ROW_COUNT_W+:ROW_COUNT_W]),
          .value     (snap_corr_zeros[c*COUNTER_W+:COUNTER_W])
      );

      kb_stat_counter #(
          .WIDTH(COUNTER_W),
          .INC_W(LANE_COUNT_W)
      ) u_uncorr (
          .clk       (clk),
          .rst_n     (rst_n),
          .snap      (snap),
          .snap_clear(snap_clear),
          .increment (rejected[c*LANE_COUNT_W+:LANE_COUNT_W]),
          .value     (snap_uncorr[c*COUNTER_W+:COUNTER_W])
      );

      kb_stat_counter #(
          .WIDTH(COUNTER_W),
          .INC_W(ROW_COUNT_W)
      ) u_nonzero (
          .clk       (clk),
          .rst_n     (rst_n),
          .snap      (snap),
          .snap_clear(snap_clear),
          .increment (leave_nonzero[c*ROW_COUNT_W+:ROW_COUNT_W]),
          .value     (snap_nonzero[c*COUNTER_W+:COUNTER_W])
      );

      kb_stat_counter #(
          .WIDTH(SLOTS_W),
          .INC_W(LANE_COUNT_W),
          .LOW_W(SLOTS_LOW_W)
      ) u_slots (
          .clk       (clk),
          .rst_n     (rst_n),
          .snap      (snap),
          .snap_clear(snap_clear),
          .increment (slots_used[c*LANE_COUNT_W+:LANE_COUNT_W]),
          .value     (snap_slots[c*SLOTS_W+:SLOTS_W])
      );

      kb_stat_counter #(
          .WIDTH(COUNTER_W),
          .INC_W(1)
      ) u_blocks (
          .clk       (clk),
          .rst_n     (rst_n),
          .snap      (snap),
          .snap_clear(snap_clear),
          .increment (block_delivered[c]),
          .value     (snap_blocks[c*COUNTER_W+:COUNTER_W])
      );

      kb_stat_counter #(
          .WIDTH(COUNTER_W),
          .INC_W(1)
      ) u_priming (
          .clk       (clk),
          .rst_n     (rst_n),
          .snap      (snap),
          .snap_clear(snap_clear),
          .increment (block_priming[c]),
          .value     (snap_priming[c*COUNTER_W+:COUNTER_W])
      );

      kb_stat_counter #(
          .WIDTH(COUNTER_W),
          .INC_W(2)
      ) u_client_drop (
          .clk       (clk),
          .rst_n     (rst_n),
          .snap      (snap),
          .snap_clear(snap_clear),
          .increment (client_drop[c*2+:2]),
          .value     (snap_client_drop[c*COUNTER_W+:COUNTER_W])
      );

      kb_stat_counter #(
          .WIDTH(COUNTER_W),
          .INC_W(1)
      ) u_tx_underrun (
          .clk       (clk),
          .rst_n     (rst_n),
          .snap      (snap),
          .snap_clear(snap_clear),
          .increment (tx_underrun[c]),
          .value     (snap_tx_underrun[c*COUNTER_W+:COUNTER_W])
      );

      kb_stat_counter #(
          .WIDTH(COUNTER_W),
          .INC_W(1)
      ) u_tx_justify (
          .clk       (clk),
          .rst_n     (rst_n),
          .snap      (snap),
          .snap_clear(snap_clear),
          .increment (tx_justify[c]),
          .value     (snap_tx_justify[c*COUNTER_W+:COUNTER_W])
      );

      kb_stat_counter #(
          .WIDTH(COUNTER_W),
          .INC_W(1)
      ) u_lock_loss (
          .clk       (clk),
          .rst_n     (rst_n),
          .snap      (snap),
          .snap_clear(snap_clear),
          .increment (lock_loss[c]),
          .value     (snap_lock_loss[c*COUNTER_W+:COUNTER_W])
      );

      // fewest slots in a completed interval, empty until the first one
      wire [INTERVAL_COUNT_W-1:0] slots = interval_slots[c*INTERVAL_COUNT_W+:INTERVAL_COUNT_W];
      wire completed = interval_start & interval_active[c];

      reg [INTERVAL_COUNT_W-1:0] min_reg;
      reg min_valid_reg;
      reg [INTERVAL_COUNT_W-1:0] min_next;
      reg min_valid_next;
      reg [INTERVAL_COUNT_W-1:0] snap_min_reg;
      reg snap_min_valid_reg;
      reg [DATA_W-1:0] snap_min_word;

      always @(*) begin
        min_next = min_reg;
        min_valid_next = min_valid_reg;
        if (completed && (!min_valid_reg || slots < min_reg)) begin
          min_next = slots;
          min_valid_next = 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          min_reg       <= {INTERVAL_COUNT_W{1'b0}};
          min_valid_reg <= 1'b0;
        end else if (snap && snap_clear) begin
          min_valid_reg <= 1'b0;
        end else begin
          min_reg       <= min_next;
          min_valid_reg <= min_valid_next;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          snap_min_reg       <= {INTERVAL_COUNT_W{1'b0}};
          snap_min_valid_reg <= 1'b0;
        end else if (snap) begin
          snap_min_reg       <= min_next;
          snap_min_valid_reg <= min_valid_next;
        end
      end

      always @(*) begin
        snap_min_word = {DATA_W{1'b1}};
        if (snap_min_valid_reg) begin
          snap_min_word = {DATA_W{1'b0}};
          snap_min_word[INTERVAL_COUNT_W-1:0] = snap_min_reg;
        end
      end

      assign snap_slots_min[c*DATA_W+:DATA_W] = snap_min_word;
    end
  endgenerate

endmodule
