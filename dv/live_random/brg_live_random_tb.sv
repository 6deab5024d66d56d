// =============================================================================
// brg_live_random_tb.sv : constrained-random testbench of brg_live
// =============================================================================

module brg_live_random_tb
  import brg_pkg::*;
  import brg_live_random_pkg::*;
#(
    parameter int RANDOMS_COUNT_W = RS_COUNT_W
);

  localparam int RESET_CLOCKS    = 4;
  localparam int DECISION_CLOCKS = 4;
  localparam int GAP_MAX         = (1 << PILEUP_LEN_W) - 1;

  logic clk = 1'b0;

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic     rst_n = 1'b0;
  logic     cg_open = 1'b1;
  cfg_t     cfg;
  coarse_t  now;
  logic     stream_idle;
  cnt_inc_t inc_lt_frames;
  cnt_inc_t inc_lt_saturated;
  cnt_inc_t inc_lt_drop;
  logic     idle;

  brg_merge_if merged ();
  brg_dead_if  dead ();
  brg_live_if  live ();

  brg_live #(
      .RANDOMS_COUNT_W(RANDOMS_COUNT_W)
  ) u_live (
      .clk             (clk),
      .rst_n           (rst_n),
      .cg_open         (cg_open),
      .test_cg_en      (1'b0),
      .cfg             (cfg),
      .now             (now),
      .merged          (merged.dst),
      .dead            (dead.dst),
      .stream_idle     (stream_idle),
      .live            (live.src),
      .inc_lt_frames   (inc_lt_frames),
      .inc_lt_saturated(inc_lt_saturated),
      .inc_lt_drop     (inc_lt_drop),
      .idle            (idle)
  );

  // ---------------------------------------------------------------------------
  // Gates-open copy
  // ---------------------------------------------------------------------------
  // The copy takes the same inputs with test_cg_en high. Under +GATE every
  // output of the gated unit must match it in every clock.
  cnt_inc_t open_frames;
  cnt_inc_t open_saturated;
  cnt_inc_t open_drop;
  logic     open_idle;

  brg_live_if live_open ();

  assign live_open.ready = live.ready;

  brg_live #(
      .RANDOMS_COUNT_W(RANDOMS_COUNT_W)
  ) u_live_open (
      .clk             (clk),
      .rst_n           (rst_n),
      .cg_open         (1'b0),
      .test_cg_en      (1'b1),
      .cfg             (cfg),
      .now             (now),
      .merged          (merged.dst),
      .dead            (dead.dst),
      .stream_idle     (stream_idle),
      .live            (live_open.src),
      .inc_lt_frames   (open_frames),
      .inc_lt_saturated(open_saturated),
      .inc_lt_drop     (open_drop),
      .idle            (open_idle)
  );

  clocking mon @(posedge clk);
    input rst_n, now, cfg, stream_idle;
    input beat_valid = merged.valid, beat = merged.data;
    input dead_valid = dead.valid, dead_coarse = dead.coarse, dead_amount = dead.amount;
    input live_valid = live.valid, live_word = live.word, live_expired = live.expired;
    input live_ready = live.ready;
    input inc_lt_frames, inc_lt_saturated, inc_lt_drop, idle;
    input open_valid = live_open.valid, open_word = live_open.word, open_expired = live_open.expired;
    input open_frames, open_saturated, open_drop, open_idle;
  endclocking

  int open_reports = 0;

  function automatic void check_open_copy();
    if (mon.rst_n !== 1'b1) return;
    if (mon.live_valid !== mon.open_valid
        || (mon.live_valid === 1'b1 && {mon.live_word, mon.live_expired}
            !== {mon.open_word, mon.open_expired})
        || {mon.inc_lt_frames, mon.inc_lt_saturated, mon.inc_lt_drop}
           !== {mon.open_frames, mon.open_saturated, mon.open_drop}
        || mon.idle !== mon.open_idle) begin
      if (open_reports++ < 5) reference.fail($sformatf(
          "gated and gates-open units differ: valid %b %b, word %h %h, expired %b %b, counts %h %h, idle %b %b",
          mon.live_valid, mon.open_valid, mon.live_word, mon.open_word, mon.live_expired,
          mon.open_expired, {mon.inc_lt_frames, mon.inc_lt_saturated, mon.inc_lt_drop},
          {mon.open_frames, mon.open_saturated, mon.open_drop}, mon.idle, mon.open_idle));
    end
  endfunction

  live_reference reference;
  event          observed;
  longint        sample;
  longint        watchdog;
  int            max_errors;
  int            frame_log2;
  string         test_name;
  bit            gate;

  // ---------------------------------------------------------------------------
  // Stimulus settings
  // ---------------------------------------------------------------------------
  int rate           = 400;
  int local_share    = 650;
  int import_share   = 200;
  int ahead_share    = 20;
  int equal_share    = 40;
  int hot_share      = 0;
  int hot[$];
  int burst_share    = 0;
  int burst_length   = 0;
  int local_period   = 7;
  int local_burst    = 1;
  int lag_min        = 0;
  int lag_max        = 1500;
  int lag_step       = 16;
  int pileup_len     = 32;
  int dead_share     = 40;
  int big_share      = 150;
  int near_share     = 0;
  int near_clocks    = 64;
  int report_delay   = 0;
  int reopen_share   = 300;
  int ready_share    = 900;
  int stall_share    = 2;
  int stall_max      = 300;
  int fan_share      = 5;
  int randoms_share  = 500;
  int fixed_window   = 0;
  int sparse_share   = 300;
  int owned_share    = 0;
  bit focus_imports;
  bit tight_drain;
  bit rise_dead;
  int sector;

  // ---------------------------------------------------------------------------
  // Driver state
  // ---------------------------------------------------------------------------
  typedef struct {
    coarse_t coarse;
    longint  due;
  } strobe_t;

  bit                     rst_level;
  bit                     run_level;
  bit                     enable_level;
  logic [LT_LOG2_W-1:0]   log2_level = LT_LOG2_W'(LT_LOG2_MIN);
  bit                     randoms_level;
  logic [WINDOW_W-1:0]    window_level = WINDOW_W'(4);
  logic [NUM_SECTORS-1:0] fan_level = NUM_SECTORS'(16'hFFFE);
  coarse_t                now_next;
  bit                     draining;
  longint                 drain_left;
  time_t                  drain_cap;
  int                     settle;
  int                     settle_max = 40;
  time_t                  stream_ts;
  longint                 last_beat;
  int                     lag;
  int                     burst_left;
  int                     burst_crystal;
  strobe_t                strobes[$];
  int                     strobe_phase;
  int                     stall_left;
  bit                     run_history[$];
  coarse_t                rise_now;
  bit                     hold_low;
  bit                     skip_final;
  time_t                  pokes[$];
  int                     local_tokens;
  int                     token_clock;
  int                     beats_sent;
  bit                     snap = 1;
  int                     bursts;
  logic [NUM_BLOCKS-1:0]  block_mask  = '1;
  logic [NUM_IMPORTS-1:0] import_mask = '1;
  logic [NUM_BLOCKS-1:0]  remote_mask = '1;
  coarse_t                mask_frame;
  int                     mask_draws;

  function automatic int pick(int low, int high);
    return int'($urandom_range(high, low));
  endfunction

  function automatic bit chance(int per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  // A close trigger gives at most 2, and a far look-back stays below both
  // PILEUP_LEN and 256 - PILEUP_LEN because the gap saturates at 255.
  function automatic int amount_limit(int length);
    int close_limit;
    int far_limit;
    close_limit = (length < 2) ? length : 2;
    far_limit   = (length - 1 < GAP_MAX - length) ? length - 1 : GAP_MAX - length;
    return (close_limit > far_limit) ? close_limit : far_limit;
  endfunction

  function automatic int active_log2();
    if (reference.meas == MEAS_OPEN) return reference.log2;
    return clamp_log2(log2_level);
  endfunction

  // ---------------------------------------------------------------------------
  // Merged stream
  // ---------------------------------------------------------------------------
  function automatic int pick_set_bit(logic [7:0] mask);
    int index;
    do index = pick(0, 7); while (!mask[index]);
    return index;
  endfunction

  // Now and then a frame of now gets singles of a few blocks and imports
  // only, so that estimates of some (b, j, k) are left out. Every third
  // such draw counts no import single at all.
  function automatic void draw_masks();
    block_mask  = '1;
    import_mask = '1;
    remote_mask = '1;
    if (focus_imports) begin
      import_mask = NUM_IMPORTS'(1 << pick(0, 7));
      remote_mask = NUM_BLOCKS'(1 << pick(0, 7));
      return;
    end
    if (!chance(sparse_share)) return;
    mask_draws++;
    block_mask  = NUM_BLOCKS'($urandom & $urandom) | NUM_BLOCKS'(1 << pick(0, 7));
    remote_mask = NUM_BLOCKS'($urandom & $urandom) | NUM_BLOCKS'(1 << pick(0, 7));
    import_mask = mask_draws % 3 == 1 ? '0 : NUM_IMPORTS'($urandom & $urandom) | NUM_IMPORTS'(1 << pick(0, 7));
  endfunction

  function automatic int pick_crystal();
    int crystal;
    if (hot.size() > 0 && chance(hot_share)) return hot[pick(0, hot.size() - 1)];
    crystal = pick(0, LT_WORDS - 1);
    if (!block_mask[crystal / 256]) crystal = pick_set_bit(block_mask) * 256 + crystal % 256;
    return crystal;
  endfunction

  // Every other beat that would pass a frame boundary is placed one fraction
  // step before it, and the beat after that exactly on it.
  function automatic time_t beat_time(bit local_single);
    coarse_t base;
    coarse_t boundary;
    time_t   target;
    if (local_single && run_level && chance(ahead_share)) base = now + coarse_t'(pick(1, 8));
    else base = now - coarse_t'(lag);
    target = {base, FRAC_W'($urandom)};
    if (draining && time_lt(drain_cap, target)) target = drain_cap;
    if (time_lt(target, stream_ts) || chance(equal_share)) target = stream_ts;
    boundary = frame_of(target[TIME_W-1:FRAC_W], active_log2());
    if (time_lt(stream_ts, coarse_to_time(boundary))) begin
      if (snap && time_lt(stream_ts, coarse_to_time(boundary) - 1)) target = coarse_to_time(boundary) - 1;
      else begin
        if (snap) target = coarse_to_time(boundary);
        snap = !snap;
      end
    end
    return target;
  endfunction

  function automatic void send(mbeat_t beat);
    merged.valid = 1'b1;
    merged.data  = beat;
    stream_ts    = beat.single.ts;
    last_beat    = sample;
    beats_sent++;
  endfunction

  function automatic mbeat_t local_single(int crystal, time_t ts);
    mbeat_t beat;
    beat                = mbeat_t'({$urandom, $urandom, $urandom});
    beat.wm             = 1'b0;
    beat.origin         = '0;
    beat.single.ts      = ts;
    beat.single.crystal = {SECTOR_W'(sector), LOCAL_XTAL_W'(crystal)};
    return beat;
  endfunction

  // an import single that passes the OWNED and FAN tests
  function automatic mbeat_t counted_import(time_t ts);
    mbeat_t beat;
    int     offset;
    beat        = mbeat_t'({$urandom, $urandom, $urandom});
    beat.wm     = 1'b0;
    beat.origin = ORIGIN_W'(pick(1, NUM_IMPORTS));
    beat.owned  = 1'b1;
    offset      = pick(0, NUM_SECTORS - 1);
    for (int i = 0; i < NUM_SECTORS && !fan_level[offset]; i++) offset = (offset + 1) % NUM_SECTORS;
    beat.single.crystal[CRYSTAL_W-1-:SECTOR_W] = SECTOR_W'(sector + offset);
    beat.single.ts = ts;
    return beat;
  endfunction

  function automatic void drive_beat();
    mbeat_t beat;
    int     kind;
    bit     quiet;

    merged.valid = 1'b0;
    merged.data  = 'x;
    if (!rst_level) return;
    if (run_level && sample % 64 == 0) lag = lag + pick(0, 2 * lag_step) - lag_step;
    if (frame_of(now, active_log2()) !== mask_frame) begin
      mask_frame = frame_of(now, active_log2());
      draw_masks();
    end
    if (lag < lag_min) lag = lag_min;
    if (lag > lag_max) lag = lag_max;
    if (settle > 0) settle--;

    // The last beat of a tight drain is a single past the boundary, with
    // RS_EN an owned import half of the time. The stream is idle from the
    // clock after it, while brg_live still holds the beat.
    if (draining && tight_drain && pokes.size() > 0) begin
      if (sample - last_beat < 2) return;
      if (randoms_level && chance(500)) beat = counted_import(pokes.pop_front());
      else beat = local_single(pick(0, LT_WORDS - 1), pokes.pop_front());
      if (time_lt(beat.single.ts, stream_ts)) beat.single.ts = stream_ts;
      send(beat);
      draining = 0;
      settle   = 1;
      return;
    end

    // the end of a drain, with a watermark that reaches the frame of the
    // last clock with RUN set
    if (draining && drain_left > 0) drain_left--;
    else if (draining && sample - last_beat >= 2) begin
      draining = 0;
      settle   = pick(settle_max / 10, settle_max);
      if (!skip_final && reference.meas == MEAS_OPEN && reference.run_seen
          && frame_of(stream_ts[TIME_W-1:FRAC_W], reference.log2)
             != frame_of(reference.last_run_now, reference.log2)
          && time_lt(stream_ts, coarse_to_time(reference.last_run_now))) begin
        beat           = mbeat_t'({$urandom, $urandom, $urandom});
        beat.wm        = 1'b1;
        beat.single.ts = coarse_to_time(reference.last_run_now);
        send(beat);
      end
      return;
    end

    // Local singles come from one pulse engine, which serves a trigger in no
    // fewer than seven clocks, so they are paced by a bucket of tokens.
    if (++token_clock >= local_period) begin
      token_clock = 0;
      if (local_tokens < local_burst) local_tokens++;
    end

    if (!(run_level || draining) || sample - last_beat < 2) return;
    quiet = reference.opening_unsure(sample) || local_tokens == 0;
    if (pokes.size() > 0) begin
      if (local_tokens > 0) local_tokens--;
      beat = local_single(pick(0, LT_WORDS - 1), pokes.pop_front());
      if (time_lt(beat.single.ts, stream_ts)) beat.single.ts = stream_ts;
      send(beat);
      return;
    end
    if (burst_left == 0 && chance(burst_share) && !draining) begin
      burst_left    = burst_length;
      burst_crystal = pick_crystal();
      bursts++;
    end
    if (burst_left > 0 && !quiet) begin
      burst_left--;
      local_tokens--;
      // a burst alternates between the two crystals of one pair word now and then
      send(local_single(chance(200) ? burst_crystal ^ 1 : burst_crystal, beat_time(1)));
      return;
    end
    if (!chance(rate)) return;

    kind = pick(0, 999);
    if (kind < local_share && !quiet) begin
      local_tokens--;
      send(local_single(pick_crystal(), beat_time(1)));
    end else begin
      // an import single in a clock where the opening is unsure goes as a
      // watermark, because whether it counts for randoms is not fixed there
      beat           = mbeat_t'({$urandom, $urandom, $urandom});
      beat.wm        = kind >= local_share + import_share || reference.opening_unsure(sample);
      beat.origin    = beat.wm ? ORIGIN_W'(pick(0, NUM_IMPORTS)) : ORIGIN_W'(pick(1, NUM_IMPORTS));
      if (!beat.wm && import_mask == '0) beat.owned = 1'b0;
      else if (!beat.wm) begin
        if (owned_share > 0) beat.owned = chance(owned_share);
        beat.origin                = ORIGIN_W'(pick_set_bit(import_mask) + 1);
        beat.single.crystal[10:8]  = BLOCK_W'(pick_set_bit(remote_mask));
      end
      beat.single.ts = beat_time(0);
      send(beat);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Dead amounts, one strobe every fourth clock, decided in the fourth clock
  // after it and reported up to four clocks after the decision
  // ---------------------------------------------------------------------------
  function automatic void drive_dead();
    strobe_t strobe;
    coarse_t boundary;
    bit      near;
    bit      any;
    logic [NUM_BLOCKS-1:0][DEAD_AMOUNT_W-1:0] amount;

    dead.valid  = 1'b0;
    dead.coarse = 'x;
    dead.amount = 'x;
    run_history.push_front(run_level);
    if (run_history.size() > DECISION_CLOCKS + 1) void'(run_history.pop_back());
    if (run_history.size() > 1 && run_history[0] && !run_history[1]) rise_now = now;
    if (!rst_level) begin
      strobes.delete();
      return;
    end
    if (strobe_phase == 0) strobes.push_back('{coarse: now, due: sample + DECISION_CLOCKS + report_delay});
    strobe_phase = (strobe_phase + 1) % STROBE_PERIOD;
    if (strobes.size() == 0 || strobes[0].due != sample) return;
    strobe = strobes.pop_front();

    // a strobe whose decision sees RUN clear reports nothing
    if (!run_history[report_delay] || reference.dead_unsure(sample)) return;
    boundary = frame_of(strobe.coarse + coarse_t'(near_clocks), active_log2());
    near     = strobe.coarse - (boundary - coarse_t'(near_clocks)) < coarse_t'(2 * near_clocks);
    any      = 0;
    foreach (amount[b]) begin
      amount[b] = '0;
      // with rise_dead, the strobe of a RUN rise clock reports every block
      if (chance(near ? near_share : dead_share) || (rise_dead && strobe.coarse == rise_now)) begin
        amount[b] = DEAD_AMOUNT_W'(chance(big_share) ? pick(1, amount_limit(pileup_len)) : 1);
        any       = 1;
      end
    end
    if (!any) return;
    dead.valid  = 1'b1;
    dead.coarse = strobe.coarse;
    dead.amount = amount;
  endfunction

  function automatic void drive_ready();
    if (hold_low) live.ready = 1'b0;
    else if (stall_left > 0) begin
      stall_left--;
      live.ready = 1'b0;
    end else if ($urandom_range(9999) < stall_share) begin
      stall_left = pick(1, stall_max);
      live.ready = 1'b0;
    end else live.ready = chance(ready_share);
  endfunction

  function automatic void drive();
    cfg_t word;
    rst_n    = rst_level;
    cg_open  = !gate || !rst_level;
    now      = now_next;
    now_next = now_next + 1;

    // FAN is rewritten now and then, also in a clock with an import single
    if ($urandom_range(9999) < fan_share) fan_level = NUM_SECTORS'($urandom);

    word             = cfg_t'({$urandom, $urandom, $urandom, $urandom});
    word.run         = run_level;
    word.lt_enable   = enable_level;
    word.lt_log2     = log2_level;
    word.rs_enable   = randoms_level;
    word.window      = window_level;
    word.fan         = fan_level;
    word.pileup_len  = PILEUP_LEN_W'(pileup_len);
    word.sector_id   = SECTOR_W'(sector);
    cfg              = word;

    drive_beat();
    drive_dead();
    drive_ready();
    stream_idle = !run_level && !draining && settle == 0;
  endfunction

  function automatic observed_t collect();
    observed_t seen;
    seen.sample      = sample;
    seen.rst_n       = mon.rst_n;
    seen.now         = mon.now;
    seen.run         = mon.cfg.run;
    seen.lt_enable   = mon.cfg.lt_enable;
    seen.lt_log2     = mon.cfg.lt_log2;
    seen.rs_enable   = mon.cfg.rs_enable;
    seen.window      = mon.cfg.window;
    seen.fan         = mon.cfg.fan;
    seen.sector_id   = mon.cfg.sector_id;
    seen.stream_idle = mon.stream_idle;
    seen.beat_valid  = mon.beat_valid === 1'b1;
    seen.beat        = mon.beat;
    seen.dead_valid  = mon.dead_valid === 1'b1;
    seen.dead_coarse = mon.dead_coarse;
    seen.dead_amount = mon.dead_amount;
    seen.ready       = mon.live_ready;
    seen.valid       = mon.live_valid === 1'b1;
    seen.word        = mon.live_word;
    seen.expired     = mon.live_expired === 1'b1;
    seen.count[C_FRAMES]    = int'(mon.inc_lt_frames);
    seen.count[C_SATURATED] = int'(mon.inc_lt_saturated);
    seen.count[C_DROP]      = int'(mon.inc_lt_drop);
    seen.idle        = mon.idle === 1'b1;
    seen.unknown     = $isunknown({mon.live_valid, mon.inc_lt_frames, mon.inc_lt_saturated,
                                   mon.inc_lt_drop, mon.idle})
                       || (mon.live_valid === 1'b1 && $isunknown({mon.live_word, mon.live_expired}));
    return seen;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario steps
  // ---------------------------------------------------------------------------
  task automatic tick(longint clocks = 1);
    repeat (clocks) @(observed);
  endtask

  function automatic void restart_stream();
    lag        = lag_min;
    stream_ts  = coarse_to_time(now_next - coarse_t'(lag) - 1);
    last_beat  = sample;
    draining   = 0;
    settle     = 0;
    burst_left = 0;
    pokes.delete();
    strobes.delete();
  endfunction

  // reset, with the time base starting again from start
  task automatic power_up(coarse_t start);
    rst_level = 0;
    run_level = 0;
    tick(RESET_CLOCKS);
    now_next  = start;
    rst_level = 1;
    restart_stream();
  endtask

  // a time-base load, taken only while the unit is idle
  task automatic load_time(coarse_t value);
    if (reference.busy() || run_level) $fatal(1, "time load while busy");
    now_next = value;
    restart_stream();
    tick(1);
  endtask

  // RS_EN and WINDOW take values valid for the randoms, and a fixed window
  // stays put
  function automatic void draw_randoms();
    randoms_level = chance(randoms_share);
    window_level  = WINDOW_W'(fixed_window > 0 ? fixed_window : pick(1, 16));
  endfunction

  // CTRL is written over APB, so RUN changes at most every second clock
  task automatic start_run(bit enable, logic [LT_LOG2_W-1:0] log2, bit draw = 1);
    enable_level = enable;
    log2_level   = log2;
    if (draw) draw_randoms();
    run_level    = 1;
    draining     = 0;
    settle       = 0;
    tick(2);
  endtask

  task automatic stop_run(int drain);
    run_level  = 0;
    draining   = 1;
    drain_left = drain;
    drain_cap  = {now_next + coarse_t'(7), {FRAC_W{1'b1}}};
    burst_left = 0;
    tick(2);
  endtask

  task automatic wait_drained();
    while (!(stream_idle === 1'b1)) tick(1);
    tick(6);
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 20) begin
      tick(1);
      quiet = reference.busy() ? 0 : quiet + 1;
    end
  endtask

  task automatic wait_now(coarse_t t);
    while (!reached(now_next, t)) tick(1);
  endtask

  function automatic coarse_t next_boundary(int log2);
    return frame_of(now_next, log2) + frame_length(log2);
  endfunction

  // a stop, a drain, and the wait for the last sweep
  task automatic finish_run();
    if (run_level) stop_run(pick(100, 3000));
    wait_drained();
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_frames(int frames, int log2);
    coarse_t boundary;
    power_up(frame_of(coarse_t'({$urandom, $urandom}), log2) - coarse_t'(pick(3000, 40000) + CLEAR_CLOCKS));
    wait_idle();
    start_run(1, 5'(log2));
    boundary = next_boundary(log2) + coarse_t'(frames - 1) * frame_length(log2);
    wait_now(boundary + frame_length(log2) - coarse_t'(pick(2000, 40000)));
    finish_run();
  endtask

  task automatic test_saturate();
    coarse_t boundary;
    power_up(frame_of(coarse_t'({$urandom, $urandom}), 20) - coarse_t'(CLEAR_CLOCKS + 100));
    boundary = now_next + coarse_t'(CLEAR_CLOCKS + 100);
    wait_idle();
    wait_now(boundary + 1);
    start_run(1, 5'd20);
    wait_now(boundary + frame_length(20) - 100);
    stop_run(40000);
    finish_run();
  endtask

  // a measurement that waits opens once the sweep has ended, and a closed
  // one is replaced by a new one
  task automatic ensure_open();
    while (reference.meas == MEAS_WAITING && run_level) tick(1);
    if (reference.meas == MEAS_OPEN) return;
    finish_run();
    start_run(1, 5'd18);
  endtask

  task automatic episode_continue();
    tick(pick(2000, 40000));
    stop_run(pick(2000, 5000));
    tick(pick(10, 1500));
    start_run(1'($urandom), 5'($urandom));
  endtask

  task automatic episode_across();
    coarse_t boundary;
    boundary = next_boundary(reference.log2);
    wait_now(boundary - coarse_t'(pick(50, 600)));
    stop_run(pick(2000, 4000));
    wait_now(boundary + coarse_t'(pick(10, 1000)));
    start_run(1'($urandom), 5'($urandom));
  endtask

  // RUN falls a few clocks before a boundary and a local single just past it
  // ends the frame, so no frame is open until RUN rises or the stream drains
  task automatic episode_unopened();
    coarse_t boundary;
    boundary = next_boundary(reference.log2);
    wait_now(boundary - coarse_t'(pick(2, 6)));
    stop_run(pick(1500, 3000));
    pokes.push_back({boundary + coarse_t'(pick(0, 1)), FRAC_W'($urandom)});
    if (chance(reopen_share)) begin
      // RUN rises while now is still inside the frame the single ended
      while (reference.frame_open && reached(boundary, now_next + 1)) tick(1);
      if (draining) start_run(1'($urandom), 5'($urandom));
    end else if (chance(500)) begin
      wait_now(boundary + coarse_t'(pick(20, 800)));
      if (draining) start_run(1'($urandom), 5'($urandom));
      else begin
        wait_drained();
        wait_idle();
        start_run(1, 5'd18);
      end
    end else begin
      wait_drained();
      wait_idle();
      start_run(1, 5'd18);
    end
  endtask

  // RUN rises again in the frame the last measurement closed in, either while
  // the stopped frame is swept or once the unit is idle, and the new
  // measurement gives that frame a second record
  task automatic episode_restart();
    coarse_t boundary;
    boundary = next_boundary(reference.log2);
    wait_now(boundary - coarse_t'(pick(6000, 40000)));
    stop_run(pick(200, 2500));
    if (reference.drain_sweep_rises == 0 || chance(500)) begin
      while (reference.meas == MEAS_OPEN) tick(1);
      tick(pick(0, 8));
    end else begin
      wait_drained();
      if (chance(500)) wait_idle();
      tick(pick(0, 200));
    end
    start_run(1, 5'd18);
    tick(chance(500) ? pick(0, 4) : pick(0, 300));
    enable_level = 1'($urandom);
    log2_level   = 5'($urandom);

    // now and then RUN falls again before the waiting measurement opens, with
    // a local single in the clock of the fall
    if (chance(400) && reference.meas == MEAS_WAITING) begin
      pokes.push_back({now_next, FRAC_W'($urandom)});
      stop_run(pick(300, 2000));
      wait_drained();
      tick(pick(0, 200));
      start_run(1, 5'd18);
    end
    ensure_open();
  endtask

  // RUN falls just after a boundary while the stream lags behind it, and the
  // stream drains without reaching the boundary. In the short variant the
  // close comes before now reaches the boundary + 16, where a sweep that
  // waited as for a frame ended by a beat would show.
  task automatic episode_gap();
    coarse_t boundary;
    int      saved_min;
    int      saved_max;
    int      saved_ahead;
    boundary  = next_boundary(reference.log2);
    saved_min = lag_min;
    saved_max = lag_max;
    saved_ahead = ahead_share;
    ahead_share = 0;
    wait_now(boundary - 4000);
    lag_min    = 3000;
    lag_max    = 3000;
    lag        = 3000;
    skip_final = 1;
    if (reference.early_closes == 0 || chance(500)) begin
      settle_max = 2;
      wait_now(boundary + coarse_t'(pick(1, 3)));
      stop_run(pick(0, 3));
    end else begin
      wait_now(boundary + coarse_t'(pick(1, 500)));
      stop_run(pick(100, 1500));
    end
    wait_drained();
    settle_max = 40;
    skip_final = 0;
    lag_min     = saved_min;
    lag_max     = saved_max;
    ahead_share = saved_ahead;
    wait_idle();
    start_run(1, 5'd18);
  endtask

  task automatic episode_off();
    coarse_t boundary;
    boundary = next_boundary(reference.log2);
    wait_now(boundary - coarse_t'(pick(2000, 20000)));
    finish_run();
    if (chance(500)) load_time(frame_of(coarse_t'({$urandom, $urandom}), 18) - coarse_t'(pick(3000, 60000)));
    start_run(0, 5'd18);
    tick(pick(5000, 20000));
    enable_level = 1;
    tick(pick(100, 5000));
    finish_run();
    start_run(1, 5'd18);
  endtask

  task automatic episode_write();
    tick(pick(1000, 20000));
    enable_level = 1'($urandom);
    log2_level   = 5'($urandom);
    draw_randoms();
    tick(pick(1000, 20000));
  endtask

  // every kind of episode once in a random order, then random ones
  task automatic test_edges(int episodes, bit reopen);
    int kinds[$];
    kinds = '{0, 1, 2, 3, 4, 5, 6};
    kinds.shuffle();
    while (kinds.size() < episodes) kinds.push_back(pick(0, 6));
    if (reopen) kinds = '{2, 2, 2, 2, 2, 2};
    power_up(frame_of(coarse_t'({$urandom, $urandom}), 18) - coarse_t'(pick(3000, 20000) + CLEAR_CLOCKS));
    wait_idle();
    start_run(1, 5'd18);
    foreach (kinds[i]) begin
      ensure_open();
      case (kinds[i])
        0: episode_continue();
        1: episode_across();
        2: episode_unopened();
        3: episode_restart();
        4: episode_off();
        5: episode_gap();
        default: episode_write();
      endcase
    end
    finish_run();
  endtask

  // ready held low over the whole of one sweep, then heavy backpressure
  task automatic test_deadline();
    coarse_t boundary;
    power_up(frame_of(coarse_t'({$urandom, $urandom}), 18) - coarse_t'(pick(3000, 20000) + CLEAR_CLOCKS));
    wait_idle();
    start_run(1, 5'd18);
    boundary = next_boundary(18);
    wait_now(boundary);
    hold_low = 1;
    wait_now(boundary + frame_length(18) - LT_DEADLINE_MARGIN + coarse_t'(pick(0, 2000)));
    hold_low = 0;
    wait_now(boundary + frame_length(18) + 16);
    hold_low = 1;
    wait_now(boundary + 2 * frame_length(18) - LT_DEADLINE_MARGIN - coarse_t'(pick(1, 300)));
    hold_low = 0;
    ready_share = 150;
    stall_share = 20;
    stall_max   = 30000;
    wait_now(boundary + 3 * frame_length(18) - coarse_t'(pick(2000, 30000)));
    finish_run();
  endtask

  task automatic wait_mid_sweep();
    while (!(reference.remaining_words() > 2 && reference.sweeps[0].next > 2)) tick(1);
  endtask

  task automatic test_reset();
    coarse_t boundary;
    power_up(frame_of(coarse_t'({$urandom, $urandom}), 18) - coarse_t'(pick(3000, 20000) + CLEAR_CLOCKS));
    wait_idle();
    start_run(1, 5'd18);
    wait_now(next_boundary(18));
    wait_mid_sweep();
    tick(pick(0, 40));

    // RUN rises during the clearing pass, with local singles before it ends
    power_up('0);
    tick(pick(10, 1500));
    start_run(1, 5'd18);
    wait_now(frame_length(18) + coarse_t'(pick(100, 50000)));
    power_up('0);
    wait_idle();
    load_time(frame_length(18) * coarse_t'(pick(2, 1000)) - coarse_t'(pick(2000, 20000)));
    start_run(1, 5'd18);
    boundary = next_boundary(18);
    wait_now(boundary + frame_length(18) - coarse_t'(pick(2000, 20000)));
    finish_run();
  endtask

  task automatic test_wrap();
    power_up(-2 * frame_length(18) + frame_length(18) / 2 - CLEAR_CLOCKS);
    wait_idle();
    start_run(1, 5'd18);
    wait_now(frame_length(18) - coarse_t'(pick(2000, 30000)));
    finish_run();
  endtask

  task automatic test_straddle();
    coarse_t boundary;
    power_up(frame_of(coarse_t'({$urandom, $urandom}), 18) - coarse_t'(CLEAR_CLOCKS + pick(40, 60)));
    boundary = now_next + coarse_t'(CLEAR_CLOCKS);
    boundary = frame_of(boundary + coarse_t'(1000), 18);
    wait_idle();
    while (strobe_phase != 0) tick(1);
    start_run(1, 5'd18);
    wait_now(boundary + frame_length(18) + coarse_t'(pick(1, 60)));
    // RUN falls just after a boundary and rises a few strobes later
    stop_run(pick(1500, 3000));
    tick(pick(4, 40));
    start_run(1, 5'd18);
    wait_now(boundary + 2 * frame_length(18) - coarse_t'(pick(2000, 20000)));
    finish_run();
  endtask

  task automatic test_clamp();
    coarse_t start;
    power_up(frame_of(coarse_t'({$urandom, $urandom}), 18) - coarse_t'(pick(3000, 20000) + CLEAR_CLOCKS));
    wait_idle();
    start_run(1, 5'(pick(0, LT_LOG2_MIN - 1)));
    wait_now(next_boundary(18) + frame_length(18) - coarse_t'(pick(2000, 20000)));

    // RUN rises again while the stopped frame is swept, so the opening waits
    // and takes the clamp of an LT_LOG2 below 18 or above 30
    stop_run(pick(200, 2500));
    wait_drained();
    start_run(1, chance(500) ? 5'(pick(0, LT_LOG2_MIN - 1)) : 5'(pick(LT_LOG2_MAX + 1, 31)));
    tick(pick(5000, 15000));
    finish_run();

    // LT_LOG2 31 runs as 30, a short stretch before a boundary of 2^30
    start = frame_of(coarse_t'({$urandom, $urandom}), 30) - coarse_t'(pick(20000, 60000));
    load_time(start);
    start_run(1, 5'd31);
    tick(pick(5000, 15000));
    finish_run();
  endtask

  // RUN falls a few clocks before a boundary, and a single just past it is
  // the last beat of the drain
  task automatic test_drain_edge(int runs);
    coarse_t boundary;
    power_up(frame_of(coarse_t'({$urandom, $urandom}), 18) - coarse_t'(pick(3000, 20000) + CLEAR_CLOCKS));
    wait_idle();
    for (int run = 0; run < runs; run++) begin
      start_run(1, 5'd18);
      boundary = next_boundary(18);
      wait_now(boundary - coarse_t'(pick(2, 6)));
      tight_drain = 1;
      pokes.push_back({boundary + coarse_t'(pick(0, 1)), FRAC_W'($urandom)});
      stop_run(0);
      wait_drained();
      tight_drain = 0;
      wait_idle();
    end
  endtask

  // RS_EN and WINDOW written while RUN is set leave the open measurement
  // alone, and written between runs act at the next RUN rise
  task automatic test_writes();
    power_up(frame_of(coarse_t'({$urandom, $urandom}), 18) - coarse_t'(pick(3000, 20000) + CLEAR_CLOCKS));
    wait_idle();
    randoms_level = 1;
    for (int run = 0; run < 3; run++) begin
      start_run(1, 5'd18, 0);
      tick(pick(1000, 20000));
      randoms_level = !randoms_level;
      window_level  = WINDOW_W'(pick(1, 16));
      wait_now(next_boundary(18) + coarse_t'(pick(2000, 20000)));

      // a RUN rise before the drain continues the measurement unchanged
      stop_run(pick(2000, 4000));
      tick(pick(10, 1000));
      start_run(1'($urandom), 5'($urandom));
      wait_now(next_boundary(18) + coarse_t'(pick(2000, 20000)));
      finish_run();

      randoms_level = run != 1;
      window_level  = WINDOW_W'(pick(1, 16));
      tick(pick(10, 2000));
    end
  endtask

  // RS_EN at a RUN rise without LT_EN opens nothing, and LT_EN set later in
  // the run does not open a measurement either
  task automatic test_randoms_only();
    power_up(frame_of(coarse_t'({$urandom, $urandom}), 18) - coarse_t'(pick(3000, 20000) + CLEAR_CLOCKS));
    wait_idle();
    start_run(0, 5'd18);
    wait_now(next_boundary(18) + coarse_t'(pick(2000, 20000)));
    enable_level = 1;
    wait_now(next_boundary(18) + coarse_t'(pick(2000, 20000)));
    finish_run();
    start_run(1, 5'd18);
    wait_now(next_boundary(18) + coarse_t'(pick(2000, 20000)));
    finish_run();
  endtask

  // ---------------------------------------------------------------------------
  // Settings of each test
  // ---------------------------------------------------------------------------
  function automatic void configure();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "frames";
    if (!$value$plusargs("LOG2=%d", frame_log2)) frame_log2 = LT_LOG2_MIN;
    gate           = $test$plusargs("GATE");
    sector         = chance(900) ? pick(1, NUM_SECTORS - 1) : 0;
    if ($test$plusargs("RS")) randoms_share = 1000;
    if ($test$plusargs("SPARSE")) sparse_share = 1000;
    void'($value$plusargs("WINDOW=%d", fixed_window));
    pileup_len     = pick(1, 255);
    report_delay   = pick(0, DECISION_CLOCKS);
    lag_max        = pick(200, 3000);
    watchdog       = 2_000_000;
    case (test_name)
      "frames": begin
        rate        = pick(300, 900);
        watchdog    = 1_200_000 << (frame_log2 - LT_LOG2_MIN);
      end
      "hot": begin
        rate         = pick(600, 1000);
        hot_share    = 700;
        sparse_share = 0;
        hot          = '{0, 1, 255, 256, 1023, 2046, 2047, pick(0, 2047), pick(0, 2047)};
        burst_share  = 30;
        burst_length = pick(10, 60);
        local_share  = 850;
        local_burst  = 64;
        watchdog     = 1_200_000;
      end
      // The import singles of a frame go to one import and one remote block,
      // so that one M_jk grows past half the width of its count.
      "dense": begin
        rate          = 1000;
        local_share   = 250;
        import_share  = 700;
        owned_share   = 900;
        focus_imports = 1;
        watchdog      = 1_200_000;
        // a few local singles only, so that narrow counts saturate in M_jk
        // and in no N_b
        if ($test$plusargs("FEW_LOCALS")) begin
          rate        = 300;
          local_share = 1;
        end
      end
      "drain_edge": begin
        rate        = pick(300, 800);
        watchdog    = 1_500_000;
      end
      "saturate": begin
        rate         = 1000;
        local_share  = 1000;
        hot_share    = 1000;
        hot          = '{pick(0, 2047)};
        local_period = 1;
        local_burst  = 2;
        ahead_share  = 0;
        lag_min      = 90000;
        lag_max      = 100000;
        watchdog     = 1_300_000;
      end
      "edges": begin
        rate        = pick(200, 700);
        watchdog    = 6_000_000;
      end
      "reopen": begin
        rate         = pick(400, 700);
        reopen_share = 1000;
        watchdog     = 3_000_000;
      end
      "deadline": begin
        rate        = pick(600, 1000);
        local_share = 800;
        lag_max     = 100000;
        lag_step    = 400;
        watchdog    = 1_500_000;
      end
      "reset": begin
        rate        = pick(300, 800);
        watchdog    = 1_500_000;
      end
      "wrap": begin
        rate        = pick(300, 800);
        near_share  = 300;
        watchdog    = 1_000_000;
      end
      "straddle": begin
        rate           = pick(200, 600);
        report_delay   = DECISION_CLOCKS;
        dead_share     = 100;
        near_share     = 800;
        big_share      = 600;
        near_clocks    = 48;
        rise_dead      = 1;
        watchdog       = 1_000_000;
      end
      "clamp": begin
        rate        = pick(200, 600);
        watchdog    = 900_000;
      end
      "writes": begin
        rate        = pick(300, 800);
        watchdog    = 2_500_000;
      end
      "randoms_only": begin
        rate          = pick(300, 800);
        randoms_share = 1000;
        watchdog      = 1_500_000;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    lag = lag_min;
    $display("test %s: PILEUP_LEN %0d, report delay %0d, lag %0d to %0d, rate %0d, sector %0d%s",
             test_name, pileup_len, report_delay, lag_min, lag_max, rate, sector,
             gate ? ", clock gating on" : "");
    $display("randoms: RS_EN drawn %0d per mille, window %s, counts of %0d bits, sparse frames %0d per mille",
             randoms_share, fixed_window > 0 ? $sformatf("%0d", fixed_window) : "drawn",
             RANDOMS_COUNT_W, sparse_share);
  endfunction

  // ---------------------------------------------------------------------------
  // Cases each test must reach
  // ---------------------------------------------------------------------------
  function automatic void require(bit reached_case, string what);
    if (!reached_case) reference.fail($sformatf("test did not reach: %s", what));
  endfunction

  function automatic void require_cases();
    require(reference.swept > 0, "a swept frame");
    require(reference.pair_words > 0, "pair words");
    require(reference.exact_opens + reference.deferred_opens > 0, "an opening");
    case (test_name)
      "frames": begin
        require(reference.frames_beat >= 2, "frames ended by a beat");
        require(reference.exact_ends > 0, "a beat exactly at a frame end");
        require(reference.near_ends > 0, "a beat one step before a frame end");
        require(reference.frames_stop > 0, "a frame ended by the drain");
        require(reference.dead_added > 0, "dead amounts");
      end
      "hot": begin
        require(bursts > 0, "bursts on one crystal");
        require(reference.frames_beat > 0, "frames ended by a beat");
      end
      "saturate": require(reference.saturated_counts > 0, "a saturated count");
      "drain_edge": begin
        require(reference.tight_closes > 0, "a close in the clock after a beat ended the frame");
        if (randoms_share == 1000) require(reference.import_ends > 0, "a frame ended by an import single");
      end
      "dense": begin
        require(reference.frames_beat >= 2, "frames ended by a beat");
        require(reference.max_import_count >= longint'(1) << ((RANDOMS_COUNT_W + 1) / 2),
                "an M_jk in the upper half of the count");
        if ($test$plusargs("FEW_LOCALS") && RANDOMS_COUNT_W < RS_COUNT_W)
          require(reference.import_only_saturations > 0, "a randoms trailer saturated by M_jk alone");
      end
      "edges": begin
        require(reference.continuations > 0, "RUN rising before the drain");
        require(reference.waits > 0, "a measurement waiting to open");
        require(reference.dropped_singles > 0, "singles in LT_DROP");
        require(reference.closes > 1, "several measurements");
        require(reference.closed_ahead > 0, "a frame ended at the close ahead of the stream");
        require(reference.drain_sweep_rises > 0, "a RUN rise in the sweep of a drained frame");
        require(reference.second_records > 0, "a second record of a stopped frame");
        require(reference.early_closes > 0, "a close past a boundary before now reaches it + 16");
      end
      "reopen": require(reference.reopens > 0, "a RUN rise with no frame open");
      "deadline": begin
        require(reference.pairs_lost > 0, "pair words lost at the deadline");
        require(reference.expired_words > reference.pairs_lost, "expired words taken and lost");
      end
      "reset": begin
        require(reference.resets_mid_sweep > 0, "a reset in a sweep");
        require(reference.resets_mid_frame > 0, "a reset in a frame");
        require(reference.deferred_opens > 0, "an opening at the end of the clearing pass");
        require(reference.dropped_singles > 0, "singles in LT_DROP while waiting");
      end
      "wrap": require(reference.wraps > 0, "now passing 2^44");
      "straddle": begin
        require(reference.dead_straddled > 0, "dead amounts counted in the previous frame");
        require(reference.dead_before_open > 0, "dead amounts older than the opening");
        require(reference.dead_at_open > 0, "dead amounts of a strobe in the opening clock");
        require(reference.continuations > 0, "RUN rising before the drain");
      end
      "clamp": begin
        require(reference.closes > 2, "three measurements");
        require(reference.waits > 0, "a measurement waiting to open");
      end
      "writes": begin
        require(reference.window_kept > 0, "a frame keeping WINDOW past a write");
        require(reference.randoms_kept > 0, "a frame keeping RS_EN past a write");
        require(reference.continuations > 0, "RUN rising before the drain");
        require(reference.rs_measurements > 0 && reference.rs_measurements < reference.opens,
                "measurements with and without randoms");
      end
      "randoms_only": require(reference.rs_only_rises > 0, "RS_EN at a RUN rise without LT_EN");
      default: begin
      end
    endcase

    // randoms
    if (randoms_share == 1000) begin
      require(reference.rs_frames > 0, "a frame with randoms");
      require(reference.estimate_words > 0, "estimate words");
      require(reference.imports_counted > 0, "import singles counted");
      require(reference.imports_unowned > 0, "import singles not owned");
      require(reference.imports_rejected > 0, "import singles rejected by FAN");
      if (fixed_window > 0) require(reference.windows_used.exists(fixed_window), "the fixed window");
      case (test_name)
        "hot": require(reference.max_estimates >= 200, "hundreds of estimate words in a frame");
        "deadline": require(reference.lost_rs_trailers > 0, "estimate words lost at the deadline");
        "reset": require(reference.resets_counting > 0, "a reset with randoms counts held");
        default: begin
        end
      endcase
    end
    if (RANDOMS_COUNT_W < RS_COUNT_W) begin
      require(reference.saturated_estimates > 0, "saturated estimate words");
      require(reference.saturated_rs_trailers > 0, "a saturated randoms trailer");
      if (sparse_share == 1000)
        require(reference.unpartnered_saturations > 0, "a saturated count without a partner");
    end
    if (sparse_share == 1000 && randoms_share == 1000)
      require(reference.partial_frames > 0, "a frame with some estimates left out");
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    configure();
    reference = new();
    reference.rs_max = (longint'(1) << RANDOMS_COUNT_W) - 1;
    reference.verbose = $test$plusargs("EVENTS");
    if ($value$plusargs("MAX_ERRORS=%d", max_errors)) reference.max_errors = max_errors;
    void'($value$plusargs("TRACE_FROM=%d", reference.trace_from));
    void'($value$plusargs("TRACE_TO=%d", reference.trace_to));
    rst_level = 0;
    now_next  = '0;
    restart_stream();
    sample = 0;
    fork
      forever begin
        @(negedge clk);
        drive();
        @(mon);
        check_open_copy();
        reference.observe(collect());
        sample++;
        ->observed;
      end
    join_none

    case (test_name)
      "frames", "hot", "dense": test_frames(3, frame_log2);
      "saturate":      test_saturate();
      "edges":         test_edges(11, 0);
      "reopen":        test_edges(6, 1);
      "deadline":      test_deadline();
      "reset":         test_reset();
      "wrap":          test_wrap();
      "straddle":      test_straddle();
      "clamp":         test_clamp();
      "writes":        test_writes();
      "randoms_only":  test_randoms_only();
      "drain_edge":    test_drain_edge(randoms_share == 1000 ? 5 : 3);
      default: ;
    endcase
    tick(50);

    reference.finish();
    reference.report();
    $display("stimulus: %0d beats, %0d bursts, %0d clocks", beats_sent, bursts, sample);
    require_cases();
    if (reference.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, first at %s", reference.errors, reference.first_error);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    #1;
    repeat (watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d clocks", watchdog);
    if (reference != null) reference.report();
    $fatal(1, "watchdog: %0d clocks", watchdog);
  end

endmodule

// -----------------------------------------------------------------------------
// Randoms counts of four bits, so that a test reaches their saturation
// -----------------------------------------------------------------------------
module brg_live_random_narrow_tb;
  brg_live_random_tb #(
      .RANDOMS_COUNT_W(4)
  ) bench ();
endmodule
