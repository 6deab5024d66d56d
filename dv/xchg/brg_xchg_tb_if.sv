// =============================================================================
// brg_xchg_tb_if.sv : testbench signals of the merge testbench
// =============================================================================

interface brg_xchg_tb_if (
  input logic clk
);
  import brg_pkg::*;

  logic                          rst_n;
  logic                          cg_open;
  cfg_t                          cfg;
  cmd_t                          cmd;
  coarse_t                       now;

  logic                          single_valid;
  single_t                       single_data;

  logic                          sorted_valid;
  beat_t                         sorted_data;

  logic                          m_exp_tvalid;
  logic                          m_exp_tready;
  logic [LINK_W-1:0]             m_exp_tdata;
  logic [NUM_IMPORTS-1:0]        s_imp_tvalid;
  logic [NUM_IMPORTS-1:0]        s_imp_tready;
  logic [NUM_IMPORTS*LINK_W-1:0] s_imp_tdata;

  logic                          merged_valid;
  mbeat_t                        merged_data;
  logic [NUM_IMPORTS-1:0]        import_stale;

  cnt_inc_t                      inc_sort_late;
  cnt_inc_t                      inc_sort_early;
  cnt_inc_t                      inc_export_singles;
  cnt_inc_t                      inc_export_drop;
  cnt_inc_t                      inc_local_ovf;
  cnt_inc_t                      inc_import_singles;
  cnt_inc_t                      inc_import_discard;
  cnt_inc_t                      inc_import_order;
  cnt_inc_t                      inc_import_stale;
  logic                          sort_idle;
  logic                          xchg_idle;

  clocking mon @(posedge clk);
    input rst_n, cmd, now, single_valid, single_data, sorted_valid, sorted_data;
    input m_exp_tvalid, m_exp_tready, m_exp_tdata, s_imp_tvalid, s_imp_tready, s_imp_tdata;
    input merged_valid, merged_data, import_stale;
    input inc_sort_late, inc_sort_early, inc_export_singles, inc_export_drop, inc_local_ovf;
    input inc_import_singles, inc_import_discard, inc_import_order, inc_import_stale;
    input sort_idle, xchg_idle;
  endclocking

endinterface
