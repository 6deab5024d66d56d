// =============================================================================
// brg_lm_checker.sv : list-mode output and tag order checks
// =============================================================================

module brg_lm_checker
  import brg_pkg::*;
(
    input logic                 clk,
    input logic                 gclk,
    input logic                 rst_n,
    input logic                 time_load,
    input logic                 run,
    input logic                 lm_doi,
    input logic                 layer_format,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 packed_mode,
    input logic     [ LM_W-1:0] time_word,
    input logic                 rise_pending,
    input logic                 pack_push,
    input pack_in_t             pack_push_entry,
    input logic                 pack_queue_empty,
    input logic                 pack_in_valid,
    input logic                 pack_in_ready,
    input pack_in_t             pack_in_entry,
    input logic                 pack_out_valid,
    input logic                 pack_out_ready,
    input logic     [ LM_W-1:0] pack_out_word,
    input logic                 pack_out_packed,
    input logic                 pack_empty,
    input logic                 record_packed,
    input cnt_inc_t             inc_records,
    input cnt_inc_t             inc_packed_words,
    input logic                 pack_source,
    input logic                 direct_source,
    input logic                 word_drop,
    input logic                 out_full,
    input logic                 out_push,
    input logic     [ LM_W-1:0] out_word,
    input logic                 m_lm_tvalid,
    input logic                 m_lm_tready,
    input logic     [ LM_W-1:0] m_lm_tdata,
    input logic                 snap_start,
    input logic                 snap_busy,
    input logic     [CNT_IDX_W-1:0] snap_index,
    input logic                 delayed_valid,
    input time_t                delayed_time,
    input logic                 prompt_pop,
    input coarse_t              prompt_coarse,
    input logic                 time_taken,
    input coarse_t              time_tag,
    input logic                 gate_taken,
    input coarse_t              gate_tag,
    input logic                 drop_written,
    input logic     [CNT_W-1:0] drop_count,
    input logic     [      2:0] drops_now,
    input cnt_inc_t             inc_drop_prompt,
    input cnt_inc_t             inc_drop_delayed,
    input cnt_inc_t             inc_drop_tag,
    input cnt_inc_t             inc_drop_snapshot,
    input cnt_inc_t             inc_drop_live,
    input logic                 live_valid,
    input logic                 live_expired,
    input logic                 live_ready,
    input logic     [ LM_W-1:0] live_word,
    input logic                 live_drop,
    input logic                 live_pop,
    input logic     [ LM_W-1:0] live_head,
    input logic     [      2:0] live_count,
    input logic     [      6:0] out_count,
    input logic                 prompt_waiting,
    input logic                 time_waiting,
    input logic                 gate_waiting,
    input logic                 delayed_waiting,
    input logic                 snapshot_waiting,
    input logic                 drop_waiting,
    input logic                 idle
);

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // ---------------------------------------------------------------------------
  // AXI4-Stream output
  // ---------------------------------------------------------------------------
  // The first clock has no earlier reset sample to look back at.
  logic primed = 1'b0;

  always_ff @(posedge clk) primed <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n || (primed && $past(!rst_n)) |-> !m_lm_tvalid)
  else $error("m_lm_tvalid high in reset");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    m_lm_tvalid && !m_lm_tready |=> m_lm_tvalid && $stable(
      m_lm_tdata
  ))
  else $error("list-mode word changed before it moved");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    m_lm_tvalid |-> !$isunknown(m_lm_tdata));

  // ---------------------------------------------------------------------------
  // Snapshot words
  // ---------------------------------------------------------------------------
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) snap_start |=> !snap_start);

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) snap_start |-> !snap_busy)
  else $error("snapshot started while the previous one was written");

  a_start_word :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) snap_start |=> snapshot_waiting)
  else $error("first snapshot word not offered in the clock after the start");

  a_idle_index :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) !snap_busy |-> snap_index == '0)
  else $error("snapshot index %0d while no snapshot is written", snap_index);

  // ---------------------------------------------------------------------------
  // Word format
  // ---------------------------------------------------------------------------
  logic run_last;
  logic format_expected;
  logic packed_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_last        <= 1'b0;
      format_expected <= 1'b0;
      packed_expected <= 1'b0;
    end else begin
      run_last <= run;
      if (run && !run_last) begin
        format_expected <= lm_doi;
        packed_expected <= cfg.lm_compress;
      end
    end
  end

  a_format_at_run_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) $past(
      rst_n
  ) && $changed(
      layer_format
  ) |-> $past(
      run && !run_last
  ))
  else $error("word format changed other than in the clock after a RUN rise");

  a_format_value :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) layer_format == format_expected)
  else $error("word format differs from LM_DOI at the last RUN rise");

  a_packed_value :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) packed_mode == packed_expected)
  else $error("packing differs from LM_COMPRESS at the last RUN rise");

  a_tag_format :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    time_taken |-> time_word[TAG_FORMAT_BIT] == layer_format
                   && time_word[TAG_PACKED_BIT] == packed_mode)
  else $error("time tag without the format in use");

  // ---------------------------------------------------------------------------
  // Format words
  // ---------------------------------------------------------------------------
  // The expected word is built here from the registers at the rise, with the
  // clamps of the settings table.
  logic [LM_W-1:0] format_rise;
  logic            rise_owed;
  longint unsigned rise_pushed;
  longint unsigned rise_accepted;
  logic            rise_entry_pushed;
  logic            rise_entry_accepted;

  assign rise_entry_pushed   = pack_push && pack_push_entry.kind == PACK_RISE;
  assign rise_entry_accepted = pack_in_valid && pack_in_ready && pack_in_entry.kind == PACK_RISE;

  // Rises that come while a format entry is owed share that entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rise_owed     <= 1'b0;
      rise_pushed   <= 0;
      rise_accepted <= 0;
    end else begin
      rise_owed <= (run && !run_last) || (rise_owed && !rise_entry_pushed);
      if (run && !run_last) begin
        format_rise <= {LM_TAG, TAG_FORMAT, 1'b0, lm_doi, cfg.lm_compress, cfg.walk_enable, 2'd0,
                        cfg.sector_id, cfg.lm_eshift, 1'b0, cfg.lm_tof_shift,
                        (cfg.lm_tof_short < 4'd4) ? 4'd4 : cfg.lm_tof_short, 3'd0,
                        cfg.lm_e_drop, 1'b0, (cfg.lm_e_short == 3'd0) ? 3'd1 : cfg.lm_e_short,
                        cfg.lm_e_base, 4'd0, (cfg.lm_flush == 16'd0) ? 16'd1 : cfg.lm_flush};
      end
      rise_pushed   <= rise_pushed + longint'(rise_entry_pushed);
      rise_accepted <= rise_accepted + longint'(rise_entry_accepted);
    end
  end

  a_rise_entry_owed :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q) rise_entry_pushed |-> rise_owed)
  else $error("format entry without a RUN rise since the last one");

  a_rise_entry_kept :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q) rise_owed |-> rise_pending)
  else $error("RUN rise lost its format entry");

  a_rise_entry_first :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    pack_push && rise_owed |-> rise_entry_pushed)
  else $error("packer entry ahead of the format entry of a RUN rise");

  a_rise_accepted :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    rise_accepted <= rise_pushed && (!pack_queue_empty || rise_accepted == rise_pushed))
  else $error("format entries lost or repeated in the packer queue");

  a_rise_word :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    rise_entry_pushed |-> pack_push_entry.word == format_rise)
  else $error("format entry differs from the settings at the last RUN rise");

  c_lm_rises_shared :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_q) run && !run_last && rise_owed);

  // ---------------------------------------------------------------------------
  // Packer handshake
  // ---------------------------------------------------------------------------
  a_pack_in_hold :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    pack_in_valid && !pack_in_ready |=> pack_in_valid && $stable(pack_in_entry))
  else $error("packer input changed before it was taken");

  a_pack_in_known :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    pack_in_valid |-> !$isunknown(pack_in_entry));

  a_pack_out_hold :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    pack_out_valid && !pack_out_ready |=> pack_out_valid && $stable(pack_out_word)
                                          && $stable(pack_out_packed))
  else $error("packer word changed before it was written");

  a_pack_out_known :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    pack_out_valid |-> !$isunknown({pack_out_word, pack_out_packed}));

  a_pack_out_written :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    pack_out_ready |-> pack_out_valid && out_push && out_word == pack_out_word)
  else $error("packer word taken but not written");

  a_pack_out_first :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    pack_out_valid && !out_full && !drop_waiting |-> pack_out_ready)
  else $error("packer word waits behind a word other than a drop tag");

  a_pack_never_dropped :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q) word_drop |-> !pack_source)
  else $error("a packed, format or tag word from the packer was dropped");

  a_pack_out_kind :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    pack_out_valid |-> pack_out_packed == (pack_out_word[LM_W-1-:2] == LM_PROMPT))
  else $error("packed flag disagrees with the word kind");

  // In compressed mode every prompt, delayed, time and gating word goes
  // through the packer, so none can be dropped at the output FIFO.
  a_packed_no_direct :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q) packed_mode |-> !direct_source)
  else $error("plain word written in compressed mode");

  a_time_never_dropped :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    packed_mode && time_taken |-> pack_push && pack_push_entry.kind == PACK_MARKER
                                  && pack_push_entry.word == time_word)
  else $error("time tag left the prompt order without entering the packer");

  a_direct_after_packer :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    direct_source |-> pack_empty && pack_queue_empty && !rise_pending)
  else $error("plain word written while the packer holds words");

  // Markers and format entries come back out of the packer in order, as the
  // words that they carry.
  logic [LM_W-1:0] marked[$];

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      marked.delete();
    end else begin
      if (pack_out_ready && !pack_out_packed) begin
        if (marked.size() == 0) begin
          $error("packer wrote tag word %016h that it was never given", pack_out_word);
        end else begin
          if (pack_out_word != marked[0]) begin
            $error("packer wrote tag word %016h, expected %016h", pack_out_word, marked[0]);
          end
          void'(marked.pop_front());
        end
      end
      if (pack_in_valid && pack_in_ready && pack_in_entry.kind != PACK_RECORD) begin
        marked.push_back(pack_in_entry.word);
      end
    end
  end

  // An empty packer has written every tag and format word that it was given.
  a_marked_written :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    pack_empty |-> marked.size() == 0)
  else $error("packer empty with a tag or format word never written");

  a_records_counted :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    1'b1 |=> inc_records == cnt_inc_t'($past(record_packed)))
  else $error("LM_COUNT_RECORDS differs from the records packed");

  a_packed_words_counted :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    1'b1 |=> inc_packed_words == cnt_inc_t'($past(pack_out_ready && pack_out_packed)))
  else $error("LM_PACKED_WORDS differs from the packed words written");

  c_lm_pack_wait_room :
  cover property (@(posedge gclk) disable iff (!rst_n || !rst_n_q) pack_out_valid && out_full);

  c_lm_pack_input_held :
  cover property (@(posedge gclk) disable iff (!rst_n || !rst_n_q) pack_in_valid && !pack_in_ready);

  c_lm_direct_wait :
  cover property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    !packed_mode && !pack_empty && (prompt_waiting || delayed_waiting));

  c_lm_rise_compressed :
  cover property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    rise_entry_pushed && pack_push_entry.word[TAG_PACKED_BIT]);

  // ---------------------------------------------------------------------------
  // Delayed pairs in time order
  // ---------------------------------------------------------------------------
  logic  delayed_seen;
  time_t delayed_last;

  always_ff @(posedge clk) begin
    if (!rst_n || time_load) begin
      delayed_seen <= 1'b0;
    end else if (delayed_valid) begin
      delayed_seen <= 1'b1;
      delayed_last <= delayed_time;
    end
  end

  a_delayed_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q || time_load)
    delayed_valid && delayed_seen |-> time_le(
      delayed_last, delayed_time
  ))
  else $error("delayed pairs out of time order");

  // ---------------------------------------------------------------------------
  // Prompt words and tags in time order
  // ---------------------------------------------------------------------------
  logic    prompt_seen;
  coarse_t prompt_last;
  logic    tag_seen;
  coarse_t tag_last;
  logic    tag_now;
  coarse_t tag_time;

  assign tag_now  = time_taken || gate_taken;
  assign tag_time = time_taken ? time_tag : gate_tag;

  always_ff @(posedge gclk) begin
    if (!rst_n || time_load) begin
      prompt_seen <= 1'b0;
      tag_seen    <= 1'b0;
    end else begin
      if (prompt_pop) begin
        prompt_seen <= 1'b1;
        prompt_last <= prompt_coarse;
      end
      if (tag_now) begin
        tag_seen <= 1'b1;
        tag_last <= tag_time;
      end
    end
  end

  a_tag_after_prompt :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q || time_load)
    tag_now && prompt_seen |-> coarse_lt(
      prompt_last, tag_time
  ))
  else $error("tag written after a prompt word that is not earlier");

  a_prompt_after_tag :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q || time_load)
    prompt_pop && tag_seen |-> !coarse_lt(
      prompt_coarse, tag_last
  ))
  else $error("prompt word after a later tag");

  a_tag_order :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q || time_load)
    tag_now && tag_seen |-> !coarse_lt(
      tag_time, tag_last
  ))
  else $error("tags out of time order");

  // A tag is written only once the watermark has reached it or a pair at or
  // past it waits, and either keeps the unit busy in the clock before.
  a_tag_not_idle :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q || time_load)
    time_taken || gate_taken |-> !$past(idle))
  else $error("%0s tag written after idle was reported", time_taken ? "time" : "gating");

  a_one_order_word :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q) $onehot0(
      {prompt_pop, time_taken, gate_taken}
  ));

  // ---------------------------------------------------------------------------
  // Drop accounting
  // ---------------------------------------------------------------------------
  // Every dropped word is counted by kind and carried by exactly one drop tag,
  // including a drop in the clock in which a drop tag is written.
  longint unsigned dropped_total;
  longint unsigned tagged_total;
  logic            drop_saturated;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      dropped_total  <= 0;
      tagged_total   <= 0;
      drop_saturated <= 1'b0;
    end else begin
      dropped_total <= dropped_total + longint'(drops_now);
      if (drop_written) begin
        tagged_total <= tagged_total + longint'(drop_count);
      end
      if (drop_count == '1) begin
        drop_saturated <= 1'b1;
      end
    end
  end

  a_drops_carried :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q || drop_saturated)
    dropped_total == tagged_total + longint'(drop_count))
  else $error("drop tags do not carry every dropped word");

  a_drops_counted :
  assert property (@(posedge gclk) disable iff (!rst_n || !rst_n_q)
    drops_now != '0 |=> longint'(inc_drop_prompt) + longint'(inc_drop_delayed)
      + longint'(inc_drop_tag) + longint'(inc_drop_snapshot) + longint'(inc_drop_live)
      == longint'($past(
      drops_now
  )))
  else $error("a dropped word is not counted by kind");

  // ---------------------------------------------------------------------------
  // Live-time words
  // ---------------------------------------------------------------------------
  localparam int LIVE_DEPTH = 4;
  localparam int LIVE_ROOM = 32;

  logic            live_taken;
  longint unsigned live_in_total;
  longint unsigned live_out_total;

  assign live_taken = live_valid && live_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_in_total  <= 0;
      live_out_total <= 0;
    end else begin
      live_in_total  <= live_in_total + longint'(live_taken);
      live_out_total <= live_out_total + longint'(live_pop);
    end
  end

  a_live_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    live_ready == (int'(live_count) < LIVE_DEPTH))
  else $error("live staging ready does not follow its room");

  // Once staged, a live word leaves only through the output FIFO.
  a_live_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    live_in_total == live_out_total + longint'(live_count))
  else $error("a staged live word was lost");

  a_live_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    live_pop |-> int'(out_count) < LIVE_ROOM && out_push && out_word == live_head)
  else $error("live word written with the output FIFO at or above half full");

  a_live_last :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    live_pop |-> !prompt_waiting && !time_waiting && !gate_waiting && !delayed_waiting
                 && !snapshot_waiting && !pack_out_valid)
  else $error("live word written ahead of a waiting word");

  // past a deadline a drop tag waits while live words are staged
  a_drop_yields :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    drop_written |-> live_count == '0 || !live_expired)
  else $error("drop tag written past a deadline while live words are staged");

  a_drop_goes :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    drop_waiting && !out_full && (live_count == '0 || !live_expired) |-> drop_written)
  else $error("drop tag held with room and no expired live word staged");

  a_live_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    live_pop |-> !direct_source && !pack_source && !drop_written);

  a_live_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    live_drop == (live_valid && live_expired && !live_ready))
  else $error("live word dropped other than expired at a full staging FIFO");

  a_live_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    live_drop |=> inc_drop_live == cnt_inc_t'(1))
  else $error("live word dropped and not counted");

  a_live_drop_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    !live_drop |=> inc_drop_live == '0)
  else $error("LM_DROP_LIVE differs from the live words dropped");

  a_live_known :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    live_valid |-> !$isunknown(live_word));

  // the live stage holds neither the kind nor the top subtype bit
  a_live_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    live_valid |-> live_word[LM_W-1-:LM_KIND_W] == LM_TAG
                   && !live_word[TAG_SUBTYPE_LSB+TAG_SUBTYPE_W-1])
  else $error("live word %h is no tag of a subtype below 8", live_word);

  c_lm_live_word :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_q) live_pop);

  c_lm_live_wait_room :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    live_count != '0 && int'(out_count) >= LIVE_ROOM);

  c_lm_live_wait_word :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    live_count != '0 && int'(out_count) < LIVE_ROOM && out_push && !live_pop);

  c_lm_live_stage_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    live_valid && !live_ready && !live_expired);

  c_lm_live_drop :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_q) live_drop);

endmodule

bind brg_lm brg_lm_checker u_lm_checker (
    .clk              (clk),
    .gclk             (gclk),
    .rst_n            (rst_n),
    .time_load        (cmd.time_load),
    .run              (cfg.run),
    .lm_doi           (cfg.lm_doi),
    .layer_format     (layer_format),
    .cfg              (cfg),
    .packed_mode      (packed_mode),
    .time_word        (time_word),
    .rise_pending     (rise_pending),
    .pack_push        (pack_push),
    .pack_push_entry  (pack_push_entry),
    .pack_queue_empty (pack_queue_empty),
    .pack_in_valid    (!pack_queue_empty),
    .pack_in_ready    (pack_in_ready),
    .pack_in_entry    (pack_head),
    .pack_out_valid   (pack_out_valid),
    .pack_out_ready   (pack_out_ready),
    .pack_out_word    (pack_out_word),
    .pack_out_packed  (pack_out_packed),
    .pack_empty       (pack_empty),
    .record_packed    (record_packed),
    .inc_records      (inc_records),
    .inc_packed_words (inc_packed_words),
    .pack_source      (source == SRC_PACK),
    .direct_source    ((source == SRC_PROMPT) || (source == SRC_TIME) || (source == SRC_GATE)
                       || (source == SRC_DELAYED)),
    .word_drop        (word_drop),
    .out_full         (out_full),
    .out_push         (out_push),
    .out_word         (out_word),
    .m_lm_tvalid      (m_lm_tvalid),
    .m_lm_tready      (m_lm_tready),
    .m_lm_tdata       (m_lm_tdata),
    .snap_start       (snap_start),
    .snap_busy        (snap_busy),
    .snap_index       (snap_index),
    .delayed_valid    (pairs.delayed_valid),
    .delayed_time     (pairs.delayed.ts),
    .prompt_pop       (prompt_pop),
    .prompt_coarse    (prompt_head.coarse),
    .time_taken       (time_taken),
    .time_tag         (tag_time),
    .gate_taken       (gate_taken),
    .gate_tag         (gate_time),
    .drop_written     (drop_written),
    .drop_count       (drop_count),
    .drops_now        (drops_now),
    .inc_drop_prompt  (inc_drop_prompt),
    .inc_drop_delayed (inc_drop_delayed),
    .inc_drop_tag     (inc_drop_tag),
    .inc_drop_snapshot(inc_drop_snapshot),
    .inc_drop_live    (inc_drop_live),
    .live_valid       (live.valid),
    .live_expired     (live.expired),
    .live_ready       (live.ready),
    .live_word        (live.word),
    .live_drop        (live_drop),
    .live_pop         (live_pop),
    .live_head        (live_head),
    .live_count       (live_count),
    .out_count        (out_count),
    .prompt_waiting   (direct_ok && take_prompt),
    .time_waiting     (direct_ok && take_time),
    .gate_waiting     (direct_ok && take_gate),
    .delayed_waiting  (direct_ok && !delayed_empty),
    .snapshot_waiting (snap_state == SNAP_WORD),
    .drop_waiting     (drop_count != '0),
    .idle             (idle)
);
