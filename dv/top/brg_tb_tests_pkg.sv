// =============================================================================
// brg_tb_tests_pkg.sv : top-level test sequences
// =============================================================================

package brg_tb_tests_pkg;

  import brg_pkg::*;
  import brg_reg_pkg::*;
  import brg_model_pkg::*;
  import brg_tb_pkg::*;
  import brg_tb_env_pkg::*;

  localparam longint unsigned CLOCKS_PER_US = 360;

  // fine table entries, 16 bits in 1/65536 of a period
  localparam int     FINE_ENTRY_MAX  = (1 << FINE_W) - 1;
  localparam longint FINE_ROUND_HALF = longint'(1) << (FINE_EXTRA_W - 1);
  localparam int     CD_LOG2_LOW     = 12;
  localparam int     CD_LOG2_HIGH    = 24;

  // Edges from the one that completes the CTRL write to the first at which the new RUN
  // value classifies an accepted import beat
  localparam int RUN_EDGE_OFFSET = 1;

  // an import beat the test places, by the time base value of the edge meant to take it
  typedef struct {
    longint unsigned due;
    bit              single;
    int              crystal;
    int              energy;
    int              phase;
  } planned_beat_t;

  // one table entry written through the window
  typedef struct {
    bit [3:0] sel;
    int       addr;
    int       value;
  } table_entry_t;

  // an import beat as the block took it
  typedef struct {
    longint unsigned taken;
    longint unsigned due;
    int              index;
    bit [LINK_W-1:0] data;
  } taken_beat_t;

  class brg_tests;
    brg_env   env;
    brg_knobs knobs;
    vif_t     vif;

    // ---- cover points ---------------------------------------------------------
    covergroup cg_layer_path with function sample(int path);
      cp_path : coverpoint path {
        bins local_prompt   = {0};
        bins import_prompt  = {1};
        bins layer_time_tag = {2};
        bins layer_delayed  = {3};
      }
    endgroup

    covergroup cg_tdc_order with function sample(int order_case);
      cp_case : coverpoint order_case {
        bins later_in_window  = {0};
        bins later_outside    = {1};
        bins older_behind     = {2};
        bins old_then_reverse = {3};
      }
    endgroup

    covergroup cg_ics with function sample(int outcome);
      cp_outcome : coverpoint outcome {
        bins recovered        = {0};
        bins unpaired         = {1};
        bins opener_watermark = {2};
        bins recovered_pair   = {3};
      }
    endgroup

    function new(vif_t vif);
      this.vif = vif;
      knobs    = new();
      cg_layer_path = new();
      cg_tdc_order  = new();
      cg_ics        = new();
      cg_ics_join   = new();
      cg_ics_reject = new();
      cg_ics_case   = new();
      cg_lt         = new();
      cg_lt_load    = new();
      cg_walk_case  = new();
    endfunction

    // ---- helpers ---------------------------------------------------------------
    function void imports(int count, bit [7:0] owned);
      knobs.num_imports   = count;
      knobs.import_enable = 8'((1 << count) - 1);
      knobs.import_owned  = owned & knobs.import_enable;
    endfunction

    task preset_time(longint unsigned value);
      bit [31:0] status;
      bit [31:0] irq_status;
      env.reg_write(REG_TIME_PRESET_L, value[31:0]);
      env.reg_write(REG_TIME_PRESET_H, 32'(value[43:32]));
      env.wait_idle();
      env.apb.read(REG_STATUS, status);
      env.reg_write(REG_CMD, 32'(1) << CMD_TIME_LOAD);
      env.time_loaded(value);
      env.apb.read(REG_IRQ_STATUS, irq_status);
      if (irq_status[IRQ_TIME_IGNORED]) begin
        env.fail($sformatf("TIME_LOAD ignored, STATUS 0x%08h read just before", status));
      end
      env.check_time();
    endtask

    // a directed local photon at a coarse time and sub-period phase
    function void photon(int block, int crystal, real kev, longint unsigned coarse, int phase);
      env.scanner.add_local(block, crystal, kev, (coarse << FRAC_W) + phase, 4);
    endfunction

    function void remote(int imp, longint unsigned coarse, int phase, real kev);
      env.scanner.add_remote(imp, env.scanner.sector_of(imp), (coarse << FRAC_W) + phase, kev);
    endfunction

    // Fraction that a FINE entry adds to a timestamp with WALK_EN clear, in 1/4096 of
    // a period. It reaches 4096 for the entries that round up into the next period.
    function longint fine_fraction(int block, int code);
      return (longint'(env.mcfg.fine[block * 128 + code]) + FINE_ROUND_HALF) >> FINE_EXTRA_W;
    endfunction

    // Reset held for six clocks, and the environment's records of the run cleared. The
    // traffic stops before the release because the time base restarts, and a generator
    // call in the first clock after a release between edges would read now as all ones.
    task hold_reset();
      env.imp[0].enable = 0;
      vif.rst_n <= 1'b0;
      repeat (6) @(posedge vif.clk);
      env.traffic_on = 0;
      env.model.reset();
      env.mcfg.reset_registers();
      env.lm.words.delete();
      env.lm.nows.delete();
      env.exp.beats.delete();
      env.exp.nows.delete();
      env.imp[0].sent_any = 0;
    endtask

    task measure_latency();
      longint max_latency;
      longint latency;
      int p;
      max_latency = 0;
      p = 0;
      foreach (env.lm.words[i]) begin
        if (env.lm.words[i][63:62] == LM_PROMPT && p < env.model.prompt.pairs.size()) begin
          latency = coarse_diff(env.lm.nows[i], env.model.prompt.pairs[p].later);
          if (latency > max_latency) max_latency = latency;
          p++;
        end
      end
      $display("coincidence latency from the later trigger: max %0d clocks (%.2f us), limit 8 us",
               max_latency, real'(max_latency) / 360.0);
      if (max_latency > 8 * CLOCKS_PER_US) env.fail("coincidence latency above 8 us");
    endtask

    // format words of the RUN rises, which the environment checks on its own
    function int format_words();
      int count;
      count = 0;
      foreach (env.lm.words[i]) begin
        if (env.lm.words[i][63:62] == LM_TAG && env.lm.words[i][61:58] == TAG_FORMAT) count++;
      end
      return count;
    endfunction

    // ---- tests -------------------------------------------------------------------
    task run(string name);
      env = new(vif, knobs);
      if (!knobs.randomize()) $fatal(1, "knob randomization failed");
      void'($value$plusargs("VECTORS=%s", env.vector_file));
      knobs.random_init = $test$plusargs("RANDOM_INIT");
      case (name)
        "smoke":             test_smoke();
        "ics_unpaired_train": test_ics_unpaired_train();
        "ics_rated_load":    test_ics_rated(200, 1);
        "ics_rated_load_long": test_ics_rated(2000, 1);
        "ics_rated_off":     test_ics_rated(200, 0);
        "ics_idle_gate":     test_ics_idle_gate();
        "main_one_import":   test_main(1, 8'h01, 150);
        "main_eight_imports": test_main(8, 8'hff, 150);
        "import_ownership":  test_ownership();
        "backpressure":      test_backpressure();
        "window_edges":      test_window_edges();
        "orphans":           test_orphans();
        "tdc_coarse_wrap":   test_time_preset(64'h00_0000_3ff_f000 - 64'd1000, 120);
        "time_wrap_44":      test_time_preset(64'hfff_ffff_ffff - 64'd30000, 150);
        "pileup_store_wrap": test_pileup_wrap();
        "stop_drain":        test_stop_drain();
        "time_sync_run":     test_time_sync_run();
        "import_silent":     test_import_silent(300);
        "import_silent_long": test_import_silent(3000);
        "triple_no_partner": test_triple();
        "reset_mid_traffic": test_reset_mid_traffic();
        "power_10pct":       test_power();
        "rated_load":        test_rated(200);
        "rated_load_long":   test_rated(2000);
        "time_tags":         test_time_tags();
        "gate_tags":         test_gate_tags();
        "snapshots":         test_snapshots();
        "lm_drops":          test_lm_drops();
        "lm_drop_delayed":   test_lm_drop_delayed();
        "import_errors":     test_import_errors();
        "import_never":      test_import_never();
        "import_rejoin":     test_import_rejoin();
        "histograms":        test_histograms();
        "pileup_first":      test_pileup_first();
        "kernel_types":      test_kernel_types();
        "tail_ramp":         test_tail_ramp();
        "pedestal_step":     test_pedestal_step();
        "pileup_index_wrap": test_pileup_index_wrap();
        "cd_build_clamp":    test_cd_build_clamp();
        "idle":              test_idle();
        "run_edge_import":   test_run_edge_import();
        "delayed_clear":     test_delayed_clear();
        "delayed_clear_burst": test_delayed_clear_burst();
        "hist_halves":       test_hist_halves();
        "table_neighbours":  test_table_neighbours();
        "store_shared_words": test_store_shared_words();
        "stale_store_wrap":  test_stale_store_wrap();
        "stale_service_limit": test_stale_service_limit();
        "stale_after_reset": test_stale_after_reset();
        "slow_rise_reject_both": test_slow_rise_reject_both();
        "pedestal_from_reset": test_pedestal_from_reset();
        "idle_time_load":    test_idle_time_load();
        "gating_modes":      test_gating_modes();
        "doi_rated_load":    test_doi_rated(200);
        "doi_rated_load_long": test_doi_rated(2000);
        "doi_format_switch": test_doi_format_switch();
        "doi_tables":        test_doi_tables();
        "doi_spectra":       test_doi_spectra();
        "doi_import_layer":  test_doi_import_layer();
        "doi_single_layer":  test_doi_single_layer();
        "tdc_out_of_order":  test_tdc_out_of_order();
        "stale_limit_write": test_stale_limit_write();
        "ics_windows":       test_ics_windows();
        "ics_rules":         test_ics_rules();
        "ics_enable_clear":  test_ics_enable_clear();
        "ics_full_buffer":   test_ics_full_buffer();
        "ics_coarse_wrap":   test_ics_coarse_wrap();
        "ics_reset":         test_ics_reset();
        "lt_restart_same_parity": test_lt_restart_same_parity();
        "lt_latency_limits":  test_lt_latency_limits();
        "lt_log2_write":      test_lt_log2_write();
        "lt_reset_mid_sweep": test_lt_reset_mid_sweep();
        "lt_idle":            test_lt_idle();
        "lt_run_edges":       test_lt_run_edges();
        "lt_retrigger":       test_lt_retrigger(0);
        "lt_retrigger_reject_both": test_lt_retrigger(1);
        "lt_coarse_wrap":     test_lt_coarse_wrap();
        "lt_ics":             test_lt_ics();
        "lt_rise_in_sweep":   test_lt_rise_in_sweep();
        "lt_run_in_clearing": test_lt_run_in_clearing();
        "lt_fall_while_waiting": test_lt_fall_while_waiting();
        "lt_rated_keep_first":       test_lt_rated(0, 150, 0, 150);
        "lt_rated_reject_both":      test_lt_rated(1, 150, 0, 150);
        "lt_rated_keep_first_long":  test_lt_rated(0, 40, 2, 40);
        "lt_rated_reject_both_long": test_lt_rated(1, 40, 2, 40);
        "lt_slow_consumer":          test_lt_slow_consumer(0);
        "lt_stalled_consumer":       test_lt_slow_consumer(15);
        "lt_slow_consumer_long":     test_lt_slow_consumer(0, 600, 715, 1);
        "lt_deadline":               test_lt_deadline();
        "lt_stop_sweep":             test_lt_stop_sweep();
        default: begin
          bit known;
          known = 0;
          pack_tests(name, known);
          if (!known) pack_cases(name, known);
          if (!known) rs_tests(name, known);
          if (!known) rs_cases(name, known);
          if (!known) rs_probe_tests(name, known);
          if (!known) lm_probe_tests(name, known);
          if (!known) walk_model_tests(name, known);
          if (!known) walk_tests(name, known);
          if (!known) fine_tests(name, known);
          if (!known) status_tests(name, known);
          if (!known) cg_tests(name, known);
          if (!known) cg_stale_tests(name, known);
          if (!known) idle_cmd_tests(name, known);
          if (!known) cg_quiet_tests(name, known);
          if (!known) ingest_tests(name, known);
          if (!known) stop_tests(name, known);
          if (!known) $fatal(1, "unknown test %s", name);
        end
      endcase
      env.report();
    endtask

    // ---- scatter recovery, load --------------------------------------------------
    localparam int ICS_FLOOR       = 1000;
    localparam int ICS_FULL_LOW    = 7000;
    localparam int TRAIN_ENERGY    = 4000;
    localparam int SCATTER_PERCENT = 30;

    // The specification gives no clock count from the sorter's watermark to the export
    // port, so export gaps take the allowance of the other export spacing checks.
    localparam int EXPORT_SLACK    = 8;

    localparam int ICS_COVER_RECOVERED = 0;
    localparam int ICS_COVER_UNPAIRED  = 1;
    localparam int ICS_COVER_WATERMARK = 2;
    localparam int ICS_COVER_PAIR      = 3;

    // partials from about 50 to 350 keV, blocks of one row adjacent
    function void recovery_knobs(bit enable);
      knobs.e_low = ICS_FULL_LOW;
      knobs.recovery(ICS_FLOOR);
      knobs.ics_enable = enable;
    endfunction

    // Widest gap between export beats of any kind while running. The first beat after
    // the RUN write also waits for the write to reach the sorter, so it is shown apart.
    function void check_export_gaps(string name, longint unsigned from, longint unsigned stop_time);
      longint unsigned previous;
      longint gap;
      longint widest;
      longint first;
      int beats;
      widest = 0;
      first  = -1;
      beats  = 0;
      foreach (env.exp.nows[i]) begin
        if (coarse_diff(env.exp.nows[i], from) < 0 || coarse_diff(env.exp.nows[i], stop_time) > 0) continue;
        if (beats == 0) first = coarse_diff(env.exp.nows[i], from);
        else begin
          gap = coarse_diff(env.exp.nows[i], previous);
          if (gap > widest) widest = gap;
        end
        previous = env.exp.nows[i];
        beats++;
      end
      if (beats > 0) begin
        gap = coarse_diff(stop_time, previous);
        if (gap > widest) widest = gap;
      end
      $display("%s: %0d export beats while running, widest gap %0d clocks, first beat %0d clocks after the RUN write, WM_INTERVAL %0d",
               name, beats, widest, first, env.mcfg.wm_interval);
      if (beats == 0 || first > env.mcfg.wm_interval + EXPORT_SLACK) begin
        env.fail($sformatf("%s: no export beat within %0d clocks of the RUN write", name,
                           env.mcfg.wm_interval + EXPORT_SLACK));
      end
      if (widest > env.mcfg.wm_interval + EXPORT_SLACK) begin
        env.fail($sformatf("%s: export silent for %0d clocks", name, widest));
      end
    endfunction

    // Every partial dropped as an opener leaves a watermark at its own time, unless
    // a beat at that time has left already. Either way the export holds a beat there.
    function void check_opener_watermarks(string name);
      bit seen[longint unsigned];
      int missing;
      foreach (env.exp.beats[i]) seen[longint'(env.exp.beats[i][TIME_W-1:0])] = 1;
      missing = 0;
      foreach (env.model.unpaired_q[k]) begin
        if (!seen.exists(env.model.unpaired_q[k].ts)) begin
          if (missing < 4) begin
            env.fail($sformatf("%s: no export beat at the time 0x%014h of unpaired partial %0d",
                               name, env.model.unpaired_q[k].ts, k));
          end
          missing++;
        end
      end
      $display("%s: %0d of %0d unpaired partials with an export beat at their time", name,
               env.model.unpaired_q.size() - missing, env.model.unpaired_q.size());
      if (missing > 4) env.fail($sformatf("%s: %0d partials without an export beat", name, missing));
      if (env.model.unpaired_q.size() > missing) cg_ics.sample(ICS_COVER_WATERMARK);
    endfunction

    // Clocks from the first due clock of each exported time to its export beat. The
    // port adds a fixed delay, so a dropped opener, released one to three clocks after
    // it is due, may leave at most two clocks later than the earliest single.
    function void check_partial_release(string name);
      longint unsigned ts;
      longint delay;
      longint single_first;
      longint partial_last;
      int partials;
      single_first = -1;
      partial_last = -1;
      partials     = 0;
      foreach (env.exp.beats[i]) begin
        ts = longint'(env.exp.beats[i][TIME_W-1:0]);
        if ((ts & 4095) == 0) continue;
        delay = coarse_diff(env.exp.nows[i], ((ts + 4095) >> FRAC_W) + env.mcfg.sort_latency);
        if (env.exp.beats[i][LINK_TYPE_LSB+:2] == LINK_SINGLE) begin
          if (single_first < 0 || delay < single_first) single_first = delay;
        end else begin
          if (delay > partial_last) partial_last = delay;
          partials++;
        end
      end
      $display("%s: export beat at most %0d clocks after the due clock for %0d dropped openers, at least %0d for singles",
               name, partial_last, partials, single_first);
      if (single_first < 0 || partials == 0) begin
        env.fail($sformatf("%s: no single or no dropped opener on the export", name));
      end else if (partial_last > single_first + 2) begin
        env.fail($sformatf("%s: a dropped opener left %0d clocks after the earliest single", name,
                           partial_last - single_first));
      end
    endfunction

    // prompt pairs with a recovered local member
    function int recovered_pairs();
      bit recovered[int];
      int count;
      foreach (env.model.local_q[i]) begin
        if (env.model.local_q[i].recovered) recovered[env.model.local_q[i].trig_id] = 1;
      end
      count = 0;
      foreach (env.model.prompt.pairs[p]) begin
        if (recovered.exists(env.model.prompt.pairs[p].id_a) ||
            recovered.exists(env.model.prompt.pairs[p].id_b)) begin
          count++;
        end
      end
      if (count > 0) cg_ics.sample(ICS_COVER_PAIR);
      return count;
    endfunction

    // One block sends partials that have no partner, and other blocks an occasional
    // photon with a remote partner. Each partial is dropped as unpaired at its release.
    task test_ics_unpaired_train();
      localparam int TRAIN_US      = 150;
      localparam int TRAIN_SPACING = 200;
      localparam int TRAIN_BLOCK   = 3;
      localparam int PAIR_EVERY    = 9;
      localparam int LEAD          = 400;
      int partials;
      int photons;
      int block;
      longint unsigned t0;
      longint unsigned t;
      longint unsigned stop_now;

      imports(2, 8'h03);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      knobs.wm_cadence      = 64;
      recovery_knobs(1);
      env.bring_up();
      env.set_run(1);

      // Photons are placed a little ahead of time, so that the lanes never hold
      // the whole train of pending pulses.
      partials = TRAIN_US * int'(CLOCKS_PER_US) / TRAIN_SPACING;
      photons  = 0;
      t0       = vif.now + LEAD;
      for (int k = 0; k < partials; k++) begin
        t = t0 + longint'(TRAIN_SPACING * k);
        while (coarse_diff(t, vif.now) > LEAD) @(posedge vif.clk);
        env.place_partial(TRAIN_BLOCK, (37 * k + 5) % 256, TRAIN_ENERGY, t, (613 * k) % 4096);
        if (k % PAIR_EVERY == PAIR_EVERY - 1) begin
          block = (TRAIN_BLOCK + 1 + photons % 7) % NUM_BLOCKS;
          photon(block, (53 * k) % 256, 511.0, t + 100, (877 * k) % 4096);
          remote(photons % 2, t + 101, 300, 511.0);
          photons++;
        end
      end
      repeat (2 * LEAD) @(posedge vif.clk);
      env.drain_and_check();
      stop_now = (env.run_start_now + env.run_cycles) & COARSE_MASK;

      $display("unpaired train: %0d partials of block %0d every %0d clocks, %0d photons with partners",
               partials, TRAIN_BLOCK, TRAIN_SPACING, photons);
      $display("unpaired train: ICS_UNPAIRED %0d, ICS_RECOVERED %0d, %0d prompt pairs predicted",
               env.counters[CNT_ICS_UNPAIRED], env.counters[CNT_ICS_RECOVERED],
               env.model.prompt.pairs.size());
      if (env.counters[CNT_ICS_UNPAIRED] != 32'(partials)) begin
        env.fail($sformatf("ICS_UNPAIRED reads %0d, %0d partials sent", env.counters[CNT_ICS_UNPAIRED],
                           partials));
      end
      if (env.counters[CNT_ICS_RECOVERED] != 0) env.fail("a partial of one block was recovered");
      if (env.model.prompt.pairs.size() != photons) begin
        env.fail($sformatf("%0d prompt pairs predicted for %0d photons with partners",
                           env.model.prompt.pairs.size(), photons));
      end
      check_export_gaps("unpaired train", env.run_start_now, stop_now);
      check_opener_watermarks("unpaired train");
      check_partial_release("unpaired train");
      measure_latency();
      if (env.counters[CNT_ICS_UNPAIRED] > 0) cg_ics.sample(ICS_COVER_UNPAIRED);
    endtask

    // Rated load with a share of the photons scattering into an adjacent block. The
    // recovered count is compared with the scanner's count of joins among the deposits
    // that pile-up leaves, within three standard deviations and a tenth of it.
    task test_ics_rated(int microseconds, bit enable);
      scatter_expect_t x;
      string name;
      real tolerance;
      real fraction;
      name = enable ? "scatter recovery" : "recovery off";
      knobs.scatter_percent = SCATTER_PERCENT;
      recovery_knobs(enable);
      rated_run(microseconds, enable ? "rated load with scatter recovery" :
                                       "rated load with scatter, recovery off");
      x = env.scanner.scatter_expectation(env.mcfg.e_low, env.mcfg.e_high,
                                          enable ? env.mcfg.ics_e_low : 65536,
                                          env.mcfg.ics_window, env.mcfg.ics_adj,
                                          4 * env.mcfg.pileup_len, env.mcfg.reject_both);
      tolerance = 3.0 * $sqrt(real'(x.surviving_joins)) + 0.1 * real'(x.surviving_joins);
      fraction  = (x.photons > 0) ? real'(env.counters[CNT_ICS_RECOVERED]) / real'(x.photons) : 0.0;
      $display("%s: %0d scatter photons in %0d us, recovered fraction %.4f, scanner %.4f before pile-up, %.4f after",
               name, x.photons, microseconds, fraction, x.fraction,
               (x.photons > 0) ? real'(x.surviving_joins) / real'(x.photons) : 0.0);
      $display("%s: ICS_RECOVERED %0d, scanner %0d joins past pile-up (%0d before), tolerance %.1f",
               name, env.counters[CNT_ICS_RECOVERED], x.surviving_joins, x.expected_joins,
               tolerance);
      if (!enable) begin
        x = env.scanner.scatter_expectation(env.mcfg.e_low, env.mcfg.e_high, env.mcfg.ics_e_low,
                                            env.mcfg.ics_window, env.mcfg.ics_adj,
                                            4 * env.mcfg.pileup_len, env.mcfg.reject_both);
        $display("recovery off: with ICS_EN set the scanner would give %0d joins past pile-up (fraction %.4f before)",
                 x.surviving_joins, x.fraction);
      end else if (real'(env.counters[CNT_ICS_RECOVERED]) > real'(x.surviving_joins) + tolerance ||
                   real'(env.counters[CNT_ICS_RECOVERED]) < real'(x.surviving_joins) - tolerance) begin
        env.fail("recovered count outside the tolerance of the scanner's expectation");
      end
      if (x.photons == 0) env.fail("no scatter photons made");
      if (!enable && env.counters[CNT_ICS_RECOVERED] + env.counters[CNT_ICS_UNPAIRED] != 0) begin
        env.fail("partials in the sorter with recovery off");
      end
      if (env.counters[CNT_ICS_RECOVERED] > 0) cg_ics.sample(ICS_COVER_RECOVERED);
      $display("%s: %0d prompt pairs predicted with a recovered member", name, recovered_pairs());
      measure_latency();
    endtask

    // Idle runs with ICS_EN clear and set must open the sorter's core gate in the same
    // clocks, as the pair check loads only when the two oldest entries change. A first
    // run is not compared, so that both compared runs start from a stopped sorter.
    task test_ics_idle_gate();
      localparam int INTERVALS = 84;
      localparam int SETTLE    = 4000;
      longint counts[3];
      longint start;
      int clocks;

      imports(8, 8'hff);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      knobs.wm_cadence      = int'(CLOCKS_PER_US);
      recovery_knobs(0);
      env.bring_up();
      env.reg_write(REG_CG_CTRL, 32'(1) << CG_ENABLE);
      clocks = INTERVALS * env.mcfg.wm_interval;
      for (int phase = 0; phase < 3; phase++) begin
        knobs.ics_enable = (phase == 2);
        env.set_run(1);
        start = vif.sort_gate_clocks;
        repeat (clocks) @(posedge vif.clk);
        counts[phase] = vif.sort_gate_clocks - start;
        if (phase == 2) break;
        env.set_run(0);
        env.wait_idle();
        repeat (SETTLE) @(posedge vif.clk);
      end
      env.drain_and_check();

      $display("idle gate: sorter gate enable high in %0d clocks with ICS_EN clear, %0d with ICS_EN set, of %0d (first run %0d)",
               counts[1], counts[2], clocks, counts[0]);
      if (counts[1] == 0) env.fail("idle gate: the sorter's gate enable was never seen high");
      if (counts[2] != counts[1]) begin
        env.fail($sformatf("idle gate: ICS_EN opens the sorter's gate in %0d more clocks",
                           counts[2] - counts[1]));
      end
      if (env.counters[CNT_TRIGGERS] != 0 || env.counters[CNT_TAIL_TRIGGERS] != 0) begin
        env.fail("idle gate: triggers on lane noise");
      end
      if (env.counters[CNT_ICS_UNPAIRED] != 0 || env.counters[CNT_ICS_RECOVERED] != 0) begin
        env.fail("idle gate: scatter counters moved without events");
      end
      foreach (env.exp.beats[i]) begin
        if (env.exp.beats[i][LINK_TYPE_LSB+:2] != LINK_WATERMARK) begin
          env.fail($sformatf("idle gate: export beat %0d is not a watermark", i));
          break;
        end
      end
    endtask

    // kernel, tables, a few pulses with hits and one import
    task test_smoke();
      longint unsigned t;
      imports(1, 8'h01);
      knobs.pileup_percent = 0;
      env.bring_up();
      env.set_run(1);
      env.reg_write(REG_TBL_DATA, 32'd0, 1);
      t = vif.now + 200;
      for (int k = 0; k < 6; k++) begin
        photon(k % 8, 17 * k + 3, 511.0, t + 300 * k, 1000 * k);
        remote(0, t + 300 * k + 1, 500, 505.0);
      end
      repeat (3000) @(posedge vif.clk);
      env.drain_and_check();
    endtask

    // traffic with every gate open, then with alternate units forced open, then gated
    task test_gating_modes();
      localparam int PHASE_US = 40;
      imports(4, 8'h0f);
      knobs.local_rate_khz  = 2000;
      knobs.import_rate_khz = 1000;
      env.bring_up();
      env.reg_write(REG_CG_CTRL, 32'd0);
      env.set_run(1);
      env.run_traffic(int'(PHASE_US * CLOCKS_PER_US));
      env.reg_write(REG_CG_CTRL, (32'h555 << CG_FORCE_LSB) | (32'(1) << CG_ENABLE));
      env.run_traffic(int'(PHASE_US * CLOCKS_PER_US));
      env.reg_write(REG_CG_CTRL, (32'h2aa << CG_FORCE_LSB) | (32'(1) << CG_ENABLE));
      env.run_traffic(int'(PHASE_US * CLOCKS_PER_US));
      env.reg_write(REG_CG_CTRL, 32'(1) << CG_ENABLE);
      env.run_traffic(int'(PHASE_US * CLOCKS_PER_US));
      env.drain_and_check();
    endtask

    task test_main(int count, bit [7:0] owned, int microseconds);
      imports(count, owned);
      env.bring_up();
      env.set_run(1);
      env.run_traffic(int'(microseconds * CLOCKS_PER_US));
      env.drain_and_check();
      measure_latency();
    endtask

    // import 0 disabled, 1 enabled not owned, 2 owned
    task test_ownership();
      knobs.num_imports   = 3;
      knobs.import_enable = 8'b0000_0110;
      knobs.import_owned  = 8'b0000_0100;
      env.bring_up();
      env.set_run(1);
      env.imp[0].enable = 1;
      fork
        env.run_traffic(int'(120 * CLOCKS_PER_US));
        begin
          repeat (int'(120 * CLOCKS_PER_US)) begin
            @(posedge vif.clk);
            if (vif.s_imp_tready[0] !== 1'b0) begin
              env.fail("disabled import 0 raised tready");
              break;
            end
          end
        end
      join
      env.imp[0].enable = 0;
      env.drain_and_check();
      if (env.model.prompt.count[COINC_CNT_ELSEWHERE] == 0) env.fail("no pair formed elsewhere");
    endtask

    task test_backpressure();
      imports(2, 8'h03);
      knobs.lm_ready_percent  = 30;
      knobs.exp_ready_percent = 30;
      env.bring_up();
      env.set_run(1);
      env.run_traffic(int'(120 * CLOCKS_PER_US));
      env.drain_and_check();
    endtask

    // noise-free pulses repeat their energy exactly, so edges can be set from a first pass
    task test_window_edges();
      longint unsigned t;
      int low_energy;
      int high_energy;
      int found;
      imports(1, 8'h01);
      knobs.noise_sigma = 0.0;
      knobs.drift_codes = 0.0;
      env.bring_up();
      env.scanner.noise_on = 0;
      env.set_run(1);
      t = vif.now + 200;
      photon(2, 100, 400.0, t, 0);
      photon(5, 140, 600.0, t + 400, 0);
      repeat (2500) @(posedge vif.clk);
      env.model.join_all(vif.now);
      found = 0;
      foreach (env.model.local_q[i]) begin
        if (((env.model.local_q[i].crystal >> 8) & 7) == 2) begin
          low_energy = env.model.local_q[i].energy;
          found++;
        end
        if (((env.model.local_q[i].crystal >> 8) & 7) == 5) begin
          high_energy = env.model.local_q[i].energy;
          found++;
        end
      end
      if (found != 2) begin
        env.fail("window edges: first pass did not give two singles");
        return;
      end
      $display("window edges: E_LOW %0d, E_HIGH %0d", low_energy, high_energy);
      env.reg_write(REG_E_LOW, 32'(low_energy));
      env.reg_write(REG_E_HIGH, 32'(high_energy));

      // the same pulses sit on the edges, brighter and dimmer ones fall outside
      t = vif.now + 200;
      photon(2, 100, 400.0, t, 0);
      photon(5, 140, 600.0, t + 400, 0);
      photon(3, 100, 399.0, t + 800, 0);
      photon(6, 140, 601.0, t + 1200, 0);
      remote(0, t + 1, 0, 511.0);
      remote(0, t + 401, 0, 511.0);
      remote(0, t + 801, 0, 511.0);
      remote(0, t + 1201, 0, 511.0);
      repeat (4000) @(posedge vif.clk);
      env.drain_and_check();
    endtask

    // hits without pulses and pulses without hits
    task test_orphans();
      longint unsigned t;
      tdc_word_t w;
      imports(1, 8'h01);
      env.bring_up();
      env.set_run(1);
      t = vif.now + 300;
      for (int k = 0; k < 8; k++) begin
        w.word = {3'(k), 7'(k * 9), 22'(t + 500 * k)};
        w.due  = t + 500 * k + 3;
        env.scanner.tdc_q.push_back(w);
        photon(k, 60 + k, 511.0, t + 500 * k + 250, 0);
        env.scanner.tdc_q.delete(env.scanner.tdc_q.size() - 1);
        remote(0, t + 500 * k + 250, 100, 511.0);
      end

      // Random traffic starts once the directed pulses are through, because a random
      // photon piling up with one or bringing a hit near it would take away an orphan.
      repeat (300 + 8 * 500 + 400) @(posedge vif.clk);
      env.run_traffic(int'(60 * CLOCKS_PER_US));
      env.drain_and_check();
      $display("orphans: %0d ADC, %0d TDC, %0d pile-up", env.model.match.adc_orphan,
               env.model.match.tdc_orphan, env.model.pulse.pileups);
      if (env.model.match.adc_orphan < 8) env.fail("fewer ADC orphans than directed");
      if (env.model.match.tdc_orphan < 8) env.fail("fewer TDC orphans than directed");
    endtask

    task test_time_preset(longint unsigned value, int microseconds);
      longint unsigned wrap;
      imports(2, 8'h03);
      env.bring_up();
      preset_time(value);
      env.set_run(1);

      // a pair whose window is open across the next hit coarse wrap
      wrap = (((value >> HIT_COARSE_W) + 1) << HIT_COARSE_W) & COARSE_MASK;
      photon(3, 45, 511.0, (wrap - 2) & COARSE_MASK, 3000);
      remote(0, (wrap + 1) & COARSE_MASK, 200, 511.0);
      env.run_traffic(int'(microseconds * CLOCKS_PER_US));
      env.drain_and_check();
    endtask

    // a close pair whose samples straddle the 512-sample store wrap, under both policies
    task test_pileup_wrap();
      longint target;
      longint unsigned t;
      imports(1, 8'h01);
      env.bring_up();
      for (int policy = 0; policy < 2; policy++) begin
        knobs.reject_both = policy[0];
        env.set_run(1);
        target = ((env.model.ingest.index / 512) + 2) * 512 - 3;
        t = vif.now + 4 * (target - env.model.ingest.index);
        photon(4, 77, 511.0, t, 0);
        photon(4, 180, 480.0, t + 4 * 6, 2048);
        photon(1, 30, 511.0, t + 4 * 300, 0);
        remote(0, t, 0, 511.0);
        remote(0, t + 4 * 300, 0, 511.0);
        // The photons lie up to two store turns ahead, and a stop with remote
        // singles still in flight loses them by design, so the round waits.
        repeat (int'(24 * CLOCKS_PER_US)) @(posedge vif.clk);
        env.set_run(0);
        env.wait_idle();
        repeat (int'(2 * CLOCKS_PER_US)) @(posedge vif.clk);
      end
      env.set_run(1);
      env.drain_and_check();
      if (env.model.pulse.pileups < 3) env.fail("pile-up pairs were not rejected as directed");
    endtask

    // stop under hit traffic, reach IDLE, read tables back
    task test_stop_drain();
      int data[$];
      tdc_word_t w;
      imports(1, 8'h01);
      env.bring_up();
      env.set_run(1);
      env.run_traffic(int'(40 * CLOCKS_PER_US));
      for (int k = 0; k < 400; k++) begin
        w.word = {3'(k % 8), 7'(k % 128), 22'(vif.now + k)};
        w.due  = vif.now + k + 2;
        env.scanner.tdc_q.push_back(w);
      end
      repeat (100) @(posedge vif.clk);
      env.set_run(0);

      // The link goes on sending while the block is stopped, so singles in flight are
      // discarded now. Held back, they would arrive after the restart behind the merge
      // output and be dropped as order errors.
      env.imp[0].enable = 1;
      repeat (env.imp[0].link_delay + 800) @(posedge vif.clk);
      env.imp[0].enable = 0;

      // Sorter watermarks go on for L + 1056 periods past the last single, and each one
      // clears STATUS.IDLE on its way, so the tables are read once they have stopped.
      repeat (env.mcfg.sort_latency + 1056 + 2 * env.mcfg.wm_interval) @(posedge vif.clk);
      env.wait_idle();
      env.apb.write(REG_TBL_SEL, 32'(TBL_FINE));
      env.apb.write(REG_TBL_ADDR, 32'd0);
      env.apb.table_read(TBL_FINE, 0, 256, data);
      foreach (data[i]) begin
        if (data[i] != env.mcfg.fine[i]) begin
          env.fail($sformatf("FINE[%0d] reads %0d, written %0d", i, data[i], env.mcfg.fine[i]));
          break;
        end
      end
      env.apb.table_read(TBL_GAIN, 512, 256, data);
      foreach (data[i]) begin
        if (data[i] != env.mcfg.gain[512+i]) begin
          env.fail($sformatf("GAIN[%0d] reads %0d, written %0d", 512 + i, data[i],
                             env.mcfg.gain[512+i]));
          break;
        end
      end
      if (env.apb.table_refusals > 0) begin
        env.fail($sformatf("%0d table accesses refused although RUN was clear and the block drained",
                           env.apb.table_refusals));
      end
      env.set_run(1);
      env.drain_and_check();
    endtask

    // time_sync while running is ignored and flagged
    task test_time_sync_run();
      bit [31:0] irq_status;
      bit [31:0] low;
      longint unsigned time_before;
      imports(1, 8'h01);
      env.bring_up();
      env.set_run(1);
      fork
        env.run_traffic(int'(60 * CLOCKS_PER_US));
        begin
          repeat (int'(20 * CLOCKS_PER_US)) @(posedge vif.clk);
          time_before = vif.now;
          vif.time_sync <= 1'b1;
          repeat (4) @(posedge vif.clk);
          vif.time_sync <= 1'b0;
          env.apb.read(REG_TIME_NOW_L, low);
          if (coarse_diff(longint'(low), time_before & 32'hffff_ffff) < 0) begin
            env.fail("time base moved back on time_sync during RUN");
          end
          env.apb.read(REG_IRQ_STATUS, irq_status);
          if (!irq_status[IRQ_TIME_IGNORED]) env.fail("IRQ_TIME_IGNORED not set");
        end
      join
      env.drain_and_check();
    endtask

    // one import carries no singles for a long stretch, only watermarks
    task test_import_silent(int microseconds);
      imports(2, 8'h03);
      knobs.wm_cadence = 300;
      env.bring_up();
      env.set_run(1);
      env.scanner.knobs.import_rate_khz = 0;
      fork
        env.run_traffic(int'(microseconds * CLOCKS_PER_US));
        begin
          // singles for import 1 go away for the whole run
          repeat (int'(microseconds * CLOCKS_PER_US) / 64) begin
            repeat (64) @(posedge vif.clk);
            env.scanner.remote_q[1].delete();
          end
        end
      join
      env.drain_and_check();
      if (env.imp[1].singles != 0) env.fail("silent import sent singles");
      measure_latency();
    endtask

    // opener from a sector outside the fan, then a local single, then a valid import
    task test_triple();
      longint unsigned t;
      imports(2, 8'h03);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      env.bring_up();
      env.reg_write(REG_FAN, 32'hffff & ~(32'd1 << ((env.scanner.sector_of(0) -
                                                       knobs.sector_id) & 15)));
      env.set_run(1);
      t = vif.now + 300;
      for (int k = 0; k < 4; k++) begin
        remote(0, t + 600 * k, 0, 511.0);
        photon(k, 90, 511.0, t + 600 * k, 1500);
        remote(1, t + 600 * k + 1, 0, 511.0);
      end
      repeat (3000) @(posedge vif.clk);
      env.drain_and_check();
      if (env.model.prompt.count[COINC_CNT_MULT_IMPORT] < 4) begin
        env.fail("openers without partners were not counted as multiples");
      end
    endtask

    // reset under traffic, then an APB transfer and an import beat in the first clock
    task test_reset_mid_traffic();
      bit [LINK_W-1:0] beat;
      bit taken;
      imports(1, 8'h01);
      env.bring_up();
      env.set_run(1);
      fork
        env.run_traffic(int'(30 * CLOCKS_PER_US));
      join_none
      repeat (int'(15 * CLOCKS_PER_US)) @(posedge vif.clk);
      hold_reset();

      // reset ends between edges so that the first clock carries both accesses
      beat = env.imp[0].beat(LINK_WATERMARK, (64'd1 << FRAC_W), 0, 0);
      @(negedge vif.clk);
      vif.rst_n   = 1'b1;
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.pstrb   = 4'h0;
      vif.paddr   = REG_ID;
      vif.s_imp_tvalid[0] = 1'b1;
      vif.s_imp_tdata[LINK_W-1:0] = beat;
      env.imp[0].hold_external = 1;
      vif.now_offset = -longint'(vif.cycle) - 1;
      @(posedge vif.clk);
      taken = vif.s_imp_tready[0];
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (vif.pready !== 1'b1);
      if (vif.prdata !== BRG_ID_VALUE) begin
        env.fail($sformatf("ID reads 0x%08h in the first transfer after reset", vif.prdata));
      end
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;

      // imports leave reset disabled, so the beat waits for IMPORT_CFG.EN
      if (taken !== 1'b0) begin
        env.fail($sformatf("import beat in the first clock after reset: tready %b", taken));
      end
      fork
        begin
          do @(posedge vif.clk); while (vif.s_imp_tready[0] !== 1'b1);
          env.model.import_beat(0, beat, vif.run);
          vif.s_imp_tvalid[0] <= 1'b0;
          env.imp[0].hold_external = 0;
        end
      join_none
      env.check_time();
      repeat (int'(16 * CLOCKS_PER_US)) @(posedge vif.clk);
      env.configure();
      env.set_run(1);
      env.run_traffic(int'(60 * CLOCKS_PER_US));
      env.drain_and_check();
    endtask

    // pulse engine enable duty at 10% of rated load
    task test_power();
      real    duty;
      longint enable_start[];
      longint window_start;
      longint window;
      string  met;
      string  missed;
      imports(1, 8'h01);
      knobs.local_rate_khz = 400;
      env.bring_up();

      // table loading opens the engine gate, so its clocks are cleared before the run
      env.reg_write(REG_CMD, 32'(1) << CMD_CNT_CLEAR);
      window_start = longint'(vif.cycle);
      enable_start = new[$size(vif.pe_enable_clocks)];
      foreach (enable_start[i]) enable_start[i] = vif.pe_enable_clocks[i];
      env.set_run(1);
      env.run_traffic(int'(200 * CLOCKS_PER_US));
      env.allow_losses = 0;
      env.check_export = 0;
      env.drain_and_check();
      duty = real'(env.counters[CNT_PE_BUSY]) / real'(env.run_cycles);
      $display("pulse engine enable duty at 10%% load: %.2f%% of %0d clocks, limit 20%%",
               100.0 * duty, env.run_cycles);
      if (duty >= 0.20) env.fail("pulse engine enable duty at 10% load is 20% or more");

      // every enable of the unit from the counter clear to the counter read
      window = longint'(vif.cycle) - window_start;
      foreach (enable_start[i]) begin
        real share = real'(vif.pe_enable_clocks[i] - enable_start[i]) / real'(window);
        $display("pulse engine %s: %.2f%% of %0d clocks", vif.pe_enable_names[i], 100.0 * share,
                 window);
        if (share < 0.20) met = {met, met == "" ? "" : ", ", vif.pe_enable_names[i]};
        else missed = {missed, missed == "" ? "" : ", ", vif.pe_enable_names[i]};
      end
      $display("pulse engine enables under 20%% at 10%% load: %s; at 20%% or more: %s", met,
               missed == "" ? "none" : missed);
    endtask

    // rated load: 4 M/s of local singles, and 32 M/s of import singles over eight
    // imports (random singles plus the partners of local photons)
    // rated load with the knobs set so far, checked for late singles and losses
    task rated_run(int microseconds, string label);
      imports(8, 8'hff);
      knobs.local_rate_khz  = 4000;
      knobs.import_rate_khz = 3600;
      knobs.pileup_percent  = 2;
      knobs.wm_cadence      = 300;
      env.bring_up();
      env.set_run(1);
      env.run_traffic(int'(microseconds * CLOCKS_PER_US));
      env.allow_losses = 1;
      env.drain_and_check();
      $display("%s: late %0d, queue overflow %0d, stale %0d, local overflow %0d", label,
               env.counters[CNT_SORT_LATE], env.counters[CNT_QUEUE_OVF],
               env.counters[CNT_STALE], env.counters[CNT_LOCAL_OVF]);
      if (env.counters[CNT_SORT_LATE] != 0) env.fail("late singles at rated load");
      if (env.counters[CNT_QUEUE_OVF] + env.counters[CNT_STALE] +
          env.counters[CNT_LOCAL_OVF] != 0) begin
        env.fail("losses beyond counted pile-up rejects at rated load");
      end
    endtask

    task test_rated(int microseconds);
      rated_run(microseconds, "rated load");
      $display("rated load: %0d triggers and %0d import singles in %0d us",
               env.counters[CNT_TRIGGERS], env.counters[CNT_IMPORT_SINGLES], microseconds);
      measure_latency();
    endtask

    // a general kernel on blocks 3 to 5 and an antisymmetric one on blocks 6 and 7
    task test_kernel_types();
      imports(1, 8'h01);
      env.bring_up();
      env.load_kernel(5, 24, KERNEL_OFFSET, KERNEL_SHIFT, KERNEL_GENERAL);
      env.load_kernel(6, 31, KERNEL_OFFSET, KERNEL_SHIFT, KERNEL_ANTISYMMETRIC);
      env.reg_write(REG_BLOCK_KERNEL, {4'd6, 4'd6, 4'd5, 4'd5, 4'd5, {3{4'(KERNEL_SLOT)}}});
      env.set_run(1);
      env.run_traffic(int'(60 * CLOCKS_PER_US));
      env.drain_and_check();
    endtask

    // ---- list mode: tags, snapshots and drops ------------------------------------

    // the CTRL value of the run with extra bits
    task set_ctrl_extra(bit [31:0] bits);
      env.ctrl_extra = bits;
      env.set_run(env.mcfg.run);
    endtask

    // clears tags and periodic snapshots, lets the output drain and checks the totals
    task finish_list_mode();
      set_ctrl_extra('0);
      $display("tags and periodic snapshots off at 0x%011h", env.apb.last_now);
      env.set_run(0);
      env.wait_idle();
      repeat (6000) @(posedge vif.clk);
      env.check_list_mode_totals();
    endtask

    // directed pairs on both sides of each tag time, in a 16-period window
    task test_time_tags();
      localparam int INTERVAL = 3000;
      longint unsigned t0;
      longint unsigned tag;
      imports(2, 8'h03);
      knobs.window         = 16;
      knobs.local_rate_khz = 300;
      env.bring_up();
      env.reg_write(REG_TAG_INTERVAL, INTERVAL);
      env.set_run(1);
      env.ctrl_extra = 32'(1) << CTRL_TAG_EN;
      env.set_run(1);
      t0 = env.apb.last_now;
      for (int k = 2; k < 14; k++) begin
        tag = t0 + k * INTERVAL;
        photon(k % 8, 40 + k, 511.0, tag - 6, 700);
        remote(k % 2, tag + 6, 300, 505.0);
        photon((k + 3) % 8, 90 + k, 511.0, tag + 3, 100);
        remote((k + 1) % 2, tag + 9, 900, 505.0);
      end
      env.run_traffic(int'(16 * INTERVAL));
      env.drain_and_check();
      finish_list_mode();

      // every deadline T0 + k * TAG_INTERVAL, none skipped
      if (env.time_tags.size() < 15) begin
        env.fail($sformatf("%0d time tags in %0d periods of interval %0d", env.time_tags.size(),
                           16 * INTERVAL, INTERVAL));
      end
      foreach (env.time_tags[k]) begin
        if (k == 0) begin
          if (coarse_diff(env.time_tags[0], t0) < INTERVAL ||
              coarse_diff(env.time_tags[0], t0) > INTERVAL + 2) begin
            env.fail($sformatf("first time tag 0x%011h, TAG_EN written at 0x%011h",
                               env.time_tags[0], t0));
          end
        end else if (coarse_diff(env.time_tags[k], env.time_tags[k-1]) != INTERVAL) begin
          env.fail($sformatf("time tag 0x%011h follows 0x%011h", env.time_tags[k],
                             env.time_tags[k-1]));
        end
      end
      if (env.counters[CNT_TIME_TAGS] != 32'(env.time_tags.size())) begin
        env.fail($sformatf("TIME_TAGS reads %0d, %0d seen", env.counters[CNT_TIME_TAGS],
                           env.time_tags.size()));
      end
    endtask

    // gating edges far apart give one tag each, two close edges lose the second
    task test_gate_tags();
      longint unsigned edge_now[$];
      bit edge_kind[$];
      int enabled_edges;
      int k;
      imports(1, 8'h01);
      knobs.local_rate_khz = 300;
      env.bring_up();
      env.ctrl_extra = (32'(1) << CTRL_GATE_RISE) | (32'(1) << CTRL_GATE_FALL);
      env.set_run(1);
      fork
        env.run_traffic(int'(90 * CLOCKS_PER_US));
        begin
          repeat (2000) @(posedge vif.clk);
          for (int e = 0; e < 8; e++) begin
            vif.gate_in <= !e[0];
            edge_now.push_back(vif.now);
            edge_kind.push_back(!e[0]);
            repeat (3500 + $urandom_range(0, 500)) @(posedge vif.clk);
          end

          // a second edge while the first tag is held
          vif.gate_in <= 1'b1;
          edge_now.push_back(vif.now);
          edge_kind.push_back(1'b1);
          repeat (40) @(posedge vif.clk);
          vif.gate_in <= 1'b0;
          repeat (4000) @(posedge vif.clk);

          // falling edges off
          env.ctrl_extra = 32'(1) << CTRL_GATE_RISE;
          env.set_run(1);
          vif.gate_in <= 1'b1;
          edge_now.push_back(vif.now);
          edge_kind.push_back(1'b1);
          repeat (4000) @(posedge vif.clk);
          vif.gate_in <= 1'b0;
        end
      join
      env.drain_and_check();
      finish_list_mode();

      // tags carry the clock in which the synchronized input changed
      enabled_edges = edge_now.size() + 1;
      k = 0;
      foreach (env.gate_tags[i]) begin
        while (k < edge_now.size() &&
               !(coarse_diff(env.gate_tags[i], edge_now[k]) inside {[1 : 4]})) begin
          k++;
        end
        if (k == edge_now.size()) begin
          env.fail($sformatf("gating tag 0x%011h matches no edge", env.gate_tags[i]));
          break;
        end
        if (env.gate_edges[i] != edge_kind[k]) begin
          env.fail($sformatf("gating tag 0x%011h: edge bit %0b", env.gate_tags[i],
                             env.gate_edges[i]));
        end
        k++;
      end
      $display("gating: %0d edges enabled, %0d tags seen, GATE_TAGS %0d, LM_DROP_TAG %0d",
               enabled_edges, env.gate_tags.size(), env.counters[CNT_GATE_TAGS],
               env.counters[CNT_LM_DROP_TAG]);
      if (env.gate_tags.size() != enabled_edges - 1) begin
        env.fail($sformatf("%0d gating tags seen, expected %0d", env.gate_tags.size(),
                           enabled_edges - 1));
      end
      if (env.counters[CNT_LM_DROP_TAG] != 1) begin
        env.fail($sformatf("LM_DROP_TAG reads %0d after an edge met a held tag",
                           env.counters[CNT_LM_DROP_TAG]));
      end
      if (!(env.counters[CNT_GATE_TAGS] inside {env.gate_tags.size(), enabled_edges})) begin
        env.fail($sformatf("GATE_TAGS reads %0d", env.counters[CNT_GATE_TAGS]));
      end
    endtask

    // values of a snapshot taken while idle equal the counters read just before
    task check_idle_snapshot(int number);
      bit [31:0] earlier[NUM_CNT];
      bit [31:0] value;
      int count;
      foreach (earlier[i]) env.apb.read_counter(i, earlier[i]);
      count = env.lm.words.size();
      env.reg_write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
      repeat (400) @(posedge vif.clk);
      env.scan_list_mode();
      if (env.snapshot_values.size() == 0) begin
        env.fail("no snapshot after CMD.SNAPSHOT");
        return;
      end
      if (env.snapshot_sequence[$] != number) begin
        env.fail($sformatf("snapshot sequence %0d, expected %0d", env.snapshot_sequence[$],
                           number));
      end
      for (int i = 0; i < NUM_CNT; i++) begin
        value = (i >= 50) ? 32'd0 : earlier[i];
        if (env.snapshot_values[$][i] != value) begin
          env.fail($sformatf("snapshot %0d counter %0d: %0d, read %0d earlier", number, i,
                             env.snapshot_values[$][i], value));
        end
      end
      if (env.lm.words.size() - count != NUM_CNT) begin
        env.fail($sformatf("%0d words after CMD.SNAPSHOT", env.lm.words.size() - count));
      end
    endtask

    task test_snapshots();
      localparam int INTERVAL = 6000;
      int earlier;
      int periodic;
      imports(2, 8'h03);
      knobs.local_rate_khz = 600;
      env.bring_up();
      env.set_run(1);
      env.run_traffic(int'(30 * CLOCKS_PER_US));
      env.drain_and_check();
      env.set_run(0);
      env.wait_idle();
      repeat (2000) @(posedge vif.clk);

      // on command while idle
      check_idle_snapshot(0);
      check_idle_snapshot(1);

      // three requests while the first is written make two snapshots
      earlier = env.snapshot_values.size();
      repeat (3) env.reg_write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
      repeat (600) @(posedge vif.clk);
      env.scan_list_mode();
      if (env.snapshot_values.size() - earlier != 2) begin
        env.fail($sformatf("three close requests made %0d snapshots",
                           env.snapshot_values.size() - earlier));
      end

      // periodic under traffic
      earlier = env.snapshot_values.size();
      env.reg_write(REG_SNAP_INTERVAL, INTERVAL);
      env.ctrl_extra = 32'(1) << CTRL_SNAP_PERIODIC;
      env.set_run(1);
      env.run_traffic(int'(8 * INTERVAL + 100));
      set_ctrl_extra('0);
      repeat (3000) @(posedge vif.clk);
      env.scan_list_mode();
      periodic = env.snapshot_values.size() - earlier;
      $display("periodic snapshots: %0d in %0d periods of interval %0d", periodic,
               8 * INTERVAL + 100, INTERVAL);
      if (periodic != 8) env.fail($sformatf("%0d periodic snapshots, expected 8", periodic));
      for (int k = earlier + 1; k < env.snapshot_values.size(); k++) begin
        foreach (env.snapshot_values[k][i]) begin
          if (i != CNT_PE_BUSY && env.snapshot_values[k][i] < env.snapshot_values[k-1][i]) begin
            env.fail($sformatf("snapshot %0d counter %0d went down", k, i));
          end
        end
        if (env.snapshot_values[k][CNT_SNAPSHOTS] != env.snapshot_values[k-1][CNT_SNAPSHOTS] + 1) begin
          env.fail($sformatf("snapshot %0d: SNAPSHOTS %0d after %0d", k,
                             env.snapshot_values[k][CNT_SNAPSHOTS],
                             env.snapshot_values[k-1][CNT_SNAPSHOTS]));
        end
      end
      env.check_list_mode_totals();
      if (env.counters[CNT_SNAPSHOTS] != 32'(env.snapshot_values.size())) begin
        env.fail($sformatf("SNAPSHOTS reads %0d, %0d seen", env.counters[CNT_SNAPSHOTS],
                           env.snapshot_values.size()));
      end
    endtask

    // the list-mode output stalls with pairs, tags and a snapshot queued
    task test_lm_drops();
      imports(2, 8'h03);
      knobs.local_rate_khz  = 1500;
      knobs.import_rate_khz = 600;
      knobs.true_percent    = 70;
      env.bring_up();
      env.lm_drops = 1;
      env.reg_write(REG_TAG_INTERVAL, 500);
      env.ctrl_extra = 32'(1) << CTRL_TAG_EN;
      env.set_run(1);
      fork
        env.run_traffic(int'(80 * CLOCKS_PER_US));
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
      env.drain_and_check();
      finish_list_mode();
      $display("list-mode drops: prompt %0d, delayed %0d, tags %0d, snapshot %0d",
               env.counters[CNT_LM_DROP_PROMPT], env.counters[CNT_LM_DROP_DELAYED],
               env.counters[CNT_LM_DROP_TAG], env.counters[CNT_LM_DROP_SNAPSHOT]);
      if (env.counters[CNT_LM_DROP_PROMPT] == 0) env.fail("the stall dropped no prompt word");
      if (env.counters[CNT_LM_DROP_SNAPSHOT] == 0) env.fail("the stall dropped no snapshot word");
      if (env.drop_tags < 2) env.fail($sformatf("%0d drop tags after two stalls", env.drop_tags));
    endtask

    // delayed pairs pile up behind a stalled list-mode output
    task test_lm_drop_delayed();
      localparam int PAIRS   = 120;
      localparam int STALLED = 100;
      localparam int SPACING = 200;
      bit [63:0] seen[$];
      int        position[$];
      int        tag_at;
      int        gap;
      int        dropped;
      int        waiting;
      longint unsigned t;
      longint unsigned stall_cycle;

      imports(1, 8'h01);
      knobs.pileup_percent = 0;
      env.bring_up();
      env.lm_drops = 1;
      env.set_run(1);
      env.lm.ready_percent = 0;
      stall_cycle = vif.cycle;

      // each import single meets its local partner only after DELAY_OFFSET
      t = vif.now + 200;
      for (int k = 0; k < PAIRS; k++) begin
        photon(k % 8, (37 * k + 5) % 256, 511.0, t + SPACING * k, (700 * k) % 4096);
        remote(0, t + SPACING * k + longint'(env.mcfg.delay_offset), 900, 505.0);
      end
      repeat (SPACING * STALLED) @(posedge vif.clk);
      env.lm.ready_percent = 100;
      repeat (SPACING * (PAIRS - STALLED) + 4000) @(posedge vif.clk);
      env.drain_and_check();
      finish_list_mode();

      foreach (env.lm.words[i]) begin
        if (env.lm.words[i][63:62] == LM_DELAYED) begin
          seen.push_back(env.lm.words[i]);
          position.push_back(i);
        end
      end
      dropped = int'(env.counters[CNT_LM_DROP_DELAYED]);
      $display("delayed drops: %0d predicted, %0d seen, LM_DROP_DELAYED %0d, prompt words %0d",
               env.model.delayed.pairs.size(), seen.size(), dropped,
               env.model.prompt.pairs.size());
      if (env.model.delayed.pairs.size() != PAIRS) begin
        env.fail($sformatf("%0d delayed pairs predicted, %0d directed",
                           env.model.delayed.pairs.size(), PAIRS));
      end
      if (dropped == 0) env.fail("the stall dropped no delayed word");
      if (env.counters[CNT_LM_DROP_PROMPT] != 0 || env.counters[CNT_LM_DROP_TAG] != 0 ||
          env.counters[CNT_LM_DROP_SNAPSHOT] != 0) begin
        env.fail("words other than delayed ones were dropped");
      end
      env.compare_with_drops(seen, env.model.delayed.pairs, dropped, "delayed");

      // the drops are one run, and a single drop tag sits where they were
      gap = 0;
      while (gap < seen.size() && seen[gap] == env.model.delayed.pairs[gap].word) gap++;
      for (int i = gap; i < seen.size(); i++) begin
        if (i + dropped >= env.model.delayed.pairs.size() ||
            seen[i] != env.model.delayed.pairs[i+dropped].word) begin
          env.fail($sformatf("delayed word %0d (%016h) is not the predicted one after the drops",
                             i, seen[i]));
          break;
        end
      end
      $display("delayed words: %0d before the drops, %0d after", gap, seen.size() - gap);
      // words that waited in the FIFO through the stall, such as the format word of the rise
      waiting = 0;
      for (int i = 0; position.size() > 0 && i < position[0]; i++) begin
        if (env.lm.cycles[env.cycle_index(i)] > stall_cycle) waiting++;
      end
      if (gap < 64 - waiting) begin
        env.fail($sformatf("first drop after %0d delayed words, the FIFO holds 64 and %0d words waited in it",
                           gap, waiting));
      end
      if (gap == seen.size()) env.fail("no delayed word formed after the stall");
      if (env.drop_tags != 1 || env.drop_tag_sum != longint'(dropped)) begin
        env.fail($sformatf("%0d drop tags carrying %0d, expected one carrying %0d", env.drop_tags,
                           env.drop_tag_sum, dropped));
      end
      tag_at = -1;
      foreach (env.lm.words[i]) begin
        if (env.lm.words[i][63:62] == LM_TAG && env.lm.words[i][61:58] == TAG_DROP) tag_at = i;
      end
      if (gap > 0 && gap < seen.size() && (tag_at < position[gap-1] || tag_at > position[gap])) begin
        env.fail($sformatf("drop tag at word %0d, outside the drops between words %0d and %0d",
                           tag_at, position[gap-1], position[gap]));
      end
    endtask

    // invalid types, beats older than their link and beats behind the merge output
    task test_import_errors();
      longint unsigned silent_at;
      imports(3, 8'h07);
      knobs.local_rate_khz = 500;
      env.bring_up();
      env.imp[0].error_percent    = 20;
      env.imp[1].disorder_percent = 20;
      env.imp[2].link_delay       = 700;
      env.expect_import_stale     = 1;
      env.set_run(1);
      fork
        env.run_traffic(int'(100 * CLOCKS_PER_US));
        begin
          repeat (int'(30 * CLOCKS_PER_US)) @(posedge vif.clk);

          // import 2 stops, goes stale, then offers beats behind the merge output
          silent_at = vif.cycle;
          env.imp[2].silent_from  = longint'(silent_at);
          env.imp[2].silent_until = longint'(silent_at) + 6000;
          repeat (6000 / 32) begin
            repeat (32) @(posedge vif.clk);
            env.scanner.remote_q[2].delete();
          end
          for (int k = 1; k <= 4; k++) begin
            env.imp[2].late_q.push_back(env.imp[2].beat(LINK_SINGLE,
                (env.imp[2].last_beat + 64'(k * 300)) & TIME_MASK, (env.imp[2].sector << 11) | k,
                16000));
          end
          repeat (3000 / 32) begin
            repeat (32) @(posedge vif.clk);
            env.scanner.remote_q[2].delete();
          end
        end
      join
      env.drain_and_check();
      $display("import errors sent: %0d invalid, %0d out of order, 4 behind the merge; IMPORT_ORDER %0d",
               env.imp[0].errors_sent, env.imp[1].disorder_sent, env.counters[CNT_IMPORT_ORDER]);
      if (env.imp[0].errors_sent == 0 || env.imp[1].disorder_sent == 0) begin
        env.fail("no protocol error was sent");
      end
    endtask

    // an enabled import that never sends goes stale and stops holding the merge
    task test_import_never();
      bit [31:0] status;
      bit [31:0] irq_status;
      imports(3, 8'h07);
      knobs.local_rate_khz = 600;
      env.bring_up();
      env.expect_import_stale = 1;
      env.set_run(1);
      env.imp[2].enable = 0;
      env.run_traffic(int'(60 * CLOCKS_PER_US));
      env.apb.read(REG_STATUS, status);
      env.apb.read(REG_IRQ_STATUS, irq_status);
      if (!status[STATUS_IMPORT_STALE+2] || status[STATUS_IMPORT_STALE+:2] != 0) begin
        env.fail($sformatf("STATUS 0x%08h: only import 2 should be stale", status));
      end
      if (!irq_status[IRQ_IMPORT_STALE]) env.fail("IRQ_STATUS.IMPORT_STALE clear");
      env.drain_and_check();
      if (env.model.prompt.pairs.size() == 0) env.fail("no prompt pairs predicted");
    endtask
    // STATUS.IMPORT_STALE bits, polled until they match or the bound runs out
    task wait_stale(bit [7:0] expected, int bound, bit delete_remote, output bit [31:0] status);
      for (int i = 0; i < bound; i += 64) begin
        env.apb.read(REG_STATUS, status);
        if (status[STATUS_IMPORT_STALE+:8] == expected) return;
        repeat (64) @(posedge vif.clk);
        if (delete_remote) env.scanner.remote_q[1].delete();
      end
      env.fail($sformatf("STATUS 0x%08h: IMPORT_STALE not %02h within %0d clocks", status,
                         expected, bound));
    endtask

    // import 1 goes stale by silence, comes back with a shorter link delay and rejoins
    task test_import_rejoin();
      bit [31:0] status;
      bit [31:0] irq_status;
      int        sent_before;

      imports(2, 8'h03);
      knobs.local_rate_khz  = 800;
      knobs.import_rate_khz = 500;
      env.bring_up();
      env.expect_import_stale = 1;
      env.reg_write(REG_IRQ_MASK, 32'(1) << IRQ_IMPORT_STALE);
      env.set_run(1);
      fork
        env.run_traffic(int'(100 * CLOCKS_PER_US));
        begin
          repeat (int'(20 * CLOCKS_PER_US)) @(posedge vif.clk);
          env.apb.read(REG_STATUS, status);
          env.apb.read(REG_IRQ_STATUS, irq_status);
          if (status[STATUS_IMPORT_STALE+:8] != 0 || irq_status[IRQ_IMPORT_STALE]) begin
            env.fail($sformatf("STATUS 0x%08h, IRQ_STATUS 0x%08h before the silence", status,
                               irq_status));
          end

          // no singles and no watermarks from import 1
          env.imp[1].silent_from  = longint'(vif.cycle);
          env.imp[1].silent_until = longint'(vif.cycle) + 64'd1000000;
          wait_stale(8'h02, 8000, 1, status);
          $display("import 1 silent from cycle %0d, STATUS shows it stale at cycle %0d",
                   env.imp[1].silent_from, vif.cycle);
          env.apb.read(REG_IRQ_STATUS, irq_status);
          if (!irq_status[IRQ_IMPORT_STALE]) env.fail("IRQ_STATUS.IMPORT_STALE clear after the stale mark");
          if (vif.irq !== 1'b1) env.fail("irq low with IMPORT_STALE set and enabled");
          env.reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_IMPORT_STALE);
          env.apb.read(REG_IRQ_STATUS, irq_status);
          if (irq_status[IRQ_IMPORT_STALE]) env.fail("IRQ_STATUS.IMPORT_STALE not cleared by a write of one");
          repeat (2000 / 64) begin
            repeat (64) @(posedge vif.clk);
            env.scanner.remote_q[1].delete();
          end

          // A link delay below SORT_LATENCY puts the new frontier above M, so the import
          // rejoins. Singles queued during the silence would be behind M and are dropped here.
          sent_before = env.imp[1].singles;
          env.imp[1].link_delay = 600;
          env.scanner.remote_q[1].delete();
          env.imp[1].silent_until = longint'(vif.cycle);
          wait_stale(8'h00, 4000, 0, status);
          $display("import 1 sends again from cycle %0d, STATUS shows it rejoined at cycle %0d",
                   env.imp[1].silent_until, vif.cycle);
          env.apb.read(REG_IRQ_STATUS, irq_status);
          if (irq_status[IRQ_IMPORT_STALE]) env.fail("IRQ_STATUS.IMPORT_STALE set again by the rejoin");
          if (vif.irq !== 1'b0) env.fail("irq high after the rejoin");
        end
      join
      env.drain_and_check();
      env.apb.read(REG_STATUS, status);
      $display("import rejoin: %0d singles from import 1 after the silence, STATUS 0x%08h",
               env.imp[1].singles - sent_before, status);
      if (env.imp[1].singles == sent_before) env.fail("import 1 sent no single after it rejoined");
    endtask

    // ---- histograms ------------------------------------------------------------

    // reads a histogram back and compares it with the model's counts
    task compare_histogram(string name, bit [3:0] sel, int addr, int count, int expected[$],
                           ref int missing);
      int observed[$];
      int shown;
      env.apb.table_read(sel, addr, count, observed);
      shown = 0;
      foreach (observed[a]) begin
        if (observed[a] > expected[a] || (observed[a] < expected[a] && env.counters[CNT_HIST_DROP] == 0)) begin
          if (shown < 8) begin
            env.fail($sformatf("%s bin %0d: %0d counted, %0d expected", name, addr + a,
                               observed[a], expected[a]));
          end
          shown++;
        end else begin
          missing += expected[a] - observed[a];
        end
      end
      if (shown > 8) env.fail($sformatf("%s: %0d bins wrong in all", name, shown));
    endtask

    // flood and spectra after a run, read through the table window
    task test_histograms();
      localparam int FLOOD_BLOCK = 3;
      int crystals[6] = '{10, 77, 200, 131, 10, 77};
      int blocks[6] = '{FLOOD_BLOCK, FLOOD_BLOCK, FLOOD_BLOCK, 5, 1, FLOOD_BLOCK};
      int selects[5] = '{FLOOD_BLOCK * 256 + 77, FLOOD_BLOCK * 256 + 10, FLOOD_BLOCK * 256 + 200,
                         5 * 256 + 131, FLOOD_BLOCK * 256 + 77};
      bit enables[5] = '{1, 1, 0, 1, 1};
      int gain[$];
      int expected[$];
      int missing;
      int total;
      longint unsigned t;

      imports(1, 8'h01);
      knobs.pileup_percent = 0;
      env.bring_up();
      env.reg_write(REG_FLOOD_BLOCK, 32'(FLOOD_BLOCK));
      env.reg_write(REG_SPEC_SHIFT, 32'd7);
      foreach (selects[i]) begin
        env.reg_write(reg_addr_t'(REG_SPEC_SEL + 4 * i),
                      (32'(enables[i]) << SPEC_SEL_EN) | 32'(selects[i]));
      end
      env.ctrl_extra = 32'(1) << CTRL_FLOOD_WINDOW_ONLY;

      // clear both, then rewrite the flood block's gains
      env.wait_idle();
      env.reg_write(REG_CMD, (32'(1) << CMD_FLOOD_CLEAR) | (32'(1) << CMD_SPEC_CLEAR));
      env.wait_idle();
      env.model.clear_flood();
      env.model.clear_spectra();
      for (int c = 0; c < 256; c++) gain.push_back(env.mcfg.gain[FLOOD_BLOCK * 256 + c]);
      env.table_write(TBL_GAIN, FLOOD_BLOCK * 256, gain);

      // The low energies fall below E_LOW, so the window-only flood skips them.
      env.set_run(1);
      t = vif.now + 200;
      for (int k = 0; k < 60; k++) begin
        photon(blocks[k % 6], crystals[k % 6], real'($urandom_range(150, 700)), t + 300 * k,
               100 * k);
        remote(0, t + 300 * k + 1, 500, 505.0);
      end
      repeat (300 * 60 + 2000) @(posedge vif.clk);
      env.drain_and_check();

      missing = 0;
      expected.delete();
      foreach (env.model.flood[a]) expected.push_back(env.model.flood[a]);
      compare_histogram("FLOOD", TBL_FLOOD, 0, TBL_FLOOD_SIZE, expected, missing);
      expected.delete();
      for (int a = 0; a < 5 * SPEC_BINS; a++) expected.push_back(env.model.spectra[a]);
      compare_histogram("SPECTRA", TBL_SPECTRA, 0, 5 * SPEC_BINS, expected, missing);
      if (missing != int'(env.counters[CNT_HIST_DROP])) begin
        env.fail($sformatf("histograms short by %0d counts, HIST_DROP %0d", missing,
                           env.counters[CNT_HIST_DROP]));
      end
      total = 0;
      foreach (env.model.flood[a]) total += env.model.flood[a];
      $display("histograms: %0d flood counts, %0d dropped", total, missing);
      if (total == 0) env.fail("no event reached the flood histogram");
    endtask
    // a rejected pile-up pair is the first record through the position pipeline
    task test_pileup_first();
      longint unsigned t;
      imports(1, 8'h01);
      knobs.reject_both = 1;
      knobs.pileup_percent = 0;
      env.bring_up();
      env.scanner.noise_on = 0;
      env.set_run(1);
      t = vif.now + 200;
      photon(4, 77, 511.0, t, 0);
      photon(4, 180, 480.0, t + 4 * 6, 2048);
      photon(1, 30, 511.0, t + 1200, 0);
      remote(0, t + 1200, 0, 511.0);
      repeat (3000) @(posedge vif.clk);
      env.drain_and_check();
      if (env.model.pulse.pileups != 2) env.fail("the first pair was not rejected as a pile-up");
    endtask
    // ---- directed ingest and code-density cases --------------------------------

    // a strobe whose block sum sits the given amount above a settled baseline
    function forced_t level(int sum, int pedestal_step = 0, bit hit = 0, bit partner = 0);
      forced_t f;
      foreach (f.excess[c]) f.excess[c] = sum / 4 + ((c < sum % 4) ? 1 : 0);
      f.pedestal_step = pedestal_step;
      f.hit           = hit;
      f.partner       = partner;
      return f;
    endfunction

    // the sums of one block from the next strobe on; the first strobe at or above
    // hit_sum gets a TDC hit and an import partner
    function void force_sums(int block, int sums[$], int hit_sum = -1);
      bit flagged;
      flagged = 0;
      foreach (sums[i]) begin
        if (!flagged && hit_sum >= 0 && sums[i] >= hit_sum) begin
          env.scanner.forced[block].push_back(level(sums[i], 0, 1, 1));
          flagged = 1;
        end else begin
          env.scanner.forced[block].push_back(level(sums[i]));
        end
      end
    endfunction

    task wait_forced(int block);
      while (env.scanner.forced[block].size() > 0) @(posedge vif.clk);
      repeat (8) @(posedge vif.clk);
    endtask

    task expect_counter(int index, int expected, string name);
      bit [31:0] value;
      env.apb.read_counter(index, value);
      if (value != 32'(expected)) begin
        env.fail($sformatf("%s reads %0d, expected %0d", name, value, expected));
      end
    endtask

    // sums 0, 250, 700, 1000, 1050 fire once; a second photon on the tail fires one tail trigger
    task test_tail_ramp();
      localparam int FIRST  = 2;
      localparam int SECOND = 5;
      int single_photon[$] = '{0, 250, 700, 1000, 1050, 840, 670, 540, 430, 340, 270, 220, 170,
                               140, 110, 90, 70, 50, 30, 10, 0, 0, 0, 0};
      int tail_photon[$] = '{0, 250, 700, 1000, 1050, 840, 670, 540, 940, 1240, 1260, 1010, 800,
                             640, 510, 410, 330, 260, 210, 170, 130, 100, 80, 60, 40, 20, 0, 0};
      imports(1, 8'h01);
      knobs.pileup_percent = 0;
      knobs.reject_both    = 0;
      env.bring_up();
      env.scanner.noise_on = 0;
      env.reg_write(reg_addr_t'(REG_TRIG_THRESH + 4 * FIRST), 32'd200);
      env.reg_write(reg_addr_t'(REG_REARM_THRESH + 4 * FIRST), 32'd100);
      env.reg_write(reg_addr_t'(REG_TRIG_THRESH + 4 * SECOND), 32'd200);
      env.reg_write(reg_addr_t'(REG_REARM_THRESH + 4 * SECOND), 32'd100);
      env.reg_write(REG_PILEUP_STEP, 32'd150);
      repeat (400) @(posedge vif.clk);
      env.set_run(1);

      // one photon, three rises above PILEUP_STEP
      force_sums(FIRST, single_photon, 200);
      wait_forced(FIRST);
      expect_counter(CNT_TRIGGERS, 1, "TRIGGERS after one photon");
      expect_counter(CNT_TAIL_TRIGGERS, 0, "TAIL_TRIGGERS after one photon");
      if (env.model.ingest.triggers != 1 || env.model.ingest.tail_triggers != 0) begin
        env.fail($sformatf("model: %0d triggers, %0d tail triggers after one photon",
                           env.model.ingest.triggers, env.model.ingest.tail_triggers));
      end

      // a second photon rising by 400 and then 300 on the tail of the first
      force_sums(SECOND, tail_photon, 200);
      wait_forced(SECOND);
      expect_counter(CNT_TRIGGERS, 2, "TRIGGERS after the tail photon");
      expect_counter(CNT_TAIL_TRIGGERS, 1, "TAIL_TRIGGERS after the tail photon");
      if (env.model.ingest.triggers != 2 || env.model.ingest.tail_triggers != 1) begin
        env.fail($sformatf("model: %0d triggers, %0d tail triggers after the tail photon",
                           env.model.ingest.triggers, env.model.ingest.tail_triggers));
      end
      repeat (3000) @(posedge vif.clk);
      env.drain_and_check();
      if (env.model.pulse.pileups != 1) env.fail("the tail trigger was not a pile-up record");
    endtask

    // compares the BASELINE entries of a block with the model, near the pedestal given
    task check_baselines(int block, string when);
      int data[$];
      int expected;
      env.apb.table_read(TBL_BASELINE, 4 * block, NUM_CHANNELS, data);
      foreach (data[c]) begin
        expected = 16 * int'($floor(env.scanner.pedestal[4*block+c] + 0.5));
        $display("%s: BASELINE[%0d] 0x%04h, model 0x%04h, pedestal 0x%04h", when, 4 * block + c,
                 data[c], env.model.ingest.baseline[4*block+c], expected);
        if (data[c] != env.model.ingest.baseline[4*block+c]) begin
          env.fail($sformatf("%s: BASELINE[%0d] reads 0x%04h, model 0x%04h", when, 4 * block + c,
                             data[c], env.model.ingest.baseline[4*block+c]));
        end
        if (data[c] > expected || data[c] < expected - 15) begin
          env.fail($sformatf("%s: BASELINE[%0d] 0x%04h does not track the pedestal 0x%04h", when,
                             4 * block + c, data[c], expected));
        end
      end
    endtask

    // a 15-code pedestal step on every lane holds the sum at 60, above a re-arm of 40
    task test_pedestal_step();
      localparam int RUNNING   = 3;
      localparam int STOPPED   = 6;
      localparam int HOLD_MAX  = 400;
      int pulse[$] = '{0, 300, 500, 420, 350, 290, 240, 200, 165, 135, 110, 90, 75, 60, 50, 40,
                       30, 25, 20, 15, 10, 5, 0};
      int probe[$] = '{0, 200, 350, 250, 150, 80, 30, 0};
      int strobes;
      imports(1, 8'h01);
      knobs.pileup_percent = 0;
      knobs.reject_both    = 0;
      env.bring_up();
      env.scanner.noise_on = 0;
      env.reg_write(REG_FREEZE_MAX, 32'(HOLD_MAX));
      env.reg_write(reg_addr_t'(REG_REARM_THRESH + 4 * RUNNING), 32'd40);
      env.reg_write(reg_addr_t'(REG_REARM_THRESH + 4 * STOPPED), 32'd40);
      repeat (400) @(posedge vif.clk);
      env.set_run(1);

      // photon, with the pedestal stepping by 5 codes on three of its strobes
      foreach (pulse[i]) begin
        env.scanner.forced[RUNNING].push_back(level(pulse[i], (i inside {[3:5]}) ? 5 : 0,
                                                    i == 1, i == 1));
      end
      strobes = pulse.size();

      // a probe well inside FREEZE_MAX finds the block still disarmed
      repeat (200 - strobes) env.scanner.forced[RUNNING].push_back(level(0));
      foreach (probe[i]) env.scanner.forced[RUNNING].push_back(level(probe[i]));
      strobes = 200 + probe.size();

      // a photon after the freeze has been lifted and the sum has fallen below re-arm
      repeat (HOLD_MAX + 60 - strobes) env.scanner.forced[RUNNING].push_back(level(0));
      foreach (pulse[i]) env.scanner.forced[RUNNING].push_back(level(pulse[i], 0, i == 1, i == 1));
      repeat (80) env.scanner.forced[RUNNING].push_back(level(0));
      fork
        begin
          repeat (4 * 150) @(posedge vif.clk);
          expect_counter(CNT_TRIGGERS, 1, "TRIGGERS while the block is frozen");
          repeat (4 * 120) @(posedge vif.clk);
          expect_counter(CNT_TRIGGERS, 1, "TRIGGERS after a probe inside FREEZE_MAX");
        end
        wait_forced(RUNNING);
      join
      expect_counter(CNT_TRIGGERS, 2, "TRIGGERS after the freeze was lifted");
      expect_counter(CNT_TAIL_TRIGGERS, 0, "TAIL_TRIGGERS");
      if (env.model.ingest.triggers != 2 || env.model.ingest.tail_triggers != 0) begin
        env.fail($sformatf("model: %0d triggers, %0d tail triggers", env.model.ingest.triggers,
                           env.model.ingest.tail_triggers));
      end

      // stopped, the baselines of the running block sit on its new pedestal
      repeat (3000) @(posedge vif.clk);
      env.set_run(0);
      repeat (env.mcfg.sort_latency + 1056 + 2 * env.mcfg.wm_interval) @(posedge vif.clk);
      env.wait_idle();
      check_baselines(RUNNING, "after the lifted freeze");

      // with RUN clear, the same step is tracked at once and never frozen
      for (int i = 0; i < 3; i++) env.scanner.forced[STOPPED].push_back(level(0, 5));
      repeat (60) env.scanner.forced[STOPPED].push_back(level(0));
      wait_forced(STOPPED);
      env.wait_idle();
      check_baselines(STOPPED, "step with RUN clear");
      if (env.apb.table_refusals > 0) begin
        env.fail($sformatf("%0d table accesses refused with STATUS.IDLE set before",
                           env.apb.table_refusals));
      end
      env.set_run(1);
      env.drain_and_check();
    endtask

    // two triggers of one block 40,000 samples apart, across the sample index wrap
    task test_pileup_index_wrap();
      localparam int BLOCK   = 4;
      localparam int SAMPLES = 40000;
      longint unsigned t;
      m_trig_t directed[$];
      int background;
      imports(1, 8'h01);
      knobs.local_rate_khz  = 8;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      knobs.reject_both     = 0;
      env.bring_up();
      env.scanner.noise_on = 0;
      env.reg_write(REG_PILEUP_LEN, 32'd32);
      env.set_run(1);
      t = vif.now + 400;
      photon(BLOCK, 77, 511.0, t, 0);
      remote(0, t + 1, 500, 505.0);
      photon(BLOCK, 120, 511.0, t + 4 * SAMPLES, 0);
      remote(0, t + 4 * SAMPLES + 1, 500, 505.0);

      // a close third trigger shows that pile-up is still detected
      photon(BLOCK, 200, 480.0, t + 4 * SAMPLES + 4 * 20, 0);
      env.run_traffic(4 * SAMPLES + 4000);
      env.drain_and_check();

      // random photons can land on the same block, so the directed ones are picked by time
      foreach (env.model.ingest.fired[i]) begin
        if (env.model.ingest.fired[i].block == BLOCK &&
            (coarse_diff(env.model.ingest.fired[i].coarse, t) inside {[0 : 40]} ||
             coarse_diff(env.model.ingest.fired[i].coarse, t + 4 * SAMPLES) inside {[0 : 120]})) begin
          directed.push_back(env.model.ingest.fired[i]);
        end
      end
      if (directed.size() != 3) begin
        env.fail($sformatf("model: %0d triggers of block %0d, 3 directed", directed.size(), BLOCK));
        return;
      end
      $display("block %0d triggers at sample indices 0x%04h, 0x%04h and 0x%04h (16 bits)", BLOCK,
               directed[0].index & 16'hffff, directed[1].index & 16'hffff,
               directed[2].index & 16'hffff);
      if (directed[1].index - directed[0].index != SAMPLES) begin
        env.fail($sformatf("directed triggers %0d samples apart, %0d intended",
                           directed[1].index - directed[0].index, SAMPLES));
      end
      if (directed[1].close || !directed[2].close) env.fail("model: close flags not as directed");
      // random photons that pile up among themselves add to the directed one
      background = 0;
      foreach (env.model.ingest.fired[i]) begin
        if ((env.model.ingest.fired[i].tail || env.model.ingest.fired[i].close) &&
            env.model.ingest.fired[i].id != directed[2].id) begin
          background++;
        end
      end
      if (env.counters[CNT_PILEUP] != 32'(env.model.pulse.pileups) ||
          env.model.pulse.pileups != 1 + background) begin
        env.fail($sformatf("PILEUP reads %0d, model %0d, expected the close trigger and %0d others",
                           env.counters[CNT_PILEUP], env.model.pulse.pileups, background));
      end
    endtask

    // Centre of a code-density bin from twice the counts below it plus its own, rounded
    // half up at 1/65536 of a period and clamped to the largest entry
    function int cd_centre(longint twice, int log2);
      longint value;
      if (log2 < CD_LOG2_LOW) log2 = CD_LOG2_LOW;
      if (log2 > CD_LOG2_HIGH) log2 = CD_LOG2_HIGH;
      value = ((twice << (FINE_W - 1)) + (longint'(1) << (log2 - 1))) >> log2;
      return (value > FINE_ENTRY_MAX) ? FINE_ENTRY_MAX : int'(value);
    endfunction

    // The entries that CD_BUILD writes from the model's bins, checked against the model's
    // own build, and taken into the table mirror
    function void cd_expect_build(int block, int log2, string label, output int built[CD_BINS]);
      int     modelled[CD_BINS];
      longint below;
      int     wrong;
      below = 0;
      foreach (built[c]) begin
        built[c] = cd_centre(2 * below + longint'(env.model.tdc.cd_bins[c]), log2);
        below += longint'(env.model.tdc.cd_bins[c]);
      end
      env.model.tdc.cd_build(modelled);
      wrong = 0;
      foreach (built[c]) begin
        if (modelled[c] == built[c]) continue;
        if (wrong < 4) begin
          env.fail($sformatf("%s: model builds FINE[%0d] as %0d, the bin centre is %0d", label,
                             block * 128 + c, modelled[c], built[c]));
        end
        wrong++;
      end
      foreach (built[c]) env.mcfg.fine[block * 128 + c] = built[c];
    endfunction

    // code density on codes 0 to 99, built into FINE, then a hit on code 100
    task test_cd_build_clamp();
      localparam int BLOCK = 5;
      localparam int OTHER = 2;
      localparam int TOTAL = 4096;
      bit [31:0] status;
      bit [31:0] irq_status;
      int built[CD_BINS];
      int data[$];
      int code;
      int sent;
      longint unsigned t;
      tdc_word_t w;

      imports(1, 8'h01);
      knobs.pileup_percent = 0;
      env.bring_up();
      env.reg_write(REG_CD_BLOCK, 32'(BLOCK));
      env.reg_write(REG_CD_LOG2, 32'd12);
      env.wait_idle();
      env.reg_write(REG_CMD, 32'(1) << CMD_CD_CLEAR);
      env.model.tdc.cd_clear();
      env.wait_idle();
      env.ctrl_extra = 32'(1) << CTRL_CD_MODE;
      env.set_run(1);

      // block 5 on codes 0 to 99 past the total, block 2 on every code
      t = vif.now + 20;
      sent = 0;
      for (int k = 0; k < TOTAL + 64; k++) begin
        code = (k % 7 == 0) ? (k % 10) : ((13 * k) % 100);
        w.word = {3'(BLOCK), 7'(code), 22'(t + k)};
        w.due  = t + k + 2;
        env.scanner.tdc_q.push_back(w);
        if (k % 8 == 0) begin
          w.word = {3'(OTHER), 7'(127 - (k / 8) % 28), 22'(t + k)};
          env.scanner.tdc_q.push_back(w);
        end
      end
      repeat (TOTAL / 2) @(posedge vif.clk);
      env.apb.read(REG_STATUS, status);
      if (status[STATUS_CD_DONE]) env.fail("STATUS.CD_DONE set halfway to the total");
      while (env.scanner.tdc_q.size() > 0) @(posedge vif.clk);
      repeat (20) @(posedge vif.clk);
      env.apb.read(REG_STATUS, status);
      env.apb.read(REG_IRQ_STATUS, irq_status);
      if (!env.model.tdc.cd_done || env.model.tdc.cd_total != TOTAL) begin
        env.fail($sformatf("model: total %0d, done %0b", env.model.tdc.cd_total,
                           env.model.tdc.cd_done));
      end
      if (!status[STATUS_CD_DONE]) env.fail($sformatf("STATUS 0x%08h: CD_DONE clear at the total", status));
      if (!irq_status[IRQ_CD_DONE]) env.fail("IRQ_STATUS.CD_DONE clear at the total");

      // stop, read the bins back and build
      env.ctrl_extra = '0;
      env.set_run(0);
      repeat (env.mcfg.sort_latency + 1056 + 2 * env.mcfg.wm_interval) @(posedge vif.clk);
      env.wait_idle();
      env.apb.table_read(TBL_CDHIST, 0, CD_BINS, data);
      foreach (data[c]) begin
        if (data[c] != env.model.tdc.cd_bins[c]) begin
          env.fail($sformatf("CDHIST[%0d] reads %0d, model %0d", c, data[c],
                             env.model.tdc.cd_bins[c]));
        end
      end
      env.reg_write(REG_CMD, 32'(1) << CMD_CD_BUILD);
      env.wait_idle();
      env.apb.read(REG_IRQ_STATUS, irq_status);
      if (irq_status[IRQ_CMD_IGNORED]) env.fail("CD_BUILD ignored while STATUS.IDLE was set");
      cd_expect_build(BLOCK, 12, "code density", built);
      env.apb.table_read(TBL_FINE, BLOCK * 128, CD_BINS, data);
      foreach (data[c]) begin
        if (data[c] != built[c]) begin
          env.fail($sformatf("FINE[%0d] reads %0d after CD_BUILD, expected %0d", BLOCK * 128 + c,
                             data[c], built[c]));
        end
        if (c >= 100 && data[c] != FINE_ENTRY_MAX) begin
          env.fail($sformatf("FINE[%0d] reads %0d above the last populated bin, expected %0d",
                             BLOCK * 128 + c, data[c], FINE_ENTRY_MAX));
        end
      end
      env.apb.table_read(TBL_FINE, OTHER * 128, CD_BINS, data);
      foreach (data[c]) begin
        if (data[c] != env.mcfg.fine[OTHER * 128 + c]) begin
          env.fail($sformatf("FINE[%0d] of another block changed to %0d", OTHER * 128 + c, data[c]));
        end
      end
      env.apb.read(REG_STATUS, status);
      if (!status[STATUS_CD_DONE]) env.fail($sformatf("STATUS 0x%08h: CD_DONE clear after CD_BUILD", status));

      // hits on the clamped code and its neighbours give singles with those fractions
      env.set_run(1);
      t = vif.now + 200;
      photon(BLOCK, 30, 511.0, t, 100 << 5);
      remote(0, t + 1, 500, 505.0);
      photon(BLOCK, 31, 511.0, t + 400, 99 << 5);
      remote(0, t + 401, 500, 505.0);
      photon(BLOCK, 32, 511.0, t + 800, 127 << 5);
      remote(0, t + 801, 500, 505.0);
      photon(OTHER, 33, 511.0, t + 1200, 100 << 5);
      remote(0, t + 1201, 500, 505.0);
      repeat (3000) @(posedge vif.clk);
      env.drain_and_check();
      sent = 0;
      foreach (env.model.local_q[i]) if (((env.model.local_q[i].crystal >> 8) & 7) == BLOCK) sent++;
      if (sent != 3) env.fail($sformatf("model: %0d singles of block %0d, 3 directed", sent, BLOCK));
    endtask

    // ---- idle run of the power target ------------------------------------------

    // RUN set with clock gating, lane noise alone and watermarks alone on every import
    task test_idle();
      localparam int IDLE_US      = 100;
      localparam int TAG_PERIODS  = 3600;
      localparam int MIN_TAGS     = 5;
      longint unsigned t0;
      int others;
      real duty;

      imports(8, 8'hff);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      knobs.wm_cadence      = int'(CLOCKS_PER_US);
      env.bring_up();
      env.reg_write(REG_CG_CTRL, 32'(1) << CG_ENABLE);
      env.reg_write(REG_TAG_INTERVAL, TAG_PERIODS);

      // table loading opens the engine gate, so its clocks are cleared first
      env.reg_write(REG_CMD, 32'(1) << CMD_CNT_CLEAR);
      env.ctrl_extra = 32'(1) << CTRL_TAG_EN;
      env.set_run(1);
      t0 = env.apb.last_now;
      env.run_traffic(int'(IDLE_US * CLOCKS_PER_US));
      env.drain_and_check();
      duty = real'(env.counters[CNT_PE_BUSY]) / real'(env.run_cycles);
      $display("idle: pulse engine enable duty %.3f%% (PE_BUSY %0d of %0d clocks)", 100.0 * duty,
               env.counters[CNT_PE_BUSY], env.run_cycles);
      finish_list_mode();

      // the engine gate opens only for a trigger or a table access
      if (env.counters[CNT_TRIGGERS] != 0 || env.counters[CNT_TAIL_TRIGGERS] != 0) begin
        env.fail($sformatf("idle: %0d triggers and %0d tail triggers on lane noise",
                           env.counters[CNT_TRIGGERS], env.counters[CNT_TAIL_TRIGGERS]));
      end
      if (env.counters[CNT_PE_BUSY] != 0) env.fail("idle: the pulse engine gate opened without a trigger");
      foreach (env.imp[i]) begin
        if (env.imp[i].singles != 0) env.fail($sformatf("idle: import %0d sent singles", i));
        if (env.imp[i].watermarks < IDLE_US - 10) begin
          env.fail($sformatf("idle: import %0d sent %0d watermarks in %0d us", i,
                             env.imp[i].watermarks, IDLE_US));
        end
      end
      foreach (env.exp.beats[i]) begin
        if (env.exp.beats[i][LINK_TYPE_LSB+:2] != LINK_WATERMARK) begin
          env.fail($sformatf("idle: export beat %0d is not a watermark", i));
          break;
        end
      end

      // time tags alone, one per TAG_INTERVAL from TAG_EN, and the frame records of live time
      others = env.lm.words.size() - env.time_tags.size() - env.lm.live_words.size()
             - format_words();
      if (others != 0) begin
        env.fail($sformatf("idle: %0d list-mode words other than time tags and live-time words",
                           others));
      end
      if (env.time_tags.size() < MIN_TAGS) begin
        env.fail($sformatf("idle: %0d time tags, expected at least %0d", env.time_tags.size(),
                           MIN_TAGS));
      end
      foreach (env.time_tags[k]) begin
        if (coarse_diff(env.time_tags[k], t0) < (k + 1) * TAG_PERIODS ||
            coarse_diff(env.time_tags[k], t0) > (k + 1) * TAG_PERIODS + 2) begin
          env.fail($sformatf("idle: time tag %0d at 0x%011h, TAG_EN written at 0x%011h", k,
                             env.time_tags[k], t0));
        end
      end
      $display("idle: %0d us, %0d export watermarks, %0d time tags, %0d import watermarks each",
               IDLE_US, env.exp.beats.size(), env.time_tags.size(), env.imp[0].watermarks);
    endtask

    // ---- RUN edges on the imports ------------------------------------------------
    localparam int EDGE_LEAD     = 400;
    localparam int EDGE_WM_EVERY = 64;
    localparam int EDGE_QUIET    = 40;
    localparam int EDGE_PLAN     = 64;

    planned_beat_t   edge_plan[NUM_IMPORTS][$];
    taken_beat_t     edge_taken[$];
    longint unsigned ctrl_done[$];
    bit              ctrl_run[$];
    bit              edge_drive_on;

    // Places planned beats on the imports, fills idle stretches with watermarks and
    // records every beat taken and every CTRL write completed, by the edge's time base.
    task drive_edge_imports();
      bit [LINK_W-1:0] held[NUM_IMPORTS];
      bit              holding[NUM_IMPORTS];
      longint unsigned held_due[NUM_IMPORTS];
      longint unsigned next_now;
      planned_beat_t   p;
      longint unsigned ts;
      foreach (holding[i]) holding[i] = 0;
      forever begin
        @(posedge vif.clk);
        next_now = vif.now + 1;
        if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1 &&
            vif.pwrite === 1'b1 && vif.pslverr === 1'b0 && vif.paddr == REG_CTRL) begin
          ctrl_done.push_back(vif.now);
          ctrl_run.push_back(vif.pwdata[CTRL_RUN]);
        end
        for (int i = 0; i < NUM_IMPORTS; i++) begin
          if (holding[i] && vif.s_imp_tready[i] === 1'b1) begin
            edge_taken.push_back('{vif.now, held_due[i], i, held[i]});
            holding[i] = 0;
          end
          if (!holding[i] && edge_drive_on) begin
            ts = ((next_now - EDGE_LEAD) << FRAC_W) & TIME_MASK;
            if (edge_plan[i].size() > 0 && coarse_diff(edge_plan[i][0].due, next_now) <= 0) begin
              p = edge_plan[i].pop_front();
              held[i] = env.imp[i].beat(p.single ? LINK_SINGLE : LINK_WATERMARK, ts + p.phase,
                                        p.crystal, p.energy);
              held_due[i] = p.due;
              holding[i]  = 1;
            end else if (next_now % EDGE_WM_EVERY == 0 &&
                         (edge_plan[i].size() == 0 ||
                          coarse_diff(edge_plan[i][0].due, next_now) > EDGE_QUIET)) begin
              held[i] = env.imp[i].beat(LINK_WATERMARK, ts, 0, 0);
              held_due[i] = next_now;
              holding[i]  = 1;
            end
          end
          vif.s_imp_tvalid[i] <= holding[i];
          if (holding[i]) vif.s_imp_tdata[i*LINK_W+:LINK_W] <= held[i];
        end
      end
    endtask

    function void plan_beat(int index, longint unsigned due, bit single, int phase);
      planned_beat_t p;
      int k;
      p.due     = due;
      p.single  = single;
      p.crystal = (env.imp[index].sector << 11) | int'($urandom_range(0, 2047));
      p.energy  = 16000 + int'($urandom_range(0, 400));
      p.phase   = single ? phase : 0;
      k = edge_plan[index].size();
      while (k > 0 && coarse_diff(edge_plan[index][k-1].due, due) > 0) k--;
      edge_plan[index].insert(k, p);
    endfunction

    // RUN as classified at the edge whose time base is given
    function bit run_in_force(longint unsigned taken);
      bit run;
      run = 0;
      foreach (ctrl_done[k]) begin
        if (coarse_diff(taken, ctrl_done[k] + RUN_EDGE_OFFSET) >= 0) run = ctrl_run[k];
      end
      return run;
    endfunction

    // A CTRL write started after the edge at now completes at now + 2. Beats go on every
    // import at the edges before, at and after it, singles and watermarks alternating, and
    // none in the EDGE_QUIET clocks before them.
    task run_edge(bit run, output longint unsigned done);
      bit [31:0] ctrl;
      done = vif.now + EDGE_PLAN;
      for (int k = -1; k <= 1; k++) begin
        for (int i = 0; i < NUM_IMPORTS; i++) begin
          plan_beat(i, done + longint'(k), ((i + k + 2) % 2) == 0, 1 + int'($urandom_range(0, 4000)));
        end
      end
      while (coarse_diff(vif.now, done - 2) < 0) @(posedge vif.clk);
      ctrl = '0;
      ctrl[CTRL_RUN]         = run;
      ctrl[CTRL_REJECT_BOTH] = knobs.reject_both;
      env.reg_write(REG_CTRL, ctrl);
    endtask

    // the import counters after one edge against the beats taken so far
    task report_edge_counts(int number, bit run);
      bit [31:0] singles;
      bit [31:0] discards;
      int expected_singles;
      int expected_discards;
      expected_singles  = 0;
      expected_discards = 0;
      env.apb.read_counter(CNT_IMPORT_SINGLES, singles);
      env.apb.read_counter(CNT_IMPORT_DISCARD, discards);
      foreach (edge_taken[n]) begin
        if (!run_in_force(edge_taken[n].taken)) expected_discards++;
        else if (edge_taken[n].data[LINK_TYPE_LSB+:2] == LINK_SINGLE) expected_singles++;
      end
      expected_discards += 2 * NUM_IMPORTS * ((number + 1) / 2);
      $display("after edge %0d (%s): IMPORT_SINGLES %0d, expected %0d; IMPORT_DISCARD %0d, expected %0d",
               number, run ? "rising" : "falling", singles, expected_singles, discards,
               expected_discards);
    endtask

    // every beat placed next to a RUN edge is counted once, by the RUN value in force
    task test_run_edge_import();
      localparam int EDGES        = 8;
      localparam int RUN_CLOCKS   = 4000;
      localparam int CLEAR_CLOCKS = 600;
      localparam int HELD_CLOCKS  = 32;
      localparam int MERGE_CLOCKS = 1000;
      longint unsigned done[$];
      longint unsigned edge_now;
      longint unsigned tp;
      int imp;
      int singles_running;
      int singles_clear;
      int beats_clear;
      int at_edge[3];
      int drained;
      bit held;
      bit run;

      imports(8, 8'hff);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      knobs.delayed_enable  = 0;
      env.bring_up();
      foreach (env.imp[i]) env.imp[i].hold_external = 1;
      edge_drive_on = 1;
      fork
        drive_edge_imports();
      join_none

      for (int e = 0; e < EDGES; e++) begin
        run = (e % 2) == 0;
        run_edge(run, edge_now);
        done.push_back(edge_now);
        if (run) begin
          // local photons with partners on the imports, clear of both edges
          for (int j = 0; j < 3; j++) begin
            tp  = edge_now + 600 + 800 * j;
            imp = (3 * e + j) % NUM_IMPORTS;
            photon((e + j) % NUM_BLOCKS, 20 + 70 * j + e, 511.0, tp, 1200 + 700 * j);
            plan_beat(imp, tp + EDGE_LEAD, 1, 1500 + 700 * j);
          end
          repeat (RUN_CLOCKS) @(posedge vif.clk);
        end else begin
          repeat (CLEAR_CLOCKS) @(posedge vif.clk);
        end
        report_edge_counts(e, run);
      end
      repeat (DRAIN_CLOCKS) @(posedge vif.clk);
      edge_drive_on = 0;
      repeat (8) @(posedge vif.clk);

      // the model takes each beat with the RUN value in force at its edge
      singles_running = 0;
      singles_clear   = 0;
      beats_clear     = 0;
      drained         = 0;
      foreach (at_edge[k]) at_edge[k] = 0;
      foreach (edge_taken[n]) begin
        run = run_in_force(edge_taken[n].taken);

        // beats taken with RUN set at most HELD_CLOCKS before a stop are still on the import
        held = 0;
        foreach (done[k]) begin
          if (k % 2 == 1 && run && coarse_diff(done[k], edge_taken[n].taken) inside {[0 : HELD_CLOCKS]}) begin
            held = 1;
          end
          if (k % 2 == 1 && run && edge_taken[n].data[LINK_TYPE_LSB+:2] == LINK_SINGLE &&
              coarse_diff(done[k], edge_taken[n].taken) inside {[HELD_CLOCKS + 1 : MERGE_CLOCKS]}) begin
            env.fail($sformatf("import %0d single taken at 0x%011h may still wait for the merge at the stop",
                               edge_taken[n].index, edge_taken[n].taken));
          end
        end
        if (held) begin
          env.model.import_drained(edge_taken[n].index, edge_taken[n].data);
          drained++;
        end else begin
          env.model.import_beat(edge_taken[n].index, edge_taken[n].data, run);
        end
        if (edge_taken[n].taken != edge_taken[n].due) begin
          env.fail($sformatf("import %0d beat due at 0x%011h taken at 0x%011h",
                             edge_taken[n].index, edge_taken[n].due, edge_taken[n].taken));
        end
        foreach (done[k]) begin
          if (coarse_diff(edge_taken[n].taken, done[k]) inside {[-1 : 1]}) begin
            at_edge[coarse_diff(edge_taken[n].taken, done[k]) + 1]++;
          end
        end
        if (!run) beats_clear++;
        if (edge_taken[n].data[LINK_TYPE_LSB+:2] == LINK_SINGLE) begin
          if (run) singles_running++;
          else singles_clear++;
        end
      end
      foreach (ctrl_done[k]) begin
        if (k >= ctrl_done.size() - EDGES && ctrl_done[k] != done[k-(ctrl_done.size()-EDGES)]) begin
          env.fail($sformatf("CTRL write %0d completed at 0x%011h, planned 0x%011h", k,
                             ctrl_done[k], done[k-(ctrl_done.size()-EDGES)]));
        end
      end
      $display("run edges: %0d beats taken, %0d before, %0d at and %0d after the %0d edges",
               edge_taken.size(), at_edge[0], at_edge[1], at_edge[2], EDGES);
      $display("run edges: %0d singles taken running, %0d singles and %0d beats in all taken clear, %0d beats drained at a stop",
               singles_running, singles_clear, beats_clear, drained);
      foreach (at_edge[k]) if (at_edge[k] > 0) env.cg_run_edge.sample(k);
      if (drained > 0) env.cg_run_edge.sample(3);
      foreach (at_edge[k]) begin
        if (at_edge[k] != EDGES * NUM_IMPORTS) begin
          env.fail($sformatf("%0d beats taken at edge offset %0d, planned %0d", at_edge[k], k - 1,
                             EDGES * NUM_IMPORTS));
        end
      end
      env.check_all();
      env.check_counter(CNT_IMPORT_DISCARD, env.model.import_discard, "IMPORT_DISCARD");
      env.check_counter(CNT_IMPORT_ORDER, 0, "IMPORT_ORDER");
      if (env.model.import_discard != beats_clear + drained ||
          env.model.import_singles != singles_running) begin
        env.fail("model classification disagrees with the edge log");
      end
      if (drained != (EDGES / 2) * 2 * NUM_IMPORTS) begin
        env.fail($sformatf("%0d beats held at a stop, %0d placed", drained, EDGES * NUM_IMPORTS));
      end
      if (env.model.prompt.pairs.size() != 3 * EDGES / 2) begin
        env.fail($sformatf("%0d prompt pairs predicted, %0d directed", env.model.prompt.pairs.size(),
                           3 * EDGES / 2));
      end
      env.wait_idle();
    endtask

    // ---- DELAYED_EN cleared with work on the delayed path ----------------------------

    // Import LAGGING stops after a directed single at s, which holds the merge output at
    // s. Six local singles wait in the delay FIFO and a local and import pair sits in an
    // open delayed group when DELAYED_EN clears.
    task test_delayed_clear();
      localparam int LAGGING     = 3;
      localparam int DELAY       = 1000;
      localparam int FIFO_LOCALS = 6;
      localparam int STALL       = 3000;
      localparam int RUN_US      = 70;
      longint unsigned s_coarse;
      longint unsigned s;
      bit [31:0] ctrl;
      bit [31:0] flushed;
      int entered;
      int outcomes;
      bit holding_back;
      int waited;

      imports(4, 8'h0f);
      knobs.local_rate_khz  = 600;
      knobs.import_rate_khz = 400;
      knobs.pileup_percent  = 0;
      knobs.delayed_enable  = 1;
      env.bring_up();
      env.reg_write(REG_DELAY_OFFSET, DELAY);
      env.reg_write(REG_STALE_LIMIT, 32'hffff);
      env.set_run(1);
      fork
        env.run_traffic(int'(RUN_US * CLOCKS_PER_US));
        begin
          repeat (int'(15 * CLOCKS_PER_US)) @(posedge vif.clk);
          s_coarse = vif.now + 2000;
          s        = (s_coarse << FRAC_W) + 1000;
          remote(LAGGING, s_coarse, 1000, 505.0);
          for (int k = 1; k <= FIFO_LOCALS; k++) photon(k, 30 + 9 * k, 511.0, s_coarse - DELAY + 100 * k, 600);
          photon(0, 200, 511.0, s_coarse - DELAY - 2, 2000);

          // the lagging import sends nothing after s until DELAYED_EN has cleared
          holding_back = 1;
          fork
            while (holding_back) begin
              @(posedge vif.clk);
              for (int i = env.scanner.remote_q[LAGGING].size() - 1; i >= 0; i--) begin
                if (time_diff(env.scanner.remote_q[LAGGING][i].ts, s) > 0) env.scanner.remote_q[LAGGING].delete(i);
              end
            end
          join_none
          while (coarse_diff(vif.now, s_coarse + env.imp[LAGGING].link_delay - 40) < 0) @(posedge vif.clk);
          env.imp[LAGGING].wm_cadence = 32'h7fff_ffff;
          waited = 0;
          while (!(env.imp[LAGGING].sent_any && env.imp[LAGGING].last_beat == s) && waited < 4000) begin
            @(posedge vif.clk);
            waited++;
          end
          if (waited == 4000) env.fail("the lagging import did not send its directed single");
          $display("delayed clear: import %0d holds the merge at 0x%014h from cycle %0d", LAGGING, s,
                   vif.cycle);

          // the merge reaches s, then DELAYED_EN clears
          repeat (STALL) @(posedge vif.clk);
          ctrl = '0;
          ctrl[CTRL_RUN]         = 1;
          ctrl[CTRL_REJECT_BOTH] = knobs.reject_both;
          env.reg_write(REG_CTRL, ctrl);
          env.model.delayed_cut_valid = 1;
          env.model.delayed_cut       = s;
          repeat (20) @(posedge vif.clk);
          holding_back = 0;
          env.imp[LAGGING].wm_cadence = int'(knobs.wm_cadence);
        end
      join
      env.drain_and_check();

      // every single that entered the delayed path has exactly one outcome
      flushed  = env.counters[CNT_DELAY_FLUSH];
      entered  = env.model.delayed_entered;
      outcomes = int'(2 * (env.counters[CNT_D_PAIRS] + env.counters[CNT_D_ELSEWHERE]) +
                      env.counters[CNT_D_MULT_LOCAL] + env.counters[CNT_D_MULT_IMPORT] +
                      env.counters[CNT_D_UNPAIRED_LOCAL] + env.counters[CNT_D_UNPAIRED_IMPORT] +
                      env.counters[CNT_D_OVF_LOCAL] + env.counters[CNT_D_OVF_IMPORT] +
                      env.counters[CNT_DELAY_DROP] + flushed);
      $display("delayed clear: %0d singles entered the delayed path, %0d outcomes counted, DELAY_FLUSH %0d, model %0d",
               entered, outcomes, flushed, env.model.delay_flush);
      env.check_counter(CNT_DELAY_FLUSH, env.model.delay_flush, "DELAY_FLUSH");
      env.check_counter(CNT_DELAY_DROP, 0, "DELAY_DROP");
      if (outcomes != entered) begin
        env.fail($sformatf("delayed path: %0d singles entered, %0d outcomes", entered, outcomes));
      end
      if (env.model.delayed_fifo_flush > 0) env.cg_delayed_flush.sample(0);
      if (env.model.delay_flush > env.model.delayed_fifo_flush) env.cg_delayed_flush.sample(1);
      if (env.model.delay_flush < FIFO_LOCALS + 2) begin
        env.fail($sformatf("model: %0d singles flushed, the test directs at least %0d",
                           env.model.delay_flush, FIFO_LOCALS + 2));
      end
    endtask

    // ---- histogram words shared by two bins ------------------------------------------

    // a photon whose light sharing puts its ratios in the middle of map bin (ix, iy)
    function void photon_at_bin(int block, int ix, int iy, real kev, longint unsigned coarse,
                                int phase);
      pulse_t    p;
      tdc_word_t w;
      real       x;
      real       y;
      real       total;
      x     = (real'(ix) + 0.5 - 32.0) / 32.0;
      y     = (real'(iy) + 0.5 - 32.0) / 32.0;
      total = env.scanner.amp_511 * kev / 511.0 / env.scanner.shape_norm;
      p.t_fx   = (coarse << FRAC_W) + longint'(phase);
      p.amp[0] = total * (1.0 - x) * (1.0 + y) / 4.0;
      p.amp[1] = total * (1.0 + x) * (1.0 + y) / 4.0;
      p.amp[2] = total * (1.0 - x) * (1.0 - y) / 4.0;
      p.amp[3] = total * (1.0 + x) * (1.0 - y) / 4.0;
      env.scanner.pulses[block].push_back(p);
      w.word = {3'(block), 7'(phase >> 5), 22'(coarse)};
      w.due  = coarse + 4;
      env.scanner.tdc_q.push_back(w);
      env.scanner.photons++;
    endfunction

    // energy the model gave the latest event of a block
    function int last_energy(int block);
      for (int i = env.model.anger_q.size() - 1; i >= 0; i--) begin
        if (env.model.anger_q[i].block == block) return env.model.anger_q[i].energy;
      end
      return -1;
    endfunction

    task stop_and_settle();
      env.set_run(0);
      repeat (env.mcfg.sort_latency + 1056 + 2 * env.mcfg.wm_interval) @(posedge vif.clk);
      env.wait_idle();
    endtask

    // full histograms against the model, with no update dropped
    task compare_histograms(string when);
      int expected[$];
      int missing;
      env.read_counters();
      missing = 0;
      expected.delete();
      foreach (env.model.flood[a]) expected.push_back(env.model.flood[a]);
      compare_histogram({"FLOOD ", when}, TBL_FLOOD, 0, TBL_FLOOD_SIZE, expected, missing);
      expected.delete();
      foreach (env.model.spectra[a]) expected.push_back(env.model.spectra[a]);
      compare_histogram({"SPECTRA ", when}, TBL_SPECTRA, 0, TBL_SPECTRA_SIZE, expected, missing);
      if (missing != 0 || env.counters[CNT_HIST_DROP] != 0) begin
        env.fail($sformatf("%s: histograms short by %0d counts, HIST_DROP %0d", when, missing,
                           env.counters[CNT_HIST_DROP]));
      end
    endtask

    // Events of three blocks, one every 48 clocks, alternate between flood bins 2K and
    // 2K+1 of one row and between spectrum bins 2J and 2J+1. One half of a flood word and
    // one half of a spectrum word start near 65535 and saturate while the other counts.
    task test_hist_halves();
      localparam int NUM_USED  = 3;
      localparam int ROW       = 40;
      localparam int SPACING   = 144;
      localparam int EVENTS    = 40;
      localparam int NEAR_FULL = 65535 - 6;
      int blocks[NUM_USED] = '{2, 6, 4};
      int column;
      int shift;
      int energy_511[NUM_USED];
      int pair_bin[NUM_USED];
      real kev[NUM_USED][2];
      int crystal;
      int flood_low;
      int spec_bin[NUM_USED];
      int expected[NUM_USED][2];
      int preload[$];
      longint unsigned t;

      imports(1, 8'h01);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      env.bring_up();
      env.scanner.noise_on = 0;
      env.reg_write(REG_FLOOD_BLOCK, 32'(blocks[0]));

      // map bins 2K and 2K+1 that hold one crystal
      column = -1;
      for (int k = 20; k < 30 && column < 0; k++) begin
        column = 2 * k;
        foreach (blocks[b]) begin
          if (env.mcfg.posmap[blocks[b] * 4096 + ROW * 64 + 2 * k] !=
              env.mcfg.posmap[blocks[b] * 4096 + ROW * 64 + 2 * k + 1]) begin
            column = -1;
          end
        end
      end
      if (column < 0) begin
        env.fail("no map bin pair holds one crystal");
        return;
      end
      foreach (blocks[b]) begin
        crystal = blocks[b] * 256 + env.mcfg.posmap[blocks[b] * 4096 + ROW * 64 + column];
        env.reg_write(reg_addr_t'(REG_SPEC_SEL + 4 * b), (32'(1) << SPEC_SEL_EN) | 32'(crystal));
      end

      // one isolated 511 keV event per block gives the energy scale
      env.set_run(1);
      t = vif.now + 200;
      foreach (blocks[b]) photon_at_bin(blocks[b], column, ROW, 511.0, t + 2000 * b, 1024);
      repeat (2000 * NUM_USED + 600) @(posedge vif.clk);
      foreach (blocks[b]) energy_511[b] = last_energy(blocks[b]);
      stop_and_settle();
      shift = 0;
      while ((energy_511[0] >> shift) > 48) shift++;
      env.reg_write(REG_SPEC_SHIFT, 32'(shift));
      foreach (blocks[b]) begin
        pair_bin[b] = (energy_511[b] >> shift) & ~1;
        spec_bin[b] = b * SPEC_BINS + pair_bin[b];
        kev[b][0]   = 511.0 * (real'(pair_bin[b]) + 0.5) * real'(1 << shift) / real'(energy_511[b]);
        kev[b][1]   = 511.0 * (real'(pair_bin[b]) + 1.5) * real'(1 << shift) / real'(energy_511[b]);
        $display("block %0d: 511 keV gives E %0d, spectrum bins %0d and %0d at %.1f and %.1f keV",
                 blocks[b], energy_511[b], pair_bin[b], pair_bin[b] + 1, kev[b][0], kev[b][1]);
      end

      // cleared, then one half of a flood word and of a spectrum word near saturation
      env.reg_write(REG_CMD, (32'(1) << CMD_FLOOD_CLEAR) | (32'(1) << CMD_SPEC_CLEAR));
      env.wait_idle();
      env.model.clear_flood();
      env.model.clear_spectra();
      flood_low = ROW * 64 + column;
      preload = '{1000, NEAR_FULL};
      env.apb.table_write(TBL_FLOOD, flood_low, preload);
      env.model.flood[flood_low]     = 1000;
      env.model.flood[flood_low + 1] = NEAR_FULL;
      preload = '{NEAR_FULL, 7};
      env.apb.table_write(TBL_SPECTRA, spec_bin[1], preload);
      env.model.spectra[spec_bin[1]]     = NEAR_FULL;
      env.model.spectra[spec_bin[1] + 1] = 7;

      // the flood block steps a, a, b, b through the energies, the others alternate
      env.set_run(1);
      t = vif.now + 200;
      for (int k = 0; k < EVENTS; k++) begin
        photon_at_bin(blocks[0], column + k % 2, ROW, kev[0][(k / 2) % 2], t + SPACING * k, 1024);
        photon_at_bin(blocks[1], column + k % 2, ROW, kev[1][k % 2], t + SPACING * k + SPACING / 3,
                      1024);
        photon_at_bin(blocks[2], column + 1 - k % 2, ROW, kev[2][1 - k % 2],
                      t + SPACING * k + 2 * SPACING / 3, 1024);
      end
      repeat (SPACING * EVENTS + 3000) @(posedge vif.clk);
      env.drain_and_check();
      stop_and_settle();
      expected[0] = '{EVENTS / 2, EVENTS / 2};
      expected[1] = '{65535, 7 + EVENTS / 2};
      expected[2] = '{EVENTS / 2, EVENTS / 2};
      $display("flood bins %0d and %0d: %0d and %0d", flood_low, flood_low + 1,
               env.model.flood[flood_low], env.model.flood[flood_low + 1]);
      if (env.model.flood[flood_low] != 1000 + EVENTS / 2 || env.model.flood[flood_low + 1] != 65535) begin
        env.fail("model: the flood events did not land on the directed word");
      end
      foreach (blocks[b]) begin
        $display("spectrum bins %0d and %0d: %0d and %0d", spec_bin[b], spec_bin[b] + 1,
                 env.model.spectra[spec_bin[b]], env.model.spectra[spec_bin[b] + 1]);
        if (env.model.spectra[spec_bin[b]] != expected[b][0] ||
            env.model.spectra[spec_bin[b] + 1] != expected[b][1]) begin
          env.fail($sformatf("model: the spectrum events of block %0d did not land on the directed word",
                             blocks[b]));
        end
      end
      compare_histograms("after the run");
      if (env.model.flood[flood_low + 1] == 65535 && env.model.flood[flood_low] < 65535) begin
        env.cg_hist_word.sample(1);
      end
      if (env.model.spectra[spec_bin[1]] == 65535 && env.model.spectra[spec_bin[1] + 1] < 65535) begin
        env.cg_hist_word.sample(0);
      end

      // a clear pass zeroes both halves, which then count again
      env.reg_write(REG_CMD, (32'(1) << CMD_FLOOD_CLEAR) | (32'(1) << CMD_SPEC_CLEAR));
      env.wait_idle();
      env.model.clear_flood();
      env.model.clear_spectra();
      compare_histograms("after the clear");
      env.set_run(1);
      t = vif.now + 200;
      for (int k = 0; k < 8; k++) begin
        foreach (blocks[b]) begin
          photon_at_bin(blocks[b], column + (k + b) % 2, ROW, kev[b][k % 2],
                        t + SPACING * k + b * SPACING / 3, 1024);
        end
      end
      repeat (SPACING * 8 + 3000) @(posedge vif.clk);
      stop_and_settle();
      if (env.model.flood[flood_low] != 4 || env.model.flood[flood_low + 1] != 4) begin
        env.fail("model: the second run did not land on the directed flood word");
      end
      compare_histograms("after the clear and a second run");
    endtask

    // ---- table entries that share a memory word -------------------------------------

    // reads a whole range back and compares it with the values written
    task compare_table(string name, bit [3:0] sel, int addr, int count, int expected[$]);
      int observed[$];
      int shown;
      env.apb.table_read(sel, addr, count, observed);
      shown = 0;
      foreach (observed[i]) begin
        if (observed[i] != expected[i]) begin
          if (shown < 8) begin
            env.fail($sformatf("%s[%0d] reads 0x%0h, written 0x%0h", name, addr + i, observed[i],
                               expected[i]));
          end
          shown++;
        end
      end
      if (shown > 0) env.fail($sformatf("%s: %0d of %0d entries wrong", name, shown, count));
    endtask

    // writes entries one at a time, each with its own TBL_ADDR write
    task write_entries(table_entry_t entries[$], ref int histogram[int]);
      int one[$];
      foreach (entries[i]) begin
        one = '{entries[i].value};
        if (entries[i].sel inside {TBL_FLOOD, TBL_SPECTRA}) begin
          env.apb.table_write(entries[i].sel, entries[i].addr, one);
          histogram[(int'(entries[i].sel) << 16) | entries[i].addr] = entries[i].value;
        end else begin
          env.table_write(entries[i].sel, entries[i].addr, one);
        end
      end
    endtask

    function void shuffle_entries(ref table_entry_t entries[$]);
      table_entry_t swap;
      int j;
      for (int i = entries.size() - 1; i > 0; i--) begin
        j          = $urandom_range(0, i);
        swap       = entries[i];
        entries[i] = entries[j];
        entries[j] = swap;
      end
    endfunction

    // Random fills of the map and the coefficients, then words of four map entries, two
    // coefficients and two histogram bins written in scrambled order, each entry three
    // times. Events then hit every entry of the map words through a general kernel.
    task test_table_neighbours();
      localparam int SLOT     = 9;
      localparam int ROW      = 24;
      localparam int FIRST_IX = 24;
      localparam int WIDTH    = 16;
      int kernel_blocks[2] = '{1, 5};
      int histogram[int];
      table_entry_t words[$];
      table_entry_t e;
      table_entry_t pass[$];
      int data[$];
      int expected[$];
      int value;
      int sumh;
      bit hit[int];
      int missed;
      longint unsigned t;

      imports(1, 8'h01);
      knobs.local_rate_khz  = 300;
      knobs.import_rate_khz = 200;
      knobs.pileup_percent  = 0;
      env.bring_up();
      env.scanner.noise_on = 0;

      // random fills, read back in full
      data.delete();
      repeat (TBL_COEF_SIZE) data.push_back(int'($urandom_range(0, 65535)));
      env.table_write(TBL_COEF, 0, data);
      data.delete();
      repeat (TBL_POSMAP_SIZE) data.push_back(int'($urandom_range(0, 255)));
      env.table_write(TBL_POSMAP, 0, data);
      expected.delete();
      foreach (env.mcfg.coef[slot, k]) expected.push_back(env.mcfg.coef[slot][k]);
      compare_table("COEF", TBL_COEF, 0, TBL_COEF_SIZE, expected);
      expected.delete();
      foreach (env.mcfg.posmap[a]) expected.push_back(int'(env.mcfg.posmap[a]));
      compare_table("POSMAP", TBL_POSMAP, 0, TBL_POSMAP_SIZE, expected);

      // the words under test: one map row of each kernel block, two far corners, every
      // coefficient of one slot and a few histogram words
      words.delete();
      foreach (kernel_blocks[b]) begin
        for (int ix = FIRST_IX; ix < FIRST_IX + WIDTH; ix++) begin
          words.push_back('{TBL_POSMAP, kernel_blocks[b] * 4096 + ROW * 64 + ix, 0});
        end
      end
      for (int i = 0; i < 4; i++) words.push_back('{TBL_POSMAP, i, 0});
      for (int i = 0; i < 4; i++) words.push_back('{TBL_POSMAP, TBL_POSMAP_SIZE - 4 + i, 0});
      for (int k = 0; k < MAX_TAPS; k++) words.push_back('{TBL_COEF, SLOT * MAX_TAPS + k, 0});
      for (int i = 0; i < 4; i++) words.push_back('{TBL_FLOOD, 2 * 700 + i, 0});
      for (int i = 0; i < 4; i++) words.push_back('{TBL_SPECTRA, 2 * 1500 + i, 0});

      // bursts through the auto-increment, then shuffled single writes, with scratch values
      foreach (words[i]) begin
        data = '{int'($urandom_range(0, 65535)) & ((words[i].sel == TBL_POSMAP) ? 255 : 65535)};
        env.table_write(words[i].sel, words[i].addr, data);
        if (words[i].sel inside {TBL_FLOOD, TBL_SPECTRA}) begin
          histogram[(int'(words[i].sel) << 16) | words[i].addr] = data[0];
        end
      end
      pass = words;
      foreach (pass[i]) pass[i].value = int'($urandom_range(0, 65535)) & ((pass[i].sel == TBL_POSMAP) ? 255 : 65535);
      shuffle_entries(pass);
      write_entries(pass, histogram);

      // final values, each word from its last entry down, words in shuffled order
      pass.delete();
      for (int i = words.size() - 1; i >= 0; i--) begin
        e = words[i];
        case (e.sel)
          TBL_POSMAP: e.value = (e.addr * 37 + 11) & 255;
          TBL_COEF: begin
            value   = env.kernel_coef(e.addr % MAX_TAPS) + ((e.addr % 2 == 1) ? 60 : -60);
            e.value = value & 16'hffff;
          end
          default: e.value = (e.addr * 1021 + 5) & 16'hffff;
        endcase
        pass.push_back(e);
      end
      for (int i = 0; i + 4 <= pass.size(); i += 4) begin
        if ($urandom_range(0, 1) == 1) begin
          for (int j = 0; j < 4; j++) begin
            e = pass[i + j];
            pass[i + j] = pass[(pass.size() - 4 - i) + j];
            pass[(pass.size() - 4 - i) + j] = e;
          end
        end
      end
      write_entries(pass, histogram);

      // every entry back, the map and the coefficients in full
      expected.delete();
      foreach (env.mcfg.coef[slot, k]) expected.push_back(env.mcfg.coef[slot][k]);
      compare_table("COEF", TBL_COEF, 0, TBL_COEF_SIZE, expected);
      expected.delete();
      foreach (env.mcfg.posmap[a]) expected.push_back(int'(env.mcfg.posmap[a]));
      compare_table("POSMAP", TBL_POSMAP, 0, TBL_POSMAP_SIZE, expected);
      foreach (histogram[key]) begin
        expected = '{histogram[key]};
        compare_table((key >> 16) == TBL_FLOOD ? "FLOOD" : "SPECTRA", 4'(key >> 16), key & 16'hffff,
                      1, expected);
      end

      // a general kernel of 32 taps in SLOT for the two blocks, the reference one elsewhere
      sumh = 0;
      for (int k = 0; k < MAX_TAPS; k++) sumh += env.mcfg.coef[SLOT][k];
      data = '{(int'(KERNEL_GENERAL) << DESC_TYPE_LSB) | ((MAX_TAPS - 1) << DESC_LEN_LSB) |
               (KERNEL_OFFSET << DESC_OFFSET_LSB) | (int'(NOUT_2) << DESC_NOUT_LSB) |
               (KERNEL_SHIFT << DESC_SHIFT_LSB), sumh & 32'h3f_ffff};
      env.table_write(TBL_DESC, SLOT * 2, data);
      env.load_kernel(KERNEL_SLOT, KERNEL_TAPS, KERNEL_OFFSET, KERNEL_SHIFT);
      env.reg_write(REG_BLOCK_KERNEL, {4'(KERNEL_SLOT), 4'(KERNEL_SLOT), 4'(SLOT), 4'(KERNEL_SLOT),
                                       4'(KERNEL_SLOT), 4'(KERNEL_SLOT), 4'(SLOT), 4'(KERNEL_SLOT)});
      env.reg_write(REG_CMD, (32'(1) << CMD_FLOOD_CLEAR) | (32'(1) << CMD_SPEC_CLEAR));
      env.wait_idle();
      env.model.clear_flood();
      env.model.clear_spectra();

      // one event on each map entry of the row, each with a partner on import 0
      env.set_run(1);
      t = vif.now + 300;
      for (int ix = FIRST_IX; ix < FIRST_IX + WIDTH; ix++) begin
        foreach (kernel_blocks[b]) begin
          photon_at_bin(kernel_blocks[b], ix, ROW, 480.0 + 4.0 * ix, t, 1024 + 64 * b);
          remote(0, t + 1, 500, 505.0);
          t += 200;
        end
      end
      while (coarse_diff(vif.now, t + 1500) < 0) @(posedge vif.clk);
      foreach (env.model.anger_q[i]) begin
        if (env.model.anger_q[i].iy == ROW && env.model.anger_q[i].status == EV_OK) begin
          hit[env.model.anger_q[i].block * 4096 + ROW * 64 + env.model.anger_q[i].ix] = 1;
        end
      end

      // random photons over the random map afterwards, so that none piles up with the above
      env.run_traffic(int'(40 * CLOCKS_PER_US));
      env.drain_and_check();
      missed = 0;
      foreach (kernel_blocks[b]) begin
        for (int ix = FIRST_IX; ix < FIRST_IX + WIDTH; ix++) begin
          if (!hit.exists(kernel_blocks[b] * 4096 + ROW * 64 + ix)) missed++;
        end
      end
      $display("table neighbours: %0d of %0d directed map entries hit, %0d table refusals", 2 * WIDTH - missed,
               2 * WIDTH, env.apb.table_refusals);
      if (missed > 0) env.fail($sformatf("model: %0d directed map entries not hit", missed));
    endtask

    // delayed comparator outcomes after each step of a stream cut at a merge output time
    typedef struct {
      int count[COINC_NUM_CNT];
      int counted;
      int pairs;
      int taken;
    } delayed_state_t;

    function void delayed_states(m_single_t stream[$], longint unsigned cut,
                                 ref delayed_state_t states[$]);
      brg_coinc_model comparator;
      delayed_state_t state;
      longint unsigned next_time;
      comparator = new(env.mcfg, 1);
      comparator.reset();
      states.delete();
      for (int k = 0; k <= stream.size(); k++) begin
        if (k > 0) comparator.accept(stream[k-1]);
        state.count   = comparator.count;
        state.pairs   = comparator.pairs.size();
        state.taken   = k;
        state.counted = 2 * (state.count[COINC_CNT_PAIRS] + state.count[COINC_CNT_ELSEWHERE]);
        for (int i = COINC_CNT_MULT_LOCAL; i < COINC_NUM_CNT; i++) state.counted += state.count[i];
        states.push_back(state);

        // a watermark before the next single can close the open group
        next_time = (k < stream.size()) ? stream[k].ts : cut;
        if (comparator.group.size() > 0 &&
            time_diff(next_time, comparator.t_open) >= longint'(env.mcfg.window) * 4096) begin
          comparator.close_group();
          state.count   = comparator.count;
          state.pairs   = comparator.pairs.size();
          state.counted = 2 * (state.count[COINC_CNT_PAIRS] + state.count[COINC_CNT_ELSEWHERE]);
          for (int i = COINC_CNT_MULT_LOCAL; i < COINC_NUM_CNT; i++) state.counted += state.count[i];
          states.push_back(state);
        end
      end
    endfunction

    // Times of the lagging import's singles. A class member, because the process that
    // holds the import back reads it while the test adds to it, and Verilator does not
    // build writes to a local associative array that a forked process has captured.
    bit lagging_singles[longint unsigned];

    // The lagging import sends only directed singles at s_1, s_2, ... while the others run
    // ahead, so the merge output moves from one to the next in a burst. Local singles that
    // enter at one cut fall due at the next, so the delayed path stays busy after the
    // merge has caught up. DELAYED_EN clears at every second cut once the merge is through
    // its burst, and is set again before the next cut.
    task test_delayed_clear_burst();
      localparam int LAGGING = 3;
      localparam int DELAY   = 1000;
      localparam int CUTS    = 12;
      localparam int STEP    = 1000;
      localparam int DUE     = 16;
      localparam int MARGIN  = 24;
      longint unsigned cuts[CUTS];
      longint unsigned segment_start;
      longint unsigned cut;
      longint unsigned shifted;
      bit segment_open;
      bit [31:0] ctrl;
      bit [31:0] earlier[NUM_CNT];
      bit [31:0] later[NUM_CNT];
      bit holding_back;
      m_single_t stream[$];
      m_single_t all[$];
      delayed_state_t states[$];
      int burst;
      int entered;
      int fifo_waiting;
      int flushed;
      int drops;
      int found;
      int delta[COINC_NUM_CNT];
      int reached;
      int rounds;

      imports(4, 8'h0f);
      knobs.local_rate_khz  = 600;
      knobs.import_rate_khz = 400;
      knobs.pileup_percent  = 0;
      knobs.delayed_enable  = 0;
      env.bring_up();
      env.reg_write(REG_DELAY_OFFSET, DELAY);
      env.reg_write(REG_STALE_LIMIT, 32'hffff);
      foreach (env.imp[i]) env.imp[i].link_delay = (i == LAGGING) ? 1300 : 600;
      env.imp[LAGGING].wm_cadence = 32'h7fff_ffff;

      // The cuts and import singles before each. Local singles enter at every even cut and
      // fall due at the odd cut after it, so the merge burst of an odd cut is short and the
      // delayed path has more to do than the merge. Two cuts go first without singles of
      // their own, so that the local merge FIFO does not fill while the merge waits.
      segment_start = vif.now + 1000;
      for (int c = 0; c < CUTS; c++) begin
        cuts[c] = segment_start + STEP * c;
        remote(LAGGING, cuts[c], 1000, 505.0);
        lagging_singles[(cuts[c] << FRAC_W) + 1000] = 1;
        if (c < 2) continue;
        if (c % 2 == 1) begin
          for (int k = 1; k <= DUE; k++) photon(k % NUM_BLOCKS, 16 * c + k, 511.0, cuts[c] - DELAY - 48 * k, 300);
        end
        for (int k = 1; k <= 6; k++) remote(k % 3, cuts[c] - 30 * k, 700, 505.0);
      end
      // DELAYED_EN is set while the merge still waits for the first cut
      ctrl = '0;
      ctrl[CTRL_RUN]         = 1;
      ctrl[CTRL_REJECT_BOTH] = knobs.reject_both;
      env.set_run(1);
      env.reg_write(REG_CTRL, ctrl | (32'(1) << CTRL_DELAYED_EN));
      holding_back = 1;
      fork
        while (holding_back) begin
          @(posedge vif.clk);
          for (int i = env.scanner.remote_q[LAGGING].size() - 1; i >= 0; i--) begin
            if (!lagging_singles.exists(env.scanner.remote_q[LAGGING][i].ts)) env.scanner.remote_q[LAGGING].delete(i);
          end
        end
      join_none
      fork
        env.run_traffic(int'(cuts[CUTS-1] + 2000 - vif.now));
      join_none

      reached      = 0;
      rounds       = 0;
      segment_open = 0;
      foreach (earlier[i]) earlier[i] = 0;
      for (int c = 0; c < CUTS; c++) begin
        cut = (cuts[c] << FRAC_W) + 1000;
        while (!(env.imp[LAGGING].sent_any && env.imp[LAGGING].last_beat == cut) &&
               coarse_diff(vif.now, cuts[c] + env.imp[LAGGING].link_delay + 1000) < 0) begin
          @(posedge vif.clk);
        end
        if (env.imp[LAGGING].last_beat != cut) begin
          env.fail($sformatf("cut %0d: the lagging import did not send its directed single", c));
          break;
        end
        if (c < 2 || c % 2 == 0) continue;

        // the singles of the merge burst up to this cut
        env.model.join_ready();
        all = env.model.local_q;
        foreach (env.model.import_q[k]) foreach (env.model.import_q[k][i]) all.push_back(env.model.import_q[k][i]);
        burst = 0;
        foreach (all[i]) begin
          if (time_diff(all[i].ts, (cuts[c-1] << FRAC_W) + 1000) > 0 && time_diff(all[i].ts, cut) <= 0) burst++;
        end

        // clear once the merge has emitted them, at one per two clocks
        repeat (2 * burst + MARGIN) @(posedge vif.clk);
        env.reg_write(REG_CTRL, ctrl);
        $display("cut %0d: merge burst of %0d singles, DELAYED_EN cleared at cycle %0d", c, burst, vif.cycle);
        repeat (400) @(posedge vif.clk);
        foreach (later[i]) env.apb.read_counter(i, later[i]);

        // the segment's delayed stream: everything since DELAYED_EN was last set, up to the cut
        entered      = 0;
        fifo_waiting = 0;
        stream.delete();
        brg_chain_model::sort_stable(all);
        foreach (all[i]) begin
          if (segment_open && time_diff(all[i].ts, segment_start) <= 0) continue;
          if (time_diff(all[i].ts, cut) > 0) continue;
          entered++;
          if (all[i].origin == 0) begin
            shifted = (all[i].ts + (longint'(DELAY) << FRAC_W)) & TIME_MASK;
            if (time_diff(shifted, cut) > 0) begin
              fifo_waiting++;
              continue;
            end
            all[i].ts = shifted;
          end
          stream.push_back(all[i]);
        end
        brg_chain_model::sort_by_time_origin(stream);
        delayed_states(stream, cut, states);

        // the counters moved to one of the states, and every other single was flushed
        foreach (delta[i]) delta[i] = int'(later[CNT_D_PAIRS + i] - earlier[CNT_D_PAIRS + i]);
        flushed = int'(later[CNT_DELAY_FLUSH] - earlier[CNT_DELAY_FLUSH]);
        drops   = int'(later[CNT_DELAY_DROP] - earlier[CNT_DELAY_DROP]);
        // a single that joins an open group moves no counter, so the latest match is taken
        found   = -1;
        foreach (states[k]) if (states[k].count == delta) found = k;
        $display("cut %0d: %0d singles entered (%0d not due), stream %0d, comparator took up to %0d, DELAY_FLUSH %0d, DELAY_DROP %0d",
                 c, entered, fifo_waiting, stream.size(), (found < 0) ? -1 : states[found].taken,
                 flushed, drops);
        rounds++;
        if (found < 0) begin
          env.fail($sformatf("cut %0d: delayed counters match no prefix of the delayed stream", c));
        end else begin
          if (states[found].counted + drops + flushed != entered) begin
            env.fail($sformatf("cut %0d: %0d singles entered, %0d counted, %0d dropped, %0d flushed", c,
                               entered, states[found].counted, drops, flushed));
          end
          if (states[found].taken < stream.size()) begin
            reached++;
            env.cg_delayed_flush.sample(2);
          end
        end
        if (drops != 0) env.fail($sformatf("cut %0d: DELAY_DROP moved by %0d", c, drops));
        foreach (earlier[i]) earlier[i] = later[i];

        // set again while the merge waits for the next cut
        env.reg_write(REG_CTRL, ctrl | (32'(1) << CTRL_DELAYED_EN));
        segment_open  = 1;
        segment_start = cut;
      end
      holding_back = 0;
      env.imp[LAGGING].wm_cadence = int'(knobs.wm_cadence);
      $display("delayed clear in bursts: %0d of %0d clears flushed singles the comparator had not taken",
               reached, rounds);
      env.reg_write(REG_CTRL, ctrl);
      env.drain_and_check();
    endtask

    // ---- sample store shared by blocks, stale rule, idle deadlines -----------------

    // Store index that the next forced strobe of every block takes. The model counts a
    // strobe at the edge after it is driven, so the count is read two edges after.
    task align_forced(output longint base);
      do @(posedge vif.clk); while (vif.cycle % 4 != 1);
      base = env.model.ingest.index + 1;
    endtask

    // a forced pulse whose trigger falls on strobe index, with a TDC hit and a partner
    function void pulse_at(int block, longint base, longint index);
      int sums[$] = '{0, 600, 900, 700, 450, 280, 170, 100, 60, 30, 10, 0};
      longint pad;
      pad = index - 1 - base - longint'(env.scanner.forced[block].size());
      if (pad < 0) begin
        env.fail($sformatf("block %0d: strobe %0d is already forced", block, index));
        return;
      end
      repeat (pad) env.scanner.forced[block].push_back(level(0));
      force_sums(block, sums, 120);
    endfunction

    // reset with the lanes quiet; registers return to their reset values, tables stay
    task restart_quiet();
      env.adc.enable = 0;
      foreach (env.imp[i]) env.imp[i].enable = 0;
      repeat (8) @(posedge vif.clk);
      env.reset();
      env.lm.words.delete();
      env.lm.nows.delete();
      env.exp.beats.delete();
      env.exp.nows.delete();
      foreach (env.imp[i]) env.imp[i].sent_any = 0;
      repeat (4) @(posedge vif.clk);
      env.configure();
    endtask

    // trigger of the model with the given id
    function m_trig_t fired_id(int id);
      foreach (env.model.ingest.fired[i]) if (env.model.ingest.fired[i].id == id) return env.model.ingest.fired[i];
      env.fail($sformatf("model: no trigger with id %0d", id));
      return env.model.ingest.fired[0];
    endfunction

    // Photon pairs on blocks 1 and 2 (one macro word) and on blocks 2 and 6 (two macros),
    // zero to five strobes apart, so that each service meets store writes of both parities.
    task test_store_shared_words();
      localparam int GROUPS  = 48;
      localparam int SPACING = 220;
      int pairs[2][2] = '{'{1, 2}, '{2, 6}};
      int seen[2][2][2];
      longint unsigned t;
      longint unsigned t_second;
      int p;
      int a;
      int b;
      int delta;
      m_trig_t first;
      m_trig_t second;

      imports(1, 8'h01);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      env.bring_up();
      env.load_kernel(5, 32, KERNEL_OFFSET, KERNEL_SHIFT, KERNEL_GENERAL);
      env.reg_write(REG_BLOCK_KERNEL, {4'(KERNEL_SLOT), 4'd5, {6{4'(KERNEL_SLOT)}}});
      env.set_run(1);
      t = vif.now + 400;
      for (int g = 0; g < GROUPS; g++) begin
        p        = g % 2;
        t_second = t + 4 * ((g / 2) % 6) + ((g / 12) % 2);
        photon(pairs[p][0], (37 * g + 11) % 256, 480.0 + 2.0 * g, t, (613 * g) % 4096);
        photon(pairs[p][1], (53 * g + 90) % 256, 520.0 - 2.0 * g, t_second, (1301 * g) % 4096);
        remote(0, t + 1, 300, 505.0);
        remote(0, t_second + 1, 900, 505.0);
        t += SPACING + (g % 3);
      end
      while (coarse_diff(vif.now, t + 1000) < 0) @(posedge vif.clk);
      env.drain_and_check();

      // trigger pairs by index parity of the first and parity of the distance
      foreach (seen[i, j, k]) seen[i][j][k] = 0;
      for (int i = 0; i + 1 < env.model.ingest.fired.size(); i++) begin
        first  = env.model.ingest.fired[i];
        second = env.model.ingest.fired[i+1];
        delta  = int'(second.index - first.index);
        if (delta > 6) continue;
        for (int q = 0; q < 2; q++) begin
          a = pairs[q][0];
          b = pairs[q][1];
          if ((first.block == a && second.block == b) || (first.block == b && second.block == a)) begin
            seen[q][first.index % 2][delta % 2]++;
          end
        end
      end
      foreach (seen[q, i, j]) begin
        $display("blocks %0d and %0d: %0d trigger pairs from an %s index, %s distance", pairs[q][0],
                 pairs[q][1], seen[q][i][j], i ? "odd" : "even", j ? "odd" : "even");
        if (seen[q][i][j] == 0) env.fail("a parity case of the trigger pairs was not reached");
      end
      if (env.model.local_q.size() < 2 * GROUPS - 4) begin
        env.fail($sformatf("model: %0d singles from %0d photons", env.model.local_q.size(), 2 * GROUPS));
      end
    endtask

    // Eight blocks trigger on two adjacent strobes whose windows straddle the 512-sample
    // wrap of the store. PILEUP_LEN 255 holds every record for 254 strobes, then the
    // engine serves them back to back with the general kernel (32 taps, N = 4), so the
    // last two in the queue find their windows gone. The first four blocks of the queue
    // alternate between the two macros of a bank from one round to the next.
    localparam int SLOT_OLD   = 5;
    localparam int SLOT_YOUNG = 7;
    localparam int SLOT_LIMIT = 6;

    task setup_chain();
      env.load_kernel(SLOT_OLD, MAX_TAPS, 0, KERNEL_SHIFT, KERNEL_GENERAL, NOUT_4);
      env.load_kernel(SLOT_YOUNG, MAX_TAPS, 48, KERNEL_SHIFT, KERNEL_GENERAL, NOUT_4);
      env.reg_write(REG_PILEUP_LEN, 32'd255);
      env.reg_write(REG_SORT_LATENCY, 32'd6000);
      env.reg_write(REG_HIT_TIMEOUT, 32'd30000);
    endtask

    task test_stale_store_wrap();
      longint base;
      longint n;
      int first_group;
      int stale_blocks[$];
      int expected_stale;

      imports(1, 8'h01);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      env.bring_up();
      env.scanner.noise_on = 0;
      setup_chain();
      env.reg_write(REG_BLOCK_KERNEL, {4'(SLOT_OLD), 4'(SLOT_OLD), 4'(SLOT_YOUNG), 4'(SLOT_OLD),
                                       4'(SLOT_OLD), 4'(SLOT_OLD), 4'(SLOT_YOUNG), 4'(SLOT_OLD)});
      env.set_run(1);
      repeat (400) @(posedge vif.clk);
      expected_stale = 0;
      for (int round = 0; round < 2; round++) begin
        first_group = (round == 0) ? 0 : 4;

        // windows n - 31 to n + 3 around a multiple of 512
        align_forced(base);
        n = ((base + 40) / 512 + 1) * 512 + 16;
        for (int k = 0; k < 4; k++) pulse_at(first_group + k, base, n);
        for (int k = 0; k < 4; k++) pulse_at((first_group + 4 + k) % 8, base, n + 1);
        $display("round %0d: blocks %0d to %0d trigger at index %0d, the others at %0d", round,
                 first_group, first_group + 3, n, n + 1);
        while (env.model.ingest.index < n + 254 + 8 * 48) @(posedge vif.clk);
        repeat (2000) @(posedge vif.clk);
        expected_stale += 2;
      end
      repeat (int'(20 * CLOCKS_PER_US)) @(posedge vif.clk);
      env.drain_and_check();

      foreach (env.model.pulse.stale_ids[i]) stale_blocks.push_back(fired_id(env.model.pulse.stale_ids[i]).block);
      $display("stale records of blocks %p, model", stale_blocks);
      if (stale_blocks != '{6, 7, 2, 3}) env.fail("model: the last two records of each round are not the stale ones");
      if (env.model.local_q.size() == 0) env.fail("model: no single from the records that straddle the wrap");
    endtask

    // A record behind six general kernels (32 taps, N = 4) starts with its window whole
    // but too old to survive its own service. The worst-case service of the specification
    // cannot place a start that closely, so the chain is measured first through PE_BUSY,
    // which counts the core gate from each start to its result: one record alone gives
    // its service plus the result latency, where the service is at least its 128 steps,
    // and the chain gives the sum of the services plus that latency.
    task test_stale_service_limit();
      localparam int CHAIN   = 6;
      localparam int TARGET  = 6;
      localparam int STEPS   = 128;
      localparam int AIM_AGE = 490;
      longint base;
      longint n;
      bit [31:0] busy_before;
      bit [31:0] busy_after;
      longint single_clocks;
      longint chain_clocks;
      longint lo;
      longint hi;
      int offset;
      m_trig_t stale_one;

      imports(1, 8'h01);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      env.bring_up();
      env.scanner.noise_on = 0;
      setup_chain();
      env.load_kernel(SLOT_LIMIT, MAX_TAPS, 0, KERNEL_SHIFT, KERNEL_GENERAL, NOUT_4);
      env.reg_write(REG_BLOCK_KERNEL, {4'(KERNEL_SLOT), 4'(SLOT_LIMIT), 4'(SLOT_YOUNG), {5{4'(SLOT_OLD)}}});
      env.set_run(1);
      repeat (400) @(posedge vif.clk);

      // one record alone, then the chain
      for (int round = 0; round < 2; round++) begin
        env.apb.read_counter(CNT_PE_BUSY, busy_before);
        align_forced(base);
        n = base + 8;
        for (int b = 0; b < ((round == 0) ? 1 : CHAIN); b++) pulse_at(b, base, n);
        while (env.model.ingest.index < n + 254 + CHAIN * 48 + 40) @(posedge vif.clk);
        env.apb.read_counter(CNT_PE_BUSY, busy_after);
        if (round == 0) single_clocks = longint'(busy_after - busy_before);
        else chain_clocks = longint'(busy_after - busy_before);
      end

      // the singles and their partners leave the sorter and the merge before the stop
      repeat (int'(20 * CLOCKS_PER_US)) @(posedge vif.clk);

      // The first start comes within two strobes of index n + 254 and the target's start
      // lies between the chain less the latency and the whole chain. Its window starts at
      // n + offset - 31.
      lo = 254 + (chain_clocks - (single_clocks - STEPS)) / 4 - 1;
      hi = 254 + 2 + (chain_clocks + 3) / 4 + 1;
      offset = int'((lo + hi) / 2 + 31 - AIM_AGE);
      $display("PE_BUSY: %0d clocks for one record, %0d for a chain of %0d; target offset %0d, age at start %0d to %0d",
               single_clocks, chain_clocks, CHAIN, offset, lo + 31 - offset, hi + 31 - offset);
      if (offset < 0 || offset > 63 || lo + 31 - offset + 44 < STORE_DEPTH || hi + 31 - offset >= STORE_DEPTH) begin
        env.fail("the measured chain leaves no offset that puts the target between the two limits");
        offset = (offset < 0) ? 0 : (offset > 63) ? 63 : offset;
      end
      stop_and_settle();
      env.load_kernel(SLOT_LIMIT, MAX_TAPS, offset, KERNEL_SHIFT, KERNEL_GENERAL, NOUT_4);
      env.set_run(1);
      repeat (400) @(posedge vif.clk);

      // the same chain with the target behind it
      align_forced(base);
      n = base + 8;
      env.model.pulse.hint_valid = 1;
      env.model.pulse.hint_block = TARGET;
      env.model.pulse.hint_index = n;
      env.model.pulse.hint_lo    = n + lo;
      env.model.pulse.hint_hi    = n + hi;
      for (int b = 0; b <= TARGET; b++) pulse_at(b, base, n);
      while (env.model.ingest.index < n + 254 + (TARGET + 1) * 48 + 40) @(posedge vif.clk);
      repeat (int'(20 * CLOCKS_PER_US)) @(posedge vif.clk);
      env.drain_and_check();
      if (env.model.pulse.stale_ids.size() != 1) begin
        env.fail($sformatf("model: %0d stale records, the target alone expected",
                           env.model.pulse.stale_ids.size()));
      end else begin
        stale_one = fired_id(env.model.pulse.stale_ids[0]);
        if (stale_one.block != TARGET) env.fail($sformatf("model: block %0d stale, not the target", stale_one.block));
      end
    endtask

    // A trigger four strobes after reset, and triggers whose windows start one strobe
    // before and exactly at the first store write, with the general kernel (offset 0).
    task test_stale_after_reset();
      localparam int EARLY  = 0;
      localparam int BEFORE = 3;
      localparam int AT     = 5;
      longint base;
      int fresh;

      imports(1, 8'h01);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      env.bring_up();
      env.scanner.noise_on = 0;
      env.load_kernel(SLOT_OLD, MAX_TAPS, 0, KERNEL_SHIFT, KERNEL_GENERAL, NOUT_4);
      foreach (env.scanner.pedestal[l]) env.scanner.pedestal[l] = 2040.0;
      restart_quiet();
      env.reg_write(REG_BLOCK_KERNEL, {4'(KERNEL_SLOT), 4'(KERNEL_SLOT), 4'(SLOT_OLD),
                                       4'(KERNEL_SLOT), 4'(SLOT_OLD), 4'(KERNEL_SLOT),
                                       4'(KERNEL_SLOT), 4'(SLOT_OLD)});
      env.set_run(1);

      // forced strobes from the first one after reset
      base = env.model.ingest.index + 1;
      if (base != 0) env.fail($sformatf("model: %0d strobes counted before the lanes started", base));
      pulse_at(EARLY, 0, 4);
      pulse_at(BEFORE, 0, 30);
      pulse_at(AT, 0, 31);
      env.adc.enable = 1;
      repeat (4 * 400) @(posedge vif.clk);
      env.drain_and_check();

      if (env.model.pulse.stale_ids.size() != 2 ||
          fired_id(env.model.pulse.stale_ids[0]).index != 4 ||
          fired_id(env.model.pulse.stale_ids[1]).index != 30) begin
        env.fail("model: the triggers at strobes 4 and 30 are not the stale ones");
      end
      fresh = 0;
      foreach (env.model.local_q[i]) if (((env.model.local_q[i].crystal >> 8) & 7) == AT) fresh++;
      if (fresh != 1) env.fail($sformatf("model: %0d singles from the trigger whose window starts at the first write", fresh));
    endtask

    // A sum that rises over five strobes under reject-both gives one trigger and keeps its
    // single. A second photon on a tail still raises a tail trigger, and both go.
    task test_slow_rise_reject_both();
      localparam int RAMP = 2;
      localparam int TAIL = 5;
      int ramp_photon[$] = '{0, 220, 470, 730, 980, 1180, 1260, 1200, 1010, 830, 670, 540, 430,
                             340, 270, 210, 160, 120, 90, 60, 40, 20, 0, 0};
      int tail_photon[$] = '{0, 250, 700, 1000, 1050, 840, 670, 540, 940, 1240, 1260, 1010, 800,
                             640, 510, 410, 330, 260, 210, 170, 130, 100, 80, 60, 40, 20, 0, 0};
      int kept;
      imports(1, 8'h01);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      knobs.reject_both     = 1;
      env.bring_up();
      env.scanner.noise_on = 0;
      env.reg_write(reg_addr_t'(REG_TRIG_THRESH + 4 * RAMP), 32'd200);
      env.reg_write(reg_addr_t'(REG_REARM_THRESH + 4 * RAMP), 32'd100);
      env.reg_write(reg_addr_t'(REG_TRIG_THRESH + 4 * TAIL), 32'd200);
      env.reg_write(reg_addr_t'(REG_REARM_THRESH + 4 * TAIL), 32'd100);
      env.reg_write(REG_PILEUP_STEP, 32'd150);
      repeat (400) @(posedge vif.clk);
      env.set_run(1);

      force_sums(RAMP, ramp_photon, 200);
      wait_forced(RAMP);
      expect_counter(CNT_TRIGGERS, 1, "TRIGGERS after the slow rise");
      expect_counter(CNT_TAIL_TRIGGERS, 0, "TAIL_TRIGGERS after the slow rise");

      force_sums(TAIL, tail_photon, 200);
      wait_forced(TAIL);
      repeat (3000) @(posedge vif.clk);
      env.drain_and_check();
      kept = 0;
      foreach (env.model.local_q[i]) if (((env.model.local_q[i].crystal >> 8) & 7) == RAMP) kept++;
      $display("slow rise: %0d triggers, %0d tail triggers, %0d pile-up records, %0d single kept",
               env.model.ingest.triggers, env.model.ingest.tail_triggers, env.model.pulse.pileups, kept);
      if (env.model.ingest.triggers != 2 || env.model.ingest.tail_triggers != 1) begin
        env.fail("model: not one trigger per photon and one tail trigger");
      end
      if (kept != 1) env.fail("model: the slow rise did not keep its single");
      if (env.model.pulse.pileups != 2) env.fail("model: the tail pair was not rejected as a pair");
    endtask

    // Block 3 has its pedestal 20 codes above mid-scale on every lane, so from reset its sum
    // stays at 80, between re-arm (60) and the threshold (120). A photon fires, the block
    // stays disarmed and frozen until FREEZE_MAX at its reset value lifts the freeze, and a
    // second photon then fires.
    task test_pedestal_from_reset();
      localparam int BLOCK   = 3;
      localparam int FIRST   = 40;
      localparam int PROBE   = 500;
      localparam int SECOND  = 1200;
      int pulse[$] = '{0, 400, 700, 550, 420, 320, 240, 180, 130, 90, 60, 40, 20, 0};
      int probe[$] = '{0, 150, 300, 380, 300, 150, 50, 0};
      longint index;

      imports(1, 8'h01);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      env.bring_up();
      env.scanner.noise_on = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) env.scanner.pedestal[4*BLOCK+c] = 2068.0;
      restart_quiet();
      env.set_run(1);

      // forced strobes of the block from the first one after reset
      index = 0;
      repeat (FIRST - 1) begin
        env.scanner.forced[BLOCK].push_back(level(0));
        index++;
      end
      force_sums(BLOCK, pulse, 120);
      index += pulse.size();
      repeat (PROBE - index) env.scanner.forced[BLOCK].push_back(level(0));
      foreach (probe[i]) env.scanner.forced[BLOCK].push_back(level(probe[i]));
      index = PROBE + probe.size();
      repeat (SECOND - index) env.scanner.forced[BLOCK].push_back(level(0));
      force_sums(BLOCK, pulse, 120);
      repeat (60) env.scanner.forced[BLOCK].push_back(level(0));
      env.adc.enable = 1;
      fork
        begin
          repeat (4 * (PROBE + 60)) @(posedge vif.clk);
          expect_counter(CNT_TRIGGERS, 1, "TRIGGERS with the block frozen");
          if (env.model.ingest.baseline[4*BLOCK] != 16'h8000) env.fail("model: the baselines moved while frozen");
        end
        wait_forced(BLOCK);
      join
      expect_counter(CNT_TRIGGERS, 2, "TRIGGERS after the freeze lifted");
      expect_counter(CNT_TAIL_TRIGGERS, 0, "TAIL_TRIGGERS");
      if (env.model.ingest.triggers != 2 || env.model.ingest.tail_triggers != 0) begin
        env.fail($sformatf("model: %0d triggers, %0d tail triggers", env.model.ingest.triggers,
                           env.model.ingest.tail_triggers));
      end
      repeat (3000) @(posedge vif.clk);
      env.drain_and_check();
      stop_and_settle();
      check_baselines(BLOCK, "after the freeze lifted");
    endtask

    // ---- idle with gating, after reset and after a time-base load ----------------------
    localparam int IDLE_PHASE_US  = 60;
    localparam int IDLE_TAGS      = 3600;
    localparam int IDLE_SNAPS     = 7200;
    localparam int WM_SLACK       = 8;
    localparam int TAG_LAG        = 4000;
    localparam int SNAP_SLACK     = 16;

    // watermark spacing of the export beats first to last - 1, taken from one time to another
    function void check_export_spacing(string phase, int first, int last, longint unsigned from,
                                       longint unsigned stop_time);
      longint unsigned previous;
      longint gap;
      longint widest;
      previous = from;
      widest   = 0;
      for (int i = first; i < last; i++) begin
        if (env.exp.beats[i][LINK_TYPE_LSB+:2] != LINK_WATERMARK) begin
          env.fail($sformatf("%s: export beat %0d is not a watermark", phase, i));
        end
        gap = coarse_diff(env.exp.nows[i], previous);
        if (gap > widest) widest = gap;
        previous = env.exp.nows[i];
      end
      gap = coarse_diff(stop_time, previous);
      if (gap > widest) widest = gap;
      $display("%s: %0d export watermarks, widest gap %0d clocks, WM_INTERVAL %0d", phase,
               last - first, widest, env.mcfg.wm_interval);
      if (widest > env.mcfg.wm_interval + WM_SLACK) begin
        env.fail($sformatf("%s: export silent for %0d clocks", phase, widest));
      end
    endfunction

    // time tags among list-mode words first to last - 1, due every IDLE_TAGS from t0 and
    // each written within TAG_LAG of its time
    function void check_phase_tags(string phase, int first, int last, longint unsigned t0,
                                   longint unsigned stop_time);
      int k;
      longint offset;
      k = 0;
      for (int i = first; i < last; i++) begin
        if (env.lm.words[i][63:62] != LM_TAG || env.lm.words[i][61:58] != TAG_TIME) continue;
        offset = coarse_diff(longint'(env.lm.words[i][COARSE_W-1:0]), t0);
        k++;
        if (offset < k * IDLE_TAGS || offset > k * IDLE_TAGS + 2) begin
          env.fail($sformatf("%s: time tag %0d at 0x%011h, T0 0x%011h", phase, k,
                             env.lm.words[i][COARSE_W-1:0], t0));
        end
        if (coarse_diff(env.lm.nows[i], t0 + offset) > TAG_LAG) begin
          env.fail($sformatf("%s: time tag %0d written %0d clocks after its time", phase, k,
                             coarse_diff(env.lm.nows[i], t0 + offset)));
        end
      end
      $display("%s: %0d time tags from T0 0x%011h", phase, k, t0);
      if (k < coarse_diff(stop_time, t0) / IDLE_TAGS - 1) env.fail($sformatf("%s: %0d time tags", phase, k));
    endfunction

    // Periodic snapshots among words first to last - 1, by the arrival of their first word.
    // The first is checked only against a latest time unless exact is set.
    function void check_phase_snapshots(string phase, int first, int last, longint unsigned t0,
                                        longint unsigned stop_time, bit exact);
      longint unsigned previous;
      longint gap;
      int k;
      previous = t0;
      k        = 0;
      for (int i = first; i < last; i++) begin
        if (env.lm.words[i][63:62] != LM_SNAPSHOT || env.lm.words[i][61:56] != 0) continue;
        gap = coarse_diff(env.lm.nows[i], previous);
        k++;
        if (gap > IDLE_SNAPS + SNAP_SLACK || ((exact || k > 1) && gap < IDLE_SNAPS)) begin
          env.fail($sformatf("%s: snapshot %0d begins %0d clocks after the %s", phase, k, gap,
                             (k == 1) ? "start" : "one before"));
        end
        previous = env.lm.nows[i];
      end
      $display("%s: %0d periodic snapshots", phase, k);
      if (k < coarse_diff(stop_time, t0) / IDLE_SNAPS - 1 ||
          coarse_diff(stop_time, previous) > IDLE_SNAPS + SNAP_SLACK + 200) begin
        env.fail($sformatf("%s: %0d periodic snapshots", phase, k));
      end
    endfunction

    task test_idle_time_load();
      // The preset lies behind the times sent before the load and 10,000 periods
      // short of the 44-bit wrap, so the idle run after the load crosses the wrap.
      localparam longint unsigned PRESET = 64'hfff_ffff_d8f0;
      bit [31:0] ctrl_bits;
      bit [31:0] status;
      bit [31:0] irq_status;
      longint unsigned start_a;
      longint unsigned end_a;
      longint unsigned start_b;
      longint unsigned end_b;
      longint offset_before;
      int beats_a;
      int beats_b;
      int beats_end_a;
      int beats_end_b;
      int words_a;
      int words_load;
      int words_end;
      int words;
      int others;
      bit done;

      imports(8, 8'hff);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      knobs.wm_cadence      = int'(CLOCKS_PER_US);
      env.bring_up();
      restart_quiet();
      env.adc.enable = 1;
      env.reg_write(REG_CG_CTRL, 32'(1) << CG_ENABLE);
      env.reg_write(REG_TAG_INTERVAL, IDLE_TAGS);
      env.reg_write(REG_SNAP_INTERVAL, IDLE_SNAPS);
      ctrl_bits = (32'(1) << CTRL_TAG_EN) | (32'(1) << CTRL_SNAP_PERIODIC);
      repeat (int'(2 * CLOCKS_PER_US)) @(posedge vif.clk);

      // from reset: RUN, tags and snapshots in one write
      env.ctrl_extra = ctrl_bits;
      beats_a = env.exp.beats.size();
      words_a = env.lm.words.size();
      env.set_run(1);
      start_a = env.apb.last_now;
      repeat (int'(IDLE_PHASE_US * CLOCKS_PER_US)) @(posedge vif.clk);
      end_a       = vif.now;
      beats_end_a = env.exp.beats.size();

      // stopped with tags and snapshots still on, the load goes in after a snapshot
      env.set_run(0);
      env.reg_write(REG_TIME_PRESET_L, PRESET[31:0]);
      env.reg_write(REG_TIME_PRESET_H, 32'(PRESET[43:32]));
      done = 0;
      for (int attempt = 0; attempt < 3 && !done; attempt++) begin
        words = env.lm.words.size();
        while (!(env.lm.words.size() > words && env.lm.words[$][63:62] == LM_SNAPSHOT &&
                 env.lm.words[$][61:56] == NUM_CNT - 1)) begin
          @(posedge vif.clk);
        end
        env.wait_idle();
        env.apb.read(REG_STATUS, status);
        words_load    = env.lm.words.size();
        offset_before = vif.now_offset;
        env.reg_write(REG_CMD, 32'(1) << CMD_TIME_LOAD);
        env.time_loaded(PRESET);

        // the links restart their watermarks from the new time base
        foreach (env.imp[i]) env.imp[i].sent_any = 0;
        env.apb.read(REG_IRQ_STATUS, irq_status);
        if (irq_status[IRQ_TIME_IGNORED]) begin
          $display("TIME_LOAD ignored, STATUS 0x%08h just before", status);
          vif.now_offset = offset_before;
          env.reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_TIME_IGNORED);
        end else begin
          done = 1;
        end
      end
      if (!done) begin
        env.fail("TIME_LOAD ignored three times between snapshots");
        return;
      end
      env.check_time();
      beats_b = env.exp.beats.size();
      env.set_run(1);
      start_b = env.apb.last_now;
      repeat (int'(IDLE_PHASE_US * CLOCKS_PER_US)) @(posedge vif.clk);
      end_b       = vif.now;
      beats_end_b = env.exp.beats.size();
      words_end   = env.lm.words.size();
      env.drain_and_check();

      // phase A from the RUN write, phase B with tags from the load and snapshots running on
      check_export_spacing("after reset", beats_a, beats_end_a, start_a, end_a);
      check_export_spacing("after the load", beats_b, beats_end_b, start_b, end_b);
      check_phase_tags("after reset", words_a, words_load, start_a, end_a);
      check_phase_tags("after the load", words_load, words_end, PRESET, end_b);
      check_phase_snapshots("after reset", words_a, words_load, start_a, end_a, 1);
      check_phase_snapshots("after the load", words_load, words_end, PRESET, end_b, 0);
      others = 0;
      foreach (env.lm.words[i]) begin
        if (!(env.lm.words[i][63:62] == LM_SNAPSHOT ||
              (env.lm.words[i][63:62] == LM_TAG &&
               env.lm.words[i][61:58] inside {TAG_TIME, TAG_FORMAT}))) begin
          others++;
        end
      end
      if (others != 0) env.fail($sformatf("idle: %0d list-mode words other than time tags and snapshots", others));
      env.scan_list_mode();
      if (env.counters[CNT_TRIGGERS] != 0 || env.counters[CNT_TAIL_TRIGGERS] != 0) begin
        env.fail("idle: triggers on lane noise");
      end
    endtask

    // ---- depth of interaction ------------------------------------------------------

    // layer bit of the local or the import member of a word in the layer format
    function bit member_layer(bit [63:0] w, bit local_member);
      bit a_local;
      a_local = (int'(w[61:58]) == env.mcfg.sector_id);
      if (a_local == local_member) return w[LM_LAYER_A_BIT];
      return w[LM_LAYER_B_BIT];
    endfunction

    function void cover_layers();
      bit [63:0] w;
      foreach (env.lm.words[i]) begin
        w = env.lm.words[i];
        if (w[63:62] == LM_TAG && w[61:58] == TAG_TIME && w[TAG_FORMAT_BIT]) cg_layer_path.sample(2);
        if (!env.format_of_word(i)) continue;
        if (w[63:62] == LM_DELAYED && (w[LM_LAYER_A_BIT] || w[LM_LAYER_B_BIT])) cg_layer_path.sample(3);
        if (w[63:62] == LM_PROMPT && member_layer(w, 1)) cg_layer_path.sample(0);
        if (w[63:62] == LM_PROMPT && member_layer(w, 0)) cg_layer_path.sample(1);
      end
    endfunction

    // prompt words of each member origin and layer
    function void count_layers(string name, output int counts[2][2]);
      counts = '{'{0, 0}, '{0, 0}};
      foreach (env.lm.words[i]) begin
        if (env.lm.words[i][63:62] != LM_PROMPT || !env.format_of_word(i)) continue;
        counts[1][member_layer(env.lm.words[i], 1)]++;
        counts[0][member_layer(env.lm.words[i], 0)]++;
      end
      $display("%s: local members of layer 0 and 1: %0d, %0d; import members: %0d, %0d", name,
               counts[1][0], counts[1][1], counts[0][0], counts[0][1]);
    endfunction

    // rated load with two-layer maps in every block and the layer format
    task test_doi_rated(int microseconds);
      int counts[2][2];
      knobs.two_layer = 1;
      knobs.lm_doi    = 1;
      rated_run(microseconds, "rated load, two layers");
      $display("rated load, two layers: %0d triggers, %0d import singles, photons by layer %0d, %0d",
               env.counters[CNT_TRIGGERS], env.counters[CNT_IMPORT_SINGLES],
               env.scanner.layer_photons[0], env.scanner.layer_photons[1]);
      count_layers("rated load", counts);
      foreach (counts[origin, layer]) begin
        if (counts[origin][layer] == 0) begin
          env.fail($sformatf("no prompt word with an %s member of layer %0d",
                             origin ? "local" : "import", layer));
        end
      end
      measure_latency();
      cover_layers();
    endtask

    // Words of one run against the model's pairs in the format of that run. The model
    // formats every pair with the format of the last RUN rise, so each is formatted again.
    function void compare_run_words(int run_index, int first, int last, bit layer_format,
                                    ref int pair);
      m_pair_t   expected;
      bit [63:0] w;
      int        words;
      int        tags;
      words = 0;
      tags  = 0;
      for (int i = first; i < last; i++) begin
        w = env.lm.words[i];
        if (w[63:62] == LM_TAG && w[61:58] == TAG_TIME) begin
          tags++;
          if (w[TAG_FORMAT_BIT] != layer_format || w[57] || w[55:44] != 0) begin
            env.fail($sformatf("run %0d: time tag %016h, format in use %0b", run_index, w,
                               layer_format));
          end
        end
        if (w[63:62] != LM_PROMPT) continue;
        words++;
        if (pair >= env.model.prompt.pairs.size()) begin
          env.fail($sformatf("run %0d: prompt word %016h not predicted", run_index, w));
          continue;
        end
        expected = env.model.prompt.pairs[pair];
        brg_coinc_model::format_word(expected, layer_format, env.mcfg.lm_eshift);
        if (w != expected.word) begin
          env.fail($sformatf("run %0d: prompt word %0d is %016h, expected %016h", run_index, pair,
                             w, expected.word));
        end
        pair++;
      end
      $display("run %0d: %0d prompt words and %0d time tags in the %s format", run_index, words,
               tags, layer_format ? "layer" : "standard");
      if (words == 0) env.fail($sformatf("run %0d: no prompt word", run_index));
      if (tags == 0) env.fail($sformatf("run %0d: no time tag", run_index));
    endfunction

    task read_ctrl_format(bit expected, string when);
      bit [31:0] ctrl;
      env.apb.read(REG_CTRL, ctrl);
      if (ctrl[CTRL_LM_DOI] != expected) begin
        env.fail($sformatf("CTRL 0x%08h %s: LM_DOI not as written", ctrl, when));
      end
    endtask

    // LM_DOI written while RUN is set waits for the next RUN rise
    // one run with LM_DOI written halfway, then stopped and settled
    task run_with_doi_write(bit lm_doi, int half_us, string when);
      env.set_run(1);
      env.run_traffic(int'(half_us * CLOCKS_PER_US));
      knobs.lm_doi = lm_doi;
      env.set_run(1);
      read_ctrl_format(lm_doi, when);
      env.run_traffic(int'(half_us * CLOCKS_PER_US));
      repeat (DRAIN_CLOCKS) @(posedge vif.clk);
      stop_and_settle();
    endtask

    task test_doi_format_switch();
      localparam int INTERVAL = 2500;
      localparam int HALF_US  = 25;
      bit formats[3] = '{0, 1, 0};
      int first[4];
      int pair;

      imports(2, 8'h03);
      knobs.two_layer      = 1;
      knobs.delayed_enable = 0;
      knobs.local_rate_khz = 1000;
      knobs.true_percent   = 60;
      env.bring_up();
      env.reg_write(REG_TAG_INTERVAL, INTERVAL);
      env.ctrl_extra = 32'(1) << CTRL_TAG_EN;

      // standard run, LM_DOI set halfway
      first[0] = env.lm.words.size();
      run_with_doi_write(1, HALF_US, "after the write while running");

      // layer run from RUN and LM_DOI in one write, LM_DOI cleared halfway
      first[1] = env.lm.words.size();
      run_with_doi_write(0, HALF_US, "after the clear while running");

      // standard again
      first[2] = env.lm.words.size();
      env.set_run(1);
      env.run_traffic(int'(2 * HALF_US * CLOCKS_PER_US));
      repeat (DRAIN_CLOCKS) @(posedge vif.clk);
      first[3] = env.lm.words.size();

      env.model.finish(vif.now);
      env.read_counters();
      env.compare_export();
      env.check_tags();
      pair = 0;
      for (int r = 0; r < 3; r++) compare_run_words(r + 1, first[r], first[r + 1], formats[r], pair);
      if (pair != env.model.prompt.pairs.size()) begin
        env.fail($sformatf("%0d prompt words, %0d predicted", pair, env.model.prompt.pairs.size()));
      end
      for (int i = 0; i < COINC_NUM_CNT; i++) begin
        env.check_counter(CNT_P_PAIRS + i, env.model.prompt.count[i], $sformatf("P_%0d", i));
      end
      env.check_counter(CNT_SINGLES, env.model.match.singles, "SINGLES");
      env.check_counter(CNT_TDC_ORPHAN, env.model.match.tdc_orphan, "TDC_ORPHAN");
      env.check_counter(CNT_ADC_ORPHAN, env.model.match.adc_orphan, "ADC_ORPHAN");
      env.check_counter(CNT_SORT_LATE, 0, "SORT_LATE");
      cover_layers();
      env.set_run(0);
      env.wait_idle();
    endtask

    // ---- layered tables ------------------------------------------------------------

    function int signed_entry(int value);
      return sext(value & 16'hffff, 16);
    endfunction

    // one entry written alone, then the whole neighbourhood read back
    task write_one(bit [3:0] sel, int addr, int value);
      int one[$];
      one = '{value};
      env.apb.table_write(sel, addr, one);
    endtask

    task check_entries(string name, bit [3:0] sel, int addrs[$], ref int expected[int]);
      int observed[$];
      foreach (addrs[k]) begin
        env.apb.table_read(sel, addrs[k], 1, observed);
        if (observed[0] != expected[addrs[k]]) begin
          env.fail($sformatf("%s[%0d] reads 0x%0h, expected 0x%0h", name, addrs[k], observed[0],
                             expected[addrs[k]]));
        end
      end
    endtask

    // GAIN or SKEW: each layer's half of a crystal written alone keeps the other half
    task check_layer_halves(string name, bit [3:0] sel, bit signed_read);
      int crystals[10] = '{0, 1, 2, 255, 256, 1023, 1024, 1535, 2046, 2047};
      int expected[int];
      int data[$];
      int pair[$];
      int order[$];
      int value;

      // every entry, random, both layers
      data.delete();
      for (int a = 0; a < 2 * NUM_BLOCKS * 256; a++) begin
        value = int'($urandom_range(0, 65535));
        data.push_back(value);
        expected[a] = signed_read ? signed_entry(value) : value;
      end
      env.apb.table_write(sel, 0, data);
      data.delete();
      for (int a = 0; a < 2 * NUM_BLOCKS * 256; a++) data.push_back(expected[a]);
      compare_table(name, sel, 0, 2 * NUM_BLOCKS * 256, data);

      // single entries of one layer, in scrambled order, with the upper data bits set
      foreach (crystals[k]) begin
        order.push_back(crystals[k]);
        order.push_back(NUM_BLOCKS * 256 + crystals[k]);
      end
      order.shuffle();
      foreach (order[k]) begin
        value = int'($urandom_range(0, 65535));
        write_one(sel, order[k], value | 32'h5a5a_0000);
        expected[order[k]] = signed_read ? signed_entry(value) : value;
        pair = '{order[k] % (NUM_BLOCKS * 256), NUM_BLOCKS * 256 + order[k] % (NUM_BLOCKS * 256)};
        check_entries(name, sel, pair, expected);
      end

      // the whole table once more
      data.delete();
      for (int a = 0; a < 2 * NUM_BLOCKS * 256; a++) data.push_back(expected[a]);
      compare_table(name, sel, 0, 2 * NUM_BLOCKS * 256, data);
    endtask

    task check_refused(string name, bit [3:0] sel, int addr);
      bit [31:0] value;
      env.apb.write(REG_TBL_SEL, 32'(sel));
      env.apb.write(REG_TBL_ADDR, 32'(addr));
      env.apb.write(REG_TBL_DATA, 32'h1ff, 1);
      env.apb.read(REG_TBL_DATA, value, 1);
      env.apb.read(REG_TBL_ADDR, value);
      if (value != 32'(addr)) begin
        env.fail($sformatf("%s: refused access at %0d moved TBL_ADDR to %0d", name, addr, value));
      end
    endtask

    // layered GAIN and SKEW halves, 9-bit map entries in words of four, table ends
    task test_doi_tables();
      int words[6] = '{0, 1, 1023, 4096, 6000, TBL_POSMAP_SIZE / 4 - 1};
      int expected[int];
      int data[$];
      int entries[$];
      int order[$];
      int value;

      imports(1, 8'h01);
      knobs.two_layer = 1;
      env.bring_up();
      env.wait_idle();

      check_layer_halves("GAIN", TBL_GAIN, 0);
      check_layer_halves("SKEW", TBL_SKEW, 1);

      // the map filled with random 9-bit entries, written with upper bits set
      data.delete();
      for (int a = 0; a < TBL_POSMAP_SIZE; a++) begin
        value = int'($urandom_range(0, 511));
        data.push_back(value | (int'($urandom_range(1, 127)) << 9));
        expected[a] = value;
      end
      env.apb.table_write(TBL_POSMAP, 0, data);

      // each entry of a word alone, with bit 8 set and clear in turn, then the word back
      foreach (words[k]) begin
        order.delete();
        for (int j = 0; j < 4; j++) order.push_back(4 * words[k] + j);
        order.shuffle();
        for (int pass = 0; pass < 2; pass++) begin
          foreach (order[j]) begin
            value = ((pass + j) % 2 == 0) ? (256 | ((words[k] * 7 + j * 61) & 255))
                                          : ((words[k] * 5 + j * 29) & 255);
            write_one(TBL_POSMAP, order[j], value);
            expected[order[j]] = value;
            entries.delete();
            for (int e = 0; e < 4; e++) entries.push_back(4 * words[k] + e);
            check_entries("POSMAP", TBL_POSMAP, entries, expected);
          end
        end
      end
      data.delete();
      for (int a = 0; a < TBL_POSMAP_SIZE; a++) data.push_back(expected[a]);
      compare_table("POSMAP", TBL_POSMAP, 0, TBL_POSMAP_SIZE, data);

      // the first address past each table is refused
      check_refused("GAIN", TBL_GAIN, 2 * NUM_BLOCKS * 256);
      check_refused("SKEW", TBL_SKEW, 2 * NUM_BLOCKS * 256);
      check_refused("POSMAP", TBL_POSMAP, TBL_POSMAP_SIZE);
      if (env.apb.table_refusals > 0) begin
        env.fail($sformatf("%0d table accesses refused with RUN clear", env.apb.table_refusals));
      end
    endtask

    // ---- spectra of both layers ------------------------------------------------------

    task test_doi_spectra();
      localparam int BLOCK   = 6;
      localparam int CRYSTAL = 119;
      localparam int OTHER   = 40;
      int selects[4];
      int expected[$];
      int missing;
      int totals[4];
      longint unsigned t;

      imports(1, 8'h01);
      knobs.two_layer      = 1;
      knobs.lm_doi         = 1;
      knobs.pileup_percent = 0;
      knobs.local_rate_khz = 0;
      knobs.import_rate_khz = 0;
      env.bring_up();
      env.scanner.noise_on = 0;

      // one crystal in both layers, a crystal hit in layer 0 only under its layer 1
      // select, and the same crystal's layer 0 last, where the layer 1 select takes nothing
      selects[0] = (1 << SPEC_SEL_EN) | (0 << SPEC_SEL_LAYER) | (BLOCK * 256 + CRYSTAL);
      selects[1] = (1 << SPEC_SEL_EN) | (1 << SPEC_SEL_LAYER) | (BLOCK * 256 + CRYSTAL);
      selects[2] = (1 << SPEC_SEL_EN) | (1 << SPEC_SEL_LAYER) | (BLOCK * 256 + OTHER);
      selects[3] = (1 << SPEC_SEL_EN) | (0 << SPEC_SEL_LAYER) | (BLOCK * 256 + OTHER);
      foreach (selects[i]) env.reg_write(reg_addr_t'(REG_SPEC_SEL + 4 * i), 32'(selects[i]));
      env.reg_write(REG_SPEC_SHIFT, 32'd7);
      env.wait_idle();
      env.reg_write(REG_CMD, 32'(1) << CMD_SPEC_CLEAR);
      env.wait_idle();
      env.model.clear_spectra();

      env.set_run(1);
      t = vif.now + 200;
      for (int k = 0; k < 48; k++) begin
        case (k % 3)
          0: env.scanner.add_local(BLOCK, CRYSTAL, real'($urandom_range(200, 700)),
                                   (t << FRAC_W) + 100 * k, 4, 0);
          1: env.scanner.add_local(BLOCK, CRYSTAL, real'($urandom_range(200, 700)),
                                   (t << FRAC_W) + 100 * k, 4, 1);
          default: env.scanner.add_local(BLOCK, OTHER, real'($urandom_range(200, 700)),
                                         (t << FRAC_W) + 100 * k, 4, 0);
        endcase
        remote(0, t + 1, 500, 505.0);
        t += 300;
      end
      while (coarse_diff(vif.now, t + 2000) < 0) @(posedge vif.clk);
      env.drain_and_check();

      missing = 0;
      expected.delete();
      for (int a = 0; a < 4 * SPEC_BINS; a++) expected.push_back(env.model.spectra[a]);
      compare_histogram("SPECTRA", TBL_SPECTRA, 0, 4 * SPEC_BINS, expected, missing);
      if (missing != int'(env.counters[CNT_HIST_DROP])) begin
        env.fail($sformatf("spectra short by %0d counts, HIST_DROP %0d", missing,
                           env.counters[CNT_HIST_DROP]));
      end
      foreach (totals[i]) begin
        totals[i] = 0;
        for (int a = 0; a < SPEC_BINS; a++) totals[i] += env.model.spectra[i * SPEC_BINS + a];
      end
      $display("spectra: crystal %0d layer 0 %0d counts, layer 1 %0d, crystal %0d layer 1 %0d, layer 0 %0d",
               CRYSTAL, totals[0], totals[1], OTHER, totals[2], totals[3]);
      if (totals[0] != 16 || totals[1] != 16 || totals[3] != 16) begin
        env.fail("model: the directed photons did not give 16 events per select");
      end
      expected.delete();
      env.apb.table_read(TBL_SPECTRA, 2 * SPEC_BINS, SPEC_BINS, expected);
      foreach (expected[a]) begin
        if (expected[a] != 0) env.fail($sformatf("layer 1 spectrum of crystal %0d: bin %0d holds %0d",
                                                 OTHER, a, expected[a]));
      end
    endtask

    // ---- import singles with a layer -------------------------------------------------

    task test_doi_import_layer();
      localparam int PAIRS = 24;
      int sent_layer[$];
      int pair;
      longint unsigned t;

      imports(2, 8'h03);
      knobs.two_layer       = 1;
      knobs.lm_doi          = 1;
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      env.bring_up();
      env.set_run(1);

      // each local photon with one partner, whose layer follows a fixed pattern
      t = vif.now + 300;
      for (int k = 0; k < PAIRS; k++) begin
        env.scanner.add_local(k % NUM_BLOCKS, 20 + 9 * k, 511.0, (t << FRAC_W) + 64 * k, 4,
                              (k / 2) % 2);
        remote(k % 2, t + 1, 700, 505.0);
        env.scanner.remote_q[k % 2][$].layer = ((k % 3) == 0) ? 0 : 1;
        sent_layer.push_back(((k % 3) == 0) ? 0 : 1);
        t += 400;
      end
      while (coarse_diff(vif.now, t + 2500) < 0) @(posedge vif.clk);
      env.drain_and_check();

      pair = 0;
      foreach (env.lm.words[i]) begin
        if (env.lm.words[i][63:62] != LM_PROMPT) continue;
        if (pair < PAIRS && member_layer(env.lm.words[i], 0) != sent_layer[pair][0]) begin
          env.fail($sformatf("prompt word %016h: import member layer %0b, sent %0d",
                             env.lm.words[i], member_layer(env.lm.words[i], 0), sent_layer[pair]));
        end
        pair++;
      end
      if (pair != PAIRS) env.fail($sformatf("%0d prompt words for %0d directed pairs", pair, PAIRS));
      cover_layers();
    endtask

    // ---- single-layer maps give the words of release 1.1 -----------------------------

    task test_doi_single_layer();
      bit [31:0] version;
      int layered;
      imports(2, 8'h03);
      knobs.two_layer = 0;
      knobs.lm_doi    = 0;
      env.bring_up();
      env.apb.read(REG_VERSION, version);
      if (version != BRG_VERSION_VALUE) env.fail($sformatf("VERSION reads 0x%08h", version));
      env.set_run(1);
      env.run_traffic(int'(120 * CLOCKS_PER_US));
      env.drain_and_check();

      // every word in the standard format, built from the pair fields alone
      layered = 0;
      foreach (env.model.prompt.pairs[p]) begin
        if (env.model.prompt.pairs[p].layer_a || env.model.prompt.pairs[p].layer_b) layered++;
        if (env.model.prompt.pairs[p].word !=
            {LM_PROMPT, 15'(env.model.prompt.pairs[p].crystal_a),
             15'(env.model.prompt.pairs[p].crystal_b), 16'(env.model.prompt.pairs[p].tof),
             8'(min_energy(env.model.prompt.pairs[p].raw_energy_a)),
             8'(min_energy(env.model.prompt.pairs[p].raw_energy_b))}) begin
          env.fail($sformatf("model: prompt pair %0d word %016h not in the standard format", p,
                             env.model.prompt.pairs[p].word));
        end
      end
      foreach (env.model.local_q[i]) if (env.model.local_q[i].layer != 0) layered++;
      if (layered > 0) env.fail($sformatf("%0d pairs or singles of layer 1 with single-layer maps", layered));
      foreach (env.exp.beats[i]) begin
        if (env.exp.beats[i][LINK_LAYER_BIT]) env.fail($sformatf("export beat %0d has layer 1", i));
      end
      if (env.model.prompt.pairs.size() == 0) env.fail("no prompt pairs predicted");
    endtask

    function int min_energy(int energy);
      return ((energy >> env.mcfg.lm_eshift) > 255) ? 255 : (energy >> env.mcfg.lm_eshift);
    endfunction

    // ---- TDC words of one block out of time order ---------------------------------------

    function void tdc_word(int block, longint unsigned coarse, int code, longint unsigned due);
      tdc_word_t w;
      w.word = {3'(block), 7'(code), 22'(coarse)};
      w.due  = due;
      env.scanner.tdc_q.push_back(w);
    endfunction

    // Each case is one photon on a block of its own, its TDC word taken away and words
    // sent in the order given. Only the front hit is a candidate, after the too-old hits
    // that the record sees are removed.
    task test_tdc_out_of_order();
      localparam int SPACING = 3000;
      int blocks[5]         = '{1, 2, 3, 4, 5};
      int expected_tdc[5]   = '{1, 2, 1, 3, 0};
      int expected_adc[5]   = '{0, 1, 0, 0, 0};
      int matched_offset[5] = '{3, 0, 0, 3, 0};
      int matched_code[5]   = '{64, 0, 0, 64, 0};
      int crystal;
      int found;
      int tdc_total;
      int adc_total;
      longint unsigned t[5];
      longint unsigned base;
      longint unsigned expected_ts;
      m_single_t s;

      imports(1, 8'h01);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      env.bring_up();
      env.scanner.noise_on = 0;
      env.set_run(1);

      base = vif.now + 400;
      foreach (blocks[c]) begin
        t[c] = base + c * SPACING;
        photon(blocks[c], 70 + c, 511.0, t[c], 0);
        void'(env.scanner.tdc_q.pop_back());
        case (c)
          // a hit three periods later, sent first, is in the window and is taken
          0: begin
            tdc_word(blocks[c], t[c] + 3, 64, t[c] + 3);
            tdc_word(blocks[c], t[c], 0, t[c] + 5);
          end
          // a hit twenty periods later, sent first, is outside the window and blocks
          // and is sent once it has happened, since a coarse count ahead of now is a
          // hit 2^22 periods in the past
          1: begin
            tdc_word(blocks[c], t[c] + 20, 64, t[c] + 21);
            tdc_word(blocks[c], t[c], 0, t[c] + 23);
          end
          // a too-old hit sent after the photon's own stays behind it
          2: begin
            tdc_word(blocks[c], t[c], 0, t[c] + 3);
            tdc_word(blocks[c], t[c] - 20, 32, t[c] + 5);
          end
          // two too-old hits are removed, then the reversed pair of case 0
          3: begin
            tdc_word(blocks[c], t[c] - 30, 16, t[c] + 2);
            tdc_word(blocks[c], t[c] - 20, 32, t[c] + 3);
            tdc_word(blocks[c], t[c] + 3, 64, t[c] + 4);
            tdc_word(blocks[c], t[c], 0, t[c] + 5);
          end
          default: tdc_word(blocks[c], t[c], 0, t[c] + 4);
        endcase
      end
      while (coarse_diff(vif.now, t[4] + 4000) < 0) @(posedge vif.clk);
      env.drain_and_check();

      // counts and single times from the rule, against the counters
      tdc_total = 0;
      adc_total = 0;
      foreach (blocks[c]) begin
        tdc_total += expected_tdc[c];
        adc_total += expected_adc[c];
      end
      foreach (blocks[c]) begin
        $display("case %0d: block %0d photon at 0x%011h, %0d TDC and %0d ADC orphans expected", c,
                 blocks[c], t[c], expected_tdc[c], expected_adc[c]);
      end
      env.check_counter(CNT_TDC_ORPHAN, tdc_total, "TDC_ORPHAN");
      env.check_counter(CNT_ADC_ORPHAN, adc_total, "ADC_ORPHAN");
      env.check_counter(CNT_SINGLES, 4, "SINGLES");
      foreach (blocks[c]) begin
        found = 0;
        foreach (env.exp.beats[i]) begin
          if (env.exp.beats[i][LINK_TYPE_LSB+:2] != LINK_SINGLE) continue;
          if (int'(env.exp.beats[i][LINK_CRYSTAL_LSB+8+:3]) != blocks[c]) continue;
          crystal = int'(env.exp.beats[i][LINK_CRYSTAL_LSB+:8]);
          found++;
          if (expected_adc[c] > 0) begin
            env.fail($sformatf("case %0d: single at 0x%014h, none expected", c,
                               env.exp.beats[i][TIME_W-1:0]));
            continue;
          end
          expected_ts = (((t[c] + matched_offset[c]) << FRAC_W) +
                         fine_fraction(blocks[c], matched_code[c]) -
                         longint'(sext(env.mcfg.skew[blocks[c] * 256 + crystal], 16))) & TIME_MASK;
          if (longint'(env.exp.beats[i][TIME_W-1:0]) != expected_ts) begin
            env.fail($sformatf("case %0d: single at 0x%014h, expected 0x%014h", c,
                               env.exp.beats[i][TIME_W-1:0], expected_ts));
          end
        end
        if (found != 1 - expected_adc[c]) env.fail($sformatf("case %0d: %0d exported singles of block %0d", c, found,
                                           blocks[c]));
      end
      if (env.errors == 0) foreach (blocks[c]) if (c < 4) cg_tdc_order.sample(c);
    endtask

    // ---- stale marks after STALE_LIMIT and SORT_LATENCY writes ------------------------

    // Clock from which the silent import's frontier is behind. A read returns STATUS as it
    // stood in its access clock or the one before, so the offset comes from TIME_NOW_L.
    int read_offset;

    task measure_read_offset();
      bit [31:0] value;
      int offset;
      for (int k = 0; k < 4; k++) begin
        env.apb.read(REG_TIME_NOW_L, value);
        offset = int'(env.apb.last_now[31:0] - value);
        if (offset < 0 || offset > 1 || (k > 0 && offset != read_offset)) begin
          env.fail($sformatf("TIME_NOW_L read %0d clocks behind its access clock", offset));
        end
        read_offset = offset;
      end
    endtask

    // the mark shows one to six clocks after its condition first holds
    localparam int MARK_FIRST = 1;
    localparam int MARK_LAST  = 6;

    task poll_stale(string name, longint unsigned mark, int read_phase);
      bit [31:0] status;
      longint unsigned sampled;
      int offset;
      int reads;
      int set_reads;
      offset = read_offset;

      // reads sample clock mark + read_phase and every second clock around it
      while (coarse_diff(vif.now + 2 - offset, mark - 16) < 0 ||
             ((vif.now + 2 - offset - mark - read_phase) & 1) != 0) begin
        @(posedge vif.clk);
      end
      reads = 0;
      set_reads = 0;
      while (coarse_diff(vif.now + 2 - offset, mark + 16) <= 0) begin
        env.apb.read(REG_STATUS, status);
        sampled = env.apb.last_now - offset;
        reads++;
        if (status[STATUS_IMPORT_STALE+1]) set_reads++;
        if (status[STATUS_IMPORT_STALE+1] ? coarse_diff(sampled, mark) < MARK_FIRST
                                          : coarse_diff(sampled, mark) > MARK_LAST) begin
          env.fail($sformatf("%s: STATUS 0x%08h in clock 0x%011h, frontier behind from 0x%011h",
                             name, status, sampled, mark));
        end
      end
      $display("%s: mark due at 0x%011h, %0d of %0d reads show it", name, mark, set_reads, reads);
    endtask

    // import 1 silent from now; the frontier is the time of its last beat
    task silence_import(output longint unsigned frontier);
      env.imp[1].silent_from  = longint'(vif.cycle);
      env.imp[1].silent_until = longint'(vif.cycle) + 64'd100000000;
      env.scanner.remote_q[1].delete();
      frontier = env.imp[1].last_beat;
    endtask

    task resume_import();
      bit [31:0] status;
      env.imp[1].link_delay = 600;
      env.scanner.remote_q[1].delete();
      env.imp[1].silent_until = longint'(vif.cycle);
      wait_stale(8'h00, 6000, 0, status);
      repeat (1000) @(posedge vif.clk);
    endtask

    task expect_stale_count(int count);
      bit [31:0] value;
      env.apb.read_counter(CNT_IMPORT_STALE, value);
      if (value != 32'(count)) env.fail($sformatf("IMPORT_STALE reads %0d, expected %0d", value, count));
    endtask

    // first clock whose deadline (now - L - STALE_LIMIT) << 12 passes the frontier
    function longint unsigned stale_clock(longint unsigned frontier, int latency, int limit);
      return ((frontier >> FRAC_W) + longint'(latency) + longint'(limit) + 1) & COARSE_MASK;
    endfunction

    task test_stale_limit_write();
      localparam int FAR_LIMIT = 20000;
      longint unsigned frontier;
      longint unsigned mark;
      longint unsigned written;
      bit [31:0] status;
      int limit;
      int latency;

      imports(2, 8'h03);
      knobs.local_rate_khz  = 500;
      knobs.import_rate_khz = 300;
      knobs.link_delay      = 1300;
      knobs.wm_cadence      = 128;
      env.bring_up();
      env.expect_import_stale = 3;
      env.reg_write(REG_STALE_LIMIT, FAR_LIMIT);
      measure_read_offset();
      env.set_run(1);
      env.scanner.start_at(vif.now + 64);
      env.traffic_on = 1;
      repeat (int'(20 * CLOCKS_PER_US)) @(posedge vif.clk);

      // STALE_LIMIT lowered so that the mark falls 600 clocks ahead
      silence_import(frontier);
      latency = env.mcfg.sort_latency;
      limit = int'(coarse_diff(vif.now + 600, frontier >> FRAC_W)) - latency - 1;
      env.reg_write(REG_STALE_LIMIT, 32'(limit));
      mark = stale_clock(frontier, latency, limit);
      $display("frontier 0x%014h, STALE_LIMIT %0d written at 0x%011h", frontier, limit,
               env.apb.last_now);
      poll_stale("STALE_LIMIT lowered", mark, 0);
      expect_stale_count(1);
      resume_import();

      // SORT_LATENCY raised by 400 puts off a mark that STALE_LIMIT 2000 would give sooner
      env.reg_write(REG_STALE_LIMIT, 32'd2000);
      repeat (2000) @(posedge vif.clk);
      silence_import(frontier);
      latency = env.mcfg.sort_latency + 400;
      env.reg_write(REG_SORT_LATENCY, 32'(latency));
      mark = stale_clock(frontier, latency, 2000);
      $display("frontier 0x%014h, SORT_LATENCY %0d written at 0x%011h", frontier, latency,
               env.apb.last_now);
      poll_stale("SORT_LATENCY raised", mark, 1);
      expect_stale_count(2);
      resume_import();

      // a STALE_LIMIT whose deadline has already passed marks in the second clock after
      // the access phase
      repeat (2000) @(posedge vif.clk);
      silence_import(frontier);
      while (coarse_diff(vif.now, stale_clock(frontier, latency, 0) + 200) < 0) @(posedge vif.clk);
      env.reg_write(REG_STALE_LIMIT, 32'd100);
      written = env.apb.last_now;
      mark = written + 2;
      if (coarse_diff(stale_clock(frontier, latency, 100), mark) > 0) begin
        env.fail("stimulus: the lowered limit does not put the deadline in the past");
      end
      poll_stale("STALE_LIMIT below the lag", mark, read_offset);
      expect_stale_count(3);
      resume_import();

      env.traffic_on = 0;
      env.drain_and_check();
    endtask

    // =========================================================================
    // Scatter recovery, directed
    // =========================================================================

    typedef enum int {
      ICS_SINGLE,
      ICS_OPENER,
      ICS_CANDIDATE,
      ICS_UNPAIRED,
      ICS_REJECT,
      ICS_LOST
    } ics_outcome_e;

    // reasons an opener is dropped, as the cover point numbers them
    typedef enum int {
      ICS_WHY_NON_ADJACENT,
      ICS_WHY_SAME_BLOCK,
      ICS_WHY_SUM_LOW,
      ICS_WHY_SUM_HIGH,
      ICS_WHY_SINGLE_NEXT,
      ICS_WHY_BEYOND,
      ICS_WHY_NO_CANDIDATE,
      ICS_WHY_EARLY
    } ics_reason_e;

    // thresholds, window and adjacency of one stretch of a test
    typedef struct {
      int       e_low;
      int       e_high;
      int       ics_e_low;
      int       window;
      bit [7:0] adj[NUM_BLOCKS];
    } ics_cfg_t;

    // a photon placed by a test, and what the model and the rule make of it
    typedef struct {
      int              cfg;
      int              block;
      int              layer;
      int              crystal;
      real             kev;
      longint unsigned coarse;
      longint unsigned hit;
      bit              ics_en;
      bit              early;
      bit              alone;
      ics_outcome_e    intent;
      bit              found;
      int              record;
      longint unsigned ready;
      int              sum;
      int              energy;
      int              seen_crystal;
      int              seen_layer;
      longint unsigned ts;
      ics_outcome_e    outcome;
      ics_reason_e     reason;
      int              partner;
    } ics_event_t;

    covergroup cg_ics_join with function sample(int window, int place);
      cp_window : coverpoint window {
        bins w1 = {1};
        bins w2 = {2};
        bins w3 = {3};
        bins w4 = {4};
      }
      cp_place : coverpoint place {
        bins interior    = {0};
        bins window_end  = {1};
        bins equal_times = {2};
      }
    endgroup

    covergroup cg_ics_reject with function sample(ics_reason_e reason);
      cp_reason : coverpoint reason {
        bins non_adjacent = {ICS_WHY_NON_ADJACENT};
        bins same_block   = {ICS_WHY_SAME_BLOCK};
        bins sum_low      = {ICS_WHY_SUM_LOW};
        bins sum_high     = {ICS_WHY_SUM_HIGH};
        bins single_next  = {ICS_WHY_SINGLE_NEXT};
        bins beyond       = {ICS_WHY_BEYOND};
        bins no_candidate = {ICS_WHY_NO_CANDIDATE};
        bins early        = {ICS_WHY_EARLY};
      }
    endgroup

    covergroup cg_ics_case with function sample(int kind);
      cp_case : coverpoint kind {
        bins energy_rejected  = {0};
        bins at_ics_e_low     = {1};
        bins enable_cleared   = {2};
        bins early_joined     = {3};
        bins reset_in_sorter  = {4};
        bins across_wrap      = {5};
        bins other_layer      = {6};
        bins unpaired_silent  = {7};
      }
    endgroup

    ics_cfg_t        ics_cfgs[$];
    ics_event_t      ics_events[$];
    m_single_t       ics_remotes[$];
    int              ics_remote_cfg[$];
    int              ics_next_crystal[NUM_BLOCKS];
    int              ics_first_beat[$];
    m_single_t       ics_locals[$];
    int              ics_local_cfg[$];
    int              ics_records_used[int];
    brg_coinc_model  ics_prompt;
    brg_coinc_model  ics_delayed;
    int              ics_recovered;
    int              ics_unpaired;
    int              ics_rejects;
    int              ics_singles;
    int              ics_sort_early;
    int              ics_cases_seen[int];

    // The model's own comparison joins with the ICS registers in force at the end of the
    // run, so only tests that keep one setting throughout ask for it.
    bit              ics_model_check;

    // ---- configuration ----------------------------------------------------------

    // chain of adjacent blocks, each row naming only the next block so that the
    // reverse direction comes from the symmetric closure
    function ics_cfg_t ics_chain(int e_low, int e_high, int ics_e_low, int window);
      ics_cfg_t c;
      c.e_low     = e_low;
      c.e_high    = e_high;
      c.ics_e_low = ics_e_low;
      c.window    = window;
      foreach (c.adj[r]) c.adj[r] = (r < NUM_BLOCKS - 1) ? 8'(1 << (r + 1)) : 8'h00;
      return c;
    endfunction

    function bit ics_adjacent(ics_cfg_t c, int a, int b);
      return a != b && (c.adj[a][b] || c.adj[b][a]);
    endfunction

    // registers of a stretch, written while RUN is clear
    task ics_configure(ics_cfg_t c, bit enable);
      bit [31:0] rows[2];
      env.reg_write(REG_E_LOW, 32'(c.e_low));
      env.reg_write(REG_E_HIGH, 32'(c.e_high));
      env.reg_write(REG_ICS_E_LOW, 32'(c.ics_e_low));
      env.reg_write(REG_ICS_WINDOW, 32'(c.window));
      rows = '{32'd0, 32'd0};
      foreach (c.adj[r]) rows[r / 4][8 * (r % 4) +: 8] = c.adj[r];
      env.reg_write(REG_ICS_ADJ, rows[0]);
      env.reg_write(reg_addr_t'(REG_ICS_ADJ + 4), rows[1]);
      env.ctrl_extra[CTRL_ICS_EN] = enable;
      ics_cfgs.push_back(c);
    endtask

    function int ics_cfg_now();
      return ics_cfgs.size() - 1;
    endfunction

    // quiet noise-free stimulus, one import for the partners
    task ics_bring_up(bit two_layer = 0);
      imports(1, 8'h01);
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      knobs.noise_sigma     = 0.0;
      knobs.drift_codes     = 0.0;
      knobs.two_layer       = two_layer;
      env.bring_up();
      env.scanner.noise_on = 0;
      ics_forget();
    endtask

    // drops every planned event, as a reset does to the block
    function void ics_forget();
      ics_events.delete();
      ics_remotes.delete();
      ics_remote_cfg.delete();
      ics_first_beat.delete();
      ics_records_used.delete();
      ics_cfgs.delete();
      ics_prompt  = new(env.mcfg, 0);
      ics_delayed = new(env.mcfg, 1);
    endfunction

    // an interior crystal of the block not used before in the test
    function int ics_crystal(int block);
      int k;
      k = ics_next_crystal[block]++;
      if (k >= 64) $fatal(1, "block %0d: no interior crystal left", block);
      return (4 + k / 8) * 16 + 4 + k % 8;
    endfunction

    function int ics_index(int layer, int block, int crystal);
      return layer * NUM_BLOCKS * 256 + block * 256 + crystal;
    endfunction

    // SKEW entry that gives a hit of code 0 the fraction wanted, written while idle
    task ics_fraction(int block, int layer, int crystal, int frac);
      int value[$];
      value = '{int'(fine_fraction(block, 0) - longint'(frac)) & 16'hffff};
      env.table_write(TBL_SKEW, ics_index(layer, block, crystal), value);
    endtask

    // strobes fall on coarse times congruent to the time base offset modulo 4
    function longint unsigned ics_aligned(longint unsigned t);
      longint unsigned grid;
      grid = longint'(((vif.now_offset % 4) + 4) % 4);
      return (t + ((grid - t) & 3)) & COARSE_MASK;
    endfunction

    // ---- stimulus -----------------------------------------------------------------

    // photon with its hit at a coarse time of the test's choice, code 0
    function int ics_photon(int block, int layer, int crystal, real kev, longint unsigned coarse,
                            ics_outcome_e intent, longint hit_shift = 0);
      ics_event_t e;
      tdc_word_t  w;
      coarse = coarse & COARSE_MASK;
      env.scanner.add_local(block, crystal, kev, coarse << FRAC_W, 4, layer);
      void'(env.scanner.tdc_q.pop_back());
      e.hit  = (coarse + hit_shift) & COARSE_MASK;
      w.word = {3'(block), 7'(0), 22'(e.hit)};
      w.due  = (e.hit + 4) & COARSE_MASK;
      env.scanner.tdc_q.push_back(w);
      e.cfg          = ics_cfg_now();
      e.block        = block;
      e.layer        = layer;
      e.crystal      = crystal;
      e.kev          = kev;
      e.coarse       = coarse;
      e.ics_en       = env.ctrl_extra[CTRL_ICS_EN];
      e.early        = 0;
      e.alone        = 0;
      e.intent       = intent;
      e.found        = 0;
      e.outcome      = ICS_LOST;
      e.partner      = -1;
      ics_events.push_back(e);
      return ics_events.size() - 1;
    endfunction

    // import single with a chosen fraction, kept for the list-mode prediction
    function void ics_remote(longint unsigned coarse, int frac, real kev);
      m_single_t s;
      env.scanner.add_remote(0, env.scanner.sector_of(0),
                             (((coarse & COARSE_MASK) << FRAC_W) + frac) & TIME_MASK, kev);
      s.ts          = env.scanner.remote_q[0][$].ts;
      s.crystal     = env.scanner.remote_q[0][$].crystal;
      s.energy      = env.scanner.remote_q[0][$].energy;
      s.layer       = env.scanner.remote_q[0][$].layer;
      s.origin      = 1;
      s.owned       = env.mcfg.import_owned[0];
      s.trig_id     = -1;
      s.trig_coarse = s.ts >> FRAC_W;
      ics_remotes.push_back(s);
      ics_remote_cfg.push_back(ics_cfg_now());
    endfunction

    task ics_start();
      env.set_run(1);
      ics_first_beat.push_back(env.exp.beats.size());
    endtask

    // stop and let the sorter's watermarks end, so that STATUS.IDLE settles
    task ics_stop();
      env.set_run(0);
      repeat (env.mcfg.sort_latency + 1056 + 2 * env.mcfg.wm_interval) @(posedge vif.clk);
      env.wait_idle();
    endtask

    // Events first to last hold their singles in the sorter at a clock: each record was
    // ready in the engine 400 clocks before (queue, service and the units after it), and
    // no single is due yet.
    function void ics_expect_held(int first, int last, longint unsigned at);
      ics_lookup();
      for (int i = first; i <= last; i++) begin
        if (!ics_events[i].found) continue;
        if (coarse_diff(at, ics_events[i].ready) < 400) begin
          env.fail($sformatf("stimulus: photon of block %0d ready at 0x%011h, maybe not in the sorter at 0x%011h",
                             ics_events[i].block, ics_events[i].ready, at));
        end
        if (coarse_diff((ics_events[i].ts >> FRAC_W) + env.mcfg.sort_latency, at) <= 0) begin
          env.fail($sformatf("stimulus: single of block %0d at 0x%014h already due at 0x%011h",
                             ics_events[i].block, ics_events[i].ts, at));
        end
      end
    endfunction

    task ics_wait_until(longint unsigned coarse);
      while (coarse_diff(vif.now, coarse) < 0) @(posedge vif.clk);
    endtask

    // ---- prediction ---------------------------------------------------------------

    // each event's record among the model's position results, by block and trigger time
    function void ics_lookup();
      longint d;
      foreach (ics_events[i]) begin
        if (ics_events[i].found) continue;
        foreach (env.model.anger_q[k]) begin
          if (ics_records_used.exists(k) || env.model.anger_q[k].block != ics_events[i].block) continue;
          d = coarse_diff(env.model.anger_q[k].coarse, ics_events[i].coarse);
          if (d < -2 || d > 24) continue;
          if (env.model.anger_q[k].event_rec.status != EV_OK) begin
            env.fail($sformatf("stimulus: photon of block %0d at 0x%011h gave a record of status %s",
                               ics_events[i].block, ics_events[i].coarse,
                               env.model.anger_q[k].event_rec.status.name()));
          end
          ics_records_used[k]          = i;
          ics_events[i].found          = 1;
          ics_events[i].record         = k;
          ics_events[i].ready          = env.model.anger_q[k].event_rec.ready;
          ics_events[i].sum            = env.model.anger_q[k].sum;
          ics_events[i].energy         = env.model.anger_q[k].energy;
          ics_events[i].seen_crystal   = env.model.anger_q[k].crystal;
          ics_events[i].seen_layer     = env.model.anger_q[k].layer;
          ics_events[i].ts = ((ics_events[i].hit << FRAC_W) +
                              fine_fraction(ics_events[i].block, 0) -
                              longint'(sext(env.mcfg.skew[ics_index(ics_events[i].seen_layer,
                                                                    ics_events[i].block,
                                                                    ics_events[i].seen_crystal)], 16))) &
                             TIME_MASK;
          break;
        end
        if (!ics_events[i].found) begin
          env.fail($sformatf("stimulus: no record for the photon of block %0d at 0x%011h",
                             ics_events[i].block, ics_events[i].coarse));
        end else if (ics_events[i].seen_crystal != ics_events[i].crystal ||
                     ics_events[i].seen_layer != ics_events[i].layer) begin
          env.fail($sformatf("stimulus: photon of block %0d at crystal %0d layer %0d mapped to %0d layer %0d",
                             ics_events[i].block, ics_events[i].crystal, ics_events[i].layer,
                             ics_events[i].seen_crystal, ics_events[i].seen_layer));
        end
      end
    endfunction

    function bit ics_is_partial(ics_event_t e);
      ics_cfg_t c;
      c = ics_cfgs[e.cfg];
      return e.ics_en && e.energy >= c.ics_e_low && e.energy < c.e_low;
    endfunction

    function bit ics_is_single(ics_event_t e);
      ics_cfg_t c;
      c = ics_cfgs[e.cfg];
      return e.energy >= c.e_low && e.energy <= c.e_high;
    endfunction

    // sorter order: stretch, time, then arrival
    function bit ics_before(int a, int b);
      longint d;
      if (ics_events[a].cfg != ics_events[b].cfg) return ics_events[a].cfg < ics_events[b].cfg;
      d = time_diff(ics_events[a].ts, ics_events[b].ts);
      if (d != 0) return d < 0;
      return ics_events[a].record < ics_events[b].record;
    endfunction

    function m_single_t ics_single_of(int i, int energy);
      m_single_t s;
      s.ts          = ics_events[i].ts;
      s.crystal     = (env.mcfg.sector_id << 11) | (ics_events[i].block << 8) |
                      ics_events[i].seen_crystal;
      s.energy      = energy;
      s.layer       = ics_events[i].seen_layer[0];
      s.origin      = 0;
      s.owned       = 0;
      s.trig_id     = -1;
      s.trig_coarse = ics_events[i].coarse;
      return s;
    endfunction

    // why an opener and the entry after it are not joined, or -1 when they are
    function int ics_refusal(int a, int b);
      ics_cfg_t c;
      longint dt;
      c = ics_cfgs[ics_events[a].cfg];
      if (ics_events[a].early) return ICS_WHY_EARLY;
      if (ics_events[a].alone || b < 0 || ics_events[b].cfg != ics_events[a].cfg ||
          time_diff(ics_events[b].ts, ics_events[a].ts) > 256 * 4096) return ICS_WHY_NO_CANDIDATE;
      if (ics_events[b].outcome != ICS_CANDIDATE) return ICS_WHY_SINGLE_NEXT;
      if (ics_events[a].block == ics_events[b].block) return ICS_WHY_SAME_BLOCK;
      if (!ics_adjacent(c, ics_events[a].block, ics_events[b].block)) return ICS_WHY_NON_ADJACENT;
      dt = time_diff(ics_events[b].ts, ics_events[a].ts);
      if (dt > longint'(c.window) * 4096) return ICS_WHY_BEYOND;
      if (ics_events[a].energy + ics_events[b].energy < c.e_low) return ICS_WHY_SUM_LOW;
      if (ics_events[a].energy + ics_events[b].energy > c.e_high) return ICS_WHY_SUM_HIGH;
      return -1;
    endfunction

    // outcome of every event by section 8.7.1, and the local stream that follows
    function void ics_predict();
      int order[$];
      int j;
      int a;
      int b;
      int why;
      int energy;
      ics_lookup();
      ics_locals.delete();
      ics_local_cfg.delete();
      ics_recovered = 0;
      ics_unpaired  = 0;
      ics_rejects   = 0;
      ics_singles   = 0;

      // energy classes; ICS_CANDIDATE marks a partial until the walk decides
      foreach (ics_events[i]) begin
        if (!ics_events[i].found) continue;
        ics_singles++;
        if (ics_is_single(ics_events[i])) begin
          ics_events[i].outcome = ICS_SINGLE;
        end else if (ics_is_partial(ics_events[i])) begin
          ics_events[i].outcome = ICS_CANDIDATE;
        end else begin
          ics_events[i].outcome = ICS_REJECT;
          ics_singles--;
          ics_rejects++;
          continue;
        end
        j = order.size();
        while (j > 0 && ics_before(i, order[j-1])) j--;
        order.insert(j, i);
      end

      // releases from the oldest entry
      j = 0;
      while (j < order.size()) begin
        a = order[j];
        if (ics_events[a].outcome == ICS_SINGLE) begin
          ics_locals.push_back(ics_single_of(a, ics_events[a].energy));
          ics_local_cfg.push_back(ics_events[a].cfg);
          j++;
          continue;
        end
        b = (j + 1 < order.size()) ? order[j+1] : -1;
        why = ics_refusal(a, b);
        if (why >= 0) begin
          ics_events[a].outcome = ICS_UNPAIRED;
          ics_events[a].reason  = ics_reason_e'(why);
          ics_unpaired++;
          j++;
          continue;
        end
        ics_events[a].outcome = ICS_OPENER;
        ics_events[a].partner = b;
        ics_events[b].partner = a;
        energy = ics_events[a].energy + ics_events[b].energy;
        ics_locals.push_back(ics_single_of((ics_events[b].energy > ics_events[a].energy) ? b : a,
                                           energy));
        ics_locals[$].ts = ics_events[a].ts;
        ics_local_cfg.push_back(ics_events[a].cfg);
        ics_recovered++;
        j += 2;
      end

      // the outcome each case was written for
      foreach (ics_events[i]) begin
        if (ics_events[i].found && ics_events[i].outcome != ics_events[i].intent) begin
          env.fail($sformatf("stimulus: photon of block %0d at 0x%011h (E %0d) is %s by the rule, written as %s",
                             ics_events[i].block, ics_events[i].coarse, ics_events[i].energy,
                             ics_events[i].outcome.name(), ics_events[i].intent.name()));
        end
      end
    endfunction

    // pairs of the local stream with the import partners, stretch by stretch
    function void ics_predict_pairs();
      m_single_t stream[$];
      m_single_t delayed[$];
      for (int c = 0; c < ics_cfgs.size(); c++) begin
        stream.delete();
        foreach (ics_locals[i]) if (ics_local_cfg[i] == c) stream.push_back(ics_locals[i]);
        foreach (ics_remotes[i]) if (ics_remote_cfg[i] == c) stream.push_back(ics_remotes[i]);
        if (stream.size() == 0) continue;
        brg_chain_model::sort_by_time_origin(stream);
        foreach (stream[i]) ics_prompt.accept(stream[i]);
        ics_prompt.close_group();
        if (knobs.delayed_enable) begin
          ics_delayed.delayed_input(stream, delayed);
          foreach (delayed[i]) ics_delayed.accept(delayed[i]);
          ics_delayed.close_group();
        end
      end
    endfunction

    // ---- checks ---------------------------------------------------------------------

    function string ics_text(m_single_t s);
      return $sformatf("ts 0x%014h crystal 0x%04h layer %0d energy %0d", s.ts, s.crystal, s.layer,
                       s.energy);
    endfunction

    // export singles against the prediction, and a watermark at each dropped opener
    function void ics_check_export();
      m_single_t seen[$];
      m_single_t s;
      int        stretch;
      int        shown;
      bit        found;
      stretch = 0;
      foreach (env.exp.beats[i]) begin
        while (stretch + 1 < ics_first_beat.size() && i >= ics_first_beat[stretch+1]) stretch++;
        if (env.exp.beats[i][LINK_TYPE_LSB+:2] != LINK_SINGLE) continue;
        s.ts      = longint'(env.exp.beats[i][TIME_W-1:0]);
        s.crystal = int'(env.exp.beats[i][LINK_CRYSTAL_LSB+:CRYSTAL_W]);
        s.energy  = int'(env.exp.beats[i][LINK_ENERGY_LSB+:ENERGY_W]);
        s.layer   = env.exp.beats[i][LINK_LAYER_BIT];
        seen.push_back(s);
        if (ics_cfgs.size() > 0 && stretch < ics_cfgs.size() &&
            (s.energy < ics_cfgs[stretch].e_low || s.energy > ics_cfgs[stretch].e_high)) begin
          env.fail($sformatf("export: single outside the energy window [%0d, %0d]: %s",
                             ics_cfgs[stretch].e_low, ics_cfgs[stretch].e_high, ics_text(s)));
        end
      end
      shown = 0;
      for (int i = 0; i < seen.size() || i < ics_locals.size(); i++) begin
        if (i >= seen.size()) begin
          env.fail($sformatf("export: single %0d missing, expected %s", i, ics_text(ics_locals[i])));
        end else if (i >= ics_locals.size()) begin
          env.fail($sformatf("export: single %0d not expected, seen %s", i, ics_text(seen[i])));
        end else if (seen[i].ts != ics_locals[i].ts || seen[i].crystal != ics_locals[i].crystal ||
                     seen[i].layer != ics_locals[i].layer || seen[i].energy != ics_locals[i].energy) begin
          env.fail($sformatf("export: single %0d is %s, expected %s", i, ics_text(seen[i]),
                             ics_text(ics_locals[i])));
        end else begin
          continue;
        end
        if (++shown == 6) break;
      end
      // a dropped partial at the time of the single before it leaves no beat
      foreach (ics_events[i]) begin
        if (ics_events[i].outcome != ICS_UNPAIRED) continue;
        found = 0;
        foreach (env.exp.beats[k]) begin
          if (env.exp.beats[k][LINK_TYPE_LSB+:2] == LINK_WATERMARK &&
              longint'(env.exp.beats[k][TIME_W-1:0]) == ics_events[i].ts) found = 1;
        end
        if (!found && !ics_silent(i)) begin
          env.fail($sformatf("export: no watermark at the dropped partial's time 0x%014h (block %0d)",
                             ics_events[i].ts, ics_events[i].block));
        end
        if (found && ics_silent(i)) begin
          env.fail($sformatf("export: watermark at 0x%014h, the single's time before a dropped partial",
                             ics_events[i].ts));
        end
      end
    endfunction

    function bit ics_silent(int i);
      foreach (ics_locals[k]) begin
        if (ics_local_cfg[k] == ics_events[i].cfg && ics_locals[k].ts == ics_events[i].ts) return 1;
      end
      return 0;
    endfunction

    // coincidence words of each kind, in order
    function void ics_check_words(bit [1:0] kind, m_pair_t pairs[$], string name);
      bit [63:0] seen[$];
      foreach (env.lm.words[i]) if (env.lm.words[i][63:62] == kind) seen.push_back(env.lm.words[i]);
      if (seen.size() != pairs.size()) begin
        env.fail($sformatf("%s words: %0d seen, %0d expected", name, seen.size(), pairs.size()));
      end
      for (int i = 0; i < seen.size() && i < pairs.size(); i++) begin
        if (seen[i] != pairs[i].word) begin
          env.fail($sformatf("%s word %0d: seen %016h, expected %016h (t_open 0x%014h)", name, i,
                             seen[i], pairs[i].word, pairs[i].t_open));
        end
      end
    endfunction

    task ics_expect(int index, int expected, string name);
      if (env.counters[index] !== 32'(expected)) begin
        env.fail($sformatf("counter %s (%0d) reads %0d, expected %0d", name, index,
                           env.counters[index], expected));
      end
    endtask

    // the loss accounting of section 11 with both scatter terms
    task ics_check_accounting();
      longint triggers;
      longint ends;
      triggers = longint'(env.counters[CNT_TRIGGERS]) + longint'(env.counters[CNT_TAIL_TRIGGERS]);
      ends = longint'(env.counters[CNT_QUEUE_OVF]) + longint'(env.counters[CNT_STALE]) +
             longint'(env.counters[CNT_PILEUP]) + longint'(env.counters[CNT_ENERGY_REJECT]) +
             longint'(env.counters[CNT_ADC_ORPHAN]) + longint'(env.counters[CNT_SORT_LATE]) +
             longint'(env.counters[CNT_ICS_UNPAIRED]) + longint'(env.counters[CNT_ICS_RECOVERED]) +
             longint'(env.counters[CNT_LOCAL_OVF]) + longint'(env.counters[CNT_P_PAIRS]) +
             longint'(env.counters[CNT_P_ELSEWHERE]) + longint'(env.counters[CNT_P_MULT_LOCAL]) +
             longint'(env.counters[CNT_P_UNPAIRED_LOCAL]) + longint'(env.counters[CNT_P_OVF_LOCAL]);
      $display("scatter accounting: triggers %0d, outcomes and losses %0d (recovered %0d, unpaired %0d)",
               triggers, ends, env.counters[CNT_ICS_RECOVERED], env.counters[CNT_ICS_UNPAIRED]);
      if (triggers != ends) begin
        env.fail($sformatf("loss accounting: %0d triggers, %0d outcomes and losses", triggers, ends));
      end
      if (triggers != longint'(env.counters[CNT_QUEUE_OVF]) + longint'(env.counters[CNT_STALE]) +
                      longint'(env.counters[CNT_PILEUP]) + longint'(env.counters[CNT_PE_EVENTS])) begin
        env.fail("loss accounting: triggers differ from QUEUE_OVF + STALE + PILEUP + PE_EVENTS");
      end
      if (env.counters[CNT_PE_EVENTS] != env.counters[CNT_ENERGY_REJECT] +
                                         env.counters[CNT_ADC_ORPHAN] + env.counters[CNT_SINGLES]) begin
        env.fail("loss accounting: PE_EVENTS differs from ENERGY_REJECT + ADC_ORPHAN + SINGLES");
      end
    endtask

    // stop, settle, predict and compare; the block is idle and stopped afterwards
    task ics_finish();
      repeat (4000) @(posedge vif.clk);
      ics_stop();
      ics_predict();
      ics_predict_pairs();
      env.read_counters();
      ics_check_export();
      ics_check_words(LM_PROMPT, ics_prompt.pairs, "prompt");
      if (knobs.delayed_enable) ics_check_words(LM_DELAYED, ics_delayed.pairs, "delayed");
      ics_expect(CNT_TRIGGERS, ics_events.size(), "TRIGGERS");
      ics_expect(CNT_TAIL_TRIGGERS, 0, "TAIL_TRIGGERS");
      ics_expect(CNT_PILEUP, 0, "PILEUP");
      ics_expect(CNT_STALE, 0, "STALE");
      ics_expect(CNT_QUEUE_OVF, 0, "QUEUE_OVF");
      ics_expect(CNT_ADC_ORPHAN, 0, "ADC_ORPHAN");
      ics_expect(CNT_ENERGY_REJECT, ics_rejects, "ENERGY_REJECT");
      ics_expect(CNT_SINGLES, ics_singles, "SINGLES");
      ics_expect(CNT_ICS_RECOVERED, ics_recovered, "ICS_RECOVERED");
      ics_expect(CNT_ICS_UNPAIRED, ics_unpaired, "ICS_UNPAIRED");
      ics_expect(CNT_SORT_LATE, 0, "SORT_LATE");
      ics_expect(CNT_SORT_EARLY, ics_sort_early, "SORT_EARLY");
      ics_expect(CNT_EXPORT_SINGLES, ics_locals.size(), "EXPORT_SINGLES");
      ics_expect(CNT_EXPORT_DROP, 0, "EXPORT_DROP");
      ics_expect(CNT_LOCAL_OVF, 0, "LOCAL_OVF");
      for (int i = 0; i < COINC_NUM_CNT; i++) begin
        ics_expect(CNT_P_PAIRS + i, ics_prompt.count[i], $sformatf("P_%0d", i));
        if (knobs.delayed_enable) ics_expect(CNT_D_PAIRS + i, ics_delayed.count[i], $sformatf("D_%0d", i));
      end
      ics_expect(CNT_IMPORT_SINGLES, ics_remotes.size(), "IMPORT_SINGLES");
      ics_expect(CNT_IMPORT_ORDER, 0, "IMPORT_ORDER");
      ics_expect(CNT_IMPORT_STALE, 0, "IMPORT_STALE");
      ics_check_accounting();
      ics_report();
      if (ics_model_check) env.check_all();
      if (env.errors == 0 && env.apb.errors_seen == 0) ics_cover();
    endtask

    function void ics_report();
      foreach (ics_events[i]) begin
        $display("photon %0d: block %0d crystal %0d layer %0d E %0d ts 0x%014h %s%s", i,
                 ics_events[i].block, ics_events[i].seen_crystal, ics_events[i].seen_layer,
                 ics_events[i].energy, ics_events[i].ts, ics_events[i].outcome.name(),
                 (ics_events[i].outcome == ICS_UNPAIRED) ? {" ", ics_events[i].reason.name()} : "");
      end
      $display("scatter recovery: %0d recovered, %0d unpaired, %0d rejected, %0d local singles",
               ics_recovered, ics_unpaired, ics_rejects, ics_locals.size());
    endfunction

    function void ics_cover();
      longint dt;
      int b;
      foreach (ics_events[i]) begin
        if (ics_events[i].outcome == ICS_UNPAIRED) cg_ics_reject.sample(ics_events[i].reason);
        if (ics_events[i].outcome == ICS_UNPAIRED && ics_silent(i)) cg_ics_case.sample(7);
        if (ics_events[i].outcome == ICS_REJECT && ics_events[i].ics_en) cg_ics_case.sample(0);
        if (ics_events[i].outcome == ICS_OPENER) begin
          b  = ics_events[i].partner;
          dt = time_diff(ics_events[b].ts, ics_events[i].ts);
          cg_ics_join.sample(ics_cfgs[ics_events[i].cfg].window,
                             (dt == 0) ? 2 : (dt == longint'(ics_cfgs[ics_events[i].cfg].window) * 4096) ? 1 : 0);
          if (ics_events[i].energy == ics_cfgs[ics_events[i].cfg].ics_e_low ||
              ics_events[b].energy == ics_cfgs[ics_events[i].cfg].ics_e_low) cg_ics_case.sample(1);
          if (ics_events[i].seen_layer != ics_events[b].seen_layer) cg_ics_case.sample(6);
        end
      end
      foreach (ics_cases_seen[k]) cg_ics_case.sample(k);
    endfunction

    // ---- windows ------------------------------------------------------------------

    // Every ICS_WINDOW from 1 to 4 with five pairs each: equal times, one fraction unit
    // inside the window end, exactly at it, one unit beyond, and two members of one
    // coarse period, which fall due in the same clock.
    task test_ics_windows();
      localparam int SPACING = 1500;
      int blocks[5][2] = '{'{0, 1}, '{2, 3}, '{4, 5}, '{6, 7}, '{1, 2}};
      int fracs[5][2]  = '{'{1000, 1000}, '{1000, 999}, '{1000, 1000}, '{1000, 1001}, '{2048, 2458}};
      int later[5]     = '{0, 1, 1, 1, 0};
      int crystals[4][5][2];
      real kev[2];
      longint unsigned base;
      longint unsigned t;
      ics_outcome_e first;
      ics_outcome_e second;

      ics_bring_up();
      for (int w = 0; w < 4; w++) begin
        for (int k = 0; k < 5; k++) begin
          for (int m = 0; m < 2; m++) begin
            crystals[w][k][m] = ics_crystal(blocks[k][m]);
            ics_fraction(blocks[k][m], 0, crystals[w][k][m], fracs[k][m]);
          end
        end
      end

      for (int w = 1; w <= 4; w++) begin
        if (w > 1) ics_stop();
        ics_configure(ics_chain(7000, 12000, 1500, w), 1);
        ics_start();

        // the larger deposit comes first in odd windows and second in even ones
        kev  = (w % 2) ? '{290.0, 200.0} : '{200.0, 290.0};
        base = ics_aligned(vif.now + 400);
        for (int k = 0; k < 5; k++) begin
          t      = base + k * SPACING;
          first  = (k == 3) ? ICS_UNPAIRED : ICS_OPENER;
          second = (k == 3) ? ICS_UNPAIRED : ICS_CANDIDATE;
          void'(ics_photon(blocks[k][0], 0, crystals[w-1][k][0], kev[0], t, first));
          void'(ics_photon(blocks[k][1], 0, crystals[w-1][k][1], kev[1], t + later[k] * w, second));
          ics_remote(t + 1, 700, 511.0);
        end
        ics_wait_until(base + 5 * SPACING + 3000);
      end
      ics_finish();
    endtask

    // ---- join rules ---------------------------------------------------------------

    // one deposit of a rules case: energy set through GAIN, single time in periods and
    // fraction after the case base
    typedef struct {
      int           block;
      int           layer;
      int           energy;
      int           dt;
      int           frac;
      ics_outcome_e intent;
      int           crystal;
      int           gain;
    } ics_deposit_t;

    ics_deposit_t ics_plan[$];
    int           ics_plan_case[$];
    int           ics_plan_photon[$];

    function void ics_add(int case_index, int block, int layer, int energy, int dt, int frac,
                          ics_outcome_e intent, int photon_dt = -1);
      ics_deposit_t d;
      d.block   = block;
      d.layer   = layer;
      d.energy  = energy;
      d.dt      = dt;
      d.frac    = frac;
      d.intent  = intent;
      d.crystal = ics_crystal(block);
      d.gain    = -1;
      ics_plan.push_back(d);
      ics_plan_case.push_back(case_index);
      ics_plan_photon.push_back(photon_dt);
    endfunction

    // Hits sit 100 periods before their photons, and MATCH_OFFSET 300 with MATCH_TOL 255
    // take them. That frees a hit from its photon's time by up to 400 periods, so that two
    // photons of one block 400 periods apart give singles one period apart.
    localparam int ICS_HIT_LEAD  = 100;
    localparam int ICS_RULES_GAP = 1500;

    task ics_place_plan(longint unsigned base, bit calibration);
      longint unsigned single;
      longint unsigned photon;
      longint          shift;
      ics_outcome_e    intent;
      int              cases;
      cases = 0;
      foreach (ics_plan[i]) begin
        if (ics_plan_case[i] + 1 > cases) cases = ics_plan_case[i] + 1;
        single = base + ics_plan_case[i] * ICS_RULES_GAP + ics_plan[i].dt;
        photon = single + ICS_HIT_LEAD;
        shift  = -ICS_HIT_LEAD;
        if (ics_plan_photon[i] >= 0) begin
          photon = base + ics_plan_case[i] * ICS_RULES_GAP + ics_plan_photon[i] + ICS_HIT_LEAD;
          shift  = longint'(single) - longint'(photon);
        end
        intent = calibration ? ICS_SINGLE : ics_plan[i].intent;
        void'(ics_photon(ics_plan[i].block, ics_plan[i].layer, ics_plan[i].crystal,
                         real'(ics_plan[i].energy) / ENERGY_PER_KEV, photon, intent, shift));
      end
      if (!calibration) begin
        for (int c = 0; c < cases; c++) ics_remote(base + c * ICS_RULES_GAP + 1, 700, 511.0);
      end
    endtask

    // GAIN of each deposit's crystal from its sum in the calibration pass
    task ics_set_gains(int first_event);
      longint s;
      longint g;
      int value[$];
      foreach (ics_plan[i]) begin
        s = ics_events[first_event + i].sum;
        if (s <= 0) begin
          env.fail($sformatf("calibration: deposit %0d has sum %0d", i, s));
          continue;
        end
        g = (longint'(ics_plan[i].energy) * 16384 + s - 1) / s;
        if (g > 65535 || ((s * g) >> GAIN_FRAC_W) != ics_plan[i].energy) begin
          env.fail($sformatf("calibration: no gain gives E %0d from sum %0d", ics_plan[i].energy, s));
          continue;
        end
        ics_plan[i].gain = int'(g);
        value = '{int'(g)};
        env.table_write(TBL_GAIN, ics_index(ics_plan[i].layer, ics_plan[i].block,
                                            ics_plan[i].crystal), value);
      end
    endtask

    // Each case of the join rule once, energies exact to the unit through GAIN. A first
    // pass with recovery off and an open window measures every deposit's sum, and the
    // cases are then replayed on the same strobe phase.
    task test_ics_rules();
      int n;
      longint unsigned base;
      int first_real;
      ics_cfg_t rules;

      ics_bring_up(1);
      env.reg_write(REG_MATCH_OFFSET, 32'd300);
      env.reg_write(REG_MATCH_TOL, 32'd255);
      ics_plan.delete();
      ics_plan_case.delete();
      ics_plan_photon.delete();

      // non-adjacent blocks
      n = 0;
      ics_add(n, 0, 0, 3000, 0, 500, ICS_UNPAIRED);
      ics_add(n, 2, 0, 5000, 1, 500, ICS_UNPAIRED);
      // two partials of one block, its diagonal bit set, photons 400 periods apart
      n++;
      ics_add(n, 5, 0, 3000, 0, 500, ICS_UNPAIRED, 0);
      ics_add(n, 5, 0, 5000, 1, 500, ICS_UNPAIRED, 400);
      // sum one below E_LOW, at E_LOW, at E_HIGH, one above E_HIGH
      n++;
      ics_add(n, 0, 0, 3000, 0, 500, ICS_UNPAIRED);
      ics_add(n, 1, 0, 3999, 1, 500, ICS_UNPAIRED);
      n++;
      ics_add(n, 1, 0, 3000, 0, 500, ICS_OPENER);
      ics_add(n, 0, 0, 4000, 1, 500, ICS_CANDIDATE);
      n++;
      ics_add(n, 2, 0, 5990, 0, 500, ICS_OPENER);
      ics_add(n, 3, 0, 6010, 1, 400, ICS_CANDIDATE);
      n++;
      ics_add(n, 3, 0, 6000, 0, 500, ICS_UNPAIRED);
      ics_add(n, 4, 0, 6001, 1, 500, ICS_UNPAIRED);
      // a full single inside the window behind a partial
      n++;
      ics_add(n, 2, 0, 4000, 0, 500, ICS_UNPAIRED);
      ics_add(n, 3, 0, 9000, 1, 500, ICS_SINGLE);
      // three partials in a row: the first two join, then the last two
      n++;
      ics_add(n, 1, 0, 3000, 0, 500, ICS_OPENER);
      ics_add(n, 2, 0, 4000, 1, 500, ICS_CANDIDATE);
      ics_add(n, 3, 0, 3500, 2, 500, ICS_UNPAIRED);
      n++;
      ics_add(n, 4, 0, 3000, 0, 500, ICS_UNPAIRED);
      ics_add(n, 6, 0, 4000, 1, 500, ICS_OPENER);
      ics_add(n, 7, 0, 3500, 2, 500, ICS_CANDIDATE);
      // equal energies, the larger first, the larger second in another layer
      n++;
      ics_add(n, 5, 0, 4500, 0, 100, ICS_OPENER);
      ics_add(n, 6, 0, 4500, 0, 2000, ICS_CANDIDATE);
      n++;
      ics_add(n, 0, 0, 5500, 0, 500, ICS_OPENER);
      ics_add(n, 1, 0, 3500, 1, 500, ICS_CANDIDATE);
      n++;
      ics_add(n, 2, 0, 3800, 0, 500, ICS_OPENER);
      ics_add(n, 3, 1, 5000, 1, 500, ICS_CANDIDATE);
      // a partial at ICS_E_LOW joins, one unit below it is rejected
      n++;
      ics_add(n, 4, 0, 1500, 0, 500, ICS_OPENER);
      ics_add(n, 5, 0, 6000, 1, 500, ICS_CANDIDATE);
      n++;
      ics_add(n, 4, 0, 1499, 0, 500, ICS_REJECT);
      ics_add(n, 5, 0, 6000, 1, 500, ICS_UNPAIRED);
      // a partial at the time of the full single before it
      n++;
      ics_add(n, 2, 0, 9000, 0, 500, ICS_SINGLE);
      ics_add(n, 3, 0, 4000, 0, 500, ICS_UNPAIRED);
      // full singles at E_LOW and E_HIGH, and a reject one above
      n++;
      ics_add(n, 6, 0, 7000, 0, 500, ICS_SINGLE);
      ics_add(n, 7, 0, 12000, 8, 500, ICS_SINGLE);
      ics_add(n, 0, 0, 12001, 16, 500, ICS_REJECT);
      foreach (ics_plan[i]) begin
        ics_fraction(ics_plan[i].block, ics_plan[i].layer, ics_plan[i].crystal, ics_plan[i].frac);
      end

      // calibration pass
      ics_configure(ics_chain(1, 65535, 0, 1), 0);
      ics_start();
      base = ics_aligned(vif.now + 600);
      ics_place_plan(base, 1);
      ics_wait_until(base + (n + 1) * ICS_RULES_GAP + 1000);
      ics_stop();
      ics_lookup();
      ics_set_gains(0);

      // the cases, with the diagonal bit of block 5 set
      rules = ics_chain(7000, 12000, 1500, 2);
      rules.adj[5][5] = 1'b1;
      ics_configure(rules, 1);
      ics_start();
      first_real = ics_events.size();
      base = ics_aligned(vif.now + 600);
      ics_place_plan(base, 0);
      ics_wait_until(base + (n + 1) * ICS_RULES_GAP + 3000);
      ics_stop();
      ics_late_partner(rules);
      ics_finish();
      foreach (ics_plan[i]) begin
        if (ics_events[first_real + i].sum != ics_events[i].sum) begin
          env.fail($sformatf("stimulus: deposit %0d has sum %0d, %0d in the calibration pass", i,
                             ics_events[first_real + i].sum, ics_events[i].sum));
        end
      end
    endtask

    // A partner whose record reaches the sorter after its opener was released is not late:
    // the opener is dropped and the partner opens for itself. A second pair, its partner
    // in time, joins. SORT_LATENCY 600 and hits placed as in the rules cases set the order.
    task ics_late_partner(ics_cfg_t rules);
      longint unsigned base;
      int c[4];
      int opener;
      int partner;
      foreach (c[i]) begin
        c[i] = ics_crystal(i % 2);
        ics_fraction(i % 2, 0, c[i], 500);
      end
      // the link lags by up to 1800 periods, so the stale limit grows as L shrinks
      env.reg_write(REG_SORT_LATENCY, 32'd600);
      env.reg_write(REG_STALE_LIMIT, 32'd2048);
      ics_configure(rules, 1);
      ics_start();
      base = ics_aligned(vif.now + 600);
      opener  = ics_photon(0, 0, c[0], 200.0, base + ICS_HIT_LEAD, ICS_UNPAIRED, -ICS_HIT_LEAD);
      partner = ics_photon(1, 0, c[1], 290.0, base + 500, ICS_UNPAIRED, -499);
      ics_events[opener].alone = 1;
      ics_remote(base + 1, 700, 511.0);
      base += ICS_RULES_GAP;
      void'(ics_photon(0, 0, c[2], 200.0, base + ICS_HIT_LEAD, ICS_OPENER, -ICS_HIT_LEAD));
      void'(ics_photon(1, 0, c[3], 290.0, base + 200, ICS_CANDIDATE, -199));
      ics_remote(base + 1, 700, 511.0);
      ics_wait_until(base + 3000);

      // the opener was held in time, the partner's record was not even ready when it fell due
      ics_lookup();
      if (coarse_diff(base - ICS_RULES_GAP + 600, ics_events[opener].ready) < 100 ||
          coarse_diff(ics_events[partner].ready, base - ICS_RULES_GAP + 601) < 0) begin
        env.fail($sformatf("stimulus: opener ready at 0x%011h, partner at 0x%011h, opener due at 0x%011h",
                           ics_events[opener].ready, ics_events[partner].ready,
                           base - ICS_RULES_GAP + 601));
      end
    endtask

    // ---- ICS_EN cleared with partials in the sorter -----------------------------------

    task ics_set_enable(bit enable);
      bit [31:0] bits;
      bits = env.ctrl_extra;
      bits[CTRL_ICS_EN] = enable;
      set_ctrl_extra(bits);
      $display("ICS_EN %0d written at 0x%011h", enable, env.apb.last_now);
    endtask

    // Partials already in the sorter when ICS_EN clears end recovered or unpaired, those
    // classified afterwards are energy rejects, and recovery resumes when it is set again.
    task test_ics_enable_clear();
      longint unsigned base;
      longint unsigned cleared;
      int c[10];

      ics_model_check = 1;
      ics_bring_up();
      foreach (c[i]) begin
        c[i] = ics_crystal(i % NUM_BLOCKS);
        ics_fraction(i % NUM_BLOCKS, 0, c[i], 300 + 100 * i);
      end
      ics_configure(ics_chain(7000, 12000, 1500, 2), 1);
      ics_start();

      // two pairs, a lone partial and a pair of blocks that do not touch
      base = ics_aligned(vif.now + 400);
      void'(ics_photon(0, 0, c[0], 200.0, base, ICS_OPENER));
      void'(ics_photon(1, 0, c[1], 290.0, base + 1, ICS_CANDIDATE));
      ics_remote(base + 1, 700, 511.0);
      void'(ics_photon(2, 0, c[2], 290.0, base + 40, ICS_OPENER));
      void'(ics_photon(3, 0, c[3], 200.0, base + 40, ICS_CANDIDATE));
      ics_remote(base + 41, 700, 511.0);
      void'(ics_photon(4, 0, c[4], 250.0, base + 80, ICS_UNPAIRED));
      void'(ics_photon(5, 0, c[5], 200.0, base + 120, ICS_UNPAIRED));
      void'(ics_photon(7, 0, c[7], 250.0, base + 121, ICS_UNPAIRED));
      ics_remote(base + 121, 700, 511.0);

      // all of them sit in the sorter, none due yet
      ics_wait_until(base + 800);
      ics_set_enable(0);
      cleared = env.apb.last_now;
      ics_expect_held(0, ics_events.size() - 1, cleared);

      // classified with ICS_EN clear: the pair is rejected, the full single passes
      base = ics_aligned(cleared + 600);
      void'(ics_photon(0, 0, c[8], 200.0, base, ICS_REJECT));
      void'(ics_photon(1, 0, c[9], 290.0, base + 1, ICS_REJECT));
      void'(ics_photon(2, 0, c[2], 511.0, base + 2, ICS_SINGLE));
      ics_remote(base + 2, 700, 511.0);
      ics_wait_until(base + 2500);

      // set again
      ics_set_enable(1);
      base = ics_aligned(vif.now + 600);
      void'(ics_photon(4, 0, c[4], 200.0, base, ICS_OPENER));
      void'(ics_photon(5, 0, c[5], 290.0, base + 1, ICS_CANDIDATE));
      ics_remote(base + 1, 700, 511.0);
      ics_wait_until(base + 2500);
      ics_cases_seen[2] = 1;
      ics_finish();
    endtask

    // ---- full sorter ------------------------------------------------------------------

    // fillers behind a case: full singles on blocks 2 to 7 one every 100 clocks
    function void ics_fillers(longint unsigned from, int count);
      for (int k = 0; k < count; k++) begin
        void'(ics_photon(2 + k % 6, 0, 4 * 16 + 4 + k % 6, 511.0, from + 100 * k, ICS_SINGLE));
      end
    endfunction

    // A partial at the head of a full sorter leaves early. With its partner behind it the
    // pair check is ready and the pair is joined; with a full single behind it the partial
    // is dropped. SORT_LATENCY 4000 keeps every entry held while the buffer fills.
    task test_ics_full_buffer();
      longint unsigned base;
      int c[4];

      ics_bring_up();
      env.reg_write(REG_SORT_LATENCY, 32'd4000);
      foreach (c[i]) begin
        c[i] = ics_crystal(i % 2);
        ics_fraction(i % 2, 0, c[i], 1500 + 200 * i);
      end
      ics_configure(ics_chain(7000, 12000, 1500, 2), 1);
      ics_start();

      // head partial and its partner, then 31 fillers: the last one forces the release
      base = ics_aligned(vif.now + 400);
      void'(ics_photon(0, 0, c[0], 200.0, base, ICS_OPENER));
      void'(ics_photon(1, 0, c[1], 290.0, base + 1, ICS_CANDIDATE));
      ics_remote(base + 1, 900, 511.0);
      ics_fillers(base + 100, 31);
      ics_sort_early++;
      ics_wait_until(base + 100 + 3100 + 4000 + 1500);

      // head partial with a full single behind it
      base = ics_aligned(vif.now + 400);
      void'(ics_photon(0, 0, c[2], 200.0, base, ICS_UNPAIRED));
      void'(ics_photon(1, 0, c[3], 511.0, base + 1, ICS_SINGLE));
      ics_remote(base + 1, 900, 511.0);
      ics_fillers(base + 100, 31);
      ics_sort_early++;
      ics_wait_until(base + 100 + 3100 + 4000 + 1500);
      ics_cases_seen[3] = 1;
      ics_older_than_held();
      ics_finish();
    endtask

    // An arriving partial older than every held entry leaves at once with no pair check.
    // Thirty-two entries must arrive within the reorder span of MATCH_TOL, so a
    // three-tap kernel (seven clocks a trigger) and short pile-up length are used, and
    // the hits sit away from their photons as in the rules test.
    task ics_older_than_held();
      localparam int SHORT_SLOT = 7;
      longint unsigned base;
      longint unsigned arrival;
      int scale[2];
      int e511;
      int partial;

      ics_stop();
      env.load_kernel(SHORT_SLOT, 3, 2, KERNEL_SHIFT, KERNEL_SYMMETRIC, NOUT_1);
      env.reg_write(REG_BLOCK_KERNEL, {8{4'(SHORT_SLOT)}});
      env.reg_write(REG_PILEUP_LEN, 32'd8);
      env.reg_write(REG_MATCH_OFFSET, 32'd300);
      env.reg_write(REG_MATCH_TOL, 32'd255);

      // energy scale of the short kernel, window open
      ics_configure(ics_chain(1, 65535, 0, 2), 0);
      ics_start();
      base = ics_aligned(vif.now + 400);
      scale[0] = ics_photon(2, 0, 4 * 16 + 4, 511.0, base, ICS_SINGLE, -100);
      scale[1] = ics_photon(0, 0, 5 * 16 + 5, 250.0, base + 300, ICS_SINGLE, -100);
      ics_wait_until(base + 2000);
      ics_stop();
      ics_lookup();
      e511 = ics_events[scale[0]].energy;
      $display("short kernel: E %0d at 511 keV, %0d at 250 keV", e511, ics_events[scale[1]].energy);
      if (e511 < 2000 || e511 > 40000) env.fail($sformatf("stimulus: short kernel gives E %0d at 511 keV", e511));

      // the partner and 31 fillers, on the strobe grid, arrive first with later hits,
      // then the partial, whose single is the oldest
      ics_configure(ics_chain(e511 * 3 / 4, e511 * 13 / 10, e511 / 10, 2), 1);
      ics_start();
      arrival = ics_aligned(vif.now + 800);
      void'(ics_photon(1, 0, 5 * 16 + 6, 250.0, arrival - 400, ICS_UNPAIRED, -99));
      for (int k = 0; k < 31; k++) begin
        void'(ics_photon(2 + k % 6, 0, 4 * 16 + 4 + k % 6, 511.0, arrival - 388 + 12 * k,
                         ICS_SINGLE, -100));
      end
      partial = ics_photon(0, 0, 5 * 16 + 7, 250.0, arrival, ICS_UNPAIRED, -500);
      ics_events[partial].early = 1;
      ics_remote(arrival - 499, 900, 511.0);
      ics_sort_early++;
      ics_wait_until(arrival + 4000 + 1500);
    endtask

    // ---- coarse wrap --------------------------------------------------------------------

    // A pair whose recovery window spans a hit-coarse wrap (2^22) and one spanning the
    // time-base wrap (2^44), each time base preset 3000 periods ahead of the boundary.
    task test_ics_coarse_wrap();
      longint unsigned presets[2];
      longint unsigned boundary;
      int c[4];

      presets = '{(64'd5 << HIT_COARSE_W) - 3000, (64'd1 << COARSE_W) - 3000};
      ics_bring_up();
      foreach (c[i]) c[i] = ics_crystal(2 + i % 2);
      ics_fraction(2, 0, c[0], 4000);
      ics_fraction(3, 0, c[1], 4000);
      ics_fraction(2, 0, c[2], 4095);
      ics_fraction(3, 0, c[3], 0);

      for (int s = 0; s < 2; s++) begin
        if (s > 0) ics_stop();
        foreach (env.scanner.pulses[b]) env.scanner.pulses[b].delete();
        preset_time(presets[s]);
        env.imp[0].sent_any = 0;
        ics_configure(ics_chain(7000, 12000, 1500, 2), 1);
        ics_start();
        boundary = (presets[s] + 3000) & COARSE_MASK;
        if (s == 0) begin
          // exactly two periods, from the last period before the wrap to the first after it
          void'(ics_photon(2, 0, c[0], 290.0, boundary - 1, ICS_OPENER));
          void'(ics_photon(3, 0, c[1], 200.0, boundary + 1, ICS_CANDIDATE));
        end else begin
          // the last fraction unit before 2^56 and the first after it
          void'(ics_photon(2, 0, c[2], 200.0, boundary - 1, ICS_OPENER));
          void'(ics_photon(3, 0, c[3], 290.0, boundary, ICS_CANDIDATE));
        end
        ics_remote(boundary, 500, 511.0);
        ics_wait_until(boundary + 4000);
      end
      ics_cases_seen[5] = 1;
      ics_finish();
    endtask

    // ---- reset with partials in the sorter ------------------------------------------------

    task ics_place_trio(longint unsigned base, int c[6]);
      void'(ics_photon(0, 0, c[0], 200.0, base, ICS_OPENER));
      void'(ics_photon(1, 0, c[1], 290.0, base + 1, ICS_CANDIDATE));
      ics_remote(base + 1, 700, 511.0);
      void'(ics_photon(2, 0, c[2], 290.0, base + 40, ICS_OPENER));
      void'(ics_photon(3, 0, c[3], 200.0, base + 40, ICS_CANDIDATE));
      ics_remote(base + 41, 700, 511.0);
      void'(ics_photon(5, 0, c[5], 250.0, base + 80, ICS_UNPAIRED));
    endtask

    task ics_expect_register(reg_addr_t addr, bit [31:0] expected, string name);
      bit [31:0] value;
      env.apb.read(addr, value);
      if (value !== expected) env.fail($sformatf("%s reads 0x%08h after reset, expected 0x%08h", name,
                                                 value, expected));
    endtask

    // Reset while pairs and a lone partial wait in the sorter: none of them leaves and no
    // counter keeps them. An ICS_WINDOW write in the first clock after reset takes effect,
    // and recovery then works as before.
    task test_ics_reset();
      longint unsigned base;
      int c[6];
      bit [31:0] value;

      ics_model_check = 1;
      ics_bring_up();
      foreach (c[i]) begin
        c[i] = ics_crystal(i);
        ics_fraction(i, 0, c[i], 600 + 300 * i);
      end
      ics_configure(ics_chain(7000, 12000, 1500, 2), 1);
      ics_start();
      base = ics_aligned(vif.now + 400);
      ics_place_trio(base, c);
      ics_wait_until(base + 700);
      ics_expect_held(0, ics_events.size() - 1, vif.now);

      // reset ends between edges, so the first clock after it carries the setup phase
      hold_reset();
      foreach (env.scanner.pulses[b]) env.scanner.pulses[b].delete();
      env.scanner.tdc_q.delete();
      env.scanner.remote_q[0].delete();
      env.ctrl_extra = '0;
      ics_forget();
      @(negedge vif.clk);
      vif.rst_n   = 1'b1;
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b1;
      vif.pstrb   = 4'hf;
      vif.paddr   = REG_ICS_WINDOW;
      vif.pwdata  = 32'd3;
      vif.now_offset = -longint'(vif.cycle) - 1;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (vif.pready !== 1'b1);
      if (vif.pslverr !== 1'b0) env.fail("ICS_WINDOW write in the first clock after reset: PSLVERR");
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      env.mcfg.ics_window = 3;

      ics_expect_register(REG_ICS_WINDOW, 32'd3, "ICS_WINDOW");
      ics_expect_register(REG_ICS_E_LOW, 32'd0, "ICS_E_LOW");
      ics_expect_register(REG_ICS_ADJ, 32'd0, "ICS_ADJ[0]");
      ics_expect_register(reg_addr_t'(REG_ICS_ADJ + 4), 32'd0, "ICS_ADJ[1]");
      ics_expect_register(REG_CTRL, 32'd0, "CTRL");
      ics_expect_register(REG_VERSION, BRG_VERSION_VALUE, "VERSION");
      ics_expect_register(reg_addr_t'(REG_COUNTER + 4 * CNT_ICS_RECOVERED), 32'd0, "ICS_RECOVERED");
      ics_expect_register(reg_addr_t'(REG_COUNTER + 4 * CNT_ICS_UNPAIRED), 32'd0, "ICS_UNPAIRED");
      env.check_time();

      // nothing of the old stretch leaves while the block comes up
      repeat (3000) @(posedge vif.clk);
      if (env.exp.beats.size() != 0) begin
        env.fail($sformatf("%0d export beats before RUN after reset", env.exp.beats.size()));
      end
      env.apb.read(REG_STATUS, value);
      if (!value[STATUS_IDLE]) env.fail($sformatf("STATUS 0x%08h after reset, IDLE clear", value));

      env.configure();
      ics_configure(ics_chain(7000, 12000, 1500, 2), 1);
      ics_start();
      base = ics_aligned(vif.now + 400);
      ics_place_trio(base, c);
      ics_wait_until(base + 3000);
      ics_cases_seen[4] = 1;
      ics_finish();
    endtask
    // =========================================================================
    // Live time
    // =========================================================================
    localparam int              LT_LOG2_SHORT = 18;
    localparam longint unsigned LT_SHORT      = 64'd1 << LT_LOG2_SHORT;
    localparam int              LT_SWEEP_LAG  = 16;
    localparam int              LT_QUIET      = 6000;
    localparam int              LT_COUNT_MAX  = (1 << LT_COUNT_W) - 1;

    // Clocks after a boundary of now by which the stream has passed it and the frame's
    // sweep has ended at the default sorter latency and stale limit
    localparam int              LT_GATE_SETTLE = 4000;

    localparam int LT_COVER_OPENED     = 0;
    localparam int LT_COVER_BEAT_END   = 1;
    localparam int LT_COVER_DRAIN_END  = 2;
    localparam int LT_COVER_CONTINUED  = 3;
    localparam int LT_COVER_PAIR_WORDS = 4;
    localparam int LT_COVER_DEAD       = 5;
    localparam int LT_COVER_WRAP       = 6;
    localparam int LT_COVER_RESET      = 7;
    localparam int LT_COVER_DEFERRED   = 8;
    localparam int LT_COVER_RECOVERED  = 9;
    localparam int LT_COVER_PARITY     = 10;
    localparam int LT_COVER_LONG_TRAIL = 11;
    localparam int LT_COVER_AFTER_EDGE = 12;
    localparam int LT_COVER_WAITED     = 13;
    localparam int LT_COVER_CLEARING   = 14;

    covergroup cg_lt with function sample(int kind);
      cp_case : coverpoint kind {
        bins opened_by_run    = {LT_COVER_OPENED};
        bins ended_by_beat    = {LT_COVER_BEAT_END};
        bins ended_by_drain   = {LT_COVER_DRAIN_END};
        bins run_continued    = {LT_COVER_CONTINUED};
        bins pair_words       = {LT_COVER_PAIR_WORDS};
        bins dead_counted     = {LT_COVER_DEAD};
        bins coarse_wrap      = {LT_COVER_WRAP};
        bins reset_in_sweep   = {LT_COVER_RESET};
        bins deferred_write   = {LT_COVER_DEFERRED};
        bins recovered_single = {LT_COVER_RECOVERED};
        bins same_parity      = {LT_COVER_PARITY};
        bins long_trail       = {LT_COVER_LONG_TRAIL};
        bins fall_after_edge  = {LT_COVER_AFTER_EDGE};
        bins waited_for_sweep = {LT_COVER_WAITED};
        bins run_in_clearing  = {LT_COVER_CLEARING};
      }
    endgroup

    // one frame record as the list-mode port gave it
    typedef struct {
      int              frame;
      bit              open;
      bit              stop;
      int              log2;
      longint unsigned start;
      longint unsigned dead[NUM_BLOCKS];
      int              dead_words;
      int              pair_words;
      longint          singles;
      bit              saturated;
      bit              count_at_max;
      int              lost;
      int              written;
      longint          span;
      bit              closed;
      longint unsigned header_now;
      longint unsigned trailer_now;
    } lt_record_t;

    // a record the test expects; singles and dead strobes are taken by coarse time
    typedef struct {
      longint unsigned start;
      int              log2;
      bit              open;
      bit              stop;
      longint          span;
      longint unsigned since;
      longint unsigned through;
      bit              bounded;
      string           label;
    } lt_expect_t;

    lt_record_t      lt_records[$];
    int              lt_counts[longint];
    lt_expect_t      lt_expected[$];
    longint unsigned lt_rise;
    longint unsigned lt_fall;
    bit              lt_enable;
    bit              lt_dead_exact;

    // ---- set-up and RUN ---------------------------------------------------------------

    // keep-first throughout, so that the dead strobes follow from the triggers alone
    task lt_bring_up(int log2 = LT_LOG2_SHORT, int import_count = 1);
      imports(import_count, 8'((1 << import_count) - 1));
      knobs.local_rate_khz  = 0;
      knobs.import_rate_khz = 0;
      knobs.pileup_percent  = 0;
      knobs.reject_both     = 0;
      lt_dead_exact         = 1;
      env.bring_up();
      env.reg_write(REG_LT_LOG2, 32'(log2));
      lt_enable = 1;
    endtask

    // RUN with LT_EN as the test holds it; the edge is the first clock with the new value
    task lt_run(bit run);
      env.ctrl_extra[CTRL_LT_EN] = lt_enable;
      env.set_run(run);
      if (run) lt_rise = (env.apb.last_now + 1) & COARSE_MASK;
      else lt_fall = (env.apb.last_now + 1) & COARSE_MASK;
    endtask

    task lt_wait_until(longint unsigned coarse);
      while (coarse_diff(vif.now, coarse) < 0) @(posedge vif.clk);
    endtask

    // STATUS.IDLE waits for the last sweep, which starts only once now has left its frame
    task lt_wait_idle(longint bound, output longint unsigned idle_now);
      bit [31:0] status;
      longint unsigned since;
      since = vif.cycle;
      forever begin
        env.apb.read(REG_STATUS, status);
        if (status[STATUS_IDLE]) begin
          env.model.live.idle_seen();
          break;
        end
        if (vif.cycle - since > bound) begin
          env.fail($sformatf("STATUS.IDLE not set within %0d clocks, STATUS 0x%08h", bound, status));
          break;
        end
        repeat (62) @(posedge vif.clk);
      end
      idle_now = env.apb.last_now;
    endtask

    task lt_idle(longint bound = 2 * LT_SHORT);
      longint unsigned idle_now;
      lt_wait_idle(bound, idle_now);
    endtask

    // Stops after the import partners are through, so that no pair is cut by the stop.
    task lt_stop();
      repeat (LT_QUIET) @(posedge vif.clk);
      lt_run(0);
    endtask

    function longint unsigned lt_frame_start(longint unsigned coarse, int log2 = LT_LOG2_SHORT);
      return (coarse >> log2) << log2;
    endfunction

    function longint unsigned lt_next_frame(longint unsigned coarse, int log2 = LT_LOG2_SHORT);
      return (lt_frame_start(coarse, log2) + (64'd1 << log2)) & COARSE_MASK;
    endfunction

    // ---- stimulus -------------------------------------------------------------------------

    // 511 keV photons in the given blocks at exponential gaps, with a partner on import 0
    task lt_traffic(longint clocks, int mean_gap, bit [7:0] blocks = 8'hff,
                    int partner_percent = 50);
      longint unsigned base;
      longint next;
      longint t;
      int list[$];
      foreach (blocks[b]) if (blocks[b]) list.push_back(b);
      base = vif.now;
      next = 100;
      while (coarse_diff(vif.now, base) < clocks) begin
        while (next < coarse_diff(vif.now, base) + 400 && next < clocks) begin
          t = longint'((base + longint'(next)) & COARSE_MASK);
          photon(list[$urandom_range(0, list.size() - 1)], $urandom_range(0, 255), 511.0, t,
                 $urandom_range(0, 4095));
          if ($urandom_range(0, 99) < partner_percent) remote(0, t + 1, $urandom_range(0, 4095), 505.0);
          next += longint'(exp_gap(real'(mean_gap))) + 1;
        end
        repeat (32) @(posedge vif.clk);
      end
    endtask

    // ---- expectation ----------------------------------------------------------------------

    function void lt_expect(string label, longint unsigned start, bit open, bit stop, longint span,
                            longint unsigned since, longint unsigned through,
                            int log2 = LT_LOG2_SHORT, bit bounded = 0);
      lt_expect_t e;
      e.label    = label;
      e.start    = start & COARSE_MASK;
      e.open     = open;
      e.stop     = stop;
      e.span     = span;
      e.since    = since & COARSE_MASK;
      e.through  = through & COARSE_MASK;
      e.log2     = log2;
      e.bounded  = bounded;
      lt_expected.push_back(e);
    endfunction

    function bit lt_inside(longint unsigned t, longint unsigned since, longint unsigned through);
      return coarse_diff(t, since) >= 0 && coarse_diff(through, t) > 0;
    endfunction

    // local singles of the model by crystal, for one record's stretch of time
    function void lt_model_counts(longint unsigned since, longint unsigned through,
                                  output int counts[int]);
      counts.delete();
      foreach (env.model.local_q[i]) begin
        if (lt_inside(env.model.local_q[i].ts >> FRAC_W, since, through)) begin
          counts[env.model.local_q[i].crystal & 16'h07ff]++;
        end
      end
    endfunction

    // Keep-first dead strobes: those within PILEUP_LEN - 1 strobes after a trigger of the
    // block, up to and including the next trigger, placed at their own coarse times.
    function longint lt_model_dead(int block, longint unsigned since, longint unsigned through);
      m_trig_t list[$];
      longint last;
      longint dead;
      longint unsigned t;
      foreach (env.model.ingest.fired[i]) begin
        if (env.model.ingest.fired[i].block == block) list.push_back(env.model.ingest.fired[i]);
      end
      dead = 0;
      foreach (list[j]) begin
        last = list[j].index + env.mcfg.pileup_len - 1;
        if (j + 1 < list.size() && list[j+1].index < last) last = list[j+1].index;
        for (longint s = list[j].index + 1; s <= last; s++) begin
          t = (list[j].coarse + 4 * (s - list[j].index)) & COARSE_MASK;
          if (lt_inside(t, since, through)) dead++;
        end
      end
      return dead;
    endfunction

    // ---- list-mode words ------------------------------------------------------------------

    function void lt_fail(int r, string msg);
      env.fail($sformatf("live record %0d (start 0x%011h): %s", r,
                         (r >= 0 && r < lt_records.size()) ? lt_records[r].start : 0, msg));
    endfunction

    // Splits the live words into records and checks their order, fields and zero bits.
    function void lt_scan(bit allow_open_end = 0);
      bit [63:0] w;
      int r;
      int last_pair;
      int index;
      lt_record_t rec;
      lt_records.delete();
      lt_counts.delete();
      r = -1;
      last_pair = -1;
      foreach (env.lm.live_words[i]) begin
        w = env.lm.live_words[i];
        if (w[63:62] != LM_TAG || !(w[61:58] inside {TAG_FRAME, TAG_DEAD, TAG_PAIR})) begin
          env.fail($sformatf("word %016h among the live words", w));
          continue;
        end

        // header
        if (w[61:58] == TAG_FRAME && !w[LT_TRAILER_BIT]) begin
          if (r >= 0 && !lt_records[r].closed) lt_fail(r, "header of the next frame before the trailer");
          rec = '{default: 0};
          rec.frame        = int'(w[LT_FRAME_LSB+:LT_FRAME_W]);
          rec.open         = w[LT_OPEN_BIT];
          rec.stop         = w[LT_STOP_BIT];
          rec.log2         = int'(w[LT_LOG2_LSB+:5]);
          rec.start        = longint'(w[COARSE_W-1:0]);
          rec.header_now   = env.lm.live_nows[i];
          lt_records.push_back(rec);
          r++;
          last_pair = -1;
          if (w[47:44] != 0) lt_fail(r, $sformatf("header %016h: bits 47:44 set", w));
          if (rec.log2 < LT_LOG2_MIN || rec.log2 > LT_LOG2_MAX) begin
            lt_fail(r, $sformatf("header %016h: log2 %0d", w, rec.log2));
          end else begin
            if ((rec.start & ((64'd1 << rec.log2) - 1)) != 0) begin
              lt_fail(r, $sformatf("header %016h: start not a multiple of the frame", w));
            end
            if (rec.frame != int'((rec.start >> rec.log2) & 3)) begin
              lt_fail(r, $sformatf("header %016h: frame bits %0d, start gives %0d", w, rec.frame,
                                   (rec.start >> rec.log2) & 3));
            end
          end
          continue;
        end

        if (r < 0 || lt_records[r].closed) begin
          env.fail($sformatf("live word %016h outside a frame record", w));
          continue;
        end
        if (int'(w[LT_FRAME_LSB+:LT_FRAME_W]) != lt_records[r].frame) begin
          lt_fail(r, $sformatf("word %016h: frame bits differ since the header's %0d", w,
                               lt_records[r].frame));
        end
        case (w[61:58])
          TAG_DEAD: begin
            if (w[55:35] != 0 || w[31:29] != 0) lt_fail(r, $sformatf("dead word %016h: zero bits set", w));
            if (lt_records[r].pair_words > 0) lt_fail(r, $sformatf("dead word %016h after a pair word", w));
            if (lt_records[r].dead_words >= NUM_BLOCKS) begin
              lt_fail(r, $sformatf("dead word %016h: more than eight", w));
            end else begin
              if (int'(w[LT_BLOCK_LSB+:3]) != lt_records[r].dead_words) begin
                lt_fail(r, $sformatf("dead word %016h: block %0d in place %0d", w, w[LT_BLOCK_LSB+:3],
                                     lt_records[r].dead_words));
              end
              lt_records[r].dead[w[LT_BLOCK_LSB+:3]] = longint'(w[LT_DEAD_W-1:0]);
            end
            lt_records[r].dead_words++;
          end
          TAG_PAIR: begin
            if (w[55:48] != 0) lt_fail(r, $sformatf("pair word %016h: bits 55:48 set", w));
            if (lt_records[r].dead_words != NUM_BLOCKS) begin
              lt_fail(r, $sformatf("pair word %016h after %0d dead words", w, lt_records[r].dead_words));
            end
            index = int'(w[LT_PAIR_LSB+:LT_PAIR_W]);
            if (index <= last_pair) lt_fail(r, $sformatf("pair word %016h: index %0d after %0d", w, index, last_pair));
            last_pair = index;
            if (w[37:0] == 0) lt_fail(r, $sformatf("pair word %016h with both counts zero", w));
            for (int half = 0; half < 2; half++) begin
              int count;
              count = int'(w[half*LT_ODD_LSB+:LT_COUNT_W]);
              if (count == 0) continue;
              lt_counts[longint'(r) * LT_WORDS + 2 * index + half] = count;
              lt_records[r].singles += count;
              if (count == LT_COUNT_MAX) lt_records[r].count_at_max = 1;
            end
            lt_records[r].pair_words++;
          end
          default: begin
            if (w[31] != 0) lt_fail(r, $sformatf("trailer %016h: bit 31 set", w));
            if (lt_records[r].dead_words != NUM_BLOCKS) begin
              lt_fail(r, $sformatf("trailer after %0d dead words", lt_records[r].dead_words));
            end
            lt_records[r].saturated     = w[LT_SATURATED_BIT];
            lt_records[r].lost          = int'(w[LT_LOST_LSB+:11]);
            lt_records[r].written       = int'(w[LT_WRITTEN_LSB+:11]);
            lt_records[r].span          = longint'(w[LT_SPAN_W-1:0]);
            lt_records[r].closed        = 1;
            lt_records[r].trailer_now   = env.lm.live_nows[i];
            if (lt_records[r].written != lt_records[r].pair_words) begin
              lt_fail(r, $sformatf("trailer gives %0d pair words written, %0d seen",
                                   lt_records[r].written, lt_records[r].pair_words));
            end
            if (lt_records[r].lost == 0 && lt_records[r].saturated != lt_records[r].count_at_max) begin
              lt_fail(r, $sformatf("saturation bit %0b, a count at 2^19 - 1 seen %0b",
                                   lt_records[r].saturated, lt_records[r].count_at_max));
            end
          end
        endcase
      end
      if (r >= 0 && !lt_records[r].closed && !allow_open_end) lt_fail(r, "no trailer");
    endfunction

    // ---- comparison -----------------------------------------------------------------------

    function void lt_compare_record(int r, lt_expect_t e);
      int expected[int];
      int seen;
      longint dead;
      longint unsigned since;
      string name;
      name = $sformatf("%s frame 0x%011h", e.label, e.start);
      if (lt_records[r].log2 != e.log2) begin
        env.fail($sformatf("%s: log2 %0d, expected %0d", name, lt_records[r].log2, e.log2));
      end
      if (lt_records[r].open != e.open) begin
        env.fail($sformatf("%s: open flag %0b, expected %0b", name, lt_records[r].open, e.open));
      end
      if (lt_records[r].stop != e.stop) begin
        env.fail($sformatf("%s: stop flag %0b, expected %0b", name, lt_records[r].stop, e.stop));
      end
      if (e.span >= 0 && lt_records[r].span != e.span) begin
        env.fail($sformatf("%s: span %0d, expected %0d", name, lt_records[r].span, e.span));
      end
      if (lt_records[r].lost != 0) env.fail($sformatf("%s: %0d pair words lost", name, lt_records[r].lost));

      // Counts by crystal. A record whose opening the test cannot place exactly holds at
      // most the model's singles of its stretch.
      lt_model_counts(e.since, e.through, expected);
      foreach (expected[c]) begin
        seen = lt_counts.exists(longint'(r) * LT_WORDS + c) ? lt_counts[longint'(r) * LT_WORDS + c] : 0;
        if (e.bounded ? seen > expected[c] : seen != expected[c]) begin
          env.fail($sformatf("%s: crystal %0d counts %0d, model %0d", name, c, seen, expected[c]));
        end
      end
      for (int c = 0; c < LT_WORDS; c++) begin
        if (lt_counts.exists(longint'(r) * LT_WORDS + c) && !expected.exists(c)) begin
          env.fail($sformatf("%s: crystal %0d counts %0d, the model has no single", name, c,
                             lt_counts[longint'(r) * LT_WORDS + c]));
        end
      end

      // dead strobes
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        if (lt_dead_exact) begin
          dead = lt_model_dead(b, e.since, e.through);
          if (e.bounded ? lt_records[r].dead[b] > dead : lt_records[r].dead[b] != dead) begin
            env.fail($sformatf("%s: block %0d dead %0d, model %0d", name, b, lt_records[r].dead[b],
                               dead));
          end
        end
        if (lt_records[r].span >= 0 &&
            lt_records[r].dead[b] > longint'(lt_records[r].span / 4) + env.mcfg.pileup_len + 1) begin
          env.fail($sformatf("%s: block %0d dead %0d above span / 4 + PILEUP_LEN", name, b,
                             lt_records[r].dead[b]));
        end
        if (lt_records[r].dead[b] > 0) cg_lt.sample(LT_COVER_DEAD);
      end
      $display("%s: open %0b stop %0b span %0d, %0d pair words, %0d singles, dead %0p", name,
               lt_records[r].open, lt_records[r].stop, lt_records[r].span,
               lt_records[r].pair_words, lt_records[r].singles, lt_records[r].dead);
      if (lt_records[r].open) cg_lt.sample(LT_COVER_OPENED);
      if (lt_records[r].stop) cg_lt.sample(LT_COVER_DRAIN_END);
      else cg_lt.sample(LT_COVER_BEAT_END);
      if (lt_records[r].pair_words > 0) cg_lt.sample(LT_COVER_PAIR_WORDS);
    endfunction

    // records in the order expected
    function void lt_compare();
      int r;
      r = 0;
      foreach (lt_expected[k]) begin
        if (r < lt_records.size() && lt_records[r].start == lt_expected[k].start) begin
          lt_compare_record(r, lt_expected[k]);
          r++;
        end else begin
          env.fail($sformatf("%s frame 0x%011h: record missing, next seen %s", lt_expected[k].label,
                             lt_expected[k].start,
                             (r < lt_records.size()) ? $sformatf("0x%011h", lt_records[r].start) : "none"));
        end
      end
      for (; r < lt_records.size(); r++) begin
        lt_fail(r, "record not expected");
      end
    endfunction

    // Live words against the expectation, the live-time counters and the identity of
    // section 11. A test that leaves singles outside every record passes dropped.
    // LT_DROP is left unchecked when dropped is negative.
    task lt_check(int dropped = 0, bit identity = 1);
      longint singles;
      longint outcomes;
      longint frames;
      env.read_counters();
      lt_scan();
      lt_compare();
      singles = 0;
      frames  = 0;
      foreach (lt_records[r]) begin
        singles += lt_records[r].singles;
        if (lt_records[r].closed) frames++;
      end
      env.check_counter(CNT_LT_FRAMES, int'(frames), "LT_FRAMES");
      env.check_counter(CNT_LT_SATURATED, 0, "LT_SATURATED");
      env.check_counter(CNT_LM_DROP_LIVE, 0, "LM_DROP_LIVE");
      if (dropped >= 0) env.check_counter(CNT_LT_DROP, dropped, "LT_DROP");
      if (env.counters[CNT_LM_WORDS] != 32'(env.lm.words.size())) begin
        env.fail($sformatf("LM_WORDS reads %0d, %0d words left the port", env.counters[CNT_LM_WORDS],
                           env.lm.words.size()));
      end
      outcomes = longint'(env.counters[CNT_P_PAIRS]) + longint'(env.counters[CNT_P_ELSEWHERE]) +
                 longint'(env.counters[CNT_P_MULT_LOCAL]) +
                 longint'(env.counters[CNT_P_UNPAIRED_LOCAL]) +
                 longint'(env.counters[CNT_P_OVF_LOCAL]);
      $display("live time: %0d records, %0d singles counted, LT_DROP %0d, local outcomes %0d",
               lt_records.size(), singles, env.counters[CNT_LT_DROP], outcomes);
      if (identity && singles + longint'(env.counters[CNT_LT_DROP]) != outcomes) begin
        env.fail($sformatf("live-time identity: %0d counted + LT_DROP %0d, local outcomes %0d",
                           singles, env.counters[CNT_LT_DROP], outcomes));
      end
    endtask

    // ---- helpers of the tests ---------------------------------------------------------------

    bit lt_halt;

    // A load needs STATUS.IDLE. Pulses, hits and partners still planned belong to the old
    // time base and would fire again once the new one reaches their times.
    task lt_preset(longint unsigned value);
      lt_idle();
      foreach (env.scanner.pulses[b]) env.scanner.pulses[b].delete();
      env.scanner.tdc_q.delete();
      foreach (env.scanner.remote_q[i]) env.scanner.remote_q[i].delete();
      preset_time(value & COARSE_MASK);
      foreach (env.imp[i]) env.imp[i].sent_any = 0;
    endtask

    // every live word is checked once the last sweep is through, against the model and
    // against the records the test expects
    task lt_finish(int dropped = 0, bit identity = 1);
      lt_idle();
      env.check_all();
      env.check_live();
      lt_check(dropped, identity);
    endtask

    // ---- restart in a frame of the same parity ------------------------------------------

    // Stop in frame k, load the time base in the pause and start again in frame k + 2.
    // Frame k ends at the drain and is swept at once, before STATUS.IDLE sets, and none
    // of its counts show in frame k + 2.
    task test_lt_restart_same_parity();
      localparam longint unsigned FIRST = 5 * LT_SHORT;
      longint unsigned idle_now;
      longint unsigned rise;
      lt_bring_up();
      lt_preset(FIRST + 2000);
      lt_run(1);
      rise = lt_rise;
      lt_traffic(LT_SHORT / 2, 600);
      lt_stop();
      lt_expect("first run", FIRST, 1, 1, longint'(lt_fall - rise), FIRST, FIRST + LT_SHORT);

      lt_wait_idle(2 * LT_SHORT, idle_now);
      if (coarse_diff(idle_now, FIRST + LT_SHORT) >= 0) begin
        env.fail($sformatf("STATUS.IDLE set at 0x%011h, after the stopped frame 0x%011h had passed",
                           idle_now, FIRST));
      end
      lt_scan();
      if (lt_records.size() != 1 || !lt_records[0].closed) begin
        env.fail($sformatf("%0d records before STATUS.IDLE set, expected the first run's frame",
                           lt_records.size()));
      end else if (coarse_diff(lt_records[0].trailer_now, idle_now) > 0) begin
        env.fail("the stopped frame's trailer left after STATUS.IDLE was read set");
      end

      lt_preset(FIRST + 2 * LT_SHORT + 3000);
      lt_run(1);
      rise = lt_rise;
      lt_traffic(LT_SHORT / 4, 600);
      lt_stop();
      lt_expect("restart", FIRST + 2 * LT_SHORT, 1, 1, longint'(lt_fall - rise), FIRST + 2 * LT_SHORT,
                FIRST + 3 * LT_SHORT);
      lt_finish();
      if (env.errors == 0) cg_lt.sample(LT_COVER_PARITY);
    endtask

    // ---- latency limits -----------------------------------------------------------------------

    // SORT_LATENCY and STALE_LIMIT at their largest, so the merged stream trails now by up
    // to 131,070 periods. The local rate stays low enough that the sorter never fills.
    task test_lt_latency_limits();
      localparam int              LIMIT = 65535;
      localparam longint unsigned FIRST = 4 * LT_SHORT;
      longint unsigned rise;
      knobs.wm_cadence = 3000;
      lt_bring_up();
      env.reg_write(REG_SORT_LATENCY, LIMIT);
      env.reg_write(REG_STALE_LIMIT, LIMIT);
      lt_preset(FIRST - 20000);
      lt_run(1);
      rise = lt_rise;
      lt_traffic(3 * LT_SHORT + 40000, 6000);
      repeat (LIMIT) @(posedge vif.clk);
      lt_stop();

      lt_expect("opening", FIRST - LT_SHORT, 1, 0, longint'(FIRST - rise), FIRST - LT_SHORT, FIRST);
      for (int k = 0; k < 3; k++) begin
        lt_expect("whole", FIRST + k * LT_SHORT, 0, 0, LT_SHORT, FIRST + k * LT_SHORT,
                  FIRST + (k + 1) * LT_SHORT);
      end
      lt_expect("stop", FIRST + 3 * LT_SHORT, 0, 1, longint'(lt_fall - (FIRST + 3 * LT_SHORT)),
                FIRST + 3 * LT_SHORT, FIRST + 4 * LT_SHORT);
      lt_finish();
      if (env.errors == 0) cg_lt.sample(LT_COVER_LONG_TRAIL);
    endtask

    // ---- LT_LOG2 and LT_EN written while running --------------------------------------------

    // Writes of LT_EN and LT_LOG2 with RUN set act only at the next RUN rise that opens a
    // measurement.
    task test_lt_log2_write();
      localparam int              LOG2_LONG = 19;
      localparam longint unsigned LONG      = 64'd1 << LOG2_LONG;
      localparam longint unsigned EDGE      = 3 * LONG;
      bit [31:0] status;
      longint unsigned rise;
      int live_words;

      // LT_EN set while running opens nothing
      lt_bring_up();
      lt_enable = 0;
      lt_run(1);
      lt_traffic(5000, 600);
      lt_enable = 1;
      lt_run(1);
      env.reg_write(REG_LT_LOG2, LOG2_LONG);
      lt_traffic(20000, 600);
      env.apb.read(REG_STATUS, status);
      if (!status[STATUS_UNIT_IDLE + U_LIVE]) begin
        env.fail($sformatf("STATUS 0x%08h: brg_live busy after LT_EN was set with RUN set", status));
      end
      lt_stop();
      lt_idle();
      lt_scan();
      if (lt_records.size() != 0) env.fail("live words since a run that LT_EN was set in");
      env.read_counters();
      env.check_counter(CNT_LT_DROP, 0, "LT_DROP");

      // the next rise takes LT_LOG2 = 19, and the writes that follow wait again
      lt_preset(EDGE - 300000);
      lt_run(1);
      rise = lt_rise;
      env.reg_write(REG_LT_LOG2, LT_LOG2_SHORT);
      lt_enable = 0;
      lt_run(1);
      lt_traffic(300000 + 20000 - LT_QUIET, 900);
      lt_stop();
      lt_expect("long opening", EDGE - LONG, 1, 0, longint'(EDGE - rise), EDGE - LONG, EDGE,
                LOG2_LONG);
      lt_expect("long stop", EDGE, 0, 1, longint'(lt_fall - EDGE), EDGE, lt_fall, LOG2_LONG);
      lt_idle(2 * LONG);

      // LT_EN now clear: the next run measures nothing
      lt_scan();
      live_words = lt_records.size();
      lt_run(1);
      lt_traffic(20000, 600);
      lt_stop();
      lt_finish(0, 0);
      if (lt_records.size() != live_words) env.fail("a record since a run with LT_EN clear");
      if (env.errors == 0) cg_lt.sample(LT_COVER_DEFERRED);
    endtask

    // ---- reset while a sweep runs ----------------------------------------------------------

    // Reset in the sweep of a frame with counts in blocks 0 to 3 of both parities, then
    // frames with singles in blocks 4 to 7 only, so that any count of the old run shows.
    // The first clock after reset carries a STATUS read.
    task test_lt_reset_mid_sweep();
      localparam longint unsigned EDGE       = 3 * LT_SHORT;
      localparam int              PAIRS_SEEN = 20;
      localparam longint unsigned AFTER      = 2 * LT_SHORT;
      bit [31:0] value;
      bit [31:0] irq_status;
      longint unsigned rise;
      int pair_words;
      int taken;
      longint ram_clocks;

      lt_bring_up();
      lt_preset(EDGE - 40000);
      lt_run(1);
      lt_halt = 0;
      fork
        lt_traffic(60000, 250, 8'h0f);
      join_none

      // wait for the sweep of the frame before EDGE to be under way at the port
      pair_words = 0;
      taken = env.lm.live_words.size();
      while (pair_words < PAIRS_SEEN && coarse_diff(vif.now, EDGE + 30000) < 0) begin
        @(posedge vif.clk);
        for (; taken < env.lm.live_words.size(); taken++) begin
          if (env.lm.live_words[taken][61:58] == TAG_PAIR) pair_words++;
        end
      end
      if (pair_words < PAIRS_SEEN) env.fail("no sweep under way after the frame end");
      $display("reset after %0d pair words of the sweep, now 0x%011h", pair_words, vif.now);
      lt_halt = 1;
      hold_reset();
      foreach (env.scanner.pulses[b]) env.scanner.pulses[b].delete();
      env.scanner.tdc_q.delete();
      env.scanner.remote_q[0].delete();
      env.ctrl_extra = '0;
      env.model.check_registers_written(0);

      // STATUS in the first clock, then a time load and a table read during the pass
      @(negedge vif.clk);
      vif.rst_n   = 1'b1;
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.pstrb   = 4'h0;
      vif.paddr   = REG_STATUS;
      vif.now_offset  = -longint'(vif.cycle);
      env.reset_cycle = vif.cycle - 1;
      ram_clocks      = vif.live_ram_clocks;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (vif.pready !== 1'b1);
      if (vif.pslverr !== 1'b0 || vif.prdata !== STATUS_CLEARING) begin
        env.fail($sformatf("STATUS in the first clock after reset: 0x%08h, PSLVERR %b, expected 0x%08h",
                           vif.prdata, vif.pslverr, STATUS_CLEARING));
      end
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      cg_lt.sample(LT_COVER_RESET);
      env.apb.write(REG_TIME_PRESET_L, 32'h0100_0000);
      env.apb.write(REG_CMD, 32'(1) << CMD_TIME_LOAD);
      env.apb.read(REG_TBL_DATA, value, 1);
      env.apb.read(REG_IRQ_STATUS, irq_status);
      if (!irq_status[IRQ_TIME_IGNORED]) env.fail("time load during the clearing pass not refused");
      env.wait_clearing_pass();
      ram_clocks = vif.live_ram_clocks - ram_clocks;
      if (ram_clocks != LT_WORDS) begin
        env.fail($sformatf("count RAM enabled in %0d clocks of the clearing pass, expected %0d",
                           ram_clocks, LT_WORDS));
      end
      env.check_time();
      env.apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_TIME_IGNORED);
      lt_halt = 0;

      // frames after reset, blocks 4 to 7 only
      env.configure();
      env.reg_write(REG_LT_LOG2, LT_LOG2_SHORT);
      lt_preset(AFTER - 30000);
      lt_run(1);
      rise = lt_rise;
      lt_traffic(30000 + LT_SHORT - 20000 - LT_QUIET, 600, 8'hf0);
      lt_stop();
      lt_expect("after reset", AFTER - LT_SHORT, 1, 0, longint'(AFTER - rise), AFTER - LT_SHORT, AFTER);
      lt_expect("after reset, stop", AFTER, 0, 1, longint'(lt_fall - AFTER), AFTER, AFTER + LT_SHORT);
      lt_finish();
    endtask

    // ---- idle run ---------------------------------------------------------------------------

    // RUN and LT_EN set with lane noise alone and watermarks alone on eight imports: every
    // frame gives its ten words, all counts zero.
    task test_lt_idle();
      localparam longint unsigned FIRST = 2 * LT_SHORT;
      longint unsigned rise;
      longint ram_clocks;
      int others;
      knobs.wm_cadence = int'(CLOCKS_PER_US);
      lt_bring_up(LT_LOG2_SHORT, 8);
      env.reg_write(REG_CG_CTRL, 32'(1) << CG_ENABLE);
      lt_preset(FIRST - 10000);
      ram_clocks = vif.live_ram_clocks;
      lt_run(1);
      rise = lt_rise;

      // the gate stays shut from well after each boundary to just before the next
      for (int k = 0; k < 3; k++) begin
        longint unsigned quiet_from;
        longint unsigned quiet_to;
        longint gate;
        quiet_from = FIRST + k * LT_SHORT + LT_GATE_SETTLE;
        quiet_to   = FIRST + (k + 1) * LT_SHORT - ((k == 2) ? 20000 : LT_SWEEP_LAG);
        lt_wait_until(quiet_from);
        gate = vif.live_gate_clocks;
        lt_wait_until(quiet_to);
        gate = vif.live_gate_clocks - gate;
        $display("idle: brg_live gate enable high in %0d clocks from 0x%011h to 0x%011h", gate,
                 quiet_from, quiet_to);
        if (gate != 0) begin
          env.fail($sformatf("idle: brg_live gate enable high in %0d clocks between frame ends",
                             gate));
        end
      end
      lt_run(0);
      lt_expect("idle opening", FIRST - LT_SHORT, 1, 0, longint'(FIRST - rise), FIRST - LT_SHORT, FIRST);
      for (int k = 0; k < 2; k++) begin
        lt_expect("idle", FIRST + k * LT_SHORT, 0, 0, LT_SHORT, FIRST + k * LT_SHORT,
                  FIRST + (k + 1) * LT_SHORT);
      end
      lt_expect("idle stop", FIRST + 2 * LT_SHORT, 0, 1, longint'(lt_fall - (FIRST + 2 * LT_SHORT)),
                FIRST + 2 * LT_SHORT, FIRST + 3 * LT_SHORT);
      lt_finish();
      ram_clocks = vif.live_ram_clocks - ram_clocks;
      $display("idle: count RAM enabled in %0d clocks, brg_live gate in %0d clocks of the test",
               ram_clocks, vif.live_gate_clocks);
      if (ram_clocks != 0) env.fail($sformatf("idle: count RAM enabled in %0d clocks", ram_clocks));

      others = env.lm.words.size() - env.lm.live_words.size() - format_words();
      if (env.lm.live_words.size() != lt_records.size() * (2 + NUM_BLOCKS)) begin
        env.fail($sformatf("idle: %0d live words in %0d records", env.lm.live_words.size(),
                           lt_records.size()));
      end
      foreach (lt_records[r]) begin
        if (lt_records[r].pair_words != 0) env.fail($sformatf("idle: record %0d has pair words", r));
        foreach (lt_records[r].dead[b]) begin
          if (lt_records[r].dead[b] != 0) env.fail($sformatf("idle: record %0d, block %0d dead", r, b));
        end
      end
      if (others != 0) env.fail($sformatf("idle: %0d list-mode words besides the frame records", others));
      if (env.counters[CNT_TRIGGERS] != 0 || env.counters[CNT_TAIL_TRIGGERS] != 0) begin
        env.fail("idle: triggers on lane noise");
      end
      foreach (env.imp[i]) if (env.imp[i].singles != 0) env.fail($sformatf("idle: import %0d sent singles", i));
    endtask

    // ---- RUN edges --------------------------------------------------------------------------

    // RUN falls just before a boundary, rises early in the next frame, falls in its middle
    // and rises again before the stream has drained, then falls just after the next
    // boundary, which the stream never reaches. The drain ends that frame and the next,
    // which gets the short stretch after the boundary. A last run in a frame of the same
    // parity shows that nothing of that stretch is left behind.
    task test_lt_run_edges();
      localparam longint unsigned FRAME = 4 * LT_SHORT;
      localparam longint unsigned NEXT  = FRAME + LT_SHORT;
      localparam longint unsigned LATER = FRAME + 3 * LT_SHORT;
      longint unsigned rise;
      longint unsigned fall;
      longint span;
      bit [31:0] status;

      // The merge must not pass the import's frontier during the short pause, or the
      // import's first beats after it are older than the merge output (case C4), so the
      // sorter latency is set above the link delay.
      lt_bring_up();
      env.reg_write(REG_SORT_LATENCY, 2048);
      lt_preset(FRAME - 40000);
      lt_run(1);
      rise = lt_rise;
      lt_traffic(40000 - 200 - LT_QUIET - 2000, 600);
      lt_wait_until(FRAME - 203);
      lt_run(0);
      lt_expect("before the boundary", FRAME - LT_SHORT, 1, 1, longint'(lt_fall - rise),
                FRAME - LT_SHORT, FRAME);
      lt_idle();

      // early in the frame, then a fall in its middle with a single held in the sorter
      lt_wait_until(FRAME + 3000);
      lt_run(1);
      rise = lt_rise;
      lt_traffic(LT_SHORT / 2 - 3000 - LT_QUIET, 600);
      photon(5, 77, 511.0, FRAME + LT_SHORT / 2 - 400, 0);
      lt_wait_until(FRAME + LT_SHORT / 2 - 3);
      lt_run(0);
      fall = lt_fall;
      repeat (300) @(posedge vif.clk);
      env.apb.read(REG_STATUS, status);
      if (status[STATUS_UNIT_IDLE + U_LIVE]) begin
        env.fail($sformatf("STATUS 0x%08h: brg_live idle before the stream drained", status));
      end
      lt_run(1);
      cg_lt.sample(LT_COVER_CONTINUED);
      span = longint'(fall - rise) + longint'(NEXT - lt_rise);

      // just after the next boundary, with the stream still short of it
      lt_traffic(LT_SHORT / 2 - 300 - LT_QUIET - 3000, 600);
      lt_wait_until(NEXT + 297);
      lt_run(0);
      cg_lt.sample(LT_COVER_AFTER_EDGE);
      lt_expect("continued", FRAME, 1, 0, span, FRAME, NEXT);
      lt_expect("after the boundary", NEXT, 0, 1, longint'(lt_fall - NEXT), NEXT, NEXT + LT_SHORT);
      lt_idle(3 * LT_SHORT);

      // a run in a later frame of the same parity
      lt_preset(LATER + 1000);
      lt_run(1);
      rise = lt_rise;
      lt_traffic(LT_SHORT - 1000 - 3000 - LT_QUIET, 600);
      lt_wait_until(LATER + LT_SHORT - 3000);
      lt_run(0);
      lt_expect("later", LATER, 1, 1, longint'(lt_fall - rise), LATER, LATER + LT_SHORT);
      lt_finish();
    endtask

    // ---- retriggering block ------------------------------------------------------------------

    // Block 3 triggers every 24 strobes through a whole frame, always within PILEUP_LEN of
    // the trigger before, so every strobe of the frame is dead. Under reject-both the
    // look-back adds nothing, since every trigger but the first is close. The test's own
    // dead strobes follow keep-first, so reject-both leaves them to the model.
    task test_lt_retrigger(bit reject_both);
      localparam longint unsigned FRAME  = 3 * LT_SHORT;
      localparam int              PERIOD = 96;
      longint unsigned rise;
      longint unsigned t;
      int r;
      lt_bring_up();
      if (reject_both) begin
        knobs.reject_both = 1;
        lt_dead_exact     = 0;
      end
      lt_preset(FRAME - 30000);
      lt_run(1);
      rise = lt_rise;
      fork
        begin
          t = vif.now + 400;
          while (coarse_diff(t, FRAME + LT_SHORT + 2000) < 0) begin
            while (coarse_diff(t, vif.now + 400) < 0) begin
              photon(3, $urandom_range(0, 255), 511.0, t, $urandom_range(0, 4095));
              t += PERIOD;
            end
            repeat (32) @(posedge vif.clk);
          end
        end
        lt_traffic(30000 + LT_SHORT + 4000, 3000, 8'hf7);
      join
      lt_stop();
      lt_expect("opening", FRAME - LT_SHORT, 1, 0, longint'(FRAME - rise), FRAME - LT_SHORT, FRAME);
      lt_expect("retriggered", FRAME, 0, 0, LT_SHORT, FRAME, FRAME + LT_SHORT);
      lt_expect("stop", FRAME + LT_SHORT, 0, 1, longint'(lt_fall - (FRAME + LT_SHORT)),
                FRAME + LT_SHORT, FRAME + 2 * LT_SHORT);
      lt_finish();

      r = -1;
      foreach (lt_records[i]) if (lt_records[i].start == FRAME) r = i;
      if (r < 0) return;
      $display("retrigger: block 3 dead %0d strobes, span %0d", lt_records[r].dead[3], lt_records[r].span);
      if (lt_records[r].dead[3] + 1 < longint'(lt_records[r].span / 4) ||
          lt_records[r].dead[3] > longint'(lt_records[r].span / 4) + 1) begin
        env.fail($sformatf("retrigger: block 3 dead %0d, span / 4 is %0d", lt_records[r].dead[3],
                           lt_records[r].span / 4));
      end
    endtask

    // ---- frame boundary on the time-base wrap ------------------------------------------------

    // The last frame below 2^44 ends at the wrap and frame 0 follows, with photons in the
    // periods on either side of it.
    task test_lt_coarse_wrap();
      localparam longint unsigned LAST = (64'd1 << COARSE_W) - LT_SHORT;
      longint unsigned rise;
      lt_bring_up();
      lt_preset(-64'sd30000);
      lt_run(1);
      rise = lt_rise;
      for (int k = -3; k <= 2; k++) begin
        photon(k + 3, 40 + k + 3, 511.0, longint'(k) & COARSE_MASK, (k == -1) ? 4095 : 2048);
        remote(0, (longint'(k) + 1) & COARSE_MASK, 100, 505.0);
      end
      lt_traffic(30000 + LT_SHORT - 16000 - LT_QUIET, 900);
      lt_stop();
      lt_expect("last below the wrap", LAST, 1, 0, longint'(-longint'(rise) & COARSE_MASK), LAST, 0);
      lt_expect("frame 0", 0, 0, 1, longint'(lt_fall), 0, LT_SHORT);
      lt_finish();
      if (lt_records.size() == 2 && lt_records[0].start == LAST && lt_records[1].start == 0) begin
        cg_lt.sample(LT_COVER_WRAP);
      end
    endtask

    // ---- scatter recovery --------------------------------------------------------------------

    // A recovered single counts once, at the crystal of its larger deposit, and its
    // partner's crystal gets nothing.
    task test_lt_ics();
      localparam longint unsigned EDGE    = 3 * LT_SHORT;
      localparam int              SCATTER = 8;
      localparam int              SPACING = 1500;
      longint unsigned rise;
      longint unsigned t;
      int larger[$];
      int smaller[$];
      int block;
      recovery_knobs(1);
      lt_bring_up();
      lt_preset(EDGE - 50000);
      lt_run(1);
      rise = lt_rise;
      t = vif.now + 600;
      for (int i = 0; i < SCATTER; i++) begin
        block = i % (NUM_BLOCKS - 1);
        if (i % 2 == 0) begin
          env.place_scatter(block, 16 * i + 5, 5000, block + 1, 16 * i + 9, 3000, t);
          larger.push_back(block * 256 + 16 * i + 5);
          smaller.push_back((block + 1) * 256 + 16 * i + 9);
        end else begin
          env.place_scatter(block, 16 * i + 5, 2500, block + 1, 16 * i + 9, 4500, t);
          larger.push_back((block + 1) * 256 + 16 * i + 9);
          smaller.push_back(block * 256 + 16 * i + 5);
        end
        remote(0, t + 1, 300, 511.0);
        photon((block + 4) % NUM_BLOCKS, 200 + i, 511.0, t + SPACING / 2, 1000);
        t += SPACING;
      end
      lt_wait_until(t + 2000);
      lt_stop();
      lt_expect("recovery", EDGE - LT_SHORT, 1, 1, longint'(lt_fall - rise), EDGE - LT_SHORT, EDGE);
      lt_finish();

      env.check_counter(CNT_ICS_RECOVERED, SCATTER, "ICS_RECOVERED");
      foreach (lt_records[r]) begin
        foreach (larger[i]) begin
          if (!lt_counts.exists(longint'(r) * LT_WORDS + larger[i])) begin
            env.fail($sformatf("recovered single %0d not counted at crystal %0d", i, larger[i]));
          end
          if (lt_counts.exists(longint'(r) * LT_WORDS + smaller[i])) begin
            env.fail($sformatf("recovered single %0d counted at its smaller deposit's crystal %0d", i,
                               smaller[i]));
          end
        end
      end
      if (env.errors == 0) cg_lt.sample(LT_COVER_RECOVERED);
    endtask
    // ---- RUN rise while brg_live is busy ----------------------------------------------------

    // RUN rises while the sweep of a stopped frame with many pair words runs. The
    // measurement opens once the sweep is done, with the LT_LOG2 of the rise although
    // LT_LOG2 is written while it waits, and gives the stopped frame a second record.
    // The singles that arrive before the opening are in LT_DROP, which needs a short
    // link delay so that the merge passes them while the sweep still runs.
    task test_lt_rise_in_sweep();
      localparam longint unsigned FRAME      = 3 * LT_SHORT;
      localparam int              WAIT_BOUND = 8000;
      longint unsigned rise;
      longint unsigned fall;
      longint unsigned header_now;
      longint unsigned trailer_now;
      int seen;
      int r;

      knobs.link_delay = 300;
      lt_bring_up();
      lt_preset(FRAME + 1000);
      lt_run(1);
      rise = lt_rise;
      lt_traffic(LT_SHORT / 2, 100);
      lt_stop();
      fall = lt_fall;
      lt_expect("stopped", FRAME, 1, 1, longint'(fall - rise), FRAME, fall);

      // the rise follows the stopped frame's header at the port
      seen = env.lm.live_words.size();
      while (env.lm.live_words.size() == seen) @(posedge vif.clk);
      header_now = env.lm.live_nows[seen];
      lt_run(1);
      rise = lt_rise;
      env.reg_write(REG_LT_LOG2, LT_LOG2_SHORT + 1);
      lt_traffic(LT_SHORT / 2 - 20000, 100, 8'hff, 0);
      lt_wait_until(FRAME + LT_SHORT - 3000);
      lt_run(0);
      lt_expect("second record", FRAME, 1, 1, -1, rise, FRAME + LT_SHORT, LT_LOG2_SHORT, 1);
      lt_idle();
      env.check_all();
      env.check_live();
      lt_check(-1);

      r = -1;
      foreach (lt_records[i]) if (lt_records[i].start == FRAME) r = i;
      if (r < 1) return;
      trailer_now = lt_records[r-1].trailer_now;
      $display("second record: header of the stopped frame at 0x%011h, trailer at 0x%011h, RUN rose at 0x%011h, span %0d, LT_DROP %0d",
               header_now, trailer_now, rise, lt_records[r].span, env.counters[CNT_LT_DROP]);
      if (lt_records[r].span > longint'(lt_fall - rise) ||
          lt_records[r].span < longint'(lt_fall - rise) - WAIT_BOUND) begin
        env.fail($sformatf("second record: span %0d, RUN was set for %0d clocks", lt_records[r].span,
                           longint'(lt_fall - rise)));
      end
      if (env.counters[CNT_LT_DROP] == 0) env.fail("no single in LT_DROP while the measurement waited");
      if (env.errors == 0) cg_lt.sample(LT_COVER_WAITED);
    endtask

    // After reset, LT_LOG2 written in the first clock and RUN with LT_EN set during the
    // clearing pass: the measurement opens when the pass ends, 2,048 clocks after reset.
    task test_lt_run_in_clearing();
      localparam longint unsigned PASS_END = LT_WORDS;
      longint ram_clocks;

      // RUN rises in the clearing pass, when SECTOR_ID cannot be written, so the
      // test keeps the sector that reset gives.
      knobs.sector_id = 0;
      lt_bring_up();
      lt_run(1);
      lt_traffic(20000, 600);
      lt_stop();
      lt_idle();

      lt_halt = 1;
      hold_reset();
      foreach (env.scanner.pulses[b]) env.scanner.pulses[b].delete();
      env.scanner.tdc_q.delete();
      env.scanner.remote_q[0].delete();
      env.ctrl_extra = '0;
      env.model.check_registers_written(0);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      vif.now_offset  = -longint'(vif.cycle);
      env.reset_cycle = vif.cycle - 1;
      ram_clocks      = vif.live_ram_clocks;
      // The import is enabled ahead of RUN, or the merge would run ahead of it on the
      // local stream alone and drop its first beats (case C4).
      env.reg_write(REG_LT_LOG2, LT_LOG2_SHORT);
      env.reg_write(REG_IMPORT_CFG, (32'd1 << IMPORT_EN) | (32'd1 << IMPORT_OWNED) |
                                    (32'(env.scanner.sector_table[0]) << IMPORT_SECTOR_LSB));
      lt_run(1);
      if (coarse_diff(lt_rise, PASS_END) >= 0) env.fail("RUN written after the clearing pass");
      lt_halt = 0;

      // the pass runs on while RUN is set
      lt_wait_until(PASS_END + 200);
      if (vif.live_ram_clocks - ram_clocks != LT_WORDS) begin
        env.fail($sformatf("count RAM enabled in %0d clocks after reset, expected %0d",
                           vif.live_ram_clocks - ram_clocks, LT_WORDS));
      end
      env.configure(0);
      lt_run(1);
      lt_traffic(LT_SHORT - 20000 - PASS_END - LT_QUIET, 600);
      lt_stop();
      lt_expect("opened after the pass", 0, 1, 1, longint'(lt_fall - PASS_END), 0, LT_SHORT);
      lt_finish();
      if (env.errors == 0) cg_lt.sample(LT_COVER_CLEARING);
    endtask

    // RUN rises while the stopped frame's sweep runs and falls again before it is done:
    // the waiting measurement is given up, its singles are in LT_DROP, and a later rise
    // opens a measurement of its own in the next frame.
    task test_lt_fall_while_waiting();
      localparam longint unsigned FRAME = 3 * LT_SHORT;
      localparam longint unsigned NEXT  = FRAME + LT_SHORT;
      longint unsigned rise;
      int seen;
      longint unsigned waited_rise;
      longint unsigned waited_fall;
      int dropped;
      int counts[int];

      knobs.link_delay = 300;
      lt_bring_up();
      lt_preset(FRAME + 1000);
      lt_run(1);
      rise = lt_rise;
      lt_traffic(LT_SHORT / 2, 100);
      lt_stop();
      lt_expect("stopped", FRAME, 1, 1, longint'(lt_fall - rise), FRAME, lt_fall);

      // A few singles without partners, all through the merge before the fall and the
      // fall before the sweep ends, so that each single is in LT_DROP.
      seen = env.lm.live_words.size();
      while (env.lm.live_words.size() == seen) @(posedge vif.clk);
      lt_run(1);
      waited_rise = lt_rise;
      lt_traffic(400, 50, 8'hff, 0);
      lt_wait_until(waited_rise + 2500);
      lt_run(0);
      waited_fall = lt_fall;
      lt_idle();

      lt_wait_until(NEXT + 20000);
      lt_run(1);
      rise = lt_rise;
      lt_traffic(LT_SHORT - 20000 - 3000 - LT_QUIET, 600);
      lt_wait_until(NEXT + LT_SHORT - 3000);
      lt_run(0);
      lt_expect("after the given-up wait", NEXT, 1, 1, longint'(lt_fall - rise), rise,
                NEXT + LT_SHORT);
      lt_idle();
      env.check_all();
      lt_model_counts(waited_rise, waited_fall, counts);
      dropped = 0;
      foreach (counts[c]) dropped += counts[c];
      env.check_live();
      lt_check(dropped);
      $display("given-up measurement: %0d singles in LT_DROP", dropped);
      if (lt_records.size() > 0 && coarse_diff(lt_records[0].trailer_now, waited_fall) <= 0) begin
        env.fail("stimulus: the stopped frame's sweep had ended before RUN fell again");
      end
      if (dropped == 0) env.fail("stimulus: no single while the measurement waited");
    endtask

    // =============================================================================
    // Live time, load tests
    // =============================================================================
    localparam int              LT_LOAD_LOG2  = 18;
    localparam longint unsigned LT_F          = longint'(1) << LT_LOAD_LOG2;
    localparam longint unsigned LT_BOUNDARY   = 7 * LT_F;

    // Poisson allowance: three standard deviations of the union of dead windows plus
    // 10% for what the Poisson figure leaves out (tail triggers, the trigger's own
    // strobe, the first window after RUN)
    localparam real             LT_RELATIVE   = 0.10;

    // block rate factors of even and odd frames, 200 to 800 k/s, 4 M/s in all
    localparam block_rates_t LT_RATES_LOW_FIRST  = '{0.4, 0.6, 0.8, 1.0, 1.0, 1.2, 1.4, 1.6};
    localparam block_rates_t LT_RATES_HIGH_FIRST = '{1.6, 1.4, 1.2, 1.0, 1.0, 0.8, 0.6, 0.4};

    // slow consumer: about 14 M words/s against about 4.3 M prompt and delayed words/s
    localparam int              LT_SLOW_READY = 4;
    localparam int              LT_HALF_FULL  = 28;
    localparam int              LT_FILL_STEP  = 256;

    // RUN fall to the last trailer: the drain, one sweep of 4,100 clocks and margin
    localparam longint          LT_STOP_SWEEP = 20000;

    // deadline: clocks from the deadline to the consumer's return
    localparam int              LT_RESUME     = 400;

    localparam int LT_COVER_KEEP_FIRST  = 0;
    localparam int LT_COVER_REJECT_BOTH = 1;
    localparam int LT_COVER_RATE_CHANGE = 2;
    localparam int LT_COVER_HALF_FULL   = 3;
    localparam int LT_COVER_DEADLINE    = 4;
    localparam int LT_COVER_CLEAN       = 5;

    covergroup cg_lt_load with function sample(int kind);
      cp_case : coverpoint kind {
        bins keep_first   = {LT_COVER_KEEP_FIRST};
        bins reject_both  = {LT_COVER_REJECT_BOTH};
        bins rate_change  = {LT_COVER_RATE_CHANGE};
        bins half_full    = {LT_COVER_HALF_FULL};
        bins deadline     = {LT_COVER_DEADLINE};
        bins parity_clean = {LT_COVER_CLEAN};
      }
    endgroup

    // rated load of rated_run, with LT_LOG2 written and LT_EN left for the RUN write
    task lt_rated_setup(bit reject_both);
      imports(8, 8'hff);
      knobs.local_rate_khz  = 4000;
      knobs.import_rate_khz = 3600;
      knobs.pileup_percent  = 2;
      knobs.wm_cadence      = 300;
      knobs.reject_both     = reject_both;
      knobs.lt_enable       = 0;
      knobs.lt_log2         = LT_LOAD_LOG2;
      env.bring_up();
      env.reg_write(REG_LT_LOG2, LT_LOAD_LOG2);
    endtask

    task lt_wait_now(longint unsigned target);
      while (coarse_diff(vif.now, target) < 0) @(posedge vif.clk);
    endtask

    // words in the output FIFO: LM_WORDS less the words that left the port
    task lt_fifo_fill(output int fill);
      bit [31:0] written;
      env.apb.read_counter(CNT_LM_WORDS, written);
      fill = int'(written) - env.lm.words.size();
    endtask

    // FIFO fill sampled on a fixed grid of now, so that two runs keep one timeline
    task lt_sample_fill(longint unsigned stop_at, inout int peak, inout int high, inout int samples);
      longint unsigned next;
      int fill;
      next = vif.now;
      while (coarse_diff(next, stop_at) < 0) begin
        lt_wait_now(next);
        lt_fifo_fill(fill);
        if (fill > peak) peak = fill;
        if (fill >= LT_HALF_FULL) high++;
        samples++;
        next += LT_FILL_STEP;
      end
    endtask

    task lt_rated_checks(string label);
      $display("%s: late %0d, queue overflow %0d, stale %0d, local overflow %0d", label,
               env.counters[CNT_SORT_LATE], env.counters[CNT_QUEUE_OVF],
               env.counters[CNT_STALE], env.counters[CNT_LOCAL_OVF]);
      if (env.counters[CNT_SORT_LATE] != 0) env.fail("late singles at rated load");
      if (env.counters[CNT_QUEUE_OVF] + env.counters[CNT_STALE] +
          env.counters[CNT_LOCAL_OVF] != 0) begin
        env.fail("losses beyond counted pile-up rejects at rated load");
      end
    endtask

    // Dead fraction of each block and frame against the Poisson figure of the policy in
    // use. A trigger makes the next P - 1 strobes dead (keep-first), or also the P - 1
    // before it (reject-both), so the dead strobes are the sum over trigger gaps X of
    // min(X, c), c = P - 1 or 2(P - 1). With rate r per strobe, the mean of min(X, c)
    // is (1 - e^(-rc)) / r and its mean square 2 (1 - e^(-rc) (1 + rc)) / r^2.
    function void lt_poisson_check(string name, output int frames_checked);
      lt_frame_summary_t rows[$];
      bit reject_both;
      real c;
      env.lt_summary(rows);
      reject_both    = env.mcfg.reject_both;
      c              = real'(env.mcfg.pileup_len - 1) * (reject_both ? 2.0 : 1.0);
      frames_checked = 0;
      $display("%s: dead fraction per block against 1 - e^(-%s r tau), tau = %0d strobes, allowance 3 sigma + %.0f%%",
               name, reject_both ? "2" : "", env.mcfg.pileup_len - 1, 100.0 * LT_RELATIVE);
      foreach (rows[f]) begin
        real strobes;
        if (!rows[f].complete || rows[f].span < 4 * longint'(c) * 8) continue;
        strobes = real'(rows[f].span) / 4.0;
        frames_checked++;
        for (int b = 0; b < NUM_BLOCKS; b++) begin
          real rate;
          real expected;
          real mean;
          real square;
          real sigma;
          real allowed;
          real measured;
          rate     = real'(rows[f].triggers[b]) / strobes;
          measured = rows[f].dead_fraction[b];
          expected = reject_both ? rows[f].poisson_reject[b] : rows[f].poisson_keep[b];
          sigma    = 0.0;
          if (rate > 0.0) begin
            mean   = (1.0 - $exp(-rate * c)) / rate;
            square = 2.0 * (1.0 - $exp(-rate * c) * (1.0 + rate * c)) / (rate * rate);
            sigma  = $sqrt(real'(rows[f].triggers[b]) * (square - mean * mean)) / strobes;
          end
          allowed = 3.0 * sigma + LT_RELATIVE * expected;
          $display("%s: frame 0x%011h block %0d: %0d dead of %.0f strobes, %.4f; %0d triggers (%.0f k/s); Poisson %.4f +- %.4f",
                   name, rows[f].start, b, rows[f].dead[b], strobes, measured, rows[f].triggers[b],
                   rate * 90000.0, expected, allowed);
          if (measured > expected + allowed || measured < expected - allowed) begin
            env.fail($sformatf("%s: frame 0x%011h block %0d dead fraction %.4f, Poisson %.4f +- %.4f",
                               name, rows[f].start, b, measured, expected, allowed));
          end
        end
        cg_lt_load.sample(reject_both ? LT_COVER_REJECT_BOTH : LT_COVER_KEEP_FIRST);
      end
    endfunction

    // a block whose trigger count per strobe changed by a third between two frames
    function void lt_cover_rates();
      lt_frame_summary_t rows[$];
      env.lt_summary(rows);
      for (int f = 1; f < rows.size(); f++) begin
        if (rows[f].span == 0 || rows[f-1].span == 0) continue;
        for (int b = 0; b < NUM_BLOCKS; b++) begin
          real rate_before;
          real rate_after;
          rate_before = real'(rows[f-1].triggers[b]) / real'(rows[f-1].span);
          rate_after  = real'(rows[f].triggers[b]) / real'(rows[f].span);
          if (rate_after > 1.33 * rate_before || rate_before > 1.33 * rate_after) begin
            cg_lt_load.sample(LT_COVER_RATE_CHANGE);
            return;
          end
        end
      end
    endfunction

    // Frames of LT_LOG2 = 18 under rated load from lead_us before the boundary of frames
    // 6 and 7 to tail_us into the frame after the whole ones.
    task test_lt_rated(bit reject_both, int lead_us, int whole_frames, int tail_us);
      longint unsigned start;
      longint unsigned stop;
      int frames_checked;
      string label;
      label = reject_both ? "live time, reject-both" : "live time, keep-first";
      lt_rated_setup(reject_both);
      knobs.rate_frame_log2 = LT_LOAD_LOG2;
      env.scanner.rate_schedule.push_back(LT_RATES_LOW_FIRST);
      env.scanner.rate_schedule.push_back(LT_RATES_HIGH_FIRST);
      start = LT_BOUNDARY - longint'(lead_us) * CLOCKS_PER_US;
      stop  = LT_BOUNDARY + longint'(whole_frames) * LT_F + longint'(tail_us) * CLOCKS_PER_US;
      preset_time(start);
      knobs.lt_enable = 1;
      env.set_run(1);
      env.run_traffic(int'(stop - start));
      env.allow_losses = 1;
      env.drain_and_check();
      env.check_list_mode_totals();
      lt_rated_checks(label);
      if (!env.model.live.exact() || !env.model.sorter_known()) begin
        env.fail("live words of the run not predicted by the model");
      end
      if (env.counters[CNT_LT_SATURATED] != 0 || env.counters[CNT_LM_DROP_LIVE] != 0 ||
          !env.model.live.every_run_measured()) begin
        env.fail("the live-time identity does not apply to the run");
      end
      if (env.counters[CNT_LT_FRAMES] != 32'(whole_frames + 2)) begin
        env.fail($sformatf("LT_FRAMES reads %0d, %0d frames crossed", env.counters[CNT_LT_FRAMES],
                           whole_frames + 2));
      end
      lt_poisson_check(label, frames_checked);
      if (frames_checked != whole_frames + 2) begin
        env.fail($sformatf("%0d frames compared with the Poisson figure, %0d expected",
                           frames_checked, whole_frames + 2));
      end
      lt_cover_rates();
    endtask

    // Rated load from 30 us before the boundary of frames 6 and 7 to 30 us after it,
    // and the sweep of frame 7, which the drain ends, timed from the RUN fall.
    task test_lt_stop_sweep();
      lt_rated_setup(0);
      preset_time(LT_BOUNDARY - 30 * CLOCKS_PER_US);
      knobs.lt_enable = 1;
      env.set_run(1);
      env.run_traffic(int'(60 * CLOCKS_PER_US));
      env.allow_losses = 1;
      env.drain_and_check();
      env.check_list_mode_totals();
      lt_rated_checks("stop sweep");
      lt_report_sweeps();
      lt_check_stop_sweep("stop sweep");
    endtask

    // One run of the slow-consumer pair: rated load from lead_us before the boundary of
    // frames 6 and 7 to after_us past it, with the consumer slow from just before the
    // boundary and over the last sweep. At 4% a stall, when asked for, starts 10 us into
    // the first sweep. The crawl alternates 1% and 2% (about 5 M words/s against 4.3 M
    // prompt and delayed words/s) up to LT_RESUME clocks past the first sweep's deadline.
    task lt_slow_run(bit live, int stall_us, int lead_us, int after_us, bit crawl,
                     output int peak, output int high, output int samples);
      string seed_state;
      longint unsigned resume;
      peak    = 0;
      high    = 0;
      samples = 0;
      resume  = LT_BOUNDARY + LT_F - LT_DEADLINE_MARGIN + LT_RESUME;
      lt_rated_setup(0);
      env.lm_drops = 1;
      preset_time(LT_BOUNDARY - longint'(lead_us) * CLOCKS_PER_US);
      knobs.lt_enable = live;

      // The model opens a measurement as a new object, which takes a seed from this
      // thread, so the random state is kept across the RUN write.
      seed_state = std::process::self().get_randstate();
      env.set_run(1);
      std::process::self().set_randstate(seed_state);
      fork
        env.run_traffic(int'(longint'(lead_us + after_us) * CLOCKS_PER_US));
        begin
          lt_wait_now(LT_BOUNDARY - 5 * CLOCKS_PER_US);
          if (crawl) begin
            while (coarse_diff(vif.now, resume) < 0) begin
              env.lm.ready_percent = 1;
              lt_sample_fill(vif.now + 6 * CLOCKS_PER_US, peak, high, samples);
              env.lm.ready_percent = 2;
              lt_sample_fill(vif.now + 4 * CLOCKS_PER_US, peak, high, samples);
            end
          end else begin
            env.lm.ready_percent = LT_SLOW_READY;
            lt_sample_fill(LT_BOUNDARY + 10 * CLOCKS_PER_US, peak, high, samples);
            if (stall_us > 0) env.lm.ready_percent = 0;
            lt_sample_fill(LT_BOUNDARY + longint'(10 + stall_us) * CLOCKS_PER_US, peak, high, samples);
            env.lm.ready_percent = LT_SLOW_READY;
            lt_sample_fill(LT_BOUNDARY + 60 * CLOCKS_PER_US, peak, high, samples);
          end
          env.lm.ready_percent = 100;
        end
      join
      env.allow_losses = 1;
      repeat (DRAIN_CLOCKS) @(posedge vif.clk);
      env.check_all();
      env.lm.ready_percent = LT_SLOW_READY;
      env.set_run(0);
      env.wait_idle(100000);
      if (env.live_in_use()) env.check_live();
      env.lm.ready_percent = 100;
      repeat (2000) @(posedge vif.clk);
      env.check_list_mode_totals();
      lt_rated_checks(live ? "slow consumer, live time" : "slow consumer, no live time");
    endtask

    // The frame that the drain ended is swept at once, so with the consumer keeping up
    // its trailer leaves within the drain and one sweep of the RUN fall.
    function void lt_check_stop_sweep(string name);
      longint unsigned fall;
      longint          delay;
      int              last;
      if (env.model.live.measures.size() == 0) begin
        env.fail($sformatf("%s: no closed measurement", name));
        return;
      end
      fall = env.model.live.measures[env.model.live.measures.size() - 1].last_now;
      last = -1;
      foreach (env.lm.live_words[i]) begin
        if (env.lm.live_words[i][61:58] == TAG_FRAME && env.lm.live_words[i][LT_TRAILER_BIT]) last = i;
      end
      if (last < 0) begin
        env.fail($sformatf("%s: no trailer seen", name));
        return;
      end
      delay = coarse_diff(env.lm.live_nows[last], fall);
      $display("%s: trailer of the stopped frame left the port %0d clocks after the RUN fall", name, delay);
      if (delay > LT_STOP_SWEEP) begin
        env.fail($sformatf("%s: stopped frame swept %0d clocks after the RUN fall, more than %0d",
                           name, delay, LT_STOP_SWEEP));
      end
    endfunction

    // clocks in which each frame's header and trailer left the port
    function void lt_report_sweeps();
      bit [63:0] w;
      foreach (env.lm.live_words[i]) begin
        w = env.lm.live_words[i];
        if (w[63:62] != LM_TAG || w[61:58] != TAG_FRAME) continue;
        $display("live frame %0d (mod 4): %s left the port at 0x%011h", w[LT_FRAME_LSB+:LT_FRAME_W],
                 w[LT_TRAILER_BIT] ? "trailer" : "header", env.lm.live_nows[i]);
      end
    endfunction

    // drop tags written before and after a sweep deadline, with the words they carry
    function void lt_report_drop_tags(longint unsigned deadline);
      int     tags[2];
      longint carried[2];
      longint unsigned first;
      bit     late;
      tags    = '{0, 0};
      carried = '{0, 0};
      first   = 0;
      foreach (env.lm.words[i]) begin
        if (env.lm.words[i][63:62] != LM_TAG || env.lm.words[i][61:58] != TAG_DROP) continue;
        late = coarse_diff(env.lm.nows[i], deadline) >= 0;
        if (tags[0] + tags[1] == 0) first = env.lm.nows[i];
        tags[late]++;
        carried[late] += longint'(env.lm.words[i][31:0]);
      end
      $display("drop tags: %0d carrying %0d left the port before the deadline 0x%011h, %0d carrying %0d after it, first at 0x%011h",
               tags[0], carried[0], deadline, tags[1], carried[1], first);
    endfunction

    // The same stimulus twice, without and then with LT_EN: the random state of this
    // thread is restored and a new environment built before the second run, so every
    // stimulus thread starts from the same seed and both runs keep one timeline. The
    // ADC agent strobes on the clock count mod 4, and the traffic thread draws photons
    // and import singles in turn every 32 clocks, so the second run also starts at the
    // same clock count mod 32.
    task test_lt_slow_consumer(int stall_us, int lead_us = 100, int after_us = 60, bit crawl = 0);
      std::process     self;
      string           seed_state;
      int              phase;
      bit [63:0]       prompt_off[$];
      bit [63:0]       prompt_on[$];
      bit [31:0]       drops_off;
      bit [31:0]       delayed_off;
      int              pairs_off;
      int              errors_off;
      int              peak_off;
      int              high_off;
      int              peak_on;
      int              high_on;
      int              samples;
      lt_seen_t        groups[$];
      int              lost;
      int              marks;
      int              extra;

      @(posedge vif.clk);
      phase      = int'(vif.cycle % 32);
      self       = std::process::self();
      seed_state = self.get_randstate();
      env        = new(vif, knobs);
      lt_slow_run(0, stall_us, lead_us, after_us, crawl, peak_off, high_off, samples);
      foreach (env.lm.words[i]) if (env.lm.words[i][63:62] == LM_PROMPT) prompt_off.push_back(env.lm.words[i]);
      drops_off   = env.counters[CNT_LM_DROP_PROMPT];
      delayed_off = env.counters[CNT_LM_DROP_DELAYED];
      pairs_off   = env.model.prompt.pairs.size();
      errors_off  = env.errors + env.apb.errors_seen;
      if (env.lm.live_words.size() != 0 || env.counters[CNT_LT_FRAMES] != 0) begin
        env.fail("live words or frames without LT_EN");
        errors_off++;
      end
      disable fork;

      do @(posedge vif.clk); while (int'(vif.cycle % 32) != phase);
      self.set_randstate(seed_state);
      env = new(vif, knobs);
      lt_slow_run(1, stall_us, lead_us, after_us, crawl, peak_on, high_on, samples);
      env.errors += errors_off;
      foreach (env.lm.words[i]) if (env.lm.words[i][63:62] == LM_PROMPT) prompt_on.push_back(env.lm.words[i]);

      $display("slow consumer: LM_DROP_PROMPT %0d without live time, %0d with it; prompt words %0d and %0d",
               drops_off, env.counters[CNT_LM_DROP_PROMPT], prompt_off.size(), prompt_on.size());
      $display("slow consumer: LM_DROP_DELAYED %0d without live time, %0d with it; stall %0d us",
               delayed_off, env.counters[CNT_LM_DROP_DELAYED], stall_us);
      $display("slow consumer: output FIFO fill over the sweep, peak %0d and %0d of %0d samples at %0d or more without live time, peak %0d and %0d with it",
               peak_off, high_off, samples, LT_HALF_FULL, peak_on, high_on);
      lt_report_drop_tags(LT_BOUNDARY + LT_F - LT_DEADLINE_MARGIN);
      lt_report_sweeps();
      if (env.model.prompt.pairs.size() != pairs_off) begin
        env.fail($sformatf("the two runs diverged: %0d and %0d prompt pairs predicted", pairs_off,
                           env.model.prompt.pairs.size()));
      end
      // Live words take at most half of the output FIFO, so the other words lose nothing
      // to a sweep while by themselves they stay below half full. Beyond that, a stall
      // finds as few as 32 free entries, and up to 32 more of them can be dropped.
      extra = int'(env.counters[CNT_LM_DROP_PROMPT] + env.counters[CNT_LM_DROP_DELAYED]) -
              int'(drops_off + delayed_off);
      if (peak_off < LT_HALF_FULL) begin
        if (env.counters[CNT_LM_DROP_PROMPT] != drops_off || prompt_on != prompt_off) begin
          env.fail($sformatf("prompt words dropped for live words: LM_DROP_PROMPT %0d with live time, %0d without",
                             env.counters[CNT_LM_DROP_PROMPT], drops_off));
        end
      end else begin
        $display("slow consumer: other words reached %0d entries without live time, and %0d more of them were dropped with it",
                 peak_off, extra);
        if (stall_us > 0 && extra > 32) begin
          env.fail($sformatf("%0d more prompt and delayed words dropped in one stall with live time, above the 32 entries live words can hold",
                             extra));
        end
      end
      if (peak_on < LT_HALF_FULL || peak_on > 64) begin
        env.fail($sformatf("output FIFO fill peaked at %0d over the sweep, not near half full", peak_on));
      end else if (high_on > 0) begin
        cg_lt_load.sample(LT_COVER_HALF_FULL);
      end

      // live words lost only past a deadline, each counted once
      env.live_groups(groups);
      lost  = 0;
      marks = 0;
      foreach (groups[g]) begin
        if (groups[g].has_trailer) lost += int'(groups[g].trailer[LT_LOST_LSB+:11]);
        marks += (groups[g].has_header ? 0 : 1) + (groups[g].has_trailer ? 0 : 1) +
                 NUM_BLOCKS - groups[g].dead_words;
      end
      $display("slow consumer: LM_DROP_LIVE %0d, pair words lost in trailers %0d, frame marks and dead words dropped %0d",
               env.counters[CNT_LM_DROP_LIVE], lost, marks);
      if (int'(env.counters[CNT_LM_DROP_LIVE]) != lost + marks) begin
        env.fail($sformatf("LM_DROP_LIVE %0d, %0d lost in trailers and %0d other live words missing",
                           env.counters[CNT_LM_DROP_LIVE], lost, marks));
      end
      if (crawl && lost == 0) env.fail("no pair word lost with the consumer crawling past the deadline");
      if (!crawl && env.counters[CNT_LM_DROP_LIVE] != 0) env.fail("live words dropped with no deadline reached");
      if (!crawl && groups.size() != 2) env.fail($sformatf("%0d live frames seen, 2 expected", groups.size()));
    endtask

    // Frame 6 is swept into a stalled consumer, which returns LT_RESUME clocks after the
    // sweep's deadline 8F - 8192. Frame 8, of the same parity, then takes new singles.
    task test_lt_deadline();
      longint unsigned deadline;
      bit [31:0] drops_before;
      bit [31:0] drops_after;
      lt_seen_t  groups[$];
      int        swept;
      int        next_even;
      int        lost;
      int        dropped_marks;

      lt_rated_setup(0);
      env.lm_drops = 1;
      deadline = LT_BOUNDARY + LT_F - LT_DEADLINE_MARGIN;
      preset_time(LT_BOUNDARY - 60 * CLOCKS_PER_US);
      knobs.lt_enable = 1;
      env.set_run(1);
      fork
        env.run_traffic(int'(60 * CLOCKS_PER_US));
        begin
          lt_wait_now(LT_BOUNDARY - 2 * CLOCKS_PER_US);
          env.lm.ready_percent = 0;
        end
      join

      // held up to the deadline, dropping after it
      lt_wait_now(deadline - 200);
      env.apb.read_counter(CNT_LM_DROP_LIVE, drops_before);
      lt_wait_now(deadline + LT_RESUME - 100);
      env.apb.read_counter(CNT_LM_DROP_LIVE, drops_after);
      lt_wait_now(deadline + LT_RESUME);
      env.lm.ready_percent = 100;
      $display("deadline 0x%011h: LM_DROP_LIVE %0d before it, %0d after it", deadline, drops_before, drops_after);
      if (drops_before != 0) env.fail($sformatf("LM_DROP_LIVE %0d before the sweep's deadline", drops_before));
      if (drops_after == 0) env.fail("no live word dropped after the deadline with the consumer stalled");

      // frame 8 with singles of its own
      lt_wait_now(LT_BOUNDARY + LT_F + 2 * CLOCKS_PER_US);
      env.run_traffic(int'(40 * CLOCKS_PER_US));
      env.allow_losses = 1;
      env.drain_and_check();
      env.check_list_mode_totals();
      lt_rated_checks("deadline");

      env.live_groups(groups);
      swept         = -1;
      next_even     = -1;
      foreach (groups[g]) begin
        if (groups[g].frame_bits == 2 && swept < 0) swept = g;
        else if (groups[g].frame_bits == 0) next_even = g;
      end
      if (swept < 0 || !groups[swept].has_trailer) begin
        env.fail("the trailer of the frame swept past its deadline was not seen");
      end else begin
        lost          = int'(groups[swept].trailer[LT_LOST_LSB+:11]);
        dropped_marks = (groups[swept].has_header ? 0 : 1) + NUM_BLOCKS - groups[swept].dead_words;
        $display("deadline: frame 6 wrote %0d pair words and lost %0d, %0d header and dead words dropped, LM_DROP_LIVE %0d",
                 groups[swept].pairs, lost, dropped_marks, env.counters[CNT_LM_DROP_LIVE]);
        if (lost == 0) env.fail("no pair word lost in the trailer of the frame swept past its deadline");
        if (int'(env.counters[CNT_LM_DROP_LIVE]) != lost + dropped_marks) begin
          env.fail($sformatf("LM_DROP_LIVE %0d, trailer lost %0d and %0d header and dead words",
                             env.counters[CNT_LM_DROP_LIVE], lost, dropped_marks));
        end
        if (lost > 0 && env.drop_tag_sum >= longint'(lost)) cg_lt_load.sample(LT_COVER_DEADLINE);
      end
      if (next_even < 0 || !groups[next_even].has_header || !groups[next_even].has_trailer) begin
        env.fail("frame 8 not seen whole");
      end else begin
        $display("deadline: frame 8 holds %0d singles in %0d pair words, lost %0d",
                 groups[next_even].singles, groups[next_even].pairs,
                 groups[next_even].trailer[LT_LOST_LSB+:11]);
        if (groups[next_even].trailer[LT_LOST_LSB+:11] != 0) env.fail("frame 8 lost pair words");
        if (groups[next_even].singles == 0) env.fail("frame 8 took no singles");
        if (env.model.live.exact() && env.model.sorter_known() && env.errors == 0) begin
          cg_lt_load.sample(LT_COVER_CLEAN);
        end
      end
    endtask

`include "brg_tb_pack_tests.svh"
`include "brg_tb_pack_cases.svh"
`include "brg_tb_rs_tests.svh"
`include "brg_tb_rs_cases.svh"
`include "brg_tb_rs_probe.svh"
`include "brg_tb_lm_probe.svh"
`include "brg_tb_walk_model_tests.svh"
`include "brg_tb_walk_tests.svh"
`include "brg_tb_fine_tests.svh"
`include "brg_tb_status_tests.svh"
`include "brg_tb_cg_tests.svh"
`include "brg_tb_cg_stale_tests.svh"
`include "brg_tb_idle_cmd_tests.svh"
`include "brg_tb_cg_quiet_tests.svh"
`include "brg_tb_ingest_tests.svh"
`include "brg_tb_stop_tests.svh"
  endclass

endpackage
