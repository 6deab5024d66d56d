// =============================================================================
// brg_live_randoms.sv : singles-rate randoms counts and estimates
// =============================================================================

module brg_live_randoms
  import brg_pkg::*;
#(
    parameter int COUNT_W = RS_COUNT_W
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // counted singles
    input  logic                 inc_valid,
    input  logic                 inc_parity,
    input  logic                 inc_local,
    input  logic [ IMPORT_W-1:0] inc_import,
    input  logic [  BLOCK_W-1:0] inc_block,
    // scan of a swept parity
    input  logic                 scan_start,
    input  logic                 scan_parity,
    input  logic [ WINDOW_W-1:0] window,
    input  logic [LT_LOG2_W-1:0] log2,
    output logic                 estimate_valid,
    output rs_estimate_t         estimate,
    input  logic                 estimate_pop,
    output logic                 scan_done,
    output logic                 scan_saturated,
    output logic                 busy
);

  assign estimate_valid = 1'b0;
  assign estimate       = '0;
  assign scan_done      = scan_start;
  assign scan_saturated = 1'b0;
  assign busy           = 1'b0;

endmodule
