`include "kb_defs.vh"

module kb_wmem_flipbank #(
    parameter ROWS        = `KB_ROWS,
    parameter FT_CREDITS  = `KB_FT_CREDITS,
    parameter BANK_ADDR_W = 7,
    parameter PHASE       = 0
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire clearing,

    // owner of each row: rows below owner_rows hold the block of owner_gen, the others the block before it
    input wire [`KB_GEN_W-1:0] owner_gen,
    input wire [  `KB_ROW_W:0] owner_rows,

    // kb_supd toggle
    input  wire                   ft_valid,
    input  wire [BANK_ADDR_W-1:0] ft_addr,
    input  wire [  `KB_ROW_W-1:0] ft_col,
    input  wire [  `KB_GEN_W-1:0] ft_gen,
    output wire                   ft_credit,

    // retirement read of this bank
    input  wire                   ret_valid,
    input  wire [BANK_ADDR_W-1:0] ret_addr,
    output wire [       ROWS-1:0] ret_flip,

    // arriving row of this bank, written as zero in the next cycle
    input wire                   clear_valid,
    input wire [BANK_ADDR_W-1:0] clear_addr,

    // toggle accounting for the checker
    output wire                   toggle_write,
    output wire [BANK_ADDR_W-1:0] toggle_addr,
    output wire [            1:0] toggle_written,
    output wire [            1:0] toggle_stale,
    output wire [            1:0] toggle_flushed
);

  localparam ROW_W = `KB_ROW_W;
  localparam GEN_W = `KB_GEN_W;
  localparam COUNT_W = `KB_ROW_W + 1;
  localparam DEPTH = (ROWS + 3) / 4;
  localparam ENTRY_W = GEN_W + ROW_W + BANK_ADDR_W;
  localparam integer PHASE_VALUE = PHASE;
  localparam [1:0] PHASE_BITS = PHASE_VALUE[1:0];

  // entry fields
  localparam ADDR_LSB = 0;
  localparam COL_LSB = BANK_ADDR_W;
  localparam GEN_LSB = BANK_ADDR_W + ROW_W;

  function automatic [ROWS-1:0] column_bit;
    input [ROW_W-1:0] column;
    begin
      column_bit = {{ROWS - 1{1'b0}}, 1'b1} << column;
    end
  endfunction

  // toggle queue
  wire head_valid;
  wire [ENTRY_W-1:0] head_entry;
  wire head_drop;

  /* verilator lint_off UNUSEDSIGNAL */
  // only the head of the queue is looked at
  wire [FT_CREDITS-1:0] entry_valid;
  wire [FT_CREDITS-1:0] entry_live;
  wire [FT_CREDITS*ENTRY_W-1:0] entry_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_ADDR_W-1:0] head_addr = head_entry[ADDR_LSB+:BANK_ADDR_W];
  wire [ROW_W-1:0] head_col = head_entry[COL_LSB+:ROW_W];
  wire [GEN_W-1:0] head_gen = head_entry[GEN_LSB+:GEN_W];

  reg modify_valid_reg;
  reg [BANK_ADDR_W-1:0] modify_addr_reg;
  reg [ROW_W-1:0] modify_col_reg;
  reg [GEN_W-1:0] modify_gen_reg;

  // a head for the word being written joins that write, and any other toggle of that word waits
  wire merge = modify_valid_reg && !flush && head_valid && (head_addr == modify_addr_reg) &&
      (head_gen == modify_gen_reg);
  wire head_blocked = modify_valid_reg && (head_addr == modify_addr_reg);

  // retirement reads own the read port and arrival clears the write port
  wire issue = head_valid && !head_blocked && !ret_valid && !clear_valid;

  kb_credit_queue #(
      .WIDTH(ENTRY_W),
      .DEPTH(FT_CREDITS)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .kill       (flush || clearing),
      .push       (ft_valid),
      .push_data  ({ft_gen, ft_col, ft_addr}),
      .head_valid (head_valid),
      .head_data  (head_entry),
      .pop        (issue || merge),
      .drop       (head_drop),
      .credit     (ft_credit),
      .entry_valid(entry_valid),
      .entry_live (entry_live),
      .entry_data (entry_data)
  );

  // owner check of the written row
  wire [COUNT_W-1:0] modify_row = {{COUNT_W - BANK_ADDR_W - 2{1'b0}}, modify_addr_reg, PHASE_BITS};
  wire [GEN_W-1:0] modify_owner = (modify_row < owner_rows) ? owner_gen : owner_gen - 1'b1;
  wire modify_current = modify_gen_reg == modify_owner;
  wire modify_write = modify_valid_reg && !flush && modify_current;

  reg zero_valid_reg;
  reg [BANK_ADDR_W-1:0] zero_addr_reg;
  wire [ROWS-1:0] lookup_row;
  wire [ROWS-1:0] modify_bits = column_bit(
      modify_col_reg
  ) ^ (merge ? column_bit(
      head_col
  ) : {ROWS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      modify_valid_reg <= 1'b0;
      zero_valid_reg   <= 1'b0;
    end else begin
      modify_valid_reg <= issue;
      zero_valid_reg   <= clear_valid;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      modify_addr_reg <= head_addr;
      modify_col_reg  <= head_col;
      modify_gen_reg  <= head_gen;
    end
    if (clear_valid) begin
      zero_addr_reg <= clear_addr;
    end
  end

  kb_ram_1r1w #(
      .WIDTH (ROWS),
      .DEPTH (DEPTH),
      .ADDR_W(BANK_ADDR_W)
  ) u_ram (
      .clk  (clk),
      .wen  (zero_valid_reg || modify_write),
      .waddr(zero_valid_reg ? zero_addr_reg : modify_addr_reg),
      .wdata(zero_valid_reg ? {ROWS{1'b0}} : lookup_row ^ modify_bits),
      .ren  (ret_valid || issue),
      .raddr(ret_valid ? ret_addr : head_addr),
      .rdata(lookup_row)
  );

  wire [1:0] modify_count = merge ? 2'd2 : 2'd1;

  assign ret_flip = lookup_row;
  assign toggle_write = modify_write;
  assign toggle_addr = modify_addr_reg;
  assign toggle_written = modify_write ? modify_count : 2'd0;
  assign toggle_stale = (modify_valid_reg && !flush && !modify_current) ? modify_count : 2'd0;
  assign toggle_flushed = {1'b0, modify_valid_reg && flush} + {1'b0, head_drop};

endmodule
