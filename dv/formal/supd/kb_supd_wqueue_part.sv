// one write queue of kb_supd alone, every input free, reset in the first cycle and free later
module kb_supd_wqueue_part #(
    parameter WIDTH   = 40,
    parameter DEPTH   = 4,
    parameter PTR_W   = 2,
    parameter SOURCES = 8,
    parameter KEY_W   = 4
) (
    input wire clk,
    input wire rst_in,
    input wire clear,

    input wire [      SOURCES-1:0] push_valid,
    input wire [SOURCES*WIDTH-1:0] push_data,
    input wire [        KEY_W-1:0] probe_key
);

  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire             rst_n = started_reg && rst_in;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;
  wire [  PTR_W:0] used;
  wire             probe_hit;

  kb_supd_wqueue #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .PTR_W  (PTR_W),
      .SOURCES(SOURCES),
      .KEY_W  (KEY_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(push_valid),
      .push_data (push_data),
      .out_valid (out_valid),
      .out_data  (out_data),
      .used      (used),
      .probe_key (probe_key),
      .probe_hit (probe_hit)
  );

  wire unused_outputs = ^{out_valid, out_data, used, probe_hit};

endmodule
