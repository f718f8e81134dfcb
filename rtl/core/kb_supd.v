`include "kb_defs.vh"

module kb_supd #(
    parameter CARRIERS   = `KB_CARRIERS,
    parameter LANES      = `KB_LANES,
    parameter ROWS       = `KB_ROWS,
    parameter SD_CREDITS = `KB_SD_CREDITS,
    parameter FT_CREDITS = `KB_FT_CREDITS,
    parameter ENTRIES    = `KB_RESULT_ENTRIES,
    parameter CARRIER_W  = (CARRIERS > 1) ? $clog2(CARRIERS) : 1,
    parameter LANE_W     = $clog2(LANES),
    parameter Q_W        = $clog2((ROWS + LANES - 1) / LANES),
    parameter ADDR_W     = `KB_SLOT_W + Q_W,
    parameter SIDE_W     = CARRIER_W + `KB_EPOCH_W + `KB_SLOT_W + `KB_GEN_W + Q_W,
    parameter COUNT_W    = $clog2(LANES + 1),
    parameter BACKLOG_W  = `KB_BACKLOG_W
) (
    input wire clk,
    input wire rst_n,

    // engine results
    input wire [          LANES-1:0] res_valid,
    input wire [        LANES*2-1:0] res_status,
    input wire [        LANES*2-1:0] res_count,
    input wire [LANES*`KB_POS_W-1:0] res_pos0,
    input wire [LANES*`KB_POS_W-1:0] res_pos1,
    input wire [LANES*`KB_POS_W-1:0] res_pos2,
    input wire [   LANES*SIDE_W-1:0] res_side,

    // issues from kb_sched
    input wire [          LANES-1:0] iss_valid,
    input wire [LANES*CARRIER_W-1:0] iss_carrier,
    input wire [   LANES*ADDR_W-1:0] iss_addr,

    // window state of each carrier
    input wire [            CARRIERS*`KB_EPOCH_W-1:0] win_epoch,
    input wire [CARRIERS*`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    input wire [          CARRIERS*`KB_SET_SLOTS-1:0] win_active,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_forming,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_oldest,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_retire_slot,
    input wire [          CARRIERS*(`KB_ROW_W+1)-1:0] win_retire_ng,
    input wire [                        CARRIERS-1:0] win_leave,

    // applied RX_CFG.SKIP_OFF of every carrier
    input wire [CARRIERS-1:0] skip_off,

    // syndrome deltas and flip toggles to kb_wmem
    output wire [                 CARRIERS*LANES-1:0] sd_valid,
    output wire [          CARRIERS*LANES*ADDR_W-1:0] sd_addr,
    output wire [       CARRIERS*LANES*`KB_GEN_W-1:0] sd_gen,
    output wire [       CARRIERS*LANES*`KB_SYN_W-1:0] sd_delta,
    input  wire [                 CARRIERS*LANES-1:0] sd_credit,
    output wire [          CARRIERS*`KB_FT_BANKS-1:0] ft_valid,
    output wire [CARRIERS*`KB_FT_BANKS*`KB_ROW_W-1:0] ft_row,
    output wire [CARRIERS*`KB_FT_BANKS*`KB_ROW_W-1:0] ft_col,
    output wire [CARRIERS*`KB_FT_BANKS*`KB_GEN_W-1:0] ft_gen,
    input  wire [          CARRIERS*`KB_FT_BANKS-1:0] ft_credit,

    // releases to kb_sched on port 0, for results without a correction
    output wire [          LANES-1:0] rel_valid,
    output wire [LANES*CARRIER_W-1:0] rel_carrier,
    output wire [   LANES*ADDR_W-1:0] rel_addr,
    output wire [          LANES-1:0] rel_dirty,

    // judged releases on port 1, carrier c lane l in slice c LANES + l
    output wire [       CARRIERS*LANES-1:0] judged_rel_valid,
    output wire [CARRIERS*LANES*ADDR_W-1:0] judged_rel_addr,
    output wire [       CARRIERS*LANES-1:0] judged_rel_dirty,

    // per carrier
    output wire [          CARRIERS-1:0] credit_ok,
    output wire [  CARRIERS*COUNT_W-1:0] rejected,
    output wire [CARRIERS*BACKLOG_W-1:0] result_backlog
);

  localparam SLOT_W = `KB_SLOT_W;
  localparam SLOTS = `KB_SET_SLOTS;
  localparam GEN_W = `KB_GEN_W;
  localparam EPOCH_W = `KB_EPOCH_W;
  localparam POS_W = `KB_POS_W;
  localparam ROW_W = `KB_ROW_W;
  localparam SYN_W = `KB_SYN_W;
  localparam FT_BANKS = `KB_FT_BANKS;
  localparam FLIP_W = $clog2(`KB_FLIP_BANK + 1);

  // sideband {carrier, epoch, slot, generation, q}
  localparam SIDE_Q = 0;
  localparam SIDE_GEN = SIDE_Q + Q_W;
  localparam SIDE_SLOT = SIDE_GEN + GEN_W;
  localparam SIDE_EPOCH = SIDE_SLOT + SLOT_W;
  localparam SIDE_CARRIER = SIDE_EPOCH + EPOCH_W;

  localparam [1:0] STATUS_CORRECTED = 2'd1;
  localparam [1:0] STATUS_REJECTED = 2'd2;

  // port 0 releases and rejected counts
  reg [           LANES-1:0] rel_valid_reg;
  reg [ LANES*CARRIER_W-1:0] rel_carrier_reg;
  reg [    LANES*ADDR_W-1:0] rel_addr_reg;
  reg [           LANES-1:0] rel_dirty_reg;
  reg [CARRIERS*COUNT_W-1:0] rejected_reg;

  assign rel_valid = rel_valid_reg;
  assign rel_carrier = rel_carrier_reg;
  assign rel_addr = rel_addr_reg;
  assign rel_dirty = rel_dirty_reg;
  assign rejected = rejected_reg;

  // result stage
  reg [        LANES-1:0] in_valid_reg;
  reg [      LANES*2-1:0] in_status_reg;
  reg [      LANES*2-1:0] in_count_reg;
  reg [LANES*3*POS_W-1:0] in_pos_reg;
  reg [ LANES*SIDE_W-1:0] in_side_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= {LANES{1'b0}};
    end else begin
      in_valid_reg <= res_valid;
    end
  end

  always @(posedge clk) begin : result_capture
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (res_valid[lane]) begin
        in_status_reg[lane*2+:2] <= res_status[lane*2+:2];
        in_count_reg[lane*2+:2] <= res_count[lane*2+:2];
        in_pos_reg[lane*3*POS_W+:3*POS_W] <= {
          res_pos2[lane*POS_W+:POS_W], res_pos1[lane*POS_W+:POS_W], res_pos0[lane*POS_W+:POS_W]
        };
        in_side_reg[lane*SIDE_W+:SIDE_W] <= res_side[lane*SIDE_W+:SIDE_W];
      end
    end
  end

  // sideband fields of each result
  reg [          LANES-1:0] in_current;
  reg [          LANES-1:0] in_corrected;
  reg [LANES*CARRIER_W-1:0] in_carrier;
  reg [   LANES*ADDR_W-1:0] in_addr;
  reg [      LANES*Q_W-1:0] push_q;
  reg [   LANES*SLOT_W-1:0] push_slot;
  reg [    LANES*GEN_W-1:0] push_gen;

  always @(*) begin : result_decode
    integer lane;
    reg [CARRIER_W-1:0] carrier;
    reg [EPOCH_W-1:0] epoch;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      carrier = in_side_reg[lane*SIDE_W+SIDE_CARRIER+:CARRIER_W];
      epoch = in_side_reg[lane*SIDE_W+SIDE_EPOCH+:EPOCH_W];
      push_q[lane*Q_W+:Q_W] = in_side_reg[lane*SIDE_W+SIDE_Q+:Q_W];
      push_slot[lane*SLOT_W+:SLOT_W] = in_side_reg[lane*SIDE_W+SIDE_SLOT+:SLOT_W];
      push_gen[lane*GEN_W+:GEN_W] = in_side_reg[lane*SIDE_W+SIDE_GEN+:GEN_W];
      in_carrier[lane*CARRIER_W+:CARRIER_W] = carrier;
      in_addr[lane*ADDR_W+:ADDR_W] = {push_slot[lane*SLOT_W+:SLOT_W], push_q[lane*Q_W+:Q_W]};
      in_current[lane] = in_valid_reg[lane] && (epoch == win_epoch[carrier*EPOCH_W+:EPOCH_W]);
      in_corrected[lane] = (in_status_reg[lane*2+:2] == STATUS_CORRECTED);
    end
  end

  // results without a correction release their codeword at once
  always @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_reg <= {LANES{1'b0}};
    end else begin
      rel_valid_reg <= in_current & ~in_corrected;
    end
  end

  always @(posedge clk) begin
    rel_carrier_reg <= in_carrier;
    rel_addr_reg    <= in_addr;
  end

  // under SKIP_OFF a port 0 release also marks its codeword dirty
  always @(posedge clk) begin : release_dirty
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1)
      rel_dirty_reg[lane] <= skip_off[in_carrier[lane*CARRIER_W+:CARRIER_W]];
  end

  // per-carrier fan-out
  reg [  CARRIERS*LANES-1:0] push_valid;
  reg [        CARRIERS-1:0] returned;
  reg [CARRIERS*COUNT_W-1:0] rejected_count;
  reg [  CARRIERS*LANES-1:0] issue_valid;

  always @(*) begin : fan_out
    integer carrier;
    integer lane;
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      returned[carrier] = 1'b0;
      rejected_count[carrier*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (in_valid_reg[lane] && (in_carrier[lane*CARRIER_W+:CARRIER_W] == carrier[CARRIER_W-1:0])) begin
          returned[carrier] = 1'b1;
          if (in_status_reg[lane*2+:2] == STATUS_REJECTED) begin
            rejected_count[carrier*COUNT_W+:COUNT_W] =
                rejected_count[carrier*COUNT_W+:COUNT_W] + 1'b1;
          end
        end
        push_valid[carrier*LANES+lane] = in_current[lane] && in_corrected[lane] &&
            (in_carrier[lane*CARRIER_W+:CARRIER_W] == carrier[CARRIER_W-1:0]);
        issue_valid[carrier*LANES+lane] = iss_valid[lane] &&
            (iss_carrier[lane*CARRIER_W+:CARRIER_W] == carrier[CARRIER_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rejected_reg <= {CARRIERS * COUNT_W{1'b0}};
    end else begin
      rejected_reg <= rejected_count;
    end
  end

  // carrier apply paths
  wire [       CARRIERS-1:0] flush;
  wire [CARRIERS*FLIP_W-1:0] flip_credit;
  wire [CARRIERS*FLIP_W-1:0] flip_spend;
  wire [       CARRIERS-1:0] flip_held;
  wire [       CARRIERS-1:0] flip_waiting;

  genvar c;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
      kb_supd_carrier #(
          .ROWS      (ROWS),
          .LANES     (LANES),
          .LANE_W    (LANE_W),
          .Q_W       (Q_W),
          .ADDR_W    (ADDR_W),
          .SD_CREDITS(SD_CREDITS),
          .FT_CREDITS(FT_CREDITS),
          .ENTRIES   (ENTRIES),
          .FLIP_W    (FLIP_W)
      ) u_carrier (
          .clk            (clk),
          .rst_n          (rst_n),
          .win_epoch      (win_epoch[c*EPOCH_W+:EPOCH_W]),
          .win_gen        (win_gen[c*SLOTS*GEN_W+:SLOTS*GEN_W]),
          .win_active     (win_active[c*SLOTS+:SLOTS]),
          .win_forming    (win_forming[c*SLOT_W+:SLOT_W]),
          .win_oldest     (win_oldest[c*SLOT_W+:SLOT_W]),
          .win_retire_slot(win_retire_slot[c*SLOT_W+:SLOT_W]),
          .win_retire_ng  (win_retire_ng[c*(ROW_W+1)+:ROW_W+1]),
          .win_leave      (win_leave[c]),
          .flush          (flush[c]),
          .push_valid     (push_valid[c*LANES+:LANES]),
          .push_q         (push_q),
          .push_slot      (push_slot),
          .push_gen       (push_gen),
          .push_count     (in_count_reg),
          .push_pos       (in_pos_reg),
          .returned       (returned[c]),
          .issue_valid    (issue_valid[c*LANES+:LANES]),
          .issue_addr     (iss_addr),
          .credit_ok      (credit_ok[c]),
          .sd_credit      (sd_credit[c*LANES+:LANES]),
          .ft_credit      (ft_credit[c*FT_BANKS+:FT_BANKS]),
          .flip_credit    (flip_credit[c*FLIP_W+:FLIP_W]),
          .flip_spend     (flip_spend[c*FLIP_W+:FLIP_W]),
          .flip_held      (flip_held[c]),
          .flip_waiting   (flip_waiting[c]),
          .release_valid  (judged_rel_valid[c*LANES+:LANES]),
          .release_addr   (judged_rel_addr[c*LANES*ADDR_W+:LANES*ADDR_W]),
          .release_dirty  (judged_rel_dirty[c*LANES+:LANES]),
          .sd_valid       (sd_valid[c*LANES+:LANES]),
          .sd_addr        (sd_addr[c*LANES*ADDR_W+:LANES*ADDR_W]),
          .sd_gen         (sd_gen[c*LANES*GEN_W+:LANES*GEN_W]),
          .sd_delta       (sd_delta[c*LANES*SYN_W+:LANES*SYN_W]),
          .ft_valid       (ft_valid[c*FT_BANKS+:FT_BANKS]),
          .ft_row         (ft_row[c*FT_BANKS*ROW_W+:FT_BANKS*ROW_W]),
          .ft_col         (ft_col[c*FT_BANKS*ROW_W+:FT_BANKS*ROW_W]),
          .ft_gen         (ft_gen[c*FT_BANKS*GEN_W+:FT_BANKS*GEN_W])
      );
    end
  endgenerate

  // Judging backlog for the leave cutoff of kb_sched: the queue served at
  // KB_JUDGE results and KB_FLIP_SHARE flips per cycle, the rate the flip
  // credit guarantees. Bank room is left out.
  localparam PUSH_FLIPS_W = $clog2(3 * LANES + 1);
  localparam JUDGE_SHIFT = $clog2(`KB_JUDGE);
  localparam SHARE_SHIFT = $clog2(`KB_FLIP_SHARE);
  localparam [BACKLOG_W-1:0] BACKLOG_MAX = {BACKLOG_W{1'b1}};

  reg [CARRIERS*COUNT_W-1:0] pushed_reg;
  reg [CARRIERS*PUSH_FLIPS_W-1:0] pushed_flips_reg;
  reg [CARRIERS*BACKLOG_W-1:0] backlog_reg;
  reg [CARRIERS*COUNT_W-1:0] pushed_next;
  reg [CARRIERS*PUSH_FLIPS_W-1:0] pushed_flips_next;
  reg [CARRIERS*BACKLOG_W-1:0] backlog_next;

  // Results and flips that enter each queue in this cycle. The lane terms are
  // summed with no select between the adds, so that synthesis builds one adder
  // tree after the late epoch compare instead of a chain of sixteen, and the
  // flush clears the sums.
  always @(*) begin : backlog_count
    integer carrier;
    integer lane;
    reg [COUNT_W-1:0] results;
    reg [PUSH_FLIPS_W-1:0] flips;
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      results = {COUNT_W{1'b0}};
      flips = {PUSH_FLIPS_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        results = results + {{(COUNT_W - 1) {1'b0}}, push_valid[carrier*LANES+lane]};
        flips = flips + ({{(PUSH_FLIPS_W - 2) {1'b0}}, in_count_reg[lane*2+:2]}
            & {PUSH_FLIPS_W{push_valid[carrier*LANES+lane]}});
      end
      pushed_next[carrier*COUNT_W+:COUNT_W] = flush[carrier] ? {COUNT_W{1'b0}} : results;
      pushed_flips_next[carrier*PUSH_FLIPS_W+:PUSH_FLIPS_W] =
          flush[carrier] ? {PUSH_FLIPS_W{1'b0}} : flips;
    end
  end

  // judging cycles of the results registered in the cycle before, one served per cycle
  always @(*) begin : backlog_serve
    integer carrier;
    reg [COUNT_W-1:0] result_cycles;
    reg [PUSH_FLIPS_W-1:0] flip_cycles;
    reg [PUSH_FLIPS_W-1:0] work;
    reg [BACKLOG_W-1:0] left;
    reg [BACKLOG_W+1:0] total;
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      result_cycles = (pushed_reg[carrier*COUNT_W+:COUNT_W] + (`KB_JUDGE - 1)) >> JUDGE_SHIFT;
      flip_cycles = (pushed_flips_reg[carrier*PUSH_FLIPS_W+:PUSH_FLIPS_W] + (`KB_FLIP_SHARE - 1))
          >> SHARE_SHIFT;
      work = ({{(PUSH_FLIPS_W - COUNT_W) {1'b0}}, result_cycles} > flip_cycles) ?
          {{(PUSH_FLIPS_W - COUNT_W) {1'b0}}, result_cycles} : flip_cycles;
      left = backlog_reg[carrier*BACKLOG_W+:BACKLOG_W];
      left = (left == {BACKLOG_W{1'b0}}) ? left : left - 1'b1;
      total = {2'b00, left} + {{(BACKLOG_W + 2 - PUSH_FLIPS_W) {1'b0}}, work};
      backlog_next[carrier*BACKLOG_W+:BACKLOG_W] = (total > {2'b00, BACKLOG_MAX}) ? BACKLOG_MAX
          : total[BACKLOG_W-1:0];
    end
  end

  always @(posedge clk) begin : backlog_registers
    integer carrier;
    if (!rst_n) begin
      pushed_reg       <= {(CARRIERS * COUNT_W) {1'b0}};
      pushed_flips_reg <= {(CARRIERS * PUSH_FLIPS_W) {1'b0}};
      backlog_reg      <= {(CARRIERS * BACKLOG_W) {1'b0}};
    end else begin
      pushed_reg       <= pushed_next;
      pushed_flips_reg <= pushed_flips_next;
      for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
        backlog_reg[carrier*BACKLOG_W+:BACKLOG_W] <= flush[carrier] ? {BACKLOG_W{1'b0}}
            : backlog_next[carrier*BACKLOG_W+:BACKLOG_W];
      end
    end
  end

  assign result_backlog = backlog_reg;

  // flip budget
  kb_supd_flip #(
      .CARRIERS (CARRIERS),
      .CARRIER_W(CARRIER_W),
      .FLIP_W   (FLIP_W)
  ) u_flip (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .spend  (flip_spend),
      .held   (flip_held),
      .waiting(flip_waiting),
      .credit (flip_credit)
  );

endmodule
