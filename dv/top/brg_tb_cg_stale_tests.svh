// =============================================================================
// brg_tb_cg_stale_tests.svh : stale marks under every gating setting
// =============================================================================

    task cg_stale_tests(string name, output bit known);
      known = 1;
      case (name)
        "cg_stale_quiet":  test_cg_stale_quiet();
        "cg_stale_random": test_cg_stale_random();
        default:           known = 0;
      endcase
      if (known) $display("%s: ended at clock %0d", name, vif.cycle);
    endtask

    // =========================================================================
    // Stale case
    // =========================================================================
    localparam int STALE_WM_CLOCK    = 5;
    localparam int STALE_READ_LEAD   = 19;
    localparam int STALE_READ_TAIL   = 24;
    localparam int STALE_SCAN_CLOCKS = 20000;
    localparam int EXCHANGE_UNIT     = 7;
    localparam int NO_IMPORT         = -1;
    localparam int LEVEL_IRQ         = 12;  // bit of irq in the recorded levels

    localparam bit [31:0] RUN_TAGS = (32'(1) << CTRL_RUN) | (32'(1) << CTRL_TAG_EN);

    // Clocks are counted from R, the first clock with RUN set after the last RUN rise.
    // A write clock of 0 means no write.
    typedef struct {
      longint unsigned preset;
      int              latency;
      int              limit;
      int              wm_interval;
      int              tag_interval;
      int              lagging;
      int              sector;
      int              offset;
      int              silent;
      reg_addr_t       write_reg;
      int              write_value;
      int              write_clock;
      int              switch_clock;
      int              first_run;
      int              gap;
    } stale_case_t;

    typedef struct {
      int        first_set[NUM_IMPORTS];
      int        irq_rise;
      bit [31:0] stale_count;
    } stale_outcome_t;

    function string stale_case_text(stale_case_t c);
      string text;
      string written;
      text = $sformatf("TIME_PRESET 0x%011h, SORT_LATENCY %0d, STALE_LIMIT %0d, WM_INTERVAL %0d, TAG_INTERVAL %0d, import %0d watermark at now - L - %0d",
                       c.preset, c.latency, c.limit, c.wm_interval, c.tag_interval, c.lagging,
                       c.offset);
      if (c.silent != NO_IMPORT) text = {text, $sformatf(", import %0d silent", c.silent)};
      if (c.write_clock > 0) begin
        written = (c.write_reg == REG_STALE_LIMIT) ? "STALE_LIMIT" : "SORT_LATENCY";
        text = {text, $sformatf(", %s %0d written at R+%0d", written, c.write_value,
                                c.write_clock)};
      end
      if (c.first_run > 0) begin
        text = {text, $sformatf(", RUN set for %0d clocks and clear for %0d before R", c.first_run,
                                c.gap)};
      end
      if (c.switch_clock > 0) text = {text, $sformatf(", CG_CTRL switched at R+%0d", c.switch_clock)};
      return text;
    endfunction

    // ---- expected clocks ----------------------------------------------------------
    // registers in force in a clock, new from the second clock after the access phase
    // of the write, and from the third for an import whose frontier is invalid
    function int stale_value_at(stale_case_t c, reg_addr_t addr, int clock, int settle);
      if (c.write_clock > 0 && c.write_reg == addr && clock >= c.write_clock + settle) begin
        return c.write_value;
      end
      return (addr == REG_STALE_LIMIT) ? c.limit : c.latency;
    endfunction

    // First clock in which the frontier of the lagging import, the watermark of clock
    // R+5, is below (now - L - STALE_LIMIT) << 12. The frontier is counted from now of R.
    function int lagging_stale_clock(stale_case_t c);
      int frontier;
      frontier = STALE_WM_CLOCK - c.latency - c.offset;
      for (int clock = STALE_WM_CLOCK + 1; clock < STALE_SCAN_CLOCKS; clock++) begin
        if (frontier < clock - stale_value_at(c, REG_SORT_LATENCY, clock, 2) -
                       stale_value_at(c, REG_STALE_LIMIT, clock, 2)) begin
          return clock;
        end
      end
      return STALE_SCAN_CLOCKS;
    endfunction

    // First clock in which since_start of the silent import exceeds STALE_LIMIT.
    // since_start may count R as its first period or as none, so the clock is open by
    // one in each direction.
    function void silent_stale_clocks(stale_case_t c, output int low, output int high);
      low  = STALE_SCAN_CLOCKS;
      high = STALE_SCAN_CLOCKS;
      for (int clock = STALE_SCAN_CLOCKS - 1; clock >= 0; clock--) begin
        if (clock + 1 > stale_value_at(c, REG_STALE_LIMIT, clock, 3)) low = clock;
        if (clock - 1 > stale_value_at(c, REG_STALE_LIMIT, clock, 3)) high = clock;
      end
    endfunction

    function void stale_expectation(stale_case_t c, output int low[NUM_IMPORTS],
                                    output int high[NUM_IMPORTS]);
      foreach (low[i]) begin
        low[i]  = NO_IMPORT;
        high[i] = NO_IMPORT;
      end
      low[c.lagging]  = lagging_stale_clock(c);
      high[c.lagging] = low[c.lagging];
      if (c.silent != NO_IMPORT) silent_stale_clocks(c, low[c.silent], high[c.silent]);
    endfunction

    // ---- one run ---------------------------------------------------------------------
    // wait until clock R + offset has just ended
    task stale_wait(longint unsigned run_clock, int offset, string what);
      if (vif.cycle > run_clock + longint'(offset)) begin
        env.fail($sformatf("stimulus: %s due in clock R+%0d, already at R+%0d", what, offset,
                           int'(vif.cycle - run_clock)));
      end
      while (vif.cycle < run_clock + longint'(offset)) @(posedge vif.clk);
    endtask

    task stale_run_write(longint unsigned run_clock, int clock, reg_addr_t addr, bit [31:0] value,
                         string what);
      stale_wait(run_clock, clock - 2, what);
      env.reg_write(addr, value);
      if (vif.cycle != run_clock + longint'(clock)) env.fail($sformatf("stimulus: %s late", what));
    endtask

    task stale_run(gating_t g, stale_case_t c, output stale_outcome_t o);
      int                   low[NUM_IMPORTS];
      int                   high[NUM_IMPORTS];
      int                   first_read;
      int                   last_read;
      int                   read_clocks[$];
      bit [31:0]            reads[$];
      bit [31:0]            status;
      bit [31:0]            irq_status;
      bit [LINK_W-1:0]      data;
      longint unsigned      run_clock;
      longint unsigned      watermark;

      env.imp[c.lagging].hold_external = 1;
      env.imp[c.lagging].sector        = c.sector;
      env.start();
      vif.test_cg_en <= g.test_mode;
      fork
        record_ports();
      join_none
      reset_for(4);
      env.wait_clearing_pass();

      // settings
      env.reg_write(REG_CG_CTRL, g.first);
      preset_time(c.preset);
      env.reg_write(REG_SORT_LATENCY, 32'(c.latency));
      env.reg_write(REG_STALE_LIMIT, 32'(c.limit));
      env.reg_write(REG_WM_INTERVAL, 32'(c.wm_interval));
      env.reg_write(REG_TAG_INTERVAL, 32'(c.tag_interval));
      env.reg_write(reg_addr_t'(REG_IMPORT_CFG + 4 * c.lagging),
                    (32'(1) << IMPORT_EN) | (32'(1) << IMPORT_OWNED) |
                    (32'(c.sector) << IMPORT_SECTOR_LSB));
      if (c.silent != NO_IMPORT) begin
        env.reg_write(reg_addr_t'(REG_IMPORT_CFG + 4 * c.silent),
                      (32'(1) << IMPORT_EN) | (32'((c.sector + 3) % 16) << IMPORT_SECTOR_LSB));
      end
      env.reg_write(REG_IRQ_MASK, 32'(1) << IRQ_IMPORT_STALE);

      // RUN, with a short run before when the case asks for it
      if (c.first_run > 0) begin
        env.reg_write(REG_CTRL, RUN_TAGS);
        repeat (c.first_run) @(posedge vif.clk);
        env.reg_write(REG_CTRL, 32'(1) << CTRL_TAG_EN);
        repeat (c.gap) @(posedge vif.clk);
      end
      env.reg_write(REG_CTRL, RUN_TAGS);
      run_clock = vif.cycle + 1;

      // one watermark in clock R+5, then a silent link
      stale_wait(run_clock, STALE_WM_CLOCK - 1, "watermark");
      watermark = ((((vif.now + 1 - longint'(c.latency) - longint'(c.offset)) & COARSE_MASK)
                    << FRAC_W) & TIME_MASK);
      data = env.imp[c.lagging].beat(LINK_WATERMARK, watermark, 0, 0);
      vif.s_imp_tdata[c.lagging*LINK_W+:LINK_W] <= data;
      vif.s_imp_tvalid[c.lagging]                <= 1'b1;
      @(posedge vif.clk);
      if (vif.s_imp_tready[c.lagging] !== 1'b1) begin
        env.fail($sformatf("import %0d not ready for its watermark in clock R+%0d", c.lagging,
                           STALE_WM_CLOCK));
      end
      vif.s_imp_tvalid[c.lagging] <= 1'b0;

      // gating switch and register write while the merge is quiet
      if (c.switch_clock > 0) stale_run_write(run_clock, c.switch_clock, REG_CG_CTRL, g.second,
                                              "CG_CTRL switch");
      if (c.write_clock > 0) stale_run_write(run_clock, c.write_clock, c.write_reg,
                                             32'(c.write_value), "register write");

      // STATUS back to back around the marks
      stale_expectation(c, low, high);
      first_read = STALE_SCAN_CLOCKS;
      last_read  = 0;
      foreach (low[i]) begin
        if (low[i] == NO_IMPORT) continue;
        if (low[i] - STALE_READ_LEAD < first_read) first_read = low[i] - STALE_READ_LEAD;
        if (high[i] + MARK_LAST + STALE_READ_TAIL > last_read) begin
          last_read = high[i] + MARK_LAST + STALE_READ_TAIL;
        end
      end
      if (int'(vif.cycle - run_clock) + 2 > first_read) first_read = int'(vif.cycle - run_clock) + 2;
      stale_wait(run_clock, first_read - 2, "first STATUS read");
      while (vif.cycle < run_clock + longint'(last_read)) begin
        env.apb.read(REG_STATUS, status);
        read_clocks.push_back(int'(vif.cycle - run_clock));
        reads.push_back(status);
      end

      // counter and interrupt, and the clock that a read samples
      repeat (8) @(posedge vif.clk);
      env.apb.read_counter(CNT_IMPORT_STALE, o.stale_count);
      env.apb.read(REG_IRQ_STATUS, irq_status);
      measure_read_offset();
      repeat (8) @(posedge vif.clk);

      foreach (o.first_set[i]) begin
        o.first_set[i] = NO_IMPORT;
        foreach (reads[r]) begin
          if (reads[r][STATUS_IMPORT_STALE + i]) begin
            o.first_set[i] = read_clocks[r];
            break;
          end
        end
      end
      o.irq_rise = NO_IMPORT;
      foreach (port_events[e]) begin
        if (port_events[e].kind == PORT_LEVELS && port_events[e].data[LEVEL_IRQ]) begin
          o.irq_rise = int'(port_events[e].clock + env.reset_cycle - run_clock);
          break;
        end
      end
      stale_check(g, low, high, read_clocks, reads, o, irq_status);
    endtask

    // ---- the specification ------------------------------------------------------------
    // STATUS shows a mark one to six clocks after its condition first holds. IRQ_STATUS
    // takes the rising edge of the STATUS bit in its own clock or the next, and irq
    // follows a clock later.
    function void stale_check(gating_t g, int low[NUM_IMPORTS], int high[NUM_IMPORTS],
                              int read_clocks[$], bit [31:0] reads[$], stale_outcome_t o,
                              bit [31:0] irq_status);
      int sampled;
      int marked;
      int irq_low;
      int irq_high;

      foreach (reads[r]) begin
        sampled = read_clocks[r] - read_offset;
        for (int i = 0; i < NUM_IMPORTS; i++) begin
          if (low[i] == NO_IMPORT ? reads[r][STATUS_IMPORT_STALE + i] :
              reads[r][STATUS_IMPORT_STALE + i] ? sampled < low[i] + MARK_FIRST :
                                                   sampled > high[i] + MARK_LAST) begin
            env.fail($sformatf("%s: STATUS 0x%08h read in clock R+%0d, import %0d due from R+%0d to R+%0d",
                               g.name, reads[r], read_clocks[r], i, low[i], high[i]));
          end
        end
      end

      marked   = 0;
      irq_low  = STALE_SCAN_CLOCKS;
      irq_high = STALE_SCAN_CLOCKS;
      foreach (low[i]) begin
        if (low[i] == NO_IMPORT) continue;
        marked++;
        if (low[i] + MARK_FIRST + 1 < irq_low) irq_low = low[i] + MARK_FIRST + 1;
        if (high[i] + MARK_LAST + 2 < irq_high) irq_high = high[i] + MARK_LAST + 2;
      end
      if (o.irq_rise < irq_low || o.irq_rise > irq_high) begin
        env.fail($sformatf("%s: irq rises in clock R+%0d, expected R+%0d to R+%0d", g.name,
                           o.irq_rise, irq_low, irq_high));
      end
      if (!irq_status[IRQ_IMPORT_STALE]) env.fail($sformatf("%s: IRQ_STATUS.IMPORT_STALE clear", g.name));
      if (o.stale_count != 32'(marked)) begin
        env.fail($sformatf("%s: IMPORT_STALE counter reads %0d, expected %0d", g.name, o.stale_count,
                           marked));
      end
    endfunction

    function string stale_outcome_text(stale_case_t c, stale_outcome_t o);
      string text;
      text = $sformatf("IMPORT_STALE[%0d] first set in the read at R+%0d", c.lagging, o.first_set[c.lagging]);
      if (c.silent != NO_IMPORT) begin
        text = {text, $sformatf(", IMPORT_STALE[%0d] at R+%0d", c.silent, o.first_set[c.silent])};
      end
      return {text, $sformatf(", irq rises at R+%0d, IMPORT_STALE counter %0d", o.irq_rise,
                              o.stale_count)};
    endfunction

    // ---- one case under every gating setting ------------------------------------------
    // Each run starts from one saved random state and on one clock phase. Every port
    // event, mark and irq rise must fall in the same clock as in the reference.
    task stale_compare(stale_case_t c, gating_t settings[$], output int failed);
      std::process    self;
      string          seed_state;
      int             phase;
      int             errors_before;
      int             differ;
      int             low[NUM_IMPORTS];
      int             high[NUM_IMPORTS];
      port_event_t    reference[$];
      stale_outcome_t outcome;
      stale_outcome_t expected;

      stale_expectation(c, low, high);
      $display("stale case: %s", stale_case_text(c));
      $display("stale case: import %0d behind from R+%0d%s", c.lagging, low[c.lagging],
               (c.silent == NO_IMPORT) ? "" :
               $sformatf(", import %0d past STALE_LIMIT from R+%0d to R+%0d", c.silent,
                         low[c.silent], high[c.silent]));

      // The first run begins with the same four-clock reset as the others, so the
      // reset from time 0 is released for a clock before it.
      env.start();
      repeat (4) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      @(posedge vif.clk);
      phase         = int'(vif.cycle % 32);
      self          = std::process::self();
      seed_state    = self.get_randstate();
      errors_before = 0;
      failed        = 0;
      foreach (settings[s]) begin
        errors_before += env.errors + env.apb.errors_seen;
        disable fork;
        do @(posedge vif.clk); while (int'(vif.cycle % 32) != phase);
        self.set_randstate(seed_state);
        env = new(vif, knobs);
        stale_run(settings[s], c, outcome);
        $display("%s: %s", settings[s].name, stale_outcome_text(c, outcome));
        cg_summary(settings[s].name, port_events);
        if (s == 0) begin
          reference = port_events;
          expected  = outcome;
          continue;
        end
        differ = compare_ports(settings[s].name, port_events, reference);
        if (outcome != expected) begin
          env.fail($sformatf("%s: %s, reference %s", settings[s].name, stale_outcome_text(c, outcome),
                             stale_outcome_text(c, expected)));
          differ++;
        end
        if (differ > 0) failed++;
      end
      env.errors += errors_before;
      $display("stale case: %0d of %0d gating settings differ from the reference", failed,
               settings.size() - 1);
    endtask

    // the reference, then gates held open in each way, with no switch during the run
    function void stale_settings(output gating_t settings[$]);
      settings.delete();
      settings.push_back('{"reference", 0, cg_value(1, 0), cg_value(1, 0)});
      settings.push_back('{"test_cg_en high", 1, cg_value(1, 0), cg_value(1, 0)});
      settings.push_back('{"CG_ENABLE clear", 0, cg_value(0, 0), cg_value(0, 0)});
      settings.push_back('{"CG_FORCE brg_xchg", 0, cg_value(1, 1 << EXCHANGE_UNIT),
                            cg_value(1, 1 << EXCHANGE_UNIT)});
      settings.push_back('{"CG_FORCE all", 0, cg_value(1, CG_FORCE_ALL), cg_value(1, CG_FORCE_ALL)});
    endfunction

    // =========================================================================
    // Tests
    // =========================================================================
    // A lagging import whose last watermark trails by 32 periods is behind from clock
    // R+514, while the merge has nothing to move
    task test_cg_stale_quiet();
      stale_case_t c;
      gating_t     settings[$];
      int          failed;

      c.preset       = 44'h000_4000_0000;
      c.latency      = 145;
      c.limit        = 540;
      c.wm_interval  = 2376;
      c.tag_interval = 97;
      c.lagging      = 7;
      c.sector       = 5;
      c.offset       = 32;
      c.silent       = NO_IMPORT;
      c.write_reg    = REG_STALE_LIMIT;
      c.write_value  = 0;
      c.write_clock  = 0;
      c.switch_clock = 0;
      c.first_run    = 0;
      c.gap          = 0;
      stale_settings(settings);
      stale_compare(c, settings, failed);
    endtask

    function stale_case_t stale_draw();
      stale_case_t c;
      int          low[NUM_IMPORTS];
      int          high[NUM_IMPORTS];
      int          due;

      // half the presets put the wrap of the time base inside the run
      c.preset = ($urandom_range(0, 1) == 1) ? (COARSE_MASK - longint'($urandom_range(100, 1500))) :
                 ({32'($urandom), 32'($urandom)} & COARSE_MASK);
      c.latency      = int'($urandom_range(16, 700));
      c.limit        = int'($urandom_range(120, 1500));
      c.offset       = int'($urandom_range(0, (c.limit - 80 < 300) ? c.limit - 80 : 300));
      c.tag_interval = ($urandom_range(0, 2) == 0) ? 0 : int'($urandom_range(1, 300));
      c.lagging      = int'($urandom_range(0, NUM_IMPORTS - 1));
      c.sector       = int'($urandom_range(0, 15));
      c.silent       = ($urandom_range(0, 1) == 1) ?
                       (c.lagging + int'($urandom_range(1, NUM_IMPORTS - 1))) % NUM_IMPORTS :
                       NO_IMPORT;
      c.first_run    = 0;
      c.gap          = 0;
      if ($urandom_range(0, 1) == 1) begin
        c.first_run = int'($urandom_range(10, (c.limit - 20 < 200) ? c.limit - 20 : 200));
        c.gap       = int'($urandom_range(2, 60));
      end

      // the first mark, before any write
      c.write_clock  = 0;
      c.switch_clock = 0;
      c.write_reg    = REG_STALE_LIMIT;
      c.write_value  = 0;
      stale_expectation(c, low, high);
      due = STALE_SCAN_CLOCKS;
      foreach (low[i]) if (low[i] != NO_IMPORT && low[i] < due) due = low[i];

      // register write and gating switch between the watermark and the mark
      case ($urandom_range(0, 2))
        1: begin
          c.write_reg   = REG_STALE_LIMIT;
          c.write_value = int'($urandom_range(40, 2000));
        end
        2: begin
          c.write_reg   = REG_SORT_LATENCY;
          c.write_value = int'($urandom_range(16, 1200));
        end
        default: ;
      endcase
      if (c.write_value > 0) c.write_clock = int'($urandom_range(16, due - 24));
      c.switch_clock = int'($urandom_range(10, (c.write_clock > 0) ? c.write_clock - 4 : due - 24));

      // A narrow WM_INTERVAL keeps the merge busy. The first local watermark must come
      // after the lagging one, because an earlier one moves the merge output past it and
      // the lagging watermark is then dropped, so a short run before R stays inside it.
      if (c.write_clock == 0 && $urandom_range(0, 2) == 0) begin
        c.wm_interval = int'($urandom_range(40, 600));
      end else begin
        c.wm_interval = int'($urandom_range(2500, 8000));
      end
      if (c.first_run > 0 && c.wm_interval < c.first_run + c.gap + 40) begin
        c.wm_interval = c.first_run + c.gap + 40 + int'($urandom_range(0, 200));
      end
      return c;
    endfunction

    // Drawn cases, each under the reference, test_cg_en, CG_ENABLE clear, CG_FORCE of
    // brg_xchg and of every unit, and two random CG_FORCE settings that change at the
    // switch clock
    task test_cg_stale_random();
      localparam int ROUNDS = 12;
      stale_case_t c;
      gating_t     settings[$];
      gating_t     switched[$];
      int          failed;
      int          rounds_failed;

      rounds_failed = 0;
      for (int round = 0; round < ROUNDS; round++) begin
        c = stale_draw();
        stale_settings(settings);
        cg_settings(switched);
        settings.push_back(switched[2]);
        settings.push_back(switched[3]);
        $display("stale round %0d", round);
        stale_compare(c, settings, failed);
        if (failed > 0) rounds_failed++;
      end
      $display("stale: %0d of %0d rounds differ between gating settings", rounds_failed, ROUNDS);
    endtask
