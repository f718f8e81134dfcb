`include "kb_defs.vh"

module kb_out_buffer #(
    parameter WORDS = `KB_CLIENT_BUFFER_WORDS
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input  wire                    push0_valid,
    input  wire [`KB_CLIENT_W-1:0] push0_data,
    input  wire                    push0_last,
    input  wire                    push0_user,
    input  wire                    push1_valid,
    input  wire [`KB_CLIENT_W-1:0] push1_data,
    input  wire                    push1_last,
    output wire                    push0_taken,
    output wire                    drop,
    output wire                    last_judged,
    output wire                    packet_open,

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

  // occupancy counts every word admitted and not yet sent, in the RAM, in flight
  // and in the output stage, so the limit is exactly WORDS
  reg [  LEVEL_W-1:0] level_reg;
  reg [  LEVEL_W-1:0] stored_reg;
  reg [POINTER_W-1:0] write_reg;
  reg [POINTER_W-1:0] read_reg;

  // Words are judged one per cycle in order, and the second word of a cycle waits in the
  // hold stage. Judging both words of a cycle against one level would admit the first and
  // drop the second while the buffer drains, which cuts a kept word out of the dropped run.
  localparam [1:0] HOLD_MAX = 2;

  reg [ENTRY_W-1:0] hold0_reg;
  reg [ENTRY_W-1:0] hold1_reg;
  reg [1:0] hold_count_reg;

  wire full = level_reg == FULL;
  wire [ENTRY_W-1:0] entry0 = {push0_user, push0_last, push0_data};
  wire [ENTRY_W-1:0] entry1 = {1'b0, push1_last, push1_data};

  // a closing word is taken only when it can be written at once, so it never waits or drops
  assign push0_taken = push0_valid && !flush && (!push0_user || (hold_count_reg == 2'd0 && !full));
  wire push1_enter = push1_valid && !flush;
  wire [2:0] total = {1'b0, hold_count_reg} + {2'b00, push0_taken} + {2'b00, push1_enter};

  // judge the oldest word
  wire head_valid = total != 3'd0 && !flush;
  wire [ENTRY_W-1:0] head = (hold_count_reg != 2'd0) ? hold0_reg : entry0;
  wire admit = head_valid && !full;
  assign drop = head_valid && full;
  wire [2:0] rest = total - 3'd1;

  // last word of a block admitted or dropped, the closing word aside
  assign last_judged = head_valid && head[CLIENT_W] && !head[CLIENT_W+1];

  // the rest move up in the hold stage
  reg [ENTRY_W-1:0] hold0_next;
  reg [ENTRY_W-1:0] hold1_next;

  always @* begin
    case (hold_count_reg)
      2'd0: begin
        hold0_next = entry1;
        hold1_next = hold1_reg;
      end
      2'd1: begin
        hold0_next = entry0;
        hold1_next = entry1;
      end
      default: begin
        hold0_next = hold1_reg;
        hold1_next = entry0;
      end
    endcase
  end

  always @(posedge clk) begin
    hold0_reg <= hold0_next;
    hold1_reg <= hold1_next;
  end

  // words alternate between the two banks
  wire [1:0] bank_write;
  assign bank_write[0] = admit && !write_reg[0];
  assign bank_write[1] = admit && write_reg[0];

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
          .waddr(write_reg[POINTER_W-1:1]),
          .wdata(head),
          .ren  (read_issue && read_reg[0] == BANK),
          .raddr(read_reg[POINTER_W-1:1]),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  wire [ENTRY_W-1:0] arriving = bank_rdata[inflight_bank_reg];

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
      hold_count_reg    <= 2'd0;
      level_reg         <= {LEVEL_W{1'b0}};
      stored_reg        <= {LEVEL_W{1'b0}};
      write_reg         <= {POINTER_W{1'b0}};
      read_reg          <= {POINTER_W{1'b0}};
      out_count_reg     <= 2'd0;
      inflight_reg      <= 1'b0;
      inflight_bank_reg <= 1'b0;
    end else begin
      if (flush) begin
        hold_count_reg <= 2'd0;
      end else if (head_valid) begin
        hold_count_reg <= (rest > {1'b0, HOLD_MAX}) ? HOLD_MAX : rest[1:0];
      end
      level_reg <= level_reg + {{(LEVEL_W - 1) {1'b0}}, admit} - {{(LEVEL_W - 1) {1'b0}}, pop};
      stored_reg <= stored_reg + {{(LEVEL_W - 1) {1'b0}}, admit} -
          {{(LEVEL_W - 1) {1'b0}}, read_issue};
      write_reg <= write_reg + {{(POINTER_W - 1) {1'b0}}, admit};
      read_reg <= read_reg + {{(POINTER_W - 1) {1'b0}}, read_issue};
      out_count_reg <= out_kept + {1'b0, inflight_reg};
      inflight_reg <= read_issue;
      inflight_bank_reg <= read_reg[0];
    end
  end

  // a packet is open at the client while the last admitted word had no tlast, whether or not
  // the words before it were dropped
  reg packet_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      packet_open_reg <= 1'b0;
    end else if (admit) begin
      packet_open_reg <= !head[CLIENT_W];
    end
  end

  assign packet_open   = packet_open_reg;

  // nothing is offered while reset is applied
  assign m_axis_tvalid = rst_n && (out_count_reg != 2'd0);
  assign m_axis_tdata  = out0_reg[CLIENT_W-1:0];

  // the output word is loaded from the RAM while nothing is offered, so the flags are
  // gated to stay known after reset
  assign m_axis_tlast  = m_axis_tvalid && out0_reg[CLIENT_W];
  assign m_axis_tuser  = m_axis_tvalid && out0_reg[CLIENT_W+1];

endmodule
