// =============================================================================
// brg_xchg_merge_formal.sv : proof harness of the tournament merge
// =============================================================================

module brg_xchg_merge_formal
  import brg_pkg::*;
  import brg_xchg_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [MERGE_INPUTS-1:0]               fifo_empty,
    input logic [MERGE_INPUTS-1:0]               fifo_wm,
    input logic [MERGE_INPUTS-1:0][         3:0] fifo_step,
    input logic [MERGE_INPUTS-1:0][         1:0] fifo_frac,
    input logic [MERGE_INPUTS-1:0][ENERGY_W-1:0] fifo_energy,
    input logic [MERGE_INPUTS-1:0]               fifo_layer
);

  // Members are the local input, import 0 beside it in the first group, and
  // one import in each other group. The other imports are disabled.
  localparam logic [MERGE_INPUTS-1:0] PRESENT = 9'b1_0001_0011;

  localparam int WAIT_W = 3;
  localparam int PROGRESS_BOUND = 3;

  // Beats lie a few periods after a base just before the wrap.
  localparam time_t BASE_TIME = coarse_to_time('1 - COARSE_W'(3));

  // ---------------------------------------------------------------------------
  // Symbolic constants
  // ---------------------------------------------------------------------------
  // Registers without reset or input keep a free initial value for the whole
  // trace, which makes them symbolic constants.
  logic [MERGE_INPUTS-1:0] owned;
  logic [    ENERGY_W-1:0] marker;

  always_ff @(posedge clk) begin
    owned   <= owned;
    marker  <= marker;
  end

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Leaves
  // ---------------------------------------------------------------------------
  frontier_t [MERGE_INPUTS-1:0] entry;
  logic      [MERGE_INPUTS-1:0] take;
  logic      [MERGE_INPUTS-1:0] fifo_pop;
  logic      [MERGE_INPUTS-1:0] head_valid;
  single_t   [MERGE_INPUTS-1:0] head;
  logic      [MERGE_INPUTS-1:0] frontier_valid;
  time_t     [MERGE_INPUTS-1:0] frontier_time;
  beat_t     [MERGE_INPUTS-1:0] fifo_beat;
  time_t                        merge_time;
  logic                         merge_time_valid;

  for (genvar i = 0; i < MERGE_INPUTS; i++) begin : g_input
    logic [1:0] unused_discarded;
    logic [1:0] unused_order_drops;
    logic       unused_busy;
    logic       unused_moved;

    always_comb begin
      fifo_beat[i].wm             = fifo_wm[i];
      fifo_beat[i].single.ts      = BASE_TIME + time_t'({fifo_step[i], FRAC_W'(fifo_frac[i])});
      fifo_beat[i].single.crystal = CRYSTAL_W'(i);
      fifo_beat[i].single.layer   = !fifo_wm[i] && fifo_layer[i];
      fifo_beat[i].single.energy  = fifo_wm[i] ? '0 : fifo_energy[i];
    end

    brg_xchg_leaf u_leaf (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (1'b0),
        .discard         (1'b0),
        .stale           (1'b0),
        .merge_time      (merge_time),
        .merge_time_valid(merge_time_valid),
        .fifo_empty      (fifo_empty[i]),
        .fifo_beat       (fifo_beat[i]),
        .fifo_pop        (fifo_pop[i]),
        .take            (take[i]),
        .head_valid      (head_valid[i]),
        .head            (head[i]),
        .frontier_valid  (frontier_valid[i]),
        .frontier_time   (frontier_time[i]),
        .discarded       (unused_discarded),
        .order_drops     (unused_order_drops),
        .moved           (unused_moved),
        .busy            (unused_busy)
    );

    always_comb begin
      entry[i].single  = head_valid[i];
      entry[i].owned   = i != 0 && owned[i];
      entry[i].origin  = ORIGIN_W'(i);
      entry[i].head    = head[i];
      entry[i].head.ts = frontier_time[i];
      if (!PRESENT[i]) begin
        entry[i].rank = RANK_ABSENT;
      end else if (!frontier_valid[i]) begin
        entry[i].rank = RANK_BLOCK;
      end else begin
        entry[i].rank = RANK_TIME;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------
  logic   merged_valid;
  mbeat_t merged_beat;
  logic   unused_stale_time_valid;
  logic   unused_busy;

  brg_xchg_merge u_merge (
      .clk              (clk),
      .group_clk        ({GROUPS{clk}}),
      .rst_n            (rst_n),
      .time_load        (1'b0),
      .entry            (entry),
      .membership_change(1'b0),
      .take             (take),
      .merged_valid     (merged_valid),
      .merged_beat      (merged_beat),
      .merge_time       (merge_time),
      .merge_time_valid (merge_time_valid),
      .stale_time_valid (unused_stale_time_valid),
      .busy             (unused_busy)
  );

  // ---------------------------------------------------------------------------
  // Input constraints
  // ---------------------------------------------------------------------------
  // Disabled imports stay empty. Singles carry a zero energy or the marker,
  // and one single at most carries the marker.
  logic marker_entered;
  logic marker_arrives;

  always_comb begin
    marker_arrives = 1'b0;
    for (int i = 0; i < MERGE_INPUTS; i++) begin
      marker_arrives |= fifo_pop[i] && !fifo_wm[i] && fifo_energy[i] == marker;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (marker != '0);
    assume (!marker_arrives || !marker_entered);
    for (int i = 0; i < MERGE_INPUTS; i++) begin
      if (!PRESENT[i]) begin
        assume (fifo_empty[i]);
      end
      assume (fifo_energy[i] == '0 || fifo_energy[i] == marker);
      for (int j = 0; j < i; j++) begin
        assume (!(fifo_pop[i] && fifo_pop[j] && !fifo_wm[i] && !fifo_wm[j]
                  && fifo_energy[i] == marker && fifo_energy[j] == marker));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Marked single
  // ---------------------------------------------------------------------------
  logic       marker_taken;
  logic       marker_taken_q;
  logic       marker_out;
  logic       marker_emitted;
  logic [3:0] marker_origin;
  logic [3:0] marker_origin_q;

  assign marker_out = merged_valid && !merged_beat.wm && merged_beat.single.energy == marker;

  always_comb begin
    marker_taken  = 1'b0;
    marker_origin = '0;
    for (int i = 0; i < MERGE_INPUTS; i++) begin
      if (take[i] && head_valid[i] && head[i].energy == marker) begin
        marker_taken  = 1'b1;
        marker_origin = 4'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_entered <= 1'b0;
      marker_taken_q <= 1'b0;
      marker_emitted <= 1'b0;
    end else begin
      marker_entered <= marker_entered || marker_arrives;
      marker_taken_q <= marker_taken;
      marker_emitted <= marker_emitted || marker_out;
    end
    marker_origin_q <= marker_origin;
  end

  // ---------------------------------------------------------------------------
  // Output history and progress
  // ---------------------------------------------------------------------------
  logic              last_valid;
  time_t             last_time;
  logic              all_ready;
  logic [WAIT_W-1:0] wait_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (merged_valid) begin
      last_valid <= 1'b1;
      last_time  <= merged_beat.single.ts;
    end
  end

  // Every member holds a single, or its frontier is valid and beyond the
  // merge output, so the least of them must leave.
  always_comb begin
    all_ready = 1'b1;
    for (int i = 0; i < MERGE_INPUTS; i++) begin
      if (PRESENT[i] && !head_valid[i]
          && !(frontier_valid[i] && (!merge_time_valid || time_lt(merge_time, frontier_time[i])))) begin
        all_ready = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !all_ready || merged_valid) begin
      wait_count <= '0;
    end else if (wait_count != '1) begin
      wait_count <= wait_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  p_monotonic :
  assert property (@(posedge clk)
      !rst_n || !merged_valid || !last_valid || time_le(last_time, merged_beat.single.ts));

  p_watermark_advances :
  assert property (@(posedge clk)
      !rst_n || !merged_valid || !merged_beat.wm || !last_valid
      || time_lt(last_time, merged_beat.single.ts));

  p_take_one :
  assert property (@(posedge clk) !rst_n || (take & (take - 1'b1)) == '0);

  p_take_head :
  assert property (@(posedge clk) !rst_n || (take & ~head_valid) == '0);

  p_taken_emitted :
  assert property (@(posedge clk)
      !rst_n || !marker_taken_q || (marker_out && merged_beat.origin == ORIGIN_W'(marker_origin_q)));

  p_emitted_taken :
  assert property (@(posedge clk) !rst_n || !marker_out || marker_taken_q);

  p_emitted_once :
  assert property (@(posedge clk) !rst_n || !marker_out || !marker_emitted);

  p_progress :
  assert property (@(posedge clk) !rst_n || wait_count < WAIT_W'(PROGRESS_BOUND));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_marker_import :
  cover property (@(posedge clk) rst_n && marker_out && marker_origin_q == 4'd4);

  c_watermark :
  cover property (@(posedge clk) rst_n && merged_valid && merged_beat.wm && last_valid);

  c_longest_wait :
  cover property (@(posedge clk) rst_n && wait_count == WAIT_W'(PROGRESS_BOUND - 1));

endmodule
