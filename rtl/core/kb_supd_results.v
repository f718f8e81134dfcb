module kb_supd_results #(
    parameter LANES   = 16,
    parameter LANE_W  = 4,
    parameter WIDTH   = 44,
    parameter DEPTH   = 16,
    parameter READS   = 4,
    parameter POP_W   = 3,
    parameter COUNT_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // the corrected results of one return cycle, one slot per lane
    input wire [      LANES-1:0] push_mask,
    input wire [LANES*WIDTH-1:0] push_data,

    // the next results of the head entry in lane order
    input  wire [       POP_W-1:0] pop,
    output reg  [       READS-1:0] head_valid,
    output reg  [READS*LANE_W-1:0] head_lane,
    output reg  [ READS*WIDTH-1:0] head_data,
    output wire [     COUNT_W-1:0] count
);

  localparam ENTRY_W = LANES + LANES * WIDTH;

  // one entry per return cycle: slot mask and slots
  wire                     push = |push_mask;
  wire                     queued;
  wire [      ENTRY_W-1:0] head_entry;
  wire                     advance;
  wire                     leave;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     drop;
  wire [        DEPTH-1:0] entry_valid;
  wire [        DEPTH-1:0] entry_live;
  wire [DEPTH*ENTRY_W-1:0] entry_data;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [        LANES-1:0] taken_reg;
  reg  [      COUNT_W-1:0] count_reg;

  kb_credit_queue #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .kill       (clear),
      .push       (push),
      .push_data  ({push_data, push_mask}),
      .head_valid (queued),
      .head_data  (head_entry),
      .pop        (advance),
      .drop       (drop),
      .credit     (leave),
      .entry_valid(entry_valid),
      .entry_live (entry_live),
      .entry_data (entry_data)
  );

  wire [LANES-1:0] left = queued ? (head_entry[LANES-1:0] & ~taken_reg) : {LANES{1'b0}};

  // first READS results left in the head entry, and those taken by the pop
  reg [LANES*(POP_W+1)-1:0] rank;

  always @(*) begin : select
    integer lane;
    integer index;
    reg [POP_W:0] count_left;
    head_valid = {READS{1'b0}};
    head_lane  = {READS * LANE_W{1'b0}};
    head_data  = {READS * WIDTH{1'b0}};
    count_left = {(POP_W + 1) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      rank[lane*(POP_W+1)+:POP_W+1] = count_left;
      for (index = 0; index < READS; index = index + 1) begin
        if (left[lane] && (count_left == index[POP_W:0])) begin
          head_valid[index] = 1'b1;
          head_lane[index*LANE_W+:LANE_W] = lane[LANE_W-1:0];
          head_data[index*WIDTH+:WIDTH] = head_entry[LANES+lane*WIDTH+:WIDTH];
        end
      end
      count_left = count_left + {{POP_W{1'b0}}, left[lane]};
    end
  end

  reg [LANES-1:0] moved;

  always @(*) begin : take
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      moved[lane] = left[lane] && (rank[lane*(POP_W+1)+:POP_W+1] < {1'b0, pop});
    end
  end

  assign advance = queued && ((left & ~moved) == {LANES{1'b0}});

  // entries count until the cycle after they leave, dead ones included
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      taken_reg <= {LANES{1'b0}};
    end else if (advance) begin
      taken_reg <= {LANES{1'b0}};
    end else begin
      taken_reg <= taken_reg | moved;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, leave};
    end
  end

  assign count = count_reg;

endmodule
