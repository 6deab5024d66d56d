// =============================================================================
// brg_lm.sv : list-mode words, tags and snapshots
// =============================================================================

module brg_lm
  import brg_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 cg_open,
  input  logic                 test_cg_en,
  input  cfg_t                 cfg,
  input  cmd_t                 cmd,
  input  coarse_t              now,
  input  logic                 gate_in,
  brg_coinc_if.dst             pairs,
  output logic                 m_lm_tvalid,
  input  logic                 m_lm_tready,
  output logic [LM_W-1:0]      m_lm_tdata,
  output logic                 snap_latch,
  output logic [CNT_IDX_W-1:0] snap_index,
  input  logic [CNT_W-1:0]     snap_value,
  output cnt_inc_t             inc_words,
  output cnt_inc_t             inc_drop_prompt,
  output cnt_inc_t             inc_drop_delayed,
  output cnt_inc_t             inc_drop_tag,
  output cnt_inc_t             inc_drop_snapshot,
  output cnt_inc_t             inc_time_tags,
  output cnt_inc_t             inc_gate_tags,
  output cnt_inc_t             inc_snapshots,
  output logic                 idle
);

endmodule
