// =============================================================================
// brg_live.sv : per-crystal live time over aligned frames
// =============================================================================

module brg_live
  import brg_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             cg_open,
    input  logic             test_cg_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t             cfg,
    input  coarse_t          now,
           brg_merge_if.dst  merged,
           brg_dead_if.dst   dead,
    // units 0 to 7 idle
    input  logic             stream_idle,
    /* verilator lint_on UNUSEDSIGNAL */
           brg_live_if.src   live,
    output cnt_inc_t         inc_lt_frames,
    output cnt_inc_t         inc_lt_saturated,
    output cnt_inc_t         inc_lt_drop,
    output logic             idle
);

  // Placeholder until the unit is written: no words, no counts.
  logic unused;

  assign unused           = cg_open ^ test_cg_en ^ rst_n ^ clk;
  assign live.valid       = 1'b0;
  assign live.word        = '0;
  assign live.expired     = 1'b0;
  assign inc_lt_frames    = '0;
  assign inc_lt_saturated = '0;
  assign inc_lt_drop      = '0;
  assign idle             = 1'b1;

endmodule
