`include "kb_defs.vh"

module kb_bch_chk #(
    parameter ROWS    = `KB_ROWS,
    parameter SIDE_W  = 64,
    parameter LATENCY = 7
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 s_valid,
    input wire [`KB_SYN_W-1:0] s_syndrome,
    input wire [`KB_POS_W-1:0] s_limit,
    input wire [   SIDE_W-1:0] s_side,
    input wire                 m_valid,
    input wire [          1:0] m_status,
    input wire [          1:0] m_count,
    input wire [`KB_POS_W-1:0] m_pos0,
    input wire [`KB_POS_W-1:0] m_pos1,
    input wire [`KB_POS_W-1:0] m_pos2,
    input wire [   SIDE_W-1:0] m_side,
    input wire                 judge_valid,
    input wire                 judge_clean,
    input wire                 judge_roots_ok,
    input wire                 judge_parity_ok,
    input wire [          2:0] judge_found,
    input wire [`KB_POS_W-1:0] judge_pos0,
    input wire [`KB_POS_W-1:0] judge_pos1,
    input wire [`KB_POS_W-1:0] judge_pos2,
    input wire [`KB_POS_W-1:0] judge_limit
);

  localparam POS_W = `KB_POS_W;
  localparam SYN_W = `KB_SYN_W;
  localparam integer POSITION_COUNT = 2 * ROWS;
  localparam [POS_W:0] POSITION_END = POSITION_COUNT[POS_W:0];
  localparam [1:0] STATUS_CLEAN = 2'd0;
  localparam [1:0] STATUS_CORRECTED = 2'd1;
  localparam [1:0] STATUS_REJECTED = 2'd2;

  default clocking check_clock @(posedge clk);
  endclocking

  // cycles out of reset, saturating
  integer settle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      settle_reg <= 0;
    end else if (settle_reg < LATENCY) begin
      settle_reg <= settle_reg + 1;
    end
  end

  wire settled = settle_reg == LATENCY;

  // request as seen LATENCY cycles ago
  wire [SYN_W-1:0] request_syndrome = $past(s_syndrome, LATENCY);
  wire [POS_W-1:0] request_limit = $past(s_limit, LATENCY);
  wire [SIDE_W-1:0] request_side = $past(s_side, LATENCY);

  // syndrome of the returned positions
  wire [SYN_W-1:0] column0;
  wire [SYN_W-1:0] column1;
  wire [SYN_W-1:0] column2;

  kb_rom_h u_column0 (
      .addr(m_pos0),
      .data(column0)
  );

  kb_rom_h u_column1 (
      .addr(m_pos1),
      .data(column1)
  );

  kb_rom_h u_column2 (
      .addr(m_pos2),
      .data(column2)
  );

  wire [SYN_W-1:0] returned_syndrome = (m_count >= 2'd1 ? column0 : {SYN_W{1'b0}})
                                     ^ (m_count >= 2'd2 ? column1 : {SYN_W{1'b0}})
                                     ^ (m_count == 2'd3 ? column2 : {SYN_W{1'b0}});

  wire used1 = m_count >= 2'd2;
  wire used2 = m_count == 2'd3;
  wire ascending = (!used1 || m_pos0 < m_pos1) && (!used2 || m_pos1 < m_pos2);
  wire unused_zero = (used1 || m_pos1 == {POS_W{1'b0}}) && (used2 || m_pos2 == {POS_W{1'b0}});
  wire [POS_W-1:0] largest = used2 ? m_pos2 : (used1 ? m_pos1 : m_pos0);
  wire below_limit = (largest < request_limit) && ({1'b0, largest} < POSITION_END);

  // latency
  assert property (disable iff (!rst_n) settled |-> (m_valid == $past(s_valid, LATENCY)));
  assert property (disable iff (!rst_n) !settled |-> !m_valid);
  assert property (disable iff (!rst_n) m_valid |-> (m_side == request_side));

  // outcome
  assert property (disable iff (!rst_n) m_valid |-> (m_status != 2'd3));
  assert property (disable iff (!rst_n)
      m_valid |-> ((m_status == STATUS_CLEAN) == (request_syndrome == {SYN_W{1'b0}})));
  assert property (disable iff (!rst_n)
      m_valid && (m_status == STATUS_CLEAN || m_status == STATUS_REJECTED)
      |-> (m_count == 2'd0 && m_pos0 == {POS_W{1'b0}} && unused_zero));

  // corrections
  assert property (disable iff (!rst_n)
      m_valid && m_status == STATUS_CORRECTED |-> (m_count != 2'd0 && ascending && unused_zero));
  assert property (disable iff (!rst_n) m_valid && m_status == STATUS_CORRECTED |-> below_limit);
  assert property (disable iff (!rst_n)
      m_valid && m_status == STATUS_CORRECTED |-> (returned_syndrome == request_syndrome));

  // rejection causes, judged one cycle before the result
  wire [2:0] found_shortened = judge_found & {
    {1'b0, judge_pos2} >= POSITION_END,
    {1'b0, judge_pos1} >= POSITION_END,
    {1'b0, judge_pos0} >= POSITION_END
  };
  wire [2:0] found_retired = judge_found & ~found_shortened & {
    judge_pos2 >= judge_limit, judge_pos1 >= judge_limit, judge_pos0 >= judge_limit
  };
  wire roots_agree = judge_valid && !judge_clean && judge_roots_ok && judge_parity_ok;

  reg reject_retired_reg;
  reg reject_shortened_reg;
  reg reject_degree_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reject_retired_reg   <= 1'b0;
      reject_shortened_reg <= 1'b0;
      reject_degree_reg    <= 1'b0;
    end else begin
      reject_retired_reg   <= roots_agree && (|found_retired) && !(|found_shortened);
      reject_shortened_reg <= roots_agree && (|found_shortened);
      reject_degree_reg    <= judge_valid && !judge_clean && !judge_roots_ok;
    end
  end

  wire rejected = m_valid && m_status == STATUS_REJECTED;

  // rejections
  cov_reject_retired :
  cover property (rejected && reject_retired_reg);
  cov_reject_shortened :
  cover property (rejected && reject_shortened_reg);
  cov_reject_degree :
  cover property (rejected && reject_degree_reg);

endmodule

bind kb_bch kb_bch_chk #(
    .ROWS   (ROWS),
    .SIDE_W (SIDE_W),
    .LATENCY(LATENCY)
) u_kb_bch_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_valid        (s_valid),
    .s_syndrome     (s_syndrome),
    .s_limit        (s_limit),
    .s_side         (s_side),
    .m_valid        (m_valid),
    .m_status       (m_status),
    .m_count        (m_count),
    .m_pos0         (m_pos0),
    .m_pos1         (m_pos1),
    .m_pos2         (m_pos2),
    .m_side         (m_side),
    .judge_valid    (valid_reg[LATENCY-2]),
    .judge_clean    (clean),
    .judge_roots_ok (roots_ok),
    .judge_parity_ok(parity_ok),
    .judge_found    (found),
    .judge_pos0     (pos0),
    .judge_pos1     (pos1),
    .judge_pos2     (pos2),
    .judge_limit    (limit)
);
