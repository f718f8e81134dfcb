`include "kb_defs.vh"

module kb_sched_floor #(
    parameter TESTED    = 0,
    parameter LEAVES    = 0,
    // proof size and derived widths
    parameter CARRIERS  = `KB_PROOF_CARRIERS,
    parameter LANES     = `KB_PROOF_LANES,
    parameter ROWS      = `KB_PROOF_ROWS,
    parameter INTERVAL  = `KB_PROOF_INTERVAL,
    parameter FLOOR     = `KB_PROOF_FLOOR,
    parameter CARRIER_W = 1,
    parameter Q_W       = $clog2((ROWS + LANES - 1) / LANES),
    parameter SLOT_W    = `KB_SLOT_W,
    parameter ADDR_W    = SLOT_W + Q_W,
    parameter SLOTS     = `KB_SET_SLOTS,
    parameter GEN_W     = `KB_GEN_W,
    parameter EPOCH_W   = `KB_EPOCH_W,
    parameter WEIGHT_W  = `KB_WEIGHT_W,
    parameter ROW_W     = `KB_ROW_W,
    parameter SYN_W     = `KB_SYN_W,
    parameter POS_W     = `KB_POS_W,
    parameter SIDE_W    = CARRIER_W + EPOCH_W + GEN_W + ADDR_W,
    parameter COUNT_W   = $clog2(LANES * INTERVAL + 1),
    parameter USED_W    = $clog2(LANES + 1),
    parameter NONZERO_W = $clog2(ROWS + 1),
    parameter BACKLOG_W = `KB_BACKLOG_W
) (
    input wire clk,

    // every other input of the unit is left free
    input wire [         CARRIERS-1:0] flush,
    input wire [         CARRIERS-1:0] rx_enable,
    input wire [         CARRIERS-1:0] rx_lock,
    input wire [         CARRIERS-1:0] skip_off,
    input wire [CARRIERS*WEIGHT_W-1:0] weight,
    input wire [         CARRIERS-1:0] credit_ok,

    input wire [    CARRIERS*EPOCH_W-1:0] win_epoch,
    input wire [CARRIERS*SLOTS*GEN_W-1:0] win_gen,
    input wire [      CARRIERS*SLOTS-1:0] win_active,
    input wire [     CARRIERS*SLOT_W-1:0] win_oldest,
    input wire [     CARRIERS*SLOT_W-1:0] win_retire_slot,
    input wire [  CARRIERS*(ROW_W+1)-1:0] win_retire_ng,
    input wire [            CARRIERS-1:0] win_leave,
    input wire [            CARRIERS-1:0] win_leave_next,

    input wire [          CARRIERS-1:0] syn_valid,
    input wire [    CARRIERS*ROW_W-1:0] syn_row,
    input wire [CARRIERS*BACKLOG_W-1:0] result_backlog,

    input wire [       CARRIERS*LANES-1:0] wr_valid,
    input wire [CARRIERS*LANES*ADDR_W-1:0] wr_addr,
    input wire [       CARRIERS*LANES-1:0] wr_nonzero,

    input wire [          LANES-1:0] rel_valid,
    input wire [LANES*CARRIER_W-1:0] rel_carrier,
    input wire [   LANES*ADDR_W-1:0] rel_addr,
    input wire [          LANES-1:0] rel_dirty,

    input wire [       CARRIERS*LANES-1:0] judged_rel_valid,
    input wire [CARRIERS*LANES*ADDR_W-1:0] judged_rel_addr,
    input wire [       CARRIERS*LANES-1:0] judged_rel_dirty,

    input wire [CARRIERS*LANES*SYN_W-1:0] rd_data
);

  localparam integer LAST_SLOT_VALUE = SLOTS - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_VALUE[SLOT_W-1:0];
  localparam RPL = 1 << Q_W;
  localparam POSITIONS = SLOTS * RPL;
  localparam ENTRY_W = ADDR_W + EPOCH_W + GEN_W;
  localparam READY_MIN = `KB_SCHED_DEPTH + 1;

  // one reset cycle from an arbitrary state
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire rst_n = started_reg;

  wire [CARRIERS*LANES-1:0] rd_valid;
  wire [CARRIERS*LANES*ADDR_W-1:0] rd_addr;
  wire [LANES-1:0] eng_valid;
  wire [LANES*SYN_W-1:0] eng_syndrome;
  wire [LANES*POS_W-1:0] eng_limit;
  wire [LANES*SIDE_W-1:0] eng_side;
  wire [LANES-1:0] iss_valid;
  wire [LANES*CARRIER_W-1:0] iss_carrier;
  wire [LANES*ADDR_W-1:0] iss_addr;
  wire interval_start;
  wire [CARRIERS*COUNT_W-1:0] interval_slots;
  wire [CARRIERS-1:0] interval_active;
  wire [CARRIERS*USED_W-1:0] slots_used;
  wire [CARRIERS*NONZERO_W-1:0] leave_nonzero;

  kb_sched #(
      .CARRIERS(CARRIERS),
      .LANES   (LANES),
      .ROWS    (ROWS),
      .INTERVAL(INTERVAL),
      .FLOOR   (FLOOR),
      .RD_LAT  (`KB_RD_LAT)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .rx_enable       (rx_enable),
      .rx_lock         (rx_lock),
      .skip_off        (skip_off),
      .weight          (weight),
      .credit_ok       (credit_ok),
      .win_epoch       (win_epoch),
      .win_gen         (win_gen),
      .win_active      (win_active),
      .win_oldest      (win_oldest),
      .win_retire_slot (win_retire_slot),
      .win_retire_ng   (win_retire_ng),
      .win_leave       (win_leave),
      .win_leave_next  (win_leave_next),
      .syn_valid       (syn_valid),
      .syn_row         (syn_row),
      .result_backlog  (result_backlog),
      .wr_valid        (wr_valid),
      .wr_addr         (wr_addr),
      .wr_nonzero      (wr_nonzero),
      .rel_valid       (rel_valid),
      .rel_carrier     (rel_carrier),
      .rel_addr        (rel_addr),
      .rel_dirty       (rel_dirty),
      .judged_rel_valid(judged_rel_valid),
      .judged_rel_addr (judged_rel_addr),
      .judged_rel_dirty(judged_rel_dirty),
      .rd_valid        (rd_valid),
      .rd_addr         (rd_addr),
      .rd_data         (rd_data),
      .eng_valid       (eng_valid),
      .eng_syndrome    (eng_syndrome),
      .eng_limit       (eng_limit),
      .eng_side        (eng_side),
      .iss_valid       (iss_valid),
      .iss_carrier     (iss_carrier),
      .iss_addr        (iss_addr),
      .interval_start  (interval_start),
      .interval_slots  (interval_slots),
      .interval_active (interval_active),
      .slots_used      (slots_used),
      .leave_nonzero   (leave_nonzero)
  );

  // The tested carrier is enabled and locked, is never flushed and keeps
  // SKIP_OFF set. Its credit, write reports and releases are free. It sees a
  // full window in the manner of kb_wmem: five active slots and the forming
  // one, the oldest slot just after the forming one, and an epoch that never
  // changes. With LEAVES a notice may come in any cycle but a strobe and the
  // one after it, its strobe follows in the next cycle, and at the end of the
  // strobe cycle the leaving slot becomes the forming one with a new
  // generation. Without LEAVES the window never moves.
  reg [SLOT_W-1:0] forming_reg;
  reg notice_reg = 1'b0;
  reg strobe_reg = 1'b0;
  reg [EPOCH_W-1:0] epoch_reg;
  reg [SLOTS*GEN_W-1:0] gen_reg;

  wire [SLOT_W-1:0] oldest_slot = (forming_reg == LAST_SLOT) ? {SLOT_W{1'b0}} : forming_reg + 1'b1;
  wire [SLOT_W-1:0] previous_forming = (forming_reg == {SLOT_W{1'b0}}) ? LAST_SLOT : forming_reg - 1'b1;
  wire [SLOTS-1:0] forming_slot = {{(SLOTS - 1) {1'b0}}, 1'b1} << forming_reg;
  wire [SLOTS-1:0] window = ~forming_slot;

  wire [EPOCH_W-1:0] epoch = win_epoch[TESTED*EPOCH_W+:EPOCH_W];
  wire [SLOTS*GEN_W-1:0] generations = win_gen[TESTED*SLOTS*GEN_W+:SLOTS*GEN_W];
  wire strobe = win_leave[TESTED];
  wire notice = win_leave_next[TESTED];

  always @(posedge clk) begin
    notice_reg <= notice;
    strobe_reg <= strobe;
    epoch_reg  <= epoch;
    gen_reg    <= generations;
    if (strobe) begin
      forming_reg <= oldest_slot;
    end
  end

  reg [SLOTS*GEN_W-1:0] stepped_gen;
  integer gen_slot;

  always @(*) begin
    for (gen_slot = 0; gen_slot < SLOTS; gen_slot = gen_slot + 1) begin
      stepped_gen[gen_slot*GEN_W+:GEN_W] = gen_reg[gen_slot*GEN_W+:GEN_W]
          + ((strobe_reg && forming_reg == gen_slot[SLOT_W-1:0]) ? {{(GEN_W - 1) {1'b0}}, 1'b1} : {GEN_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    assume (rx_enable[TESTED] && rx_lock[TESTED] && !flush[TESTED]);
    assume (skip_off[TESTED]);
    assume (forming_reg < SLOTS);
    assume (win_active[TESTED*SLOTS+:SLOTS] == window);
    assume (win_oldest[TESTED*SLOT_W+:SLOT_W] == oldest_slot);
    assume (strobe == notice_reg);
    if (LEAVES) begin
      assume (!notice || (started_reg && !strobe && !strobe_reg));
    end else begin
      assume (!notice);
    end
    if (started_reg) begin
      assume (epoch == epoch_reg);
      assume (generations == stepped_gen);
    end
  end

  // The cover tasks also keep the other carrier idle, which makes their
  // traces cheaper to find and leaves each of them a trace of the proof.
  localparam OTHER = 1 - TESTED;

`ifdef KB_FLOOR_REACH
  always @(posedge clk) begin
    assume (!rx_enable[OTHER]);
    assume (wr_valid[OTHER*LANES+:LANES] == {LANES{1'b0}});
    assume (judged_rel_valid[OTHER*LANES+:LANES] == {LANES{1'b0}});
  end
`endif

  // cycles since reset, saturating, and the first interval after reset
  localparam CYCLE_W = $clog2(INTERVAL);
  localparam STEPS_W = 6;
  localparam integer INTERVAL_END_VALUE = INTERVAL - 1;
  localparam [CYCLE_W-1:0] INTERVAL_END = INTERVAL_END_VALUE[CYCLE_W-1:0];
  localparam [STEPS_W-1:0] SUPPLIED = 3;
  localparam [STEPS_W-1:0] STEPS_MAX = {STEPS_W{1'b1}};
  localparam integer FIRST_PARITY = (TESTED + 1) % 2;

  reg [STEPS_W-1:0] steps_reg = {STEPS_W{1'b0}};
  reg first_reg = 1'b1;

  wire [CYCLE_W-1:0] phase = u_sched.u_arb.cycle_reg;

  always @(posedge clk) begin
    if (!started_reg) begin
      steps_reg <= {STEPS_W{1'b0}};
      first_reg <= 1'b1;
    end else begin
      steps_reg <= (steps_reg == STEPS_MAX) ? steps_reg : steps_reg + 1'b1;
      if (phase == INTERVAL_END) begin
        first_reg <= 1'b0;
      end
    end
  end

  // position helpers, the address of a position being its index
  function [POSITIONS-1:0] position_bit;
    input [ADDR_W-1:0] addr;
    begin
      position_bit = (addr < POSITIONS) ? {{(POSITIONS - 1) {1'b0}}, 1'b1} << addr : {POSITIONS{1'b0}};
    end
  endfunction

  function [POSITIONS-1:0] from_pointer;
    input [ADDR_W-1:0] pointer;
    integer position;
    begin
      for (position = 0; position < POSITIONS; position = position + 1) begin
        from_pointer[position] = position >= pointer;
      end
    end
  endfunction

  function [SLOTS-1:0] slot_any;
    input [POSITIONS-1:0] bits;
    integer slot;
    begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_any[slot] = |bits[slot*RPL+:RPL];
      end
    end
  endfunction

  // every slot with a position names its lowest row
  function rows_match;
    input [SLOTS-1:0] any;
    input [SLOTS*Q_W-1:0] rows;
    input [POSITIONS-1:0] bits;
    integer slot;
    integer row;
    reg [Q_W-1:0] lowest;
    begin
      rows_match = 1'b1;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        lowest = {Q_W{1'b0}};
        for (row = RPL - 1; row >= 0; row = row - 1) begin
          if (bits[slot*RPL+row]) begin
            lowest = row[Q_W-1:0];
          end
        end
        if (any[slot] && rows[slot*Q_W+:Q_W] != lowest) begin
          rows_match = 1'b0;
        end
      end
    end
  endfunction

  function [7:0] ones;
    input [POSITIONS-1:0] bits;
    integer position;
    begin
      ones = 8'd0;
      for (position = 0; position < POSITIONS; position = position + 1) begin
        ones = ones + {7'd0, bits[position]};
      end
    end
  endfunction

  function [POSITIONS-1:0] slot_positions;
    input [SLOTS-1:0] slots;
    integer slot;
    begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_positions[slot*RPL+:RPL] = {RPL{slots[slot]}};
      end
    end
  endfunction

  wire [POSITIONS-1:0] window_bits = slot_positions(window);
  wire [POSITIONS-1:0] oldest_bits = slot_positions({{(SLOTS - 1) {1'b0}}, 1'b1} << oldest_slot);
  wire [POSITIONS-1:0] scan_bits = slot_positions(u_sched.scan_active_reg[TESTED*SLOTS+:SLOTS]);

  // the slots of the scan registers: the window of the previous cycle, with
  // the leaving slot and the slot that was forming then left out after a
  // strobe
  wire [SLOTS-1:0] scan_window = strobe_reg ? window & ~({{(SLOTS - 1) {1'b0}}, 1'b1} << previous_forming) : window;

  // generations of the window, but for the forming slot
  reg [SLOTS*GEN_W-1:0] gen_mask;

  always @(*) begin
    for (gen_slot = 0; gen_slot < SLOTS; gen_slot = gen_slot + 1) begin
      gen_mask[gen_slot*GEN_W+:GEN_W] = {GEN_W{window[gen_slot]}};
    end
  end

  // a candidate in the window, with the epoch and generation of its slot
  function current_entry;
    input [ENTRY_W-1:0] entry;
    input [EPOCH_W-1:0] now_epoch;
    input [SLOTS*GEN_W-1:0] now_gen;
    input [SLOTS-1:0] now_window;
    reg [SLOT_W-1:0] slot;
    begin
      slot = entry[ENTRY_W-1-:SLOT_W];
      current_entry = slot < SLOTS && now_window[slot] && entry[GEN_W+:EPOCH_W] == now_epoch
          && entry[0+:GEN_W] == now_gen[slot*GEN_W+:GEN_W];
    end
  endfunction

  // The lanes take closing as a notice, so the lemmas of the notice follow
  // the depart of the lanes. A strobe ends closing and moves the oldest slot,
  // so a closing strobe cycle is left out.
  wire [CARRIERS-1:0] closing = u_sched.closing;
  wire [CARRIERS-1:0] closed = u_sched.closed;
  reg closing_before_reg = 1'b0;

  always @(posedge clk) begin
    closing_before_reg <= closing[TESTED] && !strobe;
  end

  wire departed = notice_reg || closing_before_reg;

  // the cutoff is not built at the proof size, so no carrier ever closes
  a_cutoff_absent :
  assert property (@(posedge clk) !started_reg || (closing == {CARRIERS{1'b0}} && closed == {CARRIERS{1'b0}}));

  // the harness window follows the notices
  a_window_state :
  assert property (@(posedge clk) !started_reg || (forming_reg < SLOTS && !(notice_reg && strobe_reg)));

  // the scan registers and the stamps see the window of one and two cycles
  // back, which differs from this one only in the forming slot
  a_scan_window :
  assert property (@(posedge clk) !started_reg || steps_reg == 0
      || (u_sched.scan_active_reg[TESTED*SLOTS+:SLOTS] == scan_window && u_sched.scan_skip_reg[TESTED]));

  a_search_stamps :
  assert property (@(posedge clk) !started_reg
      || (u_sched.search_epoch_reg[TESTED*EPOCH_W+:EPOCH_W] == epoch
          && ((u_sched.search_gen_reg[TESTED*SLOTS*GEN_W+:SLOTS*GEN_W] ^ generations) & gen_mask) == {(SLOTS * GEN_W) {1'b0}}));

  a_take_stamps :
  assert property (@(posedge clk) !started_reg || steps_reg == 0
      || (u_sched.stamp_epoch_reg[TESTED*EPOCH_W+:EPOCH_W] == epoch
          && ((u_sched.stamp_gen_reg[TESTED*SLOTS*GEN_W+:SLOTS*GEN_W] ^ generations) & gen_mask) == {(SLOTS * GEN_W) {1'b0}}));

  // Each lane of the tested carrier, from its bitmaps. The readiness below is
  // the only assumption on the lane, and the lemmas derive the checked head
  // from it.
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [POSITIONS-1:0] ready = u_sched.g_carrier[TESTED].g_lane[l].u_lane.ready;
      wire [POSITIONS-1:0] open = u_sched.g_carrier[TESTED].g_lane[l].u_lane.open;
      wire [POSITIONS-1:0] push_bits = u_sched.g_carrier[TESTED].g_lane[l].u_lane.push_bits;
      wire [SLOTS-1:0] leave_slots = u_sched.g_carrier[TESTED].g_lane[l].u_lane.leave_slots;
      wire [POSITIONS-1:0] held = u_sched.g_carrier[TESTED].g_lane[l].u_lane.held_reg;
      wire [POSITIONS-1:0] inflight = u_sched.g_carrier[TESTED].g_lane[l].u_lane.inflight_reg;
      wire [1:0] valid = u_sched.g_carrier[TESTED].g_lane[l].u_lane.entry_valid_reg;
      wire [2*ENTRY_W-1:0] entries = u_sched.g_carrier[TESTED].g_lane[l].u_lane.entry_reg;
      wire [ADDR_W-1:0] pointer = u_sched.g_carrier[TESTED].g_lane[l].u_lane.pointer_reg;
      wire [SLOT_W-1:0] oldest_copy = u_sched.g_carrier[TESTED].g_lane[l].u_lane.oldest_reg;
      wire [SLOTS-1:0] upper_any = u_sched.g_carrier[TESTED].g_lane[l].u_lane.upper_any_reg;
      wire [SLOTS*Q_W-1:0] upper_row = u_sched.g_carrier[TESTED].g_lane[l].u_lane.upper_row_reg;
      wire [SLOTS-1:0] wrap_any = u_sched.g_carrier[TESTED].g_lane[l].u_lane.wrap_any_reg;
      wire [SLOTS*Q_W-1:0] wrap_row = u_sched.g_carrier[TESTED].g_lane[l].u_lane.wrap_row_reg;

      wire [ENTRY_W-1:0] first_entry = entries[0+:ENTRY_W];
      wire [ENTRY_W-1:0] second_entry = entries[ENTRY_W+:ENTRY_W];
      wire [ADDR_W-1:0] first_addr = first_entry[ENTRY_W-1-:ADDR_W];
      wire [ADDR_W-1:0] second_addr = second_entry[ENTRY_W-1-:ADDR_W];
      wire [POSITIONS-1:0] first_bits = valid[0] ? position_bit(first_addr) : {POSITIONS{1'b0}};
      wire [POSITIONS-1:0] second_bits = valid[1] ? position_bit(second_addr) : {POSITIONS{1'b0}};
      wire [POSITIONS-1:0] queued = first_bits | second_bits;
      wire [POSITIONS-1:0] leaving_bits = slot_positions(leave_slots);

      // the open positions of the previous cycle, less the one taken then and
      // the oldest slot at a notice or a strobe, which the search registers
      // describe
      reg [POSITIONS-1:0] searched_reg;

      always @(posedge clk) begin
        searched_reg <= started_reg ? (open & ~push_bits & ~leaving_bits) : {POSITIONS{1'b0}};
      end

      // the search views and the checks of their rows, formed apart from the
      // assertions
      wire [POSITIONS-1:0] searched_upper = searched_reg & from_pointer(pointer);
      wire [SLOTS-1:0] searched_slots = slot_any(searched_reg);
      wire [SLOTS-1:0] upper_slots = slot_any(searched_upper);
      wire wrap_rows_match = rows_match(wrap_any, wrap_row, searched_reg);
      wire upper_rows_match = rows_match(upper_any, upper_row, searched_upper);
      wire first_current = current_entry(first_entry, epoch, generations, window);
      wire second_current = current_entry(second_entry, epoch, generations, window);
      wire [7:0] ready_count = ones(ready);
      wire [7:0] lasting_count = ones(ready & scan_bits & ~oldest_bits);
      wire [POSITIONS-1:0] searched_kept = ((LEAVES || closing[TESTED]) && !strobe_reg) ? searched_reg & ~oldest_bits
          : searched_reg;

      // With LEAVES the lane also keeps that many ready positions outside the
      // oldest slot that were active in the cycle before, the condition of
      // the scan for a checked head across a leave.
      always @(posedge clk) begin
        if (started_reg) begin
          assume (ready_count >= READY_MIN);
          if (LEAVES && steps_reg != 0) begin
            assume (lasting_count >= READY_MIN);
          end
        end
      end

      // the queue is the held bitmap
      a_queue_compact :
      assert property (@(posedge clk) !started_reg || valid[0] || !valid[1]);

      a_queue_held :
      assert property (@(posedge clk) !started_reg || held == queued);

      a_queue_distinct :
      assert property (@(posedge clk) !started_reg || !valid[1] || first_addr != second_addr);

      a_queue_current :
      assert property (@(posedge clk) !started_reg || ((!valid[0] || first_current) && (!valid[1] || second_current)));

      a_held_not_in_flight :
      assert property (@(posedge clk) !started_reg || (held & inflight) == {POSITIONS{1'b0}});

      a_pointer_range :
      assert property (@(posedge clk) !started_reg || pointer < POSITIONS);

      // the search registers hold the first searched position of every slot,
      // overall and from the pointer on
      a_searched_free :
      assert property (@(posedge clk) !started_reg
          || (searched_reg & (held | inflight | ~window_bits)) == {POSITIONS{1'b0}});

      a_wrap_any :
      assert property (@(posedge clk) !started_reg || wrap_any == searched_slots);

      a_wrap_row :
      assert property (@(posedge clk) !started_reg || wrap_rows_match);

      a_upper_any :
      assert property (@(posedge clk) !started_reg || upper_any == upper_slots);

      a_upper_row :
      assert property (@(posedge clk) !started_reg || upper_rows_match);

      // more ready positions than candidates leave one to search, so the
      // queue refills in the cycle it empties
      a_searched_some :
      assert property (@(posedge clk) !started_reg || steps_reg < 2 || searched_kept != {POSITIONS{1'b0}});

      // the registered oldest slot, and no candidate of the oldest slot
      // searched or held after a notice or a closing cycle
      a_oldest_copy :
      assert property (@(posedge clk) !started_reg || steps_reg == 0
          || oldest_copy == (strobe_reg ? forming_reg : oldest_slot));

      a_strobe_searched :
      assert property (@(posedge clk) !started_reg || !departed || (searched_reg & oldest_bits) == {POSITIONS{1'b0}});

      a_strobe_held :
      assert property (@(posedge clk) !started_reg || !departed || (held & oldest_bits) == {POSITIONS{1'b0}});

      a_head_held :
      assert property (@(posedge clk) !started_reg || steps_reg < SUPPLIED || valid[0]);
    end
  endgenerate

  // every lane holds a checked candidate of the tested carrier from cycle
  // SUPPLIED of the first interval after reset on
  wire [LANES-1:0] head_ok = u_sched.head_ok[TESTED*LANES+:LANES];

  a_supplied :
  assert property (@(posedge clk) !started_reg || steps_reg < SUPPLIED || &head_ok);

  // With two carriers and an even interval the rotation puts the tested
  // carrier first in every second decision cycle, so each of those cycles in
  // which it is ranked takes LANES of its floor, or what is left of it.
  // Decision cycles are counted since the floor count was last set, in the
  // second last cycle of an interval, so the last decision of an interval
  // belongs to the next one.
  function [7:0] favoured;
    input [CYCLE_W-1:0] now;
    input first;
    integer decision;
    begin
      favoured = 8'd0;
      if (now != INTERVAL_END) begin
        if (!first && INTERVAL_END_VALUE % 2 == FIRST_PARITY) begin
          favoured = favoured + 8'd1;
        end
        for (decision = 0; decision < INTERVAL - 1; decision = decision + 1) begin
          if (decision < now && decision % 2 == FIRST_PARITY && (!first || decision >= SUPPLIED)) begin
            favoured = favoured + 8'd1;
          end
        end
      end
    end
  endfunction

  // Decision cycles of the interval in which the tested carrier is not
  // ranked, which for it means that credit_ok is low. Each excuses LANES
  // slots, as the floor rule allows for the cycles without credit.
  reg [7:0] uncredited_reg;
  reg [7:0] uncredited_closed_reg;
  wire uncredited = !u_sched.ranked[TESTED];

  always @(posedge clk) begin
    if (!started_reg) begin
      uncredited_reg        <= 8'd0;
      uncredited_closed_reg <= 8'd0;
    end else if (phase == INTERVAL_END) begin
      uncredited_reg        <= {7'd0, uncredited};
      uncredited_closed_reg <= uncredited_reg;
    end else begin
      uncredited_reg <= uncredited_reg + {7'd0, uncredited};
    end
  end

  wire [31:0] count = {{(32 - COUNT_W) {1'b0}}, u_sched.u_arb.count_reg[TESTED*COUNT_W+:COUNT_W]};
  wire [31:0] remaining = {
    {(32 - COUNT_W) {1'b0}}, u_sched.u_arb.remaining_reg[TESTED*COUNT_W+:COUNT_W]
  };
  wire [31:0] slots = {{(32 - COUNT_W) {1'b0}}, interval_slots[TESTED*COUNT_W+:COUNT_W]};
  wire [31:0] served = LANES * {24'd0, favoured(phase, first_reg)};
  wire [31:0] excused = LANES * {24'd0, uncredited_reg};
  wire [31:0] excused_closed = LANES * {24'd0, uncredited_closed_reg};
  wire [LANES-1:0] issue_lanes = u_sched.u_arb.grant_reg[TESTED*LANES+:LANES];
  reg [31:0] issued;
  integer lane;

  always @(*) begin
    issued = 32'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      issued = issued + {31'd0, issue_lanes[lane]};
    end
  end

  // the harness phase follows the unit
  a_first_steps :
  assert property (@(posedge clk) !started_reg || !first_reg || steps_reg == {{(STEPS_W - CYCLE_W) {1'b0}}, phase});

  a_later_steps :
  assert property (@(posedge clk) !started_reg || first_reg || steps_reg >= SUPPLIED);

  a_first_no_start :
  assert property (@(posedge clk) !started_reg || !first_reg || !interval_start);

  // at most one cycle without credit per decision cycle of the interval
  wire [31:0] decisions = (phase == INTERVAL_END) ? INTERVAL : {{(32 - CYCLE_W) {1'b0}}, phase} + 32'd1;

  a_uncredited_range :
  assert property (@(posedge clk) !started_reg
      || ({24'd0, uncredited_reg} <= decisions && {24'd0, uncredited_closed_reg} <= INTERVAL));

  // the floor left shrinks by LANES in every favoured decision cycle with credit
  a_floor_served :
  assert property (@(posedge clk) !started_reg || remaining == 0 || remaining + served <= FLOOR + excused);

  // the slots counted when the interval closes
  a_floor_closed :
  assert property (@(posedge clk) !started_reg || phase != INTERVAL_END || count + issued + excused >= FLOOR);

  a_floor_recorded :
  assert property (@(posedge clk) !started_reg || first_reg || slots + excused_closed >= FLOOR);

  // the tested carrier gets its floor in every interval, less LANES for
  // every decision cycle without credit
  a_floor_met :
  assert property (@(posedge clk) !(started_reg && interval_start) || slots + excused_closed >= FLOOR);

  // The assumptions admit a trace to the end of the first interval, once
  // with a window that never moves and once with a leave after the first
  // candidates reach the heads. The first trace is also one of the
  // assumptions without LEAVES.
  reg noticed_reg;
  reg left_reg;

  always @(posedge clk) begin
    if (!started_reg) begin
      noticed_reg <= 1'b0;
      left_reg    <= 1'b0;
    end else begin
      noticed_reg <= noticed_reg | notice;
      left_reg    <= left_reg | (strobe && steps_reg >= SUPPLIED);
    end
  end

  c_first_interval :
  cover property (@(posedge clk) started_reg && interval_start && !noticed_reg && !notice);

  generate
    if (LEAVES) begin : g_leaves
      c_leave_interval :
      cover property (@(posedge clk) started_reg && interval_start && left_reg);
    end
  endgenerate

  wire unused_outputs = ^{rd_valid, rd_addr, eng_valid, eng_syndrome, eng_limit, eng_side, iss_valid,
      iss_carrier, iss_addr, interval_active, slots_used, leave_nonzero};

endmodule
