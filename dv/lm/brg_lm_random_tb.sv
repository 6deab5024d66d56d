// =============================================================================
// brg_lm_random_tb.sv : random testbench of brg_lm and its packer
// =============================================================================

module brg_lm_random_tb;
  import brg_pkg::*;
  import brg_lm_random_pkg::*;

  localparam int RESET_CLOCKS = 4;
  localparam int QUIET_CLOCKS = 40;
  // the drain flush, not the timeout, must end a stream within this bound
  localparam int DRAIN_BOUND  = 200;
  // from the watermark reaching a held tag's time to the tag at the port
  localparam int TAG_BOUND    = 100;

  logic clk = 1'b0;

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic            rst_n = 1'b0;
  logic            cg_open = 1'b1;
  cfg_t            cfg;
  cmd_t            cmd;
  coarse_t         now;
  logic            m_lm_tvalid;
  logic            m_lm_tready;
  logic [LM_W-1:0] m_lm_tdata;
  logic            snap_busy;
  logic [CNT_IDX_W-1:0] snap_index;
  cnt_inc_t        inc_words;
  cnt_inc_t        inc_drop_prompt;
  cnt_inc_t        inc_drop_delayed;
  cnt_inc_t        inc_drop_tag;
  cnt_inc_t        inc_drop_snapshot;
  cnt_inc_t        inc_drop_live;
  cnt_inc_t        inc_time_tags;
  cnt_inc_t        inc_gate_tags;
  cnt_inc_t        inc_snapshots;
  cnt_inc_t        inc_records;
  cnt_inc_t        inc_packed_words;
  logic            idle;

  brg_coinc_if pairs ();
  brg_live_if  live ();

  logic            gate_level = 1'b0;
  logic            live_valid = 1'b0;
  logic [LM_W-1:0] live_word = '0;
  logic            live_expired = 1'b0;

  assign live.valid   = live_valid;
  assign live.word    = live_word;
  assign live.expired = live_expired;

  brg_lm u_lm (
      .clk              (clk),
      .rst_n            (rst_n),
      .cg_open          (cg_open),
      .test_cg_en       (1'b0),
      .cfg              (cfg),
      .cmd              (cmd),
      .now              (now),
      .gate_in          (gate_level),
      .pairs            (pairs.dst),
      .live             (live.dst),
      .m_lm_tvalid      (m_lm_tvalid),
      .m_lm_tready      (m_lm_tready),
      .m_lm_tdata       (m_lm_tdata),
      .snap_start       (1'b0),
      .snap_held        (1'b0),
      .snap_busy        (snap_busy),
      .snap_index       (snap_index),
      .snap_value       ('0),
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
      .idle             (idle)
  );

  clocking mon @(posedge clk);
    input rst_n, now, cfg, m_lm_tvalid, m_lm_tready, m_lm_tdata, idle;
    input prompt_valid = pairs.prompt_valid, prompt = pairs.prompt;
    input delayed_valid = pairs.delayed_valid, delayed = pairs.delayed;
    input wm_valid = pairs.wm_valid, wm = pairs.wm;
    input inc_words, inc_drop_prompt, inc_drop_delayed, inc_drop_tag, inc_drop_snapshot;
    input inc_drop_live, inc_time_tags, inc_gate_tags, inc_snapshots, inc_records;
    input inc_packed_words, snap_busy;
    input live_valid, live_word, live_expired, live_ready = live.ready;
    input cmd;
    // internal strobes: a time tag written, and a format entry into the packer queue
    input time_written = u_lm.time_taken, rise_push = u_lm.rise_push;
  endclocking

  lm_reference reference;
  event        observed;
  longint      sample;
  longint      watchdog;
  longint      length;
  int          max_errors;
  string       test_name;

  // ---------------------------------------------------------------------------
  // Stimulus settings
  // ---------------------------------------------------------------------------
  int prompt_rate    = 150;
  int delayed_rate   = 80;
  int burst_share    = 0;
  int burst_min      = 2;
  int burst_max      = 12;
  int wm_rate        = 300;
  int lag_max        = 400;
  int jump_share     = 0;
  int run_min        = 2000;
  int run_max        = 20000;
  int drain_max      = 200;
  int quick_share    = 300;
  int gap_max        = 500;
  int write_share    = 5;
  int compress_share = 800;
  int doi_share      = 300;
  int walk_share     = 0;
  int shift_share    = 0;
  int e_drop_share   = 0;
  int clamp_share    = 100;
  int flush_low      = 1;
  int flush_high     = 300;
  int flush_big      = 50;
  int tag_share      = 2;
  int tag_min        = 16;
  int tag_max        = 2000;
  int ready_share    = 1000;
  int stall_share    = 0;
  int stall_max      = 200;
  int reset_share    = 0;
  int near_share     = 300;
  int toggles_min    = 20;
  int toggles_max    = 40;
  int sweep_share    = 0;
  int sweep_max      = 300;
  int expire_max     = 600;
  int closed_share   = 0;
  int edge_share     = 0;
  bit wrap;
  int interval_rounds = 0;
  int push_rounds     = 0;

  // ---------------------------------------------------------------------------
  // Driver state
  // ---------------------------------------------------------------------------
  bit      rst_level;
  cfg_t    cfg_level;
  coarse_t now_next;
  int      write_gap;
  int      drain_left;
  bit      pairs_quiet;
  int      prompt_burst;
  int      delayed_burst;
  int      stall_left;
  bit      hold_ready;
  bit      hold_stall;
  time_t   prompt_floor;
  time_t   delayed_floor;
  time_t   wm_level;
  bit      wm_level_valid;
  int      lag;
  int      lag_target;
  int      resets_done;
  longint  last_pair;
  longint  bursts;
  int      toggles_done;
  int      live_left;
  longint  live_deadline;
  longint  live_number;
  longint  sweeps;
  bit      gate_closed;
  bit      wm_frozen;
  int      tags_at_watermark;
  bit      toggled_settings;
  settings_t toggled_last;
  longint  toggled_records;
  bit      load_now;
  bit      load_armed;
  coarse_t load_value;
  longint  push_samples[$];
  bit      rise_armed;
  bit      rise_next;
  int      rise_offset;
  longint  rise_sample;

  // cases reached by the interval and rise tests
  int      rewrites_armed;
  int      rewrites_held;
  int      zeros_held;
  int      zeros_idle;
  int      restores_held;
  int      clears_held;
  int      loads_held;
  int      rises_timed[3];
  int      rises_missed;
  int      later_records;

  function automatic int pick(int low, int high);
    return int'($urandom_range(high, low));
  endfunction

  function automatic bit chance(int per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  // ---------------------------------------------------------------------------
  // Pairs
  // ---------------------------------------------------------------------------
  // Pair times lag now, so that a tag due at T is due before any pair or
  // watermark reaches T.
  function automatic time_t time_cap();
    return coarse_to_time(now_next - coarse_t'(4 + lag));
  endfunction

  function automatic time_t advance(time_t floor);
    time_t cap;
    time_t span;
    cap  = time_cap();
    if (!time_lt(floor, cap)) return floor;
    span = cap - floor;
    if (chance(300)) return floor;
    if (span > time_t'(64'h7fff_ffff)) return cap - time_t'($urandom_range(32'h7fff_ffff));
    return floor + time_t'($urandom_range(int'(span)));
  endfunction

  function automatic logic signed [TOF_W-1:0] pick_tof();
    int shift;
    int width;
    int half;
    int t;
    shift = int'(cfg_level.lm_tof_shift);
    width = cfg_level.lm_tof_short < PACK_TOF_SHORT_MIN ? PACK_TOF_SHORT_MIN : int'(cfg_level.lm_tof_short);
    half  = 1 << (width - 1);
    case (pick(0, 9))
      0, 1, 2, 3: t = pick(0, 2 * half - 1) - half;
      4, 5: begin
        case (pick(0, 3))
          0: t = -half;
          1: t = -half - 1;
          2: t = half - 1;
          default: t = half;
        endcase
      end
      6, 7: return TOF_W'($urandom);
      8: return chance(500) ? -16'sd32768 : 16'sd32767;
      default: t = pick(0, 16) - 8;
    endcase
    return TOF_W'((t << shift) | pick(0, (1 << shift) - 1));
  endfunction

  function automatic logic [ENERGY_W-1:0] pick_energy();
    int shift;
    int width;
    int v;
    shift = int'(cfg_level.lm_eshift) + (cfg_level.lm_doi ? 1 : 0);
    width = cfg_level.lm_e_short < PACK_E_SHORT_MIN ? PACK_E_SHORT_MIN : int'(cfg_level.lm_e_short);
    if (chance(near_share)) begin
      v = int'(cfg_level.lm_e_base) + pick(0, (1 << width) + 1) - (chance(200) ? 2 : 0);
      if (chance(100)) v = chance(500) ? int'(cfg_level.lm_e_base) - 1 : int'(cfg_level.lm_e_base) + (1 << width);
      if (v < 0) v = 0;
      return ENERGY_W'((longint'(v) << shift) | longint'(pick(0, (1 << shift) - 1)));
    end
    if (chance(100)) return ENERGY_W'(16'hffff - pick(0, 3));
    return ENERGY_W'($urandom);
  endfunction

  function automatic pair_t make_pair(time_t ts);
    pair_t                pair;
    logic [CRYSTAL_W-1:0] local_crystal;
    logic [CRYSTAL_W-1:0] remote;
    logic [SECTOR_W-1:0]  sector;
    sector        = cfg_level.sector_id;
    local_crystal = {sector, LOCAL_XTAL_W'($urandom)};
    // now and then both members are local, which FAN bit 0 allows
    if (chance(30)) remote = chance(300) ? local_crystal : {sector, LOCAL_XTAL_W'($urandom)};
    else remote = {sector + SECTOR_W'(pick(1, NUM_SECTORS - 1)), LOCAL_XTAL_W'($urandom)};
    pair.crystal_a = local_crystal <= remote ? local_crystal : remote;
    pair.crystal_b = local_crystal <= remote ? remote : local_crystal;
    pair.tof       = pick_tof();
    pair.energy_a  = pick_energy();
    pair.energy_b  = pick_energy();
    pair.layer_a   = 1'($urandom);
    pair.layer_b   = 1'($urandom);
    pair.ts        = ts;
    return pair;
  endfunction

  function automatic void drive_pairs();
    bit on;
    pairs.prompt_valid  = 1'b0;
    pairs.delayed_valid = 1'b0;
    pairs.prompt        = pair_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    pairs.delayed       = pair_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    if (!rst_level) begin
      pairs.wm_valid = 1'b0;
      pairs.wm       = 'x;
      return;
    end
    // The lag moves slowly, and jumps now and then, so that several tags
    // fall due in turn while pairs pass them.
    if (sample % 256 == 0) lag_target = pick(0, lag_max);
    if (chance(jump_share)) lag = lag_target;
    if (lag < lag_target) lag++;
    else if (lag > lag_target && sample % 4 == 0) lag--;
    if (drain_left > 0) drain_left--;
    on = (cfg_level.run || drain_left > 0) && !pairs_quiet;

    if (on && burst_share > 0 && prompt_burst == 0 && delayed_burst == 0 && chance(burst_share)) begin
      prompt_burst  = chance(700) ? pick(burst_min, burst_max) : 0;
      delayed_burst = chance(700) ? pick(burst_min, burst_max) : 0;
      bursts++;
    end
    if (on && (prompt_burst > 0 || chance(prompt_rate))) begin
      if (prompt_burst > 0) prompt_burst--;
      prompt_floor        = advance(prompt_floor);
      pairs.prompt_valid  = 1'b1;
      pairs.prompt        = make_pair(prompt_floor);
      last_pair           = sample;
    end
    if (on && (delayed_burst > 0 || chance(delayed_rate))) begin
      if (delayed_burst > 0) delayed_burst--;
      delayed_floor       = advance(delayed_floor);
      pairs.delayed_valid = 1'b1;
      pairs.delayed       = make_pair(delayed_floor);
      last_pair           = sample;
    end
    if (!on) begin
      prompt_burst  = 0;
      delayed_burst = 0;
    end

    // In the clock of a prompt pair the watermark reaches at most the pair's
    // time, because the watermark that closed its group follows a clock later.
    if (!wm_frozen && chance(wm_rate)) begin
      if (!pairs.prompt_valid) prompt_floor = advance(prompt_floor);
      wm_level       = prompt_floor;
      wm_level_valid = 1;
    end
    pairs.wm_valid = wm_level_valid;
    pairs.wm       = wm_level_valid ? wm_level : time_t'({$urandom, $urandom});
  endfunction

  // ---------------------------------------------------------------------------
  // Register writes, at most one every second clock as over APB
  // ---------------------------------------------------------------------------
  function automatic logic [PACK_FLUSH_W-1:0] pick_flush();
    if (chance(clamp_share / 4)) return '0;
    if (chance(flush_big)) return PACK_FLUSH_W'(pick(flush_high, 65535));
    return PACK_FLUSH_W'(pick(flush_low, flush_high));
  endfunction

  // one packing setting, at random
  function automatic void write_setting();
    case (pick(0, 7))
      0: cfg_level.lm_tof_shift = chance(shift_share) ? PACK_TOF_SHIFT_W'(pick(1, 7)) : '0;
      1: cfg_level.lm_tof_short = chance(clamp_share) ? PACK_TOF_SHORT_W'(pick(0, 3))
                                                      : PACK_TOF_SHORT_W'(pick(4, 15));
      2: cfg_level.lm_e_drop    = chance(e_drop_share);
      3: cfg_level.lm_e_short   = chance(clamp_share) ? '0 : PACK_E_SHORT_W'(pick(1, 7));
      4: cfg_level.lm_e_base    = PACK_E_BASE_W'(chance(500) ? pick(0, 40) : pick(0, 255));
      5: cfg_level.lm_flush     = pick_flush();
      6: cfg_level.lm_compress  = chance(compress_share);
      default: cfg_level.lm_doi = chance(doi_share);
    endcase
  endfunction

  function automatic void write_all_settings();
    cfg_level.lm_compress  = chance(compress_share);
    cfg_level.lm_doi       = chance(doi_share);
    cfg_level.lm_tof_shift = chance(shift_share) ? PACK_TOF_SHIFT_W'(pick(1, 7)) : '0;
    cfg_level.lm_tof_short = chance(clamp_share) ? PACK_TOF_SHORT_W'(pick(0, 3)) : PACK_TOF_SHORT_W'(pick(4, 15));
    cfg_level.lm_e_drop    = chance(e_drop_share);
    cfg_level.lm_e_short   = chance(clamp_share) ? '0 : PACK_E_SHORT_W'(pick(1, 7));
    cfg_level.lm_e_base    = PACK_E_BASE_W'(chance(500) ? pick(0, 40) : pick(0, 255));
    cfg_level.lm_flush     = pick_flush();
  endfunction

  function automatic void drive_writes();
    if (write_gap > 0) begin
      write_gap--;
      return;
    end
    if (!rst_level) return;
    if (chance(write_share)) begin
      write_setting();
      write_gap = 1;
    end else if (chance(tag_share)) begin
      if (cfg_level.tag_enable) cfg_level.tag_enable = 1'b0;
      else begin
        if (chance(300)) cfg_level.tag_interval = 32'(pick(tag_min, tag_max));
        cfg_level.tag_enable = 1'b1;
      end
      write_gap = 1;
    end
  endfunction

  task automatic write_run(bit run);
    while (write_gap > 0) tick(1);
    cfg_level.run = run;
    write_gap     = 1;
    if (!run) drain_left = pick(0, drain_max);
    tick(1);
  endtask

  // ---------------------------------------------------------------------------
  // Live-time sweeps
  // ---------------------------------------------------------------------------
  // A sweep offers its words one at a time and holds each until it moves.
  // Past the sweep's deadline every word is marked expired and moves at once,
  // into the staging FIFO or dropped.
  function automatic logic [LM_W-1:0] make_live_word();
    logic [LM_W-1:0] word;
    word        = {$urandom, $urandom};
    word[63:62] = LM_TAG;
    word[61:58] = 4'(pick(3, 5));
    word[31:0]  = 32'(live_number++);
    return word;
  endfunction

  function automatic void drive_live();
    bit moved;
    if (sweep_share == 0 && live_left == 0 && !live_valid) return;
    moved = mon.live_valid === 1'b1 && (mon.live_ready === 1'b1 || mon.live_expired === 1'b1);
    if (!rst_level) begin
      live_left    = 0;
      live_valid   = 1'b0;
      live_expired = 1'b0;
      return;
    end
    if (live_valid && moved) begin
      live_valid = 1'b0;
      live_left--;
    end
    if (live_left == 0 && sweep_share > 0 && chance(sweep_share)) begin
      live_left     = pick(1, sweep_max);
      live_deadline = sample + longint'(pick(0, expire_max));
      sweeps++;
    end
    live_expired = live_left > 0 && sample >= live_deadline;
    if (!live_valid && live_left > 0 && (live_expired || chance(300))) begin
      live_valid = 1'b1;
      live_word  = make_live_word();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Gating input
  // ---------------------------------------------------------------------------
  function automatic void drive_gate();
    if (edge_share == 0) return;
    if (rst_level && chance(edge_share)) gate_level = !gate_level;
  endfunction

  // ---------------------------------------------------------------------------
  // Consumer
  // ---------------------------------------------------------------------------
  function automatic void drive_ready();
    if (hold_stall) m_lm_tready = 1'b0;
    else if (hold_ready) m_lm_tready = 1'b1;
    else if (stall_left > 0) begin
      stall_left--;
      m_lm_tready = 1'b0;
    end else if ($urandom_range(9999) < stall_share) begin
      stall_left  = pick(1, stall_max);
      m_lm_tready = 1'b0;
    end else m_lm_tready = chance(ready_share);
  endfunction

  function automatic void drive();
    rst_n    = rst_level;
    cg_open  = !gate_closed;
    if (rise_armed) time_rise();
    if (load_armed) time_load();
    now      = now_next;
    now_next = now_next + 1;
    cmd      = '0;
    if (load_now) begin
      cmd.time_load = 1'b1;
      now_next      = load_value;
      load_now      = 0;
    end
    drive_writes();
    cfg      = cfg_level;
    drive_pairs();
    drive_live();
    drive_gate();
    drive_ready();
  endfunction

  function automatic observed_t collect();
    observed_t seen;
    seen.sample        = sample;
    seen.rst_n         = mon.rst_n;
    seen.now           = mon.now;
    seen.cfg           = mon.cfg;
    seen.prompt_valid  = mon.prompt_valid === 1'b1;
    seen.prompt        = mon.prompt;
    seen.delayed_valid = mon.delayed_valid === 1'b1;
    seen.delayed       = mon.delayed;
    seen.wm_valid      = mon.wm_valid === 1'b1;
    seen.wm            = mon.wm;
    seen.valid         = mon.m_lm_tvalid === 1'b1;
    seen.ready         = mon.m_lm_tready === 1'b1;
    seen.word          = mon.m_lm_tdata;
    seen.inc[I_WORDS]     = int'(mon.inc_words);
    seen.inc[I_PROMPT]    = int'(mon.inc_drop_prompt);
    seen.inc[I_DELAYED]   = int'(mon.inc_drop_delayed);
    seen.inc[I_TAG]       = int'(mon.inc_drop_tag);
    seen.inc[I_SNAPSHOT]  = int'(mon.inc_drop_snapshot);
    seen.inc[I_LIVE]      = int'(mon.inc_drop_live);
    seen.inc[I_TIME_TAGS] = int'(mon.inc_time_tags);
    seen.inc[I_GATE_TAGS] = int'(mon.inc_gate_tags);
    seen.inc[I_SNAPSHOTS] = int'(mon.inc_snapshots);
    seen.inc[I_RECORDS]   = int'(mon.inc_records);
    seen.inc[I_PACKED]    = int'(mon.inc_packed_words);
    seen.idle          = mon.idle === 1'b1;
    seen.live_valid    = mon.live_valid === 1'b1;
    seen.live_ready    = mon.live_ready === 1'b1;
    seen.live_expired  = mon.live_expired === 1'b1;
    seen.live_word     = mon.live_word;
    seen.time_load     = mon.cmd.time_load === 1'b1;
    seen.time_written  = mon.time_written === 1'b1;
    if (mon.rise_push === 1'b1) push_samples.push_back(sample);
    seen.unknown       = $isunknown({mon.m_lm_tvalid, mon.idle, mon.snap_busy, mon.inc_words,
                                     mon.inc_drop_prompt, mon.inc_drop_delayed, mon.inc_drop_tag,
                                     mon.inc_drop_snapshot, mon.inc_drop_live, mon.inc_time_tags,
                                     mon.inc_gate_tags, mon.inc_snapshots, mon.inc_records,
                                     mon.inc_packed_words})
                         || (mon.m_lm_tvalid === 1'b1 && $isunknown(mon.m_lm_tdata));
    return seen;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario steps
  // ---------------------------------------------------------------------------
  task automatic tick(longint clocks = 1);
    repeat (clocks) @(observed);
  endtask

  // registers at their reset values, apart from the fields brg_lm does not read
  function automatic void reset_cfg();
    cfg_level                = cfg_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    cfg_level.run            = 1'b0;
    cfg_level.delayed_enable = 1'b1;
    cfg_level.tag_enable     = 1'b0;
    cfg_level.snap_periodic  = 1'b0;
    cfg_level.gate_rise      = 1'b0;
    cfg_level.gate_fall      = 1'b0;
    cfg_level.lm_doi         = 1'b0;
    cfg_level.lt_enable      = 1'b0;
    cfg_level.walk_enable    = 1'b0;
    cfg_level.sector_id      = SECTOR_W'(pick(0, NUM_SECTORS - 1));
    cfg_level.lm_eshift      = 4'd8;
    cfg_level.tag_interval   = 32'(pick(tag_min, tag_max));
    cfg_level.snap_interval  = '0;
    cfg_level.lm_compress    = 1'b0;
    cfg_level.lm_tof_shift   = '0;
    cfg_level.lm_tof_short   = 4'd12;
    cfg_level.lm_e_drop      = 1'b0;
    cfg_level.lm_e_short     = 3'd7;
    cfg_level.lm_e_base      = '0;
    cfg_level.lm_flush       = 16'd512;
  endfunction

  task automatic power_up();
    rst_level = 0;
    reset_cfg();
    drain_left     = 0;
    wm_level_valid = 0;
    tick(RESET_CLOCKS);
    rst_level     = 1;
    prompt_floor  = time_cap();
    delayed_floor = time_cap();
    tick(2);
  endtask

  // pairs stopped and the unit idle for a while, with a bound on the wait
  task automatic wait_quiet(int limit);
    int calm;
    int waited;
    calm   = 0;
    waited = 0;
    while (calm < QUIET_CLOCKS && waited < limit) begin
      tick(1);
      waited++;
      calm = (idle === 1'b1 && m_lm_tvalid !== 1'b1 && drain_left == 0) ? calm + 1 : 0;
    end
  endtask

  // eshift and the sector change only while nothing is in flight
  task automatic idle_writes();
    pairs_quiet = 1;
    tick(4);
    if (chance(500)) begin
      while (write_gap > 0) tick(1);
      cfg_level.lm_eshift = 4'(chance(700) ? pick(5, 10) : pick(0, 15));
      write_gap = 1;
    end
    if (chance(300) && idle === 1'b1) begin
      while (write_gap > 0) tick(1);
      cfg_level.sector_id = SECTOR_W'(pick(0, NUM_SECTORS - 1));
      write_gap = 1;
    end
    if (walk_share > 0 && idle === 1'b1 && chance(walk_share)) begin
      while (write_gap > 0) tick(1);
      cfg_level.walk_enable = !cfg_level.walk_enable;
      write_gap = 1;
    end
    tick(4);
    pairs_quiet = 0;
  endtask

  task automatic one_run();
    longint run_end;
    if (closed_share > 0) gate_closed = chance(closed_share);
    if (edge_share > 0) begin
      while (write_gap > 0) tick(1);
      cfg_level.gate_rise = chance(800);
      cfg_level.gate_fall = chance(800);
      write_gap = 1;
    end
    if (chance(500)) begin
      while (write_gap > 0) tick(1);
      write_all_settings();
      write_gap = 1;
    end
    write_run(1);
    run_end = sample + longint'(pick(run_min, run_max));
    while (sample < run_end) begin
      tick(1);
      if (reset_share > 0 && $urandom_range(99999) < reset_share) begin
        power_up();
        resets_done++;
        return;
      end
    end
    write_run(0);
    if (chance(quick_share)) tick(pick(1, 40));
    else begin
      tick(drain_left);
      wait_quiet(20000);
      if (chance(500)) idle_writes();
      tick(pick(0, gap_max));
    end
  endtask

  // RUN falls, the comparators drain, tags stop and the watermark catches up.
  // The last packed word must follow the last pair within the drain bound.
  task automatic finish_stream();
    longint stop;
    longint limit;
    hold_ready  = 1;
    write_share = 0;
    tag_share   = 0;
    sweep_share = 0;
    edge_share  = 0;
    if (cfg_level.run) write_run(0);
    while (drain_left > 0 || live_left > 0) tick(1);
    stop = sample;
    while (write_gap > 0) tick(1);
    lag_max    = 0;
    lag_target = 0;
    while (lag > 0) tick(1);
    wm_level       = time_cap();
    wm_level_valid = 1;
    prompt_floor   = wm_level;
    tick(16);
    cfg_level.tag_enable = 1'b0;
    write_gap = 1;
    limit = sample + 4 * 65536 + 1000;
    while (!(idle === 1'b1 && m_lm_tvalid !== 1'b1) && sample < limit) tick(1);
    if (sample >= limit) reference.fail("the unit did not drain");
    if (reference.last_packed_out > stop + DRAIN_BOUND)
      reference.fail($sformatf("last packed word %0d clocks after the last pair, LM_FLUSH %0d",
                               reference.last_packed_out - stop, reference.current.flush));
    $display("idle %0d clocks after the last pair, last packed word after %0d",
             sample - stop, reference.last_packed_out - stop);
    repeat (200) begin
      tick(1);
      if (idle !== 1'b1 || m_lm_tvalid === 1'b1) begin
        reference.fail("the unit left idle with no input");
        break;
      end
    end
  endtask

  // With packing on and the consumer stalled long enough to back up the
  // packer, RUN is toggled many times and a setting written before each rise.
  // The rises wait together, and the stream that follows the release must
  // decode with the settings of the last.
  task automatic toggle_burst();
    logic [LM_W-1:0] first;
    int              toggles;
    while (write_gap > 0) tick(1);
    write_all_settings();
    cfg_level.lm_compress = 1'b1;
    write_gap = 1;
    write_run(1);
    hold_stall = 1;
    tick(pick(2000, 4000));
    first   = format_word(settings_of(cfg_level));
    toggles = pick(toggles_min, toggles_max);
    for (int n = 0; n < toggles; n++) begin
      write_run(0);
      tick(pick(0, 20));
      while (write_gap > 0) tick(1);
      if (n == toggles - 1) write_all_settings();
      else write_setting();
      cfg_level.lm_compress = 1'b1;
      write_gap = 1;
      write_run(1);
      toggled_last = settings_of(cfg_level);
      toggles_done++;
      tick(pick(2, 60));
    end
    toggled_settings = format_word(toggled_last) != first;
    tick(pick(200, 2000));
    hold_stall = 0;
    tick(pick(run_min, run_max));
  endtask

  // With pairs stopped, a time tag falls due and is held. The watermark then
  // moves to exactly its time, fraction zero, and stays there, which must
  // release the tag.
  task automatic tag_at_watermark();
    coarse_t tag_at;
    longint  tags_before;
    int      waited;
    int      saved_write;
    int      saved_tag;
    saved_write = write_share;
    saved_tag   = tag_share;
    write_share = 0;
    tag_share   = 0;
    pairs_quiet = 1;
    hold_ready  = 1;
    while (write_gap > 0) tick(1);
    if (cfg_level.tag_enable) begin
      cfg_level.tag_enable = 1'b0;
      write_gap = 1;
    end
    tick(pick(20, 60));
    wm_frozen = 1;

    while (write_gap > 0) tick(1);
    cfg_level.tag_interval = 32'(pick(20, 200));
    cfg_level.tag_enable   = 1'b1;
    tag_at    = now_next + coarse_t'(cfg_level.tag_interval);
    write_gap = 1;
    tick(longint'(cfg_level.tag_interval) + longint'(pick(10, 100)));

    tags_before    = reference.total_time_tags;
    wm_level       = coarse_to_time(tag_at);
    wm_level_valid = 1;
    prompt_floor   = wm_level;
    waited         = 0;
    while (reference.total_time_tags == tags_before && waited < TAG_BOUND) begin
      tick(1);
      waited++;
    end
    if (reference.total_time_tags == tags_before)
      reference.fail($sformatf("time tag %h not written %0d clocks after the watermark reached it",
                               tag_at, TAG_BOUND));
    else if (reference.tag_last != tag_at)
      reference.fail($sformatf("time tag %h written at the watermark of %h", reference.tag_last,
                               tag_at));
    else tags_at_watermark++;

    while (write_gap > 0) tick(1);
    cfg_level.tag_enable = 1'b0;
    write_gap   = 1;
    tick(2);
    wm_frozen   = 0;
    pairs_quiet = 0;
    hold_ready  = 0;
    write_share = saved_write;
    tag_share   = saved_tag;
  endtask


  // ---------------------------------------------------------------------------
  // TAG_INTERVAL rewrites and time loads
  // ---------------------------------------------------------------------------
  // A write never lands in the clock in which a deadline falls due, because
  // the order of the two in one clock is not specified.
  task automatic write_tags(bit enable, logic [31:0] interval);
    while (write_gap > 0 || reference.tags.due_next(now_next)) tick(1);
    if (reference.tags.held && cfg_level.tag_enable) begin
      if (!enable) clears_held++;
      else if (interval == 0 && cfg_level.tag_interval != 0) zeros_held++;
      else if (interval != 0 && cfg_level.tag_interval == 0) restores_held++;
      else if (interval != cfg_level.tag_interval) rewrites_held++;
    end else if (reference.tags.armed) begin
      if (interval == 0 && enable) zeros_idle++;
      else if (interval != cfg_level.tag_interval && enable) rewrites_armed++;
    end
    cfg_level.tag_enable   = enable;
    cfg_level.tag_interval = interval;
    write_gap = 1;
    tick(1);
  endtask

  function automatic logic [31:0] pick_interval();
    return 32'(pick(tag_min, tag_max));
  endfunction

  // Pairs stop and the watermark stays put, so the next tag that falls due
  // is held until release_tag.
  task automatic hold_tag();
    int waited;
    pairs_quiet = 1;
    wm_frozen   = 1;
    waited      = 0;
    while (!reference.tags.held && waited < 4 * tag_max) begin
      tick(1);
      waited++;
    end
  endtask

  task automatic release_tag();
    wm_frozen   = 0;
    pairs_quiet = 0;
  endtask

  // the deadline moves while pairs pass it
  task automatic rewrite_round();
    repeat (pick(2, 6)) begin
      tick(pick(1, 2 * int'(cfg_level.tag_interval)));
      write_tags(1, pick_interval());
    end
  endtask

  task automatic held_round();
    hold_tag();
    tick(pick(0, 20));
    case (pick(0, 3))
      0: write_tags(1, pick_interval());
      1: write_tags(0, cfg_level.tag_interval);
      default: begin
        write_tags(1, 0);
        tick(pick(1, 2 * tag_max));
        if (chance(600)) write_tags(1, pick_interval());
      end
    endcase
    tick(pick(0, 50));
    release_tag();
    tick(pick(20, 400));
    if (!cfg_level.tag_enable || cfg_level.tag_interval == 0) write_tags(1, pick_interval());
  endtask

  // the old deadline passes with the interval at zero
  task automatic idle_zero_round();
    coarse_t passed;
    while (reference.tags.held || !reference.tags.armed) tick(1);
    passed = reference.tags.deadline;
    write_tags(1, 0);
    while (coarse_lt(now_next, passed + coarse_t'(pick(1, 100)))) tick(1);
    write_tags(1, pick_interval());
  endtask

  // A load needs STATUS.IDLE, so RUN falls and the unit drains first. The
  // watermark restarts with the new time base.
  task automatic load_round();
    if (cfg_level.run) write_run(0);
    tick(drain_left);
    wait_quiet(20000);
    if (chance(500)) hold_tag();
    else begin
      pairs_quiet = 1;
      wm_frozen   = 1;
    end
    while (write_gap > 0 || idle !== 1'b1) tick(1);
    load_value     = coarse_t'({$urandom, $urandom});
    wm_level_valid = 0;
    load_armed     = 1;
    while (load_armed) tick(1);
    prompt_floor  = time_cap();
    delayed_floor = time_cap();
    tick(pick(1, 10));
    release_tag();
  endtask

  task automatic interval_test();
    write_tags(1, pick_interval());
    while (sample < length) begin
      gate_closed = chance(closed_share);
      write_run(1);
      repeat (pick(2, 6)) begin
        case (pick(0, 3))
          0: rewrite_round();
          1: held_round();
          2: idle_zero_round();
          default: begin
            tick(pick(1, 2 * tag_max));
            write_tags(0, cfg_level.tag_interval);
            tick(pick(2, 40));
            write_tags(1, pick_interval());
          end
        endcase
        interval_rounds++;
      end
      if (chance(500)) load_round();
      else begin
        write_run(0);
        tick(drain_left);
        wait_quiet(20000);
      end
    end
  endtask

  // Called at the start of each drive, as time_rise is. The load waits for a
  // clock in which no deadline falls due and no time tag is written, because
  // the order of those and the load in one clock is not specified.
  function automatic void time_load();
    if (idle !== 1'b1 || u_lm.time_taken === 1'b1 || reference.tags.due_next(now_next)) return;
    if (reference.tags.held) loads_held++;
    load_now   = 1;
    load_armed = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // RUN rise against the push of a waiting format entry
  // ---------------------------------------------------------------------------
  // Called at the start of each drive, where the flags read belong to the
  // clock about to be driven. The entry is pushed in a clock with it waiting
  // and the queue not full, so it is pushed in the next clock when the queue
  // is full now and pops now.
  function automatic void time_rise();
    bit push_now;
    bit push_next;
    push_now  = u_lm.rise_push === 1'b1;
    push_next = u_lm.rise_pending === 1'b1 && u_lm.pack_queue_full === 1'b1
             && u_lm.pack_transfer === 1'b1;
    if (rise_next || (rise_offset == 0 && push_now) || (rise_offset < 0 && push_next)) begin
      cfg_level.run = 1'b1;
      rise_sample   = sample;
      rise_armed    = 0;
      rise_next     = 0;
      write_gap     = 2;
    end else if (rise_offset > 0 && push_now) rise_next = 1;
  endfunction

  function automatic settings_t fresh_settings();
    write_all_settings();
    cfg_level.lm_compress = 1'b1;
    return settings_of(cfg_level);
  endfunction

  // The consumer stalls until a rise finds the packer queue full, RUN falls
  // and rises again at an offset from the clock its entry is pushed.
  task automatic rise_push_round(int offset);
    settings_t       filling;
    settings_t       earlier;
    settings_t       later;
    logic [LM_W-1:0] expected[$];
    int              logged;
    int              saved_write;
    int              saved_tag;
    longint          first_rise;
    longint          push;
    saved_write = write_share;
    saved_tag   = tag_share;
    write_share = 0;
    tag_share   = 0;
    tick(drain_left);
    wait_quiet(20000);
    logged      = reference.format_log.size();

    while (write_gap > 0) tick(1);
    filling   = fresh_settings();
    write_gap = 1;
    write_run(1);
    hold_stall = 1;
    tick(pick(500, 1500));
    write_run(0);
    tick(pick(1, 20));

    while (write_gap > 0) tick(1);
    earlier   = fresh_settings();
    write_gap = 1;
    while (write_gap > 0) tick(1);
    first_rise = sample;
    write_run(1);
    tick(pick(1, 10));
    write_run(0);
    while (write_gap > 0) tick(1);
    do later = fresh_settings(); while (format_word(later) == format_word(earlier));
    write_gap = 1;
    tick(pick(2, 20));
    while (write_gap > 0) tick(1);

    rise_offset = offset;
    rise_armed  = 1;
    hold_ready  = 1;
    tick(2);
    hold_stall = 0;
    while (rise_armed || rise_next) tick(1);
    tick(4);

    push = -1;
    foreach (push_samples[i]) if (push_samples[i] > first_rise) begin
      push = push_samples[i];
      break;
    end
    if (push < 0) reference.fail("no format entry pushed after the first rise");
    else if (rise_sample - push == longint'(offset)) rises_timed[offset+1]++;
    else rises_missed++;
    expected.push_back(format_word(filling));
    if (rise_sample >= push) expected.push_back(format_word(earlier));
    expected.push_back(format_word(later));

    $display("%0d: rise %0d clocks from the push of the waiting entry, %0d format words expected",
             rise_sample, rise_sample - push, expected.size());
    hold_ready = 0;
    tick(pick(run_min, run_max));
    write_run(0);
    tick(drain_left);
    wait_quiet(20000);
    if (reference.format_log.size() - logged != expected.size()) begin
      reference.fail($sformatf("%0d format words for a rise %0d clocks from the push, expected %0d",
                               reference.format_log.size() - logged, rise_sample - push,
                               expected.size()));
      foreach (expected[i]) $display("  expected %h", expected[i]);
      for (int i = logged; i < reference.format_log.size(); i++)
        $display("  seen     %h", reference.format_log[i]);
    end
    else foreach (expected[i])
      if (reference.format_log[logged+i] != expected[i])
        reference.fail($sformatf("format word %0d of the round is %h, expected %h", i,
                                 reference.format_log[logged+i], expected[i]));
    if (reference.records_since_format > 0) later_records++;
    write_share = saved_write;
    tag_share   = saved_tag;
    push_rounds++;
  endtask

  task automatic rise_push_test();
    for (int n = 0; n < 12; n++) begin
      rise_push_round(n % 3 - 1);
      if (chance(500)) one_run();
    end
  endtask

  task automatic run_test();
    power_up();
    if (test_name == "watermark") begin
      repeat (12) begin
        gate_closed = chance(closed_share);
        write_run(1);
        tick(pick(100, 3000));
        tag_at_watermark();
        tick(pick(100, 3000));
        write_run(0);
        tick(drain_left);
        wait_quiet(20000);
      end
    end
    if (test_name == "toggles") begin
      repeat (2) one_run();
      toggle_burst();
      write_run(0);
      tick(drain_left);
      wait_quiet(20000);
      toggled_records = reference.records_since_format;
      if (format_word(reference.current) != format_word(toggled_last))
        reference.fail($sformatf("stream after the toggles in %s, the last rise had %s",
                                 settings_text(reference.current), settings_text(toggled_last)));
    end
    if (test_name == "interval") interval_test();
    if (test_name == "rise_push") rise_push_test();
    while (sample < length) one_run();
    finish_stream();
  endtask

  // ---------------------------------------------------------------------------
  // Settings of each test
  // ---------------------------------------------------------------------------
  function automatic void configure();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "lossless";
    length   = 150_000;
    case (test_name)
      "lossless": begin
        prompt_rate  = pick(50, 250);
        delayed_rate = pick(20, 150);
        clamp_share  = 0;
        flush_high   = 40;
      end
      "plain": begin
        compress_share = 0;
        stall_share    = 20;
        ready_share    = 800;
      end
      "reduced": begin
        shift_share  = 800;
        e_drop_share = 500;
        clamp_share  = 300;
        prompt_rate  = pick(100, 400);
        ready_share  = 950;
      end
      "layer": begin
        doi_share    = 1000;
        shift_share  = 300;
        e_drop_share = 200;
        prompt_rate  = pick(100, 300);
      end
      "backlog": begin
        prompt_rate  = pick(200, 500);
        jump_share   = 20;
        lag_max      = 1500;
        tag_min      = 16;
        tag_max      = 200;
        tag_share    = 5;
      end
      "stalls": begin
        prompt_rate  = pick(200, 500);
        delayed_rate = pick(100, 300);
        ready_share  = 600;
        stall_share  = 30;
        stall_max    = 2000;
        flush_high   = 60;
      end
      "bursts": begin
        prompt_rate  = 50;
        delayed_rate = 30;
        burst_share  = 10;
        burst_min    = 4;
        burst_max    = 40;
        flush_high   = 100;
      end
      "run_edges": begin
        run_min     = 20;
        run_max     = 1500;
        drain_max   = 60;
        quick_share = 600;
        gap_max     = 100;
        write_share = 40;
        tag_share   = 10;
        tag_min     = 40;
        tag_max     = 300;
      end
      "reset": begin
        reset_share = 10;
        run_max     = 6000;
        stall_share = 5;
        ready_share = 900;
      end
      "toggles": begin
        length       = 60_000;
        prompt_rate  = pick(200, 400);
        delayed_rate = pick(50, 150);
        run_min      = 1000;
        run_max      = 5000;
        tag_share    = 5;
        tag_min      = 40;
        tag_max      = 400;
        flush_high   = 100;
      end
      "watermark": begin
        length       = 60_000;
        prompt_rate  = pick(100, 300);
        tag_share    = 5;
        tag_min      = 40;
        tag_max      = 400;
        closed_share = 500;
      end
      "gating": begin
        prompt_rate  = pick(100, 300);
        tag_share    = 5;
        tag_min      = 40;
        tag_max      = 400;
        edge_share   = pick(50, 200);
      end
      "gated": begin
        prompt_rate  = pick(5, 60);
        delayed_rate = pick(5, 40);
        clamp_share  = 0;
        flush_high   = 200;
        tag_share    = 5;
        tag_min      = 40;
        tag_max      = 400;
        closed_share = 1000;
      end
      "live": begin
        prompt_rate  = pick(150, 400);
        delayed_rate = pick(50, 200);
        ready_share  = 700;
        stall_share  = 30;
        stall_max    = 1500;
        sweep_share  = 10;
        closed_share = 700;
      end
      "interval": begin
        length         = 120_000;
        prompt_rate    = pick(100, 300);
        tag_share      = 0;
        tag_min        = 20;
        tag_max        = 400;
        compress_share = 500;
        closed_share   = $test$plusargs("GATED") ? 500 : 0;
      end
      "rise_push": begin
        length         = 60_000;
        prompt_rate    = pick(200, 400);
        delayed_rate   = pick(50, 150);
        compress_share = 1000;
        ready_share    = 700;
        stall_share    = 30;
        stall_max      = 1500;
        run_min        = 500;
        run_max        = 3000;
        tag_share      = 3;
        tag_min        = 40;
        tag_max        = 400;
        flush_high     = 100;
        closed_share   = 300;
      end
      "walk": begin
        length       = 80_000;
        prompt_rate  = pick(100, 300);
        delayed_rate = pick(20, 100);
        quick_share  = 0;
        run_max      = 3000;
        gap_max      = 100;
        walk_share   = 700;
      end
      "drain": begin
        flush_low   = 3000;
        flush_high  = 65535;
        flush_big   = 0;
        clamp_share = 0;
        prompt_rate = 10;
        delayed_rate = 5;
        tag_share   = 1;
        tag_min     = 500;
        tag_max     = 5000;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    wrap     = $test$plusargs("WRAP");
    watchdog = length + 1_500_000;
    $display("test %s: prompt %0d, delayed %0d per mille, bursts %0d, ready %0d, stalls %0d, resets %0d",
             test_name, prompt_rate, delayed_rate, burst_share, ready_share, stall_share, reset_share);
  endfunction

  // ---------------------------------------------------------------------------
  // Cases each test must reach
  // ---------------------------------------------------------------------------
  function automatic void require(bit reached_case, string what);
    if (!reached_case) reference.fail($sformatf("test did not reach: %s", what));
  endfunction

  function automatic void require_cases();
    require(reference.total_formats > 3, "several format words");
    require(reference.total_time_tags > 0, "time tags");
    if (test_name != "plain") begin
      require(reference.total_records > 100, "packed records");
      require(reference.padded_tag > 0, "a flush at a time tag");
      require(reference.padded_rise + reference.rises_pending > 0, "a RUN rise with records pending");
      require(reference.short_tof > 0 && reference.long_tof > 0, "short and long TOF codes");
    end else require(reference.total_plain > 100, "plain words");
    case (test_name)
      "lossless": begin
        require(reference.padded_timeout > 0, "a timeout flush");
        require(reference.timeouts_checked > 0, "a bounded timeout");
      end
      "plain": require(reference.total_drop_tags > 0, "drop tags");
      "reduced": begin
        require(reference.shifted_rises > 0 && reference.drop_rises > 0, "a TOF shift and the energy drop");
        require(reference.clamped_rises > 0, "clamped settings");
      end
      "layer": require(reference.short_energy > 0 && reference.long_energy > 0, "short and long energy codes");
      "backlog": begin
        require(reference.total_time_tags > 50, "time tags with the watermark far behind");
        require(reference.tags_in_packed > 20, "time tags between packed words");
      end
      "stalls": begin
        require(reference.total_prompt_drops > 0, "prompt records dropped");
        require(reference.total_drop_tags > 0, "drop tags");
      end
      "bursts": begin
        require(bursts > 0, "bursts");
        require(reference.total_delayed_drops + reference.total_prompt_drops > 0, "records dropped at a full stage");
      end
      "run_edges": begin
        require(reference.rises_pending > 5, "RUN rises with pairs in flight");
        require(reference.padded_rise > 0, "a flush at a RUN rise");
      end
      "reset": begin
        require(resets_done > 1, "resets");
        require(reference.breaks > 0, "a record broken by a reset");
      end
      "drain": require(reference.padded_drain > 0, "a drain flush");
      "walk": begin
        require(reference.walk_formats > 2, "format words with WALK_EN set");
        require(reference.total_formats - reference.walk_formats > 2,
                "format words with WALK_EN clear");
      end
      "gating": begin
        require(reference.total_gate_tags > 100, "gating tags");
        require(reference.gate_drops > 0, "gating edges dropped while a tag is held");
      end
      "gated": begin
        require(reference.padded_timeout > 0, "a timeout flush");
        require(reference.timeouts_checked > 0, "a bounded timeout");
      end
      "live": begin
        require(sweeps > 20, "live-time sweeps");
        require(reference.live_out > 1000, "live words written");
        require(reference.live_at_edge > 0, "live words written just below half full");
        require(reference.live_full_waits > 0, "a sweep held at a full staging FIFO");
        require(reference.live_drops > 0, "expired live words dropped");
      end
      "interval": begin
        require(rewrites_armed > 5, "TAG_INTERVAL rewritten with a deadline armed");
        require(rewrites_held > 0, "TAG_INTERVAL rewritten with a tag held");
        require(zeros_held > 0, "TAG_INTERVAL written to zero with a tag held");
        require(restores_held > 0, "TAG_INTERVAL non-zero again with a tag still held");
        require(zeros_idle > 0, "TAG_INTERVAL written to zero with no tag held");
        require(clears_held > 0, "TAG_EN cleared with a tag held");
        require(reference.tags.loads > 2, "time loads");
        require(loads_held > 0, "a time load with a tag held");
      end
      "rise_push": begin
        require(rises_timed[0] > 0, "a rise one clock before the push");
        require(rises_timed[1] > 0, "a rise in the clock of the push");
        require(rises_timed[2] > 0, "a rise one clock after the push");
        require(later_records >= push_rounds / 2, "records after the format word of the later rise");
      end
      "watermark": require(tags_at_watermark >= 12, "time tags released by a watermark at their time");
      "toggles": begin
        require(toggles_done >= toggles_min, "RUN toggled against a stalled consumer");
        require(toggled_settings, "settings changed across the toggles");
        require(reference.shared_formats > 0, "a format word shared by several RUN rises");
        require(toggled_records > 100, "records in the settings of the last toggle");
        require(reference.total_prompt_drops > 0, "prompt records dropped while stalled");
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    configure();
    reference = new();
    if (test_name == "interval") reference.tags = new();
    reference.gating = edge_share > 0;
    repeat (20) reference.errors += self_check(500);
    reference.verbose = $test$plusargs("EVENTS");
    if ($value$plusargs("MAX_ERRORS=%d", max_errors)) reference.max_errors = max_errors;
    rst_level = 0;
    now_next  = wrap ? -coarse_t'(length / 2) : coarse_t'({$urandom, $urandom});
    reset_cfg();
    sample = 0;
    fork
      forever begin
        @(negedge clk);
        drive();
        @(mon);
        reference.observe(collect());
        sample++;
        ->observed;
      end
    join_none

    run_test();
    reference.finish();
    reference.report();
    $display("stimulus: %0d clocks, %0d bursts, %0d resets, %0d sweeps", sample, bursts, resets_done,
             sweeps);
    if (test_name == "interval")
      $display("interval writes: %0d armed, %0d held, %0d zero held, %0d restored held, %0d zero idle; %0d TAG_EN clears held, %0d loads (%0d held), %0d tags due",
               rewrites_armed, rewrites_held, zeros_held, restores_held, zeros_idle, clears_held,
               reference.tags.loads, loads_held, reference.tags.due_total);
    if (test_name == "rise_push")
      $display("rises against the push: %0d before, %0d at, %0d after, %0d off the clock aimed at",
               rises_timed[0], rises_timed[1], rises_timed[2], rises_missed);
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
