`include "kb_defs.vh"

// the judging backlog of kb_supd alone at two carriers and four lanes, with the carrier slices
// and the flip budget cut free, every input free, reset in the first cycle and free later
module kb_supd_backlog_part #(
    parameter CARRIERS  = `KB_PROOF_CARRIERS,
    parameter LANES     = `KB_PROOF_LANES,
    parameter ROWS      = `KB_PROOF_ROWS,
    parameter CARRIER_W = 1,
    parameter Q_W       = $clog2((ROWS + LANES - 1) / LANES),
    parameter ADDR_W    = `KB_SLOT_W + Q_W,
    parameter SIDE_W    = CARRIER_W + `KB_EPOCH_W + `KB_SLOT_W + `KB_GEN_W + Q_W,
    parameter FT_BANKS  = `KB_FT_BANKS
) (
    input wire clk,
    input wire rst_in,

    input wire [          LANES-1:0] res_valid,
    input wire [        LANES*2-1:0] res_status,
    input wire [        LANES*2-1:0] res_count,
    input wire [LANES*`KB_POS_W-1:0] res_pos0,
    input wire [LANES*`KB_POS_W-1:0] res_pos1,
    input wire [LANES*`KB_POS_W-1:0] res_pos2,
    input wire [   LANES*SIDE_W-1:0] res_side,

    input wire [          LANES-1:0] iss_valid,
    input wire [LANES*CARRIER_W-1:0] iss_carrier,
    input wire [   LANES*ADDR_W-1:0] iss_addr,

    input wire [            CARRIERS*`KB_EPOCH_W-1:0] win_epoch,
    input wire [CARRIERS*`KB_SET_SLOTS*`KB_GEN_W-1:0] win_gen,
    input wire [          CARRIERS*`KB_SET_SLOTS-1:0] win_active,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_forming,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_oldest,
    input wire [             CARRIERS*`KB_SLOT_W-1:0] win_retire_slot,
    input wire [          CARRIERS*(`KB_ROW_W+1)-1:0] win_retire_ng,
    input wire [                        CARRIERS-1:0] win_leave,
    input wire [                        CARRIERS-1:0] skip_off,

    input wire [CARRIERS*LANES-1:0] sd_credit,
    input wire [CARRIERS*FT_BANKS-1:0] ft_credit
);

  localparam EPOCH_W = `KB_EPOCH_W;
  localparam BACKLOG_W = `KB_BACKLOG_W;
  localparam EPOCH_LSB = SIDE_W - CARRIER_W - EPOCH_W;
  localparam WORK_W = 8;
  localparam [BACKLOG_W:0] LARGEST = {1'b0, {BACKLOG_W{1'b1}}};

  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire rst_n = started_reg && rst_in;

  wire [CARRIERS*BACKLOG_W-1:0] result_backlog;

  kb_supd #(
      .CARRIERS(CARRIERS),
      .LANES   (LANES),
      .ROWS    (ROWS)
  ) u_supd (
      .clk            (clk),
      .rst_n          (rst_n),
      .res_valid      (res_valid),
      .res_status     (res_status),
      .res_count      (res_count),
      .res_pos0       (res_pos0),
      .res_pos1       (res_pos1),
      .res_pos2       (res_pos2),
      .res_side       (res_side),
      .iss_valid      (iss_valid),
      .iss_carrier    (iss_carrier),
      .iss_addr       (iss_addr),
      .win_epoch      (win_epoch),
      .win_gen        (win_gen),
      .win_active     (win_active),
      .win_forming    (win_forming),
      .win_oldest     (win_oldest),
      .win_retire_slot(win_retire_slot),
      .win_retire_ng  (win_retire_ng),
      .win_leave      (win_leave),
      .skip_off       (skip_off),
      .sd_credit      (sd_credit),
      .ft_credit      (ft_credit),
      .result_backlog (result_backlog)
  );

  // The flush of each slice is its one-line epoch compare, against the epoch
  // of the cycle before, which is 0 after reset.
  reg [CARRIERS*EPOCH_W-1:0] epoch_reg;

  always @(posedge clk) begin
    epoch_reg <= rst_n ? win_epoch : {(CARRIERS * EPOCH_W) {1'b0}};
  end

  genvar c;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_flush
      always @(*) begin
        assume (u_supd.flush[c] == (win_epoch[c*EPOCH_W+:EPOCH_W] != epoch_reg[c*EPOCH_W+:EPOCH_W]));
      end
    end
  endgenerate

  // The backlog counted again from the rule of Scan order in doc/interface.rst:
  // the corrected results of the carrier's current epoch that enter its
  // queue in a cycle add max(ceil(n / 4), ceil(f / 2)) in the next cycle, one
  // is served per cycle, the count saturates and a flush clears it.
  reg [LANES-1:0] valid_reg;
  reg [LANES*2-1:0] status_reg;
  reg [LANES*2-1:0] count_reg;
  reg [LANES*SIDE_W-1:0] side_reg;
  reg settled_reg = 1'b0;

  always @(posedge clk) begin
    valid_reg   <= rst_n ? res_valid : {LANES{1'b0}};
    status_reg  <= res_status;
    count_reg   <= res_count;
    side_reg    <= res_side;
    settled_reg <= rst_n;
  end

  reg [CARRIERS*WORK_W-1:0] work;
  integer carrier;
  integer lane;
  reg [WORK_W-1:0] results;
  reg [WORK_W-1:0] flips;

  always @(*) begin
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      results = {WORK_W{1'b0}};
      flips   = {WORK_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (valid_reg[lane] && status_reg[lane*2+:2] == 2'd1
            && side_reg[lane*SIDE_W+SIDE_W-CARRIER_W+:CARRIER_W] == carrier[CARRIER_W-1:0]
            && side_reg[lane*SIDE_W+EPOCH_LSB+:EPOCH_W] == win_epoch[carrier*EPOCH_W+:EPOCH_W]
            && win_epoch[carrier*EPOCH_W+:EPOCH_W] == epoch_reg[carrier*EPOCH_W+:EPOCH_W]) begin
          results = results + 1'b1;
          flips   = flips + {{(WORK_W - 2) {1'b0}}, count_reg[lane*2+:2]};
        end
      end
      work[carrier*WORK_W+:WORK_W] = ((results + 8'd3) / 8'd4 > (flips + 8'd1) / 8'd2) ? (results + 8'd3) / 8'd4
          : (flips + 8'd1) / 8'd2;
    end
  end

  reg [CARRIERS*WORK_W-1:0] pending_reg;
  reg [CARRIERS*(BACKLOG_W+1)-1:0] counted_reg;
  reg [WORK_W+BACKLOG_W:0] total;

  always @(posedge clk) begin
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      total = counted_reg[carrier*(BACKLOG_W+1)+:BACKLOG_W+1] + pending_reg[carrier*WORK_W+:WORK_W]
          - (counted_reg[carrier*(BACKLOG_W+1)+:BACKLOG_W+1] != 0);
      if (!rst_n || win_epoch[carrier*EPOCH_W+:EPOCH_W] != epoch_reg[carrier*EPOCH_W+:EPOCH_W]) begin
        pending_reg[carrier*WORK_W+:WORK_W] <= {WORK_W{1'b0}};
        counted_reg[carrier*(BACKLOG_W+1)+:BACKLOG_W+1] <= {(BACKLOG_W + 1) {1'b0}};
      end else begin
        pending_reg[carrier*WORK_W+:WORK_W] <= work[carrier*WORK_W+:WORK_W];
        counted_reg[carrier*(BACKLOG_W+1)+:BACKLOG_W+1] <= (total > LARGEST) ? LARGEST : total[BACKLOG_W:0];
      end
    end
  end

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
      a_backlog_rule :
      assert property (@(posedge clk) !rst_n || !settled_reg
          || {1'b0, result_backlog[c*BACKLOG_W+:BACKLOG_W]} == counted_reg[c*(BACKLOG_W+1)+:BACKLOG_W+1]);
    end
  endgenerate

endmodule
