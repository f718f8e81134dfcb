`timescale 1ns / 1ps
`include "kb_defs.vh"

module tb_gl_carrier #(
    parameter CARRIER    = 0,
    parameter ROWS       = 320,
    parameter BLOCKS     = 2,
    parameter LATENCY    = `KB_DELAY + 10,
    parameter MAX_BLOCKS = 64
) (
    input wire clk,
    input wire [31:0] cycle,

    // line loop
    input  wire [`KB_LINE_W-1:0] m_line_data,
    input  wire                  m_line_valid,
    output reg  [`KB_LINE_W-1:0] s_line_data,
    output reg                   s_line_valid,

    // client source
    output reg  [`KB_CLIENT_W-1:0] s_axis_tdata,
    output reg                     s_axis_tvalid,
    input  wire                    s_axis_tready,

    // client sink
    input wire [`KB_CLIENT_W-1:0] m_axis_tdata,
    input wire                    m_axis_tvalid,
    input wire                    m_axis_tlast,
    input wire                    m_axis_tuser,

    output reg        done,
    output reg [31:0] errors,
    output reg [31:0] delivered,
    output reg [31:0] injected,
    output reg [31:0] following
);

  localparam LINE_W = `KB_LINE_W;
  localparam CLIENT_W = `KB_CLIENT_W;
  localparam BLOCK_BITS = ROWS * ROWS;
  localparam BLOCK_WORDS = (ROWS * (ROWS - `KB_PARITY) - `KB_OVERHEAD) / CLIENT_W;
  localparam JUSTIFY_BIT = `KB_MARKER_W + 16;
  localparam ROW_STRIDE = coprime_stride(ROWS);
  localparam BLOCK_STRIDE = 11 + 2 * CARRIER;
  localparam MAX_ERRORS_SHOWN = 10;

  // the first stride from 7 up that shares no factor with the rows
  function integer coprime_stride;
    input integer rows;
    integer a;
    integer b;
    integer t;
    begin
      coprime_stride = 7;
      a = 0;
      while (a != 1) begin
        a = rows;
        b = coprime_stride;
        while (b != 0) begin
          t = a % b;
          a = b;
          b = t;
        end
        if (a != 1) coprime_stride = coprime_stride + 2;
      end
    end
  endfunction

  // client word n of this carrier; bits 31:0 hold n so that the first delivered word
  // can be placed in the sent stream
  function [CLIENT_W-1:0] client_word;
    input [31:0] index;
    integer lane;
    reg [31:0] value;
    begin
      client_word[31:0] = index;
      for (lane = 1; lane < CLIENT_W / 32; lane = lane + 1) begin
        value = (index + 32'h1000 * CARRIER) * 32'h9E3779B1 + lane * 32'h85EBCA77;
        client_word[lane*32+:32] = value ^ (value >> 15) ^ (lane << 24);
      end
    end
  endfunction

  // The error of row r of block k sits in column (s r + 11 k + 2 CARRIER + 5) mod ROWS,
  // with s coprime to ROWS a permutation of the columns, so no codeword of a set holds more than one error in
  // each half. Row 0 keeps its marker and header clean, because the lock and the
  // justification read them before decoding.
  function integer error_column;
    input integer block;
    input integer row;
    begin
      error_column = (ROW_STRIDE * row + BLOCK_STRIDE * block + 5) % ROWS;
      if (row == 0 && error_column < `KB_OVERHEAD) error_column = -1;
    end
  endfunction

  // transmit block k as the bench sees it on the line
  integer                block_cycle   [0:MAX_BLOCKS-1];
  integer                block_first   [  0:MAX_BLOCKS];
  integer                block_words   [0:MAX_BLOCKS-1];
  integer                block_errors  [0:MAX_BLOCKS-1];
  integer                line_words;
  integer                blocks_seen;

  // client source and sink state
  integer                sent;
  reg                    taken;
  integer                expected;
  integer                current;
  integer                word_in_block;
  integer                first_cycle;
  reg                    started;

  integer                first_bit;
  integer                block;
  integer                row;
  integer                column;
  integer                position;
  integer                search;
  integer                justify_bit;
  integer                justify_block;
  integer                marker_end;
  integer                marker_block;
  reg     [  LINE_W-1:0] word;
  reg     [  LINE_W-1:0] previous;
  reg     [2*LINE_W-1:0] window;

  task report;
    input [8*96-1:0] message;
    begin
      errors = errors + 1;
      if (errors <= MAX_ERRORS_SHOWN)
        $display("gl-loop: carrier %0d cycle %0d: %0s", CARRIER, cycle, message);
    end
  endtask

  initial begin
    s_line_data = {LINE_W{1'b0}};
    s_line_valid = 1'b0;
    s_axis_tdata = client_word(0);
    s_axis_tvalid = 1'b0;
    done = 1'b0;
    errors = 0;
    delivered = 0;
    injected = 0;
    following = 0;
    line_words = 0;
    blocks_seen = 0;
    block_first[0] = 0;
    sent = 0;
    taken = 1'b0;
    started = 1'b0;
    expected = 0;
    current = 0;
    word_in_block = 0;
    justify_bit = -1;
    justify_block = 0;
    marker_end = -1;
    marker_block = 0;
    previous = {LINE_W{1'b0}};
    for (block = 0; block < MAX_BLOCKS; block = block + 1) block_errors[block] = 0;
  end

  // inputs change at the falling edge, and outputs are sampled 1 ns later
  always @(negedge clk) begin
    if (taken) sent = sent + 1;
    s_axis_tdata = client_word(sent);
    s_axis_tvalid = 1'b1;

    // line loop with the errors of each row that this word holds
    word = m_line_data;
    if (m_line_valid) begin
      first_bit = line_words * LINE_W;

      // a block starts in this word, and its header may end in the next
      block = (first_bit + LINE_W - 1) / BLOCK_BITS;
      if (block * BLOCK_BITS >= first_bit && block < MAX_BLOCKS) begin
        block_cycle[block] = cycle;
        justify_bit = block * BLOCK_BITS + JUSTIFY_BIT;
        justify_block = block;
        marker_end = block * BLOCK_BITS + `KB_MARKER_W - 1;
        marker_block = block;
      end

      // the transmitter must place every marker exactly one block after the previous one
      if (marker_end >= first_bit && marker_end < first_bit + LINE_W) begin
        window = {m_line_data, previous};
        if (window[marker_end-first_bit+LINE_W-`KB_MARKER_W+1+:`KB_MARKER_W] !== `KB_MARKER) begin
          report("no marker on the line where the transmit block starts");
          if (errors <= MAX_ERRORS_SHOWN)
            $display(
                "  transmit block %0d, stream bit %0d", marker_block, marker_block * BLOCK_BITS
            );
        end
      end
      previous = m_line_data;
      if (justify_bit >= first_bit && justify_bit < first_bit + LINE_W) begin
        block_words[justify_block] = BLOCK_WORDS - m_line_data[justify_bit-first_bit];
        block_first[justify_block+1] = block_first[justify_block] + block_words[justify_block];
        blocks_seen = justify_block + 1;
      end

      // rows are numbered from the first bit sent, ROWS per block
      for (row = first_bit / ROWS; row <= (first_bit + LINE_W - 1) / ROWS; row = row + 1) begin
        block = row / ROWS;
        column = error_column(block, row % ROWS);
        position = row * ROWS + column - first_bit;
        if (column >= 0 && position >= 0 && position < LINE_W) begin
          word[position] = ~word[position];
          if (block < MAX_BLOCKS) block_errors[block] = block_errors[block] + 1;
        end
      end
      line_words = line_words + 1;
    end
    s_line_data  = word;
    s_line_valid = m_line_valid;

    #1;
    taken = s_axis_tvalid && s_axis_tready === 1'b1;
    if (s_axis_tready === 1'bx) report("unknown s_axis_tready");

    // delivered words against the words sent
    if (m_axis_tvalid === 1'bx || (m_axis_tvalid && (^{m_axis_tlast, m_axis_tuser} === 1'bx))) begin
      report("unknown client control output");
    end else if (m_axis_tvalid && !done) begin
      if (!started) begin
        started  = 1'b1;
        expected = m_axis_tdata[31:0];
        current  = -1;
        for (search = 0; search < blocks_seen; search = search + 1) begin
          if (block_first[search] == expected) current = search;
        end
        if (current < 0) begin
          report("the first delivered word starts no transmitted block");
          current = 0;
        end
        word_in_block = 0;
      end
      if (word_in_block == 0) begin
        first_cycle = cycle;
        if (expected != block_first[current])
          report("a delivered block starts at the wrong client word");
        if (cycle - block_cycle[current] != LATENCY) begin
          report("latency differs from the fixed latency");
          if (errors <= MAX_ERRORS_SHOWN)
            $display(
                "  block %0d: marker taken in cycle %0d, first word in cycle %0d, latency %0d, expected %0d",
                current,
                block_cycle[current],
                cycle,
                cycle - block_cycle[current],
                LATENCY
            );
        end
      end
      if (m_axis_tdata !== client_word(expected)) begin
        report("delivered word differs from the word sent");
        if (errors <= MAX_ERRORS_SHOWN)
          $display(
              "  block %0d word %0d (client word %0d): got %h",
              current,
              word_in_block,
              expected,
              m_axis_tdata
          );
      end
      if (m_axis_tlast !== (word_in_block == block_words[current] - 1)) report("tlast misplaced");
      if (m_axis_tuser !== 1'b0) report("tuser set on a delivered block");
      expected = expected + 1;
      word_in_block = word_in_block + 1;
      if (word_in_block == block_words[current]) begin
        $display(
            "gl-loop: carrier %0d block %0d delivered, %0d words from cycle %0d, latency %0d, %0d errors injected",
            CARRIER, current, block_words[current], first_cycle,
            first_cycle - block_cycle[current], block_errors[current]);
        delivered = delivered + 1;
        injected = injected + block_errors[current];
        current = current + 1;
        word_in_block = 0;
        if (delivered == BLOCKS) begin
          following = block_errors[current];
          done = 1'b1;
        end
      end
    end
  end
endmodule
