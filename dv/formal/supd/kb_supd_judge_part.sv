`include "kb_defs.vh"

// kb_supd_judge alone at the proof size, every input free, with the checker of the apply path
module kb_supd_judge_part #(
    parameter LANES  = `KB_PROOF_LANES,
    parameter LANE_W = 2,
    parameter Q_W    = 1,
    parameter ADDR_W = `KB_SLOT_W + Q_W,
    parameter JUDGE  = `KB_JUDGE,
    parameter ROOM_W = 3,
    parameter FLIP_W = 3
) (
    input wire clk,
    input wire flush,

    input wire [`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    input wire [          `KB_SET_SLOTS-1:0] win_active,
    input wire [             `KB_SLOT_W-1:0] win_forming,
    input wire [             `KB_SLOT_W-1:0] win_oldest,
    input wire [             `KB_SLOT_W-1:0] win_retire_slot,
    input wire [                `KB_ROW_W:0] win_retire_ng,
    input wire                               win_leave,

    input wire [                JUDGE-1:0] cand_valid,
    input wire [                JUDGE-1:0] cand_stale,
    input wire [         JUDGE*LANE_W-1:0] cand_lane,
    input wire [     JUDGE*`KB_SLOT_W-1:0] cand_slot,
    input wire [      JUDGE*`KB_GEN_W-1:0] cand_gen,
    input wire [              JUDGE*2-1:0] cand_count,
    input wire [              JUDGE*3-1:0] cand_flip_valid,
    input wire [              JUDGE*3-1:0] cand_flip_right,
    input wire [JUDGE*3*`KB_FT_BANK_W-1:0] cand_tog_bank,
    input wire [    JUDGE*3*`KB_ROW_W-1:0] cand_tog_row,
    input wire [       JUDGE*3*LANE_W-1:0] cand_cross_lane,
    input wire [       JUDGE*3*ADDR_W-1:0] cand_cross_addr,
    input wire [         JUDGE*ADDR_W-1:0] cand_own_addr,

    input wire [`KB_FT_BANKS*ROOM_W-1:0] ft_room,
    input wire [       LANES*ROOM_W-1:0] sd_room,
    input wire [             FLIP_W-1:0] flip_credit
);

  wire [            JUDGE-1:0] judged;
  wire [            JUDGE-1:0] applied;
  wire [            JUDGE-1:0] in_window;
  wire [          JUDGE*3-1:0] cross_exists;
  wire [JUDGE*3*`KB_GEN_W-1:0] cross_gen;
  wire [JUDGE*3*`KB_GEN_W-1:0] tog_gen;
  wire [  $clog2(JUDGE+1)-1:0] judge_count;
  wire [           FLIP_W-1:0] flip_spend;
  wire                         flip_held;
  wire                         flip_waiting;

  kb_supd_judge #(
      .LANES (LANES),
      .LANE_W(LANE_W),
      .Q_W   (Q_W),
      .ADDR_W(ADDR_W),
      .JUDGE (JUDGE),
      .ROOM_W(ROOM_W),
      .FLIP_W(FLIP_W)
  ) u_judge (
      .clk            (clk),
      .rst_n          (1'b1),
      .flush          (flush),
      .win_gen        (win_gen),
      .win_active     (win_active),
      .win_forming    (win_forming),
      .win_oldest     (win_oldest),
      .win_retire_slot(win_retire_slot),
      .win_retire_ng  (win_retire_ng),
      .win_leave      (win_leave),
      .cand_valid     (cand_valid),
      .cand_stale     (cand_stale),
      .cand_lane      (cand_lane),
      .cand_slot      (cand_slot),
      .cand_gen       (cand_gen),
      .cand_count     (cand_count),
      .cand_flip_valid(cand_flip_valid),
      .cand_flip_right(cand_flip_right),
      .cand_tog_bank  (cand_tog_bank),
      .cand_tog_row   (cand_tog_row),
      .cand_cross_lane(cand_cross_lane),
      .cand_cross_addr(cand_cross_addr),
      .cand_own_addr  (cand_own_addr),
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

  kb_supd_judge_chk #(
      .LANES (LANES),
      .LANE_W(LANE_W),
      .JUDGE (JUDGE),
      .ROOM_W(ROOM_W),
      .FLIP_W(FLIP_W)
  ) u_chk (
      .clk            (clk),
      .rst_n          (1'b1),
      .cand_valid     (cand_valid),
      .judged         (judged),
      .applied        (applied),
      .judge_count    (judge_count),
      .cand_lane      (cand_lane),
      .cand_count     (cand_count),
      .cand_flip_valid(cand_flip_valid),
      .cand_tog_bank  (cand_tog_bank),
      .cand_cross_lane(cand_cross_lane),
      .cross_exists   (cross_exists),
      .ft_room        (ft_room),
      .sd_room        (sd_room),
      .flip_credit    (flip_credit),
      .flip_spend     (flip_spend)
  );

  wire unused_outputs = ^{in_window, cross_gen, tog_gen, flip_held, flip_waiting};

endmodule
