// =============================================================================
// brg_lm_format.sv : run settings and the format word of a RUN rise
// =============================================================================

module brg_lm_format
  import brg_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    // The unit reads the run settings of the shared configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t            cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            rise_push,
    output logic            run_change,
    output logic            layer_format,
    output logic            packed_mode,
    output logic            rise_pending,
    output logic [LM_W-1:0] format_word
);

  // ---------------------------------------------------------------------------
  // Held settings
  // ---------------------------------------------------------------------------
  // The format word's kind, subtype and spare bits are fixed, and its layer
  // and packing bits are layer_format and packed_mode, so only the other
  // settings of the RUN rise are held.
  typedef struct packed {
    logic                        walk;
    logic [SECTOR_W-1:0]         sector;
    logic [LM_ESHIFT_W-1:0]      eshift;
    logic [PACK_TOF_SHIFT_W-1:0] tof_shift;
    logic [PACK_TOF_SHORT_W-1:0] tof_short;
    logic                        e_drop;
    logic [PACK_E_SHORT_W-1:0]   e_short;
    logic [PACK_E_BASE_W-1:0]    e_base;
    logic [PACK_FLUSH_W-1:0]     flush;
  } format_t;

  // These flops sit behind the unit gate (clk is the gated clock). A change of
  // RUN opens the gate, so run_q never misses an edge and the settings load
  // with the gate open.
  logic    run_q;
  logic    run_rise;
  format_t format_held;

  assign run_rise   = cfg.run && !run_q;
  assign run_change = cfg.run != run_q;

  // A rise waits here until its format entry enters the packer queue. Rises
  // that come while one waits, which needs RUN toggled against a stalled
  // consumer, share its entry and leave it the settings of the last. A rise in
  // the clock that the entry is pushed waits for an entry of its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q        <= 1'b0;
      layer_format <= 1'b0;
      packed_mode  <= 1'b0;
      rise_pending <= 1'b0;
    end else begin
      run_q <= cfg.run;
      if (run_rise) begin
        layer_format <= cfg.lm_doi;
        packed_mode  <= cfg.lm_compress;
      end
      rise_pending <= run_rise || (rise_pending && !rise_push);
    end
  end

  always_ff @(posedge clk) begin
    if (run_rise) begin
      format_held.walk      <= cfg.walk_enable;
      format_held.sector    <= cfg.sector_id;
      format_held.eshift    <= cfg.lm_eshift;
      format_held.tof_shift <= cfg.lm_tof_shift;
      format_held.tof_short <= (cfg.lm_tof_short < PACK_TOF_SHORT_W'(PACK_TOF_SHORT_MIN))
                             ? PACK_TOF_SHORT_W'(PACK_TOF_SHORT_MIN) : cfg.lm_tof_short;
      format_held.e_drop    <= cfg.lm_e_drop;
      format_held.e_short   <= (cfg.lm_e_short < PACK_E_SHORT_W'(PACK_E_SHORT_MIN))
                             ? PACK_E_SHORT_W'(PACK_E_SHORT_MIN) : cfg.lm_e_short;
      format_held.e_base    <= cfg.lm_e_base;
      format_held.flush     <= (cfg.lm_flush == '0) ? PACK_FLUSH_W'(1) : cfg.lm_flush;
    end
  end

  // ---------------------------------------------------------------------------
  // Format word
  // ---------------------------------------------------------------------------
  always_comb begin
    format_word                                      = '0;
    format_word[LM_W-1-:LM_KIND_W]                   = LM_TAG;
    format_word[TAG_SUBTYPE_LSB+:TAG_SUBTYPE_W]      = TAG_FORMAT;
    format_word[TAG_FORMAT_BIT]                      = layer_format;
    format_word[TAG_PACKED_BIT]                      = packed_mode;
    format_word[FMT_WALK_BIT]                        = format_held.walk;
    format_word[FMT_SECTOR_LSB+:SECTOR_W]            = format_held.sector;
    format_word[FMT_ESHIFT_LSB+:LM_ESHIFT_W]         = format_held.eshift;
    format_word[FMT_TOF_SHIFT_LSB+:PACK_TOF_SHIFT_W] = format_held.tof_shift;
    format_word[FMT_TOF_SHORT_LSB+:PACK_TOF_SHORT_W] = format_held.tof_short;
    format_word[FMT_E_DROP_BIT]                      = format_held.e_drop;
    format_word[FMT_E_SHORT_LSB+:PACK_E_SHORT_W]     = format_held.e_short;
    format_word[FMT_E_BASE_LSB+:PACK_E_BASE_W]       = format_held.e_base;
    format_word[FMT_FLUSH_LSB+:PACK_FLUSH_W]         = format_held.flush;
  end

endmodule
