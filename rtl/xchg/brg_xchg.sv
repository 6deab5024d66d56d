// =============================================================================
// brg_xchg.sv : singles export, imports and merge
// =============================================================================

module brg_xchg
  import brg_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 cg_open,
  input  logic                 test_cg_en,
  input  cfg_t                 cfg,
  input  cmd_t                 cmd,
  input  coarse_t              now,
  brg_beat_if.dst              sorted,
  output logic                 m_exp_tvalid,
  input  logic                 m_exp_tready,
  output logic [LINK_W-1:0]    m_exp_tdata,
  input  logic [NUM_IMPORTS-1:0]        s_imp_tvalid,
  output logic [NUM_IMPORTS-1:0]        s_imp_tready,
  input  logic [NUM_IMPORTS*LINK_W-1:0] s_imp_tdata,
  brg_merge_if.src             merged,
  output logic [NUM_IMPORTS-1:0] import_stale,
  output cnt_inc_t             inc_export_singles,
  output cnt_inc_t             inc_export_drop,
  output cnt_inc_t             inc_local_ovf,
  output cnt_inc_t             inc_import_singles,
  output cnt_inc_t             inc_import_discard,
  output cnt_inc_t             inc_import_order,
  output cnt_inc_t             inc_import_stale,
  output logic                 idle
);

endmodule
