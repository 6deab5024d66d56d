// =============================================================================
// brg_coinc_if.sv : pairs and prompt watermark to list mode
// =============================================================================

interface brg_coinc_if;
  import brg_pkg::*;

  // prompt pairs
  logic   prompt_valid;
  pair_t  prompt;

  // delayed pairs
  logic   delayed_valid;
  pair_t  delayed;

  // prompt watermark, held down to an open group
  logic   wm_valid;
  time_t  wm;

  modport src (
    output prompt_valid,
    output prompt,
    output delayed_valid,
    output delayed,
    output wm_valid,
    output wm
  );

  modport dst (
    input  prompt_valid,
    input  prompt,
    input  delayed_valid,
    input  delayed,
    input  wm_valid,
    input  wm
  );
endinterface
