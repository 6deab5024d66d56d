// =============================================================================
// brg_lm.sv : list-mode words, tags and snapshots
// =============================================================================

module brg_lm
  import brg_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            cg_open,
    input  logic                            test_cg_en,
    // The unit reads a few fields of the shared configuration and commands.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                            cfg,
    input  cmd_t                            cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  coarse_t                         now,
    input  logic                            gate_in,
           brg_coinc_if.dst                 pairs,
           brg_live_if.dst                  live,
    output logic                            m_lm_tvalid,
    input  logic                            m_lm_tready,
    output logic            [     LM_W-1:0] m_lm_tdata,
    input  logic                            snap_start,
    input  logic                            snap_held,
    output logic                            snap_busy,
    output logic            [CNT_IDX_W-1:0] snap_index,
    input  logic            [    CNT_W-1:0] snap_value,
    output cnt_inc_t                        inc_words,
    output cnt_inc_t                        inc_drop_prompt,
    output cnt_inc_t                        inc_drop_delayed,
    output cnt_inc_t                        inc_drop_tag,
    output cnt_inc_t                        inc_drop_snapshot,
    output cnt_inc_t                        inc_drop_live,
    output cnt_inc_t                        inc_time_tags,
    output cnt_inc_t                        inc_gate_tags,
    output cnt_inc_t                        inc_snapshots,
    output cnt_inc_t                        inc_records,
    output cnt_inc_t                        inc_packed_words,
    output logic                            idle
);

  // ---------------------------------------------------------------------------
  // Sizes and states
  // ---------------------------------------------------------------------------
  localparam int OUT_DEPTH = 64;
  localparam int STAGE_DEPTH = 4;
  localparam int PAYLOAD_W = LM_W - 2;
  localparam int STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int LIVE_DEPTH = 4;
  localparam int LIVE_COUNT_W = $clog2(LIVE_DEPTH + 1);
  localparam int LIVE_ROOM = OUT_DEPTH / 2;
  localparam int SEQ_W = 8;
  localparam int PACK_QUEUE_DEPTH = 2;

  // zero fields of the tag and snapshot words
  localparam int TIME_PAD_W = PAYLOAD_W - TAG_SUBTYPE_W - COARSE_W;
  localparam int GATE_PAD_W = TIME_PAD_W - 1;
  localparam int DROP_PAD_W = PAYLOAD_W - TAG_SUBTYPE_W - CNT_W;
  localparam int SNAP_PAD_W = PAYLOAD_W - CNT_IDX_W - SEQ_W - CNT_W;

  // drops of one kind in a clock, and of all kinds
  localparam int KIND_DROPS_W = 2;
  localparam int ALL_DROPS_W = 3;

  typedef enum logic [1:0] {
    SNAP_IDLE = 2'd0,
    SNAP_READ = 2'd1,
    SNAP_WORD = 2'd2
  } snap_state_e;

  typedef enum logic [3:0] {
    SRC_NONE     = 4'd0,
    SRC_DROP     = 4'd1,
    SRC_PACK     = 4'd2,
    SRC_PROMPT   = 4'd3,
    SRC_TIME     = 4'd4,
    SRC_GATE     = 4'd5,
    SRC_DELAYED  = 4'd6,
    SRC_SNAPSHOT = 4'd7,
    SRC_LIVE     = 4'd8
  } source_e;

  // Stage entries hold the standard payload and the two layers. The output
  // mux adds the kind and applies the format in use at the FIFO write.
  typedef struct packed {
    logic [PAYLOAD_W-1:0] payload;
    logic                 layer_a;
    logic                 layer_b;
  } pair_word_t;

  typedef struct packed {
    pair_word_t word;
    coarse_t    coarse;
  } prompt_entry_t;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  logic gclk;
  logic stage_clk;
  logic out_clk;
  logic activity;
  logic stage_activity;
  logic out_activity;

  brg_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (activity || cg_open),
      .test_enable(test_cg_en),
      .gclk       (gclk)
  );

  // The core gate stays open while words wait in the output FIFO, so the
  // staging and output FIFOs take gates of their own that open only for a
  // push or a pop.
  brg_clock_gate u_stage_gate (
      .clk        (gclk),
      .enable     (stage_activity || !rst_n || cg_open),
      .test_enable(test_cg_en),
      .gclk       (stage_clk)
  );

  brg_clock_gate u_out_gate (
      .clk        (gclk),
      .enable     (out_activity || !rst_n || cg_open),
      .test_enable(test_cg_en),
      .gclk       (out_clk)
  );

  // ---------------------------------------------------------------------------
  // Run settings and format word
  // ---------------------------------------------------------------------------
  logic            run_change;
  logic            layer_format;
  logic            packed_mode;
  logic            rise_pending;
  logic            rise_push;
  logic [LM_W-1:0] format_word;

  brg_lm_format u_format (
      .clk         (gclk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .rise_push   (rise_push),
      .run_change  (run_change),
      .layer_format(layer_format),
      .packed_mode (packed_mode),
      .rise_pending(rise_pending),
      .format_word (format_word)
  );

  // ---------------------------------------------------------------------------
  // Pair input and staging
  // ---------------------------------------------------------------------------
  logic prompt_in_valid;
  pair_t prompt_in;
  logic delayed_in_valid;
  pair_word_t delayed_word;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      prompt_in_valid  <= 1'b0;
      delayed_in_valid <= 1'b0;
    end else begin
      prompt_in_valid  <= pairs.prompt_valid;
      delayed_in_valid <= pairs.delayed_valid;
    end
  end

  always_ff @(posedge stage_clk) begin
    if (pairs.prompt_valid) begin
      prompt_in <= pairs.prompt;
    end
    if (pairs.delayed_valid) begin
      delayed_word <= pair_word(
          pairs.delayed.crystal_a,
          pairs.delayed.crystal_b,
          pairs.delayed.tof,
          pairs.delayed.energy_a,
          pairs.delayed.energy_b,
          pairs.delayed.layer_a,
          pairs.delayed.layer_b,
          cfg.lm_eshift
      );
    end
  end

  function automatic logic [LM_ENERGY_W-1:0] lm_energy(input logic [ENERGY_W-1:0] energy,
                                                       input logic [LM_ESHIFT_W-1:0] shift);
    logic [ENERGY_W-1:0] shifted;
    shifted = energy >> shift;
    return (shifted > ENERGY_W'({LM_ENERGY_W{1'b1}})) ? '1 : shifted[LM_ENERGY_W-1:0];
  endfunction

  function automatic pair_word_t pair_word(
      input logic [CRYSTAL_W-1:0] crystal_a, input logic [CRYSTAL_W-1:0] crystal_b,
      input logic [TOF_W-1:0] tof, input logic [ENERGY_W-1:0] energy_a,
      input logic [ENERGY_W-1:0] energy_b, input logic layer_a, input logic layer_b,
      input logic [LM_ESHIFT_W-1:0] shift);
    pair_word_t word;
    word.payload = {
      crystal_a, crystal_b, tof, lm_energy(energy_a, shift), lm_energy(energy_b, shift)
    };
    word.layer_a = layer_a;
    word.layer_b = layer_b;
    return word;
  endfunction

  // min(E >> (s + 1), 127) equals min(E >> s, 255) >> 1, so the layer format
  // takes the top bits of the standard energy fields and no second shifter.
  function automatic logic [PAYLOAD_W-1:0] coincidence_payload(input pair_word_t word,
                                                               input logic layer_fields);
    logic [PAYLOAD_W-1:0] payload;
    payload = word.payload;
    if (layer_fields) begin
      payload[LM_LAYER_A_BIT] = word.layer_a;
      payload[LM_LAYER_A_BIT-1-:LM_DOI_ENERGY_W] = word.payload[LM_LAYER_A_BIT-:LM_DOI_ENERGY_W];
      payload[LM_LAYER_B_BIT] = word.layer_b;
      payload[LM_LAYER_B_BIT-1-:LM_DOI_ENERGY_W] = word.payload[LM_LAYER_B_BIT-:LM_DOI_ENERGY_W];
    end
    return payload;
  endfunction

  logic                              prompt_full;
  logic                              prompt_empty;
  logic                              prompt_pop;
  prompt_entry_t                     prompt_push_entry;
  prompt_entry_t                     prompt_head;
  logic          [STAGE_COUNT_W-1:0] prompt_count;
  logic                              delayed_full;
  logic                              delayed_empty;
  logic                              delayed_pop;
  pair_word_t                        delayed_head;
  logic          [STAGE_COUNT_W-1:0] delayed_count;
  logic                              prompt_stage_drop;
  logic                              delayed_stage_drop;

  assign prompt_push_entry.word = pair_word(
      prompt_in.crystal_a,
      prompt_in.crystal_b,
      prompt_in.tof,
      prompt_in.energy_a,
      prompt_in.energy_b,
      prompt_in.layer_a,
      prompt_in.layer_b,
      cfg.lm_eshift
  );
  assign prompt_push_entry.coarse = prompt_in.ts[TIME_W-1:FRAC_W];
  assign prompt_stage_drop = prompt_in_valid && prompt_full;
  assign delayed_stage_drop = delayed_in_valid && delayed_full;

  brg_fifo #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH($bits(prompt_entry_t))
  ) u_prompt_stage (
      .clk      (stage_clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (prompt_in_valid && !prompt_full),
      .push_data(prompt_push_entry),
      .full     (prompt_full),
      .pop      (prompt_pop),
      .pop_data (prompt_head),
      .empty    (prompt_empty),
      .count    (prompt_count)
  );

  brg_fifo #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH($bits(pair_word_t))
  ) u_delayed_stage (
      .clk      (stage_clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (delayed_in_valid && !delayed_full),
      .push_data(delayed_word),
      .full     (delayed_full),
      .pop      (delayed_pop),
      .pop_data (delayed_head),
      .empty    (delayed_empty),
      .count    (delayed_count)
  );

  // ---------------------------------------------------------------------------
  // Time and gating tags
  // ---------------------------------------------------------------------------
  logic    take_prompt;
  logic    take_time;
  logic    take_gate;
  logic    time_taken;
  logic    gate_taken;
  coarse_t tag_time;
  coarse_t gate_time;
  logic    gate_rising;
  logic    tag_due;
  logic    gate_event;
  logic    gate_tag_drop;
  logic    tags_active;
  logic    tags_pending;

  brg_lm_tags u_tags (
      .clk          (clk),
      .gclk         (gclk),
      .rst_n        (rst_n),
      .time_load    (cmd.time_load),
      .tag_enable   (cfg.tag_enable),
      .tag_interval (cfg.tag_interval),
      .gate_rise    (cfg.gate_rise),
      .gate_fall    (cfg.gate_fall),
      .now          (now),
      .gate_in      (gate_in),
      .wm_valid     (pairs.wm_valid),
      .wm           (pairs.wm[TIME_W-1:FRAC_W]),
      .prompt_ready (!prompt_empty),
      .prompt_coarse(prompt_head.coarse),
      .take_prompt  (take_prompt),
      .take_time    (take_time),
      .take_gate    (take_gate),
      .prompt_taken (prompt_pop),
      .time_taken   (time_taken),
      .gate_taken   (gate_taken),
      .tag_time     (tag_time),
      .gate_time    (gate_time),
      .gate_rising  (gate_rising),
      .tag_due      (tag_due),
      .gate_event   (gate_event),
      .gate_tag_drop(gate_tag_drop),
      .active       (tags_active),
      .pending      (tags_pending)
  );

  // ---------------------------------------------------------------------------
  // Snapshots
  // ---------------------------------------------------------------------------
  // brg_csr latches the shadow and raises snap_start in the next clock. The
  // index is 0 whenever the unit is idle, so the shadow's read port loads the
  // first word in the start clock and the word is offered in the clock after.
  snap_state_e             snap_state;
  logic        [SEQ_W-1:0] snap_sequence;
  logic                    snap_taken;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      snap_state    <= SNAP_IDLE;
      snap_index    <= '0;
      snap_sequence <= '0;
    end else begin
      unique case (snap_state)
        SNAP_IDLE: begin
          if (snap_start) begin
            snap_state <= SNAP_WORD;
          end
        end
        SNAP_READ: snap_state <= SNAP_WORD;
        SNAP_WORD: begin
          if (snap_taken) begin
            snap_index <= snap_index + 1'b1;
            if (snap_index == CNT_IDX_W'(NUM_CNT - 1)) begin
              snap_state    <= SNAP_IDLE;
              snap_sequence <= snap_sequence + 1'b1;
            end else begin
              snap_state <= SNAP_READ;
            end
          end
        end
        default: snap_state <= SNAP_IDLE;
      endcase
    end
  end

  assign snap_busy = (snap_state != SNAP_IDLE);

  // ---------------------------------------------------------------------------
  // Live-time staging
  // ---------------------------------------------------------------------------
  logic                        live_full;
  logic                        live_empty;
  logic                        live_pop;
  logic [LIVE_WORD_HELD_W-1:0] live_stage_head;
  logic [            LM_W-1:0] live_head;
  logic [    LIVE_COUNT_W-1:0] live_count;
  logic                        live_drop;

  // An expired word moves whether or not it finds room.
  assign live.ready = !live_full;
  assign live_drop  = live.valid && live.expired && live_full;

  brg_fifo #(
      .DEPTH(LIVE_DEPTH),
      .WIDTH(LIVE_WORD_HELD_W)
  ) u_live_stage (
      .clk      (stage_clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (live.valid && !live_full),
      .push_data(live.word[LIVE_WORD_HELD_W-1:0]),
      .full     (live_full),
      .pop      (live_pop),
      .pop_data (live_stage_head),
      .empty    (live_empty),
      .count    (live_count)
  );

  assign live_head = {LIVE_WORD_TOP, live_stage_head};

  logic unused_live_top;

  assign unused_live_top = ^live.word[LM_W-1:LIVE_WORD_HELD_W];

  // ---------------------------------------------------------------------------
  // Tag words
  // ---------------------------------------------------------------------------
  logic [LM_W-1:0] time_word;
  logic [LM_W-1:0] gate_word;

  always_comb begin
    time_word                 = {LM_TAG, TAG_TIME, TIME_PAD_W'(0), tag_time};
    time_word[TAG_FORMAT_BIT] = layer_format;
    time_word[TAG_PACKED_BIT] = packed_mode;
  end

  assign gate_word = {LM_TAG, TAG_GATE, gate_rising, GATE_PAD_W'(0), gate_time};

  // ---------------------------------------------------------------------------
  // Packer queue
  // ---------------------------------------------------------------------------
  // The rise entry goes first, then the prompt order, then delayed records in
  // the clocks that the prompt order leaves free. The queue decouples these
  // choices from the packer's ready.
  logic     pack_queue_full;
  logic     pack_queue_empty;
  logic     pack_push;
  pack_in_t pack_push_entry;
  pack_in_t pack_head;
  logic     pack_in_ready;
  logic     pack_transfer;
  logic     order_to_pack;
  logic     pack_prompt;
  logic     pack_time;
  logic     pack_gate;
  logic     pack_delayed;

  assign rise_push     = rise_pending && !pack_queue_full;
  assign order_to_pack = packed_mode && !rise_pending && !pack_queue_full;
  assign pack_prompt   = order_to_pack && take_prompt;
  assign pack_time     = order_to_pack && take_time;
  assign pack_gate     = order_to_pack && take_gate;
  assign pack_delayed  = order_to_pack && !take_prompt && !take_time && !take_gate
                       && !delayed_empty;
  assign pack_push     = rise_push || pack_prompt || pack_time || pack_gate || pack_delayed;

  always_comb begin
    pack_push_entry      = '0;
    pack_push_entry.kind = PACK_RECORD;
    if (rise_pending) begin
      pack_push_entry.kind = PACK_RISE;
      pack_push_entry.word = format_word;
    end else if (take_prompt) begin
      pack_push_entry.word    = {LM_PROMPT, prompt_head.word.payload};
      pack_push_entry.layer_a = prompt_head.word.layer_a;
      pack_push_entry.layer_b = prompt_head.word.layer_b;
    end else if (take_time) begin
      pack_push_entry.kind = PACK_MARKER;
      pack_push_entry.word = time_word;
    end else if (take_gate) begin
      pack_push_entry.kind = PACK_MARKER;
      pack_push_entry.word = gate_word;
    end else begin
      pack_push_entry.delayed = 1'b1;
      pack_push_entry.word    = {LM_DELAYED, delayed_head.payload};
      pack_push_entry.layer_a = delayed_head.layer_a;
      pack_push_entry.layer_b = delayed_head.layer_b;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  brg_fifo #(
      .DEPTH(PACK_QUEUE_DEPTH),
      .WIDTH($bits(pack_in_t))
  ) u_pack_queue (
      .clk      (stage_clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (pack_push),
      .push_data(pack_push_entry),
      .full     (pack_queue_full),
      .pop      (pack_transfer),
      .pop_data (pack_head),
      .empty    (pack_queue_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pack_transfer = !pack_queue_empty && pack_in_ready;

  // ---------------------------------------------------------------------------
  // Packer
  // ---------------------------------------------------------------------------
  logic            pack_drain;
  logic            pack_out_valid;
  logic            pack_out_ready;
  logic [LM_W-1:0] pack_out_word;
  logic            pack_out_packed;
  logic            record_packed;
  logic            pack_active;
  logic            pack_empty;
  logic            pack_quiet;

  assign pack_drain = !cfg.run && !pairs.prompt_valid && !pairs.delayed_valid
                    && !prompt_in_valid && !delayed_in_valid && prompt_empty && delayed_empty
                    && pack_queue_empty && !rise_pending;

  brg_lm_pack u_pack (
      .clk          (gclk),
      .rst_n        (rst_n),
      .now          (now),
      .in_valid     (!pack_queue_empty),
      .in_ready     (pack_in_ready),
      .in_entry     (pack_head),
      .drain        (pack_drain),
      .out_valid    (pack_out_valid),
      .out_ready    (pack_out_ready),
      .out_word     (pack_out_word),
      .out_packed   (pack_out_packed),
      .record_packed(record_packed),
      .active       (pack_active),
      .empty        (pack_empty)
  );

  // Plain words written directly must not overtake what the packer holds. The
  // packer's empty is registered here to keep it off the arbiter path, and a
  // transfer clears it at once, so the flag is never set early.
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      pack_quiet <= 1'b1;
    end else begin
      pack_quiet <= pack_empty && !pack_transfer;
    end
  end

  // ---------------------------------------------------------------------------
  // Output arbiter and drop accounting
  // ---------------------------------------------------------------------------
  logic                      out_full;
  logic                      out_empty;
  logic                      out_push;
  logic    [       LM_W-1:0] out_word;
  logic    [OUT_COUNT_W-1:0] out_count;
  logic    [      CNT_W-1:0] drop_count;
  logic                      drop_written;
  source_e                   source;
  logic                      direct_ok;
  logic                      word_drop;
  logic    [ALL_DROPS_W-1:0] drops_now;
  logic    [        CNT_W:0] drop_sum;

  logic live_waiting;

  assign direct_ok    = !packed_mode && pack_quiet && pack_queue_empty && !rise_pending;
  assign live_waiting = !live_empty && (out_count < OUT_COUNT_W'(LIVE_ROOM));

  // Packer words wait for room and are never dropped. Past a sweep's deadline
  // a drop tag waits while live words are staged, or the tag of each dropped
  // word would hold the output FIFO at half full and drop the next in turn.
  always_comb begin
    if ((drop_count != '0) && !out_full && (live_empty || !live.expired)) begin
      source = SRC_DROP;
    end else if (pack_out_valid && !out_full) begin
      source = SRC_PACK;
    end else if (direct_ok && take_prompt) begin
      source = SRC_PROMPT;
    end else if (direct_ok && take_time) begin
      source = SRC_TIME;
    end else if (direct_ok && take_gate) begin
      source = SRC_GATE;
    end else if (direct_ok && !delayed_empty) begin
      source = SRC_DELAYED;
    end else if (snap_state == SNAP_WORD) begin
      source = SRC_SNAPSHOT;
    end else if (live_waiting) begin
      source = SRC_LIVE;
    end else begin
      source = SRC_NONE;
    end
  end

  always_comb begin
    unique case (source)
      SRC_DROP:     out_word = {LM_TAG, TAG_DROP, DROP_PAD_W'(0), drop_count};
      SRC_PACK:     out_word = pack_out_word;
      SRC_PROMPT:   out_word = {LM_PROMPT, coincidence_payload(prompt_head.word, layer_format)};
      SRC_TIME:     out_word = time_word;
      SRC_GATE:     out_word = gate_word;
      SRC_DELAYED:  out_word = {LM_DELAYED, coincidence_payload(delayed_head, layer_format)};
      SRC_SNAPSHOT: begin
        out_word = {LM_SNAPSHOT, snap_index, snap_sequence, SNAP_PAD_W'(0), snap_value};
      end
      SRC_LIVE:     out_word = live_head;
      default:      out_word = '0;
    endcase
  end

  assign out_push = (source != SRC_NONE) && !out_full;
  assign word_drop = (source != SRC_NONE) && (source != SRC_DROP) && out_full;
  assign drop_written = (source == SRC_DROP);
  assign pack_out_ready = (source == SRC_PACK);
  assign prompt_pop = (source == SRC_PROMPT) || pack_prompt;
  assign time_taken = (source == SRC_TIME) || pack_time;
  assign gate_taken = (source == SRC_GATE) || pack_gate;
  assign delayed_pop = (source == SRC_DELAYED) || pack_delayed;
  assign snap_taken = (source == SRC_SNAPSHOT);
  assign live_pop = (source == SRC_LIVE);

  assign drops_now = ALL_DROPS_W'(prompt_stage_drop) + ALL_DROPS_W'(delayed_stage_drop)
                   + ALL_DROPS_W'(gate_tag_drop) + ALL_DROPS_W'(word_drop)
                   + ALL_DROPS_W'(live_drop);
  assign drop_sum = {1'b0, drop_count} + (CNT_W + 1)'(drops_now);

  // The drop count saturates.
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      drop_count <= '0;
    end else if (drop_written) begin
      drop_count <= CNT_W'(drops_now);
    end else if (drop_sum[CNT_W]) begin
      drop_count <= '1;
    end else begin
      drop_count <= drop_sum[CNT_W-1:0];
    end
  end

  brg_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(LM_W)
  ) u_out_fifo (
      .clk      (out_clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (out_push),
      .push_data(out_word),
      .full     (out_full),
      .pop      (m_lm_tvalid && m_lm_tready),
      .pop_data (m_lm_tdata),
      .empty    (out_empty),
      .count    (out_count)
  );

  // Valid is masked by reset because the FIFO clears only at the first edge
  // of reset, and no word may leave while the unit is held in reset.
  assign m_lm_tvalid = rst_n && !out_empty;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // At most two events of a kind fall in one clock, so the increments are
  // held at their own width and widened at the ports.
  logic       words_q;
  logic [KIND_DROPS_W-1:0] drop_prompt_q;
  logic [KIND_DROPS_W-1:0] drop_delayed_q;
  logic [KIND_DROPS_W-1:0] drop_tag_q;
  logic       drop_snapshot_q;
  logic       drop_live_q;
  logic       time_tags_q;
  logic       gate_tags_q;
  logic       records_q;
  logic       packed_words_q;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      words_q         <= 1'b0;
      drop_prompt_q   <= '0;
      drop_delayed_q  <= '0;
      drop_tag_q      <= '0;
      drop_snapshot_q <= 1'b0;
      drop_live_q     <= 1'b0;
      time_tags_q     <= 1'b0;
      gate_tags_q     <= 1'b0;
      records_q       <= 1'b0;
      packed_words_q  <= 1'b0;
    end else begin
      words_q         <= out_push;
      drop_prompt_q   <= KIND_DROPS_W'(prompt_stage_drop)
                       + KIND_DROPS_W'(word_drop && (source == SRC_PROMPT));
      drop_delayed_q  <= KIND_DROPS_W'(delayed_stage_drop)
                       + KIND_DROPS_W'(word_drop && (source == SRC_DELAYED));
      drop_tag_q      <= KIND_DROPS_W'(gate_tag_drop)
                       + KIND_DROPS_W'(word_drop && ((source == SRC_TIME) || (source == SRC_GATE)));
      drop_snapshot_q <= word_drop && snap_taken;
      drop_live_q     <= live_drop;
      time_tags_q     <= tag_due;
      gate_tags_q     <= gate_event;
      records_q       <= record_packed;
      packed_words_q  <= pack_out_ready && pack_out_packed;
    end
  end

  // snap_start is already a register of brg_csr, so SNAPSHOTS takes it as it
  // stands and counts each snapshot in the clock after its latch.
  assign inc_words         = cnt_inc_t'(words_q);
  assign inc_drop_prompt   = cnt_inc_t'(drop_prompt_q);
  assign inc_drop_delayed  = cnt_inc_t'(drop_delayed_q);
  assign inc_drop_tag      = cnt_inc_t'(drop_tag_q);
  assign inc_drop_snapshot = cnt_inc_t'(drop_snapshot_q);
  assign inc_drop_live     = cnt_inc_t'(drop_live_q);
  assign inc_time_tags     = cnt_inc_t'(time_tags_q);
  assign inc_gate_tags     = cnt_inc_t'(gate_tags_q);
  assign inc_snapshots     = cnt_inc_t'(snap_start);
  assign inc_records       = cnt_inc_t'(records_q);
  assign inc_packed_words  = cnt_inc_t'(packed_words_q);

  // ---------------------------------------------------------------------------
  // Activity and idle
  // ---------------------------------------------------------------------------
  logic counting;
  logic words_held;

  assign counting = words_q || (drop_prompt_q != '0) || (drop_delayed_q != '0)
                  || (drop_tag_q != '0) || drop_snapshot_q || drop_live_q || time_tags_q
                  || gate_tags_q || records_q || packed_words_q;

  assign words_held = prompt_in_valid || delayed_in_valid || (prompt_count != '0)
                    || (delayed_count != '0) || (out_count != '0) || (drop_count != '0)
                    || snap_busy || snap_start || snap_held || (live_count != '0)
                    || rise_pending || !pack_queue_empty;

  assign stage_activity = pairs.prompt_valid || pairs.delayed_valid || prompt_in_valid
                        || delayed_in_valid || prompt_pop || delayed_pop || live.valid || live_pop
                        || pack_push || pack_transfer;

  assign out_activity = out_push || (m_lm_tvalid && m_lm_tready);

  assign activity = pairs.prompt_valid || pairs.delayed_valid || live.valid || words_held
                  || counting || run_change || tags_active
                  || cmd.time_load || pack_active || (pack_drain && !pack_empty)
                  || (pack_empty && !pack_quiet);

  // A partial word waiting for its timeout keeps the unit busy but not the gate,
  // and so does a tag that the prompt watermark has reached.
  assign idle = !words_held && !pairs.prompt_valid && !pairs.delayed_valid && !live.valid
              && pack_empty && !tags_pending;

endmodule
