`include "kb_defs.vh"

module kb_tx_tb #(
    parameter ROWS = `KB_ROWS
) (
    input wire clk,
    input wire rst_n,
    input wire tx_enable,

    input  wire [`KB_CLIENT_W-1:0] s_axis_tdata,
    input  wire                    s_axis_tvalid,
    output wire                    s_axis_tready,

    output wire [`KB_LINE_W-1:0] m_line_data,
    output wire                  m_line_valid,

    output wire tx_block_start,
    output wire tx_running,
    output wire tx_underrun,
    output wire tx_justify,

    // rows and block starts straight into the encoder
    input  wire                       direct,
    input  wire                       direct_block_start,
    input  wire                       direct_info_valid,
    input  wire [ROWS-`KB_PARITY-1:0] direct_info_data,
    input  wire [      `KB_ROW_W-1:0] direct_info_row,
    output wire                       direct_info_credit,

    // probe for the pop-to-line bound
    output wire fifo_pop
);

  localparam CREDITS = 7;

  wire                       frame_valid;
  wire [ROWS-`KB_PARITY-1:0] frame_data;
  wire [      `KB_ROW_W-1:0] frame_row;
  wire                       frame_start;
  wire                       info_credit;

  wire                       info_valid = direct ? direct_info_valid : frame_valid;
  wire [ROWS-`KB_PARITY-1:0] info_data = direct ? direct_info_data : frame_data;
  wire [      `KB_ROW_W-1:0] info_row = direct ? direct_info_row : frame_row;
  wire                       block_start = direct ? direct_block_start : frame_start;

  kb_txfrm #(
      .ROWS   (ROWS),
      .CREDITS(CREDITS)
  ) u_txfrm (
      .clk           (clk),
      .rst_n         (rst_n),
      .tx_enable     (tx_enable && !direct),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .info_valid    (frame_valid),
      .info_data     (frame_data),
      .info_row      (frame_row),
      .info_credit   (info_credit && !direct),
      .tx_block_start(frame_start),
      .tx_running    (tx_running),
      .tx_underrun   (tx_underrun),
      .tx_justify    (tx_justify)
  );

  kb_enc #(
      .ROWS   (ROWS),
      .CREDITS(CREDITS)
  ) u_enc (
      .clk           (clk),
      .rst_n         (rst_n),
      .tx_enable     (tx_enable),
      .tx_block_start(block_start),
      .info_valid    (info_valid),
      .info_data     (info_data),
      .info_row      (info_row),
      .info_credit   (info_credit),
      .m_line_data   (m_line_data),
      .m_line_valid  (m_line_valid)
  );

  assign tx_block_start = frame_start;
  assign direct_info_credit = info_credit;
  assign fifo_pop = u_txfrm.fifo_pop;

endmodule
