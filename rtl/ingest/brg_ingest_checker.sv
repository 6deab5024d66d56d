// =============================================================================
// brg_ingest_checker.sv : strobe spacing and picker checks
// =============================================================================

module brg_ingest_checker
  import brg_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          adc_strobe,
    input logic                                          accept,
    input coarse_t                                       now,
    input logic                                          run,
    input logic                                          cg_open,
    input logic                                          run_gate_enable,
    input logic     [PILEUP_LEN_W-1:0]                   run_length_q,
    input logic                                          dead_valid,
    input coarse_t                                       dead_coarse,
    input logic     [  NUM_BLOCKS-1:0][DEAD_AMOUNT_W-1:0] dead_amount,
    input logic                                          sum_valid,
    input logic     [   NUM_LANES-1:0][       ADC_W-1:0] sample,
    input baselines_t [ NUM_BLOCKS-1:0]                  baseline,
    input cnt_inc_t                                      inc_strobe_err,
    input logic     [  NUM_BLOCKS-1:0]                   fire,
    input logic     [  NUM_BLOCKS-1:0]                   pending_valid,
    input logic     [  NUM_BLOCKS-1:0]                   pick,
    input cnt_inc_t                                      inc_pending_ovf,
    input logic                                          trig_valid,
    input logic     [     BLOCK_W-1:0]                   trig_block,
    input logic     [SAMPLE_IDX_W-1:0]                   trig_index,
    input logic     [  NUM_BLOCKS-1:0][SAMPLE_IDX_W-1:0] decided_index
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
  // Strobes
  // ---------------------------------------------------------------------------
  a_strobe_spacing :
  assert property (accept |=> !accept [* STROBE_PERIOD - 1])
  else $error("accepted strobes closer than %0d clocks", STROBE_PERIOD);

  a_strobe_counted :
  assert property (adc_strobe && !accept |=> inc_strobe_err == cnt_inc_t'(1))
  else $error("ignored strobe not counted");

  a_strobe_not_counted :
  assert property (accept |=> inc_strobe_err == '0);

  // The sum (third clock after the accept clock) and the baseline update
  // (fourth) both take sample minus baseline combinationally.
  a_sum_inputs_held :
  assert property (sum_valid |-> $stable(sample) && $stable(baseline) && sample == $past(sample, 3))
  else $error("samples or baselines changed between the sample stage and the decision");

  // ---------------------------------------------------------------------------
  // Picker
  // ---------------------------------------------------------------------------
  a_pick_one :
  assert property ($onehot0(pick));

  a_pick_pending :
  assert property ((pick & ~pending_valid) == '0);

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block
    a_pending_kept :
    assert property (pending_valid[block] && !pick[block] |=> pending_valid[block])
    else $error("pending trigger of block %0d lost", block);

    a_overflow_counted :
    assert property (fire[block] && pending_valid[block] && !pick[block] |=> inc_pending_ovf != '0)
    else $error("pending overflow of block %0d not counted", block);

    a_pick_out :
    assert property (pick[block] |=> trig_valid && trig_block == BLOCK_W'(block));

    // With PILEUP_STEP at zero or above a block never triggers on two
    // consecutive strobes, so every record is served within eight clocks.
    a_served :
    assert property (pending_valid[block] |-> ##[0:NUM_BLOCKS-1] pick[block])
    else $error("pending trigger of block %0d waited too long", block);
  end

  // A record on its way to the queue must still lie beyond the decided index.
  a_decided_behind :
  assert property (trig_valid |-> $signed(trig_index - decided_index[trig_block]) > 0)
  else $error("decided index of block %0d covers a trigger not yet queued", trig_block);

  // ---------------------------------------------------------------------------
  // Dead strobes
  // ---------------------------------------------------------------------------
  coarse_t     accept_time;
  int unsigned ref_run;

  always_ff @(posedge clk) begin
    if (accept) begin
      accept_time <= now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_run <= 0;
    end else if (sum_valid) begin
      ref_run <= !run ? 0 : (ref_run == 255) ? 255 : ref_run + 1;
    end
  end

  a_dead_valid :
  assert property (dead_valid == (|dead_amount))
  else $error("dead valid does not match the amounts");

  a_dead_decided :
  assert property ($past(rst_n) && dead_valid |-> $past(sum_valid && run));

  a_dead_time :
  assert property ($past(rst_n) && dead_valid |-> dead_coarse == $past(accept_time))
  else $error("dead strobe time is not the accept time of its strobe");

  a_run_count :
  assert property (int'(run_length_q) == ref_run)
  else $error("count R %0d, reference %0d", run_length_q, ref_run);

  // The gate of R opens only in a decision that changes it, so a run at idle
  // leaves it shut once R reaches 255.
  a_run_gate :
  assert property (run_gate_enable && !cg_open |-> sum_valid &&
                   (run ? run_length_q != 8'd255 : run_length_q != 8'd0))
  else $error("gate of R open without a change");

  c_run_saturated :
  cover property (sum_valid && run && run_length_q == 8'd255);

endmodule

bind brg_adc_ingest brg_ingest_checker u_ingest_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .adc_strobe     (adc_strobe),
    .accept         (accept),
    .now            (now),
    .run            (cfg.run),
    .cg_open        (gate_forced),
    .run_gate_enable(u_run_gate.enable),
    .run_length_q   (run_length_q),
    .dead_valid     (dead.valid),
    .dead_coarse    (dead.coarse),
    .dead_amount    (dead.amount),
    .sum_valid      (stage_valid[STAGE_SUM]),
    .sample         (sample_q),
    .baseline       (baseline),
    .inc_strobe_err (inc_strobe_err),
    .fire           (fire),
    .pending_valid  (pending_valid),
    .pick           (pick),
    .inc_pending_ovf(inc_pending_ovf),
    .trig_valid     (trig_valid_q),
    .trig_block     (trig_q.block),
    .trig_index     (trig_q.index),
    .decided_index  (decided_q)
);
