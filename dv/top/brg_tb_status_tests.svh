// =============================================================================
// brg_tb_status_tests.svh : counter snapshot and drained-stream tests
// =============================================================================

    task status_tests(string name, output bit known);
      known = 1;
      case (name)
        "snap_clear":         test_snap_clear();
        "snap_clock":         test_snap_clock();
        "idle_drain_merge":   test_idle_drain_merge();
        "idle_drain_sorter":  test_idle_drain_sorter();
        default:              known = 0;
      endcase
      if (known) $display("%s: ended at clock %0d", name, vif.cycle);
    endtask

    // =========================================================================
    // Settings
    // =========================================================================
    localparam int SNAP_ROUNDS       = 2;
    localparam int SNAP_SETTLE       = 400;
    localparam int STROBE_PAIR_GAP   = 24;
    localparam int CLOCK_PERIODIC    = 4;
    localparam int CLOCK_AIMS        = 3;

    localparam int DRAIN_ROUNDS      = 6;
    localparam int MERGE_RUN_CLOCKS  = 6000;
    localparam int MERGE_WM_EVERY    = 50;
    localparam int MERGE_STALE_LIMIT = 4000;
    localparam int STOP_DELAY        = 10;
    localparam int MARKER_LEAD       = 2000;
    localparam int MARKER_SLACK      = 50;

    // Beyond the sorter's 1056-period drain span, the watch after IDLE and the bound on
    // IDLE from the RUN fall add this many clocks to L + 1056 + 4 * WM_INTERVAL.
    localparam int DRAIN_SPAN        = 1056;
    localparam int DRAIN_MARGIN      = 2000;

    // =========================================================================
    // Counter stimulus with RUN clear
    // =========================================================================
    // Strobes two clocks apart, driven between edges so that the ADC agent's own
    // deassertion at the next edge ends each one. Each pair adds one to STROBE_ERR.
    task close_strobes(int pairs);
      repeat (pairs) begin
        for (int k = 0; k < 2; k++) begin
          @(negedge vif.clk);
          vif.adc_strobe = 1'b1;
          @(posedge vif.clk);
          if (k == 0) @(posedge vif.clk);
        end
        repeat (STROBE_PAIR_GAP) @(posedge vif.clk);
      end
    endtask

    task discarded_tdc_words(int count);
      tdc_word_t w;
      for (int k = 0; k < count; k++) begin
        w.word = {3'(k % NUM_BLOCKS), 7'(k * 13 % 128), 22'(vif.now + 8 * k)};
        w.due  = vif.now + 8 * k + 2;
        env.scanner.tdc_q.push_back(w);
      end
      repeat (8 * count + 16) @(posedge vif.clk);
    endtask

    // watermarks offered on import 0 from the test, one at a time
    task import_watermarks(int count, int gap, int lag, output int taken);
      bit [LINK_W-1:0] beat;
      taken = 0;
      repeat (count) begin
        beat = env.imp[0].beat(LINK_WATERMARK,
                               (((vif.now + 1 - longint'(lag)) & COARSE_MASK) << FRAC_W) & TIME_MASK,
                               0, 0);
        vif.s_imp_tvalid[0] <= 1'b1;
        vif.s_imp_tdata[LINK_W-1:0] <= beat;
        do @(posedge vif.clk); while (vif.s_imp_tready[0] !== 1'b1);
        vif.s_imp_tvalid[0] <= 1'b0;
        taken++;
        repeat (gap - 1) @(posedge vif.clk);
      end
    endtask

    task read_all_counters(output bit [31:0] values[NUM_CNT]);
      foreach (values[i]) env.apb.read_counter(i, values[i]);
    endtask

    // the newest snapshot seen on list mode against the values expected
    function void check_snapshot(string label, int number, bit [31:0] expected[NUM_CNT]);
      if (env.snapshot_values.size() == 0) begin
        env.fail($sformatf("%s: no snapshot on list mode", label));
        return;
      end
      if (env.snapshot_sequence[$] != number) begin
        env.fail($sformatf("%s: snapshot sequence %0d, expected %0d", label,
                           env.snapshot_sequence[$], number));
      end
      for (int i = 0; i < NUM_CNT; i++) begin
        if (env.snapshot_values[$][i] != expected[i]) begin
          env.fail($sformatf("%s: snapshot word %0d holds %0d, counter read %0d before the command",
                             label, i, env.snapshot_values[$][i], expected[i]));
        end
      end
    endfunction

    // =========================================================================
    // Snapshot with counter clear
    // =========================================================================
    // Round 0 writes SNAPSHOT and CNT_CLEAR in one CMD write, round 1 writes CNT_CLEAR
    // in the access phase two clocks after SNAPSHOT. The counters are quiet at both, so
    // each snapshot must equal the counters read just before.
    task test_snap_clear();
      bit [31:0] earlier[NUM_CNT];
      bit [31:0] held[NUM_CNT];
      bit [31:0] cleared[NUM_CNT];
      bit [31:0] expected;
      int strobe_pairs;
      int tdc_words;
      int import_beats;
      int taken;
      longint unsigned snap_now;
      longint unsigned clear_now;
      imports(1, 8'h01);
      env.bring_up();
      env.adc.enable = 0;
      env.imp[0].hold_external = 1;
      repeat (STROBE_PAIR_GAP) @(posedge vif.clk);

      for (int round = 0; round < SNAP_ROUNDS; round++) begin
        strobe_pairs = int'($urandom_range(3, 9));
        tdc_words    = int'($urandom_range(2, 8));
        import_beats = int'($urandom_range(2, 9));
        read_all_counters(earlier);
        close_strobes(strobe_pairs);
        discarded_tdc_words(tdc_words);
        import_watermarks(import_beats, 4, 2000, taken);
        repeat (100) @(posedge vif.clk);
        read_all_counters(held);
        $display("snap_clear round %0d: STROBE_ERR %0d, TDC_DISCARD %0d, IMPORT_DISCARD %0d",
                 round, held[CNT_STROBE_ERR], held[CNT_TDC_DISCARD], held[CNT_IMPORT_DISCARD]);
        if (held[CNT_STROBE_ERR] - earlier[CNT_STROBE_ERR] != 32'(strobe_pairs)) begin
          env.fail($sformatf("STROBE_ERR rose by %0d for %0d close strobes",
                             held[CNT_STROBE_ERR] - earlier[CNT_STROBE_ERR], strobe_pairs));
        end
        if (held[CNT_TDC_DISCARD] - earlier[CNT_TDC_DISCARD] != 32'(tdc_words)) begin
          env.fail($sformatf("TDC_DISCARD rose by %0d for %0d words with RUN clear",
                             held[CNT_TDC_DISCARD] - earlier[CNT_TDC_DISCARD], tdc_words));
        end
        if (held[CNT_IMPORT_DISCARD] - earlier[CNT_IMPORT_DISCARD] != 32'(taken)) begin
          env.fail($sformatf("IMPORT_DISCARD rose by %0d for %0d beats with RUN clear",
                             held[CNT_IMPORT_DISCARD] - earlier[CNT_IMPORT_DISCARD], taken));
        end

        if (round == 0) begin
          env.reg_write(REG_CMD, (32'(1) << CMD_SNAPSHOT) | (32'(1) << CMD_CNT_CLEAR));
          snap_now  = env.apb.last_now;
          clear_now = snap_now;
        end else begin
          env.reg_write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
          snap_now = env.apb.last_now;
          env.reg_write(REG_CMD, 32'(1) << CMD_CNT_CLEAR);
          clear_now = env.apb.last_now;
          if (clear_now - snap_now != 2) begin
            env.fail($sformatf("CNT_CLEAR access phase %0d clocks after SNAPSHOT, meant 2",
                               clear_now - snap_now));
          end
        end
        repeat (SNAP_SETTLE) @(posedge vif.clk);
        env.scan_list_mode();
        check_snapshot($sformatf("round %0d", round), round, held);

        // SNAPSHOTS counts the latch no earlier than the clear of the same write. Two
        // clocks later its count may fall on either side of the clear, and LM_WORDS
        // loses the snapshot words written before it, at most one.
        read_all_counters(cleared);
        for (int i = 0; i < NUM_CNT; i++) begin
          if (i == CNT_LM_WORDS) continue;
          if (i == CNT_SNAPSHOTS && clear_now != snap_now && cleared[i] <= 1) continue;
          expected = (i == CNT_SNAPSHOTS) ? 32'd1 : 32'd0;
          if (cleared[i] != expected) begin
            env.fail($sformatf("round %0d: counter %0d reads %0d after the clear, expected %0d",
                               round, i, cleared[i], expected));
          end
        end
        if (!(cleared[CNT_LM_WORDS] inside {NUM_CNT - 1, NUM_CNT}) ||
            (clear_now == snap_now && cleared[CNT_LM_WORDS] != NUM_CNT)) begin
          env.fail($sformatf("round %0d: LM_WORDS reads %0d after the snapshot", round,
                             cleared[CNT_LM_WORDS]));
        end
      end
      env.imp[0].hold_external = 0;
    endtask

    // =========================================================================
    // Snapshot latch clock against tag deadlines
    // =========================================================================
    // time tags with T from one clock up to another, as written to list mode
    function int tags_between(longint unsigned from, longint unsigned at);
      int count;
      count = 0;
      foreach (env.time_tags[k]) begin
        if (coarse_diff(env.time_tags[k], from) >= 0 && coarse_diff(env.time_tags[k], at) < 0) count++;
      end
      return count;
    endfunction

    // Starts a CMD write after the edge of now - 3, so that its access phase is the clock
    // before the latch clock given.
    task command_at(longint unsigned latch, bit [31:0] command, output longint unsigned access);
      while (coarse_diff(vif.now, latch - 3) < 0) @(posedge vif.clk);
      env.reg_write(REG_CMD, command);
      access = env.apb.last_now;
      if (access != latch - 1) begin
        env.fail($sformatf("CMD access phase at 0x%011h, meant 0x%011h", access, latch - 1));
      end
    endtask

    // SNAP_PERIODIC and TAG_EN rise in one CTRL write with equal intervals, so each
    // periodic snapshot falls due in the clock in which a time tag falls due, and the
    // last one meets a CNT_CLEAR. Command snapshots are then aimed at the clock before
    // and at later deadlines, the last with CNT_CLEAR in the same write. A tag is counted
    // no earlier than the clock in which it falls due, so none of these snapshots may
    // hold it.
    task test_snap_clock();
      int interval;
      longint unsigned t0;
      longint unsigned first_tag;
      longint unsigned cleared_at;
      longint unsigned deadline;
      longint unsigned latch[CLOCK_AIMS];
      longint unsigned access;
      int offset[CLOCK_AIMS] = '{-1, 0, 0};
      int periodic;
      int base;
      bit [31:0] command;
      bit [31:0] time_tags_after;
      bit [31:0] snapshots_after;
      imports(0, 8'h00);
      env.bring_up();

      // a time load gives the clock of every now value from its access phase
      preset_time((longint'($urandom_range(1, 4095)) << 28) & COARSE_MASK);
      interval = int'($urandom_range(3000, 5000));
      env.reg_write(REG_TAG_INTERVAL, 32'(interval));
      env.reg_write(REG_SNAP_INTERVAL, 32'(interval));
      env.ctrl_extra = (32'(1) << CTRL_TAG_EN) | (32'(1) << CTRL_SNAP_PERIODIC);
      env.set_run(1);
      t0 = env.apb.last_now;
      $display("snap_clock: TAG_INTERVAL and SNAP_INTERVAL %0d, both set at 0x%011h", interval, t0);

      // the first tag gives the periodic deadlines, the last of which meets a clear
      do begin
        repeat (SNAP_SETTLE) @(posedge vif.clk);
        env.scan_list_mode();
      end while (env.time_tags.size() == 0 && coarse_diff(vif.now, t0 + 2 * interval) < 0);
      if (env.time_tags.size() == 0) begin
        env.fail("no time tag within two intervals of TAG_EN");
        return;
      end
      cleared_at = env.time_tags[0] + longint'(CLOCK_PERIODIC - 1) * interval;
      command_at(cleared_at, 32'(1) << CMD_CNT_CLEAR, access);
      $display("snap_clock: CNT_CLEAR in the access phase at 0x%011h, periodic deadline 0x%011h",
               access, cleared_at);

      // then the first tag after the periodic snapshots fixes the later deadlines
      while (coarse_diff(vif.now, t0 + CLOCK_PERIODIC * interval + interval / 2) < 0) begin
        @(posedge vif.clk);
      end
      set_ctrl_extra(32'(1) << CTRL_TAG_EN);
      repeat (interval) @(posedge vif.clk);
      env.scan_list_mode();
      if (env.time_tags.size() <= CLOCK_PERIODIC) begin
        env.fail($sformatf("%0d time tags after %0d intervals", env.time_tags.size(),
                           CLOCK_PERIODIC));
        return;
      end
      first_tag = env.time_tags[0];
      deadline  = env.time_tags[$];
      for (int j = 0; j < CLOCK_AIMS; j++) begin
        deadline = deadline + interval;
        latch[j] = deadline + longint'(offset[j]);
        command  = 32'(1) << CMD_SNAPSHOT;
        if (j == CLOCK_AIMS - 1) command |= 32'(1) << CMD_CNT_CLEAR;
        command_at(latch[j], command, access);
        $display("snap_clock: CMD 0x%02h in the access phase at 0x%011h, deadline 0x%011h",
                 command, access, deadline);
      end
      repeat (interval / 4) @(posedge vif.clk);
      env.apb.read_counter(CNT_TIME_TAGS, time_tags_after);
      env.apb.read_counter(CNT_SNAPSHOTS, snapshots_after);
      repeat (interval) @(posedge vif.clk);
      set_ctrl_extra('0);
      env.set_run(0);
      env.wait_idle();
      repeat (SNAP_SETTLE) @(posedge vif.clk);
      env.scan_list_mode();

      // deadlines every interval from the first tag, none skipped
      foreach (env.time_tags[k]) begin
        if (env.time_tags[k] != first_tag + longint'(k) * interval) begin
          env.fail($sformatf("time tag %0d at 0x%011h, expected 0x%011h", k, env.time_tags[k],
                             first_tag + longint'(k) * interval));
        end
      end
      periodic = env.snapshot_values.size() - CLOCK_AIMS;
      $display("snap_clock: %0d time tags, %0d periodic and %0d command snapshots",
               env.time_tags.size(), periodic, CLOCK_AIMS);
      if (periodic != CLOCK_PERIODIC) begin
        env.fail($sformatf("%0d periodic snapshots in %0d intervals", periodic, CLOCK_PERIODIC));
        return;
      end
      for (int k = 0; k < periodic; k++) begin
        if (env.snapshot_values[k][CNT_TIME_TAGS] != 32'(k)) begin
          env.fail($sformatf("periodic snapshot %0d holds TIME_TAGS %0d, expected %0d from the tag due in its clock",
                             k + 1, env.snapshot_values[k][CNT_TIME_TAGS], k));
        end
        if (env.snapshot_values[k][CNT_SNAPSHOTS] != 32'(k)) begin
          env.fail($sformatf("periodic snapshot %0d holds SNAPSHOTS %0d, expected %0d",
                             k + 1, env.snapshot_values[k][CNT_SNAPSHOTS], k));
        end
      end
      for (int j = 0; j < CLOCK_AIMS; j++) begin
        base = periodic + j;
        if (env.snapshot_values[base][CNT_TIME_TAGS] != 32'(tags_between(cleared_at, latch[j]))) begin
          env.fail($sformatf("snapshot latched at 0x%011h (deadline offset %0d) holds TIME_TAGS %0d, expected %0d",
                             latch[j], offset[j], env.snapshot_values[base][CNT_TIME_TAGS],
                             tags_between(cleared_at, latch[j])));
        end
      end

      // the tag due in the clock of the clear, and the latch, count after it
      if (time_tags_after != 1) begin
        env.fail($sformatf("TIME_TAGS reads %0d after a clear in the clock of a deadline, expected 1",
                           time_tags_after));
      end
      if (snapshots_after != 1) begin
        env.fail($sformatf("SNAPSHOTS reads %0d after SNAPSHOT and CNT_CLEAR in one write, expected 1",
                           snapshots_after));
      end
    endtask

    // =========================================================================
    // Drained stream
    // =========================================================================
    // Polls STATUS back to back from the clock after the RUN fall until IDLE reads set,
    // then for a watch span, and fails on any export beat or list-mode word of the
    // stream after the read that returned IDLE.
    task poll_drain(string label, longint unsigned fall, int bound, int watch);
      bit [31:0] status;
      longint unsigned idle_now;
      bit idle_seen;
      int exp_first;
      int lm_first;
      int late_beats;
      int late_words;
      exp_first = env.exp.beats.size();
      lm_first  = env.lm.words.size();
      idle_seen = 0;
      while (coarse_diff(vif.now, fall + bound) < 0) begin
        env.apb.read(REG_STATUS, status);
        if (status[STATUS_IDLE]) begin
          idle_seen = 1;
          idle_now  = env.apb.last_now;
          break;
        end
      end
      if (!idle_seen) begin
        env.fail($sformatf("%s: STATUS.IDLE not set within %0d clocks of the RUN fall, STATUS 0x%08h",
                           label, bound, status));
        return;
      end
      $display("%s: RUN fell at 0x%011h, STATUS.IDLE read set at 0x%011h (%0d clocks later)", label,
               fall, idle_now, coarse_diff(idle_now, fall));
      while (coarse_diff(vif.now, idle_now + watch) < 0) env.apb.read(REG_STATUS, status);

      late_beats = 0;
      for (int i = exp_first; i < env.exp.beats.size(); i++) begin
        if (coarse_diff(env.exp.nows[i], idle_now) <= 0) continue;
        if (late_beats == 0) begin
          env.fail($sformatf("%s: export beat 0x%032h at 0x%011h, %0d clocks after STATUS.IDLE read set",
                             label, env.exp.beats[i], env.exp.nows[i],
                             coarse_diff(env.exp.nows[i], idle_now)));
        end
        late_beats++;
      end
      late_words = 0;
      for (int i = lm_first; i < env.lm.words.size(); i++) begin
        if (coarse_diff(env.lm.nows[i], idle_now) <= 0) continue;
        if (late_words == 0) begin
          env.fail($sformatf("%s: list-mode word 0x%016h at 0x%011h, %0d clocks after STATUS.IDLE read set",
                             label, env.lm.words[i], env.lm.nows[i],
                             coarse_diff(env.lm.nows[i], idle_now)));
        end
        late_words++;
      end
      $display("%s: %0d export beats and %0d list-mode words after STATUS.IDLE read set", label,
               late_beats, late_words);
    endtask

    function int drain_bound();
      return env.mcfg.sort_latency + DRAIN_SPAN + 4 * env.mcfg.wm_interval + DRAIN_MARGIN;
    endfunction

    // Import 0 sends only watermarks, lag periods behind the local frontier, and stops
    // ten clocks before RUN falls with TAG_EN kept.
    task test_idle_drain_merge();
      int latency;
      int wm_interval;
      int tag_interval;
      int lag;
      int taken;
      longint unsigned preset;
      imports(1, 8'h01);
      env.bring_up();
      env.imp[0].hold_external = 1;
      for (int round = 0; round < DRAIN_ROUNDS; round++) begin
        latency      = int'($urandom_range(150, 400));
        wm_interval  = int'($urandom_range(16, 64));
        tag_interval = int'($urandom_range(60, 200));
        lag          = int'($urandom_range(300, 1500));
        preset       = (longint'($urandom_range(1, 4095)) << 28) | longint'($urandom);
        preset      &= COARSE_MASK;
        $display("idle_drain_merge round %0d: SORT_LATENCY %0d, WM_INTERVAL %0d, TAG_INTERVAL %0d, lag %0d, preset 0x%011h",
                 round, latency, wm_interval, tag_interval, lag, preset);
        preset_time(preset);
        env.reg_write(REG_SORT_LATENCY, 32'(latency));
        env.reg_write(REG_WM_INTERVAL, 32'(wm_interval));
        env.reg_write(REG_STALE_LIMIT, 32'(MERGE_STALE_LIMIT));
        env.reg_write(REG_TAG_INTERVAL, 32'(tag_interval));
        env.ctrl_extra = 32'(1) << CTRL_TAG_EN;
        env.set_run(1);
        import_watermarks(MERGE_RUN_CLOCKS / MERGE_WM_EVERY, MERGE_WM_EVERY, latency + lag, taken);
        repeat (STOP_DELAY) @(posedge vif.clk);
        env.set_run(0);
        poll_drain($sformatf("idle_drain_merge round %0d", round), env.apb.last_now, drain_bound(),
                   drain_bound());
        env.ctrl_extra = '0;
        env.set_run(0);
      end
      env.imp[0].hold_external = 0;
    endtask

    // Local singles only. RUN falls a few clocks after a marker single, placed well after
    // the traffic, has left on the export.
    task test_idle_drain_sorter();
      int wm_interval;
      int stop_delay;
      int exp_first;
      bit marker_out;
      longint unsigned marker;
      imports(0, 8'h00);
      env.bring_up();
      for (int round = 0; round < DRAIN_ROUNDS; round++) begin
        wm_interval = int'($urandom_range(64, 256));
        stop_delay  = int'($urandom_range(1, 12));
        $display("idle_drain_sorter round %0d: WM_INTERVAL %0d, RUN falls %0d clocks after the marker",
                 round, wm_interval, stop_delay);
        env.reg_write(REG_WM_INTERVAL, 32'(wm_interval));
        env.set_run(1);
        env.run_traffic(int'(15 * CLOCKS_PER_US));
        marker = vif.now + MARKER_LEAD;
        photon(round % NUM_BLOCKS, 100 + round, 511.0, marker, 2048);

        // the marker's export beat, then the fall
        exp_first  = env.exp.beats.size();
        marker_out = 0;
        while (!marker_out &&
               coarse_diff(vif.now, marker + env.mcfg.sort_latency + DRAIN_MARGIN) < 0) begin
          @(posedge vif.clk);
          for (int i = exp_first; i < env.exp.beats.size(); i++) begin
            if (env.exp.beats[i][LINK_TYPE_LSB+:2] == LINK_SINGLE &&
                time_diff(env.exp.beats[i][TIME_W-1:0],
                          ((marker - MARKER_SLACK) << FRAC_W) & TIME_MASK) >= 0) begin
              marker_out = 1;
            end
          end
          exp_first = env.exp.beats.size();
        end
        if (!marker_out) begin
          env.fail($sformatf("idle_drain_sorter round %0d: marker single at 0x%011h not exported",
                             round, marker));
          return;
        end
        repeat (stop_delay) @(posedge vif.clk);
        env.set_run(0);
        poll_drain($sformatf("idle_drain_sorter round %0d", round), env.apb.last_now, drain_bound(),
                   drain_bound());
      end
    endtask
