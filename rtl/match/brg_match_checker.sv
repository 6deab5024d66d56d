// =============================================================================
// brg_match_checker.sv : hit FIFO, removal and output record checks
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

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q); a_count_range :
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
  assert property ($past(rst_n) && purge_valid && $past(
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

// -----------------------------------------------------------------------------
// Hit expiry time
// -----------------------------------------------------------------------------

// The expiry time follows now only in clocks with the matcher's gate open. A
// clock with a hit held must see the value of the gates-open design, or a
// timeout would move with the gate.
module brg_match_expiry_checker
  import brg_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input coarse_t                     now,
    input logic    [HIT_TIMEOUT_W-1:0] hit_timeout,
    input logic                        hits_held,
    input coarse_t                     expire_time
);

  default clocking cb @(posedge clk);
  endclocking

  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  a_expire_time_fresh :
  assert property (hits_held |-> expire_time == $past(now) - COARSE_W'($past(hit_timeout)))
  else $error("hit expiry time stale while a hit is held");

endmodule

bind brg_match brg_match_expiry_checker u_match_expiry_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .now        (now),
    .hit_timeout(cfg.hit_timeout),
    .hits_held  (fifo_busy),
    .expire_time(expire_time)
);

// -----------------------------------------------------------------------------
// Output record
// -----------------------------------------------------------------------------

module brg_match_single_checker
  import brg_pkg::*;
#(
    parameter int LATENCY = 7
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input energy_event_t          in_data,
    input logic                   out_valid,
    input single_t                out_data,
    input logic                   out_partial,
    input cnt_inc_t               inc_adc_orphan,
    input cnt_inc_t               inc_singles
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
  // Delay line
  // ---------------------------------------------------------------------------
  logic          [LATENCY-1:0] sent;
  energy_event_t               sent_last;

  brg_delay_checker #(
      .LATENCY(LATENCY),
      .WIDTH  ($bits(energy_event_t))
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .sent     (sent),
      .sent_last(sent_last)
  );

  // ---------------------------------------------------------------------------
  // Record kept
  // ---------------------------------------------------------------------------
  a_single_from_ok :
  assert property (out_valid |-> sent[LATENCY-1] && (sent_last.status == EV_OK))
  else $error("single without an ok record %0d clocks before", LATENCY);

  a_single_fields :
  assert property (
    out_valid |-> (out_data.crystal[LOCAL_XTAL_W-1:0] == {sent_last.block,
                                                         sent_last.crystal})
        && (out_data.layer == sent_last.layer)
        && (out_data.energy == sent_last.energy)
        && (out_partial == sent_last.partial)
  )
  else $error("crystal, layer, energy or partial flag changed in the matcher");

  a_singles_count :
  assert property (inc_singles == cnt_inc_t'(out_valid))
  else $error("single not counted once");

  // An ok record, partial or full, leaves as a single or is counted as an
  // ADC orphan one clock earlier.
  a_ok_outcome :
  assert property (
    $past(rst_n) && sent[LATENCY-1] && (sent_last.status == EV_OK) |->
        out_valid != $past(inc_adc_orphan != '0)
  )
  else $error("ok record neither a single nor an ADC orphan");

  c_match_partial_single :
  cover property (out_valid && out_partial);
  c_match_partial_orphan :
  cover property (sent[LATENCY-1] && sent_last.partial && !out_valid);

endmodule

bind brg_match brg_match_single_checker u_match_single_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (energies.valid),
    .in_data       (energies.data),
    .out_valid     (singles.valid),
    .out_data      (singles.data),
    .out_partial   (singles.partial),
    .inc_adc_orphan(inc_adc_orphan),
    .inc_singles   (inc_singles)
);
