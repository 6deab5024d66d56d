// =============================================================================
// tb_live_small.sv : live-time testbench with 4-bit randoms counts
// =============================================================================

module tb_live_small;

  tb_live #(
      .RANDOMS_COUNT_W(4)
  ) u_tb ();

endmodule
