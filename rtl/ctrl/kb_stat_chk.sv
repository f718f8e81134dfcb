`include "kb_defs.vh"

module kb_stat_chk #(
    parameter CARRIERS         = `KB_CARRIERS,
    parameter LANES            = `KB_LANES,
    parameter ROWS             = `KB_ROWS,
    parameter INTERVAL         = `KB_INTERVAL,
    parameter ROW_COUNT_W      = $clog2(ROWS + 1),
    parameter LANE_COUNT_W     = $clog2(LANES + 1),
    parameter INTERVAL_COUNT_W = $clog2(LANES * INTERVAL + 1)
) (
    input wire clk,
    input wire rst_n,

    input wire snap,
    input wire snap_clear,

    input wire [ CARRIERS*ROW_COUNT_W-1:0] corr_ones,
    input wire [ CARRIERS*ROW_COUNT_W-1:0] corr_zeros,
    input wire [CARRIERS*LANE_COUNT_W-1:0] rejected,
    input wire [ CARRIERS*ROW_COUNT_W-1:0] leave_nonzero,
    input wire [CARRIERS*LANE_COUNT_W-1:0] slots_used,

    input wire                                 interval_start,
    input wire [CARRIERS*INTERVAL_COUNT_W-1:0] interval_slots,
    input wire [                 CARRIERS-1:0] interval_active,

    input wire [CARRIERS*`KB_APB_DATA_W-1:0] snap_slots_min
);

  localparam DATA_W = `KB_APB_DATA_W;
  localparam [ROW_COUNT_W-1:0] ROW_LIMIT = ROWS[ROW_COUNT_W-1:0];
  localparam [LANE_COUNT_W-1:0] LANE_LIMIT = LANES[LANE_COUNT_W-1:0];
  localparam integer INTERVAL_LIMIT_VALUE = LANES * INTERVAL;
  localparam [INTERVAL_COUNT_W-1:0] INTERVAL_LIMIT = INTERVAL_LIMIT_VALUE[INTERVAL_COUNT_W-1:0];

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the minimum restarts only when a snapshot clears it
  reg cleared_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cleared_reg <= 1'b1;
    end else if (snap) begin
      cleared_reg <= snap_clear;
    end
  end

  genvar c;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
      wire [DATA_W-1:0] slots_min = snap_slots_min[c*DATA_W+:DATA_W];

      // increments within their sources' limits
      ones_in_range :
      assert property (corr_ones[c*ROW_COUNT_W+:ROW_COUNT_W] <= ROW_LIMIT);

      zeros_in_range :
      assert property (corr_zeros[c*ROW_COUNT_W+:ROW_COUNT_W] <= ROW_LIMIT);

      nonzero_in_range :
      assert property (leave_nonzero[c*ROW_COUNT_W+:ROW_COUNT_W] <= ROW_LIMIT);

      rejected_in_range :
      assert property (rejected[c*LANE_COUNT_W+:LANE_COUNT_W] <= LANE_LIMIT);

      slots_in_range :
      assert property (slots_used[c*LANE_COUNT_W+:LANE_COUNT_W] <= LANE_LIMIT);

      interval_in_range :
      assert property (interval_start |->
                       interval_slots[c*INTERVAL_COUNT_W+:INTERVAL_COUNT_W] <= INTERVAL_LIMIT);

      // own minimum, all ones while empty
      wire [DATA_W-1:0] slots = {
        {(DATA_W - INTERVAL_COUNT_W) {1'b0}}, interval_slots[c*INTERVAL_COUNT_W+:INTERVAL_COUNT_W]
      };
      reg [DATA_W-1:0] min_reg;
      wire [DATA_W-1:0] min_next = (interval_start && interval_active[c] && slots < min_reg) ?
          slots : min_reg;

      always @(posedge clk) begin
        if (!rst_n || (snap && snap_clear)) begin
          min_reg <= {DATA_W{1'b1}};
        end else begin
          min_reg <= min_next;
        end
      end

      // registered copies, see kb_regs_chk for the reason
      reg snap_q;
      reg rise_checked_q;
      reg [DATA_W-1:0] min_next_q;
      reg [DATA_W-1:0] slots_min_q;

      always @(posedge clk) begin
        snap_q         <= snap;
        rise_checked_q <= snap && !cleared_reg;
        min_next_q     <= min_next;
        slots_min_q    <= slots_min;
      end

      slots_min_is_minimum :
      assert property (snap_q |-> slots_min == min_next_q);

      slots_min_moves_at_snap :
      assert property (!snap_q |-> slots_min == slots_min_q);

      slots_min_never_rises :
      assert property (rise_checked_q |-> slots_min <= slots_min_q);

      slots_min_empty_or_slots :
      assert property (slots_min == {DATA_W{1'b1}} || slots_min <= INTERVAL_LIMIT_VALUE);
    end
  endgenerate

endmodule

// a second checker for the counter module shares this file
/* verilator lint_off DECLFILENAME */
module kb_stat_counter_chk #(
    parameter WIDTH = 32,
    parameter INC_W = 1
) (
    input wire clk,
    input wire rst_n,

    input wire             snap,
    input wire             snap_clear,
    input wire [INC_W-1:0] increment,
    input wire [WIDTH-1:0] value
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // own count at the full width, one adder
  reg [WIDTH-1:0] count_reg;
  reg [WIDTH-1:0] increment_wide;

  always @(*) begin
    increment_wide = {WIDTH{1'b0}};
    increment_wide[INC_W-1:0] = increment;
  end

  wire [WIDTH-1:0] count_next = count_reg + increment_wide;

  always @(posedge clk) begin
    if (!rst_n || (snap && snap_clear)) begin
      count_reg <= {WIDTH{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  snapshot_is_count :
  assert property (snap |=> value == $past(count_next));

  snapshot_holds :
  assert property (!snap |=> $stable(value));

endmodule
/* verilator lint_on DECLFILENAME */

bind kb_stat kb_stat_chk #(
    .CARRIERS        (CARRIERS),
    .LANES           (LANES),
    .ROWS            (ROWS),
    .INTERVAL        (INTERVAL),
    .ROW_COUNT_W     (ROW_COUNT_W),
    .LANE_COUNT_W    (LANE_COUNT_W),
    .INTERVAL_COUNT_W(INTERVAL_COUNT_W)
) u_kb_stat_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .snap           (snap),
    .snap_clear     (snap_clear),
    .corr_ones      (corr_ones),
    .corr_zeros     (corr_zeros),
    .rejected       (rejected),
    .leave_nonzero  (leave_nonzero),
    .slots_used     (slots_used),
    .interval_start (interval_start),
    .interval_slots (interval_slots),
    .interval_active(interval_active),
    .snap_slots_min (snap_slots_min)
);

bind kb_stat_counter kb_stat_counter_chk #(
    .WIDTH(WIDTH),
    .INC_W(INC_W)
) u_kb_stat_counter_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .snap      (snap),
    .snap_clear(snap_clear),
    .increment (increment),
    .value     (value)
);
