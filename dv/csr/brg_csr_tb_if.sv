// =============================================================================
// brg_csr_tb_if.sv : register block pins for the testbench
// =============================================================================

interface brg_csr_tb_if
  import brg_pkg::*;
(
    input logic clk
);

  logic                       rst_n;
  logic                       test_cg_en;

  // APB4
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic     [           15:0] paddr;
  logic     [           31:0] pwdata;
  logic     [            3:0] pstrb;
  logic     [            2:0] pprot;
  logic     [           31:0] prdata;
  logic                       pready;
  logic                       pslverr;

  // unit side
  logic                       time_sync;
  cfg_t                       cfg;
  cmd_t                       cmd;
  coarse_t                    now;
  logic     [  NUM_UNITS-1:0] cg_open;
  logic     [  NUM_UNITS-1:0] unit_idle;
  logic     [NUM_IMPORTS-1:0] import_stale;
  logic                       cd_done;
  cnt_inc_t [    NUM_CNT-1:0] cnt_inc;
  logic                       snap_busy;
  logic                       snap_start;
  logic                       snap_held;
  logic     [  CNT_IDX_W-1:0] snap_index;
  logic     [      CNT_W-1:0] snap_value;
  logic                       irq;

endinterface
