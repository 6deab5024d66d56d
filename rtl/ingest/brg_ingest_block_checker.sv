// =============================================================================
// brg_ingest_block_checker.sv : trigger and baseline freeze rules
// =============================================================================

module brg_ingest_block_checker
  import brg_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    run,
    input logic                    reject_both,
    input logic [PILEUP_LEN_W-1:0] pileup_len,
    input logic [            15:0] freeze_max,
    input logic                    sum_valid,
    input logic                    armed,
    input logic                    above_rearm,
    input logic                    threshold_hit,
    input logic                    tail_hit,
    input logic                    fire,
    input logic                    tail,
    input logic                    close,
    input logic [PILEUP_LEN_W-1:0] gap,
    input logic                    lifted,
    input logic                    hold,
    input logic [             7:0] hold_count,
    input logic [            15:0] freeze_count,
    input logic [PILEUP_LEN_W-1:0] look,
    input logic [DEAD_AMOUNT_W-1:0] dead_amount,
    input logic                    quiet,
    input logic [            36:0] decision_now,
    input logic [            36:0] decision_next
);

  localparam int GAP_MAX = (1 << PILEUP_LEN_W) - 1;

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  // ---------------------------------------------------------------------------
  // Triggers
  // ---------------------------------------------------------------------------
  a_fire_needs_run :
  assert property (fire |-> run && sum_valid && (threshold_hit || tail_hit));

  a_tail_disarmed :
  assert property (fire && tail |-> !armed)
  else $error("tail trigger while armed");

  a_one_kind :
  assert property (!(threshold_hit && tail_hit));

  a_first_not_close :
  assert property (fire && gap == PILEUP_LEN_W'(GAP_MAX) |-> !close)
  else $error("trigger without a recent predecessor marked close");

  // The gap restarts on every trigger decision, also while stopped.
  a_gap_restart :
  assert property (sum_valid && (threshold_hit || tail_hit) |=> gap == PILEUP_LEN_W'(1))
  else $error("gap not restarted by a trigger");

  // ---------------------------------------------------------------------------
  // Dead strobes
  // ---------------------------------------------------------------------------

  // Reference state kept apart from the block's: the gap before its
  // increment, the close flag of the last trigger decision and the count R of
  // the last decided strobe.
  int unsigned ref_gap;
  logic        ref_prev_close;
  int unsigned ref_run;
  int unsigned strobe_gap;
  int unsigned strobe_run;
  int unsigned ref_amount;

  function automatic int unsigned min3(int unsigned a, int unsigned b, int unsigned c);
    int unsigned least;
    least = a;
    if (b < least) least = b;
    if (c < least) least = c;
    return least;
  endfunction

  always_comb begin
    int unsigned limit;
    int unsigned look;
    strobe_gap = (ref_gap >= GAP_MAX) ? GAP_MAX : ref_gap + 1;
    strobe_run = !run ? 0 : (ref_run >= GAP_MAX) ? GAP_MAX : ref_run + 1;
    limit      = (pileup_len == '0) ? 0 : int'(pileup_len) - 1;
    look       = 0;
    if (reject_both && fire) begin
      if (strobe_gap < int'(pileup_len)) begin
        look = (!ref_prev_close && strobe_gap < strobe_run) ? 1 : 0;
      end else begin
        look = min3(limit, strobe_gap - int'(pileup_len), strobe_run - 1);
      end
    end
    ref_amount = !run ? 0 : (strobe_gap < int'(pileup_len) ? 1 : 0) + look;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_gap        <= GAP_MAX;
      ref_prev_close <= 1'b0;
      ref_run        <= 0;
    end else if (sum_valid) begin
      ref_run <= strobe_run;
      if (threshold_hit || tail_hit) begin
        ref_gap        <= 0;
        ref_prev_close <= strobe_gap < int'(pileup_len);
      end else begin
        ref_gap <= strobe_gap;
      end
    end
  end

  a_dead_reference :
  assert property (sum_valid |-> int'(dead_amount) == ref_amount)
  else $error("dead amount %0d, reference %0d (gap %0d, R %0d)", dead_amount, ref_amount,
              strobe_gap, strobe_run);

  a_dead_range :
  assert property (dead_amount <= pileup_len)
  else $error("dead amount %0d above PILEUP_LEN", dead_amount);

  // the dead amount has no room for the top bit of a look-back
  a_dead_top_clear :
  assert property (!look[PILEUP_LEN_W-1])
  else $error("look-back %0d needs the top bit of PILEUP_LEN", look);

  a_dead_stopped :
  assert property (!(sum_valid && run) |-> dead_amount == '0)
  else $error("dead amount outside a decision with RUN set");

  a_dead_near_trigger :
  assert property (dead_amount != '0 |-> fire || strobe_gap < int'(pileup_len))
  else $error("dead amount further than PILEUP_LEN from a trigger");

  c_dead_keep :
  cover property (sum_valid && !fire && dead_amount == PILEUP_LEN_W'(1));

  c_dead_look_near :
  cover property (sum_valid && reject_both && fire && close && dead_amount == PILEUP_LEN_W'(2));

  c_dead_look_far :
  cover property (sum_valid && reject_both && fire && !close && dead_amount != '0 &&
                  dead_amount == pileup_len - 1'b1);

  // ---------------------------------------------------------------------------
  // Baseline freeze
  // ---------------------------------------------------------------------------
  a_stopped_unfrozen :
  assert property (sum_valid && !run |-> !hold);

  a_stopped_cleared :
  assert property (sum_valid && !run |=> !lifted && hold_count == '0 && freeze_count == '0)
  else $error("freeze state kept while stopped");

  a_lifted_updates :
  assert property (sum_valid && lifted |-> !hold)
  else $error("lifted block froze its baselines");

  a_lift_end :
  assert property (sum_valid && lifted && !above_rearm |=> !lifted && hold_count == '0)
  else $error("lift ended without clearing the hold");

  a_freeze_bounded :
  assert property (sum_valid && hold |-> freeze_count < freeze_max)
  else $error("freeze longer than FREEZE_MAX");

  // ---------------------------------------------------------------------------
  // Quiet strobes
  // ---------------------------------------------------------------------------

  // The trigger and freeze registers may miss the edge of a quiet strobe.
  a_quiet_unchanged :
  assert property (sum_valid && quiet |-> decision_next == decision_now)
  else $error("quiet strobe would change the trigger or freeze state");

endmodule

bind brg_ingest_block brg_ingest_block_checker u_block_checker (
    .clk          (state_clk),
    .rst_n        (rst_n),
    .run          (run),
    .reject_both  (reject_both),
    .pileup_len   (pileup_len),
    .freeze_max   (freeze_max),
    .sum_valid    (sum_valid),
    .armed        (armed),
    .above_rearm  (above_rearm),
    .threshold_hit(threshold_hit),
    .tail_hit     (tail_hit),
    .fire         (fire),
    .tail         (tail),
    .close        (close),
    .gap          (gap),
    .lifted       (lifted),
    .hold         (hold),
    .hold_count   (hold_count),
    .freeze_count (freeze_count),
    .look         (look),
    .dead_amount  (dead_amount),
    .quiet        (quiet),
    .decision_now ({armed, step_armed, prev_valid, gap, prev_close, lifted, hold_count,
                    freeze_count}),
    .decision_next({armed_next, step_armed_next, 1'b1, gap_next,
                    (threshold_hit || tail_hit) ? close : prev_close, lifted_next,
                    hold_count_next, freeze_count_next})
);
