// =============================================================================
// brg_csr.sv : APB4 registers, counters, tables and time base
// =============================================================================

module brg_csr
  import brg_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 test_cg_en,
  input  logic                 psel,
  input  logic                 penable,
  input  logic                 pwrite,
  input  logic [15:0]          paddr,
  input  logic [31:0]          pwdata,
  input  logic [3:0]           pstrb,
  input  logic [2:0]           pprot,
  output logic [31:0]          prdata,
  output logic                 pready,
  output logic                 pslverr,
  input  logic                 time_sync,
  output cfg_t                 cfg,
  output cmd_t                 cmd,
  output coarse_t              now,
  output logic [NUM_UNITS-1:0] cg_open,
  input  logic [NUM_UNITS-1:0] unit_idle,
  input  logic [NUM_IMPORTS-1:0] import_stale,
  input  logic                 cd_done,
  input  cnt_inc_t [NUM_CNT-1:0] cnt_inc,
  input  logic                 snap_latch,
  input  logic [CNT_IDX_W-1:0] snap_index,
  output logic [CNT_W-1:0]     snap_value,
  brg_tbl_if.host              tbl_ingest,
  brg_tbl_if.host              tbl_pulse,
  brg_tbl_if.host              tbl_anger,
  brg_tbl_if.host              tbl_energy,
  brg_tbl_if.host              tbl_tdc,
  brg_tbl_if.host              tbl_match,
  output logic                 irq
);

endmodule
