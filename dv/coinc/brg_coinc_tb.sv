// =============================================================================
// brg_coinc_tb.sv : coincidence and list-mode testbench
// =============================================================================

module brg_coinc_tb;
  import brg_pkg::*;
  import brg_model_pkg::*;
  import brg_coinc_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam longint LAG = 64;
  localparam longint WATCHDOG = 400_000;
  localparam int DRAIN_CLOCKS = 64;

  logic clk = 1'b0;

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                         rst_n;
  logic                         cg_open;
  cfg_t                         cfg;
  cmd_t                         cmd;
  coarse_t                      now;
  logic                         gate_in;
  logic                         m_lm_tvalid;
  logic                         m_lm_tready;
  logic     [         LM_W-1:0] m_lm_tdata;
  logic     [    CNT_IDX_W-1:0] snap_index;
  logic     [        CNT_W-1:0] snap_value;
  cnt_inc_t [COINC_NUM_CNT-1:0] inc_prompt;
  cnt_inc_t [COINC_NUM_CNT-1:0] inc_delayed;
  cnt_inc_t                     inc_delay_drop;
  cnt_inc_t                     inc_delay_flush;
  cnt_inc_t                     inc_words;
  cnt_inc_t                     inc_drop_prompt;
  cnt_inc_t                     inc_drop_delayed;
  cnt_inc_t                     inc_drop_tag;
  cnt_inc_t                     inc_drop_snapshot;
  cnt_inc_t                     inc_drop_live;
  cnt_inc_t                     inc_time_tags;
  cnt_inc_t                     inc_gate_tags;
  cnt_inc_t                     inc_snapshots;
  cnt_inc_t                     inc_records;
  cnt_inc_t                     inc_packed_words;
  logic                         coinc_idle;
  logic                         lm_idle;

  brg_merge_if merged ();
  brg_coinc_if pairs ();
  brg_live_if  live ();

  // ---------------------------------------------------------------------------
  // Live-time word source
  // ---------------------------------------------------------------------------
  // Random dead words stand in for brg_live. A word is held while it waits,
  // unless it is expired, which list mode drops when its staging FIFO is full.
  logic [LM_W-1:0] live_sent    [$];
  logic [LM_W-1:0] live_got     [$];
  longint          live_dropped = 0;
  int              live_percent = 90;
  bit              live_on      = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      live.valid   <= 1'b0;
      live.expired <= 1'b0;
      live.word    <= '0;
    end else begin
      if (live.valid && live.ready) live_sent.push_back(live.word);
      if (live.valid && live.expired && !live.ready) live_dropped++;
      if (!live.valid || live.ready || live.expired) begin
        live.valid   <= live_on && ($urandom_range(99) < live_percent);
        live.expired <= ($urandom_range(99) < 30);
        live.word    <= {LM_TAG, TAG_DEAD, 26'($urandom), 32'($urandom)};
      end
    end
  end

  brg_coinc u_coinc (
      .clk            (clk),
      .rst_n          (rst_n),
      .cg_open        (cg_open),
      .test_cg_en     (1'b0),
      .cfg            (cfg),
      .cmd            (cmd),
      .merged         (merged.dst),
      .pairs          (pairs.src),
      .inc_prompt     (inc_prompt),
      .inc_delayed    (inc_delayed),
      .inc_delay_drop (inc_delay_drop),
      .inc_delay_flush(inc_delay_flush),
      .idle           (coinc_idle),
      .held_idle      ()
  );

  // ---------------------------------------------------------------------------
  // Gates-open copy
  // ---------------------------------------------------------------------------
  // The copy takes the same inputs with test_cg_en high. Without +CG_OPEN
  // every output of the gated unit must match it in every clock.
  cnt_inc_t [COINC_NUM_CNT-1:0] open_prompt;
  cnt_inc_t [COINC_NUM_CNT-1:0] open_delayed;
  cnt_inc_t                     open_delay_drop;
  cnt_inc_t                     open_delay_flush;
  logic                         open_idle;

  brg_coinc_if pairs_open ();

  brg_coinc u_coinc_open (
      .clk            (clk),
      .rst_n          (rst_n),
      .cg_open        (1'b0),
      .test_cg_en     (1'b1),
      .cfg            (cfg),
      .cmd            (cmd),
      .merged         (merged.dst),
      .pairs          (pairs_open.src),
      .inc_prompt     (open_prompt),
      .inc_delayed    (open_delayed),
      .inc_delay_drop (open_delay_drop),
      .inc_delay_flush(open_delay_flush),
      .idle           (open_idle),
      .held_idle      ()
  );

  clocking open_mon @(posedge clk);
    input rst_n;
    input prompt_valid = pairs.prompt_valid, prompt = pairs.prompt;
    input delayed_valid = pairs.delayed_valid, delayed = pairs.delayed;
    input wm_valid = pairs.wm_valid, wm = pairs.wm;
    input inc_prompt, inc_delayed, inc_delay_drop, inc_delay_flush, coinc_idle;
    input open_prompt_valid = pairs_open.prompt_valid, open_prompt_pair = pairs_open.prompt;
    input open_delayed_valid = pairs_open.delayed_valid, open_delayed_pair = pairs_open.delayed;
    input open_wm_valid = pairs_open.wm_valid, open_wm = pairs_open.wm;
    input open_prompt, open_delayed, open_delay_drop, open_delay_flush, open_idle;
  endclocking

  int open_reports = 0;

  always @(open_mon) begin
    if (open_mon.rst_n === 1'b1 && (
        open_mon.prompt_valid !== open_mon.open_prompt_valid
        || (open_mon.prompt_valid === 1'b1 && open_mon.prompt !== open_mon.open_prompt_pair)
        || open_mon.delayed_valid !== open_mon.open_delayed_valid
        || (open_mon.delayed_valid === 1'b1 && open_mon.delayed !== open_mon.open_delayed_pair)
        || open_mon.wm_valid !== open_mon.open_wm_valid
        || (open_mon.wm_valid === 1'b1 && open_mon.wm !== open_mon.open_wm)
        || {open_mon.inc_prompt, open_mon.inc_delayed, open_mon.inc_delay_drop,
            open_mon.inc_delay_flush} !== {open_mon.open_prompt, open_mon.open_delayed,
            open_mon.open_delay_drop, open_mon.open_delay_flush}
        || open_mon.coinc_idle !== open_mon.open_idle)) begin
      if (open_reports++ < 5) scoreboard.fail($sformatf(
          "gated and gates-open units differ: pairs %b%b %b%b, watermark %b %h %b %h, counts %h %h, idle %b %b",
          open_mon.prompt_valid, open_mon.delayed_valid, open_mon.open_prompt_valid,
          open_mon.open_delayed_valid, open_mon.wm_valid, open_mon.wm, open_mon.open_wm_valid,
          open_mon.open_wm, {open_mon.inc_prompt, open_mon.inc_delayed, open_mon.inc_delay_drop,
          open_mon.inc_delay_flush}, {open_mon.open_prompt, open_mon.open_delayed,
          open_mon.open_delay_drop, open_mon.open_delay_flush}, open_mon.coinc_idle,
          open_mon.open_idle));
    end
  end

  brg_lm u_lm (
      .clk              (clk),
      .rst_n            (rst_n),
      .cg_open          (cg_open),
      .test_cg_en       (1'b0),
      .cfg              (cfg),
      .cmd              (cmd),
      .now              (now),
      .gate_in          (gate_in),
      .pairs            (pairs.dst),
      .live             (live.dst),
      .m_lm_tvalid      (m_lm_tvalid),
      .m_lm_tready      (m_lm_tready),
      .m_lm_tdata       (m_lm_tdata),
      .snap_start       (snap_start),
      .snap_held        (snap_held),
      .snap_busy        (snap_busy),
      .snap_index       (snap_index),
      .snap_value       (snap_value),
      .inc_words        (inc_words),
      .inc_drop_prompt  (inc_drop_prompt),
      .inc_drop_delayed (inc_drop_delayed),
      .inc_drop_tag     (inc_drop_tag),
      .inc_drop_snapshot(inc_drop_snapshot),
      .inc_drop_live    (inc_drop_live),
      .inc_time_tags    (inc_time_tags),
      .inc_gate_tags    (inc_gate_tags),
      .inc_snapshots    (inc_snapshots),
      .inc_records      (inc_records),
      .inc_packed_words (inc_packed_words),
      .idle             (lm_idle)
  );

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  logic    load_request;
  coarse_t load_value;

  always @(posedge clk) begin
    if (load_request) now <= load_value;
    else now <= now + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Counters and the snapshot shadow
  // ---------------------------------------------------------------------------
  longint                             counter       [NUM_CNT];
  longint                             counter_start [NUM_CNT];
  logic   [NUM_CNT_USED-1:0][CNT_W-1:0] counter_values;
  logic                               snap_latch;
  logic                               snap_start;
  logic                               snap_held;
  logic                               snap_busy;
  int                                 latches;
  lm_scoreboard                       scoreboard;

  // The shadow takes counter_values, which hold the counts before this
  // clock's increments, and the scoreboard records the same values.
  always @(posedge clk) begin
    if (rst_n && snap_latch) begin
      for (int i = 0; i < NUM_CNT; i++) begin
        scoreboard.snapshot_values[latches%256][i] =
            (i < NUM_CNT_USED) ? longint'(CNT_W'(counter[i])) : 0;
      end
      latches <= latches + 1;
    end
    if (rst_n) begin
      for (int i = 0; i < COINC_NUM_CNT; i++) begin
        counter[CNT_P_PAIRS+i] += longint'(inc_prompt[i]);
        counter[CNT_D_PAIRS+i] += longint'(inc_delayed[i]);
      end
      counter[CNT_DELAY_DROP] += longint'(inc_delay_drop);
      counter[CNT_LM_WORDS] += longint'(inc_words);
      counter[CNT_LM_DROP_PROMPT] += longint'(inc_drop_prompt);
      counter[CNT_LM_DROP_DELAYED] += longint'(inc_drop_delayed);
      counter[CNT_LM_DROP_TAG] += longint'(inc_drop_tag);
      counter[CNT_LM_DROP_SNAPSHOT] += longint'(inc_drop_snapshot);
      counter[CNT_LM_DROP_LIVE] += longint'(inc_drop_live);
      counter[CNT_TIME_TAGS] += longint'(inc_time_tags);
      counter[CNT_GATE_TAGS] += longint'(inc_gate_tags);
      counter[CNT_SNAPSHOTS] += longint'(inc_snapshots);
      counter[CNT_LM_COUNT_RECORDS] += longint'(inc_records);
      counter[CNT_LM_PACKED_WORDS] += longint'(inc_packed_words);
    end
    for (int i = 0; i < NUM_CNT_USED; i++) counter_values[i] <= CNT_W'(counter[i]);
  end

  brg_csr_snapshot u_snapshot (
      .clk         (clk),
      .gated_clk   (clk),
      .rst_n       (rst_n),
      .cg_open     (1'b1),
      .test_cg_en  (1'b0),
      .command     (cmd.snapshot),
      .time_load   (cmd.time_load),
      .periodic    (cfg.snap_periodic),
      .interval    (cfg.snap_interval),
      .now         (now),
      .counters    (counter_values),
      .snap_busy   (snap_busy),
      .snap_start  (snap_start),
      .snap_held   (snap_held),
      .snap_wake   (),
      .snap_pending(),
      .snap_index  (snap_index),
      .snap_value  (snap_value)
  );

  // the clock in which the shadow takes the counts
  assign snap_latch = u_snapshot.snap_latch;

  // ---------------------------------------------------------------------------
  // List-mode sink with backpressure
  // ---------------------------------------------------------------------------
  int ready_percent;
  bit stall;
  bit need_drop_at_tag;

  always @(posedge clk) begin
    if (rst_n && m_lm_tvalid && m_lm_tready) begin
      if (m_lm_tdata[63:62] == LM_TAG && m_lm_tdata[61:58] == TAG_DEAD) begin
        live_got.push_back(m_lm_tdata);
      end else begin
        scoreboard.words.push_back(m_lm_tdata);
      end
    end
    m_lm_tready <= !stall && ($urandom_range(99) < ready_percent);
  end

  // ---------------------------------------------------------------------------
  // Pairs at the comparator outputs
  // ---------------------------------------------------------------------------
  pair_t prompt_seen [$];
  pair_t delayed_seen[$];

  always @(posedge clk) begin
    if (rst_n && pairs.prompt_valid) prompt_seen.push_back(pairs.prompt);
    if (rst_n && pairs.delayed_valid) delayed_seen.push_back(pairs.delayed);
  end

  function automatic void compare_pairs(string path, m_pair_t expected[$], pair_t observed[$]);
    int shown;
    shown = 0;
    if (observed.size() != expected.size()) begin
      scoreboard.fail($sformatf("%s pairs: %0d observed, model %0d", path, observed.size(),
                                expected.size()));
    end
    foreach (observed[i]) begin
      if (i >= expected.size()) break;
      if (!same_pair(expected[i], observed[i]) && shown < 5) begin
        shown++;
        scoreboard.fail($sformatf({"%s pair %0d: %0h layer %0d and %0h layer %0d tof %0d, ",
                                   "model %0h layer %0d and %0h layer %0d tof %0d"}, path, i,
                                  observed[i].crystal_a, observed[i].layer_a,
                                  observed[i].crystal_b, observed[i].layer_b, observed[i].tof,
                                  expected[i].crystal_a, expected[i].layer_a,
                                  expected[i].crystal_b, expected[i].layer_b, expected[i].tof));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Ports in reset and drop accounting cases
  // ---------------------------------------------------------------------------
  int reset_port_errors;
  int drops_at_drop_tag;

  always @(posedge clk) begin
    if (!rst_n && m_lm_tvalid) reset_port_errors++;
    if (rst_n && u_lm.drop_written && u_lm.drops_now != '0) drops_at_drop_tag++;
  end

  // ---------------------------------------------------------------------------
  // RUN rises and their settings
  // ---------------------------------------------------------------------------
  // The unit sees a rise in the first clock after reset when RUN is already
  // set, and at every later rise of cfg.run.
  bit run_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_seen <= 1'b0;
    end else begin
      run_seen <= cfg.run;
      if (cfg.run && !run_seen) scoreboard.formats_expected.push_back(format_word(cfg));
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  longint clocks;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG) $fatal(1, "watchdog: test still running after %0d clocks", clocks);
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  bit    beat_seen;
  time_t beat_last;

  task automatic send_beat(bit is_mark, time_t ts, tb_single_t single);
    mbeat_t beat;
    beat                = '0;
    beat.wm             = is_mark;
    beat.single.ts      = ts;
    beat.single.crystal = is_mark ? '0 : single.crystal;
    beat.single.layer   = is_mark ? 1'b0 : single.layer;
    beat.single.energy  = is_mark ? '0 : single.energy;
    beat.origin         = is_mark ? '0 : ORIGIN_W'(single.origin);
    beat.owned          = is_mark ? 1'b0 : single.owned;
    merged.valid <= 1'b1;
    merged.data  <= beat;
    beat_seen = 1;
    beat_last = ts;
    @(posedge clk);
    merged.valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic send_mark(time_t ts);
    tb_single_t none;
    none = '{default: 0};
    send_beat(1, ts, none);
  endtask

  // Singles leave LAG periods after their time, with watermarks in the gaps.
  task automatic drive(tb_single_t singles[$]);
    int idle_clocks;
    int mark_gap;
    idle_clocks = 0;
    mark_gap    = $urandom_range(40, 6);
    foreach (singles[i]) begin
      forever begin
        if (coarse_distance(now, singles[i].ts[TIME_W-1:FRAC_W]) >= LAG) begin
          send_beat(0, singles[i].ts, singles[i]);
          idle_clocks = 0;
          break;
        end
        if (idle_clocks >= mark_gap) begin
          time_t mark;
          mark = coarse_to_time(now - COARSE_W'(LAG));
          if (time_distance(mark, singles[i].ts) > 0) mark = singles[i].ts;
          if (!beat_seen || time_distance(mark, beat_last) > 0) send_mark(mark);
          idle_clocks = 0;
          mark_gap    = $urandom_range(40, 6);
          continue;
        end
        @(posedge clk);
        idle_clocks++;
      end
    end
  endtask

  function automatic tb_single_t make_single(time_t ts, int origin);
    tb_single_t single;
    single.ts     = ts;
    single.origin = origin;
    single.layer  = 1'($urandom);
    if (origin == 0) begin
      single.crystal = {cfg.sector_id, 11'($urandom)};
      single.owned   = 0;
    end else begin
      single.crystal = {cfg.imports[origin-1].sector, 11'($urandom)};
      single.owned   = cfg.imports[origin-1].owned;
    end
    case ($urandom_range(
        9
    ))
      0:       single.energy = 16'hFFFF;
      1:       single.energy = 16'($urandom);
      default: single.energy = 16'($urandom_range(4000, 100));
    endcase
    return single;
  endfunction

  function automatic int random_origin();
    if ($urandom_range(99) < 40) return 0;
    return $urandom_range(NUM_IMPORTS, 1);
  endfunction

  // Clusters of two to six singles inside one window, between lone singles.
  function automatic void random_stream(int count, time_t start, int mean_gap,
                                        ref tb_single_t singles[$]);
    time_t t;
    int    span;
    t    = start;
    span = int'(cfg.window) * 4096;
    while (singles.size() < count) begin
      if ($urandom_range(99) < 45) begin
        int members;
        members = $urandom_range(6, 2);
        for (int m = 0; m < members; m++) begin
          t += time_t'($urandom_range(span / 2, 1));
          singles.push_back(make_single(t, random_origin()));
        end
      end else begin
        t += time_t'($urandom_range(2 * mean_gap * 4096, 1));
        singles.push_back(make_single(t, random_origin()));
      end
      t += time_t'($urandom_range(mean_gap * 4096, 1));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task automatic default_config();
    cfg                = '0;
    cfg.run            = 1'b1;
    cfg.sector_id      = 4'd3;
    cfg.window         = 5'd4;
    cfg.fan            = 16'hFF00;
    cfg.delayed_enable = 1'b1;
    cfg.delay_offset   = 10'd40;
    cfg.lm_eshift      = 4'd4;
    for (int i = 0; i < NUM_IMPORTS; i++) begin
      cfg.imports[i].enable = 1'b1;
      cfg.imports[i].owned  = 1'($urandom);
      cfg.imports[i].sector = 4'($urandom_range(15));
    end
    cfg.imports[0].owned  = 1'b1;
    cfg.imports[0].sector = cfg.sector_id + 4'd8;
  endtask

  // ---------------------------------------------------------------------------
  // Gating input
  // ---------------------------------------------------------------------------
  bit gate_running;

  task automatic gate_toggles();
    while (gate_running) begin
      repeat ($urandom_range(900, 200)) @(posedge clk);
      if (!gate_running) break;
      gate_in <= !gate_in;
      if (gate_in ? cfg.gate_fall : cfg.gate_rise) begin
        scoreboard.gate_times.push_back(now);
        scoreboard.gate_rising.push_back(!gate_in);
      end
    end
  endtask

  // Consumer stalls, each after 600 to 1,500 clocks of flow and up to
  // stall_max clocks long (at least a third of that).
  task automatic stall_bursts(int count, int stall_max);
    repeat (count) begin
      repeat ($urandom_range(1500, 600)) @(posedge clk);
      stall = 1;
      repeat ($urandom_range(stall_max, stall_max / 3)) @(posedge clk);
      stall = 0;
    end
  endtask

  task automatic gate_step();
    gate_in <= !gate_in;
    if (gate_in ? cfg.gate_fall : cfg.gate_rise) begin
      scoreboard.gate_times.push_back(now);
      scoreboard.gate_rising.push_back(!gate_in);
    end
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // End of test and checks
  // ---------------------------------------------------------------------------
  task automatic finish_and_check(tb_single_t singles[$], bit delayed_checked);
    brg_model_cfg   model_cfg;
    brg_coinc_model prompt_model;
    brg_coinc_model delayed_model;
    m_single_t      merged_stream [      $];
    m_single_t      delayed_stream[      $];
    longint         delta         [NUM_CNT];
    longint     drops;
    time_t      last;
    int         quiet;
    longint     discarded;
    longint     clears;
    longint     words_written;

    // A time tag held at the clear of TAG_EN is discarded.
    clears            = longint'(cfg.tag_enable);
    cfg.tag_enable    = 1'b0;
    cfg.snap_periodic = 1'b0;
    gate_running      = 0;
    last              = singles.size() > 0 ? singles[$].ts : beat_last;
    while (coarse_distance(
        now, last[TIME_W-1:FRAC_W]
    ) < LAG + longint'(cfg.delay_offset) + 40) begin
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
    send_mark(coarse_to_time(now + COARSE_W'(8)));

    stall         = 0;
    live_percent  = 0;
    ready_percent = 100;
    quiet         = 0;
    while (quiet < DRAIN_CLOCKS) begin
      @(posedge clk);
      quiet = (coinc_idle && lm_idle && !m_lm_tvalid) ? quiet + 1 : 0;
    end

    // expected values from the block model
    model_cfg              = new();
    model_cfg.sector_id    = int'(cfg.sector_id);
    model_cfg.window       = int'(cfg.window);
    model_cfg.fan          = int'(cfg.fan);
    model_cfg.delay_offset = int'(cfg.delay_offset);
    model_cfg.lm_eshift    = int'(cfg.lm_eshift);
    foreach (singles[i]) merged_stream.push_back(model_single(singles[i]));
    prompt_model  = new(model_cfg, 0);
    delayed_model = new(model_cfg, 1);
    prompt_model.reset();
    delayed_model.reset();
    prompt_model.accept_stream(merged_stream);
    if (delayed_checked) begin
      delayed_model.delayed_input(merged_stream, delayed_stream);
      delayed_model.accept_stream(delayed_stream);
    end
    model_pairs(prompt_model.pairs, scoreboard.prompt_expected);
    model_pairs(delayed_model.pairs, scoreboard.delayed_expected);
    foreach (delta[i]) delta[i] = counter[i] - counter_start[i];
    words_written = scoreboard.words.size();
    if (cfg.lm_compress) begin
      scoreboard.unpack(scoreboard.formats_expected[$]);
      if (scoreboard.packed_words != delta[CNT_LM_PACKED_WORDS]
          || scoreboard.records != delta[CNT_LM_COUNT_RECORDS]) begin
        scoreboard.fail($sformatf("%0d packed words holding %0d records, %0d and %0d counted",
                                  scoreboard.packed_words, scoreboard.records,
                                  delta[CNT_LM_PACKED_WORDS], delta[CNT_LM_COUNT_RECORDS]));
      end
      $display("packed words %0d, records %0d", scoreboard.packed_words, scoreboard.records);
    end
    scoreboard.check();
    compare_pairs("prompt", prompt_model.pairs, prompt_seen);
    if (delayed_checked) compare_pairs("delayed", delayed_model.pairs, delayed_seen);

    for (int i = 0; i < COINC_NUM_CNT; i++) begin
      if (delta[CNT_P_PAIRS+i] != prompt_model.count[i]) begin
        scoreboard.fail(
            $sformatf(
            "prompt counter %0d: %0d, model %0d", i, delta[CNT_P_PAIRS+i], prompt_model.count[i]
            ));
      end
      if (delayed_checked && delta[CNT_D_PAIRS+i] != delayed_model.count[i]) begin
        scoreboard.fail($sformatf(
                        "delayed counter %0d: %0d, model %0d",
                        i,
                        delta[CNT_D_PAIRS+i],
                        delayed_model.count[i]
                        ));
      end
    end
    if (reset_port_errors != 0) begin
      scoreboard.fail($sformatf("m_lm_tvalid high in %0d reset clocks", reset_port_errors));
    end
    if (!cfg.lm_compress && (delta[CNT_LM_COUNT_RECORDS] != 0 || delta[CNT_LM_PACKED_WORDS] != 0)) begin
      scoreboard.fail($sformatf("plain mode counted %0d records and %0d packed words",
                                delta[CNT_LM_COUNT_RECORDS], delta[CNT_LM_PACKED_WORDS]));
    end
    if (delta[CNT_DELAY_DROP] != 0) begin
      scoreboard.fail($sformatf("%0d delay FIFO drops", delta[CNT_DELAY_DROP]));
    end

    drops = delta[CNT_LM_DROP_PROMPT] + delta[CNT_LM_DROP_DELAYED] + delta[CNT_LM_DROP_TAG]
          + delta[CNT_LM_DROP_SNAPSHOT] + delta[CNT_LM_DROP_LIVE];
    $display("live words: %0d sent, %0d received, %0d dropped, %0d counted", live_sent.size(),
             live_got.size(), live_dropped, delta[CNT_LM_DROP_LIVE]);
    if (live_got != live_sent) scoreboard.fail("live words differ");
    if (live_dropped != delta[CNT_LM_DROP_LIVE]) scoreboard.fail("live drops differ");
    if (scoreboard.prompt_missing != delta[CNT_LM_DROP_PROMPT]) begin
      scoreboard.fail($sformatf(
                      "%0d prompt words missing, %0d counted",
                      scoreboard.prompt_missing,
                      delta[CNT_LM_DROP_PROMPT]
                      ));
    end
    if (scoreboard.delayed_missing != delta[CNT_LM_DROP_DELAYED]) begin
      scoreboard.fail($sformatf(
                      "%0d delayed words missing, %0d counted",
                      scoreboard.delayed_missing,
                      delta[CNT_LM_DROP_DELAYED]
                      ));
    end
    if (scoreboard.time_missing + scoreboard.gate_missing > delta[CNT_LM_DROP_TAG]) begin
      scoreboard.fail($sformatf(
                      "%0d tags missing, %0d counted",
                      scoreboard.time_missing + scoreboard.gate_missing,
                      delta[CNT_LM_DROP_TAG]
                      ));
    end
    discarded = delta[CNT_TIME_TAGS] + delta[CNT_GATE_TAGS] - scoreboard.time_tags
              - scoreboard.gate_tags - delta[CNT_LM_DROP_TAG];
    if (discarded < 0 || discarded > clears) begin
      scoreboard.fail($sformatf(
                      "%0d time and %0d gating tags written, %0d dropped, %0d generated",
                      scoreboard.time_tags,
                      scoreboard.gate_tags,
                      delta[CNT_LM_DROP_TAG],
                      delta[CNT_TIME_TAGS] + delta[CNT_GATE_TAGS]
                      ));
    end
    if (scoreboard.snapshot_missing > delta[CNT_LM_DROP_SNAPSHOT]
        || scoreboard.snapshot_words + delta[CNT_LM_DROP_SNAPSHOT] != NUM_CNT * delta[CNT_SNAPSHOTS]) begin
      scoreboard.fail($sformatf(
                      "%0d snapshot words, %0d missing, %0d dropped, %0d snapshots",
                      scoreboard.snapshot_words,
                      scoreboard.snapshot_missing,
                      delta[CNT_LM_DROP_SNAPSHOT],
                      delta[CNT_SNAPSHOTS]
                      ));
    end
    if (scoreboard.drop_tag_sum != drops) begin
      scoreboard.fail($sformatf("drop tags carry %0d, %0d dropped", scoreboard.drop_tag_sum, drops
                      ));
    end
    if (words_written + longint'(live_got.size()) != delta[CNT_LM_WORDS]) begin
      scoreboard.fail($sformatf("%0d words received, %0d counted",
                                words_written + longint'(live_got.size()), delta[CNT_LM_WORDS]));
    end

    $display("singles %0d, prompt pairs %0d, delayed pairs %0d, words %0d, drops %0d",
             singles.size(), prompt_model.pairs.size(), delayed_model.pairs.size(),
             scoreboard.words.size(), drops);
    $display("prompt counters %p, delayed counters %p", prompt_model.count,
             delayed_model.count);
    $display("time tags %0d, gating tags %0d, discarded %0d, snapshots %0d",
             scoreboard.time_tags, scoreboard.gate_tags, discarded, delta[CNT_SNAPSHOTS]);
    $display("drops in the clock of a drop tag %0d", drops_at_drop_tag);
    if (need_drop_at_tag && drops_at_drop_tag == 0) begin
      scoreboard.fail("no drop met the writing of a drop tag");
    end
    if (scoreboard.errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", scoreboard.errors);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Reset and time load
  // ---------------------------------------------------------------------------
  task automatic reset_and_load(coarse_t preset);
    rst_n        = 1'b0;
    cmd          = '0;
    merged.valid = 1'b0;
    merged.data  = '0;
    gate_in      = 1'b0;
    load_request = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    foreach (counter[i]) counter_start[i] = counter[i];
    @(posedge clk);
    cmd.time_load <= 1'b1;
    load_request  <= 1'b1;
    load_value    <= preset;
    @(posedge clk);
    cmd.time_load <= 1'b0;
    load_request  <= 1'b0;
    repeat (4) @(posedge clk);
    live_on = 1;
  endtask

  // Reset with groups open and words held, beats offered during reset, and
  // the first beat of the next stream in the first clock after reset.
  task automatic reset_in_traffic(ref tb_single_t next[$]);
    tb_single_t pair_local;
    tb_single_t pair_import;
    time_t      t;

    ready_percent = 100;
    stall         = 0;
    rst_n        <= 1'b0;
    pair_local    = make_single(coarse_to_time(now - COARSE_W'(LAG)), 0);
    pair_import   = make_single(pair_local.ts + 100, 1);
    send_beat(0, pair_local.ts, pair_local);
    send_beat(0, pair_import.ts, pair_import);
    send_mark(pair_import.ts + 64 * 4096);

    t = coarse_to_time(now - COARSE_W'(LAG) + 2);
    next.push_back(make_single(t, 0));
    next.push_back(make_single(t + 1000, 1));
    random_stream(250, t + 40 * 4096, 6, next);
    beat_seen = 0;
    scoreboard.words.delete();
    scoreboard.formats_expected.delete();
    live_sent.delete();
    live_got.delete();
    live_dropped = 0;
    prompt_seen.delete();
    delayed_seen.delete();
    scoreboard.gate_times.delete();
    scoreboard.gate_rising.delete();
    foreach (counter[i]) counter_start[i] = counter[i];
    latches = 0;

    rst_n <= 1'b1;
    send_beat(0, next[0].ts, next[0]);
    ready_percent = 80;
  endtask

  task automatic enable_tags(int interval);
    cfg.tag_interval = 32'(interval);
    cfg.tag_enable = 1'b1;
    scoreboard.tag_interval = longint'(interval);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  initial begin
    string      name;
    tb_single_t singles         [$];
    tb_single_t earlier         [$];
    coarse_t    start;
    time_t      t;
    bit         delayed_checked;

    if (!$value$plusargs("TEST=%s", name)) name = "random";
    scoreboard    = new();
    latches       = 0;
    clocks        = 0;
    now           = '0;
    beat_seen     = 0;
    stall         = 0;
    ready_percent = 80;
    cg_open       = $test$plusargs("CG_OPEN");
    need_drop_at_tag = 0;
    reset_port_errors = 0;
    drops_at_drop_tag = 0;
    gate_running  = 0;
    foreach (counter[i]) counter[i] = longint'($urandom);
    default_config();
    start           = 44'h100_0000;
    delayed_checked = 1;
    $display("test %s", name);

    case (name)
      "random": begin
        reset_and_load(start);
        enable_tags(97);
        cfg.gate_rise = 1'b1;
        cfg.gate_fall = 1'b1;
        random_stream(600, coarse_to_time(start + 10), 6, singles);
        gate_running = 1;
        fork
          gate_toggles();
        join_none
        drive(singles);
      end

      "wrap": begin
        // Times cross the 2^56 wrap inside open windows.
        cfg.window = 5'd8;
        start      = 44'hFFF_FFFF_FE00;
        reset_and_load(start);
        enable_tags(61);
        random_stream(300, coarse_to_time(start + 10), 5, singles);
        drive(singles);
      end

      "opener": begin
        // The opener comes from a sector outside the fan and has no partner.
        cfg.fan = 16'h0100;
        cfg.imports[0].sector = 4'd0;
        cfg.imports[0].owned = 1'b1;
        cfg.imports[1].sector = 4'd11;
        cfg.imports[1].owned = 1'b1;
        reset_and_load(start);
        t = coarse_to_time(start + 100);
        for (int g = 0; g < 20; g++) begin
          singles.push_back(make_single(t, 1));
          singles.push_back(make_single(t + 1000, 0));
          singles.push_back(make_single(t + 2000, 2));
          if (g % 2 == 1) singles.push_back(make_single(t + 3000, 0));
          t += 40 * 4096;
        end
        drive(singles);
      end

      "triple": begin
        // Local, then imports of sectors 8 (owned elsewhere) and 9 (owned here),
        // in both orders.
        cfg.sector_id         = 4'd0;
        cfg.fan               = 16'h0300;
        cfg.imports[0].sector = 4'd8;
        cfg.imports[0].owned  = 1'b0;
        cfg.imports[1].sector = 4'd9;
        cfg.imports[1].owned  = 1'b1;
        reset_and_load(start);
        t = coarse_to_time(start + 100);
        for (int g = 0; g < 30; g++) begin
          singles.push_back(make_single(t, 0));
          singles.push_back(make_single(t + 700, (g % 2 == 1) ? 2 : 1));
          singles.push_back(make_single(t + 1500, (g % 2 == 1) ? 1 : 2));
          t += 30 * 4096;
        end
        drive(singles);
      end

      "overflow": begin
        cfg.window = 5'd16;
        reset_and_load(start);
        t = coarse_to_time(start + 100);
        for (int g = 0; g < 6; g++) begin
          int members;
          members = 15 + 2 * g;
          for (int m = 0; m < members; m++) begin
            singles.push_back(make_single(t, random_origin()));
            t += 2000;
          end
          t += 200 * 4096;
        end
        drive(singles);
      end

      "window1": begin
        cfg.window = 5'd1;
        reset_and_load(start);
        random_stream(500, coarse_to_time(start + 10), 8, singles);
        drive(singles);
      end

      "window16": begin
        cfg.window = 5'd16;
        cfg.delay_offset = 10'd33;
        reset_and_load(start);
        enable_tags(53);
        random_stream(400, coarse_to_time(start + 10), 12, singles);
        drive(singles);
      end

      "energy": begin
        cfg.lm_eshift = 4'd0;
        reset_and_load(start);
        random_stream(300, coarse_to_time(start + 10), 6, singles);
        foreach (singles[i]) begin
          singles[i].energy = (i % 3 == 0) ? 16'hFFFF : (i % 3 == 1) ? 16'd255 : 16'd256;
        end
        drive(singles);
      end

      "tag_window": begin
        // A tag falls due inside a window of 16 periods that the merge
        // watermark does not close.
        cfg.window = 5'd16;
        reset_and_load(start);
        enable_tags(400);
        @(posedge clk);
        t = coarse_to_time(now + 400 - 5);
        singles.push_back(make_single(t, 0));
        singles.push_back(make_single(t + 3 * 4096, 3));
        singles[$].crystal[14:11] = 4'd11;
        singles.push_back(make_single(t + 20 * 4096, 0));
        cfg.imports[2].owned = 1'b1;
        singles[1].owned     = 1'b1;
        while (coarse_distance(now, t[TIME_W-1:FRAC_W]) < LAG) @(posedge clk);
        send_beat(0, singles[0].ts, singles[0]);
        send_beat(0, singles[1].ts, singles[1]);
        while (coarse_distance(now, t[TIME_W-1:FRAC_W] + 12) < LAG) @(posedge clk);
        send_mark(t + 12 * 4096);
        repeat (40) @(posedge clk);
        send_beat(0, singles[2].ts, singles[2]);
        delayed_checked = 1;
      end

      "reset": begin
        reset_and_load(start);
        enable_tags(97);
        cfg.snap_periodic = 1'b1;
        cfg.snap_interval = 32'd900;
        random_stream(300, coarse_to_time(start + 10), 6, earlier);
        fork
          drive(earlier);
        join_none
        repeat (2500) @(posedge clk);
        stall = 1;
        repeat (600) @(posedge clk);
        disable fork;
        reset_in_traffic(singles);
        drive(singles[1:$]);
      end

      "equal_crystal": begin
        // Import crystals equal to local ones, from the local sector.
        cfg.fan = 16'h0001;
        for (int i = 0; i < NUM_IMPORTS; i++) begin
          cfg.imports[i].sector = cfg.sector_id;
          cfg.imports[i].owned  = 1'b1;
        end
        reset_and_load(start);
        t = coarse_to_time(start + 100);
        for (int g = 0; g < 40; g++) begin
          tb_single_t first;
          tb_single_t second;
          first          = make_single(t, (g % 2 == 0) ? 0 : 1 + g % NUM_IMPORTS);
          second         = make_single(t + 1500 + g * 17, (g % 2 == 0) ? 1 + g % NUM_IMPORTS : 0);
          second.crystal = first.crystal;
          singles.push_back(first);
          singles.push_back(second);
          t += 30 * 4096;
        end
        drive(singles);
      end

      "delayed_equal": begin
        // In the delayed stream a shifted local single and an import single
        // of equal time arrive as 16th and 17th members, so the local-first
        // rule decides which one overflows.
        cfg.window = 5'd16;
        reset_and_load(start);
        t = coarse_to_time(start + 100);
        for (int g = 0; g < 12; g++) begin
          time_t meet;
          meet = t + time_t'(cfg.delay_offset) * 4096;
          singles.push_back(make_single(t, 0));
          for (int m = 15; m >= 1; m--) begin
            singles.push_back(make_single(meet - time_t'(m) * 2000, $urandom_range(NUM_IMPORTS, 1)));
          end
          singles.push_back(make_single(meet, $urandom_range(NUM_IMPORTS, 1)));
          t += 120 * 4096;
        end
        drive(singles);
      end

      "drop_meet": begin
        // Gating edges on consecutive clocks find a tag held and are dropped,
        // so drops meet the writing of drop tags.
        need_drop_at_tag = 1;
        reset_and_load(start);
        enable_tags(41);
        cfg.gate_rise = 1'b1;
        cfg.gate_fall = 1'b1;
        ready_percent = 70;
        random_stream(500, coarse_to_time(start + 10), 8, singles);
        fork
          begin
            repeat (8) begin
              repeat ($urandom_range(900, 300)) @(posedge clk);
              repeat ($urandom_range(24, 8)) gate_step();
            end
          end
        join_none
        drive(singles);
      end

      "backpressure": begin
        reset_and_load(start);
        enable_tags(41);
        cfg.snap_periodic = 1'b1;
        cfg.snap_interval = 32'd1500;
        ready_percent     = 60;
        random_stream(700, coarse_to_time(start + 10), 8, singles);
        fork
          stall_bursts(6, 1200);
        join_none
        drive(singles);
      end

      "compressed": begin
        // Records in packed words, restored and checked as coincidence words.
        cfg.lm_compress  = 1'b1;
        cfg.lm_tof_short = 4'd9;
        cfg.lm_e_short   = 3'd6;
        cfg.lm_e_base    = 8'd20;
        cfg.lm_flush     = 16'd300;
        cfg.gate_rise    = 1'b1;
        cfg.gate_fall    = 1'b1;
        ready_percent    = 70;
        reset_and_load(start);
        enable_tags(89);
        random_stream(600, coarse_to_time(start + 10), 6, singles);
        gate_running = 1;
        fork
          gate_toggles();
          stall_bursts(3, 600);
        join_none
        drive(singles);
      end

      "snapshots": begin
        reset_and_load(start);
        cfg.snap_periodic = 1'b1;
        cfg.snap_interval = 32'd700;
        ready_percent     = 90;
        random_stream(300, coarse_to_time(start + 10), 6, singles);
        fork
          begin
            repeat (5) begin
              repeat ($urandom_range(900, 100)) @(posedge clk);
              cmd.snapshot <= 1'b1;
              @(posedge clk);
              cmd.snapshot <= 1'b0;
            end
          end
        join_none
        drive(singles);
      end

      default: $fatal(1, "unknown test %s", name);
    endcase

    finish_and_check(singles, delayed_checked);
  end

endmodule
