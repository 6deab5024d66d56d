// =============================================================================
// brg_pe_queue_checker.sv : trigger queue and start checks
// =============================================================================

module brg_pe_queue_checker
  import brg_pkg::*;
  import brg_pe_pkg::*;
#(
    parameter int THIRD_W     = STEPS_W,
    parameter int AGE_LIMIT_W = SAMPLE_IDX_W
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [QUEUE_COUNT_W-1:0] count,
    input logic                     full,
    input logic                     empty,
    input logic                     push,
    input logic                     drop,
    input logic                     pop,
    input logic                     trig_valid,
    input logic                     start,
    input logic                     pop_pileup,
    input logic                     pop_stale,
    input logic                     agen_free,
    input logic                     retire_room,
    input logic                     inflight_room,
    input logic                     retire_push,
    input logic [ SAMPLE_IDX_W-1:0] decided_ahead,
    input logic [ SAMPLE_IDX_W-1:0] written_ahead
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
  // Occupancy
  // ---------------------------------------------------------------------------
  a_count_range :
  assert property (count <= QUEUE_COUNT_W'(TRIG_QUEUE_DEPTH))
  else $error("trigger queue count %0d out of range", count);

  a_full_flag :
  assert property (full == (count == QUEUE_COUNT_W'(TRIG_QUEUE_DEPTH)));

  a_empty_flag :
  assert property (empty == (count == '0));

  a_count_step :
  assert property ($past(rst_n) |->
      count == $past(count) + QUEUE_COUNT_W'($past(push)) - QUEUE_COUNT_W'($past(pop)))
  else $error("trigger queue count stepped wrongly");

  a_push_or_drop :
  assert property (trig_valid |-> (push != drop))
  else $error("trigger neither queued nor dropped");

  a_drop_only_full :
  assert property (drop |-> full);

  a_no_pop_empty :
  assert property (pop |-> !empty)
  else $error("pop from an empty trigger queue");

  // ---------------------------------------------------------------------------
  // Start handshake
  // ---------------------------------------------------------------------------
  a_one_outcome :
  assert property ($onehot0({start, pop_pileup, pop_stale}))
  else $error("head left with more than one outcome");

  a_start_room :
  assert property (start |-> agen_free && retire_room && inflight_room)
  else $error("start without room downstream");

  a_retire_every_pop :
  assert property (retire_push == pop);

  a_start_window :
  assert property (start |-> !written_ahead[SAMPLE_IDX_W-1])
  else $error("start before the last sample of the window was written");

  a_start_decided :
  assert property ((start || pop_stale) |-> !decided_ahead[SAMPLE_IDX_W-1])
  else $error("start before pile-up decisions reached the queue");

  // ---------------------------------------------------------------------------
  // Held bits of the age limit
  // ---------------------------------------------------------------------------
  // The largest quarters value that the stage registers can hold must leave
  // the limit above 512 - 2^AGE_LIMIT_W, where its upper bits are constant.
  localparam int QUARTERS_MAX = ((1 << STEPS_W) - 1 + (1 << THIRD_W) - 1 + 4) >> 2;

  if (QUARTERS_MAX >= (1 << AGE_LIMIT_W)) begin : g_age_limit_bits
    $error("age limit needs more than %0d bits for a margin of %0d", AGE_LIMIT_W, QUARTERS_MAX);
  end

endmodule

bind brg_pe_queue brg_pe_queue_checker #(
    .THIRD_W    (THIRD_W),
    .AGE_LIMIT_W(AGE_LIMIT_W)
) u_queue_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .count        (count),
    .full         (full),
    .empty        (empty),
    .push         (push),
    .drop         (drop),
    .pop          (pop),
    .trig_valid   (trig_valid),
    .start        (start),
    .pop_pileup   (pop_pileup),
    .pop_stale    (pop_stale),
    .agen_free    (agen_free),
    .retire_room  (retire_room),
    .inflight_room(inflight_room),
    .retire_push  (retire_push),
    .decided_ahead(decided_ahead),
    .written_ahead(written_ahead)
);
