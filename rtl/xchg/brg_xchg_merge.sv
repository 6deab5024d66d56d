// =============================================================================
// brg_xchg_merge.sv : nine-input tournament merge
// =============================================================================

module brg_xchg_merge
  import brg_pkg::*;
  import brg_xchg_pkg::*;
(
    input logic              clk,
    input logic [GROUPS-1:0] group_clk,
    input logic              rst_n,
    input logic              time_load,

    input  frontier_t [MERGE_INPUTS-1:0] entry,
    input  logic                         membership_change,
    output logic      [MERGE_INPUTS-1:0] take,
    output logic                         emitting,

    output logic   merged_valid,
    output mbeat_t merged_beat,
    output time_t  merge_time,
    output logic   merge_time_valid,
    output logic   stale_time_valid,
    output logic   busy
);

  // ---------------------------------------------------------------------------
  // Stale bound valid
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || time_load) begin
      stale_time_valid <= 1'b0;
    end else begin
      stale_time_valid <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // First level
  // ---------------------------------------------------------------------------
  frontier_t [GROUPS-1:0] group_winner;
  frontier_t [GROUPS-1:0] group_winner_q;
  logic                   level_valid;
  logic                   emit;

  for (genvar g = 0; g < GROUPS; g++) begin : g_level1
    logic [BRANCH_W-1:0] unused_branch;

    brg_xchg_node u_node (
        .contender(entry[g*NODE_INPUTS+:NODE_INPUTS]),
        .branch   (unused_branch),
        .winner   (group_winner[g])
    );
  end

  // A snapshot taken in the clock of an emit, or before an input joined or
  // left, is not used. Frontiers only rise otherwise, so a one-clock-old
  // snapshot still names a safe winner.
  always_ff @(posedge clk) begin
    if (!rst_n || time_load) begin
      level_valid <= 1'b0;
    end else begin
      level_valid <= !emit;
    end
  end

  // Each snapshot has its own clock, which runs only when an input of its
  // group may have changed.
  for (genvar g = 0; g < GROUPS; g++) begin : g_snapshot
    frontier_t snapshot;

    always_ff @(posedge group_clk[g]) begin
      snapshot <= group_winner[g];
    end

    assign group_winner_q[g] = snapshot;
  end

  // ---------------------------------------------------------------------------
  // Second level and decision
  // ---------------------------------------------------------------------------
  logic      [   BRANCH_W-1:0] final_branch;
  frontier_t                   final_winner;
  logic      [2**BRANCH_W-1:0] advances;
  logic                        act;
  logic                        emit_single;
  logic                        emit_watermark;

  brg_xchg_node u_final (
      .contender(group_winner_q),
      .branch   (final_branch),
      .winner   (final_winner)
  );

  // unused branch codes never advance
  always_comb begin
    advances = '0;
    for (int g = 0; g < GROUPS; g++) begin
      advances[g] = !merge_time_valid || time_lt(merge_time, group_winner_q[g].head.ts);
    end
  end

  assign act            = level_valid && !membership_change && final_winner.rank == RANK_TIME;
  assign emit_single    = act && final_winner.single;
  assign emit_watermark = act && !final_winner.single && advances[final_branch];
  assign emit           = emit_single || emit_watermark;
  assign emitting       = emit;

  always_comb begin
    take = '0;
    if (emit_single) begin
      take[final_winner.origin] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || time_load) begin
      merged_valid     <= 1'b0;
      merge_time_valid <= 1'b0;
    end else begin
      merged_valid <= emit;
      if (emit) begin
        merge_time_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      merged_beat.wm     <= emit_watermark;
      merged_beat.single <= final_winner.head;
      merged_beat.origin <= emit_single ? final_winner.origin : '0;
      merged_beat.owned  <= emit_single && final_winner.owned;
      merge_time         <= final_winner.head.ts;
      if (emit_watermark) begin
        merged_beat.single.crystal <= '0;
        merged_beat.single.layer   <= 1'b0;
        merged_beat.single.energy  <= '0;
      end
    end
  end

  assign busy = merged_valid || !level_valid || !stale_time_valid;

endmodule
