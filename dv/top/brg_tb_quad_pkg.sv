// =============================================================================
// brg_tb_quad_pkg.sv : four sectors of one chip exchanging singles
// =============================================================================

package brg_tb_quad_pkg;

  import brg_pkg::*;
  import brg_reg_pkg::*;
  import brg_model_pkg::*;
  import brg_tb_pkg::*;
  import brg_tb_env_pkg::*;
  import brg_tb_tests_pkg::*;

  localparam int CHIP_SECTORS   = 4;
  localparam int CHIP_LINKS    = CHIP_SECTORS - 1;
  localparam int ON_CHIP_DELAY = 200;

  typedef struct {
    longint unsigned due;
    bit [LINK_W-1:0] data;
  } link_beat_t;

  // ---------------------------------------------------------------------------
  // Four instances, on-chip links and the remote sectors of other chips
  // ---------------------------------------------------------------------------
  class brg_quad;
    vif_t       vif[CHIP_SECTORS];
    brg_env     env[CHIP_SECTORS];
    brg_knobs   knobs[CHIP_SECTORS];
    int         source[CHIP_SECTORS][CHIP_LINKS];
    link_beat_t link_q[CHIP_SECTORS][CHIP_LINKS][$];
    int         errors;
    int         triples;
    int         chip_pairs;
    int         remote_pairs;
    int         silent;
    int         scatter_percent;

    function new(vif_t vif[CHIP_SECTORS]);
      silent = -1;
      foreach (vif[k]) begin
        this.vif[k] = vif[k];
        knobs[k]    = new();
        if (!knobs[k].randomize()) $fatal(1, "knob randomization failed");
        knobs[k].sector_id       = 4 * k;
        knobs[k].local_rate_khz  = 0;
        knobs[k].import_rate_khz = 0;
        knobs[k].pileup_percent  = 0;
        knobs[k].delayed_enable  = 0;
        knobs[k].import_enable   = 8'hf8;
        knobs[k].import_owned    = 8'hf8;
        env[k] = new(vif[k], knobs[k]);
      end
    endfunction

    function void fail(string msg);
      errors++;
      $error("%s", msg);
    endfunction

    // imports 0 to 2 carry the other three sectors, the lower sector owns the pair
    task wire_chip();
      int j;
      bit owned;
      for (int k = 0; k < CHIP_SECTORS; k++) begin
        for (int i = 0; i < CHIP_LINKS; i++) begin
          j = (k + 1 + i) % CHIP_SECTORS;
          source[k][i] = j;
          owned = (k < j);
          env[k].imp[i].hold_external = 1;
          env[k].scanner.sector_table[i] = 4 * j;
          env[k].reg_write(reg_addr_t'(REG_IMPORT_CFG + 4 * i),
                           (32'd1 << IMPORT_EN) | (32'(owned) << IMPORT_OWNED) |
                           (32'(4 * j) << IMPORT_SECTOR_LSB));
        end

        // the remaining imports are sectors of other chips, owned here
        for (int i = CHIP_LINKS; i < NUM_IMPORTS; i++) begin
          env[k].scanner.sector_table[i] = (4 * k + 1 + (i - CHIP_LINKS) % 3 +
                                            4 * ((i - CHIP_LINKS) / 3)) & 15;
          env[k].imp[i].sector = env[k].scanner.sector_table[i];
          env[k].reg_write(reg_addr_t'(REG_IMPORT_CFG + 4 * i),
                           (32'd1 << IMPORT_EN) | (32'd1 << IMPORT_OWNED) |
                           (32'(env[k].scanner.sector_table[i]) << IMPORT_SECTOR_LSB));
        end
      end
    endtask

    // export of sector j, copied onto the three links that carry it
    task collect(int j);
      int taken;
      link_beat_t b;
      taken = 0;
      forever begin
        @(posedge vif[j].clk);
        while (taken < env[j].exp.beats.size()) begin
          b.data = env[j].exp.beats[taken];
          b.due  = vif[j].cycle + ON_CHIP_DELAY;
          for (int k = 0; k < CHIP_SECTORS; k++) begin
            for (int i = 0; i < CHIP_LINKS; i++) begin
              if (k != j && source[k][i] == j) link_q[k][i].push_back(b);
            end
          end
          taken++;
        end
      end
    endtask

    // one on-chip link into import i of sector k
    task forward(int k, int i);
      bit holding;
      bit [LINK_W-1:0] data;
      holding = 0;
      forever begin
        @(posedge vif[k].clk);
        if (vif[k].rst_n !== 1'b1) begin
          holding = 0;
          vif[k].s_imp_tvalid[i] <= 1'b0;
          continue;
        end
        if (holding && vif[k].s_imp_tready[i] === 1'b1) begin
          env[k].model.import_beat(i, data, vif[k].run);
          holding = 0;
        end
        if (!holding && link_q[k][i].size() > 0 && vif[k].cycle >= link_q[k][i][0].due) begin
          data    = link_q[k][i].pop_front().data;
          holding = 1;
        end
        vif[k].s_imp_tvalid[i] <= holding;
        if (holding) vif[k].s_imp_tdata[i*LINK_W+:LINK_W] <= data;
      end
    endtask

    // The draw for a scatter is made only with scatter on, to keep other runs' stimulus
    function void hit(int k, longint unsigned coarse, int phase);
      if (scatter_percent > 0 && $urandom_range(0, 99) < scatter_percent) begin
        env[k].scanner.add_scatter($urandom_range(0, NUM_BLOCKS - 1), $urandom_range(0, 255),
                                   env[k].scanner.draw_energy_kev(), (coarse << FRAC_W) + phase);
        return;
      end
      env[k].scanner.add_local($urandom_range(0, NUM_BLOCKS - 1), $urandom_range(0, 255),
                               env[k].scanner.draw_energy_kev(), (coarse << FRAC_W) + phase,
                               $urandom_range(2, 10));
    endfunction

    // a sector other than the silent one and the ones given
    function int pick_sector(int not_a = -1, int not_b = -1);
      int k;
      do k = $urandom_range(0, CHIP_SECTORS - 1); while (k == silent || k == not_a || k == not_b);
      return k;
    endfunction

    // annihilations across the chip, to other chips, and triples over two sector pairs
    task traffic(int clocks, int mean_gap);
      longint unsigned t;
      int a;
      int b;
      int c;
      int r;
      repeat (clocks / mean_gap) begin
        repeat ($urandom_range(mean_gap / 2, 3 * mean_gap / 2)) @(posedge vif[0].clk);
        t = vif[0].now + 300;
        a = pick_sector();
        b = pick_sector(a);
        case ($urandom_range(0, 9))
          0, 1, 2, 3: begin
            hit(a, t, $urandom_range(0, 4095));
            hit(b, t, $urandom_range(0, 4095));
            chip_pairs++;
          end
          4, 5, 6: begin
            r = $urandom_range(CHIP_LINKS, NUM_IMPORTS - 1);
            hit(a, t, $urandom_range(0, 4095));
            env[a].scanner.add_remote(r, env[a].scanner.sector_of(r),
                                      ((t + 1) << FRAC_W) + $urandom_range(0, 4095),
                                      env[a].scanner.draw_energy_kev());
            remote_pairs++;
          end
          7, 8: begin
            c = pick_sector(a, b);
            hit(a, t, $urandom_range(0, 4095));
            hit(b, t + 1, $urandom_range(0, 4095));
            hit(c, t + 2, $urandom_range(0, 4095));
            triples++;
          end
          default: hit(a, t, $urandom_range(0, 4095));
        endcase
      end
    endtask

    task run_test();
      string name;
      if (!$value$plusargs("TEST=%s", name)) name = "four_instances";
      case (name)
        "four_instances":     run_chip(100);
        "four_silent_sector": run_silent(2, 150);
        "four_instances_doi": begin
          foreach (knobs[k]) begin
            knobs[k].two_layer = 1;
            knobs[k].lm_doi    = 1;
          end
          run_chip(100);
        end
        "four_instances_ics": run_recovery(100);
        "four_instances_walk": run_walk(100);
        "four_instances_lt":  run_live(900);
        "four_instances_rs":  run_live(900, 1);
        default:              $fatal(1, "unknown test %s", name);
      endcase
      report();
    endtask

    task run_chip(int microseconds);
      fork
        env[0].bring_up();
        env[1].bring_up();
        env[2].bring_up();
        env[3].bring_up();
      join
      foreach (env[k]) wire_chip_one_time(k);
      foreach (env[k]) start_links(k);
      foreach (env[k]) env[k].set_run(1);
      traffic(int'(microseconds * 360), 90);
      fork
        env[0].drain_and_check();
        env[1].drain_and_check();
        env[2].drain_and_check();
        env[3].drain_and_check();
      join
      check_chip();
    endtask

    // Live time in every sector at the shortest frame, over one frame boundary. The
    // sectors share the time base, so their records must start at the same times.
    // With randoms, every sector's frames must also carry its estimate words.
    task run_live(int mean_gap, bit randoms = 0);
      brg_tests        live[CHIP_SECTORS];
      longint unsigned rise[CHIP_SECTORS];
      longint unsigned boundary;
      foreach (knobs[k]) begin
        knobs[k].reject_both = 0;
        knobs[k].rs_enable   = randoms;
      end
      fork
        env[0].bring_up();
        env[1].bring_up();
        env[2].bring_up();
        env[3].bring_up();
      join
      foreach (env[k]) wire_chip_one_time(k);
      foreach (env[k]) start_links(k);
      foreach (env[k]) begin
        live[k]               = new(vif[k]);
        live[k].env           = env[k];
        live[k].knobs         = knobs[k];
        live[k].lt_enable     = 1;
        live[k].lt_dead_exact = 1;
        env[k].reg_write(REG_LT_LOG2, LT_LOG2_MIN);
      end
      foreach (live[k]) begin
        live[k].lt_run(1);
        rise[k] = live[k].lt_rise;
      end
      boundary = (((vif[0].now >> LT_LOG2_MIN) + 1) << LT_LOG2_MIN) & COARSE_MASK;
      traffic(int'(coarse_diff(boundary, vif[0].now)) + 20000, mean_gap);
      repeat (DRAIN_CLOCKS) @(posedge vif[0].clk);
      fork
        env[0].check_all();
        env[1].check_all();
        env[2].check_all();
        env[3].check_all();
      join
      foreach (live[k]) live[k].lt_run(0);
      foreach (live[k]) begin
        live[k].lt_idle(3 << LT_LOG2_MIN);
        live[k].lt_expect("opening", boundary - (64'd1 << LT_LOG2_MIN), 1, 0,
                          longint'(boundary - rise[k]), boundary - (64'd1 << LT_LOG2_MIN), boundary);
        live[k].lt_expect("stop", boundary, 0, 1, longint'(live[k].lt_fall - boundary), boundary,
                          boundary + (64'd1 << LT_LOG2_MIN));
        env[k].check_live();
        live[k].lt_check();
        $display("sector %0d: %0d live records", 4 * k, live[k].lt_records.size());
        if (randoms) check_randoms(k);
      end
      for (int k = 1; k < CHIP_SECTORS; k++) begin
        if (live[k].lt_records.size() != live[0].lt_records.size()) begin
          fail($sformatf("sector %0d: %0d live records, sector 0 %0d", 4 * k,
                         live[k].lt_records.size(), live[0].lt_records.size()));
          continue;
        end
        foreach (live[k].lt_records[r]) begin
          if (live[k].lt_records[r].start != live[0].lt_records[r].start) begin
            fail($sformatf("sector %0d: record %0d starts at 0x%011h, sector 0 at 0x%011h", 4 * k, r,
                           live[k].lt_records[r].start, live[0].lt_records[r].start));
          end
        end
      end
      check_chip();
    endtask

    // every frame of a sector with its randoms trailer, and estimate words in the run
    function void check_randoms(int k);
      lt_seen_t groups[$];
      int estimates;
      env[k].live_groups(groups);
      estimates = 0;
      foreach (groups[g]) begin
        estimates += groups[g].estimates;
        if (!groups[g].has_randoms_trailer) begin
          fail($sformatf("sector %0d: frame %0d (mod 4) without a randoms trailer", 4 * k,
                         groups[g].frame_bits));
        end
      end
      $display("sector %0d: %0d estimate words in %0d frames", 4 * k, estimates, groups.size());
      if (estimates == 0) fail($sformatf("sector %0d: no estimate word", 4 * k));
      if (!env[k].model.live.exact() || !env[k].model.sorter_known()) begin
        fail($sformatf("sector %0d: randoms words not predicted by the model", 4 * k));
      end
    endfunction

    // Recovery on in every sector, with a share of the photons scattering into an
    // adjacent block. Energies from about 50 to 350 keV become partials.
    localparam int QUAD_SCATTER_PERCENT = 30;
    localparam int QUAD_ICS_FLOOR       = 1000;
    localparam int QUAD_FULL_LOW        = 7000;

    task run_recovery(int microseconds);
      int recovered;
      int unpaired;
      scatter_percent = QUAD_SCATTER_PERCENT;
      foreach (knobs[k]) begin
        knobs[k].e_low = QUAD_FULL_LOW;
        knobs[k].recovery(QUAD_ICS_FLOOR);
      end
      run_chip(microseconds);
      recovered = 0;
      unpaired  = 0;
      foreach (env[k]) begin
        recovered += int'(env[k].counters[CNT_ICS_RECOVERED]);
        unpaired  += int'(env[k].counters[CNT_ICS_UNPAIRED]);
        $display("sector %0d: %0d scatter photons, ICS_RECOVERED %0d, ICS_UNPAIRED %0d", 4 * k,
                 env[k].scanner.scatters_made, env[k].counters[CNT_ICS_RECOVERED],
                 env[k].counters[CNT_ICS_UNPAIRED]);
        check_latency(k);
      end
      if (recovered == 0) fail("no single recovered on the chip");
      if (unpaired == 0) fail("no partial dropped as unpaired on the chip");
    endtask

    // Walk rendered and WALK_EN set in every sector, as a scanner must run them
    task run_walk(int microseconds);
      bit [31:0] value;
      foreach (knobs[k]) begin
        knobs[k].walk_render = 1;
        knobs[k].walk_en     = 1;
      end
      run_chip(microseconds);
      foreach (env[k]) begin
        env[k].apb.read(REG_WALK_CTRL, value);
        if (value != 32'd1) fail($sformatf("sector %0d: WALK_CTRL reads 0x%08h", 4 * k, value));
        check_walk_formats(k);
        check_latency(k);
      end
    endtask

    // a format word with the walk bit set for the one RUN rise of a sector
    function void check_walk_formats(int k);
      int words;
      words = 0;
      foreach (env[k].lm.words[i]) begin
        if (env[k].lm.words[i][63:62] != LM_TAG || env[k].lm.words[i][61:58] != TAG_FORMAT) continue;
        words++;
        if (!env[k].lm.words[i][FMT_WALK_BIT]) begin
          fail($sformatf("sector %0d: format word %016h without the walk bit", 4 * k,
                         env[k].lm.words[i]));
        end
      end
      if (words != 1) fail($sformatf("sector %0d: %0d format words for one RUN rise", 4 * k, words));
    endfunction

    // One sector sees no photon for the whole run with its gates on, so its export and
    // the other chips' links into it carry watermarks only. Its peers must never mark it
    // stale, and their coincidences must not wait for it.
    localparam int WM_SLACK = 8;

    task run_silent(int sector, int microseconds);
      longint unsigned last;
      longint gap;
      longint widest;
      int beats;
      silent = sector;
      run_chip(microseconds);
      last   = 0;
      widest = 0;
      beats  = 0;
      foreach (env[sector].exp.beats[i]) begin
        if (env[sector].exp.beats[i][LINK_TYPE_LSB+:2] != LINK_WATERMARK) begin
          fail($sformatf("silent sector exported beat %0d of type %0b", i,
                         env[sector].exp.beats[i][LINK_TYPE_LSB+:2]));
        end
        if (coarse_diff(env[sector].exp.nows[i], env[sector].run_start_now) < 0) continue;
        if (beats > 0) begin
          gap = coarse_diff(env[sector].exp.nows[i], last);
          if (gap > widest) widest = gap;
        end
        last = env[sector].exp.nows[i];
        beats++;
      end
      $display("silent sector %0d: %0d export watermarks, widest gap %0d clocks, WM_INTERVAL %0d",
               sector, beats, widest, env[sector].mcfg.wm_interval);
      if (widest > env[sector].mcfg.wm_interval + WM_SLACK) fail("the silent sector's export stopped");
      if (beats < microseconds * 360 / (env[sector].mcfg.wm_interval + WM_SLACK)) begin
        fail($sformatf("the silent sector exported %0d watermarks in %0d us", beats, microseconds));
      end
      for (int k = 0; k < CHIP_SECTORS; k++) begin
        if (k != sector) check_latency(k);
      end
    endtask

    // list-mode word against the later trigger of its pair
    function void check_latency(int k);
      longint widest;
      longint latency;
      int p;
      widest = 0;
      p = 0;
      foreach (env[k].lm.words[i]) begin
        if (env[k].lm.words[i][63:62] == LM_PROMPT && p < env[k].model.prompt.pairs.size()) begin
          latency = coarse_diff(env[k].lm.nows[i], env[k].model.prompt.pairs[p].later);
          if (latency > widest) widest = latency;
          p++;
        end
      end
      $display("sector %0d: coincidence latency from the later trigger at most %0d clocks (%.2f us)",
               4 * k, widest, real'(widest) / 360.0);
      if (widest > 8 * 360) fail($sformatf("sector %0d: coincidence latency above 8 us", 4 * k));
    endfunction

    // The links of a sector are forked from a task of their own, one level deep. Verilator
    // shares a loop's automatic variable with processes forked inside a nested fork, so
    // every link there would carry the last sector.
    task start_links(int k);
      fork
        collect(k);
      join_none
      for (int i = 0; i < CHIP_LINKS; i++) begin
        automatic int link = i;
        fork
          forward(k, link);
        join_none
      end
    endtask

    bit wired;

    task wire_chip_one_time(int k);
      if (!wired) wire_chip();
      wired = 1;
    endtask

    // pairs emitted once over the chip, and singles shared by two pairs
    task check_chip();
      int emitted[bit [63:0]];
      int uses[bit [70:0]];
      int found;
      int lost;
      int shared;
      bit [70:0] key;
      for (int k = 0; k < CHIP_SECTORS; k++) begin
        foreach (env[k].lm.words[w]) begin
          if (env[k].lm.words[w][63:62] == LM_PROMPT) emitted[env[k].lm.words[w]]++;
        end
      end
      foreach (emitted[w]) begin
        if (emitted[w] > 1) fail($sformatf("prompt word %016h emitted %0d times", w, emitted[w]));
      end

      // a pair formed elsewhere is emitted by its owner unless the owner grouped otherwise
      found = 0;
      lost  = 0;
      for (int k = 0; k < CHIP_SECTORS; k++) begin
        foreach (env[k].model.prompt.elsewhere[p]) begin
          if (emitted.exists(env[k].model.prompt.elsewhere[p].word)) found++;
          else lost++;
        end
      end

      // singles taking part in more than one emitted pair
      for (int k = 0; k < CHIP_SECTORS; k++) begin
        foreach (env[k].model.prompt.pairs[p]) begin
          key = {15'(env[k].model.prompt.pairs[p].crystal_a), 56'(env[k].model.prompt.pairs[p].ts_a)};
          uses[key]++;
          key = {15'(env[k].model.prompt.pairs[p].crystal_b), 56'(env[k].model.prompt.pairs[p].ts_b)};
          uses[key]++;
        end
      end
      shared = 0;
      foreach (uses[s]) if (uses[s] > 1) shared++;
      $display("chip: %0d on-chip pairs, %0d to other chips, %0d triples over two sector pairs",
               chip_pairs, remote_pairs, triples);
      $display("chip: %0d distinct prompt words, pairs formed elsewhere: %0d emitted by the owner, %0d not formed there",
               emitted.size(), found, lost);
      $display("chip: %0d singles shared by two emitted pairs (%.1f%% of triples)", shared,
               triples > 0 ? 100.0 * shared / triples : 0.0);
    endtask

    function void report();
      int total;
      total = errors;
      foreach (env[k]) total += env[k].errors + env[k].apb.errors_seen;
      if (total == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", total);
    endfunction
  endclass

endpackage
