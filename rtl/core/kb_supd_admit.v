`include "kb_defs.vh"

module kb_supd_admit #(
    parameter LANES    = `KB_LANES,
    parameter Q_W      = 5,
    parameter FLIPS    = `KB_FLIPS,
    parameter VALIDATE = 2,
    parameter CRED_W   = 3
) (
    input wire flush,

    // window state
    input wire [`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    input wire [          `KB_SET_SLOTS-1:0] win_active,
    input wire [             `KB_SLOT_W-1:0] win_forming,
    input wire [             `KB_SLOT_W-1:0] win_oldest,
    input wire [             `KB_SLOT_W-1:0] win_retire_slot,
    input wire [                `KB_ROW_W:0] win_retire_ng,
    input wire                               win_leave,

    // candidates in queue order
    input wire [                   VALIDATE-1:0] cand_valid,
    input wire [                   VALIDATE-1:0] cand_stale,
    input wire [     VALIDATE*$clog2(LANES)-1:0] cand_lane,
    input wire [        VALIDATE*`KB_SLOT_W-1:0] cand_slot,
    input wire [         VALIDATE*`KB_GEN_W-1:0] cand_gen,
    input wire [                 VALIDATE*2-1:0] cand_count,
    input wire [                 VALIDATE*3-1:0] cand_flip_valid,
    input wire [                 VALIDATE*3-1:0] cand_flip_right,
    input wire [               VALIDATE*3*5-1:0] cand_tog_bank,
    input wire [       VALIDATE*3*`KB_ROW_W-1:0] cand_tog_row,
    input wire [   VALIDATE*3*$clog2(LANES)-1:0] cand_cross_lane,
    input wire [VALIDATE*3*(`KB_SLOT_W+Q_W)-1:0] cand_cross_addr,
    input wire [  VALIDATE*(`KB_SLOT_W+Q_W)-1:0] cand_own_addr,

    // bank cycles already reserved and credits left
    input wire [        24*4-1:0] ft_taken,
    input wire [     LANES*4-1:0] sd_taken,
    input wire [   24*CRED_W-1:0] ft_credit_left,
    input wire [LANES*CRED_W-1:0] sd_credit_left,

    // engine share and release ports
    input wire [   $clog2(FLIPS+1)-1:0] held_late,
    input wire [$clog2(VALIDATE+1)-1:0] alloc,
    input wire [             LANES-1:0] release_valid,
    input wire [             LANES-1:0] release_grant,

    output reg  [            VALIDATE-1:0] admitted,
    output reg  [            VALIDATE-1:0] applied,
    output wire [            VALIDATE-1:0] in_window,
    output wire [          VALIDATE*3-1:0] cross_exists,
    output wire [VALIDATE*3*`KB_GEN_W-1:0] cross_gen,
    output wire [       VALIDATE*24*4-1:0] ft_mask,
    output wire [    VALIDATE*LANES*4-1:0] sd_mask,
    output reg  [  $clog2(VALIDATE+1)-1:0] admit_count
);

  localparam V = VALIDATE;
  localparam LANE_W = $clog2(LANES);
  localparam SLOT_W = `KB_SLOT_W;
  localparam SLOTS = `KB_SET_SLOTS;
  localparam ADDR_W = SLOT_W + Q_W;
  localparam GEN_W = `KB_GEN_W;
  localparam ROW_W = `KB_ROW_W;
  localparam FT_BANKS = 24;
  localparam BANK_W = 5;
  localparam OFFSETS = 4;
  localparam HELD_W = $clog2(FLIPS + 1);
  localparam WANT_W = $clog2(V + 1);
  localparam [HELD_W-1:0] MIN_SHARE = 2;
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

  wire [SLOT_W-1:0] leave_slot = slot_inc(win_forming);
  wire leave_full = win_leave && win_active[leave_slot];
  wire [SLOT_W-1:0] eldest_block = slot_dec(win_oldest);
  wire [SLOT_W-1:0] retire_age = block_age(win_retire_slot, eldest_block);

  // window, retired bits, crossings and bank writes of each candidate
  wire [V-1:0] needs;
  wire [V*2-1:0] span;

  genvar i;
  genvar k;
  genvar b;
  generate
    for (i = 0; i < V; i = i + 1) begin : g_cand
      wire [SLOT_W-1:0] slot = cand_slot[i*SLOT_W+:SLOT_W];
      wire [SLOT_W-1:0] previous = slot_dec(slot);
      wire [1:0] count = cand_count[i*2+:2];
      wire [LANE_W-1:0] lane = cand_lane[i*LANE_W+:LANE_W];
      wire left_exists = win_active[previous] && !(leave_full && (previous == leave_slot));
      wire [2:0] retired;

      // the set is still in the window with the same generation and is not leaving now
      assign in_window[i] = win_active[slot] &&
          (win_gen[slot*GEN_W+:GEN_W] == cand_gen[i*GEN_W+:GEN_W]) &&
          !(leave_full && (slot == leave_slot));

      for (k = 0; k < 3; k = k + 1) begin : g_flip
        wire [SLOT_W-1:0] block = cand_tog_bank[(i*3+k)*BANK_W+2+:SLOT_W];
        wire [ ROW_W-1:0] row = cand_tog_row[(i*3+k)*ROW_W+:ROW_W];
        wire [SLOT_W-1:0] cross_slot = cand_cross_addr[(i*3+k)*ADDR_W+Q_W+:SLOT_W];

        // a bit is retired in a block read completely or below the guard of the retiring block
        assign retired[k] = cand_flip_valid[i*3+k] && ((block_age(
            block, eldest_block
        ) < retire_age) || ((block == win_retire_slot) && ({1'b0, row} < win_retire_ng)));

        // left-half flips cross only while set s - 1 is in the window
        assign cross_exists[i*3+k] = cand_flip_valid[i*3+k] &&
            (cand_flip_right[i*3+k] || left_exists);
        assign cross_gen[(i*3+k)*GEN_W+:GEN_W] = win_gen[cross_slot*GEN_W+:GEN_W];
      end

      assign needs[i] = cand_valid[i] && !cand_stale[i] && in_window[i] && !(|retired);
      assign span[i*2+:2] = {count == 2'd3, count >= 2'd2};

      // flip k toggles its bank and writes its crossing at offset k, the own delta follows
      for (b = 0; b < FT_BANKS; b = b + 1) begin : g_ft
        for (k = 0; k < 3; k = k + 1) begin : g_flip
          assign ft_mask[(i*FT_BANKS+b)*OFFSETS+k] = cand_flip_valid[i*3+k] &&
              (cand_tog_bank[(i*3+k)*BANK_W+:BANK_W] == b[BANK_W-1:0]);
        end
        assign ft_mask[(i*FT_BANKS+b)*OFFSETS+3] = 1'b0;
      end
      for (b = 0; b < LANES; b = b + 1) begin : g_sd
        for (k = 0; k < OFFSETS; k = k + 1) begin : g_offset
          if (k < 3) begin : g_cross
            assign sd_mask[(i*LANES+b)*OFFSETS+k] = (cross_exists[i*3+k] &&
                (cand_cross_lane[(i*3+k)*LANE_W+:LANE_W] == b[LANE_W-1:0])) ||
                ((count == k[1:0]) && (lane == b[LANE_W-1:0]));
          end else begin : g_own
            assign sd_mask[(i*LANES+b)*OFFSETS+k] = (count == k[1:0]) && (lane == b[LANE_W-1:0]);
          end
        end
      end
    end
  endgenerate

  // calendar and credits per bank, counting every earlier candidate that needs them
  wire [V*FT_BANKS-1:0] ft_block;
  wire [   V*LANES-1:0] sd_block;

  generate
    for (b = 0; b < FT_BANKS; b = b + 1) begin : g_ft_bank
      wire [ CRED_W-1:0] credit = ft_credit_left[b*CRED_W+:CRED_W];
      wire [OFFSETS-1:0] taken = ft_taken[b*OFFSETS+:OFFSETS];
      for (i = 0; i < V; i = i + 1) begin : g_cand
        wire [OFFSETS-1:0] mask = ft_mask[(i*FT_BANKS+b)*OFFSETS+:OFFSETS];
        wire [CRED_W-1:0] uses = {{(CRED_W - 1) {1'b0}}, mask[0]} +
            {{(CRED_W - 1) {1'b0}}, mask[1]} + {{(CRED_W - 1) {1'b0}}, mask[2]};
        wire [OFFSETS-1:0] reserved;
        wire [CRED_W-1:0] used_earlier;
        if (i == 0) begin : g_first
          assign reserved = taken;
          assign used_earlier = {CRED_W{1'b0}};
        end else begin : g_later
          assign reserved = g_cand[i-1].reserved | (needs[i-1] ? g_cand[i-1].mask : {OFFSETS{1'b0}});
          assign used_earlier = g_cand[i-1].used_earlier +
              (needs[i-1] ? g_cand[i-1].uses : {CRED_W{1'b0}});
        end
        assign ft_block[i*FT_BANKS+b] = (|(mask & reserved)) || (used_earlier + uses > credit);
      end
    end

    for (b = 0; b < LANES; b = b + 1) begin : g_sd_bank
      wire [ CRED_W-1:0] credit = sd_credit_left[b*CRED_W+:CRED_W];
      wire [OFFSETS-1:0] taken = sd_taken[b*OFFSETS+:OFFSETS];
      for (i = 0; i < V; i = i + 1) begin : g_cand
        wire [OFFSETS-1:0] mask = sd_mask[(i*LANES+b)*OFFSETS+:OFFSETS];
        wire [CRED_W-1:0] uses = {{(CRED_W - 1) {1'b0}}, mask[0]} +
            {{(CRED_W - 1) {1'b0}}, mask[1]} + {{(CRED_W - 1) {1'b0}}, mask[2]} +
            {{(CRED_W - 1) {1'b0}}, mask[3]};
        wire [OFFSETS-1:0] reserved;
        wire [CRED_W-1:0] used_earlier;
        if (i == 0) begin : g_first
          assign reserved = taken;
          assign used_earlier = {CRED_W{1'b0}};
        end else begin : g_later
          assign reserved = g_cand[i-1].reserved | (needs[i-1] ? g_cand[i-1].mask : {OFFSETS{1'b0}});
          assign used_earlier = g_cand[i-1].used_earlier +
              (needs[i-1] ? g_cand[i-1].uses : {CRED_W{1'b0}});
        end
        assign sd_block[i*LANES+b] = (|(mask & reserved)) || (used_earlier + uses > credit);
      end
    end
  endgenerate

  // the admitted results are a prefix of the candidates in strictly increasing lanes
  always @(*) begin : order_logic
    integer index;
    integer other;
    integer flip;
    reg [HELD_W-1:0] long_count;
    reg [HELD_W-1:0] longest_count;
    reg [LANE_W-1:0] lane;
    reg shares_ok;
    reg lane_ok;
    reg release_ok;
    reg hit;
    long_count = held_late;
    longest_count = {HELD_W{1'b0}};
    admit_count = {WANT_W{1'b0}};
    for (index = 0; index < V; index = index + 1) begin
      lane = cand_lane[index*LANE_W+:LANE_W];

      // engines busy two and three cycles on stay within the minimum share
      if (needs[index]) begin
        long_count = long_count + {{(HELD_W - 1) {1'b0}}, span[index*2]};
        longest_count = longest_count + {{(HELD_W - 1) {1'b0}}, span[index*2+1]};
      end
      shares_ok = (long_count <= MIN_SHARE) && (longest_count <= MIN_SHARE) &&
          (index[WANT_W-1:0] < alloc);

      lane_ok = 1'b1;
      if (index > 0) begin
        lane_ok = (lane > cand_lane[(index-1)*LANE_W+:LANE_W]);
      end
      release_ok = !release_valid[lane] || release_grant[lane];

      admitted[index] = cand_valid[index] && lane_ok && release_ok && !flush &&
          (!needs[index] ||
           (!(|ft_block[index*FT_BANKS+:FT_BANKS]) && !(|sd_block[index*LANES+:LANES]) && shares_ok));
      if (index > 0) begin
        admitted[index] = admitted[index] && admitted[index-1];
      end
      admit_count = admit_count + {{(WANT_W - 1) {1'b0}}, admitted[index]};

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
      applied[index] = admitted[index] && needs[index] && !hit;
    end
  end

endmodule
