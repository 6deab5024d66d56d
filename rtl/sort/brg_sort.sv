// =============================================================================
// brg_sort.sv : timestamp-ordered singles buffer
// =============================================================================

module brg_sort
  import brg_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 cg_open,
  input  logic                 test_cg_en,
  input  cfg_t                 cfg,
  input  cmd_t                 cmd,
  input  coarse_t              now,
  brg_single_if.dst            singles,
  brg_beat_if.src              sorted,
  output cnt_inc_t             inc_sort_late,
  output cnt_inc_t             inc_sort_early,
  output logic                 idle
);

endmodule
