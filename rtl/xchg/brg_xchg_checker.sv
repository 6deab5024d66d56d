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
    input logic                               sorted_valid,
    input beat_t                              sorted_beat,
    input logic                               export_single_queued,
    input logic                               local_push,
    input beat_t                              local_push_beat,
    input logic                               local_pop,
    input beat_t                              local_head,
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
    input logic                               merge_enable,
    input logic                               idle
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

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
  assert property (disable iff (!rst_n || !rst_n_q)
    m_exp_tvalid && !m_exp_tready |=> m_exp_tvalid && $stable(
      m_exp_tdata
  ))
  else $error("export beat changed or vanished before its handshake");

  a_export_type :
  assert property (
    disable iff (!rst_n || !rst_n_q)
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
    disable iff (!rst_n || !rst_n_q)
    m_exp_tvalid && m_exp_tready && export_last_valid
      |-> time_le(
      export_last, m_exp_tdata[LINK_TIME_LSB+:TIME_W]
  ))
  else $error("export went back in time");

  // ---------------------------------------------------------------------------
  // Exported singles
  // ---------------------------------------------------------------------------
  // Every single that the export queue takes leaves on the link in sorter
  // order, with the layer of the sorter's single in LINK_LAYER_BIT.
  localparam int SHADOW_DEPTH = 16;
  localparam int SHADOW_PTR_W = $clog2(SHADOW_DEPTH);

  single_t [SHADOW_DEPTH-1:0] shadow;
  logic    [SHADOW_PTR_W-1:0] shadow_head;
  logic    [SHADOW_PTR_W-1:0] shadow_tail;
  logic    [  SHADOW_PTR_W:0] shadow_count;
  logic                       export_single;
  single_t                    export_expected;

  assign export_single   = m_exp_tvalid && m_exp_tready
      && m_exp_tdata[LINK_TYPE_LSB+:2] == LINK_SINGLE;
  assign export_expected = shadow[shadow_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_head  <= '0;
      shadow_tail  <= '0;
      shadow_count <= '0;
    end else begin
      if (sorted_valid && export_single_queued) begin
        shadow[shadow_tail] <= sorted_beat.single;
        shadow_tail         <= shadow_tail + 1'b1;
      end
      if (export_single && shadow_count != '0) begin
        shadow_head <= shadow_head + 1'b1;
      end
      shadow_count <= shadow_count + (SHADOW_PTR_W + 1)'(sorted_valid && export_single_queued)
          - (SHADOW_PTR_W + 1)'(export_single && shadow_count != '0);
    end
  end

  a_export_single_queued :
  assert property (disable iff (!rst_n || !rst_n_q) export_single |-> shadow_count != '0)
  else $error("export single that the export queue never took");

  a_export_layer :
  assert property (
    disable iff (!rst_n || !rst_n_q)
    export_single && shadow_count != '0
      |-> m_exp_tdata[LINK_LAYER_BIT] == export_expected.layer)
  else $error("export single of crystal %0h with layer %0b, the sorter gave %0b",
              $sampled(export_expected.crystal), $sampled(m_exp_tdata[LINK_LAYER_BIT]),
              $sampled(export_expected.layer));

  a_export_fields :
  assert property (
    disable iff (!rst_n || !rst_n_q)
    export_single && shadow_count != '0
      |-> m_exp_tdata[LINK_TIME_LSB+:TIME_W] == export_expected.ts
      && m_exp_tdata[LINK_CRYSTAL_LSB+:CRYSTAL_W] == export_expected.crystal
      && m_exp_tdata[LINK_ENERGY_LSB+:ENERGY_W] == export_expected.energy)
  else $error("export single at %0h is not the next single that the sorter queued",
              $sampled(m_exp_tdata[LINK_TIME_LSB+:TIME_W]));

  a_export_watermark_layer :
  assert property (
    disable iff (!rst_n || !rst_n_q)
    m_exp_tvalid && m_exp_tdata[LINK_TYPE_LSB+:2] == LINK_WATERMARK |-> !m_exp_tdata[LINK_LAYER_BIT])
  else $error("export watermark with the layer bit set");

  // ---------------------------------------------------------------------------
  // Local merge FIFO
  // ---------------------------------------------------------------------------
  localparam int LOCAL_REF_DEPTH = 32;
  localparam int LOCAL_REF_PTR_W = $clog2(LOCAL_REF_DEPTH);

  beat_t                      local_ref[LOCAL_REF_DEPTH];
  logic [LOCAL_REF_PTR_W-1:0] local_ref_head;
  logic [LOCAL_REF_PTR_W-1:0] local_ref_tail;
  logic [  LOCAL_REF_PTR_W:0] local_ref_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_ref_head  <= '0;
      local_ref_tail  <= '0;
      local_ref_count <= '0;
    end else begin
      if (local_push) begin
        local_ref[local_ref_tail] <= local_push_beat;
        local_ref_tail            <= local_ref_tail + 1'b1;
      end
      if (local_pop) begin
        local_ref_head <= local_ref_head + 1'b1;
      end
      local_ref_count <= local_ref_count + (LOCAL_REF_PTR_W + 1)'(local_push)
          - (LOCAL_REF_PTR_W + 1)'(local_pop);
    end
  end

  a_local_room :
  assert property (disable iff (!rst_n) local_push |-> local_ref_count < (LOCAL_REF_PTR_W + 1)'(LOCAL_REF_DEPTH))
  else $error("local merge FIFO push beyond its depth");

  a_local_order :
  assert property (disable iff (!rst_n)
    local_pop |-> local_ref_count != '0 && local_head == local_ref[local_ref_head])
  else $error("local merge FIFO gave a beat other than the oldest one pushed");

  // ---------------------------------------------------------------------------
  // Import links
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < NUM_IMPORTS; i++) begin : g_import
    a_import_hold :
    assert property (
      disable iff (!rst_n || !rst_n_q)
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
    @(posedge gclk) disable iff (!rst_n || !rst_n_q)
    merged_valid && merge_last_valid |-> time_le(
      merge_last, merged_beat.single.ts
  ))
  else $error("merge output went back in time");

  a_merge_watermark_advances :
  assert property (
    @(posedge gclk) disable iff (!rst_n || !rst_n_q)
    merged_valid && merged_beat.wm && merge_last_valid
      |-> time_lt(
      merge_last, merged_beat.single.ts
  ))
  else $error("merge repeated a watermark");

  a_merge_rate :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    merged_valid |=> !merged_valid)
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
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q) $onehot0(take))
  else $error("merge took from more than one input in a clock");

  a_taken_emitted :
  assert property (
    @(posedge gclk) disable iff (!rst_n || !rst_n_q)
    taken_q |-> merged_valid && !merged_beat.wm && merged_beat.origin == taken_origin
      && merged_beat.single == taken_single)
  else $error("single taken from input %0d was not the next merged beat", taken_origin);

  a_emitted_taken :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    merged_valid && !merged_beat.wm |-> taken_q)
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
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    waiting ##1 waiting |=> !waiting)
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

  a_merge_not_idle :
  assert property (disable iff (!rst_n || !rst_n_q) merged_valid && $past(rst_n) |-> !$past(idle))
  else $error("merged beat %h after idle was reported", merged_beat.single.ts);

endmodule

bind brg_xchg brg_xchg_checker u_xchg_checker (
    .clk                 (clk),
    .gclk                (merge_clk),
    .rst_n               (rst_n),
    .time_load           (cmd.time_load),
    .sorted_valid        (sorted.valid),
    .sorted_beat         (sorted.data),
    .export_single_queued(export_single_queued),
    .local_push          (u_local_queue.fifo_push),
    .local_push_beat     (u_local_queue.fifo_data),
    .local_pop           (local_pop),
    .local_head          (local_beat),
    .m_exp_tvalid        (m_exp_tvalid),
    .m_exp_tready        (m_exp_tready),
    .m_exp_tdata         (m_exp_tdata),
    .s_imp_tvalid        (s_imp_tvalid),
    .s_imp_tready        (s_imp_tready),
    .s_imp_tdata         (s_imp_tdata),
    .merged_valid        (merged_valid),
    .merged_beat         (merged_beat),
    .entry               (entry),
    .take                (take),
    .merge_time          (merge_time),
    .merge_time_valid    (merge_time_valid),
    .membership_change   (|import_change),
    .merge_enable        (merge_enable),
    .idle                (idle)
);
