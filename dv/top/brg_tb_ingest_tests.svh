// =============================================================================
// brg_tb_ingest_tests.svh : strobe timing, ingest thresholds and table edges
// =============================================================================

    task ingest_tests(string name, output bit known);
      known = 1;
      case (name)
        "strobe_spacing":   test_strobe_spacing();
        "strobe_errors":    test_strobe_errors();
        "strobe_run_edges": test_strobe_run_edges();
        "reset_mid_strobe": test_reset_mid_strobe();
        "table_edges":      test_table_edges();
        "cd_build_edges":   test_cd_build_edges();
        default:            known = 0;
      endcase
      if (known) $display("%s: ended at clock %0d", name, vif.cycle);
    endtask

    // =========================================================================
    // Settings
    // =========================================================================
    localparam int INGEST_TRIG   = 120;
    localparam int INGEST_REARM  = 60;
    localparam int INGEST_STEP   = 400;
    localparam int INGEST_FREEZE = 16;
    localparam int INGEST_SETTLE = 120;

    // strobe gaps of the spacing segments, one per block (block 6 takes changing gaps)
    int spacing_gaps[NUM_BLOCKS] = '{4, 5, 6, 7, 9, 12, 4, 16};

    // =========================================================================
    // Forced block sums
    // =========================================================================
    // A forced strobe of excess e on every lane gives the block sum 4e plus the part
    // that the settled baselines leave, which this returns from the model's baselines.
    function int settled_offset(int block);
      int diff;
      diff = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        diff += (int'($floor(env.scanner.pedestal[4*block+c] + 0.5)) << 4) -
                env.model.ingest.baseline[4*block+c];
      end
      return diff >>> 4;
    endfunction

    // Sums near the trigger, re-arm and tail limits on one block, in stages that each
    // start from settled baselines and end with them settled again. A flagged strobe
    // gets a TDC hit and an import partner. The trigger counts that the stage is
    // written for are returned with the number of strobes it forces.
    localparam int THRESHOLD_STAGES = 5;

    function int threshold_stage(int block, int stage, output int triggers, output int tails);
      forced_t f[$];
      int offset;
      offset   = settled_offset(block);
      triggers = 0;
      tails    = 0;
      case (stage)
        // one below the trigger level, then exactly at it
        0: begin
          f.push_back(level(INGEST_TRIG - 1 - offset));
          repeat (40) f.push_back(level(0));
          f.push_back(level(INGEST_TRIG - offset, 0, 1, 1));
          triggers = 1;
        end

        // re-arm needs a sum below REARM_THRESH, so the second peak cannot fire
        1: begin
          f.push_back(level(INGEST_TRIG - offset, 0, 1, 1));
          repeat (3) f.push_back(level(INGEST_REARM - offset));
          f.push_back(level(INGEST_TRIG - offset));
          f.push_back(level(INGEST_REARM - offset));
          f.push_back(level(INGEST_REARM - 1 - offset));
          repeat (40) f.push_back(level(0));
          f.push_back(level(INGEST_TRIG - offset, 0, 1, 1));
          triggers = 2;
        end

        // Rises above PILEUP_STEP in the two strobes after a trigger find the tail
        // trigger blocked, a flat strobe allows it, a rise of exactly PILEUP_STEP
        // does not fire, and the rise one above it does.
        2: begin
          f.push_back(level(500 - offset, 0, 1, 1));
          f.push_back(level(501 + INGEST_STEP - offset));
          f.push_back(level(502 + 2 * INGEST_STEP - offset));
          f.push_back(level(502 + 2 * INGEST_STEP - offset));
          f.push_back(level(502 + 3 * INGEST_STEP - offset));
          f.push_back(level(503 + 4 * INGEST_STEP - offset));
          f.push_back(level(503 + 4 * INGEST_STEP - offset));
          triggers = 1;
          tails    = 1;
        end

        // at re-arm the baselines freeze, and just below it, once the hold has run
        // out, they follow the sum
        3: begin
          repeat (3) f.push_back(level(INGEST_REARM - offset));
          repeat (30) f.push_back(level(INGEST_REARM - 1 - offset));
        end

        // a stretch above re-arm lifts the freeze after FREEZE_MAX strobes
        default: begin
          repeat (2 * INGEST_FREEZE) f.push_back(level(INGEST_REARM + 10 - offset));
        end
      endcase
      repeat (INGEST_SETTLE) f.push_back(level(0));
      foreach (f[i]) env.scanner.forced[block].push_back(f[i]);
      return f.size();
    endfunction

    // waits until every forced strobe and every queued gap has been used
    task wait_schedule();
      while (env.adc.gaps.size() > 0) @(posedge vif.clk);
      foreach (env.scanner.forced[b]) begin
        while (env.scanner.forced[b].size() > 0) @(posedge vif.clk);
      end
      repeat (8) @(posedge vif.clk);
    endtask

    // BASELINE read back entry by entry against the model's baselines
    task compare_baselines(string when);
      int data[$];
      int wrong;
      env.apb.table_read(TBL_BASELINE, 0, TBL_BASELINE_SIZE, data);
      wrong = 0;
      foreach (data[l]) begin
        if (data[l] == env.model.ingest.baseline[l]) continue;
        if (wrong < 8) begin
          env.fail($sformatf("%s: BASELINE[%0d] reads 0x%04h, model 0x%04h", when, l, data[l],
                             env.model.ingest.baseline[l]));
        end
        wrong++;
      end
      $display("%s: BASELINE[0] 0x%04h, BASELINE[31] 0x%04h, %0d of %0d entries wrong", when,
               data[0], data[TBL_BASELINE_SIZE-1], wrong, TBL_BASELINE_SIZE);
    endtask

    // A TBL_DATA access of BASELINE while RUN is set ends with PSLVERR and leaves
    // TBL_ADDR where it was. A write at idle completes and changes nothing.
    task baseline_while_running();
      bit [31:0] value;
      env.apb.write(REG_TBL_SEL, 32'(TBL_BASELINE));
      env.apb.write(REG_TBL_ADDR, 32'd5);
      env.apb.read(REG_TBL_DATA, value, 1);
      env.apb.write(REG_TBL_DATA, 32'h0000_1234, 1);
      env.apb.read(REG_TBL_DATA, value, 1);
      env.apb.read(REG_TBL_ADDR, value);
      if (value != 32'd5) env.fail($sformatf("TBL_ADDR reads %0d after refused accesses, written 5", value));
    endtask

    task baseline_write_ignored();
      int held[$];
      int seen[$];
      int data[$];
      env.apb.table_read(TBL_BASELINE, 0, TBL_BASELINE_SIZE, held);
      data.delete();
      repeat (TBL_BASELINE_SIZE) data.push_back(32'h0000_5a5a);
      env.apb.table_write(TBL_BASELINE, 0, data);
      env.apb.table_read(TBL_BASELINE, 0, TBL_BASELINE_SIZE, seen);
      foreach (seen[l]) begin
        if (seen[l] != held[l]) begin
          env.fail($sformatf("BASELINE[%0d] changed from 0x%04h to 0x%04h by a write", l,
                             held[l], seen[l]));
        end
      end
      if (env.apb.table_refusals > 0) env.fail("a BASELINE access at idle was refused");
    endtask

    // the model's trigger counts against those the patterns were written for
    function void expect_patterns(string name, int triggers, int tails);
      $display("%s: model %0d triggers, %0d tail triggers, patterns %0d and %0d", name,
               env.model.ingest.triggers, env.model.ingest.tail_triggers, triggers, tails);
      if (env.model.ingest.triggers != triggers || env.model.ingest.tail_triggers != tails) begin
        env.fail($sformatf("%s: the patterns gave %0d triggers and %0d tail triggers, written for %0d and %0d",
                           name, env.model.ingest.triggers, env.model.ingest.tail_triggers,
                           triggers, tails));
      end
    endfunction

    // E_LOW is 0, so that the small sums near the trigger level make singles as well
    task ingest_setup();
      imports(1, 8'h01);
      knobs.pileup_percent = 0;
      knobs.reject_both    = 0;
      knobs.noise_sigma    = 0.0;
      knobs.drift_codes    = 0.0;
      knobs.e_low          = 0;
      env.bring_up();
      env.scanner.noise_on = 0;
      env.adc.scheduled    = 1;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        env.reg_write(reg_addr_t'(REG_TRIG_THRESH + 4 * b), 32'(INGEST_TRIG));
        env.reg_write(reg_addr_t'(REG_REARM_THRESH + 4 * b), 32'(INGEST_REARM));
      end
      env.reg_write(REG_PILEUP_STEP, 32'(INGEST_STEP));
      env.reg_write(REG_FREEZE_MAX, 32'(INGEST_FREEZE));
      repeat (4 * INGEST_SETTLE) @(posedge vif.clk);
    endtask

    // =========================================================================
    // Strobe spacing
    // =========================================================================
    // The threshold patterns on each block in turn, with the strobes of each block's
    // segment a fixed number of clocks apart, and the last segment with gaps that change
    // every strobe. BASELINE is refused while running and then read against the model.
    task test_strobe_spacing();
      int triggers;
      int tails;
      int all_triggers;
      int all_tails;
      int strobes;
      ingest_setup();
      env.set_run(1);
      all_triggers = 0;
      all_tails    = 0;
      foreach (spacing_gaps[b]) begin
        for (int stage = 0; stage < THRESHOLD_STAGES; stage++) begin
          strobes = threshold_stage(b, stage, triggers, tails);
          all_triggers += triggers;
          all_tails    += tails;
          for (int i = 0; i < strobes; i++) begin
            if (b == NUM_BLOCKS - 2) env.adc.gaps.push_back(4 + (i * 7) % 9);
            else env.adc.gaps.push_back(spacing_gaps[b]);
          end
          wait_schedule();
        end
        $display("strobe spacing: block %0d done at clock %0d", b, vif.cycle);
      end
      baseline_while_running();
      env.drain_and_check();
      expect_patterns("strobe spacing", all_triggers, all_tails);
      compare_baselines("strobe spacing");
      baseline_write_ignored();
    endtask

    // =========================================================================
    // Strobe errors
    // =========================================================================
    // Strobes one to three clocks after an accepted one are ignored and counted, and
    // the next strobe four clocks after the accepted one is taken. The ignored strobes
    // carry full-scale samples, so a strobe taken in error would trigger every block.
    task test_strobe_errors();
      // gaps of close strobes, each run ending on one accepted strobe, runs ended by 0
      int close_runs[$] = '{1, 3, 0, 2, 2, 0, 3, 1, 0, 1, 1, 1, 1, 0, 3, 3, 0, 2, 5, 0, 1, 2, 4, 0,
                            3, 4, 0};
      bit [31:0] irq_status;
      int triggers;
      int tails;
      int all_triggers;
      int all_tails;
      int strobes;
      int next;
      int expected;
      ingest_setup();
      env.reg_write(REG_IRQ_MASK, 32'(1) << IRQ_STROBE_ERR);

      // close strobes with RUN clear count as well
      env.adc.gaps = '{4, 2, 2, 4, 1, 3};
      wait_schedule();
      if (env.adc.ignored != 2) env.fail($sformatf("%0d strobes expected ignored, 2 planned", env.adc.ignored));
      expect_counter(CNT_STROBE_ERR, env.adc.ignored, "STROBE_ERR with RUN clear");
      if (vif.irq !== 1'b1) env.fail("irq low after STROBE_ERR with the interrupt enabled");
      env.apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_STROBE_ERR);
      repeat (4) @(posedge vif.clk);
      env.apb.read(REG_IRQ_STATUS, irq_status);
      if (irq_status[IRQ_STROBE_ERR]) env.fail("IRQ_STATUS.STROBE_ERR set after its clear");
      if (vif.irq !== 1'b0) env.fail("irq high after IRQ_STATUS was cleared");

      // the threshold stages on two blocks, every third accepted strobe after close ones
      env.set_run(1);
      next         = 0;
      all_triggers = 0;
      all_tails    = 0;
      for (int b = 2; b < 4; b++) begin
        for (int stage = 0; stage < THRESHOLD_STAGES; stage++) begin
          strobes = threshold_stage(b, stage, triggers, tails);
          all_triggers += triggers;
          all_tails    += tails;
          for (int i = 0; i < strobes; i++) begin
            if (i % 3 != 0) begin
              env.adc.gaps.push_back(4);
              continue;
            end
            while (close_runs[next % close_runs.size()] != 0) begin
              env.adc.gaps.push_back(close_runs[next % close_runs.size()]);
              next++;
            end
            next++;
          end
          wait_schedule();
        end
      end
      expected = env.adc.ignored;
      $display("strobe errors: %0d strobes ignored, %0d driven in all", expected, env.adc.strobes);
      expect_counter(CNT_STROBE_ERR, expected, "STROBE_ERR");
      env.apb.read(REG_IRQ_STATUS, irq_status);
      if (!irq_status[IRQ_STROBE_ERR]) env.fail("IRQ_STATUS.STROBE_ERR clear after close strobes");
      if (vif.irq !== 1'b1) env.fail("irq low after close strobes with the interrupt enabled");
      if (env.adc.ignored_in_reset != 0) env.fail("a strobe fell in reset");
      env.drain_and_check();
      check_counter_now(CNT_STROBE_ERR, expected, "STROBE_ERR at the end");
      expect_patterns("strobe errors", all_triggers, all_tails);
      compare_baselines("strobe errors");
    endtask

    task check_counter_now(int index, int expected, string name);
      if (env.counters[index] != 32'(expected)) begin
        env.fail($sformatf("%s reads %0d, expected %0d", name, env.counters[index], expected));
      end
    endtask

    // =========================================================================
    // RUN edges between strobes
    // =========================================================================
    // RUN falls and rises with the access phase of its CTRL write ending in each of the
    // four clocks of the strobe period. A sum above re-arm is held across the fall.
    // While RUN is clear a peak leaves no record but disarms the block, and the sum is
    // held above re-arm across the rise, so a peak after the rise must not fire.
    localparam int EDGE_HOLD = 115;
    localparam int EDGE_PEAK = INGEST_TRIG + 100;

    task run_edge_write(bit run, int phase);
      while ((vif.cycle + 2) % 4 != phase) @(posedge vif.clk);
      env.set_run(run);
    endtask

    task test_strobe_run_edges();
      localparam int BLOCK = 5;
      int offset;
      int triggers;
      ingest_setup();
      env.set_run(1);
      triggers = 0;
      for (int phase = 0; phase < 4; phase++) begin
        // a single with RUN set, and time for its pair to form
        offset = settled_offset(BLOCK);
        env.scanner.forced[BLOCK].push_back(level(INGEST_TRIG - offset, 0, 1, 1));
        repeat (INGEST_SETTLE) env.scanner.forced[BLOCK].push_back(level(0));
        triggers++;
        wait_schedule();
        repeat (4500) @(posedge vif.clk);

        // the fall in a stretch just above re-arm
        offset = settled_offset(BLOCK);
        repeat (12) env.scanner.forced[BLOCK].push_back(level(INGEST_REARM + 5 - offset));
        while (env.scanner.forced[BLOCK].size() > 6) @(posedge vif.clk);
        run_edge_write(0, phase);
        $display("strobe RUN edges: RUN clear at clock %0d, phase %0d", vif.cycle, phase);

        // with RUN clear a peak that disarms, then a level above re-arm over the rise
        repeat (INGEST_SETTLE) env.scanner.forced[BLOCK].push_back(level(0));
        wait_schedule();
        offset = settled_offset(BLOCK);
        env.scanner.forced[BLOCK].push_back(level(EDGE_PEAK - offset));
        repeat (10) env.scanner.forced[BLOCK].push_back(level(EDGE_HOLD - offset));
        while (env.scanner.forced[BLOCK].size() > 7) @(posedge vif.clk);
        run_edge_write(1, (phase + 1) % 4);
        $display("strobe RUN edges: RUN set at clock %0d, phase %0d", vif.cycle, (phase + 1) % 4);
        env.scanner.forced[BLOCK].push_back(level(EDGE_PEAK - offset));
        repeat (2) env.scanner.forced[BLOCK].push_back(level(EDGE_HOLD - offset));
        repeat (INGEST_SETTLE) env.scanner.forced[BLOCK].push_back(level(0));
        wait_schedule();
      end
      repeat (4500) @(posedge vif.clk);
      env.drain_and_check();
      expect_patterns("strobe RUN edges", triggers, 0);
      compare_baselines("strobe RUN edges");
    endtask

    // =========================================================================
    // Reset in the clock of a strobe
    // =========================================================================
    // rst_n falls in the clock in which a strobe is high, for one and for two clocks.
    // In the last round a strobe is accepted, rst_n is low for the clock after it, and
    // the strobe in the first clock after the reset, two clocks after the accepted one,
    // must be taken as the first strobe and not counted in STROBE_ERR.
    task test_reset_mid_strobe();
      localparam int BLOCK = 6;
      int offset;
      longint unsigned released;
      ingest_setup();
      env.set_run(1);
      for (int round = 0; round < 3; round++) begin
        wait_schedule();
        if (round < 2) begin
          while (vif.cycle % 4 != 3) @(posedge vif.clk);
          reset_for(round + 1);
        end else begin
          while (vif.cycle % 4 != 0) @(posedge vif.clk);
          env.adc.gaps = '{4, 2};
          repeat (4) @(posedge vif.clk);
          reset_for(1);
        end
        released = vif.cycle;
        restart_reset_round();
        $display("reset mid-strobe: round %0d released at clock %0d, %0d strobes in reset so far",
                 round, released, env.adc.ignored_in_reset);
        expect_counter(CNT_STROBE_ERR, 0, "STROBE_ERR after reset");

        // a single well after the release
        env.set_run(1);
        offset = settled_offset(BLOCK);
        env.scanner.forced[BLOCK].push_back(level(INGEST_TRIG - offset, 0, 1, 1));
        repeat (INGEST_SETTLE) env.scanner.forced[BLOCK].push_back(level(0));
        wait_schedule();
        repeat (4500) @(posedge vif.clk);
      end
      if (env.adc.ignored_in_reset != 2) begin
        env.fail($sformatf("%0d strobes fell in reset, 2 planned", env.adc.ignored_in_reset));
      end
      if (env.adc.ignored != 0) env.fail($sformatf("%0d strobes ignored outside reset", env.adc.ignored));
      env.drain_and_check();
      check_counter_now(CNT_STROBE_ERR, 0, "STROBE_ERR at the end");
      expect_patterns("reset mid-strobe", 1, 0);
      compare_baselines("reset mid-strobe");
    endtask

    // register settings of the ingest tests again after a reset
    task restart_reset_round();
      restart_after_reset();
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        env.reg_write(reg_addr_t'(REG_TRIG_THRESH + 4 * b), 32'(INGEST_TRIG));
        env.reg_write(reg_addr_t'(REG_REARM_THRESH + 4 * b), 32'(INGEST_REARM));
      end
      env.reg_write(REG_PILEUP_STEP, 32'(INGEST_STEP));
      env.reg_write(REG_FREEZE_MAX, 32'(INGEST_FREEZE));
      repeat (4 * INGEST_SETTLE) @(posedge vif.clk);
    endtask

    // =========================================================================
    // COEF and FINE edges
    // =========================================================================
    // addresses at the table ends and on both sides of slot and block borders
    int coef_edges[$] = '{0, 1, 30, 31, 32, 33, 94, 95, 96, 97, 478, 479, 480, 481, 510, 511};
    int fine_edges[$] = '{0, 1, 126, 127, 128, 129, 383, 384, 895, 896, 1022, 1023};
    int edge_values[$] = '{16'h8000, 16'h7fff, 16'hffff, 16'h0000, 16'h0001, 16'hfffe, 16'h5555,
                           16'haaaa};

    // TBL_ADDR after a run of accesses, and a refused access at the table size
    task table_end_access(bit [3:0] sel, string name, int size);
      bit [31:0] value;
      env.apb.write(REG_TBL_SEL, 32'(sel));
      env.apb.write(REG_TBL_ADDR, 32'(size));
      env.apb.write(REG_TBL_DATA, 32'h0000_0123, 1);
      env.apb.read(REG_TBL_DATA, value, 1);
      env.apb.read(REG_TBL_ADDR, value);
      if (value != 32'(size)) env.fail($sformatf("%s: TBL_ADDR reads %0d after refused accesses at %0d", name, value, size));
    endtask

    // entries read one by one against the mirror, with TBL_ADDR advanced by each
    task check_edge_entries(bit [3:0] sel, string name, int addrs[$], int expected[$]);
      int one[$];
      bit [31:0] next;
      foreach (addrs[i]) begin
        env.apb.table_read(sel, addrs[i], 1, one);
        env.apb.read(REG_TBL_ADDR, next);
        if (one[0] != expected[i]) begin
          env.fail($sformatf("%s[%0d] reads 0x%08h, expected 0x%08h", name, addrs[i], one[0], expected[i]));
        end
        if (next != 32'(addrs[i] + 1)) begin
          env.fail($sformatf("%s: TBL_ADDR reads %0d after a read at %0d", name, next, addrs[i]));
        end
      end
    endtask

    function int coef_mirror(int addr);
      return env.mcfg.coef[addr / MAX_TAPS][addr % MAX_TAPS];
    endfunction

    // a general kernel of 32 taps in a slot, each tap its own value near the reference
    task load_edge_kernel(int slot, int skew);
      int coef[$];
      int desc[$];
      int sumh;
      sumh = 0;
      for (int k = 0; k < MAX_TAPS; k++) begin
        coef.push_back(env.kernel_coef(k) + ((k % 2 == 1) ? skew : -skew) + k);
        sumh += coef[k];
      end
      desc.push_back((int'(KERNEL_GENERAL) << DESC_TYPE_LSB) | ((MAX_TAPS - 1) << DESC_LEN_LSB) |
                     (KERNEL_OFFSET << DESC_OFFSET_LSB) | (int'(NOUT_2) << DESC_NOUT_LSB) |
                     (KERNEL_SHIFT << DESC_SHIFT_LSB));
      desc.push_back(sumh & 32'h3f_ffff);
      env.table_write(TBL_COEF, slot * MAX_TAPS, coef);
      env.table_write(TBL_DESC, slot * 2, desc);
    endtask

    // Edge entries written singly and in bursts that cross the borders, read back
    // singly, the full tables compared, and the ends of both tables refused. Slots 0 and
    // 15 then hold the kernels of blocks 0 and 7, FINE keeps the edge values, and
    // photons on codes 0, 1, 126 and 127 of the border blocks use them in one run.
    task test_table_edges();
      int data[$];
      int expected[$];
      int value;
      int codes[4] = '{0, 1, 126, 127};
      int blocks[4] = '{0, 1, 6, 7};
      longint unsigned t;
      int n;

      imports(1, 8'h01);
      knobs.pileup_percent = 0;
      env.bring_up();

      // COEF holds unknown values from power-up, so it is filled first
      data.delete();
      repeat (TBL_COEF_SIZE) data.push_back(int'($urandom_range(0, 65535)));
      env.table_write(TBL_COEF, 0, data);

      // COEF: single writes, then bursts over each border, read back sign-extended
      foreach (coef_edges[i]) begin
        env.table_write(TBL_COEF, coef_edges[i], '{edge_values[i % edge_values.size()]});
      end
      expected.delete();
      foreach (coef_edges[i]) expected.push_back(coef_mirror(coef_edges[i]));
      check_edge_entries(TBL_COEF, "COEF", coef_edges, expected);
      for (int border = MAX_TAPS; border < TBL_COEF_SIZE; border += 7 * MAX_TAPS) begin
        data = '{16'h8001, 16'h7ffe, 16'hc000, 16'h3fff};
        env.table_write(TBL_COEF, border - 2, data);
      end
      env.table_write(TBL_COEF, TBL_COEF_SIZE - 2, '{16'hffff, 16'h8000});
      table_end_access(TBL_COEF, "COEF", TBL_COEF_SIZE);
      expected.delete();
      foreach (env.mcfg.coef[slot, k]) expected.push_back(env.mcfg.coef[slot][k]);
      compare_table("COEF", TBL_COEF, 0, TBL_COEF_SIZE, expected);

      // FINE: the same, read back zero-extended
      foreach (fine_edges[i]) begin
        env.table_write(TBL_FINE, fine_edges[i], '{edge_values[(i + 3) % edge_values.size()]});
      end
      expected.delete();
      foreach (fine_edges[i]) expected.push_back(int'(env.mcfg.fine[fine_edges[i]]));
      check_edge_entries(TBL_FINE, "FINE", fine_edges, expected);
      for (int border = CD_BINS; border < TBL_FINE_SIZE; border += CD_BINS) begin
        data = '{16'hfffe, 16'hffff, 16'h0000, 16'h0001};
        env.table_write(TBL_FINE, border - 2, data);
      end
      env.table_write(TBL_FINE, TBL_FINE_SIZE - 2, '{16'hffff, 16'h0000});
      env.table_write(TBL_FINE, 0, '{16'hffff, 16'h8000});
      table_end_access(TBL_FINE, "FINE", TBL_FINE_SIZE);
      expected.delete();
      foreach (env.mcfg.fine[a]) expected.push_back(int'(env.mcfg.fine[a]));
      compare_table("FINE", TBL_FINE, 0, TBL_FINE_SIZE, expected);

      // kernels in the first and last slots
      load_edge_kernel(0, 40);
      load_edge_kernel(KERNEL_SLOTS - 1, 25);
      env.load_kernel(KERNEL_SLOT, KERNEL_TAPS, KERNEL_OFFSET, KERNEL_SHIFT);
      env.reg_write(REG_BLOCK_KERNEL, {4'(KERNEL_SLOTS - 1), {6{4'(KERNEL_SLOT)}}, 4'(0)});
      check_edge_entries(TBL_COEF, "COEF", '{0, MAX_TAPS - 1, TBL_COEF_SIZE - MAX_TAPS, TBL_COEF_SIZE - 1},
                         '{coef_mirror(0), coef_mirror(MAX_TAPS - 1),
                           coef_mirror(TBL_COEF_SIZE - MAX_TAPS), coef_mirror(TBL_COEF_SIZE - 1)});

      // photons on the edge codes of the border blocks, each with a partner
      env.set_run(1);
      t = vif.now + 400;
      t = t - ((t - longint'(env.scanner.strobe_phase)) & 3);
      n = 0;
      for (int pass = 0; pass < 2; pass++) begin
        foreach (blocks[i]) begin
          foreach (codes[j]) begin
            photon(blocks[i], 16 * (3 + 2 * j) + 4 + 3 * i + pass, 511.0, t, (codes[j] << 5) + 16);
            remote(0, t + 1, 300, 505.0);
            t += 200;
            n++;
          end
        end
      end
      while (coarse_diff(vif.now, t + 400) < 0) @(posedge vif.clk);
      env.drain_and_check();
      value = 0;
      foreach (env.model.local_q[i]) begin
        if (((env.model.local_q[i].crystal >> 8) & 7) inside {0, 1, 6, 7}) value++;
      end
      $display("table edges: %0d singles of the border blocks for %0d photons", value, n);
      if (value < n - 2) env.fail($sformatf("table edges: %0d singles for %0d photons", value, n));
    endtask

    // =========================================================================
    // Code-density builds at the table ends
    // =========================================================================
    // Block 7 counts its own hits with CD_LOG2 written below the range, which must
    // stop at 2^12, and block 0 gets written bins that fill 2^24 with CD_LOG2 written
    // above it. Each build is read back with the other blocks' entries unchanged, and
    // photons then take their fractions from the built entries in the same run.
    task cd_build_block(int block, int log2_used, string label);
      int built[CD_BINS];
      int kept[$];
      int data[$];
      bit [31:0] irq_status;
      env.apb.table_read(TBL_FINE, 0, TBL_FINE_SIZE, kept);
      env.reg_write(REG_CMD, 32'(1) << CMD_CD_BUILD);
      env.wait_idle();
      env.apb.read(REG_IRQ_STATUS, irq_status);
      if (irq_status[IRQ_CMD_IGNORED]) env.fail($sformatf("%s: CD_BUILD ignored at idle", label));
      cd_expect_build(block, log2_used, label, built);
      env.apb.table_read(TBL_FINE, 0, TBL_FINE_SIZE, data);
      foreach (data[a]) begin
        if (a / CD_BINS == block) begin
          if (data[a] != built[a % CD_BINS]) begin
            env.fail($sformatf("%s: FINE[%0d] reads %0d, bin centre %0d", label, a, data[a],
                               built[a % CD_BINS]));
          end
        end else if (data[a] != kept[a]) begin
          env.fail($sformatf("%s: FINE[%0d] of block %0d changed from %0d to %0d", label, a,
                             a / CD_BINS, kept[a], data[a]));
        end
      end
      $display("%s: FINE[%0d] %0d, FINE[%0d] %0d", label, block * CD_BINS, built[0],
               block * CD_BINS + CD_BINS - 1, built[CD_BINS-1]);
    endtask

    task test_cd_build_edges();
      localparam int HIT_BLOCK   = 7;
      localparam int WRITE_BLOCK = 0;
      localparam int TOTAL       = 4096;
      bit [31:0] status;
      bit [31:0] value;
      int counts[$];
      int codes[5] = '{0, 1, 63, 126, 127};
      int blocks[3] = '{HIT_BLOCK, WRITE_BLOCK, HIT_BLOCK - 1};
      longint unsigned t;
      tdc_word_t w;
      int code;
      int n;

      imports(1, 8'h01);
      knobs.pileup_percent = 0;
      env.bring_up();

      // CD_LOG2 5 reads back as written and counts to 2^12
      env.reg_write(REG_CD_BLOCK, 32'(HIT_BLOCK));
      env.reg_write(REG_CD_LOG2, 32'd5);
      env.apb.read(REG_CD_LOG2, value);
      if (value != 32'd5) env.fail($sformatf("CD_LOG2 reads %0d, written 5", value));
      env.reg_write(REG_CMD, 32'(1) << CMD_CD_CLEAR);
      env.model.tdc.cd_clear();
      env.wait_idle();
      env.ctrl_extra = 32'(1) << CTRL_CD_MODE;
      env.set_run(1);
      t = vif.now + 20;
      for (int k = 0; k < TOTAL + 40; k++) begin
        code = (k % 5 == 0) ? ((k / 5) % 2) * 127 : (k * 29) % CD_BINS;
        w.word = {3'(HIT_BLOCK), 7'(code), 22'(t + k)};
        w.due  = t + k + 2;
        env.scanner.tdc_q.push_back(w);
        if (k % 16 == 0) begin
          w.word = {3'(HIT_BLOCK - 1), 7'(127 - (k / 16) % 8), 22'(t + k)};
          env.scanner.tdc_q.push_back(w);
        end
      end
      while (env.scanner.tdc_q.size() > 0) @(posedge vif.clk);
      repeat (20) @(posedge vif.clk);
      env.apb.read(REG_STATUS, status);
      if (!status[STATUS_CD_DONE]) env.fail($sformatf("STATUS 0x%08h: CD_DONE clear at 2^12 hits", status));
      if (env.model.tdc.cd_total != TOTAL || !env.model.tdc.cd_done) begin
        env.fail($sformatf("model: code-density total %0d, done %0b", env.model.tdc.cd_total,
                           env.model.tdc.cd_done));
      end
      env.ctrl_extra = '0;
      env.set_run(0);
      repeat (env.mcfg.sort_latency + 1056 + 2 * env.mcfg.wm_interval) @(posedge vif.clk);
      env.wait_idle();
      env.apb.table_read(TBL_CDHIST, 0, CD_BINS, counts);
      foreach (counts[c]) begin
        if (counts[c] != env.model.tdc.cd_bins[c]) begin
          env.fail($sformatf("CDHIST[%0d] reads %0d, model %0d", c, counts[c], env.model.tdc.cd_bins[c]));
        end
      end
      cd_build_block(HIT_BLOCK, 12, "build of counted hits at CD_LOG2 5");

      // CD_LOG2 31 is used as 24, on written bins of 2^24 in all
      env.reg_write(REG_CD_BLOCK, 32'(WRITE_BLOCK));
      env.reg_write(REG_CD_LOG2, 32'd31);
      env.reg_write(REG_CMD, 32'(1) << CMD_CD_CLEAR);
      env.model.tdc.cd_clear();
      env.wait_idle();
      counts.delete();
      for (int c = 0; c < CD_BINS; c++) begin
        counts.push_back((1 << 17) + ((c % 2 == 1) ? 1 : -1) * (4099 + 37 * (c / 2)));
        env.model.tdc.cd_bins[c] = counts[c];
      end
      env.apb.table_write(TBL_CDHIST, 0, counts);
      cd_build_block(WRITE_BLOCK, 24, "build of written bins at CD_LOG2 31");

      // photons on the edge codes of the built blocks and of the block beside them
      env.set_run(1);
      t = vif.now + 400;
      t = t - ((t - longint'(env.scanner.strobe_phase)) & 3);
      n = 0;
      foreach (blocks[i]) begin
        foreach (codes[j]) begin
          photon(blocks[i], 16 * (2 + 2 * j) + 5 + i, 511.0, t, (codes[j] << 5) + 16);
          remote(0, t + 1, 300, 505.0);
          t += 200;
          n++;
        end
      end
      while (coarse_diff(vif.now, t + 400) < 0) @(posedge vif.clk);
      env.drain_and_check();
      $display("cd build edges: %0d singles for %0d photons", env.model.local_q.size(), n);
      if (env.model.local_q.size() < n - 1) env.fail("cd build edges: photons lost before the match");
    endtask
