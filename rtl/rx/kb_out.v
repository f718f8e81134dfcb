`include "kb_defs.vh"

module kb_out #(
    parameter ROWS     = `KB_ROWS,
    parameter DELAY    = `KB_DELAY,
    parameter MARK_LAT = 16,
    parameter RET_LAT  = 2,
    parameter GUARD    = `KB_GUARD_CYCLES
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire        mark_valid,
    input wire [ 1:0] mark_block,
    input wire [15:0] bp_limit,

    output reg                   guard_valid,
    output reg  [`KB_SLOT_W-1:0] guard_slot,
    output reg  [ `KB_ROW_W-1:0] guard_row,

    output reg                   ret_valid,
    output reg  [`KB_SLOT_W-1:0] ret_slot,
    output reg  [ `KB_ROW_W-1:0] ret_row,
    input  wire [      ROWS-1:0] ret_data,
    input  wire [      ROWS-1:0] ret_flip,

    output wire [`KB_CLIENT_W-1:0] m_axis_tdata,
    output wire                    m_axis_tvalid,
    input  wire                    m_axis_tready,
    output wire                    m_axis_tlast,
    output wire                    m_axis_tuser,

    output reg [  `KB_HEADER_W-1:0] rx_header,
    output reg [$clog2(ROWS+1)-1:0] corr_ones,
    output reg [$clog2(ROWS+1)-1:0] corr_zeros,
    output reg                      block_delivered,
    output reg                      block_priming,
    output reg [               1:0] client_drop,
    output reg                      backpressure
);

  localparam CLIENT_W = `KB_CLIENT_W;
  localparam ROW_W = `KB_ROW_W;
  localparam SLOT_W = `KB_SLOT_W;
  localparam SLOTS = `KB_BLOCK_SLOTS;
  localparam HEADER_W = `KB_HEADER_W;
  localparam HEADER_COLUMN = `KB_MARKER_W;
  localparam COUNT_W = $clog2(ROWS + 1);
  localparam BUFFER_WORDS = `KB_CLIENT_BUFFER_WORDS;

  // read of row 0 trails the marker word by DELAY + K_READ cycles, and its guard strobe leads
  // the read by LEAD cycles, because kb_wmem shows the guard one cycle after the strobe
  localparam K_READ = 0;
  localparam LEAD = GUARD + 1;
  localparam TIMERS = 7;
  localparam TIME_W = $clog2(DELAY) + 1;
  localparam TIMER_W = TIME_W + SLOT_W + 1;
  localparam [TIME_W-1:0] ARM_AHEAD = DELAY + K_READ - MARK_LAT - 1 - LEAD;
  localparam [1:0] FIRST_DELIVERED = `KB_PRIMING_BLOCKS;

  // row r is read floor(NUM r / DEN) cycles after row 0, with DEN <= NUM < 2 DEN
  localparam NUM = `KB_RETIRE_NUM;
  localparam DEN = `KB_RETIRE_DEN;
  localparam ACC_W = $clog2(DEN) + 1;
  localparam [ACC_W-1:0] ACC_STEP = NUM - DEN;
  localparam [ACC_W-1:0] ACC_WRAP = DEN;
  localparam LAST_ROW_VALUE = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_VALUE[ROW_W-1:0];
  localparam [SLOT_W-1:0] LAST_SLOT = SLOTS - 1;

  // bit counts
  localparam GROUP_W = 8;
  localparam GROUPS = (ROWS + GROUP_W * 8 - 1) / (GROUP_W * 8) * 8;
  localparam PADDED = GROUPS * GROUP_W;
  localparam SUMS = GROUPS / 8;
  localparam GROUP_COUNT_W = 4;
  localparam SUM_W = 7;

  // timers
  reg [TIME_W-1:0] cycle_reg;
  reg [SLOT_W-1:0] arm_slot_reg;

  wire [SLOT_W-1:0] arm_slot = (mark_block == 2'd0) ? {SLOT_W{1'b0}} : arm_slot_reg;
  wire arm_deliver = mark_block >= FIRST_DELIVERED;
  wire [TIME_W-1:0] arm_time = cycle_reg + ARM_AHEAD;

  wire timer_full;
  wire timer_empty;
  wire [TIMER_W-1:0] timer_head;
  // the level is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(TIMERS+1)-1:0] timer_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fire_first;

  kb_fifo #(
      .WIDTH(TIMER_W),
      .DEPTH(TIMERS)
  ) u_timers (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (mark_valid && !timer_full),
      .push_data({arm_time, arm_deliver, arm_slot}),
      .pop      (fire_first),
      .pop_data (timer_head),
      .count    (timer_count),
      .empty    (timer_empty),
      .full     (timer_full)
  );

  wire [TIME_W-1:0] head_time = timer_head[TIMER_W-1-:TIME_W];
  wire head_deliver = timer_head[SLOT_W];
  wire [SLOT_W-1:0] head_slot = timer_head[SLOT_W-1:0];
  wire [TIME_W-1:0] since_head = cycle_reg - head_time;
  wire head_due = !timer_empty && !since_head[TIME_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg    <= {TIME_W{1'b0}};
      arm_slot_reg <= {SLOT_W{1'b0}};
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
      if (flush) begin
        arm_slot_reg <= {SLOT_W{1'b0}};
      end else if (mark_valid) begin
        arm_slot_reg <= (arm_slot == LAST_SLOT) ? {SLOT_W{1'b0}} : arm_slot + 1'b1;
      end
    end
  end

  // guard sequence, LEAD cycles ahead of the reads
  reg active_reg;
  reg wait_reg;
  reg [ACC_W-1:0] acc_reg;
  reg [ROW_W-1:0] next_row_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg handoff_deliver_reg;

  assign fire_first = head_due && !active_reg && !flush;
  wire fire_next = active_reg && !wait_reg && !flush;
  wire [ACC_W-1:0] acc_base = fire_first ? {ACC_W{1'b0}} : acc_reg;
  wire [ACC_W-1:0] acc_sum = acc_base + ACC_STEP;
  wire two_cycles = acc_sum >= ACC_WRAP;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg          <= 1'b0;
      wait_reg            <= 1'b0;
      acc_reg             <= {ACC_W{1'b0}};
      next_row_reg        <= {ROW_W{1'b0}};
      slot_reg            <= {SLOT_W{1'b0}};
      handoff_deliver_reg <= 1'b0;
      guard_valid         <= 1'b0;
      guard_slot          <= {SLOT_W{1'b0}};
      guard_row           <= {ROW_W{1'b0}};
    end else begin
      guard_valid <= fire_first || fire_next;
      if (fire_first || fire_next) begin
        wait_reg <= two_cycles;
        acc_reg  <= two_cycles ? acc_sum - ACC_WRAP : acc_sum;
      end else begin
        wait_reg <= 1'b0;
      end
      if (fire_first) begin
        active_reg          <= 1'b1;
        next_row_reg        <= {{(ROW_W - 1) {1'b0}}, 1'b1};
        slot_reg            <= head_slot;
        handoff_deliver_reg <= head_deliver;
        guard_slot          <= head_slot;
        guard_row           <= {ROW_W{1'b0}};
      end else if (fire_next) begin
        active_reg   <= next_row_reg != LAST_ROW;
        next_row_reg <= next_row_reg + 1'b1;
        guard_slot   <= slot_reg;
        guard_row    <= next_row_reg;
      end
    end
  end

  // read sequence: the guard strobes delayed by LEAD cycles. The slot and delivery of a block
  // wait in the handoff registers, which the next block's first strobe overwrites only after
  // a whole block of strobes, longer than LEAD.
  reg [LEAD-2:0] lead_valid_reg;
  reg [LEAD-2:0] lead_first_reg;
  reg deliver_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lead_valid_reg <= {(LEAD - 1) {1'b0}};
      lead_first_reg <= {(LEAD - 1) {1'b0}};
      deliver_reg    <= 1'b0;
      ret_valid      <= 1'b0;
      ret_slot       <= {SLOT_W{1'b0}};
      ret_row        <= {ROW_W{1'b0}};
    end else begin
      lead_valid_reg <= {lead_valid_reg[LEAD-3:0], guard_valid};
      lead_first_reg <= {lead_first_reg[LEAD-3:0], guard_valid && (guard_row == {ROW_W{1'b0}})};
      ret_valid      <= lead_valid_reg[LEAD-2];
      if (lead_first_reg[LEAD-2]) begin
        deliver_reg <= handoff_deliver_reg;
        ret_slot    <= slot_reg;
        ret_row     <= {ROW_W{1'b0}};
      end else if (lead_valid_reg[LEAD-2]) begin
        ret_row <= ret_row + 1'b1;
      end
    end
  end

  // rows in flight through the window memory
  reg [RET_LAT-1:0] back_valid_reg;
  reg [RET_LAT-1:0] back_deliver_reg;
  reg [ROW_W-1:0] back_row_reg[0:RET_LAT-1];

  always @(posedge clk) begin : row_delay
    integer stage;
    back_row_reg[0] <= ret_row;
    for (stage = 1; stage < RET_LAT; stage = stage + 1) begin
      back_row_reg[stage] <= back_row_reg[stage-1];
    end
  end

  always @(posedge clk) begin : valid_delay
    integer stage;
    if (!rst_n || flush) begin
      back_valid_reg   <= {RET_LAT{1'b0}};
      back_deliver_reg <= {RET_LAT{1'b0}};
    end else begin
      back_valid_reg[0]   <= ret_valid;
      back_deliver_reg[0] <= deliver_reg;
      for (stage = 1; stage < RET_LAT; stage = stage + 1) begin
        back_valid_reg[stage]   <= back_valid_reg[stage-1];
        back_deliver_reg[stage] <= back_deliver_reg[stage-1];
      end
    end
  end

  wire back_valid = back_valid_reg[RET_LAT-1];
  wire back_deliver = back_deliver_reg[RET_LAT-1];
  wire [ROW_W-1:0] back_row = back_row_reg[RET_LAT-1];

  // correction
  reg [ROWS-1:0] corrected_reg;
  reg row_valid_reg;
  reg row_first_reg;
  reg row_last_reg;
  reg row_deliver_reg;

  wire [PADDED-1:0] ones_bits = {{(PADDED - ROWS) {1'b0}}, ret_data & ret_flip};
  wire [PADDED-1:0] zeros_bits = {{(PADDED - ROWS) {1'b0}}, ~ret_data & ret_flip};

  function [GROUP_COUNT_W-1:0] ones8;
    input [GROUP_W-1:0] bits;
    integer k;
    begin
      ones8 = {GROUP_COUNT_W{1'b0}};
      for (k = 0; k < GROUP_W; k = k + 1) begin
        ones8 = ones8 + {{(GROUP_COUNT_W - 1) {1'b0}}, bits[k]};
      end
    end
  endfunction

  reg [GROUPS*GROUP_COUNT_W-1:0] ones_group_next;
  reg [GROUPS*GROUP_COUNT_W-1:0] zeros_group_next;
  integer group;

  always @* begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      ones_group_next[group*GROUP_COUNT_W+:GROUP_COUNT_W] =
          ones8(ones_bits[group*GROUP_W+:GROUP_W]);
      zeros_group_next[group*GROUP_COUNT_W+:GROUP_COUNT_W] =
          ones8(zeros_bits[group*GROUP_W+:GROUP_W]);
    end
  end

  reg [GROUPS*GROUP_COUNT_W-1:0] ones_group_reg;
  reg [GROUPS*GROUP_COUNT_W-1:0] zeros_group_reg;

  always @(posedge clk) begin
    corrected_reg   <= ret_data ^ ret_flip;
    row_first_reg   <= back_row == {ROW_W{1'b0}};
    row_last_reg    <= back_row == LAST_ROW;
    ones_group_reg  <= ones_group_next;
    zeros_group_reg <= zeros_group_next;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      row_valid_reg   <= 1'b0;
      row_deliver_reg <= 1'b0;
    end else begin
      row_valid_reg   <= back_valid;
      row_deliver_reg <= back_deliver;
    end
  end

  // bit counts of delivered rows
  reg [SUMS*SUM_W-1:0] ones_sum_next;
  reg [SUMS*SUM_W-1:0] zeros_sum_next;

  always @* begin : group_sums
    integer sum;
    integer part;
    for (sum = 0; sum < SUMS; sum = sum + 1) begin
      ones_sum_next[sum*SUM_W+:SUM_W]  = {SUM_W{1'b0}};
      zeros_sum_next[sum*SUM_W+:SUM_W] = {SUM_W{1'b0}};
      for (part = 0; part < 8; part = part + 1) begin
        ones_sum_next[sum*SUM_W+:SUM_W] = ones_sum_next[sum*SUM_W+:SUM_W] +
            {3'd0, ones_group_reg[(sum*8+part)*GROUP_COUNT_W+:GROUP_COUNT_W]};
        zeros_sum_next[sum*SUM_W+:SUM_W] = zeros_sum_next[sum*SUM_W+:SUM_W] +
            {3'd0, zeros_group_reg[(sum*8+part)*GROUP_COUNT_W+:GROUP_COUNT_W]};
      end
    end
  end

  reg [SUMS*SUM_W-1:0] ones_sum_reg;
  reg [SUMS*SUM_W-1:0] zeros_sum_reg;
  reg count_valid_reg;

  reg [COUNT_W-1:0] ones_total;
  reg [COUNT_W-1:0] zeros_total;

  always @* begin : row_totals
    integer sum;
    ones_total  = {COUNT_W{1'b0}};
    zeros_total = {COUNT_W{1'b0}};
    for (sum = 0; sum < SUMS; sum = sum + 1) begin
      ones_total  = ones_total + {{(COUNT_W - SUM_W) {1'b0}}, ones_sum_reg[sum*SUM_W+:SUM_W]};
      zeros_total = zeros_total + {{(COUNT_W - SUM_W) {1'b0}}, zeros_sum_reg[sum*SUM_W+:SUM_W]};
    end
  end

  always @(posedge clk) begin
    ones_sum_reg  <= ones_sum_next;
    zeros_sum_reg <= zeros_sum_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_valid_reg <= 1'b0;
      corr_ones       <= {COUNT_W{1'b0}};
      corr_zeros      <= {COUNT_W{1'b0}};
      rx_header       <= {HEADER_W{1'b0}};
      block_priming   <= 1'b0;
    end else begin
      count_valid_reg <= row_valid_reg && row_deliver_reg && !flush;
      corr_ones       <= count_valid_reg ? ones_total : {COUNT_W{1'b0}};
      corr_zeros      <= count_valid_reg ? zeros_total : {COUNT_W{1'b0}};
      if (row_valid_reg && row_first_reg && !flush) begin
        rx_header <= corrected_reg[HEADER_COLUMN+:HEADER_W];
      end
      block_priming <= row_valid_reg && row_last_reg && !row_deliver_reg && !flush;
    end
  end

  // strip, descramble and pack
  wire word0_valid;
  wire [CLIENT_W-1:0] word0_data;
  // the close after a flush follows the admitted words, so the first-word flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire word0_first;
  /* verilator lint_on UNUSEDSIGNAL */
  wire word0_last;
  wire word1_valid;
  wire [CLIENT_W-1:0] word1_data;
  wire word1_last;

  kb_out_pack #(
      .ROWS(ROWS)
  ) u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .row_valid  (row_valid_reg && row_deliver_reg),
      .row_data   (corrected_reg),
      .row_first  (row_first_reg),
      .word0_valid(word0_valid),
      .word0_data (word0_data),
      .word0_first(word0_first),
      .word0_last (word0_last),
      .word1_valid(word1_valid),
      .word1_data (word1_data),
      .word1_last (word1_last)
  );

  // client buffer, with the closing word of a flushed block ahead of new words
  reg  close_reg;

  wire offer0 = word0_valid && !flush;
  wire offer1 = word1_valid && !flush;
  wire closing = close_reg && !flush;
  wire push0_taken;
  wire buffer_drop;
  wire last_judged;
  wire packet_open;

  kb_out_buffer #(
      .WORDS(BUFFER_WORDS)
  ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .push0_valid  (closing || (offer0 && !close_reg)),
      .push0_data   (close_reg ? {CLIENT_W{1'b0}} : word0_data),
      .push0_last   (close_reg || word0_last),
      .push0_user   (close_reg),
      .push1_valid  (offer1 && !close_reg),
      .push1_data   (word1_data),
      .push1_last   (word1_last),
      .push0_taken  (push0_taken),
      .drop         (buffer_drop),
      .last_judged  (last_judged),
      .packet_open  (packet_open),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser)
  );

  // words of the next block that meet a waiting closing word find the buffer full
  wire lost0 = offer0 && close_reg;
  wire lost1 = offer1 && close_reg;

  // A block is counted when the buffer admits or drops its last word, or when that word is lost
  // behind a closing word. A word offered on port 1 waits in the hold stage, and a flush there
  // discards it, so the offer alone does not count.
  wire last_lost = (lost0 && word0_last) || (lost1 && word1_last);
  wire block_end = last_judged || last_lost;

  // The close is owed when the client holds an open packet, not when a block was offered.
  // A last word still in the hold stage at the flush is discarded with it, and a block whose
  // last word was dropped leaves the packet open, so both are closed as well.
  always @(posedge clk) begin
    if (!rst_n) begin
      close_reg       <= 1'b0;
      block_delivered <= 1'b0;
      client_drop     <= 2'd0;
    end else begin
      if (flush) begin
        close_reg <= packet_open;
      end else if (closing && push0_taken) begin
        close_reg <= 1'b0;
      end
      block_delivered <= block_end;
      client_drop     <= {1'b0, lost0} + {1'b0, lost1} + {1'b0, buffer_drop};
    end
  end

  // backpressure
  localparam STALL_W = 17;
  reg [STALL_W-1:0] stall_reg;
  wire stalled = m_axis_tvalid && !m_axis_tready;
  wire [STALL_W-1:0] stall_next = !stalled ? {STALL_W{1'b0}} :
      (&stall_reg) ? stall_reg : stall_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_reg    <= {STALL_W{1'b0}};
      backpressure <= 1'b0;
    end else begin
      stall_reg    <= stall_next;
      backpressure <= stall_next > {1'b0, bp_limit};
    end
  end

endmodule
