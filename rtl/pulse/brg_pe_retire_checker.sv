// =============================================================================
// brg_pe_retire_checker.sv : in-flight count checks
// =============================================================================

module brg_pe_retire_checker
  import brg_pkg::*;
  import brg_pe_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [INFLIGHT_W-1:0] inflight,
    input logic [INFLIGHT_W-1:0] context_count,
    input logic [INFLIGHT_W-1:0] result_count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // In-flight count
  // ---------------------------------------------------------------------------
  a_inflight_range :
  assert property (inflight <= INFLIGHT_W'(INFLIGHT_MAX))
  else $error("in-flight count %0d above the limit", $sampled(inflight));

  // Every queued context and every waiting result belongs to a counted trigger.
  a_inflight_covers_contexts :
  assert property (context_count <= inflight)
  else $error("%0d contexts queued with %0d triggers in flight", $sampled(context_count),
                 $sampled(inflight));

  a_inflight_covers_results :
  assert property (result_count <= inflight)
  else $error("%0d results queued with %0d triggers in flight", $sampled(result_count),
                 $sampled(inflight));

endmodule

bind brg_pe_retire brg_pe_retire_checker u_retire_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .inflight     (inflight),
    .context_count(context_count),
    .result_count (result_count)
);
