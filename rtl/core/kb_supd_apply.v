`include "kb_defs.vh"

module kb_supd_apply #(
    parameter LANE_W = `KB_LANE_W,
    parameter ADDR_W = 8,
    parameter JUDGE  = `KB_JUDGE,
    parameter FLIPS  = `KB_FLIP_BANK
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // results applied in this cycle
    input wire [                JUDGE-1:0] applied,
    input wire [         JUDGE*LANE_W-1:0] own_lane,
    input wire [         JUDGE*ADDR_W-1:0] own_addr,
    input wire [      JUDGE*`KB_GEN_W-1:0] own_gen,
    input wire [              JUDGE*3-1:0] flip_valid,
    input wire [    JUDGE*3*`KB_POS_W-1:0] pos,
    input wire [    JUDGE*3*`KB_POS_W-1:0] cross_pos,
    input wire [JUDGE*3*`KB_FT_BANK_W-1:0] tog_bank,
    input wire [    JUDGE*3*`KB_ROW_W-1:0] tog_row,
    input wire [    JUDGE*3*`KB_ROW_W-1:0] tog_col,
    input wire [    JUDGE*3*`KB_GEN_W-1:0] tog_gen,
    input wire [              JUDGE*3-1:0] cross_valid,
    input wire [       JUDGE*3*LANE_W-1:0] cross_lane,
    input wire [       JUDGE*3*ADDR_W-1:0] cross_addr,
    input wire [    JUDGE*3*`KB_GEN_W-1:0] cross_gen,

    // syndrome deltas, own deltas first, then one crossing per flip
    output wire [                               JUDGE+FLIPS-1:0] sd_src_valid,
    output wire [                      (JUDGE+FLIPS)*LANE_W-1:0] sd_src_lane,
    output wire [(JUDGE+FLIPS)*(ADDR_W+`KB_GEN_W+`KB_SYN_W)-1:0] sd_src_data,

    // toggles
    output wire [                        FLIPS-1:0] ft_src_valid,
    output wire [          FLIPS*`KB_FT_BANK_W-1:0] ft_src_bank,
    output wire [FLIPS*(`KB_GEN_W+2*`KB_ROW_W)-1:0] ft_src_data,

    // writes held in the apply stage, also in a flush cycle
    output wire [JUDGE+FLIPS-1:0] sd_src_held,
    output wire [      FLIPS-1:0] ft_src_held
);

  localparam POS_W = `KB_POS_W;
  localparam ROW_W = `KB_ROW_W;
  localparam GEN_W = `KB_GEN_W;
  localparam SYN_W = `KB_SYN_W;
  localparam BANK_W = `KB_FT_BANK_W;
  localparam OWNER_W = (JUDGE > 1) ? $clog2(JUDGE) : 1;
  localparam START_W = $clog2(3 * JUDGE + 1);
  localparam SD_W = ADDR_W + GEN_W + SYN_W;
  localparam FT_W = GEN_W + 2 * ROW_W;

  // flip k of the i-th applied result takes flip lane start_i + k
  reg [        FLIPS-1:0] lane_valid;
  reg [FLIPS*OWNER_W-1:0] lane_owner;
  reg [        FLIPS-1:0] lane_cross;
  reg [  FLIPS*POS_W-1:0] lane_pos;
  reg [  FLIPS*POS_W-1:0] lane_cross_pos;
  reg [ FLIPS*BANK_W-1:0] lane_bank;
  reg [  FLIPS*ROW_W-1:0] lane_row;
  reg [  FLIPS*ROW_W-1:0] lane_col;
  reg [  FLIPS*GEN_W-1:0] lane_tog_gen;
  reg [ FLIPS*LANE_W-1:0] lane_cross_lane;
  reg [ FLIPS*ADDR_W-1:0] lane_cross_addr;
  reg [  FLIPS*GEN_W-1:0] lane_cross_gen;

  always @(*) begin : lane_map
    integer index;
    integer flip;
    integer lane;
    reg [START_W-1:0] start;
    lane_valid = {FLIPS{1'b0}};
    lane_owner = {FLIPS * OWNER_W{1'b0}};
    lane_cross = {FLIPS{1'b0}};
    lane_pos = {FLIPS * POS_W{1'b0}};
    lane_cross_pos = {FLIPS * POS_W{1'b0}};
    lane_bank = {FLIPS * BANK_W{1'b0}};
    lane_row = {FLIPS * ROW_W{1'b0}};
    lane_col = {FLIPS * ROW_W{1'b0}};
    lane_tog_gen = {FLIPS * GEN_W{1'b0}};
    lane_cross_lane = {FLIPS * LANE_W{1'b0}};
    lane_cross_addr = {FLIPS * ADDR_W{1'b0}};
    lane_cross_gen = {FLIPS * GEN_W{1'b0}};
    start = {START_W{1'b0}};
    for (index = 0; index < JUDGE; index = index + 1) begin
      for (flip = 0; flip < 3; flip = flip + 1) begin
        for (lane = 0; lane < FLIPS; lane = lane + 1) begin
          if (applied[index] && flip_valid[index*3+flip] &&
              ({{(32 - START_W) {1'b0}}, start} + flip == lane)) begin
            lane_valid[lane] = 1'b1;
            lane_owner[lane*OWNER_W+:OWNER_W] = index[OWNER_W-1:0];
            lane_cross[lane] = cross_valid[index*3+flip];
            lane_pos[lane*POS_W+:POS_W] = pos[(index*3+flip)*POS_W+:POS_W];
            lane_cross_pos[lane*POS_W+:POS_W] = cross_pos[(index*3+flip)*POS_W+:POS_W];
            lane_bank[lane*BANK_W+:BANK_W] = tog_bank[(index*3+flip)*BANK_W+:BANK_W];
            lane_row[lane*ROW_W+:ROW_W] = tog_row[(index*3+flip)*ROW_W+:ROW_W];
            lane_col[lane*ROW_W+:ROW_W] = tog_col[(index*3+flip)*ROW_W+:ROW_W];
            lane_tog_gen[lane*GEN_W+:GEN_W] = tog_gen[(index*3+flip)*GEN_W+:GEN_W];
            lane_cross_lane[lane*LANE_W+:LANE_W] = cross_lane[(index*3+flip)*LANE_W+:LANE_W];
            lane_cross_addr[lane*ADDR_W+:ADDR_W] = cross_addr[(index*3+flip)*ADDR_W+:ADDR_W];
            lane_cross_gen[lane*GEN_W+:GEN_W] = cross_gen[(index*3+flip)*GEN_W+:GEN_W];
          end
        end
      end
      if (applied[index]) begin
        start = start + {{(START_W - 2) {1'b0}}, flip_valid[index*3]} +
            {{(START_W - 2) {1'b0}}, flip_valid[index*3+1]} +
            {{(START_W - 2) {1'b0}}, flip_valid[index*3+2]};
      end
    end
  end

  // apply stage
  reg [        JUDGE-1:0] own_valid_reg;
  reg [ JUDGE*LANE_W-1:0] own_lane_reg;
  reg [ JUDGE*ADDR_W-1:0] own_addr_reg;
  reg [  JUDGE*GEN_W-1:0] own_gen_reg;
  reg [        FLIPS-1:0] flip_valid_reg;
  reg [FLIPS*OWNER_W-1:0] flip_owner_reg;
  reg [        FLIPS-1:0] flip_cross_reg;
  reg [  FLIPS*POS_W-1:0] flip_pos_reg;
  reg [  FLIPS*POS_W-1:0] flip_cross_pos_reg;
  reg [ FLIPS*BANK_W-1:0] flip_bank_reg;
  reg [  FLIPS*ROW_W-1:0] flip_row_reg;
  reg [  FLIPS*ROW_W-1:0] flip_col_reg;
  reg [  FLIPS*GEN_W-1:0] flip_tog_gen_reg;
  reg [ FLIPS*LANE_W-1:0] flip_cross_lane_reg;
  reg [ FLIPS*ADDR_W-1:0] flip_cross_addr_reg;
  reg [  FLIPS*GEN_W-1:0] flip_cross_gen_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      own_valid_reg  <= {JUDGE{1'b0}};
      flip_valid_reg <= {FLIPS{1'b0}};
    end else begin
      own_valid_reg  <= applied;
      flip_valid_reg <= lane_valid;
    end
  end

  always @(posedge clk) begin
    own_lane_reg <= own_lane;
    own_addr_reg <= own_addr;
    own_gen_reg <= own_gen;
    flip_owner_reg <= lane_owner;
    flip_cross_reg <= lane_cross;
    flip_pos_reg <= lane_pos;
    flip_cross_pos_reg <= lane_cross_pos;
    flip_bank_reg <= lane_bank;
    flip_row_reg <= lane_row;
    flip_col_reg <= lane_col;
    flip_tog_gen_reg <= lane_tog_gen;
    flip_cross_lane_reg <= lane_cross_lane;
    flip_cross_addr_reg <= lane_cross_addr;
    flip_cross_gen_reg <= lane_cross_gen;
  end

  // columns of each flip and of its crossing
  wire [FLIPS*SYN_W-1:0] own_column;
  wire [FLIPS*SYN_W-1:0] cross_column;

  genvar m;
  generate
    for (m = 0; m < FLIPS; m = m + 1) begin : g_flip
      kb_rom_h u_rom_own (
          .addr(flip_pos_reg[m*POS_W+:POS_W]),
          .data(own_column[m*SYN_W+:SYN_W])
      );

      kb_rom_h u_rom_cross (
          .addr(flip_cross_pos_reg[m*POS_W+:POS_W]),
          .data(cross_column[m*SYN_W+:SYN_W])
      );

      assign sd_src_held[JUDGE+m] = flip_valid_reg[m] && flip_cross_reg[m];
      assign sd_src_valid[JUDGE+m] = sd_src_held[JUDGE+m] && !flush;
      assign sd_src_lane[(JUDGE+m)*LANE_W+:LANE_W] = flip_cross_lane_reg[m*LANE_W+:LANE_W];
      assign sd_src_data[(JUDGE+m)*SD_W+:SD_W] = {
        cross_column[m*SYN_W+:SYN_W],
        flip_cross_gen_reg[m*GEN_W+:GEN_W],
        flip_cross_addr_reg[m*ADDR_W+:ADDR_W]
      };

      assign ft_src_held[m] = flip_valid_reg[m];
      assign ft_src_valid[m] = flip_valid_reg[m] && !flush;
      assign ft_src_bank[m*BANK_W+:BANK_W] = flip_bank_reg[m*BANK_W+:BANK_W];
      assign ft_src_data[m*FT_W+:FT_W] = {
        flip_tog_gen_reg[m*GEN_W+:GEN_W], flip_col_reg[m*ROW_W+:ROW_W], flip_row_reg[m*ROW_W+:ROW_W]
      };
    end
  endgenerate

  // own delta: the sum of the columns of the result's flips
  genvar i;
  generate
    for (i = 0; i < JUDGE; i = i + 1) begin : g_own
      reg [SYN_W-1:0] delta;

      always @(*) begin : sum
        integer lane;
        delta = {SYN_W{1'b0}};
        for (lane = 0; lane < FLIPS; lane = lane + 1) begin
          if (flip_valid_reg[lane] && (flip_owner_reg[lane*OWNER_W+:OWNER_W] == i[OWNER_W-1:0])) begin
            delta = delta ^ own_column[lane*SYN_W+:SYN_W];
          end
        end
      end

      assign sd_src_held[i] = own_valid_reg[i];
      assign sd_src_valid[i] = own_valid_reg[i] && !flush;
      assign sd_src_lane[i*LANE_W+:LANE_W] = own_lane_reg[i*LANE_W+:LANE_W];
      assign sd_src_data[i*SD_W+:SD_W] = {
        delta, own_gen_reg[i*GEN_W+:GEN_W], own_addr_reg[i*ADDR_W+:ADDR_W]
      };
    end
  endgenerate

endmodule
