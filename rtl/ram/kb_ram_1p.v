// macros: fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34
// fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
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

  localparam FLOP_BITS = 4096;
  localparam MACROS = 9;

  // macro table: words, bits and area in units of 0.01 um2 from the platform LEF
  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 256;
        1: macro_depth = 64;
        2: macro_depth = 2048;
        3: macro_depth = 256;
        4: macro_depth = 256;
        5: macro_depth = 128;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 256;
        1: macro_width = 256;
        2: macro_width = 39;
        3: macro_width = 32;
        4: macro_width = 34;
        5: macro_width = 64;
        6: macro_width = 21;
        7: macro_width = 25;
        default: macro_width = 28;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 279300;
        1: macro_area = 155610;
        2: macro_area = 338698;
        3: macro_area = 35112;
        4: macro_area = 37506;
        5: macro_area = 36115;
        6: macro_area = 6171;
        7: macro_area = 7866;
        default: macro_area = 8778;
      endcase
    end
  endfunction

  function integer tiles;
    input integer index;
    begin
      tiles = ((WIDTH + macro_width(index) - 1) / macro_width(index)) *
          ((DEPTH + macro_depth(index) - 1) / macro_depth(index));
    end
  endfunction

  // smallest total area, the first entry on a tie
  function integer best_macro;
    input integer count;
    integer index;
    integer best;
    begin
      best = 0;
      for (index = 1; index < count; index = index + 1) begin
        if (tiles(index) * macro_area(index) < tiles(best) * macro_area(best)) begin
          best = index;
        end
      end
      best_macro = best;
    end
  endfunction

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
      localparam MACRO = best_macro(MACROS);
      localparam TILE_WIDTH = macro_width(MACRO);
      localparam TILE_DEPTH = macro_depth(MACRO);
      localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
      localparam WORD_W = COLUMNS * TILE_WIDTH;
      localparam PAD_ADDR_W = (ADDR_W > TILE_ADDR_W + BANK_W) ? ADDR_W : TILE_ADDR_W + BANK_W;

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

      genvar row;
      genvar column;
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
