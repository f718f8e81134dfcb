module kb_credit_queue #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire kill,

    input wire             push,
    input wire [WIDTH-1:0] push_data,

    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,
    input  wire             pop,

    output wire drop,
    output wire credit
);

  localparam INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [INDEX_W-1:0] LAST = LAST_INDEX[INDEX_W-1:0];

  function automatic [INDEX_W-1:0] index_inc;
    input [INDEX_W-1:0] index;
    begin
      index_inc = (index == LAST) ? {INDEX_W{1'b0}} : index + 1'b1;
    end
  endfunction

  // entries
  reg  [      DEPTH-1:0] valid_reg;
  reg  [      DEPTH-1:0] live_reg;
  reg  [DEPTH*WIDTH-1:0] data_reg;
  reg  [    INDEX_W-1:0] head_reg;
  reg  [    INDEX_W-1:0] tail_reg;
  reg                    credit_reg;

  wire                   head_present = valid_reg[head_reg];
  wire                   head_live = live_reg[head_reg];

  // a dead head leaves by itself
  wire                   leave = head_present && (!head_live || pop);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {DEPTH{1'b0}};
      live_reg   <= {DEPTH{1'b0}};
      head_reg   <= {INDEX_W{1'b0}};
      tail_reg   <= {INDEX_W{1'b0}};
      credit_reg <= 1'b0;
    end else begin
      credit_reg <= leave;
      if (leave) begin
        valid_reg[head_reg] <= 1'b0;
        head_reg <= index_inc(head_reg);
      end
      if (push) begin
        valid_reg[tail_reg] <= 1'b1;
        live_reg[tail_reg] <= !kill;
        tail_reg <= index_inc(tail_reg);
      end
      if (kill) begin
        live_reg <= {DEPTH{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      data_reg[tail_reg*WIDTH+:WIDTH] <= push_data;
    end
  end

  assign head_valid = head_present && head_live && !kill;
  assign head_data = data_reg[head_reg*WIDTH+:WIDTH];
  assign drop = head_present && !head_live;
  assign credit = credit_reg;

endmodule
