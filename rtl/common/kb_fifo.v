module kb_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 16,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    output wire [  WIDTH-1:0] pop_data,
    output wire [COUNT_W-1:0] count,
    output wire               empty,
    output wire               full
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST = LAST_INDEX[ADDR_W-1:0];
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_W-1:0];

  // storage holds data only, so it is not reset
  reg [WIDTH-1:0] data_reg[0:DEPTH-1];

  reg [ADDR_W-1:0] write_ptr_reg;
  reg [ADDR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg empty_reg;
  reg full_reg;

  wire [COUNT_W-1:0] count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, push} -
      {{(COUNT_W - 1) {1'b0}}, pop};

  always @(posedge clk) begin
    if (push) begin
      data_reg[write_ptr_reg] <= push_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr_reg <= {ADDR_W{1'b0}};
      read_ptr_reg  <= {ADDR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      empty_reg     <= 1'b1;
      full_reg      <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_reg <= (write_ptr_reg == LAST) ? {ADDR_W{1'b0}} : write_ptr_reg + 1'b1;
      end
      if (pop) begin
        read_ptr_reg <= (read_ptr_reg == LAST) ? {ADDR_W{1'b0}} : read_ptr_reg + 1'b1;
      end
      count_reg <= count_next;
      empty_reg <= (count_next == {COUNT_W{1'b0}});
      full_reg  <= (count_next == FULL_COUNT);
    end
  end

  assign pop_data = data_reg[read_ptr_reg];
  assign count    = count_reg;
  assign empty    = empty_reg;
  assign full     = full_reg;

endmodule
