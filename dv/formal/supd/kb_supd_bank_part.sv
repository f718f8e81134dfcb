// One bank of kb_supd alone, with the properties of the apply stage, the judgment and kb_wmem
// that it rests on assumed. Every other input is free, and the reset is given in the first
// cycle and free later. The bank number is free and held, so the proof covers every bank.
module kb_supd_bank_part #(
    parameter WIDTH    = 40,
    parameter SOURCES  = 8,
    parameter BANK_W   = 2,
    parameter DEPTH    = 4,
    parameter DEPTH_W  = 2,
    parameter CREDITS  = 6,
    parameter CREDIT_W = 3,
    parameter KEY_W    = 4,
    parameter PROBE    = 1
) (
    input wire clk,
    input wire rst_in,
    input wire flush,

    input wire [        BANK_W-1:0] bank,
    input wire [       SOURCES-1:0] src_valid,
    input wire [SOURCES*BANK_W-1:0] src_bank,
    input wire [ SOURCES*WIDTH-1:0] src_data,
    input wire [       SOURCES-1:0] src_held,
    input wire                      credit_return,
    input wire [         KEY_W-1:0] probe_key
);

  localparam TAKEN_W = CREDIT_W + 1;
  localparam [TAKEN_W-1:0] CREDIT_COUNT = CREDITS;

  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire             rst_n = started_reg && rst_in;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;
  wire [DEPTH_W:0] room;
  wire [DEPTH_W:0] held;
  wire             pending;

  kb_supd_bank #(
      .WIDTH   (WIDTH),
      .SOURCES (SOURCES),
      .BANK_W  (BANK_W),
      .DEPTH   (DEPTH),
      .DEPTH_W (DEPTH_W),
      .CREDITS (CREDITS),
      .CREDIT_W(CREDIT_W),
      .KEY_W   (KEY_W),
      .PROBE   (PROBE)
  ) u_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .bank         (bank),
      .src_valid    (src_valid),
      .src_bank     (src_bank),
      .src_data     (src_data),
      .src_held     (src_held),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .credit_return(credit_return),
      .room         (room),
      .held         (held),
      .probe_key    (probe_key),
      .pending      (pending)
  );

  wire unused_outputs = ^{out_data, held, pending};

  reg [BANK_W-1:0] bank_reg;

  always @(posedge clk) begin
    bank_reg <= bank;
  end

  // kb_wmem: writes taken and not yet credited back
  reg [TAKEN_W-1:0] taken_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg <= {TAKEN_W{1'b0}};
    end else begin
      taken_reg <= taken_reg + {{(TAKEN_W - 1) {1'b0}}, out_valid}
          - {{(TAKEN_W - 1) {1'b0}}, credit_return};
    end
  end

  always @(*) begin
    if (started_reg) begin
      assume (bank == bank_reg);
    end

    // the apply stage offers a held write unless a flush comes (a_held_offered of the apply
    // task), and a_bank_room_kept is assumed as the carrier task proves it
    if (rst_n) begin
      assume (src_valid == (src_held & {SOURCES{!flush}}));
    end

    // kb_wmem returns a credit only for a write it holds or takes in the same cycle
    if (rst_n) begin
      assume (!credit_return || taken_reg != 0 || out_valid);
    end
  end

  // every credit of the bank is in its credit register or held by kb_wmem
  wire [TAKEN_W-1:0] credit = {1'b0, u_bank.credit_reg};

  always @(*) begin
    if (rst_n) begin
      a_credits_held : assert (taken_reg <= CREDIT_COUNT);
      a_credits_balanced : assert (credit + taken_reg == CREDIT_COUNT);
    end
  end

endmodule
