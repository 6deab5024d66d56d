// =============================================================================
// brg_tb_rs_cases.svh : singles-rate randoms tests, review cases and edges
// =============================================================================

    // ---- singles-rate randoms: review cases and edges ----------------------------
    task rs_cases(string name, output bit known);
      known = 1;
      case (name)
        "rs_cut_log18":       test_rs_cut(18);
        "rs_cut_log30":       test_rs_cut(30);
        "rs_window_writes":   test_rs_window_writes();
        "rs_rise_in_sweep":   test_rs_rise_in_sweep();
        "rs_reset_mid_frame": test_rs_reset_mid_frame();
        "rs_random_state":    test_rs_random_state();
        "rs_deadline":        test_rs_deadline();
        "rs_enable_write":    test_rs_enable_write();
        default: known = 0;
      endcase
    endtask

    // =========================================================================
    // Port-level estimator
    // =========================================================================
    // The estimator bins the singles seen at the ports by coarse time, not by the clock
    // in which brg_live took them. The two agree away from the edges of a record. At an
    // opening, import singles accepted after RUN rose can carry times from before it,
    // and after a waited opening the merged stream still brings singles of the wait. At
    // a RUN fall, import singles still in their FIFO are drained and never counted. A
    // single that lies within RC_EDGE periods of a frame boundary or a close, within
    // RC_OPEN_LEAD before an opening, or an import single accepted within RC_CLOSE_LEAD
    // clocks before a fall, therefore leaves its count unsure, and no word that depends
    // on an unsure count is compared.
    localparam int RC_EDGE       = 16;
    localparam int RC_OPEN_LEAD  = 4000;
    localparam int RC_CLOSE_LEAD = 2500;
    localparam int RC_M_BASE     = NUM_BLOCKS;

    // one measurement as the test ran it
    typedef struct {
      longint unsigned open_now;
      longint unsigned close_now;
      bit              closed;
      int              log2;
      int              window;
      bit              randoms;
    } rc_measure_t;

    // an import single accepted with RUN set
    typedef struct {
      int              index;
      longint unsigned coarse;
      longint unsigned taken;
      int              crystal;
    } rc_import_t;

    // one frame record as the list-mode port gave it
    typedef struct {
      int              measure;
      longint unsigned start;
      int              log2;
      int              window;
      bit              open;
      bit              stop;
      int              frame;
      int              pairs;
      int              first_estimate;
      int              estimates;
      bit              has_rs_trailer;
      bit [63:0]       rs_trailer;
      bit              has_trailer;
      bit [63:0]       trailer;
      longint unsigned header_now;
      longint unsigned trailer_now;
    } rc_record_t;

    // N_b at 0 to 7, M_jk at RC_M_BASE + 8j + k
    typedef struct {
      longint count[RS_COUNTS];
      bit     unsure[RS_COUNTS];
    } rc_counts_t;

    rc_measure_t     rc_measures[$];
    rc_import_t      rc_imports[$];
    longint unsigned rc_falls[$];
    rc_record_t      rc_records[$];
    bit [63:0]       rc_estimates[$];
    rc_counts_t      rc_counts[$];
    int              rc_pair_words[$];
    int              rc_expected_words[$];
    bit              rc_all_sure[$];
    bit [15:0]       rc_fan;
    bit              rc_halt;
    longint unsigned rc_edge_now;
    int              rc_matched;
    int              rc_unsure_words;
    int              rc_errors;

    // ---- ports ------------------------------------------------------------------------

    // Reads the import ports in the clock's active region, before the block's registers
    // and the RUN mirror take new values, so each beat gets the RUN that classified it.
    task rc_watch_imports();
      bit [LINK_W-1:0] data;
      rc_import_t      single;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1 || vif.run !== 1'b1) continue;
        for (int i = 0; i < NUM_IMPORTS; i++) begin
          if (vif.s_imp_tvalid[i] !== 1'b1 || vif.s_imp_tready[i] !== 1'b1) continue;
          data = vif.s_imp_tdata[i*LINK_W+:LINK_W];
          if (data[LINK_TYPE_LSB+:2] != LINK_SINGLE) continue;
          single.index   = i;
          single.coarse  = longint'(data[TIME_W-1:FRAC_W]);
          single.taken   = vif.now;
          single.crystal = int'(data[LINK_CRYSTAL_LSB+:CRYSTAL_W]);
          rc_imports.push_back(single);
        end
      end
    endtask

    function void rc_forget();
      rc_measures.delete();
      rc_imports.delete();
      rc_falls.delete();
      rc_records.delete();
      rc_estimates.delete();
      rc_counts.delete();
      rc_pair_words.delete();
    endfunction

    // ---- set-up and RUN ---------------------------------------------------------------

    // LT_LOG2 and FAN after bring-up or reset, with LT_EN and RS_EN in every CTRL write
    task rc_configure(int log2, bit [15:0] fan);
      env.reg_write(REG_LT_LOG2, 32'(log2));
      rc_fan = fan;
      env.reg_write(REG_FAN, 32'(fan));
      env.ctrl_extra[CTRL_LT_EN] = 1'b1;
      env.ctrl_extra[CTRL_RS_EN] = 1'b1;
    endtask

    // directed singles only, keep-first so that no block loses a photon to pile-up
    task rc_bring_up(int log2, int import_count, bit [7:0] owned, bit [15:0] fan = RST_FAN[15:0]);
      imports(import_count, owned);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      knobs.reject_both     = 0;
      env.bring_up();
      rc_configure(log2, fan);
      rc_forget();
      fork
        rc_watch_imports();
      join_none
    endtask

    task rc_run(bit run);
      env.set_run(run);
      rc_edge_now = (env.apb.last_now + 1) & COARSE_MASK;
      if (!run) rc_falls.push_back(rc_edge_now);
    endtask

    // a RUN rise that opens a measurement, with the settings it takes
    task rc_start();
      rc_measure_t ms;
      bit [31:0]   window;
      bit [31:0]   log2;
      env.apb.read(REG_WINDOW, window);
      env.apb.read(REG_LT_LOG2, log2);
      rc_run(1);
      ms.open_now  = rc_edge_now;
      ms.close_now = 0;
      ms.closed    = 0;
      ms.log2      = int'(log2[LT_LOG2_W-1:0]);
      if (ms.log2 < LT_LOG2_MIN) ms.log2 = LT_LOG2_MIN;
      if (ms.log2 > LT_LOG2_MAX) ms.log2 = LT_LOG2_MAX;
      ms.window    = int'(window[4:0]);
      ms.randoms   = env.ctrl_extra[CTRL_LT_EN] && env.ctrl_extra[CTRL_RS_EN];
      rc_measures.push_back(ms);
    endtask

    // the fall that closes the last measurement, after the import partners are through
    task rc_stop(bit quiet = 1);
      if (quiet) repeat (LT_QUIET) @(posedge vif.clk);
      rc_run(0);
      rc_measures[$].close_now = rc_edge_now;
      rc_measures[$].closed    = 1;
    endtask

    // ---- stimulus ---------------------------------------------------------------------

    function void rc_local(int block, longint unsigned coarse);
      photon(block, $urandom_range(0, 255), 511.0, coarse & COARSE_MASK, $urandom_range(0, 4095));
    endfunction

    // an import single of a chosen remote block
    function void rc_remote(int imp, int block, longint unsigned coarse);
      remote_t r;
      r.ts      = ((coarse << FRAC_W) + longint'($urandom_range(0, 4095))) & TIME_MASK;
      r.crystal = (env.scanner.sector_of(imp) << 11) | (block << 8) | int'($urandom_range(0, 255));
      r.energy  = 505 * 32;
      r.layer   = 0;
      env.scanner.remote_q[imp].push_back(r);
    endfunction

    // 511 keV photons in the given blocks, some with a partner on one import
    task rc_traffic(longint clocks, int mean_gap, bit [7:0] blocks, int partner, int percent = 50);
      longint unsigned base;
      longint next;
      longint unsigned t;
      int list[$];
      foreach (blocks[b]) if (blocks[b]) list.push_back(b);
      base = vif.now;
      next = 100;
      while (coarse_diff(vif.now, base) < clocks && !rc_halt) begin
        while (next < coarse_diff(vif.now, base) + 400 && next < clocks) begin
          t = (base + longint'(next)) & COARSE_MASK;
          rc_local(list[$urandom_range(0, list.size() - 1)], t);
          if ($urandom_range(0, 99) < percent) remote(partner, t + 1, $urandom_range(0, 4095), 505.0);
          next += longint'(exp_gap(real'(mean_gap))) + 1;
        end
        repeat (32) @(posedge vif.clk);
      end
    endtask

    // Local singles every 200 periods in turn over the given blocks, each followed 100
    // periods later by an import single, so that no prompt pair forms with any WINDOW.
    task rc_grid(int count, bit [7:0] blocks, int imp);
      longint unsigned from;
      int list[$];
      foreach (blocks[b]) if (blocks[b]) list.push_back(b);
      from = (vif.now + 500) & COARSE_MASK;
      for (int n = 0; n < count; n++) begin
        rc_local(list[n % list.size()], from + 200 * n);
        rc_remote(imp, $urandom_range(0, NUM_BLOCKS - 1), from + 200 * n + 100);
      end
      lt_wait_until(from + 200 * count + 100);
    endtask

    // ---- records at the port ------------------------------------------------------------

    function void rc_scan();
      bit [63:0]  w;
      rc_record_t rec;
      int         r;
      rc_records.delete();
      rc_estimates.delete();
      r = -1;
      foreach (env.lm.words[i]) begin
        w = env.lm.words[i];
        if (w[63:62] != LM_TAG || !(w[61:58] inside {TAG_FRAME, TAG_PAIR, TAG_RANDOMS})) continue;

        // header
        if (w[61:58] == TAG_FRAME && !w[LT_TRAILER_BIT]) begin
          rec = '{default: 0};
          rec.measure        = -1;
          rec.start          = longint'(w[COARSE_W-1:0]);
          rec.log2           = int'(w[LT_LOG2_LSB+:LT_LOG2_W]);
          rec.window         = int'(w[LT_WINDOW_LSB+:LT_WINDOW_W]) + 1;
          rec.open           = w[LT_OPEN_BIT];
          rec.stop           = w[LT_STOP_BIT];
          rec.frame          = int'(w[LT_FRAME_LSB+:LT_FRAME_W]);
          rec.first_estimate = rc_estimates.size();
          rec.header_now     = env.lm.nows[i];
          rc_records.push_back(rec);
          r = rc_records.size() - 1;
          continue;
        end

        if (r < 0 || rc_records[r].has_trailer) begin
          env.fail($sformatf("word %016h outside a frame record", w));
          continue;
        end
        if (int'(w[LT_FRAME_LSB+:LT_FRAME_W]) != rc_records[r].frame) begin
          env.fail($sformatf("word %016h: frame bits differ from the header's %0d", w,
                             rc_records[r].frame));
        end
        case (w[61:58])
          TAG_PAIR: rc_records[r].pairs++;
          TAG_RANDOMS: begin
            if (rc_records[r].has_rs_trailer) begin
              env.fail($sformatf("randoms word %016h after the randoms trailer", w));
            end else if (!w[RS_END_BIT]) begin
              rc_estimates.push_back(w);
              rc_records[r].estimates++;
            end else begin
              rc_records[r].has_rs_trailer = 1;
              rc_records[r].rs_trailer     = w;
            end
          end
          default: begin
            rc_records[r].has_trailer = 1;
            rc_records[r].trailer     = w;
            rc_records[r].trailer_now = env.lm.nows[i];
          end
        endcase
      end
    endfunction

    function longint unsigned rc_frame_end(int r);
      return (rc_records[r].start + (64'd1 << rc_records[r].log2)) & COARSE_MASK;
    endfunction

    // Records go to measurements in order. A record whose start does not move past the
    // last one of its measurement belongs to the next, as a stopped frame's second does.
    function void rc_assign();
      int m;
      bit any;
      longint unsigned last_start;
      m   = 0;
      any = 0;
      last_start = 0;
      foreach (rc_records[r]) begin
        while (m < rc_measures.size()) begin
          if (coarse_diff(rc_frame_end(r), rc_measures[m].open_now) > 0 &&
              (!rc_measures[m].closed ||
               coarse_diff(rc_records[r].start, rc_measures[m].close_now + RC_EDGE) <= 0) &&
              !(any && coarse_diff(rc_records[r].start, last_start) <= 0)) begin
            break;
          end
          m++;
          any = 0;
        end
        if (m >= rc_measures.size()) begin
          env.fail($sformatf("record %0d (frame 0x%011h) belongs to no measurement of the test", r,
                             rc_records[r].start));
          continue;
        end
        rc_records[r].measure = m;
        last_start = rc_records[r].start;
        any = 1;
      end
    endfunction

    // ---- counts ---------------------------------------------------------------------------

    // 1 for a single that the record counts, 2 for one it may or may not count
    function int rc_place(int r, longint unsigned t, bit from_import, longint unsigned taken);
      rc_measure_t     ms;
      longint unsigned since;
      longint unsigned through;
      bit              opening;
      bit              closing;
      longint          lead;
      ms       = rc_measures[rc_records[r].measure];
      opening  = coarse_diff(ms.open_now, rc_records[r].start) >= 0;
      since    = opening ? ms.open_now : rc_records[r].start;
      closing  = ms.closed && coarse_diff(ms.close_now, rc_frame_end(r)) < 0;
      through  = closing ? ms.close_now : rc_frame_end(r);
      lead     = opening ? RC_OPEN_LEAD : RC_EDGE;
      if (coarse_diff(t, since) < -lead || coarse_diff(t, through) >= RC_EDGE) return 0;
      if (coarse_diff(t, since) < RC_EDGE || coarse_diff(t, through) >= -RC_EDGE) return 2;
      if (from_import) begin
        foreach (rc_falls[f]) begin
          if (coarse_diff(taken, rc_falls[f]) < 0 && coarse_diff(taken, rc_falls[f]) >= -RC_CLOSE_LEAD) begin
            return 2;
          end
        end
      end
      return 1;
    endfunction

    function void rc_count();
      rc_counts_t      c;
      bit [LINK_W-1:0] beat;
      longint unsigned t;
      int              crystal;
      int              place;
      int              offset;
      int              index;
      bit              pairs[int];
      rc_counts.delete();
      rc_pair_words.delete();
      foreach (rc_records[r]) begin
        for (int i = 0; i < RS_COUNTS; i++) begin
          c.count[i]  = 0;
          c.unsure[i] = 0;
        end
        pairs.delete();
        if (rc_records[r].measure >= 0) begin

          // local singles, from the export port
          foreach (env.exp.beats[i]) begin
            beat = env.exp.beats[i];
            if (beat[LINK_TYPE_LSB+:2] != LINK_SINGLE) continue;
            t       = longint'(beat[TIME_W-1:FRAC_W]);
            crystal = int'(beat[LINK_CRYSTAL_LSB+:CRYSTAL_W]);
            place   = rc_place(r, t, 0, 0);
            index   = (crystal >> 8) & 7;
            if (place == 1) begin
              c.count[index]++;
              pairs[(crystal & 16'h07ff) >> 1] = 1;
            end else if (place == 2) begin
              c.unsure[index] = 1;
            end
          end

          // import singles of owned imports and accepted sectors
          foreach (rc_imports[i]) begin
            if (!knobs.import_owned[rc_imports[i].index]) continue;
            offset = ((rc_imports[i].crystal >> 11) - env.mcfg.sector_id) & 15;
            if (!rc_fan[offset]) continue;
            place = rc_place(r, rc_imports[i].coarse, 1, rc_imports[i].taken);
            index = RC_M_BASE + 8 * rc_imports[i].index + ((rc_imports[i].crystal >> 8) & 7);
            if (place == 1) c.count[index]++;
            else if (place == 2) c.unsure[index] = 1;
          end
        end
        rc_counts.push_back(c);
        rc_pair_words.push_back(pairs.size());
      end
    endfunction

    // estimate word from the counts, mantissa truncated
    function bit [63:0] rc_word(int frame, int b, int j, int k, longint n, longint m, int window,
                                int log2);
      longint unsigned p;
      longint unsigned mantissa;
      int              top;
      int              exponent;
      bit [63:0]       w;
      p   = 64'd2 * longint'(window) * n * m;
      top = 63;
      while (top > 0 && !p[top]) top--;
      mantissa = (top >= 31) ? p >> (top - 31) : p << (31 - top);
      exponent = top - 31 - log2;
      w = '0;
      w[63:62]                      = LM_TAG;
      w[61:58]                      = TAG_RANDOMS;
      w[LT_FRAME_LSB+:LT_FRAME_W]   = LT_FRAME_W'(frame);
      w[RS_BLOCK_LSB+:3]            = 3'(b);
      w[RS_IMPORT_LSB+:3]           = 3'(j);
      w[RS_REMOTE_LSB+:3]           = 3'(k);
      w[RS_EXP_LSB+:RS_EXP_W]       = RS_EXP_W'(exponent);
      w[RS_MANT_W-1:0]              = mantissa[RS_MANT_W-1:0];
      return w;
    endfunction

    // R of a word as a real number
    function real rc_value(bit [63:0] w);
      real value;
      int  exponent;
      value    = real'(w[RS_MANT_W-1:0]);
      exponent = int'($signed(w[RS_EXP_LSB+:RS_EXP_W]));
      for (int i = 0; i < exponent; i++) value = value * 2.0;
      for (int i = 0; i > exponent; i--) value = value / 2.0;
      return value;
    endfunction

    // ---- comparison -------------------------------------------------------------------------

    function void rc_fail(string msg);
      rc_errors++;
      if (rc_errors <= 24) env.fail(msg);
      else env.errors++;
    endfunction

    // The estimate words of one record against the counts, where the counts are sure.
    // With losses allowed a missing word is not an error, as the deadline may drop it.
    function void rc_compare_record(int r, bit losses, output int expected_words, output bit all_sure);
      rc_measure_t ms;
      rc_counts_t  c;
      bit [63:0]   seen[int];
      bit [63:0]   w;
      bit [63:0]   expected;
      int          key;
      int          previous;
      int          mi;
      bit          zero;
      string       name;
      expected_words = 0;
      all_sure       = 1;
      if (rc_records[r].measure < 0) return;
      ms   = rc_measures[rc_records[r].measure];
      c    = rc_counts[r];
      name = $sformatf("record %0d (frame 0x%011h)", r, rc_records[r].start);
      if (rc_records[r].window != ms.window) begin
        rc_fail($sformatf("%s: header window field gives W = %0d, the measurement took %0d", name,
                           rc_records[r].window, ms.window));
      end
      if (!ms.randoms) begin
        if (rc_records[r].estimates > 0 || rc_records[r].has_rs_trailer) begin
          rc_fail($sformatf("%s: %0d estimate words and %0d randoms trailers in a measurement without RS_EN",
                             name, rc_records[r].estimates, rc_records[r].has_rs_trailer));
        end
        return;
      end
      if (!rc_records[r].has_rs_trailer && rc_records[r].has_trailer) begin
        rc_fail($sformatf("%s: no randoms trailer", name));
      end

      // order and fields of the words seen
      previous = -1;
      for (int i = 0; i < rc_records[r].estimates; i++) begin
        w   = rc_estimates[rc_records[r].first_estimate + i];
        key = 64 * int'(w[RS_BLOCK_LSB+:3]) + 8 * int'(w[RS_IMPORT_LSB+:3]) + int'(w[RS_REMOTE_LSB+:3]);
        if (key <= previous) rc_fail($sformatf("%s: estimate word %016h out of b, j, k order", name, w));
        previous = key;
        if (w[44:40] != 0 || !w[RS_MANT_W-1] || w[RS_SATURATED_BIT]) begin
          rc_fail($sformatf("%s: estimate word %016h: zero bits, mantissa bit 31 or saturation bit wrong",
                             name, w));
        end
        seen[key] = w;
      end

      // every (b, j, k) against the counts
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        for (int j = 0; j < NUM_IMPORTS; j++) begin
          for (int k = 0; k < NUM_BLOCKS; k++) begin
            key  = 64 * b + 8 * j + k;
            mi   = RC_M_BASE + 8 * j + k;
            zero = (c.count[b] == 0 && !c.unsure[b]) || (c.count[mi] == 0 && !c.unsure[mi]);
            if (zero) begin
              if (seen.exists(key)) begin
                rc_fail($sformatf("%s: estimate word %016h for b %0d, j %0d, k %0d, whose counts are %0d and %0d",
                                   name, seen[key], b, j, k, c.count[b], c.count[mi]));
              end
              continue;
            end
            if (c.unsure[b] || c.unsure[mi]) begin
              all_sure = 0;
              if (seen.exists(key)) rc_unsure_words++;
              continue;
            end
            expected_words++;
            expected = rc_word(rc_records[r].frame, b, j, k, c.count[b], c.count[mi], ms.window,
                               ms.log2);
            if (!seen.exists(key)) begin
              if (!losses) begin
                rc_fail($sformatf("%s: no estimate word for b %0d, j %0d, k %0d (N %0d, M %0d), expected %016h",
                                   name, b, j, k, c.count[b], c.count[mi], expected));
              end
            end else if (seen[key] != expected) begin
              rc_fail($sformatf("%s: estimate word %016h for b %0d, j %0d, k %0d (N %0d, M %0d, W %0d), expected %016h",
                                 name, seen[key], b, j, k, c.count[b], c.count[mi], ms.window, expected));
            end else begin
              rc_matched++;
            end
          end
        end
      end

      // randoms trailer
      if (rc_records[r].has_rs_trailer) begin
        w = rc_records[r].rs_trailer;
        if (w[31:0] != 0 || w[RS_SATURATED_BIT]) begin
          rc_fail($sformatf("%s: randoms trailer %016h: zero bits or saturation bit set", name, w));
        end
        if (int'(w[RS_WRITTEN_LSB+:RS_WORD_COUNT_W]) != rc_records[r].estimates) begin
          rc_fail($sformatf("%s: randoms trailer gives %0d estimate words written, %0d seen", name,
                             w[RS_WRITTEN_LSB+:RS_WORD_COUNT_W], rc_records[r].estimates));
        end
        if (!losses && w[RS_LOST_LSB+:RS_WORD_COUNT_W] != 0) begin
          rc_fail($sformatf("%s: randoms trailer gives %0d estimate words lost", name,
                             w[RS_LOST_LSB+:RS_WORD_COUNT_W]));
        end
        if (all_sure && int'(w[RS_WRITTEN_LSB+:RS_WORD_COUNT_W]) +
                        int'(w[RS_LOST_LSB+:RS_WORD_COUNT_W]) != expected_words) begin
          rc_fail($sformatf("%s: randoms trailer gives %0d written and %0d lost, the counts give %0d words",
                             name, w[RS_WRITTEN_LSB+:RS_WORD_COUNT_W], w[RS_LOST_LSB+:RS_WORD_COUNT_W],
                             expected_words));
        end
      end
    endfunction

    // every record's randoms words against the singles at the ports
    task rc_check(string label, bit losses = 0);
      int expected_words;
      bit all_sure;
      env.read_counters();
      if (env.counters[CNT_LOCAL_OVF] != 0 || env.counters[CNT_EXPORT_DROP] != 0 ||
          env.counters[CNT_IMPORT_ORDER] != 0) begin
        env.fail($sformatf("%s: LOCAL_OVF %0d, EXPORT_DROP %0d, IMPORT_ORDER %0d, so the ports do not show the merged singles",
                           label, env.counters[CNT_LOCAL_OVF], env.counters[CNT_EXPORT_DROP],
                           env.counters[CNT_IMPORT_ORDER]));
      end
      rc_scan();
      rc_assign();
      rc_count();
      rc_matched      = 0;
      rc_unsure_words = 0;
      rc_errors       = 0;
      rc_expected_words.delete();
      rc_all_sure.delete();
      foreach (rc_records[r]) begin
        rc_compare_record(r, losses, expected_words, all_sure);
        rc_expected_words.push_back(expected_words);
        rc_all_sure.push_back(all_sure);
        $display("%s: record %0d frame 0x%011h, open %0b stop %0b W %0d, %0d pair words, %0d estimate words (%0d expected%s)",
                 label, r, rc_records[r].start, rc_records[r].open, rc_records[r].stop,
                 rc_records[r].window, rc_records[r].pairs, rc_records[r].estimates, expected_words,
                 all_sure ? "" : ", some counts unsure");
      end
      $display("%s: %0d records, %0d estimate words matched the port-level counts, %0d left unsure",
               label, rc_records.size(), rc_matched, rc_unsure_words);
      if (rc_errors > 24) $display("%s: %0d estimator errors, the first 24 shown", label, rc_errors);
    endtask

    // the scoreboard's checks, then the port-level estimator's
    task rc_finish(string label, bit losses = 0);
      lt_idle();
      env.check_all();
      env.check_live();
      rc_check(label, losses);
    endtask

    // blocks and imports that a measurement's estimate words may name
    function void rc_expect_sources(int measure, bit [7:0] blocks, bit [7:0] imports_used, string label);
      bit [63:0] w;
      int        words;
      words = 0;
      foreach (rc_records[r]) begin
        if (rc_records[r].measure != measure) continue;
        for (int i = 0; i < rc_records[r].estimates; i++) begin
          w = rc_estimates[rc_records[r].first_estimate + i];
          words++;
          if (!blocks[w[RS_BLOCK_LSB+:3]] || !imports_used[w[RS_IMPORT_LSB+:3]]) begin
            env.fail($sformatf("%s: estimate word %016h names b %0d, j %0d, singles of another run",
                               label, w, w[RS_BLOCK_LSB+:3], w[RS_IMPORT_LSB+:3]));
          end
        end
      end
      if (words == 0) env.fail($sformatf("%s: no estimate word", label));
    endfunction

    function int rc_record_of(int measure, longint unsigned start);
      foreach (rc_records[r]) begin
        if (rc_records[r].measure == measure && rc_records[r].start == start) return r;
      end
      env.fail($sformatf("no record of frame 0x%011h in measurement %0d", start, measure));
      return -1;
    endfunction

    // =========================================================================
    // Tests
    // =========================================================================

    // ---- frames cut by RUN --------------------------------------------------------------

    // RUN rises 4,000 periods before a frame's end and falls 20,000 periods into the
    // next frame. Both records hold a few singles, so R is far below one. Import 1 is not
    // owned and import 2's sector is left out of FAN, so neither counts.
    task test_rs_cut(int log2);
      longint unsigned frame;
      longint unsigned boundary;
      int              r;
      bit [63:0]       w;
      longint          span;
      real             scaled;
      real             counted;
      int              checked;
      rc_counts_t      c;
      frame = 64'd1 << log2;
      boundary  = 5 * frame;
      rc_bring_up(log2, 3, 8'h05, RST_FAN[15:0] & ~(16'd1 << 6));
      lt_preset(boundary - 4000);
      rc_start();

      // opening frame
      rc_local(1, boundary - 2500);
      rc_local(1, boundary - 2000);
      rc_local(1, boundary - 1500);
      rc_local(6, boundary - 2300);
      rc_local(6, boundary - 1700);
      rc_remote(0, 3, boundary - 2400);
      rc_remote(0, 3, boundary - 1900);
      rc_remote(1, 3, boundary - 2200);
      rc_remote(2, 3, boundary - 2100);

      // stopped frame
      for (int i = 0; i < 4; i++) rc_local(2, boundary + 2000 + 600 * i);
      rc_local(6, boundary + 3000);
      rc_remote(0, 3, boundary + 2500);
      for (int i = 0; i < 3; i++) rc_remote(0, 5, boundary + 2700 + 500 * i);
      rc_remote(1, 5, boundary + 2600);
      rc_remote(2, 5, boundary + 2800);
      lt_wait_until(boundary + 8000);
      rc_stop();
      rc_finish($sformatf("cut frames, LT_LOG2 %0d", log2));

      // R * 2^LT_LOG2 / span against 2 W N M / span from the counts
      checked = 0;
      for (int m = 0; m < 2; m++) begin
        r = rc_record_of(0, (m == 0) ? boundary - frame : boundary);
        if (r < 0) continue;
        if (rc_records[r].open != (m == 0) || rc_records[r].stop != (m == 1)) begin
          env.fail($sformatf("record %0d: open %0b stop %0b", r, rc_records[r].open, rc_records[r].stop));
        end
        span = longint'(rc_records[r].trailer[LT_SPAN_W-1:0]);
        if (span != ((m == 0) ? coarse_diff(boundary, rc_measures[0].open_now) :
                                coarse_diff(rc_measures[0].close_now, boundary))) begin
          env.fail($sformatf("record %0d: span %0d", r, span));
        end
        c = rc_counts[r];
        for (int i = 0; i < rc_records[r].estimates && span > 0; i++) begin
          int b;
          int mi;
          w       = rc_estimates[rc_records[r].first_estimate + i];
          b       = int'(w[RS_BLOCK_LSB+:3]);
          mi      = RC_M_BASE + 8 * int'(w[RS_IMPORT_LSB+:3]) + int'(w[RS_REMOTE_LSB+:3]);
          scaled  = rc_value(w) * real'(frame) / real'(span);
          counted = 2.0 * real'(rc_measures[0].window) * real'(c.count[b]) * real'(c.count[mi]) /
                    real'(span);
          $display("record %0d, b %0d j %0d k %0d: m 0x%08h e %0d, R %g, R 2^%0d / span %g, 2 W N M / span %g",
                   r, b, w[RS_IMPORT_LSB+:3], w[RS_REMOTE_LSB+:3], w[RS_MANT_W-1:0],
                   $signed(w[RS_EXP_LSB+:RS_EXP_W]), rc_value(w), log2, scaled, counted);
          if (scaled != counted) begin
            env.fail($sformatf("record %0d: R 2^%0d / span %g, the counts give %g", r, log2, scaled, counted));
          end
          checked++;
        end
      end
      if (checked != 6) env.fail($sformatf("%0d estimate words in the cut frames, 6 expected", checked));
    endtask

    // ---- WINDOW writes ---------------------------------------------------------------

    // A local single just before the fall keeps the stream from draining for about
    // SORT_LATENCY, so a WINDOW write right after the fall lands before the last sweep.
    task rc_stop_and_write_window(int window, output longint unsigned written_now);
      longint unsigned fall;
      fall = (vif.now + LT_QUIET) & COARSE_MASK;
      rc_local(5, fall - 150);
      lt_wait_until(fall);
      rc_stop(0);
      env.reg_write(REG_WINDOW, 32'(window));
      written_now = env.apb.last_now;
    endtask

    // Run 1 with W = 1, WINDOW written 9 after its fall and 16 between the runs. Run 2
    // with W = 16 and a write of 5 while it runs, then 1 after its fall. The singles sit
    // on a grid that forms no pair, so the comparators' own use of WINDOW changes nothing.
    task test_rs_window_writes();
      localparam longint unsigned FIRST  = 3 * LT_SHORT;
      localparam longint unsigned SECOND = 6 * LT_SHORT;
      longint unsigned written[2];
      int              r;
      knobs.window         = 1;
      knobs.delayed_enable = 0;
      rc_bring_up(LT_LOG2_SHORT, 1, 8'h01);
      lt_preset(FIRST + 1000);
      rc_start();
      rc_grid(100, 8'hff, 0);
      rc_stop_and_write_window(9, written[0]);
      lt_idle();

      env.reg_write(REG_WINDOW, 16);
      lt_preset(SECOND - 3000);
      rc_start();
      rc_grid(60, 8'hff, 0);
      env.reg_write(REG_WINDOW, 5);
      rc_grid(60, 8'hff, 0);
      rc_stop_and_write_window(1, written[1]);
      rc_finish("WINDOW writes");

      if (rc_measures[0].window != 1 || rc_measures[1].window != 16) begin
        env.fail($sformatf("WINDOW read %0d and %0d at the rises", rc_measures[0].window,
                           rc_measures[1].window));
      end
      for (int m = 0; m < 2; m++) begin
        r = rc_record_of(m, (m == 0) ? FIRST : SECOND);
        if (r < 0) continue;
        $display("run %0d: WINDOW written at 0x%011h, the stopped frame's header left at 0x%011h",
                 m + 1, written[m], rc_records[r].header_now);
        if (coarse_diff(rc_records[r].header_now, written[m]) <= 0) begin
          env.fail($sformatf("stimulus: run %0d's last sweep began before the WINDOW write", m + 1));
        end
        if (!rc_records[r].stop) env.fail($sformatf("run %0d: the last record has no stop flag", m + 1));
        if (rc_records[r].estimates == 0) env.fail($sformatf("run %0d: no estimate word in the last record", m + 1));
      end
    endtask

    // ---- RUN rise in the last sweep ----------------------------------------------------

    // Run 1 fills blocks 0 to 3 with partners on import 0, so its stopped frame has a
    // long sweep. RUN rises again once the header is out. While run 2 waits, blocks 4
    // and 5 take singles without partners, which are in LT_DROP or, near the opening,
    // in run 2's record. From RC_OPEN_LEAD after the opening, blocks 6 and 7 take singles
    // with partners on import 1, whose words are compared exactly. A single of one run
    // counted in the other's record shows in b or j. A short link delay lets the merge
    // pass the first singles of the wait while the sweep runs.
    task test_rs_rise_in_sweep();
      localparam longint unsigned FRAME = 3 * LT_SHORT;
      int seen;
      int header;
      int trailer;
      longint unsigned opened;
      knobs.link_delay = 300;
      rc_bring_up(LT_LOG2_SHORT, 2, 8'h03);
      lt_preset(FRAME + 1000);
      rc_start();
      rc_traffic(LT_SHORT / 2, 60, 8'h0f, 0);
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
      rc_halt = 0;
      fork
        rc_traffic(LT_SHORT, 100, 8'h30, 1, 0);
      join_none

      // the measurement opens as the sweep ends, which its trailer shows at the port
      while (trailer < 0) begin
        @(posedge vif.clk);
        for (; seen < env.lm.words.size(); seen++) begin
          if (env.lm.words[seen][63:62] == LM_TAG && env.lm.words[seen][61:58] == TAG_FRAME &&
              env.lm.words[seen][LT_TRAILER_BIT]) begin
            trailer = seen;
          end
        end
      end
      rc_halt = 1;
      opened  = env.lm.nows[trailer];
      $display("rise in sweep: RUN rose at 0x%011h, the stopped frame's trailer left at 0x%011h",
               rc_measures[1].open_now, opened);
      if (coarse_diff(opened, rc_measures[1].open_now) <= 0) env.fail("stimulus: the sweep had ended before RUN rose");
      rc_measures[1].open_now = opened;
      lt_wait_until(opened + RC_OPEN_LEAD);
      rc_halt = 0;
      rc_traffic(LT_SHORT / 2 - 40000, 100, 8'hc0, 1);
      lt_wait_until(FRAME + LT_SHORT - 3000);
      rc_stop(0);
      rc_finish("rise in sweep");
      rc_expect_sources(0, 8'h0f, 8'h01, "run 1");
      rc_expect_sources(1, 8'hf0, 8'h02, "run 2");
      $display("rise in sweep: LT_DROP %0d", env.counters[CNT_LT_DROP]);
      if (env.counters[CNT_LT_DROP] == 0) env.fail("stimulus: no single reached brg_live while run 2 waited");
    endtask

    // ---- reset in mid-frame ------------------------------------------------------------

    // Reset 20,000 periods into a frame whose counts, and the other parity's, are
    // non-zero, with a STATUS read in the first clock after reset. Run 2 has other
    // blocks and another import, so a count that survived shows in b or j.
    task test_rs_reset_mid_frame();
      localparam longint unsigned EDGE  = 3 * LT_SHORT;
      localparam longint unsigned AFTER = 2 * LT_SHORT;
      int records;
      rc_bring_up(LT_LOG2_SHORT, 2, 8'h03);
      lt_preset(EDGE - 40000);
      rc_start();
      rc_halt = 0;
      fork
        rc_traffic(80000, 250, 8'h0f, 0, 60);
      join_none
      lt_wait_until(EDGE + 20000);
      rc_scan();
      records = 0;
      foreach (rc_records[r]) if (rc_records[r].has_trailer && rc_records[r].estimates > 0) records++;
      if (records != 1) env.fail($sformatf("stimulus: %0d frames with estimate words swept before the reset", records));

      rc_halt = 1;
      hold_reset();
      foreach (env.scanner.pulses[b]) env.scanner.pulses[b].delete();
      env.scanner.tdc_q.delete();
      foreach (env.scanner.remote_q[i]) env.scanner.remote_q[i].delete();
      env.ctrl_extra = '0;
      env.model.check_registers_written(0);
      rc_forget();

      // STATUS in the first clock after reset
      @(negedge vif.clk);
      vif.rst_n   = 1'b1;
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.pstrb   = 4'h0;
      vif.paddr   = REG_STATUS;
      vif.now_offset  = -longint'(vif.cycle);
      env.reset_cycle = vif.cycle - 1;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (vif.pready !== 1'b1);
      if (vif.pslverr !== 1'b0 || vif.prdata !== STATUS_CLEARING) begin
        env.fail($sformatf("STATUS in the first clock after reset: 0x%08h, PSLVERR %b, expected 0x%08h",
                           vif.prdata, vif.pslverr, STATUS_CLEARING));
      end
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      env.wait_clearing_pass();
      rc_halt = 0;

      // run 2 from zero counts
      env.configure();
      rc_configure(LT_LOG2_SHORT, RST_FAN[15:0]);
      lt_preset(AFTER - 30000);
      rc_start();
      rc_traffic(30000 + LT_SHORT - 20000 - LT_QUIET, 600, 8'hf0, 1, 60);
      rc_stop();
      rc_finish("reset mid-frame");
      rc_expect_sources(0, 8'hf0, 8'h02, "after reset");
    endtask

    // ---- random start state -------------------------------------------------------------

    // Rated singles on four imports across a frame boundary, from a random start state.
    // Import 2 is not owned and import 3's sector is left out of FAN.
    task test_rs_random_state();
      localparam longint unsigned EDGE = 2 * LT_SHORT;
      imports(4, 8'h0b);
      knobs.local_rate_khz  = 1000;
      knobs.import_rate_khz = 600;
      knobs.pileup_percent  = 0;
      env.bring_up();
      rc_configure(LT_LOG2_SHORT, RST_FAN[15:0] & ~(16'd1 << 7));
      rc_forget();
      fork
        rc_watch_imports();
      join_none
      lt_preset(EDGE - 30000);
      rc_start();
      env.run_traffic(60000);
      rc_stop();
      rc_finish("random start state");
      if (rc_matched < 50) env.fail($sformatf("only %0d estimate words compared", rc_matched));
    endtask

    // ---- sweep past its deadline -------------------------------------------------------

    // Three singles in every local block and 48 on each of eight imports, spread over
    // the remote blocks, give some 380 estimate words and few pair words. Import 6 is
    // not owned and import 5's sector is left out of FAN. The stopped frame is swept into
    // a stalled consumer, which returns RC_RESUME clocks after the deadline. Local and
    // import times are 100 periods apart, so no pair is formed.
    localparam int RC_RESUME = 40;

    task test_rs_deadline();
      localparam longint unsigned BASE = 4 * LT_SHORT;
      longint unsigned deadline;
      longint unsigned t0;
      bit [31:0]       drops;
      bit              dropping;
      longint unsigned first_seen;
      int              r;
      int              expected_words;
      bit              all_sure;
      int              written;
      int              lost;
      int              pair_lost;
      int              missing;
      knobs.delayed_enable = 0;
      rc_bring_up(LT_LOG2_SHORT, 8, 8'hbf, RST_FAN[15:0] & ~(16'd1 << 9));
      env.lm_drops = 1;
      deadline = BASE + 2 * LT_SHORT - LT_DEADLINE_MARGIN;
      lt_preset(BASE + 1000);
      rc_start();
      t0 = BASE + 3000;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        for (int i = 0; i < 3; i++) rc_local(b, t0 + 200 * (3 * b + i));
      end
      for (int j = 0; j < NUM_IMPORTS; j++) begin
        for (int n = 0; n < 48; n++) rc_remote(j, (n + j) % NUM_BLOCKS, t0 + 100 + 200 * n);
      end
      lt_wait_until(t0 + 10000);
      repeat (LT_QUIET) @(posedge vif.clk);
      env.lm.ready_percent = 0;
      rc_stop(0);

      // held up to the deadline, dropping after it
      lt_wait_until(deadline - 400);
      dropping = 0;
      while (coarse_diff(vif.now, deadline + RC_RESUME) < 0) begin
        env.apb.read_counter(CNT_LM_DROP_LIVE, drops);
        if (drops != 0 && !dropping) begin
          dropping   = 1;
          first_seen = env.apb.last_now;
        end
      end
      env.lm.ready_percent = 100;
      if (!dropping) begin
        env.fail("no live word dropped by the consumer's return after the deadline");
      end else begin
        $display("deadline 0x%011h: LM_DROP_LIVE first read non-zero at 0x%011h, %0d at the consumer's return",
                 deadline, first_seen, drops);
        if (coarse_diff(first_seen, deadline) < 0) env.fail("live words dropped before the sweep's deadline");
      end
      env.allow_losses = 1;
      rc_finish("deadline", 1);
      lt_report_drop_tags(deadline);

      r = rc_record_of(0, BASE);
      if (r < 0) return;
      if (!rc_records[r].has_trailer || !rc_records[r].has_rs_trailer) begin
        env.fail("the trailers of the frame swept past its deadline were not seen");
        return;
      end
      expected_words = rc_expected_words[r];
      all_sure       = rc_all_sure[r];
      written   = int'(rc_records[r].rs_trailer[RS_WRITTEN_LSB+:RS_WORD_COUNT_W]);
      lost      = int'(rc_records[r].rs_trailer[RS_LOST_LSB+:RS_WORD_COUNT_W]);
      pair_lost = int'(rc_records[r].trailer[LT_LOST_LSB+:11]);
      missing   = 0;
      if (rc_records[r].pairs + pair_lost != rc_pair_words[r]) begin
        env.fail($sformatf("frame trailer: %0d pair words seen and %0d lost, the singles give %0d",
                           rc_records[r].pairs, pair_lost, rc_pair_words[r]));
      end
      foreach (env.lm.words[i]) begin
        if (env.lm.words[i][63:62] == LM_TAG && env.lm.words[i][61:58] == TAG_DEAD) missing--;
      end
      missing += NUM_BLOCKS;
      $display("deadline: %0d estimate words expected, %0d written and %0d lost; %0d pair words lost, %0d dead words missing, LM_DROP_LIVE %0d",
               expected_words, written, lost, pair_lost, missing, env.counters[CNT_LM_DROP_LIVE]);
      if (!all_sure) env.fail("stimulus: singles near the record's edges");
      if (expected_words < 300) env.fail($sformatf("stimulus: %0d estimate words, hundreds wanted", expected_words));
      if (lost == 0 || written == 0) env.fail("the deadline did not split the estimate words into written and lost");
      if (int'(env.counters[CNT_LM_DROP_LIVE]) != lost + pair_lost + missing) begin
        env.fail($sformatf("LM_DROP_LIVE %0d, trailers give %0d estimate and %0d pair words lost, %0d dead words missing",
                           env.counters[CNT_LM_DROP_LIVE], lost, pair_lost, missing));
      end
    endtask

    // ---- RS_EN written while RUN is set ------------------------------------------------

    // Run 1 rises with RS_EN clear and sets it while running: no randoms words. Run 2
    // rises with it set, clears it while running, and falls and rises again before the
    // stream drains, which continues the measurement: randoms words throughout. Run 3
    // rises with RS_EN clear. All three share one frame.
    task test_rs_enable_write();
      localparam longint unsigned FRAME = 3 * LT_SHORT;
      longint unsigned t;
      int              with_words[3];

      // Import times lead the merge, so its watermarks after the quick fall and rise are
      // not older than the merge output and none is dropped.
      knobs.link_delay = 300;
      rc_bring_up(LT_LOG2_SHORT, 1, 8'h01);
      env.ctrl_extra[CTRL_RS_EN] = 1'b0;
      lt_preset(FRAME + 1000);
      rc_start();
      env.ctrl_extra[CTRL_RS_EN] = 1'b1;
      env.reg_write(REG_CTRL, env.ctrl_value(1));
      rc_traffic(15000, 300, 8'hff, 0);
      rc_stop();
      lt_idle();

      rc_start();
      rc_traffic(10000, 300, 8'hff, 0);
      repeat (LT_QUIET) @(posedge vif.clk);
      env.ctrl_extra[CTRL_RS_EN] = 1'b0;
      env.reg_write(REG_CTRL, env.ctrl_value(1));

      // a local single in the sorter over the fall keeps the measurement open
      t = (vif.now + 300) & COARSE_MASK;
      rc_local(4, t);
      lt_wait_until(t + 100);
      rc_run(0);
      rc_run(1);
      rc_traffic(10000, 300, 8'hff, 0);
      rc_stop();
      lt_idle();

      rc_start();
      rc_traffic(8000, 300, 8'hff, 0);
      rc_stop();
      rc_finish("RS_EN writes");

      with_words = '{0, 0, 0};
      foreach (rc_records[r]) begin
        if (rc_records[r].measure >= 0 && rc_records[r].has_rs_trailer) with_words[rc_records[r].measure]++;
      end
      $display("RS_EN writes: %0d records, randoms trailers in runs 1 to 3: %0d, %0d, %0d", rc_records.size(),
               with_words[0], with_words[1], with_words[2]);
      if (rc_records.size() != 3) env.fail($sformatf("%0d records, one for each run expected", rc_records.size()));
      if (with_words[1] == 0) env.fail("run 2 wrote no randoms trailer");
      if (rc_matched == 0) env.fail("no estimate word compared in run 2");
    endtask
