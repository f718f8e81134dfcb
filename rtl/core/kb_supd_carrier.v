`include "kb_defs.vh"

module kb_supd_carrier #(
    parameter CARRIER    = 0,
    parameter CARRIERS   = `KB_CARRIERS,
    parameter LANES      = `KB_LANES,
    parameter ROWS       = `KB_ROWS,
    parameter FLIPS      = `KB_FLIPS,
    parameter SD_CREDITS = 4,
    parameter FT_CREDITS = 4,
    parameter RESULTS    = 128,
    parameter VALIDATE   = 2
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
    input wire [                             LANES-1:0] push_valid,
    input wire [LANES*$clog2((ROWS+LANES-1)/LANES)-1:0] push_q,
    input wire [                  LANES*`KB_SLOT_W-1:0] push_slot,
    input wire [                   LANES*`KB_GEN_W-1:0] push_gen,
    input wire [                           LANES*2-1:0] push_count,
    input wire [                 LANES*3*`KB_POS_W-1:0] push_pos,
    input wire [                   $clog2(LANES+1)-1:0] return_count,

    // issues of this carrier
    input  wire [                                          LANES-1:0] issue_valid,
    input  wire [LANES*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] issue_addr,
    output wire                                                       credit_ok,

    // credits returned by kb_wmem
    input wire [LANES-1:0] sd_credit,
    input wire [     23:0] ft_credit,

    // engine share
    output wire [$clog2(VALIDATE+1)-1:0] want,
    input  wire [   $clog2(FLIPS+1)-1:0] held_late,
    input  wire [$clog2(VALIDATE+1)-1:0] alloc,
    output wire [          VALIDATE-1:0] applied,
    output wire [        VALIDATE*2-1:0] applied_count,

    // validated results for the engines
    output wire [                                          VALIDATE*2-1:0] app_count,
    output wire [                                VALIDATE*3*`KB_POS_W-1:0] app_pos,
    output wire [                                VALIDATE*3*`KB_POS_W-1:0] app_cross_pos,
    output wire [                                        VALIDATE*3*5-1:0] app_tog_bank,
    output wire [                                VALIDATE*3*`KB_ROW_W-1:0] app_tog_row,
    output wire [                                VALIDATE*3*`KB_ROW_W-1:0] app_tog_col,
    output wire [                                          VALIDATE*3-1:0] app_cross_valid,
    output wire [                            VALIDATE*3*$clog2(LANES)-1:0] app_cross_lane,
    output wire [VALIDATE*3*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] app_cross_addr,
    output wire [                                VALIDATE*3*`KB_GEN_W-1:0] app_cross_gen,
    output wire [                              VALIDATE*$clog2(LANES)-1:0] app_own_lane,
    output wire [  VALIDATE*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] app_own_addr,
    output wire [                                  VALIDATE*`KB_GEN_W-1:0] app_own_gen,

    // releases waiting for the lane port
    output wire [                                          LANES-1:0] release_valid,
    output wire [LANES*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] release_addr,
    output reg  [                                          LANES-1:0] release_dirty,
    input  wire [                                          LANES-1:0] release_grant,

    // engine outputs
    input wire [                                          FLIPS-1:0] eng_tog_valid,
    input wire [        FLIPS*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] eng_tog_carrier,
    input wire [                                        FLIPS*5-1:0] eng_tog_bank,
    input wire [                                FLIPS*`KB_ROW_W-1:0] eng_tog_row,
    input wire [                                FLIPS*`KB_ROW_W-1:0] eng_tog_col,
    input wire [                                          FLIPS-1:0] eng_cross_valid,
    input wire [        FLIPS*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] eng_cross_carrier,
    input wire [                            FLIPS*$clog2(LANES)-1:0] eng_cross_lane,
    input wire [FLIPS*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] eng_cross_addr,
    input wire [                                FLIPS*`KB_GEN_W-1:0] eng_cross_gen,
    input wire [                                FLIPS*`KB_SYN_W-1:0] eng_cross_delta,
    input wire [                                          FLIPS-1:0] eng_own_valid,
    input wire [        FLIPS*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] eng_own_carrier,
    input wire [                            FLIPS*$clog2(LANES)-1:0] eng_own_lane,
    input wire [FLIPS*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] eng_own_addr,
    input wire [                                FLIPS*`KB_GEN_W-1:0] eng_own_gen,
    input wire [                                FLIPS*`KB_SYN_W-1:0] eng_own_delta,

    // writes to kb_wmem
    output wire [                                          LANES-1:0] sd_valid,
    output wire [LANES*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] sd_addr,
    output wire [                                LANES*`KB_GEN_W-1:0] sd_gen,
    output wire [                                LANES*`KB_SYN_W-1:0] sd_delta,
    output wire [                                               23:0] ft_valid,
    output wire [                                   24*`KB_ROW_W-1:0] ft_row,
    output wire [                                   24*`KB_ROW_W-1:0] ft_col
);

  localparam LANE_W = $clog2(LANES);
  localparam Q_W = $clog2((ROWS + LANES - 1) / LANES);
  localparam RPL = 1 << Q_W;
  localparam SLOT_W = `KB_SLOT_W;
  localparam ADDR_W = SLOT_W + Q_W;
  localparam SLOTS = `KB_SET_SLOTS;
  localparam BANK_DEPTH = SLOTS * RPL;
  localparam GEN_W = `KB_GEN_W;
  localparam EPOCH_W = `KB_EPOCH_W;
  localparam POS_W = `KB_POS_W;
  localparam ROW_W = `KB_ROW_W;
  localparam V = VALIDATE;
  localparam WANT_W = $clog2(V + 1);
  localparam SELECT_W = (V > 1) ? $clog2(V) : 1;
  localparam FT_BANKS = 24;
  localparam BANK_W = 5;
  localparam OFFSETS = 4;
  localparam LIST = 7;
  localparam MOST_CREDITS = (SD_CREDITS > FT_CREDITS) ? SD_CREDITS : FT_CREDITS;
  localparam CRED_W = ($clog2(MOST_CREDITS + 1) > 3) ? $clog2(MOST_CREDITS + 1) : 3;
  localparam COUNT_W = $clog2(RESULTS + 1) + 1;
  localparam QCOUNT_W = $clog2(RESULTS + 1);

  // queue entry fields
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

  // result queue
  reg [LANES*ENTRY_W-1:0] push_data;

  always @(*) begin : push_pack
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      push_data[lane*ENTRY_W+:ENTRY_W] = {
        push_pos[lane*3*POS_W+:3*POS_W],
        push_count[lane*2+:2],
        push_gen[lane*GEN_W+:GEN_W],
        push_slot[lane*SLOT_W+:SLOT_W],
        push_q[lane*Q_W+:Q_W],
        lane[LANE_W-1:0]
      };
    end
  end

  wire [        V-1:0] head_valid;
  wire [V*ENTRY_W-1:0] head_data;
  wire [ QCOUNT_W-1:0] queue_count;
  reg  [   WANT_W-1:0] pop;

  kb_supd_queue #(
      .WIDTH(ENTRY_W),
      .LANES(LANES),
      .DEPTH(RESULTS),
      .READS(V)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (flush),
      .push_valid(push_valid & {LANES{!flush}}),
      .push_data (push_data),
      .pop       (pop),
      .head_valid(head_valid),
      .head_data (head_data),
      .count     (queue_count)
  );

  // targets of the queue head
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

  // candidates at the front of the queue, with their targets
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

  // fields of the candidates
  reg [  V*LANE_W-1:0] cand_lane;
  reg [  V*SLOT_W-1:0] cand_slot;
  reg [   V*GEN_W-1:0] cand_gen;
  reg [       V*2-1:0] cand_count;
  reg [    WANT_W-1:0] cand_total;

  always @(*) begin : cand_fields
    integer index;
    cand_total = {WANT_W{1'b0}};
    for (index = 0; index < V; index = index + 1) begin
      cand_lane[index*LANE_W+:LANE_W] = cand_entry_reg[index*ENTRY_W+E_LANE+:LANE_W];
      cand_slot[index*SLOT_W+:SLOT_W] = cand_entry_reg[index*ENTRY_W+E_SLOT+:SLOT_W];
      cand_gen[index*GEN_W+:GEN_W] = cand_entry_reg[index*ENTRY_W+E_GEN+:GEN_W];
      cand_count[index*2+:2] = cand_entry_reg[index*ENTRY_W+E_COUNT+:2];
      cand_total = cand_total + {{(WANT_W - 1) {1'b0}}, cand_valid_reg[index]};
    end
  end

  assign want = cand_total;
  assign applied_count = cand_count;

  // version tags, one change bit per codeword
  reg  [  LANES*BANK_DEPTH-1:0] change_reg;

  // one release per lane waiting for the lane's port
  reg  [             LANES-1:0] release_valid_reg;
  reg  [      LANES*ADDR_W-1:0] release_addr_reg;
  reg  [       LANES*GEN_W-1:0] release_gen_reg;
  reg  [             LANES-1:0] release_dirty_reg;

  // admission and validation
  wire [                 V-1:0] admitted;
  wire [                 V-1:0] in_window;
  wire [               V*3-1:0] cross_exists;
  wire [         V*3*GEN_W-1:0] cross_gen;
  wire [V*FT_BANKS*OFFSETS-1:0] ft_mask;
  wire [   V*LANES*OFFSETS-1:0] sd_mask;
  wire [            WANT_W-1:0] admit_count;
  wire [  FT_BANKS*OFFSETS-1:0] ft_taken;
  wire [     LANES*OFFSETS-1:0] sd_taken;
  wire [   FT_BANKS*CRED_W-1:0] ft_credit_left;
  wire [      LANES*CRED_W-1:0] sd_credit_left;
  wire [        LANES*LIST-1:0] sd_pending;
  wire [ LANES*LIST*ADDR_W-1:0] sd_pending_addr;

  kb_supd_admit #(
      .LANES   (LANES),
      .Q_W     (Q_W),
      .FLIPS   (FLIPS),
      .VALIDATE(V),
      .CRED_W  (CRED_W)
  ) u_admit (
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
      .ft_taken       (ft_taken),
      .sd_taken       (sd_taken),
      .ft_credit_left (ft_credit_left),
      .sd_credit_left (sd_credit_left),
      .held_late      (held_late),
      .alloc          (alloc),
      .release_valid  (release_valid_reg),
      .release_grant  (release_grant),
      .admitted       (admitted),
      .applied        (applied),
      .in_window      (in_window),
      .cross_exists   (cross_exists),
      .cross_gen      (cross_gen),
      .ft_mask        (ft_mask),
      .sd_mask        (sd_mask),
      .admit_count    (admit_count)
  );

  // bank calendars, credits and the writes to kb_wmem
  kb_supd_bank #(
      .CARRIER   (CARRIER),
      .CARRIERS  (CARRIERS),
      .LANES     (LANES),
      .Q_W       (Q_W),
      .FLIPS     (FLIPS),
      .SD_CREDITS(SD_CREDITS),
      .FT_CREDITS(FT_CREDITS),
      .VALIDATE  (V),
      .CRED_W    (CRED_W),
      .LIST      (LIST)
  ) u_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .applied          (applied),
      .ft_mask          (ft_mask),
      .sd_mask          (sd_mask),
      .cand_count       (cand_count),
      .cand_own_addr    (cand_own_addr_reg),
      .cand_cross_addr  (cand_cross_addr_reg),
      .sd_pending       (sd_pending),
      .sd_pending_addr  (sd_pending_addr),
      .ft_taken         (ft_taken),
      .sd_taken         (sd_taken),
      .ft_credit_left   (ft_credit_left),
      .sd_credit_left   (sd_credit_left),
      .sd_credit        (sd_credit),
      .ft_credit        (ft_credit),
      .eng_tog_valid    (eng_tog_valid),
      .eng_tog_carrier  (eng_tog_carrier),
      .eng_tog_bank     (eng_tog_bank),
      .eng_tog_row      (eng_tog_row),
      .eng_tog_col      (eng_tog_col),
      .eng_cross_valid  (eng_cross_valid),
      .eng_cross_carrier(eng_cross_carrier),
      .eng_cross_lane   (eng_cross_lane),
      .eng_cross_addr   (eng_cross_addr),
      .eng_cross_gen    (eng_cross_gen),
      .eng_cross_delta  (eng_cross_delta),
      .eng_own_valid    (eng_own_valid),
      .eng_own_carrier  (eng_own_carrier),
      .eng_own_lane     (eng_own_lane),
      .eng_own_addr     (eng_own_addr),
      .eng_own_gen      (eng_own_gen),
      .eng_own_delta    (eng_own_delta),
      .sd_valid         (sd_valid),
      .sd_addr          (sd_addr),
      .sd_gen           (sd_gen),
      .sd_delta         (sd_delta),
      .ft_valid         (ft_valid),
      .ft_row           (ft_row),
      .ft_col           (ft_col)
  );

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

  // a queued result is stale once a delta for its codeword was written or is reserved
  reg [V-1:0] head_stale;

  always @(*) begin : head_stale_logic
    integer index;
    integer slot;
    reg [LANE_W-1:0] lane;
    reg [ADDR_W-1:0] addr;
    for (index = 0; index < V; index = index + 1) begin
      lane = head_data[index*ENTRY_W+E_LANE+:LANE_W];
      addr = head_own_addr[index*ADDR_W+:ADDR_W];
      head_stale[index] = change_reg[lane*BANK_DEPTH+addr];
      for (slot = 0; slot < LIST; slot = slot + 1) begin
        if (sd_pending[lane*LIST+slot] &&
            (sd_pending_addr[(lane*LIST+slot)*ADDR_W+:ADDR_W] == addr)) begin
          head_stale[index] = 1'b1;
        end
      end
      if (crossed(
              lane, addr, applied, cross_exists, cand_cross_lane_reg, cand_cross_addr_reg
          )) begin
        head_stale[index] = 1'b1;
      end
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

  // refill the candidates from the queue
  reg [WANT_W-1:0] kept;

  always @(*) begin : pop_logic
    integer index;
    reg [SELECT_W-1:0] select;
    kept = cand_total - admit_count;
    pop  = {WANT_W{1'b0}};
    for (index = 0; index < V; index = index + 1) begin
      select = index[SELECT_W-1:0] - kept[SELECT_W-1:0];
      if ((index[WANT_W-1:0] >= kept) && head_valid[select]) begin
        pop = pop + 1'b1;
      end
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
        select = index[SELECT_W-1:0] + admit_count[SELECT_W-1:0];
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

  // validated results for the engines
  reg [       V*2-1:0] app_count_reg;
  reg [ V*3*POS_W-1:0] app_pos_reg;
  reg [ V*3*POS_W-1:0] app_cross_pos_reg;
  reg [V*3*BANK_W-1:0] app_tog_bank_reg;
  reg [ V*3*ROW_W-1:0] app_tog_row_reg;
  reg [ V*3*ROW_W-1:0] app_tog_col_reg;
  reg [       V*3-1:0] app_cross_valid_reg;
  reg [V*3*LANE_W-1:0] app_cross_lane_reg;
  reg [V*3*ADDR_W-1:0] app_cross_addr_reg;
  reg [ V*3*GEN_W-1:0] app_cross_gen_reg;
  reg [  V*LANE_W-1:0] app_own_lane_reg;
  reg [  V*ADDR_W-1:0] app_own_addr_reg;
  reg [   V*GEN_W-1:0] app_own_gen_reg;

  always @(posedge clk) begin : applied_data
    integer index;
    for (index = 0; index < V; index = index + 1) begin
      if (applied[index]) begin
        app_count_reg[index*2+:2] <= cand_count[index*2+:2];
        app_pos_reg[index*3*POS_W+:3*POS_W] <= cand_entry_reg[index*ENTRY_W+E_POS+:3*POS_W];
        app_cross_pos_reg[index*3*POS_W+:3*POS_W] <= cand_cross_pos_reg[index*3*POS_W+:3*POS_W];
        app_tog_bank_reg[index*3*BANK_W+:3*BANK_W] <= cand_tog_bank_reg[index*3*BANK_W+:3*BANK_W];
        app_tog_row_reg[index*3*ROW_W+:3*ROW_W] <= cand_tog_row_reg[index*3*ROW_W+:3*ROW_W];
        app_tog_col_reg[index*3*ROW_W+:3*ROW_W] <= cand_tog_col_reg[index*3*ROW_W+:3*ROW_W];
        app_cross_valid_reg[index*3+:3] <= cross_exists[index*3+:3];
        app_cross_lane_reg[index*3*LANE_W+:3*LANE_W] <= cand_cross_lane_reg[index*3*LANE_W+:3*LANE_W];
        app_cross_addr_reg[index*3*ADDR_W+:3*ADDR_W] <= cand_cross_addr_reg[index*3*ADDR_W+:3*ADDR_W];
        app_cross_gen_reg[index*3*GEN_W+:3*GEN_W] <= cross_gen[index*3*GEN_W+:3*GEN_W];
        app_own_lane_reg[index*LANE_W+:LANE_W] <= cand_lane[index*LANE_W+:LANE_W];
        app_own_addr_reg[index*ADDR_W+:ADDR_W] <= cand_own_addr_reg[index*ADDR_W+:ADDR_W];
        app_own_gen_reg[index*GEN_W+:GEN_W] <= cand_gen[index*GEN_W+:GEN_W];
      end
    end
  end

  assign app_count = app_count_reg;
  assign app_pos = app_pos_reg;
  assign app_cross_pos = app_cross_pos_reg;
  assign app_tog_bank = app_tog_bank_reg;
  assign app_tog_row = app_tog_row_reg;
  assign app_tog_col = app_tog_col_reg;
  assign app_cross_valid = app_cross_valid_reg;
  assign app_cross_lane = app_cross_lane_reg;
  assign app_cross_addr = app_cross_addr_reg;
  assign app_cross_gen = app_cross_gen_reg;
  assign app_own_lane = app_own_lane_reg;
  assign app_own_addr = app_own_addr_reg;
  assign app_own_gen = app_own_gen_reg;

  // a delta on the outputs sets the change bit and an issue clears it. The issue read of
  // the same cycle contains that delta, so the clear wins, and reserved deltas that are
  // not on the outputs yet make a result stale through the bank lists instead.
  localparam [BANK_DEPTH-1:0] ONE_ENTRY = 1;

  reg [LANES*BANK_DEPTH-1:0] change_next;

  always @(*) begin : change_logic
    integer lane;
    reg [BANK_DEPTH-1:0] set_mask;
    reg [BANK_DEPTH-1:0] clear_mask;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      set_mask = sd_valid[lane] ? (ONE_ENTRY << sd_addr[lane*ADDR_W+:ADDR_W]) : {BANK_DEPTH{1'b0}};
      clear_mask = issue_valid[lane] ? (ONE_ENTRY << issue_addr[lane*ADDR_W+:ADDR_W]) :
          {BANK_DEPTH{1'b0}};
      change_next[lane*BANK_DEPTH+:BANK_DEPTH] =
          (change_reg[lane*BANK_DEPTH+:BANK_DEPTH] | set_mask) & ~clear_mask;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      change_reg <= {LANES * BANK_DEPTH{1'b0}};
    end else begin
      change_reg <= change_next;
    end
  end

  // result credits toward kb_sched
  reg [COUNT_W-1:0] in_flight_reg;
  reg [$clog2(LANES+1)-1:0] issue_count;

  always @(*) begin : issue_count_logic
    integer lane;
    issue_count = {($clog2(LANES + 1)) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      issue_count = issue_count + {{($clog2(LANES + 1) - 1) {1'b0}}, issue_valid[lane]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= {COUNT_W{1'b0}};
    end else begin
      in_flight_reg <= in_flight_reg + {{(COUNT_W - $clog2(LANES + 1)) {1'b0}}, issue_count} -
          {{(COUNT_W - $clog2(LANES + 1)) {1'b0}}, return_count};
    end
  end

  localparam [COUNT_W+1:0] MARGIN = LANES[COUNT_W+1:0];
  localparam [COUNT_W+1:0] CAPACITY = RESULTS[COUNT_W+1:0];
  wire [COUNT_W-1:0] queued = {{(COUNT_W - QCOUNT_W) {1'b0}}, queue_count} +
      {{(COUNT_W - WANT_W) {1'b0}}, cand_total};
  // issue events come a cycle after the decision that saw credit_ok, so those of this
  // cycle count as in flight already
  wire [COUNT_W+1:0] committed = {2'b00, in_flight_reg} + {{(COUNT_W + 2 - $clog2(
      LANES + 1
  )) {1'b0}}, issue_count} + {2'b00, queued} + MARGIN;
  assign credit_ok = (committed <= CAPACITY);

  // releases wait for their lane port

  always @(posedge clk) begin : release_update
    integer index;
    integer lane;
    reg [LANE_W-1:0] own_lane;
    if (!rst_n || flush) begin
      release_valid_reg <= {LANES{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (release_grant[lane]) begin
          release_valid_reg[lane] <= 1'b0;
        end
      end
      for (index = 0; index < V; index = index + 1) begin
        own_lane = cand_lane[index*LANE_W+:LANE_W];
        if (admitted[index]) begin
          release_valid_reg[own_lane] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : release_data
    integer index;
    reg [LANE_W-1:0] own_lane;
    for (index = 0; index < V; index = index + 1) begin
      own_lane = cand_lane[index*LANE_W+:LANE_W];
      if (admitted[index]) begin
        release_addr_reg[own_lane*ADDR_W+:ADDR_W] <= cand_own_addr_reg[index*ADDR_W+:ADDR_W];
        release_gen_reg[own_lane*GEN_W+:GEN_W] <= cand_gen[index*GEN_W+:GEN_W];
        release_dirty_reg[own_lane] <= !applied[index] && in_window[index];
      end
    end
  end

  assign release_valid = release_valid_reg;
  assign release_addr  = release_addr_reg;

  // a discarded result marks its codeword dirty only while its set is in the window
  wire [SLOT_W-1:0] leave_slot = (win_forming == SLOTS - 1) ? {SLOT_W{1'b0}} : win_forming + 1'b1;
  wire leave_full = win_leave && win_active[leave_slot];

  always @(*) begin : release_dirty_logic
    integer lane;
    reg [SLOT_W-1:0] slot;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      slot = release_addr_reg[lane*ADDR_W+Q_W+:SLOT_W];
      release_dirty[lane] = release_dirty_reg[lane] && win_active[slot] &&
          (win_gen[slot*GEN_W+:GEN_W] == release_gen_reg[lane*GEN_W+:GEN_W]) &&
          !(leave_full && (slot == leave_slot));
    end
  end

endmodule
