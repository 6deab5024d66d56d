// =============================================================================
// tb_sort.sv : sorter testbench for scatter recovery
// =============================================================================

module tb_sort;
  import brg_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  localparam int WATCHDOG = 400_000;
  localparam int DEPTH = 32;
  localparam logic [ENERGY_W-1:0] E_LOW = 16'd400;
  localparam logic [ENERGY_W-1:0] E_HIGH = 16'd600;

  logic     clk = 1'b0;
  logic     rst_n;
  cfg_t     cfg;
  cmd_t     cmd;
  coarse_t  now;
  cnt_inc_t inc_late;
  cnt_inc_t inc_early;
  cnt_inc_t inc_recovered;
  cnt_inc_t inc_unpaired;
  logic     idle;

  brg_single_if singles ();
  brg_beat_if sorted ();

  always #5 clk = ~clk;

  brg_sort dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cg_open          (!rst_n),
      .test_cg_en       (1'b0),
      .cfg              (cfg),
      .cmd              (cmd),
      .now              (now),
      .singles          (singles.dst),
      .sorted           (sorted.src),
      .inc_sort_late    (inc_late),
      .inc_sort_early   (inc_early),
      .inc_ics_recovered(inc_recovered),
      .inc_ics_unpaired (inc_unpaired),
      .idle             (idle)
  );

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  string   test_name;
  int      errors;
  longint  cycle;
  beat_t   beats         [$];
  beat_t   expected      [$];
  int      count_late;
  int      count_early;
  int      count_recovered;
  int      count_unpaired;
  int      sent_singles;
  int      sent_partials;
  time_t   last_out;
  logic    last_out_valid;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + 1'b1;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at %0d clocks", cycle);
      $finish;
    end
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("error at clock %0d: %s", cycle, text);
  endfunction

  task automatic clocks(input int count);
    repeat (count) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (sorted.valid) begin
        beats.push_back(sorted.data);
        if (last_out_valid && time_lt(sorted.data.single.ts, last_out)) begin
          fail($sformatf("beat at %h went back from %h", sorted.data.single.ts, last_out));
        end
        if (!sorted.data.wm && sorted.data.single.energy < cfg.e_low) begin
          fail($sformatf("single at %h below E_LOW left the sorter", sorted.data.single.ts));
        end
        last_out       <= sorted.data.single.ts;
        last_out_valid <= 1'b1;
      end
      count_late      <= count_late + int'(inc_late);
      count_early     <= count_early + int'(inc_early);
      count_recovered <= count_recovered + int'(inc_recovered);
      count_unpaired  <= count_unpaired + int'(inc_unpaired);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic logic [CRYSTAL_W-1:0] crystal_of(input int block, input int crystal);
    return {SECTOR_W'(0), BLOCK_W'(block), XTAL_W'(crystal)};
  endfunction

  // time of a coarse count and fraction
  function automatic time_t at(input coarse_t coarse, input int frac);
    return coarse_to_time(coarse) + time_t'(frac);
  endfunction

  function automatic beat_t single_beat(input time_t ts, input logic [CRYSTAL_W-1:0] crystal,
                                        input logic [ENERGY_W-1:0] energy);
    beat_t beat;
    beat                = '0;
    beat.single.ts      = ts;
    beat.single.crystal = crystal;
    beat.single.energy  = energy;
    return beat;
  endfunction

  function automatic beat_t mark(input time_t ts);
    beat_t beat;
    beat           = '0;
    beat.wm        = 1'b1;
    beat.single.ts = ts;
    return beat;
  endfunction

  // one single or partial in the next clock
  task automatic send(input time_t ts, input logic [CRYSTAL_W-1:0] crystal,
                      input logic [ENERGY_W-1:0] energy, input logic partial);
    singles.valid        = 1'b1;
    singles.partial      = partial;
    singles.data.ts      = ts;
    singles.data.crystal = crystal;
    singles.data.layer   = 1'b0;
    singles.data.energy  = energy;
    if (partial) sent_partials++;
    else sent_singles++;
    @(negedge clk);
    singles.valid   = 1'b0;
    singles.partial = 1'b0;
  endtask

  task automatic start(input int latency, input int window, input int interval = 16'hFFFF);
    @(negedge clk);
    rst_n            = 1'b0;
    cfg              = '0;
    cfg.run          = 1'b1;
    cfg.ics_enable   = 1'b1;
    cfg.sort_latency = 16'(latency);
    cfg.wm_interval  = 16'(interval);
    cfg.ics_window   = ICS_WINDOW_W'(window);
    cfg.e_low        = E_LOW;
    cfg.e_high       = E_HIGH;
    // blocks in a row, each adjacent to the next, named from the lower row
    for (int b = 0; b < NUM_BLOCKS - 1; b++) cfg.ics_adj[b][b+1] = 1'b1;
    singles.valid   = 1'b0;
    singles.partial = 1'b0;
    singles.data    = '0;
    cmd             = '0;
    clocks(3);
    rst_n = 1'b1;
    beats.delete();
    expected.delete();
    count_late      = 0;
    count_early     = 0;
    count_recovered = 0;
    count_unpaired  = 0;
    sent_singles    = 0;
    sent_partials   = 0;
    last_out_valid  = 1'b0;
    clocks(2);
  endtask

  // Waits until the sorter has released everything, then compares the beats.
  // With RUN clear and a drain watermark still owed, idle must stay clear.
  task automatic finish(input string name, input int recovered, input int unpaired,
                        input int early, input bit drain_owed = 1'b0);
    int waited = 0;
    while ((drain_owed ? dut.in_valid || sorted.valid : !idle) || dut.entry_valid != '0
           && waited < 5000) begin
      clocks(1);
      waited++;
    end
    clocks(4);
    if (waited >= 5000) fail($sformatf("%s: the sorter did not drain", name));
    if (drain_owed && idle) fail($sformatf("%s: idle set with a drain watermark owed", name));
    if (beats.size() != expected.size()) begin
      fail($sformatf("%s: %0d beats, %0d expected", name, beats.size(), expected.size()));
    end
    for (int i = 0; i < beats.size() && i < expected.size(); i++) begin
      if (beats[i] !== expected[i]) begin
        fail($sformatf("%s: beat %0d is %s %h %h %0d, expected %s %h %h %0d", name, i,
                       beats[i].wm ? "mark" : "single", beats[i].single.ts,
                       beats[i].single.crystal, beats[i].single.energy,
                       expected[i].wm ? "mark" : "single", expected[i].single.ts,
                       expected[i].single.crystal, expected[i].single.energy));
      end
    end
    if (count_recovered != recovered || count_unpaired != unpaired || count_early != early) begin
      fail($sformatf("%s: recovered %0d, unpaired %0d, early %0d, expected %0d, %0d, %0d", name,
                     count_recovered, count_unpaired, count_early, recovered, unpaired, early));
    end
    $display("%s: %0d beats, recovered %0d, unpaired %0d, early %0d, late %0d", name,
             beats.size(), count_recovered, count_unpaired, count_early, count_late);
  endtask

  // ---------------------------------------------------------------------------
  // Pair rule
  // ---------------------------------------------------------------------------
  task automatic test_rule();
    time_t t;

    // equal times, the larger deposit names the crystal, ICS_EN clear
    start(16, 1);
    cfg.ics_enable = 1'b0;
    t = at(now + 2, 100);
    send(t, crystal_of(1, 5), 16'd200, 1'b1);
    send(t, crystal_of(2, 9), 16'd300, 1'b1);
    expected.push_back(single_beat(t, crystal_of(2, 9), 16'd500));
    finish("equal_time", 1, 0, 0);

    // equal energies keep the opener's crystal
    start(16, 1);
    t = at(now + 2, 7);
    send(t, crystal_of(3, 1), 16'd250, 1'b1);
    send(t + 5, crystal_of(2, 2), 16'd250, 1'b1);
    expected.push_back(single_beat(t, crystal_of(3, 1), 16'd500));
    finish("equal_energy", 1, 0, 0);

    // the window end joins, one fraction beyond it does not
    start(24, 2);
    t = at(now + 2, 0);
    send(t, crystal_of(4, 1), 16'd200, 1'b1);
    send(t + 2 * 4096, crystal_of(5, 1), 16'd250, 1'b1);
    send(t + 3 * 4096, crystal_of(4, 2), 16'd200, 1'b1);
    send(t + 5 * 4096 + 1, crystal_of(5, 2), 16'd250, 1'b1);
    expected.push_back(single_beat(t, crystal_of(5, 1), 16'd450));
    expected.push_back(mark(t + 3 * 4096));
    expected.push_back(mark(t + 5 * 4096 + 1));
    finish("window_end", 1, 2, 0);

    // sums at E_LOW and E_HIGH join, one beyond either does not, and the
    // sum is taken on 17 bits
    start(40, 4);
    t = at(now + 2, 0);
    send(t, crystal_of(0, 1), 16'd150, 1'b1);
    send(t + 1, crystal_of(1, 1), 16'd250, 1'b1);
    send(t + 4096, crystal_of(0, 2), 16'd350, 1'b1);
    send(t + 4097, crystal_of(1, 2), 16'd250, 1'b1);
    send(t + 2 * 4096, crystal_of(0, 3), 16'd150, 1'b1);
    send(t + 2 * 4096 + 1, crystal_of(1, 3), 16'd249, 1'b1);
    send(t + 30 * 4096, crystal_of(0, 4), 16'd351, 1'b1);
    send(t + 30 * 4096 + 1, crystal_of(1, 4), 16'd250, 1'b1);
    send(t + 60 * 4096, crystal_of(0, 5), 16'hFFFF, 1'b1);
    send(t + 60 * 4096 + 1, crystal_of(1, 5), 16'hFFFF, 1'b1);
    expected.push_back(single_beat(t, crystal_of(1, 1), 16'd400));
    expected.push_back(single_beat(t + 4096, crystal_of(0, 2), 16'd600));
    expected.push_back(mark(t + 2 * 4096));
    expected.push_back(mark(t + 2 * 4096 + 1));
    expected.push_back(mark(t + 30 * 4096));
    expected.push_back(mark(t + 30 * 4096 + 1));
    expected.push_back(mark(t + 60 * 4096));
    expected.push_back(mark(t + 60 * 4096 + 1));
    finish("energy_limits", 2, 6, 0);

    // adjacency: one block never pairs with itself, a bit in either row
    // pairs, blocks without a bit do not
    start(40, 4);
    cfg.ics_adj[6][6] = 1'b1;
    cfg.ics_adj[7][2] = 1'b1;
    t = at(now + 2, 0);
    send(t, crystal_of(6, 1), 16'd200, 1'b1);
    send(t + 1, crystal_of(6, 2), 16'd250, 1'b1);
    send(t + 10 * 4096, crystal_of(2, 1), 16'd200, 1'b1);
    send(t + 10 * 4096 + 1, crystal_of(7, 2), 16'd250, 1'b1);
    send(t + 20 * 4096, crystal_of(1, 1), 16'd200, 1'b1);
    send(t + 20 * 4096 + 1, crystal_of(4, 2), 16'd250, 1'b1);
    expected.push_back(mark(t));
    expected.push_back(mark(t + 1));
    expected.push_back(single_beat(t + 10 * 4096, crystal_of(7, 2), 16'd450));
    expected.push_back(mark(t + 20 * 4096));
    expected.push_back(mark(t + 20 * 4096 + 1));
    finish("adjacency", 1, 4, 0);

    // three partials in a row join from the oldest, a single between two
    // partials keeps them apart, a dropped partial at the last beat leaves
    // no beat
    start(40, 4);
    t = at(now + 2, 0);
    send(t, crystal_of(0, 1), 16'd200, 1'b1);
    send(t + 100, crystal_of(1, 1), 16'd250, 1'b1);
    send(t + 200, crystal_of(2, 1), 16'd250, 1'b1);
    send(t + 10 * 4096, crystal_of(3, 1), 16'd200, 1'b1);
    send(t + 10 * 4096 + 1, crystal_of(4, 1), 16'd500, 1'b0);
    send(t + 10 * 4096 + 2, crystal_of(5, 1), 16'd250, 1'b1);
    send(t + 20 * 4096, crystal_of(5, 2), 16'd500, 1'b0);
    send(t + 20 * 4096, crystal_of(6, 2), 16'd200, 1'b1);
    expected.push_back(single_beat(t, crystal_of(1, 1), 16'd450));
    expected.push_back(mark(t + 200));
    expected.push_back(mark(t + 10 * 4096));
    expected.push_back(single_beat(t + 10 * 4096 + 1, crystal_of(4, 1), 16'd500));
    expected.push_back(mark(t + 10 * 4096 + 2));
    expected.push_back(single_beat(t + 20 * 4096, crystal_of(5, 2), 16'd500));
    finish("three_in_a_row", 1, 4, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Release timing
  // ---------------------------------------------------------------------------
  task automatic test_timing();
    time_t t;
    int    waited;

    // both members due on arrival, the opener waits for its reload
    start(16, 1);
    t = at(now - 40, 9);
    send(t, crystal_of(2, 3), 16'd220, 1'b1);
    send(t + 4096, crystal_of(3, 3), 16'd230, 1'b1);
    expected.push_back(single_beat(t, crystal_of(3, 3), 16'd450));
    finish("both_due", 1, 0, 0);

    // a single that arrives in the join clock between the two members is the
    // next head
    start(16, 3);
    t = at(now + 2, 0);
    send(t, crystal_of(2, 3), 16'd220, 1'b1);
    send(t + 2 * 4096, crystal_of(1, 3), 16'd230, 1'b1);
    waited = 0;
    while (!(dut.pair_join && dut.due_now[0] && !dut.entry_due[0]) && waited < 100) begin
      clocks(1);
      waited++;
    end
    if (waited >= 100) fail("new_head: the pair never came due");
    send(t + 4096, crystal_of(4, 4), 16'd480, 1'b0);
    expected.push_back(single_beat(t, crystal_of(1, 3), 16'd450));
    expected.push_back(single_beat(t + 4096, crystal_of(4, 4), 16'd480));
    finish("new_head", 1, 0, 0);

    // a partial at the head waits while singles keep landing behind it
    start(16, 1);
    t = at(now + 2, 0);
    send(t, crystal_of(2, 3), 16'd220, 1'b1);
    waited = 0;
    while (time_lt(dut.release_time, t - 6 * 4096) && waited < 100) begin
      clocks(1);
      waited++;
    end
    for (int i = 0; i < 16; i++) send(t + 256 * (16 - i), crystal_of(5, i), 16'd450, 1'b0);
    expected.push_back(mark(t));
    for (int i = 15; i >= 0; i--) begin
      expected.push_back(single_beat(t + 256 * (16 - i), crystal_of(5, i), 16'd450));
    end
    finish("head_waits", 0, 1, 0);

    // RUN clear: held partials are still joined or dropped by the rule
    start(16, 1);
    t = at(now + 2, 0);
    send(t, crystal_of(0, 3), 16'd220, 1'b1);
    send(t + 4096, crystal_of(1, 3), 16'd230, 1'b1);
    send(t + 3 * 4096, crystal_of(1, 4), 16'd230, 1'b1);
    cfg.run = 1'b0;
    expected.push_back(single_beat(t, crystal_of(1, 3), 16'd450));
    expected.push_back(mark(t + 3 * 4096));
    finish("run_clear", 1, 1, 0, 1'b1);

    // a reset drops held partials with no count
    start(16, 1);
    t = at(now + 2, 0);
    send(t, crystal_of(0, 3), 16'd220, 1'b1);
    send(t + 4096, crystal_of(1, 3), 16'd230, 1'b1);
    start(16, 1);
    finish("reset_held", 0, 0, 0);

    test_drain();
  endtask

  // Stopped after a single, idle stays clear until a watermark has passed the
  // single by 1056 periods, and then sets with no further beat.
  task automatic test_drain();
    localparam time_t DRAIN_SPAN = time_t'((1024 + 32) * 4096);
    localparam int INTERVAL = 64;
    localparam int LIMIT = 4000;
    time_t t;
    int    waited;
    int    passed_at;
    int    drain_marks;

    start(16, 1, INTERVAL);
    t = at(now + 2, 0);
    send(t, crystal_of(4, 1), 16'd450, 1'b0);
    waited = 0;
    while (!(sorted.valid && !sorted.data.wm) && waited < 100) begin
      clocks(1);
      waited++;
    end
    if (waited >= 100) fail("drain: the single never left");
    clocks(2);
    cfg.run = 1'b0;

    passed_at   = -1;
    drain_marks = 0;
    for (int k = 0; k < LIMIT; k++) begin
      clocks(1);
      if (sorted.valid && passed_at >= 0) fail($sformatf("drain: beat %0d clocks after the last", k - passed_at));
      if (sorted.valid && sorted.data.wm && passed_at < 0) begin
        drain_marks++;
        if (!time_lt(sorted.data.single.ts, t + DRAIN_SPAN)) passed_at = k;
      end
      if (passed_at < 0 && idle) begin
        fail($sformatf("drain: idle set %0d clocks after the stop, %0d watermarks sent", k,
                       drain_marks));
      end
      if (passed_at >= 0 && k > passed_at + 2 && !idle) begin
        fail($sformatf("drain: idle clear %0d clocks after the last watermark", k - passed_at));
      end
      if (passed_at >= 0 && k > passed_at + 4 * INTERVAL) break;
    end
    if (passed_at < 0) fail($sformatf("drain: no watermark passed the single in %0d clocks", LIMIT));
    $display("drain: %0d watermarks after the stop, the last %0d clocks after it", drain_marks,
             passed_at);
  endtask

  // ---------------------------------------------------------------------------
  // Full buffer
  // ---------------------------------------------------------------------------
  task automatic test_full();
    time_t t;
    time_t held [$];

    // a partial older than every held entry is dropped at once, and a second
    // one at the same time leaves no beat
    start(1000, 2);
    t = at(now + 10, 0);
    for (int i = 0; i < DEPTH; i++) send(t + 4096 * (i + 10), crystal_of(3, i), 16'd450, 1'b0);
    clocks(3);
    send(t, crystal_of(1, 1), 16'd200, 1'b1);
    send(t, crystal_of(2, 1), 16'd220, 1'b1);
    expected.push_back(mark(t));
    for (int i = 0; i < DEPTH; i++) expected.push_back(single_beat(t + 4096 * (i + 10), crystal_of(3, i), 16'd450));
    finish("full_older_partial", 0, 2, 2);

    // a partial head with a valid check is joined by an early release
    start(1000, 2);
    t = at(now + 10, 0);
    send(t, crystal_of(1, 1), 16'd200, 1'b1);
    send(t + 4096, crystal_of(2, 1), 16'd220, 1'b1);
    for (int i = 0; i < DEPTH - 2; i++) send(t + 4096 * (i + 10), crystal_of(3, i), 16'd450, 1'b0);
    clocks(3);
    send(t + 4096 * 60, crystal_of(4, 0), 16'd450, 1'b0);
    expected.push_back(single_beat(t, crystal_of(2, 1), 16'd420));
    for (int i = 0; i < DEPTH - 2; i++) expected.push_back(single_beat(t + 4096 * (i + 10), crystal_of(3, i), 16'd450));
    expected.push_back(single_beat(t + 4096 * 60, crystal_of(4, 0), 16'd450));
    finish("full_join", 1, 0, 1);

    // singles on consecutive clocks at a full buffer: the second partial is
    // released before its check is valid and is dropped
    start(1000, 2);
    t = at(now + 10, 0);
    send(t, crystal_of(1, 1), 16'd200, 1'b1);
    send(t + 4096, crystal_of(1, 2), 16'd220, 1'b1);
    for (int i = 0; i < DEPTH - 2; i++) send(t + 4096 * (i + 10), crystal_of(3, i), 16'd450, 1'b0);
    clocks(3);
    send(t + 4096 * 60, crystal_of(4, 0), 16'd450, 1'b0);
    send(t + 4096 * 61, crystal_of(4, 1), 16'd450, 1'b0);
    expected.push_back(mark(t));
    expected.push_back(mark(t + 4096));
    for (int i = 0; i < DEPTH - 2; i++) expected.push_back(single_beat(t + 4096 * (i + 10), crystal_of(3, i), 16'd450));
    expected.push_back(single_beat(t + 4096 * 60, crystal_of(4, 0), 16'd450));
    expected.push_back(single_beat(t + 4096 * 61, crystal_of(4, 1), 16'd450));
    finish("full_reload", 0, 2, 2);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  // Singles and partials at random times under the release threshold, with
  // watermarks and bursts that fill the buffer. The bound checker holds the
  // pair rule. Here every input must end once.
  task automatic test_random(input int count);
    int    latency;
    int    window;
    time_t base;

    for (int round = 0; round < 4; round++) begin
      latency = (round == 3) ? 80 : $urandom_range(8, 40);
      window  = $urandom_range(1, 4);
      start(latency, window, $urandom_range(4, 40));
      for (int r = 0; r < NUM_BLOCKS; r++) cfg.ics_adj[r] = NUM_BLOCKS'($urandom);
      for (int i = 0; i < count; i++) begin
        if ($urandom_range(0, 99) < ((round == 3) ? 95 : 60)) begin
          base = at(now - coarse_t'($urandom_range(0, latency / 2)), 0);
          if ($urandom_range(0, 19) == 0) base = at(now - coarse_t'(latency + $urandom_range(0, 3)), 0);
          if ($urandom_range(0, 3) == 0) base = base + time_t'($urandom_range(0, 3));
          else base = base + time_t'($urandom_range(0, 3 * 4096));
          if ($urandom_range(0, 1) == 0) begin
            send(base, crystal_of($urandom_range(0, 7), $urandom_range(0, 255)),
                 16'($urandom_range(100, 399)), 1'b1);
          end else begin
            send(base, crystal_of($urandom_range(0, 7), $urandom_range(0, 255)),
                 16'($urandom_range(400, 600)), 1'b0);
          end
        end else begin
          clocks(1);
        end
      end
      finish_random(round);
    end
  endtask

  task automatic finish_random(input int round);
    int waited = 0;
    int singles_out = 0;
    while ((!idle || dut.entry_valid != '0) && waited < 5000) begin
      clocks(1);
      waited++;
    end
    clocks(4);
    foreach (beats[i]) singles_out += int'(!beats[i].wm);
    if (sent_singles + sent_partials != singles_out + count_recovered + count_unpaired + count_late) begin
      fail($sformatf("round %0d: %0d in, %0d singles out, %0d recovered, %0d unpaired, %0d late",
                     round, sent_singles + sent_partials, singles_out, count_recovered,
                     count_unpaired, count_late));
    end
    $display("random round %0d: %0d singles and %0d partials in, %0d beats, recovered %0d, unpaired %0d, early %0d, late %0d",
             round, sent_singles, sent_partials, beats.size(), count_recovered, count_unpaired,
             count_early, count_late);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    rst_n           = 1'b0;
    errors          = 0;
    cycle           = 0;
    now             = '1 - coarse_t'(3000);
    cfg             = '0;
    cmd             = '0;
    singles.valid   = 1'b0;
    singles.partial = 1'b0;
    singles.data    = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rule";
    case (test_name)
      "rule":   test_rule();
      "timing": test_timing();
      "full":   test_full();
      "random": test_random(3000);
      default:  $fatal(1, "unknown test %s", test_name);
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
