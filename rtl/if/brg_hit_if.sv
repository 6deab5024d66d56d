// =============================================================================
// brg_hit_if.sv : extended TDC hits to the matcher
// =============================================================================

interface brg_hit_if;
  import brg_pkg::*;

  logic valid;
  hit_t  data;

  modport src (
    output valid,
    output data
  );

  modport dst (
    input  valid,
    input  data
  );
endinterface
