`include "kb_defs.vh"

module kb_sched_decode #(
    parameter Q_W    = 5,
    parameter ADDR_W = `KB_SLOT_W + Q_W
) (
    input  wire                              enable,
    input  wire [                ADDR_W-1:0] addr,
    output wire [`KB_SET_SLOTS*(1<<Q_W)-1:0] bits
);

  localparam SLOTS = `KB_SET_SLOTS;
  localparam SLOT_W = `KB_SLOT_W;
  localparam RPL = 1 << Q_W;

  // slot and row one-hots, crossed
  reg [SLOTS-1:0] slot_hot;
  reg [RPL-1:0] row_hot;
  integer slot;
  integer row;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_hot[slot] = enable && addr[ADDR_W-1:Q_W] == slot[SLOT_W-1:0];
    end
    for (row = 0; row < RPL; row = row + 1) begin
      row_hot[row] = addr[Q_W-1:0] == row[Q_W-1:0];
    end
  end

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      assign bits[s*RPL+:RPL] = row_hot & {RPL{slot_hot[s]}};
    end
  endgenerate

endmodule
