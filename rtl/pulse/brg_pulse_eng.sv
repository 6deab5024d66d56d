// =============================================================================
// brg_pulse_eng.sv : banked sample store and pre-added FIR engine
// =============================================================================

module brg_pulse_eng
  import brg_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 cg_open,
  input  logic                 test_cg_en,
  input  cfg_t                 cfg,
  brg_ingest_if.dst            ingest,
  brg_event_if.src             events,
  brg_tbl_if.unit              tbl,
  output cnt_inc_t             inc_queue_ovf,
  output cnt_inc_t             inc_stale,
  output cnt_inc_t             inc_pileup,
  output cnt_inc_t             inc_events,
  output cnt_inc_t             inc_busy,
  output logic                 idle
);

endmodule
