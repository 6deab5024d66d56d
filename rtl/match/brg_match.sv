// =============================================================================
// brg_match.sv : joins block events to TDC hits
// =============================================================================

module brg_match
  import brg_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 cg_open,
  input  logic                 test_cg_en,
  input  cfg_t                 cfg,
  input  coarse_t              now,
  brg_energy_if.dst            energies,
  brg_hit_if.dst               hits,
  brg_single_if.src            singles,
  brg_tbl_if.unit              tbl,
  output cnt_inc_t             inc_tdc_orphan,
  output cnt_inc_t             inc_adc_orphan,
  output cnt_inc_t             inc_singles,
  output logic                 idle
);

endmodule
