`include "kb_defs.vh"

// the checkers keep procedural models of the unit and update them in order each cycle
/* verilator lint_off BLKSEQ */

module kb_supd_chk #(
    parameter CARRIERS = `KB_CARRIERS,
    parameter LANES    = `KB_LANES,
    parameter GUARD    = `KB_GUARD,
    parameter Q_W      = 5
) (
    input wire clk,
    input wire rst_n,
    input wire [CARRIERS-1:0] flush,

    input wire [                                  LANES-1:0] iss_valid,
    input wire [LANES*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] iss_carrier,
    input wire [                 LANES*(`KB_SLOT_W+Q_W)-1:0] iss_addr,

    input wire [                                  2*LANES-1:0] rel_valid,
    input wire [2*LANES*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] rel_carrier,
    input wire [                 2*LANES*(`KB_SLOT_W+Q_W)-1:0] rel_addr
);

  localparam CARRIER_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1;
  localparam ADDR_W = `KB_SLOT_W + Q_W;
  localparam RPL = 1 << Q_W;

  // the last write of a result leaves 7 cycles after validation, well inside the guard
  initial begin
    assert (GUARD >= 8)
    else $error("kb_supd: a guard of %0d rows does not cover the write latency", GUARD);
  end

  // one decode of a codeword at a time, and one release per decode
  bit in_flight[CARRIERS][LANES][6*RPL];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (in_flight[c, l, a]) in_flight[c][l][a] = 0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int c;
          int a;
          if (!rel_valid[port*LANES+lane]) continue;
          c = int'(rel_carrier[(port*LANES+lane)*CARRIER_W+:CARRIER_W]);
          a = int'(rel_addr[(port*LANES+lane)*ADDR_W+:ADDR_W]);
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

// the checkers of the submodules share this file
/* verilator lint_off DECLFILENAME */
module kb_supd_carrier_chk #(
    parameter CARRIER  = 0,
    parameter LANES    = `KB_LANES,
    parameter ROWS     = `KB_ROWS,
    parameter RESULTS  = 128,
    parameter VALIDATE = 2,
    parameter Q_W      = 5,
    parameter ENTRY_W  = 48,
    parameter COUNT_W  = 8,
    parameter QCOUNT_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire [               `KB_SLOT_W-1:0] win_oldest,
    input wire [               `KB_SLOT_W-1:0] win_retire_slot,
    input wire [                  `KB_ROW_W:0] win_retire_ng,
    input wire [                 VALIDATE-1:0] applied,
    input wire [         VALIDATE*ENTRY_W-1:0] cand_entry_reg,
    input wire [VALIDATE*(`KB_SLOT_W+Q_W)-1:0] cand_own_addr_reg,

    input wire [                 LANES-1:0] issue_valid,
    input wire [LANES*(`KB_SLOT_W+Q_W)-1:0] issue_addr,
    input wire [               COUNT_W-1:0] in_flight_reg,
    input wire [       $clog2(LANES+1)-1:0] issue_count,
    input wire [       $clog2(LANES+1)-1:0] return_count,
    input wire [              QCOUNT_W-1:0] queue_count,

    input wire [                 LANES*7-1:0] sd_pending,
    input wire [LANES*7*(`KB_SLOT_W+Q_W)-1:0] sd_pending_addr,
    input wire [                        23:0] ft_valid,
    input wire [            24*`KB_ROW_W-1:0] ft_row,
    input wire [            24*`KB_ROW_W-1:0] ft_col
);

  localparam LANE_W = $clog2(LANES);
  localparam ADDR_W = `KB_SLOT_W + Q_W;
  localparam POS_W = `KB_POS_W;
  localparam RPL = 1 << Q_W;
  localparam E_LANE = 0;
  localparam E_SLOT = LANE_W + Q_W;
  localparam E_COUNT = LANE_W + Q_W + `KB_SLOT_W + `KB_GEN_W;
  localparam E_POS = E_COUNT + 2;

  localparam ROW_W = `KB_ROW_W;
  localparam LIST = 7;

  // writes stay in the carrier's own rows, from reservation to write
  generate
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      for (genvar e = 0; e < LIST; e++) begin : g_slot
        wire [ADDR_W-1:0] listed = sd_pending_addr[(lane*LIST+e)*ADDR_W+:ADDR_W];
        assert property (@(posedge clk) disable iff (!rst_n)
            sd_pending[lane*LIST+e] |-> int'(listed[Q_W-1:0]) * LANES + lane < ROWS &&
            int'(listed[ADDR_W-1:Q_W]) < 6);
      end
    end
    for (genvar bank = 0; bank < 24; bank++) begin : g_bank
      assert property (@(posedge clk) disable iff (!rst_n)
          ft_valid[bank] |-> int'(ft_row[bank*ROW_W+:ROW_W]) < ROWS &&
          int'(ft_col[bank*ROW_W+:ROW_W]) < ROWS &&
          int'(ft_row[bank*ROW_W+:ROW_W]) % 4 == bank % 4);
    end
  endgenerate

  // result accounting toward kb_sched
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(in_flight_reg) + int'(issue_count) >= int'(return_count))
  else $error("kb_supd: carrier %0d more results than issues", CARRIER);
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) <= RESULTS)
  else $error("kb_supd: carrier %0d result queue overflow", CARRIER);

  // no flip into a retired bit, and no result applied from a syndrome that misses its
  // own earlier delta: the last issue must come no earlier than that delta's write
  longint cycle;
  longint last_issue[LANES][6*RPL];
  longint own_write [LANES][6*RPL];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cycle = 0;
      foreach (last_issue[i, j]) begin
        last_issue[i][j] = -1;
        own_write[i][j]  = -1;
      end
    end else begin
      for (int index = 0; index < VALIDATE; index++) begin
        logic [ENTRY_W-1:0] entry;
        int lane;
        int addr;
        int count;
        entry = cand_entry_reg[index*ENTRY_W+:ENTRY_W];
        lane  = int'(entry[E_LANE+:LANE_W]);
        addr  = int'(cand_own_addr_reg[index*ADDR_W+:ADDR_W]);
        count = int'(entry[E_COUNT+:2]);
        if (!applied[index]) continue;
        for (int flip = 0; flip < count; flip++) begin
          int j;
          int slot;
          int row;
          int block;
          int bit_row;
          int age;
          int retire_age;
          j = int'(entry[E_POS+flip*POS_W+:POS_W]);
          slot = int'(entry[E_SLOT+:`KB_SLOT_W]);
          row = int'(addr % RPL) * LANES + lane;
          block = (j < ROWS) ? slot : (slot + 5) % 6;
          bit_row = (j < ROWS) ? row : 2 * ROWS - 1 - j;
          age = (block - int'(win_oldest) + 7) % 6;
          retire_age = (int'(win_retire_slot) - int'(win_oldest) + 7) % 6;
          assert (age > retire_age || (age == retire_age && bit_row >= int'(win_retire_ng)))
          else
            $error(
                "kb_supd: carrier %0d applies a flip at block slot %0d row %0d, retiring %0d below %0d",
                CARRIER,
                block,
                bit_row,
                win_retire_slot,
                win_retire_ng
            );
        end
        assert (last_issue[lane][addr] >= own_write[lane][addr])
        else
          $error(
              "kb_supd: carrier %0d lane %0d address %0d applied again before a fresh read",
              CARRIER,
              lane,
              addr
          );
        own_write[lane][addr] = cycle + 4 + longint'(count);
      end
      for (int lane = 0; lane < LANES; lane++)
      if (issue_valid[lane]) last_issue[lane][issue_addr[lane*ADDR_W+:ADDR_W]] = cycle;
      cycle++;
    end
  end

endmodule

module kb_supd_bank_chk #(
    parameter CARRIER    = 0,
    parameter CARRIERS   = `KB_CARRIERS,
    parameter LANES      = `KB_LANES,
    parameter Q_W        = 5,
    parameter FLIPS      = `KB_FLIPS,
    parameter SD_CREDITS = 4,
    parameter FT_CREDITS = 4,
    parameter CRED_W     = 3,
    parameter LIST       = 7
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire [                 LANES*LIST-1:0] sd_pending,
    input wire [LANES*LIST*(`KB_SLOT_W+Q_W)-1:0] sd_pending_addr,
    input wire [                    24*LIST-1:0] ft_pending,
    input wire [               LANES*CRED_W-1:0] sd_credit_left,
    input wire [                  24*CRED_W-1:0] ft_credit_left,
    input wire [                      LANES-1:0] sd_credit,
    input wire [                           23:0] ft_credit,

    input wire [                                  FLIPS-1:0] eng_tog_valid,
    input wire [FLIPS*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] eng_tog_carrier,
    input wire [                                FLIPS*5-1:0] eng_tog_bank,
    input wire [                                  FLIPS-1:0] eng_cross_valid,
    input wire [FLIPS*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] eng_cross_carrier,
    input wire [                    FLIPS*$clog2(LANES)-1:0] eng_cross_lane,
    input wire [                                  FLIPS-1:0] eng_own_valid,
    input wire [FLIPS*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] eng_own_carrier,
    input wire [                    FLIPS*$clog2(LANES)-1:0] eng_own_lane,

    input wire [                 LANES-1:0] sd_valid,
    input wire [LANES*(`KB_SLOT_W+Q_W)-1:0] sd_addr,
    input wire [                      23:0] ft_valid
);

  localparam LANE_W = $clog2(LANES);
  localparam ADDR_W = `KB_SLOT_W + Q_W;
  localparam CARRIER_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1;

  // one result can write four deltas into one lane bank and three toggles into one flip
  // bank, and it is admitted only with credits for all of them
  initial begin
    assert (SD_CREDITS >= 4 && FT_CREDITS >= 3)
    else
      $error(
          "kb_supd: %0d delta and %0d toggle credits cannot admit every result",
          SD_CREDITS,
          FT_CREDITS
      );
  end

  // writes leave exactly in the cycle the bank list reserved for them
  generate
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assert property (@(posedge clk) disable iff (!rst_n)
          sd_valid[lane] == sd_pending[lane*LIST] &&
          (!sd_valid[lane] || sd_addr[lane*ADDR_W+:ADDR_W] ==
           sd_pending_addr[lane*LIST*ADDR_W+:ADDR_W]))
      else $error("kb_supd: carrier %0d lane %0d delta outside its reserved cycle", CARRIER, lane);

      // a reservation keeps its address and moves one slot per cycle until it is written
      for (genvar e = 1; e < LIST; e++) begin : g_slot
        // registered copies, so that no sampled-value function sits inside the generate
        // loop, with rst_n copied alongside so that a check starting in reset stays
        // disabled
        logic moving_reg;
        logic [ADDR_W-1:0] moving_addr_reg;

        always @(posedge clk) begin
          moving_reg <= rst_n && sd_pending[lane*LIST+e] && !flush;
          moving_addr_reg <= sd_pending_addr[(lane*LIST+e)*ADDR_W+:ADDR_W];
        end

        assert property (@(posedge clk) disable iff (!rst_n)
            moving_reg |-> sd_pending[lane*LIST+e-1] &&
            sd_pending_addr[(lane*LIST+e-1)*ADDR_W+:ADDR_W] == moving_addr_reg)
        else $error("kb_supd: carrier %0d lane %0d reservation moved or lost", CARRIER, lane);
      end
    end
    for (genvar bank = 0; bank < 24; bank++) begin : g_bank
      assert property (@(posedge clk) disable iff (!rst_n) ft_valid[bank] == ft_pending[bank*LIST])
      else
        $error(
            "kb_supd: carrier %0d flip bank %0d toggle outside its reserved cycle", CARRIER, bank
        );
    end
  endgenerate

  // at most one engine writes a bank of this carrier in a cycle
  always @(posedge clk) begin
    if (rst_n) begin
      int lane_writers[LANES];
      int bank_writers[24];
      foreach (lane_writers[i]) lane_writers[i] = 0;
      foreach (bank_writers[i]) bank_writers[i] = 0;
      for (int e = 0; e < FLIPS; e++) begin
        if (eng_cross_valid[e] && int'(eng_cross_carrier[e*CARRIER_W+:CARRIER_W]) == CARRIER)
          lane_writers[eng_cross_lane[e*LANE_W+:LANE_W]]++;
        if (eng_own_valid[e] && int'(eng_own_carrier[e*CARRIER_W+:CARRIER_W]) == CARRIER)
          lane_writers[eng_own_lane[e*LANE_W+:LANE_W]]++;
        if (eng_tog_valid[e] && int'(eng_tog_carrier[e*CARRIER_W+:CARRIER_W]) == CARRIER)
          bank_writers[eng_tog_bank[e*5+:5]]++;
      end
      foreach (lane_writers[i])
      assert (lane_writers[i] <= 1)
      else
        $error(
            "kb_supd: carrier %0d lane bank %0d written by %0d engines", CARRIER, i, lane_writers[i]
        );
      foreach (bank_writers[i])
      assert (bank_writers[i] <= 1)
      else
        $error(
            "kb_supd: carrier %0d flip bank %0d written by %0d engines", CARRIER, i, bank_writers[i]
        );
    end
  end

  // credits: available, reserved and held by kb_wmem always add up to the start
  int sd_held[LANES];
  int ft_held[24];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (sd_held[i]) sd_held[i] = 0;
      foreach (ft_held[i]) ft_held[i] = 0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        int reserved;
        int credit;
        reserved = 0;
        for (int e = 0; e < LIST; e++) reserved += int'(sd_pending[lane*LIST+e]);
        credit = int'(sd_credit_left[lane*CRED_W+:CRED_W]);
        assert (credit >= 0 && credit <= SD_CREDITS && credit + reserved + sd_held[lane] == SD_CREDITS)
        else
          $error(
              "kb_supd: carrier %0d lane %0d credits %0d, reserved %0d, held %0d",
              CARRIER,
              lane,
              credit,
              reserved,
              sd_held[lane]
          );
        sd_held[lane] += int'(sd_valid[lane]) - int'(sd_credit[lane]);
        assert (sd_held[lane] >= 0)
        else $error("kb_supd: carrier %0d lane %0d credit returned twice", CARRIER, lane);
      end
      for (int bank = 0; bank < 24; bank++) begin
        int reserved;
        int credit;
        reserved = 0;
        for (int e = 0; e < LIST; e++) reserved += int'(ft_pending[bank*LIST+e]);
        credit = int'(ft_credit_left[bank*CRED_W+:CRED_W]);
        assert (credit >= 0 && credit <= FT_CREDITS && credit + reserved + ft_held[bank] == FT_CREDITS)
        else
          $error(
              "kb_supd: carrier %0d flip bank %0d credits %0d, reserved %0d, held %0d",
              CARRIER,
              bank,
              credit,
              reserved,
              ft_held[bank]
          );
        ft_held[bank] += int'(ft_valid[bank]) - int'(ft_credit[bank]);
        assert (ft_held[bank] >= 0)
        else $error("kb_supd: carrier %0d flip bank %0d credit returned twice", CARRIER, bank);
      end
    end
  end

endmodule

module kb_supd_engine_chk #(
    parameter CARRIERS = `KB_CARRIERS,
    parameter LANES    = `KB_LANES,
    parameter Q_W      = 5,
    parameter ROWS     = `KB_ROWS
) (
    input wire                clk,
    input wire                rst_n,
    input wire [CARRIERS-1:0] kill,

    input wire                                         load_valid,
    input wire [(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] load_carrier,
    input wire [                                  1:0] load_count,
    input wire [                      3*`KB_POS_W-1:0] load_pos,
    input wire [                                  2:0] load_cross_valid,
    input wire [                    $clog2(LANES)-1:0] load_own_lane,
    input wire [                   `KB_SLOT_W+Q_W-1:0] load_own_addr,
    input wire                                         flip_more,

    input wire                                         tog_valid,
    input wire [(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] tog_carrier,
    input wire [                                  4:0] tog_bank,
    input wire [                        `KB_ROW_W-1:0] tog_row,
    input wire [                        `KB_ROW_W-1:0] tog_col,
    input wire                                         cross_valid,
    input wire [                    $clog2(LANES)-1:0] cross_lane,
    input wire [                   `KB_SLOT_W+Q_W-1:0] cross_addr,
    input wire [                        `KB_SYN_W-1:0] cross_delta,
    input wire                                         own_valid,
    input wire [(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] own_carrier,
    input wire [                    $clog2(LANES)-1:0] own_lane,
    input wire [                   `KB_SLOT_W+Q_W-1:0] own_addr,
    input wire [                        `KB_SYN_W-1:0] own_delta
);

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

  localparam POS_W = `KB_POS_W;
  localparam RPL = 1 << Q_W;

  logic [31:0] columns[1024];
  initial for (int j = 0; j < 1024; j++) columns[j] = column(j);

  // a new result only when the previous one has dispatched its last flip
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> !flip_more);

  // every write of a loaded result, recomputed from its positions and its own row,
  // due two cycles after the load for the first flip, one more per flip, and the
  // own delta one cycle after the last flip
  typedef struct {
    bit          own;
    int          carrier;
    int          bank;
    int          row;
    int          col;
    bit          crosses;
    int          cross_lane;
    int          cross_addr;
    logic [31:0] delta;
    int          own_lane;
    int          own_addr;
  } write_t;

  write_t due[longint][$];
  longint cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      due.delete();
    end else begin
      // writes of this cycle
      write_t flip_expect;
      write_t own_expect;
      bit flip_expected;
      bit own_expected;
      flip_expected = 0;
      own_expected  = 0;
      if (due.exists(cycle)) begin
        foreach (due[cycle][i]) begin
          if (due[cycle][i].own) begin
            own_expect   = due[cycle][i];
            own_expected = 1;
          end else begin
            flip_expect   = due[cycle][i];
            flip_expected = 1;
          end
        end
        due.delete(cycle);
      end
      assert (tog_valid == flip_expected)
      else $error("kb_supd: engine toggle valid %0b where %0b is due", tog_valid, flip_expected);
      if (tog_valid && flip_expected) begin
        assert (int'(tog_carrier) == flip_expect.carrier && int'(tog_bank) == flip_expect.bank &&
                int'(tog_row) == flip_expect.row && int'(tog_col) == flip_expect.col)
        else
          $error(
              "kb_supd: toggle of bank %0d row %0d col %0d, due bank %0d row %0d col %0d",
              tog_bank,
              tog_row,
              tog_col,
              flip_expect.bank,
              flip_expect.row,
              flip_expect.col
          );
        assert (cross_valid == flip_expect.crosses)
        else
          $error("kb_supd: crossing valid %0b where %0b is due", cross_valid, flip_expect.crosses);
        assert (!cross_valid || (int'(cross_lane) == flip_expect.cross_lane &&
                                 int'(cross_addr) == flip_expect.cross_addr &&
                                 cross_delta == flip_expect.delta))
        else
          $error(
              "kb_supd: crossing delta %h to lane %0d address %0d, due %h to %0d %0d",
              cross_delta,
              cross_lane,
              cross_addr,
              flip_expect.delta,
              flip_expect.cross_lane,
              flip_expect.cross_addr
          );
      end
      assert (own_valid == own_expected)
      else $error("kb_supd: own delta valid %0b where %0b is due", own_valid, own_expected);
      if (own_valid && own_expected) begin
        assert (own_delta == own_expect.delta && int'(own_carrier) == own_expect.carrier &&
                int'(own_lane) == own_expect.own_lane && int'(own_addr) == own_expect.own_addr)
        else
          $error(
              "kb_supd: own delta %h, the columns of the flips sum to %h",
              own_delta,
              own_expect.delta
          );
      end

      // a flush drops what is still inside the engine
      if (kill != '0) begin
        foreach (due[when]) begin
          if (when > cycle) begin
            automatic write_t keep[$];
            foreach (due[when][i]) if (!kill[due[when][i].carrier]) keep.push_back(due[when][i]);
            due[when] = keep;
          end
        end
      end

      if (load_valid && !kill[load_carrier]) begin
        int row;
        int slot;
        int count;
        logic [31:0] sum;
        row   = int'(load_own_addr[Q_W-1:0]) * LANES + int'(load_own_lane);
        slot  = int'(load_own_addr) / RPL;
        count = int'(load_count);
        sum   = '0;
        assert (count != 0)
        else $error("kb_supd: result without a flip loaded");
        for (int k = 0; k < count; k++) begin
          write_t item;
          int j;
          j = int'(load_pos[k*POS_W+:POS_W]);
          assert (j < 2 * ROWS)
          else $error("kb_supd: position %0d outside the code", j);
          sum ^= columns[j];
          item.own = 0;
          item.carrier = int'(load_carrier);
          if (j < ROWS) begin
            // right half: bit of block s, crossing into row C of set s + 1
            item.bank = slot * 4 + row % 4;
            item.row = row;
            item.col = ROWS - 1 - j;
            item.crosses = 1;
            item.cross_lane = item.col % LANES;
            item.cross_addr = ((slot + 1) % 6) * RPL + item.col / LANES;
            item.delta = columns[2*ROWS-1-row];
          end else begin
            // left half: bit of block s - 1, crossing into row R of set s - 1
            item.row = 2 * ROWS - 1 - j;
            item.col = row;
            item.bank = ((slot + 5) % 6) * 4 + item.row % 4;
            item.crosses = load_cross_valid[k];
            item.cross_lane = item.row % LANES;
            item.cross_addr = ((slot + 5) % 6) * RPL + item.row / LANES;
            item.delta = columns[ROWS-1-row];
          end
          due[cycle+2+longint'(k)].push_back(item);
        end
        begin
          write_t item;
          item.own = 1;
          item.carrier = int'(load_carrier);
          item.own_lane = int'(load_own_lane);
          item.own_addr = int'(load_own_addr);
          item.delta = sum;
          due[cycle+2+longint'(count)].push_back(item);
        end
      end
      cycle++;
    end
  end

endmodule

module kb_supd_arb_chk #(
    parameter CARRIERS = `KB_CARRIERS,
    parameter FLIPS    = `KB_FLIPS,
    parameter VALIDATE = 2
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [CARRIERS*$clog2(VALIDATE+1)-1:0] want,
    input wire [CARRIERS*$clog2(VALIDATE+1)-1:0] alloc,
    input wire [   CARRIERS*$clog2(FLIPS+1)-1:0] held_soon,
    input wire [                      FLIPS-1:0] free,
    input wire [                      FLIPS-1:0] take
);

  localparam WANT_W = $clog2(VALIDATE + 1);
  localparam HELD_W = $clog2(FLIPS + 1);

  initial begin
    assert (FLIPS >= 2 * CARRIERS)
    else $error("kb_supd: %0d engines cannot give two to each of %0d carriers", FLIPS, CARRIERS);
  end

  // a carrier with results waiting holds or gets two engines, and no engine is given twice
  always @(posedge clk) begin
    if (rst_n) begin
      int total;
      total = 0;
      for (int c = 0; c < CARRIERS; c++) begin
        int wanted;
        int held;
        int given;
        wanted = int'(want[c*WANT_W+:WANT_W]);
        held   = int'(held_soon[c*HELD_W+:HELD_W]);
        given  = int'(alloc[c*WANT_W+:WANT_W]);
        total += given;
        assert (held <= 2)
        else $error("kb_supd: carrier %0d holds %0d engines ahead", c, held);
        assert (given >= ((wanted < 2 - held) ? wanted : 2 - held))
        else $error("kb_supd: carrier %0d waiting with %0d engines held gets %0d", c, held, given);
      end
      assert (total <= $countones(free))
      else $error("kb_supd: %0d engines given, %0d free", total, $countones(free));
      assert ((take & ~free) == '0)
      else $error("kb_supd: busy engine loaded");
    end
  end

endmodule

bind kb_supd kb_supd_chk #(
    .CARRIERS(CARRIERS),
    .LANES   (LANES),
    .GUARD   (GUARD),
    .Q_W     (Q_W)
) u_kb_supd_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .iss_valid  (iss_valid),
    .iss_carrier(iss_carrier),
    .iss_addr   (iss_addr),
    .rel_valid  (rel_valid),
    .rel_carrier(rel_carrier),
    .rel_addr   (rel_addr)
);

bind kb_supd_carrier kb_supd_carrier_chk #(
    .CARRIER (CARRIER),
    .LANES   (LANES),
    .ROWS    (ROWS),
    .RESULTS (RESULTS),
    .VALIDATE(VALIDATE),
    .Q_W     (Q_W),
    .ENTRY_W (ENTRY_W),
    .COUNT_W (COUNT_W),
    .QCOUNT_W(QCOUNT_W)
) u_kb_supd_carrier_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .win_oldest       (win_oldest),
    .win_retire_slot  (win_retire_slot),
    .win_retire_ng    (win_retire_ng),
    .applied          (applied),
    .cand_entry_reg   (cand_entry_reg),
    .cand_own_addr_reg(cand_own_addr_reg),
    .issue_valid      (issue_valid),
    .issue_addr       (issue_addr),
    .in_flight_reg    (in_flight_reg),
    .issue_count      (issue_count),
    .return_count     (return_count),
    .queue_count      (queue_count),
    .sd_pending       (sd_pending),
    .sd_pending_addr  (sd_pending_addr),
    .ft_valid         (ft_valid),
    .ft_row           (ft_row),
    .ft_col           (ft_col)
);

bind kb_supd_bank kb_supd_bank_chk #(
    .CARRIER   (CARRIER),
    .CARRIERS  (CARRIERS),
    .LANES     (LANES),
    .Q_W       (Q_W),
    .FLIPS     (FLIPS),
    .SD_CREDITS(SD_CREDITS),
    .FT_CREDITS(FT_CREDITS),
    .CRED_W    (CRED_W),
    .LIST      (LIST)
) u_kb_supd_bank_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .sd_pending       (sd_pending),
    .sd_pending_addr  (sd_pending_addr),
    .ft_pending       (ft_pending),
    .sd_credit_left   (sd_credit_left),
    .ft_credit_left   (ft_credit_left),
    .sd_credit        (sd_credit),
    .ft_credit        (ft_credit),
    .eng_tog_valid    (eng_tog_valid),
    .eng_tog_carrier  (eng_tog_carrier),
    .eng_tog_bank     (eng_tog_bank),
    .eng_cross_valid  (eng_cross_valid),
    .eng_cross_carrier(eng_cross_carrier),
    .eng_cross_lane   (eng_cross_lane),
    .eng_own_valid    (eng_own_valid),
    .eng_own_carrier  (eng_own_carrier),
    .eng_own_lane     (eng_own_lane),
    .sd_valid         (sd_valid),
    .sd_addr          (sd_addr),
    .ft_valid         (ft_valid)
);

bind kb_supd_engine kb_supd_engine_chk #(
    .CARRIERS(CARRIERS),
    .LANES   (LANES),
    .Q_W     (Q_W),
    .ROWS    (ROWS)
) u_kb_supd_engine_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .kill            (kill),
    .load_valid      (load_valid),
    .load_carrier    (load_carrier),
    .load_count      (load_count),
    .load_pos        (load_pos),
    .load_cross_valid(load_cross_valid),
    .load_own_lane   (load_own_lane),
    .load_own_addr   (load_own_addr),
    .flip_more       (flip_more),
    .tog_valid       (tog_valid),
    .tog_carrier     (tog_carrier),
    .tog_bank        (tog_bank),
    .tog_row         (tog_row),
    .tog_col         (tog_col),
    .cross_valid     (cross_valid),
    .cross_lane      (cross_lane),
    .cross_addr      (cross_addr),
    .cross_delta     (cross_delta),
    .own_valid       (own_valid),
    .own_carrier     (own_carrier),
    .own_lane        (own_lane),
    .own_addr        (own_addr),
    .own_delta       (own_delta)
);

bind kb_supd_arb kb_supd_arb_chk #(
    .CARRIERS(CARRIERS),
    .FLIPS   (FLIPS),
    .VALIDATE(VALIDATE)
) u_kb_supd_arb_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .want     (want),
    .alloc    (alloc),
    .held_soon(held_soon),
    .free     (free),
    .take     (take)
);

/* verilator lint_on BLKSEQ */
/* verilator lint_on DECLFILENAME */
