// =============================================================================
// brg_anger_if.sv : position results to the energy stage
// =============================================================================

interface brg_anger_if;
  import brg_pkg::*;

  logic valid;
  anger_event_t  data;

  modport src (
    output valid,
    output data
  );

  modport dst (
    input  valid,
    input  data
  );
endinterface
