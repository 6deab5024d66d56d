// =============================================================================
// brg_formal_icg.sv : clock-gate cell held open for proofs
// =============================================================================

// The proofs run on one clock, so the gate passes it through unchanged. The
// gate enables themselves are checked in simulation.
module ICGx1_ASAP7_75t_R (
  input  logic CLK,
  input  logic ENA,
  input  logic SE,
  output logic GCLK
);

  assign GCLK = CLK;

endmodule
