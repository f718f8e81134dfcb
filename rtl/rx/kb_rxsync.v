`include "kb_defs.vh"

module kb_rxsync #(
    parameter ROWS         = `KB_ROWS,
    parameter MARK_LAT     = 16,
    parameter INGRESS_ROWS = `KB_INGRESS_ROWS
) (
    input wire clk,
    input wire rst_n,
    input wire rx_enable,

    input wire [`KB_LINE_W-1:0] s_line_data,
    input wire                  s_line_valid,

    output wire                 row_valid,
    input  wire                 row_ready,
    output wire [     ROWS-1:0] row_data,
    output wire [`KB_ROW_W-1:0] row_index,
    output wire                 row_block0,
    input  wire                 win_clearing,

    output reg       mark_valid,
    output reg [1:0] mark_block,

    output reg        flush,
    output reg  [1:0] flush_cause,
    output reg        lock_event,
    output wire [1:0] rx_state
);

  localparam LINE_W = `KB_LINE_W;
  localparam ROW_W = `KB_ROW_W;
  localparam TAIL_W = `KB_MARKER_W - 1;
  localparam BLOCK_BITS = ROWS * ROWS;
  localparam BLOCK_WORDS = BLOCK_BITS / LINE_W;
  localparam BLOCK_REST = BLOCK_BITS % LINE_W;
  localparam INDEX_W = $clog2(BLOCK_WORDS + 2) + 1;
  localparam ENTRY_W = ROWS + ROW_W + 1;
  localparam LOCK_GOOD = `KB_LOCK_GOOD;
  localparam LOCK_BAD = `KB_LOCK_BAD;
  localparam GOOD_W = $clog2(LOCK_GOOD + 1);
  localparam BAD_W = $clog2(LOCK_BAD + 1);
  localparam MARK_W = $clog2(MARK_LAT + 1);
  localparam IDLE_W = $clog2(`KB_ROW_TIMEOUT + 1);

  // marker bit 0 at word bit SPLIT or above ends in the next word
  localparam [8:0] SPLIT = LINE_W - TAIL_W;
  localparam [8:0] TAIL = TAIL_W;
  localparam [8:0] REST_BITS = BLOCK_REST;
  localparam [8:0] BACK_BITS = LINE_W - BLOCK_REST;
  localparam [INDEX_W-1:0] WORD_STEP = BLOCK_WORDS;
  localparam [GOOD_W-1:0] GOOD_LAST = LOCK_GOOD - 1;
  localparam [BAD_W-1:0] BAD_LAST = LOCK_BAD - 1;
  localparam [MARK_W-1:0] MARK_START = MARK_LAT - 1;
  localparam [IDLE_W-1:0] IDLE_LAST = `KB_ROW_TIMEOUT - 1;
  localparam [1:0] BLOCK_SATURATE = 2'd3;

  // receive states
  localparam [1:0] STATE_HUNT = `KB_RX_HUNT;
  localparam [1:0] STATE_CONFIRM = `KB_RX_CONFIRM;
  localparam [1:0] STATE_LOCK = `KB_RX_LOCK;

  // line input
  reg [LINE_W-1:0] word_reg;
  reg [TAIL_W-1:0] prev_tail_reg;
  reg word_valid_reg;
  reg have_word_reg;
  reg have_prev_reg;
  reg [INDEX_W-1:0] word_index_reg;
  reg [INDEX_W-1:0] next_index_reg;

  always @(posedge clk) begin
    if (s_line_valid) begin
      word_reg <= s_line_data;
      prev_tail_reg <= word_reg[LINE_W-1:LINE_W-TAIL_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg <= 1'b0;
      have_word_reg  <= 1'b0;
      have_prev_reg  <= 1'b0;
      word_index_reg <= {INDEX_W{1'b0}};
      next_index_reg <= {INDEX_W{1'b0}};
    end else begin
      word_valid_reg <= s_line_valid;
      if (s_line_valid) begin
        have_word_reg  <= 1'b1;
        have_prev_reg  <= have_word_reg;
        word_index_reg <= next_index_reg;
        next_index_reg <= next_index_reg + 1'b1;
      end
    end
  end

  // the first word after reset is searched too, without the offsets that start before it
  wire window_valid = word_valid_reg;

  // state
  reg [1:0] state_reg;
  reg [GOOD_W-1:0] good_reg;
  reg [BAD_W-1:0] bad_reg;
  reg [INDEX_W-1:0] expect_word_reg;
  reg [8:0] expect_offset_reg;
  reg pending_reg;
  reg [INDEX_W-1:0] pending_word_reg;
  reg [8:0] pending_position_reg;
  reg speculating_reg;
  reg [MARK_W-1:0] mark_count_reg;
  reg [1:0] blocks_reg;
  reg enable_reg;
  reg [IDLE_W-1:0] idle_reg;
  reg gear_start_reg;
  reg [8:0] gear_offset_reg;

  // marker search
  wire compare_start = window_valid && pending_reg && (word_index_reg == pending_word_reg);
  wire hunt_found;
  wire [8:0] hunt_position;
  wire [INDEX_W-1:0] hunt_word;
  wire compare_done;
  wire compare_good;
  reg abort;
  reg flush_now;

  kb_rxsync_search #(
      .INDEX_W(INDEX_W)
  ) u_search (
      .clk             (clk),
      .rst_n           (rst_n),
      .word_data       (word_reg),
      .prev_tail       (prev_tail_reg),
      .window_valid    (window_valid),
      .tail_valid      (have_prev_reg),
      .word_index      (word_index_reg),
      .compare_start   (compare_start),
      .compare_position(pending_position_reg),
      .compare_kill    (abort || flush_now),
      .hunt_found      (hunt_found),
      .hunt_position   (hunt_position),
      .hunt_word       (hunt_word),
      .compare_done    (compare_done),
      .compare_good    (compare_good)
  );

  // gearbox
  wire clear_rows = abort || flush_now || !rx_enable;
  wire gear_push;
  wire [ROWS-1:0] gear_data;
  wire [ROW_W-1:0] gear_index;
  wire gear_block0;

  kb_rxsync_gear #(
      .ROWS(ROWS)
  ) u_gear (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear_rows),
      .word_data   (word_reg),
      .word_valid  (word_valid_reg),
      .start       (gear_start_reg),
      .start_offset(gear_offset_reg),
      .row_push    (gear_push),
      .row_data    (gear_data),
      .row_index   (gear_index),
      .row_block0  (gear_block0)
  );

  // ingress buffer
  wire fifo_full;
  wire fifo_empty;
  wire [ENTRY_W-1:0] fifo_head;
  // the level is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(INGRESS_ROWS+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire row_move = row_valid && row_ready;

  kb_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(INGRESS_ROWS)
  ) u_ingress (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear_rows),
      .push     (gear_push && !fifo_full),
      .push_data({gear_block0, gear_index, gear_data}),
      .pop      (row_move),
      .pop_data (fifo_head),
      .count    (fifo_count),
      .empty    (fifo_empty),
      .full     (fifo_full)
  );

  assign row_valid  = (state_reg == STATE_LOCK) && !fifo_empty && !win_clearing;
  assign row_data   = fifo_head[ROWS-1:0];
  assign row_index  = fifo_head[ROWS+:ROW_W];
  assign row_block0 = fifo_head[ENTRY_W-1];

  // expected marker positions
  wire marker_word = s_line_valid && rx_enable && (state_reg != STATE_HUNT) &&
      (next_index_reg == expect_word_reg);
  wire marker_split = expect_offset_reg >= SPLIT;
  wire lock_candidate = (state_reg == STATE_CONFIRM) && (good_reg == GOOD_LAST);

  wire hunt_split = hunt_position < TAIL;
  wire [INDEX_W-1:0] found_word = hunt_split ? hunt_word - 1'b1 : hunt_word;
  wire [8:0] found_offset = hunt_split ? hunt_position + SPLIT : hunt_position - TAIL;

  wire found_carry = found_offset >= BACK_BITS;
  wire [INDEX_W-1:0] found_next_word = found_word + WORD_STEP + {{(INDEX_W - 1) {1'b0}}, found_carry};
  wire [8:0] found_next_offset = found_carry ? found_offset - BACK_BITS : found_offset + REST_BITS;

  wire expect_carry = expect_offset_reg >= BACK_BITS;
  wire [INDEX_W-1:0] expect_next_word = expect_word_reg + WORD_STEP +
      {{(INDEX_W - 1) {1'b0}}, expect_carry};
  wire [8:0] expect_next_offset = expect_carry ? expect_offset_reg - BACK_BITS :
      expect_offset_reg + REST_BITS;

  // alarms in lock
  wire locked = state_reg == STATE_LOCK;
  wire lol_hit = locked && compare_done && !compare_good && (bad_reg == BAD_LAST);
  wire rate_hit = locked && gear_push && fifo_full;
  wire line_stop_hit = locked && !gear_push && (idle_reg >= IDLE_LAST);
  wire disable_hit = enable_reg && !rx_enable;
  wire mark_due = mark_count_reg == {{(MARK_W - 1) {1'b0}}, 1'b1};

  reg [1:0] state_next;
  reg [GOOD_W-1:0] good_next;
  reg [BAD_W-1:0] bad_next;
  reg [1:0] cause_next;
  reg lock_now;

  always @* begin
    state_next = state_reg;
    good_next = good_reg;
    bad_next = bad_reg;
    lock_now = 1'b0;
    abort = 1'b0;
    flush_now = 1'b0;
    cause_next = `KB_CAUSE_DISABLE;

    case (state_reg)
      STATE_HUNT: begin
        if (hunt_found) begin
          state_next = STATE_CONFIRM;
          good_next  = {GOOD_W{1'b0}};
        end
      end
      STATE_CONFIRM: begin
        if (compare_done && compare_good) begin
          if (good_reg == GOOD_LAST) begin
            state_next = STATE_LOCK;
            bad_next   = {BAD_W{1'b0}};
            lock_now   = 1'b1;
          end else begin
            good_next = good_reg + 1'b1;
          end
        end else if (compare_done) begin
          state_next = STATE_HUNT;
          abort = 1'b1;
        end
        // a lock decision that misses its mark slot counts as a bad compare
        if (mark_due && speculating_reg && !lock_now) begin
          state_next = STATE_HUNT;
          abort = 1'b1;
        end
      end
      STATE_LOCK: begin
        if (compare_done) begin
          bad_next = compare_good ? {BAD_W{1'b0}} : bad_reg + 1'b1;
        end
      end
      default: begin
        state_next = STATE_HUNT;
      end
    endcase

    if (disable_hit) begin
      flush_now  = 1'b1;
      cause_next = `KB_CAUSE_DISABLE;
    end else if (lol_hit) begin
      flush_now  = 1'b1;
      cause_next = `KB_CAUSE_LOL;
    end else if (rate_hit) begin
      flush_now  = 1'b1;
      cause_next = `KB_CAUSE_RATE;
    end else if (line_stop_hit) begin
      flush_now  = 1'b1;
      cause_next = `KB_CAUSE_LINE_STOP;
    end

    if (flush_now || !rx_enable) begin
      state_next = STATE_HUNT;
      lock_now   = 1'b0;
    end
  end

  assign rx_state = state_reg;

  wire leave = (state_next == STATE_HUNT) && (state_reg != STATE_HUNT);
  wire mark_now = mark_due && (state_next == STATE_LOCK);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg            <= STATE_HUNT;
      good_reg             <= {GOOD_W{1'b0}};
      bad_reg              <= {BAD_W{1'b0}};
      expect_word_reg      <= {INDEX_W{1'b0}};
      expect_offset_reg    <= 9'd0;
      pending_reg          <= 1'b0;
      pending_word_reg     <= {INDEX_W{1'b0}};
      pending_position_reg <= 9'd0;
      speculating_reg      <= 1'b0;
      mark_count_reg       <= {MARK_W{1'b0}};
      blocks_reg           <= 2'd0;
      enable_reg           <= 1'b0;
      idle_reg             <= {IDLE_W{1'b0}};
      gear_start_reg       <= 1'b0;
      gear_offset_reg      <= 9'd0;
      mark_valid           <= 1'b0;
      mark_block           <= 2'd0;
      flush                <= 1'b0;
      flush_cause          <= `KB_CAUSE_DISABLE;
      lock_event           <= 1'b0;
    end else begin
      state_reg   <= state_next;
      good_reg    <= good_next;
      bad_reg     <= bad_next;
      enable_reg  <= rx_enable;
      flush       <= flush_now;
      flush_cause <= cause_next;
      lock_event  <= lock_now;

      // next marker
      if (state_reg == STATE_HUNT && hunt_found) begin
        expect_word_reg   <= found_next_word;
        expect_offset_reg <= found_next_offset;
      end else if (marker_word) begin
        expect_word_reg   <= expect_next_word;
        expect_offset_reg <= expect_next_offset;
      end

      // compare of the expected marker, in the word that holds its last bit
      if (leave) begin
        pending_reg <= 1'b0;
      end else if (marker_word) begin
        pending_reg <= 1'b1;
        pending_word_reg <= marker_split ? expect_word_reg + 1'b1 : expect_word_reg;
        pending_position_reg <= marker_split ? expect_offset_reg - SPLIT : expect_offset_reg + TAIL;
      end else if (compare_start) begin
        pending_reg <= 1'b0;
      end

      // rows of the candidate block are gathered before the lock decision
      gear_start_reg <= marker_word && lock_candidate && !leave;
      if (marker_word) begin
        gear_offset_reg <= expect_offset_reg;
      end

      if (leave || lock_now) begin
        speculating_reg <= 1'b0;
      end else if (marker_word && lock_candidate) begin
        speculating_reg <= 1'b1;
      end

      // mark slot
      if (leave) begin
        mark_count_reg <= {MARK_W{1'b0}};
      end else if (marker_word && (locked || lock_candidate)) begin
        mark_count_reg <= MARK_START;
      end else if (mark_count_reg != {MARK_W{1'b0}}) begin
        mark_count_reg <= mark_count_reg - 1'b1;
      end

      mark_valid <= mark_now;
      if (mark_now) begin
        mark_block <= lock_now ? 2'd0 : blocks_reg;
      end
      if (lock_now) begin
        blocks_reg <= mark_now ? 2'd1 : 2'd0;
      end else if (mark_now && blocks_reg != BLOCK_SATURATE) begin
        blocks_reg <= blocks_reg + 1'b1;
      end

      // line stop
      if (gear_push || gear_start_reg) begin
        idle_reg <= {IDLE_W{1'b0}};
      end else if (idle_reg != IDLE_LAST + 1'b1) begin
        idle_reg <= idle_reg + 1'b1;
      end
    end
  end

endmodule
