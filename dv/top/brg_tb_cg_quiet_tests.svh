// =============================================================================
// brg_tb_cg_quiet_tests.svh : gating transparency through quiet stretches
// =============================================================================

    task cg_quiet_tests(string name, output bit known);
      known = 1;
      case (name)
        "cg_quiet":        test_cg_quiet(0);
        "cg_quiet_behind": test_cg_quiet(1);
        default:           known = 0;
      endcase
      if (known) $display("%s: ended at clock %0d", name, vif.cycle);
    endtask

    // =========================================================================
    // Plan
    // =========================================================================
    localparam int QUIET_LIVE_LOG2       = 18;
    localparam int QUIET_BURST_LEAD      = 20;
    localparam int QUIET_BURST_READS     = 32;
    localparam int QUIET_POLL_CLOCKS     = 8;
    localparam int QUIET_DRAIN_CLOCKS    = 20000;
    localparam int QUIET_SNAPSHOT_CLOCKS = 512;
    localparam int QUIET_PHOTON_LEAD     = 200;
    localparam int QUIET_ENERGY          = 12000;

    typedef enum int {
      QUIET_WATERMARK,
      QUIET_SINGLE,
      QUIET_PARTNER,
      QUIET_WRITE,
      QUIET_PHOTON,
      QUIET_HIT,
      QUIET_PULSE,
      QUIET_GATE,
      QUIET_SYNC,
      QUIET_SWITCH,
      QUIET_BURST,
      QUIET_STOP
    } quiet_kind_e;

    // One action of the first or second run, at a clock counted from its RUN rise. A lone
    // beat trails now - L by value periods, and a partner single follows the last photon
    // by value in 1/4096 of a period.
    typedef struct {
      int          run;
      int          at;
      quiet_kind_e kind;
      int          index;
      int          value;
    } quiet_step_t;

    typedef struct {
      bit narrow;
      int sort_latency;
      int stale_limit;
      int wm_interval;
      int hit_timeout;
      int tag_interval;
      int snap_interval;
      int delay_offset;
      int window;
      int never;
      bit never_owned;
      int behind;
      int poll;
      int frame_lead;
      int restart_lead;
      int restart_clocks;
    } quiet_plan_t;

    quiet_step_t     quiet_steps[$];
    int              quiet_drawn_run;
    int              quiet_polls;
    longint unsigned quiet_photon_time;

    function void quiet_add(int at, quiet_kind_e kind, int index = 0, int value = 0);
      quiet_steps.push_back('{quiet_drawn_run, at, kind, index, value});
    endfunction

    function void quiet_burst(int due, reg_addr_t addr = REG_STATUS);
      quiet_add((due > QUIET_BURST_LEAD) ? due - QUIET_BURST_LEAD : 0, QUIET_BURST, int'(addr));
    endfunction

    function int quiet_signed(int span);
      return int'($urandom_range(0, 2 * span)) - span;
    endfunction

    function int quiet_max(int a, int b);
      return (a > b) ? a : b;
    endfunction

    // Settings and steps of the seed. Every step that can wake a unit is a lone event, and
    // each stale deadline is read back to back from just before it falls due. The narrow
    // plan keeps only the first beat, on the one enabled import.
    function void quiet_draw(bit narrow, output quiet_plan_t p);
      int          at;
      int          lag;
      int          latency;
      int          limit;
      int          write_at;
      int          due;
      int          block;
      int          span;
      quiet_kind_e kind;

      p.narrow         = narrow;
      p.sort_latency   = int'($urandom_range(100, 400));
      p.stale_limit    = int'($urandom_range(300, 1000));
      p.wm_interval    = int'($urandom_range(600, 3000));
      p.hit_timeout    = int'($urandom_range(400, 2500));
      p.tag_interval   = int'($urandom_range(60, 200));
      p.snap_interval  = int'($urandom_range(5000, 15000));
      p.delay_offset   = int'($urandom_range(64, 700));
      p.window         = int'($urandom_range(4, 10));
      p.never          = int'($urandom_range(0, NUM_IMPORTS - 1));
      p.never_owned    = 1'($urandom_range(0, 1));
      p.behind         = (p.never + int'($urandom_range(1, NUM_IMPORTS - 1))) % NUM_IMPORTS;
      p.poll           = int'($urandom_range(24, 160));
      p.restart_lead   = int'($urandom_range(500, 4000));
      p.restart_clocks = p.restart_lead + int'($urandom_range(1500, 4000));
      quiet_steps.delete();
      quiet_drawn_run = 0;
      latency = p.sort_latency;
      limit   = p.stale_limit;

      // one beat just after the RUN rise, then the behind and wait deadlines
      at  = int'($urandom_range(1, 12));
      lag = int'($urandom_range(0, 64));
      kind = ($urandom_range(0, 3) == 0) ? QUIET_SINGLE : QUIET_WATERMARK;
      quiet_add(at, narrow ? QUIET_WATERMARK : kind, p.behind, lag);
      quiet_burst(at + limit - lag);
      if (narrow) begin
        p.never      = -1;
        p.frame_lead = at + limit + int'($urandom_range(500, 3000));
        quiet_add(p.frame_lead, QUIET_STOP);
        return;
      end
      quiet_burst(limit);
      at = quiet_max(at + limit - lag, limit);

      // rejoin, and STALE_LIMIT written before or after the next mark
      at += int'($urandom_range(300, 3000));
      lag = quiet_signed(48);
      quiet_add(at, QUIET_WATERMARK, p.behind, lag);
      due      = at + limit - lag;
      write_at = at + int'($urandom_range(20, limit + 600));
      limit    = int'($urandom_range(250, 1200));
      quiet_add(write_at, QUIET_WRITE, int'(REG_STALE_LIMIT), limit);
      if (write_at < due) due = quiet_max(at + limit - lag, write_at);
      else quiet_burst(quiet_max(at + limit - lag, write_at));
      quiet_burst(due);
      at = quiet_max(due, write_at);

      // rejoin, and SORT_LATENCY written before or after the next mark
      at += int'($urandom_range(300, 3000));
      lag = quiet_signed(48);
      quiet_add(at, QUIET_WATERMARK, p.behind, lag);
      due      = at + limit - lag;
      write_at = at + int'($urandom_range(20, limit + 600));
      span     = int'($urandom_range(100, 400));
      quiet_add(write_at, QUIET_WRITE, int'(REG_SORT_LATENCY), span);
      if (write_at < due) due = quiet_max(at - latency - lag + span + limit, write_at);
      else quiet_burst(quiet_max(at - latency - lag + span + limit, write_at));
      latency = span;
      quiet_burst(due);
      at = quiet_max(due, write_at);

      // a lone local photon with one import partner, both windows closing in silence
      at += int'($urandom_range(300, 3000));
      block = int'($urandom_range(0, NUM_BLOCKS - 1));
      quiet_add(at, QUIET_PHOTON, block, int'($urandom_range(0, 255)));
      quiet_add(at + QUIET_PHOTON_LEAD + latency / 2, QUIET_PARTNER, p.behind,
                int'($urandom_range(0, 2 * (1 << FRAC_W))));
      due = at + QUIET_PHOTON_LEAD + latency + limit;
      quiet_burst(due);
      at = due;

      // a lone TDC hit left to time out, and a lone pulse without a hit
      at += int'($urandom_range(300, 3000));
      quiet_add(at, QUIET_HIT, int'($urandom_range(0, NUM_BLOCKS - 1)),
                int'($urandom_range(0, 127)));
      quiet_burst(at + p.hit_timeout, reg_addr_t'(REG_COUNTER + 4 * CNT_TDC_ORPHAN));
      at += int'($urandom_range(300, 3000));
      quiet_add(at, QUIET_PULSE, int'($urandom_range(0, NUM_BLOCKS - 1)),
                int'($urandom_range(0, 255)));
      at += int'($urandom_range(300, 3000));

      // gating edges, refused time_sync edges, a long TAG_INTERVAL and the CG_CTRL change
      repeat (4) quiet_add(int'($urandom_range(0, at)), QUIET_GATE);
      repeat (2) quiet_add(int'($urandom_range(0, at)), QUIET_SYNC);
      quiet_add(int'($urandom_range(at / 3, at)), QUIET_WRITE, int'(REG_TAG_INTERVAL),
                int'($urandom_range(4000, 20000)));
      quiet_add(int'($urandom_range(0, at)), QUIET_SWITCH);

      // a frame boundary in silence, then RUN falls
      p.frame_lead = at + int'($urandom_range(1000, 6000));
      quiet_add(p.frame_lead + int'($urandom_range(500, 8000)), QUIET_STOP);

      // after the time_sync load, a second lone beat and a frame boundary
      quiet_drawn_run = 1;
      at  = int'($urandom_range(1, 12));
      lag = int'($urandom_range(0, 64));
      quiet_add(at, QUIET_WATERMARK, p.behind, lag);
      quiet_burst(at + limit - lag);
      quiet_burst(limit);
      quiet_add(p.restart_clocks, QUIET_STOP);
      quiet_steps.sort(s) with (longint'(s.run) * 64'd1_000_000_000 + longint'(s.at));
    endfunction

    function void quiet_show(quiet_plan_t p);
      $display("quiet plan: SORT_LATENCY %0d, STALE_LIMIT %0d, WM_INTERVAL %0d, HIT_TIMEOUT %0d, TAG_INTERVAL %0d, SNAP_INTERVAL %0d",
               p.sort_latency, p.stale_limit, p.wm_interval, p.hit_timeout, p.tag_interval,
               p.snap_interval);
      $display("quiet plan: DELAY_OFFSET %0d, WINDOW %0d, silent import %0d (owned %0d), lagging import %0d, poll every %0d clocks",
               p.delay_offset, p.window, p.never, p.never_owned, p.behind, p.poll);
      $display("quiet plan: frame boundary %0d clocks after the first RUN rise, %0d after the second, which lasts %0d",
               p.frame_lead, p.restart_lead, p.restart_clocks);
      foreach (quiet_steps[k]) begin
        $display("quiet plan: run %0d, R + %0d %s %0d %0d", quiet_steps[k].run, quiet_steps[k].at,
                 quiet_steps[k].kind.name(), quiet_steps[k].index, quiet_steps[k].value);
      end
    endfunction

    // =========================================================================
    // Stimulus
    // =========================================================================
    // STATUS, one counter in turn, and every fourth time the interrupt causes, which are
    // cleared so that the next cause shows on irq
    task quiet_poll();
      bit [31:0] value;
      env.apb.read(REG_STATUS, value);
      env.apb.read_counter(quiet_polls % NUM_CNT_USED, value);
      if (quiet_polls % 4 == 3) begin
        env.apb.read(REG_IRQ_STATUS, value);
        env.apb.write(REG_IRQ_STATUS, value);
      end
      quiet_polls++;
    endtask

    task quiet_until(longint unsigned target, int poll);
      while (vif.cycle + longint'(poll + QUIET_POLL_CLOCKS) < target) begin
        repeat (poll) @(posedge vif.clk);
        quiet_poll();
      end
      while (vif.cycle < target) @(posedge vif.clk);
    endtask

    task quiet_send(int index, bit [LINK_W-1:0] data);
      int waited;
      vif.s_imp_tdata[index*LINK_W+:LINK_W] <= data;
      vif.s_imp_tvalid[index] <= 1'b1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (vif.s_imp_tready[index] !== 1'b1 && waited < 16);
      vif.s_imp_tvalid[index] <= 1'b0;
      if (waited >= 16) env.fail($sformatf("import %0d not ready for a lone beat", index));
    endtask

    function bit [TIME_W-1:0] quiet_stamp(int lag);
      return TIME_W'((longint'(vif.now) - longint'(env.mcfg.sort_latency) - longint'(lag)) << FRAC_W);
    endfunction

    function int quiet_crystal(int index);
      return (env.imp[index].sector << 11) | int'($urandom_range(0, 2047));
    endfunction

    // The load follows the edge as it follows the access phase of CMD.TIME_LOAD, so a
    // TIME_NOW read must not start in the clock after the edge.
    task quiet_sync(bit accepted, longint unsigned preset);
      vif.time_sync <= 1'b1;
      @(posedge vif.clk);
      vif.time_sync <= 1'b0;
      if (accepted) env.time_loaded(preset);
    endtask

    task quiet_act(quiet_step_t s, gating_t g);
      bit [31:0] value;
      tdc_word_t hit;
      pulse_t    pulse;
      case (s.kind)
        QUIET_WATERMARK: begin
          quiet_send(s.index, env.imp[s.index].beat(LINK_WATERMARK, quiet_stamp(s.value), 0, 0));
        end
        QUIET_SINGLE: begin
          quiet_send(s.index, env.imp[s.index].beat(LINK_SINGLE, quiet_stamp(s.value),
                                                    quiet_crystal(s.index), QUIET_ENERGY));
        end
        QUIET_PARTNER: begin
          quiet_send(s.index, env.imp[s.index].beat(LINK_SINGLE,
                                                    TIME_W'((quiet_photon_time << FRAC_W) + s.value),
                                                    quiet_crystal(s.index), QUIET_ENERGY));
        end
        QUIET_WRITE: env.reg_write(reg_addr_t'(s.index), 32'(s.value));
        QUIET_PHOTON: begin
          quiet_photon_time = (vif.now + QUIET_PHOTON_LEAD) & COARSE_MASK;
          photon(s.index, s.value, 511.0, quiet_photon_time, 1234);
        end
        QUIET_HIT: begin
          hit.word = {3'(s.index), 7'(s.value), 22'(vif.now + 1)};
          hit.due  = (vif.now + 2) & COARSE_MASK;
          env.scanner.tdc_q.push_back(hit);
        end
        QUIET_PULSE: begin
          pulse.t_fx = ((vif.now + 64) & COARSE_MASK) << FRAC_W;
          env.scanner.pulse_amp(s.index, s.value, 0, 511.0, pulse.amp);
          env.scanner.pulses[s.index].push_back(pulse);
        end
        QUIET_GATE:   vif.gate_in <= !vif.gate_in;
        QUIET_SYNC:   quiet_sync(0, 0);
        QUIET_SWITCH: env.reg_write(REG_CG_CTRL, g.second);
        QUIET_BURST:  repeat (QUIET_BURST_READS) env.apb.read(reg_addr_t'(s.index), value);
        QUIET_STOP:   env.set_run(0);
        default: ;
      endcase
    endtask

    task quiet_play(int run, longint unsigned origin, gating_t g, int poll);
      foreach (quiet_steps[k]) begin
        if (quiet_steps[k].run != run) continue;
        quiet_until(origin + longint'(quiet_steps[k].at), poll);
        quiet_act(quiet_steps[k], g);
      end
    endtask

    function bit [31:0] quiet_import_cfg(int index, bit owned);
      return (32'(1) << IMPORT_EN) | (32'(owned) << IMPORT_OWNED) |
             (32'(env.scanner.sector_table[index]) << IMPORT_SECTOR_LSB);
    endfunction

    // A periodic snapshot can fall due with RUN clear and holds IDLE clear until its
    // last word, so STATUS is read back to back for as long as one snapshot lasts.
    task quiet_check_idle(string when, output bit [31:0] status);
      longint unsigned limit;
      limit = vif.cycle + QUIET_SNAPSHOT_CLOCKS;
      do env.apb.read(REG_STATUS, status); while (!status[STATUS_IDLE] && vif.cycle < limit);
      if (!status[STATUS_IDLE]) env.fail($sformatf("STATUS 0x%08h %s", status, when));
    endtask

    // One run from reset under one gating setting: a long run with lone events, a drain,
    // a time_sync load, and a short run across a frame boundary.
    task quiet_run(gating_t g, quiet_plan_t p);
      longint unsigned origin;
      longint unsigned preset;
      bit [31:0]       status;

      foreach (env.imp[i]) env.imp[i].hold_external = 1;
      cg_start(g);
      quiet_polls = 0;

      // settings
      env.configure();
      env.reg_write(REG_CG_CTRL, g.first);
      env.reg_write(REG_IRQ_MASK, 32'((1 << NUM_IRQ) - 1));
      env.reg_write(REG_SORT_LATENCY, 32'(p.sort_latency));
      env.reg_write(REG_STALE_LIMIT, 32'(p.stale_limit));
      env.reg_write(REG_WM_INTERVAL, 32'(p.wm_interval));
      env.reg_write(REG_HIT_TIMEOUT, 32'(p.hit_timeout));
      env.reg_write(REG_TAG_INTERVAL, 32'(p.tag_interval));
      env.reg_write(REG_SNAP_INTERVAL, 32'(p.snap_interval));
      env.reg_write(REG_DELAY_OFFSET, 32'(p.delay_offset));
      env.reg_write(REG_WINDOW, 32'(p.window));
      if (p.never >= 0) begin
        env.reg_write(reg_addr_t'(REG_IMPORT_CFG + 4 * p.never),
                      quiet_import_cfg(p.never, p.never_owned));
      end
      env.reg_write(reg_addr_t'(REG_IMPORT_CFG + 4 * p.behind), quiet_import_cfg(p.behind, 1));
      env.reg_write(REG_CMD, (32'(1) << CMD_FLOOD_CLEAR) | (32'(1) << CMD_SPEC_CLEAR));
      env.wait_idle();
      preset_time((((vif.now >> QUIET_LIVE_LOG2) + 2) << QUIET_LIVE_LOG2) - longint'(p.frame_lead));

      // long run
      env.set_run(1);
      origin = vif.cycle;
      $display("quiet: %s, RUN rises in port clock %0d", g.name, origin - env.reset_cycle);
      quiet_play(0, origin, g, p.poll);
      quiet_until(vif.cycle + QUIET_DRAIN_CLOCKS, p.poll);
      quiet_check_idle($sformatf("%0d clocks after RUN fell", QUIET_DRAIN_CLOCKS), status);
      if (p.narrow) begin
        cg_read_back();
        return;
      end

      // time_sync load, then a short run. Periodic snapshots stop first, so that no
      // snapshot falls due between the last STATUS read and the load.
      env.ctrl_extra[CTRL_SNAP_PERIODIC] = 1'b0;
      env.reg_write(REG_CTRL, env.ctrl_value(0));
      preset = (((vif.now >> QUIET_LIVE_LOG2) + 2) << QUIET_LIVE_LOG2) - longint'(p.restart_lead);
      env.reg_write(REG_TIME_PRESET_L, preset[31:0]);
      env.reg_write(REG_TIME_PRESET_H, 32'(preset[43:32]));
      quiet_check_idle("before the time_sync load", status);
      quiet_sync(status[STATUS_IDLE], preset);
      env.ctrl_extra[CTRL_SNAP_PERIODIC] = 1'b1;
      env.apb.read(REG_IRQ_STATUS, status);
      if (status[IRQ_TIME_IGNORED]) env.fail("time_sync load ignored with STATUS.IDLE set");
      env.check_time();
      env.set_run(1);
      origin = vif.cycle;
      $display("quiet: %s, RUN rises again in port clock %0d", g.name, origin - env.reset_cycle);
      quiet_play(1, origin, g, p.poll);
      quiet_until(vif.cycle + QUIET_DRAIN_CLOCKS, p.poll);
      quiet_check_idle($sformatf("%0d clocks after the second RUN fall", QUIET_DRAIN_CLOCKS), status);

      cg_read_back();
    endtask

    // =========================================================================
    // Test
    // =========================================================================
    // The stimulus must reach what it is placed for. These checks are made on the
    // reference run.
    function void quiet_check_reach(bit narrow);
      int names[string];
      int marks;
      names["IMPORT_STALE"]     = CNT_IMPORT_STALE;
      names["IMPORT_SINGLES"]   = CNT_IMPORT_SINGLES;
      names["SINGLES"]          = CNT_SINGLES;
      names["P_PAIRS"]          = CNT_P_PAIRS;
      names["D_UNPAIRED_LOCAL"] = CNT_D_UNPAIRED_LOCAL;
      names["TDC_ORPHAN"]       = CNT_TDC_ORPHAN;
      names["ADC_ORPHAN"]       = CNT_ADC_ORPHAN;
      names["TIME_TAGS"]        = CNT_TIME_TAGS;
      names["GATE_TAGS"]        = CNT_GATE_TAGS;
      names["SNAPSHOTS"]        = CNT_SNAPSHOTS;
      names["LT_FRAMES"]        = CNT_LT_FRAMES;
      if (narrow) begin
        names.delete();
        names["IMPORT_STALE"] = CNT_IMPORT_STALE;
      end
      foreach (names[n]) begin
        $display("quiet reference: %s %0d", n, env.counters[names[n]]);
        if (env.counters[names[n]] == 0) env.fail($sformatf("no %s count in the reference run", n));
      end
      marks = narrow ? 1 : 3;
      if (env.counters[CNT_IMPORT_STALE] < marks) begin
        env.fail($sformatf("IMPORT_STALE %0d in the reference run, %0d marks were placed",
                           env.counters[CNT_IMPORT_STALE], marks));
      end
    endfunction

    // the same quiet stimulus from reset under every gating setting
    task test_cg_quiet(bit narrow);
      std::process self;
      string       seed_state;
      int          phase;
      gating_t     settings[$];
      int          units[4];
      quiet_plan_t plan;
      port_event_t reference[$];
      int          errors_before;
      int          differ;
      int          failed;

      cg_settings(settings);
      settings.push_back('{"CG_CTRL 0", 0, cg_value(0, 0), cg_value(0, 0)});
      foreach (units[k]) units[k] = int'($urandom_range(0, NUM_UNITS - 1));
      for (int k = 0; k < 4; k += 2) begin
        settings.push_back('{$sformatf("CG_FORCE of unit %0d, then of unit %0d", units[k], units[k + 1]),
                            0, cg_value(1, 1 << units[k]), cg_value(1, 1 << units[k + 1])});
      end
      quiet_draw(narrow, plan);
      quiet_show(plan);

      imports(0, 8'h00);
      knobs.lm_ready_percent  = 100;
      knobs.exp_ready_percent = 100;
      knobs.lt_enable         = !narrow;
      knobs.lt_log2           = QUIET_LIVE_LOG2;
      knobs.delayed_enable    = !narrow;
      env.ctrl_extra[CTRL_TAG_EN]        = !narrow;
      env.ctrl_extra[CTRL_SNAP_PERIODIC] = !narrow;
      env.ctrl_extra[CTRL_GATE_RISE]     = !narrow;
      env.ctrl_extra[CTRL_GATE_FALL]     = !narrow;
      env.bring_up();

      @(posedge vif.clk);
      phase         = int'(vif.cycle % 32);
      self          = std::process::self();
      seed_state    = self.get_randstate();
      errors_before = 0;
      failed        = 0;
      foreach (settings[s]) begin
        bit [31:0] extra;
        extra          = env.ctrl_extra;
        errors_before += env.errors + env.apb.errors_seen;
        disable fork;
        do @(posedge vif.clk); while (int'(vif.cycle % 32) != phase);
        self.set_randstate(seed_state);
        env            = new(vif, knobs);
        env.ctrl_extra = extra;
        quiet_run(settings[s], plan);
        cg_summary(settings[s].name, port_events);
        if (s == 0) begin
          reference = port_events;
          quiet_check_reach(narrow);
          continue;
        end
        differ = compare_ports(settings[s].name, port_events, reference);
        $display("quiet: %s, %0d port events differ from the reference", settings[s].name, differ);
        if (differ > 0) failed++;
      end
      env.errors += errors_before;
      $display("quiet: %0d of %0d gating settings differ from the reference", failed,
               settings.size() - 1);
    endtask
