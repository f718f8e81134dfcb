`include "kb_defs.vh"

module kb_supd_judge #(
    parameter LANES  = `KB_LANES,
    parameter LANE_W = `KB_LANE_W,
    parameter Q_W    = 5,
    parameter ADDR_W = 8,
    parameter JUDGE  = `KB_JUDGE,
    parameter ROOM_W = 3,
    parameter FLIP_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // window state, registered here
    input wire [`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    input wire [          `KB_SET_SLOTS-1:0] win_active,
    input wire [             `KB_SLOT_W-1:0] win_forming,
    input wire [             `KB_SLOT_W-1:0] win_oldest,
    input wire [             `KB_SLOT_W-1:0] win_retire_slot,
    input wire [                `KB_ROW_W:0] win_retire_ng,
    input wire                               win_leave,

    // candidates in serial order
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

    // room in each bank and flip credit
    input wire [`KB_FT_BANKS*ROOM_W-1:0] ft_room,
    input wire [       LANES*ROOM_W-1:0] sd_room,
    input wire [             FLIP_W-1:0] flip_credit,

    output reg  [            JUDGE-1:0] judged,
    output reg  [            JUDGE-1:0] applied,
    output wire [            JUDGE-1:0] in_window,
    output wire [          JUDGE*3-1:0] cross_exists,
    output wire [JUDGE*3*`KB_GEN_W-1:0] cross_gen,
    output wire [JUDGE*3*`KB_GEN_W-1:0] tog_gen,
    output reg  [  $clog2(JUDGE+1)-1:0] judge_count,
    output reg  [           FLIP_W-1:0] flip_spend,
    output reg                          flip_held,
    output wire                         flip_waiting
);

  localparam SLOT_W = `KB_SLOT_W;
  localparam SLOTS = `KB_SET_SLOTS;
  localparam GEN_W = `KB_GEN_W;
  localparam ROW_W = `KB_ROW_W;
  localparam FT_BANKS = `KB_FT_BANKS;
  localparam BANK_W = `KB_FT_BANK_W;
  localparam COUNT_W = $clog2(JUDGE + 1);
  localparam USE_W = (ROOM_W > 3) ? ROOM_W + 1 : 4;
  localparam [SLOT_W-1:0] LAST_SLOT = SLOTS - 1;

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

  // age of a block slot, counted from the left half of the oldest set
  function [SLOT_W-1:0] block_age;
    input [SLOT_W-1:0] block_slot;
    input [SLOT_W-1:0] eldest;
    begin
      if (block_slot >= eldest) begin
        block_age = block_slot - eldest;
      end else begin
        block_age = block_slot + SLOTS[SLOT_W-1:0] - eldest;
      end
    end
  endfunction

  wire [     SLOT_W-1:0] leave_slot = slot_inc(win_forming);
  wire                   leave_full = win_leave && win_active[leave_slot];
  wire [     SLOT_W-1:0] eldest_block = slot_dec(win_oldest);
  wire [     SLOT_W-1:0] retire_age = block_age(win_retire_slot, eldest_block);

  // per-slot window facts
  reg  [      SLOTS-1:0] slot_open;
  reg  [      SLOTS-1:0] block_retired;
  reg  [      SLOTS-1:0] guard_block;
  reg  [SLOTS*GEN_W-1:0] block_gen;

  always @(*) begin : window_facts
    integer index;
    reg [SLOT_W-1:0] slot;
    for (index = 0; index < SLOTS; index = index + 1) begin
      slot = index[SLOT_W-1:0];
      slot_open[index] = win_active[index] && !(leave_full && (slot == leave_slot));
      block_retired[index] = (block_age(slot, eldest_block) < retire_age);
      guard_block[index] = (slot == win_retire_slot);
      block_gen[index*GEN_W+:GEN_W] = (slot == win_forming) ?
          win_gen[index*GEN_W+:GEN_W] - 1'b1 : win_gen[index*GEN_W+:GEN_W];
    end
  end

  // Register the facts, so the judgment sees the window of the previous cycle. The window
  // arithmetic and the port budget left no time for the bank checks in the same cycle, and the
  // guard covers the extra cycle.
  reg [      SLOTS-1:0] slot_open_reg;
  reg [      SLOTS-1:0] block_retired_reg;
  reg [      SLOTS-1:0] guard_block_reg;
  reg [        ROW_W:0] guard_ng_reg;
  reg [SLOTS*GEN_W-1:0] slot_gen_reg;
  reg [SLOTS*GEN_W-1:0] block_gen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_open_reg     <= {SLOTS{1'b0}};
      block_retired_reg <= {SLOTS{1'b0}};
      guard_block_reg   <= {SLOTS{1'b0}};
      guard_ng_reg      <= {(ROW_W + 1) {1'b0}};
      slot_gen_reg      <= {SLOTS * GEN_W{1'b0}};
      block_gen_reg     <= {SLOTS * GEN_W{1'b0}};
    end else begin
      slot_open_reg     <= slot_open;
      block_retired_reg <= block_retired;
      guard_block_reg   <= guard_block;
      guard_ng_reg      <= win_retire_ng;
      slot_gen_reg      <= win_gen;
      block_gen_reg     <= block_gen;
    end
  end

  // window, retired bits and crossings of each candidate
  wire [JUDGE-1:0] needs;

  genvar i;
  genvar k;
  generate
    for (i = 0; i < JUDGE; i = i + 1) begin : g_cand
      wire [SLOT_W-1:0] slot = cand_slot[i*SLOT_W+:SLOT_W];
      wire [SLOT_W-1:0] previous = slot_dec(slot);
      wire left_exists = slot_open_reg[previous];
      wire [2:0] retired;

      assign in_window[i] = slot_open_reg[slot] &&
          (slot_gen_reg[slot*GEN_W+:GEN_W] == cand_gen[i*GEN_W+:GEN_W]);

      for (k = 0; k < 3; k = k + 1) begin : g_flip
        wire [SLOT_W-1:0] block = cand_tog_bank[(i*3+k)*BANK_W+2+:SLOT_W];
        wire [ ROW_W-1:0] row = cand_tog_row[(i*3+k)*ROW_W+:ROW_W];
        wire [SLOT_W-1:0] cross_slot = cand_cross_addr[(i*3+k)*ADDR_W+Q_W+:SLOT_W];

        // a bit is retired in a block older than the guard block or below NG in the guard block
        assign retired[k] = cand_flip_valid[i*3+k] && (block_retired_reg[block] ||
            (guard_block_reg[block] && ({1'b0, row} < guard_ng_reg)));

        // left-half flips cross only while set s - 1 is in the window
        assign cross_exists[i*3+k] = cand_flip_valid[i*3+k] &&
            (cand_flip_right[i*3+k] || left_exists);
        assign cross_gen[(i*3+k)*GEN_W+:GEN_W] = slot_gen_reg[cross_slot*GEN_W+:GEN_W];

        // the forming slot still holds the block that retires from it
        assign tog_gen[(i*3+k)*GEN_W+:GEN_W] = block_gen_reg[block*GEN_W+:GEN_W];
      end

      assign needs[i] = cand_valid[i] && !cand_stale[i] && in_window[i] && !(|retired);
    end
  endgenerate

  // writes of each candidate per bank, counted against the room left by earlier candidates
  wire [JUDGE*FT_BANKS-1:0] ft_block;
  wire [   JUDGE*LANES-1:0] sd_block;
  wire [         JUDGE-1:0] flip_block;

  generate
    for (genvar b = 0; b < FT_BANKS; b = b + 1) begin : g_ft_bank
      wire [USE_W-1:0] room = {{(USE_W - ROOM_W) {1'b0}}, ft_room[b*ROOM_W+:ROOM_W]};
      for (i = 0; i < JUDGE; i = i + 1) begin : g_cand
        wire [2:0] hit;
        for (k = 0; k < 3; k = k + 1) begin : g_flip
          assign hit[k] = cand_flip_valid[i*3+k] &&
              (cand_tog_bank[(i*3+k)*BANK_W+:BANK_W] == b[BANK_W-1:0]);
        end
        wire [USE_W-1:0] uses = {{(USE_W - 1) {1'b0}}, hit[0]} + {{(USE_W - 1) {1'b0}}, hit[1]} +
            {{(USE_W - 1) {1'b0}}, hit[2]};
        wire [USE_W-1:0] earlier;
        if (i == 0) begin : g_first
          assign earlier = {USE_W{1'b0}};
        end else begin : g_later
          assign earlier = g_cand[i-1].earlier + (needs[i-1] ? g_cand[i-1].uses : {USE_W{1'b0}});
        end
        assign ft_block[i*FT_BANKS+b] = (earlier + uses > room);
      end
    end

    for (genvar b = 0; b < LANES; b = b + 1) begin : g_sd_bank
      wire [USE_W-1:0] room = {{(USE_W - ROOM_W) {1'b0}}, sd_room[b*ROOM_W+:ROOM_W]};
      for (i = 0; i < JUDGE; i = i + 1) begin : g_cand
        wire [3:0] hit;
        for (k = 0; k < 3; k = k + 1) begin : g_flip
          assign hit[k] = cross_exists[i*3+k] &&
              (cand_cross_lane[(i*3+k)*LANE_W+:LANE_W] == b[LANE_W-1:0]);
        end
        assign hit[3] = (cand_lane[i*LANE_W+:LANE_W] == b[LANE_W-1:0]);
        wire [USE_W-1:0] uses = {{(USE_W - 1) {1'b0}}, hit[0]} + {{(USE_W - 1) {1'b0}}, hit[1]} +
            {{(USE_W - 1) {1'b0}}, hit[2]} + {{(USE_W - 1) {1'b0}}, hit[3]};
        wire [USE_W-1:0] earlier;
        if (i == 0) begin : g_first
          assign earlier = {USE_W{1'b0}};
        end else begin : g_later
          assign earlier = g_cand[i-1].earlier + (needs[i-1] ? g_cand[i-1].uses : {USE_W{1'b0}});
        end
        assign sd_block[i*LANES+b] = (earlier + uses > room);
      end
    end

    // the flip credit, spent in serial order
    for (i = 0; i < JUDGE; i = i + 1) begin : g_flip_credit
      wire [USE_W-1:0] uses = {{(USE_W - 2) {1'b0}}, cand_count[i*2+:2]};
      wire [USE_W-1:0] earlier;
      if (i == 0) begin : g_first
        assign earlier = {USE_W{1'b0}};
      end else begin : g_later
        assign earlier = g_flip_credit[i-1].earlier +
            (needs[i-1] ? g_flip_credit[i-1].uses : {USE_W{1'b0}});
      end
      assign flip_block[i] = (earlier + uses > {{(USE_W - FLIP_W) {1'b0}}, flip_credit});
    end
  endgenerate

  assign flip_waiting = |needs;

  // the judged results are a prefix of the candidates in strictly increasing lanes
  always @(*) begin : order_logic
    integer index;
    integer other;
    integer flip;
    reg [LANE_W-1:0] lane;
    reg lane_ok;
    reg room_ok;
    reg hit;
    reg prefix;
    judge_count = {COUNT_W{1'b0}};
    flip_spend = {FLIP_W{1'b0}};
    flip_held = 1'b0;
    prefix = 1'b1;
    for (index = 0; index < JUDGE; index = index + 1) begin
      lane = cand_lane[index*LANE_W+:LANE_W];
      lane_ok = 1'b1;
      if (index > 0) begin
        lane_ok = (lane > cand_lane[(index-1)*LANE_W+:LANE_W]);
      end
      room_ok = !(|ft_block[index*FT_BANKS+:FT_BANKS]) && !(|sd_block[index*LANES+:LANES]);

      judged[index] = prefix && cand_valid[index] && lane_ok && !flush &&
          (!needs[index] || (room_ok && !flip_block[index]));
      if ((index == 0) && cand_valid[index] && !flush && needs[index] && room_ok &&
          flip_block[index]) begin
        flip_held = 1'b1;
      end
      prefix = judged[index];
      judge_count = judge_count + {{(COUNT_W - 1) {1'b0}}, judged[index]};

      // an earlier result of this cycle that crosses into this codeword
      hit = 1'b0;
      for (other = 0; other < index; other = other + 1) begin
        for (flip = 0; flip < 3; flip = flip + 1) begin
          if (applied[other] && cross_exists[other*3+flip] &&
              (cand_cross_lane[(other*3+flip)*LANE_W+:LANE_W] == lane) &&
              (cand_cross_addr[(other*3+flip)*ADDR_W+:ADDR_W] ==
               cand_own_addr[index*ADDR_W+:ADDR_W])) begin
            hit = 1'b1;
          end
        end
      end
      applied[index] = judged[index] && needs[index] && !hit;
      if (applied[index]) begin
        flip_spend = flip_spend + {{(FLIP_W - 2) {1'b0}}, cand_count[index*2+:2]};
      end
    end
  end

endmodule
