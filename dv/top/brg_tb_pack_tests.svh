// =============================================================================
// brg_tb_pack_tests.svh : list-mode compression tests, loads and formats
// =============================================================================

    // ---- list-mode compression: loads, formats and limits ----------------------
    task pack_tests(string name, output bit known);
      known = 1;
      case (name)
        "pack_plain_packed":   test_pack_plain_packed();
        "pack_rated_lossless": test_pack_rated(PACK_LOSSLESS, 200);
        "pack_rated_reduced":  test_pack_rated(PACK_REDUCED, 200);
        "pack_rated_layer":    test_pack_rated(PACK_LAYER, 200);
        "pack_flush_timeout":  test_pack_flush_timeout();
        "pack_word_end":       test_pack_word_end();
        "pack_back_to_back":   test_pack_back_to_back();
        "pack_field_limits":   test_pack_field_limits();
        default: known = 0;
      endcase
    endtask

    // ---- shared steps ------------------------------------------------------------
    typedef enum {PACK_LOSSLESS, PACK_REDUCED, PACK_LAYER} pack_load_e;

    localparam int  PACK_TAG_INTERVAL = 36000;
    localparam real PACK_KEV_LOW      = 435.0;
    localparam real PACK_KEV_HIGH     = 650.0;
    localparam real PACK_LOSSLESS_MAX = 0.93;
    localparam real PACK_REDUCED_MAX  = 0.65;
    localparam int  PACK_FLUSH_MAX    = 65535;

    // The packer's stages between a pair's arrival and the partial word are not given
    // by the specification, so the flush check allows 8 clocks for them on top of the 8
    // clocks of the write.
    localparam int  PACK_STAGE_CLOCKS = 8;

    // smallest short energy code, and its base, that covers the window's list-mode values
    function void pack_energy_code(bit layer_format, output int e_short, output int e_base);
      int shift;
      int limit;
      int low;
      int high;
      shift = env.mcfg.lm_eshift + (layer_format ? 1 : 0);
      limit = layer_format ? 127 : 255;
      low   = env.mcfg.e_low >> shift;
      high  = env.mcfg.e_high >> shift;
      if (low > limit) low = limit;
      if (high > limit) high = limit;
      e_base  = low;
      e_short = 1;
      while ((1 << e_short) < high - low + 1 && e_short < 7) e_short++;
      $display("energy code: list-mode values %0d to %0d, LM_E_SHORT %0d, LM_E_BASE %0d", low,
               high, e_short, e_base);
    endfunction

    // Tags and periodic snapshots off, RUN cleared and the stream drained, then every
    // check, so that the partial word has left before the words are compared.
    task pack_finish();
      repeat (DRAIN_CLOCKS) @(posedge vif.clk);
      env.ctrl_extra = '0;
      env.set_run(0);
      env.wait_idle();
      repeat (2000) @(posedge vif.clk);
      env.check_all();
      env.check_list_mode_totals();
      if (env.live_in_use()) env.check_live();
    endtask

    // packed words per record over the whole stream, against a target when one is given
    function void pack_ratio(string label, real target);
      real ratio;
      ratio = (env.decoder.records > 0) ?
              real'(env.decoder.packed_words) / real'(env.decoder.records) : 0.0;
      $display("%s: %0d packed words, %0d records (%0d prompt, %0d delayed), packed words per coincidence %.4f, %.1f payload bits per record",
               label, env.decoder.packed_words, env.decoder.records, pack_count(LM_PROMPT),
               pack_count(LM_DELAYED), ratio, ratio * real'(PACK_PAYLOAD_W));
      $display("%s: mean record %.1f bits, %.3f packed words per coincidence if every word were full, %0d words padded",
               label, pack_mean_bits(), pack_mean_bits() / real'(PACK_PAYLOAD_W),
               env.decoder.padded_words);
      if (env.decoder.records == 0) env.fail($sformatf("%s: no record", label));
      if (target > 0.0) begin
        $display("%s: target %.2f packed words per coincidence", label, target);
        if (ratio > target) begin
          env.fail($sformatf("%s: %.4f packed words per coincidence, above %.2f", label, ratio,
                             target));
        end
      end
    endfunction

    function real pack_mean_bits();
      longint bits;
      int n;
      bits = 0;
      n = 0;
      foreach (env.plain[j]) begin
        if (!env.plain[j].from_record) continue;
        bits += env.plain[j].record.length;
        n++;
      end
      return (n > 0) ? real'(bits) / real'(n) : 0.0;
    endfunction

    function int pack_count(bit [1:0] kind);
      int n;
      n = 0;
      foreach (env.plain[j]) if (env.plain[j].from_record && env.plain[j].word[63:62] == kind) n++;
      return n;
    endfunction

    // Latency from the later trigger to the port word that completes the record
    function void pack_latency(string label);
      longint max_latency;
      longint latency;
      int p;
      max_latency = 0;
      p = 0;
      foreach (env.plain[j]) begin
        if (env.plain[j].word[63:62] != LM_PROMPT || p >= env.model.prompt.pairs.size()) continue;
        latency = coarse_diff(env.plain_nows[j], env.model.prompt.pairs[p].later);
        if (latency > max_latency) max_latency = latency;
        p++;
      end
      $display("%s: coincidence latency from the later trigger: max %0d clocks (%.2f us), limit 8 us",
               label, max_latency, real'(max_latency) / 360.0);
      if (max_latency > 8 * CLOCKS_PER_US) env.fail($sformatf("%s: coincidence latency above 8 us", label));
    endfunction

    // ---- rated load ----------------------------------------------------------------
    // The energy window is applied by the remote sectors too, on the local scale. Import
    // generation is raised so that the singles left after the window arrive at the rate
    // of the plain rated-load test.
    task test_pack_rated(pack_load_e load, int microseconds);
      string label;
      int e_short;
      int e_base;
      imports(8, 8'hff);
      knobs.local_rate_khz  = 4000;
      knobs.import_rate_khz = 6000;
      knobs.pileup_percent  = 2;
      knobs.wm_cadence      = 300;
      knobs.e_low           = int'($floor(PACK_KEV_LOW * ENERGY_PER_KEV + 0.5));
      knobs.e_high          = int'($floor(PACK_KEV_HIGH * ENERGY_PER_KEV + 0.5));
      knobs.remote_windowed = 1;
      knobs.remote_kev_low  = PACK_KEV_LOW;
      knobs.remote_kev_high = PACK_KEV_HIGH;
      if (load == PACK_LAYER) begin
        knobs.two_layer = 1;
        knobs.lm_doi    = 1;
      end
      env.bring_up();
      pack_energy_code(load == PACK_LAYER, e_short, e_base);
      case (load)
        PACK_REDUCED: begin
          label = "rated load, reduced";
          env.set_packing(1, 5, 8, 1, e_short, e_base);
        end
        PACK_LAYER: begin
          label = "rated load, layer format";
          env.set_packing(1, 0, 12, 0, e_short, e_base);
        end
        default: begin
          label = "rated load, lossless";
          env.set_packing(1, 0, 12, 0, e_short, e_base);
        end
      endcase
      env.reg_write(REG_TAG_INTERVAL, PACK_TAG_INTERVAL);
      env.ctrl_extra = 32'(1) << CTRL_TAG_EN;
      env.set_run(1);
      env.run_traffic(int'(microseconds * CLOCKS_PER_US));
      env.allow_losses = 1;
      pack_finish();
      $display("%s: %0d triggers, %0d import singles, %0d time tags in %0d us", label,
               env.counters[CNT_TRIGGERS], env.counters[CNT_IMPORT_SINGLES],
               env.time_tags.size(), microseconds);
      $display("%s: late %0d, queue overflow %0d, stale %0d, local overflow %0d, list-mode drops %0d prompt and %0d delayed",
               label, env.counters[CNT_SORT_LATE], env.counters[CNT_QUEUE_OVF],
               env.counters[CNT_STALE], env.counters[CNT_LOCAL_OVF],
               env.counters[CNT_LM_DROP_PROMPT], env.counters[CNT_LM_DROP_DELAYED]);
      if (env.counters[CNT_SORT_LATE] + env.counters[CNT_QUEUE_OVF] + env.counters[CNT_STALE] +
          env.counters[CNT_LOCAL_OVF] != 0) begin
        env.fail("losses beyond counted pile-up rejects at rated load");
      end
      if (env.time_tags.size() == 0) env.fail("no time tag at rated load");
      case (load)
        PACK_REDUCED:  pack_ratio(label, PACK_REDUCED_MAX);
        PACK_LAYER:    pack_ratio(label, 0.0);
        default:       pack_ratio(label, PACK_LOSSLESS_MAX);
      endcase
      pack_latency(label);
    endtask

    // ---- one stimulus twice ------------------------------------------------------------
    // A run from reset, plain or compressed, with the settings given
    task pack_traffic_run(bit compress, int flush, int microseconds);
      env.bring_up();
      env.set_packing(compress, 0, 12, 0, 5, 30, flush);
      env.set_run(1);
      env.run_traffic(int'(microseconds * CLOCKS_PER_US));
      pack_finish();
    endtask

    // decoded words of one kind and the now at which each left
    function void pack_words_of(bit [1:0] kind, output bit [63:0] words[$],
                                output longint unsigned nows[$], output int index[$]);
      words.delete();
      nows.delete();
      index.delete();
      foreach (env.plain[j]) begin
        if (env.plain[j].word[63:62] != kind) continue;
        words.push_back(env.plain[j].word);
        nows.push_back(env.plain_nows[j]);
        index.push_back(j);
      end
    endfunction

    // The same stimulus from one saved random state on the same clock phase, first in
    // plain words and then in records. Only brg_lm differs between the two runs.
    task pack_twice(int flush, int microseconds, output bit [63:0] words[2][2][$],
                    output longint unsigned nows[2][2][$], output int index[2][$],
                    output pack_plain_t second[$]);
      std::process self;
      string       seed_state;
      int          phase;
      int          errors_first;
      int          unused[$];
      @(posedge vif.clk);
      phase      = int'(vif.cycle % 32);
      self       = std::process::self();
      seed_state = self.get_randstate();
      for (int run = 0; run < 2; run++) begin
        if (run == 1) begin
          errors_first = env.errors + env.apb.errors_seen;
          disable fork;
          do @(posedge vif.clk); while (int'(vif.cycle % 32) != phase);
          self.set_randstate(seed_state);
        end
        env = new(vif, knobs);
        pack_traffic_run(run == 1, flush, microseconds);
        pack_words_of(LM_PROMPT, words[run][0], nows[run][0], index[run]);
        pack_words_of(LM_DELAYED, words[run][1], nows[run][1], unused);
      end
      env.errors += errors_first;
      second = env.plain;
    endtask

    // one stimulus in plain words and in lossless records gives the same words
    task test_pack_plain_packed();
      bit [63:0]       words[2][2][$];
      longint unsigned nows[2][2][$];
      int              index[2][$];
      pack_plain_t     second[$];
      string           kinds[2] = '{"prompt", "delayed"};
      int              shown;
      imports(2, 8'h03);
      knobs.local_rate_khz = 1000;
      pack_twice(int'(RST_LM_FLUSH), 80, words, nows, index, second);
      for (int k = 0; k < 2; k++) begin
        $display("plain and packed: %0d %s words plain, %0d decoded", words[0][k].size(), kinds[k],
                 words[1][k].size());
        if (words[0][k].size() == 0) env.fail($sformatf("no %s word in the plain run", kinds[k]));
        if (words[0][k] != words[1][k]) begin
          env.fail($sformatf("decoded %s words differ from the plain run", kinds[k]));
          shown = 0;
          for (int i = 0; i < words[0][k].size() && shown < 4; i++) begin
            if (i >= words[1][k].size() || words[0][k][i] != words[1][k][i]) begin
              $display("  %s word %0d: plain %016h, decoded %016h", kinds[k], i, words[0][k][i],
                       (i < words[1][k].size()) ? words[1][k][i] : 64'd0);
              shown++;
            end
          end
        end
      end
      pack_ratio("plain and packed", 0.0);
    endtask

    // Sparse pairs with a short timeout. A record that opens an empty partial word
    // leaves LM_FLUSH periods later plus at most the write and the packer's stages,
    // measured against the same pair's plain word in the first run.
    task test_pack_flush_timeout();
      localparam int FLUSH = 100;
      bit [63:0]       words[2][2][$];
      longint unsigned nows[2][2][$];
      int              index[2][$];
      pack_plain_t     second[$];
      longint          wait_clocks;
      longint          low;
      longint          high;
      int              opened;
      int              shared;
      bit              padded[int];
      imports(1, 8'h01);
      knobs.local_rate_khz  = 200;
      knobs.import_rate_khz = 100;
      knobs.true_percent    = 70;
      pack_twice(FLUSH, 300, words, nows, index, second);
      if (words[0][0] != words[1][0]) env.fail("decoded prompt words differ from the plain run");
      foreach (env.decoder.padded_sources[k]) padded[env.decoder.padded_sources[k]] = 1;
      low    = 1 << 30;
      high   = -(1 << 30);
      opened = 0;
      shared = 0;
      for (int i = 0; i < index[1].size() && i < nows[0][0].size(); i++) begin
        pack_plain_t p;
        p = second[index[1][i]];
        if (!p.begins_word || p.words_touched != 1) begin
          shared++;
          continue;
        end
        opened++;
        wait_clocks = coarse_diff(nows[1][0][i], nows[0][0][i]);
        if (i < 12) begin
          $display("flush timeout: prompt record %0d left %0d clocks after its plain word%s", i,
                   wait_clocks, padded.exists(p.source) ? ", padded" : "");
        end
        if (wait_clocks < low) low = wait_clocks;
        if (wait_clocks > high) high = wait_clocks;
        if (padded.exists(p.source) && wait_clocks < FLUSH - 2) begin
          env.fail($sformatf("prompt record %0d left %0d clocks after its plain word, before LM_FLUSH %0d",
                             i, wait_clocks, FLUSH));
        end
        if (wait_clocks > FLUSH + 8 + PACK_STAGE_CLOCKS) begin
          env.fail($sformatf("prompt record %0d left %0d clocks after its plain word, LM_FLUSH %0d",
                             i, wait_clocks, FLUSH));
        end
      end
      $display("flush timeout: LM_FLUSH %0d, %0d prompt records opened a word and left %0d to %0d clocks after their plain words, %0d shared a word",
               FLUSH, opened, low, high, shared);
      if (opened == 0) env.fail("no prompt record opened a partial word");
      pack_ratio("flush timeout", 0.0);
    endtask

    // ---- directed pairs --------------------------------------------------------------
    // A local photon and a remote partner one period later on import 0. The remote
    // energy gives list-mode value v exactly (remote energies are kev * 32).
    function void pack_pair(int block, int crystal, longint unsigned coarse, int v,
                            int shift = 8, int dt_fx = 4096);
      real kev;
      kev = real'((v << shift) + (1 << (shift - 1))) / 32.0;
      photon(block, crystal, 511.0, coarse, 0);
      env.scanner.add_remote(0, env.scanner.sector_of(0), (coarse << FRAC_W) + longint'(dt_fx), kev);
    endfunction

    // settings of the last RUN rise, as the block uses them
    function pack_settings_t pack_in_use();
      return env.rise_settings[$];
    endfunction

    // packed words of the stream as the model's pairs would give them, one run after
    // another, each ended by the flush of its drain
    function void pack_expected(int counts[$], pack_settings_t runs[$], output bit [63:0] words[$]);
      brg_packer packer;
      m_pair_t   pair;
      int        p;
      packer = new();
      p = 0;
      foreach (counts[r]) begin
        for (int i = 0; i < counts[r] && p < env.model.prompt.pairs.size(); i++, p++) begin
          pair = env.model.prompt.pairs[p];
          brg_coinc_model::format_word(pair, runs[r].layer_format, runs[r].eshift);
          packer.add(brg_pack_codec::encode(pair.word, 0, runs[r]));
        end
        packer.flush();
      end
      words = packer.words;
    endfunction

    // While RUN is clear the merge output moves on without the imports, so the first
    // import beats after a rise would be older than it and dropped. A time load ahead
    // clears the merge output time before every rise after the first.
    task pack_restart();
      if (env.rise_cycles.size() > 0) preset_time((vif.now + 50000) & COARSE_MASK);
      env.set_run(1);
    endtask

    task pack_run_pairs(int tof_short, int count, int values[$], ref longint unsigned t);
      env.set_packing(1, 0, tof_short, 0, 1, 0, PACK_FLUSH_MAX);
      pack_restart();
      t = vif.now + 300;
      for (int i = 0; i < count; i++) pack_pair(i % 8, 20 + i, t + 400 * i, values[i]);
      repeat (400 * count + 3000) @(posedge vif.clk);
      env.set_run(0);
      env.wait_idle();
    endtask

    // Fixed record lengths place the bits exactly. With LM_E_SHORT 1 and LM_E_BASE 0 the
    // local energy is always long (9 bits) and a remote value of 0 is short (2 bits).
    // LM_TOF_SHORT 14 keeps the TOF short (15 bits), so records are 61 or 54 bits: three
    // fill one word each. LM_TOF_SHORT 4 makes it long (17 bits), so records are 63 or
    // 56 bits: 56 + 63 + 63 leaves one payload bit, and the next 63-bit record starts at
    // bit 0, completes two words and ends one bit into a third.
    task test_pack_word_end();
      longint unsigned t;
      bit [63:0]       seen[$];
      bit [63:0]       expected[$];
      pack_settings_t  runs[$];
      int              counts[$];
      int              straddle;
      int              word_ends;
      imports(1, 8'h01);
      knobs.delayed_enable  = 0;
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.noise_sigma     = 0.0;
      env.bring_up();

      pack_run_pairs(14, 4, '{63, 63, 63, 0}, t);
      runs.push_back(pack_in_use());
      counts.push_back(4);
      pack_run_pairs(4, 6, '{0, 63, 63, 63, 0, 63}, t);
      runs.push_back(pack_in_use());
      counts.push_back(6);

      repeat (2000) @(posedge vif.clk);
      env.check_all();
      env.check_list_mode_totals();
      pack_expected(counts, runs, expected);
      foreach (env.lm.words[i]) begin
        if (env.lm.words[i][63:62] == LM_PROMPT && env.word_expect[i].compress) seen.push_back(env.lm.words[i]);
      end
      $display("word end: %0d packed words seen, %0d expected from the model's pairs", seen.size(),
               expected.size());
      if (seen != expected) begin
        env.fail("packed words differ from the records of the model's pairs");
        for (int i = 0; i < seen.size() || i < expected.size(); i++) begin
          $display("  word %0d: seen %016h, expected %016h", i,
                   (i < seen.size()) ? seen[i] : 64'd0, (i < expected.size()) ? expected[i] : 64'd0);
        end
      end

      // the cases the stimulus was written for
      straddle  = 0;
      word_ends = 0;
      foreach (env.plain[j]) begin
        if (!env.plain[j].from_record) continue;
        if (env.plain[j].ends_at_word_end && env.plain[j].words_touched == 1) word_ends++;
        if (env.plain[j].record.length == PACK_RECORD_MAX && env.plain[j].words_completed == 2 &&
            env.plain[j].words_touched == 3) straddle++;
      end
      $display("word end: %0d records fill one word exactly, %0d 63-bit records start at bit 0 and complete two words",
               word_ends, straddle);
      if (word_ends < 3) env.fail("fewer than three records filled a word exactly");
      if (straddle != 1) env.fail("no 63-bit record started at the last payload bit");
    endtask

    // Prompt pairs of a second burst and delayed pairs of the first close on the same
    // import singles, so prompt and delayed records reach the packer back to back.
    task test_pack_back_to_back();
      localparam int SPACING = 16;
      longint unsigned t;
      int offset;
      imports(1, 8'h01);
      knobs.delayed_enable  = 1;
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      env.bring_up();
      env.set_packing(1, 0, 12, 0, 5, 30, 64);
      env.set_run(1);
      offset = env.mcfg.delay_offset;
      for (int burst = 0; burst < 4; burst++) begin
        t = vif.now + 300;
        for (int k = 0; k < NUM_BLOCKS; k++) begin
          photon(k, 30 + k, 511.0, t + SPACING * k, 200 * k);
          remote(0, t + SPACING * k, 900, 505.0);
        end
        for (int k = 0; k < NUM_BLOCKS; k++) begin
          photon(k, 60 + k, 511.0, t + offset + SPACING * k, 300 * k);
          remote(0, t + offset + SPACING * k, 1200, 505.0);
        end
        repeat (offset + 3000) @(posedge vif.clk);
      end
      pack_finish();
      $display("back to back: %0d prompt and %0d delayed pairs predicted", env.model.prompt.pairs.size(),
               env.model.delayed.pairs.size());
      if (env.model.delayed.pairs.size() < 4 * NUM_BLOCKS) env.fail("stimulus: too few delayed pairs");
      pack_ratio("back to back", 0.0);
    endtask

    // ---- field limits --------------------------------------------------------------------
    typedef struct {
      longint unsigned coarse;
      int              strobe_phase;
      longint          delta;
      int              energy;
    } pack_probe_t;

    // ADC strobes follow the clock count, and a time load moves now against it
    function int strobe_phase(longint unsigned coarse);
      return int'((longint'(coarse) - vif.now_offset) & 3);
    endfunction

    function longint unsigned strobe_aligned(longint unsigned coarse, int phase);
      while (strobe_phase(coarse) != phase) coarse++;
      return coarse;
    endfunction

    // One photon per block gives the offset of its single's timestamp from the photon
    // time and its energy. Noise-free pulses repeat both at any later time with the same
    // phase against the strobes.
    task pack_learn(output pack_probe_t probe[NUM_BLOCKS]);
      longint unsigned t;
      int found;
      t = (vif.now + 300) & ~longint'(3);
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        probe[b].coarse       = t + 400 * b;
        probe[b].strobe_phase = strobe_phase(probe[b].coarse);
        photon(b, 40 + b, 511.0, probe[b].coarse, 1000);
      end
      repeat (400 * NUM_BLOCKS + 2500) @(posedge vif.clk);
      env.model.join_all(vif.now);
      found = 0;
      foreach (env.model.local_q[i]) begin
        int b;
        b = (env.model.local_q[i].crystal >> 8) & 7;
        if ((env.model.local_q[i].crystal & 255) != 40 + b) continue;
        probe[b].delta  = time_diff(env.model.local_q[i].ts, (probe[b].coarse << FRAC_W) + 1000);
        probe[b].energy = env.model.local_q[i].energy;
        found++;
      end
      if (found != NUM_BLOCKS) env.fail($sformatf("field limits: %0d of %0d learning photons seen", found,
                                                  NUM_BLOCKS));
    endtask

    // Pairs with TOF on both sides of each limit and remote energies on both sides of
    // each edge of the short code. TOF values carry low bits below the shift.
    task pack_limit_run(pack_probe_t probe[NUM_BLOCKS], bit layer_format, int tof_shift,
                        int tof_short, bit e_drop, int e_short, int e_base, int flush,
                        ref int targets[$]);
      pack_settings_t  s;
      longint unsigned t;
      longint unsigned coarse;
      longint unsigned t_local;
      int tof_values[4];
      int values[4];
      int half;
      int shift;
      knobs.lm_doi = layer_format;
      env.set_packing(1, tof_shift, tof_short, e_drop, e_short, e_base, flush);
      pack_restart();
      s     = pack_in_use();
      half  = 1 << (s.tof_short - 1);
      tof_values = '{-half - 1, -half, half - 1, half};
      values     = '{s.e_base - 1, s.e_base, s.e_base + (1 << s.e_short) - 1,
                     s.e_base + (1 << s.e_short)};
      shift = s.eshift + (layer_format ? 1 : 0);
      $display("field limits: %s", brg_pack_codec::text(s));
      t = (vif.now + 300) & ~longint'(3);
      for (int i = 0; i < 8; i++) begin
        int b;
        int tof;
        int v;
        b      = i;
        coarse = strobe_aligned(t + 400 * i, probe[b].strobe_phase);
        tof    = (tof_values[i % 4] <<< s.tof_shift) + ((i >= 4) ? (1 << s.tof_shift) - 1 : 0);
        v      = values[(i < 4) ? i : 7 - i];
        t_local = (coarse << FRAC_W) + 1000 + longint'(probe[b].delta);
        photon(b, 40 + b, 511.0, coarse, 1000);
        env.scanner.add_remote(0, env.scanner.sector_of(0), t_local - longint'(2 * tof),
                               real'((v << shift) + (1 << (shift - 1))) / 32.0);
        targets.push_back(tof);
      end
      repeat (400 * 8 + 3000) @(posedge vif.clk);
      env.set_run(0);
      env.wait_idle();
    endtask

    task test_pack_field_limits();
      pack_probe_t probe[NUM_BLOCKS];
      int          targets[$];
      int          missed;
      imports(1, 8'h01);
      knobs.delayed_enable  = 0;
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.noise_sigma     = 0.0;
      knobs.drift_codes     = 0.0;
      knobs.window          = 16;
      env.bring_up();
      env.scanner.noise_on = 0;
      env.set_run(1);
      pack_learn(probe);
      env.set_run(0);
      env.wait_idle();

      // W_t 4 and W_e 1 at LM_FLUSH 0; W_t 15 and W_e 7; W_t and W_e written below their
      // ranges at the largest shift; the layer format; LM_E_DROP with W_t written 0
      pack_limit_run(probe, 0, 0, 4, 0, 1, 10, 0, targets);
      pack_limit_run(probe, 0, 0, 15, 0, 7, 100, 512, targets);
      pack_limit_run(probe, 0, 7, 3, 0, 0, 200, 40, targets);
      pack_limit_run(probe, 1, 1, 10, 0, 5, 40, 512, targets);
      pack_limit_run(probe, 0, 5, 0, 1, 7, 1, 512, targets);

      repeat (2000) @(posedge vif.clk);
      env.check_all();
      env.check_list_mode_totals();

      // every pair has the TOF it was placed for
      missed = 0;
      if (env.model.prompt.pairs.size() != targets.size()) begin
        env.fail($sformatf("field limits: %0d prompt pairs predicted, %0d placed",
                           env.model.prompt.pairs.size(), targets.size()));
      end
      foreach (targets[i]) begin
        if (i >= env.model.prompt.pairs.size()) break;
        if (env.model.prompt.pairs[i].tof != targets[i]) begin
          if (missed < 4) begin
            $display("field limits: pair %0d has TOF %0d, placed for %0d", i,
                     env.model.prompt.pairs[i].tof, targets[i]);
          end
          missed++;
        end
      end
      if (missed > 0) env.fail($sformatf("field limits: %0d pairs missed their TOF", missed));
      pack_ratio("field limits", 0.0);
    endtask
