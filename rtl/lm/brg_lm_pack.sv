// =============================================================================
// brg_lm_pack.sv : record coding and packing of list-mode pairs
// =============================================================================

module brg_lm_pack
  import brg_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  coarse_t         now,
    // records, markers and the RUN-rise entry, one per clock
    input  logic            in_valid,
    output logic            in_ready,
    input  pack_in_t        in_entry,
    // RUN clear and brg_lm's stages empty
    input  logic            drain,
    // packed words, tag words after their markers and format words
    output logic            out_valid,
    input  logic            out_ready,
    output logic [LM_W-1:0] out_word,
    output logic            out_packed,
    // a record entered the partial word
    output logic            record_packed,
    // gate enable and unit idle
    output logic            active,
    output logic            empty
);

  // ---------------------------------------------------------------------------
  // Sizes and stage records
  // ---------------------------------------------------------------------------
  localparam int LENGTH_W = $clog2(PACK_RECORD_MAX + 1);
  localparam int CODE_W = LM_ENERGY_W + 1;
  localparam int CODE_LENGTH_W = 4;
  localparam int TOF_CODE_W = TOF_W + 1;
  localparam int DIFF_W = LM_ENERGY_W + 1;
  // left shifts that align a short code
  localparam int E_ALIGN_W = $clog2(LM_ENERGY_W + 1);
  localparam int TOF_ALIGN_W = $clog2(TOF_W + 1);
  localparam int HEADER_W = 2;
  localparam int PREFIX_W = HEADER_W + LOCAL_XTAL_W + CRYSTAL_W;
  localparam int LAYER_PREFIX_W = PREFIX_W + NUM_LAYERS;

  // Stage records carry the record string left-aligned in bits, or the whole
  // tag or format word of a marker or RUN-rise entry.
  typedef struct packed {
    pack_kind_e                 kind;
    logic [LM_W-1:0]            bits;
    logic signed [TOF_W-1:0]    tof;
    logic [DIFF_W-1:0]          diff_a;
    logic [DIFF_W-1:0]          diff_b;
    logic [LM_ENERGY_W-1:0]     value_a;
    logic [LM_ENERGY_W-1:0]     value_b;
  } fixed_stage_t;

  typedef struct packed {
    pack_kind_e                 kind;
    logic [LM_W-1:0]            bits;
    logic [LENGTH_W-1:0]        length;
    logic [CODE_W-1:0]          code_a;
    logic [CODE_LENGTH_W-1:0]   length_a;
    logic [DIFF_W-1:0]          diff_b;
    logic [LM_ENERGY_W-1:0]     value_b;
  } tof_stage_t;

  typedef struct packed {
    pack_kind_e                 kind;
    logic [LM_W-1:0]            bits;
    logic [LENGTH_W-1:0]        length;
    logic [CODE_W-1:0]          code_b;
    logic [CODE_LENGTH_W-1:0]   length_b;
  } energy_a_stage_t;

  typedef struct packed {
    pack_kind_e                 kind;
    logic [LM_W-1:0]            bits;
    logic [LENGTH_W-1:0]        length;
  } energy_b_stage_t;

  typedef struct packed {
    logic [CODE_W-1:0]          code;
    logic [CODE_LENGTH_W-1:0]   length;
  } energy_code_t;

  // ---------------------------------------------------------------------------
  // Energy code
  // ---------------------------------------------------------------------------
  // The code is left-aligned in CODE_W bits. A long code of the layer format
  // holds seven value bits, and dropped energies have no code.
  function automatic energy_code_t energy_code(
      input logic [DIFF_W-1:0] diff, input logic [LM_ENERGY_W-1:0] value,
      input logic [PACK_E_SHORT_W-1:0] short_width, input logic layer_fields,
      input logic drop);
    energy_code_t                  result;
    logic         [LM_ENERGY_W-1:0] high;
    high = {LM_ENERGY_W{1'b1}} << short_width;
    if (drop) begin
      result.code   = '0;
      result.length = '0;
    end else if (!diff[LM_ENERGY_W] && ((diff[LM_ENERGY_W-1:0] & high) == '0)) begin
      result.code   = {
        1'b0,
        LM_ENERGY_W'(diff[LM_ENERGY_W-1:0] << (E_ALIGN_W'(LM_ENERGY_W) - E_ALIGN_W'(short_width)))
      };
      result.length = CODE_LENGTH_W'(short_width) + 1'b1;
    end else if (layer_fields) begin
      result.code   = {1'b1, value[LM_DOI_ENERGY_W-1:0], 1'b0};
      result.length = CODE_LENGTH_W'(LM_DOI_ENERGY_W + 1);
    end else begin
      result.code   = {1'b1, value};
      result.length = CODE_LENGTH_W'(LM_ENERGY_W + 1);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage flow
  // ---------------------------------------------------------------------------
  logic            fixed_valid;
  logic            tof_valid;
  logic            energy_a_valid;
  logic            energy_b_valid;
  fixed_stage_t    fixed_q;
  tof_stage_t      tof_q;
  energy_a_stage_t energy_a_q;
  energy_b_stage_t energy_b_q;

  logic            fixed_open;
  logic            tof_open;
  logic            energy_a_open;
  logic            energy_b_open;
  logic            fixed_load;
  logic            tof_load;
  logic            energy_a_load;
  logic            energy_b_leave;
  logic            stages_empty;

  logic            acc_in_ready;
  logic            acc_out_valid;
  logic            word_written;

  assign energy_b_leave = energy_b_valid
                        && ((energy_b_q.kind == PACK_RECORD) ? acc_in_ready : word_written);

  assign energy_b_open = !energy_b_valid || energy_b_leave;
  assign energy_a_open = !energy_a_valid || energy_b_open;
  assign tof_open      = !tof_valid || energy_a_open;
  assign fixed_open    = !fixed_valid || tof_open;

  assign in_ready      = fixed_open;
  assign fixed_load    = in_valid && fixed_open;
  assign tof_load      = fixed_valid && tof_open;
  assign energy_a_load = tof_valid && energy_a_open;

  assign stages_empty  = !fixed_valid && !tof_valid && !energy_a_valid && !energy_b_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fixed_valid    <= 1'b0;
      tof_valid      <= 1'b0;
      energy_a_valid <= 1'b0;
      energy_b_valid <= 1'b0;
    end else begin
      if (fixed_open) begin
        fixed_valid <= in_valid;
      end
      if (tof_open) begin
        tof_valid <= fixed_valid;
      end
      if (energy_a_open) begin
        energy_a_valid <= tof_valid;
      end
      if (energy_b_open) begin
        energy_b_valid <= energy_a_valid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fixed fields
  // ---------------------------------------------------------------------------
  logic                        fixed_layer;
  logic [        SECTOR_W-1:0] fixed_sector;
  logic [PACK_TOF_SHIFT_W-1:0] fixed_tof_shift;
  logic [   PACK_E_BASE_W-1:0] fixed_e_base;

  logic [       CRYSTAL_W-1:0] crystal_a;
  logic [       CRYSTAL_W-1:0] crystal_b;
  logic [    LM_ENERGY_W-1:0] energy_a;
  logic [    LM_ENERGY_W-1:0] energy_b;
  logic                        a_local;
  logic [    LOCAL_XTAL_W-1:0] local_index;
  logic [       CRYSTAL_W-1:0] remote;
  logic [     LM_ENERGY_W-1:0] value_a;
  logic [     LM_ENERGY_W-1:0] value_b;
  fixed_stage_t                fixed_next;

  assign {crystal_a, crystal_b} = in_entry.word[LM_W-3-:2*CRYSTAL_W];
  assign energy_a    = in_entry.word[2*LM_ENERGY_W-1-:LM_ENERGY_W];
  assign energy_b    = in_entry.word[LM_ENERGY_W-1:0];
  assign a_local     = (crystal_a[CRYSTAL_W-1-:SECTOR_W] == fixed_sector);
  assign local_index = a_local ? crystal_a[LOCAL_XTAL_W-1:0] : crystal_b[LOCAL_XTAL_W-1:0];
  assign remote      = a_local ? crystal_b : crystal_a;
  assign value_a     = fixed_layer ? (energy_a >> 1) : energy_a;
  assign value_b     = fixed_layer ? (energy_b >> 1) : energy_b;

  always_comb begin
    fixed_next.kind    = in_entry.kind;
    fixed_next.bits    = in_entry.word;
    fixed_next.tof     = $signed(in_entry.word[2*LM_ENERGY_W+:TOF_W]) >>> fixed_tof_shift;
    fixed_next.diff_a  = {1'b0, value_a} - {1'b0, fixed_e_base};
    fixed_next.diff_b  = {1'b0, value_b} - {1'b0, fixed_e_base};
    fixed_next.value_a = value_a;
    fixed_next.value_b = value_b;
    if (in_entry.kind == PACK_RECORD) begin
      if (fixed_layer) begin
        fixed_next.bits = {
          1'b1, in_entry.delayed, local_index, remote, in_entry.layer_a, in_entry.layer_b,
          (LM_W - LAYER_PREFIX_W)'(0)
        };
      end else begin
        fixed_next.bits = {1'b1, in_entry.delayed, local_index, remote, (LM_W - PREFIX_W)'(0)};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fixed_load) begin
      fixed_q <= fixed_next;
    end
  end

  // settings of the fixed stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fixed_layer     <= 1'b0;
      fixed_sector    <= '0;
      fixed_tof_shift <= '0;
      fixed_e_base    <= '0;
    end else if (fixed_load && (in_entry.kind == PACK_RISE)) begin
      fixed_layer     <= in_entry.word[TAG_FORMAT_BIT];
      fixed_sector    <= in_entry.word[FMT_SECTOR_LSB+:SECTOR_W];
      fixed_tof_shift <= in_entry.word[FMT_TOF_SHIFT_LSB+:PACK_TOF_SHIFT_W];
      fixed_e_base    <= in_entry.word[FMT_E_BASE_LSB+:PACK_E_BASE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // TOF code
  // ---------------------------------------------------------------------------
  logic                        tof_layer;
  logic [PACK_TOF_SHORT_W-1:0] tof_short;
  logic [  PACK_E_SHORT_W-1:0] tof_e_short;
  logic                        tof_e_drop;

  logic [           TOF_W-1:0] tof_high;
  logic                        tof_fits;
  logic [      TOF_CODE_W-1:0] tof_code;
  logic [        LENGTH_W-1:0] tof_code_length;
  tof_stage_t                  tof_next;

  // The short code holds W_t bits when every bit from W_t - 1 up is a copy
  // of the sign.
  assign tof_high = {TOF_W{1'b1}} << (tof_short - 1'b1);
  assign tof_fits = ((fixed_q.tof & tof_high) == '0) || ((fixed_q.tof & tof_high) == tof_high);

  always_comb begin
    if (tof_fits) begin
      tof_code        = {
        1'b0, TOF_W'(fixed_q.tof << (TOF_ALIGN_W'(TOF_W) - TOF_ALIGN_W'(tof_short)))
      };
      tof_code_length = LENGTH_W'(tof_short) + 1'b1;
    end else begin
      tof_code        = {1'b1, fixed_q.tof};
      tof_code_length = LENGTH_W'(TOF_CODE_W);
    end
  end

  // The prefix has one of two lengths, so the code is placed by slices.
  always_comb begin
    tof_next.kind = fixed_q.kind;
    tof_next.bits = fixed_q.bits;
    tof_next.length = LENGTH_W'(PREFIX_W) + tof_code_length;
    {tof_next.code_a, tof_next.length_a} =
        energy_code(fixed_q.diff_a, fixed_q.value_a, tof_e_short, tof_layer, tof_e_drop);
    tof_next.diff_b = fixed_q.diff_b;
    tof_next.value_b = fixed_q.value_b;
    if (fixed_q.kind == PACK_RECORD) begin
      if (tof_layer) begin
        tof_next.bits = {
          fixed_q.bits[LM_W-1-:LAYER_PREFIX_W], tof_code, (LM_W - LAYER_PREFIX_W - TOF_CODE_W)'(0)
        };
        tof_next.length = LENGTH_W'(LAYER_PREFIX_W) + tof_code_length;
      end else begin
        tof_next.bits = {
          fixed_q.bits[LM_W-1-:PREFIX_W], tof_code, (LM_W - PREFIX_W - TOF_CODE_W)'(0)
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tof_load) begin
      tof_q <= tof_next;
    end
  end

  // settings of the TOF stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tof_layer   <= 1'b0;
      tof_short   <= PACK_TOF_SHORT_W'(12);
      tof_e_short <= PACK_E_SHORT_W'(7);
      tof_e_drop  <= 1'b0;
    end else if (tof_load && (fixed_q.kind == PACK_RISE)) begin
      tof_layer   <= fixed_q.bits[TAG_FORMAT_BIT];
      tof_short   <= fixed_q.bits[FMT_TOF_SHORT_LSB+:PACK_TOF_SHORT_W];
      tof_e_short <= fixed_q.bits[FMT_E_SHORT_LSB+:PACK_E_SHORT_W];
      tof_e_drop  <= fixed_q.bits[FMT_E_DROP_BIT];
    end
  end

  // ---------------------------------------------------------------------------
  // Energy A code
  // ---------------------------------------------------------------------------
  logic                      energy_a_layer;
  logic [PACK_E_SHORT_W-1:0] energy_a_e_short;
  logic                      energy_a_e_drop;
  energy_a_stage_t           energy_a_next;

  always_comb begin
    energy_a_next.kind   = tof_q.kind;
    energy_a_next.bits   = tof_q.bits;
    energy_a_next.length = tof_q.length + LENGTH_W'(tof_q.length_a);
    {energy_a_next.code_b, energy_a_next.length_b} = energy_code(
        tof_q.diff_b, tof_q.value_b, energy_a_e_short, energy_a_layer, energy_a_e_drop);
    if (tof_q.kind == PACK_RECORD) begin
      energy_a_next.bits = tof_q.bits | ({tof_q.code_a, (LM_W - CODE_W)'(0)} >> tof_q.length);
    end
  end

  always_ff @(posedge clk) begin
    if (energy_a_load) begin
      energy_a_q <= energy_a_next;
    end
  end

  // settings of the energy A stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      energy_a_layer   <= 1'b0;
      energy_a_e_short <= PACK_E_SHORT_W'(7);
      energy_a_e_drop  <= 1'b0;
    end else if (energy_a_load && (tof_q.kind == PACK_RISE)) begin
      energy_a_layer   <= tof_q.bits[TAG_FORMAT_BIT];
      energy_a_e_short <= tof_q.bits[FMT_E_SHORT_LSB+:PACK_E_SHORT_W];
      energy_a_e_drop  <= tof_q.bits[FMT_E_DROP_BIT];
    end
  end

  // ---------------------------------------------------------------------------
  // Energy B code
  // ---------------------------------------------------------------------------
  energy_b_stage_t energy_b_next;

  always_comb begin
    energy_b_next.kind   = energy_a_q.kind;
    energy_b_next.bits   = energy_a_q.bits;
    energy_b_next.length = energy_a_q.length + LENGTH_W'(energy_a_q.length_b);
    if (energy_a_q.kind == PACK_RECORD) begin
      energy_b_next.bits = energy_a_q.bits
                         | ({energy_a_q.code_b, (LM_W - CODE_W)'(0)} >> energy_a_q.length);
    end
  end

  always_ff @(posedge clk) begin
    if (energy_a_valid && energy_b_open) begin
      energy_b_q <= energy_b_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------
  logic                      entry_word;
  logic                      acc_flush;
  logic [PACK_PAYLOAD_W-1:0] acc_payload;
  logic                      acc_start;
  logic                      acc_padded;
  logic                      acc_opened;
  logic                      acc_partial;
  logic                      acc_empty;
  logic                      timer_flush;
  logic                      drain_flush;

  assign entry_word  = energy_b_valid && (energy_b_q.kind != PACK_RECORD);
  assign drain_flush = drain && stages_empty;
  assign acc_flush   = entry_word || timer_flush || drain_flush;

  brg_lm_pack_acc #(
      .PAYLOAD_W (PACK_PAYLOAD_W),
      .RECORD_MAX(PACK_RECORD_MAX)
  ) u_acc (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (energy_b_valid && (energy_b_q.kind == PACK_RECORD)),
      .in_ready   (acc_in_ready),
      .in_bits    (energy_b_q.bits[LM_W-1-:PACK_RECORD_MAX]),
      .in_length  (energy_b_q.length),
      .flush      (acc_flush),
      .out_valid  (acc_out_valid),
      .out_ready  (out_ready),
      .out_payload(acc_payload),
      .out_start  (acc_start),
      .padded     (acc_padded),
      .opened     (acc_opened),
      .partial    (acc_partial),
      .empty      (acc_empty)
  );

  // ---------------------------------------------------------------------------
  // Flush timer
  // ---------------------------------------------------------------------------
  logic [PACK_FLUSH_W-1:0] flush_periods;
  logic                    timer_armed;
  coarse_t                 deadline;
  logic                    due;
  logic                    due_q;

  assign due = timer_armed && acc_partial && !coarse_lt(now, deadline);

  // The due flag is registered to keep the time compare off the input
  // handshake. It is cleared when a new partial word opens in the same clock,
  // so that word keeps its full timeout.
  assign timer_flush = due_q && timer_armed && acc_partial;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_armed <= 1'b0;
      due_q       <= 1'b0;
    end else begin
      if (acc_opened) begin
        timer_armed <= 1'b1;
      end else if (!acc_partial) begin
        timer_armed <= 1'b0;
      end
      due_q <= due && !acc_opened;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_opened) begin
      deadline <= now + COARSE_W'(flush_periods);
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  // A marker or RUN-rise entry waits until the flush has emptied the
  // accumulator, so its word follows every record ahead of it.
  assign out_valid    = acc_out_valid || (entry_word && acc_empty);
  assign out_packed   = acc_out_valid;
  assign out_word     = acc_out_valid ? {LM_PROMPT, acc_start, acc_payload} : energy_b_q.bits;
  assign word_written = entry_word && acc_empty && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_periods <= PACK_FLUSH_W'(512);
    end else if (word_written && (energy_b_q.kind == PACK_RISE)) begin
      flush_periods <= energy_b_q.bits[FMT_FLUSH_LSB+:PACK_FLUSH_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign record_packed = energy_b_valid && (energy_b_q.kind == PACK_RECORD) && acc_in_ready;
  assign active = !stages_empty || acc_out_valid || due || due_q || (drain && !acc_empty);
  assign empty = stages_empty && acc_empty;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = acc_padded;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
