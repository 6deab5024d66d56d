// =============================================================================
// brg_lm_pack.sv : record coding and packing of list-mode pairs
// =============================================================================

module brg_lm_pack
  import brg_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  coarse_t         now,
    // records, markers and the RUN-rise entry, one per clock
    input  logic            in_valid,
    output logic            in_ready,
    input  pack_in_t        in_entry,
    // RUN clear and brg_lm's stages empty
    input  logic            drain,
    // packed words, tag words after their markers and format words
    output logic            out_valid,
    input  logic            out_ready,
    output logic [LM_W-1:0] out_word,
    output logic            out_packed,
    // a record entered the partial word
    output logic            record_packed,
    // gate enable and unit idle
    output logic            active,
    output logic            empty
);

  assign in_ready      = 1'b1;
  assign out_valid     = 1'b0;
  assign out_word      = '0;
  assign out_packed    = 1'b0;
  assign record_packed = 1'b0;
  assign active        = 1'b0;
  assign empty         = 1'b1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{clk, rst_n, now, in_valid, in_entry, drain, out_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
