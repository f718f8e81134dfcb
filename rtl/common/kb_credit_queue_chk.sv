module kb_credit_queue_chk #(
    parameter DEPTH   = 4,
    parameter INDEX_W = 2
) (
    input wire               clk,
    input wire               rst_n,
    input wire               kill,
    input wire               push,
    input wire               pop,
    input wire               head_valid,
    input wire               credit,
    input wire [  DEPTH-1:0] valid_reg,
    input wire [  DEPTH-1:0] live_reg,
    input wire [INDEX_W-1:0] head_reg,
    input wire [INDEX_W-1:0] tail_reg,
    input wire               leave
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int occupancy;
  assign occupancy = $countones(valid_reg);

  // caller rules: credits bound the pushes, and only a live head is taken
  no_overflow :
  assert property (push |-> !valid_reg[tail_reg])
  else $error("kb_credit_queue: push beyond the credits");

  pop_needs_head :
  assert property (pop |-> head_valid)
  else $error("kb_credit_queue: pop without a live head");

  // dead entries are never offered and leave one per cycle
  head_is_live :
  assert property (head_valid |-> valid_reg[head_reg] && live_reg[head_reg] && !kill);

  dead_head_leaves :
  assert property (valid_reg[head_reg] && !live_reg[head_reg] |-> leave);

  kill_empties_live :
  assert property (kill |=> (valid_reg & live_reg) == '0);

  // one credit for every entry that leaves
  credit_per_leave :
  assert property (credit == $past(leave));

  occupancy_tracks_traffic :
  assert property (occupancy == $past(occupancy) + int'($past(push)) - int'($past(leave)));

  entries_contiguous :
  assert property ((int'(tail_reg) - int'(head_reg) + DEPTH) % DEPTH == occupancy % DEPTH);

  cov_full :
  cover property (occupancy == DEPTH);

  cov_kill_with_entries :
  cover property (kill && occupancy > 1);

endmodule

bind kb_credit_queue kb_credit_queue_chk #(
    .DEPTH  (DEPTH),
    .INDEX_W(INDEX_W)
) u_kb_credit_queue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .kill      (kill),
    .push      (push),
    .pop       (pop),
    .head_valid(head_valid),
    .credit    (credit),
    .valid_reg (valid_reg),
    .live_reg  (live_reg),
    .head_reg  (head_reg),
    .tail_reg  (tail_reg),
    .leave     (leave)
);
