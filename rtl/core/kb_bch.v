`include "kb_defs.vh"

module kb_bch #(
    parameter ROWS   = `KB_ROWS,
    parameter SIDE_W = 64
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_valid,
    input  wire [`KB_SYN_W-1:0] s_syndrome,
    input  wire [`KB_POS_W-1:0] s_limit,
    input  wire [   SIDE_W-1:0] s_side,
    output wire                 m_valid,
    output wire [          1:0] m_status,
    output wire [          1:0] m_count,
    output wire [`KB_POS_W-1:0] m_pos0,
    output wire [`KB_POS_W-1:0] m_pos1,
    output wire [`KB_POS_W-1:0] m_pos2,
    output wire [   SIDE_W-1:0] m_side
);

  localparam GF_W = `KB_GF_W;
  localparam POS_W = `KB_POS_W;

  // pipeline: 3 locator stages, 3 root stages, 1 result stage
  localparam LOCATOR_STAGES = 3;
  localparam ROOT_STAGES = 3;
  localparam CARRY_STAGES = LOCATOR_STAGES + ROOT_STAGES;
  localparam LATENCY = CARRY_STAGES + 1;

  // syndrome fields
  localparam SYN1_LSB = 0;
  localparam SYN3_LSB = 10;
  localparam SYN5_LSB = 20;
  localparam EVEN_BIT = 30;
  localparam ODD_BIT = 31;

  localparam [1:0] STATUS_CLEAN = 2'd0;
  localparam [1:0] STATUS_CORRECTED = 2'd1;
  localparam [1:0] STATUS_REJECTED = 2'd2;

  // first shortened position
  localparam integer POSITION_COUNT = 2 * ROWS;
  localparam [POS_W:0] POSITION_END = POSITION_COUNT[POS_W:0];

  // carried fields
  localparam CARRY_CLEAN = 0;
  localparam CARRY_EVEN = 1;
  localparam CARRY_ODD = 2;
  localparam CARRY_LIMIT = 3;
  localparam CARRY_SIDE = CARRY_LIMIT + POS_W;
  localparam CARRY_W = CARRY_SIDE + SIDE_W;

  // valid chain
  reg [LATENCY-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], s_valid};
    end
  end

  // request fields beside the decoder
  wire [CARRY_W-1:0] carry_next = {
    s_side, s_limit, s_syndrome[ODD_BIT], s_syndrome[EVEN_BIT], ~|s_syndrome
  };

  reg [CARRY_W-1:0] carry_reg[0:CARRY_STAGES-1];
  integer stage;

  always @(posedge clk) begin
    carry_reg[0] <= carry_next;
    for (stage = 1; stage < CARRY_STAGES; stage = stage + 1) begin
      carry_reg[stage] <= carry_reg[stage-1];
    end
  end

  wire [CARRY_W-1:0] carry = carry_reg[CARRY_STAGES-1];
  wire clean = carry[CARRY_CLEAN];
  wire even_parity = carry[CARRY_EVEN];
  wire odd_parity = carry[CARRY_ODD];
  wire [POS_W-1:0] limit = carry[CARRY_LIMIT+:POS_W];
  wire [SIDE_W-1:0] side = carry[CARRY_SIDE+:SIDE_W];

  // locator and roots
  wire [GF_W-1:0] syn1;
  wire [GF_W-1:0] det;
  wire det_zero;
  wire lin_zero;
  wire [GF_W-1:0] cubic;
  wire [GF_W-1:0] scale;
  wire roots_ok;
  wire [2:0] found;
  wire [POS_W-1:0] pos0;
  wire [POS_W-1:0] pos1;
  wire [POS_W-1:0] pos2;

  kb_bch_locator u_locator (
      .clk       (clk),
      .s_syn1    (s_syndrome[SYN1_LSB+:GF_W]),
      .s_syn3    (s_syndrome[SYN3_LSB+:GF_W]),
      .s_syn5    (s_syndrome[SYN5_LSB+:GF_W]),
      .m_syn1    (syn1),
      .m_det     (det),
      .m_det_zero(det_zero),
      .m_lin_zero(lin_zero),
      .m_cubic   (cubic),
      .m_scale   (scale)
  );

  kb_bch_roots u_roots (
      .clk       (clk),
      .s_syn1    (syn1),
      .s_det     (det),
      .s_det_zero(det_zero),
      .s_lin_zero(lin_zero),
      .s_cubic   (cubic),
      .s_scale   (scale),
      .m_roots_ok(roots_ok),
      .m_found   (found),
      .m_pos0    (pos0),
      .m_pos1    (pos1),
      .m_pos2    (pos2)
  );

  // stage 7: checks
  wire [2:0] odd_position = {pos2[0], pos1[0], pos0[0]};
  wire found_even = ^(found & ~odd_position);
  wire found_odd = ^(found & odd_position);
  wire parity_ok = (found_even == even_parity) && (found_odd == odd_parity);

  wire [2:0] in_range = {
    (pos2 < limit) && ({1'b0, pos2} < POSITION_END),
    (pos1 < limit) && ({1'b0, pos1} < POSITION_END),
    (pos0 < limit) && ({1'b0, pos0} < POSITION_END)
  };
  wire range_ok = &(in_range | ~found);

  wire corrected = ~clean & roots_ok & parity_ok & range_ok;

  // sort, missing roots last
  wire [POS_W:0] key0 = {~found[0], pos0};
  wire [POS_W:0] key1 = {~found[1], pos1};
  wire [POS_W:0] key2 = {~found[2], pos2};
  wire first_before_second = key0 <= key1;
  wire first_before_third = key0 <= key2;
  wire second_before_third = key1 <= key2;

  wire [1:0] rank0 = {1'b0, ~first_before_second} + {1'b0, ~first_before_third};
  wire [1:0] rank1 = {1'b0, first_before_second} + {1'b0, ~second_before_third};
  wire [1:0] rank2 = {1'b0, first_before_third} + {1'b0, second_before_third};

  wire [POS_W-1:0] kept0 = pos0 & {POS_W{found[0] & corrected}};
  wire [POS_W-1:0] kept1 = pos1 & {POS_W{found[1] & corrected}};
  wire [POS_W-1:0] kept2 = pos2 & {POS_W{found[2] & corrected}};

  wire [POS_W-1:0] pos0_next = (kept0 & {POS_W{rank0 == 2'd0}})
                           | (kept1 & {POS_W{rank1 == 2'd0}})
                           | (kept2 & {POS_W{rank2 == 2'd0}});
  wire [POS_W-1:0] pos1_next = (kept0 & {POS_W{rank0 == 2'd1}})
                           | (kept1 & {POS_W{rank1 == 2'd1}})
                           | (kept2 & {POS_W{rank2 == 2'd1}});
  wire [POS_W-1:0] pos2_next = (kept0 & {POS_W{rank0 == 2'd2}})
                           | (kept1 & {POS_W{rank1 == 2'd2}})
                           | (kept2 & {POS_W{rank2 == 2'd2}});

  wire [1:0] found_count = {1'b0, found[0]} + {1'b0, found[1]} + {1'b0, found[2]};

  reg [1:0] status_next;

  always @(*) begin
    if (clean) begin
      status_next = STATUS_CLEAN;
    end else if (corrected) begin
      status_next = STATUS_CORRECTED;
    end else begin
      status_next = STATUS_REJECTED;
    end
  end

  wire [1:0] count_next = corrected ? found_count : 2'd0;

  // result registers
  reg [1:0] status_reg;
  reg [1:0] count_reg;
  reg [POS_W-1:0] pos0_reg;
  reg [POS_W-1:0] pos1_reg;
  reg [POS_W-1:0] pos2_reg;
  reg [SIDE_W-1:0] side_reg;

  always @(posedge clk) begin
    status_reg <= status_next;
    count_reg  <= count_next;
    pos0_reg   <= pos0_next;
    pos1_reg   <= pos1_next;
    pos2_reg   <= pos2_next;
    side_reg   <= side;
  end

  assign m_valid  = valid_reg[LATENCY-1];
  assign m_status = status_reg;
  assign m_count  = count_reg;
  assign m_pos0   = pos0_reg;
  assign m_pos1   = pos1_reg;
  assign m_pos2   = pos2_reg;
  assign m_side   = side_reg;

endmodule
