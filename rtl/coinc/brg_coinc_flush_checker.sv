// =============================================================================
// brg_coinc_flush_checker.sv : delayed path flush and count checks
// =============================================================================

module brg_coinc_flush_checker
  import brg_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        time_load,
    input logic                        delayed_run,
    input logic                        delayed_clear,
    input logic     [DELAY_HELD_W-1:0] delay_held,
    input logic     [DELAY_HELD_W-1:0] window_held,
    input logic     [DELAY_HELD_W-1:0] flush_left,
    input logic     [DELAY_HELD_W-1:0] flush_new,
    input cnt_inc_t                    inc_flush,
    input logic                        idle
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  logic [DELAY_HELD_W:0] held;

  assign held = delay_held + window_held;

  // ---------------------------------------------------------------------------
  // Bounds
  // ---------------------------------------------------------------------------
  a_held_bound :
  assert property (held <= (DELAY_HELD_W + 1)'(DELAY_HELD_MAX))
  else $error("delayed path holds %0d singles", held);

  a_left_bound :
  assert property (flush_left <= DELAY_HELD_W'(DELAY_HELD_MAX))
  else $error("flush count remainder %0d", flush_left);

  // ---------------------------------------------------------------------------
  // Path empty after a flush and while it is counted
  // ---------------------------------------------------------------------------
  a_flush_empties :
  assert property (delayed_clear |=> held == '0)
  else $error("delayed path still holds singles after a flush");

  a_off_stays_empty :
  assert property (!delayed_run |=> held == '0)
  else $error("single entered the delayed path while it was off");

  a_empty_while_counting :
  assert property (flush_left != '0 |-> held == '0 && !delayed_run)
  else $error("delayed path ran while a flush was being counted");

  a_time_load_empty :
  assert property (time_load |-> held == '0)
  else $error("time load discarded singles on the delayed path");

  // ---------------------------------------------------------------------------
  // Every flushed single counted once
  // ---------------------------------------------------------------------------
  longint unsigned flushed;
  longint unsigned counted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed <= 0;
      counted <= 0;
    end else begin
      flushed <= flushed + longint'(flush_new);
      counted <= counted + longint'(inc_flush);
    end
  end

  a_count_conserved :
  assert property (flushed == counted + longint'(flush_left) + longint'(inc_flush))
  else $error("flush count lost or added singles: %0d flushed, %0d counted", flushed, counted);

  a_idle_counted :
  assert property (idle |-> flush_left == '0 && inc_flush == '0)
  else $error("coincidence unit idle with a flush count outstanding");

endmodule

bind brg_coinc brg_coinc_flush_checker u_flush_checker (
    .clk          (gclk),
    .rst_n        (rst_n),
    .time_load    (cmd.time_load),
    .delayed_run  (delayed_run),
    .delayed_clear(delayed_clear),
    .delay_held   (delay_held),
    .window_held  (window_held),
    .flush_left   (flush_left),
    .flush_new    (flush_new),
    .inc_flush    (inc_delay_flush),
    .idle         (idle)
);
