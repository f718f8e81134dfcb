module kb_macro_1p_model #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output wire [ WIDTH-1:0] rd_out
);

  // contents are not reset
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_out_reg;

  // the output is undefined after a write, so it is driven to x
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out_reg   <= {WIDTH{1'bx}};
      end else begin
        rd_out_reg <= mem[addr_in];
      end
    end
  end

  assign rd_out = rd_out_reg;

endmodule
