module kb_supd_bank #(
    parameter WIDTH    = 44,
    parameter SOURCES  = 8,
    parameter BANK_W   = 4,
    parameter DEPTH    = 4,
    parameter DEPTH_W  = 2,
    parameter CREDITS  = 6,
    parameter CREDIT_W = 3,
    parameter KEY_W    = 8,
    parameter PROBE    = 1
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // writes of the apply stage, with the bank each one goes to
    input wire [        BANK_W-1:0] bank,
    input wire [       SOURCES-1:0] src_valid,
    input wire [SOURCES*BANK_W-1:0] src_bank,
    input wire [ SOURCES*WIDTH-1:0] src_data,
    input wire [       SOURCES-1:0] src_held,

    // the head write toward kb_wmem, and a credit it returns
    output wire             out_valid,
    output wire [WIDTH-1:0] out_data,
    input  wire             credit_return,

    // room for the judgment, and the writes held in the apply stage and the queue
    output wire [DEPTH_W:0] room,
    output wire [DEPTH_W:0] held,

    // a write whose low KEY_W bits match the key waits here, when PROBE is set
    input  wire [KEY_W-1:0] probe_key,
    output wire             pending
);

  localparam ROOM_W = DEPTH_W + 1;
  localparam TOTAL_W = CREDIT_W + ROOM_W;

  // routing into this bank
  reg [SOURCES-1:0] push;
  reg [ ROOM_W-1:0] incoming;
  reg               staged_hit;

  // The incoming count takes the writes of the apply stage before the flush gate, to keep the
  // flush off the judgment. A flush cycle judges nothing and empties the queue.
  always @(*) begin : route
    integer source;
    reg here;
    incoming   = {ROOM_W{1'b0}};
    staged_hit = 1'b0;
    for (source = 0; source < SOURCES; source = source + 1) begin
      here = (src_bank[source*BANK_W+:BANK_W] == bank);
      push[source] = src_valid[source] && here;
      incoming = incoming + {{(ROOM_W - 1) {1'b0}}, src_held[source] && here};
      if (push[source] && (src_data[source*WIDTH+:KEY_W] == probe_key)) begin
        staged_hit = 1'b1;
      end
    end
  end

  wire [ROOM_W-1:0] used;
  wire              probe_hit;

  kb_supd_wqueue #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .PTR_W  (DEPTH_W),
      .SOURCES(SOURCES),
      .KEY_W  (KEY_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (flush),
      .push_valid(push),
      .push_data (src_data),
      .out_valid (out_valid),
      .out_data  (out_data),
      .used      (used),
      .probe_key (probe_key),
      .probe_hit (probe_hit)
  );

  assign pending = (PROBE != 0) && (probe_hit || staged_hit);

  // a write takes a credit when it leaves for kb_wmem
  reg [CREDIT_W-1:0] credit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= CREDITS[CREDIT_W-1:0];
    end else begin
      credit_reg <= credit_reg + {{(CREDIT_W - 1) {1'b0}}, credit_return} -
          {{(CREDIT_W - 1) {1'b0}}, out_valid};
    end
  end

  // queued and staged writes hold their credit, and S_LAT bounds the queue
  wire [TOTAL_W-1:0] total = {{CREDIT_W{1'b0}}, used} + {{CREDIT_W{1'b0}}, incoming};
  wire [TOTAL_W-1:0] credit = {{ROOM_W{1'b0}}, credit_reg};
  wire [TOTAL_W-1:0] limit = (credit < DEPTH) ? credit : DEPTH;
  wire [TOTAL_W-1:0] free = (limit > total) ? limit - total : {TOTAL_W{1'b0}};

  assign room = free[ROOM_W-1:0];
  assign held = total[ROOM_W-1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  wire [CREDIT_W-1:0] free_high = free[TOTAL_W-1:ROOM_W];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
