`include "kb_defs.vh"

module kb_out_buffer #(
    parameter WORDS = `KB_CLIENT_BUFFER_WORDS
) (
    input wire clk,
    input wire rst_n,

    input  wire                    push0_valid,
    input  wire [`KB_CLIENT_W-1:0] push0_data,
    input  wire                    push0_last,
    input  wire                    push0_user,
    input  wire                    push1_valid,
    input  wire [`KB_CLIENT_W-1:0] push1_data,
    input  wire                    push1_last,
    output wire                    push0_taken,
    output wire                    push1_taken,

    output wire [`KB_CLIENT_W-1:0] m_axis_tdata,
    output wire                    m_axis_tvalid,
    input  wire                    m_axis_tready,
    output wire                    m_axis_tlast,
    output wire                    m_axis_tuser
);

  localparam CLIENT_W = `KB_CLIENT_W;
  localparam ENTRY_W = CLIENT_W + 2;
  localparam BANK_WORDS = WORDS / 2;
  localparam BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam POINTER_W = BANK_ADDR_W + 1;
  localparam LEVEL_W = $clog2(WORDS + 1);

  localparam [LEVEL_W-1:0] FULL = WORDS;
  localparam [LEVEL_W-1:0] ONE = 1;

  // occupancy counts every word taken and not yet sent, in the RAM, in flight
  // and in the output stage, so the limit is exactly WORDS
  reg [  LEVEL_W-1:0] level_reg;
  reg [  LEVEL_W-1:0] stored_reg;
  reg [POINTER_W-1:0] write_reg;
  reg [POINTER_W-1:0] read_reg;

  assign push0_taken = push0_valid && (level_reg != FULL);
  assign push1_taken = push1_valid && push0_taken && (level_reg + ONE != FULL);

  // words alternate between two banks, so two can be written in one cycle
  wire [POINTER_W-1:0] write_next = write_reg + 1'b1;
  wire [ENTRY_W-1:0] entry0 = {push0_user, push0_last, push0_data};
  wire [ENTRY_W-1:0] entry1 = {1'b0, push1_last, push1_data};

  reg [1:0] bank_write;
  reg [BANK_ADDR_W-1:0] bank_waddr[0:1];
  reg [ENTRY_W-1:0] bank_wdata[0:1];
  integer bank;

  always @* begin
    for (bank = 0; bank < 2; bank = bank + 1) begin
      if (push0_taken && write_reg[0] == bank[0]) begin
        bank_write[bank] = 1'b1;
        bank_waddr[bank] = write_reg[POINTER_W-1:1];
        bank_wdata[bank] = entry0;
      end else begin
        bank_write[bank] = push1_taken && write_next[0] == bank[0];
        bank_waddr[bank] = write_next[POINTER_W-1:1];
        bank_wdata[bank] = entry1;
      end
    end
  end

  // output stage of two words hides the RAM read latency
  reg [ENTRY_W-1:0] out0_reg;
  reg [ENTRY_W-1:0] out1_reg;
  reg [1:0] out_count_reg;
  reg inflight_reg;
  reg inflight_bank_reg;

  wire pop = (out_count_reg != 2'd0) && m_axis_tready;
  wire [1:0] out_kept = out_count_reg - {1'b0, pop};
  wire read_issue = (stored_reg != {LEVEL_W{1'b0}}) &&
      ({1'b0, out_kept} + {2'b00, inflight_reg} <= 3'd1);

  wire [ENTRY_W-1:0] bank_rdata[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      localparam [0:0] BANK = b;

      kb_ram_1r1w #(
          .WIDTH (ENTRY_W),
          .DEPTH (BANK_WORDS),
          .ADDR_W(BANK_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .wen  (bank_write[b]),
          .waddr(bank_waddr[b]),
          .wdata(bank_wdata[b]),
          .ren  (read_issue && read_reg[0] == BANK),
          .raddr(read_reg[POINTER_W-1:1]),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  wire [ENTRY_W-1:0] arriving = bank_rdata[inflight_bank_reg];
  wire [1:0] taken_count = {1'b0, push0_taken} + {1'b0, push1_taken};

  always @(posedge clk) begin
    if (pop) begin
      out0_reg <= (out_kept != 2'd0) ? out1_reg : arriving;
    end else if (out_count_reg == 2'd0) begin
      out0_reg <= arriving;
    end
    if (inflight_reg && out_kept == 2'd1) begin
      out1_reg <= arriving;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg         <= {LEVEL_W{1'b0}};
      stored_reg        <= {LEVEL_W{1'b0}};
      write_reg         <= {POINTER_W{1'b0}};
      read_reg          <= {POINTER_W{1'b0}};
      out_count_reg     <= 2'd0;
      inflight_reg      <= 1'b0;
      inflight_bank_reg <= 1'b0;
    end else begin
      level_reg         <= level_reg + {{(LEVEL_W - 2) {1'b0}}, taken_count} - {{(LEVEL_W - 1) {1'b0}}, pop};
      stored_reg        <= stored_reg + {{(LEVEL_W - 2) {1'b0}}, taken_count} -
          {{(LEVEL_W - 1) {1'b0}}, read_issue};
      write_reg <= write_reg + {{(POINTER_W - 2) {1'b0}}, taken_count};
      read_reg <= read_reg + {{(POINTER_W - 1) {1'b0}}, read_issue};
      out_count_reg <= out_kept + {1'b0, inflight_reg};
      inflight_reg <= read_issue;
      inflight_bank_reg <= read_reg[0];
    end
  end

  // nothing is offered while reset is applied
  assign m_axis_tvalid = rst_n && (out_count_reg != 2'd0);
  assign m_axis_tdata  = out0_reg[CLIENT_W-1:0];
  assign m_axis_tlast  = out0_reg[CLIENT_W];
  assign m_axis_tuser  = out0_reg[CLIENT_W+1];

endmodule
