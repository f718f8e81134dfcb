`include "kb_defs.vh"

module kb_wmem_ctrl #(
    parameter ROWS = `KB_ROWS,
    parameter ADDR_W = 8,
    parameter CLEARS = 192,
    parameter FLIP_ADDR_W = 7
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // arriving rows
    input  wire                  row_valid,
    output wire                  row_ready,
    input  wire [ `KB_ROW_W-1:0] row_index,
    input  wire                  row_block0,
    output wire                  row_move,
    output wire [`KB_SLOT_W-1:0] row_slot,

    // rows of the forming slot that hold the arriving block
    output wire [`KB_ROW_W:0] forming_rows,

    // retirement reads and their guard strobes
    input wire                  ret_valid,
    input wire [`KB_SLOT_W-1:0] ret_slot,
    input wire [ `KB_ROW_W-1:0] ret_row,
    input wire                  guard_valid,
    input wire [`KB_SLOT_W-1:0] guard_slot,
    input wire [ `KB_ROW_W-1:0] guard_row,

    // flip clear of the arriving row, one cycle after it moved
    output wire                   clear_row_valid,
    output wire [ `KB_SLOT_W-1:0] clear_row_slot,
    output wire [            1:0] clear_row_phase,
    output wire [FLIP_ADDR_W-1:0] clear_row_addr,

    // activation of the forming set
    input wire activate,

    // syndrome store clear
    output wire [ADDR_W-1:0] clear_addr,

    // window state
    output wire [              `KB_EPOCH_W-1:0] win_epoch,
    output wire [`KB_SET_SLOTS * `KB_GEN_W-1:0] win_gen,
    output wire [            `KB_SET_SLOTS-1:0] win_active,
    output wire [            `KB_SET_SLOTS-1:0] win_window,
    output wire [               `KB_SLOT_W-1:0] win_forming,
    output wire [               `KB_SLOT_W-1:0] win_oldest,
    output wire [               `KB_SLOT_W-1:0] win_retire_slot,
    output wire [                  `KB_ROW_W:0] win_retire_ng,
    output wire                                 win_clearing
);

  localparam SLOTS = `KB_SET_SLOTS;
  localparam SLOT_W = `KB_SLOT_W;
  localparam ROW_W = `KB_ROW_W;
  localparam COUNT_W = `KB_ROW_W + 1;
  localparam GEN_W = `KB_GEN_W;
  localparam EPOCH_W = `KB_EPOCH_W;

  localparam [SLOT_W-1:0] FIRST_SET_SLOT = 1;
  localparam [SLOT_W-1:0] LAST_SLOT = SLOTS - 1;
  localparam [SLOT_W-1:0] BLOCKS_SATURATED = SLOTS;
  localparam integer LAST_ROW_VALUE = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_VALUE[ROW_W-1:0];
  localparam integer LAST_CLEAR_VALUE = CLEARS - 1;
  localparam [ADDR_W-1:0] LAST_CLEAR = LAST_CLEAR_VALUE[ADDR_W-1:0];

  function automatic [SLOT_W-1:0] slot_inc;
    input [SLOT_W-1:0] slot;
    begin
      slot_inc = (slot == LAST_SLOT) ? {SLOT_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  reg [EPOCH_W-1:0] epoch_reg;
  reg [SLOTS*GEN_W-1:0] gen_reg;
  reg [SLOTS-1:0] active_reg;
  reg [SLOT_W-1:0] forming_reg;
  reg [SLOT_W-1:0] oldest_reg;
  reg [SLOT_W-1:0] retire_slot_reg;
  reg [COUNT_W-1:0] retire_ng_reg;
  reg clearing_reg;
  reg [ADDR_W-1:0] clear_addr_reg;
  reg [SLOT_W-1:0] blocks_reg;
  reg [SLOT_W-1:0] arrive_slot_reg;
  reg arrive_reuse_reg;
  reg wait_activate_reg;
  reg [SLOTS*COUNT_W-1:0] read_count_reg;
  reg [COUNT_W-1:0] forming_rows_reg;
  reg clear_row_valid_reg;
  reg [SLOT_W-1:0] clear_row_slot_reg;
  reg [1:0] clear_row_phase_reg;
  reg [FLIP_ADDR_W-1:0] clear_row_addr_reg;

  reg [SLOTS*COUNT_W-1:0] read_count_next;
  reg [COUNT_W-1:0] slot_count;

  // row gating
  wire row_first = (row_index == {ROW_W{1'b0}});
  wire row_last = (row_index == LAST_ROW);
  wire [SLOT_W-1:0] row_slot_value = row_first ? (row_block0 ? {SLOT_W{1'b0}} : slot_inc(
      arrive_slot_reg
  )) : arrive_slot_reg;
  wire row_reuse = row_first ? (!row_block0 && (blocks_reg == BLOCKS_SATURATED)) : arrive_reuse_reg;

  always @(*) begin
    slot_count = read_count_reg[row_slot_value*COUNT_W+:COUNT_W];
  end

  wire row_read_done = (slot_count > {1'b0, row_index});

  // the data plane bank of a row parity has one port, and the retirement read keeps it
  wire row_bank_busy = ret_valid && (ret_slot == row_slot_value) && (ret_row[0] == row_index[0]);
  wire row_ready_value = !clearing_reg && !wait_activate_reg && (!row_reuse || row_read_done) &&
      !row_bank_busy;
  wire move = row_valid && row_ready_value;
  wire [SLOT_W-1:0] leave_slot = slot_inc(forming_reg);
  wire window_full = active_reg[leave_slot];

  assign row_ready = row_ready_value;
  assign row_move  = move;
  assign row_slot  = row_slot_value;

  // read counts of the block in each slot for the arrival gate, restarted when the set of
  // the next block in the slot becomes active
  always @(*) begin : count_next_logic
    integer slot;
    read_count_next = read_count_reg;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (ret_valid && (ret_slot == slot[SLOT_W-1:0])) begin
        read_count_next[slot*COUNT_W+:COUNT_W] = {1'b0, ret_row} + 1'b1;
      end
      if (activate && (forming_reg == slot[SLOT_W-1:0])) begin
        read_count_next[slot*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      end
    end
    if (flush) begin
      read_count_next = {SLOTS * COUNT_W{1'b0}};
    end
  end

  // window state
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= {EPOCH_W{1'b0}};
      gen_reg <= {SLOTS * GEN_W{1'b0}};
      active_reg <= {SLOTS{1'b0}};
      forming_reg <= FIRST_SET_SLOT;
      oldest_reg <= FIRST_SET_SLOT;
      retire_slot_reg <= {SLOT_W{1'b0}};
      retire_ng_reg <= {COUNT_W{1'b0}};
      clearing_reg <= 1'b1;
      clear_addr_reg <= {ADDR_W{1'b0}};
      blocks_reg <= {SLOT_W{1'b0}};
      arrive_slot_reg <= {SLOT_W{1'b0}};
      arrive_reuse_reg <= 1'b0;
      wait_activate_reg <= 1'b0;
      read_count_reg <= {SLOTS * COUNT_W{1'b0}};
      forming_rows_reg <= {COUNT_W{1'b0}};
    end else begin
      read_count_reg <= read_count_next;

      // guard block and its rows counted as retired, from the guard strobes of kb_out. The
      // strobe of the last row moves the guard on to the next block, so that the guard block
      // never falls behind the oldest block of the window during a long read gap.
      if (flush) begin
        retire_slot_reg <= {SLOT_W{1'b0}};
        retire_ng_reg   <= {COUNT_W{1'b0}};
      end else if (guard_valid && (guard_row == LAST_ROW)) begin
        retire_slot_reg <= slot_inc(guard_slot);
        retire_ng_reg   <= {COUNT_W{1'b0}};
      end else if (guard_valid) begin
        retire_slot_reg <= guard_slot;
        retire_ng_reg   <= {1'b0, guard_row} + 1'b1;
      end

      if (flush) begin
        epoch_reg <= epoch_reg + 1'b1;
        gen_reg[FIRST_SET_SLOT*GEN_W+:GEN_W] <= gen_reg[FIRST_SET_SLOT*GEN_W+:GEN_W] + 1'b1;
        active_reg <= {SLOTS{1'b0}};
        forming_reg <= FIRST_SET_SLOT;
        oldest_reg <= FIRST_SET_SLOT;
        clearing_reg <= 1'b1;
        clear_addr_reg <= {ADDR_W{1'b0}};
        blocks_reg <= {SLOT_W{1'b0}};
        arrive_slot_reg <= {SLOT_W{1'b0}};
        arrive_reuse_reg <= 1'b0;
        wait_activate_reg <= 1'b0;
        forming_rows_reg <= {COUNT_W{1'b0}};
      end else begin
        if (clearing_reg) begin
          clear_addr_reg <= clear_addr_reg + 1'b1;
          if (clear_addr_reg == LAST_CLEAR) begin
            clearing_reg <= 1'b0;
          end
        end

        if (move && row_first) begin
          arrive_slot_reg  <= row_slot_value;
          arrive_reuse_reg <= row_reuse;
          if (row_block0) begin
            blocks_reg <= 1;
          end else if (blocks_reg != BLOCKS_SATURATED) begin
            blocks_reg <= blocks_reg + 1'b1;
          end
        end

        if (move && (row_slot_value == forming_reg)) begin
          forming_rows_reg <= {1'b0, row_index} + 1'b1;
        end

        // the next block waits until its set slot is free
        if (move && row_last && !row_block0) begin
          wait_activate_reg <= 1'b1;
        end

        if (activate) begin
          wait_activate_reg <= 1'b0;
          forming_rows_reg <= {COUNT_W{1'b0}};
          active_reg[forming_reg] <= 1'b1;
          if (window_full) begin
            active_reg[leave_slot] <= 1'b0;
            oldest_reg <= slot_inc(leave_slot);
          end
          forming_reg <= leave_slot;
          gen_reg[leave_slot*GEN_W+:GEN_W] <= gen_reg[leave_slot*GEN_W+:GEN_W] + 1'b1;
        end
      end
    end
  end

  // flip clear of the arriving row
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_row_valid_reg <= 1'b0;
    end else begin
      clear_row_valid_reg <= move && !flush;
    end
  end

  always @(posedge clk) begin
    if (move) begin
      clear_row_slot_reg  <= row_slot_value;
      clear_row_phase_reg <= row_index[1:0];
      clear_row_addr_reg  <= row_index[2+:FLIP_ADDR_W];
    end
  end

  assign clear_row_valid = clear_row_valid_reg;
  assign clear_row_slot = clear_row_slot_reg;
  assign clear_row_phase = clear_row_phase_reg;
  assign clear_row_addr = clear_row_addr_reg;
  assign clear_addr = clear_addr_reg;
  assign forming_rows = forming_rows_reg;

  assign win_epoch = epoch_reg;
  assign win_gen = gen_reg;
  assign win_active = active_reg;
  assign win_window = active_reg | ({{SLOTS - 1{1'b0}}, 1'b1} << forming_reg);
  assign win_forming = forming_reg;
  assign win_oldest = oldest_reg;
  assign win_retire_slot = retire_slot_reg;
  assign win_retire_ng = retire_ng_reg;
  assign win_clearing = clearing_reg;

endmodule
