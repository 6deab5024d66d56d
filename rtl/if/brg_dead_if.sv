// =============================================================================
// brg_dead_if.sv : dead strobes per block, ingest to live time
// =============================================================================

interface brg_dead_if;
  import brg_pkg::*;

  // a decided strobe with a non-zero amount for some block
  logic                                        valid;
  // now of the strobe's accept clock
  coarse_t                                     coarse;
  logic [NUM_BLOCKS-1:0][DEAD_AMOUNT_W-1:0]    amount;

  modport src (
    output valid,
    output coarse,
    output amount
  );

  modport dst (
    input  valid,
    input  coarse,
    input  amount
  );
endinterface
