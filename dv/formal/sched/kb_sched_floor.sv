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
    assume (wr_valid[TESTED*LANES+:LANES] == {LANES{1'b0}});
    assume (judged_rel_valid[TESTED*LANES+:LANES] == {LANES{1'b0}});
    if (started_reg) begin
      assume (win_epoch[TESTED*EPOCH_W+:EPOCH_W] == epoch_reg);
      assume (win_gen[TESTED*SLOTS*GEN_W+:SLOTS*GEN_W] == gen_reg);
    end
  end

  // Helper lemmas, checked in every step before the floor itself. They hold
  // for two carriers, where the rotation puts the tested carrier first in
  // every second cycle.
  localparam OTHER = 1 - TESTED;
  localparam CYCLE_W = $clog2(INTERVAL);
  localparam [COUNT_W-1:0] FLOOR_COUNT = FLOOR;
  localparam [5:0] SUPPLIED_STEP = 6'd4;
  localparam [5:0] SERVED_STEP = 6'd6;
  localparam [CYCLE_W-1:0] FIRST_READ = 4;

  reg [5:0] steps_reg = 6'd0;
  reg first_reg = 1'b1;
  reg below_decided_reg = 1'b0;
  reg below_read_reg = 1'b0;
  reg all_read_reg = 1'b0;
  reg [COUNT_W-1:0] bound_reg = {COUNT_W{1'b0}};
  reg tick_reg = 1'b0;

  wire [CYCLE_W-1:0] phase = u_sched.u_arb.cycle_reg;
  wire [COUNT_W-1:0] count = u_sched.u_arb.count_reg[TESTED*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] remaining = u_sched.u_arb.remaining_reg[TESTED*COUNT_W+:COUNT_W];
  wire all_read = &rd_valid[TESTED*LANES+:LANES];
  wire [COUNT_W-1:0] bound_step = bound_reg + LANES;
  wire counting = !first_reg || phase >= FIRST_READ;

  always @(posedge clk) begin
    steps_reg <= (steps_reg == 6'd63) ? steps_reg : steps_reg + 1'b1;
    if (started_reg && interval_start) begin
      first_reg <= 1'b0;
    end
    below_decided_reg <= remaining >= LANES;
    below_read_reg <= below_decided_reg;
    all_read_reg <= all_read;

    // the bound grows by LANES every second read cycle of the interval
    // the first reads after reset come four cycles into the interval
    if (!started_reg || interval_start) begin
      bound_reg <= {COUNT_W{1'b0}};
      tick_reg  <= started_reg;
    end else if (counting) begin
      tick_reg <= ~tick_reg;
      if (tick_reg) begin
        bound_reg <= (bound_step > FLOOR_COUNT) ? FLOOR_COUNT : bound_step;
      end
    end
  end

  // Ready work in the sense of the floor: from the fourth cycle after reset,
  // when the first candidates can be at the head, every lane holds a checked
  // candidate of the tested carrier.
  always @(posedge clk) begin
    if (steps_reg >= SUPPLIED_STEP) begin
      assume (&u_sched.head_ok[TESTED*LANES+:LANES]);
    end
  end

  // with LANES or more of its floor left it reads in every lane in one of two cycles
  a_served :
  assert property (@(posedge clk) steps_reg < SERVED_STEP || !below_read_reg
      || !below_decided_reg || all_read || all_read_reg);

  // the count of the interval keeps up with the bound
  a_count_bound :
  assert property (@(posedge clk) !started_reg || interval_start || count >= bound_reg);

  // the tested carrier gets its floor in every interval
  a_floor_met :
  assert property (@(posedge clk) !(started_reg && interval_start)
      || interval_slots[TESTED*COUNT_W+:COUNT_W] >= FLOOR);

  // the assumptions admit a trace to the end of the first interval
  c_first_interval :
  cover property (@(posedge clk) started_reg && interval_start);

  wire unused_outputs = ^{rd_valid, rd_addr, eng_valid, eng_syndrome, eng_limit, eng_side,
      interval_active, slots_used, leave_nonzero};

endmodule
