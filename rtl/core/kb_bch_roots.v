`include "kb_defs.vh"

module kb_bch_roots (
    input  wire                 clk,
    input  wire [ `KB_GF_W-1:0] s_syn1,
    input  wire [ `KB_GF_W-1:0] s_det,
    input  wire                 s_det_zero,
    input  wire                 s_lin_zero,
    input  wire [ `KB_GF_W-1:0] s_cubic,
    input  wire [ `KB_GF_W-1:0] s_scale,
    output wire                 m_roots_ok,
    output wire [          2:0] m_found,
    output wire [`KB_POS_W-1:0] m_pos0,
    output wire [`KB_POS_W-1:0] m_pos1,
    output wire [`KB_POS_W-1:0] m_pos2
);

  localparam GF_W = `KB_GF_W;
  localparam POS_W = `KB_POS_W;

  // table fields
  localparam PAIR_OK_BIT = 2 * GF_W;
  localparam CUBE_OK_BIT = GF_W;

  localparam [GF_W-1:0] ONE = 10'h001;

  // primitive cube root of unity alpha^341, so 1 + OMEGA = OMEGA^2
  localparam [GF_W-1:0] OMEGA = 10'h0ed;

  // stage 4: solve u^3 + u = cubic or w^3 = det
  wire [2*GF_W:0] pair_data;
  wire [  GF_W:0] cube_root_data;

  kb_rom_cubic_pair u_pair (
      .addr(s_cubic),
      .data(pair_data)
  );

  kb_rom_cube_root u_cube_root (
      .addr(s_det),
      .data(cube_root_data)
  );

  wire            syn1_zero = ~|s_syn1;

  // The third root is always base0 + base1 times the scale, because the roots of a
  // depressed cubic sum to zero. That holds for 1, OMEGA and OMEGA^2 as well.
  reg  [GF_W-1:0] stage4_scale_next;
  reg  [GF_W-1:0] stage4_base0_next;
  reg  [GF_W-1:0] stage4_base1_next;
  reg             stage4_roots_ok_next;

  always @(*) begin
    if (s_lin_zero) begin
      stage4_scale_next    = cube_root_data[GF_W-1:0];
      stage4_base0_next    = ONE;
      stage4_base1_next    = OMEGA;
      stage4_roots_ok_next = cube_root_data[CUBE_OK_BIT];
    end else begin
      stage4_scale_next    = s_scale;
      stage4_base0_next    = pair_data[GF_W-1:0];
      stage4_base1_next    = pair_data[2*GF_W-1:GF_W];
      stage4_roots_ok_next = pair_data[PAIR_OK_BIT];
    end

    // single error
    if (s_det_zero) begin
      stage4_roots_ok_next = s_lin_zero & ~syn1_zero;
    end
  end

  reg [GF_W-1:0] stage4_syn1_reg;
  reg            stage4_det_zero_reg;
  reg [GF_W-1:0] stage4_scale_reg;
  reg [GF_W-1:0] stage4_base0_reg;
  reg [GF_W-1:0] stage4_base1_reg;
  reg            stage4_roots_ok_reg;

  always @(posedge clk) begin
    stage4_syn1_reg     <= s_syn1;
    stage4_det_zero_reg <= s_det_zero;
    stage4_scale_reg    <= stage4_scale_next;
    stage4_base0_reg    <= stage4_base0_next;
    stage4_base1_reg    <= stage4_base1_next;
    stage4_roots_ok_reg <= stage4_roots_ok_next;
  end

  // stage 5: locator roots z = scale base + S1
  wire [GF_W-1:0] shift0;
  wire [GF_W-1:0] shift1;

  kb_gf_mul u_shift0 (
      .a      (stage4_scale_reg),
      .b      (stage4_base0_reg),
      .product(shift0)
  );

  kb_gf_mul u_shift1 (
      .a      (stage4_scale_reg),
      .b      (stage4_base1_reg),
      .product(shift1)
  );

  reg [GF_W-1:0] stage5_root0_next;
  reg [GF_W-1:0] stage5_root1_next;
  reg [GF_W-1:0] stage5_root2_next;

  always @(*) begin
    if (stage4_det_zero_reg) begin
      stage5_root0_next = stage4_syn1_reg;
      stage5_root1_next = {GF_W{1'b0}};
      stage5_root2_next = {GF_W{1'b0}};
    end else begin
      stage5_root0_next = shift0 ^ stage4_syn1_reg;
      stage5_root1_next = shift1 ^ stage4_syn1_reg;
      stage5_root2_next = shift0 ^ shift1 ^ stage4_syn1_reg;
    end
  end

  reg [GF_W-1:0] stage5_root0_reg;
  reg [GF_W-1:0] stage5_root1_reg;
  reg [GF_W-1:0] stage5_root2_reg;
  reg            stage5_roots_ok_reg;

  always @(posedge clk) begin
    stage5_root0_reg    <= stage5_root0_next;
    stage5_root1_reg    <= stage5_root1_next;
    stage5_root2_reg    <= stage5_root2_next;
    stage5_roots_ok_reg <= stage4_roots_ok_reg;
  end

  // stage 6: positions; a zero root is the spare root of a two-error locator
  wire [POS_W-1:0] stage6_pos0_next;
  wire [POS_W-1:0] stage6_pos1_next;
  wire [POS_W-1:0] stage6_pos2_next;

  kb_rom_log u_log0 (
      .addr(stage5_root0_reg),
      .data(stage6_pos0_next)
  );

  kb_rom_log u_log1 (
      .addr(stage5_root1_reg),
      .data(stage6_pos1_next)
  );

  kb_rom_log u_log2 (
      .addr(stage5_root2_reg),
      .data(stage6_pos2_next)
  );

  wire [      2:0] stage6_found_next = {|stage5_root2_reg, |stage5_root1_reg, |stage5_root0_reg};

  reg  [POS_W-1:0] stage6_pos0_reg;
  reg  [POS_W-1:0] stage6_pos1_reg;
  reg  [POS_W-1:0] stage6_pos2_reg;
  reg  [      2:0] stage6_found_reg;
  reg              stage6_roots_ok_reg;

  always @(posedge clk) begin
    stage6_pos0_reg     <= stage6_pos0_next;
    stage6_pos1_reg     <= stage6_pos1_next;
    stage6_pos2_reg     <= stage6_pos2_next;
    stage6_found_reg    <= stage6_found_next;
    stage6_roots_ok_reg <= stage5_roots_ok_reg;
  end

  assign m_roots_ok = stage6_roots_ok_reg;
  assign m_found    = stage6_found_reg;
  assign m_pos0     = stage6_pos0_reg;
  assign m_pos1     = stage6_pos1_reg;
  assign m_pos2     = stage6_pos2_reg;

endmodule
