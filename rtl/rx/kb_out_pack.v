`include "kb_defs.vh"

module kb_out_pack #(
    parameter ROWS = `KB_ROWS
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire            row_valid,
    input wire [ROWS-1:0] row_data,
    input wire            row_first,

    output reg                    word0_valid,
    output reg [`KB_CLIENT_W-1:0] word0_data,
    output reg                    word0_first,
    output reg                    word0_last,
    output reg                    word1_valid,
    output reg [`KB_CLIENT_W-1:0] word1_data,
    output reg                    word1_last
);

  localparam CLIENT_W = `KB_CLIENT_W;
  localparam INFO_W = ROWS - `KB_PARITY;
  localparam OVERHEAD_W = `KB_OVERHEAD;
  localparam FIRST_LEN = INFO_W - OVERHEAD_W;
  localparam BLOCK_WORDS = (ROWS * INFO_W - OVERHEAD_W) / CLIENT_W;
  localparam SCR_W = `KB_SCR_W;
  localparam SCR_TAP = `KB_SCR_TAP;
  localparam WORD_INDEX_W = $clog2(BLOCK_WORDS + 1);
  localparam FILL_W = $clog2(CLIENT_W);
  localparam TOTAL_W = FILL_W + 2;
  localparam COARSE = 16;
  localparam COARSE_W = INFO_W + CLIENT_W - COARSE;
  localparam MERGED_W = 3 * CLIENT_W;

  // header fields
  localparam JUSTIFY_COLUMN = `KB_MARKER_W + 16;

  localparam LAST_WORD_VALUE = BLOCK_WORDS - 1;
  localparam JUSTIFIED_LAST_WORD_VALUE = BLOCK_WORDS - 2;
  localparam [TOTAL_W-1:0] FIRST_BITS = FIRST_LEN[TOTAL_W-1:0];
  localparam [TOTAL_W-1:0] ROW_BITS = INFO_W[TOTAL_W-1:0];
  localparam [WORD_INDEX_W-1:0] LAST_WORD = LAST_WORD_VALUE[WORD_INDEX_W-1:0];
  localparam [WORD_INDEX_W-1:0] JUSTIFIED_LAST_WORD = JUSTIFIED_LAST_WORD_VALUE[WORD_INDEX_W-1:0];

  // masks over the state {s(n+30) .. s(n)} giving s(n + first + i)
  function [INFO_W*SCR_W-1:0] sequence_masks;
    input integer first;
    input integer count;
    reg [SCR_W*SCR_W-1:0] window;
    reg [SCR_W-1:0] mask;
    integer k;
    begin
      for (k = 0; k < INFO_W; k = k + 1) begin
        sequence_masks[k*SCR_W+:SCR_W] = {SCR_W{1'b0}};
      end
      for (k = 0; k < SCR_W; k = k + 1) begin
        window[k*SCR_W+:SCR_W] = {{(SCR_W - 1) {1'b0}}, 1'b1} << k;
      end
      for (k = 0; k < first + count; k = k + 1) begin
        if (k < SCR_W) begin
          mask = {{(SCR_W - 1) {1'b0}}, 1'b1} << k;
        end else begin
          mask   = window[0+:SCR_W] ^ window[(SCR_W-SCR_TAP)*SCR_W+:SCR_W];
          window = {mask, window[SCR_W*SCR_W-1:SCR_W]};
        end
        if (k >= first) begin
          sequence_masks[(k-first)*SCR_W+:SCR_W] = mask;
        end
      end
    end
  endfunction

  // sequence bits from the all-ones start of a block
  function [INFO_W-1:0] sequence_bits;
    input integer first;
    input integer count;
    reg [INFO_W*SCR_W-1:0] masks;
    integer k;
    begin
      masks = sequence_masks(first, count);
      sequence_bits = {INFO_W{1'b0}};
      for (k = 0; k < count; k = k + 1) begin
        sequence_bits[k] = ^masks[k*SCR_W+:SCR_W];
      end
    end
  endfunction

  localparam [INFO_W-1:0] FIRST_SEQUENCE = sequence_bits(SCR_W, FIRST_LEN);
  localparam [INFO_W-1:0] SECOND_SEQUENCE = sequence_bits(FIRST_LEN + SCR_W, INFO_W);
  localparam [INFO_W-1:0] SECOND_STATE_BITS = sequence_bits(FIRST_LEN, SCR_W);
  localparam [SCR_W-1:0] SECOND_STATE = SECOND_STATE_BITS[SCR_W-1:0];
  localparam [INFO_W*SCR_W-1:0] STATE_MASKS = sequence_masks(INFO_W, SCR_W);
  localparam [INFO_W*SCR_W-1:0] SEQUENCE_MASKS = sequence_masks(INFO_W + SCR_W, INFO_W);

  // descramble
  reg [SCR_W-1:0] state_reg;
  reg [INFO_W-1:0] sequence_reg;
  reg [SCR_W-1:0] state_next;
  reg [INFO_W-1:0] sequence_next;
  integer bit_index;

  always @* begin
    for (bit_index = 0; bit_index < SCR_W; bit_index = bit_index + 1) begin
      state_next[bit_index] = ^(state_reg & STATE_MASKS[bit_index*SCR_W+:SCR_W]);
    end
    for (bit_index = 0; bit_index < INFO_W; bit_index = bit_index + 1) begin
      sequence_next[bit_index] = ^(state_reg & SEQUENCE_MASKS[bit_index*SCR_W+:SCR_W]);
    end
  end

  always @(posedge clk) begin
    if (row_valid) begin
      state_reg    <= row_first ? SECOND_STATE : state_next;
      sequence_reg <= row_first ? SECOND_SEQUENCE : sequence_next;
    end
  end

  wire [INFO_W-1:0] payload = row_first ?
      {{OVERHEAD_W{1'b0}}, row_data[INFO_W-1:OVERHEAD_W]} ^ FIRST_SEQUENCE :
      row_data[INFO_W-1:0] ^ sequence_reg;

  // word accounting
  reg [FILL_W-1:0] fill_reg;
  reg [WORD_INDEX_W-1:0] words_reg;
  reg justify_reg;

  wire [FILL_W-1:0] fill_this = row_first ? {FILL_W{1'b0}} : fill_reg;
  wire [TOTAL_W-1:0] total = {2'b00, fill_this} + (row_first ? FIRST_BITS : ROW_BITS);
  wire [1:0] word_count = total[TOTAL_W-1:FILL_W];
  wire [WORD_INDEX_W-1:0] word_base = row_first ? {WORD_INDEX_W{1'b0}} : words_reg;
  wire justify_this = row_first ? row_data[JUSTIFY_COLUMN] : justify_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_reg    <= {FILL_W{1'b0}};
      words_reg   <= {WORD_INDEX_W{1'b0}};
      justify_reg <= 1'b0;
    end else if (row_valid) begin
      fill_reg    <= total[FILL_W-1:0];
      words_reg   <= word_base + {{(WORD_INDEX_W - 2) {1'b0}}, word_count};
      justify_reg <= justify_this;
    end
  end

  // stage 1: payload
  reg [INFO_W-1:0] payload_reg;
  reg [FILL_W-1:0] fill1_reg;
  reg [1:0] count1_reg;
  reg [WORD_INDEX_W-1:0] base1_reg;
  reg first1_reg;
  reg justify1_reg;
  reg valid1_reg;

  // stage 2: coarse shift
  reg [COARSE_W-1:0] coarse_reg;
  reg [3:0] fine2_reg;
  reg [1:0] count2_reg;
  reg [WORD_INDEX_W-1:0] base2_reg;
  reg first2_reg;
  reg justify2_reg;
  reg valid2_reg;

  // stage 3: fine shift
  reg [MERGED_W-1:0] shifted_reg;
  reg [1:0] count3_reg;
  reg [WORD_INDEX_W-1:0] base3_reg;
  reg first3_reg;
  reg justify3_reg;
  reg valid3_reg;

  always @(posedge clk) begin
    payload_reg  <= payload;
    fill1_reg    <= fill_this;
    count1_reg   <= word_count;
    base1_reg    <= word_base;
    first1_reg   <= row_first;
    justify1_reg <= justify_this;

    coarse_reg <= {{(COARSE_W - INFO_W) {1'b0}}, payload_reg} <<
        {fill1_reg[FILL_W-1:4], 4'd0};
    fine2_reg <= fill1_reg[3:0];
    count2_reg <= count1_reg;
    base2_reg <= base1_reg;
    first2_reg <= first1_reg;
    justify2_reg <= justify1_reg;

    shifted_reg  <= {{(MERGED_W - COARSE_W) {1'b0}}, coarse_reg} << fine2_reg;
    count3_reg   <= count2_reg;
    base3_reg    <= base2_reg;
    first3_reg   <= first2_reg;
    justify3_reg <= justify2_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
      valid3_reg <= 1'b0;
    end else begin
      valid1_reg <= row_valid;
      valid2_reg <= valid1_reg;
      valid3_reg <= valid2_reg;
    end
  end

  // stage 4: merge with the held bits and cut words
  reg [CLIENT_W-1:0] hold_reg;
  wire [MERGED_W-1:0] merged = shifted_reg |
      {{(MERGED_W - CLIENT_W) {1'b0}}, first3_reg ? {CLIENT_W{1'b0}} : hold_reg};

  wire [WORD_INDEX_W-1:0] index0 = base3_reg;
  wire [WORD_INDEX_W-1:0] index1 = base3_reg + 1'b1;
  wire [WORD_INDEX_W-1:0] last_index = justify3_reg ? JUSTIFIED_LAST_WORD : LAST_WORD;

  // the justification word is never offered
  wire keep0 = !(justify3_reg && index0 == LAST_WORD);
  wire keep1 = !(justify3_reg && index1 == LAST_WORD);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      hold_reg <= {CLIENT_W{1'b0}};
    end else if (valid3_reg) begin
      case (count3_reg)
        2'd0: hold_reg <= merged[0+:CLIENT_W];
        2'd1: hold_reg <= merged[CLIENT_W+:CLIENT_W];
        default: hold_reg <= merged[2*CLIENT_W+:CLIENT_W];
      endcase
    end
  end

  always @(posedge clk) begin
    word0_data  <= merged[0+:CLIENT_W];
    word0_first <= index0 == {WORD_INDEX_W{1'b0}};
    word0_last  <= index0 == last_index;
    word1_data  <= merged[CLIENT_W+:CLIENT_W];
    word1_last  <= index1 == last_index;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      word0_valid <= 1'b0;
      word1_valid <= 1'b0;
    end else begin
      word0_valid <= valid3_reg && (count3_reg != 2'd0) && keep0;
      word1_valid <= valid3_reg && (count3_reg == 2'd2) && keep1;
    end
  end

endmodule
