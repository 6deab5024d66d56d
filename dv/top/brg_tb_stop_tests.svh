// =============================================================================
// brg_tb_stop_tests.svh : import singles held when RUN clears
// =============================================================================

    task stop_tests(string name, output bit known);
      known = 1;
      case (name)
        "stop_held_single": test_stop_held_single();
        default:            known = 0;
      endcase
      if (known) $display("%s: ended at clock %0d", name, vif.cycle);
    endtask

    // =========================================================================
    // Held single
    // =========================================================================
    localparam int     HELD_LATENCY     = 300;
    localparam int     HELD_STALE_LIMIT = 5000;
    localparam longint HELD_AHEAD       = 100000;
    localparam int     HELD_ENERGY      = 12000;
    localparam int     HELD_STOP_FIRST  = 20;
    localparam int     HELD_STOP_LOW    = 4;
    localparam int     HELD_STOP_HIGH   = 60;
    localparam int     HELD_QUIET       = 512;
    localparam int     UNCHECKED        = -1;

    // Clocks are counted from R, the first clock with RUN set
    typedef struct {
      int              index;
      longint unsigned preset;
      int              crystal;
      int              beat_clock;
      int              stop_clock;
    } held_case_t;

    function held_case_t held_draw(int index, int distance);
      held_case_t c;
      c.index      = index;
      c.preset     = {32'($urandom), 32'($urandom)} & COARSE_MASK;
      c.crystal    = (int'($urandom_range(1, 15)) << 11) | int'($urandom_range(0, 2047));
      c.beat_clock = int'($urandom_range(1, 2));
      c.stop_clock = c.beat_clock + distance;
      return c;
    endfunction

    // PE_BUSY counts gate clocks rather than traffic
    function int held_counter(int index, int lm_words);
      case (index)
        CNT_PE_BUSY:        return UNCHECKED;
        CNT_IMPORT_SINGLES: return 1;
        CNT_IMPORT_DISCARD: return 1;
        CNT_LM_WORDS:       return lm_words;
        default:            return 0;
      endcase
    endfunction

    // ---- one run from reset -----------------------------------------------------
    task held_run(held_case_t c);
      bit [31:0]       status;
      bit [31:0]       value;
      bit [LINK_W-1:0] data;
      longint unsigned run_clock;
      longint unsigned stop_cycle;
      longint unsigned single_time;
      int              idle_clocks;
      int              expected;

      $display("held single: import %0d, TIME_PRESET 0x%011h, crystal 0x%04h, single in R+%0d, RUN cleared in R+%0d",
               c.index, c.preset, c.crystal, c.beat_clock, c.stop_clock);
      foreach (env.imp[i]) env.imp[i].hold_external = 1;
      env.start();
      env.reset(4);

      // settings
      preset_time(c.preset);
      env.reg_write(reg_addr_t'(REG_IMPORT_CFG + 4 * c.index),
                    (32'(1) << IMPORT_EN) | (32'(1) << IMPORT_OWNED));
      env.reg_write(REG_SORT_LATENCY, 32'(HELD_LATENCY));
      env.reg_write(REG_STALE_LIMIT, 32'(HELD_STALE_LIMIT));
      env.reg_write(REG_CTRL, 32'(1) << CTRL_RUN);
      run_clock = vif.cycle + 1;

      // one single far ahead of the merge
      stale_wait(run_clock, c.beat_clock - 1, "single");
      single_time = ((vif.now + 1 + HELD_AHEAD) & COARSE_MASK) << FRAC_W;
      data = env.imp[c.index].beat(LINK_SINGLE, single_time, c.crystal, HELD_ENERGY);
      vif.s_imp_tdata[c.index*LINK_W+:LINK_W] <= data;
      vif.s_imp_tvalid[c.index]                <= 1'b1;
      @(posedge vif.clk);
      if (vif.s_imp_tready[c.index] !== 1'b1) begin
        env.fail($sformatf("import %0d not ready for its single in clock R+%0d", c.index,
                           c.beat_clock));
      end
      vif.s_imp_tvalid[c.index] <= 1'b0;

      // stop
      stale_run_write(run_clock, c.stop_clock, REG_CTRL, 32'd0, "RUN clear");
      stop_cycle = vif.cycle;

      // drain
      env.wait_idle();
      idle_clocks = int'(vif.cycle - stop_cycle);
      repeat (HELD_QUIET) @(posedge vif.clk);
      env.apb.read(REG_STATUS, status);
      if (status != STATUS_AFTER_RESET) begin
        env.fail($sformatf("import %0d: STATUS 0x%08h %0d clocks after IDLE was first read, expected 0x%08h",
                           c.index, status, HELD_QUIET, STATUS_AFTER_RESET));
      end

      // counters
      for (int i = 0; i < NUM_CNT_USED; i++) begin
        env.apb.read_counter(i, value);
        expected = held_counter(i, env.lm.words.size());
        if (expected != UNCHECKED && value != 32'(expected)) begin
          env.fail($sformatf("import %0d: counter %0d reads %0d, expected %0d", c.index, i, value,
                             expected));
        end
      end

      // port output: the format word of the RUN rise, and sorter watermarks alone
      if (env.lm.words.size() != 1 || env.lm.words[0][63:62] != LM_TAG ||
          env.lm.words[0][61:58] != TAG_FORMAT) begin
        env.fail($sformatf("import %0d: %0d list-mode words, expected the format word alone",
                           c.index, env.lm.words.size()));
        foreach (env.lm.words[w]) $display("  list-mode word 0x%016h", env.lm.words[w]);
      end
      foreach (env.exp.beats[b]) begin
        if (env.exp.beats[b][LINK_TYPE_LSB+:2] != LINK_WATERMARK) begin
          env.fail($sformatf("import %0d: export beat 0x%032h is not a watermark", c.index,
                             env.exp.beats[b]));
        end
      end
      $display("held single: import %0d, IDLE read %0d clocks after the stop, %0d export watermarks",
               c.index, idle_clocks, env.exp.beats.size());
    endtask

    // =========================================================================
    // Test
    // =========================================================================
    // Every import in turn from reset, in an order drawn from the seed. The first stop
    // comes 20 clocks after the single, the others at drawn distances.
    task test_stop_held_single();
      int         order[$];
      int         distance;
      int         errors_before;
      held_case_t c;

      knobs.lm_ready_percent  = 100;
      knobs.exp_ready_percent = 100;
      for (int i = 0; i < NUM_IMPORTS; i++) order.push_back(i);
      order.shuffle();
      errors_before = 0;
      foreach (order[k]) begin
        distance = (k == 0) ? HELD_STOP_FIRST : int'($urandom_range(HELD_STOP_LOW, HELD_STOP_HIGH));
        c = held_draw(order[k], distance);
        errors_before += env.errors + env.apb.errors_seen;
        disable fork;
        env = new(vif, knobs);
        held_run(c);
      end
      env.errors += errors_before;
    endtask
