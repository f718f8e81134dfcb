`include "kb_defs.vh"

module kb_sched #(
    parameter CARRIERS  = `KB_CARRIERS,
    parameter LANES     = `KB_LANES,
    parameter ROWS      = `KB_ROWS,
    parameter INTERVAL  = `KB_INTERVAL,
    parameter FLOOR     = `KB_FLOOR,
    parameter RD_LAT    = 2,
    parameter DEPTH     = `KB_SCHED_DEPTH,
    // derived widths
    parameter CARRIER_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1,
    parameter Q_W       = $clog2((ROWS + LANES - 1) / LANES),
    parameter ADDR_W    = `KB_SLOT_W + Q_W,
    parameter SIDE_W    = CARRIER_W + `KB_EPOCH_W + `KB_GEN_W + ADDR_W,
    parameter COUNT_W   = $clog2(LANES * INTERVAL + 1),
    parameter USED_W    = $clog2(LANES + 1),
    parameter NONZERO_W = $clog2(ROWS + 1),
    parameter BACKLOG_W = `KB_BACKLOG_W
) (
    input wire clk,
    input wire rst_n,

    // carrier state, carrier c in slice c
    input wire [             CARRIERS-1:0] flush,
    input wire [             CARRIERS-1:0] rx_enable,
    input wire [             CARRIERS-1:0] rx_lock,
    input wire [             CARRIERS-1:0] skip_off,
    input wire [CARRIERS*`KB_WEIGHT_W-1:0] weight,
    input wire [             CARRIERS-1:0] credit_ok,

    // window state from each kb_wmem
    input wire [            CARRIERS*`KB_EPOCH_W-1:0] win_epoch,
    input wire [CARRIERS*`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    input wire [          CARRIERS*`KB_SET_SLOTS-1:0] win_active,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_oldest,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_retire_slot,
    input wire [          CARRIERS*(`KB_ROW_W+1)-1:0] win_retire_ng,
    input wire [                        CARRIERS-1:0] win_leave,
    input wire [                        CARRIERS-1:0] win_leave_next,

    // rows of each forming block from kb_syn, and the judging backlog of kb_supd
    input wire [          CARRIERS-1:0] syn_valid,
    input wire [CARRIERS*`KB_ROW_W-1:0] syn_row,
    input wire [CARRIERS*BACKLOG_W-1:0] result_backlog,

    // write reports, carrier c lane l in slice c LANES + l
    input wire [       CARRIERS*LANES-1:0] wr_valid,
    input wire [CARRIERS*LANES*ADDR_W-1:0] wr_addr,
    input wire [       CARRIERS*LANES-1:0] wr_nonzero,

    // releases from kb_supd on port 0, lane l in slice l
    input wire [          LANES-1:0] rel_valid,
    input wire [LANES*CARRIER_W-1:0] rel_carrier,
    input wire [   LANES*ADDR_W-1:0] rel_addr,
    input wire [          LANES-1:0] rel_dirty,

    // judged releases on port 1, carrier c lane l in slice c LANES + l
    input wire [       CARRIERS*LANES-1:0] judged_rel_valid,
    input wire [CARRIERS*LANES*ADDR_W-1:0] judged_rel_addr,
    input wire [       CARRIERS*LANES-1:0] judged_rel_dirty,

    // syndrome reads, carrier c lane l in slice c LANES + l
    output wire [          CARRIERS*LANES-1:0] rd_valid,
    output wire [   CARRIERS*LANES*ADDR_W-1:0] rd_addr,
    input  wire [CARRIERS*LANES*`KB_SYN_W-1:0] rd_data,

    // engine requests per lane
    output wire [          LANES-1:0] eng_valid,
    output wire [LANES*`KB_SYN_W-1:0] eng_syndrome,
    output wire [LANES*`KB_POS_W-1:0] eng_limit,
    output wire [   LANES*SIDE_W-1:0] eng_side,

    // issue events to kb_supd
    output wire [          LANES-1:0] iss_valid,
    output wire [LANES*CARRIER_W-1:0] iss_carrier,
    output wire [   LANES*ADDR_W-1:0] iss_addr,

    // statistics
    output wire                          interval_start,
    output wire [  CARRIERS*COUNT_W-1:0] interval_slots,
    output wire [          CARRIERS-1:0] interval_active,
    output wire [   CARRIERS*USED_W-1:0] slots_used,
    output wire [CARRIERS*NONZERO_W-1:0] leave_nonzero
);

  localparam SLOTS = `KB_SET_SLOTS;
  localparam SLOT_W = `KB_SLOT_W;
  localparam GEN_W = `KB_GEN_W;
  localparam EPOCH_W = `KB_EPOCH_W;
  localparam POS_W = `KB_POS_W;
  localparam SYN_W = `KB_SYN_W;
  localparam RPL = 1 << Q_W;
  localparam COLUMN_W = LANES * RPL;
  localparam LANE_SUM_W = Q_W + 1;
  localparam PRIMING_W = 2;
  localparam [PRIMING_W-1:0] PRIMING = `KB_PRIMING_BLOCKS;

  // engine sideband {carrier, epoch, slot, generation, q}
  localparam SIDE_Q_LSB = 0;
  localparam SIDE_GEN_LSB = SIDE_Q_LSB + Q_W;
  localparam SIDE_SLOT_LSB = SIDE_GEN_LSB + GEN_W;
  localparam SIDE_EPOCH_LSB = SIDE_SLOT_LSB + SLOT_W;
  localparam SIDE_CARRIER_LSB = SIDE_EPOCH_LSB + EPOCH_W;

  localparam ROW_W = `KB_ROW_W;
  localparam NG_W = ROW_W + 1;
  localparam integer FULL_LIMIT_VALUE = 2 * ROWS;
  localparam [POS_W-1:0] FULL_LIMIT = FULL_LIMIT_VALUE[POS_W-1:0];
  localparam [POS_W-1:0] HALF_LIMIT = ROWS[POS_W-1:0];
  localparam [SLOT_W-1:0] LAST_SLOT = SLOTS - 1;
  localparam [NG_W-1:0] LANE_COUNT = LANES[NG_W-1:0];

  // Window patterns with a given number of active sets among the first
  // slots. The window checks look the active bits up in these tables instead
  // of counting them, because the bits reach the head check of every lane in
  // the same cycle.
  function [(1 << SLOTS)-1:0] window_patterns;
    input integer width;
    input integer sets;
    integer pattern;
    integer bit_index;
    integer count;
    begin
      window_patterns = {(1 << SLOTS) {1'b0}};
      for (pattern = 0; pattern < (1 << width); pattern = pattern + 1) begin
        count = 0;
        for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
          count = count + ((pattern >> bit_index) & 1);
        end
        window_patterns[pattern] = (count == sets);
      end
    end
  endfunction

  localparam [(1 << SLOTS)-1:0] FULL_WINDOWS = window_patterns(SLOTS, `KB_ACTIVE_SETS);
  localparam [(1 << SLOTS)-1:0] FULL_OTHERS = window_patterns(SLOTS - 1, `KB_ACTIVE_SETS - 1);

  // Leave cutoff. CUT is the trip from a grant to its judgment through an
  // empty result queue (2 + RD_LAT + 7 + 3), 2 for the registered decision
  // and 2 for the results ahead in its own return cycle. It is built only
  // where the largest cutoff stays below a quarter of a block.
  localparam integer CUT = RD_LAT + 16;
  localparam integer BACKLOG_MAX = (1 << BACKLOG_W) - 1;
  localparam CUTOFF = 4 * (CUT + BACKLOG_MAX) < ROWS;
  localparam integer OPEN_ROWS_VALUE = ROWS - CUT;

  // carrier state
  wire [CARRIERS-1:0] active = rx_enable & rx_lock;
  wire [CARRIERS-1:0] ranked = active & credit_ok & ~flush;
  wire [CARRIERS-1:0] leaving;
  wire [CARRIERS-1:0] departing;
  wire [CARRIERS-1:0] closing;
  wire [CARRIERS-1:0] closed;

  wire [CARRIERS*LANES-1:0] work;
  wire [CARRIERS*LANES-1:0] head_valid;
  wire [CARRIERS*LANES-1:0] head_ok;
  wire [CARRIERS*LANES-1:0] head_drop;
  wire [CARRIERS*LANES-1:0] grant;
  wire [CARRIERS*LANES-1:0] floor_lane;
  wire [CARRIERS*LANES*ADDR_W-1:0] head_addr;
  wire [CARRIERS*LANES*EPOCH_W-1:0] head_epoch;
  wire [CARRIERS*LANES*GEN_W-1:0] head_gen;
  wire [CARRIERS*COLUMN_W-1:0] leave_column;

  // window state of the previous cycle for the scan search, and of the cycle
  // before it for the stamps of the positions that the search found
  reg [CARRIERS*SLOTS-1:0] scan_active_reg;
  reg [CARRIERS-1:0] scan_skip_reg;
  reg [CARRIERS*EPOCH_W-1:0] search_epoch_reg;
  reg [CARRIERS*SLOTS*GEN_W-1:0] search_gen_reg;
  reg [CARRIERS*EPOCH_W-1:0] stamp_epoch_reg;
  reg [CARRIERS*SLOTS*GEN_W-1:0] stamp_gen_reg;
  wire [CARRIERS*SLOTS-1:0] slot_active;

  // kb_wmem clears the window only at the end of a flush cycle, so the scan
  // drops it itself. A take stamped with the epoch of the flush cycle would
  // otherwise stay at the head of an unranked carrier.
  reg [CARRIERS*SLOTS-1:0] flush_slots;
  integer flushed;

  always @(*) begin
    for (flushed = 0; flushed < CARRIERS; flushed = flushed + 1) begin
      flush_slots[flushed*SLOTS+:SLOTS] = {SLOTS{flush[flushed]}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_active_reg <= {(CARRIERS * SLOTS) {1'b0}};
      scan_skip_reg   <= {CARRIERS{1'b0}};
    end else begin
      scan_active_reg <= slot_active & ~flush_slots;
      scan_skip_reg   <= skip_off;
    end
  end

  always @(posedge clk) begin
    search_epoch_reg <= win_epoch;
    search_gen_reg   <= win_gen;
    stamp_epoch_reg  <= search_epoch_reg;
    stamp_gen_reg    <= search_gen_reg;
  end

  genvar c;
  genvar l;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
      wire    [ SLOTS-1:0] window = win_active[c*SLOTS+:SLOTS];
      wire    [SLOT_W-1:0] oldest = win_oldest[c*SLOT_W+:SLOT_W];

      // The oldest set leaves only from a full window, and it stops being
      // ready in the cycle of the strobe. kb_wmem announces the strobe one
      // cycle ahead, and the window does not change in between.
      wire                 leave_strobe = win_leave[c] & ~flush[c];
      reg     [ SLOTS-1:0] leave_mask;
      reg     [ SLOTS-2:0] others;
      integer              slot;
      integer              other;

      assign leaving[c] = leave_strobe & FULL_WINDOWS[window];
      assign departing[c] = win_leave_next[c] & ~flush[c] & FULL_WINDOWS[window];

      // The mask of a slot looks up the other slots alone, one set short of
      // a full window, since the slot's own bit gates the result anyway. This
      // keeps one level off the path from the active bits to the head checks.
      always @(*) begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          for (other = 0; other < SLOTS - 1; other = other + 1) begin
            if (other < slot) begin
              others[other] = window[other];
            end else begin
              others[other] = window[other+1];
            end
          end
          leave_mask[slot] = leave_strobe && oldest == slot[SLOT_W-1:0] && FULL_OTHERS[{1'b0, others}];
        end
      end

      assign slot_active[c*SLOTS+:SLOTS] = window & ~leave_mask;

      // rows of the forming block, and the closing of its oldest set
      if (CUTOFF) begin : g_cutoff
        localparam [NG_W:0] OPEN_ROWS = OPEN_ROWS_VALUE[NG_W:0];

        reg [NG_W-1:0] rows_reg;
        reg closing_reg;
        reg closed_reg;

        wire ends = flush[c] | win_leave[c];
        wire [NG_W:0] pending = {1'b0, rows_reg}
            + {{(NG_W + 1 - BACKLOG_W) {1'b0}}, result_backlog[c*BACKLOG_W+:BACKLOG_W]};
        wire starts = FULL_WINDOWS[window] && pending > OPEN_ROWS;

        always @(posedge clk) begin
          if (!rst_n || ends) begin
            rows_reg <= {NG_W{1'b0}};
          end else if (syn_valid[c]) begin
            rows_reg <= {1'b0, syn_row[c*ROW_W+:ROW_W]} + 1'b1;
          end
        end

        always @(posedge clk) begin
          if (!rst_n || ends) begin
            closing_reg <= 1'b0;
            closed_reg  <= 1'b0;
          end else begin
            closing_reg <= closing_reg | starts;
            closed_reg  <= closing_reg;
          end
        end

        assign closing[c] = closing_reg;
        assign closed[c]  = closed_reg;
      end else begin : g_no_cutoff
        wire unused_cutoff_inputs = ^{syn_valid[c], syn_row[c*ROW_W+:ROW_W], result_backlog[c*BACKLOG_W+:BACKLOG_W]};

        assign closing[c] = 1'b0;
        assign closed[c]  = 1'b0;
      end

      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        localparam INDEX = c * LANES + l;

        wire [CARRIER_W-1:0] release0_carrier = rel_carrier[l*CARRIER_W+:CARRIER_W];
        wire [1:0] release_valid = {
          judged_rel_valid[INDEX], rel_valid[l] & (release0_carrier == c)
        };

        kb_sched_lane #(
            .LANE  (l),
            .LANES (LANES),
            .ROWS  (ROWS),
            .DEPTH (DEPTH),
            .Q_W   (Q_W),
            .ADDR_W(ADDR_W)
        ) u_lane (
            .clk          (clk),
            .rst_n        (rst_n),
            .flush        (flush[c]),
            .skip_off     (skip_off[c]),
            .win_active   (window),
            .slot_active  (slot_active[c*SLOTS+:SLOTS]),
            .depart       (departing[c] | closing[c]),
            .closed       (closed[c]),
            .leave        (leaving[c]),
            .leave_slot   (oldest),
            .win_epoch    (win_epoch[c*EPOCH_W+:EPOCH_W]),
            .win_gen      (win_gen[c*SLOTS*GEN_W+:SLOTS*GEN_W]),
            .scan_skip    (scan_skip_reg[c]),
            .scan_active  (scan_active_reg[c*SLOTS+:SLOTS]),
            .stamp_epoch  (stamp_epoch_reg[c*EPOCH_W+:EPOCH_W]),
            .stamp_gen    (stamp_gen_reg[c*SLOTS*GEN_W+:SLOTS*GEN_W]),
            .wr_valid     (wr_valid[INDEX]),
            .wr_addr      (wr_addr[INDEX*ADDR_W+:ADDR_W]),
            .wr_nonzero   (wr_nonzero[INDEX]),
            .rel_valid    (release_valid),
            .rel_addr     ({judged_rel_addr[INDEX*ADDR_W+:ADDR_W], rel_addr[l*ADDR_W+:ADDR_W]}),
            .rel_dirty    ({judged_rel_dirty[INDEX], rel_dirty[l]}),
            .ranked       (ranked[c]),
            .grant        (grant[INDEX]),
            .head_valid   (head_valid[INDEX]),
            .head_ok      (head_ok[INDEX]),
            .head_drop    (head_drop[INDEX]),
            .head_addr    (head_addr[INDEX*ADDR_W+:ADDR_W]),
            .head_epoch   (head_epoch[INDEX*EPOCH_W+:EPOCH_W]),
            .head_gen     (head_gen[INDEX*GEN_W+:GEN_W]),
            .work         (work[INDEX]),
            .leave_nonzero(leave_column[c*COLUMN_W+l*RPL+:RPL])
        );
      end
    end
  endgenerate

  // ranking and slot accounting
  kb_sched_arb #(
      .CARRIERS(CARRIERS),
      .LANES   (LANES),
      .INTERVAL(INTERVAL),
      .FLOOR   (FLOOR),
      .COUNT_W (COUNT_W),
      .USED_W  (USED_W)
  ) u_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .active         (active),
      .ranked         (ranked),
      .weight         (weight),
      .work           (work),
      .head_valid     (head_valid),
      .head_ok        (head_ok),
      .grant          (grant),
      .floor_lane     (floor_lane),
      .interval_start (interval_start),
      .interval_slots (interval_slots),
      .interval_active(interval_active),
      .slots_used     (slots_used)
  );

  // seen only by the bound checker
  wire unused_checker_view = ^{head_drop, floor_lane};

  // issue stage
  reg [CARRIERS*LANES-1:0] rd_valid_reg;
  reg [CARRIERS*LANES*ADDR_W-1:0] rd_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= {(CARRIERS * LANES) {1'b0}};
    end else begin
      rd_valid_reg <= grant;
    end
  end

  always @(posedge clk) begin
    rd_addr_reg <= head_addr;
  end

  assign rd_valid = rd_valid_reg;
  assign rd_addr  = rd_addr_reg;

  // sideband of each lane's issue, with the stamps of the candidate, carried
  // until the syndrome returns
  reg [LANES-1:0] pipe_valid_reg[0:RD_LAT];
  reg [LANES*SIDE_W-1:0] pipe_side_reg[0:RD_LAT];
  reg [LANES*CARRIER_W-1:0] iss_carrier_reg;
  reg [LANES*ADDR_W-1:0] iss_addr_reg;

  reg [LANES-1:0] issue_valid;
  reg [LANES*CARRIER_W-1:0] issue_carrier;
  reg [LANES*ADDR_W-1:0] issue_addr;
  reg [LANES*EPOCH_W-1:0] issue_epoch;
  reg [LANES*GEN_W-1:0] issue_gen;
  reg [LANES*SIDE_W-1:0] issue_side;
  integer lane;
  integer carrier;

  always @(*) begin
    issue_valid   = {LANES{1'b0}};
    issue_carrier = {(LANES * CARRIER_W) {1'b0}};
    issue_addr    = {(LANES * ADDR_W) {1'b0}};
    issue_epoch   = {(LANES * EPOCH_W) {1'b0}};
    issue_gen     = {(LANES * GEN_W) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
        if (grant[carrier*LANES+lane]) begin
          issue_valid[lane] = 1'b1;
          issue_carrier[lane*CARRIER_W+:CARRIER_W] = carrier[CARRIER_W-1:0];
          issue_addr[lane*ADDR_W+:ADDR_W] = head_addr[(carrier*LANES+lane)*ADDR_W+:ADDR_W];
          issue_epoch[lane*EPOCH_W+:EPOCH_W] = head_epoch[(carrier*LANES+lane)*EPOCH_W+:EPOCH_W];
          issue_gen[lane*GEN_W+:GEN_W] = head_gen[(carrier*LANES+lane)*GEN_W+:GEN_W];
        end
      end
      issue_side[lane*SIDE_W+:SIDE_W] = {
        issue_carrier[lane*CARRIER_W+:CARRIER_W],
        issue_epoch[lane*EPOCH_W+:EPOCH_W],
        issue_addr[lane*ADDR_W+Q_W+:SLOT_W],
        issue_gen[lane*GEN_W+:GEN_W],
        issue_addr[lane*ADDR_W+:Q_W]
      };
    end
  end

  always @(posedge clk) begin : valid_pipe
    integer stage;
    if (!rst_n) begin
      for (stage = 0; stage <= RD_LAT; stage = stage + 1) begin
        pipe_valid_reg[stage] <= {LANES{1'b0}};
      end
    end else begin
      pipe_valid_reg[0] <= issue_valid;
      for (stage = 1; stage <= RD_LAT; stage = stage + 1) begin
        pipe_valid_reg[stage] <= pipe_valid_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin : side_pipe
    integer stage;
    pipe_side_reg[0] <= issue_side;
    iss_carrier_reg  <= issue_carrier;
    iss_addr_reg     <= issue_addr;
    for (stage = 1; stage <= RD_LAT; stage = stage + 1) begin
      pipe_side_reg[stage] <= pipe_side_reg[stage-1];
    end
  end

  // issue events leave with the reads
  assign iss_valid   = pipe_valid_reg[0];
  assign iss_carrier = iss_carrier_reg;
  assign iss_addr    = iss_addr_reg;

  // engine requests
  reg [LANES-1:0] eng_valid_reg;
  reg [LANES*SYN_W-1:0] eng_syndrome_reg;
  reg [LANES*POS_W-1:0] eng_limit_reg;
  reg [LANES*SIDE_W-1:0] eng_side_reg;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_engine
      localparam [31:0] LANE = l;

      wire [SIDE_W-1:0] side = pipe_side_reg[RD_LAT][l*SIDE_W+:SIDE_W];
      wire [CARRIER_W-1:0] owner = side[SIDE_CARRIER_LSB+:CARRIER_W];
      wire [SLOT_W-1:0] slot = side[SIDE_SLOT_LSB+:SLOT_W];

      wire [Q_W-1:0] q = side[SIDE_Q_LSB+:Q_W];
      wire [SYN_W-1:0] syndrome = rd_data[(owner*LANES+l)*SYN_W+:SYN_W];

      // The set in the syndrome slot after the guard block has it as its
      // left half, and the set in the same slot as its right half.
      wire [SLOT_W-1:0] retire_slot = win_retire_slot[owner*SLOT_W+:SLOT_W];
      wire [NG_W-1:0] retire_ng = win_retire_ng[owner*NG_W+:NG_W];
      wire [   SLOT_W-1:0] left_slot = (retire_slot == LAST_SLOT) ? {SLOT_W{1'b0}} : retire_slot + 1'b1;
      wire [NG_W-1:0] row = {{(NG_W - Q_W) {1'b0}}, q} * LANE_COUNT + LANE[NG_W-1:0];
      wire [    POS_W-1:0] limit = (slot == left_slot) ? FULL_LIMIT - {{(POS_W - NG_W) {1'b0}}, retire_ng}
          : (slot == retire_slot) ? ((row < retire_ng) ? {POS_W{1'b0}} : HALF_LIMIT) : FULL_LIMIT;

      always @(posedge clk) begin
        if (!rst_n) begin
          eng_valid_reg[l] <= 1'b0;
        end else begin
          eng_valid_reg[l] <= pipe_valid_reg[RD_LAT][l];
        end
      end

      always @(posedge clk) begin
        eng_syndrome_reg[l*SYN_W+:SYN_W] <= syndrome;
        eng_limit_reg[l*POS_W+:POS_W]    <= limit;
        eng_side_reg[l*SIDE_W+:SIDE_W]   <= side;
      end
    end
  endgenerate

  assign eng_valid    = eng_valid_reg;
  assign eng_syndrome = eng_syndrome_reg;
  assign eng_limit    = eng_limit_reg;
  assign eng_side     = eng_side_reg;

  // nonzero count of a leaving set in two adder stages
  reg [CARRIERS*COLUMN_W-1:0] leave_bits_reg;
  reg [CARRIERS*LANES*LANE_SUM_W-1:0] lane_sum_reg;
  reg [CARRIERS*NONZERO_W-1:0] leave_total_reg;

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_nonzero
      reg [NONZERO_W-1:0] total;
      integer term;

      always @(*) begin
        total = {NONZERO_W{1'b0}};
        for (term = 0; term < LANES; term = term + 1) begin
          total = total + {{(NONZERO_W - LANE_SUM_W) {1'b0}}, lane_sum_reg[(c*LANES+term)*LANE_SUM_W+:LANE_SUM_W]};
        end
      end

      for (l = 0; l < LANES; l = l + 1) begin : g_lane_sum
        reg [LANE_SUM_W-1:0] count;
        integer position;

        always @(*) begin
          count = {LANE_SUM_W{1'b0}};
          for (position = 0; position < RPL; position = position + 1) begin
            count = count + {{(LANE_SUM_W - 1) {1'b0}}, leave_bits_reg[c*COLUMN_W+l*RPL+position]};
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            lane_sum_reg[(c*LANES+l)*LANE_SUM_W+:LANE_SUM_W] <= {LANE_SUM_W{1'b0}};
          end else begin
            lane_sum_reg[(c*LANES+l)*LANE_SUM_W+:LANE_SUM_W] <= count;
          end
        end
      end

      // sets 1 to PRIMING after lock hold a priming block and are not counted
      reg [PRIMING_W-1:0] left_sets_reg;
      wire counted = leaving[c] & (left_sets_reg == PRIMING);

      always @(posedge clk) begin
        if (!rst_n || flush[c]) begin
          left_sets_reg <= {PRIMING_W{1'b0}};
        end else if (leaving[c] && left_sets_reg != PRIMING) begin
          left_sets_reg <= left_sets_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          leave_bits_reg[c*COLUMN_W+:COLUMN_W]    <= {COLUMN_W{1'b0}};
          leave_total_reg[c*NONZERO_W+:NONZERO_W] <= {NONZERO_W{1'b0}};
        end else begin
          leave_bits_reg[c*COLUMN_W+:COLUMN_W] <= counted ? leave_column[c*COLUMN_W+:COLUMN_W] : {COLUMN_W{1'b0}};
          leave_total_reg[c*NONZERO_W+:NONZERO_W] <= total;
        end
      end
    end
  endgenerate

  assign leave_nonzero = leave_total_reg;

endmodule
