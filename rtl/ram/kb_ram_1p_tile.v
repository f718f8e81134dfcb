module kb_ram_1p_tile #(
    parameter MACRO  = 0,
    parameter WIDTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // indices follow the macro table in kb_ram_macros.vh
  generate
    case (MACRO)
      0: begin : g_macro
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      1: begin : g_macro
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      2: begin : g_macro
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      3: begin : g_macro
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      4: begin : g_macro
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      5: begin : g_macro
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      6: begin : g_macro
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      7: begin : g_macro
        fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      8: begin : g_macro
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (rdata)
        );
      end
      default:
      begin : g_none
        // an index outside the table leaves the tile undriven and fails elaboration checks
      end
    endcase
  endgenerate

endmodule
