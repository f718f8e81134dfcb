`include "kb_defs.vh"

module kb_bch_locator (
    input  wire                clk,
    input  wire [`KB_GF_W-1:0] s_syn1,
    input  wire [`KB_GF_W-1:0] s_syn3,
    input  wire [`KB_GF_W-1:0] s_syn5,
    output wire [`KB_GF_W-1:0] m_syn1,
    output wire [`KB_GF_W-1:0] m_det,
    output wire                m_det_zero,
    output wire                m_lin_zero,
    output wire [`KB_GF_W-1:0] m_cubic,
    output wire [`KB_GF_W-1:0] m_scale
);

  localparam GF_W = `KB_GF_W;

  // square root is the ninth power of the frobenius map
  localparam SQUARE_STEPS = 1;
  localparam FOURTH_STEPS = 2;
  localparam ROOT_STEPS = GF_W - 1;

  // With z = w + S1 the locator z^3 + S1 z^2 + sigma2 z + sigma3 becomes w^3 + (lin / det) w + det,
  // where det = S1^3 + S3 and lin = S1^5 + S5.

  // stage 1: det and lin
  wire [GF_W-1:0] syn1_square;
  wire [GF_W-1:0] syn1_fourth;
  wire [GF_W-1:0] syn1_cube;
  wire [GF_W-1:0] syn1_fifth;

  kb_bch_frobenius #(
      .STEPS(SQUARE_STEPS)
  ) u_syn1_square (
      .a    (s_syn1),
      .power(syn1_square)
  );

  kb_bch_frobenius #(
      .STEPS(FOURTH_STEPS)
  ) u_syn1_fourth (
      .a    (s_syn1),
      .power(syn1_fourth)
  );

  kb_gf_mul u_syn1_cube (
      .a      (syn1_square),
      .b      (s_syn1),
      .product(syn1_cube)
  );

  kb_gf_mul u_syn1_fifth (
      .a      (syn1_fourth),
      .b      (s_syn1),
      .product(syn1_fifth)
  );

  wire [GF_W-1:0] stage1_det_next = syn1_cube ^ s_syn3;
  wire [GF_W-1:0] stage1_lin_next = syn1_fifth ^ s_syn5;

  reg  [GF_W-1:0] stage1_syn1_reg;
  reg  [GF_W-1:0] stage1_det_reg;
  reg  [GF_W-1:0] stage1_lin_reg;

  always @(posedge clk) begin
    stage1_syn1_reg <= s_syn1;
    stage1_det_reg  <= stage1_det_next;
    stage1_lin_reg  <= stage1_lin_next;
  end

  // stage 2: inverses
  wire [GF_W-1:0] stage2_inv_det_next;
  wire [GF_W-1:0] stage2_inv_lin_next;

  kb_rom_inv u_inv_det (
      .addr(stage1_det_reg),
      .data(stage2_inv_det_next)
  );

  kb_rom_inv u_inv_lin (
      .addr(stage1_lin_reg),
      .data(stage2_inv_lin_next)
  );

  wire            stage2_det_zero_next = ~|stage1_det_reg;
  wire            stage2_lin_zero_next = ~|stage1_lin_reg;

  reg  [GF_W-1:0] stage2_syn1_reg;
  reg  [GF_W-1:0] stage2_det_reg;
  reg  [GF_W-1:0] stage2_lin_reg;
  reg  [GF_W-1:0] stage2_inv_det_reg;
  reg  [GF_W-1:0] stage2_inv_lin_reg;
  reg             stage2_det_zero_reg;
  reg             stage2_lin_zero_reg;

  always @(posedge clk) begin
    stage2_syn1_reg     <= stage1_syn1_reg;
    stage2_det_reg      <= stage1_det_reg;
    stage2_lin_reg      <= stage1_lin_reg;
    stage2_inv_det_reg  <= stage2_inv_det_next;
    stage2_inv_lin_reg  <= stage2_inv_lin_next;
    stage2_det_zero_reg <= stage2_det_zero_next;
    stage2_lin_zero_reg <= stage2_lin_zero_next;
  end

  // stage 3: cubic constant det^(5/2) / lin^(3/2) and scale (lin / det)^(1/2)
  wire [GF_W-1:0] det_square;
  wire [GF_W-1:0] det_ratio;
  wire [GF_W-1:0] det_square_ratio;
  wire [GF_W-1:0] det_ratio_root;
  wire [GF_W-1:0] lin_ratio;
  wire [GF_W-1:0] stage3_cubic_next;
  wire [GF_W-1:0] stage3_scale_next;

  kb_bch_frobenius #(
      .STEPS(SQUARE_STEPS)
  ) u_det_square (
      .a    (stage2_det_reg),
      .power(det_square)
  );

  kb_gf_mul u_det_ratio (
      .a      (stage2_det_reg),
      .b      (stage2_inv_lin_reg),
      .product(det_ratio)
  );

  kb_gf_mul u_det_square_ratio (
      .a      (det_square),
      .b      (stage2_inv_lin_reg),
      .product(det_square_ratio)
  );

  kb_bch_frobenius #(
      .STEPS(ROOT_STEPS)
  ) u_det_ratio_root (
      .a    (det_ratio),
      .power(det_ratio_root)
  );

  kb_gf_mul u_cubic (
      .a      (det_square_ratio),
      .b      (det_ratio_root),
      .product(stage3_cubic_next)
  );

  kb_gf_mul u_lin_ratio (
      .a      (stage2_lin_reg),
      .b      (stage2_inv_det_reg),
      .product(lin_ratio)
  );

  kb_bch_frobenius #(
      .STEPS(ROOT_STEPS)
  ) u_scale (
      .a    (lin_ratio),
      .power(stage3_scale_next)
  );

  reg [GF_W-1:0] stage3_syn1_reg;
  reg [GF_W-1:0] stage3_det_reg;
  reg            stage3_det_zero_reg;
  reg            stage3_lin_zero_reg;
  reg [GF_W-1:0] stage3_cubic_reg;
  reg [GF_W-1:0] stage3_scale_reg;

  always @(posedge clk) begin
    stage3_syn1_reg     <= stage2_syn1_reg;
    stage3_det_reg      <= stage2_det_reg;
    stage3_det_zero_reg <= stage2_det_zero_reg;
    stage3_lin_zero_reg <= stage2_lin_zero_reg;
    stage3_cubic_reg    <= stage3_cubic_next;
    stage3_scale_reg    <= stage3_scale_next;
  end

  assign m_syn1     = stage3_syn1_reg;
  assign m_det      = stage3_det_reg;
  assign m_det_zero = stage3_det_zero_reg;
  assign m_lin_zero = stage3_lin_zero_reg;
  assign m_cubic    = stage3_cubic_reg;
  assign m_scale    = stage3_scale_reg;

endmodule
