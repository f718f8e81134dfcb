`include "kb_defs.vh"

module kb_sched_arb #(
    parameter CARRIERS  = `KB_CARRIERS,
    parameter LANES     = `KB_LANES,
    parameter INTERVAL  = `KB_INTERVAL,
    parameter FLOOR     = `KB_FLOOR,
    parameter COUNT_W   = $clog2(LANES * INTERVAL + 1),
    parameter USED_W    = $clog2(LANES + 1),
    parameter DEFICIT_W = `KB_WEIGHT_W + 8
) (
    input wire clk,
    input wire rst_n,

    // carrier state
    input wire [             CARRIERS-1:0] active,
    input wire [             CARRIERS-1:0] ranked,
    input wire [CARRIERS*`KB_WEIGHT_W-1:0] weight,

    // ready work per carrier and lane, slice c LANES + l
    input  wire [CARRIERS*LANES-1:0] ready_any,
    output wire [CARRIERS*LANES-1:0] grant,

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
  localparam [CYCLE_W-1:0] INTERVAL_END = INTERVAL_END_VALUE[CYCLE_W-1:0];
  localparam [COUNT_W-1:0] FLOOR_COUNT = FLOOR[COUNT_W-1:0];
  localparam [SUM_W-1:0] DEFICIT_MIN = {{3{1'b1}}, {(DEFICIT_W - 1) {1'b0}}};

  // interval timing and the one-hot start of the floor rotation
  reg  [ CYCLE_W-1:0] cycle_reg;
  reg                 interval_start_reg;
  reg  [CARRIERS-1:0] rotate_reg;

  wire                interval_end = (cycle_reg == INTERVAL_END);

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
  reg  [          CARRIERS-1:0] floor_reg;
  reg  [CARRIERS*DEFICIT_W-1:0] deficit_reg;
  reg  [          CARRIERS-1:0] whole_reg;
  reg  [  CARRIERS*COUNT_W-1:0] interval_slots_reg;
  reg  [          CARRIERS-1:0] interval_active_reg;
  reg  [   CARRIERS*USED_W-1:0] slots_used_reg;

  wire [          CARRIERS-1:0] below = ranked & floor_reg;
  wire [          CARRIERS-1:0] has_ready;
  wire [          CARRIERS-1:0] nonpositive;
  wire [    CARRIERS*KEY_W-1:0] key;

  genvar c;
  genvar other;
  genvar l;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_key
      wire [DEFICIT_W-1:0] deficit = deficit_reg[c*DEFICIT_W+:DEFICIT_W];

      assign has_ready[c] = |ready_any[c*LANES+:LANES];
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

          assign beats[c*CARRIERS+other] = (below[c] & ~below[other])
              | (below[c] & below[other] & rotation_first)
              | (~below[c] & ~below[other] & heavier);
        end
      end
    end
  endgenerate

  // each lane takes the highest-ranked carrier with ready work in it
  reg     [CARRIERS*LANES-1:0] candidate;
  integer                      slice;

  always @(*) begin
    for (slice = 0; slice < CARRIERS * LANES; slice = slice + 1) begin
      candidate[slice] = ready_any[slice] & ranked[slice/LANES];
    end
  end

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
        reg passed;
        integer rival;

        always @(*) begin
          passed = 1'b0;
          for (rival = 0; rival < CARRIERS; rival = rival + 1) begin
            if (candidate[rival*LANES+l] && beats[rival*CARRIERS+c]) begin
              passed = 1'b1;
            end
          end
        end

        assign grant[c*LANES+l] = candidate[c*LANES+l] & ~passed;
      end
    end
  endgenerate

  // slots, floor and deficit per carrier
  wire [CARRIERS-1:0] eligible = ranked & ~floor_reg & has_ready;
  wire replenish = &(~eligible | nonpositive);

  // A refill adds the weights times the smallest power of two that makes it
  // at least one cycle of slots. A smaller refill would let every deficit
  // fall by the shortfall each cycle, and the spare slots would go round
  // evenly instead of by weight.
  reg [WEIGHT_W+1:0] weight_sum;
  reg [SHIFT_W-1:0] refill_shift;
  integer summand;
  integer shift;

  always @(*) begin
    weight_sum = {(WEIGHT_W + 2) {1'b0}};
    for (summand = 0; summand < CARRIERS; summand = summand + 1) begin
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

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_account
      wire    [  COUNT_W-1:0] count = count_reg[c*COUNT_W+:COUNT_W];
      wire    [DEFICIT_W-1:0] deficit = deficit_reg[c*DEFICIT_W+:DEFICIT_W];
      wire    [ WEIGHT_W-1:0] carrier_weight = weight[c*WEIGHT_W+:WEIGHT_W];

      reg     [   USED_W-1:0] issued;
      integer                 lane;

      always @(*) begin
        issued = {USED_W{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          issued = issued + {{(USED_W - 1) {1'b0}}, grant[c*LANES+lane]};
        end
      end

      wire [COUNT_W-1:0] count_total = count + {{(COUNT_W - USED_W) {1'b0}}, issued};
      wire [COUNT_W-1:0] count_next = interval_end ? {COUNT_W{1'b0}} : count_total;

      // spare slots and the replenish add
      wire [USED_W-1:0] spare = floor_reg[c] ? {USED_W{1'b0}} : issued;
      wire [   SUM_W-1:0] refill = (replenish & eligible[c]) ? ({{(SUM_W - WEIGHT_W) {1'b0}}, carrier_weight} << refill_shift) : {SUM_W{1'b0}};
      wire [   SUM_W-1:0] sum = {{2{deficit[DEFICIT_W-1]}}, deficit} + refill - {{(SUM_W - USED_W) {1'b0}}, spare};
      wire underflow = sum[SUM_W-1] & ~(&sum[SUM_W-2:DEFICIT_W-1]);
      wire [DEFICIT_W-1:0] deficit_next = underflow ? DEFICIT_MIN[DEFICIT_W-1:0] : sum[DEFICIT_W-1:0];

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[c*COUNT_W+:COUNT_W]          <= {COUNT_W{1'b0}};
          floor_reg[c]                           <= 1'b1;
          deficit_reg[c*DEFICIT_W+:DEFICIT_W]    <= {DEFICIT_W{1'b0}};
          whole_reg[c]                           <= 1'b1;
          interval_slots_reg[c*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          interval_active_reg[c]                 <= 1'b0;
          slots_used_reg[c*USED_W+:USED_W]       <= {USED_W{1'b0}};
        end else begin
          count_reg[c*COUNT_W+:COUNT_W] <= count_next;
          floor_reg[c] <= (count_next < FLOOR_COUNT);
          deficit_reg[c*DEFICIT_W+:DEFICIT_W] <= active[c] ? deficit_next : {DEFICIT_W{1'b0}};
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
