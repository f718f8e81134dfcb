`include "kb_defs.vh"

module kb_enc #(
    parameter ROWS        = `KB_ROWS,
    parameter PACE_LONG   = `KB_PACE_LONG,
    parameter PACE_SHORT  = `KB_PACE_SHORT,
    parameter PACE_PERIOD = `KB_PACE_PERIOD,
    parameter CREDITS     = 7
) (
    input wire clk,
    input wire rst_n,
    input wire tx_enable,
    input wire tx_block_start,

    input  wire                       info_valid,
    input  wire [ROWS-`KB_PARITY-1:0] info_data,
    input  wire [      `KB_ROW_W-1:0] info_row,
    output wire                       info_credit,

    output wire [`KB_LINE_W-1:0] m_line_data,
    output wire                  m_line_valid
);

  localparam PARITY_W = `KB_PARITY;
  localparam INFO_W = ROWS - PARITY_W;
  localparam ROW_W = `KB_ROW_W;
  localparam LINE_W = `KB_LINE_W;
  localparam CHUNK_W = 32;
  localparam CHUNKS = (INFO_W + CHUNK_W - 1) / CHUNK_W;
  localparam PADDED_W = CHUNKS * CHUNK_W;
  localparam BLOCK_BITS = ROWS * ROWS;
  localparam GEAR_W = LINE_W + ROWS - 1;
  localparam GEAR_COUNT_W = $clog2(GEAR_W + 1);
  localparam PHASE_W = $clog2(PACE_PERIOD + 1);
  localparam RATE_W = $clog2(LINE_W * PACE_LONG + BLOCK_BITS) + 2;

  // With CREDITS the line lag keeps the framer idle at every block start while
  // the gearbox never runs dry (12 at full size).
  localparam LINE_LAG = `KB_LINE_LAG(ROWS, PACE_LONG);

  localparam integer LAST_ROW_VALUE = ROWS - 1;
  localparam integer PHASE_LAST_VALUE = PACE_PERIOD - 1;
  localparam integer ROWS_VALUE = ROWS;
  localparam integer IDLE_VALUE = BLOCK_BITS;
  localparam integer LONG_VALUE = BLOCK_BITS - LINE_W * PACE_LONG;
  localparam integer SHORT_VALUE = BLOCK_BITS - LINE_W * PACE_SHORT;
  localparam integer CARRY_IDLE_VALUE = -BLOCK_BITS;
  localparam integer CARRY_WORD_VALUE = LINE_W - BLOCK_BITS;
  localparam integer INTO_LONG_IDLE_VALUE = IDLE_VALUE - CARRY_IDLE_VALUE;
  localparam integer INTO_LONG_WORD_VALUE = SHORT_VALUE - CARRY_WORD_VALUE;
  localparam integer INTO_SHORT_IDLE_VALUE = IDLE_VALUE + CARRY_IDLE_VALUE;
  localparam integer INTO_SHORT_WORD_VALUE = LONG_VALUE + CARRY_WORD_VALUE;

  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_VALUE[ROW_W-1:0];
  localparam [PHASE_W-1:0] PHASE_LAST = PHASE_LAST_VALUE[PHASE_W-1:0];
  localparam [GEAR_COUNT_W-1:0] GEAR_WORD = `KB_LINE_W;
  localparam [GEAR_COUNT_W-1:0] GEAR_ROW = ROWS_VALUE[GEAR_COUNT_W-1:0];
  localparam signed [RATE_W-1:0] RATE_ZERO = {RATE_W{1'b0}};
  localparam signed [RATE_W-1:0] RATE_WORD = `KB_LINE_W;
  localparam signed [RATE_W-1:0] RATE_IDLE = IDLE_VALUE[RATE_W-1:0];
  localparam signed [RATE_W-1:0] RATE_LONG = LONG_VALUE[RATE_W-1:0];
  localparam signed [RATE_W-1:0] RATE_SHORT = SHORT_VALUE[RATE_W-1:0];
  localparam signed [RATE_W-1:0] CARRY_IDLE = CARRY_IDLE_VALUE[RATE_W-1:0];
  localparam signed [RATE_W-1:0] CARRY_WORD = CARRY_WORD_VALUE[RATE_W-1:0];
  localparam signed [RATE_W-1:0] INTO_LONG_IDLE = INTO_LONG_IDLE_VALUE[RATE_W-1:0];
  localparam signed [RATE_W-1:0] INTO_LONG_WORD = INTO_LONG_WORD_VALUE[RATE_W-1:0];
  localparam signed [RATE_W-1:0] INTO_SHORT_IDLE = INTO_SHORT_IDLE_VALUE[RATE_W-1:0];
  localparam signed [RATE_W-1:0] INTO_SHORT_WORD = INTO_SHORT_WORD_VALUE[RATE_W-1:0];

  // g(x) = (x + 1)^2 m1(x) m3(x) m5(x) over p(x) = x^10 + x^3 + 1
  localparam [PARITY_W:0] GENERATOR = 33'h1_120d_555f;

  function [PARITY_W-1:0] times_x;
    input [PARITY_W-1:0] term;
    begin
      times_x = {term[PARITY_W-2:0], 1'b0} ^
          (term[PARITY_W-1] ? GENERATOR[PARITY_W-1:0] : {PARITY_W{1'b0}});
    end
  endfunction

  // g(0) = 1, so x has an inverse modulo g(x)
  function [PARITY_W-1:0] over_x;
    input [PARITY_W-1:0] term;
    begin
      over_x = {1'b0, term[PARITY_W-1:1]} ^ (term[0] ? GENERATOR[PARITY_W:1] : {PARITY_W{1'b0}});
    end
  endfunction

  function [PARITY_W-1:0] power_of_x;
    input integer exponent;
    integer k;
    begin
      power_of_x = {{(PARITY_W - 1) {1'b0}}, 1'b1};
      for (k = 0; k < exponent; k = k + 1) begin
        power_of_x = times_x(power_of_x);
      end
    end
  endfunction

  // bit b PADDED_W + c is set when info column c feeds parity bit b
  function [PARITY_W*PADDED_W-1:0] right_masks;
    input integer rows;
    reg [PARITY_W-1:0] term;
    integer column;
    integer b;
    begin
      for (b = 0; b < PARITY_W; b = b + 1) begin
        right_masks[b*PADDED_W+:PADDED_W] = {PADDED_W{1'b0}};
      end
      term = power_of_x(PARITY_W);
      for (column = rows - PARITY_W - 1; column >= 0; column = column - 1) begin
        for (b = 0; b < PARITY_W; b = b + 1) begin
          right_masks[b*PADDED_W+column] = term[b];
        end
        term = times_x(term);
      end
    end
  endfunction

  localparam [PARITY_W*PADDED_W-1:0] RIGHT_MASKS = right_masks(ROWS);
  localparam [PARITY_W-1:0] LEFT_FIRST = power_of_x(2 * ROWS - 1);

  // Column accumulators, one bank for even and one for odd blocks. The bank
  // of the previous block shifts down by one column per row, so column r is
  // always read from the bottom and no wide read multiplexer is needed.
  reg [ROWS*PARITY_W-1:0] column0_reg;
  reg [ROWS*PARITY_W-1:0] column1_reg;

  reg bank_reg;
  reg seen_reg;
  reg [PARITY_W-1:0] left_reg;

  // stage a: right partial sums, left read, info column update
  wire a_valid = info_valid && tx_enable;
  wire a_first = (info_row == {ROW_W{1'b0}});
  wire a_bank = a_first ? !bank_reg : bank_reg;
  wire [PARITY_W-1:0] a_left = a_first ? LEFT_FIRST : left_reg;
  wire [PARITY_W-1:0] a_column = a_bank ? column0_reg[PARITY_W-1:0] : column1_reg[PARITY_W-1:0];
  wire [PARITY_W-1:0] a_prev = seen_reg ? a_column : {PARITY_W{1'b0}};

  reg [PADDED_W-1:0] a_info;
  reg [PARITY_W*CHUNKS-1:0] a_partial;
  integer i;
  integer j;
  always @(*) begin
    a_info = {PADDED_W{1'b0}};
    a_info[INFO_W-1:0] = info_data;
    for (i = 0; i < PARITY_W; i = i + 1) begin
      for (j = 0; j < CHUNKS; j = j + 1) begin
        a_partial[i*CHUNKS+j] = ^(a_info[j*CHUNK_W+:CHUNK_W] &
            RIGHT_MASKS[i*PADDED_W+j*CHUNK_W+:CHUNK_W]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      bank_reg <= 1'b0;
      seen_reg <= 1'b0;
      left_reg <= LEFT_FIRST;
    end else if (a_valid) begin
      bank_reg <= a_bank;
      left_reg <= over_x(a_left);
      if (info_row == LAST_ROW) begin
        seen_reg <= 1'b1;
      end
    end
  end

  reg b_valid_reg;
  reg b_bank_reg;
  reg b_first_reg;
  reg [PARITY_W-1:0] b_left_reg;
  reg [PARITY_W-1:0] b_prev_reg;
  reg [PARITY_W*CHUNKS-1:0] b_partial_reg;
  reg [INFO_W-1:0] b_info_reg;

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid;
    end
  end

  always @(posedge clk) begin
    if (a_valid) begin
      b_bank_reg    <= a_bank;
      b_first_reg   <= a_first;
      b_left_reg    <= a_left;
      b_prev_reg    <= a_prev;
      b_partial_reg <= a_partial;
      b_info_reg    <= info_data;
    end
  end

  // stage b: parity, row out, parity column update
  reg [PARITY_W-1:0] b_parity;
  reg [PARITY_W-1:0] b_parity_columns;
  integer p;
  always @(*) begin
    for (p = 0; p < PARITY_W; p = p + 1) begin
      b_parity[p] = b_prev_reg[p] ^ (^b_partial_reg[p*CHUNKS+:CHUNKS]);
    end
    for (p = 0; p < PARITY_W; p = p + 1) begin
      b_parity_columns[p] = b_parity[PARITY_W-1-p];
    end
  end

  wire [ROWS-1:0] b_row = {b_parity_columns, b_info_reg};

  // Each stage writes its own columns into the bank of its own block. Row 0
  // of a block must reach stage a at least two cycles after the last row of
  // the previous block, so that the parity columns of that row are written
  // before its bank starts to shift.
  function [PARITY_W-1:0] accumulate;
    input [PARITY_W-1:0] column;
    input restart;
    input row_bit;
    input [PARITY_W-1:0] term;
    begin
      accumulate = (restart ? {PARITY_W{1'b0}} : column) ^ ({PARITY_W{row_bit}} & term);
    end
  endfunction

  integer c;
  always @(posedge clk) begin
    if (a_valid && a_bank) begin
      column0_reg <= column0_reg >> PARITY_W;
    end
    if (a_valid && !a_bank) begin
      column1_reg <= column1_reg >> PARITY_W;
    end
    for (c = 0; c < INFO_W; c = c + 1) begin
      if (a_valid && !a_bank) begin
        column0_reg[c*PARITY_W+:PARITY_W] <=
            accumulate(column0_reg[c*PARITY_W+:PARITY_W], a_first, info_data[c], a_left);
      end
      if (a_valid && a_bank) begin
        column1_reg[c*PARITY_W+:PARITY_W] <=
            accumulate(column1_reg[c*PARITY_W+:PARITY_W], a_first, info_data[c], a_left);
      end
    end
    for (c = INFO_W; c < ROWS; c = c + 1) begin
      if (b_valid_reg && !b_bank_reg) begin
        column0_reg[c*PARITY_W+:PARITY_W] <=
            accumulate(column0_reg[c*PARITY_W+:PARITY_W], b_first_reg, b_row[c], b_left_reg);
      end
      if (b_valid_reg && b_bank_reg) begin
        column1_reg[c*PARITY_W+:PARITY_W] <=
            accumulate(column1_reg[c*PARITY_W+:PARITY_W], b_first_reg, b_row[c], b_left_reg);
      end
    end
  end

  // coded rows waiting for the line
  wire gear_take;
  wire [ROWS-1:0] rows_head;
  wire rows_empty;
  // occupancy outputs are checked by the bound fifo checker only
  // verilator lint_off UNUSEDSIGNAL
  wire rows_full;
  wire [$clog2(CREDITS+1)-1:0] rows_count;
  // verilator lint_on UNUSEDSIGNAL

  kb_fifo #(
      .WIDTH(ROWS),
      .DEPTH(CREDITS)
  ) u_rows (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!tx_enable),
      .push     (b_valid_reg),
      .push_data(b_row),
      .pop      (gear_take),
      .pop_data (rows_head),
      .count    (rows_count),
      .empty    (rows_empty),
      .full     (rows_full)
  );

  // line block starts, one cycle ahead of the words they pace
  reg [LINE_LAG-3:0] start_delay_reg;
  wire line_start_next = start_delay_reg[LINE_LAG-3];

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      start_delay_reg <= {(LINE_LAG - 2) {1'b0}};
    end else begin
      start_delay_reg <= {start_delay_reg[LINE_LAG-4:0], tx_block_start};
    end
  end

  // word pacing: the word whose first bit is offset o of a block of length
  // len is sent in cycle ceil(o len / BLOCK_BITS) of that block
  reg line_on_reg;
  reg [PHASE_W-1:0] line_phase_reg;
  reg signed [RATE_W-1:0] rate_reg;
  reg signed [RATE_W-1:0] offset_reg;

  wire line_short = (line_phase_reg == PHASE_LAST);
  wire fire = line_on_reg && !rate_reg[RATE_W-1];
  wire [PHASE_W-1:0] phase_next = (!line_on_reg || line_short) ? {PHASE_W{1'b0}} :
      line_phase_reg + 1'b1;
  wire short_next = (phase_next == PHASE_LAST);

  // Each cycle adds BLOCK_BITS to the rate and each word subtracts LINE_W
  // len. At a boundary the rate moves from -len o to -len' o, where o is the
  // offset of the next word in the new block and len - len' is -1, 0 or 1.
  // The constants below fold these steps so that every case is one sum.
  wire signed [RATE_W-1:0] rate_step = !fire ? RATE_IDLE : line_short ? RATE_SHORT : RATE_LONG;
  wire signed [RATE_W-1:0] offset_step = fire ? RATE_WORD : RATE_ZERO;
  wire signed [RATE_W-1:0] offset_carry = offset_reg + (fire ? CARRY_WORD : CARRY_IDLE);

  reg signed [RATE_W-1:0] rate_next;
  always @(*) begin
    if (!line_start_next || line_short == short_next) begin
      rate_next = rate_reg + rate_step;
    end else if (line_short) begin
      rate_next = rate_reg - offset_reg + (fire ? INTO_LONG_WORD : INTO_LONG_IDLE);
    end else begin
      rate_next = rate_reg + offset_reg + (fire ? INTO_SHORT_WORD : INTO_SHORT_IDLE);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      line_on_reg    <= 1'b0;
      line_phase_reg <= {PHASE_W{1'b0}};
      rate_reg       <= RATE_ZERO;
      offset_reg     <= RATE_ZERO;
    end else if (line_start_next && !line_on_reg) begin
      line_on_reg    <= 1'b1;
      line_phase_reg <= {PHASE_W{1'b0}};
      rate_reg       <= RATE_ZERO;
      offset_reg     <= RATE_ZERO;
    end else if (line_on_reg) begin
      rate_reg <= rate_next;
      if (line_start_next) begin
        line_phase_reg <= phase_next;
        offset_reg     <= offset_carry;
      end else begin
        offset_reg <= offset_reg + offset_step;
      end
    end
  end

  // gearbox
  reg [GEAR_W-1:0] gear_reg;
  reg [GEAR_COUNT_W-1:0] gear_count_reg;

  wire [GEAR_COUNT_W-1:0] gear_left = gear_count_reg - (fire ? GEAR_WORD : {GEAR_COUNT_W{1'b0}});
  assign gear_take = (gear_left < GEAR_WORD) && !rows_empty;
  wire [GEAR_W-1:0] gear_kept = fire ? (gear_reg >> LINE_W) : gear_reg;
  wire [GEAR_W-1:0] gear_row = gear_take ? ({{(LINE_W - 1) {1'b0}}, rows_head} << gear_left) :
      {GEAR_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      gear_reg       <= {GEAR_W{1'b0}};
      gear_count_reg <= {GEAR_COUNT_W{1'b0}};
    end else begin
      gear_reg       <= gear_kept | gear_row;
      gear_count_reg <= gear_left + (gear_take ? GEAR_ROW : {GEAR_COUNT_W{1'b0}});
    end
  end

  // line word and credit
  reg line_valid_reg;
  reg [LINE_W-1:0] line_data_reg;
  reg credit_reg;

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      line_valid_reg <= 1'b0;
      credit_reg     <= 1'b0;
    end else begin
      line_valid_reg <= fire;
      credit_reg     <= gear_take;
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      line_data_reg <= gear_reg[LINE_W-1:0];
    end
  end

  assign info_credit  = credit_reg;
  assign m_line_valid = rst_n && tx_enable && line_valid_reg;
  assign m_line_data  = line_data_reg;

endmodule
