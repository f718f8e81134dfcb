`include "kb_defs.vh"

module kb_sched_arb #(
    parameter CARRIERS  = `KB_CARRIERS,
    parameter LANES     = `KB_LANES,
    parameter INTERVAL  = `KB_INTERVAL,
    parameter FLOOR     = `KB_FLOOR,
    parameter COUNT_W   = $clog2(LANES * INTERVAL + 1),
    parameter USED_W    = $clog2(LANES + 1)
) (
    input wire clk,
    input wire rst_n,

    // carrier state
    input wire [             CARRIERS-1:0] active,
    input wire [             CARRIERS-1:0] ranked,
    input wire [CARRIERS*`KB_WEIGHT_W-1:0] weight,

    // work, held and checked head candidates per carrier and lane, slice c LANES + l
    input  wire [CARRIERS*LANES-1:0] work,
    input  wire [CARRIERS*LANES-1:0] head_valid,
    input  wire [CARRIERS*LANES-1:0] head_ok,
    output wire [CARRIERS*LANES-1:0] grant,

    // lanes in which each carrier ranks in the floor group
    output wire [CARRIERS*LANES-1:0] floor_lane,

    // accounting
    output wire                        interval_start,
    output wire [CARRIERS*COUNT_W-1:0] interval_slots,
    output wire [        CARRIERS-1:0] interval_active,
    output wire [ CARRIERS*USED_W-1:0] slots_used
);

  localparam WEIGHT_W = `KB_WEIGHT_W;
  localparam integer WEIGHT_MAX = (1 << WEIGHT_W) - 1;
  localparam CYCLE_W = $clog2(INTERVAL);
  localparam PATTERNS = 1 << CARRIERS;
  localparam PAIRS = CARRIERS * CARRIERS;

  // Lane deficits count in units of 1/COST of a slot, so that the refill of
  // a lane's eligible carriers is one to two slots whatever their weights.
  localparam integer COST = 1 << $clog2(CARRIERS * WEIGHT_MAX);
  localparam MAX_SHIFT = $clog2(COST);
  localparam SHIFT_W = $clog2(MAX_SHIFT + 1);
  localparam REFILL_W = $clog2(WEIGHT_MAX * COST + 1);
  localparam CAP_W = $clog2(CARRIERS * WEIGHT_MAX * COST + 1);
  localparam DEFICIT_W = CAP_W + 1;
  localparam SUM_W = DEFICIT_W + 1;
  localparam KEY_W = SUM_W + 1;

  // a lane deficit owes at most two slots
  localparam integer DEBT = 2 * COST;
  localparam integer DEBT_MIN_VALUE = -DEBT;
  localparam signed [SUM_W-1:0] DEBT_MIN = DEBT_MIN_VALUE[SUM_W-1:0];

  // a refill raises a deficit to at most this many refills
  localparam [CAP_W-1:0] CAP_REFILLS = CARRIERS[CAP_W-1:0];

  localparam integer INTERVAL_END_VALUE = INTERVAL - 1;
  localparam integer INTERVAL_LAST_VALUE = INTERVAL - 2;
  localparam [CYCLE_W-1:0] INTERVAL_END = INTERVAL_END_VALUE[CYCLE_W-1:0];
  localparam [CYCLE_W-1:0] INTERVAL_LAST = INTERVAL_LAST_VALUE[CYCLE_W-1:0];
  localparam [COUNT_W-1:0] FLOOR_COUNT = FLOOR[COUNT_W-1:0];
  localparam [COUNT_W-1:0] LANE_COUNT = LANES[COUNT_W-1:0];
  localparam [SUM_W-1:0] SLOT_COST = COST[SUM_W-1:0];

  // interval timing in read cycles, and the one-hot start of the floor rotation
  reg  [ CYCLE_W-1:0] cycle_reg;
  reg                 interval_start_reg;
  reg  [CARRIERS-1:0] rotate_reg;

  // the shifts keep the rotation legal for a single carrier
  localparam [CARRIERS-1:0] ROTATE_FIRST = 1;
  wire [CARRIERS-1:0] rotate_next = (rotate_reg << 1) | (rotate_reg >> (CARRIERS - 1));

  wire                interval_end = (cycle_reg == INTERVAL_END);

  // grants of the next cycle are read in the next interval
  wire                interval_last = (cycle_reg == INTERVAL_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg          <= {CYCLE_W{1'b0}};
      interval_start_reg <= 1'b0;
      rotate_reg         <= ROTATE_FIRST;
    end else begin
      cycle_reg          <= interval_end ? {CYCLE_W{1'b0}} : cycle_reg + 1'b1;
      interval_start_reg <= interval_end;
      rotate_reg         <= rotate_next;
    end
  end

  // per-carrier state
  reg  [        CARRIERS*COUNT_W-1:0] count_reg;
  reg  [        CARRIERS*COUNT_W-1:0] remaining_reg;
  reg  [                CARRIERS-1:0] whole_reg;
  reg  [        CARRIERS*COUNT_W-1:0] interval_slots_reg;
  reg  [                CARRIERS-1:0] interval_active_reg;
  reg  [         CARRIERS*USED_W-1:0] slots_used_reg;
  reg  [       CARRIERS*WEIGHT_W-1:0] weight_reg;

  // per-carrier and lane state, slice c LANES + l
  reg  [CARRIERS*LANES*DEFICIT_W-1:0] deficit_reg;
  reg  [ CARRIERS*LANES*REFILL_W-1:0] refill_reg;
  reg  [    CARRIERS*LANES*CAP_W-1:0] cap_reg;
  reg  [    CARRIERS*LANES*CAP_W-1:0] cap_margin_reg;
  reg  [          CARRIERS*LANES-1:0] backlog_reg;
  reg  [          CARRIERS*LANES-1:0] eligible_reg;
  reg  [          CARRIERS*LANES-1:0] grant_reg;

  // ranking registers, applied in the cycle after they are formed; the deficit
  // order is kept per lane, [l PAIRS + a CARRIERS + b]
  reg  [       CARRIERS*CARRIERS-1:0] rotation_reg;
  reg  [             LANES*PAIRS-1:0] heavier_reg;

  wire [                CARRIERS-1:0] spent;
  wire [          CARRIERS*LANES-1:0] nonpositive;
  wire [    CARRIERS*LANES*KEY_W-1:0] key;

  genvar c;
  genvar other;
  genvar l;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_key
      assign spent[c] = ~|remaining_reg[c*COUNT_W+:COUNT_W];

      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        localparam INDEX = c * LANES + l;
        wire [DEFICIT_W-1:0] deficit = deficit_reg[INDEX*DEFICIT_W+:DEFICIT_W];

        // the deficit with the refill of the lane added, so that a carrier
        // with a small weight whose deficit sits near zero does not rank above
        // heavier carriers while every deficit of the lane waits for the refill
        wire [SUM_W-1:0] ahead = {deficit[DEFICIT_W-1], deficit}
            + {{(SUM_W - REFILL_W) {1'b0}}, refill_reg[INDEX*REFILL_W+:REFILL_W]};

        assign nonpositive[INDEX] = deficit[DEFICIT_W-1] | ~|deficit;

        // weight 0 sorts below every weighted carrier, then the deficit ahead as offset binary
        assign key[INDEX*KEY_W+:KEY_W] = {|weight[c*WEIGHT_W+:WEIGHT_W], ~ahead[SUM_W-1], ahead[SUM_W-2:0]};
      end
    end
  endgenerate

  // pairwise orders, [a CARRIERS + b] when carrier a ranks above carrier b:
  // the rotation of the floor group, and the deficit order of each lane
  wire [CARRIERS*CARRIERS-1:0] rotation;
  wire [      LANES*PAIRS-1:0] heavier;

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_order
      for (other = 0; other < CARRIERS; other = other + 1) begin : g_pair
        if (c == other) begin : g_self
          assign rotation[c*CARRIERS+other] = 1'b0;
          for (l = 0; l < LANES; l = l + 1) begin : g_lane
            assign heavier[l*PAIRS+c*CARRIERS+other] = 1'b0;
          end
        end else begin : g_versus
          localparam LOW = (c < other) ? c : other;
          localparam HIGH = (c < other) ? other : c;

          // the lower carrier comes first in the rotation unless the rotation
          // starts after it and at or before the higher one
          wire low_first = ~|rotate_reg[HIGH:LOW+1];

          assign rotation[c*CARRIERS+other] = (c < other) ? low_first : ~low_first;

          for (l = 0; l < LANES; l = l + 1) begin : g_lane
            wire [KEY_W-1:0] key_self = key[(c*LANES+l)*KEY_W+:KEY_W];
            wire [KEY_W-1:0] key_other = key[(other*LANES+l)*KEY_W+:KEY_W];

            assign heavier[l*PAIRS+c*CARRIERS+other] = (c < other) ? (key_self >= key_other) : (key_self > key_other);
          end
        end
      end
    end
  endgenerate

  // Refill of the lane deficits, formed one cycle ahead. In each lane the
  // carriers that have met their floor decide when a refill is due and set
  // its size, and every carrier with work in the lane takes it, so a carrier
  // that meets its floor late in an interval misses no refill.
  reg [CARRIERS*LANES-1:0] backlog;
  reg [CARRIERS*LANES-1:0] eligible;
  reg [WEIGHT_W+1:0] weight_sum;
  reg [PATTERNS*SHIFT_W-1:0] pattern_shift;
  integer summand;
  integer pattern;
  integer position;

  // A refill adds the weights times the smallest power of two that makes the
  // eligible carriers' refill at least one slot. A smaller refill would fall
  // due in every cycle while the lane's slots drove every deficit down.
  function [SHIFT_W-1:0] shift_for;
    input [WEIGHT_W+1:0] sum;
    integer shift;
    begin
      shift_for = {SHIFT_W{1'b0}};
      for (shift = MAX_SHIFT; shift >= 0; shift = shift - 1) begin
        if (({{(32 - WEIGHT_W - 2) {1'b0}}, sum} << shift) >= COST) begin
          shift_for = shift[SHIFT_W-1:0];
        end
      end
    end
  endfunction

  // The shift is formed for every set of eligible carriers from the weights
  // alone. The eligible set of a lane follows its work late in the cycle, so
  // it only selects one of them.
  always @(*) begin
    for (summand = 0; summand < CARRIERS; summand = summand + 1) begin
      for (position = 0; position < LANES; position = position + 1) begin
        backlog[summand*LANES+position]  = ranked[summand] & work[summand*LANES+position];
        eligible[summand*LANES+position] = ranked[summand] & work[summand*LANES+position] & spent[summand];
      end
    end
    for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
      weight_sum = {(WEIGHT_W + 2) {1'b0}};
      for (summand = 0; summand < CARRIERS; summand = summand + 1) begin
        if (pattern[summand]) begin
          weight_sum = weight_sum + {2'b00, weight[summand*WEIGHT_W+:WEIGHT_W]};
        end
      end
      pattern_shift[pattern*SHIFT_W+:SHIFT_W] = shift_for(weight_sum);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rotation_reg <= {(CARRIERS * CARRIERS) {1'b0}};
      heavier_reg  <= {(LANES * PAIRS) {1'b0}};
      backlog_reg  <= {(CARRIERS * LANES) {1'b0}};
      eligible_reg <= {(CARRIERS * LANES) {1'b0}};
      grant_reg    <= {(CARRIERS * LANES) {1'b0}};
      weight_reg   <= {(CARRIERS * WEIGHT_W) {1'b0}};
    end else begin
      rotation_reg <= rotation;
      heavier_reg  <= heavier;
      backlog_reg  <= backlog;
      eligible_reg <= eligible;
      grant_reg    <= grant;
      weight_reg   <= weight;
    end
  end

  // refill size per lane, the cap a refill may raise a deficit to, and the
  // cap less one refill
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_refill
      wire [CARRIERS-1:0] lane_eligible;

      for (c = 0; c < CARRIERS; c = c + 1) begin : g_pattern
        assign lane_eligible[c] = eligible[c*LANES+l];
      end

      wire [SHIFT_W-1:0] refill_shift = pattern_shift[lane_eligible*SHIFT_W+:SHIFT_W];

      for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
        localparam INDEX = c * LANES + l;
        wire [CAP_W-1:0] weight_value = {{(CAP_W - WEIGHT_W) {1'b0}}, weight[c*WEIGHT_W+:WEIGHT_W]};
        wire [REFILL_W-1:0] refill = weight_value[REFILL_W-1:0] << refill_shift;

        // the cap multiples are taken of the weight before the shift, so no
        // adder follows the shift
        wire [CAP_W-1:0] cap_weight = CAP_REFILLS * weight_value;
        wire [CAP_W-1:0] margin_weight = (CAP_REFILLS - 1'b1) * weight_value;

        always @(posedge clk) begin
          if (!rst_n) begin
            refill_reg[INDEX*REFILL_W+:REFILL_W] <= {REFILL_W{1'b0}};
            cap_reg[INDEX*CAP_W+:CAP_W]          <= {CAP_W{1'b0}};
            cap_margin_reg[INDEX*CAP_W+:CAP_W]   <= {CAP_W{1'b0}};
          end else begin
            refill_reg[INDEX*REFILL_W+:REFILL_W] <= refill;
            cap_reg[INDEX*CAP_W+:CAP_W]          <= cap_weight << refill_shift;
            cap_margin_reg[INDEX*CAP_W+:CAP_W]   <= margin_weight << refill_shift;
          end
        end
      end
    end
  endgenerate

  // a refill is due in a lane when a carrier was eligible there and every
  // carrier eligible there holds a deficit of zero or less
  wire [LANES-1:0] replenish;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_replenish
      wire [CARRIERS-1:0] lane_eligible;
      wire [CARRIERS-1:0] lane_nonpositive;

      for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
        assign lane_eligible[c]    = eligible_reg[c*LANES+l];
        assign lane_nonpositive[c] = nonpositive[c*LANES+l];
      end

      assign replenish[l] = (|lane_eligible) & (&(~lane_eligible | lane_nonpositive));
    end
  endgenerate

  // The deficit of each carrier and lane with the refill of this cycle, less
  // one slot when the lane grants the carrier a spare slot. The refill is cut
  // so that it raises the deficit to at most the cap and never lowers it. The
  // cap and the cap less one refill are registered with the refill, so the
  // sums and the comparisons come from registers and the late grant only
  // picks the charged or the uncharged sum.
  wire [CARRIERS*LANES-1:0] owed;
  wire [CARRIERS*LANES*DEFICIT_W-1:0] deficit_kept;
  wire [CARRIERS*LANES*DEFICIT_W-1:0] deficit_charged;
  wire [CARRIERS*LANES-1:0] positive_kept;
  wire [CARRIERS*LANES-1:0] positive_charged;

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_sum
      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        localparam INDEX = c * LANES + l;
        wire [DEFICIT_W-1:0] deficit = deficit_reg[INDEX*DEFICIT_W+:DEFICIT_W];
        wire signed [SUM_W-1:0] base = {deficit[DEFICIT_W-1], deficit};
        wire [SUM_W-1:0] refill = {{(SUM_W - REFILL_W) {1'b0}}, refill_reg[INDEX*REFILL_W+:REFILL_W]};
        wire [SUM_W-1:0] cap = {{(SUM_W - CAP_W) {1'b0}}, cap_reg[INDEX*CAP_W+:CAP_W]};
        wire [SUM_W-1:0] cap_margin = {{(SUM_W - CAP_W) {1'b0}}, cap_margin_reg[INDEX*CAP_W+:CAP_W]};
        wire take = replenish[l] & backlog_reg[INDEX];
        wire at_cap = base >= $signed(cap);
        wire past_margin = base > $signed(cap_margin);
        wire [SUM_W-1:0] sum_refill = base + refill;
        wire [SUM_W-1:0] kept = (!take || at_cap) ? base : (past_margin ? cap : sum_refill);
        wire [SUM_W-1:0] charged = kept - SLOT_COST;
        wire below = $signed(charged) < DEBT_MIN;

        // a carrier with D <= 0 takes the whole refill, since the cap is at
        // least one refill
        wire refilled_positive = ~sum_refill[SUM_W-1] & (|sum_refill);

        assign owed[INDEX] = (|weight[c*WEIGHT_W+:WEIGHT_W]) & (~nonpositive[INDEX] | (take & refilled_positive));

        assign deficit_kept[INDEX*DEFICIT_W+:DEFICIT_W] = kept[DEFICIT_W-1:0];
        assign deficit_charged[INDEX*DEFICIT_W+:DEFICIT_W] = below ? DEBT_MIN[DEFICIT_W-1:0] : charged[DEFICIT_W-1:0];
        assign positive_kept[INDEX] = ~kept[SUM_W-1] & (|kept);
        assign positive_charged[INDEX] = ~below & ~charged[SUM_W-1] & (|charged);
      end
    end
  endgenerate

  // A carrier ranks in the floor group only in its first lanes with a held
  // candidate, as many as its floor has left, so that no floor grant passes
  // the floor. The prefix count comes from registers only. Outside it, a
  // weighted carrier ranks in the deficit group of a lane while its lane
  // deficit, with the refill of this cycle, is positive.
  wire [CARRIERS*LANES-1:0] deficit_lane;

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_floor_lane
      wire [COUNT_W-1:0] remaining = remaining_reg[c*COUNT_W+:COUNT_W];
      wire whole_lanes = remaining >= LANE_COUNT;

      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        reg [USED_W-1:0] earlier;
        integer lane;

        always @(*) begin
          earlier = {USED_W{1'b0}};
          for (lane = 0; lane < l; lane = lane + 1) begin
            earlier = earlier + {{(USED_W - 1) {1'b0}}, head_valid[c*LANES+lane]};
          end
        end

        assign floor_lane[c*LANES+l] = head_valid[c*LANES+l]
            & (whole_lanes | ({{(COUNT_W - USED_W) {1'b0}}, earlier} < remaining));
        assign deficit_lane[c*LANES+l] = head_valid[c*LANES+l] & ~floor_lane[c*LANES+l] & owed[c*LANES+l];
      end
    end
  endgenerate

  wire [CARRIERS*LANES-1:0] floor_grant;

  // One-hot count of the set bits, [k] when k are set, merged pairwise in a
  // tree of AND and OR terms, since a binary count would put a carry chain
  // behind the grants.
  localparam SPAN = 1 << $clog2(LANES);
  localparam GROUP_W = SPAN + 1;

  function [LANES:0] ones_one_hot;
    input [LANES-1:0] bits;
    reg [SPAN-1:0] padded;
    reg [SPAN*GROUP_W-1:0] group;
    reg [SPAN*GROUP_W-1:0] merged;
    integer size;
    integer index;
    integer low;
    integer high;
    begin
      padded = {SPAN{1'b0}};
      padded[LANES-1:0] = bits;
      group = {(SPAN * GROUP_W) {1'b0}};
      for (index = 0; index < SPAN; index = index + 1) begin
        group[index*GROUP_W+:2] = {padded[index], ~padded[index]};
      end
      for (size = 1; size < SPAN; size = size * 2) begin
        merged = {(SPAN * GROUP_W) {1'b0}};
        for (index = 0; index < SPAN / (2 * size); index = index + 1) begin
          for (low = 0; low <= size; low = low + 1) begin
            for (high = 0; high <= size; high = high + 1) begin
              merged[index*GROUP_W+low+high] = merged[index*GROUP_W+low+high]
                  | (group[2*index*GROUP_W+low] & group[(2*index+1)*GROUP_W+high]);
            end
          end
        end
        group = merged;
      end
      ones_one_hot = group[LANES:0];
    end
  endfunction

  // each lane takes the highest-ranked carrier with a checked candidate in it:
  // floor lanes in rotation first, then deficit lanes and then the others,
  // each by weight and the lane's deficit
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
        wire self_floor = floor_lane[c*LANES+l];
        wire self_deficit = deficit_lane[c*LANES+l];
        reg passed;
        integer rival;

        always @(*) begin
          passed = 1'b0;
          for (rival = 0; rival < CARRIERS; rival = rival + 1) begin
            if (head_ok[rival*LANES+l] && ranked[rival]) begin
              if (floor_lane[rival*LANES+l]) begin
                passed = passed | !self_floor | rotation_reg[rival*CARRIERS+c];
              end else if (deficit_lane[rival*LANES+l]) begin
                passed = passed | (!self_floor && (!self_deficit || heavier_reg[l*PAIRS+rival*CARRIERS+c]));
              end else begin
                passed = passed | (!self_floor && !self_deficit && heavier_reg[l*PAIRS+rival*CARRIERS+c]);
              end
            end
          end
        end

        assign grant[c*LANES+l] = head_ok[c*LANES+l] & ranked[c] & ~passed;

        // The floor grants, which the floor count takes, are formed again
        // from the floor rivals alone, to keep the late head checks a few
        // gates from the count.
        reg floor_passed;
        integer floor_rival;

        always @(*) begin
          floor_passed = 1'b0;
          for (floor_rival = 0; floor_rival < CARRIERS; floor_rival = floor_rival + 1) begin
            floor_passed = floor_passed | (head_ok[floor_rival*LANES+l] & ranked[floor_rival]
                & floor_lane[floor_rival*LANES+l] & rotation_reg[floor_rival*CARRIERS+c]);
          end
        end

        assign floor_grant[c*LANES+l] = head_ok[c*LANES+l] & ranked[c] & self_floor & ~floor_passed;
      end
    end
  endgenerate

  // slots, floor and lane deficits per carrier; the floor remaining and the
  // deficits follow the grants of this cycle, the slot counts the grants of
  // the previous cycle
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_account
      wire    [COUNT_W-1:0] count = count_reg[c*COUNT_W+:COUNT_W];
      wire    [COUNT_W-1:0] remaining = remaining_reg[c*COUNT_W+:COUNT_W];

      reg     [ USED_W-1:0] issued;
      integer               lane;

      always @(*) begin
        issued = {USED_W{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          issued = issued + {{(USED_W - 1) {1'b0}}, grant_reg[c*LANES+lane]};
        end
      end

      // The remaining floor less every count the floor grants can reach is
      // formed from the register alone. The count of this cycle, one-hot,
      // only selects one of them, and likewise the check for a floor met.
      wire [LANES:0] floor_taken = ones_one_hot(floor_grant[c*LANES+:LANES]);
      reg [COUNT_W-1:0] remaining_less;
      reg floor_met;
      integer taken;

      always @(*) begin
        remaining_less = {COUNT_W{1'b0}};
        floor_met = 1'b0;
        for (taken = 0; taken <= LANES; taken = taken + 1) begin
          remaining_less = remaining_less
              | ({COUNT_W{floor_taken[taken]}} & (remaining - taken[COUNT_W-1:0]));
          floor_met = floor_met | (floor_taken[taken] & (remaining == taken[COUNT_W-1:0]));
        end
      end

      wire [COUNT_W-1:0] issued_count = {{(COUNT_W - USED_W) {1'b0}}, issued};
      wire [COUNT_W-1:0] count_total = count + issued_count;
      wire [COUNT_W-1:0] count_next = interval_end ? {COUNT_W{1'b0}} : count_total;
      wire [COUNT_W-1:0] remaining_next = interval_last ? FLOOR_COUNT : remaining_less;

      // A new weight starts every lane deficit again from zero, because a
      // balance earned or owed at the old weight would otherwise be paid out
      // at the new one. A carrier of weight 0 holds zero, since it is charged
      // for the spare slots it takes but never refilled.
      wire [WEIGHT_W-1:0] weight_now = weight[c*WEIGHT_W+:WEIGHT_W];
      wire restart = ~|weight_now | (weight_now != weight_reg[c*WEIGHT_W+:WEIGHT_W]);

      // A carrier that ends an interval short of its floor keeps no positive
      // deficit into the next one. Refills taken while it sat in the floor
      // group would otherwise be spent ahead of the others once it has work.
      // The floor grants never exceed the remaining floor, so an equality
      // stands in for the subtraction.
      wire short_of_floor = interval_last & ~floor_met;

      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        localparam INDEX = c * LANES + l;
        wire [DEFICIT_W-1:0] deficit = deficit_reg[INDEX*DEFICIT_W+:DEFICIT_W];

        // A carrier without credit holds its lane deficits, so that a cycle
        // without credit neither pays its debt nor drops its credit. It takes
        // no grant, and so no charge, in such a cycle.
        wire spare = grant[INDEX] & ~floor_lane[INDEX];
        wire [DEFICIT_W-1:0] deficit_next = ~ranked[c] ? deficit
            : (spare ? deficit_charged[INDEX*DEFICIT_W+:DEFICIT_W] : deficit_kept[INDEX*DEFICIT_W+:DEFICIT_W]);
        wire positive = ~ranked[c] ? ~nonpositive[INDEX] : (spare ? positive_charged[INDEX] : positive_kept[INDEX]);

        // a ranked carrier without work in the lane starts it again from zero
        wire idle = ranked[c] & ~work[INDEX];
        wire clear = ~active[c] | restart | idle | (short_of_floor & positive);

        always @(posedge clk) begin
          if (!rst_n) begin
            deficit_reg[INDEX*DEFICIT_W+:DEFICIT_W] <= {DEFICIT_W{1'b0}};
          end else begin
            deficit_reg[INDEX*DEFICIT_W+:DEFICIT_W] <= clear ? {DEFICIT_W{1'b0}} : deficit_next;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[c*COUNT_W+:COUNT_W]          <= {COUNT_W{1'b0}};
          remaining_reg[c*COUNT_W+:COUNT_W]      <= FLOOR_COUNT;
          whole_reg[c]                           <= 1'b1;
          interval_slots_reg[c*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          interval_active_reg[c]                 <= 1'b0;
          slots_used_reg[c*USED_W+:USED_W]       <= {USED_W{1'b0}};
        end else begin
          count_reg[c*COUNT_W+:COUNT_W] <= count_next;
          remaining_reg[c*COUNT_W+:COUNT_W] <= remaining_next;
          slots_used_reg[c*USED_W+:USED_W] <= issued;
          if (interval_end) begin
            whole_reg[c]                           <= 1'b1;
            interval_slots_reg[c*COUNT_W+:COUNT_W] <= count_total;
            interval_active_reg[c]                 <= whole_reg[c] & active[c];
          end else begin
            whole_reg[c] <= whole_reg[c] & active[c];
          end
        end
      end
    end
  endgenerate

  assign interval_start  = interval_start_reg;
  assign interval_slots  = interval_slots_reg;
  assign interval_active = interval_active_reg;
  assign slots_used      = slots_used_reg;

endmodule
