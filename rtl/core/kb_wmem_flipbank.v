`include "kb_defs.vh"

module kb_wmem_flipbank #(
    parameter ROWS        = `KB_ROWS,
    parameter FT_CREDITS  = 4,
    parameter BANK_ADDR_W = 7
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire clearing,

    // kb_supd toggle
    input  wire                   ft_valid,
    input  wire [BANK_ADDR_W-1:0] ft_addr,
    input  wire [  `KB_ROW_W-1:0] ft_col,
    output wire                   ft_credit,

    // retirement read of this bank
    input  wire                   ret_valid,
    input  wire [BANK_ADDR_W-1:0] ret_addr,
    output wire [       ROWS-1:0] ret_flip,

    // arriving row of this bank, written as zero in the next cycle
    input wire                   clear_valid,
    input wire [BANK_ADDR_W-1:0] clear_addr,

    // toggle write for the checker
    output wire                   toggle_write,
    output wire [BANK_ADDR_W-1:0] toggle_addr,
    output wire [            1:0] toggle_dropped
);

  localparam ROW_W = `KB_ROW_W;
  localparam DEPTH = (ROWS + 3) / 4;
  localparam QUEUE_W = (FT_CREDITS > 1) ? $clog2(FT_CREDITS) : 1;
  localparam integer LAST_ENTRY_VALUE = FT_CREDITS - 1;
  localparam [QUEUE_W-1:0] LAST_ENTRY = LAST_ENTRY_VALUE[QUEUE_W-1:0];

  function automatic [QUEUE_W-1:0] queue_inc;
    input [QUEUE_W-1:0] index;
    begin
      queue_inc = (index == LAST_ENTRY) ? {QUEUE_W{1'b0}} : index + 1'b1;
    end
  endfunction

  function automatic [ROWS-1:0] column_bit;
    input [ROW_W-1:0] column;
    begin
      column_bit = {{ROWS - 1{1'b0}}, 1'b1} << column;
    end
  endfunction

  // toggle queue
  reg [FT_CREDITS*BANK_ADDR_W-1:0] queue_addr_reg;
  reg [FT_CREDITS*ROW_W-1:0] queue_col_reg;
  reg [FT_CREDITS-1:0] queue_valid_reg;
  reg [FT_CREDITS-1:0] queue_live_reg;
  reg [QUEUE_W-1:0] head_reg;
  reg [QUEUE_W-1:0] tail_reg;
  reg credit_reg;

  wire [BANK_ADDR_W-1:0] head_addr = queue_addr_reg[head_reg*BANK_ADDR_W+:BANK_ADDR_W];
  wire [ROW_W-1:0] head_col = queue_col_reg[head_reg*ROW_W+:ROW_W];
  wire head_valid = queue_valid_reg[head_reg];
  wire head_live = queue_live_reg[head_reg];

  // retirement reads and arrival clears own the ports, toggles take the free cycles
  wire issue = head_valid && head_live && !ret_valid && !clear_valid && !clearing && !flush;
  wire pop = head_valid && (!head_live || issue);

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_reg <= {FT_CREDITS{1'b0}};
      queue_live_reg <= {FT_CREDITS{1'b0}};
      head_reg <= {QUEUE_W{1'b0}};
      tail_reg <= {QUEUE_W{1'b0}};
      credit_reg <= 1'b0;
    end else begin
      credit_reg <= pop;
      if (pop) begin
        queue_valid_reg[head_reg] <= 1'b0;
        head_reg <= queue_inc(head_reg);
      end
      if (ft_valid) begin
        queue_valid_reg[tail_reg] <= 1'b1;
        queue_live_reg[tail_reg] <= !clearing && !flush;
        tail_reg <= queue_inc(tail_reg);
      end
      if (flush) begin
        queue_live_reg <= {FT_CREDITS{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (ft_valid) begin
      queue_addr_reg[tail_reg*BANK_ADDR_W+:BANK_ADDR_W] <= ft_addr;
      queue_col_reg[tail_reg*ROW_W+:ROW_W] <= ft_col;
    end
  end

  // toggle write, forwarding the toggle written in the previous cycle
  reg modify_valid_reg;
  reg [BANK_ADDR_W-1:0] modify_addr_reg;
  reg [ROW_W-1:0] modify_col_reg;
  reg written_valid_reg;
  reg [BANK_ADDR_W-1:0] written_addr_reg;
  reg [ROW_W-1:0] written_col_reg;
  reg zero_valid_reg;
  reg [BANK_ADDR_W-1:0] zero_addr_reg;

  wire [ROWS-1:0] lookup_row;
  wire modify_write = modify_valid_reg && !flush;
  wire modify_forward = written_valid_reg && (written_addr_reg == modify_addr_reg);
  wire [ROWS-1:0] modify_row = lookup_row ^ column_bit(
      modify_col_reg
  ) ^ (modify_forward ? column_bit(
      written_col_reg
  ) : {ROWS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      modify_valid_reg  <= 1'b0;
      written_valid_reg <= 1'b0;
      zero_valid_reg    <= 1'b0;
    end else begin
      modify_valid_reg  <= issue;
      written_valid_reg <= modify_write;
      zero_valid_reg    <= clear_valid;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      modify_addr_reg <= head_addr;
      modify_col_reg  <= head_col;
    end
    if (modify_write) begin
      written_addr_reg <= modify_addr_reg;
      written_col_reg  <= modify_col_reg;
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
      .wdata(zero_valid_reg ? {ROWS{1'b0}} : modify_row),
      .ren  (ret_valid || issue),
      .raddr(ret_valid ? ret_addr : head_addr),
      .rdata(lookup_row)
  );

  assign ft_credit = credit_reg;
  assign ret_flip = lookup_row;
  assign toggle_write = modify_write;
  assign toggle_addr = modify_addr_reg;
  assign toggle_dropped = {modify_valid_reg && flush, pop && !head_live};

endmodule
