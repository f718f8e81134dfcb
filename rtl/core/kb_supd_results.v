module kb_supd_results #(
    parameter LANES   = 16,
    parameter LANE_W  = 4,
    parameter WIDTH   = 44,
    parameter DEPTH   = 16,
    parameter PTR_W   = 4,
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

  reg  [      PTR_W:0] write_ptr_reg;
  reg  [      PTR_W:0] read_ptr_reg;
  reg  [    LANES-1:0] taken_reg;

  // one write port, one entry per return cycle
  reg  [    LANES-1:0] mask_reg      [0:DEPTH-1];
  reg  [LANES*WIDTH-1:0] entry_reg   [0:DEPTH-1];

  wire                 push = |push_mask;
  wire                 empty = (write_ptr_reg == read_ptr_reg);
  wire [    LANES-1:0] head_mask = mask_reg[read_ptr_reg[PTR_W-1:0]];
  wire [LANES*WIDTH-1:0] head_entry = entry_reg[read_ptr_reg[PTR_W-1:0]];
  wire [    LANES-1:0] left = empty ? {LANES{1'b0}} : (head_mask & ~taken_reg);

  always @(posedge clk) begin
    if (push) begin
      mask_reg[write_ptr_reg[PTR_W-1:0]]  <= push_mask;
      entry_reg[write_ptr_reg[PTR_W-1:0]] <= push_data;
    end
  end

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
          head_data[index*WIDTH+:WIDTH] = head_entry[lane*WIDTH+:WIDTH];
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

  wire advance = !empty && ((left & ~moved) == {LANES{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr_reg <= {(PTR_W + 1) {1'b0}};
      read_ptr_reg  <= {(PTR_W + 1) {1'b0}};
      taken_reg     <= {LANES{1'b0}};
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (advance) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
        taken_reg    <= {LANES{1'b0}};
      end else begin
        taken_reg <= taken_reg | moved;
      end
    end
  end

  wire [PTR_W:0] used = write_ptr_reg - read_ptr_reg;
  assign count = {{(COUNT_W - PTR_W - 1) {1'b0}}, used};

endmodule
