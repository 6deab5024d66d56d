// =============================================================================
// brg_tb_pack_cases.svh : list-mode compression tests, review cases and edges
// =============================================================================

    // ---- list-mode compression: review cases and edges -------------------------
    task pack_cases(string name, output bit known);
      known = 1;
      case (name)
        "pack_restart_settings": test_pack_restart_settings();
        "pack_stall_rise":       test_pack_stall_rise();
        "pack_tag_order":        test_pack_tag_order();
        "pack_reset_mid_record": test_pack_reset_mid_record();
        "pack_sector_write":     test_pack_sector_write();
        "pack_tag_empty_flush":  test_pack_tag_empty_flush();
        "pack_stall_drops":      test_pack_stall_drops();
        "pack_drain_flush":      test_pack_drain_flush();
        "pack_live_time":        test_pack_live_time();
        "pack_rise_storm":       test_pack_rise_storm();
        default: known = 0;
      endcase
    endtask

    // =========================================================================
    // Settings and format words
    // =========================================================================
    typedef struct {
      bit compress;
      int tof_shift;
      int tof_short;
      bit e_drop;
      int e_short;
      int e_base;
      int flush;
    } pk_settings_t;

    // settings as a format word carries them, and the decoder's view of the stream
    typedef struct {
      bit packed_mode;
      bit layer;
      int sector;
      int tof_shift;
      int tof_short;
      bit e_drop;
      int e_short;
      int e_base;
    } pk_format_t;

    pk_settings_t    pk_next;
    bit [63:0]       pk_expected[$];
    longint unsigned pk_rise_nows[$];

    function pk_settings_t pk_defaults();
      pk_settings_t s;
      s.compress  = 1;
      s.tof_shift = 0;
      s.tof_short = 12;
      s.e_drop    = 0;
      s.e_short   = 6;
      s.e_base    = 20;
      s.flush     = 512;
      return s;
    endfunction

    task pk_write_settings(pk_settings_t s);
      pk_next = s;
      knobs.lm_compress = s.compress;
      env.reg_write(REG_LM_TOF_SHIFT, 32'(s.tof_shift));
      env.reg_write(REG_LM_TOF_SHORT, 32'(s.tof_short));
      env.reg_write(REG_LM_E_DROP, 32'(s.e_drop));
      env.reg_write(REG_LM_E_SHORT, 32'(s.e_short));
      env.reg_write(REG_LM_E_BASE, 32'(s.e_base));
      env.reg_write(REG_LM_FLUSH, 32'(s.flush));
    endtask

    // the format word of a RUN rise with the settings written, clamped as brg_lm uses them
    function bit [63:0] pk_format_word(pk_settings_t s);
      bit [63:0] w;
      int tof_short;
      int e_short;
      tof_short = (s.tof_short < PACK_TOF_SHORT_MIN) ? PACK_TOF_SHORT_MIN : s.tof_short;
      e_short   = (s.e_short < PACK_E_SHORT_MIN) ? PACK_E_SHORT_MIN : s.e_short;
      w = '0;
      w[63:62]                                     = LM_TAG;
      w[61:58]                                     = TAG_FORMAT;
      w[TAG_FORMAT_BIT]                            = knobs.lm_doi;
      w[TAG_PACKED_BIT]                            = s.compress;
      w[FMT_SECTOR_LSB+:4]                         = 4'(env.mcfg.sector_id);
      w[FMT_ESHIFT_LSB+:4]                         = 4'(env.mcfg.lm_eshift);
      w[FMT_TOF_SHIFT_LSB+:PACK_TOF_SHIFT_W]       = PACK_TOF_SHIFT_W'(s.tof_shift);
      w[FMT_TOF_SHORT_LSB+:PACK_TOF_SHORT_W]       = PACK_TOF_SHORT_W'(tof_short);
      w[FMT_E_DROP_BIT]                            = s.e_drop;
      w[FMT_E_SHORT_LSB+:PACK_E_SHORT_W]           = PACK_E_SHORT_W'(e_short);
      w[FMT_E_BASE_LSB+:PACK_E_BASE_W]             = PACK_E_BASE_W'(s.e_base);
      w[FMT_FLUSH_LSB+:PACK_FLUSH_W]               = PACK_FLUSH_W'((s.flush == 0) ? 1 : s.flush);
      return w;
    endfunction

    // RUN with LM_COMPRESS from the settings; each rise expects its format word
    task pk_run(bit run);
      bit rising;
      rising = run && !env.mcfg.run;
      env.set_run(run);
      if (rising) begin
        pk_expected.push_back(pk_format_word(pk_next));
        pk_rise_nows.push_back(env.apb.last_now);
      end
    endtask

    // =========================================================================
    // Decoder
    // =========================================================================
    pk_format_t      pk_fmt;
    int              pk_fmt_index;
    bit              pk_rec[$];
    bit              pk_synced;
    bit              pk_after_reset;
    int              pk_fed;
    int              pk_errors_shown;

    // stream seen since the last reset
    bit [63:0]       pk_formats[$];
    int              pk_packed;
    int              pk_records;
    int              pk_breaks;
    int              pk_empty_words;
    int              pk_unsynced;
    int              pk_raw_words;
    int              pk_between;
    int              pk_between_open;
    bit              pk_last_packed;

    // decoded stream: plain words in place of the records, format words left out
    bit [63:0]       pk_view[$];
    longint unsigned pk_view_nows[$];
    longint unsigned pk_view_cycles[$];
    int              pk_view_format[$];

    // packed words and records between consecutive time or gating tags
    int              pk_span_words[$];
    int              pk_span_records[$];
    int              pk_span_w;
    int              pk_span_r;

    function void pk_fail(string msg);
      pk_errors_shown++;
      if (pk_errors_shown <= 12) env.fail(msg);
      else env.errors++;
    endfunction

    function pk_format_t pk_reset_format();
      pk_format_t f;
      f.packed_mode = 0;
      f.layer       = 0;
      f.sector      = 0;
      f.tof_shift   = 0;
      f.tof_short   = 12;
      f.e_drop      = 0;
      f.e_short     = 7;
      f.e_base      = 0;
      return f;
    endfunction

    function void pk_clear_stream();
      pk_formats.delete();
      pk_expected.delete();
      pk_rise_nows.delete();
      pk_view.delete();
      pk_view_nows.delete();
      pk_view_cycles.delete();
      pk_view_format.delete();
      pk_span_words.delete();
      pk_span_records.delete();
      pk_packed       = 0;
      pk_records      = 0;
      pk_breaks       = 0;
      pk_empty_words  = 0;
      pk_unsynced     = 0;
      pk_raw_words    = 0;
      pk_between      = 0;
      pk_between_open = 0;
      pk_span_w       = 0;
      pk_span_r       = 0;
      pk_fmt_index    = 0;
      pk_fmt          = pk_reset_format();
    endfunction

    function void pk_start();
      pk_clear_stream();
      pk_rec.delete();
      pk_synced       = 1;
      pk_after_reset  = 0;
      pk_last_packed  = 0;
      pk_errors_shown = 0;
      pk_fed          = env.lm.words.size();
    endfunction

    // A reset keeps what the decoder holds, as software would, and starts a new count.
    function void pk_reset_seen();
      pk_clear_stream();
      pk_after_reset = 1;
      pk_fed         = 0;
    endfunction

    function longint unsigned pk_bits(int from, int width);
      longint unsigned v;
      v = 0;
      for (int i = 0; i < width; i++) v = (v << 1) | longint'(pk_rec[from+i]);
      return v;
    endfunction

    // record length as far as the flags seen so far tell it
    function int pk_needed();
      int n;
      n = 28 + (pk_fmt.layer ? 2 : 0);
      if (pk_rec.size() <= n) return n + 1;
      n += 1 + (pk_rec[n] ? 16 : pk_fmt.tof_short);
      if (pk_fmt.e_drop) return n;
      for (int e = 0; e < 2; e++) begin
        if (pk_rec.size() <= n) return n + 1;
        n += 1 + (pk_rec[n] ? (pk_fmt.layer ? LM_DOI_ENERGY_W : LM_ENERGY_W) : pk_fmt.e_short);
      end
      return n;
    endfunction

    function int pk_energy(ref int p, input string which);
      int v;
      int d;
      int width;
      width = pk_fmt.layer ? LM_DOI_ENERGY_W : LM_ENERGY_W;
      if (pk_rec[p]) begin
        v = int'(pk_bits(p + 1, width));
        d = v - pk_fmt.e_base;
        if (d >= 0 && d < (1 << pk_fmt.e_short)) begin
          pk_fail($sformatf("record %0d: long code for energy %s %0d, which the short code holds",
                            pk_records, which, v));
        end
        p += 1 + width;
      end else begin
        v = pk_fmt.e_base + int'(pk_bits(p + 1, pk_fmt.e_short));
        p += 1 + pk_fmt.e_short;
      end
      return v;
    endfunction

    // the coincidence word a complete record stands for
    function bit [63:0] pk_restore();
      bit [63:0] w;
      int p;
      int local_address;
      int remote_address;
      int a;
      int b;
      int t;
      int lo;
      int hi;
      int energy_a;
      int energy_b;
      bit layer_a;
      bit layer_b;
      bit [15:0] tof;
      local_address  = (pk_fmt.sector << 11) | int'(pk_bits(2, 11));
      remote_address = int'(pk_bits(13, 15));
      p = 28;
      layer_a = 0;
      layer_b = 0;
      if (pk_fmt.layer) begin
        layer_a = pk_rec[28];
        layer_b = pk_rec[29];
        p = 30;
      end

      // TOF
      lo = -(1 << (pk_fmt.tof_short - 1));
      hi = 1 << (pk_fmt.tof_short - 1);
      if (pk_rec[p]) begin
        t = sext(int'(pk_bits(p + 1, 16)), 16);
        if (t >= lo && t < hi) begin
          pk_fail($sformatf("record %0d: long TOF code for %0d, which %0d bits hold", pk_records, t,
                            pk_fmt.tof_short));
        end
        p += 17;
      end else begin
        t = sext(int'(pk_bits(p + 1, pk_fmt.tof_short)), pk_fmt.tof_short);
        p += 1 + pk_fmt.tof_short;
      end
      tof = 16'(t <<< pk_fmt.tof_shift);

      // energies
      energy_a = 0;
      energy_b = 0;
      if (!pk_fmt.e_drop) begin
        energy_a = pk_energy(p, "A");
        energy_b = pk_energy(p, "B");
      end

      // the local member is crystal A when both carry SECTOR_ID
      if ((remote_address >> 11) == pk_fmt.sector && local_address > remote_address) begin
        pk_fail($sformatf("record %0d: local member 0x%04h above the other 0x%04h of the local sector",
                          pk_records, local_address, remote_address));
      end
      a = (local_address <= remote_address) ? local_address : remote_address;
      b = (local_address <= remote_address) ? remote_address : local_address;
      w = '0;
      w[63:62] = pk_rec[1] ? LM_DELAYED : LM_PROMPT;
      w[61:47] = 15'(a);
      w[46:32] = 15'(b);
      w[31:16] = tof;
      if (pk_fmt.layer) begin
        w[LM_LAYER_A_BIT] = layer_a;
        w[14:8]           = 7'(energy_a);
        w[LM_LAYER_B_BIT] = layer_b;
        w[6:0]            = 7'(energy_b);
      end else begin
        w[15:8] = 8'(energy_a);
        w[7:0]  = 8'(energy_b);
      end
      return w;
    endfunction

    function void pk_view_push(bit [63:0] w, longint unsigned cycle, longint unsigned now);
      pk_view.push_back(w);
      pk_view_cycles.push_back(cycle);
      pk_view_nows.push_back(now);
      pk_view_format.push_back(pk_fmt_index);
    endfunction

    function void pk_packed_word(bit [63:0] w, longint unsigned cycle, longint unsigned now);
      bit start;
      start = w[PACK_START_BIT];
      pk_packed++;
      pk_span_w++;
      if (!pk_synced) begin
        if (!start) begin
          pk_unsynced++;
          return;
        end
        pk_synced = 1;
      end
      if (start && pk_rec.size() > 0) begin
        pk_breaks++;
        if (!pk_after_reset) begin
          pk_fail($sformatf("packed word %016h: start flag with %0d bits of a record pending, no reset between",
                            w, pk_rec.size()));
        end
        pk_rec.delete();
      end else if (!start && pk_rec.size() == 0) begin
        pk_fail($sformatf("packed word %016h: start flag clear at a record boundary", w));
      end
      if (start) pk_after_reset = 0;

      for (int p = PACK_PAYLOAD_W - 1; p >= 0; p--) begin
        if (pk_rec.size() == 0 && !w[p]) begin
          if (p == PACK_PAYLOAD_W - 1) begin
            pk_empty_words++;
            pk_fail($sformatf("packed word %016h holds no record bit", w));
          end
          if ((w & ((64'd1 << p) - 1)) != 0) begin
            pk_fail($sformatf("packed word %016h: padding from bit %0d is not zero", w, p));
          end
          break;
        end
        pk_rec.push_back(w[p]);
        if (pk_rec.size() == pk_needed()) begin
          pk_view_push(pk_restore(), cycle, now);
          pk_records++;
          pk_span_r++;
          pk_rec.delete();
        end else if (pk_rec.size() > PACK_RECORD_MAX) begin
          pk_fail($sformatf("packed word %016h: record longer than %0d bits", w, PACK_RECORD_MAX));
          pk_rec.delete();
        end
      end
    endfunction

    function void pk_format_seen(bit [63:0] w);
      bit [63:0] fields;
      fields = '0;
      fields[63:56] = '1;
      fields[55]    = 1'b1;
      fields[51:44] = '1;
      fields[42:36] = '1;
      fields[32]    = 1'b1;
      fields[30:20] = '1;
      fields[15:0]  = '1;
      fields[57]    = 1'b0;
      if ((w & ~fields) != 0) pk_fail($sformatf("format word %016h: reserved bits set", w));
      if (pk_rec.size() > 0 && !pk_after_reset) begin
        pk_fail($sformatf("format word %016h written with %0d bits of a record pending", w,
                          pk_rec.size()));
      end
      pk_formats.push_back(w);
      pk_fmt_index++;
      pk_fmt.packed_mode = w[TAG_PACKED_BIT];
      pk_fmt.layer       = w[TAG_FORMAT_BIT];
      pk_fmt.sector      = int'(w[FMT_SECTOR_LSB+:4]);
      pk_fmt.tof_shift   = int'(w[FMT_TOF_SHIFT_LSB+:PACK_TOF_SHIFT_W]);
      pk_fmt.tof_short   = int'(w[FMT_TOF_SHORT_LSB+:PACK_TOF_SHORT_W]);
      pk_fmt.e_drop      = w[FMT_E_DROP_BIT];
      pk_fmt.e_short     = int'(w[FMT_E_SHORT_LSB+:PACK_E_SHORT_W]);
      pk_fmt.e_base      = int'(w[FMT_E_BASE_LSB+:PACK_E_BASE_W]);
      if (pk_fmt.tof_short < PACK_TOF_SHORT_MIN || pk_fmt.e_short < PACK_E_SHORT_MIN) begin
        pk_fail($sformatf("format word %016h: short widths outside their range", w));
      end
    endfunction

    function void pk_feed(bit [63:0] w, longint unsigned cycle, longint unsigned now);
      bit packed_word;
      pk_raw_words++;
      packed_word = 0;
      if (w[63:62] == LM_PROMPT && pk_fmt.packed_mode) begin
        packed_word = 1;
        if (!pk_last_packed && pk_packed > 0) pk_between++;
        pk_packed_word(w, cycle, now);
      end else if (w[63:62] == LM_DELAYED && pk_fmt.packed_mode) begin
        pk_fail($sformatf("delayed word %016h in compressed mode", w));
      end else if (w[63:62] == LM_TAG && w[61:58] == TAG_FORMAT) begin
        pk_format_seen(w);
      end else begin
        if (w[63:62] == LM_TAG && w[61:58] inside {TAG_TIME, TAG_GATE}) begin
          if (pk_rec.size() > 0 && !pk_after_reset) begin
            pk_fail($sformatf("tag %016h written with %0d bits of a record pending", w, pk_rec.size()));
          end
          if ((w[61:58] == TAG_TIME && (w[57] || w[54:44] != 0)) ||
              (w[61:58] == TAG_GATE && w[56:44] != 0)) begin
            pk_fail($sformatf("tag %016h: reserved bits set", w));
          end
          if (w[61:58] == TAG_TIME && (w[TAG_PACKED_BIT] != pk_fmt.packed_mode ||
                                       w[TAG_FORMAT_BIT] != pk_fmt.layer)) begin
            pk_fail($sformatf("time tag %016h: format bits %0b%0b, format word in force %0b%0b", w,
                              w[TAG_FORMAT_BIT], w[TAG_PACKED_BIT], pk_fmt.layer,
                              pk_fmt.packed_mode));
          end
          pk_span_words.push_back(pk_span_w);
          pk_span_records.push_back(pk_span_r);
          pk_span_w = 0;
          pk_span_r = 0;
        end else if (pk_rec.size() > 0) begin
          pk_between_open++;
        end
        if (w[63:62] == LM_TAG && w[61:58] == TAG_DROP && w[57:32] != 0) begin
          pk_fail($sformatf("drop tag %016h: reserved bits set", w));
        end
        pk_view_push(w, cycle, now);
      end
      pk_last_packed = packed_word;
    endfunction

    function void pk_decode();
      while (pk_fed < env.lm.words.size()) begin
        pk_feed(env.lm.words[pk_fed], env.lm.cycles[pk_fed], env.lm.nows[pk_fed]);
        pk_fed++;
      end
    endfunction

    // =========================================================================
    // Checks
    // =========================================================================
    // one format word at every RUN rise, with the settings of that rise
    function void pk_check_formats();
      if (pk_formats.size() != pk_expected.size()) begin
        pk_fail($sformatf("%0d format words seen after %0d RUN rises", pk_formats.size(),
                          pk_expected.size()));
      end
      for (int i = 0; i < pk_formats.size() && i < pk_expected.size(); i++) begin
        if (pk_formats[i] != pk_expected[i]) begin
          pk_fail($sformatf("format word %0d: seen %016h, expected %016h", i, pk_formats[i],
                            pk_expected[i]));
        end
      end
    endfunction

    // Every loss in compressed mode is a whole record or tag, so no record ever breaks.
    function void pk_check_integrity(int breaks_allowed = 0);
      if (pk_rec.size() > 0) pk_fail($sformatf("stream ends with %0d bits of a record pending", pk_rec.size()));
      if (pk_breaks != breaks_allowed) begin
        pk_fail($sformatf("%0d broken records in the stream, expected %0d", pk_breaks, breaks_allowed));
      end
      if (pk_unsynced > 0) pk_fail($sformatf("%0d packed words before the first start flag", pk_unsynced));
    endfunction

    // list-mode counters against the words seen since the last reset
    task pk_check_counters();
      bit [31:0] irq_status;
      longint    drops;
      longint    drop_sum;
      int        time_tags;
      env.read_counters();
      drop_sum  = 0;
      time_tags = 0;
      foreach (pk_view[i]) begin
        if (pk_view[i][63:62] != LM_TAG) continue;
        if (pk_view[i][61:58] == TAG_DROP) drop_sum += longint'(pk_view[i][31:0]);
        if (pk_view[i][61:58] == TAG_TIME) time_tags++;
      end
      drops = longint'(env.counters[CNT_LM_DROP_PROMPT]) + longint'(env.counters[CNT_LM_DROP_DELAYED]) +
              longint'(env.counters[CNT_LM_DROP_TAG]) + longint'(env.counters[CNT_LM_DROP_SNAPSHOT]) +
              longint'(env.counters[CNT_LM_DROP_LIVE]);
      if (env.counters[CNT_LM_WORDS] != 32'(pk_raw_words)) begin
        pk_fail($sformatf("LM_WORDS reads %0d, %0d words left the port", env.counters[CNT_LM_WORDS],
                          pk_raw_words));
      end
      if (env.counters[CNT_LM_PACKED_WORDS] != 32'(pk_packed)) begin
        pk_fail($sformatf("LM_PACKED_WORDS reads %0d, %0d packed words seen",
                          env.counters[CNT_LM_PACKED_WORDS], pk_packed));
      end
      if (env.counters[CNT_LM_COUNT_RECORDS] != 32'(pk_records)) begin
        pk_fail($sformatf("LM_COUNT_RECORDS reads %0d, %0d records decoded",
                          env.counters[CNT_LM_COUNT_RECORDS], pk_records));
      end
      if (drop_sum != drops) begin
        pk_fail($sformatf("drop tags carry %0d, list-mode drop counters sum to %0d", drop_sum, drops));
      end

      // Clearing TAG_EN discards a held time tag, which was counted as it fell due.
      if (env.counters[CNT_TIME_TAGS] != 32'(time_tags) &&
          env.counters[CNT_TIME_TAGS] != 32'(time_tags + 1)) begin
        pk_fail($sformatf("TIME_TAGS reads %0d, %0d time tags seen and none dropped",
                          env.counters[CNT_TIME_TAGS], time_tags));
      end
      if (drops > 0) begin
        env.apb.read(REG_IRQ_STATUS, irq_status);
        if (!irq_status[IRQ_LM_DROP]) pk_fail("list-mode words dropped but IRQ_STATUS.LM_DROP clear");
      end
    endtask

    // the scoreboard's checks, which decode the stream on their own
    task pk_compare();
      env.check_all();
    endtask

    // decoded prompt words against the model's pairs, in order, less the dropped ones
    function void pk_match_prompts(output int position[$], output int pair[$]);
      int k;
      k = 0;
      position.delete();
      pair.delete();
      foreach (pk_view[i]) begin
        if (pk_view[i][63:62] != LM_PROMPT) continue;
        while (k < env.model.prompt.pairs.size() && env.model.prompt.pairs[k].word != pk_view[i]) k++;
        if (k >= env.model.prompt.pairs.size()) break;
        position.push_back(i);
        pair.push_back(k);
        k++;
      end
    endfunction

    // Every prompt record before a tag is earlier than its time, every one after is not,
    // and tags are in time order.
    function void pk_check_tag_order(output int tags, output int checked);
      int position[$];
      int pair[$];
      int p;
      longint unsigned t_tag;
      longint unsigned last_open;
      bit have_open;
      tags      = 0;
      checked   = 0;
      have_open = 0;
      pk_match_prompts(position, pair);
      p = 0;
      foreach (pk_view[i]) begin
        if (p < position.size() && position[p] == i) begin
          last_open = env.model.prompt.pairs[pair[p]].t_open;
          have_open = 1;
          if (tags > 0) begin
            checked++;
            if (time_diff(last_open, t_tag << FRAC_W) < 0) begin
              pk_fail($sformatf("prompt record (t_open 0x%014h) after tag 0x%011h", last_open, t_tag));
            end
          end
          p++;
        end else if (pk_view[i][63:62] == LM_TAG && pk_view[i][61:58] inside {TAG_TIME, TAG_GATE}) begin
          if (tags > 0 && coarse_diff(longint'(pk_view[i][COARSE_W-1:0]), t_tag) < 0) begin
            pk_fail($sformatf("tag %016h after the tag at 0x%011h", pk_view[i], t_tag));
          end
          t_tag = longint'(pk_view[i][COARSE_W-1:0]);
          tags++;
          if (have_open) begin
            checked++;
            if (time_diff(last_open, t_tag << FRAC_W) >= 0) begin
              pk_fail($sformatf("tag 0x%011h after a prompt record at t_open 0x%014h", t_tag, last_open));
            end
          end
        end
      end
    endfunction

    // time tags that leave within a few clocks of a record opened just before their time
    function int pk_tags_behind_records(int clocks);
      int position[$];
      int pair[$];
      int count;
      longint unsigned t_tag;
      count = 0;
      pk_match_prompts(position, pair);
      foreach (position[p]) begin
        int i;
        i = position[p] + 1;
        if (i >= pk_view.size() || pk_view[i][63:62] != LM_TAG || pk_view[i][61:58] != TAG_TIME) continue;
        t_tag = longint'(pk_view[i][COARSE_W-1:0]);
        if (pk_view_cycles[i] - pk_view_cycles[i-1] <= longint'(clocks) &&
            time_diff(env.model.prompt.pairs[pair[p]].t_open, (t_tag - 4) << FRAC_W) >= 0) begin
          count++;
        end
      end
      return count;
    endfunction

    // time tags at every deadline, none skipped and none lost
    function int pk_check_time_tags(int interval);
      longint unsigned last;
      int count;
      count = 0;
      foreach (pk_view[i]) begin
        if (pk_view[i][63:62] != LM_TAG || pk_view[i][61:58] != TAG_TIME) continue;
        if (count > 0 && coarse_diff(longint'(pk_view[i][COARSE_W-1:0]), last) != interval) begin
          pk_fail($sformatf("time tag 0x%011h follows 0x%011h", pk_view[i][COARSE_W-1:0], last));
        end
        last = longint'(pk_view[i][COARSE_W-1:0]);
        count++;
      end
      return count;
    endfunction

    function int pk_gating_tags();
      int count;
      count = 0;
      foreach (pk_view[i]) if (pk_view[i][63:62] == LM_TAG && pk_view[i][61:58] == TAG_GATE) count++;
      return count;
    endfunction

    function void pk_report(string name);
      $display("%s: %0d words, %0d packed, %0d records, %0d format words, %0d breaks, %0d packed runs split by other words (%0d words inside a record)",
               name, pk_raw_words, pk_packed, pk_records, pk_formats.size(), pk_breaks, pk_between,
               pk_between_open);
    endfunction

    // =========================================================================
    // Common steps
    // =========================================================================
    task pk_bring_up(pk_settings_t s);
      env.bring_up();
      pk_start();
      pk_write_settings(s);
    endtask

    task pk_finish(string name, int breaks_allowed = 0, bit drain = 1);
      if (drain) repeat (DRAIN_CLOCKS) @(posedge vif.clk);
      if (env.mcfg.run) pk_run(0);
      env.wait_idle();
      repeat (200) @(posedge vif.clk);
      pk_decode();
      pk_report(name);
      pk_check_formats();
      pk_check_integrity(breaks_allowed);
      pk_compare();
      pk_check_counters();
    endtask

    task pk_toggle_gate(int clocks, int gap_min, int gap_max, output int edges);
      longint unsigned stop_cycle;
      edges = 0;
      stop_cycle = vif.cycle + longint'(clocks);
      while (vif.cycle < stop_cycle) begin
        repeat ($urandom_range(gap_min, gap_max)) @(posedge vif.clk);
        vif.gate_in <= !vif.gate_in;
        edges++;
      end
    endtask

    // =========================================================================
    // Tests
    // =========================================================================
    // Imports lead the local stream (link delay below L), so that beats after a RUN rise
    // are never behind the merge output. The fall comes once the last import singles
    // have left their FIFO, because a single drained at the fall is lost to the pairs.
    localparam int PK_LINK_DELAY = 200;
    localparam int PK_IMPORT_CLEAR = 2200;

    // the stop after a traffic burst, import singles merged and local ones still on the way
    task pk_stop_and_restart(pk_settings_t s, int hold_clocks, output longint unsigned fall_now);
      repeat (PK_IMPORT_CLEAR) @(posedge vif.clk);
      pk_write_settings(s);
      pk_run(0);
      fall_now = env.apb.last_now;
      repeat (hold_clocks) @(posedge vif.clk);
      pk_run(1);
    endtask

    // records of pairs opened before a time, under the first or a later format word
    function void pk_count_runs(longint unsigned fall_now, output int first_run, output int carried,
                                output int later);
      int position[$];
      int pair[$];
      first_run = 0;
      carried   = 0;
      later     = 0;
      pk_match_prompts(position, pair);
      foreach (position[i]) begin
        if (pk_view_format[position[i]] <= 1) begin
          first_run++;
        end else if (time_diff(env.model.prompt.pairs[pair[i]].t_open, fall_now << FRAC_W) < 0) begin
          carried++;
        end else begin
          later++;
        end
      end
    endfunction

    // RUN falls and rises with new settings while pairs are still in the chain
    task test_pack_restart_settings();
      pk_settings_t s;
      longint unsigned fall_now;
      int first_run;
      int carried;
      int later;
      imports(1, 8'h01);
      knobs.local_rate_khz  = 3000;
      knobs.import_rate_khz = 1500;
      knobs.link_delay      = PK_LINK_DELAY;
      s = pk_defaults();
      s.flush = 65535;
      pk_bring_up(s);
      pk_run(1);
      env.run_traffic(int'(40 * CLOCKS_PER_US));

      // written while running, so they act at the next rise
      s.tof_short = 6;
      s.e_short   = 4;
      s.e_base    = 30;
      pk_stop_and_restart(s, 4, fall_now);
      env.run_traffic(int'(40 * CLOCKS_PER_US));
      pk_finish("restart");
      pk_count_runs(fall_now, first_run, carried, later);
      $display("restart: prompt records %0d under the first format word, %0d opened before the stop and %0d after it under the second",
               first_run, carried, later);
      if (first_run == 0) env.fail("no prompt record under the first settings");
      if (later == 0) env.fail("no prompt record under the second settings");
    endtask

    // the consumer stalls behind a full FIFO across a RUN rise
    task test_pack_stall_rise();
      pk_settings_t s;
      longint unsigned fall_now;
      int first_run;
      int carried;
      int later;
      imports(1, 8'h01);
      knobs.local_rate_khz  = 3000;
      knobs.import_rate_khz = 1500;
      knobs.true_percent    = 70;
      knobs.link_delay      = PK_LINK_DELAY;
      s = pk_defaults();
      pk_bring_up(s);
      env.lm_drops = 1;
      pk_run(1);
      env.run_traffic(int'(20 * CLOCKS_PER_US));

      // a snapshot fills the output FIFO behind the stalled consumer
      env.lm.ready_percent = 0;
      env.reg_write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
      env.run_traffic(int'(20 * CLOCKS_PER_US));
      s.tof_short = 8;
      s.e_short   = 3;
      s.e_base    = 12;
      pk_stop_and_restart(s, 20, fall_now);
      repeat (int'(5 * CLOCKS_PER_US)) @(posedge vif.clk);
      if (vif.m_lm_tvalid !== 1'b1) env.fail("no word waiting at the stalled port");
      env.lm.ready_percent = 100;
      env.run_traffic(int'(20 * CLOCKS_PER_US));
      pk_finish("stall across a rise");
      pk_count_runs(fall_now, first_run, carried, later);
      $display("stall across a rise: drops prompt %0d, delayed %0d, tags %0d, snapshot %0d",
               env.counters[CNT_LM_DROP_PROMPT], env.counters[CNT_LM_DROP_DELAYED],
               env.counters[CNT_LM_DROP_TAG], env.counters[CNT_LM_DROP_SNAPSHOT]);
      $display("stall across a rise: prompt records %0d under the first format word, %0d opened before the stop and %0d after it under the second",
               first_run, carried, later);
      if (env.counters[CNT_LM_DROP_PROMPT] == 0) env.fail("the stall dropped no prompt record");

      // the stage was full through the stop, so some of its records follow the new format word
      if (carried == 0) env.fail("no record of a pair from before the stop follows the second format word");
      if (later == 0) env.fail("no prompt record of the second run");
    endtask

    // short tag interval and gating edges under load
    task test_pack_tag_order();
      localparam int INTERVAL = 150;
      longint unsigned t0;
      int behind;
      int edges;
      int tags;
      int checked;
      int time_tags;
      imports(2, 8'h03);
      knobs.local_rate_khz  = 3000;
      knobs.import_rate_khz = 1500;
      knobs.window          = 8;
      pk_bring_up(pk_defaults());
      env.reg_write(REG_TAG_INTERVAL, INTERVAL);
      env.ctrl_extra = (32'(1) << CTRL_TAG_EN) | (32'(1) << CTRL_GATE_RISE) |
                       (32'(1) << CTRL_GATE_FALL);
      pk_run(1);
      t0 = env.apb.last_now;

      // A pair one period before a deadline closes as the watermark passes the tag time,
      // so its record is still in the packer's stages when the tag falls due.
      for (int k = 20; k < 130; k += 5) begin
        photon(k % 8, 100 + k, 511.0, t0 + k * INTERVAL - 1, 3500);
        remote(k % 2, t0 + k * INTERVAL - 1, 3900, 505.0);
      end
      fork
        env.run_traffic(int'(60 * CLOCKS_PER_US));
        pk_toggle_gate(int'(58 * CLOCKS_PER_US), 300, 2500, edges);
      join
      env.ctrl_extra = '0;
      pk_run(1);
      pk_finish("tag order");
      pk_check_tag_order(tags, checked);
      time_tags = pk_check_time_tags(INTERVAL);
      behind = pk_tags_behind_records(8);
      $display("tag order: %0d tags (%0d time), %0d record and tag pairs checked, %0d edges, GATE_TAGS %0d, LM_DROP_TAG %0d",
               tags, time_tags, checked, edges, env.counters[CNT_GATE_TAGS],
               env.counters[CNT_LM_DROP_TAG]);
      $display("tag order: %0d tags within 8 clocks of a record opened in the 4 periods before them", behind);
      if (behind == 0) env.fail("no tag fell due right behind a record");
      if (time_tags < 100) env.fail($sformatf("%0d time tags at an interval of %0d", time_tags, INTERVAL));
      if (env.counters[CNT_GATE_TAGS] != 32'(pk_gating_tags()) + env.counters[CNT_LM_DROP_TAG]) begin
        env.fail($sformatf("GATE_TAGS reads %0d, %0d gating tags seen and %0d dropped",
                           env.counters[CNT_GATE_TAGS], pk_gating_tags(),
                           env.counters[CNT_LM_DROP_TAG]));
      end
    endtask

    // reset while the words out so far end inside a record, then a new run
    task test_pack_reset_mid_record();
      pk_settings_t s;
      int guard;
      imports(1, 8'h01);
      knobs.local_rate_khz  = 1000;
      knobs.import_rate_khz = 500;
      s = pk_defaults();
      s.flush = 65535;
      pk_bring_up(s);
      pk_run(1);
      fork
        env.run_traffic(int'(30 * CLOCKS_PER_US));
      join_none
      repeat (int'(15 * CLOCKS_PER_US)) @(posedge vif.clk);

      // decoded between edges, so that the reset follows the last word seen at once
      guard = 0;
      do begin
        @(negedge vif.clk);
        pk_decode();
        guard++;
      end while (!(pk_rec.size() > 0 && pk_records >= 8) && guard < 40000);
      if (pk_rec.size() == 0) env.fail("no record straddled two packed words at the port");
      $display("reset: %0d records decoded, %0d bits of the next one out, at 0x%011h", pk_records,
               pk_rec.size(), vif.now);
      vif.rst_n = 1'b0;
      env.imp[0].enable = 0;
      repeat (6) @(posedge vif.clk);
      env.traffic_on = 0;
      pk_decode();
      env.model.reset();
      env.mcfg.reset_registers();
      env.lm.words.delete();
      env.lm.nows.delete();
      env.lm.cycles.delete();
      env.exp.beats.delete();
      env.exp.nows.delete();
      env.imp[0].sent_any = 0;
      pk_reset_seen();

      // an APB read in the first clock after reset
      @(negedge vif.clk);
      vif.rst_n   = 1'b1;
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.pstrb   = 4'h0;
      vif.paddr   = REG_ID;
      vif.now_offset = -longint'(vif.cycle) - 1;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (vif.pready !== 1'b1);
      if (vif.prdata !== BRG_ID_VALUE || vif.pslverr !== 1'b0) begin
        env.fail($sformatf("ID reads 0x%08h (PSLVERR %b) in the first transfer after reset",
                           vif.prdata, vif.pslverr));
      end
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;

      repeat (int'(16 * CLOCKS_PER_US)) @(posedge vif.clk);
      env.configure();
      pk_write_settings(s);
      pk_run(1);
      env.run_traffic(int'(40 * CLOCKS_PER_US));
      pk_finish("reset mid-record", 1);
      if (pk_records == 0) env.fail("no record after the reset");
    endtask

    // SECTOR_ID refused while not idle, taken while idle
    task test_pack_sector_write();
      bit [31:0] value;
      bit [31:0] status;
      int other;
      imports(1, 8'h01);
      knobs.local_rate_khz  = 800;
      knobs.import_rate_khz = 400;
      pk_bring_up(pk_defaults());
      pk_run(1);
      other = (knobs.sector_id + 5) & 15;
      fork
        env.run_traffic(int'(40 * CLOCKS_PER_US));
        begin
          repeat (int'(10 * CLOCKS_PER_US)) @(posedge vif.clk);
          env.reg_write(REG_SECTOR_ID, 32'(other), 1);
          env.apb.read(REG_SECTOR_ID, value);
          if (value != 32'(knobs.sector_id)) begin
            env.fail($sformatf("SECTOR_ID reads %0d after a refused write while running", value));
          end
        end
      join

      // after the fall, refused until the block is idle
      pk_run(0);
      env.apb.read(REG_STATUS, status);
      if (!status[STATUS_IDLE]) begin
        env.reg_write(REG_SECTOR_ID, 32'(other), 1);
        env.apb.read(REG_SECTOR_ID, value);
        if (value != 32'(knobs.sector_id)) env.fail($sformatf("SECTOR_ID reads %0d after a refused write", value));
      end else begin
        $display("sector: STATUS.IDLE already set after the fall, no write before idle");
      end
      pk_finish("sector write", 0, 0);

      env.reg_write(REG_SECTOR_ID, 32'(other));
      env.apb.read(REG_SECTOR_ID, value);
      if (value != 32'(other)) env.fail($sformatf("SECTOR_ID reads %0d after writing %0d while idle", value, other));
      env.reg_write(REG_SECTOR_ID, 32'(knobs.sector_id));
      env.apb.read(REG_SECTOR_ID, value);
      if (value != 32'(knobs.sector_id)) env.fail($sformatf("SECTOR_ID reads %0d after restoring %0d", value,
                                                            knobs.sector_id));
    endtask

    // tags that find the partial word empty give no packed word
    task test_pack_tag_empty_flush();
      localparam int INTERVAL = 2000;
      pk_settings_t s;
      longint unsigned t0;
      longint unsigned tag;
      int tags;
      int checked;
      int empty_spans;
      int early[3];
      early = '{3, 7, 8};
      imports(1, 8'h01);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      knobs.delayed_enable  = 0;
      s = pk_defaults();
      s.flush = 65535;
      pk_bring_up(s);
      env.reg_write(REG_TAG_INTERVAL, INTERVAL);
      env.ctrl_extra = 32'(1) << CTRL_TAG_EN;
      pk_run(1);
      t0 = env.apb.last_now;

      // pairs ahead of tags 3, 7 and 8, and after tag 12
      foreach (early[i]) begin
        int k;
        k   = early[i];
        tag = t0 + k * INTERVAL;
        photon(k % 8, 30 + k, 511.0, tag - 700, 300);
        remote(0, tag - 699, 900, 505.0);
        if (k == 7) begin
          photon(5, 200, 511.0, tag - 400, 1700);
          remote(0, tag - 399, 100, 505.0);
        end
      end
      tag = t0 + 12 * INTERVAL;
      for (int j = 0; j < 3; j++) begin
        photon(j, 60 + j, 511.0, tag + 100 + 200 * j, 2000);
        remote(0, tag + 101 + 200 * j, 500, 505.0);
      end
      repeat (16 * INTERVAL) @(posedge vif.clk);
      env.ctrl_extra = '0;
      pk_run(1);
      pk_finish("empty flush");
      pk_check_tag_order(tags, checked);
      void'(pk_check_time_tags(INTERVAL));

      empty_spans = 0;
      foreach (pk_span_words[i]) begin
        if (pk_span_records[i] == 0) begin
          empty_spans++;
          if (pk_span_words[i] != 0) begin
            env.fail($sformatf("%0d packed words without a record before time tag %0d",
                               pk_span_words[i], i));
          end
        end
      end
      $display("empty flush: %0d tags, %0d of them after no record, %0d records, %0d packed words",
               pk_span_words.size(), empty_spans, pk_records, pk_packed);
      if (empty_spans < 8) env.fail($sformatf("only %0d tags met an empty partial word", empty_spans));
      if (pk_records != 7) env.fail($sformatf("%0d records from 7 directed pairs", pk_records));
    endtask

    // stalls with drops at the stages; every loss is a whole record or tag
    task test_pack_stall_drops();
      localparam int INTERVAL = 500;
      int edges;
      int tags;
      int checked;
      int time_tags;
      imports(2, 8'h03);
      knobs.local_rate_khz  = 1500;
      knobs.import_rate_khz = 600;
      knobs.true_percent    = 70;
      pk_bring_up(pk_defaults());
      env.lm_drops = 1;
      env.reg_write(REG_TAG_INTERVAL, INTERVAL);
      env.ctrl_extra = (32'(1) << CTRL_TAG_EN) | (32'(1) << CTRL_GATE_RISE) |
                       (32'(1) << CTRL_GATE_FALL);
      pk_run(1);
      fork
        env.run_traffic(int'(80 * CLOCKS_PER_US));
        pk_toggle_gate(int'(78 * CLOCKS_PER_US), 200, 1500, edges);
        begin
          repeat (int'(10 * CLOCKS_PER_US)) @(posedge vif.clk);
          env.lm.ready_percent = 0;
          repeat (int'(20 * CLOCKS_PER_US)) @(posedge vif.clk);
          env.reg_write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
          repeat (int'(10 * CLOCKS_PER_US)) @(posedge vif.clk);
          env.lm.ready_percent = 100;
          repeat (int'(10 * CLOCKS_PER_US)) @(posedge vif.clk);
          env.lm.ready_percent = 0;
          repeat (int'(5 * CLOCKS_PER_US)) @(posedge vif.clk);
          env.reg_write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
          repeat (int'(10 * CLOCKS_PER_US)) @(posedge vif.clk);
          env.lm.ready_percent = 50;
        end
      join
      env.lm.ready_percent = 100;
      env.ctrl_extra = '0;
      pk_run(1);
      pk_finish("stall drops");
      pk_check_tag_order(tags, checked);
      time_tags = pk_check_time_tags(INTERVAL);
      $display("stall drops: prompt %0d, delayed %0d, tags %0d, snapshot %0d, %0d time tags, %0d gating tags of %0d edges, %0d record and tag pairs checked",
               env.counters[CNT_LM_DROP_PROMPT], env.counters[CNT_LM_DROP_DELAYED],
               env.counters[CNT_LM_DROP_TAG], env.counters[CNT_LM_DROP_SNAPSHOT], time_tags,
               pk_gating_tags(), edges, checked);
      if (env.counters[CNT_LM_DROP_PROMPT] == 0) env.fail("the stalls dropped no prompt record");
      if (env.counters[CNT_GATE_TAGS] != 32'(pk_gating_tags()) + env.counters[CNT_LM_DROP_TAG]) begin
        env.fail($sformatf("GATE_TAGS reads %0d, %0d gating tags seen and %0d dropped",
                           env.counters[CNT_GATE_TAGS], pk_gating_tags(),
                           env.counters[CNT_LM_DROP_TAG]));
      end
      if (time_tags < 50) env.fail($sformatf("%0d time tags at an interval of %0d", time_tags, INTERVAL));
    endtask

    // a record held in the partial word leaves at the drain, and STATUS.IDLE waits for it
    task test_pack_drain_flush();
      pk_settings_t s;
      bit [31:0] status;
      longint unsigned t;
      longint unsigned idle_cycle;
      longint unsigned word_cycle;
      int packed_before;
      imports(1, 8'h01);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      knobs.delayed_enable  = 0;
      s = pk_defaults();
      s.flush = 65535;
      pk_bring_up(s);
      for (int phase = 0; phase < 2; phase++) begin
        pk_run(1);
        t = vif.now + 300;
        photon(phase + 2, 77, 511.0, t, 1200);
        remote(0, t + 1, 400, 505.0);
        repeat (6000) @(posedge vif.clk);
        pk_decode();
        packed_before = pk_packed;
        env.read_counters();
        if (pk_packed != phase) begin
          env.fail($sformatf("phase %0d: %0d packed words before the fall, the record fits the partial word",
                             phase, pk_packed));
        end
        if (env.counters[CNT_LM_COUNT_RECORDS] != 32'(phase + 1)) begin
          env.fail($sformatf("phase %0d: LM_COUNT_RECORDS reads %0d before the fall", phase,
                             env.counters[CNT_LM_COUNT_RECORDS]));
        end
        if (env.counters[CNT_LM_PACKED_WORDS] != 32'(phase)) begin
          env.fail($sformatf("phase %0d: LM_PACKED_WORDS reads %0d with the record in the partial word",
                             phase, env.counters[CNT_LM_PACKED_WORDS]));
        end

        // the first drain waits behind a stalled consumer
        if (phase == 0) env.lm.ready_percent = 0;
        pk_run(0);
        if (phase == 0) begin
          repeat (40) begin
            repeat (50) @(posedge vif.clk);
            env.apb.read(REG_STATUS, status);
            if (status[STATUS_IDLE]) begin
              env.fail("STATUS.IDLE set while the flushed word waits at the port");
              break;
            end
          end
          if (vif.m_lm_tvalid !== 1'b1) env.fail("no word waiting at the stalled port after the drain");
          env.lm.ready_percent = 100;
        end
        idle_cycle = 0;
        for (int i = 0; i < 20000; i += 3) begin
          env.apb.read(REG_STATUS, status);
          if (status[STATUS_IDLE]) begin
            idle_cycle = vif.cycle;
            break;
          end
        end
        if (idle_cycle == 0) env.fail($sformatf("phase %0d: STATUS.IDLE not set after the drain", phase));
        pk_decode();
        if (pk_packed != packed_before + 1) begin
          env.fail($sformatf("phase %0d: %0d packed words at the drain, expected one", phase,
                             pk_packed - packed_before));
        end
        word_cycle = 0;
        foreach (env.lm.words[i]) if (env.lm.words[i][63:62] == LM_PROMPT) word_cycle = env.lm.cycles[i];
        $display("drain %0d: packed word out in clock %0d, STATUS.IDLE read set in clock %0d", phase,
                 word_cycle, idle_cycle);
        if (word_cycle == 0 || word_cycle > idle_cycle) begin
          env.fail($sformatf("phase %0d: STATUS.IDLE set before the flushed word left the port", phase));
        end
      end
      pk_finish("drain flush", 0, 0);
      if (pk_records != 2) env.fail($sformatf("%0d records from 2 directed pairs", pk_records));
    endtask

    // live-time words and snapshot words between packed words
    task test_pack_live_time();
      localparam longint unsigned FIRST = 64'd2 << LT_LOG2_SHORT;
      imports(1, 8'h01);
      knobs.local_rate_khz  = 800;
      knobs.import_rate_khz = 400;
      pk_bring_up(pk_defaults());
      env.lt_enable(LT_LOG2_SHORT);
      preset_time(FIRST - 30000);
      env.reg_write(REG_SNAP_INTERVAL, 6000);
      env.ctrl_extra = 32'(1) << CTRL_SNAP_PERIODIC;
      pk_run(1);
      env.run_traffic(60000);
      env.ctrl_extra = '0;
      pk_run(1);
      pk_finish("live time");
      env.check_live();
      $display("live time: %0d live words, %0d snapshots", env.lm.live_words.size(),
               env.counters[CNT_SNAPSHOTS]);
      if (env.lm.live_words.size() == 0) env.fail("no live-time word");
      if (pk_between == 0) env.fail("no live or snapshot word between two packed words");
    endtask

    // RUN falls and rises 24 times behind a stalled consumer and a full output FIFO, with
    // new settings before every fall. The rises all wait together, so they share one
    // format word with the settings of the last, and the stream after it decodes with
    // them. The pairs held in brg_lm's stages over the storm are packed after it.
    localparam int PK_STORM_TOGGLES = 24;

    task test_pack_rise_storm();
      pk_settings_t    s;
      bit [63:0]       last_format;
      int              fill;
      int              taken;
      imports(1, 8'h01);
      knobs.local_rate_khz  = 3000;
      knobs.import_rate_khz = 1500;
      knobs.true_percent    = 70;
      knobs.link_delay      = PK_LINK_DELAY;

      // The scoreboard matches delayed words in the settings of the last run only.
      knobs.delayed_enable  = 0;
      s = pk_defaults();
      pk_bring_up(s);
      env.lm_drops      = 1;
      env.rises_grouped = 1;
      pk_run(1);
      env.run_traffic(int'(20 * CLOCKS_PER_US));
      pk_decode();
      if (pk_formats.size() != 1) env.fail("stimulus: the first format word was not out before the stall");

      // a snapshot fills the output FIFO behind the stalled consumer
      env.lm.ready_percent = 0;
      env.reg_write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
      env.run_traffic(int'(5 * CLOCKS_PER_US));

      // Singles in flight at a fall are drained, so the storm starts once the chain is quiet.
      repeat (DRAIN_CLOCKS) @(posedge vif.clk);
      lt_fifo_fill(fill);
      if (fill != 64) env.fail($sformatf("stimulus: %0d words in the output FIFO before the storm", fill));
      taken = env.lm.words.size();

      for (int n = 0; n < PK_STORM_TOGGLES; n++) begin
        s.tof_shift = n % 4;
        s.tof_short = 4 + n % 12;
        s.e_drop    = (n % 5) == 3;
        s.e_short   = 1 + n % 7;
        s.e_base    = 7 * (n % 9);
        s.flush     = 150 + 37 * n;
        pk_write_settings(s);
        pk_run(0);
        repeat ($urandom_range(2, 40)) @(posedge vif.clk);
        pk_run(1);
        repeat ($urandom_range(100, 900)) @(posedge vif.clk);
      end
      if (env.lm.words.size() != taken || vif.m_lm_tvalid !== 1'b1) begin
        env.fail("stimulus: the consumer took a word during the storm");
      end

      // one format word for the storm, with the last rise's settings
      last_format = pk_expected[$];
      while (pk_expected.size() > 1) void'(pk_expected.pop_back());
      pk_expected.push_back(last_format);

      repeat (int'(2 * CLOCKS_PER_US)) @(posedge vif.clk);
      env.lm.ready_percent = 100;
      env.run_traffic(int'(20 * CLOCKS_PER_US));
      pk_finish("rise storm");
      if (pk_records == 0) env.fail("no record decoded");
    endtask
