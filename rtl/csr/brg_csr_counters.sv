// =============================================================================
// brg_csr_counters.sv : event counters fed by increment amounts
// =============================================================================

module brg_csr_counters
  import brg_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  cnt_inc_t [NUM_CNT-1:0]            cnt_inc,
    output logic     [NUM_CNT-1:0][CNT_W-1:0] counters
);

  // A clear restarts the counter from this clock's increment.
  for (genvar i = 0; i < NUM_CNT; i++) begin : g_counter
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        counters[i] <= '0;
      end else if (clear) begin
        counters[i] <= CNT_W'(cnt_inc[i]);
      end else if (cnt_inc[i] != '0) begin
        counters[i] <= counters[i] + CNT_W'(cnt_inc[i]);
      end
    end
  end

endmodule
