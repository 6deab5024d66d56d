// =============================================================================
// brg_ingest_block.sv : one block's baselines, sum and trigger state
// =============================================================================

module brg_ingest_block
  import brg_pkg::*;
(
    input  logic                                     sum_clk,
    input  logic                                     state_clk,
    input  logic                                     decision_clk,
    input  logic                                     rst_n,
    input  logic                                     run,
    input  logic                                     reject_both,
    input  logic       [ BLOCK_SUM_W-1:0]            trig_thresh,
    input  logic       [ BLOCK_SUM_W-1:0]            rearm_thresh,
    input  logic       [ BLOCK_SUM_W-1:0]            pileup_step,
    input  logic       [BASELINE_HOLD_W-1:0]         baseline_hold,
    input  logic       [FREEZE_MAX_W-1:0]            freeze_max,
    input  logic       [PILEUP_LEN_W-1:0]            pileup_len,
    input  logic                                     sum_load,
    input  logic                                     state_load,
    input  logic                                     sum_valid,
    input  logic       [PILEUP_LEN_W-1:0]            run_length,
    input  logic       [NUM_CHANNELS-1:0][ADC_W-1:0] sample,
    output baselines_t                               baseline,
    output logic                                     fire,
    output logic                                     tail,
    output logic                                     close,
    output logic       [DEAD_AMOUNT_W-1:0]           dead_amount,
    output logic                                     quiet
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int DIFF_W = BASELINE_W + 1;
  localparam int PAIR_W = DIFF_W + 1;
  localparam int TOTAL_W = PAIR_W + 1;
  localparam int LIMIT_W = BLOCK_SUM_W + 1;
  localparam int GAP_MAX = (1 << PILEUP_LEN_W) - 1;
  localparam logic [BASELINE_W-1:0] BASELINE_RESET = 'h8000;

  logic signed [     DIFF_W-1:0] diff       [NUM_CHANNELS];
  logic signed [     PAIR_W-1:0] pair       [           2];
  logic signed [    TOTAL_W-1:0] total;
  logic signed [BLOCK_SUM_W-1:0] sum;
  logic signed [    LIMIT_W-1:0] rise_limit;

  // ---------------------------------------------------------------------------
  // Arithmetic pipeline
  // ---------------------------------------------------------------------------

  // sample minus baseline, per lane
  // The samples hold until the next accepted strobe and the baselines change
  // only at the state stage, so these are the same values in the sum clock
  // and in the state clock of a strobe.
  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      diff[ch] = $signed({1'b0, sample[ch], {BASE_FRAC_W{1'b0}}}) - $signed({1'b0, baseline[ch]});
    end
  end

  // pair sums
  assign pair[0] = PAIR_W'(diff[0]) + PAIR_W'(diff[1]);
  assign pair[1] = PAIR_W'(diff[2]) + PAIR_W'(diff[3]);

  // The four differences are 17 bits each, so the shifted total always fits
  // 16 bits signed and the saturation can never act.
  assign total = TOTAL_W'(pair[0]) + TOTAL_W'(pair[1]);

  always_ff @(posedge sum_clk) begin
    if (sum_load) begin
      sum <= BLOCK_SUM_W'(total >>> BASE_FRAC_W);
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold and step decisions
  // ---------------------------------------------------------------------------
  logic                    armed;
  logic                    step_armed;
  logic                    prev_valid;
  logic                    above_trig;
  logic                    above_rearm;
  logic                    rise_high;
  logic                    threshold_hit;
  logic                    tail_hit;
  logic                    armed_next;
  logic                    step_armed_next;
  logic [PILEUP_LEN_W-1:0] gap;
  logic [PILEUP_LEN_W-1:0] gap_next;

  assign above_trig    = sum >= $signed(trig_thresh);
  assign above_rearm   = sum >= $signed(rearm_thresh);
  assign rise_high     = prev_valid && (LIMIT_W'(sum) > rise_limit);
  assign threshold_hit = armed && above_trig;
  assign tail_hit      = !armed && step_armed && rise_high;

  assign fire          = sum_valid && run && (threshold_hit || tail_hit);
  assign tail          = tail_hit;
  assign close         = gap < pileup_len;

  always_comb begin
    armed_next      = armed ? !above_trig : !above_rearm;
    step_armed_next = prev_valid && !rise_high && !threshold_hit && !tail_hit;
    gap_next        = gap;
    if (threshold_hit || tail_hit) begin
      gap_next = PILEUP_LEN_W'(1);
    end else if (gap != PILEUP_LEN_W'(GAP_MAX)) begin
      gap_next = gap + 1'b1;
    end
  end

  // The arm and step state tracks the sum even while RUN is low, so that
  // nothing fires on the first strobe after a start in the middle of a pulse.
  always_ff @(posedge decision_clk) begin
    if (!rst_n) begin
      armed      <= 1'b1;
      step_armed <= 1'b0;
      prev_valid <= 1'b0;
      gap        <= PILEUP_LEN_W'(GAP_MAX);
    end else if (state_load) begin
      armed      <= armed_next;
      step_armed <= step_armed_next;
      prev_valid <= 1'b1;
      gap        <= gap_next;
    end
  end

  always_ff @(posedge state_clk) begin
    if (state_load) begin
      rise_limit <= LIMIT_W'(sum) + LIMIT_W'($signed(pileup_step));
    end
  end

  // ---------------------------------------------------------------------------
  // Dead strobes
  // ---------------------------------------------------------------------------
  logic                     prev_close;
  logic                     keep;
  logic                     look_near;
  logic [PILEUP_LEN_W-1:0]  look_far;
  logic [PILEUP_LEN_W-1:0]  look;
  logic [PILEUP_LEN_W-1:0]  look_limit;
  logic [PILEUP_LEN_W-1:0]  beyond;
  logic [PILEUP_LEN_W-1:0]  run_before;

  // close flag of the last trigger decision, fired or not
  always_ff @(posedge decision_clk) begin
    if (!rst_n) begin
      prev_close <= 1'b0;
    end else if (state_load && (threshold_hit || tail_hit)) begin
      prev_close <= close;
    end
  end

  // A PILEUP_LEN of zero makes no strobe dead, so the look-back limit stays
  // at zero instead of wrapping.
  assign look_limit = (pileup_len == '0) ? '0 : pileup_len - 1'b1;
  assign beyond     = gap - pileup_len;
  assign run_before = run_length - 1'b1;

  assign keep       = close;
  assign look_near  = !prev_close && (gap < run_length);

  always_comb begin
    look_far = look_limit;
    if (beyond < look_far) begin
      look_far = beyond;
    end
    if (run_before < look_far) begin
      look_far = run_before;
    end
  end

  always_comb begin
    look = '0;
    if (reject_both && fire) begin
      look = close ? PILEUP_LEN_W'(look_near) : look_far;
    end
  end

  // A far look-back is below both PILEUP_LEN and 2^PILEUP_LEN_W - PILEUP_LEN,
  // and a close one is at most 1, so the top bit of look is never set.
  assign dead_amount = (sum_valid && run) ? DEAD_AMOUNT_W'(keep) + DEAD_AMOUNT_W'(look) : '0;

  logic unused_look_top;

  assign unused_look_top = look[PILEUP_LEN_W-1];

  // ---------------------------------------------------------------------------
  // Baseline freeze
  // ---------------------------------------------------------------------------
  logic                       want_freeze;
  logic                       limit_hit;
  logic                       hold;
  logic                       lifted;
  logic                       lifted_next;
  logic [BASELINE_HOLD_W-1:0] hold_count;
  logic [BASELINE_HOLD_W-1:0] hold_count_next;
  logic [   FREEZE_MAX_W-1:0] freeze_count;
  logic [   FREEZE_MAX_W-1:0] freeze_count_next;

  // A lifted block updates on every strobe, and its first strobe below
  // re-arm also clears the hold, so no freeze follows the lift.
  assign want_freeze = run && !lifted && (above_rearm || hold_count != '0);
  assign limit_hit   = want_freeze && (freeze_count >= freeze_max);
  assign hold        = want_freeze && !limit_hit;

  always_comb begin
    lifted_next       = run && (limit_hit || (lifted && above_rearm));
    freeze_count_next = hold ? freeze_count + 1'b1 : '0;
    if (!run || lifted) begin
      hold_count_next = '0;
    end else if (above_rearm) begin
      hold_count_next = baseline_hold;
    end else if (hold) begin
      hold_count_next = hold_count - 1'b1;
    end else begin
      hold_count_next = '0;
    end
  end

  always_ff @(posedge decision_clk) begin
    if (!rst_n) begin
      lifted       <= 1'b0;
      hold_count   <= '0;
      freeze_count <= '0;
    end else if (state_load) begin
      lifted       <= lifted_next;
      hold_count   <= hold_count_next;
      freeze_count <= freeze_count_next;
    end
  end

  always_ff @(posedge state_clk) begin
    if (!rst_n) begin
      baseline <= {NUM_CHANNELS{BASELINE_RESET}};
    end else if (state_load && !hold) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        baseline[ch] <= baseline[ch] + BASELINE_W'(diff[ch] >>> BASE_FRAC_W);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Quiet strobes
  // ---------------------------------------------------------------------------

  // A block at rest with its sum below both thresholds and no rise above
  // PILEUP_STEP leaves every register on decision_clk unchanged, so that
  // clock stays shut for the strobe when all blocks are quiet.
  assign quiet = prev_valid && armed && step_armed && !above_trig && !above_rearm && !rise_high &&
                 gap == PILEUP_LEN_W'(GAP_MAX) && !lifted && hold_count == '0 &&
                 freeze_count == '0;

endmodule
