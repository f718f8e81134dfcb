module kb_ram_1p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam ONE_PORT = 1;

  `include "kb_ram_macros.vh"

  genvar row;
  genvar column;

  generate
    if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // contents are not reset; a write cycle leaves zero on rdata as the macros leave no data
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
            rdata_reg <= {WIDTH{1'b0}};
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macros
      /* verilator lint_off UNUSEDSIGNAL */
      // high address bits beyond the array and the pad columns of the last tile are unused
      wire [  PAD_ADDR_W-1:0] addr_pad;
      wire [      WORD_W-1:0] wdata_pad;
      wire [BANKS*WORD_W-1:0] bank_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [      BANK_W-1:0] bank;
      reg  [      BANK_W-1:0] read_bank_reg;
      reg                     read_valid_reg;

      assign addr_pad[ADDR_W-1:0] = addr;
      if (PAD_ADDR_W > ADDR_W) begin : g_addr_pad
        assign addr_pad[PAD_ADDR_W-1:ADDR_W] = {(PAD_ADDR_W - ADDR_W) {1'b0}};
      end
      assign wdata_pad[WIDTH-1:0] = wdata;
      if (WORD_W > WIDTH) begin : g_data_pad
        assign wdata_pad[WORD_W-1:WIDTH] = {(WORD_W - WIDTH) {1'b0}};
      end
      if (BANKS > 1) begin : g_bank
        assign bank = addr_pad[TILE_ADDR_W+:BANK_W];
      end else begin : g_one_bank
        assign bank = 1'b0;
      end

      // the read data of a write cycle is undefined and is not passed on
      always @(posedge clk) begin
        if (en) begin
          read_bank_reg  <= bank;
          read_valid_reg <= !we;
        end
      end

      for (row = 0; row < BANKS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          kb_ram_1p_tile #(
              .MACRO (MACRO),
              .WIDTH (TILE_WIDTH),
              .ADDR_W(TILE_ADDR_W)
          ) u_tile (
              .clk  (clk),
              .ce   (en && (bank == row)),
              .we   (we),
              .addr (addr_pad[TILE_ADDR_W-1:0]),
              .wdata(wdata_pad[column*TILE_WIDTH+:TILE_WIDTH]),
              .rdata(bank_rdata[row*WORD_W+column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      assign rdata = read_valid_reg ? bank_rdata[read_bank_reg*WORD_W+:WIDTH] : {WIDTH{1'b0}};
    end
  endgenerate

endmodule
