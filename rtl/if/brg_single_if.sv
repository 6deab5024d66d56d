// =============================================================================
// brg_single_if.sv : timestamped singles to the sorter
// =============================================================================

interface brg_single_if;
  import brg_pkg::*;

  logic valid;
  single_t  data;

  modport src (
    output valid,
    output data
  );

  modport dst (
    input  valid,
    input  data
  );
endinterface
