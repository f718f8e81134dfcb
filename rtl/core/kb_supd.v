`include "kb_defs.vh"

module kb_supd #(
    parameter CARRIERS   = `KB_CARRIERS,
    parameter LANES      = `KB_LANES,
    parameter ROWS       = `KB_ROWS,
    parameter FLIPS      = `KB_FLIPS,
    parameter SD_CREDITS = 4,
    parameter FT_CREDITS = 4,
    // verilator lint_off UNUSEDPARAM
    // the guard sizes the write latency checks of kb_supd_chk only
    parameter GUARD      = `KB_GUARD,
    // verilator lint_on UNUSEDPARAM
    parameter RESULTS    = 128,
    parameter VALIDATE   = 2
) (
    input wire clk,
    input wire rst_n,

    // engine results
    input wire [LANES-1:0] res_valid,
    input wire [LANES*2-1:0] res_status,
    input wire [LANES*2-1:0] res_count,
    input wire [LANES*`KB_POS_W-1:0] res_pos0,
    input wire [LANES*`KB_POS_W-1:0] res_pos1,
    input wire [LANES*`KB_POS_W-1:0] res_pos2,
    input wire [LANES*((CARRIERS>1?$clog2(
CARRIERS
) : 1)+`KB_EPOCH_W+`KB_SLOT_W+`KB_GEN_W+$clog2(
(ROWS+LANES-1)/LANES
))-1:0] res_side,

    // issues from kb_sched
    input wire [                                          LANES-1:0] iss_valid,
    input wire [        LANES*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] iss_carrier,
    input wire [LANES*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] iss_addr,

    // window state of each carrier
    input wire [            CARRIERS*`KB_EPOCH_W-1:0] win_epoch,
    input wire [CARRIERS*`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    input wire [          CARRIERS*`KB_SET_SLOTS-1:0] win_active,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_forming,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_oldest,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_retire_slot,
    input wire [          CARRIERS*(`KB_ROW_W+1)-1:0] win_retire_ng,
    input wire [                        CARRIERS-1:0] win_leave,

    // syndrome deltas and flip toggles to kb_wmem
    output wire [                                          CARRIERS*LANES-1:0] sd_valid,
    output wire [CARRIERS*LANES*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] sd_addr,
    output wire [                                CARRIERS*LANES*`KB_GEN_W-1:0] sd_gen,
    output wire [                                CARRIERS*LANES*`KB_SYN_W-1:0] sd_delta,
    input  wire [                                          CARRIERS*LANES-1:0] sd_credit,
    output wire [                                             CARRIERS*24-1:0] ft_valid,
    output wire [                                   CARRIERS*24*`KB_ROW_W-1:0] ft_row,
    output wire [                                   CARRIERS*24*`KB_ROW_W-1:0] ft_col,
    input  wire [                                             CARRIERS*24-1:0] ft_credit,

    // releases to kb_sched, port 0 for results without a correction and port 1 for
    // validated results, port k of lane l in slice k LANES + l
    output wire [                                          2*LANES-1:0] rel_valid,
    output wire [        2*LANES*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] rel_carrier,
    output wire [2*LANES*(`KB_SLOT_W+$clog2((ROWS+LANES-1)/LANES))-1:0] rel_addr,
    output wire [                                          2*LANES-1:0] rel_dirty,

    // per carrier
    output wire [                CARRIERS-1:0] credit_ok,
    output wire [CARRIERS*$clog2(LANES+1)-1:0] rejected
);

  localparam CARRIER_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1;
  localparam LANE_W = $clog2(LANES);
  localparam Q_W = $clog2((ROWS + LANES - 1) / LANES);
  localparam SLOT_W = `KB_SLOT_W;
  localparam ADDR_W = SLOT_W + Q_W;
  localparam SLOTS = `KB_SET_SLOTS;
  localparam GEN_W = `KB_GEN_W;
  localparam EPOCH_W = `KB_EPOCH_W;
  localparam POS_W = `KB_POS_W;
  localparam ROW_W = `KB_ROW_W;
  localparam SYN_W = `KB_SYN_W;
  localparam FT_BANKS = 24;
  localparam BANK_W = 5;
  localparam V = VALIDATE;
  localparam WANT_W = $clog2(V + 1);
  localparam INDEX_W = (V > 1) ? $clog2(V) : 1;
  localparam HELD_W = $clog2(FLIPS + 1);
  localparam COUNT_W = $clog2(LANES + 1);

  // sideband {carrier, epoch, slot, generation, q}
  localparam SIDE_Q = 0;
  localparam SIDE_GEN = SIDE_Q + Q_W;
  localparam SIDE_SLOT = SIDE_GEN + GEN_W;
  localparam SIDE_EPOCH = SIDE_SLOT + SLOT_W;
  localparam SIDE_CARRIER = SIDE_EPOCH + EPOCH_W;
  localparam SIDE_W = SIDE_CARRIER + CARRIER_W;

  localparam integer LAST_CARRIER_VALUE = CARRIERS - 1;
  localparam [CARRIER_W-1:0] LAST_CARRIER = LAST_CARRIER_VALUE[CARRIER_W-1:0];
  localparam [1:0] STATUS_CORRECTED = 2'd1;
  localparam [1:0] STATUS_REJECTED = 2'd2;

  // releases to kb_sched and rejected counts
  reg [          2*LANES-1:0] rel_valid_reg;
  reg [2*LANES*CARRIER_W-1:0] rel_carrier_reg;
  reg [   2*LANES*ADDR_W-1:0] rel_addr_reg;
  reg [          2*LANES-1:0] rel_dirty_reg;
  reg [ CARRIERS*COUNT_W-1:0] rejected_reg;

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
      rel_valid_reg[0+:LANES] <= {LANES{1'b0}};
    end else begin
      rel_valid_reg[0+:LANES] <= in_current & ~in_corrected;
    end
  end

  always @(posedge clk) begin
    rel_carrier_reg[0+:LANES*CARRIER_W] <= in_carrier;
    rel_addr_reg[0+:LANES*ADDR_W] <= in_addr;
    rel_dirty_reg[0+:LANES] <= {LANES{1'b0}};
  end

  // per-carrier fan-out
  reg [  CARRIERS*LANES-1:0] push_valid;
  reg [CARRIERS*COUNT_W-1:0] return_count;
  reg [CARRIERS*COUNT_W-1:0] rejected_count;
  reg [  CARRIERS*LANES-1:0] issue_valid;

  always @(*) begin : fan_out
    integer carrier;
    integer lane;
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      return_count[carrier*COUNT_W+:COUNT_W]   = {COUNT_W{1'b0}};
      rejected_count[carrier*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (in_valid_reg[lane] && (in_carrier[lane*CARRIER_W+:CARRIER_W] == carrier[CARRIER_W-1:0])) begin
          return_count[carrier*COUNT_W+:COUNT_W] = return_count[carrier*COUNT_W+:COUNT_W] + 1'b1;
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

  // engine outputs, shared by every carrier
  wire [                FLIPS-1:0] eng_tog_valid;
  wire [      FLIPS*CARRIER_W-1:0] eng_tog_carrier;
  wire [         FLIPS*BANK_W-1:0] eng_tog_bank;
  wire [          FLIPS*ROW_W-1:0] eng_tog_row;
  wire [          FLIPS*ROW_W-1:0] eng_tog_col;
  wire [                FLIPS-1:0] eng_cross_valid;
  wire [      FLIPS*CARRIER_W-1:0] eng_cross_carrier;
  wire [         FLIPS*LANE_W-1:0] eng_cross_lane;
  wire [         FLIPS*ADDR_W-1:0] eng_cross_addr;
  wire [          FLIPS*GEN_W-1:0] eng_cross_gen;
  wire [          FLIPS*SYN_W-1:0] eng_cross_delta;
  wire [                FLIPS-1:0] eng_own_valid;
  wire [      FLIPS*CARRIER_W-1:0] eng_own_carrier;
  wire [         FLIPS*LANE_W-1:0] eng_own_lane;
  wire [         FLIPS*ADDR_W-1:0] eng_own_addr;
  wire [          FLIPS*GEN_W-1:0] eng_own_gen;
  wire [          FLIPS*SYN_W-1:0] eng_own_delta;

  // carrier apply paths
  wire [             CARRIERS-1:0] flush;
  wire [      CARRIERS*WANT_W-1:0] want;
  wire [      CARRIERS*WANT_W-1:0] alloc;
  wire [      CARRIERS*HELD_W-1:0] held_late;
  wire [           CARRIERS*V-1:0] applied;
  wire [         CARRIERS*V*2-1:0] applied_count;
  wire [         CARRIERS*V*2-1:0] app_count;
  wire [   CARRIERS*V*3*POS_W-1:0] app_pos;
  wire [   CARRIERS*V*3*POS_W-1:0] app_cross_pos;
  wire [  CARRIERS*V*3*BANK_W-1:0] app_tog_bank;
  wire [   CARRIERS*V*3*ROW_W-1:0] app_tog_row;
  wire [   CARRIERS*V*3*ROW_W-1:0] app_tog_col;
  wire [         CARRIERS*V*3-1:0] app_cross_valid;
  wire [  CARRIERS*V*3*LANE_W-1:0] app_cross_lane;
  wire [  CARRIERS*V*3*ADDR_W-1:0] app_cross_addr;
  wire [   CARRIERS*V*3*GEN_W-1:0] app_cross_gen;
  wire [    CARRIERS*V*LANE_W-1:0] app_own_lane;
  wire [    CARRIERS*V*ADDR_W-1:0] app_own_addr;
  wire [     CARRIERS*V*GEN_W-1:0] app_own_gen;
  wire [       CARRIERS*LANES-1:0] release_valid;
  wire [CARRIERS*LANES*ADDR_W-1:0] release_addr;
  wire [       CARRIERS*LANES-1:0] release_dirty;
  reg  [       CARRIERS*LANES-1:0] release_grant;

  genvar c;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
      kb_supd_carrier #(
          .CARRIER   (c),
          .CARRIERS  (CARRIERS),
          .LANES     (LANES),
          .ROWS      (ROWS),
          .FLIPS     (FLIPS),
          .SD_CREDITS(SD_CREDITS),
          .FT_CREDITS(FT_CREDITS),
          .RESULTS   (RESULTS),
          .VALIDATE  (V)
      ) u_carrier (
          .clk              (clk),
          .rst_n            (rst_n),
          .win_epoch        (win_epoch[c*EPOCH_W+:EPOCH_W]),
          .win_gen          (win_gen[c*SLOTS*GEN_W+:SLOTS*GEN_W]),
          .win_active       (win_active[c*SLOTS+:SLOTS]),
          .win_forming      (win_forming[c*SLOT_W+:SLOT_W]),
          .win_oldest       (win_oldest[c*SLOT_W+:SLOT_W]),
          .win_retire_slot  (win_retire_slot[c*SLOT_W+:SLOT_W]),
          .win_retire_ng    (win_retire_ng[c*(ROW_W+1)+:ROW_W+1]),
          .win_leave        (win_leave[c]),
          .flush            (flush[c]),
          .push_valid       (push_valid[c*LANES+:LANES]),
          .push_q           (push_q),
          .push_slot        (push_slot),
          .push_gen         (push_gen),
          .push_count       (in_count_reg),
          .push_pos         (in_pos_reg),
          .return_count     (return_count[c*COUNT_W+:COUNT_W]),
          .issue_valid      (issue_valid[c*LANES+:LANES]),
          .issue_addr       (iss_addr),
          .credit_ok        (credit_ok[c]),
          .sd_credit        (sd_credit[c*LANES+:LANES]),
          .ft_credit        (ft_credit[c*FT_BANKS+:FT_BANKS]),
          .want             (want[c*WANT_W+:WANT_W]),
          .held_late        (held_late[c*HELD_W+:HELD_W]),
          .alloc            (alloc[c*WANT_W+:WANT_W]),
          .applied          (applied[c*V+:V]),
          .applied_count    (applied_count[c*V*2+:V*2]),
          .app_count        (app_count[c*V*2+:V*2]),
          .app_pos          (app_pos[c*V*3*POS_W+:V*3*POS_W]),
          .app_cross_pos    (app_cross_pos[c*V*3*POS_W+:V*3*POS_W]),
          .app_tog_bank     (app_tog_bank[c*V*3*BANK_W+:V*3*BANK_W]),
          .app_tog_row      (app_tog_row[c*V*3*ROW_W+:V*3*ROW_W]),
          .app_tog_col      (app_tog_col[c*V*3*ROW_W+:V*3*ROW_W]),
          .app_cross_valid  (app_cross_valid[c*V*3+:V*3]),
          .app_cross_lane   (app_cross_lane[c*V*3*LANE_W+:V*3*LANE_W]),
          .app_cross_addr   (app_cross_addr[c*V*3*ADDR_W+:V*3*ADDR_W]),
          .app_cross_gen    (app_cross_gen[c*V*3*GEN_W+:V*3*GEN_W]),
          .app_own_lane     (app_own_lane[c*V*LANE_W+:V*LANE_W]),
          .app_own_addr     (app_own_addr[c*V*ADDR_W+:V*ADDR_W]),
          .app_own_gen      (app_own_gen[c*V*GEN_W+:V*GEN_W]),
          .release_valid    (release_valid[c*LANES+:LANES]),
          .release_addr     (release_addr[c*LANES*ADDR_W+:LANES*ADDR_W]),
          .release_dirty    (release_dirty[c*LANES+:LANES]),
          .release_grant    (release_grant[c*LANES+:LANES]),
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
          .sd_valid         (sd_valid[c*LANES+:LANES]),
          .sd_addr          (sd_addr[c*LANES*ADDR_W+:LANES*ADDR_W]),
          .sd_gen           (sd_gen[c*LANES*GEN_W+:LANES*GEN_W]),
          .sd_delta         (sd_delta[c*LANES*SYN_W+:LANES*SYN_W]),
          .ft_valid         (ft_valid[c*FT_BANKS+:FT_BANKS]),
          .ft_row           (ft_row[c*FT_BANKS*ROW_W+:FT_BANKS*ROW_W]),
          .ft_col           (ft_col[c*FT_BANKS*ROW_W+:FT_BANKS*ROW_W])
      );
    end
  endgenerate

  // engine shares
  wire [          FLIPS-1:0] load_valid;
  wire [FLIPS*CARRIER_W-1:0] load_carrier;
  wire [  FLIPS*INDEX_W-1:0] load_index;

  kb_supd_arb #(
      .CARRIERS(CARRIERS),
      .FLIPS   (FLIPS),
      .VALIDATE(V)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .want         (want),
      .applied      (applied),
      .applied_count(applied_count),
      .alloc        (alloc),
      .held_late    (held_late),
      .load_valid   (load_valid),
      .load_carrier (load_carrier),
      .load_index   (load_index)
  );

  // engines
  genvar e;
  generate
    for (e = 0; e < FLIPS; e = e + 1) begin : g_engine
      wire [CARRIER_W-1:0] carrier = load_carrier[e*CARRIER_W+:CARRIER_W];
      wire [INDEX_W-1:0] index = load_index[e*INDEX_W+:INDEX_W];
      wire [31:0] result = carrier * V + index;

      kb_supd_engine #(
          .CARRIERS(CARRIERS),
          .LANES   (LANES),
          .ROWS    (ROWS),
          .Q_W     (Q_W)
      ) u_engine (
          .clk             (clk),
          .rst_n           (rst_n),
          .kill            (flush),
          .load_valid      (load_valid[e]),
          .load_carrier    (carrier),
          .load_count      (app_count[result*2+:2]),
          .load_pos        (app_pos[result*3*POS_W+:3*POS_W]),
          .load_cross_pos  (app_cross_pos[result*3*POS_W+:3*POS_W]),
          .load_tog_bank   (app_tog_bank[result*3*BANK_W+:3*BANK_W]),
          .load_tog_row    (app_tog_row[result*3*ROW_W+:3*ROW_W]),
          .load_tog_col    (app_tog_col[result*3*ROW_W+:3*ROW_W]),
          .load_cross_valid(app_cross_valid[result*3+:3]),
          .load_cross_lane (app_cross_lane[result*3*LANE_W+:3*LANE_W]),
          .load_cross_addr (app_cross_addr[result*3*ADDR_W+:3*ADDR_W]),
          .load_cross_gen  (app_cross_gen[result*3*GEN_W+:3*GEN_W]),
          .load_own_lane   (app_own_lane[result*LANE_W+:LANE_W]),
          .load_own_addr   (app_own_addr[result*ADDR_W+:ADDR_W]),
          .load_own_gen    (app_own_gen[result*GEN_W+:GEN_W]),
          .tog_valid       (eng_tog_valid[e]),
          .tog_carrier     (eng_tog_carrier[e*CARRIER_W+:CARRIER_W]),
          .tog_bank        (eng_tog_bank[e*BANK_W+:BANK_W]),
          .tog_row         (eng_tog_row[e*ROW_W+:ROW_W]),
          .tog_col         (eng_tog_col[e*ROW_W+:ROW_W]),
          .cross_valid     (eng_cross_valid[e]),
          .cross_carrier   (eng_cross_carrier[e*CARRIER_W+:CARRIER_W]),
          .cross_lane      (eng_cross_lane[e*LANE_W+:LANE_W]),
          .cross_addr      (eng_cross_addr[e*ADDR_W+:ADDR_W]),
          .cross_gen       (eng_cross_gen[e*GEN_W+:GEN_W]),
          .cross_delta     (eng_cross_delta[e*SYN_W+:SYN_W]),
          .own_valid       (eng_own_valid[e]),
          .own_carrier     (eng_own_carrier[e*CARRIER_W+:CARRIER_W]),
          .own_lane        (eng_own_lane[e*LANE_W+:LANE_W]),
          .own_addr        (eng_own_addr[e*ADDR_W+:ADDR_W]),
          .own_gen         (eng_own_gen[e*GEN_W+:GEN_W]),
          .own_delta       (eng_own_delta[e*SYN_W+:SYN_W])
      );
    end
  endgenerate

  // validated releases, one carrier per lane and cycle in rotation
  reg [CARRIER_W-1:0] release_rotate_reg;

  always @(*) begin : release_pick
    integer lane;
    integer step;
    integer carrier;
    reg found;
    release_grant = {CARRIERS * LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      found = 1'b0;
      for (step = 0; step < CARRIERS; step = step + 1) begin
        carrier = {{(32 - CARRIER_W) {1'b0}}, release_rotate_reg} + step;
        if (carrier >= CARRIERS) begin
          carrier = carrier - CARRIERS;
        end
        if (!found && release_valid[carrier*LANES+lane] && !flush[carrier]) begin
          found = 1'b1;
          release_grant[carrier*LANES+lane] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : release_out
    integer lane;
    integer carrier;
    if (!rst_n) begin
      release_rotate_reg <= {CARRIER_W{1'b0}};
      rel_valid_reg[LANES+:LANES] <= {LANES{1'b0}};
    end else begin
      release_rotate_reg <= (release_rotate_reg == LAST_CARRIER) ? {CARRIER_W{1'b0}} :
          release_rotate_reg + 1'b1;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        rel_valid_reg[LANES+lane] <= 1'b0;
        for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
          if (release_grant[carrier*LANES+lane]) begin
            rel_valid_reg[LANES+lane] <= 1'b1;
            rel_carrier_reg[(LANES+lane)*CARRIER_W+:CARRIER_W] <= carrier[CARRIER_W-1:0];
            rel_addr_reg[(LANES+lane)*ADDR_W+:ADDR_W] <= release_addr[(carrier*LANES+lane)*ADDR_W+:ADDR_W];
            rel_dirty_reg[LANES+lane] <= release_dirty[carrier*LANES+lane];
          end
        end
      end
    end
  end

endmodule
