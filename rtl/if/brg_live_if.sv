// =============================================================================
// brg_live_if.sv : live-time words, brg_live to list mode
// =============================================================================

// A word moves in a clock with valid and ready. A word marked expired moves
// in every clock with valid, and is dropped by list mode when ready is low.
interface brg_live_if;
  import brg_pkg::*;

  logic              valid;
  logic [LM_W-1:0]   word;
  logic              expired;
  logic              ready;

  modport src (
    output valid,
    output word,
    output expired,
    input  ready
  );

  modport dst (
    input  valid,
    input  word,
    input  expired,
    output ready
  );
endinterface
