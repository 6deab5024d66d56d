// =============================================================================
// brg_live_randoms_checker.sv : count, scan and estimate checks for randoms
// =============================================================================

module brg_live_randoms_checker
  import brg_pkg::*;
#(
    parameter  int COUNT_W     = RS_COUNT_W,
    parameter  int OPERAND_W   = 1,
    parameter  int PIPE_W      = 1,
    parameter  int STAGES      = 5,
    parameter  int OUT_DEPTH   = 8,
    parameter  int CREDIT_W    = 4,
    localparam int PAIRS       = NUM_IMPORTS * NUM_BLOCKS,
    localparam int PAIR_W      = IMPORT_W + BLOCK_W,
    localparam int LOAD_STAGES = STAGES - 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    // gate of the counts, open for this clock's edge and forced open
    input logic                                  gate_open,
    input logic                                  gate_forced,
    input logic                                  inc_valid,
    input logic                                  inc_parity,
    input logic                                  inc_local,
    input logic [ IMPORT_W-1:0]                  inc_import,
    input logic [  BLOCK_W-1:0]                  inc_block,
    input logic                                  scan_start,
    input logic                                  scan_parity,
    input logic [ WINDOW_W-1:0]                  window,
    input logic [LT_LOG2_W-1:0]                  log2,
    input logic                                  estimate_valid,
    input rs_estimate_t                          estimate,
    input logic                                  estimate_pop,
    input logic                                  scan_done,
    input logic                                  scan_saturated,
    input logic                                  busy,
    // counts and pipeline
    input logic [1:0][RS_COUNTS-1:0][COUNT_W-1:0] counts,
    input logic                                  issue,
    input logic [OPERAND_W-1:0]                  operands,
    input logic [LOAD_STAGES-1:0]                stage_valid,
    input logic [PIPE_W-1:0]                     pipe,
    // credits of the walk
    input logic [CREDIT_W-1:0]                   outstanding,
    input logic [STAGES-1:0]                     stages,
    input logic [CREDIT_W-1:0]                   out_count
);

  localparam int OUT_HELD = 12;

  typedef logic [COUNT_W-1:0] count_t;

  localparam count_t COUNT_MAX = '1;

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  function automatic int count_index(input logic is_local, input logic [IMPORT_W-1:0] import_index,
                                     input logic [BLOCK_W-1:0] block);
    return is_local ? int'(block) : NUM_BLOCKS + int'({import_index, block});
  endfunction

  function automatic count_t saturating_step(input count_t count);
    return (count == COUNT_MAX) ? count : count + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Scan book-keeping
  // ---------------------------------------------------------------------------
  // scan_open is set from the clock after scan_start through scan_done.
  logic                 scan_open;
  logic                 held_parity;
  logic [ WINDOW_W-1:0] held_window;
  logic [LT_LOG2_W-1:0] held_log2;
  logic                 popped;
  int                   popped_in_scan;
  logic                 last_seen;
  logic [BLOCK_W+PAIR_W-1:0] last_key;
  logic [BLOCK_W+PAIR_W-1:0] estimate_key;
  logic                 start_limit;
  logic                 start_saturated;

  assign popped       = estimate_valid && estimate_pop;
  assign estimate_key = {estimate.block, estimate.import_index, estimate.remote};

  always_comb begin
    start_limit = 1'b0;
    for (int i = 0; i < RS_COUNTS; i++) begin
      start_limit |= counts[scan_parity][i] == COUNT_MAX;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_open      <= 1'b0;
      popped_in_scan <= 0;
      last_seen      <= 1'b0;
    end else begin
      if (scan_start) begin
        scan_open      <= 1'b1;
        popped_in_scan <= 0;
        last_seen      <= 1'b0;
      end else begin
        if (scan_done) begin
          scan_open <= 1'b0;
        end
        if (popped) begin
          popped_in_scan <= popped_in_scan + 1;
          last_seen      <= 1'b1;
          last_key       <= estimate_key;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_start) begin
      held_parity     <= scan_parity;
      held_window     <= window;
      held_log2       <= log2;
      start_saturated <= start_limit;
    end
  end

  a_start_idle :
  assert property (scan_start |-> !busy && !scan_open)
  else $error("scan_start while a scan runs");

  a_done_in_scan :
  assert property (scan_done |-> scan_open && !scan_start)
  else $error("scan_done without a scan_start");

  a_done_pulse :
  assert property (scan_done |=> !scan_done)
  else $error("scan_done longer than one clock");

  a_busy_in_scan :
  assert property (scan_open |-> busy)
  else $error("busy low during a scan");

  a_no_increment_scanned :
  assert property (inc_valid && (scan_start || scan_open)
                   |-> inc_parity != (scan_start ? scan_parity : held_parity))
  else $error("increment of parity %0d during its scan", inc_parity);

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  // The step reference works from the unit's counts of the clock before, the
  // shadow keeps its own copy from reset on.
  logic   [1:0][RS_COUNTS-1:0][COUNT_W-1:0] count_next;
  logic   [1:0][RS_COUNTS-1:0][COUNT_W-1:0] shadow;
  int                                       inc_at;

  assign inc_at = count_index(inc_local, inc_import, inc_block);

  always_comb begin
    count_next = counts;
    if (inc_valid) begin
      count_next[inc_parity][inc_at] = saturating_step(counts[inc_parity][inc_at]);
    end
    if (scan_done) begin
      count_next[held_parity] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      if (inc_valid) begin
        shadow[inc_parity][inc_at] <= saturating_step(shadow[inc_parity][inc_at]);
      end
      if (scan_done) begin
        shadow[held_parity] <= '0;
      end
    end
  end

  a_count_step :
  assert property (1'b1 |=> counts == $past(count_next))
  else $error("counts moved other than by the increment and the scan's zeroing");

  // The checker runs on the free clock, so the shadow also takes increments
  // that a shut gate would lose.
  a_count_gated :
  assert property (!gate_open |=> $stable(counts))
  else $error("a count changed in a clock with the randoms gate shut");

  a_gate_idle :
  assert property (!inc_valid && !scan_start && !scan_open && !gate_forced |-> !gate_open)
  else $error("randoms gate open with no increment, scan or forced gate");

  a_tracked_counts :
  assert property (counts == shadow)
  else $error("counts differ from the shadow counters");

  // ---------------------------------------------------------------------------
  // Estimates
  // ---------------------------------------------------------------------------
  count_t       local_count;
  count_t       pair_count;
  rs_estimate_t expected;
  int           local_nonzero;
  int           pair_nonzero;
  logic         parity_saturated;

  // P = 2 W N M, n its top bit, m = floor(P 2^(31 - n)), e = n - 31 - log2
  function automatic rs_estimate_t model_estimate(input count_t n_count, input count_t m_count,
                                                  input int w, input int log2_value);
    rs_estimate_t result;
    longint       product;
    int           top;

    product = 2 * longint'(w) * longint'(n_count) * longint'(m_count);
    top     = 0;
    for (int i = 0; i < 63; i++) begin
      if (product[i]) top = i;
    end
    result           = '0;
    result.saturated = (n_count == COUNT_MAX) || (m_count == COUNT_MAX);
    result.mantissa  = (top >= RS_MANT_W - 1) ? RS_MANT_W'(product >> (top - RS_MANT_W + 1))
                                              : RS_MANT_W'(product << (RS_MANT_W - 1 - top));
    result.exponent  = RS_EXP_W'(top - (RS_MANT_W - 1) - log2_value);
    return result;
  endfunction

  always_comb begin
    local_count = counts[held_parity][estimate.block];
    pair_count  = counts[held_parity][count_index(1'b0, estimate.import_index, estimate.remote)];
    expected    = model_estimate(local_count, pair_count, int'(held_window), int'(held_log2));
    expected.block        = estimate.block;
    expected.import_index = estimate.import_index;
    expected.remote       = estimate.remote;

    local_nonzero    = 0;
    pair_nonzero     = 0;
    parity_saturated = 1'b0;
    for (int i = 0; i < RS_COUNTS; i++) begin
      if (counts[held_parity][i] != '0) begin
        if (i < NUM_BLOCKS) begin
          local_nonzero++;
        end else begin
          pair_nonzero++;
        end
      end
      parity_saturated |= counts[held_parity][i] == COUNT_MAX;
    end
  end

  a_estimate_in_scan :
  assert property (estimate_valid |-> scan_open)
  else $error("estimate outside a scan");

  a_estimate_known :
  assert property (estimate_valid |-> !$isunknown(estimate));

  a_estimate_nonzero :
  assert property (estimate_valid |-> local_count != '0 && pair_count != '0)
  else $error("estimate for b %0d, j %0d, k %0d with a zero count", estimate.block,
              estimate.import_index, estimate.remote);

  a_estimate_value :
  assert property (estimate_valid |-> estimate == expected)
  else $error("estimate b %0d j %0d k %0d is m %h e %0d s %0d, expected m %h e %0d s %0d",
              estimate.block, estimate.import_index, estimate.remote, estimate.mantissa,
              estimate.exponent, estimate.saturated, expected.mantissa, expected.exponent,
              expected.saturated);

  a_estimate_order :
  assert property (popped && last_seen |-> estimate_key > last_key)
  else $error("estimate b %0d j %0d k %0d out of order", estimate.block, estimate.import_index,
              estimate.remote);

  a_estimate_total :
  assert property (scan_done |-> popped_in_scan == local_nonzero * pair_nonzero)
  else $error("scan gave %0d estimates for %0d N and %0d M counts", popped_in_scan,
              local_nonzero, pair_nonzero);

  a_pop_valid :
  assert property (estimate_pop |-> estimate_valid)
  else $error("estimate popped while none is valid");

  a_estimate_hold :
  assert property (estimate_valid && !estimate_pop |=> estimate_valid && $stable(estimate))
  else $error("estimate changed before its pop");

  a_scan_saturated :
  assert property (scan_done |-> scan_saturated == parity_saturated)
  else $error("scan_saturated %0d, a count at the limit %0d", scan_saturated, parity_saturated);

  // scan_saturated tells the saturation that the scan read at scan_start,
  // and only in the scan_done clock.
  a_saturated_at_done :
  assert property (scan_saturated == (scan_done && start_saturated))
  else $error("scan_saturated %0d with scan_done %0d, a count at the limit at scan_start %0d",
              $sampled(scan_saturated), $sampled(scan_done), $sampled(start_saturated));

  // ---------------------------------------------------------------------------
  // Enable-held registers
  // ---------------------------------------------------------------------------
  a_operands_held :
  assert property (!issue |=> $stable(operands))
  else $error("estimate operands loaded without an issue");

  a_pipe_held :
  assert property (stage_valid == '0 |=> $stable(pipe))
  else $error("estimate pipeline loaded with no estimate in it");

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // Every estimate between its issue and its pop holds one credit, so the
  // output FIFO has room for all of them.
  a_credits_held :
  assert property (outstanding == CREDIT_W'($countones(stages)) + out_count)
  else $error("%0d credits out, %0d estimates in the pipeline and %0d in the output FIFO",
              outstanding, $countones(stages), out_count);

  a_credits_bound :
  assert property (outstanding <= CREDIT_W'(OUT_DEPTH))
  else $error("%0d credits out of %0d", outstanding, OUT_DEPTH);

  a_issue_in_scan :
  assert property (issue |-> scan_open && !scan_done)
  else $error("estimate issued outside a scan");

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  c_randoms_credits_out :
  cover property (outstanding == CREDIT_W'(OUT_DEPTH));

  c_randoms_empty_scan :
  cover property (scan_done && popped_in_scan == 0);

  c_randoms_full_scan :
  cover property (scan_done && popped_in_scan == RS_WORDS_MAX);

  c_randoms_saturated_estimate :
  cover property (popped && estimate.saturated);

  c_randoms_pop_each_clock :
  cover property (popped [* 8]);

  // the output FIFO fills and the walk waits for credits
  c_randoms_output_held :
  cover property ((estimate_valid && !estimate_pop) [* OUT_HELD] ##1 popped);

  c_randoms_increment_in_scan :
  cover property (scan_open && inc_valid);

  c_randoms_parity_saturated :
  cover property (scan_done && scan_saturated);

endmodule

bind brg_live_randoms brg_live_randoms_checker #(
    .COUNT_W  (COUNT_W),
    .STAGES   (STAGES),
    .OUT_DEPTH(OUT_DEPTH),
    .CREDIT_W (CREDIT_W),
    .OPERAND_W(2 * COUNT_W + BLOCK_W + IMPORT_W + BLOCK_W),
    .PIPE_W   ($bits({scaled_local, scaled_pair, scaled_tag, scaled_saturated, partial_low,
                      partial_high, partial_tag, partial_saturated, product, product_tag,
                      product_saturated, normal_product, normal_zeros, normal_tag,
                      normal_saturated}))
) u_randoms_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .gate_open     (gate_enable || test_cg_en),
    .gate_forced   (cg_open || test_cg_en),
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
    .busy          (busy),
    .counts        (counts),
    .issue         (issue),
    .operands      ({operand_local, operand_pair, operand_tag}),
    .stage_valid   (stage_valid[STAGES-2:0]),
    .pipe          ({scaled_local, scaled_pair, scaled_tag, scaled_saturated, partial_low,
                     partial_high, partial_tag, partial_saturated, product, product_tag,
                     product_saturated, normal_product, normal_zeros, normal_tag,
                     normal_saturated}),
    .outstanding   (outstanding),
    .stages        (stage_valid),
    .out_count     (u_out_fifo.count)
);
