module kb_fifo_chk #(
    parameter DEPTH   = 16,
    parameter COUNT_W = 5
) (
    input wire               clk,
    input wire               rst_n,
    input wire               flush,
    input wire               push,
    input wire               pop,
    input wire [COUNT_W-1:0] count,
    input wire               empty,
    input wire               full
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // caller rules
  no_overflow :
  assert property (push |-> !full)
  else $error("kb_fifo: push while full");

  no_underflow :
  assert property (pop |-> !empty)
  else $error("kb_fifo: pop while empty");

  // occupancy
  count_in_range :
  assert property (int'(count) <= DEPTH);

  flags_match_count :
  assert property (empty == (count == 0) && full == (int'(count) == DEPTH));

  count_tracks_traffic :
  assert property (!flush |=> count == $past(count) + $past(push) - $past(pop));

  flush_empties :
  assert property (flush |=> empty);

endmodule

bind kb_fifo kb_fifo_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_kb_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .push (push),
    .pop  (pop),
    .count(count),
    .empty(empty),
    .full (full)
);
