// =============================================================================
// brg_tb_lm_probe.svh : list-mode output tests at the block's ports
// =============================================================================

    // ---- list-mode output probes ------------------------------------------------
    task lm_probe_tests(string name, output bit known);
      known = 1;
      case (name)
        "lmp_fifo_depth":         test_lmp_fifo_depth();
        "lmp_rise_formats":       test_lmp_rise_formats();
        "lmp_flush_min":          test_lmp_flush_min();
        "lmp_flush_max":          test_lmp_flush_max();
        "lmp_mode_switch":        test_lmp_mode_switch();
        "lmp_ready_toggle":       test_lmp_ready_toggle(1);
        "lmp_ready_toggle_plain": test_lmp_ready_toggle(0);
        "lmp_reset_stall":        test_lmp_reset_stall();
        "lmp_fall_straddle":      test_lmp_fall_straddle();
        "lmp_drop_tag_first":     test_lmp_drop_tag_first();
        "lmp_snap_interval":      test_lmp_snap_interval();
        default: known = 0;
      endcase
    endtask

    // =========================================================================
    // Common steps
    // =========================================================================
    localparam int LMP_FIFO_DEPTH   = 64;
    localparam int LMP_PAIR_SPACING = 150;
    localparam int LMP_PAIR_SETTLE  = 5000;
    localparam int LMP_FLUSH_MAX    = 65535;

    // allowance on each bound of a timed flush, against the same pair's plain word
    localparam int LMP_PHASE_SLACK  = 4;

    // directed pairs only, no delayed path
    function void lmp_quiet();
      imports(1, 8'h01);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      knobs.delayed_enable  = 0;
      knobs.link_delay      = PK_LINK_DELAY;
    endfunction

    // a grid of 32 clocks keeps the strobe phase of every directed pair
    function longint unsigned lmp_grid_time(int ahead);
      return ((vif.now + longint'(ahead)) / 32) * 32;
    endfunction

    // a local photon and its import partner one period later
    function void lmp_pair(int index, longint unsigned coarse);
      photon(index % NUM_BLOCKS, (29 * index + 3) % 256, 511.0, coarse, 1000);
      remote(0, coarse + 1, 900, 505.0);
    endfunction

    task lmp_pairs(int count, int first_index);
      longint unsigned t;
      t = lmp_grid_time(300);
      for (int k = 0; k < count; k++) lmp_pair(first_index + k, t + longint'(LMP_PAIR_SPACING * k));
      repeat (LMP_PAIR_SPACING * count + LMP_PAIR_SETTLE) @(posedge vif.clk);
    endtask

    // index of the first word of a kind from a position on, or -1
    function int lmp_find(int from, bit [1:0] kind);
      for (int i = from; i < env.lm.words.size(); i++) if (env.lm.words[i][63:62] == kind) return i;
      return -1;
    endfunction

    function bit lmp_is_drop_tag(bit [63:0] w);
      return w[63:62] == LM_TAG && w[61:58] == TAG_DROP;
    endfunction

    function bit lmp_is_format_word(bit [63:0] w);
      return w[63:62] == LM_TAG && w[61:58] == TAG_FORMAT;
    endfunction

    // One directed pair, and the clocks from its local photon to the first word of kind
    // 00 that leaves after it. Returns -1 when no such word left.
    task lmp_pair_latency(int index, int clocks, output longint latency, output int position);
      longint unsigned t;
      int first_word;
      first_word = env.lm.words.size();
      t = lmp_grid_time(400);
      lmp_pair(index, t);
      repeat (clocks) @(posedge vif.clk);
      position = lmp_find(first_word, LM_PROMPT);
      latency  = (position < 0) ? -1 : coarse_diff(env.lm.nows[position], t);
    endtask

    // Drives m_lm_tready at every falling edge, after the monitor's own drive at the
    // rising edge, so the block sees ready high in every second clock.
    bit lmp_toggle_on;

    task lmp_toggle_ready();
      bit level;
      level = 0;
      while (lmp_toggle_on) begin
        @(negedge vif.clk);
        vif.m_lm_tready = level;
        level = !level;
      end
    endtask

    // =========================================================================
    // Tests
    // =========================================================================
    // The consumer stalls for exactly the FIFO depth, then for one word more, then for
    // four more with a snapshot behind them. Each extra word is dropped, and one drop
    // tag holding every drop of the stall follows the words held.
    task test_lmp_fifo_depth();
      pk_settings_t s;
      int extra[3];
      int first[3];
      int fill[3];
      int pairs_before;
      int tag_at;
      bit [31:0] drops_before;
      bit [31:0] snapshot_drops;
      bit [63:0] w;
      extra = '{0, 1, 4};
      lmp_quiet();
      s = pk_defaults();
      s.compress = 0;
      pk_bring_up(s);
      env.lm_drops = 1;
      pk_run(1);
      repeat (400) @(posedge vif.clk);
      pairs_before = 0;

      for (int phase = 0; phase < 3; phase++) begin
        env.apb.read_counter(CNT_LM_DROP_PROMPT, drops_before);
        env.lm.ready_percent = 0;
        repeat (4) @(posedge vif.clk);
        first[phase] = env.lm.words.size();
        lmp_pairs(LMP_FIFO_DEPTH + extra[phase], pairs_before);
        pairs_before += LMP_FIFO_DEPTH + extra[phase];
        if (phase == 2) begin
          env.reg_write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
          repeat (400) @(posedge vif.clk);
        end
        lt_fifo_fill(fill[phase]);
        env.read_counters();
        if (env.lm.words.size() != first[phase]) begin
          env.fail($sformatf("phase %0d: %0d words left the stalled port", phase,
                             env.lm.words.size() - first[phase]));
        end
        if (fill[phase] != LMP_FIFO_DEPTH) begin
          env.fail($sformatf("phase %0d: %0d words in the output FIFO, %0d expected", phase, fill[phase],
                             LMP_FIFO_DEPTH));
        end
        if (env.counters[CNT_LM_DROP_PROMPT] - drops_before != 32'(extra[phase])) begin
          env.fail($sformatf("phase %0d: %0d prompt words dropped, %0d expected", phase,
                             env.counters[CNT_LM_DROP_PROMPT] - drops_before, extra[phase]));
        end
        if (vif.m_lm_tvalid !== 1'b1) env.fail($sformatf("phase %0d: m_lm_tvalid low with a full FIFO", phase));

        env.lm.ready_percent = 100;
        repeat (600) @(posedge vif.clk);
      end

      pk_finish("FIFO depth");
      snapshot_drops = env.counters[CNT_LM_DROP_SNAPSHOT];
      $display("FIFO depth: FIFO fill %0d, %0d and %0d at the three stalls, LM_DROP_PROMPT %0d, LM_DROP_SNAPSHOT %0d",
               fill[0], fill[1], fill[2], env.counters[CNT_LM_DROP_PROMPT], snapshot_drops);
      if (snapshot_drops != 32'(NUM_CNT)) begin
        env.fail($sformatf("LM_DROP_SNAPSHOT %0d, the whole snapshot of %0d words met a full FIFO",
                           snapshot_drops, NUM_CNT));
      end

      // the words held leave first, then the one drop tag of the stall
      for (int phase = 0; phase < 3; phase++) begin
        int dropped;
        dropped = extra[phase] + ((phase == 2) ? NUM_CNT : 0);
        tag_at  = first[phase] + LMP_FIFO_DEPTH;
        if (tag_at >= env.lm.words.size()) begin
          env.fail($sformatf("phase %0d: %0d words after the stall", phase,
                             env.lm.words.size() - first[phase]));
          continue;
        end
        for (int i = first[phase]; i < tag_at; i++) begin
          if (env.lm.words[i][63:62] != LM_PROMPT) begin
            env.fail($sformatf("phase %0d: word %0d after the stall is %016h, not a prompt word", phase,
                               i - first[phase], env.lm.words[i]));
            break;
          end
        end
        w = env.lm.words[tag_at];
        if (dropped == 0) begin
          if (lmp_is_drop_tag(w)) begin
            env.fail($sformatf("phase %0d: drop tag %016h with nothing dropped", phase, w));
          end
        end else if (!lmp_is_drop_tag(w)) begin
          env.fail($sformatf("phase %0d: word %016h follows the %0d held words, not a drop tag", phase, w,
                             LMP_FIFO_DEPTH));
        end else if (w[31:0] != 32'(dropped)) begin
          env.fail($sformatf("phase %0d: drop tag counts %0d, %0d words were dropped", phase, w[31:0],
                             dropped));
        end
      end

      // the pairs dropped are the last of each stall
      if (env.model.prompt.pairs.size() != pairs_before) begin
        env.fail($sformatf("%0d prompt pairs predicted, %0d directed", env.model.prompt.pairs.size(),
                           pairs_before));
        return;
      end
      for (int phase = 1; phase < 3; phase++) begin
        int held;
        int last;
        held = first[phase] + LMP_FIFO_DEPTH - 1;
        last = (phase == 1) ? 2 * LMP_FIFO_DEPTH - 1 : 3 * LMP_FIFO_DEPTH;
        if (held >= env.lm.words.size()) continue;
        w = brg_pack_codec::expected_word(env.model.prompt.pairs[last], env.word_expect[held]);
        if (env.lm.words[held] != w) begin
          env.fail($sformatf("phase %0d: last word held %016h, expected %016h of the pair before the drop",
                             phase, env.lm.words[held], w));
        end
      end
    endtask

    // RUN is toggled against a full FIFO with LM_COMPRESS, LM_DOI and the packing
    // settings changed at every fall. One format word follows, with the last settings.
    localparam int LMP_RISES = 6;

    task test_lmp_rise_formats();
      pk_settings_t s;
      bit [63:0]    last_format;
      int           fill;
      int           taken;
      int           format_at;
      imports(1, 8'h01);
      knobs.local_rate_khz  = 3000;
      knobs.import_rate_khz = 1500;
      knobs.true_percent    = 70;
      knobs.link_delay      = PK_LINK_DELAY;
      knobs.delayed_enable  = 0;
      s = pk_defaults();
      pk_bring_up(s);
      env.lm_drops      = 1;
      env.rises_grouped = 1;
      pk_run(1);
      env.run_traffic(int'(15 * CLOCKS_PER_US));

      env.lm.ready_percent = 0;
      env.reg_write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
      env.run_traffic(int'(5 * CLOCKS_PER_US));
      repeat (DRAIN_CLOCKS) @(posedge vif.clk);
      lt_fifo_fill(fill);
      if (fill != LMP_FIFO_DEPTH) begin
        env.fail($sformatf("stimulus: %0d words in the output FIFO before the rises", fill));
      end
      taken = env.lm.words.size();

      // packed and plain in turn, the standard and layer formats in pairs, plain and layer last
      for (int n = 0; n < LMP_RISES; n++) begin
        s.compress   = (n % 2) == 0;
        s.tof_shift  = n % 3;
        s.tof_short  = 5 + 2 * n;
        s.e_short    = 2 + n % 5;
        s.e_base     = 11 * n;
        s.flush      = 300 + 100 * n;
        knobs.lm_doi = ((n + 1) / 2) % 2;
        pk_write_settings(s);
        pk_run(0);
        repeat ($urandom_range(3, 30)) @(posedge vif.clk);
        pk_run(1);
        repeat ($urandom_range(200, 600)) @(posedge vif.clk);
      end
      if (env.lm.words.size() != taken) env.fail("stimulus: the consumer took a word during the rises");

      last_format = pk_expected[$];
      while (pk_expected.size() > 1) void'(pk_expected.pop_back());
      pk_expected.push_back(last_format);

      env.lm.ready_percent = 100;
      repeat (400) @(posedge vif.clk);
      format_at = -1;
      for (int i = taken; i < env.lm.words.size(); i++) begin
        if (lmp_is_format_word(env.lm.words[i])) begin
          format_at = i;
          break;
        end
      end
      $display("rise formats: format word %0d words after the stall, %016h", format_at - taken,
               (format_at >= 0) ? env.lm.words[format_at] : 64'd0);
      env.run_traffic(int'(15 * CLOCKS_PER_US));
      pk_finish("rise formats");
      if (format_at < 0) env.fail("no format word after the rises");
      if (pk_formats.size() != 2) begin
        env.fail($sformatf("%0d format words, expected one before the stall and one after",
                           pk_formats.size()));
      end
    endtask

    // LM_FLUSH written 0 acts as 1, and a record that opens a word leaves one period
    // later. At 1 every record of sparse pairs leaves in a packed word of its own, and
    // a write while running waits for the next rise.
    task test_lmp_flush_min();
      localparam int SPARSE = 4;
      pk_settings_t s;
      longint plain_latency;
      longint packed_latency;
      longint wait_clocks;
      int position;
      int packed_before;
      int records_before;
      lmp_quiet();
      s = pk_defaults();
      s.compress = 0;
      pk_bring_up(s);
      pk_run(1);
      lmp_pair_latency(0, 3000, plain_latency, position);
      pk_run(0);
      env.wait_idle();
      if (plain_latency < 0) env.fail("stimulus: no plain word for the reference pair");

      for (int flush = 0; flush < 2; flush++) begin
        s.compress = 1;
        s.flush    = flush;
        pk_write_settings(s);
        pk_run(1);
        lmp_pair_latency(0, 3000, packed_latency, position);
        wait_clocks = packed_latency - plain_latency;
        $display("flush min: LM_FLUSH %0d, plain word %0d clocks after the photon, packed word %0d clocks (%0d more)",
                 flush, plain_latency, packed_latency, wait_clocks);
        if (packed_latency < 0) begin
          env.fail($sformatf("LM_FLUSH %0d: no packed word while RUN is set", flush));
        end else if (wait_clocks < 1 - LMP_PHASE_SLACK ||
                     wait_clocks > 1 + 8 + PACK_STAGE_CLOCKS + LMP_PHASE_SLACK) begin
          env.fail($sformatf("LM_FLUSH %0d: packed word %0d clocks after the plain word, flush used as 1",
                             flush, wait_clocks));
        end

        // pairs 40 clocks apart, each alone in a padded word
        if (flush == 1) begin
          pk_decode();
          packed_before  = pk_packed;
          records_before = pk_records;
          for (int k = 0; k < SPARSE; k++) lmp_pair(1 + k, lmp_grid_time(300) + longint'(40 * k));
          repeat (4000) @(posedge vif.clk);
          pk_decode();
          if (pk_records - records_before != SPARSE || pk_packed - packed_before != SPARSE) begin
            env.fail($sformatf("LM_FLUSH 1: %0d records in %0d packed words from %0d pairs 40 clocks apart",
                               pk_records - records_before, pk_packed - packed_before, SPARSE));
          end

          // written while running, so it waits for the next rise
          env.reg_write(REG_LM_FLUSH, LMP_FLUSH_MAX);
          lmp_pair_latency(0, 3000, packed_latency, position);
          $display("flush min: LM_FLUSH written %0d while running, packed word %0d clocks after the photon",
                   LMP_FLUSH_MAX, packed_latency);
          if (packed_latency < 0 ||
              packed_latency - plain_latency > 1 + 8 + PACK_STAGE_CLOCKS + LMP_PHASE_SLACK) begin
            env.fail("LM_FLUSH written while running changed the timeout of the run");
          end
        end
        pk_run(0);
        env.wait_idle();
      end
      pk_finish("flush min", 0, 0);
    endtask

    // LM_FLUSH at 65535 holds a lone record for that many periods. Two records never
    // share one word, so a second record 20000 clocks after a first fills the word and
    // leaves its tail in a new partial word, whose timeout starts with that tail.
    localparam int LMP_JOIN_AFTER = 20000;

    // clocks from a record's plain time to a packed word, against a window
    function void lmp_check_wait(string what, int position, longint unsigned t, longint plain_latency,
                                 longint expected);
      longint wait_clocks;
      if (position < 0) begin
        env.fail($sformatf("%s: no packed word", what));
        return;
      end
      wait_clocks = coarse_diff(env.lm.nows[position], t) - plain_latency;
      $display("flush max: %s %0d clocks after the record's plain time, %0d expected", what,
               wait_clocks, expected);
      if (wait_clocks < expected - LMP_PHASE_SLACK ||
          wait_clocks > expected + 8 + PACK_STAGE_CLOCKS + LMP_PHASE_SLACK) begin
        env.fail($sformatf("%s %0d clocks after the record's plain time, %0d expected", what,
                           wait_clocks, expected));
      end
    endfunction

    task test_lmp_flush_max();
      pk_settings_t s;
      longint unsigned t;
      longint plain_latency;
      int position;
      int first_word;
      lmp_quiet();
      s = pk_defaults();
      s.compress = 0;
      pk_bring_up(s);
      pk_run(1);
      lmp_pair_latency(0, 3000, plain_latency, position);
      pk_run(0);
      env.wait_idle();
      if (plain_latency < 0) env.fail("stimulus: no plain word for the reference pair");

      s.compress = 1;
      s.flush    = LMP_FLUSH_MAX;
      pk_write_settings(s);
      pk_run(1);
      repeat (200) @(posedge vif.clk);

      // a lone record, with LM_FLUSH written while running to no effect
      env.reg_write(REG_LM_FLUSH, 1);
      first_word = env.lm.words.size();
      t = lmp_grid_time(400);
      lmp_pair(0, t);
      repeat (LMP_FLUSH_MAX + 3000) @(posedge vif.clk);
      position = lmp_find(first_word, LM_PROMPT);
      lmp_check_wait("lone record", position, t, plain_latency, LMP_FLUSH_MAX);

      // a record that fills the word, and its tail
      first_word = env.lm.words.size();
      t = lmp_grid_time(400);
      lmp_pair(1, t);
      lmp_pair(2, t + LMP_JOIN_AFTER);
      repeat (LMP_JOIN_AFTER + LMP_FLUSH_MAX + 3000) @(posedge vif.clk);
      position = lmp_find(first_word, LM_PROMPT);
      lmp_check_wait("full word", position, t, plain_latency, LMP_JOIN_AFTER);
      if (position >= 0) begin
        position = lmp_find(position + 1, LM_PROMPT);
        lmp_check_wait("tail", position, t, plain_latency, LMP_JOIN_AFTER + LMP_FLUSH_MAX);
        if (position >= 0 && lmp_find(position + 1, LM_PROMPT) >= 0) begin
          env.fail("a fourth packed word while RUN is set");
        end
      end
      pk_finish("flush max", 0, 0);
      if (pk_records != 3 || pk_packed != 3) begin
        env.fail($sformatf("%0d records in %0d packed words, 3 in 3 expected", pk_records, pk_packed));
      end
    endtask

    // Four measurements, plain and packed in both formats, with time tags. Each run is
    // drained before the next, so every word is in its own run's format.
    task test_lmp_mode_switch();
      localparam int INTERVAL = 700;
      pk_settings_t s;
      bit modes[4][2];
      int per_run[int];
      int tags_per_run[int];
      modes = '{'{1'b1, 1'b0}, '{1'b0, 1'b1}, '{1'b1, 1'b1}, '{1'b0, 1'b0}};
      imports(1, 8'h01);
      knobs.local_rate_khz  = 1500;
      knobs.import_rate_khz = 800;
      knobs.true_percent    = 60;
      knobs.link_delay      = PK_LINK_DELAY;
      s = pk_defaults();
      pk_bring_up(s);
      env.reg_write(REG_TAG_INTERVAL, INTERVAL);
      env.ctrl_extra = 32'(1) << CTRL_TAG_EN;
      foreach (modes[m]) begin
        s.compress   = modes[m][0];
        s.e_short    = 3 + m;
        s.e_base     = 10 * m;
        knobs.lm_doi = modes[m][1];
        pk_write_settings(s);
        pk_run(1);
        env.run_traffic(int'(15 * CLOCKS_PER_US));
        repeat (PK_IMPORT_CLEAR + DRAIN_CLOCKS) @(posedge vif.clk);
        pk_run(0);
        env.wait_idle();
      end
      env.ctrl_extra = '0;
      pk_finish("mode switch", 0, 0);

      foreach (pk_view[i]) begin
        if (pk_view[i][63:62] == LM_PROMPT) per_run[pk_view_format[i]]++;
        if (pk_view[i][63:62] == LM_TAG && pk_view[i][61:58] == TAG_TIME) tags_per_run[pk_view_format[i]]++;
      end
      for (int m = 1; m <= 4; m++) begin
        $display("mode switch: run %0d (packed %0d, layer %0d), %0d prompt words, %0d time tags", m,
                 modes[m-1][0], modes[m-1][1], per_run.exists(m) ? per_run[m] : 0,
                 tags_per_run.exists(m) ? tags_per_run[m] : 0);
        if (!per_run.exists(m)) env.fail($sformatf("no prompt word in run %0d", m));
        if (!tags_per_run.exists(m)) env.fail($sformatf("no time tag in run %0d", m));
      end
    endtask

    // rated load with m_lm_tready high in every second clock, nothing dropped
    task test_lmp_ready_toggle(bit compress);
      pk_settings_t s;
      int adjacent;
      int back_to_back;
      imports(8, 8'hff);
      knobs.local_rate_khz  = 4000;
      knobs.import_rate_khz = 3600;
      knobs.pileup_percent  = 2;
      knobs.wm_cadence      = 300;
      s = pk_defaults();
      s.compress = compress;
      pk_bring_up(s);
      env.reg_write(REG_TAG_INTERVAL, 400);
      env.reg_write(REG_SNAP_INTERVAL, 9000);
      env.ctrl_extra = (32'(1) << CTRL_TAG_EN) | (32'(1) << CTRL_SNAP_PERIODIC);
      lmp_toggle_on = 1;
      fork
        lmp_toggle_ready();
      join_none
      pk_run(1);
      env.run_traffic(int'(60 * CLOCKS_PER_US));
      repeat (DRAIN_CLOCKS) @(posedge vif.clk);
      env.ctrl_extra = '0;
      env.allow_losses = 1;
      pk_run(0);
      env.wait_idle();
      lmp_toggle_on = 0;
      repeat (4) @(posedge vif.clk);
      pk_finish(compress ? "ready toggle, packed" : "ready toggle, plain", 0, 0);
      env.check_list_mode_totals();
      $display("ready toggle: %0d words, %0d snapshots, drops prompt %0d, delayed %0d, tags %0d, snapshot %0d",
               env.lm.words.size(), env.counters[CNT_SNAPSHOTS], env.counters[CNT_LM_DROP_PROMPT],
               env.counters[CNT_LM_DROP_DELAYED], env.counters[CNT_LM_DROP_TAG],
               env.counters[CNT_LM_DROP_SNAPSHOT]);
      if (env.drop_tag_sum != 0) begin
        env.fail("list-mode words dropped with the consumer ready in every second clock");
      end
      if (env.counters[CNT_SORT_LATE] + env.counters[CNT_QUEUE_OVF] + env.counters[CNT_STALE] +
          env.counters[CNT_LOCAL_OVF] != 0) begin
        env.fail("losses beyond counted pile-up rejects at rated load");
      end
      if (env.counters[CNT_SNAPSHOTS] == 0) env.fail("no snapshot written");

      // words one clock apart mean that ready was not held low in every second clock
      adjacent = 0;
      back_to_back = 0;
      for (int i = env.cycle_index(1); i < env.lm.cycles.size(); i++) begin
        if (env.lm.cycles[i] - env.lm.cycles[i-1] == 1) adjacent++;
        if (env.lm.cycles[i] - env.lm.cycles[i-1] == 2) back_to_back++;
      end
      $display("ready toggle: %0d words two clocks apart, %0d one clock apart", back_to_back, adjacent);
      if (adjacent != 0) env.fail("stimulus: words taken in consecutive clocks");
      if (back_to_back < NUM_CNT) env.fail("stimulus: the output FIFO never held a backlog");
    endtask

    // Reset while the FIFO is full, drops are waiting for their tag and a RUN rise waits
    // for room. Nothing of it leaves after the reset, and the next run starts clean.
    task test_lmp_reset_stall();
      pk_settings_t s;
      int fill;
      int breaks;
      bit [31:0] drops;
      imports(1, 8'h01);
      knobs.local_rate_khz  = 3000;
      knobs.import_rate_khz = 1500;
      knobs.true_percent    = 70;
      knobs.link_delay      = PK_LINK_DELAY;
      knobs.delayed_enable  = 0;
      s = pk_defaults();
      pk_bring_up(s);
      env.lm_drops = 1;
      pk_run(1);
      env.run_traffic(int'(10 * CLOCKS_PER_US));
      env.lm.ready_percent = 0;
      env.reg_write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
      env.run_traffic(int'(20 * CLOCKS_PER_US));
      repeat (PK_IMPORT_CLEAR) @(posedge vif.clk);
      s.tof_short = 9;
      pk_write_settings(s);
      pk_run(0);
      repeat (20) @(posedge vif.clk);
      pk_run(1);
      repeat (2000) @(posedge vif.clk);
      lt_fifo_fill(fill);
      env.apb.read_counter(CNT_LM_DROP_PROMPT, drops);
      $display("reset in a stall: %0d words in the FIFO, LM_DROP_PROMPT %0d before the reset", fill, drops);
      if (fill != LMP_FIFO_DEPTH) env.fail($sformatf("stimulus: %0d words in the FIFO before the reset", fill));
      if (drops == 0) env.fail("stimulus: no drop waiting for its tag at the reset");

      pk_decode();
      breaks = (pk_rec.size() > 0) ? 1 : 0;
      env.imp[0].enable = 0;
      vif.rst_n <= 1'b0;
      repeat (6) begin
        @(negedge vif.clk);
        if (vif.m_lm_tvalid !== 1'b0) env.fail("m_lm_tvalid high during reset");
      end
      pk_decode();
      env.model.reset();
      env.mcfg.reset_registers();
      env.lm.words.delete();
      env.lm.nows.delete();
      env.exp.beats.delete();
      env.exp.nows.delete();
      env.imp[0].sent_any = 0;
      pk_reset_seen();
      env.lm.ready_percent = 100;
      @(negedge vif.clk);
      vif.rst_n      = 1'b1;
      vif.now_offset = -longint'(vif.cycle) - 1;

      // nothing leaves before the next rise
      repeat (int'(16 * CLOCKS_PER_US)) @(posedge vif.clk);
      if (env.lm.words.size() != 0) begin
        env.fail($sformatf("%0d words left the port after the reset and before a RUN rise, first %016h",
                           env.lm.words.size(), env.lm.words[0]));
      end
      env.configure();
      s = pk_defaults();
      s.e_base = 25;
      pk_write_settings(s);
      pk_run(1);
      repeat (100) @(posedge vif.clk);
      if (env.lm.words.size() == 0 || !lmp_is_format_word(env.lm.words[0])) begin
        env.fail("the first word after the reset is not the format word of the next rise");
      end
      env.run_traffic(int'(20 * CLOCKS_PER_US));
      pk_finish("reset in a stall", breaks);
      if (pk_records == 0) env.fail("no record after the reset");
      foreach (pk_view[i]) begin
        if (lmp_is_drop_tag(pk_view[i])) begin
          env.fail($sformatf("drop tag %016h after the reset with no drop since", pk_view[i]));
        end
      end
    endtask

    // RUN falls with the tail of a record in the partial word while the consumer stalls.
    // Full words leave while running, and the drain flush writes the tail.
    localparam int LMP_STRADDLE_PAIRS = 3;

    task test_lmp_fall_straddle();
      pk_settings_t s;
      bit [31:0] status;
      int packed_running;
      int records_running;
      int total_bits;
      int full_words;
      bit idle_early;
      lmp_quiet();
      s = pk_defaults();
      s.flush = 65535;
      pk_bring_up(s);
      pk_run(1);
      lmp_pairs(LMP_STRADDLE_PAIRS, 0);
      pk_decode();
      packed_running  = pk_packed;
      records_running = pk_records;

      env.lm.ready_percent = 0;
      repeat (4) @(posedge vif.clk);
      pk_run(0);
      idle_early = 0;
      repeat (20) begin
        repeat (100) @(posedge vif.clk);
        env.apb.read(REG_STATUS, status);
        if (status[STATUS_IDLE]) idle_early = 1;
      end
      if (vif.m_lm_tvalid !== 1'b1) env.fail("no word waiting at the stalled port after the fall");
      env.lm.ready_percent = 100;
      env.wait_idle();
      pk_finish("fall with a straddling record", 0, 0);

      total_bits = 0;
      foreach (env.plain[j]) if (env.plain[j].from_record) total_bits += env.plain[j].record.length;
      full_words = total_bits / PACK_PAYLOAD_W;
      $display("fall straddle: %0d record bits, %0d packed words and %0d records while running, %0d packed words in all",
               total_bits, packed_running, records_running, pk_packed);
      if (idle_early) $display("fall straddle: STATUS.IDLE read set while the flushed word waited at the port");
      if (pk_records != LMP_STRADDLE_PAIRS) begin
        env.fail($sformatf("%0d records from %0d pairs", pk_records, LMP_STRADDLE_PAIRS));
      end
      if (full_words == 0 || total_bits % PACK_PAYLOAD_W == 0) begin
        env.fail("stimulus: the records do not leave a tail in the partial word");
      end
      if (packed_running != full_words) begin
        env.fail($sformatf("%0d packed words while running, %0d full words of records", packed_running,
                           full_words));
      end
      if (pk_packed != full_words + 1) begin
        env.fail($sformatf("%0d packed words, %0d expected with the drain flush", pk_packed,
                           full_words + 1));
      end
    endtask

    // A snapshot fills the FIFO behind a stalled consumer, and packed words wait while
    // pairs are dropped at the stage.
    // Once the consumer takes a word, the drop tag is written ahead of the packed word
    // that waits, and it carries every drop of the stall.
    task test_lmp_drop_tag_first();
      bit [63:0] w;
      int fill;
      int taken;
      longint drops;
      imports(1, 8'h01);
      knobs.local_rate_khz  = 3000;
      knobs.import_rate_khz = 1500;
      knobs.true_percent    = 70;
      knobs.link_delay      = PK_LINK_DELAY;
      pk_bring_up(pk_defaults());
      env.lm_drops = 1;
      pk_run(1);
      env.run_traffic(int'(10 * CLOCKS_PER_US));

      env.lm.ready_percent = 0;
      repeat (4) @(posedge vif.clk);
      taken = env.lm.words.size();
      env.reg_write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
      env.run_traffic(int'(30 * CLOCKS_PER_US));
      repeat (DRAIN_CLOCKS) @(posedge vif.clk);
      lt_fifo_fill(fill);
      env.read_counters();
      drops = longint'(env.counters[CNT_LM_DROP_PROMPT]) + longint'(env.counters[CNT_LM_DROP_DELAYED]) +
              longint'(env.counters[CNT_LM_DROP_TAG]) + longint'(env.counters[CNT_LM_DROP_SNAPSHOT]) +
              longint'(env.counters[CNT_LM_DROP_LIVE]);
      $display("drop tag first: %0d words in the FIFO, %0d drops in the stall", fill, drops);
      if (fill != LMP_FIFO_DEPTH) env.fail($sformatf("stimulus: %0d words in the output FIFO", fill));
      if (drops == 0) env.fail("stimulus: no word dropped in the stall");

      env.lm.ready_percent = 100;
      repeat (400) @(posedge vif.clk);
      w = (taken + LMP_FIFO_DEPTH < env.lm.words.size()) ? env.lm.words[taken + LMP_FIFO_DEPTH] : 64'd0;
      $display("drop tag first: word %016h follows the held words, then %016h", w,
               (taken + LMP_FIFO_DEPTH + 1 < env.lm.words.size()) ?
               env.lm.words[taken + LMP_FIFO_DEPTH + 1] : 64'd0);
      if (!lmp_is_drop_tag(w)) begin
        env.fail($sformatf("word %016h follows the %0d held words, not the drop tag", w, LMP_FIFO_DEPTH));
      end else if (longint'(w[31:0]) != drops) begin
        env.fail($sformatf("drop tag counts %0d, %0d words were dropped in the stall", w[31:0], drops));
      end
      if (lmp_find(taken + LMP_FIFO_DEPTH, LM_PROMPT) < 0) env.fail("no packed word waited behind the stall");
      pk_finish("drop tag first", 0, 0);
    endtask

    // =========================================================================
    // SNAP_INTERVAL rewritten with the unit's clock gate closed
    // =========================================================================
    // Periodic snapshots run at idle with clock gating on, so the list-mode
    // unit opens its gate only for the snapshots. A write of SNAP_INTERVAL to
    // zero must stop them (section 8.10), and the next non-zero value arms a
    // deadline from the write.
    function int lmp_snapshots_seen();
      int count;
      count = 0;
      foreach (env.lm.words[i]) begin
        if (env.lm.words[i][63:62] == LM_SNAPSHOT && env.lm.words[i][61:56] == NUM_CNT - 1) count++;
      end
      return count;
    endfunction

    task test_lmp_snap_interval();
      localparam int FIRST  = 3000;
      localparam int SECOND = 5000;
      localparam int SETTLE = 400;
      int earlier;
      int seen;

      lmp_quiet();
      env.bring_up();
      env.reg_write(REG_CG_CTRL, 32'(1) << CG_ENABLE);
      env.reg_write(REG_SNAP_INTERVAL, FIRST);
      set_ctrl_extra(32'(1) << CTRL_SNAP_PERIODIC);

      // two periodic snapshots, then the gate closes
      while (lmp_snapshots_seen() < 2) @(posedge vif.clk);
      repeat (SETTLE) @(posedge vif.clk);

      // zero stops them
      earlier = lmp_snapshots_seen();
      env.reg_write(REG_SNAP_INTERVAL, 0);
      repeat (4 * FIRST) @(posedge vif.clk);
      seen = lmp_snapshots_seen() - earlier;
      $display("snap interval: %0d snapshots in %0d clocks with SNAP_INTERVAL 0", seen, 4 * FIRST);
      if (seen != 0) env.fail($sformatf("%0d periodic snapshots with SNAP_INTERVAL 0", seen));

      // a new interval counts from its write
      earlier = lmp_snapshots_seen();
      env.reg_write(REG_SNAP_INTERVAL, SECOND);
      repeat (SECOND - SETTLE) @(posedge vif.clk);
      seen = lmp_snapshots_seen() - earlier;
      if (seen != 0) env.fail($sformatf("%0d snapshots before the new interval ran out", seen));
      repeat (2 * SETTLE) @(posedge vif.clk);
      seen = lmp_snapshots_seen() - earlier;
      $display("snap interval: %0d snapshot one interval after the write of %0d", seen, SECOND);
      if (seen != 1) env.fail($sformatf("%0d snapshots one interval after the write, expected 1", seen));

      finish_list_mode();
    endtask
