`include "kb_defs.vh"

module kb_wmem_chk #(
    parameter int ROWS       = `KB_ROWS,
    parameter int LANES      = `KB_LANES,
    parameter int GUARD      = `KB_GUARD_CYCLES,
    parameter int SD_CREDITS = `KB_SD_CREDITS,
    parameter int FT_CREDITS = `KB_FT_CREDITS,
    parameter int ADDR_W     = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                 row_valid,
    input logic                 row_ready,
    input logic [`KB_ROW_W-1:0] row_index,
    input logic                 row_block0,

    input logic                  ret_valid,
    input logic [`KB_SLOT_W-1:0] ret_slot,
    input logic [ `KB_ROW_W-1:0] ret_row,

    input logic                  guard_valid,
    input logic [`KB_SLOT_W-1:0] guard_slot,
    input logic [ `KB_ROW_W-1:0] guard_row,

    input logic                  syn_valid,
    input logic [ `KB_ROW_W-1:0] syn_row,
    input logic [`KB_SLOT_W-1:0] syn_slot,
    input logic [ `KB_GEN_W-1:0] syn_gen,
    input logic [ `KB_SYN_W-1:0] syn_delta,

    input logic [          LANES-1:0] sd_valid,
    input logic [   LANES*ADDR_W-1:0] sd_addr,
    input logic [LANES*`KB_GEN_W-1:0] sd_gen,
    input logic [LANES*`KB_SYN_W-1:0] sd_delta,
    input logic [          LANES-1:0] sd_credit,

    input logic [          `KB_BLOCK_SLOTS*4-1:0] ft_valid,
    input logic [`KB_BLOCK_SLOTS*4*`KB_ROW_W-1:0] ft_row,
    input logic [`KB_BLOCK_SLOTS*4*`KB_ROW_W-1:0] ft_col,
    input logic [`KB_BLOCK_SLOTS*4*`KB_GEN_W-1:0] ft_gen,
    input logic [          `KB_BLOCK_SLOTS*4-1:0] ft_credit,

    input logic [          LANES-1:0] rd_valid,
    input logic [   LANES*ADDR_W-1:0] rd_addr,
    input logic [LANES*`KB_SYN_W-1:0] rd_data,

    input logic [       LANES-1:0] wr_valid,
    input logic [LANES*ADDR_W-1:0] wr_addr,

    input logic [            `KB_EPOCH_W-1:0] win_epoch,
    input logic [`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    input logic [          `KB_SET_SLOTS-1:0] win_active,
    input logic [             `KB_SLOT_W-1:0] win_forming,
    input logic [             `KB_SLOT_W-1:0] win_oldest,
    input logic [             `KB_SLOT_W-1:0] win_retire_slot,
    input logic [                `KB_ROW_W:0] win_retire_ng,
    input logic                               win_leave,
    input logic                               win_clearing,

    input logic                                              row_move,
    input logic [                            `KB_SLOT_W-1:0] row_slot,
    input logic [                               2*LANES-1:0] delta_written,
    input logic [                               3*LANES-1:0] delta_dropped,
    input logic [                                 LANES-1:0] bank_idle,
    input logic [                     `KB_BLOCK_SLOTS*4-1:0] toggle_write,
    input logic [`KB_BLOCK_SLOTS*4*($clog2((ROWS+3)/4))-1:0] toggle_addr,
    input logic [                   2*`KB_BLOCK_SLOTS*4-1:0] toggle_written,
    input logic [                   2*`KB_BLOCK_SLOTS*4-1:0] toggle_stale,
    input logic [                   2*`KB_BLOCK_SLOTS*4-1:0] toggle_flushed
);

  localparam int SLOTS = `KB_SET_SLOTS;
  localparam int SLOT_W = `KB_SLOT_W;
  localparam int ROW_W = `KB_ROW_W;
  localparam int SYN_W = `KB_SYN_W;
  localparam int GEN_W = `KB_GEN_W;
  localparam int FLIP_BANKS = `KB_BLOCK_SLOTS * 4;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int Q_W = $clog2((ROWS + LANES - 1) / LANES);
  localparam int DEPTH = SLOTS << Q_W;
  localparam int BANK_ADDR_W = $clog2((ROWS + 3) / 4);
  localparam int RD_LAT = 2;
  localparam int L_FT = 2 * FT_CREDITS + 1 + FT_CREDITS % 2;
  localparam int CLEARS = SLOTS << Q_W;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic addr_in_range(input logic [ADDR_W-1:0] addr, input int bank_lane);
    int slot;
    int row;
    slot = int'(addr) >> Q_W;
    row  = (int'(addr) & ((1 << Q_W) - 1)) * LANES + bank_lane;
    return (slot < SLOTS) && (row < ROWS);
  endfunction

  function automatic logic [SLOTS-1:0] window_of(input logic [SLOTS-1:0] active,
                                                 input logic [SLOT_W-1:0] forming);
    return active | (SLOTS'(1) << forming);
  endfunction

  // configuration
  initial begin
    assert (ADDR_W == SLOT_W + Q_W)
    else $error("ADDR_W must be SLOT_W + Q_W");
    assert ((LANES & (LANES - 1)) == 0)
    else $error("LANES must be a power of two");
    assert (L_FT <= `KB_L_FT)
    else $error("FT_CREDITS %0d gives L_FT %0d, beyond the guard budget of %0d", FT_CREDITS, L_FT, `KB_L_FT);
    assert (SD_CREDITS >= 5 && FT_CREDITS >= 5)
    else $error("a bank needs five credits to take a kb_supd write in every cycle");
  end

  // address ranges
  assert property (row_valid |-> int'(row_index) < ROWS);
  assert property (ret_valid |-> (int'(ret_slot) < SLOTS) && (int'(ret_row) < ROWS));
  assert property (syn_valid |-> (int'(syn_slot) < SLOTS) && (int'(syn_row) < ROWS));
  assert property (int'(win_forming) < SLOTS && int'(win_oldest) < SLOTS);

  // clear
  assert property (win_clearing |-> !row_ready);
  int clear_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      clear_cycles <= 0;
    end else if (win_clearing) begin
      clear_cycles <= clear_cycles + 1;
    end
  end

  assert property (win_clearing |-> clear_cycles < CLEARS);
  assert property (!win_clearing && !$past(flush) |-> clear_cycles == CLEARS);
  assert property (flush |=> win_clearing && (win_active == '0));
  assert property (flush |=> win_epoch == $past(win_epoch) + 1'b1);

  // activation
  assert property (win_leave |=> win_active[$past(win_forming)]);
  assert property (win_leave |=> win_forming == (($past(
      win_forming
  ) == SLOT_W'(SLOTS - 1)) ? '0 : $past(
      win_forming
  ) + 1'b1));
  assert property (!win_active[win_forming]);
  assert property ($countones(win_active) <= SLOTS - 1);
  assert property (!win_leave && !flush |=> $stable(win_active) && $stable(win_forming));

  // lane banks
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane++) begin : g_lane
      wire [ADDR_W-1:0] sd_addr_lane = sd_addr[lane*ADDR_W+:ADDR_W];
      wire [ADDR_W-1:0] rd_addr_lane = rd_addr[lane*ADDR_W+:ADDR_W];
      wire [ADDR_W-1:0] wr_addr_lane = wr_addr[lane*ADDR_W+:ADDR_W];
      wire              syn_here = syn_valid && (syn_row[LANE_W-1:0] == LANE_W'(lane));
      int               credits;
      int               inflight;
      int               inflight_next;

      assert property (sd_valid[lane] |-> addr_in_range(sd_addr_lane, lane));
      assert property (rd_valid[lane] |-> addr_in_range(rd_addr_lane, lane));
      assert property (wr_valid[lane] |-> addr_in_range(wr_addr_lane, lane));

      // credits held by kb_supd never go negative or above the start
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          credits <= SD_CREDITS;
        end else begin
          credits <= credits - int'(sd_valid[lane]) + int'(sd_credit[lane]);
          assert (credits + int'(sd_credit[lane]) >= int'(sd_valid[lane]))
          else $error("lane %0d: delta sent without a credit", lane);
          assert (credits - int'(sd_valid[lane]) + int'(sd_credit[lane]) <= SD_CREDITS)
          else $error("lane %0d: credit returned twice", lane);
        end
      end

      // every accepted delta is written or dropped
      always_comb begin
        inflight_next = inflight + int'(sd_valid[lane]) + int'(syn_here) -
            int'(delta_written[2*lane+:2]) - int'(delta_dropped[3*lane+:3]);
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          inflight <= 0;
        end else begin
          inflight <= inflight_next;
          assert (inflight_next >= 0)
          else $error("lane %0d: delta finished twice", lane);
          assert (inflight_next <= SD_CREDITS + 2)
          else $error("lane %0d: too many deltas in flight", lane);
          assert (!bank_idle[lane] || inflight == 0)
          else $error("lane %0d: delta lost", lane);
        end
      end
    end
  endgenerate

  // issue reads return every accepted delta exactly RD_LAT cycles later
  logic [SYN_W-1:0] shadow[LANES][DEPTH];
  logic [SYN_W-1:0] expect_data[RD_LAT][LANES];
  logic [LANES-1:0] expect_valid[RD_LAT];
  logic [SLOTS-1:0] window;
  logic [SLOT_W-1:0] leave_slot;

  assign window = window_of(win_active, win_forming);
  assign leave_slot = (win_forming == SLOT_W'(SLOTS - 1)) ? '0 : win_forming + 1'b1;

  function automatic logic delta_current(input logic [SLOT_W-1:0] slot,
                                         input logic [GEN_W-1:0] gen);
    return !win_clearing && !flush && window[slot] && (gen == win_gen[slot*GEN_W+:GEN_W]);
  endfunction

  always_ff @(posedge clk) begin
    logic [SYN_W-1:0] value;
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] syn_entry;
    logic syn_current;
    logic sd_current;
    if (!rst_n) begin
      for (int lane_index = 0; lane_index < LANES; lane_index++) begin
        for (int entry = 0; entry < DEPTH; entry++) begin
          shadow[lane_index][entry] <= '0;
        end
      end
      for (int stage = 0; stage < RD_LAT; stage++) begin
        expect_valid[stage] <= '0;
      end
    end else begin
      syn_entry   = {syn_slot, Q_W'(syn_row >> LANE_W)};
      syn_current = syn_valid && delta_current(syn_slot, syn_gen);

      // compare the read made RD_LAT cycles ago
      for (int lane_index = 0; lane_index < LANES; lane_index++) begin
        if (expect_valid[RD_LAT-1][lane_index]) begin
          assert (rd_data[lane_index*SYN_W+:SYN_W] == expect_data[RD_LAT-1][lane_index])
          else
            $error(
                "lane %0d: issue read returned %h, expected %h",
                lane_index,
                rd_data[lane_index*SYN_W+:SYN_W],
                expect_data[RD_LAT-1][lane_index]
            );
        end
      end
      for (int stage = 1; stage < RD_LAT; stage++) begin
        expect_data[stage]  <= expect_data[stage-1];
        expect_valid[stage] <= expect_valid[stage-1];
      end

      for (int lane_index = 0; lane_index < LANES; lane_index++) begin
        // accepted deltas
        addr = sd_addr[lane_index*ADDR_W+:ADDR_W];
        sd_current = sd_valid[lane_index] &&
            delta_current(addr[ADDR_W-1:Q_W], sd_gen[lane_index*GEN_W+:GEN_W]);
        if (syn_current && (syn_row[LANE_W-1:0] == LANE_W'(lane_index))) begin
          if (sd_current && (addr == syn_entry)) begin
            shadow[lane_index][addr] <= shadow[lane_index][addr] ^ syn_delta ^
                sd_delta[lane_index*SYN_W+:SYN_W];
          end else begin
            shadow[lane_index][syn_entry] <= shadow[lane_index][syn_entry] ^ syn_delta;
            if (sd_current) begin
              shadow[lane_index][addr] <= shadow[lane_index][addr] ^ sd_delta[lane_index*SYN_W+:SYN_W];
            end
          end
        end else if (sd_current) begin
          shadow[lane_index][addr] <= shadow[lane_index][addr] ^ sd_delta[lane_index*SYN_W+:SYN_W];
        end

        // reads see the deltas accepted in the same cycle
        addr  = rd_addr[lane_index*ADDR_W+:ADDR_W];
        value = shadow[lane_index][addr];
        if (sd_current && (sd_addr[lane_index*ADDR_W+:ADDR_W] == addr)) begin
          value = value ^ sd_delta[lane_index*SYN_W+:SYN_W];
        end
        if (syn_current && (syn_row[LANE_W-1:0] == LANE_W'(lane_index)) && (syn_entry == addr)) begin
          value = value ^ syn_delta;
        end
        expect_data[0][lane_index] <= value;
        expect_valid[0][lane_index] <= rd_valid[lane_index] && addr_in_range(
            addr, lane_index
        ) && win_active[addr[ADDR_W-1:Q_W]] && !win_clearing && !flush && !win_leave;
      end

      // a slot that starts forming reads as zero
      if (flush) begin
        for (int lane_index = 0; lane_index < LANES; lane_index++) begin
          for (int entry = 0; entry < DEPTH; entry++) begin
            shadow[lane_index][entry] <= '0;
          end
        end
      end else if (win_leave) begin
        for (int lane_index = 0; lane_index < LANES; lane_index++) begin
          for (int entry = 0; entry < (1 << Q_W); entry++) begin
            shadow[lane_index][{leave_slot, Q_W'(entry)}] <= '0;
          end
        end
      end
    end
  end

  // toggles never reach a retired row or a row of the arriving block
  int cycle;
  int read_count[SLOTS];
  int arrived[SLOTS];
  logic [SLOTS-1:0] arriving;
  int read_now[SLOTS];
  int arrived_now[SLOTS];
  logic [SLOTS-1:0] arriving_now;
  int latency_max[FLIP_BANKS];
  logic later_block;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      read_now[slot] = read_count[slot];
      arrived_now[slot] = arrived[slot];
      arriving_now[slot] = arriving[slot];
      if (ret_valid && (ret_slot == SLOT_W'(slot))) begin
        read_now[slot] = int'(ret_row) + 1;
      end
      if (row_move && (row_slot == SLOT_W'(slot))) begin
        arrived_now[slot]  = int'(row_index) + 1;
        arriving_now[slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      arriving <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        read_count[slot] <= 0;
        arrived[slot] <= 0;
      end
    end else begin
      cycle <= cycle + 1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        read_count[slot] <= read_now[slot];
        arrived[slot] <= arrived_now[slot];
        arriving[slot] <= arriving_now[slot];
        if (row_move && (row_slot == SLOT_W'(slot)) && (row_index == ROW_W'(ROWS - 1))) begin
          arriving[slot] <= 1'b0;
        end
        if (win_leave && (win_forming == SLOT_W'(slot))) begin
          read_count[slot] <= 0;
        end
        if (flush) begin
          read_count[slot] <= 0;
          arriving[slot]   <= 1'b0;
        end
      end
    end
  end

  // block 0 rows only before any later block
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      later_block <= 1'b0;
    end else if (row_move && !row_block0) begin
      later_block <= 1'b1;
    end
  end

  assert property (row_move && row_block0 |-> !later_block);

  // guard block and its rows, one cycle after each guard strobe
  assert property (flush |=> win_retire_slot == '0 && win_retire_ng == '0);
  assert property (guard_valid && !flush && int'(guard_row) < ROWS - 1 |=> win_retire_slot == $past(
      guard_slot
  ) && int'(win_retire_ng) == int'($past(
      guard_row
  )) + 1);
  assert property (guard_valid && !flush && int'(guard_row) == ROWS - 1 |=>
                   win_retire_ng == '0 && win_retire_slot == (($past(
      guard_slot
  ) == SLOT_W'(SLOTS - 1)) ? '0 : $past(
      guard_slot
  ) + 1'b1));
  assert property (!guard_valid && !flush |=> $stable(win_retire_slot) && $stable(win_retire_ng));
  assert property (guard_valid |-> (int'(guard_slot) < SLOTS) && (int'(guard_row) < ROWS));

  // the guard block is never behind the left half of the oldest set, nor far ahead of it
  logic [SLOT_W-1:0] eldest_block;
  int guard_age;

  assign eldest_block = (win_oldest == '0) ? SLOT_W'(SLOTS - 1) : win_oldest - 1'b1;
  assign guard_age = (int'(win_retire_slot) - int'(eldest_block) + SLOTS) % SLOTS;

  guard_in_window :
  assert property (guard_age <= 2)
  else $error("guard slot %0d is %0d blocks from the oldest block", win_retire_slot, guard_age);

  // every read finds its row retired since GUARD cycles before
  logic [SLOT_W-1:0] guard_slot_history[GUARD];
  logic [ROW_W:0] guard_ng_history[GUARD];
  logic [SLOT_W-1:0] ret_next_slot;
  logic [SLOT_W-1:0] ret_after_slot;

  always_ff @(posedge clk) begin
    guard_slot_history[0] <= win_retire_slot;
    guard_ng_history[0]   <= win_retire_ng;
    for (int stage = 1; stage < GUARD; stage++) begin
      guard_slot_history[stage] <= guard_slot_history[stage-1];
      guard_ng_history[stage]   <= guard_ng_history[stage-1];
    end
  end

  assign ret_next_slot  = (ret_slot == SLOT_W'(SLOTS - 1)) ? '0 : ret_slot + 1'b1;
  assign ret_after_slot = (ret_next_slot == SLOT_W'(SLOTS - 1)) ? '0 : ret_next_slot + 1'b1;

  read_retired_in_time :
  assert property (ret_valid |->
                   (guard_slot_history[GUARD-1] == ret_slot &&
                    int'(ret_row) < int'(guard_ng_history[GUARD-1])) ||
                   guard_slot_history[GUARD-1] == ret_next_slot ||
                   guard_slot_history[GUARD-1] == ret_after_slot)
  else
    $error(
        "read of slot %0d row %0d: not retired %0d cycles before, guard slot %0d NG %0d",
        ret_slot,
        ret_row,
        GUARD,
        guard_slot_history[GUARD-1],
        guard_ng_history[GUARD-1]
    );

  // reads of one block come in row order
  assert property (ret_valid |-> int'(ret_row) >= read_count[ret_slot] || ret_row == '0);

  // one access per cycle on a single-port data plane bank
  data_bank_one_access :
  assert property (!(row_move && ret_valid && (row_slot == ret_slot) && (row_index[0] == ret_row[0])))
  else $error("data plane bank of slot %0d written and read in one cycle", row_slot);

  // a test that sends toggles into rewritten rows on purpose sets +stale_toggles
  bit stale_expected;
  initial stale_expected = $test$plusargs("stale_toggles");

  genvar bank;
  generate
    for (bank = 0; bank < FLIP_BANKS; bank++) begin : g_flip
      localparam int SLOT = bank / 4;
      localparam int PHASE = bank % 4;
      wire [ROW_W-1:0] row_lane = ft_row[bank*ROW_W+:ROW_W];
      wire [ROW_W-1:0] col_lane = ft_col[bank*ROW_W+:ROW_W];
      wire [BANK_ADDR_W-1:0] write_addr = toggle_addr[bank*BANK_ADDR_W+:BANK_ADDR_W];
      int write_row;
      int credits;
      int stamps[$];
      int bank_latency_max;

      assign latency_max[bank] = bank_latency_max;

      assign write_row = 4 * int'(write_addr) + PHASE;

      assert property (ft_valid[bank] |-> (int'(row_lane) < ROWS) && (int'(col_lane) < ROWS) &&
                                          (row_lane[1:0] == 2'(PHASE)));
      assert property (toggle_write[bank] |-> write_row < ROWS);

      // the stamp names the block in the slot, which is the retiring one in the forming slot
      wire [GEN_W-1:0] gen_lane = ft_gen[bank*GEN_W+:GEN_W];
      wire [GEN_W-1:0] slot_gen = win_gen[SLOT*GEN_W+:GEN_W];

      ft_gen_of_block :
      assert property (ft_valid[bank] && !win_clearing && !flush && !stale_expected |->
                       gen_lane == ((int'(win_forming) == SLOT) ? slot_gen - 1'b1 : slot_gen))
      else $error("flip bank %0d: toggle stamped with generation %0d", bank, gen_lane);

      cov_toggle_merged :
      cover property (toggle_written[2*bank+:2] == 2'd2);
      toggle_before_read :
      assert property (toggle_write[bank] |-> write_row >= read_now[SLOT])
      else $error("flip bank %0d: toggle of row %0d after its retirement read", bank, write_row);
      assert property (toggle_write[bank] |-> !arriving_now[SLOT] || write_row >= arrived_now[SLOT])
      else $error("flip bank %0d: toggle of row %0d of the arriving block", bank, write_row);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          credits <= FT_CREDITS;
          bank_latency_max <= 0;
          stamps.delete();
        end else begin
          credits <= credits - int'(ft_valid[bank]) + int'(ft_credit[bank]);
          assert (credits + int'(ft_credit[bank]) >= int'(ft_valid[bank]))
          else $error("flip bank %0d: toggle sent without a credit", bank);
          assert (credits - int'(ft_valid[bank]) + int'(ft_credit[bank]) <= FT_CREDITS)
          else $error("flip bank %0d: credit returned twice", bank);

          // toggle latency, oldest first
          for (int done = 0; done < int'(toggle_written[2*bank+:2]); done++) begin
            assert (stamps.size() > 0)
            else $error("flip bank %0d: toggle written twice", bank);
            if (stamps.size() > 0) begin
              assert (cycle - stamps[0] <= L_FT)
              else
                $error(
                    "flip bank %0d: toggle written %0d cycles after ft_valid",
                    bank,
                    cycle - stamps[0]
                );
              if (cycle - stamps[0] > bank_latency_max) begin
                bank_latency_max <= cycle - stamps[0];
              end
              stamps.pop_front();
            end
          end

          // a toggle whose row was rewritten is dropped, which the guard should never let happen
          for (int done = 0; done < int'(toggle_stale[2*bank+:2]); done++) begin
            assert (stale_expected)
            else $error("flip bank %0d: toggle dropped because its row was rewritten", bank);
            if (stamps.size() > 0) begin
              stamps.pop_front();
            end
          end
          for (int done = 0; done < int'(toggle_flushed[2*bank+:2]); done++) begin
            assert (stamps.size() > 0)
            else $error("flip bank %0d: toggle dropped twice", bank);
            if (stamps.size() > 0) begin
              stamps.pop_front();
            end
          end
          if (ft_valid[bank]) begin
            stamps.push_back(cycle);
          end
          assert (stamps.size() <= FT_CREDITS + 1)
          else $error("flip bank %0d: toggle lost", bank);
        end
      end
    end
  endgenerate

  final begin
    int longest;
    longest = 0;
    for (int bank_index = 0; bank_index < FLIP_BANKS; bank_index++) begin
      if (latency_max[bank_index] > longest) begin
        longest = latency_max[bank_index];
      end
    end
    $display("kb_wmem_chk: longest toggle latency %0d cycles, L_FT %0d", longest, L_FT);
  end

endmodule

bind kb_wmem kb_wmem_chk #(
    .ROWS      (ROWS),
    .LANES     (LANES),
    .SD_CREDITS(SD_CREDITS),
    .FT_CREDITS(FT_CREDITS),
    .ADDR_W    (ADDR_W)
) u_wmem_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .row_valid      (row_valid),
    .row_ready      (row_ready),
    .row_index      (row_index),
    .row_block0     (row_block0),
    .ret_valid      (ret_valid),
    .ret_slot       (ret_slot),
    .ret_row        (ret_row),
    .guard_valid    (guard_valid),
    .guard_slot     (guard_slot),
    .guard_row      (guard_row),
    .syn_valid      (syn_valid),
    .syn_row        (syn_row),
    .syn_slot       (syn_slot),
    .syn_gen        (syn_gen),
    .syn_delta      (syn_delta),
    .sd_valid       (sd_valid),
    .sd_addr        (sd_addr),
    .sd_gen         (sd_gen),
    .sd_delta       (sd_delta),
    .sd_credit      (sd_credit),
    .ft_valid       (ft_valid),
    .ft_row         (ft_row),
    .ft_col         (ft_col),
    .ft_gen         (ft_gen),
    .ft_credit      (ft_credit),
    .rd_valid       (rd_valid),
    .rd_addr        (rd_addr),
    .rd_data        (rd_data),
    .wr_valid       (wr_valid),
    .wr_addr        (wr_addr),
    .win_epoch      (win_epoch),
    .win_gen        (win_gen),
    .win_active     (win_active),
    .win_forming    (win_forming),
    .win_oldest     (win_oldest),
    .win_retire_slot(win_retire_slot),
    .win_retire_ng  (win_retire_ng),
    .win_leave      (win_leave),
    .win_clearing   (win_clearing),
    .row_move       (row_move),
    .row_slot       (row_slot),
    .delta_written  (delta_written),
    .delta_dropped  (delta_dropped),
    .bank_idle      (bank_idle),
    .toggle_write   (toggle_write),
    .toggle_addr    (toggle_addr),
    .toggle_written (toggle_written),
    .toggle_stale   (toggle_stale),
    .toggle_flushed (toggle_flushed)
);
