`include "kb_defs.vh"

// the flip budget of kb_supd alone at two carriers, every input free, reset in the first cycle
// and free later
module kb_supd_flip_part #(
    parameter CARRIERS  = `KB_PROOF_CARRIERS,
    parameter CARRIER_W = 1,
    parameter FLIP_W    = 3
) (
    input wire clk,
    input wire rst_in,

    input wire [       CARRIERS-1:0] flush,
    input wire [CARRIERS*FLIP_W-1:0] spend,
    input wire [       CARRIERS-1:0] held,
    input wire [       CARRIERS-1:0] waiting
);

  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire                       rst_n = started_reg && rst_in;
  wire [CARRIERS*FLIP_W-1:0] credit;

  kb_supd_flip #(
      .CARRIERS (CARRIERS),
      .CARRIER_W(CARRIER_W),
      .FLIP_W   (FLIP_W)
  ) u_flip (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .spend  (spend),
      .held   (held),
      .waiting(waiting),
      .credit (credit)
  );

  wire unused_outputs = ^credit;

endmodule

// the checker that kb_supd_carrier_chk.sv binds in simulation
bind kb_supd_flip kb_supd_flip_chk #(
    .CARRIERS(CARRIERS),
    .FLIP_W  (FLIP_W)
) u_kb_supd_flip_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .credit(credit)
);
