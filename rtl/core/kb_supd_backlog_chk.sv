`include "kb_defs.vh"

// result_backlog of kb_supd, counted again from the engine results and the
// window epoch at the ports
module kb_supd_backlog_chk #(
    parameter CARRIERS  = `KB_CARRIERS,
    parameter LANES     = `KB_LANES,
    parameter SIDE_W    = 18,
    parameter BACKLOG_W = `KB_BACKLOG_W
) (
    input wire clk,
    input wire rst_n,

    input wire [       LANES-1:0] res_valid,
    input wire [     LANES*2-1:0] res_status,
    input wire [     LANES*2-1:0] res_count,
    input wire [LANES*SIDE_W-1:0] res_side,

    input wire [  CARRIERS*`KB_EPOCH_W-1:0] win_epoch,
    input wire [CARRIERS*BACKLOG_W-1:0] result_backlog
);

  localparam EPOCH_W = `KB_EPOCH_W;
  localparam CARRIER_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1;
  localparam EPOCH_LSB = SIDE_W - CARRIER_W - EPOCH_W;
  localparam integer LARGEST = (1 << BACKLOG_W) - 1;

  // results one cycle after the engines, as the result stage holds them
  reg [LANES-1:0] valid_reg;
  reg [LANES*2-1:0] status_reg;
  reg [LANES*2-1:0] count_reg;
  reg [LANES*SIDE_W-1:0] side_reg;
  reg [CARRIERS*EPOCH_W-1:0] epoch_reg;
  reg settled_reg;

  always @(posedge clk) begin
    valid_reg   <= rst_n ? res_valid : {LANES{1'b0}};
    status_reg  <= res_status;
    count_reg   <= res_count;
    side_reg    <= res_side;
    epoch_reg   <= rst_n ? win_epoch : {(CARRIERS * EPOCH_W) {1'b0}};
    settled_reg <= rst_n;
  end

  // work of the corrected current results of each carrier that enter its queue
  integer work[0:CARRIERS-1];
  integer carrier;
  integer lane;

  always @(*) begin
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin : count_work
      integer results;
      integer flips;
      results = 0;
      flips = 0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (valid_reg[lane] && status_reg[lane*2+:2] == 2'd1
            && side_reg[lane*SIDE_W+SIDE_W-CARRIER_W+:CARRIER_W] == carrier[CARRIER_W-1:0]
            && side_reg[lane*SIDE_W+EPOCH_LSB+:EPOCH_W] == win_epoch[carrier*EPOCH_W+:EPOCH_W]
            && win_epoch[carrier*EPOCH_W+:EPOCH_W] == epoch_reg[carrier*EPOCH_W+:EPOCH_W]) begin
          results = results + 1;
          flips = flips + {30'd0, count_reg[lane*2+:2]};
        end
      end
      work[carrier] = ((results + 3) / 4 > (flips + 1) / 2) ? (results + 3) / 4 : (flips + 1) / 2;
    end
  end

  integer pending[0:CARRIERS-1];
  integer backlog[0:CARRIERS-1];

  always @(posedge clk) begin
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      if (!rst_n || win_epoch[carrier*EPOCH_W+:EPOCH_W] != epoch_reg[carrier*EPOCH_W+:EPOCH_W]) begin
        pending[carrier] <= 0;
        backlog[carrier] <= 0;
      end else begin
        pending[carrier] <= work[carrier];
        backlog[carrier] <= (backlog[carrier] > 0 ? backlog[carrier] - 1 : 0) + pending[carrier] > LARGEST
            ? LARGEST : (backlog[carrier] > 0 ? backlog[carrier] - 1 : 0) + pending[carrier];
      end
    end
  end

  genvar c;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
      a_backlog_counted :
      assert property (@(posedge clk) disable iff (!rst_n || !settled_reg)
          result_backlog[c*BACKLOG_W+:BACKLOG_W] == backlog[c][BACKLOG_W-1:0]);
    end
  endgenerate

endmodule

bind kb_supd kb_supd_backlog_chk #(
    .CARRIERS (CARRIERS),
    .LANES    (LANES),
    .SIDE_W   (SIDE_W),
    .BACKLOG_W(BACKLOG_W)
) u_kb_supd_backlog_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .res_valid     (res_valid),
    .res_status    (res_status),
    .res_count     (res_count),
    .res_side      (res_side),
    .win_epoch     (win_epoch),
    .result_backlog(result_backlog)
);
