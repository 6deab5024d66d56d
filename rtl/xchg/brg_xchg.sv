// =============================================================================
// brg_xchg.sv : singles export, imports and merge
// =============================================================================

module brg_xchg
  import brg_pkg::*;
  import brg_xchg_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     cg_open,
    input  logic                                     test_cg_en,
    // The unit reads a few fields of the shared configuration and commands.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                     cfg,
    input  cmd_t                                     cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  coarse_t                                  now,
           brg_beat_if.dst                           sorted,
    output logic                                     m_exp_tvalid,
    input  logic                                     m_exp_tready,
    output logic            [            LINK_W-1:0] m_exp_tdata,
    input  logic            [       NUM_IMPORTS-1:0] s_imp_tvalid,
    output logic            [       NUM_IMPORTS-1:0] s_imp_tready,
    input  logic            [NUM_IMPORTS*LINK_W-1:0] s_imp_tdata,
           brg_merge_if.src                          merged,
    output logic            [       NUM_IMPORTS-1:0] import_stale,
    output cnt_inc_t                                 inc_export_singles,
    output cnt_inc_t                                 inc_export_drop,
    output cnt_inc_t                                 inc_local_ovf,
    output cnt_inc_t                                 inc_import_singles,
    output cnt_inc_t                                 inc_import_discard,
    output cnt_inc_t                                 inc_import_order,
    output cnt_inc_t                                 inc_import_stale,
    output logic                                     idle
);

  localparam int LOCAL_DEPTH = 32;
  localparam int SETTLE_CLOCKS = 3;
  localparam int SETTLE_W = 2;

  logic xclk;
  logic gclk;
  logic activity;
  logic [SETTLE_W-1:0] settle;

  // ---------------------------------------------------------------------------
  // Export
  // ---------------------------------------------------------------------------
  logic export_single_queued;
  logic export_single_dropped;
  logic export_busy;

  brg_xchg_export u_export (
      .clk           (gclk),
      .rst_n         (rst_n),
      .cg_open       (cg_open),
      .test_cg_en    (test_cg_en),
      .time_load     (cmd.time_load),
      .sector_id     (cfg.sector_id),
      .beat_valid    (sorted.valid),
      .beat          (sorted.data),
      .m_tvalid      (m_exp_tvalid),
      .m_tready      (m_exp_tready),
      .m_tdata       (m_exp_tdata),
      .single_queued (export_single_queued),
      .single_dropped(export_single_dropped),
      .busy          (export_busy)
  );

  // ---------------------------------------------------------------------------
  // Local merge input
  // ---------------------------------------------------------------------------
  logic                         local_pop;
  beat_t                        local_beat;
  logic                         local_empty;
  logic                         local_overflow;
  logic                         local_queue_busy;
  logic                         local_head_valid;
  single_t                      local_head;
  logic                         local_frontier_valid;
  time_t                        local_frontier_time;
  logic                         local_leaf_busy;
  logic      [LEAF_DROPS_W-1:0] unused_local_discarded;
  logic      [LEAF_DROPS_W-1:0] unused_local_order_drops;
  logic                         unused_local_queued;
  logic                         unused_local_moved;
  frontier_t [MERGE_INPUTS-1:0] entry;
  logic      [MERGE_INPUTS-1:0] take;
  time_t                        merge_time;
  logic                         merge_time_valid;
  logic                         merge_emit;

  brg_xchg_queue #(
      .DEPTH(LOCAL_DEPTH)
  ) u_local_queue (
      .clk           (gclk),
      .rst_n         (rst_n),
      .cg_open       (cg_open),
      .test_cg_en    (test_cg_en),
      .time_load     (cmd.time_load),
      .beat_valid    (sorted.valid),
      .beat          (sorted.data),
      .pop           (local_pop),
      .head          (local_beat),
      .empty         (local_empty),
      .single_queued (unused_local_queued),
      .single_dropped(local_overflow),
      .busy          (local_queue_busy)
  );

  brg_xchg_leaf u_local_leaf (
      .clk             (gclk),
      .rst_n           (rst_n),
      .clear           (cmd.time_load),
      .discard         (1'b0),
      .stale           (1'b0),
      .merge_time      (merge_time),
      .merge_time_valid(merge_time_valid),
      .fifo_empty      (local_empty),
      .fifo_beat       (local_beat),
      .fifo_pop        (local_pop),
      .take            (take[0]),
      .head_valid      (local_head_valid),
      .head            (local_head),
      .frontier_valid  (local_frontier_valid),
      .frontier_time   (local_frontier_time),
      .discarded       (unused_local_discarded),
      .order_drops     (unused_local_order_drops),
      .moved           (unused_local_moved),
      .busy            (local_leaf_busy)
  );

  always_comb begin
    entry[0].rank    = local_frontier_valid ? RANK_TIME : RANK_BLOCK;
    entry[0].single  = local_head_valid;
    entry[0].owned   = 1'b0;
    entry[0].origin  = '0;
    entry[0].head    = local_head;
    entry[0].head.ts = local_frontier_time;
  end

  // ---------------------------------------------------------------------------
  // Stale limits
  // ---------------------------------------------------------------------------
  // The copies of L + STALE_LIMIT and STALE_LIMIT load only when a register
  // write changes them, behind a gate of their own that opens only then. The
  // rearm flag follows in the next clock, when the copies hold the new values,
  // and the gate stays open one more clock to clear it.
  logic        [STALE_OFFSET_W-1:0] offset_next;
  logic        [STALE_OFFSET_W-1:0] stale_offset;
  logic        [STALE_OFFSET_W-1:0] bound_offset;
  logic        [ STALE_LIMIT_W-1:0] stale_limit;
  logic signed [STALE_OFFSET_W-1:0] limit_step;
  logic                             limits_change;
  logic                             limits_clk;
  logic                             limits_enable;
  logic                             stale_rearm;

  assign offset_next   = STALE_OFFSET_W'(cfg.sort_latency) + STALE_OFFSET_W'(cfg.stale_limit);
  assign limits_change = offset_next != stale_offset || cfg.stale_limit != stale_limit;

  assign limits_enable = limits_change || stale_rearm || !rst_n || cg_open;

  brg_clock_gate u_limits_gate (
      .clk        (xclk),
      .enable     (limits_enable),
      .test_enable(test_cg_en),
      .gclk       (limits_clk)
  );

  always_ff @(posedge limits_clk) begin
    if (!rst_n || limits_change) begin
      stale_offset <= offset_next;
      stale_limit  <= cfg.stale_limit;
      limit_step   <= signed'(STALE_OFFSET_W'(cfg.stale_limit) - STALE_OFFSET_W'(stale_limit));
    end
  end

  always_ff @(posedge limits_clk) begin
    if (!rst_n) begin
      stale_rearm <= 1'b0;
    end else begin
      stale_rearm <= limits_change;
    end
  end

  // The bound takes the offset of the clock before, so a new offset reaches
  // it in the clock after the rearm clock. The gate is open in both clocks.
  always_ff @(posedge limits_clk) begin
    if (!rst_n) begin
      bound_offset <= offset_next;
    end else begin
      bound_offset <= stale_offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Stale bound
  // ---------------------------------------------------------------------------
  // The bound is now - L - STALE_LIMIT of the clock before. It is formed from
  // the ungated now, because every import gate reads it and a registered copy
  // would need the free clock. now advances by one in every clock but the one
  // after reset or a time load, when stale_time_valid is clear.
  coarse_t stale_time;
  logic    stale_time_valid;
  coarse_t wait_time;

  assign stale_time = now - COARSE_W'(bound_offset) - COARSE_W'(1);

  // The deadline of a wait for a first beat, now + STALE_LIMIT, is formed
  // once for the imports that arm in this clock.
  assign wait_time = now + COARSE_W'(stale_limit);

  // ---------------------------------------------------------------------------
  // Imports
  // ---------------------------------------------------------------------------
  logic    [NUM_IMPORTS-1:0]                   import_change;
  logic    [NUM_IMPORTS-1:0]                   import_stale_rise;
  logic    [NUM_IMPORTS-1:0]                   import_single;
  logic    [NUM_IMPORTS-1:0]                   import_open;
  logic    [NUM_IMPORTS-1:0]                   import_enable;
  logic    [NUM_IMPORTS-1:0]                   import_behind_due;
  logic                                        behind_due_q;
  logic    [NUM_IMPORTS-1:0]                   import_entry_change;
  logic    [NUM_IMPORTS-1:0]                   import_busy;
  logic    [NUM_IMPORTS-1:0][LEAF_DROPS_W-1:0] import_discarded;
  logic    [NUM_IMPORTS-1:0][LEAF_DROPS_W-1:0] import_order_errors;

  for (genvar i = 0; i < NUM_IMPORTS; i++) begin : g_import
    brg_xchg_import #(
        .INDEX(i)
    ) u_import (
        .clk              (clk),
        .gate_clk         (xclk),
        .rst_n            (rst_n),
        .cg_open          (cg_open),
        .test_cg_en       (test_cg_en),
        .time_load        (cmd.time_load),
        .run              (cfg.run),
        .link_enable      (cfg.imports[i].enable),
        .link_owned       (cfg.imports[i].owned),
        .now              (now),
        .wait_time        (wait_time),
        .limit_step       (limit_step),
        .stale_rearm      (stale_rearm),
        .stale_time       (stale_time),
        .stale_time_valid (stale_time_valid),
        .stale_offset     (stale_offset),
        .merge_time       (merge_time),
        .merge_time_valid (merge_time_valid),
        .merge_emit       (merge_emit),
        .behind_due_any   (behind_due_q),
        .s_tvalid         (s_imp_tvalid[i]),
        .s_tready         (s_imp_tready[i]),
        .s_tdata          (s_imp_tdata[i*LINK_W+:LINK_W]),
        .take             (take[i+1]),
        .entry            (entry[i+1]),
        .membership_change(import_change[i]),
        .stale            (import_stale[i]),
        .stale_rise       (import_stale_rise[i]),
        .single_accepted  (import_single[i]),
        .discarded        (import_discarded[i]),
        .order_errors     (import_order_errors[i]),
        .behind_due       (import_behind_due[i]),
        .gate_enable      (import_enable[i]),
        .gate_open        (import_open[i]),
        .entry_change     (import_entry_change[i]),
        .busy             (import_busy[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Merge tree
  // ---------------------------------------------------------------------------
  logic                      merged_valid;
  mbeat_t                    merged_beat;
  logic                      merge_clk;
  logic                      merge_busy;
  logic                      merge_wake;
  logic                      merge_enable;
  logic                      unit_open_q;
  logic   [MERGE_INPUTS-1:0] input_change;
  logic   [      GROUPS-1:0] group_enable;
  logic   [      GROUPS-1:0] group_clk;

  // Local entry changes only in the clock after the unit gate was open
  assign input_change = {import_entry_change, unit_open_q};

  // Every group enable also opens the merge gate, so the group gates hang
  // below it. The snapshots also load in the first clock after reset or a
  // time load, when stale_time_valid is clear, because reset leaves the
  // import entries without a change flag.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group_gate
    assign group_enable[g] = |input_change[g*NODE_INPUTS+:NODE_INPUTS] || !stale_time_valid
        || !rst_n || cg_open;

    brg_clock_gate u_group_gate (
        .clk        (merge_clk),
        .enable     (group_enable[g]),
        .test_enable(test_cg_en),
        .gclk       (group_clk[g])
    );
  end

  // An emit can follow a snapshot load or the return of level_valid by one
  // clock, so the wake flop holds the gate open for that clock.
  always_ff @(posedge merge_clk) begin
    if (!rst_n) begin
      merge_wake <= 1'b1;
    end else begin
      merge_wake <= |group_enable || merge_busy;
    end
  end

  assign merge_enable = |group_enable || merge_busy || merge_wake || cmd.time_load || !rst_n
      || cg_open;

  brg_clock_gate u_merge_gate (
      .clk        (xclk),
      .enable     (merge_enable),
      .test_enable(test_cg_en),
      .gclk       (merge_clk)
  );

  brg_xchg_merge u_merge (
      .clk              (merge_clk),
      .group_clk        (group_clk),
      .rst_n            (rst_n),
      .time_load        (cmd.time_load),
      .entry            (entry),
      .membership_change(|import_change),
      .take             (take),
      .emitting         (merge_emit),
      .merged_valid     (merged_valid),
      .merged_beat      (merged_beat),
      .merge_time       (merge_time),
      .merge_time_valid (merge_time_valid),
      .stale_time_valid (stale_time_valid),
      .busy             (merge_busy)
  );

  assign merged.valid = merged_valid;
  assign merged.data  = merged_beat;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  cnt_inc_t import_discard_sum;
  cnt_inc_t import_order_sum;
  cnt_inc_t import_single_sum;
  cnt_inc_t import_stale_sum;

  always_comb begin
    import_discard_sum = '0;
    import_order_sum   = '0;
    import_single_sum  = '0;
    import_stale_sum   = '0;
    for (int i = 0; i < NUM_IMPORTS; i++) begin
      import_discard_sum += cnt_inc_t'(import_discarded[i]);
      import_order_sum += cnt_inc_t'(import_order_errors[i]);
      import_single_sum += cnt_inc_t'(import_single[i]);
      import_stale_sum += cnt_inc_t'(import_stale_rise[i]);
    end
  end

  // Each register is as wide as its largest increment: one from the export
  // and local FIFOs, eight from the import sums of one-bit strobes.
  localparam int IMPORT_SUM_W = $clog2(NUM_IMPORTS + 1);

  logic                    export_single_q;
  logic                    export_drop_q;
  logic                    local_ovf_q;
  logic [IMPORT_SUM_W-1:0] import_single_q;
  logic [IMPORT_SUM_W-1:0] import_stale_q;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      export_single_q <= 1'b0;
      export_drop_q   <= 1'b0;
      local_ovf_q     <= 1'b0;
    end else begin
      export_single_q <= export_single_queued;
      export_drop_q   <= export_single_dropped;
      local_ovf_q     <= local_overflow;
    end
  end

  // Import events come only in clocks in which their import gate is open
  logic import_counting;
  logic count_enable;
  logic count_clk;

  assign import_counting = |{import_single_q, inc_import_discard, inc_import_order, import_stale_q};
  assign count_enable    = |import_open || import_counting || !rst_n || cg_open;

  brg_clock_gate u_count_gate (
      .clk        (xclk),
      .enable     (count_enable),
      .test_enable(test_cg_en),
      .gclk       (count_clk)
  );

  always_ff @(posedge count_clk) begin
    if (!rst_n) begin
      import_single_q    <= '0;
      import_stale_q     <= '0;
      inc_import_discard <= '0;
      inc_import_order   <= '0;
    end else begin
      import_single_q    <= IMPORT_SUM_W'(import_single_sum);
      import_stale_q     <= IMPORT_SUM_W'(import_stale_sum);
      inc_import_discard <= import_discard_sum;
      inc_import_order   <= import_order_sum;
    end
  end

  assign inc_export_singles = cnt_inc_t'(export_single_q);
  assign inc_export_drop    = cnt_inc_t'(export_drop_q);
  assign inc_local_ovf      = cnt_inc_t'(local_ovf_q);
  assign inc_import_singles = cnt_inc_t'(import_single_q);
  assign inc_import_stale   = cnt_inc_t'(import_stale_q);

  // ---------------------------------------------------------------------------
  // Clock gate and status
  // ---------------------------------------------------------------------------
  logic counting;
  logic local_busy;
  logic unit_enable;

  assign counting   = |{export_single_q, export_drop_q, local_ovf_q};
  assign local_busy = export_busy || local_queue_busy || local_leaf_busy;

  // The gate stays open a few clocks after the last activity
  logic raw_activity;

  assign raw_activity = sorted.valid || local_busy || counting || import_counting || cmd.time_load;
  assign activity = raw_activity || settle != '0;

  // unit_open_q sits behind the unit gate, which stays open one clock after
  // the activity to clear it.
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      unit_open_q <= 1'b1;
    end else begin
      unit_open_q <= activity || cg_open || test_cg_en;
    end
  end

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (raw_activity) begin
      settle <= SETTLE_W'(SETTLE_CLOCKS);
    end else if (settle != '0) begin
      settle <= settle - 1'b1;
    end
  end

  assign unit_enable = activity || cg_open || unit_open_q;

  brg_clock_gate u_clock_gate (
      .clk        (xclk),
      .enable     (unit_enable),
      .test_enable(test_cg_en),
      .gclk       (gclk)
  );

  // Merge output behind a member
  // A frontier ahead of the merge output is still to be emitted. The flag
  // also takes the busy terms, because a watermark that leaves a FIFO moves
  // its frontier in the next clock. Its inputs change only after a clock of
  // a gate below xclk, so it loads on xclk, which stays open one clock after
  // such a clock.
  logic [MERGE_INPUTS-1:0] member_ahead;
  logic                    merge_behind;

  always_comb begin
    for (int i = 0; i < MERGE_INPUTS; i++) begin
      member_ahead[i] = entry[i].rank == RANK_TIME
          && (!merge_time_valid || time_lt(merge_time, entry[i].head.ts));
    end
  end

  always_ff @(posedge xclk) begin
    if (!rst_n) begin
      merge_behind <= 1'b0;
    end else begin
      merge_behind <= |member_ahead || local_busy || |import_busy;
    end
  end

  assign idle = !local_busy && !(|import_busy) && !merged_valid && !merge_behind;

  // ---------------------------------------------------------------------------
  // Unit clock gate
  // ---------------------------------------------------------------------------
  // Every other gate of the unit hangs below this one, which opens when any
  // of them does and one clock after. Only the behind flag of the imports
  // stays on the free clock, because a deadline falls due while every gate
  // is shut.
  logic xchg_enable;
  logic xchg_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      behind_due_q <= 1'b0;
    end else begin
      behind_due_q <= |import_behind_due;
    end
  end

  assign xchg_enable = |import_enable || merge_enable || unit_enable || count_enable
      || limits_enable;

  always_ff @(posedge xclk) begin
    if (!rst_n) begin
      xchg_open_q <= 1'b1;
    end else begin
      xchg_open_q <= xchg_enable;
    end
  end

  brg_clock_gate u_xchg_gate (
      .clk        (clk),
      .enable     (xchg_enable || xchg_open_q),
      .test_enable(test_cg_en),
      .gclk       (xclk)
  );

endmodule
