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

    // work and checked head candidates per carrier and lane, slice c LANES + l
    input  wire [CARRIERS*LANES-1:0] work,
    input  wire [CARRIERS*LANES-1:0] head_ok,
    output wire [CARRIERS*LANES-1:0] grant,

    // floor group of the ranking in use
    output wire [CARRIERS-1:0] below,

    // accounting
    output wire                        interval_start,
    output wire [CARRIERS*COUNT_W-1:0] interval_slots,
    output wire [        CARRIERS-1:0] interval_active,
    output wire [ CARRIERS*USED_W-1:0] slots_used
);

  localparam WEIGHT_W = `KB_WEIGHT_W;
  localparam CYCLE_W = $clog2(INTERVAL);
  localparam KEY_W = DEFICIT_W + 1;
  localparam SUM_W = DEFICIT_W + 2;
  localparam MAX_SHIFT = $clog2(LANES);
  localparam SHIFT_W = $clog2(MAX_SHIFT + 1);

  localparam integer INTERVAL_END_VALUE = INTERVAL - 1;
  localparam integer INTERVAL_FRESH_VALUE = INTERVAL - 2;
  localparam [CYCLE_W-1:0] INTERVAL_END = INTERVAL_END_VALUE[CYCLE_W-1:0];
  localparam [CYCLE_W-1:0] INTERVAL_FRESH = INTERVAL_FRESH_VALUE[CYCLE_W-1:0];
  localparam [COUNT_W-1:0] FLOOR_COUNT = FLOOR[COUNT_W-1:0];
  localparam [SUM_W-1:0] DEFICIT_MIN = {{3{1'b1}}, {(DEFICIT_W - 1) {1'b0}}};

  // interval timing in read cycles, and the one-hot start of the floor rotation
  reg  [ CYCLE_W-1:0] cycle_reg;
  reg                 interval_start_reg;
  reg  [CARRIERS-1:0] rotate_reg;

  wire                interval_end = (cycle_reg == INTERVAL_END);

  // decisions of the next two cycles are read in the next interval
  wire                fresh = (cycle_reg >= INTERVAL_FRESH);

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg          <= {CYCLE_W{1'b0}};
      interval_start_reg <= 1'b0;
      rotate_reg         <= {{(CARRIERS - 1) {1'b0}}, 1'b1};
    end else begin
      cycle_reg          <= interval_end ? {CYCLE_W{1'b0}} : cycle_reg + 1'b1;
      interval_start_reg <= interval_end;
      rotate_reg         <= {rotate_reg[CARRIERS-2:0], rotate_reg[CARRIERS-1]};
    end
  end

  // per-carrier state
  reg  [  CARRIERS*COUNT_W-1:0] count_reg;
  reg  [  CARRIERS*COUNT_W-1:0] floor_left_reg;
  reg  [CARRIERS*DEFICIT_W-1:0] deficit_reg;
  reg  [   CARRIERS*USED_W-1:0] spare_reg;
  reg  [          CARRIERS-1:0] whole_reg;
  reg  [  CARRIERS*COUNT_W-1:0] interval_slots_reg;
  reg  [          CARRIERS-1:0] interval_active_reg;
  reg  [   CARRIERS*USED_W-1:0] slots_used_reg;

  // ranking registers, applied in the cycle after they are formed
  reg  [ CARRIERS*CARRIERS-1:0] beats_reg;
  reg  [          CARRIERS-1:0] below_reg;
  reg  [          CARRIERS-1:0] eligible_reg;
  reg  [    CARRIERS*SUM_W-1:0] refill_reg;
  reg  [    CARRIERS*LANES-1:0] grant_reg;

  wire [          CARRIERS-1:0] below_next;
  wire [          CARRIERS-1:0] nonpositive;
  wire [    CARRIERS*KEY_W-1:0] key;

  genvar c;
  genvar other;
  genvar l;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_key
      wire [DEFICIT_W-1:0] deficit = deficit_reg[c*DEFICIT_W+:DEFICIT_W];

      assign below_next[c] = fresh | (|floor_left_reg[c*COUNT_W+:COUNT_W]);
      assign nonpositive[c] = deficit[DEFICIT_W-1] | ~|deficit;

      // weight 0 sorts below every weighted carrier, then the deficit as offset binary
      assign key[c*KEY_W+:KEY_W] = {
        |weight[c*WEIGHT_W+:WEIGHT_W], ~deficit[DEFICIT_W-1], deficit[DEFICIT_W-2:0]
      };
    end
  endgenerate

  // pairwise order: beats[a CARRIERS + b] when carrier a ranks above carrier b
  wire [CARRIERS*CARRIERS-1:0] beats;

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_order
      for (other = 0; other < CARRIERS; other = other + 1) begin : g_pair
        if (c == other) begin : g_self
          assign beats[c*CARRIERS+other] = 1'b0;
        end else begin : g_versus
          localparam LOW = (c < other) ? c : other;
          localparam HIGH = (c < other) ? other : c;

          // the lower carrier comes first in the rotation unless the rotation
          // starts after it and at or before the higher one
          wire low_first = ~|rotate_reg[HIGH:LOW+1];
          wire rotation_first = (c < other) ? low_first : ~low_first;

          wire [KEY_W-1:0] key_self = key[c*KEY_W+:KEY_W];
          wire [KEY_W-1:0] key_other = key[other*KEY_W+:KEY_W];
          wire heavier = (c < other) ? (key_self >= key_other) : (key_self > key_other);

          assign beats[c*CARRIERS+other] = (below_next[c] & ~below_next[other])
              | (below_next[c] & below_next[other] & rotation_first)
              | (~below_next[c] & ~below_next[other] & heavier);
        end
      end
    end
  endgenerate

  // refill of the deficits, formed one cycle ahead
  reg [CARRIERS-1:0] eligible;
  reg [WEIGHT_W+1:0] weight_sum;
  reg [SHIFT_W-1:0] refill_shift;
  integer summand;
  integer shift;

  // A refill adds the weights times the smallest power of two that makes it
  // at least one cycle of slots. A smaller refill would let every deficit
  // fall by the shortfall each cycle, and the spare slots would go round
  // evenly instead of by weight.
  always @(*) begin
    weight_sum = {(WEIGHT_W + 2) {1'b0}};
    for (summand = 0; summand < CARRIERS; summand = summand + 1) begin
      eligible[summand] = ranked[summand] & ~below_next[summand] & (|work[summand*LANES+:LANES]);
      if (eligible[summand]) begin
        weight_sum = weight_sum + {2'b00, weight[summand*WEIGHT_W+:WEIGHT_W]};
      end
    end
    refill_shift = {SHIFT_W{1'b0}};
    for (shift = MAX_SHIFT; shift >= 0; shift = shift - 1) begin
      if (({{(32 - WEIGHT_W - 2) {1'b0}}, weight_sum} << shift) >= LANES) begin
        refill_shift = shift[SHIFT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_reg    <= {(CARRIERS * CARRIERS) {1'b0}};
      below_reg    <= {CARRIERS{1'b0}};
      eligible_reg <= {CARRIERS{1'b0}};
      grant_reg    <= {(CARRIERS * LANES) {1'b0}};
    end else begin
      beats_reg    <= beats;
      below_reg    <= below_next;
      eligible_reg <= eligible;
      grant_reg    <= grant;
    end
  end

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_refill
      always @(posedge clk) begin
        refill_reg[c*SUM_W+:SUM_W] <= ({{(SUM_W - WEIGHT_W) {1'b0}}, weight[c*WEIGHT_W+:WEIGHT_W]} << refill_shift);
      end
    end
  endgenerate

  // each lane takes the highest-ranked carrier with a checked candidate in it
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
        reg passed;
        integer rival;

        always @(*) begin
          passed = 1'b0;
          for (rival = 0; rival < CARRIERS; rival = rival + 1) begin
            if (head_ok[rival*LANES+l] && ranked[rival] && beats_reg[rival*CARRIERS+c]) begin
              passed = 1'b1;
            end
          end
        end

        assign grant[c*LANES+l] = head_ok[c*LANES+l] & ranked[c] & ~passed;
      end
    end
  endgenerate

  // slots, floor and deficit per carrier, from the grants of the previous cycle
  wire replenish = &(~eligible_reg | nonpositive);

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_account
      wire    [  COUNT_W-1:0] count = count_reg[c*COUNT_W+:COUNT_W];
      wire    [  COUNT_W-1:0] floor_left = floor_left_reg[c*COUNT_W+:COUNT_W];
      wire    [DEFICIT_W-1:0] deficit = deficit_reg[c*DEFICIT_W+:DEFICIT_W];

      reg     [   USED_W-1:0] issued;
      integer                 lane;

      always @(*) begin
        issued = {USED_W{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          issued = issued + {{(USED_W - 1) {1'b0}}, grant_reg[c*LANES+lane]};
        end
      end

      wire [COUNT_W-1:0] issued_count = {{(COUNT_W - USED_W) {1'b0}}, issued};
      wire [COUNT_W-1:0] count_total = count + issued_count;
      wire [COUNT_W-1:0] count_next = interval_end ? {COUNT_W{1'b0}} : count_total;

      // slots past the floor are spare, whatever group they were granted in
      wire beyond = issued_count > floor_left;
      wire [USED_W-1:0] spare_count = beyond ? issued - floor_left[USED_W-1:0] : {USED_W{1'b0}};
      wire [COUNT_W-1:0] floor_left_next = interval_end ? FLOOR_COUNT
          : (beyond ? {COUNT_W{1'b0}} : floor_left - issued_count);

      wire [SUM_W-1:0] refill = (replenish & eligible_reg[c]) ? refill_reg[c*SUM_W+:SUM_W] : {SUM_W{1'b0}};
      wire [SUM_W-1:0] sum = {{2{deficit[DEFICIT_W-1]}}, deficit} + refill
          - {{(SUM_W - USED_W) {1'b0}}, spare_reg[c*USED_W+:USED_W]};
      wire underflow = sum[SUM_W-1] & ~(&sum[SUM_W-2:DEFICIT_W-1]);
      wire [DEFICIT_W-1:0] deficit_next = underflow ? DEFICIT_MIN[DEFICIT_W-1:0] : sum[DEFICIT_W-1:0];

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[c*COUNT_W+:COUNT_W]          <= {COUNT_W{1'b0}};
          floor_left_reg[c*COUNT_W+:COUNT_W]     <= FLOOR_COUNT;
          deficit_reg[c*DEFICIT_W+:DEFICIT_W]    <= {DEFICIT_W{1'b0}};
          spare_reg[c*USED_W+:USED_W]            <= {USED_W{1'b0}};
          whole_reg[c]                           <= 1'b1;
          interval_slots_reg[c*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          interval_active_reg[c]                 <= 1'b0;
          slots_used_reg[c*USED_W+:USED_W]       <= {USED_W{1'b0}};
        end else begin
          count_reg[c*COUNT_W+:COUNT_W] <= count_next;
          floor_left_reg[c*COUNT_W+:COUNT_W] <= floor_left_next;
          deficit_reg[c*DEFICIT_W+:DEFICIT_W] <= active[c] ? deficit_next : {DEFICIT_W{1'b0}};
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

  assign below           = below_reg;
  assign interval_start  = interval_start_reg;
  assign interval_slots  = interval_slots_reg;
  assign interval_active = interval_active_reg;
  assign slots_used      = slots_used_reg;

endmodule
