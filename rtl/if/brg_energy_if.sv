// =============================================================================
// brg_energy_if.sv : calibrated events to the matcher
// =============================================================================

interface brg_energy_if;
  import brg_pkg::*;

  logic valid;
  energy_event_t  data;

  modport src (
    output valid,
    output data
  );

  modport dst (
    input  valid,
    input  data
  );
endinterface
