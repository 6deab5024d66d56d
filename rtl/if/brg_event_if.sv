// =============================================================================
// brg_event_if.sv : pulse engine results to the Anger stage
// =============================================================================

interface brg_event_if;
  import brg_pkg::*;

  logic valid;
  pe_event_t  data;

  modport src (
    output valid,
    output data
  );

  modport dst (
    input  valid,
    input  data
  );
endinterface
