module kb_enc_chk #(
    parameter ROWS         = 510,
    parameter LINE_W       = 320,
    parameter GEAR_COUNT_W = 10,
    parameter ROW_W        = 9
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    tx_enable,
    input wire                    info_valid,
    input wire [       ROW_W-1:0] info_row,
    input wire                    b_valid,
    input wire                    line_on,
    input wire                    line_start_next,
    input wire                    fire,
    input wire [GEAR_COUNT_W-1:0] gear_count,
    input wire                    m_line_valid
);

  localparam longint BLOCK_BITS = ROWS * ROWS;
  localparam longint WORDS_LOW = BLOCK_BITS / LINE_W;
  localparam longint WORDS_HIGH = (BLOCK_BITS + LINE_W - 1) / LINE_W;

  default clocking cb @(posedge clk);
  endclocking

  // line port
  line_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_line_valid);

  line_quiet_when_disabled :
  assert property (disable iff (!rst_n) !tx_enable |-> !m_line_valid);

  reg running;
  always @(posedge clk) running <= rst_n && tx_enable;

  line_follows_fire :
  assert property (disable iff (!rst_n || !tx_enable) running |-> m_line_valid == $past(fire));

  // the bank of the previous block starts to shift with row 0
  block_gap :
  assert property (disable iff (!rst_n || !tx_enable) info_valid && info_row == 0 |-> !b_valid)
  else $error("kb_enc: row 0 right behind the last row of the previous block");

  // gearbox
  gear_never_short :
  assert property (disable iff (!rst_n) fire |-> int'(gear_count) >= LINE_W)
  else $error("kb_enc: line word sent before its bits were coded");

  // bit balance: blocks started on the line minus bits sent. A word may
  // leave only once the block of its first bit has started, and every word
  // of a block has left by the first cycle of the next block.
  longint balance;
  longint words;
  reg     counted;
  reg     boundary;

  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      balance  <= 0;
      words    <= 0;
      counted  <= 1'b0;
      boundary <= 1'b0;
    end else begin
      boundary <= line_start_next;
      if (boundary) begin
        balance <= balance + BLOCK_BITS - (fire ? LINE_W : 0);
        words   <= fire ? 1 : 0;
        counted <= line_on;
        if (line_on) begin
          balance_behind :
          assert (balance + BLOCK_BITS - (fire ? LINE_W : 0) <= BLOCK_BITS)
          else $error("kb_enc: a word of the previous block is still waiting");
          if (counted) begin
            words_per_interval :
            assert (words >= WORDS_LOW && words <= WORDS_HIGH)
            else $error("kb_enc: %0d line words in a block interval", words);
          end
        end
      end else begin
        balance <= balance - (fire ? LINE_W : 0);
        words   <= words + (fire ? 1 : 0);
      end
      if (fire) begin
        balance_ahead :
        assert (balance + (boundary ? BLOCK_BITS : 0) > 0)
        else $error("kb_enc: a word left before its block started");
      end
    end
  end

  // rows arrive in order
  integer next_row;
  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      next_row <= 0;
    end else if (info_valid) begin
      row_order : assert (int'(info_row) == next_row);
      next_row <= (next_row == ROWS - 1) ? 0 : next_row + 1;
    end
  end

endmodule

bind kb_enc kb_enc_chk #(
    .ROWS        (ROWS),
    .LINE_W      (LINE_W),
    .GEAR_COUNT_W(GEAR_COUNT_W),
    .ROW_W       (ROW_W)
) u_kb_enc_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tx_enable      (tx_enable),
    .info_valid     (info_valid),
    .info_row       (info_row),
    .b_valid        (b_valid_reg),
    .line_on        (line_on_reg),
    .line_start_next(line_start_next),
    .fire           (fire),
    .gear_count     (gear_count_reg),
    .m_line_valid   (m_line_valid)
);
