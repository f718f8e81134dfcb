`include "kb_defs.vh"

module kb_sched_chk #(
    parameter CARRIERS  = `KB_CARRIERS,
    parameter LANES     = `KB_LANES,
    parameter ROWS      = `KB_ROWS,
    parameter INTERVAL  = `KB_INTERVAL,
    parameter FLOOR     = `KB_FLOOR,
    parameter RD_LAT    = 2,
    parameter CARRIER_W = 2,
    parameter ADDR_W    = 8,
    parameter COUNT_W   = 14,
    parameter BACKLOG_W = `KB_BACKLOG_W
) (
    input wire clk,
    input wire rst_n,

    input wire [CARRIERS-1:0] flush,
    input wire [CARRIERS-1:0] rx_enable,
    input wire [CARRIERS-1:0] rx_lock,
    input wire [CARRIERS-1:0] credit_ok,
    input wire [CARRIERS*`KB_WEIGHT_W-1:0] weight,

    input wire [            CARRIERS*`KB_EPOCH_W-1:0] win_epoch,
    input wire [CARRIERS*`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    input wire [          CARRIERS*`KB_SET_SLOTS-1:0] slot_active,
    input wire [                        CARRIERS-1:0] leaving,
    input wire [                        CARRIERS-1:0] departing,

    input wire [          CARRIERS*`KB_SET_SLOTS-1:0] win_active,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_oldest,
    input wire [                        CARRIERS-1:0] win_leave,
    input wire [                        CARRIERS-1:0] syn_valid,
    input wire [              CARRIERS*`KB_ROW_W-1:0] syn_row,
    input wire [                CARRIERS*BACKLOG_W-1:0] result_backlog,
    input wire [                        CARRIERS-1:0] closing,
    input wire [                        CARRIERS-1:0] closed,

    input wire [          LANES-1:0] rel_valid,
    input wire [LANES*CARRIER_W-1:0] rel_carrier,
    input wire [   LANES*ADDR_W-1:0] rel_addr,

    input wire [       CARRIERS*LANES-1:0] judged_rel_valid,
    input wire [CARRIERS*LANES*ADDR_W-1:0] judged_rel_addr,

    input wire [       CARRIERS*LANES-1:0] rd_valid,
    input wire [CARRIERS*LANES*ADDR_W-1:0] rd_addr,

    input wire [          LANES-1:0] iss_valid,
    input wire [LANES*CARRIER_W-1:0] iss_carrier,
    input wire [   LANES*ADDR_W-1:0] iss_addr,

    input wire [            CARRIERS*LANES-1:0] work,
    input wire [            CARRIERS*LANES-1:0] head_ok,
    input wire [            CARRIERS*LANES-1:0] head_drop,
    input wire [     CARRIERS*LANES*ADDR_W-1:0] head_addr,
    input wire [CARRIERS*LANES*`KB_EPOCH_W-1:0] head_epoch,
    input wire [  CARRIERS*LANES*`KB_GEN_W-1:0] head_gen,
    input wire [            CARRIERS*LANES-1:0] grant,
    input wire [            CARRIERS*LANES-1:0] floor_lane,

    input wire                        interval_start,
    input wire [CARRIERS*COUNT_W-1:0] interval_slots
);

  localparam SLOTS = `KB_SET_SLOTS;
  localparam SLOT_W = `KB_SLOT_W;
  localparam GEN_W = `KB_GEN_W;
  localparam EPOCH_W = `KB_EPOCH_W;
  localparam Q_W = ADDR_W - SLOT_W;
  localparam RPL = 1 << Q_W;
  localparam POSITIONS = SLOTS * RPL;
  localparam CYCLE_W = $clog2(INTERVAL);
  localparam integer INTERVAL_END_VALUE = INTERVAL - 1;
  localparam [CYCLE_W-1:0] INTERVAL_END = INTERVAL_END_VALUE[CYCLE_W-1:0];
  localparam [COUNT_W-1:0] FLOOR_COUNT = FLOOR[COUNT_W-1:0];

  wire [CARRIERS-1:0] active = rx_enable & rx_lock;
  wire [CARRIERS-1:0] ranked = active & credit_ok & ~flush;

  // own in-flight record, from the reads and the releases at the ports
  reg [POSITIONS-1:0] inflight_reg[0:CARRIERS*LANES-1];
  reg [POSITIONS-1:0] issued_bits[0:CARRIERS*LANES-1];
  reg [POSITIONS-1:0] released_bits[0:CARRIERS*LANES-1];
  integer slice;
  integer port;

  always @(*) begin
    for (slice = 0; slice < CARRIERS * LANES; slice = slice + 1) begin
      issued_bits[slice] = rd_valid[slice] ? (1 << rd_addr[slice*ADDR_W+:ADDR_W]) : {POSITIONS{1'b0}};
      released_bits[slice] = judged_rel_valid[slice] ? (1 << judged_rel_addr[slice*ADDR_W+:ADDR_W])
          : {POSITIONS{1'b0}};
    end
    for (port = 0; port < LANES; port = port + 1) begin
      if (rel_valid[port]) begin
        slice = rel_carrier[port*CARRIER_W+:CARRIER_W] * LANES + port;
        released_bits[slice] = released_bits[slice] | (1 << rel_addr[port*ADDR_W+:ADDR_W]);
      end
    end
  end

  always @(posedge clk) begin
    for (slice = 0; slice < CARRIERS * LANES; slice = slice + 1) begin
      if (!rst_n || flush[slice/LANES]) begin
        inflight_reg[slice] <= {POSITIONS{1'b0}};
      end else begin
        inflight_reg[slice] <= (inflight_reg[slice] & ~released_bits[slice]) | issued_bits[slice];
      end
    end
  end

  // kb_wmem announces every leave one cycle ahead, and only a flush cancels it
  reg [CARRIERS-1:0] departing_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      departing_reg <= {CARRIERS{1'b0}};
    end else begin
      departing_reg <= departing;
    end
  end

  a_leave_noticed :
  assert property (@(posedge clk) disable iff (!rst_n) (leaving & ~departing_reg) == {CARRIERS{1'b0}});

  a_notice_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) (departing_reg & ~flush & ~leaving) == {CARRIERS{1'b0}});

  // Leave cutoff, from the checker's own count of the rows of each forming
  // block. A grant of the oldest set in cycle g must come at least
  // CUT - 2 + W(g - 2) cycles before the leave that follows a whole block.
  localparam integer CUT = RD_LAT + 16;
  localparam integer BACKLOG_MAX = (1 << BACKLOG_W) - 1;
  localparam CUTOFF = 4 * (CUT + BACKLOG_MAX) < ROWS;
  localparam ROW_W = `KB_ROW_W;

  reg [31:0] now_reg;
  reg [CARRIERS*(ROW_W+1)-1:0] rows_model_reg;
  reg [CARRIERS-1:0] closing_model_reg;
  reg [CARRIERS-1:0] closed_model_reg;
  reg [CARRIERS*BACKLOG_W-1:0] backlog_reg[0:1];
  reg [31:0] deadline_reg[0:CARRIERS-1];
  reg [CARRIERS-1:0] oldest_granted;
  integer model;
  integer granted_lane;
  integer rows_left;
  integer backlog_now;
  integer backlog_then;
  reg [CARRIERS-1:0] starts_model;
  reg [31:0] lead_deadline[0:CARRIERS-1];
  localparam [ROW_W:0] WHOLE_BLOCK = ROWS[ROW_W:0];

  always @(*) begin
    for (model = 0; model < CARRIERS; model = model + 1) begin
      rows_left = ROWS - {{(31 - ROW_W) {1'b0}}, rows_model_reg[model*(ROW_W+1)+:ROW_W+1]};
      backlog_now = {{(32 - BACKLOG_W) {1'b0}}, result_backlog[model*BACKLOG_W+:BACKLOG_W]};
      backlog_then = {{(32 - BACKLOG_W) {1'b0}}, backlog_reg[1][model*BACKLOG_W+:BACKLOG_W]};
      starts_model[model] = CUTOFF && $countones(win_active[model*SLOTS+:SLOTS]) == `KB_ACTIVE_SETS
          && rows_left < CUT + backlog_now;
      lead_deadline[model] = now_reg + CUT - 2 + backlog_then;
      oldest_granted[model] = 1'b0;
      for (granted_lane = 0; granted_lane < LANES; granted_lane = granted_lane + 1) begin
        oldest_granted[model] = oldest_granted[model] || grant[model*LANES+granted_lane]
            && head_addr[(model*LANES+granted_lane)*ADDR_W+Q_W+:SLOT_W] == win_oldest[model*SLOT_W+:SLOT_W];
      end
    end
  end

  always @(posedge clk) begin
    backlog_reg[0] <= result_backlog;
    backlog_reg[1] <= backlog_reg[0];
    if (!rst_n) begin
      now_reg <= 32'd0;
    end else begin
      now_reg <= now_reg + 32'd1;
    end
    for (model = 0; model < CARRIERS; model = model + 1) begin
      if (!rst_n || flush[model] || win_leave[model]) begin
        rows_model_reg[model*(ROW_W+1)+:ROW_W+1] <= {(ROW_W + 1) {1'b0}};
        closing_model_reg[model] <= 1'b0;
        closed_model_reg[model] <= 1'b0;
        deadline_reg[model] <= 32'd0;
      end else begin
        if (syn_valid[model]) begin
          rows_model_reg[model*(ROW_W+1)+:ROW_W+1] <= {1'b0, syn_row[model*ROW_W+:ROW_W]} + 1'b1;
        end
        closing_model_reg[model] <= closing_model_reg[model] || starts_model[model];
        closed_model_reg[model] <= closing_model_reg[model];
        if (oldest_granted[model] && lead_deadline[model] > deadline_reg[model]) begin
          deadline_reg[model] <= lead_deadline[model];
        end
      end
    end
  end

  // Floor within one interval: a carrier that is ranked and holds a checked
  // candidate in every lane in every decision cycle of an interval gets at
  // least FLOOR slots in it. Decisions are counted in the interval of their
  // read, one cycle later, so the record runs one cycle behind the grants.
  reg [CYCLE_W-1:0] cycle_reg;
  reg [CARRIERS-1:0] supplied_reg;
  reg [CARRIERS-1:0] floor_owed_reg;
  reg [CARRIERS-1:0] floor_due_reg;
  reg [CARRIERS-1:0] supplied;
  integer carrier;

  always @(*) begin
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      supplied[carrier] = ranked[carrier] & (&head_ok[carrier*LANES+:LANES]);
    end
  end

  wire first_read = (cycle_reg == {CYCLE_W{1'b0}});
  wire last_read = (cycle_reg == INTERVAL_END);
  wire [CARRIERS-1:0] owed = (first_read ? {CARRIERS{1'b1}} : floor_owed_reg) & supplied_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg      <= {CYCLE_W{1'b0}};
      supplied_reg   <= {CARRIERS{1'b0}};
      floor_owed_reg <= {CARRIERS{1'b0}};
      floor_due_reg  <= {CARRIERS{1'b0}};
    end else begin
      cycle_reg      <= last_read ? {CYCLE_W{1'b0}} : cycle_reg + 1'b1;
      supplied_reg   <= supplied;
      floor_owed_reg <= owed;
      floor_due_reg  <= last_read ? owed : {CARRIERS{1'b0}};
    end
  end

  // The same floor with credit left free. A carrier that is active, not
  // flushed and holds a checked candidate in every lane in every decision
  // cycle of an interval gets at least FLOOR slots in it, less LANES for each
  // of those cycles in which it had no credit.
  reg [CARRIERS-1:0] present;
  reg [CARRIERS-1:0] present_reg;
  reg [CARRIERS-1:0] uncredited_reg;
  reg [CARRIERS-1:0] present_owed_reg;
  reg [CARRIERS-1:0] present_due_reg;
  reg [CARRIERS*COUNT_W-1:0] excused_reg;
  reg [CARRIERS*COUNT_W-1:0] excused_due_reg;
  reg [CARRIERS*COUNT_W-1:0] excused_total;

  always @(*) begin
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      present[carrier] = active[carrier] & ~flush[carrier] & (&head_ok[carrier*LANES+:LANES]);
      excused_total[carrier*COUNT_W+:COUNT_W] = (first_read ? {COUNT_W{1'b0}} : excused_reg[carrier*COUNT_W+:COUNT_W])
          + {{(COUNT_W - 1) {1'b0}}, uncredited_reg[carrier]};
    end
  end

  wire [CARRIERS-1:0] present_owed = (first_read ? {CARRIERS{1'b1}} : present_owed_reg) & present_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      present_reg      <= {CARRIERS{1'b0}};
      uncredited_reg   <= {CARRIERS{1'b0}};
      present_owed_reg <= {CARRIERS{1'b0}};
      present_due_reg  <= {CARRIERS{1'b0}};
      excused_reg      <= {(CARRIERS * COUNT_W) {1'b0}};
      excused_due_reg  <= {(CARRIERS * COUNT_W) {1'b0}};
    end else begin
      present_reg      <= present;
      uncredited_reg   <= ~credit_ok;
      present_owed_reg <= present_owed;
      present_due_reg  <= last_read ? present_owed : {CARRIERS{1'b0}};
      excused_reg      <= excused_total;
      excused_due_reg  <= excused_total;
    end
  end

  // Floor grants of each carrier in the interval of their read. Grants of
  // the last read cycle are read in the next interval.
  reg [CARRIERS*COUNT_W-1:0] floor_count_reg;
  reg [CARRIERS*COUNT_W-1:0] floor_total;
  integer owner;
  integer lane;

  always @(*) begin
    for (owner = 0; owner < CARRIERS; owner = owner + 1) begin
      floor_total[owner*COUNT_W+:COUNT_W] = last_read ? {COUNT_W{1'b0}} : floor_count_reg[owner*COUNT_W+:COUNT_W];
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        floor_total[owner*COUNT_W+:COUNT_W] = floor_total[owner*COUNT_W+:COUNT_W]
            + {{(COUNT_W - 1) {1'b0}}, grant[owner*LANES+lane] & floor_lane[owner*LANES+lane]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      floor_count_reg <= {(CARRIERS * COUNT_W) {1'b0}};
    end else begin
      floor_count_reg <= floor_total;
    end
  end

  a_interval_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) interval_start == |floor_due_reg
      || interval_start && floor_due_reg == {CARRIERS{1'b0}});

  genvar c;
  genvar l;
  genvar other;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_floor
      a_floor_met :
      assert property (@(posedge clk) disable iff (!rst_n)
          floor_due_reg[c] |-> interval_start && interval_slots[c*COUNT_W+:COUNT_W] >= FLOOR_COUNT);

      wire [31:0] slots_excused = {{(32 - COUNT_W) {1'b0}}, interval_slots[c*COUNT_W+:COUNT_W]}
          + LANES * {{(32 - COUNT_W) {1'b0}}, excused_due_reg[c*COUNT_W+:COUNT_W]};

      a_floor_excused :
      assert property (@(posedge clk) disable iff (!rst_n)
          present_due_reg[c] |-> interval_start && slots_excused >= FLOOR);

      // no floor grant passes the floor
      a_floor_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          floor_total[c*COUNT_W+:COUNT_W] <= FLOOR_COUNT);

      cov_unranked_credit :
      cover property (@(posedge clk) disable iff (!rst_n)
          active[c] && !flush[c] && !credit_ok[c] && |work[c*LANES+:LANES]);

      // closing follows the rule, and never where the cutoff is not built
      a_cutoff_rule :
      assert property (@(posedge clk) disable iff (!rst_n)
          closing[c] == closing_model_reg[c] && closed[c] == closed_model_reg[c]);

      // a leave after a whole block keeps every grant of its set a round trip away
      a_cutoff_lead :
      assert property (@(posedge clk) disable iff (!rst_n)
          CUTOFF && leaving[c] && rows_model_reg[c*(ROW_W+1)+:ROW_W+1] == WHOLE_BLOCK |-> now_reg >= deadline_reg[c]);
    end

    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      reg [CARRIERS-1:0] lane_reads;
      reg [CARRIERS-1:0] lane_offers;
      integer index;

      always @(*) begin
        for (index = 0; index < CARRIERS; index = index + 1) begin
          lane_reads[index]  = rd_valid[index*LANES+l];
          lane_offers[index] = head_ok[index*LANES+l] & ranked[index];
        end
      end

      a_one_issue_per_lane :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_reads));

      a_issue_event :
      assert property (@(posedge clk) disable iff (!rst_n) iss_valid[l] == |lane_reads);

      // a lane with a checked candidate of a ranked carrier always grants
      a_work_conserving :
      assert property (@(posedge clk) disable iff (!rst_n) |lane_offers |-> |lane_grants(grant, l));

      for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
        localparam INDEX = c * LANES + l;

        wire [SLOT_W-1:0] slot = head_addr[INDEX*ADDR_W+Q_W+:SLOT_W];
        wire current = head_epoch[INDEX*EPOCH_W+:EPOCH_W] == win_epoch[c*EPOCH_W+:EPOCH_W]
            && head_gen[INDEX*GEN_W+:GEN_W] == win_gen[(c*SLOTS+slot)*GEN_W+:GEN_W];

        a_issue_event_fields :
        assert property (@(posedge clk) disable iff (!rst_n)
            rd_valid[INDEX] |-> iss_carrier[l*CARRIER_W+:CARRIER_W] == c
                && iss_addr[l*ADDR_W+:ADDR_W] == rd_addr[INDEX*ADDR_W+:ADDR_W]);

        a_single_in_flight :
        assert property (@(posedge clk) disable iff (!rst_n)
            rd_valid[INDEX] |-> !inflight_reg[INDEX][rd_addr[INDEX*ADDR_W+:ADDR_W]]);

        a_uncredited_never_issued :
        assert property (@(posedge clk) disable iff (!rst_n)
            grant[INDEX] |-> credit_ok[c] && rx_enable[c] && rx_lock[c] && !flush[c]);

        // no grant names an inactive slot, an old generation or an old epoch
        a_grant_current :
        assert property (@(posedge clk) disable iff (!rst_n)
            grant[INDEX] |-> slot_active[c*SLOTS+slot] && current);

        a_grant_checked :
        assert property (@(posedge clk) disable iff (!rst_n) grant[INDEX] |-> head_ok[INDEX]);

        a_drop_not_grant :
        assert property (@(posedge clk) disable iff (!rst_n) !(grant[INDEX] && head_drop[INDEX]));

        // no grant of a closed oldest set
        a_cutoff_no_grant :
        assert property (@(posedge clk) disable iff (!rst_n)
            grant[INDEX] && slot == win_oldest[c*SLOT_W+:SLOT_W] |-> !closed_model_reg[c]);

        // registered copy, so that no sampled-value function sits inside the
        // generate loop
        reg grant_reg;
        reg [ADDR_W-1:0] grant_addr_reg;

        always @(posedge clk) begin
          grant_reg      <= grant[INDEX];
          grant_addr_reg <= head_addr[INDEX*ADDR_W+:ADDR_W];
        end

        a_read_after_grant :
        assert property (@(posedge clk) disable iff (!rst_n) rd_valid[INDEX] == grant_reg);

        a_read_of_candidate :
        assert property (@(posedge clk) disable iff (!rst_n)
            rd_valid[INDEX] |-> rd_addr[INDEX*ADDR_W+:ADDR_W] == grant_addr_reg);

        cov_floor_grant :
        cover property (@(posedge clk) disable iff (!rst_n) grant[INDEX] && floor_lane[INDEX]);

        cov_spare_grant :
        cover property (@(posedge clk) disable iff (!rst_n) grant[INDEX] && !floor_lane[INDEX]);

        cov_candidate_dropped :
        cover property (@(posedge clk) disable iff (!rst_n) head_drop[INDEX] && !current);

        for (other = 0; other < CARRIERS; other = other + 1) begin : g_other
          if (other != c) begin : g_floor
            a_floor_first :
            assert property (@(posedge clk) disable iff (!rst_n)
                grant[INDEX] && !floor_lane[INDEX] |-> !(ranked[other] && floor_lane[other*LANES+l]
                    && head_ok[other*LANES+l]));

            // weight 0 takes a spare slot only when no weighted carrier can
            a_weight_zero_last :
            assert property (@(posedge clk) disable iff (!rst_n)
                grant[INDEX] && !floor_lane[INDEX] && weight[c*`KB_WEIGHT_W+:`KB_WEIGHT_W] == 0
                    |-> !(ranked[other] && head_ok[other*LANES+l]
                        && weight[other*`KB_WEIGHT_W+:`KB_WEIGHT_W] != 0));
          end
        end
      end
    end
  endgenerate

  function [CARRIERS-1:0] lane_grants;
    input [CARRIERS*LANES-1:0] grants;
    input integer lane_index;
    integer index;
    begin
      for (index = 0; index < CARRIERS; index = index + 1) begin
        lane_grants[index] = grants[index*LANES+lane_index];
      end
    end
  endfunction

endmodule

// the lane checker is bound to every kb_sched_lane and shares this file with
// the unit checker, so the file name matches only the first module
/* verilator lint_off DECLFILENAME */
module kb_sched_lane_chk #(
    parameter LANE   = 0,
    parameter LANES  = `KB_LANES,
    parameter ROWS   = `KB_ROWS,
    parameter DEPTH  = `KB_SCHED_DEPTH,
    parameter ADDR_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                     flush,
    input wire                     skip_off,
    input wire [`KB_SET_SLOTS-1:0] slot_active,
    input wire                     depart,
    input wire                     closed,
    input wire                     leave,
    input wire [   `KB_SLOT_W-1:0] leave_slot,
    input wire                     scan_skip,
    input wire [`KB_SET_SLOTS-1:0] scan_active,

    input wire                wr_valid,
    input wire [  ADDR_W-1:0] wr_addr,
    input wire                wr_nonzero,
    input wire [         1:0] rel_valid,
    input wire [2*ADDR_W-1:0] rel_addr,
    input wire [         1:0] rel_dirty,

    input wire              grant,
    input wire              head_valid,
    input wire              head_ok,
    input wire              head_drop,
    input wire [ADDR_W-1:0] head_addr,
    input wire              work,
    input wire              push,
    input wire [ADDR_W-1:0] take_addr,
    input wire [ DEPTH-1:0] entry_valid_reg,

    input wire [DEPTH*(ADDR_W+`KB_EPOCH_W+`KB_GEN_W)-1:0] entry_reg,
    input wire [ADDR_W-1:0] pointer_reg,
    input wire [`KB_SLOT_W-1:0] oldest_reg,
    input wire [`KB_SET_SLOTS*(1<<(ADDR_W-`KB_SLOT_W))-1:0] dirty_reg
);

  localparam SLOTS = `KB_SET_SLOTS;
  localparam SLOT_W = `KB_SLOT_W;
  localparam Q_W = ADDR_W - SLOT_W;
  localparam RPL = 1 << Q_W;
  localparam POSITIONS = SLOTS * RPL;
  localparam ENTRY_W = ADDR_W + `KB_EPOCH_W + `KB_GEN_W;

  localparam [POSITIONS-1:0] ONE = {{(POSITIONS - 1) {1'b0}}, 1'b1};

  function [POSITIONS-1:0] row_exists;
    input integer lane;
    integer position;
    begin
      for (position = 0; position < POSITIONS; position = position + 1) begin
        row_exists[position] = LANES * (position % RPL) + lane < ROWS;
      end
    end
  endfunction

  localparam [POSITIONS-1:0] EXISTS = row_exists(LANE);

  // own record of dirty, in-flight and held codewords
  reg     [POSITIONS-1:0] dirty_model_reg;
  reg     [POSITIONS-1:0] inflight_model_reg;
  reg     [POSITIONS-1:0] held_model_reg;
  reg     [POSITIONS-1:0] active_bits;
  reg     [POSITIONS-1:0] scan_bits;
  reg     [POSITIONS-1:0] leave_bits;
  reg     [POSITIONS-1:0] oldest_bits;
  reg     [POSITIONS-1:0] depart_bits;
  integer                 slot;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      active_bits[slot*RPL+:RPL] = {RPL{slot_active[slot]}};
      scan_bits[slot*RPL+:RPL]   = {RPL{scan_active[slot]}};
      oldest_bits[slot*RPL+:RPL] = {RPL{leave_slot == slot[`KB_SLOT_W-1:0]}};
    end
    leave_bits  = {POSITIONS{leave}} & oldest_bits;
    depart_bits = {POSITIONS{depart}} & oldest_bits;
  end

  wire pop = grant | head_drop;
  wire [POSITIONS-1:0] write_bits = wr_valid ? ONE << wr_addr : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] head_bits = head_valid ? ONE << head_addr : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] issue_bits = grant ? head_bits : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] pop_bits = pop ? head_bits : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] push_bits = push ? ONE << take_addr : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] release0_bits = rel_valid[0] ? ONE << rel_addr[0+:ADDR_W] : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] release1_bits = rel_valid[1] ? ONE << rel_addr[ADDR_W+:ADDR_W] : {POSITIONS{1'b0}};

  wire [POSITIONS-1:0] ready_model = EXISTS & active_bits & ~({POSITIONS{closed}} & oldest_bits)
      & ~inflight_model_reg & (dirty_model_reg | {POSITIONS{skip_off}});
  wire [POSITIONS-1:0] open_model = EXISTS & scan_bits & ~inflight_model_reg & ~held_model_reg
      & (dirty_model_reg | {POSITIONS{scan_skip}});
  wire [POSITIONS-1:0] drop_bits = {POSITIONS{flush}} | leave_bits;
  wire [POSITIONS-1:0] set_bits = (wr_nonzero ? write_bits : {POSITIONS{1'b0}})
      | (rel_dirty[0] ? release0_bits & active_bits : {POSITIONS{1'b0}})
      | (rel_dirty[1] ? release1_bits & active_bits : {POSITIONS{1'b0}});
  wire [POSITIONS-1:0] clear_bits = issue_bits | (wr_nonzero ? {POSITIONS{1'b0}} : write_bits);

  // positions the scan may take in the next cycle, unless their slot is about
  // to leave then
  reg [POSITIONS-1:0] view_model_reg;
  reg leave_reg;
  reg [SLOT_W-1:0] leave_slot_reg;
  reg depart_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      dirty_model_reg    <= {POSITIONS{1'b0}};
      inflight_model_reg <= {POSITIONS{1'b0}};
      held_model_reg     <= {POSITIONS{1'b0}};
      view_model_reg     <= {POSITIONS{1'b0}};
    end else begin
      view_model_reg <= open_model & ~push_bits & ~leave_bits & ~depart_bits;
      dirty_model_reg <= ~drop_bits & (set_bits | (dirty_model_reg & ~clear_bits));
      inflight_model_reg <= (inflight_model_reg & ~release0_bits & ~release1_bits) | issue_bits;
      held_model_reg <= (held_model_reg & ~pop_bits & ~depart_bits) | push_bits;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      leave_reg  <= 1'b0;
      depart_reg <= 1'b0;
    end else begin
      leave_reg  <= leave;
      depart_reg <= depart;
    end
    leave_slot_reg <= leave_slot;
  end

  wire [POSITIONS-1:0] take_view = view_model_reg & ~depart_bits;
  wire [SLOT_W-1:0] take_slot = take_addr[ADDR_W-1-:SLOT_W];

  // candidates that stay past a notice now, those of the oldest slot after
  // the notice of the cycle before, those of the slot that leaves now, and
  // those queued behind the head in the oldest slot at a notice
  reg [DEPTH-1:0] staying;
  reg left_held;
  reg leaving_held;
  reg leave_queued;
  integer entry;

  always @(*) begin
    left_held = 1'b0;
    leaving_held = 1'b0;
    leave_queued = 1'b0;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      staying[entry] = entry_valid_reg[entry]
          && !(depart && entry_reg[(entry+1)*ENTRY_W-1-:SLOT_W] == leave_slot);
      left_held = left_held || entry_valid_reg[entry]
          && entry_reg[(entry+1)*ENTRY_W-1-:SLOT_W] == leave_slot_reg;
      leaving_held = leaving_held || entry_valid_reg[entry]
          && entry_reg[(entry+1)*ENTRY_W-1-:SLOT_W] == leave_slot;
      leave_queued = leave_queued || entry > 0 && entry_valid_reg[entry]
          && entry_reg[(entry+1)*ENTRY_W-1-:SLOT_W] == leave_slot;
    end
  end

  wire room = $countones(staying) < DEPTH;

  // no position of the view between the pointer and the one taken
  wire [2*POSITIONS-1:0] doubled = {take_view, take_view};
  wire [POSITIONS-1:0] rotated = doubled[{1'b0, pointer_reg}+:POSITIONS];
  wire [ADDR_W-1:0] distance = (take_addr >= pointer_reg) ? take_addr - pointer_reg
      : take_addr + POSITIONS[ADDR_W-1:0] - pointer_reg;
  wire skipped = |(rotated & ((ONE << distance) - 1'b1));

  a_ready_matches :
  assert property (@(posedge clk) disable iff (!rst_n) work == |ready_model);

  // a position is taken once, only when it was open in the previous cycle,
  // and never while it is held or in flight
  a_taken_was_open :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> take_view[take_addr]
      && !held_model_reg[take_addr] && !inflight_model_reg[take_addr]);

  // no take from a leaving slot in the cycle of its notice, the strobe cycle
  // or the one after it
  a_take_not_leaving :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !(depart && take_slot == leave_slot)
      && !(depart_reg && take_slot == leave_slot_reg) && !(leave_reg && take_slot == leave_slot_reg));

  // no held candidate of the oldest slot survives the cycle of a notice
  a_depart_removes :
  assert property (@(posedge clk) disable iff (!rst_n) depart_reg |-> !left_held);

  // so the head check of a strobe cycle never meets the leaving slot
  a_leave_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) leave |-> !leaving_held);

  // nor of a cycle in which the oldest set is closed
  a_closed_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) closed |-> !leaving_held);

  cov_leave_removes_queued :
  cover property (@(posedge clk) disable iff (!rst_n) depart && leave_queued);

  // the registered oldest slot names the leaving slot
  a_oldest_steady :
  assert property (@(posedge clk) disable iff (!rst_n) depart || closed || leave |-> oldest_reg == leave_slot);

  // A lane holds a checked head when SKIP_OFF was set and no flush came in
  // the last four cycles and, two cycles ago, more than DEPTH positions
  // outside the oldest slot were ready and active in the cycle before too.
  wire [POSITIONS-1:0] lasting = EXISTS & active_bits & scan_bits & ~inflight_model_reg & ~oldest_bits;
  wire lasting_enough = $countones(lasting) > DEPTH;
  reg [1:0] lasting_reg;
  reg [2:0] steady_reg;
  reg [2:0] settled_reg;
  wire steady = skip_off && !flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      lasting_reg <= 2'b00;
      steady_reg  <= 3'b000;
      settled_reg <= 3'd0;
    end else begin
      lasting_reg <= {lasting_reg[0], lasting_enough};
      steady_reg  <= {steady_reg[1:0], steady};
      settled_reg <= (settled_reg == 3'd4) ? settled_reg : settled_reg + 1'b1;
    end
  end

  a_checked_head :
  assert property (@(posedge clk) disable iff (!rst_n) settled_reg == 3'd4 && steady && &steady_reg
      && lasting_reg[1] |-> head_ok);

  a_push_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> room);

  a_scan_order :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !skipped);

  a_scan_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) |take_view && room |-> push);

  a_pointer_moves_past :
  assert property (@(posedge clk) disable iff (!rst_n || flush) push |=> pointer_reg == (($past(
      take_addr
  ) + 1) % POSITIONS));

  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> held_model_reg[head_addr]
      && !inflight_model_reg[head_addr]);

  a_granted_was_ready :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> ready_model[head_addr] && head_ok);

  a_set_beats_clear :
  assert property (@(posedge clk) disable iff (!rst_n) 1 |=> ((($past(
      set_bits
  ) & $past(
      clear_bits
  ) & ~$past(
      drop_bits
  )) & ~dirty_reg) == 0));

endmodule
/* verilator lint_on DECLFILENAME */

bind kb_sched kb_sched_chk #(
    .CARRIERS (CARRIERS),
    .LANES    (LANES),
    .ROWS     (ROWS),
    .INTERVAL (INTERVAL),
    .FLOOR    (FLOOR),
    .RD_LAT   (RD_LAT),
    .CARRIER_W(CARRIER_W),
    .ADDR_W   (ADDR_W),
    .COUNT_W  (COUNT_W),
    .BACKLOG_W(BACKLOG_W)
) u_kb_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .rx_enable(rx_enable),
    .rx_lock(rx_lock),
    .credit_ok(credit_ok),
    .weight(weight),
    .win_epoch(win_epoch),
    .win_gen(win_gen),
    .slot_active(slot_active),
    .leaving(leaving),
    .departing(departing),
    .win_active(win_active),
    .win_oldest(win_oldest),
    .win_leave(win_leave),
    .syn_valid(syn_valid),
    .syn_row(syn_row),
    .result_backlog(result_backlog),
    .closing(closing),
    .closed(closed),
    .rel_valid(rel_valid),
    .rel_carrier(rel_carrier),
    .rel_addr(rel_addr),
    .judged_rel_valid(judged_rel_valid),
    .judged_rel_addr(judged_rel_addr),
    .rd_valid(rd_valid),
    .rd_addr(rd_addr),
    .iss_valid(iss_valid),
    .iss_carrier(iss_carrier),
    .iss_addr(iss_addr),
    .work(work),
    .head_ok(head_ok),
    .head_drop(head_drop),
    .head_addr(head_addr),
    .head_epoch(head_epoch),
    .head_gen(head_gen),
    .grant(grant),
    .floor_lane(floor_lane),
    .interval_start(interval_start),
    .interval_slots(interval_slots)
);

bind kb_sched_lane kb_sched_lane_chk #(
    .LANE  (LANE),
    .LANES (LANES),
    .ROWS  (ROWS),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_kb_sched_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .skip_off(skip_off),
    .slot_active(slot_active),
    .depart(depart),
    .closed(closed),
    .leave(leave),
    .leave_slot(leave_slot),
    .scan_skip(scan_skip),
    .scan_active(scan_active),
    .wr_valid(wr_valid),
    .wr_addr(wr_addr),
    .wr_nonzero(wr_nonzero),
    .rel_valid(rel_valid),
    .rel_addr(rel_addr),
    .rel_dirty(rel_dirty),
    .grant(grant),
    .head_valid(head_valid),
    .head_ok(head_ok),
    .head_drop(head_drop),
    .head_addr(head_addr),
    .work(work),
    .push(push),
    .take_addr(take_addr),
    .entry_valid_reg(entry_valid_reg),
    .entry_reg(entry_reg),
    .pointer_reg(pointer_reg),
    .oldest_reg(oldest_reg),
    .dirty_reg(dirty_reg)
);
