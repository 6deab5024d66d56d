// =============================================================================
// brg_sort_random_pkg.sv : sorter stimulus and reference model
// =============================================================================

package brg_sort_random_pkg;
  import brg_pkg::*;

  localparam int     SORT_DEPTH   = 32;
  localparam int     NUM_COUNTS   = 4;
  localparam int     CNT_LATE     = 0;
  localparam int     CNT_EARLY    = 1;
  localparam int     CNT_RECOVER  = 2;
  localparam int     CNT_UNPAIRED = 3;
  localparam string  COUNT_NAME[NUM_COUNTS] = '{"SORT_LATE", "SORT_EARLY", "ICS_RECOVERED",
                                                "ICS_UNPAIRED"};
  localparam longint RUN_STOP_GAP = (1024 + 32) * 4096;
  localparam longint HISTORY      = 1024;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef struct {
    time_t                ts;
    logic [CRYSTAL_W-1:0] crystal;
    logic                 layer;
    logic [ENERGY_W-1:0]  energy;
    bit                   partial;
    int                   id;
    longint               arrival;
  } entry_t;

  // one clock as seen at the ports
  typedef struct {
    longint   sample;
    bit       rst_n;
    coarse_t  now;
    bit       run;
    bit       time_load;
    bit       in_valid;
    single_t  in_data;
    bit       in_partial;
    bit       out_valid;
    beat_t    out_data;
    int       count[NUM_COUNTS];
    bit       idle;
  } observed_t;

  typedef enum int {
    OUTCOME_NONE,
    OUTCOME_RELEASED,
    OUTCOME_LATE,
    OUTCOME_RECOVERED,
    OUTCOME_UNPAIRED,
    OUTCOME_RESET
  } outcome_e;

  function automatic longint time_distance(time_t a, time_t b);
    time_t difference;
    difference = a - b;
    return longint'($signed(difference));
  endfunction

  function automatic time_t due_time(coarse_t now, int latency);
    return coarse_to_time(now - coarse_t'(latency));
  endfunction

  function automatic string entry_text(entry_t entry);
    return $sformatf("%s %0d ts %h block %0d energy %0d (arrived clock %0d)",
                     entry.partial ? "partial" : "single", entry.id, entry.ts,
                     entry.crystal[10:8], entry.energy, entry.arrival);
  endfunction

  // ===========================================================================
  // Settings of one run
  // ===========================================================================
  class sort_settings;
    int                                    latency;
    int                                    wm_interval;
    int                                    window;
    logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] adjacency;
    int                                    e_low;
    int                                    e_high;
    int                                    ics_e_low;
    logic [SECTOR_W-1:0]                   sector;

    function bit adjacent(int a, int b);
      return a != b && (adjacency[a][b] || adjacency[b][a]);
    endfunction

    function bit joinable(entry_t opener, entry_t candidate);
      time_t        gap;
      logic [16:0]  sum;
      if (!candidate.partial) return 0;
      if (!adjacent(opener.crystal[10:8], candidate.crystal[10:8])) return 0;
      gap = candidate.ts - opener.ts;
      if (gap > time_t'(window) * 4096) return 0;
      sum = {1'b0, opener.energy} + {1'b0, candidate.energy};
      return sum >= 17'(e_low) && sum <= 17'(e_high);
    endfunction

    function entry_t recovered(entry_t opener, entry_t candidate);
      entry_t joined;
      joined        = candidate.energy > opener.energy ? candidate : opener;
      joined.ts     = opener.ts;
      joined.energy = opener.energy + candidate.energy;
      joined.id     = opener.id;
      return joined;
    endfunction
  endclass

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // The model runs two clocks behind the ports, so that the beat and the
  // counts of each clock of the unit are in hand when that clock is checked.
  class sort_reference;
    sort_settings    settings;
    int              errors;
    int              max_errors;
    longint          trace_from;
    longint          trace_to;

    entry_t          held[$];
    coarse_t         now_at[longint];
    time_t           oldest_at[longint];
    outcome_e        outcome[int];
    bit              is_partial[int];

    bit              last_valid;
    time_t           last;
    longint          last_beat_at;
    longint          previous_beat_at;
    longint          count_from;
    bit              load_quiet;
    bit              single_valid;
    time_t           last_single;
    bit              stop_maybe;
    bit              stop_sure;
    bit              stop_seen;
    bit              run_now;
    bit              run_before;

    int              pair_ids[2];
    longint          change_at;
    int              head_id;
    longint          ready_at;
    bit              overdue_told;
    longint          empty_since;
    longint          busy_since;
    longint          arrival_at;
    longint          quiet_from;

    int              ahead[NUM_COUNTS];
    int              available[NUM_COUNTS];
    int              next_available[NUM_COUNTS];
    longint          expected_total[NUM_COUNTS];
    longint          observed_total[NUM_COUNTS];
    int              counted_late[NUM_COUNTS];

    // tallies
    int              singles_sent;
    int              partials_sent;
    int              released;
    int              late;
    int              late_partials;
    int              forced;
    int              joins;
    int              unpaired;
    int              unpaired_silent;
    int              watermarks;
    int              full_unready;
    int              edge_joins;
    int              zero_gap_joins;
    int              equal_energy_joins;
    int              forced_joins;
    int              arrival_skipped;
    int              arrival_behind;
    int              arrival_joined;
    int              sum_carries;
    int              unpaired_first;
    int              wrap_joins;
    int              free_counts;
    int              free_counted;
    int              unready_arrival;
    int              unready_change;
    int              stops;
    int              restarts;
    int              loads;
    int              reset_partials;
    int              join_wait_max;
    longint          drain_clocks;
    int              release_delay[int];

    observed_t       seen_at[longint];

    function new(sort_settings settings);
      this.settings   = settings;
      this.max_errors = 20;
      reset();
    endfunction

    function void fail(longint sample, string text);
      errors++;
      if (errors <= max_errors) $display("ERROR clock %0d: %s", sample, text);
      if (errors == max_errors) $display("further errors are counted only");
    endfunction

    function void reset();
      held.delete();
      last_valid    = 0;
      single_valid  = 0;
      stop_maybe    = 0;
      stop_sure     = 0;
      pair_ids      = '{-1, -1};
      change_at     = 0;
      head_id       = -1;
      ready_at      = -1;
      overdue_told  = 0;
      empty_since   = 0;
      busy_since    = -1;
      arrival_at    = -100;
      quiet_from    = 0;
      last_beat_at  = 0;
      count_from    = 0;
      load_quiet    = 0;
      foreach (ahead[c]) ahead[c] = 0;
    endfunction

    function bit due(entry_t entry, longint sample);
      if (!now_at.exists(sample)) return 0;
      return time_le(entry.ts, due_time(now_at[sample], settings.latency));
    endfunction

    // -------------------------------------------------------------------------
    // Counter events
    // -------------------------------------------------------------------------
    // The specification fixes no clock for an increment, so a count may show
    // in the clock after its event or in the one after that.
    function void expect_count(int counter, longint sample, string what);
      expected_total[counter]++;
      if (available[counter] > 0) available[counter]--;
      else if (next_available[counter] > 0) begin
        next_available[counter]--;
        ahead[counter]++;
        counted_late[counter]++;
      end else fail(sample, $sformatf("%s not counted for %s", COUNT_NAME[counter], what));
    endfunction

    // A count that the specification leaves free is taken only from its own clock.
    function void allow_count(int counter);
      free_counts++;
      if (available[counter] > 0) begin
        available[counter]--;
        expected_total[counter]++;
        free_counted++;
      end
    endfunction

    function int unpaired_ready();
      return available[CNT_UNPAIRED] + next_available[CNT_UNPAIRED];
    endfunction

    // -------------------------------------------------------------------------
    // Outcomes of the head
    // -------------------------------------------------------------------------
    function void set_outcome(longint sample, entry_t entry, outcome_e result);
      if (outcome.exists(entry.id) && outcome[entry.id] != OUTCOME_NONE) begin
        fail(sample, $sformatf("%s ends twice", entry_text(entry)));
      end
      outcome[entry.id] = result;
    endfunction

    // Candidates of the head partial: the entry behind it, and in a forced
    // release the entry behind that when the arrival took place 1, as the
    // specification does not say whether the arrival of the release clock
    // counts as the entry after the opener. Where both give the same beat,
    // the held entry is taken, as the registered pair check can only know it.
    function void candidates(longint sample, output int places[$]);
      places.delete();
      if (held.size() > 2 && held[1].arrival == sample) places.push_back(2);
      if (held.size() > 1) places.push_back(1);
    endfunction

    // the two cases of a forced release in which the pair check is not ready
    function bit forced_unready(longint sample, bit full);
      if (!full) return 0;
      if (held[0].arrival == sample) return 1;
      return change_at == sample - 1;
    endfunction

    function bit may_drop(longint sample, bit full);
      int places[$];
      if (forced_unready(sample, full)) return 1;
      candidates(sample, places);
      if (places.size() == 0) return 1;
      foreach (places[p]) if (!settings.joinable(held[0], held[places[p]])) return 1;
      return 0;
    endfunction

    function bit must_drop_only(longint sample, bit full);
      return forced_unready(sample, full);
    endfunction

    // timing and SORT_EARLY of one release of the head
    function void check_release(longint sample, bit full, string what);
      entry_t head;
      head = held[0];
      if (full) begin
        forced++;
        if (due(head, sample - 2)) begin
        end else if (due(head, sample)) begin
          // An entry first due in the last two clocks could still leave
          // naturally in this clock or the next, so its count is free.
          allow_count(CNT_EARLY);
        end else expect_count(CNT_EARLY, sample, what);
        return;
      end
      if (!due(head, sample - 1)) begin
        fail(sample, $sformatf("%s released before it was due and without a full buffer", what));
      end
      if (head.partial && change_at > sample - 2) begin
        fail(sample, $sformatf("%s released %0d clocks after the two oldest entries changed",
                               what, sample - change_at));
      end
      if (ready_at >= 0) begin
        if (!release_delay.exists(int'(sample - ready_at))) release_delay[int'(sample - ready_at)] = 0;
        release_delay[int'(sample - ready_at)]++;
      end
    endfunction

    function void remove_head(longint sample, outcome_e result);
      set_outcome(sample, held[0], result);
      held.pop_front();
    endfunction

    // a single beat: the head single, or the head partial joined
    function void single_beat(longint sample, beat_t beat, bit full);
      entry_t head;
      entry_t joined;
      int     places[$];
      bit     matched;
      if (held.size() == 0) begin
        fail(sample, $sformatf("single %h released from an empty buffer", beat.single.ts));
        return;
      end
      head = held[0];
      if (!head.partial) begin
        if (beat.single != single_t'({head.ts, head.crystal, head.layer, head.energy})) begin
          fail(sample, $sformatf("released ts %h crystal %h layer %0d energy %0d, expected %s",
                                 beat.single.ts, beat.single.crystal, beat.single.layer,
                                 beat.single.energy, entry_text(head)));
          resync(sample, beat.single.ts);
          return;
        end
        check_release(sample, full, entry_text(head));
        remove_head(sample, OUTCOME_RELEASED);
        released++;
        return;
      end

      matched = 0;
      if (full && held.size() > 2 && held[1].arrival == sample) arrival_behind++;
      if (!must_drop_only(sample, full)) begin
        candidates(sample, places);
        foreach (places[p]) begin
          if (matched || !settings.joinable(head, held[places[p]])) continue;
          joined = settings.recovered(head, held[places[p]]);
          if (beat.single == single_t'({joined.ts, joined.crystal, joined.layer, joined.energy})) begin
            matched = 1;
            check_release(sample, full, entry_text(head));
            expect_count(CNT_RECOVER, sample, entry_text(head));
            set_outcome(sample, held[places[p]], OUTCOME_RECOVERED);
            if (held[places[p]].ts - head.ts == time_t'(settings.window) * 4096) edge_joins++;
            if (held[places[p]].ts == head.ts) zero_gap_joins++;
            if (held[places[p]].ts < head.ts) wrap_joins++;
            if (held[places[p]].energy == head.energy) equal_energy_joins++;
            if (full) forced_joins++;
            if (places[p] == 2) arrival_skipped++;
            if (places[p] == 1 && held[1].arrival == sample) arrival_joined++;
            held.delete(places[p]);
            remove_head(sample, OUTCOME_RECOVERED);
            joins++;
            released++;
          end
        end
      end
      if (!matched) begin
        fail(sample, $sformatf("released ts %h crystal %h energy %0d, not a join of the head %s%s",
                               beat.single.ts, beat.single.crystal, beat.single.energy,
                               entry_text(head), held.size() > 1
                               ? $sformatf(" and %s", entry_text(held[1])) : ""));
        resync(sample, beat.single.ts);
      end
    endfunction

    // An unexpected release takes out whatever the beat time suggests, so
    // that one fault is reported once.
    function void resync(longint sample, time_t ts);
      while (held.size() > 0 && time_le(held[0].ts, ts)) begin
        set_outcome(sample, held[0], OUTCOME_RELEASED);
        held.pop_front();
      end
    endfunction

    function void drop_head(longint sample, bit full, bit silent);
      entry_t      head;
      logic [16:0] sum;
      head = held[0];
      if (full && held.size() > 2 && held[1].arrival == sample) arrival_behind++;
      if (held.size() > 1 && held[1].partial) begin
        sum = {1'b0, head.energy} + {1'b0, held[1].energy};
        if (sum[16] && sum[15:0] >= 16'(settings.e_low) && sum[15:0] <= 16'(settings.e_high)) sum_carries++;
      end
      check_release(sample, full, entry_text(head));
      if (!last_valid) unpaired_first++;
      if (full && forced_unready(sample, full)) begin
        full_unready++;
        if (head.arrival == sample) unready_arrival++;
        else unready_change++;
      end
      expect_count(CNT_UNPAIRED, sample, entry_text(head));
      remove_head(sample, OUTCOME_UNPAIRED);
      unpaired++;
      if (silent) unpaired_silent++;
    endfunction

    // -------------------------------------------------------------------------
    // Watermarks
    // -------------------------------------------------------------------------
    // The periodic watermark may take now from any of the three clocks before
    // its beat, as the clock of that term is not fixed.
    function void periodic_watermark(longint sample, time_t ts, bit drop_seen, time_t dropped);
      bit   value_ok;
      bit   below_oldest;
      time_t candidate;
      watermarks++;
      // The clock in which a watermark shows is not fixed against the clock in
      // which its interval ran out, so two clocks are allowed either way, and a
      // single released in between does not hold it back.
      if (sample - count_from < settings.wm_interval - 2
          && !(sample - last_beat_at <= 3 && last_beat_at - previous_beat_at >= settings.wm_interval - 2)) begin
        fail(sample, $sformatf("watermark %h %0d clocks after the previous beat, interval %0d",
                               ts, sample - last_beat_at, settings.wm_interval));
      end
      if (stop_sure && !run_now) fail(sample, $sformatf("watermark %h after watermarks stopped with RUN clear", ts));
      below_oldest = held.size() == 0 || time_le(ts, held[0].ts);
      if (!below_oldest) begin
        fail(sample, $sformatf("watermark %h above the oldest held %s", ts, entry_text(held[0])));
      end
      value_ok = 0;
      for (longint s = sample - 3; s < sample; s++) begin
        if (!now_at.exists(s)) continue;
        candidate = due_time(now_at[s], settings.latency);
        if (held.size() > 0 && time_lt(held[0].ts, candidate)) candidate = held[0].ts;
        if (ts == candidate) value_ok = 1;
        if (drop_seen && time_lt(dropped, due_time(now_at[s], settings.latency)) && ts == dropped) value_ok = 1;
      end
      if (!value_ok) fail(sample, $sformatf("watermark %h is not min((now - L) << 12, oldest held)", ts));
    endfunction

    // The specification does not say whether the interval count restarts
    // when a watermark is withheld for not being later than the last beat,
    // so a watermark is owed only when one later than the last beat could
    // have been sent in every clock of a further interval.
    function void watch_liveness(longint sample, bit run);
      time_t  value;
      longint span;
      if (!run && (stop_sure || stop_maybe)) return;
      if (sample - last_beat_at <= 2 * settings.wm_interval + 3) return;
      span = settings.wm_interval + 3;
      if (!now_at.exists(sample - span)) return;
      value = due_time(now_at[sample - span], settings.latency);
      for (longint s = sample - span; s <= sample; s++) begin
        if (oldest_at.exists(s) && time_lt(oldest_at[s], value)) value = oldest_at[s];
      end
      if (last_valid && !time_lt(last, value)) return;
      fail(sample, $sformatf("no beat for %0d clocks, watermark %h was owed",
                             sample - last_beat_at, value));
      last_beat_at = sample;
    endfunction

    function void beat_left(longint sample, beat_t beat, bit run);
      if (last_valid) begin
        if (beat.wm && !time_lt(last, beat.single.ts)) begin
          fail(sample, $sformatf("watermark %h not later than the last beat %h", beat.single.ts, last));
        end
        if (!beat.wm && time_lt(beat.single.ts, last)) begin
          fail(sample, $sformatf("single %h before the last beat %h", beat.single.ts, last));
        end
      end
      last_valid       = 1;
      last             = beat.single.ts;
      previous_beat_at = count_from;
      last_beat_at     = sample;
      count_from       = sample;
      if (!beat.wm) begin
        single_valid = 1;
        last_single  = beat.single.ts;
        stop_maybe   = 0;
        stop_sure    = 0;
      end else if (single_valid) begin
        // The watermark that passes the last single may leave while RUN is
        // still set, and "passed by 1056 periods" may or may not include
        // equality.
        if (time_distance(beat.single.ts, last_single) > RUN_STOP_GAP) stop_sure = 1;
        else if (time_distance(beat.single.ts, last_single) == RUN_STOP_GAP) stop_maybe = 1;
      end
    endfunction

    // -------------------------------------------------------------------------
    // One clock
    // -------------------------------------------------------------------------
    // Clock c of the unit takes the arrival that stood on its input in port
    // clock c - 1, which it registers first, and its release shows on the
    // output in clock c + 1. Counts of clock c show in clock c + 1 or c + 2.
    function void observe(observed_t seen);
      seen_at[seen.sample] = seen;
      if (seen.sample >= 3) step(seen.sample - 2);
      if (seen_at.exists(seen.sample - 6)) seen_at.delete(seen.sample - 6);
    endfunction

    function void finish(longint sample);
      observed_t quiet;
      quiet           = seen_at[sample];
      quiet.in_valid  = 0;
      quiet.out_valid = 0;
      foreach (quiet.count[c]) quiet.count[c] = 0;
      for (longint n = 1; n <= 2; n++) begin
        quiet.sample           = sample + n;
        seen_at[sample + n]    = quiet;
        step(sample + n - 2);
      end
    endfunction

    function void insert(entry_t entry);
      int place;
      place = held.size();
      foreach (held[n]) begin
        if (time_lt(entry.ts, held[n].ts)) begin
          place = n;
          break;
        end
      end
      held.insert(place, entry);
    endfunction

    function void step(longint sample);
      observed_t clock_seen;
      observed_t input_seen;
      observed_t output_seen;
      beat_t     beat;
      bit        beat_valid;
      bit        run;
      bit        arrival;
      bit        full;
      bit        done;
      bit        drop_seen;
      bit        draining;
      time_t     dropped;
      entry_t    entry;
      int        ids[2];

      clock_seen  = seen_at[sample];
      input_seen  = seen_at[sample - 1];
      output_seen = seen_at[sample + 1];
      beat        = output_seen.out_data;
      beat_valid  = output_seen.out_valid;
      run         = clock_seen.run;
      run_now     = run;
      now_at[sample] = clock_seen.now;
      if (now_at.exists(sample - HISTORY)) now_at.delete(sample - HISTORY);
      foreach (output_seen.count[c]) observed_total[c] += output_seen.count[c];
      if (!clock_seen.rst_n) begin
        foreach (held[n]) begin
          set_outcome(sample, held[n], OUTCOME_RESET);
          if (held[n].partial) reset_partials++;
        end
        reset();
        last_beat_at = sample;
        count_from   = sample;
        run_before   = run;
        return;
      end
      foreach (available[c]) begin
        available[c]      = output_seen.count[c] - ahead[c];
        next_available[c] = seen_at[sample + 2].count[c];
        ahead[c]          = 0;
        if (available[c] < 0) available[c] = 0;
      end

      // arrival of this clock
      arrival = input_seen.in_valid && input_seen.rst_n;
      if (arrival) begin
        entry.ts      = input_seen.in_data.ts;
        entry.crystal = input_seen.in_data.crystal;
        entry.layer   = input_seen.in_data.layer;
        entry.energy  = input_seen.in_data.energy;
        entry.partial = input_seen.in_partial;
        entry.id      = singles_sent + partials_sent;
        entry.arrival = sample;
        if (entry.partial) partials_sent++;
        else singles_sent++;
        is_partial[entry.id] = entry.partial;
        outcome[entry.id]    = OUTCOME_NONE;
        arrival_at           = sample;
      end

      // A full buffer releases the oldest of its entries and the arrival.
      full = arrival && held.size() >= SORT_DEPTH && !(last_valid && time_lt(entry.ts, last));
      if (full) insert(entry);

      if (sample >= trace_from && sample <= trace_to) begin
        $display("trace %0d: held %0d%s%s, beat %s %h, counts %0d %0d %0d %0d, due %h, idle %0d", sample,
                 held.size(), full ? " full" : "", arrival ? $sformatf(", arrival %s", entry_text(entry)) : "",
                 beat_valid ? (beat.wm ? "wm" : "single") : "none", beat.single.ts,
                 output_seen.count[0], output_seen.count[1], output_seen.count[2], output_seen.count[3],
                 due_time(clock_seen.now, settings.latency), output_seen.idle);
        if (held.size() > 0) $display("trace %0d: head %s", sample, entry_text(held[0]));
      end

      // oldest held at the start of the clock, for the watermark owed
      if (oldest_at.exists(sample - HISTORY)) oldest_at.delete(sample - HISTORY);
      if (held.size() > 0) oldest_at[sample] = held[0].ts;

      // first clock in which the head is due
      if (held.size() > 0) begin
        if (held[0].id != head_id) begin
          head_id      = held[0].id;
          ready_at     = -1;
          overdue_told = 0;
        end
        if (ready_at < 0 && due(held[0], sample)) ready_at = sample;
      end else head_id = -1;

      // release of this clock
      // An unpaired drop is taken from a count in its own clock. A watermark at
      // the opener's time with the count a clock later is then read as a
      // periodic watermark followed by a drop without a beat, which the rules
      // equally allow.
      done      = 0;
      drop_seen = 0;
      if (beat_valid && !beat.wm) begin
        single_beat(sample, beat, full);
        done = 1;
      end else if (beat_valid && held.size() > 0 && held[0].partial
                   && beat.single.ts == held[0].ts && may_drop(sample, full)
                   && (!last_valid || time_lt(last, held[0].ts))
                   && (available[CNT_UNPAIRED] > 0 || (full && unpaired_ready() > 0))) begin
        drop_head(sample, full, 0);
        done = 1;
      end
      if (!done && held.size() > 0 && held[0].partial && last_valid && time_le(held[0].ts, last)
          && may_drop(sample, full)
          && (available[CNT_UNPAIRED] > 0 || (full && unpaired_ready() > 0))) begin
        dropped   = held[0].ts;
        drop_seen = 1;
        drop_head(sample, full, 1);
        done = 1;
      end
      if (beat_valid && beat.wm && !(done && !drop_seen)) begin
        periodic_watermark(sample, beat.single.ts, drop_seen, dropped);
      end
      if (full && !done) begin
        fail(sample, $sformatf("buffer of %0d entries took an arrival without a release: %s",
                               SORT_DEPTH, entry_text(held[0])));
        set_outcome(sample, held[0], OUTCOME_RELEASED);
        held.pop_front();
      end
      if (beat_valid) beat_left(sample, beat, run);

      // late check against every beat up to this clock's
      if (arrival && !full) begin
        if (last_valid && time_lt(entry.ts, last)) begin
          late++;
          if (entry.partial) late_partials++;
          set_outcome(sample, entry, OUTCOME_LATE);
          expect_count(CNT_LATE, sample, entry_text(entry));
        end else insert(entry);
      end

      // RUN rise restarts the watermark count when watermarks had stopped
      if (run && !run_before) begin
        if (stop_sure || stop_maybe) begin
          last_beat_at = sample;
          if (!load_quiet) begin
            count_from = sample;
            restarts++;
          end
        end
        load_quiet = 0;
      end
      run_before = run;
      if (run) stop_seen = 0;
      else if ((stop_sure || stop_maybe) && !stop_seen) begin
        stops++;
        stop_seen = 1;
      end

      // two oldest entries and the head's wait
      ids[0] = held.size() > 0 ? held[0].id : -1;
      ids[1] = held.size() > 1 ? held[1].id : -1;
      if (ids != pair_ids) change_at = sample;
      pair_ids = ids;
      if (held.size() > 0 && held[0].id == head_id && ready_at >= 0 && !overdue_told) begin
        longint deadline;
        deadline = held[0].partial ? ((change_at > ready_at ? change_at : ready_at) + 3)
                                   : ready_at + 2;
        if (sample >= deadline) begin
          fail(sample, $sformatf("%s due in clock %0d is still held", entry_text(held[0]), ready_at));
          overdue_told = 1;
        end
        if (held[0].partial && sample - ready_at > join_wait_max) join_wait_max = int'(sample - ready_at);
      end
      watch_liveness(sample, run);

      // Whether watermarks resume after a time load while RUN is clear, and
      // whether their count then starts at the load or at the RUN rise, is not
      // said. Until RUN rises none is owed and any is accepted, and the first
      // after the rise may count from either.
      if (clock_seen.time_load) begin
        last_valid    = 0;
        single_valid  = 0;
        last_beat_at  = sample;
        count_from    = sample;
        stop_sure     = 0;
        stop_maybe    = !run;
        load_quiet    = !run;
        loads++;
      end

      // counts without an event
      foreach (available[c]) begin
        if (available[c] > 0) begin
          fail(sample, $sformatf("%s counted %0d without an event", COUNT_NAME[c], available[c]));
        end
      end

      // idle, which may clear around a beat, a time load or a RUN edge, and
      // stays clear while RUN is clear and a drain watermark is still to come
      if (clock_seen.time_load || run != seen_at[sample - 1].run) quiet_from = sample + 4;
      if (held.size() == 0) busy_since = -1;
      else if (busy_since < 0) busy_since = sample;
      if (held.size() != 0) empty_since = -1;
      else if (empty_since < 0) empty_since = sample;
      // The idle of the next clock already sees a RUN fall in that clock.
      draining = single_valid && !stop_sure;
      if (empty_since >= 0 && sample - empty_since > 3 && sample - arrival_at > 3
          && !seen_at[sample].in_valid && !output_seen.in_valid
          && sample - last_beat_at > 2 && sample > quiet_from
          && !(draining && (!run || !output_seen.run)) && !output_seen.idle) begin
        fail(sample, "idle clear with an empty buffer");
        empty_since = sample;
      end
      if (draining && !stop_maybe && !run && !output_seen.run && sample > quiet_from) begin
        drain_clocks++;
        if (output_seen.idle) begin
          fail(sample, $sformatf("idle set while RUN is clear and watermarks have not passed %h",
                                 last_single));
        end
      end
      if (busy_since >= 0 && sample - busy_since > 3 && output_seen.idle) begin
        fail(sample, $sformatf("idle set with %0d entries held", held.size()));
        busy_since = sample;
      end
    endfunction

    // -------------------------------------------------------------------------
    // End of test
    // -------------------------------------------------------------------------
    function void report(longint sample);
      int open;
      $display("sent: %0d singles, %0d partials", singles_sent, partials_sent);
      $display("released %0d, late %0d (%0d partials), forced %0d, joined %0d", released, late,
               late_partials, forced, joins);
      $display("unpaired %0d, %0d of them without a beat, %0d with the check not ready", unpaired,
               unpaired_silent, full_unready);
      $display("watermarks %0d, longest wait of a due partial head %0d clocks", watermarks, join_wait_max);
      $display("joins: %0d at the window end, %0d at equal times, %0d of equal energies, %0d forced",
               edge_joins, zero_gap_joins, equal_energy_joins, forced_joins);
      $display("forced drops with the check not ready: %0d for the arrival, %0d for a change",
               unready_arrival, unready_change);
      $display("forced releases of a partial head with the arrival behind it: %0d", arrival_behind);
      $display("  joined with the arrival %0d, past it %0d", arrival_joined, arrival_skipped);
      $display("watermark stops with RUN clear %0d, restarts %0d, time loads %0d", stops, restarts, loads);
      $display("clocks with RUN clear and a drain watermark to come, idle checked clear: %0d",
               drain_clocks);
      $display("unpaired with a 17-bit sum whose low 16 bits fall in the window: %0d", sum_carries);
      $display("unpaired with no valid last beat: %0d, joins across the wrap of time: %0d",
               unpaired_first, wrap_joins);
      $display("forced releases of an entry due in that clock or the one before: %0d, %0d of them counted",
               free_counts, free_counted);
      foreach (release_delay[d]) $display("release %0d clocks after due: %0d", d, release_delay[d]);
      for (int c = 0; c < NUM_COUNTS; c++) begin
        $display("%-14s expected %0d, counted %0d, %0d of them a clock later", COUNT_NAME[c],
                 expected_total[c], observed_total[c], counted_late[c]);
        if (expected_total[c] != observed_total[c]) begin
          fail(sample, $sformatf("%s counted %0d, expected %0d", COUNT_NAME[c], observed_total[c],
                                 expected_total[c]));
        end
      end
      if (held.size() != 0) fail(sample, $sformatf("%0d entries still held at the end", held.size()));
      open = 0;
      foreach (outcome[id]) begin
        if (outcome[id] == OUTCOME_NONE) open++;
        if (is_partial[id] && outcome[id] == OUTCOME_RELEASED) begin
          fail(sample, $sformatf("partial %0d left as an ordinary single", id));
        end
      end
      if (open != 0) fail(sample, $sformatf("%0d arrivals without an outcome", open));
      if (partials_sent != late_partials + 2 * observed_total[CNT_RECOVER] + observed_total[CNT_UNPAIRED]
                           + reset_partials) begin
        fail(sample, $sformatf("partials: %0d sent, %0d late + 2 x %0d recovered + %0d unpaired + %0d reset",
                               partials_sent, late_partials, observed_total[CNT_RECOVER],
                               observed_total[CNT_UNPAIRED], reset_partials));
      end
    endfunction
  endclass

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Every arrival is planned ahead on the clock of its own, except those that
  // copy the beat on the output in their clock, which the driver makes.
  class sort_stimulus;
    sort_settings settings;
    entry_t       plan[longint];
    longint       start;
    longint       stop;
    longint       load_sample;
    coarse_t      preset;
    longint       reload_sample;
    coarse_t      reload;

    // mix, in per mille of clocks or of events
    int           rate;
    int           partial_share;
    int           lone_share;
    int           triple_share;
    int           late_share;
    int           equal_share;
    int           edge_share;
    int           at_last_share;
    int           behind_head_share;
    int           behind_head_from;
    int           wait_share;
    // partial energies over the whole range, as the sorter goes by the flag alone
    bit           wide_energy;
    int           lag_min;
    int           lag_max;
    int           partner_spread;

    // quiet stretch without arrivals
    longint       pause_from;
    longint       pause_to;

    // bursts that fill the buffer
    int           burst_every;
    int           burst_length;
    int           burst_partials;

    function new(sort_settings settings);
      this.settings  = settings;
      partner_spread = 12;
    endfunction

    function coarse_t now_of(longint sample);
      if (reload_sample > 0 && sample > reload_sample) return reload + coarse_t'(sample - reload_sample - 1);
      if (sample > load_sample) return preset + coarse_t'(sample - load_sample - 1);
      return coarse_t'(5000 + sample);
    endfunction

    function time_t stamp(longint sample, int lag);
      return coarse_to_time(now_of(sample) - coarse_t'(lag)) + time_t'($urandom_range(4095));
    endfunction

    function longint free_at(longint sample);
      if (sample < start) sample = start;
      while (plan.exists(sample)) sample++;
      return sample;
    endfunction

    function logic [CRYSTAL_W-1:0] crystal(int block);
      return {settings.sector, 3'(block), 8'($urandom)};
    endfunction

    function int partial_energy();
      if (wide_energy) return $urandom_range(65535);
      return $urandom_range(settings.e_low - 1, settings.ics_e_low);
    endfunction

    function int other_block(int block, bit want_adjacent);
      int choices[$];
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        if (want_adjacent ? settings.adjacent(block, b) : b != block) choices.push_back(b);
      end
      if (choices.size() == 0) return $urandom_range(NUM_BLOCKS - 1);
      return choices[$urandom_range(choices.size() - 1)];
    endfunction

    function void add(longint sample, time_t ts, int block, int energy, bit partial);
      entry_t entry;
      entry.ts      = ts;
      entry.crystal = crystal(block);
      entry.layer   = 1'($urandom);
      entry.energy  = ENERGY_W'(energy);
      entry.partial = partial;
      entry.id      = -1;
      entry.arrival = sample;
      plan[free_at(sample)] = entry;
    endfunction

    function void single(longint sample, int lag);
      add(sample, stamp(sample, lag), $urandom_range(NUM_BLOCKS - 1),
          $urandom_range(settings.e_high, settings.e_low), 0);
    endfunction

    // time step from an opener to its partner
    function time_t partner_gap(bit at_edge);
      time_t span;
      span = time_t'(settings.window) * 4096;
      if (at_edge) begin
        case ($urandom_range(3))
          0: return span;
          1: return span + 1;
          2: return span - 1;
          default: return 0;
        endcase
      end
      case ($urandom_range(9))
        0: return 0;
        1: return span + time_t'($urandom_range(8192, 1));
        default: return time_t'($urandom_range(int'(span), 0));
      endcase
    endfunction

    function int partner_energy(int first, bit at_edge);
      int low;
      int high;
      int sum;
      if (at_edge) begin
        case ($urandom_range(4))
          0: sum = settings.e_low;
          1: sum = settings.e_high;
          2: sum = settings.e_low - 1;
          3: sum = settings.e_high + 1;
          default: return first;
        endcase
        return sum - first;
      end
      low  = settings.e_low - first;
      high = settings.e_high - first;
      if (low < settings.ics_e_low) low = settings.ics_e_low;
      if (high > settings.e_low - 1) high = settings.e_low - 1;
      if (wide_energy) begin
        low  = settings.e_low + 65536 - first;
        high = settings.e_high + 65536 - first;
        if (high > 65535) high = 65535;
        case ($urandom_range(2))
          0: if (low <= high) return $urandom_range(high, low);
          1: if (first <= settings.e_high) begin
            low = settings.e_low > first ? settings.e_low - first : 0;
            return $urandom_range(settings.e_high - first, low);
          end
          default: ;
        endcase
        return $urandom_range(65535);
      end
      if ($urandom_range(9) < 7 && low <= high) return $urandom_range(high, low);
      return partial_energy();
    endfunction

    // two or three partials of one scatter, or one alone
    function void scatter(longint sample, int lag, int members);
      time_t ts;
      int    block;
      int    energy;
      bit    at_edge;
      longint at;
      ts     = stamp(sample, lag);
      block  = $urandom_range(NUM_BLOCKS - 1);
      energy = partial_energy();
      add(sample, ts, block, energy, 1);
      for (int m = 1; m < members; m++) begin
        at_edge = $urandom_range(999) < edge_share;
        ts   = ts + partner_gap(at_edge);
        case ($urandom_range(9))
          0: block = block;
          1: block = other_block(block, 0);
          default: block = other_block(block, 1);
        endcase
        energy = partner_energy(energy, at_edge);
        if (energy < 0) energy = 0;
        if (energy > 65535) energy = 65535;
        at = sample + longint'($urandom_range(partner_spread + 4)) - 4;
        add(at, ts, block, energy, 1);
      end
    endfunction

    // two partials that join, the second a gap after the first
    function void joining_pair(longint sample, time_t ts, time_t gap);
      int pairs[$];
      int choice;
      int energy;
      for (int a = 0; a < NUM_BLOCKS; a++) begin
        for (int b = 0; b < NUM_BLOCKS; b++) if (settings.adjacent(a, b)) pairs.push_back(a * NUM_BLOCKS + b);
      end
      choice = pairs.size() > 0 ? pairs[$urandom_range(pairs.size() - 1)] : 1;
      energy = settings.e_low / 2 + 1;
      add(sample, ts, choice / NUM_BLOCKS, energy, 1);
      add(sample + 1, ts + gap, choice % NUM_BLOCKS, settings.e_low - energy + 1, 1);
    endfunction

    // a few arrivals at one time
    function void equal_group(longint sample, int lag);
      time_t ts;
      int    size;
      ts   = stamp(sample, lag);
      size = $urandom_range(5, 2);
      for (int m = 0; m < size; m++) begin
        if ($urandom_range(999) < partial_share) begin
          add(sample + m, ts, $urandom_range(NUM_BLOCKS - 1), partial_energy(), 1);
        end else begin
          add(sample + m, ts, $urandom_range(NUM_BLOCKS - 1),
              $urandom_range(settings.e_high, settings.e_low), 0);
        end
      end
    endfunction

    function void burst(longint sample);
      int members;
      for (int p = 0; p < burst_partials; p += members) begin
        members = $urandom_range(2) == 0 ? 1 : 2;
        scatter(sample + p, settings.latency / 2 + $urandom_range(20), members);
      end
      for (int n = 0; n < burst_length; n++) begin
        single(sample + burst_partials + n, settings.latency / 4);
      end
    endfunction

    function void build();
      int     lag;
      int     pick;
      for (longint sample = start; sample < stop; sample++) begin
        if (sample >= pause_from - 20 && sample < pause_to) continue;
        if (burst_every > 0 && (sample - start) % burst_every == burst_every / 2) burst(sample);
        if ($urandom_range(999) >= rate) continue;
        lag  = $urandom_range(lag_max, lag_min);
        pick = $urandom_range(999);
        if (pick < late_share) begin
          single(sample, settings.latency + $urandom_range(400, 40));
        end else if (pick < late_share + equal_share) begin
          equal_group(sample, lag);
        end else if (pick < late_share + equal_share + partial_share) begin
          pick = $urandom_range(999);
          scatter(sample, lag, pick < lone_share ? 1 : pick < lone_share + triple_share ? 3 : 2);
        end else begin
          single(sample, lag);
        end
      end

      // An overloaded plan spills past the traffic, which the drain must not see.
      foreach (plan[sample]) if (sample >= stop + 64) plan.delete(sample);
    endfunction
  endclass

endpackage
