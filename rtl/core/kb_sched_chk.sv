`include "kb_defs.vh"

module kb_sched_chk #(
    parameter CARRIERS  = `KB_CARRIERS,
    parameter LANES     = `KB_LANES,
    parameter INTERVAL  = `KB_INTERVAL,
    parameter FLOOR     = `KB_FLOOR,
    parameter CARRIER_W = 2,
    parameter ADDR_W    = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [CARRIERS-1:0] flush,
    input wire [CARRIERS-1:0] rx_enable,
    input wire [CARRIERS-1:0] rx_lock,
    input wire [CARRIERS-1:0] credit_ok,

    input wire [          2*LANES-1:0] rel_valid,
    input wire [2*LANES*CARRIER_W-1:0] rel_carrier,
    input wire [   2*LANES*ADDR_W-1:0] rel_addr,

    input wire [       CARRIERS*LANES-1:0] rd_valid,
    input wire [CARRIERS*LANES*ADDR_W-1:0] rd_addr,

    input wire [          LANES-1:0] iss_valid,
    input wire [LANES*CARRIER_W-1:0] iss_carrier,
    input wire [   LANES*ADDR_W-1:0] iss_addr,

    input wire [CARRIERS*LANES-1:0] ready_any,
    input wire [CARRIERS*LANES-1:0] grant
);

  localparam SLOT_W = `KB_SLOT_W;
  localparam Q_W = ADDR_W - SLOT_W;
  localparam RPL = 1 << Q_W;
  localparam POSITIONS = `KB_SET_SLOTS * RPL;
  localparam CYCLE_W = $clog2(INTERVAL);
  localparam COUNT_W = $clog2(LANES * INTERVAL + 1);
  localparam integer INTERVAL_END_VALUE = INTERVAL - 1;
  localparam [CYCLE_W-1:0] INTERVAL_END = INTERVAL_END_VALUE[CYCLE_W-1:0];
  localparam [COUNT_W-1:0] FLOOR_COUNT = FLOOR[COUNT_W-1:0];

  wire [CARRIERS-1:0] ranked = rx_enable & rx_lock & credit_ok & ~flush;

  // own interval count of the decisions
  reg [CYCLE_W-1:0] cycle_reg;
  reg [COUNT_W-1:0] count_reg[0:CARRIERS-1];
  reg [CARRIERS-1:0] below;
  reg [COUNT_W-1:0] granted[0:CARRIERS-1];
  integer carrier;
  integer lane;

  always @(*) begin
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      below[carrier]   = count_reg[carrier] < FLOOR_COUNT;
      granted[carrier] = count_reg[carrier];
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        granted[carrier] = granted[carrier] + {{(COUNT_W - 1) {1'b0}}, grant[carrier*LANES+lane]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg <= {CYCLE_W{1'b0}};
      for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
        count_reg[carrier] <= {COUNT_W{1'b0}};
      end
    end else begin
      cycle_reg <= (cycle_reg == INTERVAL_END) ? {CYCLE_W{1'b0}} : cycle_reg + 1'b1;
      for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
        count_reg[carrier] <= (cycle_reg == INTERVAL_END) ? {COUNT_W{1'b0}} : granted[carrier];
      end
    end
  end

  // own in-flight record, from the reads and the releases at the ports
  reg [POSITIONS-1:0] inflight_reg[0:CARRIERS*LANES-1];
  reg [POSITIONS-1:0] issued_bits[0:CARRIERS*LANES-1];
  reg [POSITIONS-1:0] released_bits[0:CARRIERS*LANES-1];
  integer slice;
  integer port;

  always @(*) begin
    for (slice = 0; slice < CARRIERS * LANES; slice = slice + 1) begin
      issued_bits[slice] = rd_valid[slice] ? (1 << rd_addr[slice*ADDR_W+:ADDR_W]) : {POSITIONS{1'b0}};
      released_bits[slice] = {POSITIONS{1'b0}};
    end
    for (port = 0; port < 2 * LANES; port = port + 1) begin
      if (rel_valid[port]) begin
        slice = rel_carrier[port*CARRIER_W+:CARRIER_W] * LANES + port % LANES;
        released_bits[slice] = released_bits[slice] | (1 << rel_addr[port*ADDR_W+:ADDR_W]);
      end
    end
  end

  always @(posedge clk) begin
    for (slice = 0; slice < CARRIERS * LANES; slice = slice + 1) begin
      if (!rst_n || flush[slice/LANES]) begin
        inflight_reg[slice] <= {POSITIONS{1'b0}};
      end else begin
        inflight_reg[slice] <= (inflight_reg[slice] & ~released_bits[slice]) | issued_bits[slice];
      end
    end
  end

  genvar c;
  genvar l;
  genvar other;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      reg [CARRIERS-1:0] lane_reads;
      reg [CARRIERS-1:0] lane_grants;
      integer index;

      always @(*) begin
        for (index = 0; index < CARRIERS; index = index + 1) begin
          lane_reads[index]  = rd_valid[index*LANES+l];
          lane_grants[index] = grant[index*LANES+l];
        end
      end

      a_one_issue_per_lane :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_reads));

      a_issue_event :
      assert property (@(posedge clk) disable iff (!rst_n) iss_valid[l] == |lane_reads);

      // a lane with ready work for a ranked carrier always issues
      a_work_conserving :
      assert property (@(posedge clk) disable iff (!rst_n) |(lane_ready(
          ready_any, l
      ) & ranked) |-> |lane_grants);

      for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
        localparam INDEX = c * LANES + l;

        a_issue_event_fields :
        assert property (@(posedge clk) disable iff (!rst_n)
            rd_valid[INDEX] |-> iss_carrier[l*CARRIER_W+:CARRIER_W] == c
                && iss_addr[l*ADDR_W+:ADDR_W] == rd_addr[INDEX*ADDR_W+:ADDR_W]);

        a_single_in_flight :
        assert property (@(posedge clk) disable iff (!rst_n)
            rd_valid[INDEX] |-> !inflight_reg[INDEX][rd_addr[INDEX*ADDR_W+:ADDR_W]]);

        a_uncredited_never_issued :
        assert property (@(posedge clk) disable iff (!rst_n)
            grant[INDEX] |-> credit_ok[c] && rx_enable[c] && rx_lock[c] && !flush[c]);

        // registered copy, so that no sampled-value function sits inside the
        // generate loop
        reg grant_reg;

        always @(posedge clk) begin
          grant_reg <= grant[INDEX];
        end

        a_read_after_grant :
        assert property (@(posedge clk) disable iff (!rst_n) rd_valid[INDEX] == grant_reg);

        a_granted_has_work :
        assert property (@(posedge clk) disable iff (!rst_n) grant[INDEX] |-> ready_any[INDEX]);

        for (other = 0; other < CARRIERS; other = other + 1) begin : g_other
          if (other != c) begin : g_floor
            a_floor_first :
            assert property (@(posedge clk) disable iff (!rst_n)
                grant[INDEX] && !below[c] |-> !(ranked[other] && below[other]
                    && ready_any[other*LANES+l]));
          end
        end
      end
    end
  endgenerate

  function [CARRIERS-1:0] lane_ready;
    input [CARRIERS*LANES-1:0] ready;
    input integer lane_index;
    integer index;
    begin
      for (index = 0; index < CARRIERS; index = index + 1) begin
        lane_ready[index] = ready[index*LANES+lane_index];
      end
    end
  endfunction

endmodule

// the lane checker is bound to every kb_sched_lane and shares this file with
// the unit checker, so the file name matches only the first module
/* verilator lint_off DECLFILENAME */
module kb_sched_lane_chk #(
    parameter LANE   = 0,
    parameter LANES  = `KB_LANES,
    parameter ROWS   = `KB_ROWS,
    parameter ADDR_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                     flush,
    input wire                     skip_off,
    input wire [`KB_SET_SLOTS-1:0] slot_active,
    input wire                     leave,
    input wire [   `KB_SLOT_W-1:0] leave_slot,

    input wire                wr_valid,
    input wire [  ADDR_W-1:0] wr_addr,
    input wire                wr_nonzero,
    input wire [         1:0] rel_valid,
    input wire [2*ADDR_W-1:0] rel_addr,
    input wire [         1:0] rel_dirty,

    input wire                                              grant,
    input wire                                              ready_any,
    input wire [                                ADDR_W-1:0] pick_addr,
    input wire [                                ADDR_W-1:0] pointer_reg,
    input wire [`KB_SET_SLOTS*(1<<(ADDR_W-`KB_SLOT_W))-1:0] dirty_reg
);

  localparam SLOTS = `KB_SET_SLOTS;
  localparam Q_W = ADDR_W - `KB_SLOT_W;
  localparam RPL = 1 << Q_W;
  localparam POSITIONS = SLOTS * RPL;

  localparam [POSITIONS-1:0] ONE = {{(POSITIONS - 1) {1'b0}}, 1'b1};

  function [POSITIONS-1:0] row_exists;
    input integer lane;
    integer position;
    begin
      for (position = 0; position < POSITIONS; position = position + 1) begin
        row_exists[position] = LANES * (position % RPL) + lane < ROWS;
      end
    end
  endfunction

  localparam [POSITIONS-1:0] EXISTS = row_exists(LANE);

  // own record of dirty and in-flight codewords
  reg     [POSITIONS-1:0] dirty_model_reg;
  reg     [POSITIONS-1:0] inflight_model_reg;
  reg     [POSITIONS-1:0] active_bits;
  reg     [POSITIONS-1:0] leave_bits;
  integer                 slot;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      active_bits[slot*RPL+:RPL] = {RPL{slot_active[slot]}};
      leave_bits[slot*RPL+:RPL]  = {RPL{leave && leave_slot == slot[`KB_SLOT_W-1:0]}};
    end
  end

  wire [POSITIONS-1:0] write_bits = wr_valid ? ONE << wr_addr : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] issue_bits = grant ? ONE << pick_addr : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] release0_bits = rel_valid[0] ? ONE << rel_addr[0+:ADDR_W] : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] release1_bits = rel_valid[1] ? ONE << rel_addr[ADDR_W+:ADDR_W] : {POSITIONS{1'b0}};

  wire [POSITIONS-1:0] ready_model = EXISTS & active_bits & ~inflight_model_reg
      & (dirty_model_reg | {POSITIONS{skip_off}});
  wire [POSITIONS-1:0] drop_bits = {POSITIONS{flush}} | leave_bits;
  wire [POSITIONS-1:0] set_bits = (wr_nonzero ? write_bits : {POSITIONS{1'b0}})
      | (rel_dirty[0] ? release0_bits & active_bits : {POSITIONS{1'b0}})
      | (rel_dirty[1] ? release1_bits & active_bits : {POSITIONS{1'b0}});
  wire [POSITIONS-1:0] clear_bits = issue_bits | (wr_nonzero ? {POSITIONS{1'b0}} : write_bits);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      dirty_model_reg    <= {POSITIONS{1'b0}};
      inflight_model_reg <= {POSITIONS{1'b0}};
    end else begin
      dirty_model_reg <= ~drop_bits & (set_bits | (dirty_model_reg & ~clear_bits));
      inflight_model_reg <= (inflight_model_reg & ~release0_bits & ~release1_bits) | issue_bits;
    end
  end

  // no ready position between the pointer and the issued one
  wire [2*POSITIONS-1:0] doubled = {ready_model, ready_model};
  wire [POSITIONS-1:0] rotated = doubled[{1'b0, pointer_reg}+:POSITIONS];
  wire [ADDR_W-1:0] distance = (pick_addr >= pointer_reg) ? pick_addr - pointer_reg
      : pick_addr + POSITIONS[ADDR_W-1:0] - pointer_reg;
  wire skipped = |(rotated & ((ONE << distance) - 1'b1));

  a_ready_matches :
  assert property (@(posedge clk) disable iff (!rst_n) ready_any == |ready_model);

  a_issued_was_ready :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> ready_model[pick_addr]);

  a_scan_order :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !skipped);

  a_pointer_moves_past :
  assert property (@(posedge clk) disable iff (!rst_n || flush) grant |=> pointer_reg == (($past(
      pick_addr
  ) + 1) % POSITIONS));

  a_set_beats_clear :
  assert property (@(posedge clk) disable iff (!rst_n) 1 |=> ((($past(
      set_bits
  ) & $past(
      clear_bits
  ) & ~$past(
      drop_bits
  )) & ~dirty_reg) == 0));

endmodule
/* verilator lint_on DECLFILENAME */

bind kb_sched kb_sched_chk #(
    .CARRIERS (CARRIERS),
    .LANES    (LANES),
    .INTERVAL (INTERVAL),
    .FLOOR    (FLOOR),
    .CARRIER_W(CARRIER_W),
    .ADDR_W   (ADDR_W)
) u_kb_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .rx_enable(rx_enable),
    .rx_lock(rx_lock),
    .credit_ok(credit_ok),
    .rel_valid(rel_valid),
    .rel_carrier(rel_carrier),
    .rel_addr(rel_addr),
    .rd_valid(rd_valid),
    .rd_addr(rd_addr),
    .iss_valid(iss_valid),
    .iss_carrier(iss_carrier),
    .iss_addr(iss_addr),
    .ready_any(ready_any),
    .grant(grant)
);

bind kb_sched_lane kb_sched_lane_chk #(
    .LANE  (LANE),
    .LANES (LANES),
    .ROWS  (ROWS),
    .ADDR_W(ADDR_W)
) u_kb_sched_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .skip_off(skip_off),
    .slot_active(slot_active),
    .leave(leave),
    .leave_slot(leave_slot),
    .wr_valid(wr_valid),
    .wr_addr(wr_addr),
    .wr_nonzero(wr_nonzero),
    .rel_valid(rel_valid),
    .rel_addr(rel_addr),
    .rel_dirty(rel_dirty),
    .grant(grant),
    .ready_any(ready_any),
    .pick_addr(pick_addr),
    .pointer_reg(pointer_reg),
    .dirty_reg(dirty_reg)
);
