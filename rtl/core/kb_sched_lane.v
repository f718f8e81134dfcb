`include "kb_defs.vh"

module kb_sched_lane #(
    parameter LANE   = 0,
    parameter LANES  = `KB_LANES,
    parameter ROWS   = `KB_ROWS,
    parameter ADDR_W = `KB_SLOT_W + $clog2((ROWS + LANES - 1) / LANES)
) (
    input wire clk,
    input wire rst_n,

    // carrier state
    input wire                     flush,
    input wire                     skip_off,
    input wire [`KB_SET_SLOTS-1:0] slot_active,
    input wire                     leave,
    input wire [   `KB_SLOT_W-1:0] leave_slot,

    // write report of the lane bank
    input wire              wr_valid,
    input wire [ADDR_W-1:0] wr_addr,
    input wire              wr_nonzero,

    // releases of this carrier's codewords in the lane
    input wire [         1:0] rel_valid,
    input wire [2*ADDR_W-1:0] rel_addr,
    input wire [         1:0] rel_dirty,

    // issue
    input  wire              grant,
    output wire              ready_any,
    output wire [ADDR_W-1:0] pick_addr,

    // nonzero codewords of leave_slot
    output wire [(1 << (ADDR_W - `KB_SLOT_W))-1:0] leave_nonzero
);

  localparam SLOTS = `KB_SET_SLOTS;
  localparam SLOT_W = `KB_SLOT_W;
  localparam Q_W = ADDR_W - SLOT_W;
  localparam RPL = 1 << Q_W;
  localparam POSITIONS = SLOTS * RPL;
  localparam integer LAST_VALUE = POSITIONS - 1;
  localparam [ADDR_W-1:0] LAST_POSITION = LAST_VALUE[ADDR_W-1:0];
  localparam [POSITIONS-1:0] ONE = {{(POSITIONS - 1) {1'b0}}, 1'b1};

  // positions whose row lies inside the block
  function [POSITIONS-1:0] exists_mask;
    input integer lane;
    integer position;
    begin
      exists_mask = {POSITIONS{1'b0}};
      for (position = 0; position < POSITIONS; position = position + 1) begin
        exists_mask[position] = (LANES * (position % RPL) + lane < ROWS);
      end
    end
  endfunction

  // positions whose address has bit b set
  function [POSITIONS-1:0] address_mask;
    input integer bit_index;
    integer position;
    begin
      address_mask = {POSITIONS{1'b0}};
      for (position = 0; position < POSITIONS; position = position + 1) begin
        address_mask[position] = ((position >> bit_index) % 2) == 1;
      end
    end
  endfunction

  localparam [POSITIONS-1:0] EXISTS = exists_mask(LANE);

  reg     [POSITIONS-1:0] dirty_reg;
  reg     [POSITIONS-1:0] inflight_reg;
  reg     [POSITIONS-1:0] nonzero_reg;
  reg     [   ADDR_W-1:0] pointer_reg;

  // slot masks
  reg     [POSITIONS-1:0] active_bits;
  reg     [POSITIONS-1:0] leave_bits;
  integer                 slot;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      active_bits[slot*RPL+:RPL] = {RPL{slot_active[slot]}};
      leave_bits[slot*RPL+:RPL]  = {RPL{leave && leave_slot == slot[SLOT_W-1:0]}};
    end
  end

  // ready codewords
  wire [POSITIONS-1:0] ready = EXISTS & active_bits & ~inflight_reg & (dirty_reg | {POSITIONS{skip_off}});

  // first ready position at or after the pointer, wrapping
  wire [POSITIONS-1:0] below_pointer = (ONE << pointer_reg) - 1'b1;
  wire [POSITIONS-1:0] upper = ready & ~below_pointer;
  wire [POSITIONS-1:0] candidates = (|upper) ? upper : ready;

  // lowest set bit
  wire [POSITIONS-1:0] first = candidates & (~candidates + 1'b1);

  genvar b;
  generate
    for (b = 0; b < ADDR_W; b = b + 1) begin : g_encode
      localparam [POSITIONS-1:0] MASK = address_mask(b);
      assign pick_addr[b] = |(first & MASK);
    end
  endgenerate

  assign ready_any = |ready;

  // decoded events
  wire [POSITIONS-1:0] issue_bits = grant ? first : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] write_bits = wr_valid ? (ONE << wr_addr) : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] release0_bits = rel_valid[0] ? (ONE << rel_addr[0+:ADDR_W]) : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] release1_bits = rel_valid[1] ? (ONE << rel_addr[ADDR_W+:ADDR_W]) : {POSITIONS{1'b0}};

  // a discarded result marks its codeword dirty only while its set is active
  wire [POSITIONS-1:0] dirty_set = (write_bits & {POSITIONS{wr_nonzero}})
       | (release0_bits & {POSITIONS{rel_dirty[0]}} & active_bits)
       | (release1_bits & {POSITIONS{rel_dirty[1]}} & active_bits);
  wire [POSITIONS-1:0] dirty_clear = issue_bits | (write_bits & {POSITIONS{~wr_nonzero}});

  // a set beats a clear, and a leaving slot or a flush beats both
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      dirty_reg    <= {POSITIONS{1'b0}};
      inflight_reg <= {POSITIONS{1'b0}};
      nonzero_reg  <= {POSITIONS{1'b0}};
    end else begin
      dirty_reg <= ~leave_bits & (dirty_set | (dirty_reg & ~dirty_clear));
      inflight_reg <= issue_bits | (inflight_reg & ~release0_bits & ~release1_bits);
      nonzero_reg  <= ~leave_bits & ((write_bits & {POSITIONS{wr_nonzero}}) | (nonzero_reg & ~write_bits));
    end
  end

  // scan pointer
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pointer_reg <= {ADDR_W{1'b0}};
    end else if (grant) begin
      pointer_reg <= (pick_addr == LAST_POSITION) ? {ADDR_W{1'b0}} : pick_addr + 1'b1;
    end
  end

  assign leave_nonzero = nonzero_reg[leave_slot*RPL+:RPL];

endmodule
