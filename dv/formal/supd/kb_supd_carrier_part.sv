`include "kb_defs.vh"

// one apply path of kb_supd at the proof size, every input free, reset in the first cycle and
// free later
module kb_supd_carrier_part #(
    parameter ROWS       = `KB_PROOF_ROWS,
    parameter LANES      = `KB_PROOF_LANES,
    parameter LANE_W     = 2,
    parameter Q_W        = 1,
    parameter ADDR_W     = `KB_SLOT_W + Q_W,
    parameter SD_CREDITS = `KB_SD_CREDITS,
    parameter FT_CREDITS = `KB_FT_CREDITS,
    parameter ENTRIES    = 4,
    parameter FLIP_W     = 3
) (
    input wire clk,
    input wire rst_in,

    input wire [            `KB_EPOCH_W-1:0] win_epoch,
    input wire [`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    input wire [          `KB_SET_SLOTS-1:0] win_active,
    input wire [             `KB_SLOT_W-1:0] win_forming,
    input wire [             `KB_SLOT_W-1:0] win_oldest,
    input wire [             `KB_SLOT_W-1:0] win_retire_slot,
    input wire [                `KB_ROW_W:0] win_retire_ng,
    input wire                               win_leave,

    input wire [            LANES-1:0] push_valid,
    input wire [        LANES*Q_W-1:0] push_q,
    input wire [ LANES*`KB_SLOT_W-1:0] push_slot,
    input wire [  LANES*`KB_GEN_W-1:0] push_gen,
    input wire [          LANES*2-1:0] push_count,
    input wire [LANES*3*`KB_POS_W-1:0] push_pos,
    input wire                         returned,

    input wire [       LANES-1:0] issue_valid,
    input wire [LANES*ADDR_W-1:0] issue_addr,

    input wire [       LANES-1:0] sd_credit,
    input wire [`KB_FT_BANKS-1:0] ft_credit,
    input wire [      FLIP_W-1:0] flip_credit
);

  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire                              rst_n = started_reg && rst_in;

  wire                              flush;
  wire                              credit_ok;
  wire [                FLIP_W-1:0] flip_spend;
  wire                              flip_held;
  wire                              flip_waiting;
  wire [                 LANES-1:0] release_valid;
  wire [          LANES*ADDR_W-1:0] release_addr;
  wire [                 LANES-1:0] release_dirty;
  wire [                 LANES-1:0] sd_valid;
  wire [          LANES*ADDR_W-1:0] sd_addr;
  wire [       LANES*`KB_GEN_W-1:0] sd_gen;
  wire [       LANES*`KB_SYN_W-1:0] sd_delta;
  wire [          `KB_FT_BANKS-1:0] ft_valid;
  wire [`KB_FT_BANKS*`KB_ROW_W-1:0] ft_row;
  wire [`KB_FT_BANKS*`KB_ROW_W-1:0] ft_col;
  wire [`KB_FT_BANKS*`KB_GEN_W-1:0] ft_gen;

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
      .win_epoch      (win_epoch),
      .win_gen        (win_gen),
      .win_active     (win_active),
      .win_forming    (win_forming),
      .win_oldest     (win_oldest),
      .win_retire_slot(win_retire_slot),
      .win_retire_ng  (win_retire_ng),
      .win_leave      (win_leave),
      .flush          (flush),
      .push_valid     (push_valid),
      .push_q         (push_q),
      .push_slot      (push_slot),
      .push_gen       (push_gen),
      .push_count     (push_count),
      .push_pos       (push_pos),
      .returned       (returned),
      .issue_valid    (issue_valid),
      .issue_addr     (issue_addr),
      .credit_ok      (credit_ok),
      .sd_credit      (sd_credit),
      .ft_credit      (ft_credit),
      .flip_credit    (flip_credit),
      .flip_spend     (flip_spend),
      .flip_held      (flip_held),
      .flip_waiting   (flip_waiting),
      .release_valid  (release_valid),
      .release_addr   (release_addr),
      .release_dirty  (release_dirty),
      .sd_valid       (sd_valid),
      .sd_addr        (sd_addr),
      .sd_gen         (sd_gen),
      .sd_delta       (sd_delta),
      .ft_valid       (ft_valid),
      .ft_row         (ft_row),
      .ft_col         (ft_col),
      .ft_gen         (ft_gen)
  );

  // the flip budget never gives more than FLIP_BANK (a_flip_bank of the flip task)
  localparam [FLIP_W-1:0] FLIP_BANK = `KB_FLIP_BANK;

  always @(*) begin
    if (rst_n) begin
      assume (flip_credit <= FLIP_BANK);
    end
  end

  // the assumptions of the glue task leave full queues and held toggles reachable
  localparam [2:0] QUEUE_FULL = `KB_WRITE_DEPTH;

  c_toggle_held :
  cover property (@(posedge clk) rst_n && u_carrier.ft_held != 0);

  c_lane_queue_full :
  cover property (@(posedge clk) rst_n && u_carrier.g_lane[0].u_bank.used == QUEUE_FULL);

  c_flip_queue_full :
  cover property (@(posedge clk) rst_n && u_carrier.g_flip[0].u_bank.used == QUEUE_FULL);

  wire unused_outputs = ^{flush, credit_ok, flip_spend, flip_held, flip_waiting, release_valid,
      release_addr, release_dirty, sd_valid, sd_addr, sd_gen, sd_delta, ft_valid, ft_row, ft_col,
      ft_gen};

endmodule

// the checkers of kb_supd_carrier_chk.sv that the proof reads
bind kb_supd_carrier kb_supd_judge_chk #(
    .LANES (LANES),
    .LANE_W(LANE_W),
    .JUDGE (V),
    .ROOM_W(ROOM_W),
    .FLIP_W(FLIP_W)
) u_kb_supd_judge_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cand_valid     (cand_valid_reg),
    .judged         (judged),
    .applied        (applied),
    .judge_count    (judge_count),
    .cand_lane      (cand_lane),
    .cand_count     (cand_count),
    .cand_flip_valid(cand_flip_valid_reg),
    .cand_tog_bank  (cand_tog_bank_reg),
    .cand_cross_lane(cand_cross_lane_reg),
    .cross_exists   (cross_exists),
    .ft_room        (ft_room),
    .sd_room        (sd_room),
    .flip_credit    (flip_credit),
    .flip_spend     (flip_spend)
);

bind kb_supd_carrier kb_supd_candidate_chk u_kb_supd_candidate_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cand_valid_reg     (cand_valid_reg),
    .cand_count         (cand_count),
    .cand_flip_valid_reg(cand_flip_valid_reg),
    .head_valid         (head_valid)
);
