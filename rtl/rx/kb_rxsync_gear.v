`include "kb_defs.vh"

module kb_rxsync_gear #(
    parameter ROWS = `KB_ROWS
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire [`KB_LINE_W-1:0] word_data,
    input wire                  word_valid,
    input wire                  start,
    input wire [           8:0] start_offset,

    output wire                 row_push,
    output wire [     ROWS-1:0] row_data,
    output wire [`KB_ROW_W-1:0] row_index,
    output wire                 row_block0
);

  localparam LINE_W = `KB_LINE_W;
  localparam ROW_W = `KB_ROW_W;
  localparam WIDE_W = ROWS + LINE_W;
  localparam FILL_W = $clog2(ROWS + 1);

  localparam [FILL_W-1:0] FILL_ROW = ROWS;
  localparam [FILL_W-1:0] FILL_WORD = LINE_W;
  localparam [FILL_W-1:0] FILL_SPARE = ROWS - LINE_W;
  localparam [ROW_W-1:0] LAST_ROW = ROWS - 1;

  reg running_reg;
  reg [FILL_W-1:0] fill_reg;

  // the first word of a run is placed as if a row were already waiting, so its
  // bits below the block boundary fall into a row that is never pushed
  wire [FILL_W-1:0] fill_used = start ? FILL_ROW - {{(FILL_W - 9) {1'b0}}, start_offset} : fill_reg;
  wire take = word_valid && (start || running_reg);
  wire completes = fill_used >= FILL_SPARE;
  wire [FILL_W-1:0] fill_next = completes ? fill_used - FILL_SPARE : fill_used + FILL_WORD;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      running_reg <= 1'b0;
      fill_reg    <= {FILL_W{1'b0}};
    end else if (take) begin
      running_reg <= 1'b1;
      fill_reg    <= fill_next;
    end
  end

  // shift
  reg [WIDE_W-1:0] shifted_reg;
  reg              shifted_valid_reg;
  reg              shifted_completes_reg;
  reg              shifted_first_reg;

  always @(posedge clk) begin
    shifted_reg           <= {{ROWS{1'b0}}, word_data} << fill_used;
    shifted_completes_reg <= completes;
    shifted_first_reg     <= start;
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      shifted_valid_reg <= 1'b0;
    end else begin
      shifted_valid_reg <= take;
    end
  end

  // merge
  reg [ROWS-1:0] hold_reg;
  wire [WIDE_W-1:0] merged = shifted_reg | {{LINE_W{1'b0}}, shifted_first_reg ? {ROWS{1'b0}} : hold_reg};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      hold_reg <= {ROWS{1'b0}};
    end else if (shifted_valid_reg) begin
      hold_reg <= shifted_completes_reg ? {{(ROWS - LINE_W) {1'b0}}, merged[WIDE_W-1:ROWS]} :
          merged[ROWS-1:0];
    end
  end

  // row count
  reg [ROW_W-1:0] index_reg;
  reg             block0_reg;

  assign row_push   = shifted_valid_reg && shifted_completes_reg && !shifted_first_reg;
  assign row_data   = merged[ROWS-1:0];
  assign row_index  = index_reg;
  assign row_block0 = block0_reg;

  always @(posedge clk) begin
    if (!rst_n || clear || (take && start)) begin
      index_reg  <= {ROW_W{1'b0}};
      block0_reg <= 1'b1;
    end else if (row_push) begin
      index_reg  <= (index_reg == LAST_ROW) ? {ROW_W{1'b0}} : index_reg + 1'b1;
      block0_reg <= block0_reg && (index_reg != LAST_ROW);
    end
  end

endmodule
