`include "kb_defs.vh"

module kb_txfrm #(
    parameter ROWS        = `KB_ROWS,
    parameter PACE_LONG   = `KB_PACE_LONG,
    parameter PACE_SHORT  = `KB_PACE_SHORT,
    parameter PACE_PERIOD = `KB_PACE_PERIOD,
    parameter CREDITS     = 7,
    parameter PRELOAD     = `KB_TX_FIFO_WORDS
) (
    input wire clk,
    input wire rst_n,
    input wire tx_enable,

    input  wire [`KB_CLIENT_W-1:0] s_axis_tdata,
    input  wire                    s_axis_tvalid,
    output wire                    s_axis_tready,

    output wire                       info_valid,
    output wire [ROWS-`KB_PARITY-1:0] info_data,
    output wire [      `KB_ROW_W-1:0] info_row,
    input  wire                       info_credit,

    output wire tx_block_start,
    output wire tx_running,
    output wire tx_underrun,
    output wire tx_justify
);

  localparam CLIENT_W = `KB_CLIENT_W;
  localparam INFO_W = ROWS - `KB_PARITY;
  localparam ROW_W = `KB_ROW_W;
  localparam MARKER_W = `KB_MARKER_W;
  localparam HEADER_W = `KB_HEADER_W;
  localparam OVERHEAD_W = `KB_OVERHEAD;
  localparam BLOCK_WORDS = (ROWS * INFO_W - OVERHEAD_W) / CLIENT_W;
  localparam WIDE_W = INFO_W + CLIENT_W;
  localparam FIFO_WORDS = `KB_TX_FIFO_WORDS;
  localparam LEVEL_W = $clog2(FIFO_WORDS + 1);
  localparam STEP_W = $clog2(BLOCK_WORDS);
  localparam FILL_W = $clog2(INFO_W);
  localparam PACE_W = $clog2(PACE_LONG + PRELOAD);
  localparam PHASE_W = $clog2(PACE_PERIOD + 1);
  localparam CREDIT_W = $clog2(CREDITS + 1);
  localparam SEQUENCE_W = 16;
  localparam SCR_W = `KB_SCR_W;
  localparam SCR_TAP = `KB_SCR_TAP;
  localparam LINE_W = `KB_LINE_W;
  localparam BLOCK_BITS = ROWS * ROWS;
  localparam SKEW_W = $clog2(LINE_W);

  // D of the pacing rule: cycles from a block start to a line word whose first
  // bit is bit 0 of the block (see KB_LINE_LAG)
  localparam HEADER_LAG = `KB_LINE_LAG(ROWS, PACE_LONG);

  localparam integer LAST_STEP_VALUE = BLOCK_WORDS - 1;
  localparam integer ROW_FULL_VALUE = INFO_W - CLIENT_W;
  localparam integer PACE_FIRST_VALUE = PRELOAD - 1;
  localparam integer PACE_LONG_VALUE = PACE_LONG - 1;
  localparam integer PACE_SHORT_VALUE = PACE_SHORT - 1;
  localparam integer PHASE_LAST_VALUE = PACE_PERIOD - 1;
  localparam integer CREDITS_VALUE = CREDITS;
  localparam integer SKEW_STEP_VALUE = BLOCK_BITS % LINE_W;
  localparam integer SKEW_LATE_VALUE = LINE_W - OVERHEAD_W;
  localparam integer SKEW_BACK_VALUE = LINE_W - SKEW_STEP_VALUE;

  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_VALUE[STEP_W-1:0];
  localparam [FILL_W-1:0] ROW_FULL = ROW_FULL_VALUE[FILL_W-1:0];
  localparam [FILL_W-1:0] FILL_OVERHEAD = `KB_OVERHEAD;
  localparam [FILL_W-1:0] FILL_WORD = `KB_CLIENT_W;
  localparam [LEVEL_W-1:0] JUSTIFY_LEVEL = `KB_JUST_THRESHOLD;
  localparam [PACE_W-1:0] PACE_FIRST = PACE_FIRST_VALUE[PACE_W-1:0];
  localparam [PACE_W-1:0] PACE_LONG_LAST = PACE_LONG_VALUE[PACE_W-1:0];
  localparam [PACE_W-1:0] PACE_SHORT_LAST = PACE_SHORT_VALUE[PACE_W-1:0];
  localparam [PHASE_W-1:0] PHASE_LAST = PHASE_LAST_VALUE[PHASE_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_FULL = CREDITS_VALUE[CREDIT_W-1:0];
  localparam [MARKER_W-1:0] MARKER = `KB_MARKER;
  localparam [SKEW_W-1:0] SKEW_STEP = SKEW_STEP_VALUE[SKEW_W-1:0];
  localparam [SKEW_W-1:0] SKEW_BACK = SKEW_BACK_VALUE[SKEW_W-1:0];
  localparam [SKEW_W-1:0] SKEW_LATE = SKEW_LATE_VALUE[SKEW_W-1:0];

  // header fields
  localparam HEADER_JUSTIFY = 16;

  // scrambler output bit i of a word is the XOR of the state bits in mask i
  function [CLIENT_W*SCR_W-1:0] scrambler_masks;
    input integer tap;
    reg [(CLIENT_W+SCR_W)*SCR_W-1:0] sequence_masks;
    integer k;
    begin
      for (k = 0; k < CLIENT_W + SCR_W; k = k + 1) begin
        sequence_masks[k*SCR_W+:SCR_W] = {SCR_W{1'b0}};
      end
      for (k = 0; k < SCR_W; k = k + 1) begin
        sequence_masks[k*SCR_W+k] = 1'b1;
      end
      for (k = SCR_W; k < CLIENT_W + SCR_W; k = k + 1) begin
        sequence_masks[k*SCR_W+:SCR_W] = sequence_masks[(k-SCR_W)*SCR_W+:SCR_W] ^
            sequence_masks[(k-tap)*SCR_W+:SCR_W];
      end
      scrambler_masks = sequence_masks[(CLIENT_W+SCR_W)*SCR_W-1:SCR_W*SCR_W];
    end
  endfunction

  localparam [CLIENT_W*SCR_W-1:0] SCR_MASKS = scrambler_masks(SCR_TAP);

  // client fifo
  wire fifo_push;
  wire fifo_pop;
  wire [CLIENT_W-1:0] fifo_data;
  wire [LEVEL_W-1:0] fifo_level;
  wire fifo_empty;
  wire fifo_full;

  assign s_axis_tready = rst_n && tx_enable && !fifo_full;
  assign fifo_push = s_axis_tvalid && s_axis_tready;

  kb_fifo #(
      .WIDTH  (CLIENT_W),
      .DEPTH  (FIFO_WORDS),
      .COUNT_W(LEVEL_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!tx_enable),
      .push     (fifo_push),
      .push_data(s_axis_tdata),
      .pop      (fifo_pop),
      .pop_data (fifo_data),
      .count    (fifo_level),
      .empty    (fifo_empty),
      .full     (fifo_full)
  );

  // block pacing
  reg running_reg;
  reg [PACE_W-1:0] pace_count_reg;
  reg [PHASE_W-1:0] pace_phase_reg;

  wire block_start = tx_enable && running_reg && (pace_count_reg == {PACE_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      running_reg    <= 1'b0;
      pace_count_reg <= {PACE_W{1'b0}};
      pace_phase_reg <= {PHASE_W{1'b0}};
    end else if (!running_reg) begin
      running_reg    <= 1'b1;
      pace_count_reg <= PACE_FIRST;
      pace_phase_reg <= {PHASE_W{1'b0}};
    end else if (block_start) begin
      if (pace_phase_reg == PHASE_LAST) begin
        pace_count_reg <= PACE_SHORT_LAST;
        pace_phase_reg <= {PHASE_W{1'b0}};
      end else begin
        pace_count_reg <= PACE_LONG_LAST;
        pace_phase_reg <= pace_phase_reg + 1'b1;
      end
    end else begin
      pace_count_reg <= pace_count_reg - 1'b1;
    end
  end

  // justification and header
  reg [SEQUENCE_W-1:0] sequence_reg;
  reg [HEADER_W-1:0] header_reg;
  reg justify_reg;

  wire justify_now = (fifo_level < JUSTIFY_LEVEL);
  wire [HEADER_W-1:0] header_next = {
    {(HEADER_W - HEADER_JUSTIFY - 1) {1'b0}}, justify_now, sequence_reg
  };

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      sequence_reg <= {SEQUENCE_W{1'b0}};
      header_reg   <= {HEADER_W{1'b0}};
      justify_reg  <= 1'b0;
    end else if (block_start) begin
      sequence_reg <= sequence_reg + 1'b1;
      header_reg   <= header_next;
      justify_reg  <= justify_now;
    end
  end

  // word steps
  reg busy_reg;
  reg [STEP_W-1:0] step_reg;
  reg [FILL_W-1:0] fill_reg;
  reg [ROW_W-1:0] row_reg;
  reg [SCR_W-1:0] scr_state_reg;
  reg [CREDIT_W-1:0] credit_reg;

  wire step_last = (step_reg == LAST_STEP);
  wire step_completes = (fill_reg >= ROW_FULL);
  wire step_go = tx_enable && busy_reg && (!step_completes || (credit_reg != {CREDIT_W{1'b0}}));
  wire step_spare = justify_reg && step_last;

  assign fifo_pop = step_go && !step_spare && !fifo_empty;
  wire step_underrun = step_go && !step_spare && fifo_empty;

  reg [CLIENT_W-1:0] scr_word;
  integer i;
  always @(*) begin
    for (i = 0; i < CLIENT_W; i = i + 1) begin
      scr_word[i] = ^(scr_state_reg & SCR_MASKS[i*SCR_W+:SCR_W]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      busy_reg      <= 1'b0;
      step_reg      <= {STEP_W{1'b0}};
      fill_reg      <= FILL_OVERHEAD;
      row_reg       <= {ROW_W{1'b0}};
      scr_state_reg <= {SCR_W{1'b1}};
    end else if (block_start) begin
      busy_reg      <= 1'b1;
      step_reg      <= {STEP_W{1'b0}};
      fill_reg      <= FILL_OVERHEAD;
      row_reg       <= {ROW_W{1'b0}};
      scr_state_reg <= {SCR_W{1'b1}};
    end else if (step_go) begin
      busy_reg      <= !step_last;
      step_reg      <= step_reg + 1'b1;
      fill_reg      <= step_completes ? fill_reg - ROW_FULL : fill_reg + FILL_WORD;
      row_reg       <= row_reg + {{(ROW_W - 1) {1'b0}}, step_completes};
      scr_state_reg <= scr_word[CLIENT_W-1:CLIENT_W-SCR_W];
    end
  end

  // row credits
  wire credit_take = step_go && step_completes;

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      credit_reg <= CREDIT_FULL;
    end else begin
      credit_reg <= credit_reg - {{(CREDIT_W - 1) {1'b0}}, credit_take} +
          {{(CREDIT_W - 1) {1'b0}}, info_credit};
    end
  end

  // scrambled word into the packer
  reg word_valid_reg;
  reg word_first_reg;
  reg word_completes_reg;
  reg [FILL_W-1:0] word_fill_reg;
  reg [ROW_W-1:0] word_row_reg;
  reg [CLIENT_W-1:0] word_data_reg;

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      word_valid_reg <= 1'b0;
    end else begin
      word_valid_reg <= step_go;
    end
  end

  always @(posedge clk) begin
    if (step_go) begin
      word_first_reg     <= (step_reg == {STEP_W{1'b0}});
      word_completes_reg <= step_completes;
      word_fill_reg      <= fill_reg;
      word_row_reg       <= row_reg;
      word_data_reg      <= (fifo_pop ? fifo_data : {CLIENT_W{1'b0}}) ^ scr_word;
    end
  end

  // packer
  reg [INFO_W-1:0] hold_reg;
  reg info_valid_reg;
  reg [INFO_W-1:0] info_data_reg;
  reg [ROW_W-1:0] info_row_reg;

  wire [OVERHEAD_W-1:0] overhead = {header_reg, MARKER};
  wire [INFO_W-1:0] pack_base = word_first_reg ? {{(INFO_W - OVERHEAD_W) {1'b0}}, overhead} :
      hold_reg;
  wire [WIDE_W-1:0] pack_wide = {{CLIENT_W{1'b0}}, pack_base} |
      ({{INFO_W{1'b0}}, word_data_reg} << word_fill_reg);

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      info_valid_reg <= 1'b0;
    end else begin
      info_valid_reg <= word_valid_reg && word_completes_reg;
    end
  end

  always @(posedge clk) begin
    if (word_valid_reg) begin
      if (word_completes_reg) begin
        hold_reg      <= {{(INFO_W - CLIENT_W) {1'b0}}, pack_wide[WIDE_W-1:INFO_W]};
        info_data_reg <= pack_wide[INFO_W-1:0];
        info_row_reg  <= word_row_reg;
      end else begin
        hold_reg <= pack_wide[INFO_W-1:0];
      end
    end
  end

  assign info_valid = info_valid_reg;
  assign info_data  = info_data_reg;
  assign info_row   = info_row_reg;

  // skew_reg holds the bit of the line word where the next block begins. A
  // header that ends past that word leaves in the next word.
  reg [SKEW_W-1:0] skew_reg;

  wire [SKEW_W-1:0] skew_next = (skew_reg >= SKEW_BACK) ? skew_reg - SKEW_BACK :
      skew_reg + SKEW_STEP;
  wire header_late = (skew_reg > SKEW_LATE);

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      skew_reg <= {SKEW_W{1'b0}};
    end else if (block_start) begin
      skew_reg <= skew_next;
    end
  end

  // a justified block is reported HEADER_LAG + 1 cycles after its start, or
  // HEADER_LAG + 2 when its header ends past the word that holds bit 0
  // (header_late); at 510 rows that is the cycle after the line word that ends
  // the header. A disable before then clears the delay line, so the block is
  // not counted.
  reg [HEADER_LAG:0] header_delay_reg;

  wire justify_start = block_start && justify_now;

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      header_delay_reg <= {(HEADER_LAG + 1) {1'b0}};
    end else begin
      header_delay_reg[0] <= justify_start && header_late;
      header_delay_reg[1] <= header_delay_reg[0] || (justify_start && !header_late);
      header_delay_reg[HEADER_LAG:2] <= header_delay_reg[HEADER_LAG-1:1];
    end
  end

  // events
  reg underrun_reg;
  reg justify_event_reg;

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      underrun_reg      <= 1'b0;
      justify_event_reg <= 1'b0;
    end else begin
      underrun_reg      <= step_underrun;
      justify_event_reg <= header_delay_reg[HEADER_LAG];
    end
  end

  assign tx_block_start = block_start;
  assign tx_running     = running_reg;
  assign tx_underrun    = underrun_reg;
  assign tx_justify     = justify_event_reg;

endmodule
