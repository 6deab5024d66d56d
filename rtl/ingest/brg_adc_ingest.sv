// =============================================================================
// brg_adc_ingest.sv : ADC lanes, baselines and block triggers
// =============================================================================

module brg_adc_ingest
  import brg_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   cg_open,
    input  logic                                   test_cg_en,
    input  cfg_t                                   cfg,
    input  coarse_t                                now,
    input  logic                                   adc_strobe,
    input  logic             [NUM_LANES*ADC_W-1:0] adc_data,
           brg_ingest_if.src                       ingest,
           brg_dead_if.src                         dead,
           brg_tbl_if.unit                         tbl,
    output cnt_inc_t                               inc_triggers,
    output cnt_inc_t                               inc_tail_triggers,
    output cnt_inc_t                               inc_strobe_err,
    output cnt_inc_t                               inc_pending_ovf,
    output logic                                   idle
);

  // ---------------------------------------------------------------------------
  // Pipeline stages
  // ---------------------------------------------------------------------------
  // The sum is taken in the third clock after the accept clock, which keeps
  // the trigger decision in the fourth. Stages 1 and 2 load nothing.
  localparam int STAGE_SAMPLE = 0;
  localparam int STAGE_SUM = 3;
  localparam int STAGE_STATE = 4;
  localparam int NUM_STAGES = 5;

  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int TRIGGER_COUNT_W = $clog2(NUM_BLOCKS + 1);
  localparam int OVERFLOW_COUNT_W = $clog2(NUM_BLOCKS);
  localparam logic [ADC_W-1:0] OFFSET_BINARY = 'h800;

  logic                                  accept;
  logic                                  strobe_ready;
  logic                                  strobe_error;
  logic                                  strobe_error_q;
  logic    [  NUM_STAGES-1:0]            stage_load;
  logic    [  NUM_STAGES-1:0]            stage_enable;
  logic                                  gate_forced;
  logic    [  NUM_STAGES-1:0]            stage_valid;
  logic    [  NUM_BLOCKS-1:0]            quiet;
  logic    [SAMPLE_IDX_W-1:0]            index_q;
  coarse_t                               coarse_q;
  logic    [   NUM_LANES-1:0][ADC_W-1:0] sample_q;
  logic    [  NUM_BLOCKS-1:0]            fire;
  logic    [  NUM_BLOCKS-1:0]            record_load;
  logic    [  NUM_BLOCKS-1:0]            pending_valid;
  logic                                  trig_valid_q;
  logic                                  tbl_ack_q;

  // ---------------------------------------------------------------------------
  // Clock gates
  // ---------------------------------------------------------------------------
  logic                                  sample_clk;
  logic                                  sum_clk;
  logic                                  state_clk;
  logic                                  decision_clk;
  logic                                  decision_enable;
  logic                                  gclk;
  logic                                  record_clk;
  logic                                  decided_clk;
  logic                                  event_enable;
  logic                                  decided_enable;

  // stage k loads in the clock after stage k-1, the sample stage on accept
  assign stage_load   = {stage_valid[NUM_STAGES-2:0], accept};

  // Registers behind a working stage gate see an edge only in the clock in
  // which they load, so their enables are held high and stay still at idle.
  // A forced gate (CG_ENABLE clear, CG_FORCE, reset or test_cg_en) leaves the
  // choice to the stage flags.
  assign gate_forced  = cg_open || test_cg_en;
  assign stage_enable = gate_forced ? stage_load : '1;

  brg_clock_gate u_sample_gate (
      .clk        (clk),
      .enable     (stage_load[STAGE_SAMPLE] || cg_open),
      .test_enable(test_cg_en),
      .gclk       (sample_clk)
  );

  brg_clock_gate u_sum_gate (
      .clk        (clk),
      .enable     (stage_load[STAGE_SUM] || cg_open),
      .test_enable(test_cg_en),
      .gclk       (sum_clk)
  );

  brg_clock_gate u_state_gate (
      .clk        (clk),
      .enable     (stage_load[STAGE_STATE] || cg_open),
      .test_enable(test_cg_en),
      .gclk       (state_clk)
  );

  // trigger and freeze state, shut while every block is quiet
  assign decision_enable = stage_load[STAGE_STATE] && !(&quiet);

  brg_clock_gate u_decision_gate (
      .clk        (clk),
      .enable     (decision_enable || cg_open),
      .test_enable(test_cg_en),
      .gclk       (decision_clk)
  );

  // picker, counter strobes and table port
  assign event_enable = (|fire) || (|pending_valid) || trig_valid_q || strobe_error ||
                        strobe_error_q || tbl.req || tbl_ack_q || cg_open;

  brg_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (event_enable),
      .test_enable(test_cg_en),
      .gclk       (gclk)
  );

  brg_clock_gate u_record_gate (
      .clk        (clk),
      .enable     ((|fire) || cg_open),
      .test_enable(test_cg_en),
      .gclk       (record_clk)
  );

  // decided index, one clock after the block state and while records wait
  assign decided_enable = stage_valid[STAGE_STATE] || (|pending_valid) || trig_valid_q || cg_open;

  brg_clock_gate u_decided_gate (
      .clk        (clk),
      .enable     (decided_enable),
      .test_enable(test_cg_en),
      .gclk       (decided_clk)
  );

  // Count R of strobes decided with RUN set. It stops at 255 while running
  // and at 0 while stopped, so its gate stays shut at idle.
  localparam logic [PILEUP_LEN_W-1:0] RUN_LENGTH_MAX = '1;

  logic                    run_clk;
  logic                    run_change;
  logic                    run_enable;
  logic [PILEUP_LEN_W-1:0] run_length_q;
  logic [PILEUP_LEN_W-1:0] run_length;

  always_comb begin
    run_length = '0;
    if (cfg.run) begin
      run_length = (run_length_q == RUN_LENGTH_MAX) ? RUN_LENGTH_MAX : run_length_q + 1'b1;
    end
  end

  assign run_change = stage_valid[STAGE_SUM] && (run_length != run_length_q);
  assign run_enable = gate_forced ? run_change : 1'b1;

  brg_clock_gate u_run_gate (
      .clk        (clk),
      .enable     (run_change || cg_open),
      .test_enable(test_cg_en),
      .gclk       (run_clk)
  );

  always_ff @(posedge run_clk) begin
    if (!rst_n) begin
      run_length_q <= '0;
    end else if (run_enable) begin
      run_length_q <= run_length;
    end
  end

  // ---------------------------------------------------------------------------
  // Strobe acceptance
  // ---------------------------------------------------------------------------
  // An accepted strobe sits in the first STROBE_PERIOD - 1 stage flags, the
  // clocks in which a further strobe is too close.
  assign strobe_ready   = !(|stage_valid[STROBE_PERIOD-2:0]);
  assign accept         = rst_n && adc_strobe && strobe_ready;
  assign strobe_error   = rst_n && adc_strobe && !strobe_ready;
  assign inc_strobe_err = cnt_inc_t'(strobe_error_q);

  // The increment leaves a clock after the strobe, so that no path runs from
  // the adc_strobe pin through this unit into the counters.
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      strobe_error_q <= 1'b0;
    end else begin
      strobe_error_q <= strobe_error;
    end
  end

  // stage flags, free clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= stage_load;
    end
  end

  // The index resets to all ones, so the first accepted strobe gets index 0.
  always_ff @(posedge sample_clk) begin
    if (!rst_n) begin
      index_q <= '1;
    end else if (stage_enable[STAGE_SAMPLE]) begin
      index_q <= index_q + 1'b1;
    end
  end

  // Time and samples hold until the next accepted strobe, which is never
  // earlier than the decision stage of this one.
  always_ff @(posedge sample_clk) begin
    if (stage_enable[STAGE_SAMPLE]) begin
      coarse_q <= now;
      sample_q <= adc_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Sample store write
  // ---------------------------------------------------------------------------
  assign ingest.store_we    = stage_valid[STAGE_SAMPLE];
  assign ingest.store_index = index_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ingest.store_word[lane/NUM_CHANNELS][(lane%NUM_CHANNELS)*SAMPLE_W+:SAMPLE_W] =
          sample_q[lane] ^ OFFSET_BINARY;
    end
  end

  // ---------------------------------------------------------------------------
  // Block trigger units
  // ---------------------------------------------------------------------------
  baselines_t [NUM_BLOCKS-1:0] baseline;
  logic       [NUM_BLOCKS-1:0] tail;
  logic       [NUM_BLOCKS-1:0] close;
  logic       [NUM_BLOCKS-1:0][DEAD_AMOUNT_W-1:0] dead_amount;

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block
    brg_ingest_block u_block (
        .sum_clk      (sum_clk),
        .state_clk    (state_clk),
        .decision_clk (decision_clk),
        .rst_n        (rst_n),
        .run          (cfg.run),
        .reject_both  (cfg.reject_both),
        .trig_thresh  (cfg.trig_thresh[block]),
        .rearm_thresh (cfg.rearm_thresh[block]),
        .pileup_step  (cfg.pileup_step),
        .baseline_hold(cfg.baseline_hold),
        .freeze_max   (cfg.freeze_max),
        .pileup_len   (cfg.pileup_len),
        .sum_load     (stage_enable[STAGE_SUM]),
        .state_load   (stage_enable[STAGE_STATE]),
        .sum_valid    (stage_valid[STAGE_SUM]),
        .run_length   (run_length),
        .sample       (sample_q[block*NUM_CHANNELS+:NUM_CHANNELS]),
        .baseline     (baseline[block]),
        .fire         (fire[block]),
        .tail         (tail[block]),
        .close        (close[block]),
        .dead_amount  (dead_amount[block]),
        .quiet        (quiet[block])
    );
  end

  // ---------------------------------------------------------------------------
  // Pending registers and picker
  // ---------------------------------------------------------------------------

  // The block number is the register's own position, so it is not stored.
  typedef struct packed {
    logic [SAMPLE_IDX_W-1:0] index;
    coarse_t                 coarse;
    baselines_t              baseline;
    logic                    tail;
    logic                    close;
  } record_t;

  record_t [NUM_BLOCKS-1:0] pending;
  logic    [NUM_BLOCKS-1:0] pick;
  logic    [NUM_BLOCKS-1:0] overflow;
  logic    [   BLOCK_W-1:0] pick_block;
  trig_t                    trig_q;

  // lowest pending block first
  always_comb begin
    pick       = '0;
    pick_block = '0;
    for (int block = NUM_BLOCKS - 1; block >= 0; block--) begin
      if (pending_valid[block]) begin
        pick        = '0;
        pick[block] = 1'b1;
        pick_block  = BLOCK_W'(block);
      end
    end
  end

  assign overflow    = fire & pending_valid & ~pick;
  assign record_load = fire & ~overflow;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      pending_valid <= '0;
      trig_valid_q  <= 1'b0;
    end else begin
      pending_valid <= (pending_valid & ~pick) | record_load;
      trig_valid_q  <= |pending_valid;
    end
  end

  always_ff @(posedge record_clk) begin
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      if (record_load[block]) begin
        pending[block] <= '{
            index: index_q,
            coarse: coarse_q,
            baseline: baseline[block],
            tail: tail[block],
            close: close[block]
        };
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (|pending_valid) begin
      trig_q <= '{
          block: pick_block,
          index: pending[pick_block].index,
          coarse: pending[pick_block].coarse,
          baseline: pending[pick_block].baseline,
          tail: pending[pick_block].tail,
          close: pending[pick_block].close
      };
    end
  end

  assign ingest.trig_valid = trig_valid_q;
  assign ingest.trig       = trig_q;

  // ---------------------------------------------------------------------------
  // Decided index
  // ---------------------------------------------------------------------------
  logic [SAMPLE_IDX_W-1:0]                   completed_index;
  logic [  NUM_BLOCKS-1:0][SAMPLE_IDX_W-1:0] decided_q;

  always_ff @(posedge state_clk) begin
    if (!rst_n) begin
      completed_index <= '1;
    end else if (stage_enable[STAGE_STATE]) begin
      completed_index <= index_q;
    end
  end

  // The register delay keeps a record that sits in the picker output out of
  // the decided range until the queue has taken it.
  always_ff @(posedge decided_clk) begin
    if (!rst_n) begin
      decided_q <= '{default: '1};
    end else begin
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        decided_q[block] <= pending_valid[block] ? pending[block].index - 1'b1 : completed_index;
      end
    end
  end

  assign ingest.decided_index = decided_q;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  // The picked block always has room, so at most seven records overflow.
  logic [ TRIGGER_COUNT_W-1:0] trigger_count;
  logic [ TRIGGER_COUNT_W-1:0] tail_count;
  logic [OVERFLOW_COUNT_W-1:0] overflow_count;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      trigger_count  <= '0;
      tail_count     <= '0;
      overflow_count <= '0;
    end else begin
      trigger_count  <= TRIGGER_COUNT_W'($countones(fire & ~tail));
      tail_count     <= TRIGGER_COUNT_W'($countones(fire & tail));
      overflow_count <= OVERFLOW_COUNT_W'($countones(overflow));
    end
  end

  assign inc_triggers      = cnt_inc_t'(trigger_count);
  assign inc_tail_triggers = cnt_inc_t'(tail_count);
  assign inc_pending_ovf   = cnt_inc_t'(overflow_count);

  // ---------------------------------------------------------------------------
  // Baseline table, read only
  // ---------------------------------------------------------------------------
  logic [BASELINE_W-1:0] tbl_rdata_q;
  logic [    LANE_W-1:0] tbl_lane;

  assign tbl_lane = tbl.addr[LANE_W-1:0];

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      tbl_ack_q <= 1'b0;
    end else begin
      tbl_ack_q <= tbl.req;
    end
  end

  always_ff @(posedge gclk) begin
    if (tbl.req) begin
      tbl_rdata_q <= baseline[tbl_lane[LANE_W-1:CHANNEL_W]][tbl_lane[CHANNEL_W-1:0]];
    end
  end

  assign tbl.ack = tbl_ack_q;
  assign tbl.rdata = TBL_DATA_W'(tbl_rdata_q);

  assign idle = !(|pending_valid) && !trig_valid_q;

  // ---------------------------------------------------------------------------
  // Dead strobes
  // ---------------------------------------------------------------------------

  // The amounts of a decision are registered before they leave the unit, so
  // the trigger compares do not reach into brg_live's gate enable. They load
  // only near a trigger, and coarse_q still holds the strobe's time then.
  logic                                   dead_clk;
  logic                                   dead_decided;
  logic                                   dead_valid_q;
  coarse_t                                dead_coarse_q;
  logic [NUM_BLOCKS-1:0][DEAD_AMOUNT_W-1:0] dead_amount_q;

  assign dead_decided = |dead_amount;

  brg_clock_gate u_dead_gate (
      .clk        (clk),
      .enable     (dead_decided || dead_valid_q || cg_open),
      .test_enable(test_cg_en),
      .gclk       (dead_clk)
  );

  always_ff @(posedge dead_clk) begin
    if (!rst_n) begin
      dead_valid_q <= 1'b0;
    end else begin
      dead_valid_q <= dead_decided;
    end
  end

  always_ff @(posedge dead_clk) begin
    if (dead_decided) begin
      dead_coarse_q <= coarse_q;
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        dead_amount_q[block] <= dead_amount[block];
      end
    end
  end

  assign dead.valid  = dead_valid_q;
  assign dead.coarse = dead_coarse_q;

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_dead_amount
    assign dead.amount[block] = dead_valid_q ? dead_amount_q[block] : '0;
  end

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{cfg, tbl.we, tbl.sel, tbl.addr, tbl.wdata};

endmodule
