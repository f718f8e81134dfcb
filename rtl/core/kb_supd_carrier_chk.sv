`include "kb_defs.vh"

// Invariants of one apply path. The credit registers sit in the kb_supd_bank instance of each
// bank and are reached by name.
module kb_supd_carrier_chk #(
    parameter LANES      = `KB_LANES,
    parameter SD_CREDITS = `KB_SD_CREDITS,
    parameter FT_CREDITS = `KB_FT_CREDITS,
    parameter FLIP_W     = 3,
    parameter ADDR_W     = 8,
    parameter BANK_DEPTH = 192
) (
    input wire clk,
    input wire rst_n,

    input wire [  `KB_JUDGE-1:0] cand_valid_reg,
    input wire [`KB_JUDGE*2-1:0] cand_count,
    input wire [`KB_JUDGE*3-1:0] cand_flip_valid_reg,
    input wire [     FLIP_W-1:0] flip_credit
);

  localparam V = `KB_JUDGE;
  localparam FT_BANKS = `KB_FT_BANKS;
  localparam SD_CREDIT_W = $clog2(SD_CREDITS + 1);
  localparam FT_CREDIT_W = $clog2(FT_CREDITS + 1);
  localparam ROOM_W = $clog2(`KB_WRITE_DEPTH) + 1;
  localparam SD_HELD_W = SD_CREDIT_W + ROOM_W;
  localparam FT_HELD_W = FT_CREDIT_W + ROOM_W;
  localparam [FLIP_W-1:0] FLIP_BANK = `KB_FLIP_BANK;

  a_flip_credit_range :
  assert property (@(posedge clk) !rst_n || (flip_credit <= FLIP_BANK));

  // the candidates are a prefix of the serial order, and each one flips as many bits as it counts
  a_candidates_prefix :
  assert property (@(posedge clk) !rst_n
      || (cand_valid_reg & (cand_valid_reg + 1'b1)) == {V{1'b0}});

  genvar index;
  genvar flip;
  generate
    for (index = 0; index < V; index = index + 1) begin : g_candidate
      for (flip = 0; flip < 3; flip = flip + 1) begin : g_flip
        localparam [1:0] FLIP = flip;

        a_flips_counted :
        assert property (@(posedge clk) !rst_n || !cand_valid_reg[index]
            || cand_flip_valid_reg[index*3+flip] == (cand_count[index*2+:2] > FLIP));
      end
    end
  endgenerate

  // the take from the head entry, the skid slots and the change bits looked up per lane,
  // against their plain forms
  localparam WANT_W = $clog2(V + 1);
  localparam LANE_W = $clog2(LANES);

  wire [       V-1:0] judged = kb_supd_carrier.judged;
  wire [       V-1:0] head_valid = kb_supd_carrier.head_valid;
  wire [  WANT_W-1:0] pop = kb_supd_carrier.pop;
  wire [   LANES-1:0] slot_changed = kb_supd_carrier.slot_changed;
  wire [V*LANE_W-1:0] head_lane = kb_supd_carrier.head_lane;
  wire [         1:0] skid_count = kb_supd_carrier.u_results.skid_count_reg;
  wire                reading = kb_supd_carrier.u_results.reading_reg;

  int                 pop_plain;

  always_comb begin
    int kept;
    kept = $countones(cand_valid_reg) - $countones(judged);
    pop_plain = 0;
    for (int slot = kept; slot < V; slot++) if (head_valid[slot-kept]) pop_plain++;
  end

  a_pop_plain :
  assert property (@(posedge clk) !rst_n || (int'(pop) == pop_plain));

  a_skid_room :
  assert property (@(posedge clk) !rst_n || (int'(skid_count) + int'(reading) <= 2));

  // a word read and a bypassed entry are written only into slots that hold no entry
  wire skid_head = kb_supd_carrier.u_results.skid_head_reg;
  wire read_slot = kb_supd_carrier.u_results.tail;
  wire bypass_slot = kb_supd_carrier.u_results.after;
  wire bypass = kb_supd_carrier.u_results.bypass;
  wire [1:0] read_place = {1'b0, read_slot ^ skid_head};
  wire [1:0] bypass_place = {1'b0, bypass_slot ^ skid_head};

  a_skid_write_free :
  assert property (@(posedge clk) !rst_n
      || ((!reading || read_place >= skid_count) && (!bypass || bypass_place >= skid_count)
          && (!reading || !bypass || bypass_slot != read_slot)));

  generate
    for (index = 0; index < V; index = index + 1) begin : g_head
      wire [LANE_W-1:0] lane = head_lane[index*LANE_W+:LANE_W];
      wire [ADDR_W-1:0] addr = kb_supd_carrier.head_own_addr[index*ADDR_W+:ADDR_W];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] entry = {{(32 - LANE_W) {1'b0}}, lane} * BANK_DEPTH + {{(32 - ADDR_W) {1'b0}}, addr};
      /* verilator lint_on UNUSEDSIGNAL */

      a_slot_changed :
      assert property (@(posedge clk) !rst_n || !head_valid[index]
          || slot_changed[lane] == kb_supd_carrier.change_reg[entry]);
    end
  endgenerate

  // a bank holds no more writes than it has credits for
  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_lane
      wire [SD_CREDIT_W-1:0] credit = kb_supd_carrier.g_lane[bank].u_bank.credit_reg;
      wire [SD_HELD_W-1:0] held_bits = kb_supd_carrier.g_lane[bank].u_bank.total;
      wire [31:0] held = {{(32 - SD_HELD_W) {1'b0}}, held_bits};

      a_credit_range :
      assert property (@(posedge clk) !rst_n || (credit <= SD_CREDITS));

      a_held_credited :
      assert property (@(posedge clk) !rst_n || (held <= {{(32 - SD_CREDIT_W) {1'b0}}, credit}));
    end

    for (bank = 0; bank < FT_BANKS; bank = bank + 1) begin : g_flip_bank
      wire [FT_CREDIT_W-1:0] credit = kb_supd_carrier.g_flip[bank].u_bank.credit_reg;
      wire [FT_HELD_W-1:0] held_bits = kb_supd_carrier.g_flip[bank].u_bank.total;
      wire [31:0] held = {{(32 - FT_HELD_W) {1'b0}}, held_bits};

      a_credit_range :
      assert property (@(posedge clk) !rst_n || (credit <= FT_CREDITS));

      a_held_credited :
      assert property (@(posedge clk) !rst_n || (held <= {{(32 - FT_CREDIT_W) {1'b0}}, credit}));
    end
  endgenerate

endmodule

bind kb_supd_carrier kb_supd_carrier_chk #(
    .LANES     (LANES),
    .SD_CREDITS(SD_CREDITS),
    .FT_CREDITS(FT_CREDITS),
    .FLIP_W    (FLIP_W),
    .ADDR_W    (ADDR_W),
    .BANK_DEPTH(BANK_DEPTH)
) u_kb_supd_carrier_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cand_valid_reg     (cand_valid_reg),
    .cand_count         (cand_count),
    .cand_flip_valid_reg(cand_flip_valid_reg),
    .flip_credit        (flip_credit)
);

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

bind kb_supd_flip kb_supd_flip_chk #(
    .CARRIERS(CARRIERS),
    .FLIP_W  (FLIP_W)
) u_kb_supd_flip_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .credit(credit)
);
