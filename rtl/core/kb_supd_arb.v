`include "kb_defs.vh"

module kb_supd_arb #(
    parameter CARRIERS = `KB_CARRIERS,
    parameter FLIPS    = `KB_FLIPS,
    parameter VALIDATE = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [                   CARRIERS-1:0] flush,
    input wire [CARRIERS*$clog2(VALIDATE+1)-1:0] want,
    input wire [          CARRIERS*VALIDATE-1:0] applied,
    input wire [        CARRIERS*VALIDATE*2-1:0] applied_count,

    output reg  [CARRIERS*$clog2(VALIDATE+1)-1:0] alloc,
    output reg  [   CARRIERS*$clog2(FLIPS+1)-1:0] held_late,

    // engine loads, one cycle after validation
    output wire [                                  FLIPS-1:0] load_valid,
    output wire [FLIPS*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] load_carrier,
    output wire [FLIPS*(VALIDATE>1?$clog2(VALIDATE) : 1)-1:0] load_index
);

  localparam CARRIER_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1;
  localparam INDEX_W = (VALIDATE > 1) ? $clog2(VALIDATE) : 1;
  localparam WANT_W = $clog2(VALIDATE + 1);
  localparam COUNT_W = $clog2(FLIPS + 1);
  localparam [COUNT_W-1:0] MIN_SHARE = 2;
  localparam integer LAST_CARRIER_VALUE = CARRIERS - 1;
  localparam [CARRIER_W-1:0] LAST_CARRIER = LAST_CARRIER_VALUE[CARRIER_W-1:0];

  reg [          FLIPS-1:0] load_valid_reg;
  reg [FLIPS*CARRIER_W-1:0] load_carrier_reg;
  reg [  FLIPS*INDEX_W-1:0] load_index_reg;

  assign load_valid   = load_valid_reg;
  assign load_carrier = load_carrier_reg;
  assign load_index   = load_index_reg;

  // engine occupancy two and three cycles ahead
  reg [           FLIPS-1:0] busy_soon_reg;
  reg [           FLIPS-1:0] busy_late_reg;
  reg [ FLIPS*CARRIER_W-1:0] owner_reg;
  reg [       CARRIER_W-1:0] rotate_reg;

  reg [           FLIPS-1:0] free;
  reg [CARRIERS*COUNT_W-1:0] held_soon;
  reg [CARRIERS*COUNT_W-1:0] share;
  reg [CARRIERS*COUNT_W-1:0] start;
  reg [           FLIPS-1:0] assign_valid;
  reg [ FLIPS*CARRIER_W-1:0] assign_carrier;
  reg [   FLIPS*INDEX_W-1:0] assign_index;

  always @(*) begin : share_logic
    integer engine;
    integer carrier;
    integer step;
    reg [COUNT_W-1:0] free_count;
    reg [COUNT_W-1:0] base_total;
    reg [COUNT_W-1:0] spare;
    reg [COUNT_W-1:0] base;
    reg [COUNT_W-1:0] wanted;
    reg [COUNT_W-1:0] extra;
    reg [COUNT_W-1:0] running;
    integer pick;

    free = ~busy_soon_reg;
    free_count = {COUNT_W{1'b0}};
    for (engine = 0; engine < FLIPS; engine = engine + 1) begin
      free_count = free_count + {{(COUNT_W - 1) {1'b0}}, free[engine]};
    end

    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      held_soon[carrier*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      held_late[carrier*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      for (engine = 0; engine < FLIPS; engine = engine + 1) begin
        if (owner_reg[engine*CARRIER_W+:CARRIER_W] == carrier[CARRIER_W-1:0]) begin
          held_soon[carrier*COUNT_W+:COUNT_W] = held_soon[carrier*COUNT_W+:COUNT_W] +
              {{(COUNT_W - 1) {1'b0}}, busy_soon_reg[engine]};
          held_late[carrier*COUNT_W+:COUNT_W] = held_late[carrier*COUNT_W+:COUNT_W] +
              {{(COUNT_W - 1) {1'b0}}, busy_late_reg[engine]};
        end
      end
    end

    // minimum share first
    base_total = {COUNT_W{1'b0}};
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      wanted = {{(COUNT_W - WANT_W) {1'b0}}, want[carrier*WANT_W+:WANT_W]};
      if (held_soon[carrier*COUNT_W+:COUNT_W] >= MIN_SHARE) begin
        base = {COUNT_W{1'b0}};
      end else begin
        base = MIN_SHARE - held_soon[carrier*COUNT_W+:COUNT_W];
      end
      if (base > wanted) begin
        base = wanted;
      end
      share[carrier*COUNT_W+:COUNT_W] = base;
      base_total = base_total + base;
    end
    spare = (free_count > base_total) ? free_count - base_total : {COUNT_W{1'b0}};

    // spare engines in rotation
    for (step = 0; step < CARRIERS; step = step + 1) begin
      pick = {{(32 - CARRIER_W) {1'b0}}, rotate_reg} + step;
      if (pick >= CARRIERS) begin
        pick = pick - CARRIERS;
      end
      wanted = {{(COUNT_W - WANT_W) {1'b0}}, want[pick*WANT_W+:WANT_W]};
      base   = share[pick*COUNT_W+:COUNT_W];
      extra  = wanted - base;
      if (extra > spare) begin
        extra = spare;
      end
      share[pick*COUNT_W+:COUNT_W] = base + extra;
      spare = spare - extra;
    end

    running = {COUNT_W{1'b0}};
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      start[carrier*COUNT_W+:COUNT_W] = running;
      running = running + share[carrier*COUNT_W+:COUNT_W];
      alloc[carrier*WANT_W+:WANT_W] = share[carrier*COUNT_W+:WANT_W];
    end

    // free engines in index order, handed out carrier by carrier
    running = {COUNT_W{1'b0}};
    for (engine = 0; engine < FLIPS; engine = engine + 1) begin
      assign_valid[engine] = 1'b0;
      assign_carrier[engine*CARRIER_W+:CARRIER_W] = {CARRIER_W{1'b0}};
      assign_index[engine*INDEX_W+:INDEX_W] = {INDEX_W{1'b0}};
      for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
        if (free[engine] && (running >= start[carrier*COUNT_W+:COUNT_W]) &&
            (running < start[carrier*COUNT_W+:COUNT_W] + share[carrier*COUNT_W+:COUNT_W])) begin
          assign_valid[engine] = 1'b1;
          assign_carrier[engine*CARRIER_W+:CARRIER_W] = carrier[CARRIER_W-1:0];
          assign_index[engine*INDEX_W+:INDEX_W] =
              running[INDEX_W-1:0] - start[carrier*COUNT_W+:INDEX_W];
        end
      end
      running = running + {{(COUNT_W - 1) {1'b0}}, free[engine]};
    end
  end

  // loads of the results that were applied
  reg [FLIPS-1:0] take;
  reg [FLIPS-1:0] take_long;
  reg [FLIPS-1:0] take_longest;

  always @(*) begin : take_logic
    integer                 engine;
    reg     [CARRIER_W-1:0] carrier;
    reg     [  INDEX_W-1:0] index;
    reg     [          1:0] count;
    for (engine = 0; engine < FLIPS; engine = engine + 1) begin
      carrier = assign_carrier[engine*CARRIER_W+:CARRIER_W];
      index = assign_index[engine*INDEX_W+:INDEX_W];
      count = applied_count[(carrier*VALIDATE+index)*2+:2];
      take[engine] = assign_valid[engine] && applied[carrier*VALIDATE+index] && !flush[carrier];
      take_long[engine] = take[engine] && (count >= 2'd2);
      take_longest[engine] = take[engine] && (count == 2'd3);
    end
  end

  always @(posedge clk) begin : state_update
    integer engine;
    if (!rst_n) begin
      busy_soon_reg <= {FLIPS{1'b0}};
      busy_late_reg <= {FLIPS{1'b0}};
      owner_reg <= {FLIPS * CARRIER_W{1'b0}};
      rotate_reg <= {CARRIER_W{1'b0}};
      load_valid_reg <= {FLIPS{1'b0}};
    end else begin
      rotate_reg <= (rotate_reg == LAST_CARRIER) ? {CARRIER_W{1'b0}} : rotate_reg + 1'b1;
      load_valid_reg <= take;
      for (engine = 0; engine < FLIPS; engine = engine + 1) begin
        if (take[engine]) begin
          owner_reg[engine*CARRIER_W+:CARRIER_W] <= assign_carrier[engine*CARRIER_W+:CARRIER_W];
          busy_soon_reg[engine] <= take_long[engine];
          busy_late_reg[engine] <= take_longest[engine];
        end else begin
          busy_soon_reg[engine] <= busy_late_reg[engine] &&
              !flush[owner_reg[engine*CARRIER_W+:CARRIER_W]];
          busy_late_reg[engine] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    load_carrier_reg <= assign_carrier;
    load_index_reg   <= assign_index;
  end

endmodule
