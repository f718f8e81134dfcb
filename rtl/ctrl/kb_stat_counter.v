module kb_stat_counter #(
    parameter WIDTH = 32,
    parameter INC_W = 1,
    parameter LOW_W = WIDTH
) (
    input wire clk,
    input wire rst_n,

    input wire             snap,
    input wire             snap_clear,
    input wire [INC_W-1:0] increment,

    output wire [WIDTH-1:0] value
);

  wire [WIDTH-1:0] live_next;
  reg  [WIDTH-1:0] snapshot_reg;

  generate
    if (LOW_W < WIDTH) begin : g_split
      localparam HIGH_W = WIDTH - LOW_W;
      localparam [HIGH_W-1:0] HIGH_ONE = 1;

      // the high half keeps its own successor in a register, so the low carry
      // only selects between two ready values and no add spans the full width
      reg  [ LOW_W-1:0] low_reg;
      reg  [HIGH_W-1:0] high_reg;
      reg  [HIGH_W-1:0] high_plus_reg;

      reg  [   LOW_W:0] increment_low;

      always @(*) begin
        increment_low = {(LOW_W + 1) {1'b0}};
        increment_low[INC_W-1:0] = increment;
      end

      wire [   LOW_W:0] low_sum = {1'b0, low_reg} + increment_low;
      wire              carry = low_sum[LOW_W];
      wire [HIGH_W-1:0] high_next = carry ? high_plus_reg : high_reg;
      wire [HIGH_W-1:0] high_plus_next = carry ? high_plus_reg + 1'b1 : high_plus_reg;

      assign live_next = {high_next, low_sum[LOW_W-1:0]};

      always @(posedge clk) begin
        if (!rst_n) begin
          low_reg       <= {LOW_W{1'b0}};
          high_reg      <= {HIGH_W{1'b0}};
          high_plus_reg <= HIGH_ONE;
        end else if (snap && snap_clear) begin
          low_reg       <= {LOW_W{1'b0}};
          high_reg      <= {HIGH_W{1'b0}};
          high_plus_reg <= HIGH_ONE;
        end else begin
          low_reg       <= low_sum[LOW_W-1:0];
          high_reg      <= high_next;
          high_plus_reg <= high_plus_next;
        end
      end
    end else begin : g_single
      reg [WIDTH-1:0] live_reg;
      reg [WIDTH-1:0] increment_wide;

      always @(*) begin
        increment_wide = {WIDTH{1'b0}};
        increment_wide[INC_W-1:0] = increment;
      end

      assign live_next = live_reg + increment_wide;

      always @(posedge clk) begin
        if (!rst_n) begin
          live_reg <= {WIDTH{1'b0}};
        end else if (snap && snap_clear) begin
          live_reg <= {WIDTH{1'b0}};
        end else begin
          live_reg <= live_next;
        end
      end
    end
  endgenerate

  // the snapshot includes the increment of its own cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      snapshot_reg <= {WIDTH{1'b0}};
    end else if (snap) begin
      snapshot_reg <= live_next;
    end
  end

  assign value = snapshot_reg;

endmodule
