// =============================================================================
// brg_lm_random_pkg.sv : list-mode reference, record coder and checks
// =============================================================================

package brg_lm_random_pkg;
  import brg_pkg::*;

  // from the increment of LM_COUNT_RECORDS to the port, beyond the 8 clocks
  localparam int ENTRY_SLACK   = 4;
  // clocks of a ready consumer ahead of a word before the bound applies
  localparam int KEEP_UP       = 80;
  // clocks from the arrival of a pair to its stage, for the drain rule
  localparam int STAGE_LATENCY = 3;
  // a first time tag may fall one clock either side of T0 + TAG_INTERVAL
  localparam int T0_SLACK      = 1;
  localparam int SEARCH_DEPTH  = 4096;
  localparam int OUT_DEPTH     = 64;
  // a live word enters the output FIFO only below this fill
  localparam int LIVE_ROOM     = 32;

  typedef bit bits_t[$];

  // ---------------------------------------------------------------------------
  // Settings of a run
  // ---------------------------------------------------------------------------
  typedef struct {
    bit doi;
    bit compress;
    int sector;
    int eshift;
    int tof_shift;
    int tof_short;
    bit e_drop;
    int e_short;
    int e_base;
    int flush;
    bit walk;
  } settings_t;

  function automatic settings_t settings_of(cfg_t cfg);
    settings_t s;
    s.doi       = cfg.lm_doi;
    s.compress  = cfg.lm_compress;
    s.sector    = int'(cfg.sector_id);
    s.eshift    = int'(cfg.lm_eshift);
    s.tof_shift = int'(cfg.lm_tof_shift);
    s.tof_short = cfg.lm_tof_short < PACK_TOF_SHORT_MIN ? PACK_TOF_SHORT_MIN : int'(cfg.lm_tof_short);
    s.e_drop    = cfg.lm_e_drop;
    s.e_short   = cfg.lm_e_short < PACK_E_SHORT_MIN ? PACK_E_SHORT_MIN : int'(cfg.lm_e_short);
    s.e_base    = int'(cfg.lm_e_base);
    s.flush     = cfg.lm_flush == 0 ? 1 : int'(cfg.lm_flush);
    s.walk      = cfg.walk_enable;
    return s;
  endfunction

  // from reset until the first format word: standard and uncompressed
  function automatic settings_t reset_settings();
    settings_t s;
    s = '{default: 0};
    s.tof_short = PACK_TOF_SHORT_MIN;
    s.e_short   = PACK_E_SHORT_MIN;
    s.flush     = 1;
    return s;
  endfunction

  function automatic logic [LM_W-1:0] format_word(settings_t s);
    logic [LM_W-1:0] word;
    word                                       = '0;
    word[63:62]                                = LM_TAG;
    word[61:58]                                = TAG_FORMAT;
    word[TAG_FORMAT_BIT]                       = s.doi;
    word[TAG_PACKED_BIT]                       = s.compress;
    word[FMT_WALK_BIT]                         = s.walk;
    word[FMT_SECTOR_LSB+:SECTOR_W]             = SECTOR_W'(s.sector);
    word[FMT_ESHIFT_LSB+:4]                    = 4'(s.eshift);
    word[FMT_TOF_SHIFT_LSB+:PACK_TOF_SHIFT_W]  = PACK_TOF_SHIFT_W'(s.tof_shift);
    word[FMT_TOF_SHORT_LSB+:PACK_TOF_SHORT_W]  = PACK_TOF_SHORT_W'(s.tof_short);
    word[FMT_E_DROP_BIT]                       = s.e_drop;
    word[FMT_E_SHORT_LSB+:PACK_E_SHORT_W]      = PACK_E_SHORT_W'(s.e_short);
    word[FMT_E_BASE_LSB+:PACK_E_BASE_W]        = PACK_E_BASE_W'(s.e_base);
    word[FMT_FLUSH_LSB+:PACK_FLUSH_W]          = PACK_FLUSH_W'(s.flush);
    return word;
  endfunction

  function automatic string settings_text(settings_t s);
    return $sformatf("%s%s%s sector %0d eshift %0d S_t %0d W_t %0d drop %0d W_e %0d B_e %0d flush %0d",
                     s.compress ? "packed" : "plain", s.doi ? " layer" : "", s.walk ? " walk" : "",
                     s.sector, s.eshift,
                     s.tof_shift, s.tof_short, s.e_drop, s.e_short, s.e_base, s.flush);
  endfunction

  // ---------------------------------------------------------------------------
  // Pairs as sent, with the energy fields of both formats at arrival
  // ---------------------------------------------------------------------------
  typedef struct {
    pair_t  pair;
    bit     delayed;
    longint arrival;
    longint number;
    int     v8a;
    int     v8b;
    int     v7a;
    int     v7b;
  } sent_t;

  function automatic int energy_field(logic [ENERGY_W-1:0] energy, int eshift, bit doi);
    int value;
    if (doi) begin
      value = int'(energy >> (eshift + 1));
      return value > 127 ? 127 : value;
    end
    value = int'(energy >> eshift);
    return value > 255 ? 255 : value;
  endfunction

  function automatic sent_t make_sent(pair_t pair, bit delayed, longint arrival, longint number,
                                      int eshift);
    sent_t p;
    p.pair    = pair;
    p.delayed = delayed;
    p.arrival = arrival;
    p.number  = number;
    p.v8a     = energy_field(pair.energy_a, eshift, 0);
    p.v8b     = energy_field(pair.energy_b, eshift, 0);
    p.v7a     = energy_field(pair.energy_a, eshift, 1);
    p.v7b     = energy_field(pair.energy_b, eshift, 1);
    return p;
  endfunction

  function automatic logic [LM_W-1:0] plain_word(sent_t p, settings_t s);
    logic [LM_W-1:0] word;
    word[63:62] = p.delayed ? LM_DELAYED : LM_PROMPT;
    word[61:47] = p.pair.crystal_a;
    word[46:32] = p.pair.crystal_b;
    word[31:16] = p.pair.tof;
    if (s.doi) begin
      word[15]   = p.pair.layer_a;
      word[14:8] = 7'(p.v7a);
      word[7]    = p.pair.layer_b;
      word[6:0]  = 7'(p.v7b);
    end else begin
      word[15:8] = 8'(p.v8a);
      word[7:0]  = 8'(p.v8b);
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Record coder
  // ---------------------------------------------------------------------------
  function automatic void put(ref bits_t q, input longint value, input int width);
    for (int i = width - 1; i >= 0; i--) q.push_back(value[i]);
  endfunction

  function automatic logic signed [TOF_W-1:0] tof_code(logic signed [TOF_W-1:0] tof, int shift);
    return tof >>> shift;
  endfunction

  function automatic bits_t encode(sent_t p, settings_t s);
    bits_t                   q;
    logic [CRYSTAL_W-1:0]    local_crystal;
    logic [CRYSTAL_W-1:0]    remote;
    logic signed [TOF_W-1:0] t;
    int                      half;
    int                      v[2];

    if (int'(p.pair.crystal_a[14:11]) == s.sector) begin
      local_crystal = p.pair.crystal_a;
      remote        = p.pair.crystal_b;
    end else begin
      local_crystal = p.pair.crystal_b;
      remote        = p.pair.crystal_a;
    end
    put(q, 1, 1);
    put(q, p.delayed, 1);
    put(q, longint'(local_crystal[LOCAL_XTAL_W-1:0]), LOCAL_XTAL_W);
    put(q, longint'(remote), CRYSTAL_W);
    if (s.doi) begin
      put(q, p.pair.layer_a, 1);
      put(q, p.pair.layer_b, 1);
    end

    t    = tof_code(p.pair.tof, s.tof_shift);
    half = 1 << (s.tof_short - 1);
    if (int'(t) >= -half && int'(t) < half) begin
      put(q, 0, 1);
      put(q, longint'(t), s.tof_short);
    end else begin
      put(q, 1, 1);
      put(q, longint'(t), TOF_W);
    end

    if (!s.e_drop) begin
      v[0] = s.doi ? p.v7a : p.v8a;
      v[1] = s.doi ? p.v7b : p.v8b;
      foreach (v[i]) begin
        int d;
        d = v[i] - s.e_base;
        if (d >= 0 && d < (1 << s.e_short)) begin
          put(q, 0, 1);
          put(q, longint'(d), s.e_short);
        end else begin
          put(q, 1, 1);
          put(q, longint'(v[i]), s.doi ? LM_DOI_ENERGY_W : LM_ENERGY_W);
        end
      end
    end
    return q;
  endfunction

  // ---------------------------------------------------------------------------
  // Record reader
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                      delayed;
    logic [CRYSTAL_W-1:0]    crystal_a;
    logic [CRYSTAL_W-1:0]    crystal_b;
    bit                      layer_a;
    bit                      layer_b;
    logic signed [TOF_W-1:0] tof;
    int                      va;
    int                      vb;
  } record_t;

  function automatic longint take(const ref bits_t q, ref int pos, input int width);
    longint value;
    value = 0;
    repeat (width) begin
      value = (value << 1) | longint'(q[pos]);
      pos++;
    end
    return value;
  endfunction

  // length of the record at pos, or 0 while its bits are not all there
  function automatic int record_length(const ref bits_t q, input int pos, input settings_t s);
    int length;
    int at;
    length = 2 + LOCAL_XTAL_W + CRYSTAL_W + (s.doi ? 2 : 0);
    at     = pos + length;
    if (at >= q.size()) return 0;
    length += 1 + (q[at] ? TOF_W : s.tof_short);
    if (!s.e_drop) begin
      for (int i = 0; i < 2; i++) begin
        at = pos + length;
        if (at >= q.size()) return 0;
        length += 1 + (q[at] ? (s.doi ? LM_DOI_ENERGY_W : LM_ENERGY_W) : s.e_short);
      end
    end
    if (pos + length > q.size()) return 0;
    return length;
  endfunction

  function automatic record_t decode(const ref bits_t q, input int pos, input settings_t s);
    record_t                 r;
    logic [CRYSTAL_W-1:0]    l;
    logic [CRYSTAL_W-1:0]    remote;
    logic signed [TOF_W-1:0] t;
    int                      at;
    at        = pos + 1;
    r.delayed = q[at];
    at++;
    l         = {SECTOR_W'(s.sector), LOCAL_XTAL_W'(take(q, at, LOCAL_XTAL_W))};
    remote    = CRYSTAL_W'(take(q, at, CRYSTAL_W));
    r.crystal_a = l <= remote ? l : remote;
    r.crystal_b = l <= remote ? remote : l;
    r.layer_a = 0;
    r.layer_b = 0;
    if (s.doi) begin
      r.layer_a = q[at];
      r.layer_b = q[at+1];
      at += 2;
    end
    if (take(q, at, 1) == 0) begin
      t = TOF_W'(take(q, at, s.tof_short));
      // sign extension of the short code
      if (t[s.tof_short-1]) t = t | ~((TOF_W'(1) << s.tof_short) - 1);
    end else t = TOF_W'(take(q, at, TOF_W));
    r.tof = t <<< s.tof_shift;
    r.va  = -1;
    r.vb  = -1;
    if (!s.e_drop) begin
      r.va = take(q, at, 1) == 0 ? s.e_base + int'(take(q, at, s.e_short))
                                 : int'(take(q, at, s.doi ? LM_DOI_ENERGY_W : LM_ENERGY_W));
      r.vb = take(q, at, 1) == 0 ? s.e_base + int'(take(q, at, s.e_short))
                                 : int'(take(q, at, s.doi ? LM_DOI_ENERGY_W : LM_ENERGY_W));
    end
    return r;
  endfunction

  // the pair as the record may carry it, with the low S_t bits of TOF lost
  function automatic bit record_matches(record_t r, sent_t p, settings_t s);
    logic signed [TOF_W-1:0] tof;
    tof = tof_code(p.pair.tof, s.tof_shift) <<< s.tof_shift;
    if (r.delayed != p.delayed || r.crystal_a != p.pair.crystal_a
        || r.crystal_b != p.pair.crystal_b || r.tof != tof) return 0;
    if (s.doi && (r.layer_a != p.pair.layer_a || r.layer_b != p.pair.layer_b)) return 0;
    if (!s.e_drop && (r.va != (s.doi ? p.v7a : p.v8a) || r.vb != (s.doi ? p.v7b : p.v8b))) return 0;
    return 1;
  endfunction

  function automatic string record_text(record_t r);
    return $sformatf("%s %h-%h layers %0d%0d tof %0d energies %0d %0d",
                     r.delayed ? "delayed" : "prompt", r.crystal_a, r.crystal_b, r.layer_a,
                     r.layer_b, r.tof, r.va, r.vb);
  endfunction

  function automatic string pair_text(sent_t p);
    return $sformatf("%s #%0d %h-%h layers %0d%0d tof %0d E %0d %0d ts %h at %0d",
                     p.delayed ? "delayed" : "prompt", p.number, p.pair.crystal_a,
                     p.pair.crystal_b, p.pair.layer_a, p.pair.layer_b, p.pair.tof,
                     p.pair.energy_a, p.pair.energy_b, p.pair.ts, p.arrival);
  endfunction

  // ---------------------------------------------------------------------------
  // One clock as seen at the ports
  // ---------------------------------------------------------------------------
  localparam int NUM_INCS      = 11;
  localparam int I_WORDS       = 0;
  localparam int I_PROMPT      = 1;
  localparam int I_DELAYED     = 2;
  localparam int I_TAG         = 3;
  localparam int I_SNAPSHOT    = 4;
  localparam int I_LIVE        = 5;
  localparam int I_TIME_TAGS   = 6;
  localparam int I_GATE_TAGS   = 7;
  localparam int I_SNAPSHOTS   = 8;
  localparam int I_RECORDS     = 9;
  localparam int I_PACKED      = 10;
  localparam string INC_NAME[NUM_INCS] = '{
      "LM_WORDS", "LM_DROP_PROMPT", "LM_DROP_DELAYED", "LM_DROP_TAG", "LM_DROP_SNAPSHOT",
      "LM_DROP_LIVE", "TIME_TAGS", "GATE_TAGS", "SNAPSHOTS", "LM_COUNT_RECORDS",
      "LM_PACKED_WORDS"};

  typedef struct {
    longint          sample;
    bit              rst_n;
    coarse_t         now;
    cfg_t            cfg;
    bit              prompt_valid;
    pair_t           prompt;
    bit              delayed_valid;
    pair_t           delayed;
    bit              wm_valid;
    time_t           wm;
    bit              valid;
    bit              ready;
    logic [LM_W-1:0] word;
    int              inc[NUM_INCS];
    bit              idle;
    bit              unknown;
    bit              time_load;
    bit              time_written;
    bit              live_valid;
    bit              live_ready;
    bit              live_expired;
    logic [LM_W-1:0] live_word;
  } observed_t;

  typedef struct {
    logic [LM_W-1:0] word;
    longint          staged;
  } live_t;

  // ---------------------------------------------------------------------------
  // A packed word on its way through the checks
  // ---------------------------------------------------------------------------
  class packed_info;
    longint number;
    longint out;
    longint not_ready;
    int     flush;
    bit     padded;
    bit     first_known;
    longint first_arrival;
    longint first_entry;
    longint last_arrival;
    bit     has_record;
  endclass

  // a time-tag episode, from a TAG_EN rise to its fall
  class tag_episode;
    coarse_t t0;
    coarse_t interval;
    coarse_t next;
    bit      started;
    int      due;
    int      written;
    int      gaps;
    int      dropped;
    bit      closed;
  endclass

  // ---------------------------------------------------------------------------
  // Time-tag deadlines, TAG_INTERVAL rewrites and time loads
  // ---------------------------------------------------------------------------
  // Each clock acts on the registers as they stand in that clock. A tag is
  // held from the clock it falls due through the clock it is written, and the
  // deadline after it is its time plus TAG_INTERVAL as it stands at the write.
  class tag_model;
    bit      armed;
    bit      held;
    coarse_t deadline;
    coarse_t held_time;
    coarse_t written_times[$];
    longint  due_clocks[$];
    longint  due_total;
    longint  written_total;
    longint  discarded;
    string   error;

    // cases reached
    longint  rearms;
    longint  discards_at_load;
    longint  discards_at_clear;
    longint  loads;

    function void clear();
      armed = 0;
      held  = 0;
      written_times.delete();
      due_clocks.delete();
    endfunction

    function bit due_next(coarse_t now);
      return armed && !held && !coarse_lt(now, deadline);
    endfunction

    function void step(observed_t o);
      bit      enable;
      coarse_t interval;
      bit      due;
      bit      arm;
      enable   = o.cfg.tag_enable;
      interval = coarse_t'(o.cfg.tag_interval);
      if (o.time_load) begin
        if (held) discards_at_load++;
        if (held) discarded++;
        held  = 0;
        armed = 0;
        loads++;
        if (o.time_written) error = "a time tag written in the clock of a time load";
        return;
      end

      due = enable && armed && !held && !coarse_lt(o.now, deadline);
      arm = enable && interval != 0 && !armed && !held;

      if (o.time_written) begin
        if (!held) error = "a time tag written with none held";
        else begin
          written_times.push_back(held_time);
          written_total++;
          deadline = held_time + interval;
          held     = 0;
        end
      end

      if (!enable || interval == 0) armed = 0;
      else if (arm) begin
        armed    = 1;
        deadline = o.now + interval;
        rearms++;
      end

      if (!enable) begin
        if (held) begin
          discarded++;
          discards_at_clear++;
        end
        held = 0;
      end else if (due) begin
        held      = 1;
        held_time = deadline;
        due_total++;
        due_clocks.push_back(o.sample);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  class lm_reference;
    int        errors;
    int        max_errors = 20;
    string     first_error;
    bit        verbose;
    observed_t last;
    bit        have_last;

    // stream state
    settings_t current;
    settings_t rises[$];
    int        formats_seen;
    // Rises that wait together share one format word, so each entry is a
    // possible index of the first rise that no format word has covered yet.
    int        rise_starts[$];
    sent_t     prompt_q[$];
    sent_t     delayed_q[$];
    longint    pair_number;
    bits_t     carry;
    packed_info carry_words[$];
    bit        carry_from_top;
    bit        break_allowed;
    packed_info open_padded;
    bit        tag_seen;
    coarse_t   tag_last;
    bit        prompt_seen_since_tag;
    time_t     prompt_max;
    bit        prompt_floor_valid;
    time_t     prompt_floor;
    tag_episode episodes[$];
    tag_episode tag_current;
    // With a tag model the deadlines are checked exactly, in place of the
    // episodes, which know no TAG_INTERVAL rewrite or time load.
    tag_model  tags;
    logic [LM_W-1:0] format_log[$];
    longint    last_not_ready;
    longint    last_packed_out;
    longint    last_drop_tag_out;
    longint    entries[$];
    bit        run_level;
    longint    clear_from;
    longint    clear_start[$];
    longint    clear_end[$];
    bit        in_reset;
    // Gating edges are driven only with a consumer that never stalls, so
    // every drop of a tag is a gating edge that found one held.
    bit        gating;
    longint    gate_written;

    // output FIFO fill at each write, from LM_WORDS and the pops
    int        write_fill[$];
    longint    write_clock[$];
    longint    writes_total;
    longint    pops_total;
    longint    pops_before;
    live_t     live_q[$];
    longint    live_dropped;
    bit        expired_at[longint];

    // per reset epoch
    longint    inc_total[NUM_INCS];
    longint    words_out;
    longint    packed_out;
    longint    records_out;
    longint    prompt_out;
    longint    delayed_out;
    longint    prompt_missing;
    longint    delayed_missing;
    longint    time_tags_out;
    longint    drop_tag_sum;
    longint    tag_gaps;
    longint    tag_discards;

    // statistics and cases reached
    longint    prompt_sent;
    longint    delayed_sent;
    longint    total_records;
    longint    total_plain;
    longint    total_packed;
    longint    total_formats;
    longint    walk_formats;
    longint    total_time_tags;
    longint    total_drop_tags;
    longint    total_prompt_drops;
    longint    total_delayed_drops;
    longint    padded_tag;
    longint    padded_rise;
    longint    padded_timeout;
    longint    padded_drain;
    longint    timeouts_checked;
    longint    longest_timeout;
    longint    breaks;
    longint    resets;
    longint    rises_total;
    longint    rises_pending;
    longint    long_tof;
    longint    short_tof;
    longint    long_energy;
    longint    short_energy;
    longint    three_word_records;
    longint    tags_in_packed;
    longint    clamped_rises;
    longint    shifted_rises;
    longint    drop_rises;
    longint    layer_rises;
    longint    shared_formats;
    longint    records_since_format;
    longint    live_out;
    longint    total_gate_tags;
    longint    gate_drops;
    longint    live_drops;
    longint    live_at_edge;
    longint    live_full_waits;
    longint    drop_tags_at_deadline;

    function new();
      current        = reset_settings();
      rise_starts    = '{0};
      open_padded    = null;
      tag_current    = null;
      last_not_ready = -1;
      last_drop_tag_out = -1;
      clear_from     = 0;
    endfunction

    function void fail(string what);
      errors++;
      if (errors == 1) first_error = $sformatf("%0d: %s", last.sample, what);
      if (errors <= max_errors) $display("ERROR %0d: %s", last.sample, what);
    endfunction

    function void note(string what);
      if (verbose) $display("%0d: %s", last.sample, what);
    endfunction

    // -------------------------------------------------------------------------
    // Epochs
    // -------------------------------------------------------------------------
    function void clear_epoch();
      foreach (inc_total[i]) inc_total[i] = 0;
      words_out       = 0;
      packed_out      = 0;
      records_out     = 0;
      prompt_out      = 0;
      delayed_out     = 0;
      prompt_missing  = 0;
      delayed_missing = 0;
      time_tags_out   = 0;
      drop_tag_sum    = 0;
      tag_gaps        = 0;
      tag_discards    = 0;
      formats_seen    = 0;
      rises.delete();
      rise_starts     = '{0};
      prompt_q.delete();
      delayed_q.delete();
      episodes.delete();
      tag_current        = null;
      tag_seen           = 0;
      prompt_seen_since_tag = 0;
      prompt_floor_valid = 0;
      open_padded        = null;
      entries.delete();
      write_fill.delete();
      write_clock.delete();
      writes_total = 0;
      pops_total   = 0;
      pops_before  = 0;
      live_q.delete();
      live_dropped = 0;
      gate_written = 0;
      expired_at.delete();
    endfunction

    // Words written before a reset may be lost with the FIFO, so an epoch that
    // a reset ends is held only to bounds.
    function void end_epoch_at_reset();
      if (words_out > inc_total[I_WORDS])
        fail($sformatf("%0d words out but LM_WORDS rose by %0d", words_out, inc_total[I_WORDS]));
      if (packed_out > inc_total[I_PACKED])
        fail($sformatf("%0d packed words out but LM_PACKED_WORDS rose by %0d", packed_out,
                       inc_total[I_PACKED]));
      if (records_out > inc_total[I_RECORDS])
        fail($sformatf("%0d records out but LM_COUNT_RECORDS rose by %0d", records_out,
                       inc_total[I_RECORDS]));
      if (formats_seen > rises.size())
        fail($sformatf("%0d format words for %0d RUN rises", formats_seen, rises.size()));
      if (drop_tag_sum > drops_total())
        fail($sformatf("drop tags carry %0d, drops counted %0d", drop_tag_sum, drops_total()));
      resets++;
      // a record left open by the reset is discarded at the next start flag
      if (carry.size() > 0) break_allowed = 1;
      current = reset_settings();
      clear_epoch();
    endfunction

    function longint drops_total();
      return inc_total[I_PROMPT] + inc_total[I_DELAYED] + inc_total[I_TAG]
             + inc_total[I_SNAPSHOT] + inc_total[I_LIVE];
    endfunction

    // -------------------------------------------------------------------------
    // Inputs
    // -------------------------------------------------------------------------
    function void take_inputs(observed_t o);
      if (o.cfg.run && !run_level) begin
        settings_t s;
        s = settings_of(o.cfg);
        rises.push_back(s);
        rises_total++;
        if (prompt_q.size() + delayed_q.size() > 0 || carry.size() > 0) rises_pending++;
        if (o.cfg.lm_tof_short < PACK_TOF_SHORT_MIN || o.cfg.lm_e_short < PACK_E_SHORT_MIN
            || o.cfg.lm_flush == 0) clamped_rises++;
        if (s.tof_shift > 0) shifted_rises++;
        if (s.e_drop) drop_rises++;
        if (s.doi) layer_rises++;
        note($sformatf("RUN rise, %s", settings_text(s)));
      end
      if (o.cfg.run && !run_level) begin
        clear_start.push_back(clear_from);
        clear_end.push_back(o.sample - 1);
      end
      if (!o.cfg.run && run_level) clear_from = o.sample;
      run_level = o.cfg.run;

      // time-tag episodes
      if (o.cfg.tag_enable && o.cfg.tag_interval != 0 && tag_current == null) begin
        tag_current          = new();
        tag_current.t0       = o.now;
        tag_current.interval = coarse_t'(o.cfg.tag_interval);
        tag_current.next     = o.now + coarse_t'(o.cfg.tag_interval);
        episodes.push_back(tag_current);
        note($sformatf("TAG_EN set, T0 %h interval %0d", o.now, o.cfg.tag_interval));
      end else if (!(o.cfg.tag_enable && o.cfg.tag_interval != 0) && tag_current != null) begin
        tag_current.closed = 1;
        tag_current = null;
        note($sformatf("TAG_EN clear, watermark %h", prompt_floor >> FRAC_W));
      end
      if (tags != null) count_due(o);
      else if (o.inc[I_TIME_TAGS] > 0) begin
        if (episodes.size() == 0) fail("TIME_TAGS counted with no tag enabled");
        else episodes[$].due += o.inc[I_TIME_TAGS];
        note("TIME_TAGS");
      end
      if (gating) gate_drops += o.inc[I_TAG];
      else if (o.inc[I_TAG] > 0 && episodes.size() > 0) episodes[$].dropped += o.inc[I_TAG];

      if (o.prompt_valid) begin
        if (prompt_floor_valid && time_lt(o.prompt.ts, prompt_floor))
          fail("stimulus: prompt pair below the watermark");
        prompt_q.push_back(make_sent(o.prompt, 0, o.sample, pair_number++, int'(o.cfg.lm_eshift)));
        prompt_sent++;
      end
      if (o.delayed_valid) begin
        delayed_q.push_back(make_sent(o.delayed, 1, o.sample, pair_number++, int'(o.cfg.lm_eshift)));
        delayed_sent++;
      end
      if (o.wm_valid && (!prompt_floor_valid || o.wm != prompt_floor))
        note($sformatf("watermark %h", o.wm));
      if (o.prompt_valid) note($sformatf("prompt pair at %h", o.prompt.ts));
      if (o.wm_valid) begin
        prompt_floor       = o.wm;
        prompt_floor_valid = 1;
      end
      if (o.prompt_valid) begin
        prompt_floor       = o.prompt.ts;
        prompt_floor_valid = 1;
      end
    endfunction

    // TIME_TAGS rises at most two clocks after a tag falls due.
    function void count_due(observed_t o);
      repeat (o.inc[I_TIME_TAGS]) begin
        if (tags.due_clocks.size() == 0) begin
          fail("TIME_TAGS counted with no time tag due");
          break;
        end
        if (o.sample - tags.due_clocks[0] > 2)
          fail($sformatf("TIME_TAGS counted %0d clocks after the tag fell due",
                         o.sample - tags.due_clocks[0]));
        void'(tags.due_clocks.pop_front());
      end
      if (tags.due_clocks.size() > 0 && o.sample - tags.due_clocks[0] > 2) begin
        fail($sformatf("a time tag due at %0d not counted in TIME_TAGS", tags.due_clocks[0]));
        void'(tags.due_clocks.pop_front());
      end
    endfunction

    // The time base starts again, so the prompt order begins afresh.
    function void time_loaded();
      tag_seen              = 0;
      prompt_seen_since_tag = 0;
      prompt_floor_valid    = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Prompt order against time tags
    // -------------------------------------------------------------------------
    function void prompt_item(sent_t p);
      if (tag_seen && time_lt(p.pair.ts, coarse_to_time(tag_last)))
        fail($sformatf("prompt pair at %h after the time tag %h: %s", p.pair.ts, tag_last,
                       pair_text(p)));
      if (!prompt_seen_since_tag || time_lt(prompt_max, p.pair.ts)) prompt_max = p.pair.ts;
      prompt_seen_since_tag = 1;
    endfunction

    // the first queued pair that gives this word or record; the pairs
    // before it are missing
    function int find_plain(const ref sent_t q[$], input logic [LM_W-1:0] word);
      for (int i = 0; i < q.size() && i < SEARCH_DEPTH; i++)
        if (plain_word(q[i], current) == word) return i;
      return -1;
    endfunction

    function int find_record(const ref sent_t q[$], const ref bits_t bits, input int pos,
                             input int length);
      for (int i = 0; i < q.size() && i < SEARCH_DEPTH; i++) begin
        bits_t code;
        bit    same;
        code = encode(q[i], current);
        if (code.size() != length) continue;
        same = 1;
        foreach (code[k]) if (code[k] != bits[pos+k]) begin
          same = 0;
          break;
        end
        if (same) return i;
      end
      return -1;
    endfunction

    function sent_t accept(bit delayed, int index);
      sent_t p;
      if (delayed) begin
        p = delayed_q[index];
        delayed_missing += index;
        repeat (index + 1) void'(delayed_q.pop_front());
        delayed_out++;
      end else begin
        p = prompt_q[index];
        prompt_missing += index;
        repeat (index + 1) void'(prompt_q.pop_front());
        prompt_out++;
        prompt_item(p);
      end
      return p;
    endfunction

    function void plain_coincidence(logic [LM_W-1:0] word);
      int index;
      bit delayed;
      delayed = word[63:62] == LM_DELAYED;
      if (current.compress) begin
        fail($sformatf("coincidence word %h in compressed mode", word));
        return;
      end
      index = delayed ? find_plain(delayed_q, word) : find_plain(prompt_q, word);
      if (index < 0) begin
        fail($sformatf("%s word %h matches no pair sent (%s)", delayed ? "delayed" : "prompt",
                       word, settings_text(current)));
        return;
      end
      void'(accept(delayed, index));
      total_plain++;
    endfunction

    // -------------------------------------------------------------------------
    // Packed words
    // -------------------------------------------------------------------------
    // A padded word needs a flush: a tag or a format word next from the
    // packer, a timeout, or a drain.
    function void settle_padded(string next);
      packed_info w;
      if (open_padded == null) return;
      w = open_padded;
      open_padded = null;
      if (next == "tag") begin
        padded_tag++;
        return;
      end
      if (next == "format") begin
        padded_rise++;
        return;
      end
      // LM_COUNT_RECORDS rises a clock after the entry, and a word padded in
      // some clock is taken at the port two clocks later at the earliest.
      if (w.out - (w.first_entry >= 0 ? w.first_entry : w.first_arrival) >= longint'(w.flush) + 1) begin
        padded_timeout++;
        return;
      end
      if (drained_between(w.last_arrival, w.out)) begin
        padded_drain++;
        return;
      end
      fail($sformatf("packed word %0d padded at %0d with no flush: first record at %0d, flush %0d, RUN set",
                     w.number, w.out, w.first_arrival, w.flush));
    endfunction

    // RUN clear in some clock from the last record's arrival to the word
    function bit drained_between(longint from, longint to);
      foreach (clear_start[i]) if (clear_start[i] <= to && clear_end[i] >= from) return 1;
      return !run_level && clear_from <= to;
    endfunction

    function void word_first(packed_info w, sent_t p, longint entry);
      if (w.first_known) return;
      w.first_known   = 1;
      w.first_arrival = p.arrival;
      w.first_entry   = entry;
      check_timeout(w);
    endfunction

    // The bound runs from the record's increment of LM_COUNT_RECORDS, the
    // clock in which it entered the partial word.
    function void check_timeout(packed_info w);
      longint late;
      // packed words wait behind drop tags, which may fill every clock
      if (w.first_entry < 0 || w.not_ready >= w.first_entry - KEEP_UP
          || last_drop_tag_out >= w.first_entry) return;
      late = w.out - w.first_entry - longint'(w.flush);
      timeouts_checked++;
      if (late > longest_timeout) longest_timeout = late;
      if (late > 8 + ENTRY_SLACK)
        fail($sformatf("packed word %0d out at %0d, %0d clocks past LM_FLUSH %0d after its first record entered at %0d (arrived at %0d)",
                       w.number, w.out, late, w.flush, w.first_entry, w.first_arrival));
    endfunction

    function void packed_word(logic [LM_W-1:0] word, longint sample);
      packed_info w;
      bits_t      bits;
      int         pos;
      bit         start;

      if (!current.compress) begin
        plain_coincidence(word);
        return;
      end
      if (word[63:62] != LM_PROMPT) begin
        fail($sformatf("word %h of kind 01 in compressed mode", word));
        return;
      end
      settle_padded("packed");
      packed_out++;
      total_packed++;
      last_packed_out = sample;
      w           = new();
      w.number    = total_packed;
      w.out       = sample;
      w.not_ready = last_not_ready;
      w.flush     = current.flush;
      start       = word[PACK_START_BIT];

      // start flag against the record state
      if (carry.size() > 0 && start) begin
        if (!break_allowed) fail($sformatf("start flag in packed word %0d inside a record", w.number));
        else breaks++;
        carry.delete();
        carry_words.delete();
      end else if (carry.size() == 0 && !start) begin
        fail($sformatf("packed word %0d %h continues no record but its start flag is clear",
                       w.number, word));
        return;
      end
      if (start) break_allowed = 0;
      if (start && !word[60]) fail($sformatf("packed word %0d %h begins with padding", w.number, word));

      bits = carry;
      for (int i = PACK_PAYLOAD_W - 1; i >= 0; i--) bits.push_back(word[i]);
      if (carry.size() == 0) begin
        carry_words.delete();
        carry_from_top = 1;
      end
      carry_words.push_back(w);
      pos = 0;
      while (pos < bits.size()) begin
        int      length;
        int      index;
        longint  entry;
        record_t r;
        sent_t   p;
        bit      delayed;

        // padding to the end of the word
        if (!bits[pos]) begin
          for (int i = pos; i < bits.size(); i++) if (bits[i]) begin
            fail($sformatf("packed word %0d %h has a set bit in its padding", w.number, word));
            break;
          end
          w.padded = 1;
          pos      = bits.size();
          break;
        end
        length = record_length(bits, pos, current);
        if (length == 0) break;

        r       = decode(bits, pos, current);
        delayed = r.delayed;
        index   = delayed ? find_record(delayed_q, bits, pos, length)
                          : find_record(prompt_q, bits, pos, length);
        if (index < 0) begin
          fail($sformatf("record %s (%0d bits) in packed word %0d matches no pair sent (%s)",
                         record_text(r), length, w.number, settings_text(current)));
        end else begin
          p = accept(delayed, index);
          entry = entries.size() > 0 ? entries.pop_front() : -1;
          if (entry < 0) fail($sformatf("record %s out before LM_COUNT_RECORDS counted it", record_text(r)));
          if (!record_matches(r, p, current))
            fail($sformatf("record %s decodes other than %s", record_text(r), pair_text(p)));
          records_out++;
          total_records++;
          records_since_format++;
          if (carry_words.size() > 2) three_word_records++;
          count_codes(bits, pos, length);
          // the record holds bit 60 of every later word it spans, and of the
          // first when it begins there
          foreach (carry_words[k]) begin
            if (k > 0 || carry_from_top) word_first(carry_words[k], p, entry);
            carry_words[k].has_record   = 1;
            carry_words[k].last_arrival = p.arrival;
          end
        end
        pos += length;
        carry_words.delete();
        carry_words.push_back(w);
        carry_from_top = 0;
      end

      carry.delete();
      if (pos < bits.size()) for (int i = pos; i < bits.size(); i++) carry.push_back(bits[i]);
      else carry_words.delete();
      if (w.padded && w.first_known) open_padded = w;
    endfunction

    function void count_codes(const ref bits_t bits, input int pos, input int length);
      int at;
      at = pos + 2 + LOCAL_XTAL_W + CRYSTAL_W + (current.doi ? 2 : 0);
      if (bits[at]) long_tof++;
      else short_tof++;
      if (current.e_drop) return;
      at += 1 + (bits[at] ? TOF_W : current.tof_short);
      for (int i = 0; i < 2; i++) begin
        if (bits[at]) long_energy++;
        else short_energy++;
        at += 1 + (bits[at] ? (current.doi ? LM_DOI_ENERGY_W : LM_ENERGY_W) : current.e_short);
      end
    endfunction

    // No record straddles a tag or a format word.
    function void flushed_before(string what, logic [LM_W-1:0] word);
      if (carry.size() == 0) return;
      if (break_allowed) return;
      fail($sformatf("%s %h inside a record of %0d bits", what, word, carry.size()));
    endfunction

    // -------------------------------------------------------------------------
    // Tags
    // -------------------------------------------------------------------------
    function void time_tag(logic [LM_W-1:0] word);
      coarse_t t;
      logic [LM_W-1:0] expected;
      t        = word[COARSE_W-1:0];
      expected = '0;
      expected[63:62]         = LM_TAG;
      expected[61:58]         = TAG_TIME;
      expected[TAG_FORMAT_BIT] = current.doi;
      expected[TAG_PACKED_BIT] = current.compress;
      expected[COARSE_W-1:0]  = t;
      if (word != expected)
        fail($sformatf("time tag %h, expected the bits %h (%s)", word, expected, settings_text(current)));
      if (current.compress) begin
        flushed_before("time tag", word);
        settle_padded("tag");
        tags_in_packed++;
      end
      time_tags_out++;
      total_time_tags++;
      note($sformatf("time tag %h", t));
      if (tags == null) place_tag(t);
      else if (tags.written_times.size() == 0) fail($sformatf("time tag %h with none written", t));
      else begin
        coarse_t expected_time;
        expected_time = tags.written_times.pop_front();
        if (t != expected_time) fail($sformatf("time tag %h, expected %h", t, expected_time));
      end

      // prompt words on either side
      if (prompt_seen_since_tag && !time_lt(prompt_max, coarse_to_time(t)))
        fail($sformatf("time tag %h after a prompt pair at %h", t, prompt_max));
      tag_seen              = 1;
      tag_last              = t;
      prompt_seen_since_tag = 0;
    endfunction

    // A gating tag keeps the prompt order of a time tag.
    function void gate_tag(logic [LM_W-1:0] word);
      coarse_t t;
      t = word[COARSE_W-1:0];
      if (word[56:COARSE_W] != '0) fail($sformatf("gating tag %h has stray bits", word));
      if (current.compress) begin
        flushed_before("gating tag", word);
        settle_padded("tag");
      end
      if (prompt_seen_since_tag && !time_lt(prompt_max, coarse_to_time(t)))
        fail($sformatf("gating tag %h after a prompt pair at %h", t, prompt_max));
      if (!tag_seen || coarse_lt(tag_last, t)) tag_last = t;
      tag_seen              = 1;
      prompt_seen_since_tag = 0;
      gate_written++;
      total_gate_tags++;
      note($sformatf("gating tag %h", t));
    endfunction

    function bit tag_fits(tag_episode e, coarse_t t);
      coarse_t step;
      // TIME_TAGS counts a tag when it falls due, ahead of its word
      if (e.due <= e.written + e.gaps) return 0;
      step = t - e.next;
      if (e.started) return step == 0;
      return step <= coarse_t'(T0_SLACK) || -step <= coarse_t'(T0_SLACK);
    endfunction

    // The tag is the next of the oldest episode that is still open, or the
    // first of a later one. A tag dropped at a full FIFO in plain mode leaves
    // a gap.
    function void place_tag(coarse_t t);
      coarse_t step;
      int      fit;
      fit = -1;
      foreach (episodes[i]) begin
        if (tag_fits(episodes[i], t)) begin
          fit = i;
          break;
        end
        if (!episodes[i].closed) break;
      end
      if (fit >= 0) begin
        repeat (fit) begin
          close_episode(episodes[0]);
          void'(episodes.pop_front());
        end
        episodes[0].started = 1;
        episodes[0].next    = t + episodes[0].interval;
        episodes[0].written++;
        return;
      end

      // A gap can follow in the oldest started episode that is still open, or
      // in a closed one ahead of it, as for a tag that fits.
      // The first tags of an episode can be the ones dropped, and its first
      // deadline is known within T0_SLACK.
      foreach (episodes[i]) begin
        if (!episodes[i].started && !coarse_lt(t, episodes[i].next)) begin
          for (int slack = -T0_SLACK; slack <= T0_SLACK; slack++) begin
            step = t - episodes[i].next - coarse_t'(slack);
            if (step != 0 && step % episodes[i].interval == 0 && step / episodes[i].interval < 64
                && !episodes[i].started) begin
              episodes[i].started = 1;
              episodes[i].next    = episodes[i].next + coarse_t'(slack);
            end
          end
        end
        if (episodes[i].started) begin
          step = t - episodes[i].next;
          if (!coarse_lt(t, episodes[i].next) && step % episodes[i].interval == 0
              && step / episodes[i].interval < 64) begin
            if (current.compress) fail($sformatf("time tag %h follows a gap in compressed mode", t));
            repeat (i) begin
              close_episode(episodes[0]);
              void'(episodes.pop_front());
            end
            episodes[0].gaps += int'(step / episodes[0].interval);
            tag_gaps         += longint'(step / episodes[0].interval);
            episodes[0].next  = t + episodes[0].interval;
            episodes[0].written++;
            return;
          end
        end
        if (!episodes[i].closed) break;
      end
      fail($sformatf("time tag %h out of the expected sequence", t));

      // the sequence goes on from this tag
      if (episodes.size() > 0) begin
        tag_episode e;
        e = episodes[$];
        e.started = 1;
        e.next    = t + e.interval;
        e.written = e.due;
        while (episodes.size() > 1) void'(episodes.pop_front());
      end
    endfunction

    // Every tag that fell due is written, dropped and counted, or is the one
    // held tag discarded when TAG_EN cleared.
    function void close_episode(tag_episode e);
      int lost;
      lost = e.due - e.written - e.dropped;
      if (lost < 0)
        fail($sformatf("%0d time tags written and %0d dropped of %0d counted due (T0 %h)", e.written,
                       e.dropped, e.due, e.t0));
      else if (lost > 1) fail($sformatf("%0d time tags lost at a TAG_EN clear (T0 %h)", lost, e.t0));
      tag_discards += lost;
    endfunction

    function bit has_start(int index);
      foreach (rise_starts[i]) if (rise_starts[i] == index) return 1;
      return 0;
    endfunction

    // A format word covers one or more rises in a row that are not yet
    // covered, and carries the settings of the last of them. Every grouping
    // that fits the words so far is kept.
    function bit cover_rises(logic [LM_W-1:0] word);
      int next[$];
      int fewest;
      fewest = -1;
      foreach (rise_starts[i]) begin
        for (int k = rise_starts[i]; k < rises.size(); k++) begin
          if (format_word(rises[k]) != word) continue;
          if (!has_next(next, k + 1)) next.push_back(k + 1);
          if (fewest < 0 || k - rise_starts[i] < fewest) fewest = k - rise_starts[i];
          current = rises[k];
        end
      end
      if (next.size() == 0) begin
        if (rise_starts.size() > 0 && rise_starts[0] < rises.size())
          fail($sformatf("format word %h fits no RUN rise from rise %0d on, the next expected %h for %s",
                         word, rise_starts[0], format_word(rises[rise_starts[0]]),
                         settings_text(rises[rise_starts[0]])));
        else fail($sformatf("format word %h with no RUN rise", word));
        return 0;
      end
      if (fewest > 0) shared_formats++;
      rise_starts = next;
      return 1;
    endfunction

    function bit has_next(const ref int list[$], input int index);
      foreach (list[i]) if (list[i] == index) return 1;
      return 0;
    endfunction

    function void format_tag(logic [LM_W-1:0] word);
      flushed_before("format word", word);
      settle_padded("format");
      if (!cover_rises(word)) return;
      formats_seen++;
      format_log.push_back(word);
      records_since_format = 0;
      total_formats++;
      if (word[FMT_WALK_BIT]) walk_formats++;
      note($sformatf("format word: %s", settings_text(current)));
    endfunction

    // Past a deadline a drop tag is not written while a live word is staged.
    // The live words written ahead of it have left live_q, so the staged
    // ones are those still queued that were taken before its write.
    function void drop_tag(logic [LM_W-1:0] word, longint written);
      int staged;
      if (written >= 0 && expired_at.exists(written)) begin
        staged = 0;
        foreach (live_q[i]) if (live_q[i].staged < written) staged++;
        if (staged > 0)
          fail($sformatf("drop tag written at %0d past a deadline with %0d live words staged",
                         written, staged));
        else drop_tags_at_deadline++;
      end
      if (word[61:32] != {TAG_DROP, 26'd0}) fail($sformatf("drop tag %h has stray bits", word));
      drop_tag_sum += longint'(word[31:0]);
      total_drop_tags++;
      last_drop_tag_out = last.sample;
      if (drop_tag_sum > drops_total())
        fail($sformatf("drop tags carry %0d, drops counted %0d", drop_tag_sum, drops_total()));
    endfunction

    function void live_word(logic [LM_W-1:0] word, int fill);
      live_t expected;
      if (live_q.size() == 0) begin
        fail($sformatf("live word %h with none staged", word));
        return;
      end
      expected = live_q.pop_front();
      if (word != expected.word) fail($sformatf("live word %h, expected %h", word, expected.word));
      if (fill >= LIVE_ROOM)
        fail($sformatf("live word %h written with %0d words in the output FIFO", word, fill));
      if (fill == LIVE_ROOM - 1) live_at_edge++;
      live_out++;
    endfunction

    function void take_word(logic [LM_W-1:0] word, longint sample);
      int     fill;
      longint written;
      fill    = -1;
      written = -1;
      if (write_fill.size() == 0) fail($sformatf("word %h out before LM_WORDS counted it", word));
      else begin
        fill    = write_fill.pop_front();
        written = write_clock.pop_front();
      end
      words_out++;
      note($sformatf("word %h", word));
      case (word[63:62])
        LM_PROMPT:   packed_word(word, sample);
        LM_DELAYED:  plain_coincidence(word);
        LM_TAG:
          case (word[61:58])
            TAG_TIME:   time_tag(word);
            TAG_DROP:   drop_tag(word, written);
            TAG_GATE:   if (gating) gate_tag(word);
                        else fail($sformatf("gating tag %h with no gating edge", word));
            TAG_FORMAT: format_tag(word);
            TAG_FRAME, TAG_DEAD, TAG_PAIR: live_word(word, fill);
            default:    fail($sformatf("unexpected tag %h", word));
          endcase
        default: fail($sformatf("unexpected snapshot word %h", word));
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Each clock
    // -------------------------------------------------------------------------
    function void observe(observed_t o);
      if (have_last && last.rst_n && last.valid && !last.ready && o.rst_n
          && (!o.valid || o.word != last.word))
        fail($sformatf("word %h changed before it moved", last.word));
      last      = o;
      have_last = 1;
      if (!o.rst_n) begin
        if (tags != null) tags.clear();
        if (!in_reset) end_epoch_at_reset();
        in_reset = 1;
        if (o.valid) fail("m_lm_tvalid high in reset");
        if (run_level) clear_from = o.sample;
        run_level = 0;
        return;
      end
      in_reset = 0;
      if (tags != null) begin
        tags.step(o);
        if (tags.error != "") fail(tags.error);
        tags.error = "";
        if (o.time_load) time_loaded();
      end
      if (o.unknown) fail("unknown value on an output");
      if (!o.ready) last_not_ready = o.sample;
      take_inputs(o);
      count_writes(o);
      take_live(o);
      foreach (o.inc[i]) inc_total[i] += o.inc[i];
      repeat (o.inc[I_RECORDS]) entries.push_back(o.sample);
      total_prompt_drops  += o.inc[I_PROMPT];
      total_delayed_drops += o.inc[I_DELAYED];
      if (o.valid && o.ready) begin
        pops_total++;
        take_word(o.word, o.sample);
      end
    endfunction

    // LM_WORDS rises in the clock after a write. The fill at that write is
    // the words written before it less the pops up to the clock before it.
    function void count_writes(observed_t o);
      longint pops_earlier;
      pops_earlier = pops_before;
      pops_before  = pops_total;
      if (o.inc[I_WORDS] > 0) begin
        int fill;
        fill = int'(writes_total - pops_earlier);
        if (fill < 0 || fill >= OUT_DEPTH)
          fail($sformatf("word written with the output FIFO at %0d words", fill));
        write_fill.push_back(fill);
        write_clock.push_back(o.sample - 1);
      end
      writes_total += o.inc[I_WORDS];
    endfunction

    function void take_live(observed_t o);
      if (o.live_valid && o.live_ready) live_q.push_back('{word: o.live_word, staged: o.sample});
      if (o.live_valid && o.live_expired && !o.live_ready) begin
        live_drops++;
        live_dropped++;
      end
      if (o.live_expired) expired_at[o.sample] = 1;
      if (o.live_valid && !o.live_expired && !o.live_ready) live_full_waits++;
    endfunction

    function bit busy();
      return prompt_q.size() + delayed_q.size() > 0;
    endfunction

    // -------------------------------------------------------------------------
    // End of test, with the stream drained
    // -------------------------------------------------------------------------
    function void expect_equal(longint seen, longint counted, string what);
      if (seen != counted) fail($sformatf("%s: %0d seen, %0d counted", what, seen, counted));
    endfunction

    function void finish();
      settle_padded("end");
      if (carry.size() > 0 && !break_allowed) fail($sformatf("%0d record bits left at the end", carry.size()));
      expect_equal(words_out, inc_total[I_WORDS], "words out against LM_WORDS");
      expect_equal(packed_out, inc_total[I_PACKED], "packed words against LM_PACKED_WORDS");
      expect_equal(records_out, inc_total[I_RECORDS], "records against LM_COUNT_RECORDS");
      expect_equal(prompt_missing + prompt_q.size(), inc_total[I_PROMPT], "prompt pairs missing against LM_DROP_PROMPT");
      expect_equal(delayed_missing + delayed_q.size(), inc_total[I_DELAYED], "delayed pairs missing against LM_DROP_DELAYED");
      expect_equal(drop_tag_sum, drops_total(), "drop tag sum against the drop counts");
      if (!has_start(rises.size()))
        fail($sformatf("the last of %0d RUN rises is followed by no format word with its settings",
                       rises.size()));
      if (tags != null) begin
        if (tags.written_times.size() > 0)
          fail($sformatf("%0d time tags written but never out, the first %h",
                         tags.written_times.size(), tags.written_times[0]));
        if (tags.due_clocks.size() > 0)
          fail($sformatf("%0d time tags fell due but TIME_TAGS missed them", tags.due_clocks.size()));
        expect_equal(time_tags_out + tags.discarded + (tags.held ? 1 : 0), tags.due_total,
                     "time tags out, discarded and held against those due");
      end else foreach (episodes[i]) close_episode(episodes[i]);
      if (tag_gaps > inc_total[I_TAG])
        fail($sformatf("%0d time tags missing between others, LM_DROP_TAG %0d", tag_gaps, inc_total[I_TAG]));
      expect_equal(inc_total[I_SNAPSHOTS] + inc_total[I_SNAPSHOT], 0, "snapshot counts");
      if (gating)
        expect_equal(gate_written + inc_total[I_TAG], inc_total[I_GATE_TAGS],
                     "gating tags written and dropped against GATE_TAGS");
      else expect_equal(inc_total[I_GATE_TAGS], 0, "GATE_TAGS with no gating edge");
      expect_equal(live_dropped, inc_total[I_LIVE], "expired live words dropped against LM_DROP_LIVE");
      if (live_q.size() > 0) fail($sformatf("%0d staged live words never written", live_q.size()));
    endfunction

    function void report();
      $display("pairs sent: %0d prompt, %0d delayed; dropped %0d prompt, %0d delayed",
               prompt_sent, delayed_sent, total_prompt_drops, total_delayed_drops);
      $display("out: %0d records in %0d packed words, %0d plain words, %0d format words, %0d time tags (%0d in packed runs), %0d drop tags",
               total_records, total_packed, total_plain, total_formats, total_time_tags,
               tags_in_packed, total_drop_tags);
      $display("padded words by flush: %0d tag, %0d rise, %0d timeout, %0d drain; %0d timeouts bounded, latest %0d clocks past LM_FLUSH",
               padded_tag, padded_rise, padded_timeout, padded_drain, timeouts_checked,
               longest_timeout);
      $display("codes: TOF %0d short %0d long, energy %0d short %0d long; %0d records over three words",
               short_tof, long_tof, short_energy, long_energy, three_word_records);
      $display("RUN rises %0d (%0d with pairs pending, %0d clamped, %0d shifted, %0d energy drop, %0d layer), resets %0d, breaks %0d",
               rises_total, rises_pending, clamped_rises, shifted_rises, drop_rises, layer_rises,
               resets, breaks);
      $display("format words shared by several RUN rises: %0d, records after the last format word: %0d",
               shared_formats, records_since_format);
      $display("live words: %0d written (%0d at a fill of %0d), %0d dropped, %0d sweep stalls; %0d drop tags past a deadline",
               live_out, live_at_edge, LIVE_ROOM - 1, live_drops, live_full_waits,
               drop_tags_at_deadline);
      $display("gating tags: %0d written, %0d edges dropped", total_gate_tags, gate_drops);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Self-check of the coder and the stream reader
  // ---------------------------------------------------------------------------
  // Random records are coded, packed into words with random flushes and read
  // back by a second reference, before the testbench trusts either.
  function automatic int self_check(int records);
    lm_reference     probe;
    settings_t       s;
    bits_t           payload;
    int              errors;
    logic [LM_W-1:0] word;
    bit              start;

    probe = new();
    probe.max_errors = 5;
    s = settings_of(cfg_t'('0));
    s.compress  = 1;
    s.doi       = 1'($urandom);
    s.sector    = int'($urandom_range(15));
    s.tof_shift = int'($urandom_range(7));
    s.tof_short = int'($urandom_range(15, 4));
    s.e_drop    = $urandom_range(3) == 0;
    s.e_short   = int'($urandom_range(7, 1));
    s.e_base    = int'($urandom_range(255));
    s.flush     = 1000;
    probe.current = s;
    start = 1;
    for (int n = 0; n < records; n++) begin
      pair_t                pair;
      sent_t                p;
      bits_t                code;
      record_t              r;
      logic [CRYSTAL_W-1:0] l;
      logic [CRYSTAL_W-1:0] remote;
      l      = {SECTOR_W'(s.sector), LOCAL_XTAL_W'($urandom)};
      remote = {SECTOR_W'(s.sector + int'($urandom_range(15, $urandom_range(1) ? 0 : 1))),
                LOCAL_XTAL_W'($urandom)};
      pair           = pair_t'('0);
      pair.crystal_a = l <= remote ? l : remote;
      pair.crystal_b = l <= remote ? remote : l;
      pair.tof       = $urandom_range(1) ? TOF_W'($urandom) : TOF_W'(int'($urandom_range(40)) - 20);
      pair.energy_a  = ENERGY_W'($urandom_range(1) ? $urandom : $urandom_range(3000));
      pair.energy_b  = ENERGY_W'($urandom);
      pair.layer_a   = 1'($urandom);
      pair.layer_b   = 1'($urandom);
      p    = make_sent(pair, 1'($urandom), n, n, int'($urandom_range(9)));
      code = encode(p, s);
      if (code.size() > PACK_RECORD_MAX || record_length(code, 0, s) != code.size()) begin
        $display("ERROR self-check: record of %0d bits, read as %0d", code.size(),
                 record_length(code, 0, s));
        errors++;
      end
      r = decode(code, 0, s);
      if (!record_matches(r, p, s)) begin
        $display("ERROR self-check: %s read as %s", pair_text(p), record_text(r));
        errors++;
      end
      probe.entries.push_back(n);
      if (p.delayed) probe.delayed_q.push_back(p);
      else probe.prompt_q.push_back(p);
      foreach (code[k]) payload.push_back(code[k]);

      // full words, then now and then a flush
      while (payload.size() >= PACK_PAYLOAD_W || (payload.size() > 0 && $urandom_range(9) == 0)) begin
        word      = '0;
        word[PACK_START_BIT] = start;
        for (int i = 0; i < PACK_PAYLOAD_W && payload.size() > 0; i++)
          word[PACK_PAYLOAD_W-1-i] = payload.pop_front();
        start = payload.size() == 0;
        probe.last.sample = n;
        probe.packed_word(word, n);
      end
    end
    if (payload.size() > 0) begin
      word = '0;
      word[PACK_START_BIT] = start;
      for (int i = 0; payload.size() > 0; i++) word[PACK_PAYLOAD_W-1-i] = payload.pop_front();
      probe.packed_word(word, records);
    end
    if (probe.records_out != records || probe.errors > 0) begin
      $display("ERROR self-check: %0d of %0d records read back, %0d errors (%s)",
               probe.records_out, records, probe.errors, settings_text(s));
      errors++;
    end
    return errors;
  endfunction

endpackage
