`include "kb_defs.vh"

module kb_bch_frobenius #(
    parameter STEPS = 1
) (
    input  wire [`KB_GF_W-1:0] a,
    output reg  [`KB_GF_W-1:0] power
);

  localparam GF_W = `KB_GF_W;

  // x^10 + x^3 + 1
  localparam [GF_W:0] POLY = 11'h409;

  function [GF_W-1:0] times_alpha;
    input [GF_W-1:0] value;
    reg [GF_W:0] shifted;
    begin
      shifted = {value, 1'b0};
      if (shifted[GF_W]) begin
        shifted = shifted ^ POLY;
      end
      times_alpha = shifted[GF_W-1:0];
    end
  endfunction

  function [GF_W-1:0] square;
    input [GF_W-1:0] value;
    integer b;
    reg [GF_W-1:0] term;
    begin
      square = {GF_W{1'b0}};
      term   = {{(GF_W - 1) {1'b0}}, 1'b1};
      for (b = 0; b < GF_W; b = b + 1) begin
        if (value[b]) begin
          square = square ^ term;
        end
        term = times_alpha(times_alpha(term));
      end
    end
  endfunction

  // column i holds alpha^(i 2^STEPS)
  function [GF_W*GF_W-1:0] columns;
    input integer steps;
    integer i;
    integer s;
    reg [GF_W-1:0] basis;
    reg [GF_W-1:0] value;
    begin
      columns = {(GF_W * GF_W) {1'b0}};
      basis   = {{(GF_W - 1) {1'b0}}, 1'b1};
      for (i = 0; i < GF_W; i = i + 1) begin
        value = basis;
        for (s = 0; s < steps; s = s + 1) begin
          value = square(value);
        end
        columns[i*GF_W+:GF_W] = value;
        basis = times_alpha(basis);
      end
    end
  endfunction

  localparam [GF_W*GF_W-1:0] MATRIX = columns(STEPS);

  integer i;

  always @(*) begin
    power = {GF_W{1'b0}};
    for (i = 0; i < GF_W; i = i + 1) begin
      power = power ^ (MATRIX[i*GF_W+:GF_W] & {GF_W{a[i]}});
    end
  end

endmodule
