`include "kb_defs.vh"

module kb_syn #(
    parameter ROWS = `KB_ROWS
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // rows from kb_rxsync
    input wire                 row_valid,
    input wire                 row_ready,
    input wire [     ROWS-1:0] row_data,
    input wire [`KB_ROW_W-1:0] row_index,
    input wire                 row_block0,

    // window state from kb_wmem
    input wire [               `KB_SLOT_W-1:0] win_forming,
    input wire [`KB_SET_SLOTS * `KB_GEN_W-1:0] win_gen,

    // deltas to kb_wmem
    output wire                  syn_valid,
    output wire [ `KB_ROW_W-1:0] syn_row,
    output wire [`KB_SLOT_W-1:0] syn_slot,
    output wire [ `KB_GEN_W-1:0] syn_gen,
    output wire [ `KB_SYN_W-1:0] syn_delta,
    output wire                  syn_last
);

  localparam SYN_W = `KB_SYN_W;
  localparam ROW_W = `KB_ROW_W;
  localparam SLOT_W = `KB_SLOT_W;
  localparam GEN_W = `KB_GEN_W;
  localparam POS_W = `KB_POS_W;
  localparam GF_W = `KB_GF_W;

  // row syndrome tree: GROUP_W columns per first-stage XOR
  localparam GROUP_W = 32;
  localparam GROUPS = (ROWS + GROUP_W - 1) / GROUP_W;
  localparam PAD_W = GROUPS * GROUP_W;

  localparam [GF_W-1:0] GF_POLY_LOW = 10'h009;
  localparam integer LEFT_TOP_VALUE = 2 * ROWS - 1;
  localparam integer LAST_ROW_VALUE = ROWS - 1;
  localparam [POS_W-1:0] LEFT_TOP = LEFT_TOP_VALUE[POS_W-1:0];
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_VALUE[ROW_W-1:0];

  // gf(2^10) multiply by alpha
  function [GF_W-1:0] gf_times_alpha;
    input [GF_W-1:0] value;
    begin
      gf_times_alpha = {value[GF_W-2:0], 1'b0} ^ (value[GF_W-1] ? GF_POLY_LOW : {GF_W{1'b0}});
    end
  endfunction

  // column mask of syndrome bit k, bit C taken from h(ROWS - 1 - C)
  function [PAD_W-1:0] right_mask;
    input [4:0] bit_index;
    integer position;
    integer step;
    reg [GF_W-1:0] power1;
    reg [GF_W-1:0] power3;
    reg [GF_W-1:0] power5;
    reg [SYN_W-1:0] column;
    begin
      right_mask = {PAD_W{1'b0}};
      power1 = 10'd1;
      power3 = 10'd1;
      power5 = 10'd1;
      for (position = 0; position < ROWS; position = position + 1) begin
        column = {position[0], ~position[0], power5, power3, power1};
        right_mask[ROWS-1-position] = column[bit_index];
        power1 = gf_times_alpha(power1);
        for (step = 0; step < 3; step = step + 1) begin
          power3 = gf_times_alpha(power3);
        end
        for (step = 0; step < 5; step = step + 1) begin
          power5 = gf_times_alpha(power5);
        end
      end
    end
  endfunction

  // capture stage
  reg               s0_valid_reg;
  reg  [  ROWS-1:0] s0_data_reg;
  reg  [ ROW_W-1:0] s0_index_reg;
  reg               s0_block0_reg;
  reg  [SLOT_W-1:0] s0_slot_reg;
  reg  [ GEN_W-1:0] s0_gen_reg;

  wire              row_move = row_valid & row_ready;
  wire [ GEN_W-1:0] forming_gen = win_gen[win_forming*GEN_W+:GEN_W];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s0_valid_reg <= 1'b0;
    end else begin
      s0_valid_reg <= row_move;
    end
  end

  always @(posedge clk) begin
    if (row_move) begin
      s0_data_reg   <= row_data;
      s0_index_reg  <= row_index;
      s0_block0_reg <= row_block0;
      s0_slot_reg   <= win_forming;
      s0_gen_reg    <= forming_gen;
    end
  end

  // column weight of the row, h(2 ROWS - 1 - r)
  wire [POS_W-1:0] left_position = LEFT_TOP - {{(POS_W - ROW_W) {1'b0}}, s0_index_reg};
  wire [SYN_W-1:0] left_column;

  kb_rom_h u_rom_h (
      .addr(left_position),
      .data(left_column)
  );

  // first half of the row syndrome trees
  wire [PAD_W-1:0] s0_data_pad = {{(PAD_W - ROWS) {1'b0}}, s0_data_reg};
  wire [SYN_W*GROUPS-1:0] partial_next;

  genvar k;
  genvar g;
  generate
    for (k = 0; k < SYN_W; k = k + 1) begin : g_tree
      localparam [PAD_W-1:0] MASK = right_mask(k);
      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        assign partial_next[k*GROUPS+g] = ^(s0_data_pad[g*GROUP_W+:GROUP_W] & MASK[g*GROUP_W+:GROUP_W]);
      end
    end
  endgenerate

  // accumulate stage
  reg                    s1_valid_reg;
  reg [        ROWS-1:0] s1_data_reg;
  reg [       ROW_W-1:0] s1_index_reg;
  reg                    s1_block0_reg;
  reg [      SLOT_W-1:0] s1_slot_reg;
  reg [       GEN_W-1:0] s1_gen_reg;
  reg [       SYN_W-1:0] s1_column_reg;
  reg [SYN_W*GROUPS-1:0] s1_partial_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s0_valid_reg) begin
      s1_data_reg    <= s0_data_reg;
      s1_index_reg   <= s0_index_reg;
      s1_block0_reg  <= s0_block0_reg;
      s1_slot_reg    <= s0_slot_reg;
      s1_gen_reg     <= s0_gen_reg;
      s1_column_reg  <= left_column;
      s1_partial_reg <= partial_next;
    end
  end

  wire       s1_first = (s1_index_reg == {ROW_W{1'b0}});
  wire       s1_last = (s1_index_reg == LAST_ROW);

  // bank select: block 0 after lock always starts in bank 0
  reg        bank_reg;
  reg  [1:0] bank_full_reg;

  wire       acc_bank = s1_first ? (~s1_block0_reg & ~bank_reg) : bank_reg;
  wire       read_bank = ~acc_bank;
  wire       previous_full = bank_full_reg[read_bank];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      bank_reg      <= 1'b0;
      bank_full_reg <= 2'b00;
    end else if (s1_valid_reg) begin
      bank_reg <= acc_bank;
      if (s1_first) begin
        bank_full_reg[acc_bank] <= 1'b0;
      end
      if (s1_last) begin
        bank_full_reg[acc_bank] <= 1'b1;
      end
    end
  end

  // The first row of a block overwrites its bank instead of adding to it, so
  // neither a flush nor a bank swap needs a clearing pass.
  reg [SYN_W*ROWS-1:0] acc0_reg;
  reg [SYN_W*ROWS-1:0] acc1_reg;

  wire write0 = s1_valid_reg & ~acc_bank;
  wire write1 = s1_valid_reg & acc_bank;

  genvar c;
  generate
    for (c = 0; c < ROWS; c = c + 1) begin : g_column
      wire [SYN_W-1:0] add = s1_data_reg[c] ? s1_column_reg : {SYN_W{1'b0}};

      always @(posedge clk) begin
        if (write0) begin
          acc0_reg[c*SYN_W+:SYN_W] <= (s1_first ? {SYN_W{1'b0}} : acc0_reg[c*SYN_W+:SYN_W]) ^ add;
        end
        if (write1) begin
          acc1_reg[c*SYN_W+:SYN_W] <= (s1_first ? {SYN_W{1'b0}} : acc1_reg[c*SYN_W+:SYN_W]) ^ add;
        end
      end
    end
  endgenerate

  // read column r of the previous block
  reg [SYN_W-1:0] read0;
  reg [SYN_W-1:0] read1;
  integer column_index;

  always @(*) begin
    read0 = {SYN_W{1'b0}};
    read1 = {SYN_W{1'b0}};
    for (column_index = 0; column_index < ROWS; column_index = column_index + 1) begin
      if (s1_index_reg == column_index[ROW_W-1:0]) begin
        read0 = read0 | acc0_reg[column_index*SYN_W+:SYN_W];
        read1 = read1 | acc1_reg[column_index*SYN_W+:SYN_W];
      end
    end
  end

  // second half of the row syndrome trees
  reg [SYN_W-1:0] row_syndrome;
  integer tree_bit;

  always @(*) begin
    for (tree_bit = 0; tree_bit < SYN_W; tree_bit = tree_bit + 1) begin
      row_syndrome[tree_bit] = ^s1_partial_reg[tree_bit*GROUPS+:GROUPS];
    end
  end

  // output stage
  reg               out_valid_reg;
  reg  [ ROW_W-1:0] out_row_reg;
  reg               out_last_reg;
  reg  [SLOT_W-1:0] out_slot_reg;
  reg  [ GEN_W-1:0] out_gen_reg;
  reg  [ SYN_W-1:0] out_delta_reg;

  wire [ SYN_W-1:0] left_syndrome = read_bank ? read1 : read0;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= s1_valid_reg & ~s1_block0_reg & previous_full;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      out_row_reg   <= s1_index_reg;
      out_last_reg  <= s1_last;
      out_slot_reg  <= s1_slot_reg;
      out_gen_reg   <= s1_gen_reg;
      out_delta_reg <= left_syndrome ^ row_syndrome;
    end
  end

  assign syn_valid = out_valid_reg & ~flush;
  assign syn_row   = out_row_reg;
  assign syn_slot  = out_slot_reg;
  assign syn_gen   = out_gen_reg;
  assign syn_delta = out_delta_reg;
  assign syn_last  = syn_valid & out_last_reg;

endmodule
