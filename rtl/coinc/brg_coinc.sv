// =============================================================================
// brg_coinc.sv : prompt and delayed coincidence windows
// =============================================================================

module brg_coinc
  import brg_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 cg_open,
  input  logic                 test_cg_en,
  input  cfg_t                 cfg,
  input  cmd_t                 cmd,
  brg_merge_if.dst             merged,
  brg_coinc_if.src             pairs,
  output cnt_inc_t [COINC_NUM_CNT-1:0] inc_prompt,
  output cnt_inc_t [COINC_NUM_CNT-1:0] inc_delayed,
  output cnt_inc_t             inc_delay_drop,
  output logic                 idle
);

endmodule
