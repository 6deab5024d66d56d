// =============================================================================
// brg_pe_retire_checker.sv : in-flight count and record checks
// =============================================================================

module brg_pe_retire_checker
  import brg_pkg::*;
  import brg_pe_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic       [INFLIGHT_W-1:0] inflight,
    input logic       [INFLIGHT_W-1:0] context_count,
    input logic       [INFLIGHT_W-1:0] result_count,
    input logic                        result_push,
    input pe_result_t                  result,
    input logic                        event_valid,
    input pe_event_t                   event_data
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

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  // Results are kept in push order, and every ok record takes the oldest.
  // The head is held in a plain variable, so that an assertion samples it as
  // it stood before the clock that pushes or pops.
  pe_result_t results      [$];
  pe_result_t result_due;
  logic       result_known;
  logic       event_ok;

  assign event_ok = event_data.status == EV_OK;

  always @(posedge clk) begin
    if (!rst_n) begin
      results.delete();
    end else begin
      if (event_valid && event_ok && (results.size() != 0)) begin
        void'(results.pop_front());
      end
      if (result_push) begin
        results.push_back(result);
      end
    end
    result_known = results.size() != 0;
    result_due   = result_known ? results[0] : '0;
  end

  a_ok_has_result :
  assert property (event_valid && event_ok |-> result_known)
  else $error("ok record released with no result pushed");

  a_ok_lanes :
  assert property (event_valid && event_ok && result_known |-> event_data.lane == result_due.lane)
  else $error("ok record lanes differ from the oldest result");

  a_ok_fraction :
  assert property (
    event_valid && event_ok && result_known |-> event_data.frac_sum == result_due.frac_sum
  )
  else $error("ok record fraction sum differs from the oldest result");

  a_not_ok_zero :
  assert property (
    event_valid && !event_ok |-> (event_data.lane == '0) && (event_data.frac_sum == '0)
  )
  else $error("record that is not ok carries lanes or a fraction sum");

endmodule

bind brg_pe_retire brg_pe_retire_checker u_retire_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .inflight     (inflight),
    .context_count(context_count),
    .result_count (result_count),
    .result_push  (result_push),
    .result       (result),
    .event_valid  (event_valid),
    .event_data   (event_data)
);
