`include "kb_defs.vh"

module kb_rxsync_search #(
    parameter INDEX_W   = 11,
    parameter TOLERANCE = `KB_MARKER_TOL
) (
    input wire clk,
    input wire rst_n,

    input wire [  `KB_LINE_W-1:0] word_data,
    input wire [`KB_MARKER_W-2:0] prev_tail,
    input wire                    window_valid,
    input wire                    tail_valid,
    input wire [     INDEX_W-1:0] word_index,

    input wire       compare_start,
    input wire [8:0] compare_position,
    input wire       compare_kill,

    output reg               hunt_found,
    output reg [        8:0] hunt_position,
    output reg [INDEX_W-1:0] hunt_word,

    output reg compare_done,
    output reg compare_good
);

  localparam LINE_W = `KB_LINE_W;
  localparam MARKER_W = `KB_MARKER_W;
  localparam TAIL_W = MARKER_W - 1;
  localparam WINDOW_W = LINE_W + TAIL_W;
  localparam OFFSETS = LINE_W;
  localparam [MARKER_W-1:0] MARKER = `KB_MARKER;

  // exact match split into groups
  localparam GROUPS = 4;
  localparam GROUP_W = MARKER_W / GROUPS;

  // priority encode in sections
  localparam SECTION_W = 16;
  localparam SECTIONS = (OFFSETS + SECTION_W - 1) / SECTION_W;
  localparam SECTION_BITS = 4;

  // tolerant compare: coarse then fine select, then popcount in bytes
  localparam FINE_STEPS = 16;
  localparam COARSE_W = MARKER_W + FINE_STEPS - 1;
  localparam COARSE_STEPS = (OFFSETS + FINE_STEPS - 1) / FINE_STEPS;
  localparam BYTES = MARKER_W / 8;
  localparam COUNT_W = 7;

  // window index i holds marker bit 0 at previous word bit LINE_W - TAIL_W + i
  // for i < TAIL_W, else at word bit i - TAIL_W
  wire [WINDOW_W-1:0] window = {word_data, prev_tail};

  function [SECTION_BITS-1:0] first_one;
    input [SECTION_W-1:0] bits;
    integer k;
    begin
      first_one = {SECTION_BITS{1'b0}};
      for (k = SECTION_W - 1; k >= 0; k = k - 1) begin
        if (bits[k]) begin
          first_one = k[SECTION_BITS-1:0];
        end
      end
    end
  endfunction

  function [3:0] ones8;
    input [7:0] bits;
    integer k;
    begin
      ones8 = 4'd0;
      for (k = 0; k < 8; k = k + 1) begin
        ones8 = ones8 + {3'd0, bits[k]};
      end
    end
  endfunction

  // hunt stage 1: group matches
  reg [OFFSETS*GROUPS-1:0] group_match;
  always @* begin : group_compare
    integer offset;
    integer group;
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_match[offset*GROUPS+group] =
            window[offset+group*GROUP_W+:GROUP_W] == MARKER[group*GROUP_W+:GROUP_W];
      end
    end
  end

  reg [OFFSETS*GROUPS-1:0] group_match_reg;
  reg                      tail_valid1_reg;
  reg                      hunt_valid1_reg;
  reg [       INDEX_W-1:0] hunt_word1_reg;

  // hunt stage 2: full matches; offsets that start in the previous word need one
  reg [       OFFSETS-1:0] match_next;
  always @* begin : full_match
    integer offset;
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin
      match_next[offset] = &group_match_reg[offset*GROUPS+:GROUPS] &&
          (tail_valid1_reg || (offset >= TAIL_W));
    end
  end

  reg [OFFSETS-1:0] match_reg;
  reg               hunt_valid2_reg;
  reg [INDEX_W-1:0] hunt_word2_reg;

  // hunt stage 3: first match per section
  localparam PADDED = SECTIONS * SECTION_W;
  wire [PADDED-1:0] match_padded = {{(PADDED - OFFSETS) {1'b0}}, match_reg};

  reg [SECTIONS-1:0] section_any_next;
  reg [SECTIONS*SECTION_BITS-1:0] section_first_next;
  always @* begin : section_first
    integer section;
    for (section = 0; section < SECTIONS; section = section + 1) begin
      section_any_next[section] = |match_padded[section*SECTION_W+:SECTION_W];
      section_first_next[section*SECTION_BITS+:SECTION_BITS] =
          first_one(match_padded[section*SECTION_W+:SECTION_W]);
    end
  end

  reg [SECTIONS-1:0] section_any_reg;
  reg [SECTIONS*SECTION_BITS-1:0] section_first_reg;
  reg hunt_valid3_reg;
  reg [INDEX_W-1:0] hunt_word3_reg;

  // hunt stage 4: first section
  reg found_next;
  reg [8:0] found_position_next;
  always @* begin : found_select
    integer section;
    found_next = 1'b0;
    found_position_next = 9'd0;
    for (section = SECTIONS - 1; section >= 0; section = section - 1) begin
      if (section_any_reg[section]) begin
        found_next = 1'b1;
        found_position_next = {section[4:0], section_first_reg[section*SECTION_BITS+:SECTION_BITS]};
      end
    end
  end

  always @(posedge clk) begin
    group_match_reg   <= group_match;
    tail_valid1_reg   <= tail_valid;
    hunt_word1_reg    <= word_index;
    match_reg         <= match_next;
    hunt_word2_reg    <= hunt_word1_reg;
    section_any_reg   <= section_any_next;
    section_first_reg <= section_first_next;
    hunt_word3_reg    <= hunt_word2_reg;
    hunt_position     <= found_position_next;
    hunt_word         <= hunt_word3_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hunt_valid1_reg <= 1'b0;
      hunt_valid2_reg <= 1'b0;
      hunt_valid3_reg <= 1'b0;
      hunt_found      <= 1'b0;
    end else begin
      hunt_valid1_reg <= window_valid;
      hunt_valid2_reg <= hunt_valid1_reg;
      hunt_valid3_reg <= hunt_valid2_reg;
      hunt_found      <= hunt_valid3_reg && found_next;
    end
  end

  // compare stage 1: coarse select
  reg [COARSE_W-1:0] coarse_next;
  always @* begin : coarse_select
    integer step;
    coarse_next = {COARSE_W{1'b0}};
    for (step = 0; step < COARSE_STEPS; step = step + 1) begin
      if (compare_position[8:4] == step[4:0]) begin
        coarse_next = window[step*FINE_STEPS+:COARSE_W];
      end
    end
  end

  reg [COARSE_W-1:0] coarse_reg;
  reg [         3:0] fine_reg;
  reg                compare_valid1_reg;

  // compare stage 2: fine select and difference
  reg [MARKER_W-1:0] field_next;
  always @* begin : fine_select
    integer step;
    field_next = {MARKER_W{1'b0}};
    for (step = 0; step < FINE_STEPS; step = step + 1) begin
      if (fine_reg == step[3:0]) begin
        field_next = coarse_reg[step+:MARKER_W];
      end
    end
  end

  reg     [MARKER_W-1:0] difference_reg;
  reg                    compare_valid2_reg;

  // compare stage 3: byte counts
  reg     [ BYTES*4-1:0] byte_count_next;
  always @* begin : byte_counts
    integer byte_index;
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin
      byte_count_next[byte_index*4+:4] = ones8(difference_reg[byte_index*8+:8]);
    end
  end

  reg [BYTES*4-1:0] byte_count_reg;
  reg               compare_valid3_reg;

  // compare stage 4: total against the tolerance
  reg [COUNT_W-1:0] mismatches;
  always @* begin : mismatch_total
    integer byte_index;
    mismatches = {COUNT_W{1'b0}};
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin
      mismatches = mismatches + {3'd0, byte_count_reg[byte_index*4+:4]};
    end
  end

  always @(posedge clk) begin
    coarse_reg     <= coarse_next;
    fine_reg       <= compare_position[3:0];
    difference_reg <= field_next ^ MARKER;
    byte_count_reg <= byte_count_next;
    compare_good   <= mismatches <= TOLERANCE[COUNT_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n || compare_kill) begin
      compare_valid1_reg <= 1'b0;
      compare_valid2_reg <= 1'b0;
      compare_valid3_reg <= 1'b0;
      compare_done       <= 1'b0;
    end else begin
      compare_valid1_reg <= compare_start;
      compare_valid2_reg <= compare_valid1_reg;
      compare_valid3_reg <= compare_valid2_reg;
      compare_done       <= compare_valid3_reg;
    end
  end

endmodule
