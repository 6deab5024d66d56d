// =============================================================================
// brg_single_if.sv : timestamped singles to the sorter
// =============================================================================

interface brg_single_if;
  import brg_pkg::*;

  logic valid;
  single_t  data;
  // scatter recovery: the single is a partial, which never leaves the sorter
  logic partial;

  modport src (
    output valid,
    output data,
    output partial
  );

  modport dst (
    input  valid,
    input  data,
    input  partial
  );
endinterface
