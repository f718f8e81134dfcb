`include "kb_defs.vh"

module kb_sched_arb #(
    parameter CARRIERS  = `KB_CARRIERS,
    parameter LANES     = `KB_LANES,
    parameter INTERVAL  = `KB_INTERVAL,
    parameter FLOOR     = `KB_FLOOR,
    parameter COUNT_W   = $clog2(LANES * INTERVAL + 1),
    parameter USED_W    = $clog2(LANES + 1),
    parameter DEFICIT_W = `KB_DEFICIT_W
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
  localparam CYCLE_W = $clog2(INTERVAL);
  localparam KEY_W = DEFICIT_W + 2;
  localparam SUM_W = DEFICIT_W + 2;
  localparam MAX_SHIFT = $clog2(LANES);
  localparam SHIFT_W = $clog2(MAX_SHIFT + 1);
  localparam PATTERNS = 1 << CARRIERS;

  // a refill raises a deficit to at most this many refills
  localparam [SUM_W-1:0] CAP_REFILLS = CARRIERS[SUM_W-1:0];

  localparam integer INTERVAL_END_VALUE = INTERVAL - 1;
  localparam integer INTERVAL_LAST_VALUE = INTERVAL - 2;
  localparam [CYCLE_W-1:0] INTERVAL_END = INTERVAL_END_VALUE[CYCLE_W-1:0];
  localparam [CYCLE_W-1:0] INTERVAL_LAST = INTERVAL_LAST_VALUE[CYCLE_W-1:0];
  localparam [COUNT_W-1:0] FLOOR_COUNT = FLOOR[COUNT_W-1:0];
  localparam [COUNT_W-1:0] LANE_COUNT = LANES[COUNT_W-1:0];
  localparam [SUM_W-1:0] DEFICIT_MIN = {{3{1'b1}}, {(DEFICIT_W - 1) {1'b0}}};
  localparam [SUM_W-1:0] DEFICIT_MAX = {3'b000, {(DEFICIT_W - 1) {1'b1}}};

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
  reg  [  CARRIERS*COUNT_W-1:0] count_reg;
  reg  [  CARRIERS*COUNT_W-1:0] remaining_reg;
  reg  [CARRIERS*DEFICIT_W-1:0] deficit_reg;
  reg  [   CARRIERS*USED_W-1:0] floor_used_reg;
  reg  [   CARRIERS*USED_W-1:0] spare_reg;
  reg  [          CARRIERS-1:0] whole_reg;
  reg  [  CARRIERS*COUNT_W-1:0] interval_slots_reg;
  reg  [          CARRIERS-1:0] interval_active_reg;
  reg  [   CARRIERS*USED_W-1:0] slots_used_reg;

  // ranking registers, applied in the cycle after they are formed
  reg  [ CARRIERS*CARRIERS-1:0] rotation_reg;
  reg  [ CARRIERS*CARRIERS-1:0] heavier_reg;
  reg  [          CARRIERS-1:0] backlog_reg;
  reg  [          CARRIERS-1:0] eligible_reg;
  reg  [    CARRIERS*SUM_W-1:0] refill_reg;
  reg  [    CARRIERS*SUM_W-1:0] cap_reg;
  reg  [    CARRIERS*SUM_W-1:0] cap_margin_reg;
  reg  [    CARRIERS*LANES-1:0] grant_reg;
  reg  [ CARRIERS*WEIGHT_W-1:0] weight_reg;

  wire [          CARRIERS-1:0] spent;
  wire [          CARRIERS-1:0] nonpositive;
  wire [    CARRIERS*KEY_W-1:0] key;

  genvar c;
  genvar other;
  genvar l;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_key
      wire [DEFICIT_W-1:0] deficit = deficit_reg[c*DEFICIT_W+:DEFICIT_W];

      // the deficit with the refill of this cycle added, so that a carrier
      // with a small weight whose deficit sits near zero does not rank above
      // heavier carriers for whole cycles while every deficit waits for the
      // refill
      wire [DEFICIT_W:0] ahead = {deficit[DEFICIT_W-1], deficit} + refill_reg[c*SUM_W+:DEFICIT_W+1];

      assign spent[c] = ~|remaining_reg[c*COUNT_W+:COUNT_W];
      assign nonpositive[c] = deficit[DEFICIT_W-1] | ~|deficit;

      // weight 0 sorts below every weighted carrier, then the deficit ahead as offset binary
      assign key[c*KEY_W+:KEY_W] = {|weight[c*WEIGHT_W+:WEIGHT_W], ~ahead[DEFICIT_W], ahead[DEFICIT_W-1:0]};
    end
  endgenerate

  // pairwise orders, [a CARRIERS + b] when carrier a ranks above carrier b:
  // the rotation of the floor group and the deficit order of the others
  wire [CARRIERS*CARRIERS-1:0] rotation;
  wire [CARRIERS*CARRIERS-1:0] heavier;

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_order
      for (other = 0; other < CARRIERS; other = other + 1) begin : g_pair
        if (c == other) begin : g_self
          assign rotation[c*CARRIERS+other] = 1'b0;
          assign heavier[c*CARRIERS+other]  = 1'b0;
        end else begin : g_versus
          localparam LOW = (c < other) ? c : other;
          localparam HIGH = (c < other) ? other : c;

          // the lower carrier comes first in the rotation unless the rotation
          // starts after it and at or before the higher one
          wire low_first = ~|rotate_reg[HIGH:LOW+1];

          wire [KEY_W-1:0] key_self = key[c*KEY_W+:KEY_W];
          wire [KEY_W-1:0] key_other = key[other*KEY_W+:KEY_W];

          assign rotation[c*CARRIERS+other] = (c < other) ? low_first : ~low_first;
          assign heavier[c*CARRIERS+other]  = (c < other) ? (key_self >= key_other) : (key_self > key_other);
        end
      end
    end
  endgenerate

  // Refill of the deficits, formed one cycle ahead. Carriers that have met
  // their floor decide when a refill is due and set its size, and every
  // carrier with work takes it, so a carrier that meets its floor late in an
  // interval misses no refill.
  reg [CARRIERS-1:0] backlog;
  reg [CARRIERS-1:0] eligible;
  reg [WEIGHT_W+1:0] weight_sum;
  reg [PATTERNS*SHIFT_W-1:0] pattern_shift;
  reg [SHIFT_W-1:0] refill_shift;
  integer summand;
  integer pattern;

  // A refill adds the weights times the smallest power of two that makes the
  // eligible carriers' share at least one cycle of slots. A smaller refill
  // would let every deficit fall by the shortfall each cycle, and the spare
  // slots would go round evenly instead of by weight.
  function [SHIFT_W-1:0] shift_for;
    input [WEIGHT_W+1:0] sum;
    integer shift;
    begin
      shift_for = {SHIFT_W{1'b0}};
      for (shift = MAX_SHIFT; shift >= 0; shift = shift - 1) begin
        if (({{(32 - WEIGHT_W - 2) {1'b0}}, sum} << shift) >= LANES) begin
          shift_for = shift[SHIFT_W-1:0];
        end
      end
    end
  endfunction

  // The shift is formed for every set of eligible carriers from the weights
  // alone. The eligible set follows the work of the lanes late in the cycle,
  // so it only selects one of them.
  always @(*) begin
    for (summand = 0; summand < CARRIERS; summand = summand + 1) begin
      backlog[summand]  = ranked[summand] & (|work[summand*LANES+:LANES]);
      eligible[summand] = backlog[summand] & spent[summand];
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
    refill_shift = pattern_shift[eligible*SHIFT_W+:SHIFT_W];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rotation_reg <= {(CARRIERS * CARRIERS) {1'b0}};
      heavier_reg  <= {(CARRIERS * CARRIERS) {1'b0}};
      backlog_reg  <= {CARRIERS{1'b0}};
      eligible_reg <= {CARRIERS{1'b0}};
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

  // refill size, the cap a refill may raise a deficit to, and the cap less
  // one refill
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_refill
      wire [SUM_W-1:0] weight_value = {{(SUM_W - WEIGHT_W) {1'b0}}, weight[c*WEIGHT_W+:WEIGHT_W]};
      wire [SUM_W-1:0] refill = weight_value << refill_shift;

      // the cap multiples are taken of the weight before the shift, so no
      // adder follows the shift
      wire [SUM_W-1:0] cap_weight = CAP_REFILLS * weight_value;
      wire [SUM_W-1:0] margin_weight = (CAP_REFILLS - 1) * weight_value;

      always @(posedge clk) begin
        if (!rst_n) begin
          refill_reg[c*SUM_W+:SUM_W]     <= {SUM_W{1'b0}};
          cap_reg[c*SUM_W+:SUM_W]        <= {SUM_W{1'b0}};
          cap_margin_reg[c*SUM_W+:SUM_W] <= {SUM_W{1'b0}};
        end else begin
          refill_reg[c*SUM_W+:SUM_W]     <= refill;
          cap_reg[c*SUM_W+:SUM_W]        <= cap_weight << refill_shift;
          cap_margin_reg[c*SUM_W+:SUM_W] <= margin_weight << refill_shift;
        end
      end
    end
  endgenerate

  // A carrier ranks in the floor group only in its first lanes with a held
  // candidate, as many as its floor has left, so that no floor grant passes
  // the floor. Outside it, a weighted carrier ranks in the deficit group in
  // its first lanes with a candidate, as many as its positive deficit, so
  // that a small weight takes a few lanes per cycle instead of all of them
  // for the cycles its deficit lags. The prefix counts come from registers
  // only.
  wire [CARRIERS*LANES-1:0] deficit_lane;

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_floor_lane
      wire [COUNT_W-1:0] remaining = remaining_reg[c*COUNT_W+:COUNT_W];
      wire whole_lanes = remaining >= LANE_COUNT;
      wire [DEFICIT_W-1:0] deficit = deficit_reg[c*DEFICIT_W+:DEFICIT_W];
      wire owed = (|weight[c*WEIGHT_W+:WEIGHT_W]) & ~deficit[DEFICIT_W-1];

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
        assign deficit_lane[c*LANES+l] = head_valid[c*LANES+l] & ~floor_lane[c*LANES+l] & owed
            & ({{(DEFICIT_W - USED_W) {1'b0}}, earlier} < deficit);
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
  // each by weight and deficit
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
                passed = passed | (!self_floor && (!self_deficit || heavier_reg[rival*CARRIERS+c]));
              end else begin
                passed = passed | (!self_floor && !self_deficit && heavier_reg[rival*CARRIERS+c]);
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

  // slots, floor and deficit per carrier; the floor remaining follows the
  // grants of this cycle, the rest the grants of the previous cycle
  wire replenish = (|eligible_reg) & (&(~eligible_reg | nonpositive));

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_account
      wire    [  COUNT_W-1:0] count = count_reg[c*COUNT_W+:COUNT_W];
      wire    [  COUNT_W-1:0] remaining = remaining_reg[c*COUNT_W+:COUNT_W];
      wire    [DEFICIT_W-1:0] deficit = deficit_reg[c*DEFICIT_W+:DEFICIT_W];

      reg     [   USED_W-1:0] issued;
      reg     [   USED_W-1:0] floor_used;
      integer                 lane;

      always @(*) begin
        issued = {USED_W{1'b0}};
        floor_used = {USED_W{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          issued = issued + {{(USED_W - 1) {1'b0}}, grant_reg[c*LANES+lane]};
          floor_used = floor_used + {{(USED_W - 1) {1'b0}}, floor_grant[c*LANES+lane]};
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

      // every slot outside a floor lane is spare
      wire [USED_W-1:0] spare_count = issued - floor_used_reg[c*USED_W+:USED_W];

      // The refill is cut so that it raises the deficit to at most the cap
      // and never lowers it. The cap and the cap less one refill are
      // registered with the refill, so the three sums and the two comparisons
      // run side by side and the cut adds no adder to the chain.
      wire signed [SUM_W-1:0] base = {{2{deficit[DEFICIT_W-1]}}, deficit};
      wire [SUM_W-1:0] spare = {{(SUM_W - USED_W) {1'b0}}, spare_reg[c*USED_W+:USED_W]};
      wire [SUM_W-1:0] cap = cap_reg[c*SUM_W+:SUM_W];
      wire refill_due = replenish & backlog_reg[c];
      wire at_cap = base >= $signed(cap);
      wire past_margin = base > $signed(cap_margin_reg[c*SUM_W+:SUM_W]);
      wire [SUM_W-1:0] sum_refill = base + refill_reg[c*SUM_W+:SUM_W] - spare;
      wire [SUM_W-1:0] sum_capped = cap - spare;
      wire [SUM_W-1:0] sum_plain = base - spare;
      wire [SUM_W-1:0] sum = (!refill_due || at_cap) ? sum_plain : (past_margin ? sum_capped : sum_refill);
      wire underflow = sum[SUM_W-1] & ~(&sum[SUM_W-2:DEFICIT_W-1]);
      wire overflow = ~sum[SUM_W-1] & (|sum[SUM_W-2:DEFICIT_W-1]);
      wire [DEFICIT_W-1:0] deficit_next = underflow ? DEFICIT_MIN[DEFICIT_W-1:0]
          : (overflow ? DEFICIT_MAX[DEFICIT_W-1:0] : sum[DEFICIT_W-1:0]);

      // A new weight starts the deficit again from zero, because a balance
      // earned or owed at the old weight would otherwise be paid out at the
      // new one. A carrier of weight 0 holds zero, since it is charged for the
      // spare slots it takes but never refilled.
      wire [WEIGHT_W-1:0] weight_now = weight[c*WEIGHT_W+:WEIGHT_W];
      wire restart = ~|weight_now | (weight_now != weight_reg[c*WEIGHT_W+:WEIGHT_W]);

      // A carrier that ends an interval short of its floor keeps no positive
      // deficit into the next one. Refills taken while it sat in the floor
      // group would otherwise be spent ahead of the others once it has work.
      // The floor grants never exceed the remaining floor, so an equality
      // stands in for the subtraction.
      wire short_of_floor = interval_last & ~floor_met;
      wire positive = ~deficit_next[DEFICIT_W-1] & (|deficit_next);
      wire clear = ~active[c] | restart | (short_of_floor & positive);

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[c*COUNT_W+:COUNT_W]          <= {COUNT_W{1'b0}};
          remaining_reg[c*COUNT_W+:COUNT_W]      <= FLOOR_COUNT;
          deficit_reg[c*DEFICIT_W+:DEFICIT_W]    <= {DEFICIT_W{1'b0}};
          floor_used_reg[c*USED_W+:USED_W]       <= {USED_W{1'b0}};
          spare_reg[c*USED_W+:USED_W]            <= {USED_W{1'b0}};
          whole_reg[c]                           <= 1'b1;
          interval_slots_reg[c*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          interval_active_reg[c]                 <= 1'b0;
          slots_used_reg[c*USED_W+:USED_W]       <= {USED_W{1'b0}};
        end else begin
          count_reg[c*COUNT_W+:COUNT_W] <= count_next;
          remaining_reg[c*COUNT_W+:COUNT_W] <= remaining_next;
          deficit_reg[c*DEFICIT_W+:DEFICIT_W] <= clear ? {DEFICIT_W{1'b0}} : deficit_next;
          floor_used_reg[c*USED_W+:USED_W] <= floor_used;
          spare_reg[c*USED_W+:USED_W] <= spare_count;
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
