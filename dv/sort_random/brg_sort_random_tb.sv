// =============================================================================
// brg_sort_random_tb.sv : constrained-random testbench of the sorter
// =============================================================================

module brg_sort_random_tb;
  import brg_pkg::*;
  import brg_sort_random_pkg::*;

  localparam int START_SAMPLE = 10;
  localparam int LOAD_SAMPLE  = 6;
  localparam int RESET_CLOCKS = 4;

  logic clk = 1'b0;

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic     rst_n = 1'b0;
  logic     cg_open = 1'b1;
  cfg_t     cfg;
  cmd_t     cmd;
  coarse_t  now;
  cnt_inc_t inc_sort_late;
  cnt_inc_t inc_sort_early;
  cnt_inc_t inc_ics_recovered;
  cnt_inc_t inc_ics_unpaired;
  logic     idle;

  brg_single_if singles ();
  brg_beat_if   sorted ();

  brg_sort u_sort (
      .clk              (clk),
      .rst_n            (rst_n),
      .cg_open          (cg_open),
      .test_cg_en       (1'b0),
      .cfg              (cfg),
      .cmd              (cmd),
      .now              (now),
      .singles          (singles.dst),
      .sorted           (sorted.src),
      .inc_sort_late    (inc_sort_late),
      .inc_sort_early   (inc_sort_early),
      .inc_ics_recovered(inc_ics_recovered),
      .inc_ics_unpaired (inc_ics_unpaired),
      .idle             (idle)
  );

  // ---------------------------------------------------------------------------
  // Gates-open copy
  // ---------------------------------------------------------------------------
  // The copy takes the same inputs with test_cg_en high. Under +GATE every
  // output of the gated unit must match it in every clock.
  cnt_inc_t open_late;
  cnt_inc_t open_early;
  cnt_inc_t open_recovered;
  cnt_inc_t open_unpaired;
  logic     open_idle;

  brg_beat_if sorted_open ();

  brg_sort u_sort_open (
      .clk              (clk),
      .rst_n            (rst_n),
      .cg_open          (1'b0),
      .test_cg_en       (1'b1),
      .cfg              (cfg),
      .cmd              (cmd),
      .now              (now),
      .singles          (singles.dst),
      .sorted           (sorted_open.src),
      .inc_sort_late    (open_late),
      .inc_sort_early   (open_early),
      .inc_ics_recovered(open_recovered),
      .inc_ics_unpaired (open_unpaired),
      .idle             (open_idle)
  );

  clocking mon @(posedge clk);
    input rst_n, now, cfg, cmd;
    input in_valid = singles.valid, in_data = singles.data, in_partial = singles.partial;
    input out_valid = sorted.valid, out_data = sorted.data;
    input inc_sort_late, inc_sort_early, inc_ics_recovered, inc_ics_unpaired, idle;
    input open_valid = sorted_open.valid, open_data = sorted_open.data;
    input open_late, open_early, open_recovered, open_unpaired, open_idle;
  endclocking

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  string         test_name;
  int            cycles;
  int            density;
  bit            gate;
  longint        run_fall;
  longint        run_low_from;
  longint        reset_at;
  longint        wrap_sample;
  longint        run_low_to;
  longint        last_sample;
  sort_settings  settings;
  sort_stimulus  stimulus;
  sort_reference reference;

  function automatic void choose_common();
    int window;
    settings             = new();
    settings.latency     = $urandom_range(300, 48);
    settings.wm_interval = $urandom_range(100, 8);
    settings.e_low       = $urandom_range(500, 300);
    settings.e_high      = $urandom_range(2 * settings.e_low - 20, settings.e_low + 50);
    settings.ics_e_low   = $urandom_range(settings.e_low / 2, 40);
    settings.sector      = SECTOR_W'($urandom);
    void'($value$plusargs("LATENCY=%d", settings.latency));
    void'($value$plusargs("WM_INTERVAL=%d", settings.wm_interval));

    // a window high enough for sums of two partials to need 17 bits
    if ($test$plusargs("WIDE_ENERGY")) begin
      settings.e_low     = $urandom_range(40000, 20000);
      settings.e_high    = $urandom_range(65535, settings.e_low + 5000);
    end
    if (!$value$plusargs("WINDOW=%d", window)) window = $urandom_range(4, 1);
    settings.window = window;
    if (!$value$plusargs("ADJACENCY=%d", density)) density = 300;
    foreach (settings.adjacency[r, c]) settings.adjacency[r][c] = $urandom_range(999) < density;
    if (density == 0) settings.adjacency = '0;

    stimulus                = new(settings);
    stimulus.wide_energy    = $test$plusargs("WIDE_ENERGY");
    stimulus.start          = START_SAMPLE;
    stimulus.stop           = START_SAMPLE + cycles;
    stimulus.load_sample    = LOAD_SAMPLE;
    stimulus.preset         = coarse_t'({$urandom, $urandom});
    stimulus.rate           = 15000 / settings.latency;
    stimulus.lag_min        = 0;
    stimulus.lag_max        = settings.latency > 32 ? settings.latency - 24 : settings.latency / 4;
    stimulus.late_share     = 10;
    stimulus.equal_share    = 30;
    stimulus.at_last_share  = 20;
  endfunction

  // traffic shares of the mixed tests
  function automatic void mix_shares();
    stimulus.partial_share  = 450;
    stimulus.lone_share     = 150;
    stimulus.triple_share   = 80;
    stimulus.edge_share     = 100;
    stimulus.burst_every    = 4000;
    stimulus.burst_length   = 36;
    stimulus.burst_partials = 2;
  endfunction

  function automatic void configure();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "mix";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    gate = $test$plusargs("GATE");
    choose_common();

    case (test_name)
      "singles": begin
        stimulus.rate              = 18000 / settings.latency;
        stimulus.late_share        = 15;
        stimulus.equal_share       = 40;
        stimulus.burst_every       = 3000;
        stimulus.burst_length      = 40;
      end
      "mix": begin
        mix_shares();
      end
      "full": begin
        settings.latency           = $urandom_range(400, 300);
        stimulus.lag_max           = settings.latency - 24;
        stimulus.rate              = 40;
        stimulus.partial_share     = 500;
        stimulus.lone_share        = 200;
        stimulus.triple_share      = 100;
        stimulus.burst_every       = 500;
        stimulus.burst_length      = 40;
        stimulus.burst_partials    = 4;
        stimulus.at_last_share     = 60;
        stimulus.behind_head_share = 300;
        stimulus.behind_head_from  = SORT_DEPTH - 1;
      end
      "edges": begin
        stimulus.rate              = 7000 / settings.latency;
        stimulus.partial_share     = 600;
        stimulus.lone_share        = 100;
        stimulus.triple_share      = 150;
        stimulus.edge_share        = 600;
        stimulus.equal_share       = 150;
        stimulus.at_last_share     = 60;
        stimulus.behind_head_share = 80;
        stimulus.behind_head_from  = 1;
        stimulus.wait_share        = 600;
      end
      "reset": begin
        mix_shares();
        reset_at                   = START_SAMPLE + cycles / 2;
        stimulus.reload_sample     = reset_at + RESET_CLOCKS + 2;
        stimulus.reload            = coarse_t'({$urandom, $urandom});
        stimulus.pause_from        = reset_at + 20;
        stimulus.pause_to          = stimulus.reload_sample + 4;
      end
      "wrap": begin
        mix_shares();
        stimulus.burst_every       = 2000;
        // now passes 2^44 a third of the way into the traffic
        stimulus.preset            = coarse_t'(-(cycles / 3 + START_SAMPLE - LOAD_SAMPLE));
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // RUN clears in a quiet stretch long enough for the watermarks to stop
    if (test_name == "singles" || test_name == "mix") begin
      stimulus.pause_from = START_SAMPLE + cycles / 2;
      stimulus.pause_to   = stimulus.pause_from + 2 * settings.latency + 1400 + 4 * settings.wm_interval;
      run_low_from        = stimulus.pause_from + settings.latency + 100;
      run_low_to          = stimulus.pause_to - 10;
      if (test_name == "mix") begin
        stimulus.reload_sample = run_low_to - 8;
        stimulus.reload        = coarse_t'({$urandom, $urandom});
      end
    end
    if (test_name == "wrap") begin
      wrap_sample = stimulus.start;
      while (stimulus.now_of(wrap_sample) != '0) wrap_sample++;
      stimulus.pause_from = wrap_sample - settings.latency;
      stimulus.pause_to   = wrap_sample + settings.latency + 20;
    end
    stimulus.build();

    // a pair whose times straddle the wrap of the 56-bit time, alone in its stretch
    if (test_name == "wrap") stimulus.joining_pair(wrap_sample + 2, time_t'(-7), time_t'(20));

    // a lone partial due just after the time load, before any other beat
    if (test_name == "mix" && stimulus.reload_sample > 0) begin
      stimulus.scatter(stimulus.reload_sample + 2, settings.latency - 3, 1);
    end

    // partials held at the reset, and no partner planned across it, as it
    // would carry a time of the old time base
    if (reset_at > 0) begin
      stimulus.scatter(reset_at - 12, settings.latency / 2, 1);
      stimulus.scatter(reset_at - 10, settings.latency / 2, 2);
      for (longint sample = reset_at; sample < stimulus.pause_to; sample++) stimulus.plan.delete(sample);
    end

    run_fall    = stimulus.stop + settings.latency + 100;
    last_sample = run_fall + settings.latency + 1056 + 4 * settings.wm_interval + 400;
    $display("test %s: L %0d, WM_INTERVAL %0d, ICS_WINDOW %0d, E_LOW %0d, E_HIGH %0d, preset %h, %0d arrivals planned%s",
             test_name, settings.latency, settings.wm_interval, settings.window, settings.e_low,
             settings.e_high, stimulus.preset, stimulus.plan.size(), gate ? ", clock gating on" : "");
  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  function automatic void drive(longint sample);
    cfg_t   word;
    entry_t entry;
    bit     send;

    rst_n   = sample >= RESET_CLOCKS
              && !(reset_at > 0 && sample >= reset_at && sample < reset_at + RESET_CLOCKS);
    cg_open = !rst_n || !gate;
    now     = stimulus.now_of(sample);
    cmd     = '0;
    cmd.time_load = sample == LOAD_SAMPLE || (stimulus.reload_sample > 0 && sample == stimulus.reload_sample);

    word              = '0;
    word.run          = sample >= START_SAMPLE && sample < run_fall
                        && !(sample >= run_low_from && sample < run_low_to);
    word.ics_enable   = 1'($urandom);
    word.sector_id    = settings.sector;
    word.e_low        = ENERGY_W'(settings.e_low);
    word.e_high       = ENERGY_W'(settings.e_high);
    word.ics_e_low    = ENERGY_W'(settings.ics_e_low);
    word.sort_latency = 16'(settings.latency);
    word.wm_interval  = 16'(settings.wm_interval);
    word.stale_limit  = 16'h0400;
    word.ics_window   = ICS_WINDOW_W'(settings.window);
    word.ics_adj      = settings.adjacency;
    word.window       = 5'd4;
    cfg               = word;

    // planned arrival, a partner placed right behind a partial head of a
    // full buffer, or a copy of the beat now on the output
    send = 0;
    if (stimulus.plan.exists(sample)) begin
      entry = stimulus.plan[sample];
      send  = 1;
    end else if (sample < stimulus.stop && reference.held.size() >= 2 && reference.held[0].partial
                 && reference.ready_at >= 0 && $urandom_range(999) < stimulus.wait_share) begin
      // each arrival takes place 1 again, so the due partial head keeps waiting
      entry         = reference.held[1];
      entry.ts      = reference.held[0].ts + (reference.held[1].ts - reference.held[0].ts) / 2;
      entry.crystal = stimulus.crystal(stimulus.other_block(reference.held[0].crystal[10:8], 1));
      entry.partial = 1;
      entry.energy  = ENERGY_W'(stimulus.partner_energy(reference.held[0].energy, 0));
      send          = 1;
    end else if (sample < stimulus.stop && reference.held.size() >= stimulus.behind_head_from
                 && reference.held[0].partial && $urandom_range(999) < stimulus.behind_head_share) begin
      entry         = '{default: '0};
      entry.ts      = reference.held[0].ts + time_t'($urandom_range(settings.window * 2048));
      entry.crystal = stimulus.crystal(stimulus.other_block(reference.held[0].crystal[10:8], 1));
      entry.layer   = 1'($urandom);
      entry.partial = 1;
      entry.energy  = ENERGY_W'(stimulus.partner_energy(reference.held[0].energy, 0));
      send          = 1;
    end else if (sample >= START_SAMPLE && sample < stimulus.stop && sorted.valid
                 && !(sample >= stimulus.pause_from - 20 && sample < stimulus.pause_to)
                 && $urandom_range(999) < stimulus.at_last_share) begin
      entry         = '{default: '0};
      entry.ts      = sorted.data.single.ts - ($urandom_range(3) == 0 ? 1 : 0);
      entry.crystal = stimulus.crystal($urandom_range(NUM_BLOCKS - 1));
      entry.layer   = 1'($urandom);
      entry.partial = stimulus.partial_share > 0 && $urandom_range(1);
      entry.energy  = ENERGY_W'(entry.partial ? stimulus.partial_energy() : settings.e_low);
      send          = 1;
    end
    singles.valid   = send && rst_n;
    singles.data    = send ? single_t'({entry.ts, entry.crystal, entry.layer, entry.energy}) : 'x;
    singles.partial = send ? entry.partial : 1'bx;
  endfunction

  function automatic observed_t collect(longint sample);
    observed_t seen;
    seen.sample      = sample;
    seen.rst_n       = mon.rst_n;
    seen.now         = mon.now;
    seen.run         = mon.cfg.run;
    seen.time_load   = mon.cmd.time_load;
    seen.in_valid    = mon.in_valid === 1'b1;
    seen.in_data     = mon.in_data;
    seen.in_partial  = mon.in_partial === 1'b1;
    seen.out_valid   = mon.out_valid === 1'b1;
    seen.out_data    = mon.out_data;
    seen.count[CNT_LATE]     = int'(mon.inc_sort_late);
    seen.count[CNT_EARLY]    = int'(mon.inc_sort_early);
    seen.count[CNT_RECOVER]  = int'(mon.inc_ics_recovered);
    seen.count[CNT_UNPAIRED] = int'(mon.inc_ics_unpaired);
    seen.idle        = mon.idle === 1'b1;
    return seen;
  endfunction

  // ---------------------------------------------------------------------------
  // Cases each test must reach
  // ---------------------------------------------------------------------------
  function automatic void require(bit reached, string what);
    if (!reached) reference.fail(last_sample, $sformatf("test did not reach: %s", what));
  endfunction

  function automatic void require_cases();
    require(reference.released > 100, "released singles");
    require(reference.watermarks > 0, "periodic watermarks");
    if (test_name != "edges") require(reference.forced > 0, "releases forced by a full buffer");
    require(reference.late > 0, "late singles");
    require(reference.stops > 0, "watermarks stopping with RUN clear");
    case (test_name)
      "singles": begin
        require(reference.partials_sent == 0, "singles only");
        require(reference.restarts > 0, "RUN rising after the watermarks stopped");
      end
      "mix", "wrap", "reset": begin
        if (density == 0) require(reference.joins == 0, "no joins without adjacent blocks");
        else require(reference.joins > 0, "joins");
        require(reference.unpaired - reference.unpaired_silent > 0, "unpaired drops with a watermark");
        require(reference.unpaired_silent > 0, "unpaired drops without a beat");
        require(reference.late_partials > 0, "late partials");
      end
      "full": begin
        require(reference.forced_joins > 0, "joins in forced releases");
        require(reference.unready_arrival > 0, "forced release of an arriving partial");
        require(reference.unready_change > 0, "forced release of a partial head that just changed");
      end
      "edges": begin
        require(reference.edge_joins > 0, "joins at exactly ICS_WINDOW periods");
        require(reference.zero_gap_joins > 0, "joins at equal times");
        require(reference.equal_energy_joins > 0, "joins of equal energies");
      end
      default: begin
      end
    endcase
    if (test_name == "mix") begin
      require(reference.loads > 1, "a time load after traffic");
      if (settings.wm_interval > 8) begin
        require(reference.unpaired_first > 0, "an unpaired partial with no valid last beat");
      end
    end
    if (test_name == "wrap") begin
      require(wrapped, "now passing 2^44");
      require(reference.wrap_joins > 0, "joins across the wrap of time");
    end
    if (test_name == "reset") require(reference.reset_partials > 0, "partials held at a reset");
    if ($test$plusargs("WIDE_ENERGY")) require(reference.sum_carries > 0, "partial sums above 65535");
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  int x_reports;
  int open_reports;
  bit wrapped;

  function automatic bit differs_from_open();
    return mon.out_valid !== mon.open_valid
        || (mon.out_valid === 1'b1 && mon.out_data !== mon.open_data)
        || {mon.inc_sort_late, mon.inc_sort_early, mon.inc_ics_recovered, mon.inc_ics_unpaired}
           !== {mon.open_late, mon.open_early, mon.open_recovered, mon.open_unpaired}
        || mon.idle !== mon.open_idle;
  endfunction

  initial begin
    observed_t seen;

    configure();
    reference = new(settings);
    if (!$value$plusargs("TRACE_FROM=%d", reference.trace_from)) reference.trace_from = -1;
    if (!$value$plusargs("TRACE_TO=%d", reference.trace_to)) reference.trace_to = -1;
    x_reports = 0;
    open_reports = 0;
    for (longint sample = 0; sample <= last_sample; sample++) begin
      @(negedge clk);
      drive(sample);
      @(mon);
      seen = collect(sample);
      if (sample > START_SAMPLE && seen.now == '0) wrapped = 1;
      if (mon.rst_n === 1'b1 && ($isunknown(mon.out_valid) || $isunknown({mon.inc_sort_late,
          mon.inc_sort_early, mon.inc_ics_recovered, mon.inc_ics_unpaired, mon.idle})
          || (mon.out_valid === 1'b1 && $isunknown(mon.out_data)))) begin
        if (x_reports++ < 5) reference.fail(sample, $sformatf(
            "unknown value on an output: valid %b, counts %b %b %b %b, idle %b", mon.out_valid,
            mon.inc_sort_late, mon.inc_sort_early, mon.inc_ics_recovered, mon.inc_ics_unpaired, mon.idle));
      end
      if (mon.rst_n === 1'b1 && differs_from_open()) begin
        if (open_reports++ < 5) reference.fail(sample, $sformatf(
            "gated and gates-open units differ: valid %b %b, beat %h %h, counts %h %h, idle %b %b",
            mon.out_valid, mon.open_valid, mon.out_data, mon.open_data,
            {mon.inc_sort_late, mon.inc_sort_early, mon.inc_ics_recovered, mon.inc_ics_unpaired},
            {mon.open_late, mon.open_early, mon.open_recovered, mon.open_unpaired}, mon.idle,
            mon.open_idle));
      end
      reference.observe(seen);
    end
    reference.finish(last_sample);
    reference.report(last_sample);
    require_cases();
    if (reference.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", reference.errors);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    #1;
    repeat (last_sample + 2000) @(posedge clk);
    $fatal(1, "watchdog: %0d clocks", last_sample + 2000);
  end

endmodule
