// =============================================================================
// brg_tb_rs_tests.svh : singles-rate randoms tests, loads and estimates
// =============================================================================

    // ---- singles-rate randoms: loads and estimates -------------------------------
    task rs_tests(string name, output bit known);
      known = 1;
      case (name)
        "rs_rated":          test_rs_rated();
        "rs_statistical":    test_rs_statistical();
        "rs_no_lt":          test_rs_no_lt();
        "rs_import_rules":   test_rs_import_rules();
        "rs_silent_import":  test_rs_silent_import();
        "rs_compressed":     test_rs_compressed();
        default: known = 0;
      endcase
    endtask

    // =========================================================================
    // Singles-rate randoms
    // =========================================================================
    localparam int  RS_EDGE_US       = 40;
    localparam int  RS_SHORT_US      = 30;
    localparam int  RS_SILENT_IMPORT = 1;
    localparam real RS_SIGMAS        = 3.0;
    localparam int  RS_PAIRS_MIN     = 10;
    localparam real RS_SHORTFALL     = 1.2;

    // Uncorrelated or paired traffic on the given imports, with live time and randoms from
    // the next RUN rise at frames of 2^18 periods
    task rs_setup(int import_count, bit [7:0] owned, int local_khz, int import_khz,
                  int true_percent);
      imports(import_count, owned);
      knobs.local_rate_khz  = local_khz;
      knobs.import_rate_khz = import_khz;
      knobs.true_percent    = true_percent;
      knobs.pileup_percent  = 0;
      knobs.wm_cadence      = 300;
      knobs.reject_both     = 0;
      knobs.lt_enable       = 0;
      knobs.lt_log2         = LT_LOAD_LOG2;
      knobs.rs_enable       = 1;
      env.bring_up();
      env.reg_write(REG_LT_LOG2, LT_LOAD_LOG2);
    endtask

    // traffic from start for the given clocks, then the drain and every check
    task rs_run(longint unsigned start, longint clocks);
      preset_time(start);
      knobs.lt_enable = 1;
      env.set_run(1);
      env.run_traffic(int'(clocks));
      env.drain_and_check();
    endtask

    function void rs_require_prediction(string label);
      if (!env.model.live.exact() || !env.model.sorter_known()) begin
        env.fail($sformatf("%s: randoms words not predicted by the model", label));
      end
    endfunction

    // estimate words of import j (any j when negative) in a frame
    function int rs_words_of(lt_seen_t group, int import_index = -1);
      int count;
      count = 0;
      foreach (group.words[i]) begin
        if (group.words[i][61:58] != TAG_RANDOMS || group.words[i][RS_END_BIT]) continue;
        if (import_index < 0 || int'(group.words[i][RS_IMPORT_LSB+:IMPORT_W]) == import_index) count++;
      end
      return count;
    endfunction

    // Every frame holds a randoms trailer and the measurement's window, and the run gives
    // estimate words at all. Returns the frames seen.
    function void rs_frames(string label, output lt_seen_t groups[$]);
      int estimates;
      env.live_groups(groups);
      estimates = 0;
      if (groups.size() == 0) env.fail($sformatf("%s: no live-time frame", label));
      foreach (groups[g]) begin
        estimates += groups[g].estimates;
        if (!groups[g].has_header || !groups[g].has_trailer || !groups[g].has_randoms_trailer) begin
          env.fail($sformatf("%s: frame %0d (mod 4) without header, trailer or randoms trailer", label,
                             groups[g].frame_bits));
          continue;
        end
        if (int'(groups[g].header[LT_WINDOW_LSB+:LT_WINDOW_W]) != knobs.window - 1) begin
          env.fail($sformatf("%s: header %016h carries window field %0d, WINDOW %0d", label,
                             groups[g].header, groups[g].header[LT_WINDOW_LSB+:LT_WINDOW_W],
                             knobs.window));
        end
        $display("%s: frame start 0x%011h, span %0d, %0d pair words, %0d estimate words, sum of R %.3f",
                 label, groups[g].header[COARSE_W-1:0], groups[g].trailer[LT_SPAN_W-1:0],
                 groups[g].pairs, groups[g].estimates, groups[g].randoms_sum);
      end
      if (estimates == 0) env.fail($sformatf("%s: no estimate word", label));
    endfunction

    // the model's frame that a seen frame matches, by its start
    function int rs_model_frame(lt_seen_t group);
      foreach (env.model.live.frames[e]) begin
        if ((env.model.live.frames[e].frame << env.model.live.frames[e].log2) ==
            longint'(group.header[COARSE_W-1:0])) begin
          return e;
        end
      end
      return -1;
    endfunction

    // sum of R over the model's estimate words of a frame
    function real rs_model_sum(int e);
      real sum;
      sum = 0.0;
      foreach (env.model.live.frames[e].words[i]) begin
        if (env.model.live.frames[e].words[i][61:58] == TAG_RANDOMS &&
            !env.model.live.frames[e].words[i][RS_END_BIT]) begin
          sum += env.randoms_value(env.model.live.frames[e].words[i]);
        end
      end
      return sum;
    endfunction

    // ---- rated load ---------------------------------------------------------------

    // The rated load of the live-time tests, from 150 us before the boundary of frames 6
    // and 7 to 150 us after it, with every randoms word against the model
    task test_rs_rated();
      lt_seen_t groups[$];
      lt_rated_setup(0);
      knobs.rs_enable = 1;
      preset_time(LT_BOUNDARY - 150 * CLOCKS_PER_US);
      knobs.lt_enable = 1;
      env.set_run(1);
      env.run_traffic(int'(300 * CLOCKS_PER_US));
      env.allow_losses = 1;
      env.drain_and_check();
      env.check_list_mode_totals();
      lt_rated_checks("randoms, rated");
      rs_require_prediction("randoms, rated");
      rs_frames("randoms, rated", groups);
      if (groups.size() != 2) env.fail($sformatf("randoms, rated: %0d frames, 2 expected", groups.size()));
      if (env.counters[CNT_LM_DROP_LIVE] != 0) begin
        env.fail($sformatf("randoms, rated: LM_DROP_LIVE reads %0d", env.counters[CNT_LM_DROP_LIVE]));
      end
    endtask

    // ---- estimate against the stimulus ----------------------------------------------

    // Uncorrelated singles on every block and import over a whole frame and two cut ones.
    // A frame's R estimates the pairs of its counted local and import singles less than W
    // periods apart. A cut frame's R covers the whole frame, so it is scaled by
    // 2^LT_LOG2 / span first. The allowance is three standard deviations of the pair
    // count, sigma = sqrt(count), and at least three pairs.
    task test_rs_statistical();
      lt_seen_t groups[$];
      real   scaled_sum;
      real   merged_rate;
      real   spans;
      longint singles;
      longint delayed;
      rs_setup(8, 8'hff, 2000, 1000, 0);
      knobs.window = 8;
      env.reg_write(REG_WINDOW, 32'(knobs.window));
      rs_run(LT_BOUNDARY - RS_EDGE_US * CLOCKS_PER_US, LT_F + 2 * RS_EDGE_US * CLOCKS_PER_US);
      rs_require_prediction("randoms, statistical");
      rs_frames("randoms, statistical", groups);
      if (groups.size() != 3) begin
        env.fail($sformatf("randoms, statistical: %0d frames, 3 expected", groups.size()));
      end

      scaled_sum = 0.0;
      spans      = 0.0;
      singles    = 0;
      foreach (groups[g]) begin
        int     e;
        longint span;
        longint pairs;
        real    scaled;
        real    allowed;
        e = rs_model_frame(groups[g]);
        if (e < 0 || !groups[g].has_trailer) begin
          env.fail($sformatf("randoms, statistical: frame %0d (mod 4) not in the model", groups[g].frame_bits));
          continue;
        end
        span    = longint'(groups[g].trailer[LT_SPAN_W-1:0]);
        pairs   = brg_live_model::close_pairs(env.model.live.frames[e]);
        scaled  = groups[g].randoms_sum * real'(longint'(1) << LT_LOAD_LOG2) / real'(span);
        allowed = RS_SIGMAS * $sqrt(real'((pairs > 1) ? pairs : 1));
        scaled_sum += scaled;
        spans      += real'(span);
        singles    += env.model.live.frames[e].local_ts.size() + env.model.live.frames[e].import_ts.size();
        $display("randoms, statistical: frame 0x%011h: R %.2f over the span (model %.2f), %0d stimulus pairs within W, allowance %.2f (3 sqrt(count))",
                 groups[g].header[COARSE_W-1:0], scaled,
                 rs_model_sum(e) * real'(longint'(1) << LT_LOAD_LOG2) / real'(span), pairs, allowed);
        if (pairs < RS_PAIRS_MIN) begin
          env.fail($sformatf("randoms, statistical: frame %0d (mod 4): only %0d pairs", groups[g].frame_bits,
                             pairs));
        end
        if (scaled > real'(pairs) + allowed || scaled < real'(pairs) - allowed) begin
          env.fail($sformatf("randoms, statistical: frame 0x%011h: R %.2f against %0d pairs +- %.2f",
                             groups[g].header[COARSE_W-1:0], scaled, pairs, allowed));
        end
      end

      // delayed count against R, with the shortfall of the comparators
      delayed     = longint'(env.counters[CNT_D_PAIRS]) + longint'(env.counters[CNT_D_ELSEWHERE]);
      merged_rate = (spans > 0.0) ? real'(singles) / spans : 0.0;
      $display("randoms, statistical: delayed pairs %0d, R over the spans %.1f, ratio %.3f; merged rate %.4f per period, 1 - %.1f lambda W = %.3f",
               delayed, scaled_sum, (scaled_sum > 0.0) ? real'(delayed) / scaled_sum : 0.0,
               merged_rate, RS_SHORTFALL, 1.0 - RS_SHORTFALL * merged_rate * real'(knobs.window));
    endtask

    // ---- switches and rules -------------------------------------------------------

    // RS_EN does nothing without LT_EN: no live-time or randoms word at all
    task test_rs_no_lt();
      rs_setup(2, 8'h03, 1000, 600, 50);
      preset_time(LT_BOUNDARY - RS_SHORT_US * CLOCKS_PER_US);
      env.set_run(1);
      env.run_traffic(int'(2 * RS_SHORT_US * CLOCKS_PER_US));
      env.drain_and_check();
      env.read_counters();
      if (env.lm.live_all.size() != 0) begin
        env.fail($sformatf("randoms without live time: %0d live words, first %016h", env.lm.live_all.size(),
                           env.lm.live_all[0]));
      end
      env.check_counter(CNT_LT_FRAMES, 0, "LT_FRAMES");
      env.check_counter(CNT_LM_DROP_LIVE, 0, "LM_DROP_LIVE");
      if (env.counters[CNT_SINGLES] == 0 || env.counters[CNT_IMPORT_SINGLES] == 0) begin
        env.fail("randoms without live time: no local or import single");
      end
    endtask

    // Four imports, each with local singles partnered: import 0 owned and in FAN, import 1
    // not owned, import 2 owned with its sector's FAN bit clear, import 3 owned and in FAN.
    // Only imports 0 and 3 give estimate words.
    task test_rs_import_rules();
      lt_seen_t groups[$];
      int words[NUM_IMPORTS];
      int fan_offset;
      rs_setup(4, 8'b1001, 1500, 600, 50);
      fan_offset = (env.scanner.sector_of(2) - knobs.sector_id) & 15;
      env.reg_write(REG_FAN, 32'h0000_fffe & ~(32'd1 << fan_offset));
      rs_run(LT_BOUNDARY - RS_SHORT_US * CLOCKS_PER_US, 2 * RS_SHORT_US * CLOCKS_PER_US);
      rs_require_prediction("randoms, import rules");
      rs_frames("randoms, import rules", groups);
      foreach (words[j]) words[j] = 0;
      foreach (groups[g]) foreach (words[j]) words[j] += rs_words_of(groups[g], j);
      for (int j = 0; j < 4; j++) begin
        $display("randoms, import rules: import %0d sent %0d singles, %0d estimate words", j,
                 env.imp[j].singles, words[j]);
      end
      if (words[0] == 0 || words[3] == 0) env.fail("randoms, import rules: no estimate of an accepted import");
      if (words[1] != 0) env.fail("randoms, import rules: estimate words of an import not owned");
      if (words[2] != 0) env.fail("randoms, import rules: estimate words of an import outside FAN");
      for (int j = 4; j < NUM_IMPORTS; j++) begin
        if (words[j] != 0) env.fail($sformatf("randoms, import rules: estimate words of disabled import %0d", j));
      end
      for (int j = 0; j < 4; j++) begin
        if (env.imp[j].singles == 0) env.fail($sformatf("randoms, import rules: import %0d sent no single", j));
      end
    endtask

    // Import 1 sends watermarks only over the whole of frame 7, and singles before and
    // after. Its counts stay zero in that frame, so the frame holds no estimate word of it.
    task test_rs_silent_import();
      lt_seen_t groups[$];
      longint unsigned quiet_from;
      longint unsigned quiet_until;
      bit done;
      rs_setup(3, 8'h07, 600, 300, 30);
      quiet_from  = LT_BOUNDARY << FRAC_W;
      quiet_until = (LT_BOUNDARY + LT_F) << FRAC_W;
      done = 0;
      fork
        rs_run(LT_BOUNDARY - RS_EDGE_US * CLOCKS_PER_US, LT_F + 2 * RS_EDGE_US * CLOCKS_PER_US);
        while (!done) begin
          repeat (64) @(posedge vif.clk);
          for (int i = env.scanner.remote_q[RS_SILENT_IMPORT].size() - 1; i >= 0; i--) begin
            if (time_diff(env.scanner.remote_q[RS_SILENT_IMPORT][i].ts, quiet_from) >= 0 &&
                time_diff(env.scanner.remote_q[RS_SILENT_IMPORT][i].ts, quiet_until) < 0) begin
              env.scanner.remote_q[RS_SILENT_IMPORT].delete(i);
            end
          end
          if (coarse_diff(vif.now, LT_BOUNDARY + LT_F) > 0) done = 1;
        end
      join
      rs_require_prediction("randoms, silent import");
      rs_frames("randoms, silent import", groups);
      if (groups.size() != 3) begin
        env.fail($sformatf("randoms, silent import: %0d frames, 3 expected", groups.size()));
      end
      foreach (groups[g]) begin
        int e;
        int silent_words;
        e = rs_model_frame(groups[g]);
        silent_words = rs_words_of(groups[g], RS_SILENT_IMPORT);
        $display("randoms, silent import: frame 0x%011h: %0d estimate words of import %0d",
                 groups[g].header[COARSE_W-1:0], silent_words, RS_SILENT_IMPORT);
        if (longint'(groups[g].header[COARSE_W-1:0]) == LT_BOUNDARY) begin
          if (silent_words != 0) env.fail("randoms, silent import: estimate words of the silent import");
          if (e >= 0) begin
            for (int k = 0; k < NUM_BLOCKS; k++) begin
              if (env.model.live.frames[e].import_count[RS_SILENT_IMPORT][k] != 0) begin
                env.fail("randoms, silent import: the model counts singles of the silent import");
              end
            end
          end
        end else if (silent_words == 0) begin
          env.fail($sformatf("randoms, silent import: frame 0x%011h without words of the import",
                             groups[g].header[COARSE_W-1:0]));
        end
      end
    endtask

    // Packed coincidences with randoms: estimate words and trailers leave unpacked
    task test_rs_compressed();
      lt_seen_t groups[$];
      int tags;
      rs_setup(2, 8'h03, 1500, 600, 50);
      env.set_packing(1);
      rs_run(LT_BOUNDARY - RS_SHORT_US * CLOCKS_PER_US, 2 * RS_SHORT_US * CLOCKS_PER_US);
      rs_require_prediction("randoms, compressed");
      rs_frames("randoms, compressed", groups);
      tags = 0;
      foreach (env.lm.words[i]) begin
        if (env.lm.words[i][63:62] == LM_TAG && env.lm.words[i][61:58] == TAG_RANDOMS) tags++;
      end
      if (tags != env.lm.live_all.size() - env.lm.live_words.size()) begin
        env.fail($sformatf("randoms, compressed: %0d randoms tags in the stream, %0d randoms words taken",
                           tags, env.lm.live_all.size() - env.lm.live_words.size()));
      end
      if (env.counters[CNT_LM_PACKED_WORDS] == 0) env.fail("randoms, compressed: no packed word");
    endtask
