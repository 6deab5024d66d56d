// =============================================================================
// brg_known_outputs_checker.sv : control outputs known from reset on
// =============================================================================

module brg_known_outputs_checker
  import brg_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   pready,
    input logic                   pslverr,
    input logic                   m_exp_tvalid,
    input logic [NUM_IMPORTS-1:0] s_imp_tready,
    input logic                   m_lm_tvalid,
    input logic                   irq
);

  typedef struct packed {
    logic                   irq;
    logic                   m_lm_tvalid;
    logic [NUM_IMPORTS-1:0] s_imp_tready;
    logic                   m_exp_tvalid;
    logic                   pslverr;
    logic                   pready;
  } controls_t;

  controls_t controls;
  logic      controls_known;
  logic      reset_clocked;
  logic      released;
  bit        first_clock = 1'b1;
  longint    clocks_in_reset = 0;
  longint    clocks_released = 0;

  assign controls       = {irq, m_lm_tvalid, s_imp_tready, m_exp_tvalid, pslverr, pready};
  assign controls_known = !$isunknown(controls);

  // ---------------------------------------------------------------------------
  // Reset phases
  // ---------------------------------------------------------------------------
  // Both flags are unknown until the first clock edge, so they are compared
  // with === below.
  always_ff @(posedge clk) begin
    first_clock   <= 1'b0;
    reset_clocked <= !rst_n;
    if (!rst_n) released <= 1'b0;
    else if (reset_clocked === 1'b1) released <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n && reset_clocked === 1'b1) clocks_in_reset <= clocks_in_reset + 1;
    if (rst_n && (reset_clocked === 1'b1 || released === 1'b1)) begin
      clocks_released <= clocks_released + 1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Known outputs
  // ---------------------------------------------------------------------------
  a_known_in_reset :
  assert property (!rst_n && reset_clocked === 1'b1 |-> controls_known)
  else $error("control output unknown in reset: %s", describe($sampled(controls)));

  a_known_after_reset :
  assert property (rst_n && (reset_clocked === 1'b1 || released === 1'b1) |-> controls_known)
  else $error("control output unknown after reset: %s", describe($sampled(controls)));

  // A run whose registers were given a start value would pass the checks above
  // without showing anything, so it fails here instead.
  a_unknown_at_start :
  assert property (first_clock |-> !controls_known)
  else $error("control outputs known before the first clock edge, so the run did not start from X");

  final begin
    $display("known outputs: %0d clocks checked in reset, %0d after release", clocks_in_reset,
             clocks_released);
  end

  function automatic string describe(controls_t value);
    return $sformatf(
        "irq %b m_lm_tvalid %b s_imp_tready %b m_exp_tvalid %b pslverr %b pready %b",
        value.irq,
        value.m_lm_tvalid,
        value.s_imp_tready,
        value.m_exp_tvalid,
        value.pslverr,
        value.pready
    );
  endfunction

endmodule

bind brg_tb_top brg_known_outputs_checker u_known_outputs_checker (
    .clk         (clk),
    .rst_n       (tb_if.rst_n),
    .pready      (tb_if.pready),
    .pslverr     (tb_if.pslverr),
    .m_exp_tvalid(tb_if.m_exp_tvalid),
    .s_imp_tready(tb_if.s_imp_tready),
    .m_lm_tvalid (tb_if.m_lm_tvalid),
    .irq         (tb_if.irq)
);
