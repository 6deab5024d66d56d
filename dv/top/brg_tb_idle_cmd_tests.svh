// =============================================================================
// brg_tb_idle_cmd_tests.svh : STATUS.IDLE after commands with RUN clear
// =============================================================================

    task idle_cmd_tests(string name, output bit known);
      known = 1;
      case (name)
        "idle_snapshot_cmd": test_idle_snapshot_cmd();
        "idle_cmd_random":   test_idle_cmd_random();
        default:             known = 0;
      endcase
      if (known) $display("%s: ended at clock %0d", name, vif.cycle);
    endtask

    // =========================================================================
    // Settings
    // =========================================================================
    localparam int IDLE_SNAPSHOT_CLOCKS = 2 * NUM_CNT;
    localparam int IDLE_SETTLE          = 3;
    localparam int IDLE_HISTOGRAM_PASS  = 2048;
    localparam int IDLE_CD_BUILD_PASS   = 128;
    localparam int IDLE_SECOND_CASES    = 2;
    localparam int IDLE_ACTIONS         = 48;
    localparam int IDLE_BURST_READS     = 60;
    localparam int IDLE_SHOWN           = 8;

    // The specification gives no clock count for IDLE to set again once the work is
    // done, so the tests allow this many clocks.
    localparam int IDLE_RETURN          = 512;
    localparam int IDLE_WATCH           = 64;

    localparam bit [31:0] IDLE_ONLY_COMMANDS = (32'(1) << CMD_TIME_LOAD) |
                                               (32'(1) << CMD_FLOOD_CLEAR) |
                                               (32'(1) << CMD_SPEC_CLEAR) |
                                               (32'(1) << CMD_CD_BUILD) |
                                               (32'(1) << CMD_CD_CLEAR);
    localparam bit [31:0] IDLE_PASS_COMMANDS      = (32'(1) << CMD_FLOOD_CLEAR) |
                                               (32'(1) << CMD_SPEC_CLEAR) |
                                               (32'(1) << CMD_CD_BUILD) |
                                               (32'(1) << CMD_CD_CLEAR);

    localparam string IDLE_COMMAND_NAMES[7] = '{"TIME_LOAD", "SNAPSHOT", "FLOOD_CLEAR", "SPEC_CLEAR",
                                           "CD_BUILD", "CD_CLEAR", "CNT_CLEAR"};

    // =========================================================================
    // Records
    // =========================================================================
    typedef struct {
      longint unsigned cycle;
      bit [31:0]       value;
    } idle_read_t;

    // One action on the block. Clocks are testbench cycles, which a time load leaves
    // alone. A SNAPSHOT request is served by the snapshot of the given ordinal, and
    // accepted tells whether the IDLE-only part acts.
    typedef enum {IDLE_ACTION_COMMAND, IDLE_ACTION_TIME_SYNC, IDLE_ACTION_TABLE} idle_action_e;

    typedef struct {
      idle_action_e    kind;
      bit [31:0]       command;
      longint unsigned preset;
      longint unsigned access;
      bit              accepted;
      longint unsigned clear_until;
      int              snapshot;
      string           label;
    } idle_action_t;

    idle_read_t idle_reads[$];
    idle_action_t idle_actions[$];
    int           idle_first_word;
    int           idle_scanned;
    int           idle_seen;
    int           idle_snapshots;
    int           idle_pending;
    bit           idle_quiet;

    function string idle_command_label(bit [31:0] command);
      string label;
      label = "";
      for (int b = 0; b < 7; b++) begin
        if (!command[b]) continue;
        label = (label == "") ? IDLE_COMMAND_NAMES[b] : {label, "+", IDLE_COMMAND_NAMES[b]};
      end
      return label;
    endfunction

    function longint unsigned idle_word_cycle(int index);
      return env.lm.cycles[env.lm.cycles.size() - env.lm.words.size() + index];
    endfunction

    function int idle_snapshot_words(int first);
      int count;
      count = 0;
      for (int i = first; i < env.lm.words.size(); i++) begin
        if (env.lm.words[i][63:62] == LM_SNAPSHOT) count++;
      end
      return count;
    endfunction

    // clock of the last word of each snapshot since a list-mode index, in order
    function void idle_snapshot_ends(int first, output longint unsigned ends[$]);
      ends.delete();
      for (int i = first; i < env.lm.words.size(); i++) begin
        if (env.lm.words[i][63:62] == LM_SNAPSHOT && env.lm.words[i][61:56] == 6'(NUM_CNT - 1)) begin
          ends.push_back(idle_word_cycle(i));
        end
      end
    endfunction

    function int idle_words_after(int first, longint unsigned cycle);
      int count;
      count = 0;
      for (int i = first; i < env.lm.words.size(); i++) begin
        if (env.lm.words[i][63:62] == LM_SNAPSHOT && idle_word_cycle(i) > cycle) count++;
      end
      return count;
    endfunction

    task idle_read_status(output bit [31:0] status);
      env.apb.read(REG_STATUS, status);
      idle_reads.push_back('{vif.cycle, status});
    endtask

    // =========================================================================
    // SNAPSHOT command and the reads that follow it
    // =========================================================================
    task test_idle_snapshot_cmd();
      int failed;
      int cases;
      bit case_failed;
      imports(0, 8'h00);
      knobs.lm_ready_percent = 100;
      env.bring_up();
      failed = 0;
      cases  = 0;
      for (int gap = 0; gap <= 4; gap++) begin
        idle_snapshot_case(gap, 0, case_failed);
        failed += case_failed;
        cases++;
      end
      for (int round = 0; round < IDLE_SECOND_CASES; round++) begin
        idle_snapshot_case(int'($urandom_range(0, 4)), 1, case_failed);
        failed += case_failed;
        cases++;
      end
      $display("idle_snapshot_cmd: %0d of %0d cases fail", failed, cases);
    endtask

    // CMD write of SNAPSHOT, gap clocks, then STATUS back to back until IDLE has read set
    // for a while after the last snapshot word. With twice set, a second SNAPSHOT is
    // written once a few words of the first have left.
    task idle_snapshot_case(int gap, bit twice, output bit failed);
      string           label;
      bit [31:0]       status;
      idle_read_t    reads[$];
      longint unsigned access;
      longint unsigned second_access;
      longint unsigned last_word;
      longint unsigned set_again;
      longint unsigned limit;
      int              first_word;
      int              second_at;
      int              expected;
      int              words;
      int              seen;
      int              early;
      int              errors_before;
      int              set_index;
      int              cleared_index;

      label         = twice ? $sformatf("two snapshots, gap %0d", gap) : $sformatf("gap %0d", gap);
      errors_before = env.errors;
      expected      = twice ? 2 * NUM_CNT : NUM_CNT;
      second_at     = twice ? int'($urandom_range(4, NUM_CNT - 8)) : 0;
      second_access = 0;

      env.apb.read(REG_STATUS, status);
      if (status != STATUS_AFTER_RESET) begin
        env.fail($sformatf("%s: STATUS reads 0x%08h before the write, expected 0x%08h", label,
                           status, STATUS_AFTER_RESET));
      end

      // the write, then STATUS back to back
      first_word = env.lm.words.size();
      env.apb.write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
      access = vif.cycle;
      repeat (gap) @(posedge vif.clk);
      set_again = 0;
      limit     = access + 4 * IDLE_SNAPSHOT_CLOCKS + IDLE_RETURN;
      while (vif.cycle < limit) begin
        if (twice && second_access == 0 && idle_snapshot_words(first_word) >= second_at) begin
          env.apb.write(REG_CMD, 32'(1) << CMD_SNAPSHOT);
          second_access = vif.cycle;
        end
        env.apb.read(REG_STATUS, status);
        reads.push_back('{vif.cycle, status});
        if (set_again == 0 && status[STATUS_IDLE] && idle_snapshot_words(first_word) >= expected) begin
          set_again = vif.cycle;
        end
        if (set_again != 0 && vif.cycle >= set_again + IDLE_WATCH) break;
      end

      // list-mode words of the case
      words = env.lm.words.size() - first_word;
      seen  = idle_snapshot_words(first_word);
      if (seen != words) begin
        env.fail($sformatf("%s: %0d list-mode words besides the snapshot words", label,
                           words - seen));
      end
      if (seen != expected) begin
        env.fail($sformatf("%s: %0d snapshot words, expected %0d", label, seen, expected));
      end
      if (seen == 0) begin
        failed = 1;
        return;
      end
      last_word = idle_word_cycle(env.lm.words.size() - 1);

      // IDLE clear while a word is to come, set within the bound after the last one
      early         = 0;
      set_index     = -1;
      cleared_index = -1;
      foreach (reads[i]) begin
        if (reads[i].cycle <= last_word) begin
          if (!reads[i].value[STATUS_IDLE]) continue;
          if (early < IDLE_SHOWN) begin
            env.fail($sformatf("%s: STATUS read in clock A+%0d returns 0x%08h with %0d snapshot words still to leave",
                               label, reads[i].cycle - access, reads[i].value,
                               idle_words_after(first_word, reads[i].cycle)));
          end
          early++;
        end else if (set_index < 0) begin
          if (reads[i].value[STATUS_IDLE]) set_index = i;
        end else if (cleared_index < 0 && !reads[i].value[STATUS_IDLE]) begin
          cleared_index = i;
        end
      end
      if (set_index < 0 || reads[set_index].cycle > last_word + IDLE_RETURN) begin
        env.fail($sformatf("%s: STATUS.IDLE not set within %0d clocks of the last snapshot word",
                           label, IDLE_RETURN));
      end
      if (cleared_index >= 0) begin
        env.fail($sformatf("%s: STATUS reads 0x%08h in clock A+%0d, after IDLE had read set again",
                           label, reads[cleared_index].value, reads[cleared_index].cycle - access));
      end

      $display("%s: CMD access phase A, first read A+%0d 0x%08h, second A+%0d 0x%08h, %0d early reads with IDLE set, last snapshot word A+%0d, IDLE set again A+%0d%s",
               label, reads[0].cycle - access, reads[0].value, reads[1].cycle - access,
               reads[1].value, early, last_word - access,
               (set_index < 0) ? -1 : longint'(reads[set_index].cycle - access),
               twice ? $sformatf(", second write A+%0d", second_access - access) : "");
      failed = env.errors != errors_before;
    endtask

    // =========================================================================
    // Commands, time_sync and table writes in random order
    // =========================================================================
    // snapshot words out since the start of the random test
    function int idle_snapshots_seen();
      for (; idle_scanned < env.lm.words.size(); idle_scanned++) begin
        if (env.lm.words[idle_scanned][63:62] == LM_SNAPSHOT) idle_seen++;
      end
      return idle_seen;
    endfunction

    // A pass command holds IDLE clear for the settle clocks and for its pass. CD_CLEAR
    // has no stated pass length, so only the settle rule applies to it.
    function longint unsigned idle_pass_until(bit [31:0] command, longint unsigned access);
      longint unsigned rule_end;
      rule_end = 0;
      if ((command & IDLE_PASS_COMMANDS) != 0) rule_end = access + IDLE_SETTLE;
      if (command[CMD_FLOOD_CLEAR] || command[CMD_SPEC_CLEAR]) rule_end = access + IDLE_HISTOGRAM_PASS;
      else if (command[CMD_CD_BUILD]) rule_end = access + IDLE_CD_BUILD_PASS;
      return rule_end;
    endfunction

    // STATUS.IDLE reads clear in this clock and the next by the rules of the actions so
    // far. Snapshot words still to leave count from three on, so that one remains when
    // a command written now takes effect.
    function bit idle_known_busy(longint unsigned cycle);
      if (idle_snapshots * NUM_CNT - idle_snapshots_seen() >= 3) return 1;
      foreach (idle_actions[i]) begin
        if (!idle_actions[i].accepted || idle_actions[i].clear_until == 0) continue;
        if (cycle > idle_actions[i].access && cycle + 1 <= idle_actions[i].clear_until) return 1;
      end
      return 0;
    endfunction

    // The snapshot that serves a request written now: a new one when none is out, the
    // held one while one is being written. Near the ends of a snapshot the outcome
    // hangs on a clock, so the request waits.
    function bit idle_snapshot_target(output int ordinal);
      int seen;
      int outstanding;
      int index;
      int remaining;
      seen        = idle_snapshots_seen();
      outstanding = idle_snapshots * NUM_CNT - seen;
      ordinal     = -1;
      if (outstanding == 0) begin
        ordinal = idle_snapshots;
        return 1;
      end
      if (seen % NUM_CNT == 0) return 0;
      index     = seen % NUM_CNT - 1;
      remaining = NUM_CNT - 1 - index;
      if (index > NUM_CNT - 8) return 0;
      if (outstanding == remaining) ordinal = idle_snapshots;
      else if (outstanding == remaining + NUM_CNT) ordinal = idle_snapshots - 1;
      return ordinal >= 0;
    endfunction

    // single commands weighted towards SNAPSHOT, whose rule lasts only as long as its words
    function bit [31:0] idle_random_command();
      bit [31:0] command;
      int        roll;
      roll = int'($urandom_range(0, 99));
      if (roll < 30) return 32'(1) << CMD_SNAPSHOT;
      if (roll < 80) return 32'(1) << $urandom_range(0, 6);
      do begin
        command = 32'($urandom_range(1, 127));
      end while ($countones(command) < 2 || (command[CMD_CD_BUILD] && command[CMD_CD_CLEAR]));
      return command;
    endfunction

    // The interrupt causes of the last ignored action, then STATUS back to back until
    // the work of every action is out and IDLE reads set, then the time base
    task idle_wait_quiet();
      bit [31:0]       status;
      bit [31:0]       irq_status;
      bit [1:0]        expected;
      bit [31:0]       idle_part;
      longint unsigned due;
      longint unsigned ends[$];

      // an ignored action sets its cause, and one that acted is taken as it acted
      expected = '0;
      if (idle_pending >= 0) begin
        idle_part = idle_actions[idle_pending].command & IDLE_ONLY_COMMANDS;
        if (idle_actions[idle_pending].kind == IDLE_ACTION_TIME_SYNC || idle_part[CMD_TIME_LOAD]) begin
          expected[IRQ_TIME_IGNORED] = 1;
        end
        if ((idle_part & ~(32'(1) << CMD_TIME_LOAD)) != 0) expected[IRQ_CMD_IGNORED] = 1;
      end
      env.apb.read(REG_IRQ_STATUS, irq_status);
      if (irq_status[1:0] != expected) begin
        env.fail($sformatf("IRQ_STATUS reads 0x%03h, expected TIME_IGNORED %0b and CMD_IGNORED %0b%s",
                           irq_status, expected[IRQ_TIME_IGNORED], expected[IRQ_CMD_IGNORED],
                           (idle_pending < 0) ? "" :
                           $sformatf(" after %s in clock %0d, written while the rules hold STATUS.IDLE clear",
                                     idle_actions[idle_pending].label,
                                     idle_actions[idle_pending].access)));
        if (idle_pending >= 0 && irq_status[1:0] == 2'b00) begin
          idle_actions[idle_pending].accepted    = 1;
          idle_actions[idle_pending].clear_until =
              idle_pass_until(idle_actions[idle_pending].command, idle_actions[idle_pending].access);
          if (expected[IRQ_TIME_IGNORED]) begin
            vif.now_offset = longint'(idle_actions[idle_pending].preset) -
                             longint'(idle_actions[idle_pending].access) - 2;
          end
        end
      end
      if (irq_status[1:0] != 2'b00) env.apb.write(REG_IRQ_STATUS, 32'(irq_status[1:0]));
      idle_pending = -1;

      forever begin
        idle_read_status(status);
        if (status[STATUS_IDLE] && !idle_known_busy(vif.cycle) &&
            idle_snapshots_seen() == idle_snapshots * NUM_CNT) begin
          break;
        end
        due = 0;
        foreach (idle_actions[i]) begin
          if (idle_actions[i].access > due) due = idle_actions[i].access;
          if (idle_actions[i].clear_until > due) due = idle_actions[i].clear_until;
        end
        idle_snapshot_ends(idle_first_word, ends);
        if (ends.size() < idle_snapshots) begin
          due += longint'(idle_snapshots - ends.size()) * 2 * IDLE_SNAPSHOT_CLOCKS;
        end else if (ends.size() > 0 && ends[$] > due) begin
          due = ends[$];
        end
        if (vif.cycle > due + IDLE_RETURN) begin
          env.fail($sformatf("STATUS.IDLE not set within %0d clocks of the end of the work, STATUS 0x%08h, %0d of %0d snapshot words out",
                             IDLE_RETURN, status, idle_snapshots_seen(), idle_snapshots * NUM_CNT));
          break;
        end
      end
      idle_quiet = status[STATUS_IDLE];
      env.check_time();
    endtask

    task test_idle_cmd_random();
      idle_action_t action;
      bit [31:0]    status;
      bit           busy;
      bit           needs_idle;
      bit           ready;
      bit           refuse;
      int           ordinal;
      int           roll;
      int           kinds[string];

      imports(0, 8'h00);
      knobs.lm_ready_percent = 100;
      env.bring_up();
      env.reg_write(REG_CD_BLOCK, 32'($urandom_range(0, NUM_BLOCKS - 1)));
      idle_first_word = env.lm.words.size();
      idle_scanned    = idle_first_word;
      idle_seen       = 0;
      idle_snapshots  = 0;
      idle_pending    = -1;
      idle_reads.delete();
      idle_actions.delete();
      idle_wait_quiet();

      for (int step = 0; step < IDLE_ACTIONS; step++) begin
        action.command     = '0;
        action.snapshot    = -1;
        action.clear_until = 0;
        roll = int'($urandom_range(0, 99));
        if (roll < 12) action.kind = IDLE_ACTION_TIME_SYNC;
        else if (roll < 24) action.kind = IDLE_ACTION_TABLE;
        else action.kind = IDLE_ACTION_COMMAND;
        if (action.kind == IDLE_ACTION_COMMAND) action.command = idle_random_command();
        needs_idle = action.kind != IDLE_ACTION_COMMAND || (action.command & IDLE_ONLY_COMMANDS) != 0;

        // registers that the action reads, written at any time
        action.preset = ((longint'($urandom) << 12) ^ longint'($urandom)) & COARSE_MASK;
        if (action.kind == IDLE_ACTION_TIME_SYNC || action.command[CMD_TIME_LOAD]) begin
          env.reg_write(REG_TIME_PRESET_L, action.preset[31:0]);
          env.reg_write(REG_TIME_PRESET_H, 32'(action.preset[43:32]));
        end
        if (action.kind == IDLE_ACTION_TABLE) begin
          env.apb.write(REG_TBL_SEL, 32'(($urandom_range(0, 1) == 1) ? TBL_FLOOD : TBL_SPECTRA));
          env.apb.write(REG_TBL_ADDR, 32'($urandom_range(0, TBL_FLOOD_SIZE - 1)));
        end

        // An IDLE-only action goes in at once about one time in four while the rules
        // hold IDLE clear, and must then be ignored. Otherwise it waits for IDLE.
        refuse = needs_idle && $urandom_range(0, 3) == 0;
        ready  = 0;
        for (int attempt = 0; attempt < 4 * NUM_CNT && !ready; attempt++) begin
          busy  = idle_known_busy(vif.cycle + ((action.kind == IDLE_ACTION_TIME_SYNC) ? 1 : 2));
          ready = !action.command[CMD_SNAPSHOT] || idle_snapshot_target(ordinal);
          if (ready && needs_idle && !idle_quiet && !(refuse && busy)) begin
            idle_wait_quiet();
            busy  = 0;
            ready = !action.command[CMD_SNAPSHOT] || idle_snapshot_target(ordinal);
          end
          if (!ready) idle_read_status(status);
        end
        if (!ready) begin
          env.fail("no clock found to place a SNAPSHOT request");
          break;
        end
        if (action.command[CMD_SNAPSHOT]) begin
          action.snapshot = ordinal;
          if (ordinal == idle_snapshots) idle_snapshots++;
        end
        action.accepted = !(needs_idle && busy);
        idle_quiet      = 0;

        // the action
        case (action.kind)
          IDLE_ACTION_COMMAND: begin
            env.apb.write(REG_CMD, action.command);
            action.access = vif.cycle;
            if (action.command[CMD_TIME_LOAD] && action.accepted) env.time_loaded(action.preset);
          end
          IDLE_ACTION_TIME_SYNC: begin
            vif.time_sync <= 1'b1;
            @(posedge vif.clk);
            vif.time_sync <= 1'b0;
            action.access = vif.cycle;
            if (action.accepted) env.time_loaded(action.preset);
          end
          IDLE_ACTION_TABLE: begin
            env.apb.write(REG_TBL_DATA, 32'($urandom_range(0, 65535)), !action.accepted);
            action.access = vif.cycle;
          end
        endcase
        action.label = (action.kind == IDLE_ACTION_TIME_SYNC) ? "time_sync" :
                       (action.kind == IDLE_ACTION_TABLE) ? "table write" : idle_command_label(action.command);
        if (action.accepted) begin
          action.clear_until = idle_pass_until(action.command, action.access);
        end else begin
          action.label = {action.label, " ignored"};
          idle_pending = idle_actions.size();
        end
        idle_actions.push_back(action);
        kinds[action.label] = kinds.exists(action.label) ? kinds[action.label] + 1 : 1;

        // gap, STATUS back to back, and now and then the wait for IDLE
        if ($urandom_range(0, 1) == 1) repeat ($urandom_range(1, 4)) @(posedge vif.clk);
        if ($urandom_range(0, 3) != 0) repeat ($urandom_range(1, IDLE_BURST_READS)) idle_read_status(status);
        if (!action.accepted || $urandom_range(0, 3) == 0) idle_wait_quiet();
      end
      idle_wait_quiet();

      foreach (kinds[k]) $display("idle_cmd_random: %0d x %s", kinds[k], k);
      check_idle_reads();
    endtask

    // Every read inside the rule of an action shows IDLE clear, and no snapshot word
    // follows a read with IDLE set unless a SNAPSHOT was written after that read.
    function void check_idle_reads();
      longint unsigned ends[$];
      longint unsigned rule_end;
      longint unsigned word;
      longint unsigned next_request;
      int              violations;
      int              checked;
      int              first_read;
      int              late;

      idle_snapshot_ends(idle_first_word, ends);
      if (idle_snapshots_seen() != idle_snapshots * NUM_CNT) begin
        env.fail($sformatf("%0d snapshot words, expected %0d from %0d snapshots", idle_snapshots_seen(),
                           idle_snapshots * NUM_CNT, idle_snapshots));
      end
      if (env.lm.words.size() - idle_first_word != idle_snapshots_seen()) begin
        env.fail($sformatf("%0d list-mode words besides the snapshot words",
                           env.lm.words.size() - idle_first_word - idle_snapshots_seen()));
      end

      // the rule of each action
      violations = 0;
      foreach (idle_actions[a]) begin
        rule_end = idle_actions[a].accepted ? idle_actions[a].clear_until : 0;
        if (idle_actions[a].snapshot >= 0) begin
          if (idle_actions[a].snapshot < ends.size()) begin
            if (ends[idle_actions[a].snapshot] > rule_end) rule_end = ends[idle_actions[a].snapshot];
          end else begin
            env.fail($sformatf("%s in clock %0d: snapshot %0d has not ended", idle_actions[a].label,
                               idle_actions[a].access, idle_actions[a].snapshot));
          end
        end
        checked    = 0;
        first_read = -1;
        foreach (idle_reads[r]) begin
          if (idle_reads[r].cycle <= idle_actions[a].access) continue;
          if (first_read < 0) first_read = r;
          if (idle_reads[r].cycle > rule_end) break;
          checked++;
          if (!idle_reads[r].value[STATUS_IDLE]) continue;
          if (violations < IDLE_SHOWN) begin
            env.fail($sformatf("%s, access phase in clock A = %0d: STATUS read in A+%0d returns 0x%08h, the rule holds IDLE clear up to A+%0d",
                               idle_actions[a].label, idle_actions[a].access,
                               idle_reads[r].cycle - idle_actions[a].access, idle_reads[r].value,
                               rule_end - idle_actions[a].access));
          end
          violations++;
        end
        $display("idle_cmd_random: %-40s A = %0d, first read A+%0d 0x%08h, %0d reads in the rule up to A+%0d",
                 idle_actions[a].label, idle_actions[a].access,
                 (first_read < 0) ? -1 : longint'(idle_reads[first_read].cycle - idle_actions[a].access),
                 (first_read < 0) ? 32'd0 : idle_reads[first_read].value, checked,
                 (rule_end == 0) ? 0 : longint'(rule_end - idle_actions[a].access));
      end

      // snapshot words after a read with IDLE set
      late = 0;
      foreach (idle_reads[r]) begin
        if (!idle_reads[r].value[STATUS_IDLE]) continue;
        next_request = 0;
        foreach (idle_actions[a]) begin
          if (idle_actions[a].command[CMD_SNAPSHOT] && idle_actions[a].access > idle_reads[r].cycle) begin
            next_request = idle_actions[a].access;
            break;
          end
        end
        for (int i = idle_first_word; i < env.lm.words.size(); i++) begin
          word = idle_word_cycle(i);
          if (word <= idle_reads[r].cycle) continue;
          if (next_request != 0 && word > next_request) break;
          if (late < IDLE_SHOWN) begin
            env.fail($sformatf("list-mode word 0x%016h in clock %0d follows a STATUS read with IDLE set in clock %0d, and no SNAPSHOT was written between",
                               env.lm.words[i], word, idle_reads[r].cycle));
          end
          late++;
          break;
        end
      end
      $display("idle_cmd_random: %0d STATUS reads, %0d actions, %0d snapshots, %0d reads with IDLE set inside a rule, %0d followed by words of an earlier snapshot",
               idle_reads.size(), idle_actions.size(), idle_snapshots, violations, late);
    endfunction
