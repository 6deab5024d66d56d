// =============================================================================
// brg_beat_if.sv : sorted singles and watermarks to the exchange
// =============================================================================

interface brg_beat_if;
  import brg_pkg::*;

  logic valid;
  beat_t  data;

  modport src (
    output valid,
    output data
  );

  modport dst (
    input  valid,
    input  data
  );
endinterface
