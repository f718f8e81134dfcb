`include "kb_defs.vh"

module kb_supd_engine #(
    parameter CARRIERS = `KB_CARRIERS,
    parameter LANES    = `KB_LANES,
    // verilator lint_off UNUSEDPARAM
    // the block dimension is read by kb_supd_engine_chk only
    parameter ROWS     = `KB_ROWS,
    // verilator lint_on UNUSEDPARAM
    parameter Q_W      = 5
) (
    input wire                clk,
    input wire                rst_n,
    input wire [CARRIERS-1:0] kill,

    // result taken from validation
    input wire                                         load_valid,
    input wire [(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] load_carrier,
    input wire [                                  1:0] load_count,
    input wire [                      3*`KB_POS_W-1:0] load_pos,
    input wire [                      3*`KB_POS_W-1:0] load_cross_pos,
    input wire [                              3*5-1:0] load_tog_bank,
    input wire [                      3*`KB_ROW_W-1:0] load_tog_row,
    input wire [                      3*`KB_ROW_W-1:0] load_tog_col,
    input wire [                                  2:0] load_cross_valid,
    input wire [                  3*$clog2(LANES)-1:0] load_cross_lane,
    input wire [               3*(`KB_SLOT_W+Q_W)-1:0] load_cross_addr,
    input wire [                      3*`KB_GEN_W-1:0] load_cross_gen,
    input wire [                    $clog2(LANES)-1:0] load_own_lane,
    input wire [                   `KB_SLOT_W+Q_W-1:0] load_own_addr,
    input wire [                        `KB_GEN_W-1:0] load_own_gen,

    // one flip per cycle
    output wire                                         tog_valid,
    output wire [(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] tog_carrier,
    output wire [                                5-1:0] tog_bank,
    output wire [                        `KB_ROW_W-1:0] tog_row,
    output wire [                        `KB_ROW_W-1:0] tog_col,
    output wire                                         cross_valid,
    output wire [(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] cross_carrier,
    output wire [                    $clog2(LANES)-1:0] cross_lane,
    output wire [                   `KB_SLOT_W+Q_W-1:0] cross_addr,
    output wire [                        `KB_GEN_W-1:0] cross_gen,
    output wire [                        `KB_SYN_W-1:0] cross_delta,

    // own delta after the last flip
    output wire                                         own_valid,
    output wire [(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] own_carrier,
    output wire [                    $clog2(LANES)-1:0] own_lane,
    output wire [                   `KB_SLOT_W+Q_W-1:0] own_addr,
    output wire [                        `KB_GEN_W-1:0] own_gen,
    output wire [                        `KB_SYN_W-1:0] own_delta
);

  localparam CARRIER_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1;
  localparam LANE_W = $clog2(LANES);
  localparam ADDR_W = `KB_SLOT_W + Q_W;
  localparam POS_W = `KB_POS_W;
  localparam ROW_W = `KB_ROW_W;
  localparam GEN_W = `KB_GEN_W;
  localparam SYN_W = `KB_SYN_W;
  localparam BANK_W = 5;

  // flip stage with the ROM addresses of the current flip
  reg                  flip_valid_reg;
  reg  [CARRIER_W-1:0] flip_carrier_reg;
  reg  [          1:0] flip_index_reg;
  reg  [          1:0] flip_count_reg;
  reg  [  3*POS_W-1:0] flip_pos_reg;
  reg  [  3*POS_W-1:0] flip_cross_pos_reg;
  reg  [ 3*BANK_W-1:0] flip_tog_bank_reg;
  reg  [  3*ROW_W-1:0] flip_tog_row_reg;
  reg  [  3*ROW_W-1:0] flip_tog_col_reg;
  reg  [          2:0] flip_cross_valid_reg;
  reg  [ 3*LANE_W-1:0] flip_cross_lane_reg;
  reg  [ 3*ADDR_W-1:0] flip_cross_addr_reg;
  reg  [  3*GEN_W-1:0] flip_cross_gen_reg;
  reg  [   LANE_W-1:0] flip_own_lane_reg;
  reg  [   ADDR_W-1:0] flip_own_addr_reg;
  reg  [    GEN_W-1:0] flip_own_gen_reg;
  reg  [    POS_W-1:0] rom_own_addr_reg;
  reg  [    POS_W-1:0] rom_cross_addr_reg;

  wire                 flip_more = flip_valid_reg && (flip_index_reg + 2'd1 < flip_count_reg);
  wire [          1:0] flip_next = flip_index_reg + 2'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      flip_valid_reg <= 1'b0;
    end else if (flip_more) begin
      flip_valid_reg <= !kill[flip_carrier_reg];
    end else begin
      flip_valid_reg <= load_valid && !kill[load_carrier];
    end
  end

  always @(posedge clk) begin
    if (flip_more) begin
      flip_index_reg <= flip_next;
      rom_own_addr_reg <= flip_pos_reg[flip_next*POS_W+:POS_W];
      rom_cross_addr_reg <= flip_cross_pos_reg[flip_next*POS_W+:POS_W];
    end else if (load_valid) begin
      flip_carrier_reg <= load_carrier;
      flip_index_reg <= 2'd0;
      flip_count_reg <= load_count;
      flip_pos_reg <= load_pos;
      flip_cross_pos_reg <= load_cross_pos;
      flip_tog_bank_reg <= load_tog_bank;
      flip_tog_row_reg <= load_tog_row;
      flip_tog_col_reg <= load_tog_col;
      flip_cross_valid_reg <= load_cross_valid;
      flip_cross_lane_reg <= load_cross_lane;
      flip_cross_addr_reg <= load_cross_addr;
      flip_cross_gen_reg <= load_cross_gen;
      flip_own_lane_reg <= load_own_lane;
      flip_own_addr_reg <= load_own_addr;
      flip_own_gen_reg <= load_own_gen;
      rom_own_addr_reg <= load_pos[0+:POS_W];
      rom_cross_addr_reg <= load_cross_pos[0+:POS_W];
    end
  end

  // column lookups, one stage each
  wire [SYN_W-1:0] rom_own_data;
  wire [SYN_W-1:0] rom_cross_data;

  kb_rom_h u_rom_own (
      .addr(rom_own_addr_reg),
      .data(rom_own_data)
  );

  kb_rom_h u_rom_cross (
      .addr(rom_cross_addr_reg),
      .data(rom_cross_data)
  );

  // write stage
  reg                 write_valid_reg;
  reg [CARRIER_W-1:0] write_carrier_reg;
  reg                 write_first_reg;
  reg                 write_last_reg;
  reg [    SYN_W-1:0] write_own_column_reg;
  reg [    SYN_W-1:0] write_cross_column_reg;
  reg [   BANK_W-1:0] write_tog_bank_reg;
  reg [    ROW_W-1:0] write_tog_row_reg;
  reg [    ROW_W-1:0] write_tog_col_reg;
  reg                 write_cross_valid_reg;
  reg [   LANE_W-1:0] write_cross_lane_reg;
  reg [   ADDR_W-1:0] write_cross_addr_reg;
  reg [    GEN_W-1:0] write_cross_gen_reg;
  reg [   LANE_W-1:0] write_own_lane_reg;
  reg [   ADDR_W-1:0] write_own_addr_reg;
  reg [    GEN_W-1:0] write_own_gen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= flip_valid_reg && !kill[flip_carrier_reg];
    end
  end

  always @(posedge clk) begin
    if (flip_valid_reg) begin
      write_carrier_reg <= flip_carrier_reg;
      write_first_reg <= (flip_index_reg == 2'd0);
      write_last_reg <= !flip_more;
      write_own_column_reg <= rom_own_data;
      write_cross_column_reg <= rom_cross_data;
      write_tog_bank_reg <= flip_tog_bank_reg[flip_index_reg*BANK_W+:BANK_W];
      write_tog_row_reg <= flip_tog_row_reg[flip_index_reg*ROW_W+:ROW_W];
      write_tog_col_reg <= flip_tog_col_reg[flip_index_reg*ROW_W+:ROW_W];
      write_cross_valid_reg <= flip_cross_valid_reg[flip_index_reg];
      write_cross_lane_reg <= flip_cross_lane_reg[flip_index_reg*LANE_W+:LANE_W];
      write_cross_addr_reg <= flip_cross_addr_reg[flip_index_reg*ADDR_W+:ADDR_W];
      write_cross_gen_reg <= flip_cross_gen_reg[flip_index_reg*GEN_W+:GEN_W];
      write_own_lane_reg <= flip_own_lane_reg;
      write_own_addr_reg <= flip_own_addr_reg;
      write_own_gen_reg <= flip_own_gen_reg;
    end
  end

  // own delta: sum of the columns of every flip
  reg [SYN_W-1:0] sum_reg;
  wire [SYN_W-1:0] sum_next = (write_first_reg ? {SYN_W{1'b0}} : sum_reg) ^ write_own_column_reg;

  reg own_valid_reg;
  reg [CARRIER_W-1:0] own_carrier_reg;
  reg [LANE_W-1:0] own_lane_reg;
  reg [ADDR_W-1:0] own_addr_reg;
  reg [GEN_W-1:0] own_gen_reg;
  reg [SYN_W-1:0] own_delta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      own_valid_reg <= 1'b0;
    end else begin
      own_valid_reg <= write_valid_reg && write_last_reg && !kill[write_carrier_reg];
    end
  end

  always @(posedge clk) begin
    if (write_valid_reg) begin
      sum_reg <= sum_next;
    end
    if (write_valid_reg && write_last_reg) begin
      own_carrier_reg <= write_carrier_reg;
      own_lane_reg <= write_own_lane_reg;
      own_addr_reg <= write_own_addr_reg;
      own_gen_reg <= write_own_gen_reg;
      own_delta_reg <= sum_next;
    end
  end

  assign tog_valid = write_valid_reg;
  assign tog_carrier = write_carrier_reg;
  assign tog_bank = write_tog_bank_reg;
  assign tog_row = write_tog_row_reg;
  assign tog_col = write_tog_col_reg;

  assign cross_valid = write_valid_reg && write_cross_valid_reg;
  assign cross_carrier = write_carrier_reg;
  assign cross_lane = write_cross_lane_reg;
  assign cross_addr = write_cross_addr_reg;
  assign cross_gen = write_cross_gen_reg;
  assign cross_delta = write_cross_column_reg;

  assign own_valid = own_valid_reg;
  assign own_carrier = own_carrier_reg;
  assign own_lane = own_lane_reg;
  assign own_addr = own_addr_reg;
  assign own_gen = own_gen_reg;
  assign own_delta = own_delta_reg;

endmodule
