module kb_ram_1r1w_tile #(
    parameter MACRO  = 9,
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata
);

  // every bit is written, so the mask is tied high
  wire [WIDTH-1:0] mask = {WIDTH{1'b1}};

  // indices follow the macro table in kb_ram_macros.vh
  generate
    case (MACRO)
      9: begin : g_macro
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(rdata),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in (mask)
        );
      end
      10: begin : g_macro
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(rdata),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in (mask)
        );
      end
      11: begin : g_macro
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (ren),
            .raddr_in (raddr),
            .rdata_out(rdata),
            .wen_in   (wen),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in (mask)
        );
      end
      default:
      begin : g_none
        // an index outside the table leaves the tile undriven and fails elaboration checks
      end
    endcase
  endgenerate

endmodule
