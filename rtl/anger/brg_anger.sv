// =============================================================================
// brg_anger.sv : Anger ratios and crystal lookup
// =============================================================================

module brg_anger
  import brg_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 cg_open,
  input  logic                 test_cg_en,
  input  cfg_t                 cfg,
  brg_event_if.dst             events,
  brg_anger_if.src             positions,
  brg_tbl_if.unit              tbl,
  output cnt_inc_t             inc_sum_zero,
  output logic                 idle
);

endmodule
