// =============================================================================
// brg_live_randoms_formal.sv : proof harness of the randoms counts
// =============================================================================

module brg_live_randoms_formal
  import brg_pkg::*;
#(
    parameter int COUNT_W = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 inc_valid,
    input logic                 inc_parity,
    input logic                 inc_local,
    input logic [ IMPORT_W-1:0] inc_import,
    input logic [  BLOCK_W-1:0] inc_block,
    input logic                 scan_start,
    input logic                 scan_parity,
    input logic [ WINDOW_W-1:0] window,
    input logic [LT_LOG2_W-1:0] log2,
    input logic                 estimate_pop
);

  localparam int INDEX_W = $clog2(RS_COUNTS);

  typedef logic [COUNT_W-1:0] count_t;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // ---------------------------------------------------------------------------
  // Estimator
  // ---------------------------------------------------------------------------
  logic         estimate_valid;
  rs_estimate_t estimate;
  logic         scan_done;
  logic         scan_saturated;
  logic         busy;

  brg_live_randoms #(
      .COUNT_W(COUNT_W)
  ) u_randoms (
      .clk           (clk),
      .rst_n         (rst_n),
      .cg_open       (1'b1),
      .test_cg_en    (1'b0),
      .inc_valid     (inc_valid),
      .inc_parity    (inc_parity),
      .inc_local     (inc_local),
      .inc_import    (inc_import),
      .inc_block     (inc_block),
      .scan_start    (scan_start),
      .scan_parity   (scan_parity),
      .window        (window),
      .log2          (log2),
      .estimate_valid(estimate_valid),
      .estimate      (estimate),
      .estimate_pop  (estimate_pop),
      .scan_done     (scan_done),
      .scan_saturated(scan_saturated),
      .busy          (busy)
  );

  // ---------------------------------------------------------------------------
  // Input constraints
  // ---------------------------------------------------------------------------
  // The harness keeps its own copy of the scanned parity. brg_live increments
  // neither it during the scan nor in the scan_start clock.
  logic scanned_parity;

  always_ff @(posedge clk) begin
    if (scan_start) begin
      scanned_parity <= scan_parity;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (!scan_start || !busy);
    assume (!estimate_pop || estimate_valid);
    assume (!(inc_valid && scan_start && (inc_parity == scan_parity)));
    assume (!(inc_valid && busy && (inc_parity == scanned_parity)));
    assume (window >= WINDOW_W'(1) && window <= WINDOW_W'(16));
    assume (log2 >= LT_LOG2_W'(LT_LOG2_MIN) && log2 <= LT_LOG2_W'(LT_LOG2_MAX));
  end

  // ---------------------------------------------------------------------------
  // Tracked count
  // ---------------------------------------------------------------------------
  // The parity, kind, import and block are free constants.
  logic                tracked_parity;
  logic                tracked_local;
  logic [IMPORT_W-1:0] tracked_import;
  logic [ BLOCK_W-1:0] tracked_block;
  logic [ INDEX_W-1:0] tracked_index;
  logic                tracked_hit;
  count_t              tracked_count;
  count_t              shadow;

  always_ff @(posedge clk) begin
    tracked_parity <= tracked_parity;
    tracked_local  <= tracked_local;
    tracked_import <= tracked_import;
    tracked_block  <= tracked_block;
  end

  assign tracked_index = tracked_local ? INDEX_W'(tracked_block)
                                       : INDEX_W'(NUM_BLOCKS) + INDEX_W'({tracked_import, tracked_block});
  assign tracked_count = u_randoms.counts[tracked_parity][tracked_index];
  assign tracked_hit   = inc_valid && (inc_parity == tracked_parity) && (inc_local == tracked_local)
                       && (inc_block == tracked_block) && (inc_local || (inc_import == tracked_import));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
    end else if (scan_done && (scanned_parity == tracked_parity)) begin
      shadow <= '0;
    end else if (tracked_hit && (shadow != '1)) begin
      shadow <= shadow + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The tracked count equals its shadow counter.
  always_comb begin
    if (rst_n) begin
      p_tracked_count : assert (tracked_count == shadow);
    end
  end

  // During a scan the unit zeroes the parity that the harness holds. This
  // makes the tracked property inductive, since a scan can last any number
  // of clocks.
  always_comb begin
    if (rst_n && busy) begin
      p_scan_parity : assert (u_randoms.scan_parity_held == scanned_parity);
    end
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      c_saturated : cover (tracked_hit && (shadow == '1));
      c_zeroed : cover (scan_done && (scanned_parity == tracked_parity) && (shadow != '0));
      c_count_in_scan : cover (busy && tracked_hit && (shadow != '0));
      c_saturated_zeroed : cover (scan_done && scan_saturated && (scanned_parity == tracked_parity)
          && (shadow == '1));
    end
  end

endmodule
