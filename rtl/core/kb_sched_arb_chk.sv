`include "kb_defs.vh"

module kb_sched_arb_chk #(
    parameter CARRIERS  = `KB_CARRIERS,
    parameter LANES     = `KB_LANES,
    parameter INTERVAL  = `KB_INTERVAL,
    parameter FLOOR     = `KB_FLOOR,
    parameter COUNT_W   = 14,
    parameter CYCLE_W   = 10,
    parameter COST      = 1024,
    parameter DEBT      = 2048,
    parameter DEFICIT_W = 21,
    parameter REFILL_W  = 18
) (
    input wire clk,
    input wire rst_n,

    input wire [             CARRIERS-1:0] active,
    input wire [             CARRIERS-1:0] ranked,
    input wire [CARRIERS*`KB_WEIGHT_W-1:0] weight,
    input wire [       CARRIERS*LANES-1:0] work,
    input wire [       CARRIERS*LANES-1:0] head_valid,
    input wire [       CARRIERS*LANES-1:0] grant,
    input wire [       CARRIERS*LANES-1:0] floor_lane,
    input wire [       CARRIERS*LANES-1:0] deficit_lane,
    input wire [       CARRIERS*LANES-1:0] floor_grant,

    input wire [                 CYCLE_W-1:0] cycle_reg,
    input wire                                interval_start_reg,
    input wire [                CARRIERS-1:0] rotate_reg,
    input wire [       CARRIERS*CARRIERS-1:0] rotation_reg,
    input wire [        CARRIERS*COUNT_W-1:0] count_reg,
    input wire [        CARRIERS*COUNT_W-1:0] remaining_reg,
    input wire [          CARRIERS*LANES-1:0] grant_reg,
    input wire [CARRIERS*LANES*DEFICIT_W-1:0] deficit_reg,
    input wire [ CARRIERS*LANES*REFILL_W-1:0] refill_reg
);

  genvar c;
  genvar l;

  // Refill rule. The floor proof defines KB_FLOOR_PROOF and leaves this part out, because
  // its read_slang front end takes neither the open scale loop nor the implications.
`ifndef KB_FLOOR_PROOF
  localparam WEIGHT_W = `KB_WEIGHT_W;
  localparam integer DEBT_MIN = -DEBT;

  // own refill size per lane: the smallest power of two that brings the
  // eligible carriers' weights to one slot, 1 when they are all 0
  integer eligible_sum;
  integer scale[0:LANES-1];
  integer carrier;
  integer lane;
  reg [CARRIERS*LANES-1:0] backlog;
  reg [CARRIERS*LANES-1:0] eligible;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      eligible_sum = 0;
      for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
        backlog[carrier*LANES+lane]  = ranked[carrier] && work[carrier*LANES+lane];
        eligible[carrier*LANES+lane] = backlog[carrier*LANES+lane] && remaining_reg[carrier*COUNT_W+:COUNT_W] == 0;
        if (eligible[carrier*LANES+lane]) begin
          eligible_sum = eligible_sum + {{(32 - WEIGHT_W) {1'b0}}, weight[carrier*WEIGHT_W+:WEIGHT_W]};
        end
      end
      scale[lane] = 1;
      while (eligible_sum > 0 && eligible_sum * scale[lane] < COST) scale[lane] = scale[lane] * 2;
    end
  end

  // the state of the previous cycle
  reg [CARRIERS*LANES-1:0] backlog_reg;
  reg [CARRIERS*LANES-1:0] eligible_reg;
  integer scale_reg[0:LANES-1];
  reg [CARRIERS*WEIGHT_W-1:0] weight_reg;

  always @(posedge clk) begin
    backlog_reg  <= backlog;
    eligible_reg <= eligible;
    weight_reg   <= weight;
    for (lane = 0; lane < LANES; lane = lane + 1) scale_reg[lane] <= scale[lane];
  end

  // a refill is due in a lane when every carrier eligible there in the
  // previous cycle holds a deficit of zero or less
  reg [LANES-1:0] refill_due;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      refill_due[lane] = 1'b0;
      for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
        if (eligible_reg[carrier*LANES+lane]) refill_due[lane] = 1'b1;
      end
      for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
        if (eligible_reg[carrier*LANES+lane]
            && $signed(deficit_reg[(carrier*LANES+lane)*DEFICIT_W+:DEFICIT_W]) > 0) begin
          refill_due[lane] = 1'b0;
        end
      end
    end
  end

  // checks start once the registered copies hold a cycle after reset
  reg started_reg;

  always @(posedge clk) begin
    started_reg <= rst_n;
  end

  // own interval count; grants of the second-last cycle close the floor
  integer own_cycle_reg;

  always @(posedge clk) begin
    if (!rst_n) own_cycle_reg <= 0;
    else own_cycle_reg <= (own_cycle_reg == INTERVAL - 1) ? 0 : own_cycle_reg + 1;
  end

  wire interval_last = (own_cycle_reg == INTERVAL - 2);

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
      wire [WEIGHT_W-1:0] weight_then = weight_reg[c*WEIGHT_W+:WEIGHT_W];
      wire [WEIGHT_W-1:0] weight_now = weight[c*WEIGHT_W+:WEIGHT_W];
      integer floor_grants;
      integer position;
      reg short_of_floor;

      always @(*) begin
        floor_grants = 0;
        for (position = 0; position < LANES; position = position + 1) begin
          floor_grants = floor_grants + (grant[c*LANES+position] && floor_lane[c*LANES+position]);
        end
        short_of_floor = interval_last && {{(32 - COUNT_W) {1'b0}}, remaining_reg[c*COUNT_W+:COUNT_W]} > floor_grants;
      end

      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        localparam INDEX = c * LANES + l;
        wire signed [DEFICIT_W-1:0] deficit_bits = deficit_reg[INDEX*DEFICIT_W+:DEFICIT_W];
        wire signed [31:0] deficit = {{(32 - DEFICIT_W) {deficit_bits[DEFICIT_W-1]}}, deficit_bits};
        wire signed [31:0] refill_seen = {{(32 - REFILL_W) {1'b0}}, refill_reg[INDEX*REFILL_W+:REFILL_W]};
        integer refill;
        integer cap;
        integer added;
        integer expected;
        integer charged;
        reg owed;

        always @(*) begin
          refill = scale_reg[l] * weight_then;
          cap = CARRIERS * refill;
          added = 0;
          if (refill_due[l] && backlog_reg[INDEX] && deficit < cap) begin
            added = (cap - deficit < refill) ? cap - deficit : refill;
          end
          owed = weight_now != 0 && deficit + added > 0;

          // a carrier without credit holds its lane deficits
          expected = deficit;
          if (ranked[c]) begin
            expected = deficit + added - ((grant[INDEX] && !floor_lane[INDEX]) ? COST : 0);
            if (expected < DEBT_MIN) expected = DEBT_MIN;
          end
          charged = expected;
          if (short_of_floor && expected > 0) expected = 0;
          if (weight_now == 0 || weight_now != weight_then || !active[c] || (ranked[c] && !backlog[INDEX])) begin
            expected = 0;
          end
        end

        // registered copies, so that no sampled-value function sits inside the
        // generate loop
        integer expected_reg;
        integer bound_reg;
        integer refill_reg_copy;
        reg zero_weight_reg;
        reg short_reg;
        reg idle_reg;
        reg eligible_due_reg;

        always @(posedge clk) begin
          expected_reg     <= expected;
          bound_reg        <= (deficit > cap) ? deficit : cap;
          refill_reg_copy  <= refill;
          zero_weight_reg  <= weight_now == 0;
          short_reg        <= short_of_floor;
          idle_reg         <= ranked[c] && !backlog[INDEX];
          eligible_due_reg <= refill_due[l] && eligible_reg[INDEX];
        end

        // the refill is the weight times M of the lane's eligible carriers
        a_refill_scale :
        assert property (@(posedge clk) disable iff (!rst_n || !started_reg) refill_seen == refill);

        a_deficit_next :
        assert property (@(posedge clk) disable iff (!rst_n || !started_reg) deficit == expected_reg);

        // The stated bound: at most two slots of debt, no refill above
        // CARRIERS refills, and an eligible carrier holds at most one refill
        // after a refill falls due.
        a_deficit_debt :
        assert property (@(posedge clk) disable iff (!rst_n) deficit >= DEBT_MIN);

        a_refill_cap :
        assert property (@(posedge clk) disable iff (!rst_n || !started_reg) deficit <= bound_reg);

        a_refill_eligible :
        assert property (@(posedge clk) disable iff (!rst_n || !started_reg)
            eligible_due_reg |-> deficit <= refill_reg_copy);

        // a carrier of weight 0 owes and is owed nothing
        a_deficit_weight_zero :
        assert property (@(posedge clk) disable iff (!rst_n || !started_reg) zero_weight_reg |-> deficit == 0);

        // no positive deficit enters an interval after one that ended short of the floor
        a_deficit_short_floor :
        assert property (@(posedge clk) disable iff (!rst_n || !started_reg) short_reg |-> deficit <= 0);

        // a ranked carrier without work in the lane starts it again from zero
        a_deficit_idle_lane :
        assert property (@(posedge clk) disable iff (!rst_n || !started_reg) idle_reg |-> deficit == 0);

        // the deficit group of the lane: a held candidate outside the floor
        // group, a nonzero weight and a deficit positive with this cycle's refill
        a_deficit_lanes :
        assert property (@(posedge clk) disable iff (!rst_n || !started_reg)
            deficit_lane[INDEX] == (head_valid[INDEX] && !floor_lane[INDEX] && owed));

        cov_refill_capped :
        cover property (@(posedge clk) disable iff (!rst_n)
            refill_due[l] && backlog_reg[INDEX] && deficit < cap && cap - deficit < refill);

        cov_deficit_clipped :
        cover property (@(posedge clk) disable iff (!rst_n) active[c] && short_of_floor && charged > 0);

        cov_weight_restart :
        cover property (@(posedge clk) disable iff (!rst_n || !started_reg)
            active[c] && weight_now != 0 && weight_now != weight_then && deficit != 0);

        cov_deficit_grant :
        cover property (@(posedge clk) disable iff (!rst_n) grant[INDEX] && deficit_lane[INDEX]);

        cov_deficit_debt :
        cover property (@(posedge clk) disable iff (!rst_n) deficit < -COST);
      end
    end
  endgenerate
`endif

  // Interval accounting. These are clocked assertions of one expression, so that the floor
  // proof reads them as they are, and its induction needs them.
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

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_interval
      reg [COUNT_W-1:0] issued;
      reg [COUNT_W-1:0] floor_granted;
      integer position;

      always @(*) begin
        issued = {COUNT_W{1'b0}};
        floor_granted = {COUNT_W{1'b0}};
        for (position = 0; position < LANES; position = position + 1) begin
          issued = issued + {{(COUNT_W - 1) {1'b0}}, grant_reg[c*LANES+position]};
          floor_granted = floor_granted
              + {{(COUNT_W - 1) {1'b0}}, grant[c*LANES+position] & floor_lane[c*LANES+position]};
        end
      end

      wire [31:0] count = {{(32 - COUNT_W) {1'b0}}, count_reg[c*COUNT_W+:COUNT_W]};
      wire [31:0] remaining = {{(32 - COUNT_W) {1'b0}}, remaining_reg[c*COUNT_W+:COUNT_W]};
      wire [31:0] cycle = {{(32 - CYCLE_W) {1'b0}}, cycle_reg};
      wire [31:0] lanes = LANES;
      wire [31:0] floor_value = FLOOR;

      a_remaining_range :
      assert property (@(posedge clk) !rst_n || remaining <= floor_value);

      // the floor grants formed apart for the floor count are the granted floor lanes
      a_floor_grant_formed :
      assert property (@(posedge clk) !rst_n
          || floor_grant[c*LANES+:LANES] == (grant[c*LANES+:LANES] & floor_lane[c*LANES+:LANES]));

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
    .CARRIERS (CARRIERS),
    .LANES    (LANES),
    .INTERVAL (INTERVAL),
    .FLOOR    (FLOOR),
    .COUNT_W  (COUNT_W),
    .CYCLE_W  (CYCLE_W),
    .COST     (COST),
    .DEBT     (DEBT),
    .DEFICIT_W(DEFICIT_W),
    .REFILL_W (REFILL_W)
) u_kb_sched_arb_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .active            (active),
    .ranked            (ranked),
    .weight            (weight),
    .work              (work),
    .head_valid        (head_valid),
    .grant             (grant),
    .floor_lane        (floor_lane),
    .deficit_lane      (deficit_lane),
    .floor_grant       (floor_grant),
    .cycle_reg         (cycle_reg),
    .interval_start_reg(interval_start_reg),
    .rotate_reg        (rotate_reg),
    .rotation_reg      (rotation_reg),
    .count_reg         (count_reg),
    .remaining_reg     (remaining_reg),
    .grant_reg         (grant_reg),
    .deficit_reg       (deficit_reg),
    .refill_reg        (refill_reg)
);
