`include "kb_defs.vh"

module kb_sched_floor #(
    parameter TESTED      = 0,
    parameter RELEASE_LAT = 6,
    // proof size and derived widths
    parameter CARRIERS    = `KB_PROOF_CARRIERS,
    parameter LANES       = `KB_PROOF_LANES,
    parameter ROWS        = `KB_PROOF_ROWS,
    parameter INTERVAL    = `KB_PROOF_INTERVAL,
    parameter FLOOR       = `KB_PROOF_FLOOR,
    parameter CARRIER_W   = 1,
    parameter Q_W         = $clog2((ROWS + LANES - 1) / LANES),
    parameter SLOT_W      = `KB_SLOT_W,
    parameter ADDR_W      = SLOT_W + Q_W,
    parameter SLOTS       = `KB_SET_SLOTS,
    parameter GEN_W       = `KB_GEN_W,
    parameter EPOCH_W     = `KB_EPOCH_W,
    parameter WEIGHT_W    = `KB_WEIGHT_W,
    parameter ROW_W       = `KB_ROW_W,
    parameter SYN_W       = `KB_SYN_W,
    parameter POS_W       = `KB_POS_W,
    parameter SIDE_W      = CARRIER_W + EPOCH_W + GEN_W + ADDR_W,
    parameter COUNT_W     = $clog2(LANES * INTERVAL + 1),
    parameter USED_W      = $clog2(LANES + 1),
    parameter NONZERO_W   = $clog2(ROWS + 1)
) (
    input wire clk,

    // every other input of the unit is left free
    input wire [         CARRIERS-1:0] flush,
    input wire [         CARRIERS-1:0] rx_enable,
    input wire [         CARRIERS-1:0] rx_lock,
    input wire [         CARRIERS-1:0] skip_off,
    input wire [CARRIERS*WEIGHT_W-1:0] weight,
    input wire [         CARRIERS-1:0] credit_ok,

    input wire [    CARRIERS*EPOCH_W-1:0] win_epoch,
    input wire [CARRIERS*SLOTS*GEN_W-1:0] win_gen,
    input wire [      CARRIERS*SLOTS-1:0] win_active,
    input wire [     CARRIERS*SLOT_W-1:0] win_oldest,
    input wire [     CARRIERS*SLOT_W-1:0] win_retire_slot,
    input wire [  CARRIERS*(ROW_W+1)-1:0] win_retire_ng,
    input wire [            CARRIERS-1:0] win_leave,
    input wire [            CARRIERS-1:0] win_leave_next,

    input wire [       CARRIERS*LANES-1:0] wr_valid,
    input wire [CARRIERS*LANES*ADDR_W-1:0] wr_addr,
    input wire [       CARRIERS*LANES-1:0] wr_nonzero,

    input wire [                LANES-1:0] rel_dirty,
    input wire [       CARRIERS*LANES-1:0] judged_rel_valid,
    input wire [CARRIERS*LANES*ADDR_W-1:0] judged_rel_addr,
    input wire [       CARRIERS*LANES-1:0] judged_rel_dirty,

    input wire [CARRIERS*LANES*SYN_W-1:0] rd_data
);

  localparam [SLOTS-1:0] FULL_WINDOW = 6'b111110;
  localparam [SLOT_W-1:0] OLDEST = 3'd1;

  // one reset cycle from an arbitrary state
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire rst_n = started_reg;

  wire [CARRIERS*LANES-1:0] rd_valid;
  wire [CARRIERS*LANES*ADDR_W-1:0] rd_addr;
  wire [LANES-1:0] eng_valid;
  wire [LANES*SYN_W-1:0] eng_syndrome;
  wire [LANES*POS_W-1:0] eng_limit;
  wire [LANES*SIDE_W-1:0] eng_side;
  wire [LANES-1:0] iss_valid;
  wire [LANES*CARRIER_W-1:0] iss_carrier;
  wire [LANES*ADDR_W-1:0] iss_addr;
  wire interval_start;
  wire [CARRIERS*COUNT_W-1:0] interval_slots;
  wire [CARRIERS-1:0] interval_active;
  wire [CARRIERS*USED_W-1:0] slots_used;
  wire [CARRIERS*NONZERO_W-1:0] leave_nonzero;

  // The engines and the update network return every issued codeword
  // RELEASE_LAT cycles after its issue event, on release port 0.
  reg [LANES-1:0] release_valid_reg[0:RELEASE_LAT-1];
  reg [LANES*CARRIER_W-1:0] release_carrier_reg[0:RELEASE_LAT-1];
  reg [LANES*ADDR_W-1:0] release_addr_reg[0:RELEASE_LAT-1];
  integer stage;

  initial begin
    for (stage = 0; stage < RELEASE_LAT; stage = stage + 1) begin
      release_valid_reg[stage] = {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    release_valid_reg[0]   <= iss_valid;
    release_carrier_reg[0] <= iss_carrier;
    release_addr_reg[0]    <= iss_addr;
    for (stage = 1; stage < RELEASE_LAT; stage = stage + 1) begin
      release_valid_reg[stage]   <= release_valid_reg[stage-1];
      release_carrier_reg[stage] <= release_carrier_reg[stage-1];
      release_addr_reg[stage]    <= release_addr_reg[stage-1];
    end
  end

  wire [LANES-1:0] rel_valid = release_valid_reg[RELEASE_LAT-1];
  wire [LANES*CARRIER_W-1:0] rel_carrier = release_carrier_reg[RELEASE_LAT-1];
  wire [LANES*ADDR_W-1:0] rel_addr = release_addr_reg[RELEASE_LAT-1];

  kb_sched #(
      .CARRIERS(CARRIERS),
      .LANES   (LANES),
      .ROWS    (ROWS),
      .INTERVAL(INTERVAL),
      .FLOOR   (FLOOR),
      .RD_LAT  (`KB_RD_LAT)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .rx_enable       (rx_enable),
      .rx_lock         (rx_lock),
      .skip_off        (skip_off),
      .weight          (weight),
      .credit_ok       (credit_ok),
      .win_epoch       (win_epoch),
      .win_gen         (win_gen),
      .win_active      (win_active),
      .win_oldest      (win_oldest),
      .win_retire_slot (win_retire_slot),
      .win_retire_ng   (win_retire_ng),
      .win_leave       (win_leave),
      .win_leave_next  (win_leave_next),
      .wr_valid        (wr_valid),
      .wr_addr         (wr_addr),
      .wr_nonzero      (wr_nonzero),
      .rel_valid       (rel_valid),
      .rel_carrier     (rel_carrier),
      .rel_addr        (rel_addr),
      .rel_dirty       (rel_dirty),
      .judged_rel_valid(judged_rel_valid),
      .judged_rel_addr (judged_rel_addr),
      .judged_rel_dirty(judged_rel_dirty),
      .rd_valid        (rd_valid),
      .rd_addr         (rd_addr),
      .rd_data         (rd_data),
      .eng_valid       (eng_valid),
      .eng_syndrome    (eng_syndrome),
      .eng_limit       (eng_limit),
      .eng_side        (eng_side),
      .iss_valid       (iss_valid),
      .iss_carrier     (iss_carrier),
      .iss_addr        (iss_addr),
      .interval_start  (interval_start),
      .interval_slots  (interval_slots),
      .interval_active (interval_active),
      .slots_used      (slots_used),
      .leave_nonzero   (leave_nonzero)
  );

  // The tested carrier is enabled, locked and credited, is never flushed,
  // keeps SKIP_OFF set so that every codeword not in flight is ready, and sees
  // a full window that neither moves nor changes epoch or generation. Its
  // write reports are left out because SKIP_OFF makes them irrelevant, and
  // its judged release ports stay idle so that every release of it is the
  // return above. The judged ports of the other carrier are free.
  reg [EPOCH_W-1:0] epoch_reg;
  reg [SLOTS*GEN_W-1:0] gen_reg;

  always @(posedge clk) begin
    epoch_reg <= win_epoch[TESTED*EPOCH_W+:EPOCH_W];
    gen_reg   <= win_gen[TESTED*SLOTS*GEN_W+:SLOTS*GEN_W];
  end

  always @(posedge clk) begin
    assume (rx_enable[TESTED] && rx_lock[TESTED] && credit_ok[TESTED] && !flush[TESTED]);
    assume (skip_off[TESTED]);
    assume (win_active[TESTED*SLOTS+:SLOTS] == FULL_WINDOW);
    assume (win_oldest[TESTED*SLOT_W+:SLOT_W] == OLDEST);
    assume (!win_leave[TESTED]);
    assume (!win_leave_next[TESTED]);
    assume (wr_valid[TESTED*LANES+:LANES] == {LANES{1'b0}});
    assume (judged_rel_valid[TESTED*LANES+:LANES] == {LANES{1'b0}});
    if (started_reg) begin
      assume (win_epoch[TESTED*EPOCH_W+:EPOCH_W] == epoch_reg);
      assume (win_gen[TESTED*SLOTS*GEN_W+:SLOTS*GEN_W] == gen_reg);
    end
  end

  // The interval seen from the tested carrier. It holds a checked candidate
  // in every lane from cycle SUPPLIED of the first interval after reset on,
  // and in every later cycle. With two carriers and an even interval the
  // rotation puts it first in every second decision cycle, so each of those
  // cycles takes LANES of its floor, or what is left of it.
  localparam CYCLE_W = $clog2(INTERVAL);
  localparam STEPS_W = 6;
  localparam integer INTERVAL_END_VALUE = INTERVAL - 1;
  localparam [CYCLE_W-1:0] INTERVAL_END = INTERVAL_END_VALUE[CYCLE_W-1:0];
  localparam [STEPS_W-1:0] SUPPLIED = 3;
  localparam [STEPS_W-1:0] STEPS_MAX = {STEPS_W{1'b1}};
  localparam integer FIRST_PARITY = (TESTED + 1) % 2;

  // cycles since reset, saturating, and the first interval after reset
  reg [STEPS_W-1:0] steps_reg = {STEPS_W{1'b0}};
  reg first_reg = 1'b1;

  wire [CYCLE_W-1:0] phase = u_sched.u_arb.cycle_reg;

  always @(posedge clk) begin
    if (!started_reg) begin
      steps_reg <= {STEPS_W{1'b0}};
      first_reg <= 1'b1;
    end else begin
      steps_reg <= (steps_reg == STEPS_MAX) ? steps_reg : steps_reg + 1'b1;
      if (phase == INTERVAL_END) begin
        first_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (started_reg && steps_reg >= SUPPLIED) begin
      assume (&u_sched.head_ok[TESTED*LANES+:LANES]);
    end
  end

  // Decision cycles since the floor count was last set, in which the tested
  // carrier comes first in the rotation and holds its candidates. The count
  // is set in the second last cycle of an interval, so the last decision of
  // an interval belongs to the next one.
  function [7:0] favoured;
    input [CYCLE_W-1:0] now;
    input first;
    integer decision;
    begin
      favoured = 8'd0;
      if (now != INTERVAL_END) begin
        if (!first && INTERVAL_END_VALUE % 2 == FIRST_PARITY) begin
          favoured = favoured + 8'd1;
        end
        for (decision = 0; decision < INTERVAL - 1; decision = decision + 1) begin
          if (decision < now && decision % 2 == FIRST_PARITY && (!first || decision >= SUPPLIED)) begin
            favoured = favoured + 8'd1;
          end
        end
      end
    end
  endfunction

  wire [31:0] count = {{(32 - COUNT_W) {1'b0}}, u_sched.u_arb.count_reg[TESTED*COUNT_W+:COUNT_W]};
  wire [31:0] remaining = {
    {(32 - COUNT_W) {1'b0}}, u_sched.u_arb.remaining_reg[TESTED*COUNT_W+:COUNT_W]
  };
  wire [31:0] slots = {{(32 - COUNT_W) {1'b0}}, interval_slots[TESTED*COUNT_W+:COUNT_W]};
  wire [31:0] served = LANES * {24'd0, favoured(phase, first_reg)};
  wire [LANES-1:0] issue_lanes = u_sched.u_arb.grant_reg[TESTED*LANES+:LANES];
  reg [31:0] issued;
  integer lane;

  always @(*) begin
    issued = 32'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      issued = issued + {31'd0, issue_lanes[lane]};
    end
  end

  // the harness phase follows the unit
  a_first_steps :
  assert property (@(posedge clk) !started_reg || !first_reg || steps_reg == {{(STEPS_W - CYCLE_W) {1'b0}}, phase});

  a_later_steps :
  assert property (@(posedge clk) !started_reg || first_reg || steps_reg >= SUPPLIED);

  a_first_no_start :
  assert property (@(posedge clk) !started_reg || !first_reg || !interval_start);

  // the floor left shrinks by LANES in every favoured decision cycle
  a_floor_served :
  assert property (@(posedge clk) !started_reg || remaining == 0 || remaining + served <= FLOOR);

  // the slots counted when the interval closes
  a_floor_closed :
  assert property (@(posedge clk) !started_reg || phase != INTERVAL_END || count + issued >= FLOOR);

  a_floor_recorded :
  assert property (@(posedge clk) !started_reg || first_reg || slots >= FLOOR);

  // the tested carrier gets its floor in every interval
  a_floor_met :
  assert property (@(posedge clk) !(started_reg && interval_start) || slots >= FLOOR);

  // the assumptions admit a trace to the end of the first interval
  c_first_interval :
  cover property (@(posedge clk) started_reg && interval_start);

  wire unused_outputs = ^{rd_valid, rd_addr, eng_valid, eng_syndrome, eng_limit, eng_side,
      interval_active, slots_used, leave_nonzero};

endmodule
