// =============================================================================
// brg_csr_counters.sv : event counters behind per-group clock gates
// =============================================================================

module brg_csr_counters
  import brg_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              cg_open,
    input  logic                              test_cg_en,
    input  logic                              clear,
    // Increments of the reserved indices are tied to zero in brg_top.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cnt_inc_t [NUM_CNT-1:0]            cnt_inc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [NUM_CNT-1:0][CNT_W-1:0] counters
);

  // ---------------------------------------------------------------------------
  // Groups
  // ---------------------------------------------------------------------------
  // Counters are grouped by the unit that feeds them, so that PE_BUSY, which
  // counts in about half the clocks at rated load, clocks no other counter.
  // Reads and snapshots take the counters as they stand and need no edge.
  localparam int NUM_USED = NUM_CNT_USED;
  localparam int NUM_GROUPS = 12;
  localparam int LOW_W = CNT_INC_W;
  localparam int HIGH_W = CNT_W - LOW_W;
  localparam int GROUP_FIRST[NUM_GROUPS+1] = '{
      CNT_TRIGGERS,
      CNT_STALE,
      CNT_PE_BUSY,
      CNT_SUM_ZERO,
      CNT_TDC_HITS,
      CNT_SORT_LATE,
      CNT_EXPORT_SINGLES,
      CNT_P_PAIRS,
      CNT_LM_WORDS,
      CNT_ICS_RECOVERED,
      CNT_LT_FRAMES,
      CNT_LM_COUNT_RECORDS,
      NUM_USED
  };

  // The group gates hang below one gate, which opens when any group does.
  logic [NUM_GROUPS-1:0] group_enable;
  logic                  counters_clk;

  brg_clock_gate u_gate (
      .clk        (clk),
      .enable     (|group_enable),
      .test_enable(test_cg_en),
      .gclk       (counters_clk)
  );

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int FIRST = GROUP_FIRST[g];
    localparam int LAST = GROUP_FIRST[g+1] - 1;

    logic                           gclk;
    logic                           counting;
    logic [LAST-FIRST:0][CNT_W-1:0] value;

    always_comb begin
      counting = 1'b0;
      for (int i = FIRST; i <= LAST; i++) begin
        counting = counting || (cnt_inc[i] != '0);
      end
    end

    assign group_enable[g] = counting || clear || cg_open;

    brg_clock_gate u_gate (
        .clk        (counters_clk),
        .enable     (group_enable[g]),
        .test_enable(test_cg_en),
        .gclk       (gclk)
    );

    // A clear restarts the counter from this clock's increment.
    // Increments come late from the other units, so only the low bits add
    // them. The high bits choose between the held value and its successor,
    // which is formed from the register alone, by the carry of the low bits.
    for (genvar i = 0; i <= LAST - FIRST; i++) begin : g_counter
      logic [  LOW_W:0] low_sum;
      logic [HIGH_W-1:0] high_step;

      assign low_sum   = {1'b0, value[i][LOW_W-1:0]} + (LOW_W + 1)'(cnt_inc[FIRST+i]);
      assign high_step = value[i][CNT_W-1:LOW_W] + HIGH_W'(1);

      always_ff @(posedge gclk) begin
        if (!rst_n) begin
          value[i] <= '0;
        end else if (clear) begin
          value[i] <= CNT_W'(cnt_inc[FIRST+i]);
        end else begin
          value[i] <= {low_sum[LOW_W] ? high_step : value[i][CNT_W-1:LOW_W], low_sum[LOW_W-1:0]};
        end
      end
    end

    assign counters[LAST:FIRST] = value;
  end

  // ---------------------------------------------------------------------------
  // Reserved indices
  // ---------------------------------------------------------------------------
  // No unit drives an increment above LM_PACKED_WORDS, so no counter is built
  // there and those indices read zero.
  assign counters[NUM_CNT-1:NUM_USED] = '0;

endmodule
