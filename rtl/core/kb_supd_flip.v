`include "kb_defs.vh"

module kb_supd_flip #(
    parameter CARRIERS  = `KB_CARRIERS,
    parameter CARRIER_W = 2,
    parameter FLIP_W    = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [       CARRIERS-1:0] flush,
    input wire [CARRIERS*FLIP_W-1:0] spend,
    input wire [       CARRIERS-1:0] held,
    input wire [       CARRIERS-1:0] waiting,

    output wire [CARRIERS*FLIP_W-1:0] credit
);

  localparam SUM_W = FLIP_W + CARRIER_W + 1;
  localparam [SUM_W-1:0] BUDGET = `KB_FLIPS;
  localparam [SUM_W-1:0] SHARE = `KB_FLIP_SHARE;
  localparam [SUM_W-1:0] BANK = `KB_FLIP_BANK;
  localparam integer LAST_CARRIER_VALUE = CARRIERS - 1;
  localparam [CARRIER_W-1:0] LAST_CARRIER = LAST_CARRIER_VALUE[CARRIER_W-1:0];

  reg [CARRIERS*FLIP_W-1:0] credit_reg;
  reg [       CARRIERS-1:0] held_reg;
  reg [      CARRIER_W-1:0] rotate_reg;

  assign credit = credit_reg;

  // every carrier with flips waiting accrues its share, and the budget left over goes in
  // rotation, first to carriers whose head the credit held in the previous cycle
  reg [CARRIERS*SUM_W-1:0] accrual;

  always @(*) begin : share_logic
    integer carrier;
    integer pass;
    integer step;
    integer pick;
    reg [SUM_W-1:0] spare;
    reg [SUM_W-1:0] extra;
    spare = BUDGET;
    extra = {SUM_W{1'b0}};
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      accrual[carrier*SUM_W+:SUM_W] = waiting[carrier] ? SHARE : {SUM_W{1'b0}};
      spare = spare - accrual[carrier*SUM_W+:SUM_W];
    end
    for (pass = 0; pass < 2; pass = pass + 1) begin
      for (step = 0; step < CARRIERS; step = step + 1) begin
        pick = {{(32 - CARRIER_W) {1'b0}}, rotate_reg} + step;
        if (pick >= CARRIERS) begin
          pick = pick - CARRIERS;
        end
        if (waiting[pick] && (held_reg[pick] == (pass == 0))) begin
          extra = BANK - accrual[pick*SUM_W+:SUM_W];
          if (extra > spare) begin
            extra = spare;
          end
          accrual[pick*SUM_W+:SUM_W] = accrual[pick*SUM_W+:SUM_W] + extra;
          spare = spare - extra;
        end
      end
    end
  end

  always @(posedge clk) begin : credit_update
    integer carrier;
    reg [SUM_W-1:0] total;
    if (!rst_n) begin
      credit_reg <= {CARRIERS * FLIP_W{1'b0}};
      held_reg   <= {CARRIERS{1'b0}};
      rotate_reg <= {CARRIER_W{1'b0}};
    end else begin
      rotate_reg <= (rotate_reg == LAST_CARRIER) ? {CARRIER_W{1'b0}} : rotate_reg + 1'b1;
      held_reg   <= held & ~flush;
      for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
        total = {{(SUM_W - FLIP_W) {1'b0}}, credit_reg[carrier*FLIP_W+:FLIP_W]} -
            {{(SUM_W - FLIP_W) {1'b0}}, spend[carrier*FLIP_W+:FLIP_W]} +
            accrual[carrier*SUM_W+:SUM_W];
        if (flush[carrier]) begin
          credit_reg[carrier*FLIP_W+:FLIP_W] <= {FLIP_W{1'b0}};
        end else if (total > BANK) begin
          credit_reg[carrier*FLIP_W+:FLIP_W] <= BANK[FLIP_W-1:0];
        end else begin
          credit_reg[carrier*FLIP_W+:FLIP_W] <= total[FLIP_W-1:0];
        end
      end
    end
  end

endmodule
