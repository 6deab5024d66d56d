// =============================================================================
// brg_live_randoms.sv : singles-rate randoms counts and estimates
// =============================================================================

module brg_live_randoms
  import brg_pkg::*;
#(
    parameter int COUNT_W = RS_COUNT_W
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 cg_open,
    input  logic                 test_cg_en,
    // counted singles
    input  logic                 inc_valid,
    input  logic                 inc_parity,
    input  logic                 inc_local,
    input  logic [ IMPORT_W-1:0] inc_import,
    input  logic [  BLOCK_W-1:0] inc_block,
    // scan of a swept parity
    input  logic                 scan_start,
    input  logic                 scan_parity,
    input  logic [ WINDOW_W-1:0] window,
    input  logic [LT_LOG2_W-1:0] log2,
    output logic                 estimate_valid,
    output rs_estimate_t         estimate,
    input  logic                 estimate_pop,
    output logic                 scan_done,
    output logic                 scan_saturated,
    output logic                 busy
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  localparam int PAIRS     = NUM_IMPORTS * NUM_BLOCKS;
  localparam int PAIR_W    = IMPORT_W + BLOCK_W;
  localparam int INDEX_W   = $clog2(RS_COUNTS);
  localparam int SCALED_W  = COUNT_W + WINDOW_W - 1;
  localparam int LOW_W     = (COUNT_W + 1) / 2;
  localparam int HIGH_W    = COUNT_W - LOW_W;
  localparam int PRODUCT_W = SCALED_W + COUNT_W;
  localparam int NORMAL_W  = (PRODUCT_W > RS_MANT_W) ? PRODUCT_W : RS_MANT_W;
  localparam int ZEROS_W   = $clog2(PRODUCT_W);
  localparam int STAGES    = 5;
  localparam int OUT_DEPTH = 8;
  localparam int CREDIT_W  = $clog2(OUT_DEPTH + 1);

  // WINDOW is at most 16, so W N fits in SCALED_W bits. The pipeline forms
  // W N M, half of P = 2 W N M, whose top bit is at PRODUCT_W - zeros, so
  // e = EXP_OFFSET - zeros - log2.
  localparam int EXP_OFFSET = PRODUCT_W - (RS_MANT_W - 1);

  // log2 lies in LT_LOG2_MIN to LT_LOG2_MAX and is held less LT_LOG2_MIN,
  // which takes one bit fewer.
  localparam int LOG2_RISE_W = $clog2(LT_LOG2_MAX - LT_LOG2_MIN + 1);

  typedef logic [COUNT_W-1:0]   count_t;
  typedef logic [SCALED_W-1:0]  scaled_t;
  typedef logic [PRODUCT_W-1:0] product_t;
  typedef logic [ZEROS_W-1:0]   zeros_t;

  localparam count_t COUNT_MAX = '1;

  // the estimate's indices, carried down the pipeline
  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [PAIR_W-1:0]  pair;
  } tag_t;

  function automatic zeros_t leading_zeros(input product_t value);
    zeros_t zeros;
    zeros = zeros_t'(PRODUCT_W - 1);
    for (int i = 0; i < PRODUCT_W; i++) begin
      if (value[i]) begin
        zeros = zeros_t'(PRODUCT_W - 1 - i);
      end
    end
    return zeros;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  // The 144 counts and the estimate pipeline take a gate of their own, so
  // the beats that open brg_live's gate do not clock them without RS_EN.
  logic gclk;
  logic gate_enable;
  logic scanning;

  assign gate_enable = inc_valid || scan_start || scanning || cg_open;

  brg_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(test_cg_en),
      .gclk       (gclk)
  );

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  // Index 0 to 7 holds N_b, index 8 + 8 j + k holds M_jk.
  count_t [1:0][RS_COUNTS-1:0] counts;
  logic   [      INDEX_W-1:0]  inc_index;
  count_t [ NUM_BLOCKS-1:0]    inc_locals;
  count_t [      PAIRS-1:0]    inc_pairs;
  count_t                      inc_current;
  count_t                      inc_next;
  logic   [1:0][RS_COUNTS-1:0] inc_enable;
  logic                        scan_parity_held;

  // The read selects within N and within M, so no index passes the 72 counts.
  assign inc_index   = inc_local ? INDEX_W'(inc_block)
                                 : INDEX_W'(NUM_BLOCKS) + INDEX_W'({inc_import, inc_block});
  assign inc_locals  = counts[inc_parity][NUM_BLOCKS-1:0];
  assign inc_pairs   = counts[inc_parity][RS_COUNTS-1:NUM_BLOCKS];
  assign inc_current = inc_local ? inc_locals[inc_block] : inc_pairs[{inc_import, inc_block}];
  assign inc_next    = (inc_current == COUNT_MAX) ? inc_current : inc_current + 1'b1;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < RS_COUNTS; i++) begin
        inc_enable[p][i] = inc_valid && (inc_parity == p[0]) && (inc_index == INDEX_W'(i));
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      counts <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        for (int i = 0; i < RS_COUNTS; i++) begin
          if (scan_done && (scan_parity_held == p[0])) begin
            counts[p][i] <= '0;
          end else if (inc_enable[p][i]) begin
            counts[p][i] <= inc_next;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scan start
  // ---------------------------------------------------------------------------
  logic [ NUM_BLOCKS-1:0]   local_nonzero;
  logic [      PAIRS-1:0]   pair_nonzero;
  logic                     any_saturated;
  logic [   WINDOW_W-1:0]   scan_window;
  logic [LOG2_RISE_W-1:0]   scan_log2_rise;
  logic                     scan_any_saturated;

  always_comb begin
    any_saturated = 1'b0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      local_nonzero[b] = counts[scan_parity][b] != '0;
    end
    for (int i = 0; i < PAIRS; i++) begin
      pair_nonzero[i] = counts[scan_parity][NUM_BLOCKS+i] != '0;
    end
    for (int i = 0; i < RS_COUNTS; i++) begin
      any_saturated |= counts[scan_parity][i] == COUNT_MAX;
    end
  end

  always_ff @(posedge gclk) begin
    if (scan_start) begin
      scan_parity_held   <= scan_parity;
      scan_window        <= window;
      scan_log2_rise     <= LOG2_RISE_W'(log2 - LT_LOG2_W'(LT_LOG2_MIN));
      scan_any_saturated <= any_saturated;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk over b, then (j, k)
  // ---------------------------------------------------------------------------
  // local_pending is loaded empty when no M_jk is non-zero, so an empty walk
  // is told by the local flags alone.
  logic [NUM_BLOCKS-1:0] local_pending;
  logic [     PAIRS-1:0] pair_flags;
  logic [     PAIRS-1:0] pair_pending;
  logic [NUM_BLOCKS-1:0] local_first;
  logic [     PAIRS-1:0] pair_first;
  logic [     PAIRS-1:0] pair_rest;
  logic [   BLOCK_W-1:0] local_index;
  logic [    PAIR_W-1:0] pair_index;
  count_t                local_count;
  count_t                pair_count;
  logic                  walk_more;
  logic                  issue;
  logic [  CREDIT_W-1:0] outstanding;
  logic                  popped;

  always_comb begin
    logic seen;

    seen = 1'b0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      local_first[b] = local_pending[b] && !seen;
      seen          |= local_pending[b];
    end

    seen = 1'b0;
    for (int i = 0; i < PAIRS; i++) begin
      pair_first[i] = pair_pending[i] && !seen;
      seen         |= pair_pending[i];
    end
  end

  assign pair_rest = pair_pending & ~pair_first;

  // selected counts as and-or trees over the one-hot picks
  always_comb begin
    local_index = '0;
    local_count = '0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (local_first[b]) begin
        local_index |= BLOCK_W'(b);
        local_count |= counts[scan_parity_held][b];
      end
    end

    pair_index = '0;
    pair_count = '0;
    for (int i = 0; i < PAIRS; i++) begin
      if (pair_first[i]) begin
        pair_index |= PAIR_W'(i);
        pair_count |= counts[scan_parity_held][NUM_BLOCKS+i];
      end
    end
  end

  assign walk_more = local_pending != '0;
  assign issue     = scanning && walk_more && (outstanding < CREDIT_W'(OUT_DEPTH));
  assign popped    = estimate_pop && estimate_valid;
  assign scan_done = scanning && !walk_more && (outstanding == '0);

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      scanning      <= 1'b0;
      local_pending <= '0;
      pair_flags    <= '0;
      pair_pending  <= '0;
      outstanding   <= '0;
    end else begin
      if (scan_start) begin
        scanning <= 1'b1;
      end else if (scan_done) begin
        scanning <= 1'b0;
      end

      if (scan_start) begin
        local_pending <= (pair_nonzero != '0) ? local_nonzero : '0;
        pair_flags    <= pair_nonzero;
        pair_pending  <= pair_nonzero;
      end else if (issue) begin
        if (pair_rest == '0) begin
          local_pending <= local_pending & ~local_first;
          pair_pending  <= pair_flags;
        end else begin
          pair_pending <= pair_rest;
        end
      end

      outstanding <= outstanding + CREDIT_W'(issue) - CREDIT_W'(popped);
    end
  end

  // ---------------------------------------------------------------------------
  // Estimate pipeline
  // ---------------------------------------------------------------------------
  // Each stage loads only when an estimate moves into it. The last one is
  // the normalizing shift into the output FIFO.
  logic [STAGES-1:0] stage_valid;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], issue};
    end
  end

  // operands
  count_t operand_local;
  count_t operand_pair;
  tag_t   operand_tag;

  always_ff @(posedge gclk) begin
    if (issue) begin
      operand_local     <= local_count;
      operand_pair      <= pair_count;
      operand_tag.block <= local_index;
      operand_tag.pair  <= pair_index;
    end
  end

  // W N
  scaled_t scaled_local;
  count_t  scaled_pair;
  tag_t    scaled_tag;
  logic    scaled_saturated;

  always_ff @(posedge gclk) begin
    if (stage_valid[0]) begin
      scaled_local     <= SCALED_W'(operand_local) * SCALED_W'(scan_window);
      scaled_pair      <= operand_pair;
      scaled_tag       <= operand_tag;
      scaled_saturated <= (operand_local == COUNT_MAX) || (operand_pair == COUNT_MAX);
    end
  end

  // W N times the low and high halves of M
  logic [SCALED_W+LOW_W-1:0]  partial_low;
  logic [SCALED_W+HIGH_W-1:0] partial_high;
  tag_t                       partial_tag;
  logic                       partial_saturated;

  always_ff @(posedge gclk) begin
    if (stage_valid[1]) begin
      partial_low  <= (SCALED_W + LOW_W)'(scaled_local) * (SCALED_W + LOW_W)'(scaled_pair[LOW_W-1:0]);
      partial_high <= (SCALED_W + HIGH_W)'(scaled_local)
                    * (SCALED_W + HIGH_W)'(scaled_pair[COUNT_W-1:LOW_W]);
      partial_tag       <= scaled_tag;
      partial_saturated <= scaled_saturated;
    end
  end

  // W N M, half of P
  product_t product;
  tag_t     product_tag;
  logic     product_saturated;

  always_ff @(posedge gclk) begin
    if (stage_valid[2]) begin
      product     <= PRODUCT_W'(partial_low) + (PRODUCT_W'(partial_high) << LOW_W);
      product_tag       <= partial_tag;
      product_saturated <= partial_saturated;
    end
  end

  // leading zeros
  product_t normal_product;
  zeros_t   normal_zeros;
  tag_t     normal_tag;
  logic     normal_saturated;

  always_ff @(posedge gclk) begin
    if (stage_valid[3]) begin
      normal_product <= product;
      normal_zeros   <= leading_zeros(product);
      normal_tag       <= product_tag;
      normal_saturated <= product_saturated;
    end
  end

  // normalizing shift and exponent
  logic [NORMAL_W-1:0] shifted;
  rs_estimate_t        result;

  assign shifted = (NORMAL_W'(normal_product) << (NORMAL_W - PRODUCT_W)) << normal_zeros;

  always_comb begin
    result.saturated    = normal_saturated;
    result.block        = normal_tag.block;
    result.import_index = normal_tag.pair[PAIR_W-1-:IMPORT_W];
    result.remote       = normal_tag.pair[BLOCK_W-1:0];
    result.mantissa     = RS_MANT_W'(shifted >> (NORMAL_W - RS_MANT_W));
    result.exponent     = RS_EXP_W'(EXP_OFFSET - LT_LOG2_MIN) - RS_EXP_W'(normal_zeros)
                        - RS_EXP_W'(scan_log2_rise);
  end

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  // Issue waits for a credit, and every estimate in flight holds one until
  // it is popped, so the FIFO never fills. Eight credits cover the seven
  // clocks from issue to the earliest pop, so one estimate can leave in
  // every clock.
  logic out_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  brg_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(rs_estimate_t))
  ) u_out_fifo (
      .clk      (gclk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (stage_valid[STAGES-1]),
      .push_data(result),
      .full     (),
      .pop      (popped),
      .pop_data (estimate),
      .empty    (out_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign estimate_valid = !out_empty;
  assign scan_saturated = scan_done && scan_any_saturated;
  assign busy           = scanning;

endmodule
