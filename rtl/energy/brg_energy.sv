// =============================================================================
// brg_energy.sv : crystal gain, energy window and histograms
// =============================================================================

module brg_energy
  import brg_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 cg_open,
  input  logic                 test_cg_en,
  input  cfg_t                 cfg,
  input  cmd_t                 cmd,
  brg_anger_if.dst             positions,
  brg_energy_if.src            energies,
  brg_tbl_if.unit              tbl,
  output cnt_inc_t             inc_energy_reject,
  output cnt_inc_t             inc_hist_drop,
  output logic                 idle
);

endmodule
