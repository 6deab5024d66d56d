// =============================================================================
// brg_coinc_gate_checker.sv : gate transparency checks of brg_coinc
// =============================================================================

module brg_coinc_gate_checker
  import brg_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    activity,
    input logic                    delay_busy,
    input logic                    phase_emit,
    input logic                    select_valid,
    input logic                    pending,
    input logic                    front_valid,
    input logic                    last_valid,
    input logic                    in_valid,
    input logic                    out_valid,
    input logic                    prompt_open,
    input logic                    delayed_open,
    input logic [DELAY_HELD_W-1:0] flush_left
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
  // Delayed merge phase
  // ---------------------------------------------------------------------------
  a_emit_selected :
  assert property (phase_emit |-> select_valid)
  else $error("delayed merge in its emit phase without a select");

  a_phase_at_rest :
  assert property (!delay_busy |-> !phase_emit)
  else $error("delayed merge idle in its emit phase");

  // ---------------------------------------------------------------------------
  // Nothing moves while the gate may be shut
  // ---------------------------------------------------------------------------
  // Checked on the free clock, so it bites when the gate is held open.
  a_shut_gate_holds :
  assert property (!activity |=> $stable({phase_emit, select_valid, pending, front_valid,
                                          last_valid, in_valid, out_valid, prompt_open,
                                          delayed_open, flush_left}))
  else $error("coincidence unit state changed in a clock that does not open its gate");

endmodule

bind brg_coinc brg_coinc_gate_checker u_gate_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .activity    (activity),
    .delay_busy  (delay_busy),
    .phase_emit  (u_delay.phase),
    .select_valid(u_delay.select_valid),
    .pending     (u_delay.pending),
    .front_valid (u_delay.front_valid),
    .last_valid  (u_delay.last_valid),
    .in_valid    (u_delay.in_valid),
    .out_valid   (u_delay.out_valid),
    .prompt_open (prompt_open),
    .delayed_open(delayed_open),
    .flush_left  (flush_left)
);
