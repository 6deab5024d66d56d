// =============================================================================
// brg_match_checker.sv : hit FIFO occupancy and removal checks
// =============================================================================

module brg_match_checker #(
  parameter  int DEPTH   = 8,
  parameter  int WINDOW  = 4,
  localparam int COUNT_W = $clog2(DEPTH + 1),
  localparam int POP_W   = $clog2(WINDOW + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic               push,
  input logic               event_here,
  input logic [  POP_W-1:0] event_pop,
  input logic               expire,
  input logic               push_out,
  input logic [COUNT_W-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_count_range :
  assert property (count <= COUNT_W'(DEPTH));

  a_pop_window :
  assert property (event_here |-> event_pop <= POP_W'(WINDOW));

  a_no_pop_empty :
  assert property (event_here |-> COUNT_W'(event_pop) <= count)
  else $error("event removes more hits than the FIFO holds");

  a_expire_held :
  assert property (expire |-> count != '0 && !event_here);

  a_push_out_full :
  assert property (push_out |-> push && count == COUNT_W'(DEPTH) &&
                   !(event_here && event_pop != '0) && !expire);

  a_count_step :
  assert property (1'b1 |=> count == $past(
      count
  ) - (($past(
      event_here
  )) ? COUNT_W'($past(
      event_pop
  )) : COUNT_W'($past(
      expire
  ))) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      push_out
  )))
  else $error("hit FIFO occupancy out of step");

endmodule

bind brg_match_fifo brg_match_checker #(
  .DEPTH (DEPTH),
  .WINDOW(WINDOW)
) u_match_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .push      (push),
  .event_here(event_here),
  .event_pop (event_pop),
  .expire    (expire),
  .push_out  (push_out),
  .count     (count)
);
