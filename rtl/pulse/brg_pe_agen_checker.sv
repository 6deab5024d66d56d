// =============================================================================
// brg_pe_agen_checker.sv : bank request checks of the address generator
// =============================================================================

module brg_pe_agen_checker (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic even_request,
    input logic odd_request,
    input logic even_read,
    input logic odd_read
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  // No bank is requested while no trigger is in service, so the stall compare
  // and the bank enables stay quiet between triggers.
  a_requests_in_service :
  assert property (!active |-> !even_request && !odd_request)
  else $error("bank request with no trigger in service");

  a_reads_requested :
  assert property ((even_read |-> even_request) and (odd_read |-> odd_request))
  else $error("bank read without a request");

endmodule

bind brg_pe_agen brg_pe_agen_checker u_agen_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .active      (active),
    .even_request(even_request),
    .odd_request (odd_request),
    .even_read   (even_read),
    .odd_read    (odd_read)
);
