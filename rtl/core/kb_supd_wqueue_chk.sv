// Ring invariants of a write queue
module kb_supd_wqueue_chk #(
    parameter DEPTH  = 4,
    parameter PTR_W  = 2,
    parameter RANK_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire [DEPTH-1:0] entry_valid_reg,
    input wire [PTR_W-1:0] write_ptr_reg,
    input wire [PTR_W-1:0] read_ptr_reg,
    input wire [PTR_W:0] valid_count,
    input wire [RANK_W-1:0] push_count
);

  wire [PTR_W-1:0] filled = write_ptr_reg - read_ptr_reg;
  wire full = &entry_valid_reg;

  // pushes never pass the free entries, whatever leaves in the same cycle
  a_no_overflow :
  assert property (@(posedge clk) !rst_n
      || {{(32 - PTR_W - 1) {1'b0}}, valid_count} + {{(32 - RANK_W) {1'b0}}, push_count} <= DEPTH);

  a_full_pointers :
  assert property (@(posedge clk) !rst_n || (!full || write_ptr_reg == read_ptr_reg));

  // the valid entries run from the read pointer up to the write pointer
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [PTR_W-1:0] INDEX = entry;
      wire [PTR_W-1:0] offset = INDEX - read_ptr_reg;

      a_contiguous :
      assert property (@(posedge clk) !rst_n || full
          || entry_valid_reg[entry] == (offset < filled));
    end
  endgenerate

  // without overflow the entries follow the pushes and the head that leaves
  localparam SUM_W = RANK_W + 1;
  localparam [SUM_W-1:0] DEPTH_COUNT = DEPTH;

  wire [SUM_W-1:0] count = {{(SUM_W - PTR_W - 1) {1'b0}}, valid_count};
  wire [SUM_W-1:0] next_count = count + {1'b0, push_count}
      - {{(SUM_W - 1) {1'b0}}, entry_valid_reg[read_ptr_reg]};
  reg tracked_reg;
  reg [SUM_W-1:0] next_count_reg;

  always @(posedge clk) begin
    tracked_reg <= rst_n && !clear && count + {1'b0, push_count} <= DEPTH_COUNT;
    next_count_reg <= next_count;
  end

  a_count_tracked :
  assert property (@(posedge clk) !rst_n || (!tracked_reg || count == next_count_reg));

endmodule

bind kb_supd_wqueue kb_supd_wqueue_chk #(
    .DEPTH (DEPTH),
    .PTR_W (PTR_W),
    .RANK_W(RANK_W)
) u_kb_supd_wqueue_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .entry_valid_reg(entry_valid_reg),
    .write_ptr_reg  (write_ptr_reg),
    .read_ptr_reg   (read_ptr_reg),
    .valid_count    (valid_count),
    .push_count     (push_count)
);
