module kb_supd_queue #(
    parameter WIDTH = 48,
    parameter LANES = 16,
    parameter DEPTH = 128,
    parameter READS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // one entry per lane, taken in lane order
    input wire [      LANES-1:0] push_valid,
    input wire [LANES*WIDTH-1:0] push_data,

    // the first READS entries, popped from the front
    input  wire [$clog2(READS+1)-1:0] pop,
    output wire [          READS-1:0] head_valid,
    output wire [    READS*WIDTH-1:0] head_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam LANE_W = $clog2(LANES);
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam ROWS_PER_BANK = DEPTH / LANES;
  localparam ROW_W = $clog2(ROWS_PER_BANK);
  localparam RANK_W = LANE_W + 1;
  localparam POP_W = $clog2(READS + 1);

  reg [       PTR_W-1:0] write_ptr_reg;
  reg [       PTR_W-1:0] read_ptr_reg;
  reg [     COUNT_W-1:0] count_reg;

  // rank of each pushing lane among the pushing lanes
  reg [LANES*RANK_W-1:0] rank;
  reg [      RANK_W-1:0] push_count;

  always @(*) begin : rank_logic
    integer lane;
    push_count = {RANK_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      rank[lane*RANK_W+:RANK_W] = push_count;
      push_count = push_count + {{(RANK_W - 1) {1'b0}}, push_valid[lane]};
    end
  end

  // bank b holds the positions p with p mod LANES = b, so the k-th push of a cycle and
  // the k-th read of a cycle each land in a different bank
  wire [LANES*WIDTH-1:0] bank_head;

  genvar b;
  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_bank
      wire [LANE_W-1:0] offset = b[LANE_W-1:0] - write_ptr_reg[LANE_W-1:0];
      wire [LANE_W-1:0] read_offset = b[LANE_W-1:0] - read_ptr_reg[LANE_W-1:0];
      wire [LANE_W:0] write_low = {1'b0, write_ptr_reg[LANE_W-1:0]} + {1'b0, offset};
      wire [LANE_W:0] read_low = {1'b0, read_ptr_reg[LANE_W-1:0]} + {1'b0, read_offset};
      wire write = ({1'b0, offset} < push_count) && !clear;
      wire [ROW_W-1:0] write_row = write_ptr_reg[PTR_W-1-:ROW_W] +
          {{(ROW_W - 1) {1'b0}}, write_low[LANE_W]};
      wire [ROW_W-1:0] read_row = read_ptr_reg[PTR_W-1-:ROW_W] +
          {{(ROW_W - 1) {1'b0}}, read_low[LANE_W]};
      reg [WIDTH-1:0] write_data;

      always @(*) begin : select
        integer lane;
        write_data = {WIDTH{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (push_valid[lane] && (rank[lane*RANK_W+:RANK_W] == {1'b0, offset})) begin
            write_data = write_data | push_data[lane*WIDTH+:WIDTH];
          end
        end
      end

      // small register file per bank, read without latency
      reg [WIDTH-1:0] entry_reg[0:ROWS_PER_BANK-1];

      always @(posedge clk) begin
        if (write) begin
          entry_reg[write_row] <= write_data;
        end
      end

      assign bank_head[b*WIDTH+:WIDTH] = entry_reg[read_row];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      write_ptr_reg <= write_ptr_reg + {{(PTR_W - RANK_W) {1'b0}}, push_count};
      read_ptr_reg <= read_ptr_reg + {{(PTR_W - POP_W) {1'b0}}, pop};
      count_reg <= count_reg + {{(COUNT_W - RANK_W) {1'b0}}, push_count} -
          {{(COUNT_W - POP_W) {1'b0}}, pop};
    end
  end

  // head reads
  genvar index;
  generate
    for (index = 0; index < READS; index = index + 1) begin : g_head
      wire [LANE_W-1:0] bank = read_ptr_reg[LANE_W-1:0] + index[LANE_W-1:0];
      assign head_valid[index] = (count_reg > index);
      assign head_data[index*WIDTH+:WIDTH] = bank_head[bank*WIDTH+:WIDTH];
    end
  endgenerate

  assign count = count_reg;

endmodule
