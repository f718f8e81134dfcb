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
    input wire [          `KB_SET_SLOTS-1:0] win_active,
    input wire [          `KB_SET_SLOTS-1:0] slot_active,
    input wire                               depart,
    input wire                               closed,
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

  localparam SEARCH_W = 2 * SLOTS * (Q_W + 1);
  localparam [RPL-1:0] FIRST_ROW = 1;

  // rows of one slot
  function [RPL-1:0] slot_rows;
    input [POSITIONS-1:0] bits;
    input [SLOT_W-1:0] index;
    integer select;
    begin
      slot_rows = {RPL{1'b0}};
      for (select = 0; select < SLOTS; select = select + 1) begin
        slot_rows = slot_rows | (index == select[SLOT_W-1:0] ? bits[select*RPL+:RPL] : {RPL{1'b0}});
      end
    end
  endfunction

  // rows past a row, or from it on
  function [RPL-1:0] rows_after;
    input [Q_W-1:0] start;
    input inclusive;
    integer row;
    begin
      for (row = 0; row < RPL; row = row + 1) begin
        rows_after[row] = row[Q_W-1:0] > start || inclusive && row[Q_W-1:0] == start;
      end
    end
  endfunction

  // Search registers for one outcome of the take: {upper any, upper rows,
  // wrap any, wrap rows}. The slot of the next pointer keeps its rows from
  // the pointer on, the slots above it their first open row and the slot of
  // a take its rows less the one taken. A take of the last position wraps
  // the pointer, so every slot is then above it.
  function [SEARCH_W-1:0] arrange;
    input [SLOT_W-1:0] next_slot;
    input taken;
    input wrapped;
    input from_any;
    input [Q_W-1:0] from_row;
    input rest_any;
    input [Q_W-1:0] rest_row;
    input [SLOTS-1:0] first_any;
    input [SLOTS*Q_W-1:0] first_row;
    reg [SLOTS-1:0] next_upper_any;
    reg [SLOTS*Q_W-1:0] next_upper_row;
    reg [SLOTS-1:0] next_wrap_any;
    reg [SLOTS*Q_W-1:0] next_wrap_row;
    integer index;
    begin
      for (index = 0; index < SLOTS; index = index + 1) begin
        if (index[SLOT_W-1:0] == next_slot) begin
          next_upper_any[index] = wrapped ? rest_any : from_any;
          next_upper_row[index*Q_W+:Q_W] = wrapped ? rest_row : from_row;
          next_wrap_any[index] = taken ? rest_any : first_any[index];
          next_wrap_row[index*Q_W+:Q_W] = taken ? rest_row : first_row[index*Q_W+:Q_W];
        end else begin
          next_upper_any[index] = (wrapped || index[SLOT_W-1:0] > next_slot) && first_any[index];
          next_upper_row[index*Q_W+:Q_W] = first_row[index*Q_W+:Q_W];
          next_wrap_any[index] = first_any[index];
          next_wrap_row[index*Q_W+:Q_W] = first_row[index*Q_W+:Q_W];
        end
      end
      arrange = {next_upper_any, next_upper_row, next_wrap_any, next_wrap_row};
    end
  endfunction

  // the kept entries in order, then the new candidate behind them
  function [DEPTH+DEPTH*ENTRY_W-1:0] compact;
    input [DEPTH-1:0] keep;
    input [DEPTH*ENTRY_W-1:0] entries;
    input append;
    input [ENTRY_W-1:0] appended;
    reg [DEPTH-1:0] queue_valid;
    reg [DEPTH*ENTRY_W-1:0] queue_entries;
    integer source;
    integer filled;
    begin
      queue_valid = {DEPTH{1'b0}};
      queue_entries = {(DEPTH * ENTRY_W) {1'b0}};
      filled = 0;
      for (source = 0; source < DEPTH; source = source + 1) begin
        if (keep[source]) begin
          queue_valid[filled] = 1'b1;
          queue_entries[filled*ENTRY_W+:ENTRY_W] = entries[source*ENTRY_W+:ENTRY_W];
          filled = filled + 1;
        end
      end
      if (append && filled < DEPTH) begin
        queue_valid[filled] = 1'b1;
        queue_entries[filled*ENTRY_W+:ENTRY_W] = appended;
      end
      compact = {queue_valid, queue_entries};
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

  // The oldest slot is registered, so that the take of a notice cycle is
  // formed from registers and the notice only selects it. kb_wmem moves
  // win_oldest only after a leave or a flush, so the copy equals it in every
  // notice, closing and leave cycle (a_oldest_steady).
  reg [SLOT_W-1:0] oldest_reg;

  always @(posedge clk) begin
    oldest_reg <= leave_slot;
  end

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
  reg [POSITIONS-1:0] depart_bits;
  reg [POSITIONS-1:0] closed_bits;

  always @(*) begin : slot_masks
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      active_bits[slot*RPL+:RPL] = {RPL{slot_active[slot]}};
      scan_bits[slot*RPL+:RPL]   = {RPL{scan_active[slot]}};
      leave_bits[slot*RPL+:RPL]  = {RPL{leave && leave_slot == slot[SLOT_W-1:0]}};
      depart_bits[slot*RPL+:RPL] = {RPL{depart && oldest_reg == slot[SLOT_W-1:0]}};
      closed_bits[slot*RPL+:RPL] = {RPL{closed && oldest_reg == slot[SLOT_W-1:0]}};
    end
  end

  // ready codewords, and those the scan may still take
  wire [POSITIONS-1:0] ready = EXISTS & active_bits & ~closed_bits & ~inflight_reg
       & (dirty_reg | {POSITIONS{skip_off}});
  wire [POSITIONS-1:0] open = EXISTS & scan_bits & ~inflight_reg & ~held_reg & (dirty_reg | {POSITIONS{scan_skip}});

  // take: the first registered slot at or after the pointer, else the first
  // slot of a wrapped scan, and its registered row
  function [ADDR_W-1:0] first_position;
    input [SLOTS-1:0] upper;
    input [SLOTS-1:0] wrap;
    input [SLOTS*Q_W-1:0] upper_rows;
    input [SLOTS*Q_W-1:0] wrap_rows;
    integer pick;
    reg from_upper;
    begin
      from_upper = |upper;
      first_position = {ADDR_W{1'b0}};
      for (pick = SLOTS - 1; pick >= 0; pick = pick - 1) begin
        if (from_upper ? upper[pick] : wrap[pick]) begin
          first_position = {pick[SLOT_W-1:0], from_upper ? upper_rows[pick*Q_W+:Q_W] : wrap_rows[pick*Q_W+:Q_W]};
        end
      end
    end
  endfunction

  wire [ADDR_W-1:0] found_addr = first_position(upper_any_reg, wrap_any_reg, upper_row_reg, wrap_row_reg);
  wire [SLOT_W-1:0] found_slot = found_addr[ADDR_W-1-:SLOT_W];
  wire [Q_W-1:0] found_row = found_addr[Q_W-1:0];

  // the take of a notice cycle, with the oldest slot masked
  reg [SLOTS-1:0] oldest_slots;

  always @(*) begin : oldest_mask
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      oldest_slots[slot] = oldest_reg == slot[SLOT_W-1:0];
    end
  end

  wire [SLOTS-1:0] spared_upper = upper_any_reg & ~oldest_slots;
  wire [SLOTS-1:0] spared_wrap = wrap_any_reg & ~oldest_slots;
  wire [ADDR_W-1:0] spared_addr = first_position(spared_upper, spared_wrap, upper_row_reg, wrap_row_reg);
  wire [SLOT_W-1:0] spared_slot = spared_addr[ADDR_W-1-:SLOT_W];
  wire [Q_W-1:0] spared_row = spared_addr[Q_W-1:0];

  // candidates of the oldest slot, removed at the end of a notice cycle
  reg [DEPTH-1:0] entry_oldest;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      entry_oldest[entry] = entry_reg[(entry+1)*ENTRY_W-1-:SLOT_W] == oldest_reg;
    end
  end

  // A notice cycle takes when the candidates outside the oldest slot leave
  // room. The notice selects the take last.
  wire found_any = |wrap_any_reg;
  wire spared_any = |spared_wrap;
  wire push_steady = found_any & ~entry_valid_reg[DEPTH-1];
  wire push_depart = spared_any & ~&(entry_valid_reg & ~entry_oldest);
  wire push = depart ? push_depart : push_steady;
  wire [ADDR_W-1:0] take_addr = depart ? spared_addr : found_addr;
  wire [SLOT_W-1:0] take_slot = take_addr[ADDR_W-1-:SLOT_W];
  wire [POSITIONS-1:0] push_bits;

  kb_sched_decode #(
      .Q_W   (Q_W),
      .ADDR_W(ADDR_W)
  ) u_push_decode (
      .enable(push),
      .addr  (take_addr),
      .bits  (push_bits)
  );

  // Search for the next cycle from the open positions of this one, once for
  // each outcome of the take: none, the steady take and the take of a notice
  // cycle. The notice and the push select one at the registers, so no input
  // of the cycle reaches the search. The oldest slot is masked there at a
  // notice and at a leave.
  reg [SLOTS-1:0] first_any;
  reg [SLOTS*Q_W-1:0] first_row;

  always @(*) begin : first_open
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      first_any[slot] = |open[slot*RPL+:RPL];
      first_row[slot*Q_W+:Q_W] = encode(lowest(open[slot*RPL+:RPL]));
    end
  end

  wire [SLOT_W-1:0] pointer_slot = pointer_reg[ADDR_W-1-:SLOT_W];
  wire [Q_W-1:0] pointer_row = pointer_reg[Q_W-1:0];
  wire [RPL-1:0] pointer_open = slot_rows(open, pointer_slot) & rows_after(pointer_row, 1'b1);
  wire [RPL-1:0] found_open = slot_rows(open, found_slot);
  wire [RPL-1:0] found_after = found_open & rows_after(found_row, 1'b0);
  wire [RPL-1:0] found_rest = found_open & ~(FIRST_ROW << found_row);
  wire [RPL-1:0] spared_open = slot_rows(open, spared_slot);
  wire [RPL-1:0] spared_after = spared_open & rows_after(spared_row, 1'b0);
  wire [RPL-1:0] spared_rest = spared_open & ~(FIRST_ROW << spared_row);

  wire [Q_W-1:0] pointer_open_row = encode(lowest(pointer_open));
  wire [Q_W-1:0] found_after_row = encode(lowest(found_after));
  wire [Q_W-1:0] found_rest_row = encode(lowest(found_rest));
  wire [Q_W-1:0] spared_after_row = encode(lowest(spared_after));
  wire [Q_W-1:0] spared_rest_row = encode(lowest(spared_rest));

  wire [SEARCH_W-1:0] search_idle = arrange(
      pointer_slot,
      1'b0,
      1'b0,
      |pointer_open,
      pointer_open_row,
      1'b0,
      {Q_W{1'b0}},
      first_any,
      first_row
  );
  wire [SEARCH_W-1:0] search_found = arrange(
      found_slot,
      1'b1,
      found_addr == LAST_POSITION,
      |found_after,
      found_after_row,
      |found_rest,
      found_rest_row,
      first_any,
      first_row
  );
  wire [SEARCH_W-1:0] search_spared = arrange(
      spared_slot,
      1'b1,
      spared_addr == LAST_POSITION,
      |spared_after,
      spared_after_row,
      |spared_rest,
      spared_rest_row,
      first_any,
      first_row
  );
  wire [SEARCH_W-1:0] search = depart ? (push_depart ? search_spared : search_idle)
      : (push_steady ? search_found : search_idle);
  wire [SLOTS-1:0] upper_any = search[SEARCH_W-1-:SLOTS];
  wire [SLOTS*Q_W-1:0] upper_row = search[SLOTS*(Q_W+1)+:SLOTS*Q_W];
  wire [SLOTS-1:0] wrap_any = search[SLOTS*Q_W+:SLOTS];
  wire [SLOTS*Q_W-1:0] wrap_row = search[0+:SLOTS*Q_W];
  wire [SLOTS-1:0] leave_slots = {SLOTS{depart | leave}} & oldest_slots;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      upper_any_reg <= {SLOTS{1'b0}};
      wrap_any_reg  <= {SLOTS{1'b0}};
    end else begin
      upper_any_reg <= upper_any & ~leave_slots;
      wrap_any_reg  <= wrap_any & ~leave_slots;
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

  // Slot selects as plain multiplexers. No candidate of a leaving slot is held
  // in its strobe cycle, so the head check takes the window without the
  // strobe (a_leave_not_held).
  reg [GEN_W-1:0] head_window_gen;
  reg head_slot_active;
  reg [GEN_W-1:0] take_gen;
  reg [RPL-1:0] leave_column;

  always @(*) begin : slot_selects
    integer slot;
    head_window_gen = {GEN_W{1'b0}};
    head_slot_active = 1'b0;
    take_gen = {GEN_W{1'b0}};
    leave_column = {RPL{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (head_slot == slot[SLOT_W-1:0]) begin
        head_window_gen  = win_gen[slot*GEN_W+:GEN_W];
        head_slot_active = win_active[slot];
      end
      if (take_slot == slot[SLOT_W-1:0]) begin
        take_gen = stamp_gen[slot*GEN_W+:GEN_W];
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
  wire [ENTRY_W-1:0] stamp = {take_addr, stamp_epoch, take_gen};

  // Held candidates of the oldest slot leave the queue at the end of a notice
  // cycle, beside the pop of the head. The queue is formed for both outcomes
  // of the pop, and the pop selects last, to keep the grant off the
  // compaction.
  wire [DEPTH-1:0] kept = entry_valid_reg & ~({DEPTH{depart}} & entry_oldest);
  wire [DEPTH-1:0] kept_popped = kept & ~{{(DEPTH - 1) {1'b0}}, 1'b1};
  wire [DEPTH+DEPTH*ENTRY_W-1:0] queue_stay = compact(kept, entry_reg, push, stamp);
  wire [DEPTH+DEPTH*ENTRY_W-1:0] queue_popped = compact(kept_popped, entry_reg, push, stamp);
  wire [DEPTH-1:0] entry_valid_next;
  wire [DEPTH*ENTRY_W-1:0] entry_next;

  assign {entry_valid_next, entry_next} = pop ? queue_popped : queue_stay;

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
      held_reg <= push_bits | (held_reg & ~pop_bits & ~depart_bits);
      nonzero_reg <= ~leave_bits & ((write_bits & {POSITIONS{wr_nonzero}}) | (nonzero_reg & ~write_bits));
    end
  end

  // scan pointer
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pointer_reg <= {ADDR_W{1'b0}};
    end else if (push) begin
      pointer_reg <= (take_addr == LAST_POSITION) ? {ADDR_W{1'b0}} : take_addr + 1'b1;
    end
  end

  assign leave_nonzero = leave_column;

endmodule
