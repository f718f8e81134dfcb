`timescale 1ns / 1ps
`include "kb_defs.vh"

module tb_gl_loop;
  parameter CARRIERS = 2;
  parameter LANES = 4;
  parameter ROWS = 320;
  parameter INTERVAL = `KB_INTERVAL;
  parameter FLOOR = 5 * ROWS;
  parameter BLOCKS = 2;
  parameter LOOPED = CARRIERS;
  parameter MAX_CYCLES = (16 + BLOCKS) * `KB_PACE_LONG;
  parameter STOP_ERRORS = 3;

  localparam LINE_W = `KB_LINE_W;
  localparam CLIENT_W = `KB_CLIENT_W;
  localparam ADDR_W = `KB_APB_ADDR_W;
  localparam DATA_W = `KB_APB_DATA_W;
  localparam RESET_CYCLES = 8;
  localparam K_OUT = 10;
  localparam LATENCY = `KB_DELAY + `KB_RETIRE_NUM * first_word_row(ROWS) / `KB_RETIRE_DEN + K_OUT;
  localparam [24:0] PARAM_VALUE = ROWS * 65536 + LANES * 256 + CARRIERS;

  // registers
  localparam [ADDR_W-1:0] REG_PARAM = 12'h004;
  localparam [ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam REG_CARRIER = 12'h100;
  localparam RX_CFG = 12'h00;
  localparam TX_CFG = 12'h04;
  localparam CORR_ONES = 12'h20;
  localparam CORR_ZEROS = 12'h24;
  localparam NONZERO = 12'h2C;
  localparam BLOCKS_DELIVERED = 12'h3C;
  localparam PRIMING = 12'h40;
  localparam CLIENT_DROP = 12'h44;
  localparam TX_UNDERRUN = 12'h48;
  localparam LOCK_LOSS = 12'h50;

  // row that holds the last bit of the first client word of a block
  function integer first_word_row;
    input integer rows;
    integer bits;
    begin
      first_word_row = 0;
      bits = rows - `KB_PARITY - `KB_OVERHEAD;
      while (bits < CLIENT_W) begin
        first_word_row = first_word_row + 1;
        bits = bits + rows - `KB_PARITY;
      end
    end
  endfunction

  reg clk;
  reg rst_n;
  reg [31:0] cycle;

  wire [CARRIERS*LINE_W-1:0] m_line_data;
  wire [CARRIERS-1:0] m_line_valid;
  wire [CARRIERS*LINE_W-1:0] s_line_data;
  wire [CARRIERS-1:0] s_line_valid;
  wire [CARRIERS*CLIENT_W-1:0] s_axis_tdata;
  wire [CARRIERS-1:0] s_axis_tvalid;
  wire [CARRIERS-1:0] s_axis_tready;
  wire [CARRIERS*CLIENT_W-1:0] m_axis_tdata;
  wire [CARRIERS-1:0] m_axis_tvalid;
  wire [CARRIERS-1:0] m_axis_tlast;
  wire [CARRIERS-1:0] m_axis_tuser;

  reg psel;
  reg penable;
  reg pwrite;
  reg [ADDR_W-1:0] paddr;
  reg [DATA_W-1:0] pwdata;
  wire [DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  wire [CARRIERS-1:0] done;
  wire [CARRIERS*32-1:0] carrier_errors;
  wire [CARRIERS*32-1:0] delivered;
  wire [CARRIERS*32-1:0] injected;
  wire [CARRIERS*32-1:0] following;

  // the netlist has its size built in, and PARAM is read to check it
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
      .s_line_data(s_line_data),
      .s_line_valid(s_line_valid),
      .m_line_data(m_line_data),
      .m_line_valid(m_line_valid),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready({CARRIERS{1'b1}}),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb({DATA_W / 8{1'b1}}),
      .s_apb_pprot(3'b000),
      .s_apb_prdata(prdata),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .irq(irq)
  );

  genvar c;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
      tb_gl_carrier #(
          .CARRIER(c),
          .ROWS   (ROWS),
          .BLOCKS (BLOCKS),
          .LATENCY(LATENCY)
      ) u_carrier (
          .clk(clk),
          .cycle(cycle),
          .m_line_data(m_line_data[c*LINE_W+:LINE_W]),
          .m_line_valid(m_line_valid[c]),
          .s_line_data(s_line_data[c*LINE_W+:LINE_W]),
          .s_line_valid(s_line_valid[c]),
          .s_axis_tdata(s_axis_tdata[c*CLIENT_W+:CLIENT_W]),
          .s_axis_tvalid(s_axis_tvalid[c]),
          .s_axis_tready(s_axis_tready[c]),
          .m_axis_tdata(m_axis_tdata[c*CLIENT_W+:CLIENT_W]),
          .m_axis_tvalid(m_axis_tvalid[c]),
          .m_axis_tlast(m_axis_tlast[c]),
          .m_axis_tuser(m_axis_tuser[c]),
          .done(done[c]),
          .errors(carrier_errors[c*32+:32]),
          .delivered(delivered[c*32+:32]),
          .injected(injected[c*32+:32]),
          .following(following[c*32+:32])
      );
    end
  endgenerate

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // cycle n runs from rising edge n to rising edge n + 1
  always @(posedge clk) cycle <= (cycle === 32'bx) ? 32'd0 : cycle + 1;

  integer errors;
  integer unknown;
  reg [DATA_W-1:0] value;

  task fail;
    input [8*96-1:0] message;
    begin
      errors = errors + 1;
      $display("gl-loop: cycle %0d: %0s", cycle, message);
    end
  endtask

  task apb_write;
    input [ADDR_W-1:0] address;
    input [DATA_W-1:0] data;
    begin
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = address;
      pwdata = data;
      @(negedge clk);
      penable = 1'b1;
      #1;
      if (pready !== 1'b1 || pslverr !== 1'b0) fail("APB write not completed");
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task apb_read;
    input [ADDR_W-1:0] address;
    output [DATA_W-1:0] data;
    begin
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = address;
      @(negedge clk);
      penable = 1'b1;
      #1;
      if (pready !== 1'b1 || pslverr !== 1'b0) fail("APB read not completed");
      data = prdata;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task expect_counter;
    input integer carrier;
    input [ADDR_W-1:0] offset;
    input [DATA_W-1:0] expected;
    input [8*16-1:0] name;
    begin
      apb_read(REG_CARRIER * (carrier + 1) + offset, value);
      $display("gl-loop: carrier %0d %0s %0d", carrier, name, value);
      if (value !== expected) begin
        errors = errors + 1;
        $display("gl-loop: carrier %0d %0s expected %0d", carrier, name, expected);
      end
    end
  endtask

  // every control output stays known from the first cycle after reset, and a line every
  // 1,000 cycles shows the progress of a long netlist run
  always @(negedge clk) begin
    if (cycle % 1000 == 0 && cycle > 0) begin
      $display("gl-loop: cycle %0d", cycle);
      $fflush;
    end
    if (rst_n === 1'b1) begin
      #1;
      if (^{m_line_valid, s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, pready, pslverr, irq} === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 10) $display("gl-loop: cycle %0d: unknown control output", cycle);
      end
    end
  end

  integer carrier;
  integer failures;
  reg [CARRIERS-1:0] checked;
  reg [DATA_W-1:0] ones;
  reg [DATA_W-1:0] zeros;

  initial begin
    errors = 0;
    unknown = 0;
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) checked[carrier] = carrier >= LOOPED;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = {ADDR_W{1'b0}};
    pwdata = {DATA_W{1'b0}};
    if (LOOPED < 1 || LOOPED > CARRIERS) fail("LOOPED must name 1 to CARRIERS carriers");

    // the checkers that reject other sizes are not bound here, and such a size never locks
    if (ROWS < 320 || (ROWS * (ROWS - `KB_PARITY) - `KB_OVERHEAD) % CLIENT_W != 0) begin
      $display("gl-loop: %0d rows, the bench needs 320 or more and whole client words per block", ROWS);
      $display("gl-loop: fail, 1 errors");
      $finish;
    end

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    apb_read(REG_PARAM, value);
    if (value[24:0] !== PARAM_VALUE) begin
      $display("gl-loop: PARAM %h, the bench expects %0d carriers, %0d lanes, %0d rows", value, CARRIERS,
               LANES, ROWS);
      errors = errors + 1;
    end

    // both directions of the looped carriers, skipping on, and the others left disabled
    for (carrier = 0; carrier < LOOPED; carrier = carrier + 1) begin
      apb_write(REG_CARRIER * (carrier + 1) + RX_CFG, 32'd1);
      apb_write(REG_CARRIER * (carrier + 1) + TX_CFG, 32'd1);
    end

    // counters of each carrier from a snapshot taken once it has delivered its blocks,
    // before the next block retires
    failures = 0;
    while (checked != {CARRIERS{1'b1}} && cycle < MAX_CYCLES && failures < STOP_ERRORS) begin
      @(negedge clk);
      failures = 0;
      for (carrier = 0; carrier < LOOPED; carrier = carrier + 1)
        failures = failures + carrier_errors[carrier*32+:32];
      for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
        if (done[carrier] && !checked[carrier]) begin
          checked[carrier] = 1'b1;
          apb_write(REG_CTRL, 32'd1);
          expect_counter(carrier, BLOCKS_DELIVERED, delivered[carrier*32+:32], "BLOCKS");
          expect_counter(carrier, PRIMING, `KB_PRIMING_BLOCKS, "PRIMING");

          // The first rows of the next block can retire before the snapshot, at full size
          // 8 cycles after the last word, so their corrections may be counted as well.
          apb_read(REG_CARRIER * (carrier + 1) + CORR_ONES, ones);
          apb_read(REG_CARRIER * (carrier + 1) + CORR_ZEROS, zeros);
          $display("gl-loop: carrier %0d CORR_ONES %0d CORR_ZEROS %0d, %0d errors in the delivered blocks, %0d in the next",
                   carrier, ones, zeros, injected[carrier*32+:32], following[carrier*32+:32]);
          if (ones + zeros < injected[carrier*32+:32] ||
              ones + zeros > injected[carrier*32+:32] + following[carrier*32+:32]) begin
            errors = errors + 1;
            $display("gl-loop: carrier %0d corrected bits outside that range", carrier);
          end
          expect_counter(carrier, NONZERO, 0, "NONZERO");
          expect_counter(carrier, CLIENT_DROP, 0, "CLIENT_DROP");
          expect_counter(carrier, TX_UNDERRUN, 0, "TX_UNDERRUN");
          expect_counter(carrier, LOCK_LOSS, 0, "LOCK_LOSS");
        end
      end
    end

    for (carrier = 0; carrier < LOOPED; carrier = carrier + 1) begin
      errors = errors + carrier_errors[carrier*32+:32];
      $display("gl-loop: carrier %0d delivered %0d blocks, %0d check failures", carrier,
               delivered[carrier*32+:32], carrier_errors[carrier*32+:32]);
    end
    if (failures >= STOP_ERRORS) fail("stopped after the check failures above");
    else if (checked != {CARRIERS{1'b1}}) fail("watchdog: not every carrier delivered its blocks");
    errors = errors + unknown;
    if (errors == 0) $display("gl-loop: pass, %0d blocks on each of %0d carriers in %0d cycles", BLOCKS, LOOPED, cycle);
    else $display("gl-loop: fail, %0d errors", errors);
    $finish;
  end
endmodule
