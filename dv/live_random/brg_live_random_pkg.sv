// =============================================================================
// brg_live_random_pkg.sv : live-time reference model and checks
// =============================================================================

package brg_live_random_pkg;
  import brg_pkg::*;

  localparam int     CLEAR_CLOCKS  = LT_WORDS;
  localparam int     COUNT_MAX     = (1 << LT_COUNT_W) - 1;
  localparam int     START_MARGIN  = 16;
  localparam int     OPEN_SLACK    = 4;
  localparam int     IDLE_SLACK    = 4;
  localparam int     COUNT_LAG     = 8;
  localparam int     START_LIMIT   = 64;
  // A drained frame is swept at once, after the crystal FIFO (four entries,
  // two clocks each) and a few clocks of pipeline.
  localparam int     DRAIN_LIMIT   = 12;
  // between two pair words a sweep may read the rest of one dirty group and
  // most of the next
  localparam int     STALL_LIMIT   = 200;
  localparam int     NUM_COUNTS    = 3;
  localparam int     C_FRAMES      = 0;
  localparam int     C_SATURATED   = 1;
  localparam int     C_DROP        = 2;
  localparam string  COUNT_NAME[NUM_COUNTS] = '{"LT_FRAMES", "LT_SATURATED", "LT_DROP"};

  typedef enum int {MEAS_NONE, MEAS_WAITING, MEAS_OPEN} meas_e;
  typedef enum int {
    WORD_HEADER,
    WORD_DEAD,
    WORD_PAIR,
    WORD_ESTIMATE,
    WORD_RS_TRAILER,
    WORD_TRAILER
  } word_kind_e;

  // one clock as seen at the ports
  typedef struct {
    longint                                   sample;
    bit                                       rst_n;
    coarse_t                                  now;
    bit                                       run;
    bit                                       lt_enable;
    logic [LT_LOG2_W-1:0]                     lt_log2;
    bit                                       rs_enable;
    logic [WINDOW_W-1:0]                      window;
    logic [NUM_SECTORS-1:0]                   fan;
    logic [SECTOR_W-1:0]                      sector_id;
    bit                                       stream_idle;
    bit                                       beat_valid;
    mbeat_t                                   beat;
    bit                                       dead_valid;
    coarse_t                                  dead_coarse;
    logic [NUM_BLOCKS-1:0][DEAD_AMOUNT_W-1:0] dead_amount;
    bit                                       ready;
    bit                                       valid;
    logic [LM_W-1:0]                          word;
    bit                                       expired;
    int                                       count[NUM_COUNTS];
    bit                                       idle;
    bit                                       unknown;
  } observed_t;

  // ---------------------------------------------------------------------------
  // Frame arithmetic
  // ---------------------------------------------------------------------------
  function automatic int clamp_log2(logic [LT_LOG2_W-1:0] value);
    if (value < LT_LOG2_MIN) return LT_LOG2_MIN;
    if (value > LT_LOG2_MAX) return LT_LOG2_MAX;
    return int'(value);
  endfunction

  function automatic coarse_t frame_length(int log2);
    return coarse_t'(1) << log2;
  endfunction

  function automatic coarse_t frame_of(coarse_t t, int log2);
    return t & ~(frame_length(log2) - 1);
  endfunction

  function automatic bit parity_of(coarse_t t, int log2);
    return t[log2];
  endfunction

  // now at or past t, modular
  function automatic bit reached(coarse_t now, coarse_t t);
    return !coarse_lt(now, t);
  endfunction

  function automatic logic [LM_W-1:0] tag_word(logic [3:0] subtype, coarse_t start, int log2);
    logic [LM_W-1:0] word;
    word                = '0;
    word[63:62]         = LM_TAG;
    word[61:58]         = subtype;
    word[57:56]         = start[log2 +: 2];
    return word;
  endfunction

  function automatic string word_text(logic [LM_W-1:0] word);
    if (word[63:62] != LM_TAG) return $sformatf("%h (not a tag)", word);
    case (word[61:58])
      TAG_FRAME:
        if (!word[55]) return $sformatf("%h header: frame %0d, open %b, stop %b, log2 %0d, window %0d, start %h",
                                        word, word[57:56], word[54], word[53], word[52:48],
                                        word[47:44] + 1, word[43:0]);
        else return $sformatf("%h trailer: frame %0d, saturated %b, lost %0d, written %0d, span %0d",
                              word, word[57:56], word[54], word[53:43], word[42:32], word[30:0]);
      TAG_DEAD: return $sformatf("%h dead: frame %0d, block %0d, dead %0d", word, word[57:56],
                                 word[34:32], word[28:0]);
      TAG_PAIR: return $sformatf("%h pair: frame %0d, index %0d, odd %0d, even %0d", word,
                                 word[57:56], word[47:38], word[37:19], word[18:0]);
      TAG_RANDOMS:
        if (!word[55]) return $sformatf("%h estimate: frame %0d, saturated %b, b %0d, j %0d, k %0d, e %0d, m %h",
                                        word, word[57:56], word[54], word[53:51], word[50:48],
                                        word[47:45], $signed(word[39:32]), word[31:0]);
        else return $sformatf("%h randoms trailer: frame %0d, saturated %b, lost %0d, written %0d",
                              word, word[57:56], word[54], word[53:43], word[42:32]);
      default: return $sformatf("%h (tag subtype %0d)", word, word[61:58]);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Randoms estimate
  // ---------------------------------------------------------------------------
  // R = 2 * W * N * M / 2^log2 as a truncated 32-bit mantissa with bit 31 set
  // and an exponent, R = m * 2^e
  function automatic void estimate(int window, longint n_count, longint m_count, int log2,
                                   output logic [RS_MANT_W-1:0] mantissa,
                                   output logic [RS_EXP_W-1:0] exponent);
    logic [63:0] product;
    int          top;
    product = 64'(2 * window) * 64'(n_count) * 64'(m_count);
    top     = 0;
    for (int i = 0; i < 64; i++) if (product[i]) top = i;
    if (top >= RS_MANT_W - 1) mantissa = RS_MANT_W'(product >> (top - (RS_MANT_W - 1)));
    else mantissa = RS_MANT_W'(product << (RS_MANT_W - 1 - top));
    exponent = RS_EXP_W'(top - (RS_MANT_W - 1) - log2);
  endfunction

  // ---------------------------------------------------------------------------
  // A frame that has ended, and its sweep
  // ---------------------------------------------------------------------------
  class frame_record;
    coarse_t          start;
    int               log2;
    bit               opened;
    bit               stop;
    longint           ended;
    int               pair_index[$];
    int               even[$];
    int               odd[$];
    int               saturated;
    bit               started;
    longint           started_at;
    longint           dead[NUM_BLOCKS];
    longint           span;
    longint           span_low;
    longint           span_high;
    logic [LM_W-1:0]  words[$];
    word_kind_e       kinds[$];
    int               next;
    int               taken_pairs;
    int               lost_pairs;
    int               dropped_words;
    bit               late_told;
    bit               drained;
    bit               presented;

    // randoms
    bit               randoms;
    int               window;
    longint           rs_max;
    longint           local_count[NUM_BLOCKS];
    longint           import_count[NUM_IMPORTS][NUM_BLOCKS];
    int               estimates;
    int               estimates_saturated;
    bit               rs_saturated;
    int               taken_estimates;
    int               lost_estimates;

    function coarse_t finish_time();
      return start + frame_length(log2);
    endfunction

    function coarse_t deadline();
      return start + 2 * frame_length(log2) - LT_DEADLINE_MARGIN;
    endfunction

    function string name();
      return $sformatf("frame %h (log2 %0d)", start, log2);
    endfunction

    function void build();
      logic [LM_W-1:0] word;
      word                   = tag_word(TAG_FRAME, start, log2);
      word[LT_OPEN_BIT]      = opened;
      word[LT_STOP_BIT]      = stop;
      word[52:48]            = 5'(log2);
      word[47:44]            = 4'(window - 1);
      word[43:0]             = start;
      words.push_back(word);
      kinds.push_back(WORD_HEADER);
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        word        = tag_word(TAG_DEAD, start, log2);
        word[34:32] = 3'(b);
        word[28:0]  = 29'(dead[b]);
        words.push_back(word);
        kinds.push_back(WORD_DEAD);
      end
      foreach (pair_index[p]) begin
        word        = tag_word(TAG_PAIR, start, log2);
        word[47:38] = 10'(pair_index[p]);
        word[37:19] = 19'(odd[p]);
        word[18:0]  = 19'(even[p]);
        words.push_back(word);
        kinds.push_back(WORD_PAIR);
      end
      if (randoms) build_randoms();
      word                   = tag_word(TAG_FRAME, start, log2);
      word[LT_TRAILER_BIT]   = 1'b1;
      word[LT_SATURATED_BIT] = saturated > 0;
      words.push_back(word);
      kinds.push_back(WORD_TRAILER);
    endfunction

    // estimates in b, j, k order, then the randoms trailer
    function void build_randoms();
      logic [LM_W-1:0] word;
      foreach (local_count[b]) rs_saturated |= local_count[b] == rs_max;
      foreach (import_count[j, k]) rs_saturated |= import_count[j][k] == rs_max;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        for (int j = 0; j < NUM_IMPORTS; j++) begin
          for (int k = 0; k < NUM_BLOCKS; k++) begin
            logic [RS_MANT_W-1:0] mantissa;
            logic [RS_EXP_W-1:0]  exponent;
            if (local_count[b] == 0 || import_count[j][k] == 0) continue;
            estimate(window, local_count[b], import_count[j][k], log2, mantissa, exponent);
            word                                      = tag_word(TAG_RANDOMS, start, log2);
            word[RS_SATURATED_BIT]                    = local_count[b] == rs_max
                                                        || import_count[j][k] == rs_max;
            word[RS_BLOCK_LSB +: BLOCK_W]             = BLOCK_W'(b);
            word[RS_IMPORT_LSB +: IMPORT_W]           = IMPORT_W'(j);
            word[RS_REMOTE_LSB +: BLOCK_W]            = BLOCK_W'(k);
            word[RS_EXP_LSB +: RS_EXP_W]              = exponent;
            word[RS_MANT_W-1:0]                       = mantissa;
            words.push_back(word);
            kinds.push_back(WORD_ESTIMATE);
            estimates++;
            estimates_saturated += word[RS_SATURATED_BIT];
          end
        end
      end
      word                   = tag_word(TAG_RANDOMS, start, log2);
      word[RS_END_BIT]       = 1'b1;
      word[RS_SATURATED_BIT] = rs_saturated;
      words.push_back(word);
      kinds.push_back(WORD_RS_TRAILER);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  class live_reference;
    int           errors;
    int           max_errors = 30;
    string        first_error;

    // measurement
    meas_e        meas;
    int           log2;
    coarse_t      open_now;
    bit           frame_open;
    coarse_t      frame_start;
    bit           frame_opened;
    bit           run_seen;
    coarse_t      last_run_now;
    bit           run_prev;
    int           rise_log2;
    coarse_t      last_end;
    bit           drained;
    bit           wait_cancelled;
    longint       settle_until;

    // randoms of the measurement, taken with LT_LOG2
    bit           randoms;
    int           window;
    bit           rise_randoms;
    int           rise_window;
    longint       rs_max = (longint'(1) << RS_COUNT_W) - 1;
    bit           cfg_randoms;
    int           cfg_window;

    // storage by parity
    int           counts[2][LT_WORDS];
    longint       dead[2][NUM_BLOCKS];
    longint       span[2];
    longint       span_low[2];
    longint       span_high[2];
    longint       local_count[2][NUM_BLOCKS];
    longint       import_count[2][NUM_IMPORTS][NUM_BLOCKS];

    // sweeps in the order their frames ended
    frame_record  sweeps[$];
    longint       last_trailer_at;
    longint       gap;
    int           gap_locals;
    bit           gap_told;
    bit           stalled;

    // reset and clearing pass
    bit           in_reset;
    bit           reset_seen;
    longint       clear_until;
    longint       released_at;

    // counters
    longint       expect_low[NUM_COUNTS];
    longint       expect_high[NUM_COUNTS];
    longint       counted[NUM_COUNTS];
    longint       low_clock[NUM_COUNTS][$];
    longint       low_value[NUM_COUNTS][$];
    longint       required[NUM_COUNTS];

    // idle
    bit           busy_prev;
    longint       busy_changed;
    bit           idle_told;

    coarse_t      now;
    longint       sample;
    bit           verbose;
    longint       trace_from = -1;
    longint       trace_to   = -1;

    // cases reached
    int           rises, falls, opens, exact_opens, deferred_opens, waits, continuations;
    int           reopens, cancelled, closes, frames_beat, frames_stop, frames_unopened;
    int           swept, pair_words, words_taken, words_dropped, pairs_lost, saturated_counts;
    int           locals, counted_singles, dropped_singles, lt_off_singles;
    int           dead_added, dead_before_open, dead_straddled, resets, resets_mid_sweep;
    int           resets_mid_frame, expired_words, waited_words, wraps;
    int           max_pairs, exact_ends, near_ends, closed_ahead;
    int           early_reopens, fall_clock_singles;
    int           second_records, drain_sweep_rises, early_closes;
    longint       stop_latency, ahead_latency;
    int           rs_measurements, rs_frames, rs_only_rises, estimate_words, estimates_lost;
    int           estimates_taken, max_estimates, saturated_estimates, saturated_rs_trailers;
    int           lost_rs_trailers, unpartnered_saturations, window_kept, randoms_kept;
    int           imports, imports_counted, imports_unowned, imports_rejected, imports_uncounted;
    int           partial_frames, resets_counting, locals_by_block, windows_used[int], log2s_used[int];
    longint       max_import_count;
    longint       beat_end_at = -10;
    int           tight_closes;
    int           dead_at_open;
    int           import_ends;
    int           import_only_saturations;
    bit           stopped_valid;
    coarse_t      stopped_start;
    int           stopped_log2;

    function new();
      in_reset    = 1;
      reset_seen  = 0;
      clear_until = 0;
      reset_state();
    endfunction

    function void fail(string text);
      errors++;
      if (errors == 1) first_error = $sformatf("clock %0d: %s", sample, text);
      if (errors <= max_errors) $display("ERROR clock %0d (now %h): %s", sample, now, text);
      if (errors == max_errors) $display("further errors are counted only");
    endfunction

    function void reset_state();
      meas            = MEAS_NONE;
      frame_open      = 0;
      run_seen        = 0;
      run_prev        = 0;
      wait_cancelled  = 0;
      stopped_valid   = 0;
      settle_until    = -1;
      foreach (counts[p, w]) counts[p][w] = 0;
      foreach (dead[p, b]) dead[p][b] = 0;
      span            = '{0, 0};
      span_low        = '{0, 0};
      span_high       = '{0, 0};
      foreach (local_count[p, b]) local_count[p][b] = 0;
      foreach (import_count[p, j, k]) import_count[p][j][k] = 0;
      sweeps.delete();
      last_trailer_at = -1;
      gap             = 0;
      stalled         = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Queries of the driver
    // -------------------------------------------------------------------------
    function bit busy();
      return sample < clear_until || in_reset || meas != MEAS_NONE || sweeps.size() > 0;
    endfunction

    // the unit holds no work in clock s as far as the model can tell
    function bit free_at(longint s);
      return !in_reset && s >= clear_until && sweeps.size() == 0 && s > last_trailer_at
             && meas != MEAS_OPEN;
    endfunction

    // free for longer than the few clocks an implementation may take to settle
    function bit surely_free(longint s);
      return free_at(s) && s > last_trailer_at + OPEN_SLACK + 1 && s >= clear_until + OPEN_SLACK;
    endfunction

    // A measurement that waited opens in a clock the specification ties to
    // the end of a sweep or of the clearing pass, which is internal. The
    // driver keeps local singles and dead amounts out of those clocks.
    function bit opening_unsure(longint s);
      return (meas == MEAS_WAITING && free_at(s)) || s <= settle_until;
    endfunction

    function bit dead_unsure(longint s);
      return opening_unsure(s) || s <= settle_until + 10;
    endfunction

    function int remaining_words();
      if (sweeps.size() == 0 || !sweeps[0].started) return -1;
      return sweeps[0].words.size() - sweeps[0].next;
    endfunction

    // -------------------------------------------------------------------------
    // Measurement and frames
    // -------------------------------------------------------------------------
    function void note(string text);
      if (verbose) $display("clock %0d now %h: %s", sample, now, text);
    endfunction

    function void open_frame(coarse_t start, bit by_rise);
      note($sformatf("frame %h opens%s", start, by_rise ? " at a RUN rise" : ""));
      frame_open   = 1;
      frame_start  = start;
      frame_opened = by_rise;
    endfunction

    // LT_LOG2 is taken at the RUN rise, also when the opening waits
    function void open_measurement(observed_t seen, bit unsure);
      meas     = MEAS_OPEN;
      log2     = rise_log2;
      randoms  = rise_randoms;
      window   = rise_window;
      open_now = seen.now;
      if (randoms) rs_measurements++;
      windows_used[window] = 1;
      log2s_used[log2]     = 1;
      run_seen = 0;
      opens++;
      open_frame(frame_of(seen.now, log2), 1);
      if (stopped_valid && stopped_log2 == log2 && frame_start == stopped_start) second_records++;
      if (unsure) begin
        // the span of the first frame may start up to OPEN_SLACK clocks later
        deferred_opens++;
        settle_until = seen.sample + OPEN_SLACK;
        span_low[parity_of(seen.now, log2)]  -= OPEN_SLACK;
        span_high[parity_of(seen.now, log2)] += 1;
      end else exact_opens++;
    endfunction

    function void end_frame(bit stop);
      frame_record record;
      bit          parity;
      record        = new();
      record.start  = frame_start;
      record.log2   = log2;
      record.opened = frame_opened;
      record.stop   = stop;
      record.ended  = sample;
      record.drained   = drained;
      last_end      = frame_start + frame_length(log2);
      parity        = parity_of(frame_start, log2);
      record.randoms = randoms;
      record.window  = window;
      record.rs_max  = rs_max;
      foreach (local_count[, b]) begin
        record.local_count[b]     = local_count[parity][b];
        local_count[parity][b]    = 0;
      end
      foreach (import_count[, j, k]) begin
        record.import_count[j][k]  = import_count[parity][j][k];
        import_count[parity][j][k] = 0;
      end
      note($sformatf("frame %h ends%s", frame_start, stop ? " at the drain" : ""));
      for (int pair = 0; pair < LT_WORDS / 2; pair++) begin
        int even = counts[parity][2 * pair];
        int odd  = counts[parity][2 * pair + 1];
        if (even != 0 || odd != 0) begin
          record.pair_index.push_back(pair);
          record.even.push_back(even);
          record.odd.push_back(odd);
          record.saturated += (even == COUNT_MAX) + (odd == COUNT_MAX);
        end
        counts[parity][2 * pair]     = 0;
        counts[parity][2 * pair + 1] = 0;
      end
      if (record.pair_index.size() > max_pairs) max_pairs = record.pair_index.size();
      sweeps.push_back(record);
      frame_open    = 0;
      stopped_valid = stop;
      stopped_start = frame_start;
      stopped_log2  = log2;
      if (stop) frames_stop++;
      else frames_beat++;
    endfunction

    function void run_rise(observed_t seen);
      rises++;
      note($sformatf("RUN rises, measurement %s, LT_EN %b", meas.name(), seen.lt_enable));
      if (meas != MEAS_OPEN) begin
        rise_log2    = clamp_log2(seen.lt_log2);
        rise_randoms = seen.rs_enable;
        rise_window  = int'(seen.window);
        if (meas == MEAS_NONE && seen.rs_enable && !seen.lt_enable) rs_only_rises++;
      end
      if (meas == MEAS_NONE && sweeps.size() > 0 && sweeps[sweeps.size() - 1].drained) drain_sweep_rises++;
      if (meas == MEAS_OPEN) begin
        continuations++;
        if (!frame_open) begin
          reopens++;
          if (coarse_lt(frame_of(seen.now, log2), last_end)) begin
            early_reopens++;
            open_frame(last_end, 1);
          end else open_frame(frame_of(seen.now, log2), 1);
        end
      end else if (seen.lt_enable) begin
        if (surely_free(seen.sample)) open_measurement(seen, 0);
        else if (free_at(seen.sample)) open_measurement(seen, 1);
        else begin
          meas = MEAS_WAITING;
          waits++;
        end
      end
    endfunction

    function void drop_single();
      expect_low[C_DROP]++;
      expect_high[C_DROP]++;
      dropped_singles++;
    endfunction

    function void beat(observed_t seen);
      mbeat_t  b;
      coarse_t next;
      int      index;
      bit      parity;
      b = seen.beat;
      if (meas == MEAS_OPEN && frame_open) begin
        next = frame_start + frame_length(log2);
        if (b.single.ts == coarse_to_time(next)) exact_ends++;
        if (b.single.ts == coarse_to_time(next) - 1) near_ends++;
        if (time_le(coarse_to_time(next), b.single.ts)) begin
          end_frame(0);
          beat_end_at = sample;
          if (!b.wm && b.origin != 0) import_ends++;
          if (seen.run || (run_seen && reached(last_run_now, next))) open_frame(next, 0);
          else frames_unopened++;
        end
      end
      if (b.wm) return;
      if (b.origin != 0) begin
        import_single(seen);
        return;
      end
      locals++;
      index = int'(b.single.crystal[10:0]);
      if (meas == MEAS_OPEN && frame_open) begin
        parity = parity_of(frame_start, log2);
        if (counts[parity][index] < COUNT_MAX) counts[parity][index]++;
        counted_singles++;
        if (randoms) begin
          int block = int'(b.single.crystal[10:8]);
          if (local_count[parity][block] < rs_max) local_count[parity][block]++;
          locals_by_block++;
        end
      end else if (meas != MEAS_NONE) drop_single();
      else if (wait_cancelled) fall_clock_singles++;
      else lt_off_singles++;
    endfunction

    function bit counting();
      foreach (local_count[p, b]) if (local_count[p][b] != 0) return 1;
      foreach (import_count[p, j, k]) if (import_count[p][j][k] != 0) return 1;
      return 0;
    endfunction

    // An import single counts for randoms where a local single would count
    // for its crystal, when its import is owned and FAN accepts its sector.
    function void import_single(observed_t seen);
      mbeat_t              b;
      logic [SECTOR_W-1:0] offset;
      int                  import_index;
      int                  remote;
      bit                  parity;
      b = seen.beat;
      imports++;
      offset = b.single.crystal[CRYSTAL_W-1 -: SECTOR_W] - seen.sector_id;
      if (!(meas == MEAS_OPEN && frame_open && randoms)) begin
        imports_uncounted++;
        return;
      end
      if (!b.owned) imports_unowned++;
      else if (!seen.fan[offset]) imports_rejected++;
      if (!b.owned || !seen.fan[offset]) return;
      import_index = int'(b.origin) - 1;
      remote       = int'(b.single.crystal[10:8]);
      parity       = parity_of(frame_start, log2);
      if (import_count[parity][import_index][remote] < rs_max)
        import_count[parity][import_index][remote]++;
      imports_counted++;
    endfunction

    function void dead_amounts(observed_t seen);
      if (meas != MEAS_OPEN) return;
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        if (seen.dead_amount[block] == 0) continue;
        if (!reached(seen.dead_coarse, open_now)) begin
          dead_before_open++;
          continue;
        end
        dead[parity_of(seen.dead_coarse, log2)][block] += seen.dead_amount[block];
        dead_added++;
        if (seen.dead_coarse == open_now) dead_at_open++;
        if (frame_of(seen.dead_coarse, log2) != frame_of(seen.now, log2)) dead_straddled++;
      end
    endfunction

    function void inputs(observed_t seen);
      cfg_randoms = seen.rs_enable;
      cfg_window  = int'(seen.window);
      if (seen.run && !run_prev) run_rise(seen);
      wait_cancelled = 0;
      if (!seen.run && run_prev) begin
        falls++;
        note("RUN falls");
        if (meas == MEAS_WAITING) begin
          meas           = MEAS_NONE;
          wait_cancelled = 1;
          cancelled++;
        end
      end
      if (meas == MEAS_WAITING && seen.run && free_at(seen.sample)) open_measurement(seen, 1);
      // close at the drain, past a boundary RUN has reached or not
      if (meas == MEAS_OPEN && !seen.run && seen.stream_idle) begin
        closes++;
        if (sample == beat_end_at + 1) tight_closes++;
        note("measurement closes");
        drained = 1;
        while (frame_open && run_seen && reached(last_run_now, frame_start + frame_length(log2))) begin
          closed_ahead++;
          if (!reached(now, frame_start + frame_length(log2) + START_MARGIN)) early_closes++;
          // frame k ends as a beat at its end would end it, and its sweep waits as such a frame's
          drained = 0;
          end_frame(0);
          drained = 1;
          open_frame(frame_start + frame_length(log2), 0);
        end
        if (frame_open) end_frame(1);
        drained = 0;
        meas = MEAS_NONE;
      end
      if (meas == MEAS_OPEN && seen.run) begin
        run_seen     = 1;
        last_run_now = seen.now;
      end
      if (seen.beat_valid) beat(seen);
      if (seen.dead_valid) dead_amounts(seen);
      if (meas == MEAS_OPEN && seen.run) span[parity_of(seen.now, log2)]++;
    endfunction

    // -------------------------------------------------------------------------
    // Sweeps
    // -------------------------------------------------------------------------
    function void start_sweep(frame_record record);
      bit parity;
      parity            = parity_of(record.start, record.log2);
      record.started    = 1;
      record.started_at = sample;
      foreach (record.dead[b]) begin
        record.dead[b]   = dead[parity][b];
        dead[parity][b]  = 0;
      end
      record.span       = span[parity];
      record.span_low   = span[parity] + span_low[parity];
      record.span_high  = span[parity] + span_high[parity];
      span[parity]      = 0;
      span_low[parity]  = 0;
      span_high[parity] = 0;
      record.build();
      expect_high[C_SATURATED] += record.saturated;
      if (record.window != cfg_window) window_kept++;
      if (record.randoms != cfg_randoms) randoms_kept++;
      if (record.randoms) begin
        rs_frames++;
        if (record.estimates > max_estimates) max_estimates = record.estimates;
        foreach (record.import_count[j, k])
          if (record.import_count[j][k] > max_import_count) max_import_count = record.import_count[j][k];
        if (record.estimates > 0 && record.estimates < RS_WORDS_MAX) partial_frames++;
        saturated_estimates += record.estimates_saturated;
        if (record.rs_saturated && record.estimates_saturated == 0) unpartnered_saturations++;
        if (record.rs_saturated) saturated_rs_trailers++;
        if (record.rs_saturated && !(rs_max inside {record.local_count})) import_only_saturations++;
      end
      gap        = 0;
      gap_locals = 0;
    endfunction

    // A frame that the drain ended with the stop flag may start at once. The
    // start gap limit bounds how late it does.
    function bit start_due(frame_record record);
      return record.drained || reached(now, record.finish_time() + START_MARGIN);
    endfunction

    function void schedule();
      frame_record record;
      if (sweeps.size() == 0 || sweeps[0].started) return;
      record = sweeps[0];
      if (start_due(record) && sample > last_trailer_at) start_sweep(record);
    endfunction

    function void check_deadlines();
      foreach (sweeps[i]) begin
        if (!sweeps[i].late_told && reached(now, sweeps[i].finish_time() + frame_length(sweeps[i].log2))) begin
          sweeps[i].late_told = 1;
          fail($sformatf("sweep of %s not ended when frame k + 2 starts (%0d of %0d words moved)",
                         sweeps[i].name(), sweeps[i].next, sweeps[i].words.size()));
        end
      end
    endfunction

    function void check_word(observed_t seen);
      frame_record     record;
      logic [LM_W-1:0] expected;
      word_kind_e      kind;
      bit              expired;
      bit              moved;
      bit              span_ok;

      if (stalled && !seen.valid) fail("live valid withdrawn before the word moved");
      stalled = 0;
      // increments take the RAM first, so each local single may hold the
      // next word back by a few clocks
      if (seen.beat_valid && !seen.beat.wm && seen.beat.origin == 0) gap_locals++;
      if (!seen.valid) begin
        if (sweeps.size() > 0 && sweeps[0].started) begin
          int limit;
          gap++;
          limit = sweeps[0].next > 0 ? STALL_LIMIT : sweeps[0].drained ? DRAIN_LIMIT : START_LIMIT;
          if (!gap_told && gap > limit + 4 * gap_locals) begin
            gap_told = 1;
            fail($sformatf("sweep of %s presents no word for %0d clocks (%0d of %0d words moved, %s, now %0d past the frame end)",
                           sweeps[0].name(), gap, sweeps[0].next, sweeps[0].words.size(),
                           sweeps[0].drained ? (sweeps[0].stop ? "drained, stop" : "drained ahead") : "ended by a beat",
                           longint'(now - sweeps[0].finish_time())));
          end
        end
        return;
      end
      gap        = 0;
      gap_locals = 0;
      gap_told   = 0;
      if (sweeps.size() == 0) begin
        fail($sformatf("live word with no frame to sweep: %s", word_text(seen.word)));
        return;
      end
      record = sweeps[0];
      if (!record.started) begin
        fail($sformatf("word of %s before its sweep may start (ended clock %0d, start due at now %h): %s",
                       record.name(), record.ended, record.finish_time() + START_MARGIN,
                       word_text(seen.word)));
        start_sweep(record);
      end

      if (!record.presented && record.drained && sample - record.started_at > (record.stop ? stop_latency : ahead_latency)) begin
        if (record.stop) stop_latency = sample - record.started_at;
        else ahead_latency = sample - record.started_at;
      end

      record.presented = 1;

      kind     = record.kinds[record.next];
      expected = record.words[record.next];
      span_ok  = 1;
      if (kind == WORD_RS_TRAILER) begin
        expected[53:43] = 11'(record.lost_estimates);
        expected[42:32] = 11'(record.taken_estimates);
      end
      if (kind == WORD_TRAILER) begin
        expected[53:43] = 11'(record.lost_pairs);
        expected[42:32] = 11'(record.taken_pairs);
        expected[30:0]  = seen.word[30:0];
        span_ok = longint'(seen.word[30:0]) >= record.span_low && longint'(seen.word[30:0]) <= record.span_high;
      end
      if (seen.word !== expected || !span_ok) begin
        if (kind == WORD_TRAILER)
          fail($sformatf("%s word %0d: expected trailer span %0d to %0d, lost %0d, written %0d, saturated %b; seen %s",
                         record.name(), record.next, record.span_low, record.span_high,
                         record.lost_pairs, record.taken_pairs, record.saturated > 0,
                         word_text(seen.word)));
        else
          fail($sformatf("%s word %0d: expected %s; seen %s", record.name(), record.next,
                         word_text(expected), word_text(seen.word)));
      end

      expired = reached(seen.now, record.deadline());
      if (seen.expired !== expired)
        fail($sformatf("%s word %0d: expired %b at now %h, deadline %h", record.name(), record.next,
                       seen.expired, seen.now, record.deadline()));
      if (seen.expired) expired_words++;

      moved = seen.ready || seen.expired;
      if (!moved) begin
        stalled = 1;
        waited_words++;
        return;
      end
      if (seen.ready) words_taken++;
      else begin
        words_dropped++;
        record.dropped_words++;
      end
      if (kind == WORD_PAIR) begin
        pair_words++;
        if (seen.ready) record.taken_pairs++;
        else begin
          record.lost_pairs++;
          pairs_lost++;
        end
        expect_low[C_SATURATED] += (expected[37:19] == COUNT_MAX) + (expected[18:0] == COUNT_MAX);
      end
      if (kind == WORD_ESTIMATE) begin
        estimate_words++;
        if (seen.ready) begin
          record.taken_estimates++;
          estimates_taken++;
        end else begin
          record.lost_estimates++;
          estimates_lost++;
        end
      end
      if (kind == WORD_RS_TRAILER && record.lost_estimates > 0) lost_rs_trailers++;
      record.next++;
      if (kind == WORD_TRAILER) begin
        swept++;
        saturated_counts += record.saturated;
        expect_low[C_FRAMES]++;
        expect_high[C_FRAMES]++;
        last_trailer_at = sample;
        void'(sweeps.pop_front());
      end
    endfunction

    // -------------------------------------------------------------------------
    // Counters
    // -------------------------------------------------------------------------
    // The specification fixes no clock for a strobe, so a count may come up
    // to COUNT_LAG clocks after its event, never before it. A sweep may read
    // a saturated count any time between its start and its pair word.
    function void check_counts(observed_t seen);
      for (int c = 0; c < NUM_COUNTS; c++) begin
        low_clock[c].push_back(sample);
        low_value[c].push_back(expect_low[c]);
        while (low_clock[c].size() > 0 && low_clock[c][0] <= sample - COUNT_LAG) begin
          required[c] = low_value[c].pop_front();
          void'(low_clock[c].pop_front());
        end
        counted[c] += seen.count[c];
        if (counted[c] > expect_high[c]) begin
          fail($sformatf("%s counted %0d, at most %0d events so far", COUNT_NAME[c], counted[c],
                         expect_high[c]));
          counted[c] = expect_high[c];
        end
        if (counted[c] < required[c]) begin
          fail($sformatf("%s counted %0d, %0d events more than %0d clocks ago", COUNT_NAME[c],
                         counted[c], required[c], COUNT_LAG));
          counted[c] = required[c];
        end
      end
    endfunction

    function void resync_counts();
      for (int c = 0; c < NUM_COUNTS; c++) begin
        expect_low[c]  = counted[c];
        expect_high[c] = counted[c];
        required[c]    = counted[c];
        low_clock[c].delete();
        low_value[c].delete();
      end
    endfunction

    // -------------------------------------------------------------------------
    // Idle
    // -------------------------------------------------------------------------
    // idle may follow a change of the unit's state a few clocks late
    function void check_idle(observed_t seen);
      bit now_busy;
      now_busy = busy();
      if (now_busy != busy_prev) begin
        busy_changed = sample;
        idle_told    = 0;
      end
      busy_prev = now_busy;
      if (sample - busy_changed > IDLE_SLACK && seen.idle == now_busy && !idle_told) begin
        idle_told = 1;
        fail($sformatf("idle %b for %0d clocks, expected %b (measurement %s, %0d sweeps, clearing %b)",
                       seen.idle, sample - busy_changed, !now_busy, meas.name(), sweeps.size(),
                       sample < clear_until));
      end
    endfunction

    // -------------------------------------------------------------------------
    // One clock
    // -------------------------------------------------------------------------
    function void observe(observed_t seen);
      sample = seen.sample;
      now    = seen.now;
      if (!seen.rst_n) begin
        if (!in_reset) begin
          resets++;
          if (sweeps.size() > 0 && sweeps[0].started) resets_mid_sweep++;
          if (meas == MEAS_OPEN && frame_open) resets_mid_frame++;
          if (meas == MEAS_OPEN && randoms && counting()) resets_counting++;
        end else if (seen.valid && reset_seen) fail("live valid during reset");
        reset_seen = 1;
        in_reset   = 1;
        reset_state();
        return;
      end
      if (in_reset) begin
        in_reset     = 0;
        released_at  = sample;
        clear_until  = sample + CLEAR_CLOCKS;
        busy_prev    = 1;
        busy_changed = sample;
        resync_counts();
      end
      if (seen.unknown) fail("unknown value on an output");
      if (sample >= trace_from && sample <= trace_to) trace(seen);
      if (sample > 0 && now == '0) wraps++;

      inputs(seen);
      schedule();
      check_word(seen);
      check_deadlines();
      check_counts(seen);
      check_idle(seen);
      run_prev = seen.run;
    endfunction

    function void trace(observed_t seen);
      $display("clock %0d now %h run %b idle_in %b beat %b %s%0d %h | dead %b | ready %b valid %b exp %b %s | inc %0d %0d %0d idle %b",
               sample, seen.now, seen.run, seen.stream_idle, seen.beat_valid,
               seen.beat.wm ? "wm " : "origin ", seen.beat.origin, seen.beat.single.ts,
               seen.dead_valid, seen.ready, seen.valid, seen.expired,
               seen.valid ? word_text(seen.word) : "-", seen.count[0], seen.count[1], seen.count[2],
               seen.idle);
    endfunction

    function void finish();
      if (sweeps.size() > 0) fail($sformatf("%0d sweeps left at the end", sweeps.size()));
      if (meas != MEAS_NONE) fail($sformatf("measurement %s at the end", meas.name()));
      for (int c = 0; c < NUM_COUNTS; c++) begin
        if (counted[c] < expect_low[c])
          fail($sformatf("%s counted %0d, expected %0d at the end", COUNT_NAME[c], counted[c], expect_low[c]));
      end
    endfunction

    function void report();
      $display("measurements: %0d RUN rises, %0d opened (%0d exact, %0d after a wait), %0d waits, %0d cancelled",
               rises, opens, exact_opens, deferred_opens, waits, cancelled);
      $display("              %0d continuations, %0d reopened frames (%0d after the frame holding now), %0d closes",
               continuations, reopens, early_reopens, closes);
      $display("              %0d frames ended at a close ahead of the stream, %0d singles in the clock of a given-up wait",
               closed_ahead, fall_clock_singles);
      $display("              %0d RUN rises while a drained frame waits or is swept, %0d second records of a stopped frame",
               drain_sweep_rises, second_records);
      $display("              %0d closes past a boundary before now reaches it + %0d", early_closes, START_MARGIN);
      $display("              %0d closes in the clock after a beat ended a frame, %0d frames ended by an import single",
               tight_closes, import_ends);
      $display("              first word of a drained frame at most %0d clocks after its sweep may start (%0d for frame k of a close ahead)",
               stop_latency, ahead_latency);
      $display("frames: %0d ended by a beat, %0d by the drain, %0d left unopened, %0d swept, most pairs %0d",
               frames_beat, frames_stop, frames_unopened, swept, max_pairs);
      $display("words: %0d taken, %0d dropped, %0d expired, %0d waits; %0d pair words, %0d lost",
               words_taken, words_dropped, expired_words, waited_words, pair_words, pairs_lost);
      $display("singles: %0d local, %0d counted, %0d dropped, %0d with no measurement",
               locals, counted_singles, dropped_singles, lt_off_singles);
      $display("boundaries: %0d beats exactly at a frame end, %0d one step before", exact_ends, near_ends);
      $display("dead: %0d amounts added, %0d before the opening, %0d in an earlier frame than now",
               dead_added, dead_before_open, dead_straddled);
      $display("      %0d amounts of a strobe in the opening clock", dead_at_open);
      $display("resets: %0d (%0d in a sweep, %0d in a frame); saturated counts %0d; time wraps %0d",
               resets, resets_mid_sweep, resets_mid_frame, saturated_counts, wraps);
      $display("randoms: %0d measurements, %0d frames, %0d RUN rises with RS_EN and no LT_EN, %0d resets with counts held",
               rs_measurements, rs_frames, rs_only_rises, resets_counting);
      $display("         %0d estimate words (%0d taken, %0d lost), most in a frame %0d, %0d frames with some left out, %0d saturated",
               estimate_words, estimates_taken, estimates_lost, max_estimates, partial_frames,
               saturated_estimates);
      $display("         %0d saturated randoms trailers (%0d without a saturated estimate), %0d with losses",
               saturated_rs_trailers, unpartnered_saturations, lost_rs_trailers);
      $display("         %0d local singles by block; import singles %0d, %0d counted, %0d not owned, %0d rejected by FAN, %0d outside a counting frame",
               locals_by_block, imports, imports_counted, imports_unowned, imports_rejected, imports_uncounted);
      $display("         largest M_jk of a swept frame %0d, %0d saturated randoms trailers with no N_b saturated",
               max_import_count, import_only_saturations);
      $display("         %0d sweeps with WINDOW and %0d with RS_EN changed since the measurement took them; %0d windows and %0d frame lengths used",
               window_kept, randoms_kept, windows_used.num(), log2s_used.num());
      for (int c = 0; c < NUM_COUNTS; c++)
        $display("%-13s counted %0d, expected %0d to %0d", COUNT_NAME[c], counted[c], expect_low[c],
                 expect_high[c]);
    endfunction
  endclass

endpackage
