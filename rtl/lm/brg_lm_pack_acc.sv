// =============================================================================
// brg_lm_pack_acc.sv : bit accumulator of the list-mode packer
// =============================================================================

module brg_lm_pack_acc #(
    parameter  int PAYLOAD_W  = 61,
    parameter  int RECORD_MAX = 63,
    localparam int ACC_W      = PAYLOAD_W + RECORD_MAX - 1,
    localparam int FILL_W     = $clog2(ACC_W + 1),
    localparam int LENGTH_W   = $clog2(RECORD_MAX + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // one record per clock, left-aligned
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [RECORD_MAX-1:0] in_bits,
    input  logic [  LENGTH_W-1:0] in_length,
    // pad the partial word
    input  logic                  flush,
    // payload of the oldest full word
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [ PAYLOAD_W-1:0] out_payload,
    output logic                  out_start,
    // state for the flush timer and the unit status
    output logic                  padded,
    output logic                  opened,
    output logic                  partial,
    output logic                  empty
);

  // The fill never reaches three words, so the word boundaries are compared
  // directly instead of dividing.
  if (RECORD_MAX > 2 * PAYLOAD_W) begin : g_size_check
    $error("brg_lm_pack_acc: a record may span at most two words");
  end

  localparam logic [FILL_W-1:0] ONE_WORD = FILL_W'(PAYLOAD_W);
  localparam logic [FILL_W-1:0] TWO_WORDS = FILL_W'(2 * PAYLOAD_W);

  logic [ACC_W-1:0] bits;
  logic [FILL_W-1:0] fill;
  logic start;

  // ---------------------------------------------------------------------------
  // Fill decode
  // ---------------------------------------------------------------------------
  logic [FILL_W-1:0] base;
  logic [FILL_W-1:0] fill_end;
  logic              pop;
  logic              take;

  // A record is placed behind the bits that stay after the head word leaves.
  // It is taken with a full word held only in a clock that writes that word,
  // so the place never depends on out_ready.
  assign base      = out_valid ? fill - ONE_WORD : fill;
  assign fill_end  = base + FILL_W'(in_length);

  assign out_valid = (fill >= ONE_WORD);
  assign pop       = out_valid && out_ready;
  assign in_ready  = !flush && (fill < TWO_WORDS) && (!out_valid || out_ready);
  assign take      = in_valid && in_ready;
  assign padded    = flush && !out_valid && (fill != '0);
  assign partial   = (fill != '0) && (fill != ONE_WORD) && (fill != TWO_WORDS);
  assign empty     = (fill == '0);

  // a new partial word begins with this record
  assign opened = take && (fill_end != ONE_WORD) && (fill_end != TWO_WORDS)
                && ((base == '0) || (fill_end > ONE_WORD));

  assign out_payload = bits[ACC_W-1-:PAYLOAD_W];
  assign out_start   = start;

  // ---------------------------------------------------------------------------
  // Record placement
  // ---------------------------------------------------------------------------
  // Bits beyond the record length and beyond the fill are cleared, so the
  // padding of a flush is zero whatever the storage held after reset.
  logic [RECORD_MAX-1:0] record_bits;
  logic [     ACC_W-1:0] placed;
  logic [     ACC_W-1:0] kept;
  logic [     ACC_W-1:0] shifted;

  assign record_bits = in_bits & ~({RECORD_MAX{1'b1}} >> in_length);
  assign placed      = {record_bits, {(ACC_W - RECORD_MAX) {1'b0}}} >> base;
  assign kept        = ~({ACC_W{1'b1}} >> base);
  assign shifted     = pop ? (bits << PAYLOAD_W) : bits;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
    end else if (take) begin
      fill <= fill_end;
    end else if (padded) begin
      fill <= ONE_WORD;
    end else if (pop) begin
      fill <= base;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      bits <= (shifted & kept) | placed;
    end else if (pop) begin
      bits <= shifted;
    end
  end

  always_ff @(posedge clk) begin
    if (take && (base == '0)) begin
      start <= 1'b1;
    end else if (pop) begin
      start <= 1'b0;
    end
  end

endmodule
