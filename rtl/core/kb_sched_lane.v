`include "kb_defs.vh"

module kb_sched_lane #(
    parameter LANE   = 0,
    parameter LANES  = `KB_LANES,
    parameter ROWS   = `KB_ROWS,
    parameter DEPTH  = `KB_SCHED_DEPTH,
    parameter Q_W    = $clog2((ROWS + LANES - 1) / LANES),
    parameter ADDR_W = `KB_SLOT_W + Q_W
) (
    input wire clk,
    input wire rst_n,

    // carrier state of this cycle
    input wire                               flush,
    input wire                               skip_off,
    input wire [          `KB_SET_SLOTS-1:0] slot_active,
    input wire                               leave,
    input wire [             `KB_SLOT_W-1:0] leave_slot,
    input wire [            `KB_EPOCH_W-1:0] win_epoch,
    input wire [`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,

    // carrier state of the previous cycle for the search, and of the cycle
    // before it for the stamps of the positions taken
    input wire                               scan_skip,
    input wire [          `KB_SET_SLOTS-1:0] scan_active,
    input wire [            `KB_EPOCH_W-1:0] stamp_epoch,
    input wire [`KB_SET_SLOTS*`KB_GEN_W-1:0] stamp_gen,

    // write report of the lane bank
    input wire              wr_valid,
    input wire [ADDR_W-1:0] wr_addr,
    input wire              wr_nonzero,

    // releases of this carrier's codewords in the lane
    input wire [         1:0] rel_valid,
    input wire [2*ADDR_W-1:0] rel_addr,
    input wire [         1:0] rel_dirty,

    // head candidate and grant
    input  wire                   ranked,
    input  wire                   grant,
    output wire                   head_valid,
    output wire                   head_ok,
    output wire                   head_drop,
    output wire [     ADDR_W-1:0] head_addr,
    output wire [`KB_EPOCH_W-1:0] head_epoch,
    output wire [  `KB_GEN_W-1:0] head_gen,
    output wire                   work,

    // nonzero codewords of leave_slot
    output wire [(1 << Q_W)-1:0] leave_nonzero
);

  localparam SLOTS = `KB_SET_SLOTS;
  localparam SLOT_W = `KB_SLOT_W;
  localparam GEN_W = `KB_GEN_W;
  localparam EPOCH_W = `KB_EPOCH_W;
  localparam RPL = 1 << Q_W;
  localparam POSITIONS = SLOTS * RPL;
  localparam ENTRY_W = ADDR_W + EPOCH_W + GEN_W;
  localparam integer LAST_VALUE = POSITIONS - 1;
  localparam [ADDR_W-1:0] LAST_POSITION = LAST_VALUE[ADDR_W-1:0];

  // candidate entry {addr, epoch, generation}
  localparam ENTRY_GEN_LSB = 0;
  localparam ENTRY_EPOCH_LSB = ENTRY_GEN_LSB + GEN_W;
  localparam ENTRY_ADDR_LSB = ENTRY_EPOCH_LSB + EPOCH_W;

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

  // lowest set bit of a group through a parallel prefix, so no carry chain
  function [RPL-1:0] lowest;
    input [RPL-1:0] bits;
    reg [RPL-1:0] prefix;
    integer span;
    begin
      prefix = bits;
      for (span = 1; span < RPL; span = span * 2) begin
        prefix = prefix | (prefix << span);
      end
      lowest = bits & ~(prefix << 1);
    end
  endfunction

  // index of a one-hot group bit
  function [Q_W-1:0] encode;
    input [RPL-1:0] one_hot;
    integer row;
    begin
      encode = {Q_W{1'b0}};
      for (row = 0; row < RPL; row = row + 1) begin
        encode = encode | (one_hot[row] ? row[Q_W-1:0] : {Q_W{1'b0}});
      end
    end
  endfunction

  localparam [POSITIONS-1:0] EXISTS = exists_mask(LANE);

  reg [POSITIONS-1:0] dirty_reg;
  reg [POSITIONS-1:0] inflight_reg;
  reg [POSITIONS-1:0] held_reg;
  reg [POSITIONS-1:0] nonzero_reg;
  reg [ADDR_W-1:0] pointer_reg;
  reg [DEPTH-1:0] entry_valid_reg;
  reg [DEPTH*ENTRY_W-1:0] entry_reg;

  // scan stage registers per slot: the first open position at or after the
  // pointer, and the first open position of the slot for a wrapped scan
  reg [SLOTS-1:0] upper_any_reg;
  reg [SLOTS*Q_W-1:0] upper_row_reg;
  reg [SLOTS-1:0] wrap_any_reg;
  reg [SLOTS*Q_W-1:0] wrap_row_reg;

  // slot masks
  reg [POSITIONS-1:0] active_bits;
  reg [POSITIONS-1:0] scan_bits;
  reg [POSITIONS-1:0] leave_bits;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      active_bits[slot*RPL+:RPL] = {RPL{slot_active[slot]}};
      scan_bits[slot*RPL+:RPL]   = {RPL{scan_active[slot]}};
      leave_bits[slot*RPL+:RPL]  = {RPL{leave && leave_slot == slot[SLOT_W-1:0]}};
    end
  end

  // ready codewords, and those the scan may still take
  wire [POSITIONS-1:0] ready = EXISTS & active_bits & ~inflight_reg & (dirty_reg | {POSITIONS{skip_off}});
  wire [POSITIONS-1:0] open = EXISTS & scan_bits & ~inflight_reg & ~held_reg & (dirty_reg | {POSITIONS{scan_skip}});

  // take: the first registered slot at or after the pointer, else the first
  // slot of a wrapped scan
  reg [SLOT_W-1:0] found_slot;
  reg [Q_W-1:0] found_row;
  reg found_upper;
  integer pick;

  always @(*) begin
    found_slot  = {SLOT_W{1'b0}};
    found_row   = {Q_W{1'b0}};
    found_upper = |upper_any_reg;
    for (pick = SLOTS - 1; pick >= 0; pick = pick - 1) begin
      if (found_upper ? upper_any_reg[pick] : wrap_any_reg[pick]) begin
        found_slot = pick[SLOT_W-1:0];
        found_row  = found_upper ? upper_row_reg[pick*Q_W+:Q_W] : wrap_row_reg[pick*Q_W+:Q_W];
      end
    end
  end

  wire found_any = |wrap_any_reg;
  wire [ADDR_W-1:0] found_addr = {found_slot, found_row};
  wire push = found_any & ~entry_valid_reg[DEPTH-1];
  wire [POSITIONS-1:0] push_bits;

  kb_sched_decode #(
      .Q_W   (Q_W),
      .ADDR_W(ADDR_W)
  ) u_push_decode (
      .enable(push),
      .addr  (found_addr),
      .bits  (push_bits)
  );

  // Search for the next cycle from the open positions of this one, less the
  // position taken now. The positions at or after the next pointer are the
  // slots above its slot, and in its slot the rows at or above its row.
  wire last_taken = found_addr == LAST_POSITION;
  wire [SLOT_W-1:0] next_slot = push ? found_slot : pointer_reg[ADDR_W-1-:SLOT_W];
  wire [Q_W-1:0] next_row = push ? found_row : pointer_reg[Q_W-1:0];

  reg [SLOTS-1:0] slot_above;
  reg [SLOTS-1:0] slot_same;
  reg [RPL-1:0] row_from;
  integer row;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_above[slot] = (push && last_taken) || slot[SLOT_W-1:0] > next_slot;
      slot_same[slot]  = slot[SLOT_W-1:0] == next_slot;
    end
    for (row = 0; row < RPL; row = row + 1) begin
      row_from[row] = push ? row[Q_W-1:0] > next_row : row[Q_W-1:0] >= next_row;
    end
  end

  wire [POSITIONS-1:0] remaining_open = open & ~push_bits;

  reg [SLOTS-1:0] upper_any;
  reg [SLOTS*Q_W-1:0] upper_row;
  reg [SLOTS-1:0] wrap_any;
  reg [SLOTS*Q_W-1:0] wrap_row;
  reg [RPL-1:0] slot_open;
  reg [RPL-1:0] slot_upper;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_open = remaining_open[slot*RPL+:RPL];
      slot_upper = slot_open & ({RPL{slot_above[slot]}} | ({RPL{slot_same[slot]}} & row_from));
      upper_any[slot] = |slot_upper;
      upper_row[slot*Q_W+:Q_W] = encode(lowest(slot_upper));
      wrap_any[slot] = |slot_open;
      wrap_row[slot*Q_W+:Q_W] = encode(lowest(slot_open));
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      upper_any_reg <= {SLOTS{1'b0}};
      wrap_any_reg  <= {SLOTS{1'b0}};
    end else begin
      upper_any_reg <= upper_any;
      wrap_any_reg  <= wrap_any;
    end
  end

  always @(posedge clk) begin
    upper_row_reg <= upper_row;
    wrap_row_reg  <= wrap_row;
  end

  assign work = |ready;

  // head check against the window of this cycle
  wire [ENTRY_W-1:0] head = entry_reg[0+:ENTRY_W];
  wire [ SLOT_W-1:0] head_slot = head[ENTRY_ADDR_LSB+Q_W+:SLOT_W];

  assign head_valid = entry_valid_reg[0];
  assign head_addr  = head[ENTRY_ADDR_LSB+:ADDR_W];
  assign head_epoch = head[ENTRY_EPOCH_LSB+:EPOCH_W];
  assign head_gen   = head[ENTRY_GEN_LSB+:GEN_W];

  wire [POSITIONS-1:0] head_bits;

  kb_sched_decode #(
      .Q_W   (Q_W),
      .ADDR_W(ADDR_W)
  ) u_head_decode (
      .enable(head_valid),
      .addr  (head_addr),
      .bits  (head_bits)
  );

  // slot selects as plain multiplexers
  reg [GEN_W-1:0] head_window_gen;
  reg head_slot_active;
  reg [GEN_W-1:0] found_gen;
  reg [RPL-1:0] leave_column;

  always @(*) begin
    head_window_gen = {GEN_W{1'b0}};
    head_slot_active = 1'b0;
    found_gen = {GEN_W{1'b0}};
    leave_column = {RPL{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (head_slot == slot[SLOT_W-1:0]) begin
        head_window_gen  = win_gen[slot*GEN_W+:GEN_W];
        head_slot_active = slot_active[slot];
      end
      if (found_slot == slot[SLOT_W-1:0]) begin
        found_gen = stamp_gen[slot*GEN_W+:GEN_W];
      end
      if (leave_slot == slot[SLOT_W-1:0]) begin
        leave_column = nonzero_reg[slot*RPL+:RPL];
      end
    end
  end

  wire head_current = head_epoch == win_epoch && head_gen == head_window_gen;
  wire head_ready = head_slot_active & (|(dirty_reg & head_bits) | skip_off);

  assign head_ok   = head_valid & head_current & head_ready;
  assign head_drop = head_valid & ranked & ~(head_current & head_ready);

  // candidate queue
  wire pop = grant | head_drop;
  wire [ENTRY_W-1:0] stamp = {found_addr, stamp_epoch, found_gen};

  reg [DEPTH-1:0] shifted_valid;
  reg [DEPTH*ENTRY_W-1:0] shifted;
  reg [DEPTH-1:0] entry_valid_next;
  reg [DEPTH*ENTRY_W-1:0] entry_next;
  reg placed;
  integer entry;

  always @(*) begin
    if (pop) begin
      shifted_valid = {1'b0, entry_valid_reg[DEPTH-1:1]};
      shifted = {{ENTRY_W{1'b0}}, entry_reg[DEPTH*ENTRY_W-1:ENTRY_W]};
    end else begin
      shifted_valid = entry_valid_reg;
      shifted = entry_reg;
    end
    entry_valid_next = shifted_valid;
    entry_next = shifted;
    placed = 1'b0;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (push && !placed && !shifted_valid[entry]) begin
        entry_valid_next[entry] = 1'b1;
        entry_next[entry*ENTRY_W+:ENTRY_W] = stamp;
        placed = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      entry_valid_reg <= {DEPTH{1'b0}};
    end else begin
      entry_valid_reg <= entry_valid_next;
    end
  end

  always @(posedge clk) begin
    entry_reg <= entry_next;
  end

  // decoded events
  wire [POSITIONS-1:0] issue_bits = grant ? head_bits : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] pop_bits = pop ? head_bits : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] write_bits;
  wire [POSITIONS-1:0] release0_bits;
  wire [POSITIONS-1:0] release1_bits;

  kb_sched_decode #(
      .Q_W   (Q_W),
      .ADDR_W(ADDR_W)
  ) u_write_decode (
      .enable(wr_valid),
      .addr  (wr_addr),
      .bits  (write_bits)
  );

  kb_sched_decode #(
      .Q_W   (Q_W),
      .ADDR_W(ADDR_W)
  ) u_release0_decode (
      .enable(rel_valid[0]),
      .addr  (rel_addr[0+:ADDR_W]),
      .bits  (release0_bits)
  );

  kb_sched_decode #(
      .Q_W   (Q_W),
      .ADDR_W(ADDR_W)
  ) u_release1_decode (
      .enable(rel_valid[1]),
      .addr  (rel_addr[ADDR_W+:ADDR_W]),
      .bits  (release1_bits)
  );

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
      held_reg     <= {POSITIONS{1'b0}};
      nonzero_reg  <= {POSITIONS{1'b0}};
    end else begin
      dirty_reg <= ~leave_bits & (dirty_set | (dirty_reg & ~dirty_clear));
      inflight_reg <= issue_bits | (inflight_reg & ~release0_bits & ~release1_bits);
      held_reg <= push_bits | (held_reg & ~pop_bits);
      nonzero_reg <= ~leave_bits & ((write_bits & {POSITIONS{wr_nonzero}}) | (nonzero_reg & ~write_bits));
    end
  end

  // scan pointer
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pointer_reg <= {ADDR_W{1'b0}};
    end else if (push) begin
      pointer_reg <= (found_addr == LAST_POSITION) ? {ADDR_W{1'b0}} : found_addr + 1'b1;
    end
  end

  assign leave_nonzero = leave_column;

endmodule
