// =============================================================================
// brg_ingest_if.sv : sample store writes and triggers, ingest to engine
// =============================================================================

interface brg_ingest_if;
  import brg_pkg::*;

  // sample store write, one per accepted strobe
  logic                                       store_we;
  logic [SAMPLE_IDX_W-1:0]                    store_index;
  logic [NUM_BLOCKS-1:0][STORE_WORD_W-1:0]    store_word;

  // trigger records from the picker
  logic                                       trig_valid;
  trig_t                                      trig;

  // per-block index through which trigger decisions have reached the queue
  logic [NUM_BLOCKS-1:0][SAMPLE_IDX_W-1:0]    decided_index;

  modport src (
    output store_we,
    output store_index,
    output store_word,
    output trig_valid,
    output trig,
    output decided_index
  );

  modport dst (
    input  store_we,
    input  store_index,
    input  store_word,
    input  trig_valid,
    input  trig,
    input  decided_index
  );
endinterface
