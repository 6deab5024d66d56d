// =============================================================================
// brg_pe_fetch_checker.sv : operand issue order checks
// =============================================================================

module brg_pe_fetch_checker
  import brg_pkg::*;
  import brg_pe_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    r_valid,
    input mac_op_t op0,
    input mac_op_t op1,
    input mac_op_t deferred,
    input mac_op_t issue
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  // ---------------------------------------------------------------------------
  // At most one operation waits
  // ---------------------------------------------------------------------------
  a_no_third_op :
  assert property (!(deferred.valid && r_valid && op0.valid && op1.valid))
  else $error("three operations ready in one clock");

  a_op1_after_op0 :
  assert property ((r_valid && op1.valid) |-> op0.valid);

  a_deferred_leaves :
  assert property (deferred.valid |-> issue.valid);

  a_issue_known :
  assert property (issue.valid |-> !$isunknown({issue.a_word, issue.b_word}))
  else $error("MAC operand from an unwritten sample");

endmodule

bind brg_pe_fetch brg_pe_fetch_checker u_fetch_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .r_valid (r_valid),
    .op0     (op0),
    .op1     (op1),
    .deferred(deferred),
    .issue   (issue)
);
