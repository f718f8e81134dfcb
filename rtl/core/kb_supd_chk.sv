`include "kb_defs.vh"

// the checkers keep procedural models of the unit and update them in order each cycle, with
// int fields that index the model arrays
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

// one apply path: every write recomputed from the judged results and followed to its port
module kb_supd_chk #(
    parameter ROWS       = `KB_ROWS,
    parameter LANES      = `KB_LANES,
    parameter LANE_W     = `KB_LANE_W,
    parameter Q_W        = 5,
    parameter ADDR_W     = 8,
    parameter SD_CREDITS = `KB_SD_CREDITS,
    parameter FT_CREDITS = `KB_FT_CREDITS,
    parameter ENTRIES    = `KB_RESULT_ENTRIES,
    parameter FLIP_W     = 3,
    parameter ROOM_W     = 3,
    parameter ENTRY_W    = 48,
    parameter COUNT_W    = 6
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire [`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    input wire [          `KB_SET_SLOTS-1:0] win_active,
    input wire [             `KB_SLOT_W-1:0] win_forming,
    input wire [             `KB_SLOT_W-1:0] win_oldest,
    input wire [             `KB_SLOT_W-1:0] win_retire_slot,
    input wire [                `KB_ROW_W:0] win_retire_ng,
    input wire                               win_leave,

    input wire [          `KB_JUDGE-1:0] cand_valid_reg,
    input wire [  `KB_JUDGE*ENTRY_W-1:0] cand_entry_reg,
    input wire [   `KB_JUDGE*ADDR_W-1:0] cand_own_addr_reg,
    input wire [          `KB_JUDGE-1:0] judged,
    input wire [          `KB_JUDGE-1:0] applied,
    input wire [          `KB_JUDGE-1:0] in_window,
    input wire [        `KB_JUDGE*3-1:0] cross_exists,
    input wire [             FLIP_W-1:0] flip_credit,
    input wire [             FLIP_W-1:0] flip_spend,
    input wire                           flip_held,
    input wire [       LANES*ROOM_W-1:0] sd_held,
    input wire [`KB_FT_BANKS*ROOM_W-1:0] ft_held,

    input wire [       LANES-1:0] release_valid,
    input wire [LANES*ADDR_W-1:0] release_addr,
    input wire [       LANES-1:0] release_dirty,

    input wire [COUNT_W-1:0] entry_count,
    input wire               entry_write,
    input wire               entry_read,
    input wire               entry_holding,
    input wire [COUNT_W-1:0] credit_reg,
    input wire               issued,
    input wire               returned,
    input wire               credit_ok,
    input wire [  LANES-1:0] push_valid,

    input wire [                 LANES-1:0] sd_valid,
    input wire [          LANES*ADDR_W-1:0] sd_addr,
    input wire [       LANES*`KB_GEN_W-1:0] sd_gen,
    input wire [       LANES*`KB_SYN_W-1:0] sd_delta,
    input wire [                 LANES-1:0] sd_credit,
    input wire [          `KB_FT_BANKS-1:0] ft_valid,
    input wire [`KB_FT_BANKS*`KB_ROW_W-1:0] ft_row,
    input wire [`KB_FT_BANKS*`KB_ROW_W-1:0] ft_col,
    input wire [`KB_FT_BANKS*`KB_GEN_W-1:0] ft_gen,
    input wire [          `KB_FT_BANKS-1:0] ft_credit
);

  localparam V = `KB_JUDGE;
  localparam SLOTS = `KB_SET_SLOTS;
  localparam SLOT_W = `KB_SLOT_W;
  localparam GEN_W = `KB_GEN_W;
  localparam POS_W = `KB_POS_W;
  localparam ROW_W = `KB_ROW_W;
  localparam SYN_W = `KB_SYN_W;
  localparam FT_BANKS = `KB_FT_BANKS;
  localparam S_LAT = `KB_S_LAT;
  localparam RPL = 1 << Q_W;
  localparam E_LANE = 0;
  localparam E_Q = E_LANE + LANE_W;
  localparam E_SLOT = E_Q + Q_W;
  localparam E_GEN = E_SLOT + SLOT_W;
  localparam E_COUNT = E_GEN + GEN_W;
  localparam E_POS = E_COUNT + 2;

  // columns h(j) from the field itself, independent of kb_rom_h
  function automatic logic [31:0] column(int j);
    logic [9:0] value;
    logic [9:0] s1;
    logic [9:0] s3;
    logic [9:0] s5;
    value = 10'd1;
    s1 = 10'd1;
    s3 = 10'd1;
    s5 = 10'd1;
    for (int e = 1; e <= 5 * j; e++) begin
      value = {value[8:0], 1'b0} ^ (value[9] ? 10'h009 : 10'h000);
      if (e == j) s1 = value;
      if (e == 3 * j) s3 = value;
      if (e == 5 * j) s5 = value;
    end
    return {(j % 2 == 1), (j % 2 == 0), s5, s3, s1};
  endfunction

  logic [31:0] columns[1024];
  initial for (int j = 0; j < 1024; j++) columns[j] = column(j);

  // kb_supd judges against the window of the previous cycle
  logic [SLOTS*GEN_W-1:0] seen_gen;
  logic [      SLOTS-1:0] seen_active;
  logic [     SLOT_W-1:0] seen_forming;
  logic [     SLOT_W-1:0] seen_oldest;
  logic [     SLOT_W-1:0] seen_retire_slot;
  logic [        ROW_W:0] seen_retire_ng;
  logic                   seen_leave;
  logic                   seen_valid;

  always @(posedge clk) begin
    seen_valid <= rst_n;
    seen_gen <= win_gen;
    seen_active <= win_active;
    seen_forming <= win_forming;
    seen_oldest <= win_oldest;
    seen_retire_slot <= win_retire_slot;
    seen_retire_ng <= win_retire_ng;
    seen_leave <= win_leave;
  end

  typedef struct {
    int addr;
    int gen;
    logic [31:0] delta;
    longint due;
  } delta_t;

  typedef struct {
    int row;
    int col;
    int gen;
    longint due;
  } toggle_t;

  // validated writes not yet offered to kb_wmem, with the cycle of validation
  delta_t deltas[LANES][$];
  toggle_t toggles[FT_BANKS][$];
  int sd_out[LANES];
  int ft_out[FT_BANKS];
  longint cycle;

  // a bit of a block slot retired in the window of the cycle before
  function automatic bit retired(int block, int bit_row);
    int age;
    int retire_age;
    age = (block - int'(seen_oldest) + 7) % 6;
    retire_age = (int'(seen_retire_slot) - int'(seen_oldest) + 7) % 6;
    return age < retire_age || (age == retire_age && bit_row < int'(seen_retire_ng));
  endfunction

  // flip bank, retirement and crossing lane bank of the flip at position j of a result of a set
  // and row, with -1 for a crossing set out of the window
  function automatic void flip_targets(input int slot, input int row, input int j, output int bank,
                                       output int cross_lane, output bit gone);
    bit right;
    int block;
    int bit_row;
    int cross_slot;
    int leave_slot;
    right = j < ROWS;
    block = right ? slot : (slot + SLOTS - 1) % SLOTS;
    bit_row = right ? row : 2 * ROWS - 1 - j;
    bank = 4 * block + bit_row % 4;
    gone = retired(block, bit_row);
    cross_slot = (slot + SLOTS - 1) % SLOTS;
    leave_slot = (int'(seen_forming) + 1) % SLOTS;
    if (right) cross_lane = (ROWS - 1 - j) % LANES;
    else if (seen_active[cross_slot] && !(seen_leave && cross_slot == leave_slot))
      cross_lane = bit_row % LANES;
    else cross_lane = -1;
  endfunction

  // Row 5 of the review: a carrier loses credit only through its own results. The causes are a
  // candidate held by the carrier's flip credit, by the room of its own banks or by the lane
  // order behind the candidate before it, a return cycle with more results than one cycle
  // judges, and its own flush. The flip credit is the one effect of the other carriers that the
  // specification allows here. Each cause counts until the result queue has drained.
  logic cause_reg;
  wire  wide_entry = ($countones(push_valid) > V);

  // fired in the last cycle, for the cover points
  logic same_bit;
  logic cross_forming;
  logic cross_out;
  logic stale_discard;

  always @(posedge clk) begin
    same_bit = 0;
    cross_forming = 0;
    cross_out = 0;
    stale_discard = 0;
    if (!rst_n) begin
      cycle = 0;
      foreach (deltas[l]) deltas[l].delete();
      foreach (toggles[b]) toggles[b].delete();
      foreach (sd_out[l]) sd_out[l] = 0;
      foreach (ft_out[b]) ft_out[b] = 0;
      cause_reg <= 1'b0;
    end else begin
      int bits[V][3];
      int leave_slot;
      bit leave_full;
      int held;
      bit own_hold;
      leave_slot = (int'(seen_forming) + 1) % SLOTS;
      leave_full = seen_leave && seen_active[leave_slot];

      // The first candidate that the judgment holds must wait for the lane order, the flip credit
      // or the room of a bank. Room and credit are counted against the earlier candidates of the
      // cycle that need them. The change bits are not seen here, so an earlier discard in the
      // window counts as needing them.
      held = -1;
      own_hold = 0;
      for (int index = V - 1; index >= 0; index--)
      if (cand_valid_reg[index] && !judged[index]) held = index;
      if (seen_valid && !flush && held >= 0 && (held == 0 || judged[held-1])) begin
        int lane_load[LANES];
        int flip_load[FT_BANKS];
        bit lane_used[LANES];
        bit flip_used[FT_BANKS];
        int flips;
        bit needs;
        bit lane_wait;
        bit credit_wait;
        bit room_wait;
        foreach (lane_load[l]) begin
          lane_load[l] = 0;
          lane_used[l] = 0;
        end
        foreach (flip_load[b]) begin
          flip_load[b] = 0;
          flip_used[b] = 0;
        end
        flips = 0;
        needs = 0;
        for (int index = 0; index <= held; index++) begin
          logic [ENTRY_W-1:0] entry;
          int lane;
          int count;
          int slot;
          int gen;
          int row;
          int bank[3];
          int cross_lane[3];
          bit gone;
          bit wants;
          entry = cand_entry_reg[index*ENTRY_W+:ENTRY_W];
          lane = int'(entry[E_LANE+:LANE_W]);
          count = int'(entry[E_COUNT+:2]);
          slot = int'(entry[E_SLOT+:SLOT_W]);
          row = (int'(cand_own_addr_reg[index*ADDR_W+:ADDR_W]) % RPL) * LANES + lane;
          gen = int'(entry[E_GEN+:GEN_W]);
          wants = seen_active[slot] && int'(seen_gen[slot*GEN_W+:GEN_W]) == gen &&
              !(leave_full && slot == leave_slot);
          for (int flip = 0; flip < count; flip++) begin
            flip_targets(slot, row, int'(entry[E_POS+flip*POS_W+:POS_W]), bank[flip],
                         cross_lane[flip], gone);
            if (gone) wants = 0;
          end
          if (index == held) needs = wants;
          if (!(wants || (index < held && applied[index]))) continue;
          flips += count;
          lane_load[lane]++;
          if (index == held) lane_used[lane] = 1;
          for (int flip = 0; flip < count; flip++) begin
            flip_load[bank[flip]]++;
            if (index == held) flip_used[bank[flip]] = 1;
            if (cross_lane[flip] >= 0) begin
              lane_load[cross_lane[flip]]++;
              if (index == held) lane_used[cross_lane[flip]] = 1;
            end
          end
        end
        lane_wait = held > 0 && cand_entry_reg[held*ENTRY_W+E_LANE+:LANE_W] <=
            cand_entry_reg[(held-1)*ENTRY_W+E_LANE+:LANE_W];
        credit_wait = needs && flips > int'(flip_credit);
        room_wait = 0;
        for (int l = 0; l < LANES; l++) begin
          int room;
          room = SD_CREDITS - sd_out[l];
          if (room > `KB_WRITE_DEPTH) room = `KB_WRITE_DEPTH;
          room -= deltas[l].size();
          if (needs && lane_used[l] && lane_load[l] > room) room_wait = 1;
        end
        for (int b = 0; b < FT_BANKS; b++) begin
          int room;
          room = FT_CREDITS - ft_out[b];
          if (room > `KB_WRITE_DEPTH) room = `KB_WRITE_DEPTH;
          room -= toggles[b].size();
          if (needs && flip_used[b] && flip_load[b] > room) room_wait = 1;
        end
        own_hold = lane_wait || credit_wait || room_wait;
        assert (own_hold)
        else
          $error(
              "kb_supd: candidate %0d held with its lane order, flip credit and bank room to spare",
              held
          );
      end
      if (flush || own_hold || wide_entry) cause_reg <= 1'b1;
      else if (entry_count == 0 && !entry_holding && !(|cand_valid_reg)) cause_reg <= 1'b0;

      // credits: every write leaves with a credit, which kb_wmem returns once
      for (int l = 0; l < LANES; l++) begin
        sd_out[l] += int'(sd_valid[l]) - int'(sd_credit[l]);
        assert (sd_out[l] >= 0 && sd_out[l] <= SD_CREDITS)
        else
          $error(
              "kb_supd: lane bank %0d holds %0d writes for %0d credits", l, sd_out[l], SD_CREDITS
          );
      end
      for (int b = 0; b < FT_BANKS; b++) begin
        ft_out[b] += int'(ft_valid[b]) - int'(ft_credit[b]);
        assert (ft_out[b] >= 0 && ft_out[b] <= FT_CREDITS)
        else
          $error(
              "kb_supd: flip bank %0d holds %0d toggles for %0d credits", b, ft_out[b], FT_CREDITS
          );
      end

      // every validated write is held in the apply stage or a queue of this unit until it
      // leaves, the head included in the cycle it is offered
      for (int l = 0; l < LANES; l++)
      assert (flush || deltas[l].size() == int'(sd_held[l*ROOM_W+:ROOM_W]))
      else
        $error(
            "kb_supd: lane bank %0d holds %0d writes, %0d validated",
            l,
            sd_held[l*ROOM_W+:ROOM_W],
            deltas[l].size()
        );
      for (int b = 0; b < FT_BANKS; b++)
      assert (flush || toggles[b].size() == int'(ft_held[b*ROOM_W+:ROOM_W]))
      else
        $error(
            "kb_supd: flip bank %0d holds %0d toggles, %0d validated",
            b,
            ft_held[b*ROOM_W+:ROOM_W],
            toggles[b].size()
        );

      // writes offered now: each one validated by this carrier, within S_LAT
      for (int l = 0; l < LANES; l++) begin
        if (!sd_valid[l]) continue;
        begin
          int addr;
          int gen;
          logic [31:0] delta;
          int found;
          addr  = int'(sd_addr[l*ADDR_W+:ADDR_W]);
          gen   = int'(sd_gen[l*GEN_W+:GEN_W]);
          delta = sd_delta[l*SYN_W+:SYN_W];
          found = -1;
          foreach (deltas[l][e])
          if (found < 0 && deltas[l][e].addr == addr && deltas[l][e].gen == gen &&
              deltas[l][e].delta == delta)
            found = e;
          assert (found >= 0)
          else
            $error(
                "kb_supd: lane %0d delta %08x to address %0d that no judged result sent",
                l,
                delta,
                addr
            );
          if (found >= 0) begin
            assert (cycle - deltas[l][found].due <= S_LAT)
            else
              $error(
                  "kb_supd: lane %0d delta offered %0d cycles after validation",
                  l,
                  cycle - deltas[l][found].due
              );
            deltas[l].delete(found);
          end
        end
      end
      for (int b = 0; b < FT_BANKS; b++) begin
        if (!ft_valid[b]) continue;
        begin
          int row;
          int col;
          int gen;
          int found;
          row   = int'(ft_row[b*ROW_W+:ROW_W]);
          col   = int'(ft_col[b*ROW_W+:ROW_W]);
          gen   = int'(ft_gen[b*GEN_W+:GEN_W]);
          found = -1;
          foreach (toggles[b][e])
          if (found < 0 && toggles[b][e].row == row && toggles[b][e].col == col &&
              toggles[b][e].gen == gen)
            found = e;
          assert (found >= 0)
          else
            $error(
                "kb_supd: flip bank %0d toggle row %0d col %0d that no judged result sent",
                b,
                row,
                col
            );
          if (found >= 0) begin
            assert (cycle - toggles[b][found].due <= S_LAT)
            else
              $error(
                  "kb_supd: flip bank %0d toggle offered %0d cycles after validation",
                  b,
                  cycle - toggles[b][found].due
              );
            toggles[b].delete(found);
          end
        end
      end

      if (flush) begin
        foreach (deltas[l]) deltas[l].delete();
        foreach (toggles[b]) toggles[b].delete();
      end

      // and leaves within S_LAT
      for (int l = 0; l < LANES; l++)
      foreach (deltas[l][e])
      assert (cycle - deltas[l][e].due < S_LAT)
      else $error("kb_supd: lane bank %0d delta overdue", l);
      for (int b = 0; b < FT_BANKS; b++)
      foreach (toggles[b][e])
      assert (cycle - toggles[b][e].due < S_LAT)
      else $error("kb_supd: flip bank %0d toggle overdue", b);

      // the writes of each result applied now, recomputed from its positions
      for (int index = 0; index < V; index++) begin
        logic [ENTRY_W-1:0] entry;
        int lane;
        int addr;
        int count;
        int slot;
        int gen;
        int row;
        logic [31:0] own;
        entry = cand_entry_reg[index*ENTRY_W+:ENTRY_W];
        lane  = int'(entry[E_LANE+:LANE_W]);
        addr  = int'(cand_own_addr_reg[index*ADDR_W+:ADDR_W]);
        count = int'(entry[E_COUNT+:2]);
        slot  = int'(entry[E_SLOT+:SLOT_W]);
        gen   = int'(entry[E_GEN+:GEN_W]);
        row   = (addr % RPL) * LANES + lane;
        for (int flip = 0; flip < 3; flip++) bits[index][flip] = -1;

        // the set of a judged result counts as in the window from the window of the cycle before
        if (judged[index] && seen_valid) begin
          bit expected;
          expected = seen_active[slot] && int'(seen_gen[slot*GEN_W+:GEN_W]) == gen &&
              !(leave_full && slot == leave_slot);
          assert (in_window[index] == expected)
          else
            $error(
                "kb_supd: result %0d of slot %0d judged %0s the window",
                index,
                slot,
                in_window[index] ? "in" : "out of"
            );
        end
        if (judged[index] && !applied[index] && in_window[index]) stale_discard = 1;
        if (!applied[index]) continue;
        own = 0;
        for (int flip = 0; flip < count; flip++) begin
          int j;
          bit right;
          int block;
          int bit_row;
          int bit_col;
          int block_gen;
          int cross_slot;
          int cross_row;
          int cross_pos;
          bit crossing;
          j = int'(entry[E_POS+flip*POS_W+:POS_W]);
          right = j < ROWS;
          block = right ? slot : (slot + SLOTS - 1) % SLOTS;
          bit_row = right ? row : 2 * ROWS - 1 - j;
          bit_col = right ? ROWS - 1 - j : row;
          own ^= columns[j];

          // no flip of a retired position
          assert (!retired(block, bit_row))
          else
            $error(
                "kb_supd: flip at block slot %0d row %0d, retiring slot %0d below row %0d",
                block,
                bit_row,
                seen_retire_slot,
                seen_retire_ng
            );

          block_gen = int'(seen_gen[block*GEN_W+:GEN_W]);
          if (block == int'(seen_forming))
            block_gen = (block_gen + (1 << GEN_W) - 1) % (1 << GEN_W);
          toggles[4*block+bit_row%4].push_back('{bit_row, bit_col, block_gen, cycle});
          bits[index][flip] = (block * ROWS + bit_row) * ROWS + bit_col;

          // the crossing codeword through the same bit
          cross_slot = right ? (slot + 1) % SLOTS : (slot + SLOTS - 1) % SLOTS;
          cross_row = right ? bit_col : bit_row;
          cross_pos = right ? 2 * ROWS - 1 - row : ROWS - 1 - row;
          crossing = right || (seen_active[cross_slot] && !(leave_full && cross_slot == leave_slot));
          assert (crossing == cross_exists[index*3+flip])
          else
            $error(
                "kb_supd: crossing of flip %0d of result %0d is %0d, expected %0d",
                flip,
                index,
                cross_exists[index*3+flip],
                crossing
            );
          if (right && cross_slot == int'(seen_forming)) cross_forming = 1;
          if (!crossing) cross_out = 1;
          if (crossing)
            deltas[cross_row%LANES].push_back('{cross_slot * RPL + cross_row / LANES,
                                              int'(seen_gen[cross_slot*GEN_W+:GEN_W]),
                                              columns[cross_pos], cycle});
        end
        deltas[lane].push_back('{addr, gen, own, cycle});
      end

      // two results judged together that correct one bit
      for (int a = 0; a < V; a++)
      for (int k = a + 1; k < V; k++) begin
        logic [ENTRY_W-1:0] first;
        logic [ENTRY_W-1:0] second;
        if (!judged[a] || !judged[k] || !cand_valid_reg[a] || !cand_valid_reg[k]) continue;
        first  = cand_entry_reg[a*ENTRY_W+:ENTRY_W];
        second = cand_entry_reg[k*ENTRY_W+:ENTRY_W];
        for (int f = 0; f < int'(first[E_COUNT+:2]); f++)
        for (int g = 0; g < int'(second[E_COUNT+:2]); g++) begin
          int ja;
          int jk;
          int sa;
          int sk;
          int ra;
          int rk;
          ja = int'(first[E_POS+f*POS_W+:POS_W]);
          jk = int'(second[E_POS+g*POS_W+:POS_W]);
          sa = int'(first[E_SLOT+:SLOT_W]);
          sk = int'(second[E_SLOT+:SLOT_W]);
          ra = (int'(cand_own_addr_reg[a*ADDR_W+:ADDR_W]) % RPL) * LANES + int'(first[E_LANE+:LANE_W]);
          rk = (int'(cand_own_addr_reg[k*ADDR_W+:ADDR_W]) % RPL) * LANES + int'(second[E_LANE+:LANE_W]);
          if (ja < ROWS && jk >= ROWS && sk == (sa + 1) % SLOTS && 2 * ROWS - 1 - jk == ra &&
              ROWS - 1 - ja == rk)
            same_bit = 1;
          if (jk < ROWS && ja >= ROWS && sa == (sk + 1) % SLOTS && 2 * ROWS - 1 - ja == rk &&
              ROWS - 1 - jk == ra)
            same_bit = 1;
        end
      end

      // an applied result flips each bit once
      for (int a = 0; a < V; a++)
      for (int k = 0; k < V; k++)
      for (int f = 0; f < 3; f++)
      for (int g = 0; g < 3; g++)
      if ((a != k || f != g) && bits[a][f] >= 0)
        assert (bits[a][f] != bits[k][g])
        else $error("kb_supd: bit %0d flipped twice in one cycle", bits[a][f]);

      cycle++;
    end
  end

  // the judged results are a prefix of the candidates, and applied ones are judged
  assert property (@(posedge clk) disable iff (!rst_n) (applied & ~judged) == '0);
  for (genvar i = 1; i < V; i++) begin : g_prefix
    assert property (@(posedge clk) disable iff (!rst_n) judged[i] |-> judged[i-1]);
  end

  // the flip credit covers what is spent and never passes the bank
  assert property (@(posedge clk) disable iff (!rst_n) flip_spend <= flip_credit);
  assert property (@(posedge clk) disable iff (!rst_n) flip_credit <= `KB_FLIP_BANK);

  // a head held by the flip credit is admitted within two cycles, whatever the other
  // carriers do
  assert property (@(posedge clk) disable iff (!rst_n || flush) flip_held [* 2] |=> !flip_held);

  // room in a bank never goes negative: what is held fits the queue and the credits
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        sd_held[l*ROOM_W+:ROOM_W] <= `KB_WRITE_DEPTH);
  end
  for (genvar b = 0; b < FT_BANKS; b++) begin : g_flip
    assert property (@(posedge clk) disable iff (!rst_n)
        ft_held[b*ROOM_W+:ROOM_W] <= `KB_WRITE_DEPTH);
  end

  // A carrier's judging never waits on another carrier. Every result judged in a cycle leaves
  // on the carrier's own port of its lane in the next cycle, with its codeword and its dirty
  // mark, and nothing else leaves there. The record is kept in registered copies compared under
  // |->, because a sampled-value function on a wire of a generate loop reads the first
  // iteration in Verilator.
  logic [       LANES-1:0] judged_lane_reg;
  logic [LANES*ADDR_W-1:0] judged_addr_reg;
  logic [       LANES-1:0] judged_dirty_reg;
  logic [       LANES-1:0] judged_twice_reg;

  always @(posedge clk) begin : judged_record
    logic [LANES-1:0] lanes;
    logic [LANES-1:0] twice;
    lanes = '0;
    twice = '0;
    for (int index = 0; index < V; index++) begin
      int lane;
      lane = int'(cand_entry_reg[index*ENTRY_W+E_LANE+:LANE_W]);
      if (!judged[index]) continue;
      if (lanes[lane]) twice[lane] = 1'b1;
      lanes[lane] = 1'b1;
      judged_addr_reg[lane*ADDR_W+:ADDR_W] <= cand_own_addr_reg[index*ADDR_W+:ADDR_W];
      judged_dirty_reg[lane] <= !applied[index] && in_window[index];
    end
    judged_lane_reg  <= rst_n ? lanes : '0;
    judged_twice_reg <= rst_n ? twice : '0;
  end

  a_release_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid == (judged_lane_reg & {LANES{!flush}}));
  a_release_one_per_lane :
  assert property (@(posedge clk) disable iff (!rst_n) judged_twice_reg == '0);
  for (genvar l = 0; l < LANES; l++) begin : g_release
    a_release_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[l] |-> release_addr[l*ADDR_W+:ADDR_W] == judged_addr_reg[l*ADDR_W+:ADDR_W]
            && release_dirty[l] == judged_dirty_reg[l]);
  end

  // row 25 of the review: one result credit is one entry of the result RAM, so the credits, the
  // entries in the RAM and the issue cycles whose results have not returned always add up to the
  // depth, and no entry is written to a full RAM. The occupancy and the issue cycles in flight
  // are counted here from the strobes.
  int occupancy;
  int outstanding;

  always @(posedge clk) begin
    if (!rst_n) begin
      occupancy   = 0;
      outstanding = 0;
    end else begin
      assert (int'(credit_reg) + occupancy + outstanding == ENTRIES)
      else
        $error(
            "kb_supd: %0d result credits, %0d entries in the RAM and %0d issue cycles in flight for a depth of %0d",
            credit_reg,
            occupancy,
            outstanding,
            ENTRIES
        );
      assert (int'(entry_count) == occupancy)
      else $error("kb_supd: result RAM counts %0d entries, %0d written", entry_count, occupancy);
      assert (!entry_write || occupancy < ENTRIES)
      else $error("kb_supd: result entry written to a full RAM");
      assert (!entry_read || occupancy > 0)
      else $error("kb_supd: result entry read from an empty RAM");
      assert (credit_ok || cause_reg || flush || outstanding + 2 > ENTRIES)
      else $error("kb_supd: credit_ok low without a cause of the carrier's own");
      occupancy   = flush ? 0 : occupancy + int'(entry_write) - int'(entry_read);
      outstanding = outstanding + int'(issued) - int'(returned);
      assert (outstanding >= 0)
      else $error("kb_supd: return cycle without an issue cycle in flight");
    end
  end

  // cover points
  cov_flip_credit_hold :
  cover property (@(posedge clk) disable iff (!rst_n) flip_held);
  cov_stale_discard :
  cover property (@(posedge clk) disable iff (!rst_n) stale_discard);
  cov_cross_forming :
  cover property (@(posedge clk) disable iff (!rst_n) cross_forming);
  cov_cross_out :
  cover property (@(posedge clk) disable iff (!rst_n) cross_out);
  cov_same_bit :
  cover property (@(posedge clk) disable iff (!rst_n) same_bit);
  cov_flush_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      flush && (entry_count != 0 || entry_holding || (|cand_valid_reg) || outstanding != 0));
  cov_multi_validate :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(applied) >= 3);

endmodule

// in-flight codewords across the release ports of every carrier
/* verilator lint_off DECLFILENAME */
module kb_supd_top_chk #(
    parameter CARRIERS  = `KB_CARRIERS,
    parameter LANES     = `KB_LANES,
    parameter CARRIER_W = 1,
    parameter ADDR_W    = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [CARRIERS-1:0] flush,

    input wire [          LANES-1:0] iss_valid,
    input wire [LANES*CARRIER_W-1:0] iss_carrier,
    input wire [   LANES*ADDR_W-1:0] iss_addr,

    input wire [          LANES-1:0] rel_valid,
    input wire [LANES*CARRIER_W-1:0] rel_carrier,
    input wire [   LANES*ADDR_W-1:0] rel_addr,

    input wire [       CARRIERS*LANES-1:0] judged_rel_valid,
    input wire [CARRIERS*LANES*ADDR_W-1:0] judged_rel_addr
);

  // one decode of a codeword at a time, and one release per decode
  bit in_flight[CARRIERS][LANES][1<<ADDR_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (in_flight[c, l, a]) in_flight[c][l][a] = 0;
    end else begin
      for (int port = 0; port <= CARRIERS; port++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int c;
          int a;
          if (port == 0) begin
            if (!rel_valid[lane]) continue;
            c = int'(rel_carrier[lane*CARRIER_W+:CARRIER_W]);
            a = int'(rel_addr[lane*ADDR_W+:ADDR_W]);
          end else begin
            c = port - 1;
            if (!judged_rel_valid[c*LANES+lane]) continue;
            a = int'(judged_rel_addr[(c*LANES+lane)*ADDR_W+:ADDR_W]);
          end
          assert (in_flight[c][lane][a])
          else
            $error(
                "kb_supd: release of carrier %0d lane %0d address %0d that is not in flight",
                c,
                lane,
                a
            );
          in_flight[c][lane][a] = 0;
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        int c;
        int a;
        if (!iss_valid[lane]) continue;
        c = int'(iss_carrier[lane*CARRIER_W+:CARRIER_W]);
        a = int'(iss_addr[lane*ADDR_W+:ADDR_W]);
        assert (!in_flight[c][lane][a])
        else $error("kb_supd: carrier %0d lane %0d address %0d issued while in flight", c, lane, a);
        in_flight[c][lane][a] = 1;
      end
      for (int c = 0; c < CARRIERS; c++)
      if (flush[c]) foreach (in_flight[c][l, a]) in_flight[c][l][a] = 0;
    end
  end

endmodule

bind kb_supd kb_supd_top_chk #(
    .CARRIERS (CARRIERS),
    .LANES    (LANES),
    .CARRIER_W(CARRIER_W),
    .ADDR_W   (ADDR_W)
) u_kb_supd_top_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .iss_valid       (iss_valid),
    .iss_carrier     (iss_carrier),
    .iss_addr        (iss_addr),
    .rel_valid       (rel_valid),
    .rel_carrier     (rel_carrier),
    .rel_addr        (rel_addr),
    .judged_rel_valid(judged_rel_valid),
    .judged_rel_addr (judged_rel_addr)
);

bind kb_supd_carrier kb_supd_chk #(
    .ROWS      (ROWS),
    .LANES     (LANES),
    .LANE_W    (LANE_W),
    .Q_W       (Q_W),
    .ADDR_W    (ADDR_W),
    .SD_CREDITS(SD_CREDITS),
    .FT_CREDITS(FT_CREDITS),
    .ENTRIES   (ENTRIES),
    .FLIP_W    (FLIP_W),
    .ROOM_W    (ROOM_W),
    .ENTRY_W   (ENTRY_W),
    .COUNT_W   (ENTRY_COUNT_W)
) u_kb_supd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .win_gen          (win_gen),
    .win_active       (win_active),
    .win_forming      (win_forming),
    .win_oldest       (win_oldest),
    .win_retire_slot  (win_retire_slot),
    .win_retire_ng    (win_retire_ng),
    .win_leave        (win_leave),
    .cand_valid_reg   (cand_valid_reg),
    .cand_entry_reg   (cand_entry_reg),
    .cand_own_addr_reg(cand_own_addr_reg),
    .judged           (judged),
    .applied          (applied),
    .in_window        (in_window),
    .cross_exists     (cross_exists),
    .flip_credit      (flip_credit),
    .flip_spend       (flip_spend),
    .flip_held        (flip_held),
    .sd_held          (sd_held),
    .ft_held          (ft_held),
    .release_valid    (release_valid),
    .release_addr     (release_addr),
    .release_dirty    (release_dirty),
    .entry_count      (entry_count),
    .entry_write      (entry_write),
    .entry_read       (entry_read),
    .entry_holding    (entry_holding),
    .credit_reg       (credit_reg),
    .issued           (issued),
    .returned         (returned),
    .credit_ok        (credit_ok),
    .push_valid       (push_valid),
    .sd_valid         (sd_valid),
    .sd_addr          (sd_addr),
    .sd_gen           (sd_gen),
    .sd_delta         (sd_delta),
    .sd_credit        (sd_credit),
    .ft_valid         (ft_valid),
    .ft_row           (ft_row),
    .ft_col           (ft_col),
    .ft_gen           (ft_gen),
    .ft_credit        (ft_credit)
);

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
