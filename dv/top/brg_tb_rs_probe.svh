// =============================================================================
// brg_tb_rs_probe.svh : singles-rate randoms tests at the block's edges
// =============================================================================

    // ---- singles-rate randoms: edges at the ports --------------------------------
    task rs_probe_tests(string name, output bit known);
      known = 1;
      case (name)
        "rsp_walk_corners":   test_rsp_walk_corners();
        "rsp_one_sided":      test_rsp_one_sided();
        "rsp_enable_order":   test_rsp_enable_order();
        "rsp_wait_latch":     test_rsp_wait_latch();
        "rsp_rise_writes":    test_rsp_rise_writes();
        "rsp_log2_clamp":     test_rsp_log2_clamp();
        "rsp_stall_walk":     test_rsp_stall_walk();
        "rsp_deadline_walk":  test_rsp_deadline_walk();
        "rsp_fan_sectors":    test_rsp_fan_sectors();
        "rsp_continue_latch": test_rsp_continue_latch();
        default: known = 0;
      endcase
    endtask

    // =========================================================================
    // Helpers
    // =========================================================================
    localparam int RSP_GAP    = 300;
    localparam int RSP_LEAD   = 8000;
    localparam int RSP_STALL  = 30000;
    localparam int RSP_RESUME = 300;

    // A link delay below SORT_LATENCY keeps import times ahead of the merge output, so
    // no import beat after a second rise in a time base is older than it and dropped.
    localparam int RSP_LINK_DELAY = 300;

    function int rsp_clamp(int log2);
      if (log2 < LT_LOG2_MIN) return LT_LOG2_MIN;
      if (log2 > LT_LOG2_MAX) return LT_LOG2_MAX;
      return log2;
    endfunction

    // LT_LOG2 and WINDOW in the two accesses just before the CTRL write that raises RUN
    task rsp_open(int window, bit randoms, int log2 = LT_LOG2_SHORT);
      rc_measure_t ms;
      env.reg_write(REG_LT_LOG2, 32'(log2));
      env.reg_write(REG_WINDOW, 32'(window));
      env.ctrl_extra[CTRL_LT_EN] = 1'b1;
      env.ctrl_extra[CTRL_RS_EN] = randoms;
      rc_run(1);
      ms.open_now  = rc_edge_now;
      ms.close_now = 0;
      ms.closed    = 0;
      ms.log2      = rsp_clamp(log2);
      ms.window    = window;
      ms.randoms   = randoms;
      rc_measures.push_back(ms);
    endtask

    // CTRL rewritten with RUN held set
    task rsp_ctrl(bit lt_enable, bit rs_enable);
      env.ctrl_extra[CTRL_LT_EN] = lt_enable;
      env.ctrl_extra[CTRL_RS_EN] = rs_enable;
      env.reg_write(REG_CTRL, env.ctrl_value(1));
    endtask

    // a RUN fall with no measurement of the test open
    task rsp_fall();
      repeat (LT_QUIET) @(posedge vif.clk);
      rc_run(0);
    endtask

    function void rsp_local(int block, int crystal, longint unsigned coarse);
      photon(block, crystal, 511.0, coarse & COARSE_MASK, $urandom_range(0, 4095));
    endfunction

    // an import single of any sector, whatever the import's own
    function void rsp_remote(int imp, int sector, int block, int crystal, longint unsigned coarse);
      remote_t r;
      r.ts      = ((coarse << FRAC_W) + longint'($urandom_range(0, 4095))) & TIME_MASK;
      r.crystal = (sector << 11) | (block << 8) | crystal;
      r.energy  = 505 * 32;
      r.layer   = 0;
      env.scanner.remote_q[imp].push_back(r);
    endfunction

    function int rsp_key(bit [63:0] w);
      return 64 * int'(w[RS_BLOCK_LSB+:3]) + 8 * int'(w[RS_IMPORT_LSB+:3]) + int'(w[RS_REMOTE_LSB+:3]);
    endfunction

    // the record's estimate words against a list of (b, j, k) keys in walk order
    function void rsp_expect_keys(int r, int keys[$], string label);
      bit [63:0] w;
      if (rc_records[r].estimates != keys.size()) begin
        env.fail($sformatf("%s: %0d estimate words, %0d expected", label, rc_records[r].estimates,
                           keys.size()));
        return;
      end
      foreach (keys[i]) begin
        w = rc_estimates[rc_records[r].first_estimate + i];
        if (rsp_key(w) != keys[i]) begin
          env.fail($sformatf("%s: word %0d is %016h (b %0d, j %0d, k %0d), b %0d, j %0d, k %0d expected",
                             label, i, w, w[RS_BLOCK_LSB+:3], w[RS_IMPORT_LSB+:3],
                             w[RS_REMOTE_LSB+:3], keys[i] / 64, (keys[i] / 8) % 8, keys[i] % 8));
        end
      end
    endfunction

    // header fields and randoms trailer of one record
    function void rsp_expect_record(int r, int log2, int window, bit randoms, string label);
      if (r < 0) return;
      if (rc_records[r].log2 != log2 || rc_records[r].window != window) begin
        env.fail($sformatf("%s: header carries LT_LOG2 %0d and W %0d, %0d and %0d expected", label,
                           rc_records[r].log2, rc_records[r].window, log2, window));
      end
      if (!rc_records[r].has_trailer) env.fail($sformatf("%s: no frame trailer", label));
      if (randoms && !rc_records[r].has_rs_trailer) env.fail($sformatf("%s: no randoms trailer", label));
      if (!randoms && (rc_records[r].has_rs_trailer || rc_records[r].estimates > 0)) begin
        env.fail($sformatf("%s: randoms words in a measurement without RS_EN", label));
      end
    endfunction

    function void rsp_expect_compared(int minimum, string label);
      if (rc_matched < minimum) begin
        env.fail($sformatf("%s: %0d estimate words compared with the port-level counts, %0d wanted",
                           label, rc_matched, minimum));
      end
    endfunction

    // =========================================================================
    // Tests
    // =========================================================================

    // ---- walk order at its corners ----------------------------------------------

    // W = 1 on eight imports. The opening frame holds only N_7 and M_77, one single each,
    // at local index 0x7FF and remote crystal 255, so P = 2 and the one word carries
    // m = 0x80000000 and e = -48. The stopped frame holds N and M only at b, j and k of
    // 0 and 7, which gives eight words.
    task test_rsp_walk_corners();
      localparam longint unsigned EDGE = 5 * LT_SHORT;
      int        r;
      int        keys[$];
      bit [63:0] w;
      knobs.window         = 1;
      knobs.delayed_enable = 0;
      rc_bring_up(LT_LOG2_SHORT, NUM_IMPORTS, 8'hff);
      lt_preset(EDGE - RSP_LEAD);
      rsp_open(1, 1);

      // opening frame
      rsp_local(7, 255, EDGE - 4000);
      rsp_remote(7, env.scanner.sector_of(7), 7, 255, EDGE - 3700);

      // stopped frame
      rsp_local(0, 0, EDGE + 1000);
      rsp_local(7, 255, EDGE + 1300);
      rsp_local(7, 128, EDGE + 1600);
      rsp_remote(0, env.scanner.sector_of(0), 0, 0, EDGE + 1150);
      for (int i = 0; i < 3; i++) begin
        rsp_remote(0, env.scanner.sector_of(0), 7, 255 - i, EDGE + 1450 + RSP_GAP * i);
      end
      for (int i = 0; i < 2; i++) begin
        rsp_remote(7, env.scanner.sector_of(7), 0, i, EDGE + 2350 + RSP_GAP * i);
      end
      for (int i = 0; i < 5; i++) begin
        rsp_remote(7, env.scanner.sector_of(7), 7, 255 - i, EDGE + 3050 + RSP_GAP * i);
      end
      lt_wait_until(EDGE + 6000);
      rc_stop();
      rc_finish("walk corners");

      r = rc_record_of(0, EDGE - LT_SHORT);
      rsp_expect_record(r, LT_LOG2_SHORT, 1, 1, "walk corners, opening frame");
      if (r >= 0) begin
        keys = '{64 * 7 + 8 * 7 + 7};
        rsp_expect_keys(r, keys, "walk corners, opening frame");
        if (rc_records[r].estimates == 1) begin
          w = rc_estimates[rc_records[r].first_estimate];
          if (w[RS_MANT_W-1:0] != 32'h8000_0000 || $signed(w[RS_EXP_LSB+:RS_EXP_W]) != -48) begin
            env.fail($sformatf("walk corners: N 1, M 1, W 1 gave %016h, m 0x80000000 and e -48 expected", w));
          end
        end
      end
      r = rc_record_of(0, EDGE);
      rsp_expect_record(r, LT_LOG2_SHORT, 1, 1, "walk corners, stopped frame");
      if (r >= 0) begin
        keys.delete();
        for (int b = 0; b < 2; b++) begin
          for (int j = 0; j < 2; j++) begin
            for (int k = 0; k < 2; k++) keys.push_back(64 * 7 * b + 8 * 7 * j + 7 * k);
          end
        end
        rsp_expect_keys(r, keys, "walk corners, stopped frame");
        if (!rc_all_sure[r]) env.fail("stimulus: a corner single lies near the record's edges");
      end
      rsp_expect_compared(9, "walk corners");
    endtask

    // ---- one-sided counts --------------------------------------------------------------

    // Run 1 has local singles only in its opening frame (even) and import singles only in
    // its stopped frame (odd). Run 2, later in that odd frame, has local singles only, and
    // run 3, in a later even frame, import singles only. Counts of one side that a sweep
    // left behind show as estimate words in run 2 or 3. Run 4 has no single at all.
    task test_rsp_one_sided();
      localparam longint unsigned EDGE  = 9 * LT_SHORT;
      localparam longint unsigned LATER = 12 * LT_SHORT;
      int       r;
      lt_seen_t groups[$];
      knobs.delayed_enable = 0;
      knobs.link_delay     = RSP_LINK_DELAY;
      rc_bring_up(LT_LOG2_SHORT, 2, 8'h03);
      lt_preset(EDGE - RSP_LEAD);
      rsp_open(4, 1);
      for (int b = 0; b < NUM_BLOCKS; b++) rc_local(b, EDGE - 4000 + RSP_GAP * b);
      for (int n = 0; n < 16; n++) rc_remote(n % 2, n % NUM_BLOCKS, EDGE + 1000 + 150 * n);
      lt_wait_until(EDGE + 5000);
      rc_stop();
      lt_idle();

      rsp_open(4, 1);
      for (int b = 0; b < NUM_BLOCKS; b++) rc_local(b, vif.now + 1000 + RSP_GAP * b);
      lt_wait_until(vif.now + 4000);
      rc_stop();
      lt_idle();

      lt_preset(LATER + 1000);
      rsp_open(4, 1);
      for (int n = 0; n < 16; n++) rc_remote(n % 2, n % NUM_BLOCKS, LATER + 3000 + 150 * n);
      lt_wait_until(LATER + 7000);
      rc_stop();
      lt_idle();

      rsp_open(4, 1);
      rc_stop();
      rc_finish("one-sided counts");

      for (int m = 0; m < 4; m++) begin
        longint unsigned start;
        start = (m == 0) ? EDGE - LT_SHORT : (m < 2) ? EDGE : LATER;
        r = rc_record_of(m, start);
        rsp_expect_record(r, LT_LOG2_SHORT, 4, 1, $sformatf("one-sided, run %0d", m + 1));
        if (r >= 0 && rc_records[r].estimates != 0) begin
          env.fail($sformatf("one-sided, run %0d: %0d estimate words with one side of the counts zero",
                             m + 1, rc_records[r].estimates));
        end
      end
      r = rc_record_of(0, EDGE);
      if (r >= 0 && rc_records[r].estimates != 0) begin
        env.fail("one-sided, run 1: estimate words in the stopped frame");
      end

      // the empty record: header, eight dead words, randoms trailer and trailer
      env.live_groups(groups);
      if (groups.size() == 0) return;
      $display("one-sided: the last record has %0d words", groups[$].words.size());
      if (groups[$].words.size() != 11 || !groups[$].has_randoms_trailer ||
          groups[$].randoms_trailer[RS_WRITTEN_LSB+:RS_WORD_COUNT_W] != 0 ||
          groups[$].randoms_trailer[RS_LOST_LSB+:RS_WORD_COUNT_W] != 0) begin
        env.fail($sformatf("one-sided: a record without singles gave %0d words, 11 expected with a randoms trailer of zero counts",
                           groups[$].words.size()));
      end
    endtask

    // ---- RS_EN against LT_EN ------------------------------------------------------------

    // Run 1 rises with RS_EN set and LT_EN clear and sets LT_EN while RUN is set: nothing
    // is measured. Run 2 rises with both set and clears both while RUN is set: it counts
    // randoms to its end. Run 3 rises with RS_EN alone in the frame of run 2's stop and
    // adds no record.
    task test_rsp_enable_order();
      localparam longint unsigned FRAME = 3 * LT_SHORT;
      bit [31:0] lt_drop;
      int        frame_marks;
      int        r;
      knobs.link_delay = RSP_LINK_DELAY;
      rc_bring_up(LT_LOG2_SHORT, 1, 8'h01);
      lt_preset(FRAME + 1000);
      env.reg_write(REG_WINDOW, 7);
      env.ctrl_extra[CTRL_LT_EN] = 1'b0;
      env.ctrl_extra[CTRL_RS_EN] = 1'b1;
      rc_run(1);
      rc_traffic(12000, RSP_GAP, 8'hff, 0);
      rsp_ctrl(1, 1);
      rc_traffic(8000, RSP_GAP, 8'hff, 0);
      rsp_fall();
      lt_idle();
      env.apb.read_counter(CNT_LT_DROP, lt_drop);
      frame_marks = 0;
      foreach (env.lm.words[i]) begin
        if (env.lm.words[i][63:62] == LM_TAG &&
            env.lm.words[i][61:58] inside {TAG_FRAME, TAG_RANDOMS}) begin
          frame_marks++;
        end
      end
      $display("enable order: run 1 gave %0d frame marks and randoms words, LT_DROP %0d", frame_marks, lt_drop);
      if (frame_marks != 0) env.fail("enable order: run 1 without LT_EN at its rise wrote live-time words");
      if (lt_drop != 0) env.fail("enable order: run 1 without LT_EN counted local singles in LT_DROP");

      rsp_open(7, 1);
      rc_traffic(10000, RSP_GAP, 8'hff, 0);
      rsp_ctrl(0, 0);
      rc_traffic(10000, RSP_GAP, 8'hff, 0);
      rc_stop();
      lt_idle();

      env.ctrl_extra[CTRL_LT_EN] = 1'b0;
      env.ctrl_extra[CTRL_RS_EN] = 1'b1;
      rc_run(1);
      rc_traffic(8000, RSP_GAP, 8'hff, 0);
      rsp_fall();
      rc_finish("enable order");

      if (rc_records.size() != 1) begin
        env.fail($sformatf("enable order: %0d records, only run 2's expected", rc_records.size()));
      end
      r = rc_record_of(0, FRAME);
      rsp_expect_record(r, LT_LOG2_SHORT, 7, 1, "enable order, run 2");
      if (r >= 0 && rc_records[r].estimates == 0) env.fail("enable order: run 2 wrote no estimate word");
      rsp_expect_compared(1, "enable order");
    endtask

    // ---- settings taken at a rise that waits ----------------------------------------

    // RUN rises while run 1's stopped frame is swept, with W = 3, LT_LOG2 18 and RS_EN.
    // While the opening waits, WINDOW, LT_LOG2 and CTRL (LT_EN and RS_EN clear) are
    // written. The measurement must open with the settings of the rise. The singles sit
    // on a grid that forms no pair, because the comparators take WINDOW at once.
    task test_rsp_wait_latch();
      localparam longint unsigned FRAME = 3 * LT_SHORT;
      int              seen;
      int              header;
      int              trailer;
      longint unsigned opened;
      longint unsigned written;
      int              r;
      knobs.window         = 3;
      knobs.link_delay     = RSP_LINK_DELAY;
      knobs.delayed_enable = 0;
      rc_bring_up(LT_LOG2_SHORT, 2, 8'h03);
      lt_preset(FRAME + 1000);
      rc_start();
      rc_grid(300, 8'h0f, 0);
      rc_stop();

      // the rise follows the stopped frame's header at the port
      seen    = env.lm.words.size();
      header  = -1;
      trailer = -1;
      while (header < 0) begin
        @(posedge vif.clk);
        for (; seen < env.lm.words.size(); seen++) begin
          if (env.lm.words[seen][63:62] == LM_TAG && env.lm.words[seen][61:58] == TAG_FRAME &&
              !env.lm.words[seen][LT_TRAILER_BIT]) begin
            header = seen;
          end
        end
      end
      rc_start();
      env.reg_write(REG_WINDOW, 14);
      env.reg_write(REG_LT_LOG2, 20);
      rsp_ctrl(0, 0);
      written = env.apb.last_now;

      while (trailer < 0) begin
        @(posedge vif.clk);
        for (; seen < env.lm.words.size(); seen++) begin
          if (env.lm.words[seen][63:62] == LM_TAG && env.lm.words[seen][61:58] == TAG_FRAME &&
              env.lm.words[seen][LT_TRAILER_BIT]) begin
            trailer = seen;
          end
        end
      end
      opened = env.lm.nows[trailer];
      $display("wait latch: RUN rose at 0x%011h, settings written by 0x%011h, the stopped frame's trailer left at 0x%011h",
               rc_measures[1].open_now, written, opened);
      if (coarse_diff(opened, written) <= 0) env.fail("stimulus: the sweep had ended before the writes");
      rc_measures[1].open_now = opened;
      lt_wait_until(opened + RC_OPEN_LEAD);
      rc_grid(150, 8'hc0, 1);
      rc_stop();
      rc_finish("wait latch");

      r = rc_record_of(1, FRAME);
      rsp_expect_record(r, LT_LOG2_SHORT, 3, 1, "wait latch, run 2");
      if (r >= 0 && rc_records[r].estimates == 0) env.fail("wait latch: run 2 wrote no estimate word");
      rc_expect_sources(1, 8'hc0, 8'h02, "wait latch, run 2");
      rsp_expect_compared(8, "wait latch");
    endtask

    // ---- writes next to the rise -------------------------------------------------------

    // Three runs in one frame, each with WINDOW and CTRL written in the accesses next to
    // the rise. Run 1 takes W = 13 written just before and keeps it against a write of 2
    // just after. Run 2 rises with RS_EN clear and sets it in the next access: no
    // randoms. Run 3 rises with RS_EN set and W = 9, and clears RS_EN and writes 16 in
    // the next two. Each run has blocks and an import of its own, so counts that survive
    // a run show in b or j of the next.
    task test_rsp_rise_writes();
      localparam longint unsigned FRAME = 3 * LT_SHORT;
      int r;
      knobs.delayed_enable = 0;
      knobs.link_delay     = RSP_LINK_DELAY;
      rc_bring_up(LT_LOG2_SHORT, 3, 8'h07);
      lt_preset(FRAME + 1000);

      rsp_open(13, 1);
      env.reg_write(REG_WINDOW, 2);
      rc_grid(40, 8'h07, 0);
      rc_stop();
      lt_idle();

      rsp_open(2, 0);
      rsp_ctrl(1, 1);
      env.reg_write(REG_WINDOW, 9);
      rc_grid(40, 8'h18, 1);
      rc_stop();
      lt_idle();

      rsp_open(9, 1);
      rsp_ctrl(1, 0);
      env.reg_write(REG_WINDOW, 16);
      rc_grid(40, 8'he0, 2);
      rc_stop();
      rc_finish("rise writes");

      r = rc_record_of(0, FRAME);
      rsp_expect_record(r, LT_LOG2_SHORT, 13, 1, "rise writes, run 1");
      r = rc_record_of(1, FRAME);
      rsp_expect_record(r, LT_LOG2_SHORT, 2, 0, "rise writes, run 2");
      r = rc_record_of(2, FRAME);
      rsp_expect_record(r, LT_LOG2_SHORT, 9, 1, "rise writes, run 3");
      rc_expect_sources(0, 8'h07, 8'h01, "rise writes, run 1");
      rc_expect_sources(2, 8'he0, 8'h04, "rise writes, run 3");
      rsp_expect_compared(2 * 3 * NUM_BLOCKS / 2, "rise writes");
    endtask

    // ---- LT_LOG2 clamped, back to back ---------------------------------------------------

    // Run 1 rises with LT_LOG2 written 31 (used as 30) and W = 16 across a boundary of
    // 2^30 periods. LT_LOG2 17 (used as 18) and WINDOW 1 are written while it runs and
    // are taken by run 2, which crosses a later boundary of 2^18 periods. The time base
    // only moves forward, since the export check takes the singles in time order.
    task rsp_clamp_singles(longint unsigned boundary);
      rc_local(1, boundary - 5000);
      rc_local(2, boundary - 4400);
      rc_local(1, boundary - 3800);
      rc_remote(0, 3, boundary - 4700);
      rc_remote(1, 6, boundary - 4100);
      rc_remote(0, 3, boundary - 3500);
      rc_local(2, boundary + 2000);
      rc_local(7, boundary + 2600);
      rc_remote(1, 0, boundary + 2300);
      rc_remote(0, 7, boundary + 2900);
    endtask

    task test_rsp_log2_clamp();
      localparam longint unsigned WIDE_FRAME = 64'd1 << LT_LOG2_MAX;
      localparam longint unsigned WIDE_EDGE  = 3 * WIDE_FRAME;
      localparam longint unsigned EDGE       = WIDE_EDGE + 4 * LT_SHORT;
      int r;
      knobs.delayed_enable = 0;
      rc_bring_up(LT_LOG2_SHORT, 2, 8'h03);
      lt_preset(WIDE_EDGE - RSP_LEAD);
      rsp_open(16, 1, 31);
      rsp_clamp_singles(WIDE_EDGE);
      env.reg_write(REG_LT_LOG2, 17);
      env.reg_write(REG_WINDOW, 1);
      lt_wait_until(WIDE_EDGE + 6000);
      rc_stop();
      lt_idle();

      lt_preset(EDGE - RSP_LEAD);
      rc_start();
      rsp_clamp_singles(EDGE);
      lt_wait_until(EDGE + 6000);
      rc_stop();
      rc_finish("LT_LOG2 clamped");

      if (rc_measures[1].log2 != LT_LOG2_MIN || rc_measures[1].window != 1) begin
        env.fail($sformatf("stimulus: run 2 rose with LT_LOG2 %0d and WINDOW %0d", rc_measures[1].log2,
                           rc_measures[1].window));
      end
      r = rc_record_of(0, WIDE_EDGE - WIDE_FRAME);
      rsp_expect_record(r, LT_LOG2_MAX, 16, 1, "LT_LOG2 31, opening frame");
      r = rc_record_of(0, WIDE_EDGE);
      rsp_expect_record(r, LT_LOG2_MAX, 16, 1, "LT_LOG2 31, stopped frame");
      r = rc_record_of(1, EDGE - LT_SHORT);
      rsp_expect_record(r, LT_LOG2_MIN, 1, 1, "LT_LOG2 17, opening frame");
      r = rc_record_of(1, EDGE);
      rsp_expect_record(r, LT_LOG2_MIN, 1, 1, "LT_LOG2 17, stopped frame");
      rsp_expect_compared(16, "LT_LOG2 clamped");
    endtask

    // ---- consumer stalled through a full walk ------------------------------------------

    // Every N_b and M_jk is non-zero, so the stopped frame gives all 512 estimate words.
    // The consumer stalls from before the fall for RSP_STALL clocks and then takes one
    // word in ten for as long again, well before the sweep's deadline. No word may be
    // lost, and the randoms trailer must count 512 written.
    task test_rsp_stall_walk();
      localparam longint unsigned BASE = 4 * LT_SHORT;
      int              r;
      bit [31:0]       drops;
      knobs.delayed_enable = 0;
      rc_bring_up(LT_LOG2_SHORT, NUM_IMPORTS, 8'hff);
      lt_preset(BASE + 1000);
      rc_start();
      rsp_full_walk(BASE + 3000);
      repeat (LT_QUIET) @(posedge vif.clk);
      env.lm.ready_percent = 0;
      rc_stop(0);
      repeat (RSP_STALL) @(posedge vif.clk);
      env.lm.ready_percent = 10;
      repeat (RSP_STALL) @(posedge vif.clk);
      env.lm.ready_percent = 100;
      rc_finish("stalled walk");

      env.apb.read_counter(CNT_LM_DROP_LIVE, drops);
      if (drops != 0) env.fail($sformatf("stalled walk: LM_DROP_LIVE %0d before any deadline", drops));
      r = rc_record_of(0, BASE);
      rsp_expect_record(r, LT_LOG2_SHORT, knobs.window, 1, "stalled walk");
      if (r < 0 || !rc_records[r].has_rs_trailer) return;
      $display("stalled walk: %0d estimate words, randoms trailer written %0d lost %0d",
               rc_records[r].estimates, rc_records[r].rs_trailer[RS_WRITTEN_LSB+:RS_WORD_COUNT_W],
               rc_records[r].rs_trailer[RS_LOST_LSB+:RS_WORD_COUNT_W]);
      if (rc_records[r].estimates != RS_WORDS_MAX ||
          rc_records[r].rs_trailer[RS_WRITTEN_LSB+:RS_WORD_COUNT_W] != RS_WORDS_MAX ||
          rc_records[r].rs_trailer[RS_LOST_LSB+:RS_WORD_COUNT_W] != 0) begin
        env.fail("stalled walk: the full walk did not arrive whole");
      end
      if (!rc_all_sure[r]) env.fail("stimulus: singles near the record's edges");
      rsp_expect_compared(RS_WORDS_MAX, "stalled walk");
    endtask

    // ---- full walk held past its deadline ------------------------------------------------

    // The full walk of 512 estimate words is swept into a stalled consumer, which returns
    // RSP_RESUME clocks after the deadline. Most words are then lost, so the lost field
    // of the randoms trailer needs its upper bits, and written and lost add up to 512.
    task rsp_full_walk(longint unsigned t0);
      for (int n = 0; n < 2 * NUM_BLOCKS; n++) rc_local(n % NUM_BLOCKS, t0 + 200 * n);
      for (int j = 0; j < NUM_IMPORTS; j++) begin
        for (int n = 0; n < 2 * NUM_BLOCKS; n++) rc_remote(j, (n + j) % NUM_BLOCKS, t0 + 100 + 200 * n);
      end
      lt_wait_until(t0 + 200 * 2 * NUM_BLOCKS + 2000);
    endtask

    task test_rsp_deadline_walk();
      localparam longint unsigned BASE = 4 * LT_SHORT;
      longint unsigned deadline;
      bit [31:0]       drops;
      int              r;
      int              written;
      int              lost;
      int              pair_lost;
      int              missing;
      knobs.delayed_enable = 0;
      rc_bring_up(LT_LOG2_SHORT, NUM_IMPORTS, 8'hff);
      env.lm_drops = 1;
      deadline = BASE + 2 * LT_SHORT - LT_DEADLINE_MARGIN;
      lt_preset(BASE + 1000);
      rc_start();
      rsp_full_walk(BASE + 3000);
      repeat (LT_QUIET) @(posedge vif.clk);
      env.lm.ready_percent = 0;
      rc_stop(0);

      // nothing dropped before the deadline
      lt_wait_until(deadline - 400);
      env.apb.read_counter(CNT_LM_DROP_LIVE, drops);
      if (drops != 0) env.fail($sformatf("deadline walk: LM_DROP_LIVE %0d before the deadline", drops));
      lt_wait_until(deadline + RSP_RESUME);
      env.lm.ready_percent = 100;
      env.allow_losses = 1;
      rc_finish("deadline walk", 1);
      lt_report_drop_tags(deadline);

      r = rc_record_of(0, BASE);
      if (r < 0) return;
      if (!rc_records[r].has_trailer || !rc_records[r].has_rs_trailer) begin
        env.fail("deadline walk: the trailers of the frame swept past its deadline were not seen");
        return;
      end
      written   = int'(rc_records[r].rs_trailer[RS_WRITTEN_LSB+:RS_WORD_COUNT_W]);
      lost      = int'(rc_records[r].rs_trailer[RS_LOST_LSB+:RS_WORD_COUNT_W]);
      pair_lost = int'(rc_records[r].trailer[LT_LOST_LSB+:11]);
      missing   = NUM_BLOCKS;
      foreach (env.lm.words[i]) begin
        if (env.lm.words[i][63:62] == LM_TAG && env.lm.words[i][61:58] == TAG_DEAD) missing--;
      end
      $display("deadline walk: randoms trailer written %0d lost %0d, %0d estimate words seen, %0d pair words lost, %0d dead words missing, LM_DROP_LIVE %0d",
               written, lost, rc_records[r].estimates, pair_lost, missing, env.counters[CNT_LM_DROP_LIVE]);
      if (!rc_all_sure[r]) env.fail("stimulus: singles near the record's edges");
      if (lost < 256) begin
        env.fail($sformatf("stimulus: %0d estimate words lost, the upper bits of the field not reached", lost));
      end
      if (written + lost != RS_WORDS_MAX) begin
        env.fail($sformatf("deadline walk: written %0d and lost %0d, %0d expected in all", written, lost,
                           RS_WORDS_MAX));
      end
      if (int'(env.counters[CNT_LM_DROP_LIVE]) != lost + pair_lost + missing) begin
        env.fail($sformatf("deadline walk: LM_DROP_LIVE %0d, trailers give %0d estimate and %0d pair words lost, %0d dead words missing",
                           env.counters[CNT_LM_DROP_LIVE], lost, pair_lost, missing));
      end
    endtask

    // ---- FAN offsets that wrap ------------------------------------------------------------

    // SECTOR_ID 13, and each import sends singles of eight sectors, one remote block per
    // sector, whatever the import's own sector. FAN accepts offsets 0, 3, 5, 14 and 15,
    // four of which need the subtraction to wrap.
    localparam bit [15:0] RSP_FAN = 16'hc029;

    task test_rsp_fan_sectors();
      localparam longint unsigned FRAME = 3 * LT_SHORT;
      int              sectors[NUM_BLOCKS] = '{13, 12, 1, 2, 0, 11, 7, 14};
      longint unsigned t0;
      bit [63:0]       w;
      int              offset;
      int              r;
      knobs.sector_id      = 13;
      knobs.delayed_enable = 0;
      rc_bring_up(LT_LOG2_SHORT, 4, 8'h0f, RSP_FAN);
      lt_preset(FRAME + 1000);
      rc_start();
      t0 = FRAME + 3000;
      for (int n = 0; n < NUM_BLOCKS; n++) rc_local(n, t0 + 200 * n);
      for (int j = 0; j < 4; j++) begin
        for (int k = 0; k < NUM_BLOCKS; k++) begin
          rsp_remote(j, sectors[k], k, $urandom_range(0, 255), t0 + 100 + 200 * (8 * j + k));
        end
      end
      lt_wait_until(t0 + 200 * 32 + 1000);
      rc_stop();
      rc_finish("FAN offsets");

      r = rc_record_of(0, FRAME);
      rsp_expect_record(r, LT_LOG2_SHORT, knobs.window, 1, "FAN offsets");
      if (r < 0) return;
      for (int i = 0; i < rc_records[r].estimates; i++) begin
        w      = rc_estimates[rc_records[r].first_estimate + i];
        offset = (sectors[w[RS_REMOTE_LSB+:3]] - 13) & 15;
        if (!RSP_FAN[offset]) begin
          env.fail($sformatf("FAN offsets: word %016h counts remote block %0d, whose sector %0d is at offset %0d",
                             w, w[RS_REMOTE_LSB+:3], sectors[w[RS_REMOTE_LSB+:3]], offset));
        end
      end
      if (rc_records[r].estimates != NUM_BLOCKS * 4 * 5) begin
        env.fail($sformatf("FAN offsets: %0d estimate words, %0d expected", rc_records[r].estimates,
                           NUM_BLOCKS * 4 * 5));
      end
      if (!rc_all_sure[r]) env.fail("stimulus: singles near the record's edges");
      rsp_expect_compared(NUM_BLOCKS * 4 * 5, "FAN offsets");
    endtask

    // ---- settings kept through a continued run -----------------------------------------

    // RUN falls and rises again before the stream drains, so the measurement continues.
    // WINDOW and LT_LOG2 are written just before the fall. The frame that a beat opens
    // after the continuation must still carry W = 6 and LT_LOG2 18. The singles sit on
    // a grid that forms no pair, because the comparators take WINDOW at once.
    task test_rsp_continue_latch();
      localparam longint unsigned EDGE = 6 * LT_SHORT;
      longint unsigned t;
      int              r;
      knobs.window         = 6;
      knobs.link_delay     = RSP_LINK_DELAY;
      knobs.delayed_enable = 0;
      rc_bring_up(LT_LOG2_SHORT, 1, 8'h01);
      lt_preset(EDGE - 40000);
      rc_start();
      rc_grid(60, 8'hff, 0);
      repeat (LT_QUIET) @(posedge vif.clk);
      env.reg_write(REG_WINDOW, 11);
      env.reg_write(REG_LT_LOG2, 19);

      // a local single in the sorter over the fall keeps the measurement open
      t = (vif.now + 300) & COARSE_MASK;
      rc_local(4, t);
      lt_wait_until(t + 100);
      rc_run(0);
      rc_run(1);
      rc_grid(int'(coarse_diff(EDGE + 15000, vif.now)) / 200, 8'hff, 0);
      rc_stop();
      rc_finish("continued run");

      if (rc_records.size() != 2) begin
        env.fail($sformatf("continued run: %0d records, 2 expected", rc_records.size()));
      end
      r = rc_record_of(0, EDGE - LT_SHORT);
      rsp_expect_record(r, LT_LOG2_SHORT, 6, 1, "continued run, first frame");
      if (r >= 0 && rc_records[r].stop) env.fail("continued run: the measurement closed at the quick fall");
      r = rc_record_of(0, EDGE);
      rsp_expect_record(r, LT_LOG2_SHORT, 6, 1, "continued run, frame after the boundary");
      if (r >= 0 && rc_records[r].estimates == 0) env.fail("continued run: no estimate word after the boundary");
      rsp_expect_compared(20, "continued run");
    endtask
