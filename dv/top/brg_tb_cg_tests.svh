// =============================================================================
// brg_tb_cg_tests.svh : gating transparency and short reset tests
// =============================================================================

    task cg_tests(string name, output bit known);
      known = 1;
      case (name)
        "cg_transparency":      test_cg_transparency(0);
        "cg_transparency_live": test_cg_transparency(1);
        "reset_one_clock":      test_reset_one_clock();
        "reset_short_random":   test_reset_short_random();
        "reset_table_write":    test_reset_table_write();
        default:                known = 0;
      endcase
      if (known) $display("%s: ended at clock %0d", name, vif.cycle);
    endtask

    // =========================================================================
    // Port record
    // =========================================================================
    typedef struct {
      longint unsigned clock;
      int              kind;
      bit [127:0]      data;
    } port_event_t;

    localparam int PORT_LM     = 0;
    localparam int PORT_EXPORT = 1;
    localparam int PORT_APB    = 2;
    localparam int PORT_LEVELS = 3;
    localparam int PORT_KINDS  = 4;

    localparam string PORT_NAMES[PORT_KINDS] = '{"list-mode word", "export beat", "APB transfer",
                                                 "level change"};

    port_event_t port_events[$];

    // PE_BUSY is the one value that gating may change, in its register and its snapshot word
    function bit [LM_W-1:0] lm_comparable(bit [LM_W-1:0] word);
      if (word[63:62] == LM_SNAPSHOT && int'(word[61:56]) == CNT_PE_BUSY) word[31:0] = '0;
      return word;
    endfunction

    function bit [31:0] read_comparable(bit [15:0] addr, bit [31:0] data);
      if (addr == REG_CG_CTRL || addr == 16'(REG_COUNTER + 4 * CNT_PE_BUSY)) return '0;
      return data;
    endfunction

    // Every handshake, APB transfer and output level change, by clock after the release
    // of the last reset. The record restarts at every clock with rst_n low.
    task record_ports();
      longint unsigned origin;
      longint unsigned clock;
      bit [12:0]       levels;
      bit [12:0]       last_levels;
      bit [31:0]       rdata;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          port_events.delete();
          origin      = vif.cycle;
          last_levels = '1;
          continue;
        end
        clock = vif.cycle - origin;
        if (vif.m_lm_tvalid === 1'b1 && vif.m_lm_tready === 1'b1) begin
          port_events.push_back('{clock, PORT_LM, 128'(lm_comparable(vif.m_lm_tdata))});
        end
        if (vif.m_exp_tvalid === 1'b1 && vif.m_exp_tready === 1'b1) begin
          port_events.push_back('{clock, PORT_EXPORT, vif.m_exp_tdata});
        end
        if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1) begin
          rdata = vif.pwrite ? 32'd0 : read_comparable(vif.paddr, vif.prdata);
          port_events.push_back('{clock, PORT_APB, {vif.pwrite, vif.pslverr, vif.paddr, rdata}});
        end
        levels = {vif.irq, vif.pready, vif.pslverr, vif.m_lm_tvalid, vif.m_exp_tvalid,
                  vif.s_imp_tready};
        if (levels != last_levels) begin
          port_events.push_back('{clock, PORT_LEVELS, 128'(levels)});
        end
        last_levels = levels;
      end
    endtask

    function string port_data(port_event_t e);
      case (e.kind)
        PORT_LM:     return $sformatf("0x%016h", e.data[63:0]);
        PORT_EXPORT: return $sformatf("0x%032h", e.data);
        default:     return $sformatf("0x%0h", e.data);
      endcase
    endfunction

    function void port_events_of(port_event_t all[$], int kind, output port_event_t some[$]);
      some.delete();
      foreach (all[i]) if (all[i].kind == kind) some.push_back(all[i]);
    endfunction

    // Events of each kind compared in order, with the first differences shown
    function int compare_ports(string label, port_event_t seen[$], port_event_t expected[$]);
      port_event_t a[$];
      port_event_t b[$];
      int          differ;
      int          total;
      int          moved;
      int          shown;
      int          count;
      total = 0;
      for (int kind = 0; kind < PORT_KINDS; kind++) begin
        port_events_of(seen, kind, a);
        port_events_of(expected, kind, b);
        differ = 0;
        moved  = 0;
        shown  = 0;
        count  = (a.size() > b.size()) ? a.size() : b.size();
        for (int i = 0; i < count; i++) begin
          if (i < a.size() && i < b.size() && a[i] == b[i]) continue;
          differ++;
          if (i < a.size() && i < b.size() && a[i].data == b[i].data) moved++;
          if (shown < 6) begin
            if (i >= a.size()) begin
              $display("  %s: %s %0d %s at clock %0d in the reference is missing", label,
                       PORT_NAMES[kind], i, port_data(b[i]), b[i].clock);
            end else if (i >= b.size()) begin
              $display("  %s: %s %0d %s at clock %0d is not in the reference", label,
                       PORT_NAMES[kind], i, port_data(a[i]), a[i].clock);
            end else begin
              $display("  %s: %s %0d %s at clock %0d, reference %s at clock %0d", label,
                       PORT_NAMES[kind], i, port_data(a[i]), a[i].clock, port_data(b[i]),
                       b[i].clock);
            end
            shown++;
          end
        end
        if (differ > 0 && a.size() != b.size()) begin
          env.fail($sformatf("%s: %0d %ss against %0d in the reference", label, a.size(),
                             PORT_NAMES[kind], b.size()));
        end else if (differ > 0) begin
          env.fail($sformatf("%s: %0d of %0d %ss differ from the reference, %0d of them only in the clock",
                             label, differ, b.size(), PORT_NAMES[kind], moved));
        end
        total += differ;
      end
      return total;
    endfunction

    // =========================================================================
    // Gating transparency
    // =========================================================================
    localparam int CG_SEGMENTS      = 4;
    localparam int CG_SEGMENT_STEPS = 6;
    localparam int CG_STEP_CLOCKS   = 1000;
    localparam int CG_TAIL_CLOCKS   = 2500;
    localparam int CG_SWITCH_STEP   = 9;
    localparam int CG_LIVE_LOG2     = 18;
    localparam int CG_LIVE_LEAD     = 20000;
    localparam int CG_FORCE_ALL     = (1 << NUM_UNITS) - 1;

    typedef struct {
      string     name;
      bit        test_mode;
      bit [31:0] first;
      bit [31:0] second;
    } gating_t;

    typedef struct {
      bit live;
      bit randoms;
      bit recovery;
      bit tags;
      bit snapshots;
      bit compress;
      bit gate_edges;
    } cg_features_t;

    function bit [31:0] cg_value(bit enable, int force_bits);
      return (32'(force_bits & CG_FORCE_ALL) << CG_FORCE_LSB) | (32'(enable) << CG_ENABLE);
    endfunction

    // The reference gates every unit by its activity. The others hold gates open from
    // reset, and two of them change CG_CTRL in the middle of the run.
    function void cg_settings(output gating_t settings[$]);
      int force_bits[3];
      foreach (force_bits[i]) force_bits[i] = int'($urandom_range(1, CG_FORCE_ALL));
      if ($urandom_range(0, 1) == 1) force_bits[1] = 'hf41;
      settings.delete();
      settings.push_back('{"reference", 0, cg_value(1, 0), cg_value(1, 0)});
      settings.push_back('{"test_cg_en high", 1, cg_value(1, 0), cg_value(1, 0)});
      settings.push_back('{$sformatf("CG_ENABLE clear, then CG_FORCE 0x%03h", force_bits[0]), 0,
                          cg_value(0, 0), cg_value(1, force_bits[0])});
      settings.push_back('{$sformatf("CG_FORCE 0x%03h, then 0x%03h", force_bits[1], force_bits[2]),
                          0, cg_value(1, force_bits[1]), cg_value(1, force_bits[2])});
    endfunction

    // busy and quiet segments in turn
    task cg_rates(int segment);
      knobs.local_rate_khz  = (segment % 2 == 0) ? 2500 : 800;
      knobs.import_rate_khz = (segment % 2 == 0) ? 1500 : 500;
    endtask

    // One run of the stimulus from reset, under one gating setting. Tables keep their
    // contents through the reset, so they are loaded once before the first run.
    task cg_run(gating_t g, cg_features_t f);
      int              step;
      longint unsigned preset;

      cg_start(g);

      // settings
      env.configure();
      env.reg_write(REG_CG_CTRL, g.first);
      env.reg_write(REG_IRQ_MASK, 32'((1 << NUM_IRQ) - 1));
      env.reg_write(REG_WINDOW, 32'd16);
      env.reg_write(REG_DELAY_OFFSET, 32'd100);
      env.reg_write(REG_FLOOD_BLOCK, 32'd3);
      for (int s = 0; s < SPEC_SELECTS; s++) begin
        env.reg_write(reg_addr_t'(REG_SPEC_SEL + 4 * s),
                      (32'(1) << SPEC_SEL_EN) | 32'((s * 67 + 5) % 2048));
      end
      if (f.tags) env.reg_write(REG_TAG_INTERVAL, 32'd1500);
      if (f.snapshots) env.reg_write(REG_SNAP_INTERVAL, 32'd7000);
      if (f.compress) env.set_packing(1, 1, 10, 0, 5, 8, 300);
      env.reg_write(REG_CMD, (32'(1) << CMD_FLOOD_CLEAR) | (32'(1) << CMD_SPEC_CLEAR));
      env.wait_idle();
      if (f.live) begin
        preset = ((vif.now >> CG_LIVE_LOG2) + 3) << CG_LIVE_LOG2;
        preset_time(preset - CG_LIVE_LEAD);
      end

      // runs of busy and quiet traffic, with commands and gating edges on the way
      step = 0;
      for (int segment = 0; segment < CG_SEGMENTS; segment++) begin
        cg_rates(segment);
        env.set_run(1);
        env.scanner.start_at(vif.now + 64);
        env.traffic_now = vif.now;
        env.traffic_on  = 1;
        repeat (CG_SEGMENT_STEPS) begin
          repeat (CG_STEP_CLOCKS) @(posedge vif.clk);
          if (f.gate_edges && step % 2 == 1) vif.gate_in <= !vif.gate_in;
          if (step % 7 == 3) env.reg_write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
          if (step == CG_SWITCH_STEP) env.reg_write(REG_CG_CTRL, g.second);
          step++;
        end
        env.traffic_on = 0;
        repeat (CG_TAIL_CLOCKS) @(posedge vif.clk);
        env.set_run(0);
        env.wait_idle();
      end

      cg_read_back();
    endtask

    // Reset under one gating setting, with the port record restarted at the release
    task cg_start(gating_t g);
      env.start();
      vif.test_cg_en <= g.test_mode;
      fork
        record_ports();
      join_none
      env.reset();
      repeat (4) @(posedge vif.clk);
      env.adc.enable = 1;
      env.tdc.enable = 1;
      env.check_time();
    endtask

    // every register, the counters, and part of each histogram
    task cg_read_back();
      bit [31:0] value;
      int        data[$];
      for (int a = 0; a <= REG_WALK_CTRL; a += 4) begin
        if (a != REG_TBL_DATA) env.apb.read(reg_addr_t'(a), value);
      end
      for (int s = 0; s < SPEC_SELECTS; s++) env.apb.read(reg_addr_t'(REG_SPEC_SEL + 4 * s), value);
      for (int i = 0; i < NUM_CNT; i++) env.apb.read_counter(i, env.counters[i]);
      env.apb.table_read(TBL_FLOOD, 1024, 1024, data);
      env.apb.table_read(TBL_SPECTRA, 0, 512, data);
      repeat (8) @(posedge vif.clk);
    endtask

    function void cg_summary(string label, port_event_t events[$]);
      int counts[4];
      int lm_kinds[4];
      int live;
      foreach (counts[k]) counts[k] = 0;
      foreach (lm_kinds[k]) lm_kinds[k] = 0;
      live = 0;
      foreach (events[i]) begin
        counts[events[i].kind]++;
        if (events[i].kind == PORT_LM) begin
          lm_kinds[events[i].data[63:62]]++;
          if (brg_lm_monitor::is_live(events[i].data[63:0])) live++;
        end
      end
      $display("%s: %0d list-mode words (%0d prompt, %0d delayed, %0d tags with %0d live-time, %0d snapshot), %0d export beats, %0d APB transfers, %0d level changes",
               label, counts[PORT_LM], lm_kinds[LM_PROMPT], lm_kinds[LM_DELAYED], lm_kinds[LM_TAG],
               live, lm_kinds[LM_SNAPSHOT], counts[PORT_EXPORT], counts[PORT_APB],
               counts[PORT_LEVELS]);
    endfunction

    // The same stimulus from reset under every gating setting, each run from one saved
    // random state and on one clock phase, so that every stimulus thread draws the
    // same values. Every port event must fall in the same clock as in the reference.
    task test_cg_transparency(bit live);
      std::process  self;
      string        seed_state;
      int           phase;
      gating_t      settings[$];
      cg_features_t f;
      port_event_t  reference[$];
      int           errors_before;
      int           differ;
      int           failed;
      int           delayed;
      bit [31:0]    lm_words;

      // features of this seed
      f.live       = live;
      f.randoms    = live && ($urandom_range(0, 1) == 1);
      f.recovery   = !live && ($urandom_range(0, 2) == 0);
      f.tags       = ($urandom_range(0, 1) == 1);
      f.snapshots  = ($urandom_range(0, 1) == 1);
      f.compress   = ($urandom_range(0, 2) == 0);
      f.gate_edges = ($urandom_range(0, 1) == 1);
      cg_settings(settings);
      $display("transparency: LT_EN %0d, RS_EN %0d, ICS_EN %0d, tags %0d, snapshots %0d, compression %0d, gating edges %0d",
               f.live, f.randoms, f.recovery, f.tags, f.snapshots, f.compress, f.gate_edges);

      imports(3, 8'h05);
      knobs.lm_ready_percent  = 90;
      knobs.exp_ready_percent = 95;
      knobs.lt_enable         = f.live;
      knobs.lt_log2           = CG_LIVE_LOG2;
      knobs.rs_enable         = f.randoms;
      if (f.recovery) begin
        knobs.scatter_percent = 30;
        recovery_knobs(1);
      end
      if (f.tags) env.ctrl_extra[CTRL_TAG_EN] = 1'b1;
      if (f.snapshots) env.ctrl_extra[CTRL_SNAP_PERIODIC] = 1'b1;
      if (f.gate_edges) begin
        env.ctrl_extra[CTRL_GATE_RISE] = 1'b1;
        env.ctrl_extra[CTRL_GATE_FALL] = 1'b1;
      end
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
        cg_run(settings[s], f);
        cg_summary(settings[s].name, port_events);
        if (s == 0) begin
          reference     = port_events;
          lm_words      = env.counters[CNT_LM_WORDS];
          continue;
        end
        differ = compare_ports(settings[s].name, port_events, reference);
        $display("transparency: %s, %0d port events differ from the reference", settings[s].name,
                 differ);
        if (differ > 0) failed++;
      end
      env.errors += errors_before;
      $display("transparency: %0d of %0d gating settings differ from the reference", failed,
               settings.size() - 1);

      // the stimulus must reach the words under test
      delayed = 0;
      foreach (reference[i]) begin
        if (reference[i].kind == PORT_LM && reference[i].data[63:62] == LM_DELAYED) delayed++;
      end
      if (delayed < 5 && !f.compress) begin
        env.fail($sformatf("only %0d delayed words in the reference", delayed));
      end
      if (f.live && env.counters[CNT_LT_FRAMES] == 0) env.fail("no live-time frame swept");
      if (lm_words == 0) env.fail("no list-mode word in the reference");
    endtask

    // =========================================================================
    // Short resets
    // =========================================================================
    // rst_n low for exactly the given number of clocks, counted from the next edge, and
    // the environment's records restarted as at the end of env.reset()
    task reset_for(int clocks);
      vif.rst_n <= 1'b0;
      env.traffic_on = 0;
      foreach (env.imp[i]) env.imp[i].enable = 0;
      repeat (clocks) begin
        @(posedge vif.clk);
        env.apb.idle_bus();
      end
      env.model.reset();
      env.mcfg.reset_registers();
      env.model.check_registers_written(0);
      env.format_cycles.push_back(vif.cycle);
      env.format_values.push_back(1'b0);
      env.lm.words.delete();
      env.lm.nows.delete();
      env.lm.cycles.delete();
      env.exp.beats.delete();
      env.exp.nows.delete();
      foreach (env.imp[i]) env.imp[i].sent_any = 0;
      foreach (env.scanner.pulses[b]) env.scanner.pulses[b].delete();
      env.scanner.tdc_q.delete();
      foreach (env.scanner.remote_q[i]) env.scanner.remote_q[i].delete();
      vif.rst_n <= 1'b1;
      vif.now_offset = -longint'(vif.cycle) - 1;
      env.reset_cycle = vif.cycle;
    endtask

    // An APB transfer whose setup phase is the first clock after the reset: a read of ID,
    // a write of TAG_INTERVAL (TAG_EN is clear) that a later read must show, or a read of
    // STATUS, in which every unit but brg_live, whose clearing pass runs, holds no work.
    task first_clock_access(bit write, bit [31:0] value, bit status = 0);
      localparam bit [NUM_UNITS-1:0] IDLE_AFTER_RESET = ~(NUM_UNITS'(1) << 11);
      bit [31:0] seen;
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= write ? REG_TAG_INTERVAL : status ? REG_STATUS : REG_ID;
      vif.pwdata  <= write ? value : 32'd0;
      vif.pstrb   <= write ? 4'hf : 4'h0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (vif.pready !== 1'b1);
      if (vif.pslverr !== 1'b0) env.fail("PSLVERR on the first transfer after reset");
      if (status) begin
        if ((vif.prdata[STATUS_UNIT_IDLE+:NUM_UNITS] & IDLE_AFTER_RESET) !== IDLE_AFTER_RESET) begin
          env.fail($sformatf("STATUS reads 0x%08h in the first transfer after reset", vif.prdata));
        end
      end else if (!write && vif.prdata !== BRG_ID_VALUE) begin
        env.fail($sformatf("ID reads 0x%08h in the first transfer after reset", vif.prdata));
      end
      env.apb.idle_bus();
      if (write) begin
        env.apb.read(REG_TAG_INTERVAL, seen);
        if (seen != value) begin
          env.fail($sformatf("TAG_INTERVAL written in the first clock after reset reads 0x%08h, written 0x%08h",
                             seen, value));
        end
        env.apb.write(REG_TAG_INTERVAL, 32'd0);
      end
    endtask

    task restart_after_reset();
      env.wait_clearing_pass();
      env.check_time();
      env.configure();
    endtask

    // Sixteen triggers wait behind general kernels of 32 taps and four outputs (171
    // clocks each) with PILEUP_LEN 2 when rst_n falls for one clock. The queue is full
    // once the QUEUE_OVF interrupt rises.
    task test_reset_one_clock();
      localparam int QUEUE_SLOT = 9;
      longint unsigned t;
      int waited;
      imports(1, 8'h01);
      knobs.pileup_percent = 0;
      env.bring_up();
      env.load_kernel(QUEUE_SLOT, 32, KERNEL_OFFSET, KERNEL_SHIFT, KERNEL_GENERAL, NOUT_4);
      env.reg_write(REG_BLOCK_KERNEL, {8{4'(QUEUE_SLOT)}});
      env.reg_write(REG_PILEUP_LEN, 32'd2);
      env.reg_write(REG_IRQ_MASK, 32'(1) << IRQ_QUEUE_OVF);
      env.set_run(1);

      // pulse trains in every block, 30 strobes apart
      t = vif.now + 200;
      for (int k = 0; k < 12; k++) begin
        for (int b = 0; b < NUM_BLOCKS; b++) begin
          photon(b, (37 * k + 11 * b) % 256, 511.0, t + 120 * k + 13 * b, 0);
        end
      end
      waited = 0;
      while (vif.irq !== 1'b1 && waited < 3000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (vif.irq !== 1'b1) begin
        env.fail("the trigger queue did not fill");
        return;
      end
      $display("one-clock reset: queue full %0d clocks after the first pulse", int'(vif.now - t));

      reset_for(1);
      first_clock_access(0, 0);
      restart_after_reset();
      env.set_run(1);
      env.run_traffic(int'(40 * CLOCKS_PER_US));
      env.drain_and_check();
    endtask

    // resets of one and two clocks at random points of running traffic
    task test_reset_short_random();
      int clocks;
      int lead;
      imports(2, 8'h03);
      knobs.local_rate_khz = 1500;
      env.bring_up();
      for (int round = 0; round < 6; round++) begin
        env.set_run(1);
        env.scanner.start_at(vif.now + 64);
        env.traffic_now = vif.now;
        env.traffic_on  = 1;
        lead   = int'($urandom_range(300, 9000));
        clocks = int'($urandom_range(1, 2));
        repeat (lead) @(posedge vif.clk);
        $display("short reset %0d: %0d clocks of rst_n low, %0d clocks after RUN rose", round,
                 clocks, lead);
        reset_for(clocks);
        first_clock_access(round % 3 == 1, $urandom, round % 3 == 2);
        restart_after_reset();
      end
      env.set_run(1);
      env.run_traffic(int'(40 * CLOCKS_PER_US));
      env.drain_and_check();
    endtask

    // =========================================================================
    // Reset during a table write
    // =========================================================================
    // entries of the interrupted write, each either written or left as it was, and the
    // other entries of its word and next to it, which must keep their values
    typedef struct {
      bit [3:0] sel;
      string    name;
      int       target;
      int       others[$];
      int       mask;
      bit       signed_entry;
    } cut_case_t;

    function int table_value(cut_case_t c, int value);
      value = value & c.mask;
      if (c.signed_entry && value[15]) value = value | 32'hffff_0000;
      return value;
    endfunction

    // TBL_DATA write with rst_n low from access clock cut (1 is the first wait clock) for
    // hold clocks. A write that completes earlier is left to finish.
    task cut_table_write(cut_case_t c, int value, int cut, int hold, output bit completed);
      env.apb.write(REG_TBL_SEL, 32'(c.sel));
      env.apb.write(REG_TBL_ADDR, 32'(c.target));
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b1;
      vif.paddr   <= REG_TBL_DATA;
      vif.pwdata  <= 32'(value);
      vif.pstrb   <= 4'hf;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      completed = 0;
      for (int k = 1; k < cut; k++) begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) begin
          completed = 1;
          env.apb.idle_bus();
          break;
        end
      end
      reset_for(hold);
    endtask

    task test_reset_table_write();
      cut_case_t cases[$];
      cut_case_t c;
      int        one[$];
      int        old_values[int];
      int        data[$];
      int        word;
      int        slot;
      int        cut;
      int        hold;
      int        value;
      int        fresh;
      bit        completed;
      int        outcomes[2];

      imports(1, 8'h01);
      env.bring_up();

      // GAIN and SKEW share a word between the layers of a crystal, POSMAP between four
      // bins, COEF between two taps, FLOOD and SPECTRA between two bins
      word = int'($urandom_range(1, TBL_POSMAP_SIZE / 4 - 2));
      slot = int'($urandom_range(10, KERNEL_SLOTS - 1));
      cases.push_back('{TBL_GAIN, "GAIN", 2730, '{682, 2731, 2729}, 'hffff, 0});
      cases.push_back('{TBL_SKEW, "SKEW", 1321, '{3369, 1320, 1322}, 'hffff, 1});
      cases.push_back('{TBL_POSMAP, "POSMAP", 4 * word + 2, '{4 * word, 4 * word + 1, 4 * word + 3,
                                                            4 * word + 4}, 'h1ff, 0});
      cases.push_back('{TBL_COEF, "COEF", slot * MAX_TAPS + 5, '{slot * MAX_TAPS + 4,
                                                                 slot * MAX_TAPS + 6}, 'hffff, 1});
      cases.push_back('{TBL_FLOOD, "FLOOD", 1402, '{1403, 1401}, 'hffff, 0});
      cases.push_back('{TBL_SPECTRA, "SPECTRA", 2001, '{2000, 2002}, 'hffff, 0});

      outcomes = '{0, 0};
      for (int trial = 0; trial < 2 * cases.size(); trial++) begin
        c    = cases[trial % cases.size()];
        cut  = (trial < cases.size()) ? 1 : int'($urandom_range(2, 6));
        hold = int'($urandom_range(2, 5));

        // known values around the entry, then the write that the reset cuts
        old_values.delete();
        old_values[c.target] = (c.sel == TBL_GAIN) ? 'hefa9 : int'($urandom) & c.mask;
        foreach (c.others[i]) begin
          old_values[c.others[i]] = (c.sel == TBL_GAIN && c.others[i] == 2731) ? 'h5878 :
                                    int'($urandom) & c.mask;
        end
        foreach (old_values[a]) begin
          one = '{old_values[a]};
          if (c.sel inside {TBL_FLOOD, TBL_SPECTRA}) env.apb.table_write(c.sel, a, one);
          else env.table_write(c.sel, a, one);
        end
        fresh = (c.sel == TBL_GAIN) ? 'hc5f5 : (old_values[c.target] ^ 'h5a5) & c.mask;
        cut_table_write(c, fresh, cut, hold, completed);
        env.wait_clearing_pass();

        // the cut entry holds either value, the others theirs
        env.apb.table_read(c.sel, c.target, 1, data);
        value = data[0];
        if (value == table_value(c, fresh)) begin
          outcomes[1]++;
        end else if (value == table_value(c, old_values[c.target]) && !completed) begin
          outcomes[0]++;
        end else begin
          env.fail($sformatf("%s[%0d] reads 0x%0h after a write of 0x%0h cut by reset in access clock %0d, held 0x%0h before",
                             c.name, c.target, value, fresh, cut, old_values[c.target]));
        end
        $display("table write cut: %s[%0d] reads 0x%0h after a write of 0x%0h cut in access clock %0d for %0d clocks%s",
                 c.name, c.target, value, fresh, cut, hold, completed ? ", written before the cut" : "");
        foreach (c.others[i]) begin
          env.apb.table_read(c.sel, c.others[i], 1, data);
          if (data[0] != table_value(c, old_values[c.others[i]])) begin
            env.fail($sformatf("%s[%0d] reads 0x%0h after a write to %s[%0d] was cut, held 0x%0h",
                               c.name, c.others[i], data[0], c.name, c.target,
                               table_value(c, old_values[c.others[i]])));
          end
        end
        env.check_time();
      end
      $display("table write cut: %0d writes lost, %0d written", outcomes[0], outcomes[1]);
    endtask
