`include "kb_defs.vh"

module kb_gf_mul (
    input  wire [`KB_GF_W-1:0] a,
    input  wire [`KB_GF_W-1:0] b,
    output reg  [`KB_GF_W-1:0] product
);

  localparam GF_W = `KB_GF_W;
  localparam WIDE_W = 2 * GF_W - 1;
  localparam FOLD_W = GF_W - 1;

  // x^10 + x^3 + 1
  localparam [GF_W:0] POLY = 11'h409;

  // row k holds alpha^(GF_W + k)
  function [FOLD_W*GF_W-1:0] fold_rows;
    input integer count;
    integer k;
    reg [GF_W:0] value;
    begin
      fold_rows = {(FOLD_W * GF_W) {1'b0}};
      value = {1'b1, {GF_W{1'b0}}};
      for (k = 0; k < count; k = k + 1) begin
        if (value[GF_W]) begin
          value = value ^ POLY;
        end
        fold_rows[k*GF_W+:GF_W] = value[GF_W-1:0];
        value = value << 1;
      end
    end
  endfunction

  localparam [FOLD_W*GF_W-1:0] FOLD = fold_rows(FOLD_W);

  reg     [WIDE_W-1:0] wide;
  integer              i;

  always @(*) begin
    wide = {WIDE_W{1'b0}};
    for (i = 0; i < GF_W; i = i + 1) begin
      wide = wide ^ ({{FOLD_W{1'b0}}, a & {GF_W{b[i]}}} << i);
    end

    product = wide[GF_W-1:0];
    for (i = 0; i < FOLD_W; i = i + 1) begin
      product = product ^ (FOLD[i*GF_W+:GF_W] & {GF_W{wide[GF_W+i]}});
    end
  end

endmodule
