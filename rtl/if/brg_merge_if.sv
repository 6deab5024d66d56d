// =============================================================================
// brg_merge_if.sv : merged beats to the coincidence unit
// =============================================================================

interface brg_merge_if;
  import brg_pkg::*;

  logic valid;
  mbeat_t  data;

  modport src (
    output valid,
    output data
  );

  modport dst (
    input  valid,
    input  data
  );
endinterface
