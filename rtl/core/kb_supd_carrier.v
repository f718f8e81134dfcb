`include "kb_defs.vh"

module kb_supd_carrier #(
    parameter ROWS       = `KB_ROWS,
    parameter LANES      = `KB_LANES,
    parameter LANE_W     = `KB_LANE_W,
    parameter Q_W        = 5,
    parameter ADDR_W     = 8,
    parameter SD_CREDITS = `KB_SD_CREDITS,
    parameter FT_CREDITS = `KB_FT_CREDITS,
    parameter ENTRIES    = `KB_RESULT_ENTRIES,
    parameter FLIP_W     = 3
) (
    input wire clk,
    input wire rst_n,

    // window state of the carrier
    input  wire [            `KB_EPOCH_W-1:0] win_epoch,
    input  wire [`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    input  wire [          `KB_SET_SLOTS-1:0] win_active,
    input  wire [             `KB_SLOT_W-1:0] win_forming,
    input  wire [             `KB_SLOT_W-1:0] win_oldest,
    input  wire [             `KB_SLOT_W-1:0] win_retire_slot,
    input  wire [                `KB_ROW_W:0] win_retire_ng,
    input  wire                               win_leave,
    output wire                               flush,

    // corrected results of this carrier, one per lane
    input wire [            LANES-1:0] push_valid,
    input wire [        LANES*Q_W-1:0] push_q,
    input wire [ LANES*`KB_SLOT_W-1:0] push_slot,
    input wire [  LANES*`KB_GEN_W-1:0] push_gen,
    input wire [          LANES*2-1:0] push_count,
    input wire [LANES*3*`KB_POS_W-1:0] push_pos,
    input wire                         returned,

    // issues of this carrier
    input  wire [       LANES-1:0] issue_valid,
    input  wire [LANES*ADDR_W-1:0] issue_addr,
    output wire                    credit_ok,

    // credits returned by kb_wmem
    input wire [       LANES-1:0] sd_credit,
    input wire [`KB_FT_BANKS-1:0] ft_credit,

    // flip credit
    input  wire [FLIP_W-1:0] flip_credit,
    output wire [FLIP_W-1:0] flip_spend,
    output wire              flip_held,
    output wire              flip_waiting,

    // judged releases on the carrier's own port 1 of each lane
    output wire [       LANES-1:0] release_valid,
    output wire [LANES*ADDR_W-1:0] release_addr,
    output wire [       LANES-1:0] release_dirty,

    // writes to kb_wmem
    output wire [                 LANES-1:0] sd_valid,
    output wire [          LANES*ADDR_W-1:0] sd_addr,
    output wire [       LANES*`KB_GEN_W-1:0] sd_gen,
    output wire [       LANES*`KB_SYN_W-1:0] sd_delta,
    output wire [          `KB_FT_BANKS-1:0] ft_valid,
    output wire [`KB_FT_BANKS*`KB_ROW_W-1:0] ft_row,
    output wire [`KB_FT_BANKS*`KB_ROW_W-1:0] ft_col,
    output wire [`KB_FT_BANKS*`KB_GEN_W-1:0] ft_gen
);

  localparam RPL = 1 << Q_W;
  localparam SLOT_W = `KB_SLOT_W;
  localparam SLOTS = `KB_SET_SLOTS;
  localparam BANK_DEPTH = SLOTS * RPL;
  localparam GEN_W = `KB_GEN_W;
  localparam EPOCH_W = `KB_EPOCH_W;
  localparam POS_W = `KB_POS_W;
  localparam ROW_W = `KB_ROW_W;
  localparam SYN_W = `KB_SYN_W;
  localparam FT_BANKS = `KB_FT_BANKS;
  localparam BANK_W = `KB_FT_BANK_W;
  localparam V = `KB_JUDGE;
  localparam FLIPS = `KB_FLIP_BANK;
  localparam WANT_W = $clog2(V + 1);
  localparam SELECT_W = (V > 1) ? $clog2(V) : 1;
  localparam DEPTH = `KB_WRITE_DEPTH;
  localparam DEPTH_W = $clog2(DEPTH);
  localparam ROOM_W = DEPTH_W + 1;
  localparam SD_CREDIT_W = $clog2(SD_CREDITS + 1);
  localparam FT_CREDIT_W = $clog2(FT_CREDITS + 1);
  localparam ENTRY_PTR_W = $clog2(ENTRIES);
  localparam ENTRY_COUNT_W = ENTRY_PTR_W + 2;
  localparam SD_W = ADDR_W + GEN_W + SYN_W;
  localparam FT_W = GEN_W + 2 * ROW_W;
  localparam SD_SOURCES = V + FLIPS;

  // result fields, and candidate entries with their lane
  localparam R_Q = 0;
  localparam R_SLOT = R_Q + Q_W;
  localparam R_GEN = R_SLOT + SLOT_W;
  localparam R_COUNT = R_GEN + GEN_W;
  localparam R_POS = R_COUNT + 2;
  localparam RESULT_W = R_POS + 3 * POS_W;
  localparam E_LANE = 0;
  localparam E_Q = E_LANE + LANE_W;
  localparam E_SLOT = E_Q + Q_W;
  localparam E_GEN = E_SLOT + SLOT_W;
  localparam E_COUNT = E_GEN + GEN_W;
  localparam E_POS = E_COUNT + 2;
  localparam ENTRY_W = E_POS + 3 * POS_W;

  // a new epoch flushes the carrier
  reg [EPOCH_W-1:0] epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= {EPOCH_W{1'b0}};
    end else begin
      epoch_reg <= win_epoch;
    end
  end

  assign flush = (win_epoch != epoch_reg);

  // result queue, one entry per return cycle
  reg [LANES*RESULT_W-1:0] push_data;

  always @(*) begin : push_pack
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      push_data[lane*RESULT_W+:RESULT_W] = {
        push_pos[lane*3*POS_W+:3*POS_W],
        push_count[lane*2+:2],
        push_gen[lane*GEN_W+:GEN_W],
        push_slot[lane*SLOT_W+:SLOT_W],
        push_q[lane*Q_W+:Q_W]
      };
    end
  end

  wire [             V-1:0] head_valid;
  wire [      V*LANE_W-1:0] head_lane;
  wire [    V*RESULT_W-1:0] head_result;
  wire [LANES*RESULT_W-1:0] head_slots;
  wire [ ENTRY_COUNT_W-1:0] entry_count;
  wire                      entry_write;
  wire                      entry_read;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      entry_bypass;
  wire                      entry_holding;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [        WANT_W-1:0] pop;

  kb_supd_results #(
      .LANES  (LANES),
      .LANE_W (LANE_W),
      .WIDTH  (RESULT_W),
      .DEPTH  (ENTRIES),
      .READS  (V),
      .POP_W  (WANT_W),
      .COUNT_W(ENTRY_COUNT_W)
  ) u_results (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (flush),
      .push_mask (push_valid & {LANES{!flush}}),
      .push_data (push_data),
      .pop       (pop),
      .head_valid(head_valid),
      .head_lane (head_lane),
      .head_data (head_result),
      .head_slots(head_slots),
      .count     (entry_count),
      .write     (entry_write),
      .read      (entry_read),
      .bypass    (entry_bypass),
      .holding   (entry_holding)
  );

  reg [V*ENTRY_W-1:0] head_data;

  always @(*) begin : head_pack
    integer index;
    for (index = 0; index < V; index = index + 1) begin
      head_data[index*ENTRY_W+:ENTRY_W] = {
        head_result[index*RESULT_W+:RESULT_W], head_lane[index*LANE_W+:LANE_W]
      };
    end
  end

  // targets of the head results
  wire [       V*3-1:0] head_flip_valid;
  wire [       V*3-1:0] head_flip_right;
  wire [V*3*BANK_W-1:0] head_tog_bank;
  wire [ V*3*ROW_W-1:0] head_tog_row;
  wire [ V*3*ROW_W-1:0] head_tog_col;
  wire [V*3*LANE_W-1:0] head_cross_lane;
  wire [V*3*ADDR_W-1:0] head_cross_addr;
  wire [ V*3*POS_W-1:0] head_cross_pos;
  wire [  V*ADDR_W-1:0] head_own_addr;

  genvar head;
  generate
    for (head = 0; head < V; head = head + 1) begin : g_head
      kb_supd_derive #(
          .ROWS (ROWS),
          .LANES(LANES),
          .Q_W  (Q_W)
      ) u_derive (
          .lane      (head_data[head*ENTRY_W+E_LANE+:LANE_W]),
          .q         (head_data[head*ENTRY_W+E_Q+:Q_W]),
          .slot      (head_data[head*ENTRY_W+E_SLOT+:SLOT_W]),
          .count     (head_data[head*ENTRY_W+E_COUNT+:2]),
          .pos       (head_data[head*ENTRY_W+E_POS+:3*POS_W]),
          .flip_valid(head_flip_valid[head*3+:3]),
          .flip_right(head_flip_right[head*3+:3]),
          .tog_bank  (head_tog_bank[head*3*BANK_W+:3*BANK_W]),
          .tog_row   (head_tog_row[head*3*ROW_W+:3*ROW_W]),
          .tog_col   (head_tog_col[head*3*ROW_W+:3*ROW_W]),
          .cross_lane(head_cross_lane[head*3*LANE_W+:3*LANE_W]),
          .cross_addr(head_cross_addr[head*3*ADDR_W+:3*ADDR_W]),
          .cross_pos (head_cross_pos[head*3*POS_W+:3*POS_W]),
          .own_addr  (head_own_addr[head*ADDR_W+:ADDR_W])
      );
    end
  endgenerate

  // candidates at the front of the serial order, with their targets
  reg [         V-1:0] cand_valid_reg;
  reg [         V-1:0] cand_stale_reg;
  reg [ V*ENTRY_W-1:0] cand_entry_reg;
  reg [       V*3-1:0] cand_flip_valid_reg;
  reg [       V*3-1:0] cand_flip_right_reg;
  reg [V*3*BANK_W-1:0] cand_tog_bank_reg;
  reg [ V*3*ROW_W-1:0] cand_tog_row_reg;
  reg [ V*3*ROW_W-1:0] cand_tog_col_reg;
  reg [V*3*LANE_W-1:0] cand_cross_lane_reg;
  reg [V*3*ADDR_W-1:0] cand_cross_addr_reg;
  reg [ V*3*POS_W-1:0] cand_cross_pos_reg;
  reg [  V*ADDR_W-1:0] cand_own_addr_reg;

  reg [  V*LANE_W-1:0] cand_lane;
  reg [  V*SLOT_W-1:0] cand_slot;
  reg [   V*GEN_W-1:0] cand_gen;
  reg [       V*2-1:0] cand_count;
  reg [ V*3*POS_W-1:0] cand_pos;
  reg [    WANT_W-1:0] cand_total;

  always @(*) begin : cand_fields
    integer index;
    cand_total = {WANT_W{1'b0}};
    for (index = 0; index < V; index = index + 1) begin
      cand_lane[index*LANE_W+:LANE_W] = cand_entry_reg[index*ENTRY_W+E_LANE+:LANE_W];
      cand_slot[index*SLOT_W+:SLOT_W] = cand_entry_reg[index*ENTRY_W+E_SLOT+:SLOT_W];
      cand_gen[index*GEN_W+:GEN_W] = cand_entry_reg[index*ENTRY_W+E_GEN+:GEN_W];
      cand_count[index*2+:2] = cand_entry_reg[index*ENTRY_W+E_COUNT+:2];
      cand_pos[index*3*POS_W+:3*POS_W] = cand_entry_reg[index*ENTRY_W+E_POS+:3*POS_W];
      cand_total = cand_total + {{(WANT_W - 1) {1'b0}}, cand_valid_reg[index]};
    end
  end

  // change-since-issue bit per codeword
  reg  [LANES*BANK_DEPTH-1:0] change_reg;

  // judged releases, on the port in the cycle after judging
  reg  [           LANES-1:0] release_valid_reg;
  reg  [    LANES*ADDR_W-1:0] release_addr_reg;
  reg  [           LANES-1:0] release_dirty_reg;

  // writes held per bank, read by the bound checkers, and room left in the write queues
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ FT_BANKS*ROOM_W-1:0] ft_held;
  wire [    LANES*ROOM_W-1:0] sd_held;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ FT_BANKS*ROOM_W-1:0] ft_room;
  wire [    LANES*ROOM_W-1:0] sd_room;

  // judgement
  wire [               V-1:0] judged;
  wire [               V-1:0] applied;
  wire [               V-1:0] in_window;
  wire [             V*3-1:0] cross_exists;
  wire [       V*3*GEN_W-1:0] cross_gen;
  wire [       V*3*GEN_W-1:0] tog_gen;
  wire [          WANT_W-1:0] judge_count;

  kb_supd_judge #(
      .LANES (LANES),
      .LANE_W(LANE_W),
      .Q_W   (Q_W),
      .ADDR_W(ADDR_W),
      .JUDGE (V),
      .ROOM_W(ROOM_W),
      .FLIP_W(FLIP_W)
  ) u_judge (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .win_gen        (win_gen),
      .win_active     (win_active),
      .win_forming    (win_forming),
      .win_oldest     (win_oldest),
      .win_retire_slot(win_retire_slot),
      .win_retire_ng  (win_retire_ng),
      .win_leave      (win_leave),
      .cand_valid     (cand_valid_reg),
      .cand_stale     (cand_stale_reg),
      .cand_lane      (cand_lane),
      .cand_slot      (cand_slot),
      .cand_gen       (cand_gen),
      .cand_count     (cand_count),
      .cand_flip_valid(cand_flip_valid_reg),
      .cand_flip_right(cand_flip_right_reg),
      .cand_tog_bank  (cand_tog_bank_reg),
      .cand_tog_row   (cand_tog_row_reg),
      .cand_cross_lane(cand_cross_lane_reg),
      .cand_cross_addr(cand_cross_addr_reg),
      .cand_own_addr  (cand_own_addr_reg),
      .ft_room        (ft_room),
      .sd_room        (sd_room),
      .flip_credit    (flip_credit),
      .judged         (judged),
      .applied        (applied),
      .in_window      (in_window),
      .cross_exists   (cross_exists),
      .cross_gen      (cross_gen),
      .tog_gen        (tog_gen),
      .judge_count    (judge_count),
      .flip_spend     (flip_spend),
      .flip_held      (flip_held),
      .flip_waiting   (flip_waiting)
  );

  // apply stage and column lookups
  wire [       SD_SOURCES-1:0] sd_src_valid;
  wire [SD_SOURCES*LANE_W-1:0] sd_src_lane;
  wire [  SD_SOURCES*SD_W-1:0] sd_src_data;
  wire [            FLIPS-1:0] ft_src_valid;
  wire [     FLIPS*BANK_W-1:0] ft_src_bank;
  wire [       FLIPS*FT_W-1:0] ft_src_data;
  wire [       SD_SOURCES-1:0] sd_src_held;
  wire [            FLIPS-1:0] ft_src_held;

  kb_supd_apply #(
      .LANE_W(LANE_W),
      .ADDR_W(ADDR_W),
      .JUDGE (V),
      .FLIPS (FLIPS)
  ) u_apply (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .applied     (applied),
      .own_lane    (cand_lane),
      .own_addr    (cand_own_addr_reg),
      .own_gen     (cand_gen),
      .flip_valid  (cand_flip_valid_reg),
      .pos         (cand_pos),
      .cross_pos   (cand_cross_pos_reg),
      .tog_bank    (cand_tog_bank_reg),
      .tog_row     (cand_tog_row_reg),
      .tog_col     (cand_tog_col_reg),
      .tog_gen     (tog_gen),
      .cross_valid (cross_exists),
      .cross_lane  (cand_cross_lane_reg),
      .cross_addr  (cand_cross_addr_reg),
      .cross_gen   (cross_gen),
      .sd_src_valid(sd_src_valid),
      .sd_src_lane (sd_src_lane),
      .sd_src_data (sd_src_data),
      .ft_src_valid(ft_src_valid),
      .ft_src_bank (ft_src_bank),
      .ft_src_data (ft_src_data),
      .sd_src_held (sd_src_held),
      .ft_src_held (ft_src_held)
  );

  // write queues per bank, with the credits of kb_wmem
  wire [LANES-1:0] delta_pending;

  genvar b;
  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_lane
      wire [SD_W-1:0] out_data;

      kb_supd_bank #(
          .WIDTH   (SD_W),
          .SOURCES (SD_SOURCES),
          .BANK_W  (LANE_W),
          .DEPTH   (DEPTH),
          .DEPTH_W (DEPTH_W),
          .CREDITS (SD_CREDITS),
          .CREDIT_W(SD_CREDIT_W),
          .KEY_W   (ADDR_W),
          .PROBE   (1)
      ) u_bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (flush),
          .bank         (b[LANE_W-1:0]),
          .src_valid    (sd_src_valid),
          .src_bank     (sd_src_lane),
          .src_data     (sd_src_data),
          .src_held     (sd_src_held),
          .out_valid    (sd_valid[b]),
          .out_data     (out_data),
          .credit_return(sd_credit[b]),
          .room         (sd_room[b*ROOM_W+:ROOM_W]),
          .held         (sd_held[b*ROOM_W+:ROOM_W]),
          .probe_key    (issue_addr[b*ADDR_W+:ADDR_W]),
          .pending      (delta_pending[b])
      );

      assign sd_addr[b*ADDR_W+:ADDR_W] = out_data[0+:ADDR_W];
      assign sd_gen[b*GEN_W+:GEN_W] = out_data[ADDR_W+:GEN_W];
      assign sd_delta[b*SYN_W+:SYN_W] = out_data[ADDR_W+GEN_W+:SYN_W];
    end

    for (b = 0; b < FT_BANKS; b = b + 1) begin : g_flip
      wire [FT_W-1:0] out_data;
      /* verilator lint_off UNUSEDSIGNAL */
      wire            pending_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      kb_supd_bank #(
          .WIDTH   (FT_W),
          .SOURCES (FLIPS),
          .BANK_W  (BANK_W),
          .DEPTH   (DEPTH),
          .DEPTH_W (DEPTH_W),
          .CREDITS (FT_CREDITS),
          .CREDIT_W(FT_CREDIT_W),
          .KEY_W   (1),
          .PROBE   (0)
      ) u_bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (flush),
          .bank         (b[BANK_W-1:0]),
          .src_valid    (ft_src_valid),
          .src_bank     (ft_src_bank),
          .src_data     (ft_src_data),
          .src_held     (ft_src_held),
          .out_valid    (ft_valid[b]),
          .out_data     (out_data),
          .credit_return(ft_credit[b]),
          .room         (ft_room[b*ROOM_W+:ROOM_W]),
          .held         (ft_held[b*ROOM_W+:ROOM_W]),
          .probe_key    (1'b0),
          .pending      (pending_unused)
      );

      assign ft_row[b*ROW_W+:ROW_W] = out_data[0+:ROW_W];
      assign ft_col[b*ROW_W+:ROW_W] = out_data[ROW_W+:ROW_W];
      assign ft_gen[b*GEN_W+:GEN_W] = out_data[2*ROW_W+:GEN_W];
    end
  endgenerate

  // a crossing of this cycle's applied results into a waiting codeword; automatic because two
  // always blocks call it, and a static function would share its loop variables between them
  function automatic crossed;
    input [LANE_W-1:0] lane;
    input [ADDR_W-1:0] addr;
    input [V-1:0] taken;
    input [V*3-1:0] exists;
    input [V*3*LANE_W-1:0] lanes;
    input [V*3*ADDR_W-1:0] addrs;
    integer index;
    integer flip;
    begin
      crossed = 1'b0;
      for (index = 0; index < V; index = index + 1) begin
        for (flip = 0; flip < 3; flip = flip + 1) begin
          if (taken[index] && exists[index*3+flip] &&
              (lanes[(index*3+flip)*LANE_W+:LANE_W] == lane) &&
              (addrs[(index*3+flip)*ADDR_W+:ADDR_W] == addr)) begin
            crossed = 1'b1;
          end
        end
      end
    end
  endfunction

  // a result is stale once a delta for its codeword was accepted after its issue
  reg [LANES-1:0] slot_changed;

  // the change bit of every slot of the head entry, looked up while the lanes are ranked
  always @(*) begin : slot_change_logic
    integer lane;
    reg [ADDR_W-1:0] addr;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      addr = {head_slots[lane*RESULT_W+R_SLOT+:SLOT_W], head_slots[lane*RESULT_W+R_Q+:Q_W]};
      slot_changed[lane] = change_reg[lane*BANK_DEPTH+{{(32-ADDR_W) {1'b0}}, addr}];
    end
  end

  reg [V-1:0] head_stale;

  always @(*) begin : head_stale_logic
    integer index;
    reg [LANE_W-1:0] lane;
    reg [ADDR_W-1:0] addr;
    for (index = 0; index < V; index = index + 1) begin
      lane = head_data[index*ENTRY_W+E_LANE+:LANE_W];
      addr = head_own_addr[index*ADDR_W+:ADDR_W];
      head_stale[index] = slot_changed[lane] ||
          crossed(lane, addr, applied, cross_exists, cand_cross_lane_reg, cand_cross_addr_reg);
    end
  end

  reg [V-1:0] keep_stale;

  always @(*) begin : keep_stale_logic
    integer index;
    for (index = 0; index < V; index = index + 1) begin
      keep_stale[index] = cand_stale_reg[index] || crossed(
        cand_lane[index*LANE_W+:LANE_W],
        cand_own_addr_reg[index*ADDR_W+:ADDR_W],
        applied,
        cross_exists,
        cand_cross_lane_reg,
        cand_cross_addr_reg
      );
    end
  end

  // refill the candidates from the head entry
  wire [      WANT_W-1:0] kept = cand_total - judge_count;

  // the take from the head entry for every count the judgment can reach, picked by the judged
  // prefix, so the result queue waits on the judgment for one select only
  reg  [(V+1)*WANT_W-1:0] pop_option;
  reg  [         V+1-1:0] pop_pick;

  always @(*) begin : pop_options
    integer count;
    integer index;
    reg [WANT_W-1:0] keep;
    reg [SELECT_W-1:0] select;
    for (count = 0; count <= V; count = count + 1) begin
      keep = cand_total - count[WANT_W-1:0];
      pop_option[count*WANT_W+:WANT_W] = {WANT_W{1'b0}};
      for (index = 0; index < V; index = index + 1) begin
        select = index[SELECT_W-1:0] - keep[SELECT_W-1:0];
        if ((index[WANT_W-1:0] >= keep) && head_valid[select]) begin
          pop_option[count*WANT_W+:WANT_W] = pop_option[count*WANT_W+:WANT_W] + 1'b1;
        end
      end
    end
  end

  always @(*) begin : pop_select
    integer count;
    pop_pick[0] = !judged[0];
    for (count = 1; count < V; count = count + 1) begin
      pop_pick[count] = judged[count-1] && !judged[count];
    end
    pop_pick[V] = judged[V-1];
    pop = {WANT_W{1'b0}};
    for (count = 0; count <= V; count = count + 1) begin
      pop = pop | (pop_option[count*WANT_W+:WANT_W] & {WANT_W{pop_pick[count]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cand_valid_reg <= {V{1'b0}};
    end else begin : candidate_valid
      integer index;
      reg [SELECT_W-1:0] select;
      for (index = 0; index < V; index = index + 1) begin
        select = index[SELECT_W-1:0] - kept[SELECT_W-1:0];
        if (index[WANT_W-1:0] < kept) begin
          cand_valid_reg[index] <= 1'b1;
        end else begin
          cand_valid_reg[index] <= head_valid[select];
        end
      end
    end
  end

  always @(posedge clk) begin : candidate_data
    integer index;
    reg [SELECT_W-1:0] select;
    for (index = 0; index < V; index = index + 1) begin
      if (index[WANT_W-1:0] < kept) begin
        select = index[SELECT_W-1:0] + judge_count[SELECT_W-1:0];
        cand_stale_reg[index] <= keep_stale[select];
        cand_entry_reg[index*ENTRY_W+:ENTRY_W] <= cand_entry_reg[select*ENTRY_W+:ENTRY_W];
        cand_flip_valid_reg[index*3+:3] <= cand_flip_valid_reg[select*3+:3];
        cand_flip_right_reg[index*3+:3] <= cand_flip_right_reg[select*3+:3];
        cand_tog_bank_reg[index*3*BANK_W+:3*BANK_W] <= cand_tog_bank_reg[select*3*BANK_W+:3*BANK_W];
        cand_tog_row_reg[index*3*ROW_W+:3*ROW_W] <= cand_tog_row_reg[select*3*ROW_W+:3*ROW_W];
        cand_tog_col_reg[index*3*ROW_W+:3*ROW_W] <= cand_tog_col_reg[select*3*ROW_W+:3*ROW_W];
        cand_cross_lane_reg[index*3*LANE_W+:3*LANE_W] <=
            cand_cross_lane_reg[select*3*LANE_W+:3*LANE_W];
        cand_cross_addr_reg[index*3*ADDR_W+:3*ADDR_W] <=
            cand_cross_addr_reg[select*3*ADDR_W+:3*ADDR_W];
        cand_cross_pos_reg[index*3*POS_W+:3*POS_W] <= cand_cross_pos_reg[select*3*POS_W+:3*POS_W];
        cand_own_addr_reg[index*ADDR_W+:ADDR_W] <= cand_own_addr_reg[select*ADDR_W+:ADDR_W];
      end else begin
        select = index[SELECT_W-1:0] - kept[SELECT_W-1:0];
        cand_stale_reg[index] <= head_stale[select];
        cand_entry_reg[index*ENTRY_W+:ENTRY_W] <= head_data[select*ENTRY_W+:ENTRY_W];
        cand_flip_valid_reg[index*3+:3] <= head_flip_valid[select*3+:3];
        cand_flip_right_reg[index*3+:3] <= head_flip_right[select*3+:3];
        cand_tog_bank_reg[index*3*BANK_W+:3*BANK_W] <= head_tog_bank[select*3*BANK_W+:3*BANK_W];
        cand_tog_row_reg[index*3*ROW_W+:3*ROW_W] <= head_tog_row[select*3*ROW_W+:3*ROW_W];
        cand_tog_col_reg[index*3*ROW_W+:3*ROW_W] <= head_tog_col[select*3*ROW_W+:3*ROW_W];
        cand_cross_lane_reg[index*3*LANE_W+:3*LANE_W] <= head_cross_lane[select*3*LANE_W+:3*LANE_W];
        cand_cross_addr_reg[index*3*ADDR_W+:3*ADDR_W] <= head_cross_addr[select*3*ADDR_W+:3*ADDR_W];
        cand_cross_pos_reg[index*3*POS_W+:3*POS_W] <= head_cross_pos[select*3*POS_W+:3*POS_W];
        cand_own_addr_reg[index*ADDR_W+:ADDR_W] <= head_own_addr[select*ADDR_W+:ADDR_W];
      end
    end
  end

  // change bits: set by every delta validated here, cleared by an issue once no delta for the
  // codeword waits in this unit, because the issue read would miss such a delta
  localparam [BANK_DEPTH-1:0] ONE_ENTRY = 1;

  reg [LANES*BANK_DEPTH-1:0] change_next;

  always @(*) begin : change_logic
    integer lane;
    integer index;
    integer flip;
    reg [BANK_DEPTH-1:0] set_mask;
    reg [BANK_DEPTH-1:0] clear_mask;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      set_mask = {BANK_DEPTH{1'b0}};
      for (index = 0; index < V; index = index + 1) begin
        if (applied[index] && (cand_lane[index*LANE_W+:LANE_W] == lane[LANE_W-1:0])) begin
          set_mask = set_mask | (ONE_ENTRY << cand_own_addr_reg[index*ADDR_W+:ADDR_W]);
        end
        for (flip = 0; flip < 3; flip = flip + 1) begin
          if (applied[index] && cross_exists[index*3+flip] &&
              (cand_cross_lane_reg[(index*3+flip)*LANE_W+:LANE_W] == lane[LANE_W-1:0])) begin
            set_mask = set_mask | (ONE_ENTRY << cand_cross_addr_reg[(index*3+flip)*ADDR_W+:ADDR_W]);
          end
        end
      end
      clear_mask = (issue_valid[lane] && !delta_pending[lane]) ?
          (ONE_ENTRY << issue_addr[lane*ADDR_W+:ADDR_W]) : {BANK_DEPTH{1'b0}};
      change_next[lane*BANK_DEPTH+:BANK_DEPTH] =
          (change_reg[lane*BANK_DEPTH+:BANK_DEPTH] & ~clear_mask) | set_mask;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      change_reg <= {LANES * BANK_DEPTH{1'b0}};
    end else begin
      change_reg <= change_next;
    end
  end

  // result credits toward kb_sched: one credit is one entry of the result RAM. Each issue cycle
  // takes one, and it comes back with a return cycle that writes nothing to the RAM, or when its
  // entry leaves the RAM. A flush returns the entries it drops.
  localparam integer CAPACITY_VALUE = ENTRIES;
  localparam [ENTRY_COUNT_W-1:0] CAPACITY = CAPACITY_VALUE[ENTRY_COUNT_W-1:0];
  localparam [ENTRY_COUNT_W-1:0] ONE = 1;

  reg  [ENTRY_COUNT_W-1:0] credit_reg;
  wire                     issued = |issue_valid;
  wire                     credit_back = returned && !entry_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= CAPACITY;
    end else begin
      credit_reg <= credit_reg - (issued ? ONE : {ENTRY_COUNT_W{1'b0}}) +
          (credit_back ? ONE : {ENTRY_COUNT_W{1'b0}}) + (entry_read ? ONE : {ENTRY_COUNT_W{1'b0}}) +
          (flush ? entry_count : {ENTRY_COUNT_W{1'b0}});
    end
  end

  // issue events come a cycle after the decision that saw credit_ok, so the issue of this cycle
  // is taken already, and one more credit is kept for the decision of this cycle
  assign credit_ok = (credit_reg > (issued ? ONE : {ENTRY_COUNT_W{1'b0}}));

  // a judged result leaves on its own port in the next cycle, and the judged lanes of a cycle
  // are distinct, so a release register is never busy when judging needs it
  reg [LANES-1:0] release_next;

  always @(*) begin : release_lanes
    integer index;
    release_next = {LANES{1'b0}};
    for (index = 0; index < V; index = index + 1) begin
      if (judged[index]) begin
        release_next[cand_lane[index*LANE_W+:LANE_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      release_valid_reg <= {LANES{1'b0}};
    end else begin
      release_valid_reg <= release_next;
    end
  end

  // a discarded result marks its codeword dirty only while its set is in the window, and
  // kb_sched ignores the mark for a set that has left by the release
  always @(posedge clk) begin : release_data
    integer index;
    reg [LANE_W-1:0] own_lane;
    for (index = 0; index < V; index = index + 1) begin
      own_lane = cand_lane[index*LANE_W+:LANE_W];
      if (judged[index]) begin
        release_addr_reg[own_lane*ADDR_W+:ADDR_W] <= cand_own_addr_reg[index*ADDR_W+:ADDR_W];
        release_dirty_reg[own_lane] <= !applied[index] && in_window[index];
      end
    end
  end

  // the release of the cycle that sees a new epoch belongs to the old one
  assign release_valid = release_valid_reg & {LANES{!flush}};
  assign release_addr  = release_addr_reg;
  assign release_dirty = release_dirty_reg;

endmodule
