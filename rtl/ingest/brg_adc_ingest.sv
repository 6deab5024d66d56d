// =============================================================================
// brg_adc_ingest.sv : ADC lanes, baselines and block triggers
// =============================================================================

module brg_adc_ingest
  import brg_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 cg_open,
  input  logic                 test_cg_en,
  input  cfg_t                 cfg,
  input  coarse_t              now,
  input  logic                 adc_strobe,
  input  logic [NUM_LANES*ADC_W-1:0] adc_data,
  brg_ingest_if.src            ingest,
  brg_tbl_if.unit              tbl,
  output cnt_inc_t             inc_triggers,
  output cnt_inc_t             inc_tail_triggers,
  output cnt_inc_t             inc_strobe_err,
  output cnt_inc_t             inc_pending_ovf,
  output logic                 idle
);

endmodule
