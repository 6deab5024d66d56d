// =============================================================================
// brg_ingest_block_checker.sv : trigger and baseline freeze rules
// =============================================================================

module brg_ingest_block_checker
  import brg_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    run,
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
    input logic [            15:0] freeze_count
);

  localparam int GAP_MAX = (1 << PILEUP_LEN_W) - 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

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

endmodule

bind brg_ingest_block brg_ingest_block_checker u_block_checker (
    .clk          (state_clk),
    .rst_n        (rst_n),
    .run          (run),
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
    .freeze_count (freeze_count)
);
