`include "kb_defs.vh"

module kb_supd_derive #(
    parameter ROWS  = `KB_ROWS,
    parameter LANES = `KB_LANES,
    parameter Q_W   = 5
) (
    input wire [$clog2(LANES)-1:0] lane,
    input wire [          Q_W-1:0] q,
    input wire [   `KB_SLOT_W-1:0] slot,
    input wire [              1:0] count,
    input wire [  3*`KB_POS_W-1:0] pos,

    output wire [                   2:0] flip_valid,
    output wire [                   2:0] flip_right,
    output wire [               3*5-1:0] tog_bank,
    output wire [       3*`KB_ROW_W-1:0] tog_row,
    output wire [       3*`KB_ROW_W-1:0] tog_col,
    output wire [   3*$clog2(LANES)-1:0] cross_lane,
    output wire [3*(`KB_SLOT_W+Q_W)-1:0] cross_addr,
    output wire [       3*`KB_POS_W-1:0] cross_pos,
    output wire [    `KB_SLOT_W+Q_W-1:0] own_addr
);

  localparam LANE_W = $clog2(LANES);
  localparam SLOT_W = `KB_SLOT_W;
  localparam POS_W = `KB_POS_W;
  localparam ROW_W = `KB_ROW_W;
  localparam ADDR_W = SLOT_W + Q_W;
  localparam BANK_W = 5;
  localparam [SLOT_W-1:0] LAST_SLOT = `KB_SET_SLOTS - 1;
  localparam integer LAST_RIGHT_VALUE = ROWS - 1;
  localparam integer LAST_LEFT_VALUE = 2 * ROWS - 1;
  localparam [POS_W-1:0] LAST_RIGHT = LAST_RIGHT_VALUE[POS_W-1:0];
  localparam [POS_W-1:0] LAST_LEFT = LAST_LEFT_VALUE[POS_W-1:0];
  localparam [POS_W-1:0] ROWS_POS = ROWS[POS_W-1:0];
  localparam [ROW_W-1:0] LAST_RIGHT_ROW = LAST_RIGHT_VALUE[ROW_W-1:0];
  localparam [ROW_W-1:0] LAST_LEFT_ROW = LAST_LEFT_VALUE[ROW_W-1:0];

  function [SLOT_W-1:0] slot_inc;
    input [SLOT_W-1:0] value;
    begin
      slot_inc = (value == LAST_SLOT) ? {SLOT_W{1'b0}} : value + 1'b1;
    end
  endfunction

  function [SLOT_W-1:0] slot_dec;
    input [SLOT_W-1:0] value;
    begin
      slot_dec = (value == {SLOT_W{1'b0}}) ? LAST_SLOT : value - 1'b1;
    end
  endfunction

  // own row r = LANES q + lane
  wire [POS_W-1:0] row_pos = {{(POS_W - Q_W - LANE_W) {1'b0}}, q, lane};
  wire [POS_W-1:0] right_cross = LAST_LEFT - row_pos;
  wire [POS_W-1:0] left_cross = LAST_RIGHT - row_pos;

  assign own_addr = {slot, q};

  genvar k;
  generate
    for (k = 0; k < 3; k = k + 1) begin : g_flip
      wire [POS_W-1:0] position = pos[k*POS_W+:POS_W];
      wire right = position < ROWS_POS;

      // a right-half bit is in column C of block s, a left-half bit in row R of block s - 1
      wire [ROW_W-1:0] column = LAST_RIGHT_ROW - position[ROW_W-1:0];
      wire [ROW_W-1:0] left_row = LAST_LEFT_ROW - position[ROW_W-1:0];
      wire [LANE_W+Q_W-1:0] target_row = right ? column[LANE_W+Q_W-1:0] : left_row[LANE_W+Q_W-1:0];
      wire [ROW_W-1:0] flip_row = right ? row_pos[ROW_W-1:0] : left_row;
      wire [ROW_W-1:0] flip_col = right ? column : row_pos[ROW_W-1:0];
      wire [SLOT_W-1:0] block_slot = right ? slot : slot_dec(slot);
      wire [SLOT_W-1:0] target_slot = right ? slot_inc(slot) : slot_dec(slot);

      assign flip_valid[k] = (count > k);
      assign flip_right[k] = right;
      assign tog_bank[k*BANK_W+:BANK_W] = {block_slot, flip_row[1:0]};
      assign tog_row[k*ROW_W+:ROW_W] = flip_row;
      assign tog_col[k*ROW_W+:ROW_W] = flip_col;
      assign cross_lane[k*LANE_W+:LANE_W] = target_row[LANE_W-1:0];
      assign cross_addr[k*ADDR_W+:ADDR_W] = {target_slot, target_row[LANE_W+:Q_W]};
      assign cross_pos[k*POS_W+:POS_W] = right ? right_cross : left_cross;
    end
  endgenerate

endmodule
