// =============================================================================
// brg_xchg_tb_pkg.sv : stimulus, monitor and scoreboard of the merge
// =============================================================================

package brg_xchg_tb_pkg;
  import brg_pkg::*;
  import brg_model_pkg::*;

  // Unwrapped time in fraction units. Its low 56 bits are the link time.
  typedef longint unsigned key_t;

  localparam int   START_CYCLE = 10;
  localparam int   LOAD_CYCLE = 6;
  localparam int   RESET_CLOCKS = 6;
  localparam key_t FRAC_ONE = 64'd4096;
  localparam int   EQUAL_INPUTS[4] = '{0, 3, 3, 7};

  // A stale mark shows two clocks after the first clock whose time meets the
  // rule, one for the registered bound and one for the mark.
  localparam int   MARK_DELAY = 2;

  // stale limit rewrites: watermark clock and age below now - L per import
  localparam int   REWRITE_SEND[2] = '{100, 500};
  localparam int   REWRITE_AGE[2] = '{300, 100};

  // quiet merge: clock of the one watermark after RUN rises, and the clocks
  // from its acceptance to its frontier at the leaf
  localparam int   QUIET_SEND = 5;
  localparam int   QUIET_IMPORT = 7;
  localparam int   FRONTIER_DELAY = 3;

  // stop with a held single: the import that holds it
  localparam int   HELD_IMPORT = 2;

  typedef struct {
    key_t            key;
    int              origin;
    int              seq;
    logic [14:0]     crystal;
    logic            layer;
    logic [15:0]     energy;
    bit              owned;
    longint unsigned cycle;
    key_t            now;
  } record_t;

  typedef struct {
    key_t            key;
    bit              wm;
    longint unsigned cycle;
  } beat_record_t;

  function automatic logic [LINK_W-1:0] link_beat(input logic [1:0] kind, input key_t key,
                                                   input logic [14:0] crystal,
                                                   input logic layer,
                                                   input logic [15:0] energy,
                                                   input logic [3:0] sector);
    logic [LINK_W-1:0] data;
    data                                 = '0;
    data[LINK_TYPE_LSB+:2]               = kind;
    data[LINK_SECTOR_LSB+:SECTOR_W]      = sector;
    data[LINK_TIME_LSB+:TIME_W]          = key[TIME_W-1:0];
    if (kind == LINK_SINGLE) begin
      data[LINK_CRYSTAL_LSB+:CRYSTAL_W] = crystal;
      data[LINK_LAYER_BIT]              = layer;
      data[LINK_ENERGY_LSB+:ENERGY_W]   = energy;
    end
    return data;
  endfunction

  // ===========================================================================
  // Layers
  // ===========================================================================
  // Layers come from a generator of their own, so that the rest of the
  // stimulus of each seed is drawn as it was without them.
  class layer_source;
    rand bit value;

    static layer_source generator;

    static function bit next();
      string state;
      if (generator == null) begin
        state     = process::self().get_randstate();
        generator = new();
        process::self().set_randstate(state);
      end
      if (!generator.randomize()) $fatal(1, "layer randomization failed");
      return generator.value;
    endfunction
  endclass

  // ===========================================================================
  // Link item
  // ===========================================================================
  class link_item;
    logic [LINK_W-1:0] data;
    bit                single;
    bit                expect_drop;
    key_t              key;
    logic [14:0]       crystal;
    logic              layer;
    logic [15:0]       energy;

    function new(logic [1:0] kind, key_t key, int sector, bit expect_drop);
      this.key         = key;
      this.single      = kind == LINK_SINGLE;
      this.expect_drop = expect_drop;
      this.crystal     = {4'(sector), 11'($urandom)};
      this.layer       = layer_source::next();
      this.energy      = 16'($urandom);
      this.data        = link_beat(kind, key, crystal, layer, energy, 4'(sector));
    endfunction
  endclass

  // ===========================================================================
  // Remote sector behind one import
  // ===========================================================================
  class remote_sector;
    int              index;
    int              sector;
    bit              enabled;
    bit              owned;
    int              rate_per_mille;
    longint unsigned lag;
    int              wm_period;
    bit              never_send;
    bit              wm_only;
    bit              stopped;
    bit              has_silence;
    longint unsigned silent_from;
    longint unsigned silent_to;
    longint unsigned resume_lag;
    key_t            prev;
    bit              prev_valid;
    longint unsigned last_wm_cycle;
    link_item        inject[$];

    function new(int index);
      this.index          = index;
      this.sector         = 8 + index;
      this.enabled        = 1'b0;
      this.owned          = 1'b0;
      this.rate_per_mille = 0;
      this.lag            = 300;
      this.wm_period      = 300;
      this.last_wm_cycle  = START_CYCLE;
    endfunction

    function link_item next(key_t now_coarse, longint unsigned cycle);
      link_item        item;
      longint unsigned lag_now;
      key_t            base;
      key_t            key;

      if (inject.size() > 0) begin
        item = inject.pop_front();
        if (!item.expect_drop) begin
          prev       = item.key;
          prev_valid = 1'b1;
        end
        return item;
      end
      if (never_send) return null;
      if (has_silence && cycle >= silent_from && cycle < silent_to) return null;

      lag_now = (has_silence && cycle >= silent_to) ? resume_lag : lag;
      if (now_coarse <= lag_now) return null;
      base = (now_coarse - lag_now) * FRAC_ONE;

      if (cycle - last_wm_cycle >= longint'(wm_period)) begin
        last_wm_cycle = cycle;
        if (!prev_valid || base > prev) begin
          prev       = base;
          prev_valid = 1'b1;
          item       = new(LINK_WATERMARK, base, sector, 1'b0);
          return item;
        end
      end
      if (stopped || wm_only) return null;

      if ($urandom_range(999) < rate_per_mille) begin
        key = base + key_t'($urandom_range(4095));
        if (prev_valid && key < prev) key = prev;
        prev       = key;
        prev_valid = 1'b1;
        item       = new(LINK_SINGLE, key, sector, 1'b0);
        return item;
      end
      return null;
    endfunction
  endclass

  // ===========================================================================
  // Import driver
  // ===========================================================================
  class import_driver;
    remote_sector remote;
    link_item     current;
    int           idle_per_mille;
    bit           paused;

    function new(remote_sector remote);
      this.remote = remote;
    endfunction

    function void drive(key_t now_coarse, longint unsigned cycle, output logic valid,
                        output logic [LINK_W-1:0] data);
      if (current == null && remote.enabled && !paused
          && $urandom_range(999) >= idle_per_mille) begin
        current = remote.next(now_coarse, cycle);
      end
      valid = current != null;
      data  = valid ? current.data : '0;
    endfunction

    function link_item accept();
      link_item item;
      item    = current;
      current = null;
      return item;
    endfunction
  endclass

  // ===========================================================================
  // Local singles into the sorter
  // ===========================================================================
  class local_source;
    int              rate_per_mille;
    longint unsigned jitter;
    bit              stopped;
    key_t            inject[$];

    function bit next(key_t now_coarse, output key_t key);
      if (inject.size() > 0) begin
        key = inject.pop_front();
        return 1'b1;
      end
      if (stopped || $urandom_range(999) >= rate_per_mille) return 1'b0;
      key = (now_coarse - key_t'($urandom_range(int'(jitter)))) * FRAC_ONE
          + key_t'($urandom_range(4095));
      return 1'b1;
    endfunction
  endclass

  // ===========================================================================
  // Test
  // ===========================================================================
  class xchg_test;
    virtual brg_xchg_tb_if vif;

    string                 name;
    remote_sector          remote         [NUM_IMPORTS];
    import_driver          driver         [NUM_IMPORTS];
    local_source           source;

    // settings
    int                    sort_latency;
    int                    wm_interval;
    int                    stale_limit;
    key_t                  preset;
    longint unsigned       traffic_end;
    longint unsigned       drain;
    longint unsigned       run_rise;
    int                    export_ready_per_mille;
    bit                    gate;
    longint unsigned       latency_bound;
    longint unsigned       rate_from;
    longint unsigned       rate_to;
    longint unsigned       reset_at;
    longint unsigned       stop_at;
    longint unsigned       run_fall;
    longint unsigned       reload_at;
    longint unsigned       run_rise_again;
    bit                    live_run_edge;
    key_t                  reload_preset;
    bit                    expect_local_ovf;
    logic [NUM_IMPORTS-1:0] stale_wanted;
    longint unsigned       rewrite_at;
    int                    rewrite_latency;
    int                    rewrite_limit;
    key_t                  rewrite_frontier [2];
    int                    quiet_age;
    key_t                  quiet_frontier;
    longint unsigned       quiet_accepted_at;

    // state
    longint unsigned       cycle;
    bit                    run_now;
    int                    errors;
    int                    reset_port_errors;
    int                    first_clock_accepts;
    logic [TIME_W-1:0]     export_last;
    bit                    export_last_valid;
    bit                    sorter_watermarks[logic [TIME_W-1:0]];

    // observed
    record_t               local_in       [$];
    int                    import_seq;
    record_t               sorted_out     [$];
    record_t               export_out     [$];
    record_t               merged_out     [$];
    int                    merged_watermarks;
    longint unsigned       counter        [string];
    beat_record_t          sorted_beats   [$];
    key_t                  merge_last;
    bit                    merge_last_valid;
    logic [NUM_IMPORTS-1:0] stale_seen;
    longint unsigned       stale_rise_cycle [NUM_IMPORTS];
    longint unsigned       enable_cycle   [NUM_IMPORTS];

    // protocol cases
    bit                    tie_armed;
    bit                    tie_local;
    key_t                  tie_time       [$];
    longint unsigned       tie_cycle      [$];
    bit                    tie_with_local [$];
    key_t                  fallback_single;
    int                    rejoin_sent;
    key_t                  case_base;

    // stale import below the merge output
    bit                    probe_open;
    longint unsigned       probe_sent_at;
    bit                    probe_single;
    bit                    probe_dropped;
    bit                    probe_must_drop;
    key_t                  probe_key;
    key_t                  probe_frontier;
    bit                    probe_frontier_valid;
    key_t                  probe_before;
    bit                    probe_before_valid;
    int                    probe_rounds;
    int                    probe_drops;
    int                    probe_rejoins;
    int                    stale_rises;

    // export held back in rounds
    bit                    export_hold;
    longint unsigned       export_release_at;

    // block model stages
    brg_model_cfg          model_cfg;
    brg_merge_model        merge_model;
    brg_export_model       export_expect;

    function new(virtual brg_xchg_tb_if vif);
      string random_state;
      this.vif = vif;
      for (int i = 0; i < NUM_IMPORTS; i++) begin
        remote[i] = new(i);
        driver[i] = new(remote[i]);
      end
      source = new();

      // The model objects leave the stimulus random state as it was.
      random_state  = process::self().get_randstate();
      model_cfg     = new();
      merge_model   = new(model_cfg);
      export_expect = new();
      process::self().set_randstate(random_state);
    endfunction

    // -------------------------------------------------------------------------
    // Settings per test
    // -------------------------------------------------------------------------
    function void configure();
      longint unsigned cycles;

      if (!$value$plusargs("TEST=%s", name)) name = "merge_random";
      if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
      gate = $test$plusargs("GATE");

      sort_latency           = 256;
      wm_interval            = 128;
      stale_limit            = 1024;
      preset                 = key_t'({$urandom_range(32'h7FF), $urandom}) + 64'd100000;
      run_rise               = START_CYCLE;
      traffic_end            = START_CYCLE + cycles;
      export_ready_per_mille = 700;
      latency_bound          = 0;
      rate_from              = 0;
      rate_to                = 0;
      reset_at               = 0;
      stop_at                = 0;
      run_fall               = 0;
      reload_at              = 0;
      run_rise_again         = 0;
      live_run_edge          = 1'b0;
      expect_local_ovf       = 1'b0;
      stale_wanted           = '0;
      rewrite_at             = 0;

      source.rate_per_mille  = 20;
      source.jitter          = longint'(sort_latency - 20);

      for (int i = 0; i < NUM_IMPORTS; i++) begin
        remote[i].enabled        = 1'b1;
        remote[i].owned          = 1'($urandom);
        remote[i].rate_per_mille = 10 + $urandom_range(20);
        remote[i].lag            = longint'(sort_latency + $urandom_range(300));
        remote[i].wm_period      = 200 + $urandom_range(200);
        driver[i].idle_per_mille = $urandom_range(300);
      end

      case (name)
        "sort_order": begin
          source.rate_per_mille = 40;
          foreach (remote[i]) remote[i].enabled = 1'b0;
        end
        "sort_full_late": begin
          source.rate_per_mille = 0;
          for (int i = 2; i < NUM_IMPORTS; i++) remote[i].enabled = 1'b0;
        end
        "merge_wm_only": begin
          remote[7].wm_only      = 1'b1;
          remote[7].wm_period    = 360;
          latency_bound          = longint'(sort_latency) + 556 + 400 + 100;
        end
        "merge_stale": begin
          remote[2].has_silence  = 1'b1;
          remote[2].silent_from  = START_CYCLE + 4000;
          remote[2].silent_to    = START_CYCLE + 4000 + longint'(sort_latency + stale_limit) + 3000;
          remote[2].resume_lag   = 40;
          remote[5].never_send   = 1'b1;
          stale_wanted           = 8'b0010_0100;
        end
        "merge_order": begin
          remote[4].has_silence  = 1'b1;
          remote[4].silent_from  = 0;
          remote[4].silent_to    = START_CYCLE + 6000;
          remote[4].resume_lag   = 40;
          stale_wanted           = 8'b0001_0000;
        end
        "merge_equal": begin
          for (int i = 0; i < NUM_IMPORTS; i++) remote[i].lag = longint'(sort_latency + 10);
        end
        "merge_wrap": begin
          preset = (64'd1 << COARSE_W) - 64'd4000;
        end
        "merge_rate": begin
          source.rate_per_mille  = 0;
          stale_limit            = 60000;
          export_ready_per_mille = 1000;
          rate_from              = START_CYCLE + 4000;
          rate_to                = START_CYCLE + 8000;
          for (int i = 0; i < NUM_IMPORTS; i++) begin
            remote[i].rate_per_mille = 1000;
            remote[i].lag            = 3000;
            remote[i].wm_period      = 500;
            driver[i].idle_per_mille = 0;
          end
        end
        "run_discard": begin
          run_rise = START_CYCLE + 3000;
          for (int i = 0; i < NUM_IMPORTS; i++) begin
            remote[i].enabled = i < 4;
            remote[i].lag     = 40;
          end
        end
        "run_edge": begin
          // Imports send in every clock around the rise of RUN, so beats are
          // accepted at the edges on both sides of it.
          run_rise      = START_CYCLE + 3000;
          live_run_edge = 1'b1;
          for (int i = 0; i < NUM_IMPORTS; i++) begin
            remote[i].enabled        = i < 4;
            remote[i].lag            = 40;
            driver[i].idle_per_mille = 0;
          end
        end
        "export_stall": begin
          source.rate_per_mille  = 40;
          export_ready_per_mille = 15;
        end
        "local_ovf": begin
          // A silent import holds the merge until it is stale, so the local
          // merge FIFO fills while the sorter keeps releasing.
          stale_limit            = 4000;
          source.rate_per_mille  = 40;
          export_ready_per_mille = 1000;
          remote[3].never_send   = 1'b1;
          expect_local_ovf       = 1'b1;
          stale_wanted           = 8'b0000_1000;
        end
        "reset_mid": begin
          reset_at = START_CYCLE + 6000;
        end
        "time_load_mid": begin
          // Traffic stops and drains, RUN falls, the time base jumps back and
          // traffic starts again from the new time.
          stop_at        = START_CYCLE + 5000;
          run_fall       = stop_at + longint'(sort_latency) + 3000 + 4 * longint'(wm_interval);
          reload_at      = run_fall + 10;
          run_rise_again = reload_at + 30;
          reload_preset  = preset - 64'd50000;
        end
        "merge_random": begin
        end
        "merge_tie": begin
          source.rate_per_mille  = 0;
          directed_imports(8'b0000_0001);
          stale_wanted           = 8'b0000_0001;
        end
        "merge_rejoin": begin
          // The import falls stale between its singles, and each single is
          // placed just above the latest local single, so rejoins meet emits.
          stale_limit            = 64;
          source.rate_per_mille  = 0;
          directed_imports(8'b0000_0001);
          stale_wanted           = 8'b0000_0001;
        end
        "merge_late_single": begin
          source.rate_per_mille  = 0;
          directed_imports(8'b0000_0011);
          stale_wanted           = 8'b0000_0011;
        end
        "merge_run_old": begin
          run_rise = START_CYCLE + 3000;
          directed_imports(8'b0000_0001);
        end
        "merge_fallback": begin
          directed_imports(8'b0000_0001);
          stale_wanted           = 8'b0000_0001;
        end
        "merge_stale_below": begin
          // Import 0 is silent and stale, and now and then gets one beat
          // placed just above or below the merge output time.
          stale_limit            = 64;
          source.rate_per_mille  = 0;
          directed_imports(8'b0000_0001);
          latency_bound          = longint'(sort_latency + stale_limit) + 100;
          stale_wanted           = 8'b0000_0001;
        end
        "export_coalesce": begin
          source.rate_per_mille  = 0;
          export_hold            = 1'b1;
          foreach (remote[i]) remote[i].enabled = 1'b0;
        end
        "stale_rewrite_limit": begin
          // Import 0 is behind the lowered limit at the write, import 1 only later.
          stale_limit            = 2000;
          source.rate_per_mille  = 0;
          directed_imports(8'b0000_0011);
          rewrite_at             = START_CYCLE + 600;
          rewrite_latency        = sort_latency;
          rewrite_limit          = 600;
          stale_wanted           = 8'b0000_0011;
        end
        "stale_rewrite_latency": begin
          // Both imports would fall behind the old bound before the new one.
          stale_limit            = 1000;
          source.rate_per_mille  = 0;
          directed_imports(8'b0000_0011);
          rewrite_at             = START_CYCLE + 600;
          rewrite_latency        = sort_latency + 500;
          rewrite_limit          = stale_limit;
          stale_wanted           = 8'b0000_0011;
        end
        "stale_rewrite_wait": begin
          // Import 2 never sends, and the lowered limit has passed at the write.
          stale_limit            = 2000;
          source.rate_per_mille  = 0;
          directed_imports(8'b0000_0100);
          rewrite_at             = START_CYCLE + 600;
          rewrite_latency        = sort_latency;
          rewrite_limit          = 300;
          stale_wanted           = 8'b0000_0100;
        end
        "stale_quiet": begin
          // One import sends a single watermark and then nothing, and the
          // local input carries only sorter watermarks, so no beat reaches
          // the merge near the stale deadline.
          sort_latency           = 145;
          stale_limit            = 540;
          wm_interval            = 2376;
          quiet_age              = 32;
          void'($value$plusargs("QUIET_AGE=%d", quiet_age));
          void'($value$plusargs("SORT_LATENCY=%d", sort_latency));
          void'($value$plusargs("STALE_LIMIT=%d", stale_limit));
          void'($value$plusargs("WM_INTERVAL=%d", wm_interval));
          source.rate_per_mille  = 0;
          directed_imports(8'(1 << QUIET_IMPORT));
          driver[QUIET_IMPORT].idle_per_mille = 0;
          // The model takes an import as starved only from the fifth clock
          // after a beat, two clocks after the leaf holds a watermark, so a
          // watermark that is due on arrival is marked in the model's due
          // clock. check_quiet() checks the clock of the mark exactly.
          merge_model.mark_first = 0;
          stale_wanted           = 8'(1 << QUIET_IMPORT);
        end
        "stop_held": begin
          // One import holds a single far ahead of the merge when RUN falls,
          // so the stop drains it. RUN rises again for a second run.
          source.rate_per_mille  = 0;
          directed_imports(8'(1 << HELD_IMPORT));
          run_fall               = run_rise + 600;
          run_rise_again         = run_fall + 200;
        end
        "merge_silent": begin
          directed_imports(8'b0000_1000);
          latency_bound          = longint'(sort_latency + stale_limit) + 100;
          stale_wanted           = 8'b0100_1000;
        end
        default: begin
          $fatal(1, "unknown test %s", name);
        end
      endcase

      drain = longint'(sort_latency) + 3000 + 4 * longint'(wm_interval);
      if (name == "merge_rate") drain = 9000;
      $display("test %s: preset %0h, %0d traffic clocks, gate %0d", name, preset, cycles, gate);
    endfunction

    // Imports in the mask take part and send only injected beats.
    function void directed_imports(logic [NUM_IMPORTS-1:0] mask);
      for (int i = 0; i < NUM_IMPORTS; i++) begin
        remote[i].enabled    = mask[i];
        remote[i].never_send = 1'b1;
      end
    endfunction

    function void send(int index, logic [1:0] kind, key_t key, bit expect_drop = 1'b0);
      link_item item;
      item = new(kind, key, remote[index].sector, expect_drop);
      remote[index].inject.push_back(item);
    endfunction

    // -------------------------------------------------------------------------
    // Directed stimulus
    // -------------------------------------------------------------------------
    function void directed(key_t now_coarse);
      link_item        item;
      key_t            key;
      key_t            burst[$];
      key_t            behind_local;
      longint unsigned phase;
      longint unsigned lane;

      case (name)
        "merge_tie": begin
          // Import watermarks stay below the local frontier and pause while a
          // tie is armed, so only the local input can release the single.
          phase = (cycle - START_CYCLE) % 800;
          if (cycle < traffic_end && phase % 100 == 50 && (phase < 300 || phase >= 700)) begin
            send(0, LINK_WATERMARK, (now_coarse - key_t'(sort_latency) - 60) * FRAC_ONE);
          end
          if (cycle + 800 < traffic_end && phase == 300) begin
            tie_armed = 1'b1;
            tie_local = tie_time.size() % 2 == 0;
          end
          if (tie_cycle.size() > 0 && cycle == tie_cycle[$] + 1) begin
            send(0, LINK_SINGLE, tie_time[$]);
          end
          if (tie_cycle.size() > 0 && tie_with_local[$] && cycle == tie_cycle[$] + 40) begin
            source.inject.push_back(tie_time[$]);
          end
        end
        "merge_rejoin": begin
          if (cycle < traffic_end && cycle % 10 == 0) begin
            source.inject.push_back((now_coarse - 40) * FRAC_ONE);
          end
          if (cycle >= START_CYCLE + 600 && cycle + 200 < traffic_end
              && (cycle - START_CYCLE - 600) % 103 == 0) begin
            // The next local single is released one to four clocks from now,
            // so its emit can fall in the clock where the import catches up.
            behind_local = 0;
            lane         = 1 + rejoin_sent % 4;
            for (int n = local_in.size() - 1; n >= 0; n--) begin
              if (local_in[n].key <= (now_coarse - key_t'(sort_latency) - lane) * FRAC_ONE) begin
                behind_local = local_in[n].key;
                break;
              end
            end
            if (behind_local != 0) begin
              send(0, LINK_SINGLE, behind_local + FRAC_ONE / 2);
              rejoin_sent++;
            end
          end
        end
        "merge_late_single": begin
          // Import 0 gets a single shortly after its watermark wins, at a
          // different offset each round, above the frontier of import 1.
          if (cycle >= START_CYCLE + 100 && cycle < traffic_end) begin
            phase = (cycle - START_CYCLE - 100) % 200;
            lane  = ((cycle - START_CYCLE - 100) / 200) % 8;
            if (phase == 0) begin
              case_base = (now_coarse - key_t'(sort_latency) - 300) * FRAC_ONE;
              send(0, LINK_WATERMARK, case_base);
              send(1, LINK_WATERMARK, case_base + 5 * FRAC_ONE);
            end
            if (phase == lane) begin
              send(0, LINK_SINGLE, case_base + 20 * FRAC_ONE);
            end
            if (phase == 30) begin
              send(1, LINK_SINGLE, case_base + 10 * FRAC_ONE);
              send(1, LINK_WATERMARK, case_base + 40 * FRAC_ONE);
            end
          end
        end
        "run_edge": begin
          if (cycle + 40 == run_rise || cycle == run_rise + 20) begin
            for (int i = 0; i < 4; i++) remote[i].rate_per_mille = (cycle < run_rise) ? 1000 : 20;
          end
        end
        "merge_run_old": begin
          if (cycle == run_rise) begin
            key = (now_coarse - key_t'(sort_latency)) * FRAC_ONE;
            send(0, LINK_WATERMARK, key - 2000 * FRAC_ONE, 1'b1);
            send(0, LINK_SINGLE, key - 1900 * FRAC_ONE, 1'b1);
            send(0, LINK_SINGLE, key - 1800 * FRAC_ONE, 1'b1);
            send(0, LINK_WATERMARK, key - 1700 * FRAC_ONE, 1'b1);
          end
          if (cycle == run_rise + 10) begin
            send(0, LINK_WATERMARK, (now_coarse - key_t'(sort_latency) + 100) * FRAC_ONE);
            remote[0].never_send    = 1'b0;
            remote[0].lag           = longint'(sort_latency) - 100;
            remote[0].last_wm_cycle = cycle;
          end
        end
        "merge_fallback": begin
          if (cycle == START_CYCLE + 100) begin
            send(0, LINK_WATERMARK, (now_coarse - key_t'(sort_latency) - 900) * FRAC_ONE);
          end
          if (cycle == START_CYCLE + 110) begin
            fallback_single = (now_coarse - key_t'(sort_latency) - 20) * FRAC_ONE + 7;
            send(0, LINK_SINGLE, fallback_single);
          end
        end
        "merge_stale_below": begin
          if (cycle < traffic_end && cycle % 10 == 0) begin
            source.inject.push_back((now_coarse - 40) * FRAC_ONE);
          end
          if (cycle >= START_CYCLE + 600 && cycle + 300 < traffic_end
              && (cycle - START_CYCLE - 600) % 97 == 0 && merge_last_valid && stale_seen[0]) begin
            // Offsets run from six periods below the merge output time to
            // nine above it, against local singles ten periods apart.
            lane                 = probe_rounds % 16;
            probe_key            = merge_last + lane * FRAC_ONE
                                   + key_t'(probe_rounds % 7) * 512 - 6 * FRAC_ONE;
            probe_single         = probe_rounds % 4 == 3;
            probe_must_drop      = lane < 6;
            probe_dropped        = 1'b0;
            probe_open           = 1'b1;
            probe_sent_at        = cycle;
            probe_before         = probe_frontier;
            probe_before_valid   = probe_frontier_valid;
            probe_frontier       = probe_key;
            probe_frontier_valid = 1'b1;
            probe_rounds++;
            send(0, probe_single ? LINK_SINGLE : LINK_WATERMARK, probe_key);
          end
        end
        "export_coalesce": begin
          export_round(now_coarse);
        end
        "stale_rewrite_limit", "stale_rewrite_latency": begin
          foreach (REWRITE_SEND[i]) begin
            if (cycle == START_CYCLE + REWRITE_SEND[i]) begin
              rewrite_frontier[i] = (now_coarse - key_t'(sort_latency + REWRITE_AGE[i])) * FRAC_ONE;
              send(i, LINK_WATERMARK, rewrite_frontier[i]);
            end
          end
        end
        "stale_quiet": begin
          if (cycle == run_rise + QUIET_SEND) begin
            quiet_frontier = (now_coarse - key_t'(sort_latency + quiet_age)) * FRAC_ONE;
            send(QUIET_IMPORT, LINK_WATERMARK, quiet_frontier);
          end
        end
        "stop_held": begin
          if (cycle == run_rise + 2) begin
            send(HELD_IMPORT, LINK_SINGLE, (now_coarse + 100000) * FRAC_ONE);
          end
        end
        "merge_silent": begin
          if (cycle == START_CYCLE + 3000) begin
            remote[6].enabled = 1'b1;
            enable_cycle[6]   = cycle;
          end
        end
        "sort_full_late": begin
          if (cycle == START_CYCLE + 1000) begin
            // 40 singles well in the future, with repeats, in random order
            for (int n = 0; n < 40; n++) begin
              if (n > 0 && $urandom_range(3) == 0) key = burst[$urandom_range(burst.size() - 1)];
              else key = (now_coarse + 2000) * FRAC_ONE + key_t'($urandom_range(3000 * 4096));
              burst.push_back(key);
            end
            foreach (burst[n]) source.inject.push_back(burst[n]);
          end
          if (cycle == START_CYCLE + 6000) begin
            source.inject.push_back((now_coarse + 2000 - 5000) * FRAC_ONE);
          end
          if (cycle == START_CYCLE + 8000) begin
            source.rate_per_mille = 30;
          end
        end
        "merge_order": begin
          if (cycle == START_CYCLE + 3000 && remote[1].prev_valid) begin
            item = new(LINK_SINGLE, remote[1].prev - 50 * FRAC_ONE, remote[1].sector, 1'b1);
            remote[1].inject.push_back(item);
            item = new(2'b00, remote[1].prev, remote[1].sector, 1'b1);
            remote[1].inject.push_back(item);
            item = new(2'b11, remote[1].prev, remote[1].sector, 1'b1);
            remote[1].inject.push_back(item);
          end
          if (cycle == START_CYCLE + 6000) begin
            item = new(LINK_SINGLE, (now_coarse - longint'(sort_latency) - 3000) * FRAC_ONE,
                       remote[4].sector, 1'b1);
            remote[4].inject.push_back(item);
          end
        end
        "merge_equal": begin
          if (cycle % 3000 == 0 && cycle < traffic_end) begin
            key = (now_coarse - 100) * FRAC_ONE;
            source.inject.push_back(key);
            foreach (EQUAL_INPUTS[n]) begin
              int i;
              i = EQUAL_INPUTS[n];
              if (!remote[i].prev_valid || remote[i].prev <= key) begin
                item = new(LINK_SINGLE, key, remote[i].sector, 1'b0);
                remote[i].inject.push_back(item);
              end
            end
          end
        end
        default: begin
        end
      endcase
    endfunction

    // A burst fills the stalled export, sorter watermarks wait in the pending
    // register, more singles are dropped behind them, and then the export is
    // released while the sorter is quiet.
    function void export_round(key_t now_coarse);
      longint unsigned phase;
      longint unsigned round;

      if (cycle < START_CYCLE + 300 || cycle + 1000 >= traffic_end) return;
      phase = (cycle - START_CYCLE - 300) % 1000;
      round = (cycle - START_CYCLE - 300) / 1000;
      if (phase == 0) begin
        for (int n = 0; n < 8 + int'(round % 4); n++) begin
          source.inject.push_back((now_coarse - 40) * FRAC_ONE + key_t'(n * 37));
        end
      end
      if (phase == 500) begin
        for (int n = 0; n <= int'(round % 3); n++) begin
          source.inject.push_back((now_coarse - 40) * FRAC_ONE + key_t'(n * 53));
        end
      end
      if (phase == 760) export_release_at = cycle;
    endfunction

    // -------------------------------------------------------------------------
    // Clock loop
    // -------------------------------------------------------------------------
    function key_t now_at(longint unsigned at_cycle);
      if (reload_at != 0 && at_cycle > reload_at) begin
        return reload_preset + key_t'(at_cycle - reload_at - 1);
      end
      // The time base advances in every clock, before the first load as well.
      if (at_cycle <= LOAD_CYCLE) return 64'd5000 + at_cycle;
      return preset + key_t'(at_cycle - LOAD_CYCLE - 1);
    endfunction

    // Everything seen so far is forgotten, so the checks cover what follows.
    function void clear_observed();
      local_in.delete();
      import_seq = 0;
      sorted_beats.delete();
      sorted_out.delete();
      export_out.delete();
      merged_out.delete();
      counter.delete();
      merged_watermarks       = 0;
      merge_model.clear_results();
    endfunction

    task run();
      longint unsigned last_cycle;

      configure();
      last_cycle  = traffic_end + drain;
      cycle       = 0;
      run_now     = 1'b0;
      vif.rst_n   = 1'b0;
      vif.cg_open = 1'b1;
      drive_config();
      drive();

      while (cycle < last_cycle) begin
        @(vif.mon);
        monitor();
        cycle++;
        if (cycle > last_cycle + 1000) $fatal(1, "watchdog: clock %0d", cycle);
        @(negedge vif.clk);
        drive();
      end
      check_epoch();
      if (reset_port_errors != 0) fail($sformatf("%0d port errors in reset", reset_port_errors));
      if (reset_at != 0 && first_clock_accepts == 0) fail("no import beat in the first clock after reset");
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
    endtask

    // The exchange sees a register write in the clock after its access phase,
    // and the stale rule takes the new values from the clock after that.
    function void drive_config();
      cfg_t config_word;
      bit   written;
      bit   in_force;
      written                  = rewrite_at != 0 && cycle >= rewrite_at;
      in_force                 = rewrite_at != 0 && cycle > rewrite_at;
      config_word              = '0;
      config_word.sector_id    = 4'd1;
      config_word.sort_latency = 16'(written ? rewrite_latency : sort_latency);
      config_word.wm_interval  = 16'(wm_interval);
      config_word.stale_limit  = 16'(written ? rewrite_limit : stale_limit);
      for (int i = 0; i < NUM_IMPORTS; i++) begin
        config_word.imports[i].enable = remote[i].enabled;
        config_word.imports[i].owned  = remote[i].owned;
        config_word.imports[i].sector = 4'(remote[i].sector);
      end
      config_word.run = run_now;
      vif.cfg         = config_word;

      model_cfg.run          = run_now;
      model_cfg.sector_id    = 1;
      model_cfg.sort_latency = in_force ? rewrite_latency : sort_latency;
      model_cfg.wm_interval  = wm_interval;
      model_cfg.stale_limit  = in_force ? rewrite_limit : stale_limit;
      for (int i = 0; i < NUM_IMPORTS; i++) begin
        model_cfg.import_enable[i] = remote[i].enabled;
        model_cfg.import_owned[i]  = remote[i].owned;
        model_cfg.import_sector[i] = remote[i].sector;
      end
    endfunction

    // Inputs for the clock that follows this falling edge.
    function void drive();
      key_t              now_coarse;
      key_t              key;
      logic              valid;
      logic [LINK_W-1:0] data;
      record_t           arrival;

      now_coarse    = now_at(cycle);
      vif.rst_n     = cycle >= 4 && !(reset_at != 0 && cycle >= reset_at
                                      && cycle < reset_at + RESET_CLOCKS);
      vif.cg_open   = !vif.rst_n || !gate;
      vif.now       = COARSE_W'(now_coarse);
      vif.cmd       = '0;
      vif.cmd.time_load = cycle == LOAD_CYCLE || (reload_at != 0 && cycle == reload_at);
      if (vif.cmd.time_load) export_last_valid = 1'b0;
      run_now       = cycle >= run_rise && !(run_fall != 0 && cycle >= run_fall
                                             && cycle < run_rise_again);
      drive_config();

      // mid-run reset and time load
      if (reset_at != 0 && cycle == reset_at) clear_observed();
      if (stop_at != 0 && cycle == stop_at) begin
        source.stopped = 1'b1;
        foreach (remote[i]) remote[i].stopped = 1'b1;
      end
      if (run_fall != 0 && cycle == run_fall) begin
        // The held single is discarded by the stop, and counted in the second run
        if (name == "stop_held") void'(merge_model.kept[HELD_IMPORT].pop_back());
        $display("first run: checked at clock %0d", cycle);
        check_epoch();
        clear_observed();
        if (name == "stop_held") merge_model.import_discard = 1;
      end
      if (run_rise_again != 0 && cycle == run_rise_again) begin
        source.stopped = 1'b0;
        foreach (remote[i]) begin
          remote[i].stopped       = 1'b0;
          remote[i].prev_valid    = 1'b0;
          remote[i].last_wm_cycle = cycle;
          driver[i].current       = null;
        end
      end

      if (cycle == traffic_end) begin
        source.stopped = 1'b1;
        foreach (remote[i]) remote[i].stopped = 1'b1;
      end
      if (cycle >= START_CYCLE) directed(now_coarse);

      // local singles
      vif.single_valid = 1'b0;
      vif.single_data  = 'x;
      if (cycle >= START_CYCLE && vif.rst_n && source.next(now_coarse, key)) begin
        arrival.key     = key;
        arrival.origin  = 0;
        arrival.seq     = local_in.size();
        arrival.crystal = {4'd1, 11'($urandom)};
        arrival.layer   = layer_source::next();
        arrival.energy  = 16'($urandom);
        arrival.owned   = 1'b0;
        arrival.cycle   = cycle;
        arrival.now     = now_coarse;
        local_in.push_back(arrival);
        vif.single_valid         = 1'b1;
        vif.single_data.ts       = key[TIME_W-1:0];
        vif.single_data.crystal  = arrival.crystal;
        vif.single_data.layer    = arrival.layer;
        vif.single_data.energy   = arrival.energy;
      end

      // imports, held quiet just before RUN rises so no beat straddles it
      for (int i = 0; i < NUM_IMPORTS; i++) begin
        driver[i].paused = cycle < START_CYCLE
            || (!live_run_edge && cycle + 20 >= run_rise && cycle < run_rise)
            || (run_fall != 0 && cycle + 20 >= run_fall && cycle < run_rise_again);
        driver[i].drive(now_coarse, cycle, valid, data);
        vif.s_imp_tvalid[i]                 = valid;
        vif.s_imp_tdata[i*LINK_W+:LINK_W]   = data;
      end

      // The export is never popped in a clock with a sorter beat, so the
      // queue model needs no rule for a push and a pop in one clock.
      if (export_hold) vif.m_exp_tready = !vif.sorted_valid && (cycle >= traffic_end
          || (export_release_at != 0 && cycle >= export_release_at
              && cycle < export_release_at + 40));
      else vif.m_exp_tready = cycle >= traffic_end || $urandom_range(999) < export_ready_per_mille;
    endfunction

    // -------------------------------------------------------------------------
    // Monitor
    // -------------------------------------------------------------------------
    function record_t from_single(single_t single, int origin, bit owned);
      record_t record;
      record.key     = key_t'(single.ts);
      record.origin  = origin;
      record.crystal = single.crystal;
      record.layer   = single.layer;
      record.energy  = single.energy;
      record.owned   = owned;
      record.cycle   = cycle;
      return record;
    endfunction

    function void count(string counter_name, cnt_inc_t amount);
      if (!counter.exists(counter_name)) counter[counter_name] = 0;
      counter[counter_name] += longint'(amount);
    endfunction

    function longint unsigned counted(string counter_name);
      return counter.exists(counter_name) ? counter[counter_name] : 0;
    endfunction

    function void monitor();
      link_item          item;
      m_import_e         verdict;
      single_t           single;
      record_t           record;
      logic [TIME_W-1:0] step;
      bit                watermark;

      if (!vif.mon.rst_n) begin
        if (vif.mon.m_exp_tvalid || vif.mon.s_imp_tready != '0) reset_port_errors++;
        export_last_valid = 1'b0;
        merge_last_valid  = 1'b0;
        merge_model.reset(now_at(cycle), cycle);
        return;
      end
      merge_model.step(now_at(cycle), cycle);
      if (vif.mon.cmd.time_load) begin
        merge_model.time_load();
        sorted_beats.delete();
      end
      merge_model.stale_flags(vif.mon.import_stale);
      if (vif.mon.sorted_valid) merge_model.local_beat(vif.mon.sorted_data.single.ts);
      if (vif.mon.merged_valid) begin
        merge_model.merged_beat(vif.mon.merged_data.wm, vif.mon.merged_data.single.ts,
                                int'(vif.mon.merged_data.origin));
      end
      if (reset_at != 0 && cycle == reset_at + RESET_CLOCKS) begin
        for (int i = 0; i < NUM_IMPORTS; i++) begin
          if (remote[i].enabled && vif.mon.s_imp_tvalid[i]) begin
            if (vif.mon.s_imp_tready[i]) first_clock_accepts++;
            else fail($sformatf("import %0d not ready in the first clock after reset", i));
          end
        end
      end

      if (vif.mon.sorted_valid && vif.mon.sorted_data.wm) begin
        sorter_watermarks[vif.mon.sorted_data.single.ts] = 1'b1;
        if (tie_armed) begin
          tie_armed = 1'b0;
          tie_time.push_back(key_t'(vif.mon.sorted_data.single.ts));
          tie_cycle.push_back(cycle);
          tie_with_local.push_back(tie_local);
        end
      end
      if (vif.mon.sorted_valid) begin
        sorted_beats.push_back('{key_t'(vif.mon.sorted_data.single.ts), vif.mon.sorted_data.wm,
                                 cycle});
      end
      if (vif.mon.sorted_valid && !vif.mon.sorted_data.wm) begin
        sorted_out.push_back(from_single(vif.mon.sorted_data.single, 0, 1'b0));
      end

      // Export beats keep time order, and a watermark passes the beat before it and
      // repeats a sorter watermark.
      if (vif.mon.m_exp_tvalid && vif.mon.m_exp_tready) begin
        if ($isunknown(vif.mon.m_exp_tdata[LINK_TIME_LSB+:TIME_W])) begin
          fail("export beat with an unknown time");
        end else begin
          step = TIME_W'(vif.mon.m_exp_tdata[LINK_TIME_LSB+:TIME_W] - export_last);
          watermark = vif.mon.m_exp_tdata[LINK_TYPE_LSB+:2] == LINK_WATERMARK;
          if (export_last_valid && (step[TIME_W-1] || (watermark && step == '0))) begin
            fail($sformatf("export beat at %0h after one at %0h",
                           vif.mon.m_exp_tdata[LINK_TIME_LSB+:TIME_W], export_last));
          end
          if (watermark && !sorter_watermarks.exists(vif.mon.m_exp_tdata[LINK_TIME_LSB+:TIME_W])) begin
            fail($sformatf("export watermark at %0h that the sorter never sent",
                           vif.mon.m_exp_tdata[LINK_TIME_LSB+:TIME_W]));
          end
          export_last       = vif.mon.m_exp_tdata[LINK_TIME_LSB+:TIME_W];
          export_last_valid = 1'b1;
        end
      end

      if (vif.mon.m_exp_tvalid && vif.mon.m_exp_tready
          && vif.mon.m_exp_tdata[LINK_TYPE_LSB+:2] == LINK_SINGLE) begin
        single.ts      = vif.mon.m_exp_tdata[LINK_TIME_LSB+:TIME_W];
        single.crystal = vif.mon.m_exp_tdata[LINK_CRYSTAL_LSB+:CRYSTAL_W];
        single.layer   = vif.mon.m_exp_tdata[LINK_LAYER_BIT];
        single.energy  = vif.mon.m_exp_tdata[LINK_ENERGY_LSB+:ENERGY_W];
        export_out.push_back(from_single(single, 0, 1'b0));
      end

      for (int i = 0; i < NUM_IMPORTS; i++) begin
        if (vif.mon.s_imp_tvalid[i] && vif.mon.s_imp_tready[i]) begin
          item    = driver[i].accept();
          if (name == "stale_quiet" && i == QUIET_IMPORT) quiet_accepted_at = cycle;
          verdict = merge_model.import_beat(i, item.data, import_seq);
          import_seq++;
          if (item.expect_drop && verdict != M_IMPORT_DROP) begin
            fail($sformatf("import %0d beat at %0h meant to be dropped, the model gives %s", i,
                           item.key[TIME_W-1:0], verdict.name()));
          end
        end
      end

      // Merge beats never go back in time, and a watermark passes the beat before it.
      if (vif.mon.merged_valid) begin
        step = TIME_W'(vif.mon.merged_data.single.ts - TIME_W'(merge_last));
        if (merge_last_valid && (step[TIME_W-1] || (vif.mon.merged_data.wm && step == '0))) begin
          fail($sformatf("merge %s at %0h after a beat at %0h", vif.mon.merged_data.wm ?
                         "watermark" : "single", vif.mon.merged_data.single.ts,
                         TIME_W'(merge_last)));
        end
        merge_last       = key_t'(vif.mon.merged_data.single.ts);
        merge_last_valid = 1'b1;
      end
      if (vif.mon.cmd.time_load) merge_last_valid = 1'b0;

      if (export_hold) export_monitor();
      if (name == "merge_stale_below") probe_monitor();

      // first stale mark of each import
      for (int i = 0; i < NUM_IMPORTS; i++) begin
        if (vif.mon.import_stale[i] && !stale_seen[i] && stale_rise_cycle[i] == 0) begin
          stale_rise_cycle[i] = cycle;
        end
      end
      stale_seen = vif.mon.import_stale;

      if (vif.mon.merged_valid) begin
        if (vif.mon.merged_data.wm) begin
          merged_watermarks++;
        end else begin
          record = from_single(vif.mon.merged_data.single, int'(vif.mon.merged_data.origin),
                               vif.mon.merged_data.owned);
          merged_out.push_back(record);
        end
      end

      count("late", vif.mon.inc_sort_late);
      count("early", vif.mon.inc_sort_early);
      count("export_singles", vif.mon.inc_export_singles);
      count("export_drop", vif.mon.inc_export_drop);
      count("local_ovf", vif.mon.inc_local_ovf);
      count("import_singles", vif.mon.inc_import_singles);
      count("import_discard", vif.mon.inc_import_discard);
      count("import_order", vif.mon.inc_import_order);
      count("import_stale", vif.mon.inc_import_stale);
    endfunction

    // -------------------------------------------------------------------------
    // Export against the model
    // -------------------------------------------------------------------------
    // The export is never popped in a clock with a sorter beat here, so the
    // order of push and pop in one clock does not arise.
    function void export_monitor();
      m_beat_t           expected;
      logic [TIME_W-1:0] observed;
      bit                watermark;

      if (vif.mon.m_exp_tvalid && vif.mon.m_exp_tready) begin
        observed  = vif.mon.m_exp_tdata[LINK_TIME_LSB+:TIME_W];
        watermark = vif.mon.m_exp_tdata[LINK_TYPE_LSB+:2] == LINK_WATERMARK;
        if (vif.mon.sorted_valid) fail("export popped in a clock with a sorter beat");
        if (!export_expect.pop(expected)) begin
          fail($sformatf("export beat at %0h from an empty queue", observed));
        end else if (expected.wm != watermark || TIME_W'(expected.ts) != observed) begin
          fail($sformatf("export beat: expected %s at %0h, observed %s at %0h",
                         expected.wm ? "watermark" : "single", TIME_W'(expected.ts),
                         watermark ? "watermark" : "single", observed));
        end
      end

      if (vif.mon.sorted_valid) begin
        export_expect.push(vif.mon.sorted_data.wm, longint'(vif.mon.sorted_data.single.ts));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Stale import probes
    // -------------------------------------------------------------------------
    // Each probe beat is resolved by the drop counter. A drop must be of a
    // beat below the merge output time, and an import may leave the stale
    // state only with a frontier at or above the merge output time.
    function void probe_monitor();
      if (vif.mon.import_stale[0] && !stale_seen[0]) stale_rises++;

      if (vif.mon.inc_import_order != 0) begin
        if (!probe_open || probe_dropped) begin
          fail("import drop with no probe beat outstanding");
        end else begin
          probe_dropped        = 1'b1;
          probe_frontier       = probe_before;
          probe_frontier_valid = probe_before_valid;
          probe_drops++;
          if (merge_last_valid && probe_key >= merge_last) begin
            fail($sformatf("probe %s at %0h dropped, merge output at %0h",
                           probe_single ? "single" : "watermark", probe_key[TIME_W-1:0],
                           TIME_W'(merge_last)));
          end
        end
      end

      if (!vif.mon.import_stale[0] && stale_seen[0]) begin
        probe_rejoins++;
        $display("import 0 rejoined at clock %0d, frontier %0h, merge output %0h", cycle,
                 probe_frontier[TIME_W-1:0], TIME_W'(merge_last));
        if (!probe_frontier_valid) begin
          fail("import 0 rejoined without a frontier");
        end else if (probe_frontier < merge_last) begin
          fail($sformatf("import 0 rejoined with frontier %0h below the merge output %0h",
                         probe_frontier[TIME_W-1:0], TIME_W'(merge_last)));
        end
      end

      // verdict on the probe
      if (probe_open && cycle == probe_sent_at + 60) begin
        if (probe_must_drop && !probe_dropped) begin
          fail($sformatf("probe at %0h below the merge output was not dropped",
                         probe_key[TIME_W-1:0]));
        end
        probe_open = 1'b0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Checks
    // -------------------------------------------------------------------------
    function void fail(string message);
      errors++;
      $error("%s", message);
    endfunction

    function bit same(record_t expected, record_t observed, bit with_origin);
      return expected.key[TIME_W-1:0] == observed.key[TIME_W-1:0]
          && expected.crystal == observed.crystal && expected.layer === observed.layer
          && expected.energy == observed.energy
          && (!with_origin || (expected.origin == observed.origin
                               && expected.owned == observed.owned));
    endfunction

    function void compare_streams(string stream, record_t expected[$], record_t observed[$],
                                  bit with_origin);
      int shown;
      shown = 0;
      if (expected.size() != observed.size()) begin
        fail($sformatf("%s: %0d singles expected, %0d observed", stream, expected.size(),
                       observed.size()));
      end
      for (int n = 0; n < expected.size() && n < observed.size(); n++) begin
        if (!same(expected[n], observed[n], with_origin) && shown < 5) begin
          shown++;
          fail($sformatf({"%s single %0d: expected time %0h origin %0d layer %b, ",
                          "observed %0h origin %0d layer %b"}, stream, n,
                         expected[n].key[TIME_W-1:0], expected[n].origin, expected[n].layer,
                         observed[n].key[TIME_W-1:0], observed[n].origin, observed[n].layer));
        end
      end
    endfunction

    function void check_counter(string counter_name, longint unsigned expected);
      if (counted(counter_name) != expected) begin
        fail($sformatf("counter %s: expected %0d, observed %0d", counter_name, expected,
                       counted(counter_name)));
      end
    endfunction

    function longint unsigned merged_cycle(int origin, key_t key);
      foreach (merged_out[n]) begin
        if (merged_out[n].origin == origin && merged_out[n].key[TIME_W-1:0] == key[TIME_W-1:0]) begin
          return merged_out[n].cycle;
        end
      end
      return 0;
    endfunction

    function record_t from_model(m_single_t single);
      record_t record;
      record.key     = key_t'(single.ts);
      record.origin  = single.origin;
      record.seq     = single.trig_id;
      record.crystal = 15'(single.crystal);
      record.layer   = single.layer;
      record.energy  = 16'(single.energy);
      record.owned   = single.owned;
      return record;
    endfunction

    function m_single_t to_model(record_t record);
      m_single_t single;
      single.ts          = longint'(record.key[TIME_W-1:0]);
      single.crystal     = int'(record.crystal);
      single.layer       = record.layer;
      single.energy      = int'(record.energy);
      single.origin      = record.origin;
      single.owned       = record.owned;
      single.trig_id     = record.seq;
      single.trig_coarse = single.ts >> FRAC_W;
      return single;
    endfunction

    // The model checks the clock of each stale mark, and the case needs the mark itself.
    function void report_mark(int index, longint unsigned from_cycle, string reason);
      longint unsigned rise;
      rise = stale_rise_cycle[index];
      if (rise == 0) fail($sformatf("import %0d never marked stale", index));
      else $display("import %0d marked stale %0d clocks after %s (limit %0d)", index,
                    rise - from_cycle, reason, stale_limit);
    endfunction

    // First clock from the write on whose time puts the import's frontier
    // below the stale bound of the values in force. The old values must not
    // have done so before the write.
    function longint unsigned rewrite_due(int index);
      key_t bound;
      bound = (now_at(rewrite_at) - key_t'(sort_latency + stale_limit)) * FRAC_ONE;
      if (rewrite_frontier[index] < bound) begin
        fail($sformatf("import %0d behind the old bound before the write", index));
      end
      for (longint unsigned at = rewrite_at + 1; at < traffic_end + drain; at++) begin
        bound = (now_at(at) - key_t'(rewrite_latency + rewrite_limit)) * FRAC_ONE;
        if (rewrite_frontier[index] < bound) return at;
      end
      return 0;
    endfunction

    // Every mark comes MARK_DELAY clocks after its due clock, with the gates
    // active or open.
    function void check_rewrite();
      longint unsigned due;
      longint unsigned rise;
      foreach (REWRITE_SEND[i]) begin
        due  = rewrite_due(i);
        rise = stale_rise_cycle[i];
        $display("import %0d: write at clock %0d, due at %0d, marked stale at %0d", i,
                 rewrite_at, due, rise);
        if (due == 0 || rise == 0) begin
          fail($sformatf("import %0d: no due clock or no stale mark", i));
        end else if (rise != due + MARK_DELAY) begin
          fail($sformatf("import %0d marked stale at clock %0d, expected %0d", i, rise,
                         due + MARK_DELAY));
        end
      end
    endfunction

    // The mark must come MARK_DELAY clocks after the first clock whose time
    // puts the frontier below the bound, with the gates active or open. The
    // watermark must reach the leaf by then.
    function void check_quiet();
      key_t            bound;
      longint unsigned due;
      longint unsigned rise;

      due = 0;
      for (longint unsigned at = quiet_accepted_at; at < traffic_end + drain; at++) begin
        bound = (now_at(at) - key_t'(sort_latency + stale_limit)) * FRAC_ONE;
        if (quiet_frontier < bound) begin
          due = at;
          break;
        end
      end
      rise = stale_rise_cycle[QUIET_IMPORT];
      $display("import %0d: watermark accepted at clock %0d, due at %0d, marked stale at %0d",
               QUIET_IMPORT, quiet_accepted_at, due, rise);
      if (quiet_accepted_at == 0 || due == 0) begin
        fail("watermark not accepted or never due");
      end else if (due < quiet_accepted_at + FRONTIER_DELAY) begin
        fail("watermark due before its frontier reaches the leaf");
      end else if (rise != due + MARK_DELAY) begin
        fail($sformatf("import %0d marked stale at clock %0d, expected %0d", QUIET_IMPORT, rise,
                       due + MARK_DELAY));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Protocol cases
    // -------------------------------------------------------------------------
    function void check_cases();
      longint unsigned single_cycle;
      longint unsigned local_cycle;
      longint unsigned pass_cycle;

      case (name)
        "merge_tie": begin
          // The import single waits for the first local beat later than the tie.
          if (tie_time.size() < 4) fail($sformatf("only %0d ties armed", tie_time.size()));
          foreach (tie_time[n]) begin
            single_cycle = merged_cycle(1, tie_time[n]);
            local_cycle  = merged_cycle(0, tie_time[n]);
            pass_cycle   = 0;
            foreach (sorted_beats[k]) begin
              if (sorted_beats[k].cycle > tie_cycle[n] && sorted_beats[k].key > tie_time[n]) begin
                pass_cycle = sorted_beats[k].cycle;
                break;
              end
            end
            $display("tie %0d at %0h: local beat past it at clock %0d, import single at %0d%s", n,
                     tie_time[n], pass_cycle, single_cycle,
                     tie_with_local[n] ? ", with a local single" : "");
            if (single_cycle == 0 || pass_cycle == 0) begin
              fail($sformatf("tie %0d: import single or later local beat missing", n));
            end else if (single_cycle <= pass_cycle || single_cycle > pass_cycle + 24) begin
              fail($sformatf("tie %0d: import single at clock %0d, local beat past it at %0d", n,
                             single_cycle, pass_cycle));
            end
            if (tie_with_local[n] && (local_cycle == 0 || local_cycle >= single_cycle)) begin
              fail($sformatf("tie %0d: local single at the tie not emitted first", n));
            end
          end
        end
        "merge_fallback": begin
          // The frontier stays at the single, so the stale mark waits for it.
          if (merged_cycle(1, fallback_single) == 0) fail("fallback single not emitted");
          report_mark(0, merged_cycle(1, fallback_single), "the single left the merge");
        end
        "merge_stale_below": begin
          $display("probes: %0d sent, %0d dropped, %0d rejoins, %0d stale marks", probe_rounds,
                   probe_drops, probe_rejoins, stale_rises);
          if (probe_rounds < 40) fail("too few probes");
          if (probe_drops == 0) fail("no probe dropped");
        end
        "export_coalesce": begin
          $display("export model: %0d drops, %0d behind a pending watermark, %0d pending sent",
                   export_expect.drops, export_expect.drops_behind_pending,
                   export_expect.pending_sent);
          if (export_expect.drops_behind_pending < 3) begin
            fail("too few singles dropped behind a pending watermark");
          end
          if (export_expect.pending_sent < 3) fail("too few pending watermarks sent");
          if (export_expect.queue.size() != 0 || export_expect.pending_valid) begin
            fail("export not drained");
          end
          check_counter("export_drop", export_expect.drops);
        end
        "merge_silent": begin
          report_mark(3, run_rise, "RUN rose");
          report_mark(6, enable_cycle[6], "EN was set");
        end
        "merge_run_old": begin
          if (counted("import_order") < 4) fail("old import beats not dropped");
        end
        "stale_rewrite_limit", "stale_rewrite_latency": begin
          check_rewrite();
        end
        "stale_quiet": begin
          check_quiet();
        end
        "stale_rewrite_wait": begin
          // The rule holds from the clock after the write, and the model
          // checks the spread of the mark after it.
          report_mark(2, rewrite_at, "the write");
          if (stale_rise_cycle[2] > rewrite_at + 1 + longint'(merge_model.mark_last)) begin
            fail($sformatf("import 2 marked stale at clock %0d, write at %0d", stale_rise_cycle[2],
                           rewrite_at));
          end
        end
        default: begin
        end
      endcase
    endfunction

    function void check_epoch();
      string           random_state;
      brg_sort_model   sorter;
      m_single_t       local_kept[$];
      m_single_t       expected[$];
      record_t         released[$];
      record_t         merge_expected[$];
      int              next_kept;
      int              local_dropped;
      int              next_sorted;
      int              missing;
      longint unsigned worst;
      longint unsigned in_window;
      int              ties;

      // sorter against the model
      random_state = process::self().get_randstate();
      sorter       = new(model_cfg);
      process::self().set_randstate(random_state);
      next_sorted = 0;
      foreach (local_in[n]) begin
        while (next_sorted < sorted_beats.size()
               && sorted_beats[next_sorted].cycle <= local_in[n].cycle) begin
          if (sorted_beats[next_sorted].wm) begin
            sorter.watermark(sorted_beats[next_sorted].key[TIME_W-1:0]);
          end
          next_sorted++;
        end
        sorter.arrive(to_model(local_in[n]), local_in[n].now);
      end
      sorter.drain();
      foreach (sorter.released[n]) released.push_back(from_model(sorter.released[n]));
      compare_streams("sorter", released, sorted_out, 1'b0);
      check_counter("late", sorter.late);
      check_counter("early", sorter.early);

      // export carries the sorter singles less the counted drops
      next_sorted = 0;
      missing     = 0;
      foreach (export_out[n]) begin
        while (next_sorted < sorted_out.size() && !same(sorted_out[next_sorted], export_out[n], 0)) begin
          next_sorted++;
          missing++;
        end
        if (next_sorted == sorted_out.size()) begin
          fail($sformatf("export single %0d is not in the sorter stream", n));
          break;
        end
        next_sorted++;
      end
      missing += sorted_out.size() - next_sorted;
      check_counter("export_drop", missing);
      check_counter("export_singles", export_out.size());
      $display("export: %0d singles sent, %0d dropped", export_out.size(), missing);
      if (name == "export_stall" && missing == 0) fail("export never filled");

      // Local singles reach the merge less the counted local drops.
      next_kept     = 0;
      local_dropped = 0;
      foreach (merged_out[n]) begin
        if (merged_out[n].origin != 0) continue;
        while (next_kept < released.size() && !same(released[next_kept], merged_out[n], 0)) begin
          next_kept++;
          local_dropped++;
        end
        if (next_kept == released.size()) break;
        local_kept.push_back(sorter.released[next_kept]);
        next_kept++;
      end
      local_dropped += released.size() - next_kept;
      check_counter("local_ovf", local_dropped);
      if (expect_local_ovf && local_dropped == 0) fail("local merge FIFO never filled");
      if (!expect_local_ovf && local_dropped != 0) fail("local singles lost in the merge");
      $display("local merge input: %0d singles kept, %0d dropped", local_kept.size(),
               local_dropped);

      // merge against the model
      merge_model.expected(local_kept, expected);
      foreach (expected[n]) merge_expected.push_back(from_model(expected[n]));
      compare_streams("merge", merge_expected, merged_out, 1'b1);
      foreach (merge_model.errors[n]) fail(merge_model.errors[n]);

      check_counter("import_singles", merge_model.import_singles);
      check_counter("import_discard", merge_model.import_discard);
      if (counted("import_order") < merge_model.order_min()
          || counted("import_order") > merge_model.order_max()) begin
        fail($sformatf("counter import_order: expected %0d to %0d, observed %0d",
                       merge_model.order_min(), merge_model.order_max(), counted("import_order")));
      end
      check_counter("import_stale", merge_model.stale_marks);
      foreach (merge_model.stale[i]) begin
        if (vif.import_stale[i] !== merge_model.stale[i]) begin
          fail($sformatf("import_stale[%0d] %b, model %b", i, vif.import_stale[i],
                         merge_model.stale[i]));
        end
      end
      for (int i = 0; i < NUM_IMPORTS; i++) begin
        if (stale_wanted[i] && stale_rise_cycle[i] == 0) begin
          fail($sformatf("import %0d never marked stale", i));
        end
      end
      $display("model: %0d import beats dropped, %0d open singles dropped, %0d open watermarks",
               merge_model.import_order, merge_model.open_dropped, merge_model.open_watermarks);
      $display("model: %0d stale marks", merge_model.stale_marks);
      if (name == "merge_rejoin") begin
        $display("rejoin: %0d singles sent to a stale import, %0d dropped", rejoin_sent,
                 merge_model.open_dropped);
        if (rejoin_sent < 30 || merge_model.open_dropped == rejoin_sent) begin
          fail("no rejoin met the merge");
        end
      end
      if (merged_watermarks == 0) fail("merge emitted no watermark");

      // equal times from different inputs
      ties = 0;
      for (int n = 1; n < merged_out.size(); n++) begin
        if (merged_out[n].key == merged_out[n-1].key
            && merged_out[n].origin != merged_out[n-1].origin) begin
          ties++;
        end
      end
      $display("equal times from different inputs: %0d", ties);
      if (name == "merge_equal" && ties == 0) fail("no equal times met in the merge");

      // latency of local singles through the merge
      if (latency_bound != 0) begin
        worst = 0;
        foreach (merged_out[n]) begin
          if (merged_out[n].origin == 0) begin
            foreach (local_in[k]) begin
              if (local_in[k].key[TIME_W-1:0] == merged_out[n].key[TIME_W-1:0]) begin
                if (merged_out[n].cycle - local_in[k].cycle > worst) begin
                  worst = merged_out[n].cycle - local_in[k].cycle;
                end
                break;
              end
            end
          end
        end
        $display("worst local single latency to the merge output: %0d clocks (bound %0d)",
                 worst, latency_bound);
        if (worst > latency_bound) fail("local single latency above bound");
      end

      // merge rate while every input is backlogged
      if (rate_to != 0) begin
        in_window = 0;
        foreach (merged_out[n]) begin
          if (merged_out[n].cycle >= rate_from && merged_out[n].cycle < rate_to) in_window++;
        end
        $display("merge rate: %0d singles in %0d clocks", in_window, rate_to - rate_from);
        if (in_window * 2 < (rate_to - rate_from) * 98 / 100) fail("merge below one single per two clocks");
      end

      check_cases();

      $display("%s: %0d local, %0d import, %0d merged singles, %0d merge watermarks, late %0d, early %0d, order %0d, stale %0d",
               name, local_in.size(), merge_model.import_singles, merged_out.size(), merged_watermarks,
               counted("late"), counted("early"), counted("import_order"), counted("import_stale"));
    endfunction

  endclass

endpackage
