  // included in the body of each RAM wrapper, after its WIDTH, DEPTH, ADDR_W and ONE_PORT

  // arrays up to this size stay in flops
  localparam FLOP_BITS = 4096;

  // platform macros, in the order of rtl/ram/macros.txt
  localparam MACRO_1P_FIRST = 0;
  localparam MACRO_1P_COUNT = 9;
  localparam MACRO_1R1W_FIRST = 9;
  localparam MACRO_1R1W_COUNT = 3;

  // fields of a table entry
  localparam MACRO_FIELD_W = 32;
  localparam MACRO_AREA = 0;
  localparam MACRO_BITS = 1;
  localparam MACRO_WORDS = 2;

  // words, bits and area in units of 0.01 um2 from the platform LEF
  function integer macro_field;
    input integer index;
    input integer field;
    reg [3*MACRO_FIELD_W-1:0] entry;
    begin
      case (index)
        0: entry = {32'd256, 32'd256, 32'd279300};  // fakeram7_256x256
        1: entry = {32'd64, 32'd256, 32'd155610};  // fakeram7_64x256
        2: entry = {32'd2048, 32'd39, 32'd338698};  // fakeram7_2048x39
        3: entry = {32'd256, 32'd32, 32'd35112};  // fakeram7_256x32
        4: entry = {32'd256, 32'd34, 32'd37506};  // fakeram7_256x34
        5: entry = {32'd128, 32'd64, 32'd36115};  // fakeram7_128x64
        6: entry = {32'd64, 32'd21, 32'd6171};  // fakeram7_64x21
        7: entry = {32'd64, 32'd25, 32'd7866};  // fakeram7_64x25
        8: entry = {32'd64, 32'd28, 32'd8778};  // fakeram7_64x28
        9: entry = {32'd128, 32'd64, 32'd28090};  // fakeregfile_128x64
        10: entry = {32'd64, 32'd64, 32'd23408};  // fakeregfile_64x64
        default: entry = {32'd32, 32'd46, 32'd10214};  // fakeregfile_32x46
      endcase
      macro_field = entry[field*MACRO_FIELD_W+:MACRO_FIELD_W];
    end
  endfunction

  // area of a WIDTH x DEPTH array tiled over one macro
  function integer tiled_area;
    input integer index;
    integer bits;
    integer words;
    begin
      bits = macro_field(index, MACRO_BITS);
      words = macro_field(index, MACRO_WORDS);
      tiled_area = ((WIDTH + bits - 1) / bits) * ((DEPTH + words - 1) / words) *
          macro_field(index, MACRO_AREA);
    end
  endfunction

  // smallest total area of one kind, the first entry on a tie
  function integer best_macro;
    input integer first;
    input integer count;
    integer index;
    integer best;
    begin
      best = first;
      for (index = first + 1; index < first + count; index = index + 1) begin
        if (tiled_area(index) < tiled_area(best)) begin
          best = index;
        end
      end
      best_macro = best;
    end
  endfunction

  // tiling over the macro of the wrapper's kind
  localparam MACRO_FIRST = ONE_PORT ? MACRO_1P_FIRST : MACRO_1R1W_FIRST;
  localparam MACRO_COUNT = ONE_PORT ? MACRO_1P_COUNT : MACRO_1R1W_COUNT;
  localparam MACRO = best_macro(MACRO_FIRST, MACRO_COUNT);
  localparam TILE_WIDTH = macro_field(MACRO, MACRO_BITS);
  localparam TILE_DEPTH = macro_field(MACRO, MACRO_WORDS);
  localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam WORD_W = COLUMNS * TILE_WIDTH;
  localparam PAD_ADDR_W = (ADDR_W > TILE_ADDR_W + BANK_W) ? ADDR_W : TILE_ADDR_W + BANK_W;
