`include "kb_defs.vh"

// Invariants of the interval accounting, written as clocked assertions of one expression so
// that the floor proof reads them as they are. The induction of make formal-sched needs them.
module kb_sched_arb_chk #(
    parameter CARRIERS = `KB_CARRIERS,
    parameter LANES    = `KB_LANES,
    parameter INTERVAL = `KB_INTERVAL,
    parameter FLOOR    = `KB_FLOOR,
    parameter COUNT_W  = 14,
    parameter CYCLE_W  = 10
) (
    input wire clk,
    input wire rst_n,

    input wire [          CYCLE_W-1:0] cycle_reg,
    input wire                         interval_start_reg,
    input wire [         CARRIERS-1:0] rotate_reg,
    input wire [CARRIERS*CARRIERS-1:0] rotation_reg,
    input wire [ CARRIERS*COUNT_W-1:0] count_reg,
    input wire [ CARRIERS*COUNT_W-1:0] remaining_reg,
    input wire [   CARRIERS*LANES-1:0] grant,
    input wire [   CARRIERS*LANES-1:0] grant_reg,
    input wire [   CARRIERS*LANES-1:0] floor_lane
);

  localparam integer INTERVAL_END_VALUE = INTERVAL - 1;
  localparam [CYCLE_W-1:0] INTERVAL_END = INTERVAL_END_VALUE[CYCLE_W-1:0];
  localparam [CARRIERS-1:0] FIRST_ROTATE = {{(CARRIERS - 1) {1'b0}}, 1'b1};

  // the first cycle after reset, before the ranking registers hold a formed order
  reg settled_reg;

  always @(posedge clk) begin
    settled_reg <= rst_n;
  end

  // pairwise floor order formed from the rotation start of the previous cycle, whose bit 0
  // never decides an order
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CARRIERS-1:0] previous_rotate = {rotate_reg[0], rotate_reg[CARRIERS-1:1]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CARRIERS*CARRIERS-1:0] order;

  genvar first;
  genvar second;
  generate
    for (first = 0; first < CARRIERS; first = first + 1) begin : g_first
      for (second = 0; second < CARRIERS; second = second + 1) begin : g_second
        if (first == second) begin : g_self
          assign order[first*CARRIERS+second] = 1'b0;
        end else begin : g_pair
          localparam LOW = (first < second) ? first : second;
          localparam HIGH = (first < second) ? second : first;
          wire low_first = ~|previous_rotate[HIGH:LOW+1];
          assign order[first*CARRIERS+second] = (first < second) ? low_first : ~low_first;
        end
      end
    end
  endgenerate

  a_cycle_range :
  assert property (@(posedge clk) !rst_n || cycle_reg <= INTERVAL_END);

  a_rotate_one_hot :
  assert property (@(posedge clk) !rst_n
      || (rotate_reg != {CARRIERS{1'b0}} && (rotate_reg & (rotate_reg - 1'b1)) == {CARRIERS{1'b0}}));

  a_settled :
  assert property (@(posedge clk) !rst_n || settled_reg
      || (cycle_reg == {CYCLE_W{1'b0}} && rotate_reg == FIRST_ROTATE));

  a_interval_start :
  assert property (@(posedge clk) !rst_n
      || interval_start_reg == (settled_reg && cycle_reg == {CYCLE_W{1'b0}}));

  a_rotation_formed :
  assert property (@(posedge clk) !rst_n || !settled_reg || rotation_reg == order);

  // the rotation and the interval keep their phase when the interval is a whole number of turns
  if (INTERVAL % CARRIERS == 0) begin : g_phase
    wire [31:0] turn = {{(32 - CYCLE_W) {1'b0}}, cycle_reg} % CARRIERS;

    a_rotate_phase :
    assert property (@(posedge clk) !rst_n || rotate_reg == (FIRST_ROTATE << turn));
  end

  genvar c;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
      reg [COUNT_W-1:0] issued;
      reg [COUNT_W-1:0] floor_granted;
      integer lane;

      always @(*) begin
        issued = {COUNT_W{1'b0}};
        floor_granted = {COUNT_W{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          issued = issued + {{(COUNT_W - 1) {1'b0}}, grant_reg[c*LANES+lane]};
          floor_granted = floor_granted
              + {{(COUNT_W - 1) {1'b0}}, grant[c*LANES+lane] & floor_lane[c*LANES+lane]};
        end
      end

      wire [31:0] count = {{(32 - COUNT_W) {1'b0}}, count_reg[c*COUNT_W+:COUNT_W]};
      wire [31:0] remaining = {{(32 - COUNT_W) {1'b0}}, remaining_reg[c*COUNT_W+:COUNT_W]};
      wire [31:0] cycle = {{(32 - CYCLE_W) {1'b0}}, cycle_reg};
      wire [31:0] lanes = LANES;
      wire [31:0] floor_value = FLOOR;

      a_remaining_range :
      assert property (@(posedge clk) !rst_n || remaining <= floor_value);

      a_floor_grants_left :
      assert property (@(posedge clk) !rst_n || floor_granted <= remaining_reg[c*COUNT_W+:COUNT_W]);

      // at most one cycle of slots per cycle of the interval
      a_count_range :
      assert property (@(posedge clk) !rst_n || count <= lanes * cycle);

      // every floor grant of the interval is counted, the last decision in the issue register
      a_floor_counted :
      assert property (@(posedge clk) !rst_n || cycle_reg == INTERVAL_END
          || count + {{(32 - COUNT_W) {1'b0}}, issued} + remaining >= floor_value);
    end
  endgenerate

endmodule

bind kb_sched_arb kb_sched_arb_chk #(
    .CARRIERS(CARRIERS),
    .LANES   (LANES),
    .INTERVAL(INTERVAL),
    .FLOOR   (FLOOR),
    .COUNT_W (COUNT_W),
    .CYCLE_W (CYCLE_W)
) u_kb_sched_arb_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cycle_reg         (cycle_reg),
    .interval_start_reg(interval_start_reg),
    .rotate_reg        (rotate_reg),
    .rotation_reg      (rotation_reg),
    .count_reg         (count_reg),
    .remaining_reg     (remaining_reg),
    .grant             (grant),
    .grant_reg         (grant_reg),
    .floor_lane        (floor_lane)
);
