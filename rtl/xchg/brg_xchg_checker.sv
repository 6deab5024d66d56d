// =============================================================================
// brg_xchg_checker.sv : link, order and rate checks for brg_xchg
// =============================================================================

module brg_xchg_checker
  import brg_pkg::*;
  import brg_xchg_pkg::*;
(
    input logic                               clk,
    input logic                               gclk,
    input logic                               rst_n,
    input logic                               time_load,
    input logic                               m_exp_tvalid,
    input logic                               m_exp_tready,
    input logic      [            LINK_W-1:0] m_exp_tdata,
    input logic      [       NUM_IMPORTS-1:0] s_imp_tvalid,
    input logic      [       NUM_IMPORTS-1:0] s_imp_tready,
    input logic      [NUM_IMPORTS*LINK_W-1:0] s_imp_tdata,
    input logic                               merged_valid,
    input mbeat_t                             merged_beat,
    input frontier_t [      MERGE_INPUTS-1:0] entry,
    input logic      [      MERGE_INPUTS-1:0] take,
    input time_t                              merge_time,
    input logic                               merge_time_valid,
    input logic                               membership_change,
    input logic                               merge_enable
);

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Reset behaviour
  // ---------------------------------------------------------------------------
  a_import_ready_in_reset :
  assert property (!rst_n |-> s_imp_tready == '0)
  else $error("import ready while in reset");

  a_export_idle_in_reset :
  assert property (!rst_n || $past(!rst_n) |-> !m_exp_tvalid)
  else $error("export valid in reset or in the clock after it");

  // ---------------------------------------------------------------------------
  // Export link
  // ---------------------------------------------------------------------------
  a_export_hold :
  assert property (disable iff (!rst_n) m_exp_tvalid && !m_exp_tready |=> m_exp_tvalid && $stable(
      m_exp_tdata
  ))
  else $error("export beat changed or vanished before its handshake");

  a_export_type :
  assert property (
    disable iff (!rst_n)
    m_exp_tvalid |-> m_exp_tdata[LINK_TYPE_LSB+:2] inside {LINK_SINGLE, LINK_WATERMARK})
  else $error("export beat of an invalid type");

  time_t export_last;
  logic  export_last_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || time_load) begin
      export_last_valid <= 1'b0;
    end else if (m_exp_tvalid && m_exp_tready) begin
      export_last_valid <= 1'b1;
      export_last       <= m_exp_tdata[LINK_TIME_LSB+:TIME_W];
    end
  end

  a_export_monotonic :
  assert property (
    disable iff (!rst_n)
    m_exp_tvalid && m_exp_tready && export_last_valid
      |-> time_le(
      export_last, m_exp_tdata[LINK_TIME_LSB+:TIME_W]
  ))
  else $error("export went back in time");

  // ---------------------------------------------------------------------------
  // Import links
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < NUM_IMPORTS; i++) begin : g_import
    a_import_hold :
    assert property (
      disable iff (!rst_n)
      s_imp_tvalid[i] && !s_imp_tready[i]
        |=> s_imp_tvalid[i] && $stable(
        s_imp_tdata[i*LINK_W+:LINK_W]
    ))
    else $error("import %0d beat changed or vanished before its handshake", i);
  end

  // ---------------------------------------------------------------------------
  // Merge output
  // ---------------------------------------------------------------------------
  time_t merge_last;
  logic  merge_last_valid;

  always_ff @(posedge gclk) begin
    if (!rst_n || time_load) begin
      merge_last_valid <= 1'b0;
    end else if (merged_valid) begin
      merge_last_valid <= 1'b1;
      merge_last       <= merged_beat.single.ts;
    end
  end

  a_merge_monotonic :
  assert property (
    @(posedge gclk) disable iff (!rst_n)
    merged_valid && merge_last_valid |-> time_le(
      merge_last, merged_beat.single.ts
  ))
  else $error("merge output went back in time");

  a_merge_watermark_advances :
  assert property (
    @(posedge gclk) disable iff (!rst_n)
    merged_valid && merged_beat.wm && merge_last_valid
      |-> time_lt(
      merge_last, merged_beat.single.ts
  ))
  else $error("merge repeated a watermark");

  a_merge_rate :
  assert property (@(posedge gclk) disable iff (!rst_n) merged_valid |=> !merged_valid)
  else $error("merge emitted beats on consecutive clocks");

  // ---------------------------------------------------------------------------
  // Takes and emitted singles
  // ---------------------------------------------------------------------------
  // A take in the clock of a time load is not followed, because the load
  // clears the merge output.
  logic                taken_q;
  logic [ORIGIN_W-1:0] taken_origin;
  single_t             taken_single;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= take != '0 && !time_load;
    end
    for (int i = 0; i < MERGE_INPUTS; i++) begin
      if (take[i]) begin
        taken_origin <= ORIGIN_W'(i);
        taken_single <= entry[i].head;
      end
    end
  end

  a_take_one :
  assert property (@(posedge gclk) disable iff (!rst_n) $onehot0(take))
  else $error("merge took from more than one input in a clock");

  a_taken_emitted :
  assert property (
    @(posedge gclk) disable iff (!rst_n)
    taken_q |-> merged_valid && !merged_beat.wm && merged_beat.origin == taken_origin
      && merged_beat.single == taken_single)
  else $error("single taken from input %0d was not the next merged beat", taken_origin);

  a_emitted_taken :
  assert property (@(posedge gclk) disable iff (!rst_n) merged_valid && !merged_beat.wm |-> taken_q)
  else $error("merged single without a take");

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // A member is ready when it holds a single or its frontier is valid and
  // beyond the merge output. Inputs outside the tree are not members.
  logic all_ready;
  logic waiting;

  always_comb begin
    all_ready = 1'b1;
    for (int i = 0; i < MERGE_INPUTS; i++) begin
      if (entry[i].rank != RANK_ABSENT && !entry[i].single
          && !(entry[i].rank == RANK_TIME
               && (!merge_time_valid || time_lt(merge_time, entry[i].head.ts)))) begin
        all_ready = 1'b0;
      end
    end
  end

  assign waiting = all_ready && !merged_valid && !membership_change && !time_load;

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) waiting ##1 waiting |=> !waiting)
  else $error("merge held a beat three clocks with every member ready");

  // ---------------------------------------------------------------------------
  // Merge clock gate
  // ---------------------------------------------------------------------------
  // The merge registers see an edge only while their gate is enabled, so a
  // take or an output beat in a closed clock would be lost or repeated.
  a_take_gate_open :
  assert property (|take |-> merge_enable)
  else $error("merge take while the merge gate is closed");

  a_output_gate_open :
  assert property (merged_valid |-> merge_enable)
  else $error("merged beat while the merge gate is closed");

endmodule

bind brg_xchg brg_xchg_checker u_xchg_checker (
    .clk              (clk),
    .gclk             (merge_clk),
    .rst_n            (rst_n),
    .time_load        (cmd.time_load),
    .m_exp_tvalid     (m_exp_tvalid),
    .m_exp_tready     (m_exp_tready),
    .m_exp_tdata      (m_exp_tdata),
    .s_imp_tvalid     (s_imp_tvalid),
    .s_imp_tready     (s_imp_tready),
    .s_imp_tdata      (s_imp_tdata),
    .merged_valid     (merged_valid),
    .merged_beat      (merged_beat),
    .entry            (entry),
    .take             (take),
    .merge_time       (merge_time),
    .merge_time_valid (merge_time_valid),
    .membership_change(|import_change),
    .merge_enable     (|group_enable || merge_busy || merge_wake || cmd.time_load || !rst_n || cg_open)
);
