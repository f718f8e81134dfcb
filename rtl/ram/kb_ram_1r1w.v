module kb_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata
);

  localparam ONE_PORT = 0;

  `include "kb_ram_macros.vh"

  genvar row;
  genvar column;

  generate
    if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // contents are not reset; a read of the word written in the same cycle returns the old word
      always @(posedge clk) begin
        if (wen) begin
          mem[waddr] <= wdata;
        end
        if (ren) begin
          rdata_reg <= mem[raddr];
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macros
      /* verilator lint_off UNUSEDSIGNAL */
      // high address bits beyond the array and the pad columns of the last tile are unused
      wire [  PAD_ADDR_W-1:0] waddr_pad;
      wire [  PAD_ADDR_W-1:0] raddr_pad;
      wire [      WORD_W-1:0] wdata_pad;
      wire [BANKS*WORD_W-1:0] bank_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [      BANK_W-1:0] write_bank;
      wire [      BANK_W-1:0] read_bank;
      reg  [      BANK_W-1:0] read_bank_reg;

      assign waddr_pad[ADDR_W-1:0] = waddr;
      assign raddr_pad[ADDR_W-1:0] = raddr;
      if (PAD_ADDR_W > ADDR_W) begin : g_addr_pad
        assign waddr_pad[PAD_ADDR_W-1:ADDR_W] = {(PAD_ADDR_W - ADDR_W) {1'b0}};
        assign raddr_pad[PAD_ADDR_W-1:ADDR_W] = {(PAD_ADDR_W - ADDR_W) {1'b0}};
      end
      assign wdata_pad[WIDTH-1:0] = wdata;
      if (WORD_W > WIDTH) begin : g_data_pad
        assign wdata_pad[WORD_W-1:WIDTH] = {(WORD_W - WIDTH) {1'b0}};
      end
      if (BANKS > 1) begin : g_bank
        assign write_bank = waddr_pad[TILE_ADDR_W+:BANK_W];
        assign read_bank  = raddr_pad[TILE_ADDR_W+:BANK_W];
      end else begin : g_one_bank
        assign write_bank = 1'b0;
        assign read_bank  = 1'b0;
      end

      always @(posedge clk) begin
        if (ren) begin
          read_bank_reg <= read_bank;
        end
      end

      for (row = 0; row < BANKS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          kb_ram_1r1w_tile #(
              .MACRO (MACRO),
              .WIDTH (TILE_WIDTH),
              .ADDR_W(TILE_ADDR_W)
          ) u_tile (
              .clk  (clk),
              .wen  (wen && (write_bank == row)),
              .waddr(waddr_pad[TILE_ADDR_W-1:0]),
              .wdata(wdata_pad[column*TILE_WIDTH+:TILE_WIDTH]),
              .ren  (ren && (read_bank == row)),
              .raddr(raddr_pad[TILE_ADDR_W-1:0]),
              .rdata(bank_rdata[row*WORD_W+column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      assign rdata = bank_rdata[read_bank_reg*WORD_W+:WIDTH];
    end
  endgenerate

endmodule
