`include "kb_defs.vh"

module kb_sched_arb_chk #(
    parameter CARRIERS  = `KB_CARRIERS,
    parameter LANES     = `KB_LANES,
    parameter INTERVAL  = `KB_INTERVAL,
    parameter COUNT_W   = 14,
    parameter DEFICIT_W = `KB_DEFICIT_W,
    parameter SUM_W     = DEFICIT_W + 2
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

    input wire [   CARRIERS*COUNT_W-1:0] remaining_reg,
    input wire [ CARRIERS*DEFICIT_W-1:0] deficit_reg,
    input wire [     CARRIERS*SUM_W-1:0] refill_reg
);

  localparam WEIGHT_W = `KB_WEIGHT_W;
  localparam integer DEFICIT_MAX = (1 << (DEFICIT_W - 1)) - 1;
  localparam integer DEFICIT_MIN = -(1 << (DEFICIT_W - 1));

  // own refill size: the smallest power of two that brings the eligible
  // carriers' weights to one cycle of slots, 1 when they are all 0
  integer eligible_sum;
  integer scale;
  integer carrier;
  reg [CARRIERS-1:0] backlog;
  reg [CARRIERS-1:0] eligible;

  always @(*) begin
    eligible_sum = 0;
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      backlog[carrier]  = ranked[carrier] && |work[carrier*LANES+:LANES];
      eligible[carrier] = backlog[carrier] && remaining_reg[carrier*COUNT_W+:COUNT_W] == 0;
      if (eligible[carrier]) begin
        eligible_sum = eligible_sum + {{(32 - WEIGHT_W) {1'b0}}, weight[carrier*WEIGHT_W+:WEIGHT_W]};
      end
    end
    scale = 1;
    while (eligible_sum > 0 && eligible_sum * scale < LANES) scale = scale * 2;
  end

  // the state of the previous cycle, and the spare slots of the grants two
  // cycles back
  reg [CARRIERS-1:0] backlog_reg;
  reg [CARRIERS-1:0] eligible_reg;
  integer scale_reg;
  reg [CARRIERS*WEIGHT_W-1:0] weight_reg;
  integer spare_now[0:CARRIERS-1];
  integer spare_reg[0:CARRIERS-1];
  integer spare_old_reg[0:CARRIERS-1];
  integer lane;

  always @(*) begin
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      spare_now[carrier] = 0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        spare_now[carrier] = spare_now[carrier]
            + (grant[carrier*LANES+lane] && !floor_lane[carrier*LANES+lane]);
      end
    end
  end

  always @(posedge clk) begin
    backlog_reg  <= backlog;
    eligible_reg <= eligible;
    scale_reg    <= scale;
    weight_reg   <= weight;
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      spare_reg[carrier]     <= rst_n ? spare_now[carrier] : 0;
      spare_old_reg[carrier] <= rst_n ? spare_reg[carrier] : 0;
    end
  end

  // a refill is due when every carrier eligible in the previous cycle holds
  // a deficit of zero or less
  reg refill_due;

  always @(*) begin
    refill_due = |eligible_reg;
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      if (eligible_reg[carrier] && $signed(deficit_reg[carrier*DEFICIT_W+:DEFICIT_W]) > 0) begin
        refill_due = 1'b0;
      end
    end
  end

  // checks start once the registered copies hold a cycle after reset
  reg started_reg;

  always @(posedge clk) begin
    started_reg <= rst_n;
  end

  // own interval count; grants of the second-last cycle close the floor
  integer cycle_reg;

  always @(posedge clk) begin
    if (!rst_n) cycle_reg <= 0;
    else cycle_reg <= (cycle_reg == INTERVAL - 1) ? 0 : cycle_reg + 1;
  end

  wire interval_last = (cycle_reg == INTERVAL - 2);

  genvar c;
  genvar l;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
      wire signed [DEFICIT_W-1:0] deficit_bits = deficit_reg[c*DEFICIT_W+:DEFICIT_W];
      wire signed [31:0] deficit = {{(32 - DEFICIT_W) {deficit_bits[DEFICIT_W-1]}}, deficit_bits};
      wire signed [31:0] refill_seen = {{(32 - SUM_W) {1'b0}}, refill_reg[c*SUM_W+:SUM_W]};
      wire [WEIGHT_W-1:0] weight_then = weight_reg[c*WEIGHT_W+:WEIGHT_W];
      wire [WEIGHT_W-1:0] weight_now = weight[c*WEIGHT_W+:WEIGHT_W];
      integer refill;
      integer cap;
      integer expected;
      integer charged;
      integer count;
      integer floor_grants;
      reg short_of_floor;

      always @(*) begin
        refill = scale_reg * weight_then;
        cap = CARRIERS * refill;
        expected = deficit - spare_old_reg[c];
        if (refill_due && backlog_reg[c] && deficit < cap) begin
          expected = expected + ((cap - deficit < refill) ? cap - deficit : refill);
        end
        if (expected > DEFICIT_MAX) expected = DEFICIT_MAX;
        if (expected < DEFICIT_MIN) expected = DEFICIT_MIN;
        charged = expected;
        count = 0;
        floor_grants = 0;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          count = count + deficit_lane[c*LANES+lane];
          floor_grants = floor_grants + (grant[c*LANES+lane] && floor_lane[c*LANES+lane]);
        end
        short_of_floor = interval_last && {{(32 - COUNT_W) {1'b0}}, remaining_reg[c*COUNT_W+:COUNT_W]} > floor_grants;
        if (weight_now == 0 || weight_now != weight_then) expected = 0;
        if (short_of_floor && expected > 0) expected = 0;
        if (!active[c]) expected = 0;
      end

      // registered copies, so that no sampled-value function sits inside the
      // generate loop
      integer expected_reg;
      integer bound_reg;
      reg zero_weight_reg;
      reg short_reg;

      always @(posedge clk) begin
        expected_reg    <= expected;
        bound_reg       <= (deficit > cap) ? deficit : cap;
        zero_weight_reg <= weight_now == 0;
        short_reg       <= short_of_floor;
      end

      // the refill is the weight times M of the eligible carriers
      a_refill_scale :
      assert property (@(posedge clk) disable iff (!rst_n || !started_reg)
          refill_seen == refill);

      // no refill raises a deficit above CARRIERS refills
      a_refill_cap :
      assert property (@(posedge clk) disable iff (!rst_n || !started_reg) deficit <= bound_reg);

      a_deficit_next :
      assert property (@(posedge clk) disable iff (!rst_n || !started_reg) deficit == expected_reg);

      // a carrier of weight 0 owes and is owed nothing
      a_deficit_weight_zero :
      assert property (@(posedge clk) disable iff (!rst_n || !started_reg) zero_weight_reg |-> deficit == 0);

      // no positive deficit enters an interval after one that ended short of the floor
      a_deficit_short_floor :
      assert property (@(posedge clk) disable iff (!rst_n || !started_reg) short_reg |-> deficit <= 0);

      // a carrier ranks in the deficit group in at most as many lanes as its
      // positive deficit, and never with weight 0 or inside the floor group
      a_deficit_lanes :
      assert property (@(posedge clk) disable iff (!rst_n)
          count <= ((deficit > 0 && weight[c*WEIGHT_W+:WEIGHT_W] != 0) ? deficit : 0));

      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        a_deficit_lane_held :
        assert property (@(posedge clk) disable iff (!rst_n)
            deficit_lane[c*LANES+l] |-> head_valid[c*LANES+l] && !floor_lane[c*LANES+l]);
      end

      cov_refill_capped :
      cover property (@(posedge clk) disable iff (!rst_n)
          refill_due && backlog_reg[c] && deficit < cap && cap - deficit < refill);

      cov_deficit_clipped :
      cover property (@(posedge clk) disable iff (!rst_n) active[c] && short_of_floor && charged > 0);

      cov_weight_restart :
      cover property (@(posedge clk) disable iff (!rst_n || !started_reg)
          active[c] && weight_now != 0 && weight_now != weight_then && deficit != 0);

      cov_deficit_grant :
      cover property (@(posedge clk) disable iff (!rst_n) |(grant[c*LANES+:LANES] & deficit_lane[c*LANES+:LANES]));
    end
  endgenerate

endmodule

bind kb_sched_arb kb_sched_arb_chk #(
    .CARRIERS (CARRIERS),
    .LANES    (LANES),
    .INTERVAL (INTERVAL),
    .COUNT_W  (COUNT_W),
    .DEFICIT_W(DEFICIT_W)
) u_kb_sched_arb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .active       (active),
    .ranked       (ranked),
    .weight       (weight),
    .work         (work),
    .head_valid   (head_valid),
    .grant        (grant),
    .floor_lane   (floor_lane),
    .deficit_lane (deficit_lane),
    .remaining_reg(remaining_reg),
    .deficit_reg  (deficit_reg),
    .refill_reg   (refill_reg)
);
