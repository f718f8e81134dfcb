`timescale 1ns / 1ps
`include "kb_defs.vh"

module tb_gl_reset;
  parameter CARRIERS = 2;
  parameter LANES = 4;
  parameter ROWS = 320;
  parameter INTERVAL = `KB_INTERVAL;
  parameter FLOOR = 5 * ROWS;
  localparam RESET_CYCLES = 32;
  localparam CHECK_CYCLES = 256;
  localparam [`KB_APB_ADDR_W-1:0] PARAM_ADDRESS = 12'h004;
  localparam [24:0] PARAM_VALUE = ROWS * 65536 + LANES * 256 + CARRIERS;

  reg clk;
  reg rst_n;
  reg psel;
  reg penable;
  reg [`KB_APB_ADDR_W-1:0] paddr;

  wire [CARRIERS*`KB_LINE_W-1:0] m_line_data;
  wire [CARRIERS-1:0] m_line_valid;
  wire [CARRIERS-1:0] s_axis_tready;
  wire [CARRIERS*`KB_CLIENT_W-1:0] m_axis_tdata;
  wire [CARRIERS-1:0] m_axis_tvalid;
  wire [CARRIERS-1:0] m_axis_tlast;
  wire [CARRIERS-1:0] m_axis_tuser;
  wire [`KB_APB_DATA_W-1:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;

  // every input is held at a known value, so an X at a control output comes from
  // state that reset leaves unknown, and the netlist has its size built in
`ifdef GL_NETLIST
  kb_top dut (
`else
  kb_top #(
      .CARRIERS(CARRIERS),
      .LANES   (LANES),
      .ROWS    (ROWS),
      .INTERVAL(INTERVAL),
      .FLOOR   (FLOOR)
  ) dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .s_line_data({CARRIERS * `KB_LINE_W{1'b0}}),
      .s_line_valid({CARRIERS{1'b0}}),
      .m_line_data(m_line_data),
      .m_line_valid(m_line_valid),
      .s_axis_tdata({CARRIERS * `KB_CLIENT_W{1'b0}}),
      .s_axis_tvalid({CARRIERS{1'b0}}),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready({CARRIERS{1'b1}}),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr(paddr),
      .s_apb_pwdata({`KB_APB_DATA_W{1'b0}}),
      .s_apb_pstrb({`KB_APB_DATA_W / 8{1'b0}}),
      .s_apb_pprot(3'b000),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

  wire [5*CARRIERS+2:0] control = {
    m_line_valid, s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, s_apb_pready,
    s_apb_pslverr, irq
  };

  integer cycle;
  integer errors;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // reset from X, then every control output is checked on each falling edge
  initial begin
    errors = 0;
    psel = 1'b0;
    penable = 1'b0;
    paddr = {`KB_APB_ADDR_W{1'b0}};
    rst_n = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) @(posedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10) begin
          $display("gl-reset: cycle %0d after reset, unknown control output", cycle);
          $display("  m_line_valid %b s_axis_tready %b m_axis_tvalid %b m_axis_tlast %b m_axis_tuser %b",
                   m_line_valid, s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser);
          $display("  pready %b pslverr %b irq %b", s_apb_pready, s_apb_pslverr, irq);
        end
      end
    end

    // the size of the design against that of the bench
    @(negedge clk);
    psel  = 1'b1;
    paddr = PARAM_ADDRESS;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (s_apb_prdata[24:0] !== PARAM_VALUE) begin
      errors = errors + 1;
      $display("gl-reset: PARAM %h, the bench expects %0d carriers, %0d lanes, %0d rows", s_apb_prdata,
               CARRIERS, LANES, ROWS);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    if (errors == 0) $display("gl-reset: pass, %0d cycles after reset", CHECK_CYCLES);
    else $display("gl-reset: fail, %0d errors", errors);
    $finish;
  end
endmodule
