// =============================================================================
// brg_tdc.sv : TDC coarse extension and fine tables
// =============================================================================

module brg_tdc
  import brg_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 cg_open,
  input  logic                 test_cg_en,
  input  cfg_t                 cfg,
  input  cmd_t                 cmd,
  input  coarse_t              now,
  input  logic                 tdc_valid,
  input  logic [31:0]          tdc_word,
  brg_hit_if.src               hits,
  brg_tbl_if.unit              tbl,
  output logic                 cd_done,
  output cnt_inc_t             inc_tdc_hits,
  output cnt_inc_t             inc_tdc_discard,
  output logic                 idle
);

endmodule
