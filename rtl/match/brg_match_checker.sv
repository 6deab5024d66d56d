// =============================================================================
// brg_match_checker.sv : hit FIFO occupancy and removal checks
// =============================================================================

module brg_match_checker
  import brg_pkg::*;
#(
    parameter  int DEPTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push,
    input logic                  join_here,
    input logic    [COUNT_W-1:0] join_pop,
    input logic                  remove,
    input logic                  timed_out,
    input logic                  purge_valid,
    input coarse_t               purge_bound,
    input logic                  push_out,
    input logic    [COUNT_W-1:0] count,
    input logic    [COUNT_W-1:0] shift
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_count_range :
  assert property (count <= COUNT_W'(DEPTH));

  a_no_pop_empty :
  assert property (join_here |-> join_pop <= count)
  else $error("record removes more hits than the FIFO holds");

  a_remove_held :
  assert property (remove |-> count != '0 && !join_here);

  a_push_out_full :
  assert property (push_out |-> push && count == COUNT_W'(DEPTH) &&
                   !(join_here && join_pop != '0) && !remove);

  a_shift_depth :
  assert property (shift <= COUNT_W'(DEPTH));

  // a purge bound only ever moves forward while it is held
  a_bound_forward :
  assert property (purge_valid && $past(
      purge_valid
  ) |-> !coarse_lt(
      purge_bound, $past(purge_bound)
  ))
  else $error("purge bound moved back");

  a_purge_cause :
  assert property (remove |-> timed_out || purge_valid);

  a_count_step :
  assert property (1'b1 |=> count == $past(
      count
  ) - (($past(
      join_here
  )) ? $past(
      join_pop
  ) : COUNT_W'($past(
      remove
  ))) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      push_out
  )))
  else $error("hit FIFO occupancy out of step");

endmodule

bind brg_match_fifo brg_match_checker #(
    .DEPTH(DEPTH)
) u_match_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (push),
    .join_here  (join_here),
    .join_pop   (join_pop),
    .remove     (remove),
    .timed_out  (timed_out),
    .purge_valid(purge_valid),
    .purge_bound(purge_bound),
    .push_out   (push_out),
    .count      (count),
    .shift      (shift)
);
