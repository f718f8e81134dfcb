module kb_macro_1r1w_model #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7
) (
    input  wire              rclk,
    input  wire              wclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output wire [ WIDTH-1:0] rdata_out,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in
);

  // contents are not reset
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_out_reg;

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // a read of the word written in the same cycle returns the old word
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out_reg <= mem[raddr_in];
    end
  end

  assign rdata_out = rdata_out_reg;

endmodule
