// =============================================================================
// brg_sort.sv : timestamp-ordered singles buffer
// =============================================================================

module brg_sort
  import brg_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             cg_open,
    input  logic             test_cg_en,
    // The unit reads a few fields of the shared configuration and commands.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t             cfg,
    input  cmd_t             cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  coarse_t          now,
           brg_single_if.dst singles,
           brg_beat_if.src   sorted,
    output cnt_inc_t         inc_sort_late,
    output cnt_inc_t         inc_sort_early,
    // scatter recovery outcomes (section 8.7.1)
    output cnt_inc_t         inc_ics_recovered,
    output cnt_inc_t         inc_ics_unpaired,
    output logic             idle
);

  localparam time_t DRAIN_SPAN = time_t'((2 ** DELAY_W + 2 * GROUP_SIZE) * 2 ** FRAC_W);

  localparam int DEPTH = 32;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                gclk;
  logic                single_clk;
  logic                active;

  logic                in_valid;
  single_t             in_single;
  logic                in_partial;

  coarse_t             release_coarse;
  time_t               release_time;
  logic                release_time_valid;

  coarse_t             wm_deadline;
  logic                wm_deadline_valid;
  logic                wm_deadline_due;
  logic                wm_start;
  logic                wm_arm;
  logic                wm_live;
  logic                run_q;
  logic                run_rise;
  logic                wm_request;
  time_t               wm_candidate;
  logic                wm_candidate_valid;

  single_t             entry              [DEPTH];
  logic    [DEPTH-1:0] entry_valid;
  logic    [DEPTH-1:0] entry_due;
  logic    [DEPTH-1:0] entry_partial;

  logic                head_changed;
  logic                check_valid;
  logic                pair_join;
  logic    [ENERGY_W-1:0] joined_energy;
  logic    [CRYSTAL_W-1:0] joined_crystal;
  logic                joined_layer;

  time_t               last_time;
  logic                last_valid;

  logic                out_valid;
  beat_t               out_beat;
  logic                late_q;
  logic                early_q;
  logic                recovered_q;
  logic                unpaired_q;
  logic                drain_busy;
  logic                drain_busy_next;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  assign wm_deadline_due = wm_deadline_valid && !coarse_lt(now, wm_deadline);

  assign active = singles.valid || in_valid || entry_valid[0] || out_valid
      || late_q || early_q || recovered_q || unpaired_q || head_changed || wm_request || wm_candidate_valid || wm_deadline_due
      || wm_start || !release_time_valid || (cfg.run != run_q) || cmd.time_load
      || (drain_busy != drain_busy_next);

  brg_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (active || cg_open),
      .test_enable(test_cg_en),
      .gclk       (gclk)
  );

  // The entries, the input single, the joined single and the drain bound load
  // only while a single is in the sorter or has just left it, so watermarks
  // alone leave them unclocked.
  brg_clock_gate u_single_gate (
      .clk        (gclk),
      .enable     (singles.valid || in_valid || entry_valid[0] || (out_valid && !out_beat.wm)
                   || !rst_n || cg_open),
      .test_enable(test_cg_en),
      .gclk       (single_clk)
  );

  // ---------------------------------------------------------------------------
  // Parallel compares
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0] after_new;
  logic [DEPTH+1:0] place;
  logic [DEPTH-1:0] due_now;
  logic             in_due;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      after_new[i] = entry_valid[i] && time_lt(in_single.ts, entry[i].ts);
      place[i]     = !entry_valid[i] || after_new[i];
      due_now[i]   = entry_due[i] || (release_time_valid && time_le(entry[i].ts, release_time));
    end
    place[DEPTH+1:DEPTH] = 2'b11;
    in_due = release_time_valid && time_le(in_single.ts, release_time);
  end

  // ---------------------------------------------------------------------------
  // Release, late and watermark decisions
  // ---------------------------------------------------------------------------
  logic  late_by_last;
  logic  late;
  logic  head_ready;
  logic  release_due;
  logic  release_full;
  logic  release_now;
  logic  passthrough;
  logic  insert;
  logic  shift_down;
  logic  head_write;
  logic  early;
  logic  wm_emit;
  logic  draining;
  logic  drain_valid;
  time_t drain_until;

  // A due partial waits for a valid pair check. A full buffer does not wait.
  assign head_ready = !entry_partial[0] || check_valid;

  assign late_by_last = in_valid && last_valid && time_lt(in_single.ts, last_time);
  assign release_due = entry_valid[0] && entry_due[0] && head_ready;
  assign release_full = entry_valid[DEPTH-1] && in_valid && !late_by_last;
  assign release_now = release_due || release_full;
  assign wm_emit = wm_candidate_valid && !release_now && (cfg.run || draining)
      && (!last_valid || time_lt(
      last_time, wm_candidate
  ));

  // While stopped, watermarks go on only until one has passed the last single
  // by the widest delayed window (DELAY_OFFSET plus WINDOW), so that every
  // prompt and delayed group downstream closes. After that the sorter is quiet,
  // because idle watermarks would keep the units busy and STATUS.IDLE clear.
  always_ff @(posedge gclk) begin
    if (!rst_n || cmd.time_load) begin
      drain_valid <= 1'b0;
    end else if (out_valid && !out_beat.wm) begin
      drain_valid <= 1'b1;
    end
  end

  always_ff @(posedge single_clk) begin
    if (out_valid && !out_beat.wm) begin
      drain_until <= out_beat.single.ts + DRAIN_SPAN;
    end
  end

  assign draining = drain_valid && (!last_valid || time_lt(last_time, drain_until));

  // A single older than a beat leaving in this clock is late as well. With a
  // full buffer the older of the head and the new single leaves instead.
  assign late = late_by_last || (in_valid && wm_emit && time_lt(
      in_single.ts, wm_candidate
  )) || (in_valid && release_due && !release_full && after_new[0]);

  assign passthrough = release_full && after_new[0];
  assign insert = in_valid && !late && !passthrough;
  assign shift_down = release_now && !passthrough;
  assign head_write = shift_down || (insert && (place[0] || place[1]));
  assign early = release_now && !(passthrough ? in_due : entry_due[0]);

  // ---------------------------------------------------------------------------
  // Scatter recovery outcome
  // ---------------------------------------------------------------------------
  // A registered pair_join means a valid check of a partial head that joins,
  // so it selects the shift by two ahead of the release decision.
  logic  join_now;
  logic  opener_partial;
  logic  drop;
  logic  head_after_last;
  logic  in_after_last;
  logic  drop_beat;
  logic  release_beat;
  time_t opener_ts;

  assign join_now       = shift_down && pair_join;
  assign opener_partial = passthrough ? in_partial : entry_partial[0];
  assign drop           = release_now && opener_partial && !join_now;
  assign opener_ts      = passthrough ? in_single.ts : entry[0].ts;

  // A dropped partial leaves a watermark at its time only when that is later
  // than the last beat.
  assign head_after_last = time_lt(last_time, entry[0].ts);
  assign in_after_last   = time_lt(last_time, in_single.ts);
  assign drop_beat       = !last_valid || (passthrough ? in_after_last : head_after_last);
  assign release_beat    = release_now && (!drop || drop_beat);

  // ---------------------------------------------------------------------------
  // Insertion array
  // ---------------------------------------------------------------------------
  single_t             entry_next         [DEPTH];
  logic    [DEPTH-1:0] entry_valid_next;
  logic    [DEPTH-1:0] entry_due_next;
  logic    [DEPTH-1:0] entry_partial_next;

  // Legs of a release: far is the entry that moves up into place j, near the
  // one that follows an insert. A join moves both one place further. The
  // select is the registered pair_join, so these muxes settle early.
  single_t             far_entry          [DEPTH];
  logic    [DEPTH-1:0] far_valid;
  logic    [DEPTH-1:0] far_due;
  logic    [DEPTH-1:0] far_partial;
  logic    [DEPTH-1:0] far_place;
  single_t             near_entry         [DEPTH];
  logic    [DEPTH-1:0] near_valid;
  logic    [DEPTH-1:0] near_due;
  logic    [DEPTH-1:0] near_partial;
  logic    [DEPTH-1:0] near_place;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      far_entry[j]    = entry[j];
      far_valid[j]    = 1'b0;
      far_due[j]      = 1'b0;
      far_partial[j]  = 1'b0;
      near_entry[j]   = entry[j];
      near_valid[j]   = entry_valid[j];
      near_due[j]     = due_now[j];
      near_partial[j] = entry_partial[j];

      if (pair_join) begin
        if (j + 2 < DEPTH) begin
          far_entry[j]   = entry[j+2];
          far_valid[j]   = entry_valid[j+2];
          far_due[j]     = due_now[j+2];
          far_partial[j] = entry_partial[j+2];
        end
        far_place[j] = place[j+2];
        if (j + 1 < DEPTH) begin
          near_entry[j]   = entry[j+1];
          near_valid[j]   = entry_valid[j+1];
          near_due[j]     = due_now[j+1];
          near_partial[j] = entry_partial[j+1];
        end else begin
          near_valid[j] = 1'b0;
          near_due[j]   = 1'b0;
        end
        near_place[j] = j != 0 && place[j+1];
      end else begin
        if (j + 1 < DEPTH) begin
          far_entry[j]   = entry[j+1];
          far_valid[j]   = entry_valid[j+1];
          far_due[j]     = due_now[j+1];
          far_partial[j] = entry_partial[j+1];
        end
        far_place[j]  = place[j+1];
        near_place[j] = place[j];
      end
    end
  end

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      entry_next[j]         = entry[j];
      entry_valid_next[j]   = entry_valid[j];
      entry_due_next[j]     = due_now[j];
      entry_partial_next[j] = entry_partial[j];

      if (insert && !shift_down) begin
        if (place[j]) begin
          if (j == 0 || !place[j-1]) begin
            entry_next[j]         = in_single;
            entry_valid_next[j]   = 1'b1;
            entry_due_next[j]     = in_due;
            entry_partial_next[j] = in_partial;
          end else begin
            entry_next[j]         = entry[j-1];
            entry_valid_next[j]   = entry_valid[j-1];
            entry_due_next[j]     = due_now[j-1];
            entry_partial_next[j] = entry_partial[j-1];
          end
        end
      end else if (insert && shift_down) begin
        if (!far_place[j]) begin
          entry_next[j]         = far_entry[j];
          entry_valid_next[j]   = far_valid[j];
          entry_due_next[j]     = far_due[j];
          entry_partial_next[j] = far_partial[j];
        end else if (!near_place[j]) begin
          entry_next[j]         = in_single;
          entry_valid_next[j]   = 1'b1;
          entry_due_next[j]     = in_due;
          entry_partial_next[j] = in_partial;
        end else begin
          entry_next[j]         = near_entry[j];
          entry_valid_next[j]   = near_valid[j];
          entry_due_next[j]     = near_due[j];
          entry_partial_next[j] = near_partial[j];
        end
      end else if (shift_down) begin
        entry_next[j]         = far_entry[j];
        entry_valid_next[j]   = far_valid[j];
        entry_due_next[j]     = far_due[j];
        entry_partial_next[j] = far_partial[j];
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (!rst_n || cmd.time_load) begin
      entry_valid <= '0;
      entry_due   <= '0;
    end else begin
      entry_valid <= entry_valid_next;
      entry_due   <= entry_due_next & entry_valid_next;
    end
  end

  always_ff @(posedge single_clk) begin
    if (insert || shift_down) begin
      entry         <= entry_next;
      entry_partial <= entry_partial_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Pair check of the two oldest entries
  // ---------------------------------------------------------------------------
  // Loaded in the clock after entry 0 or 1 is written, and valid from the
  // clock after that unless they were written again.
  logic [BLOCK_W-1:0]  opener_block;
  logic [BLOCK_W-1:0]  candidate_block;
  logic                pair_adjacent;
  time_t               pair_gap;
  logic                pair_near;
  logic [ENERGY_W:0]   pair_sum;
  logic                pair_in_window;
  logic                pair_match;
  logic                check_load;

  assign opener_block    = entry[0].crystal[LOCAL_XTAL_W-1:XTAL_W];
  assign candidate_block = entry[1].crystal[LOCAL_XTAL_W-1:XTAL_W];
  assign pair_adjacent   = opener_block != candidate_block
      && (cfg.ics_adj[opener_block][candidate_block] || cfg.ics_adj[candidate_block][opener_block]);

  assign pair_gap  = entry[1].ts - entry[0].ts;
  assign pair_near = pair_gap <= time_t'({cfg.ics_window, FRAC_W'(0)});

  assign pair_sum       = {1'b0, entry[0].energy} + {1'b0, entry[1].energy};
  assign pair_in_window = pair_sum >= {1'b0, cfg.e_low} && pair_sum <= {1'b0, cfg.e_high};

  assign pair_match = entry_partial[0] && entry_valid[1] && entry_partial[1] && pair_adjacent
      && pair_near && pair_in_window;
  assign check_load = head_changed && !head_write && entry_valid[0];

  always_ff @(posedge gclk) begin
    if (!rst_n || cmd.time_load) begin
      head_changed <= 1'b0;
      check_valid  <= 1'b0;
      pair_join    <= 1'b0;
    end else begin
      head_changed <= head_write;
      if (head_write) begin
        check_valid <= 1'b0;
        pair_join   <= 1'b0;
      end else if (check_load) begin
        check_valid <= 1'b1;
        pair_join   <= pair_match;
      end
    end
  end

  // recovered single, the larger deposit names the crystal
  always_ff @(posedge single_clk) begin
    if (check_load && pair_match) begin
      joined_energy <= pair_sum[ENERGY_W-1:0];
      if (entry[1].energy > entry[0].energy) begin
        joined_crystal <= entry[1].crystal;
        joined_layer   <= entry[1].layer;
      end else begin
        joined_crystal <= entry[0].crystal;
        joined_layer   <= entry[0].layer;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  always_ff @(posedge gclk) begin
    if (!rst_n || cmd.time_load) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= singles.valid;
    end
  end

  always_ff @(posedge single_clk) begin
    if (singles.valid) begin
      in_single  <= singles.data;
      in_partial <= singles.partial;
    end
  end

  // ---------------------------------------------------------------------------
  // Release threshold and watermark deadline
  // ---------------------------------------------------------------------------
  // The threshold is registered one clock ahead, so each entry compare is the
  // only 56-bit compare in its path.
  always_ff @(posedge gclk) begin
    if (!rst_n || cmd.time_load) begin
      release_time_valid <= 1'b0;
    end else begin
      release_time_valid <= 1'b1;
    end
    release_coarse <= now - COARSE_W'(cfg.sort_latency);
  end

  assign release_time = coarse_to_time(release_coarse);

  // The deadline is armed in the clock after reset or a time load, when a
  // single leaves, and when it falls due while watermarks may still go out.
  // Stopped and drained, a due deadline lapses instead, and the next RUN rise
  // arms it again.
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= cfg.run;
    end
  end

  assign run_rise = cfg.run && !run_q;
  assign wm_live = cfg.run || draining;
  assign wm_arm   = wm_start || (run_rise && !wm_deadline_valid) || release_beat
                 || (wm_deadline_due && wm_live);

  always_ff @(posedge gclk) begin
    if (!rst_n || cmd.time_load) begin
      wm_start          <= 1'b1;
      wm_deadline_valid <= 1'b0;
      wm_request        <= 1'b0;
    end else begin
      wm_start <= 1'b0;
      if (wm_arm) begin
        wm_deadline_valid <= 1'b1;
      end else if (wm_deadline_due) begin
        wm_deadline_valid <= 1'b0;
      end
      wm_request <= wm_deadline_due;
    end
  end

  always_ff @(posedge gclk) begin
    if (wm_arm) begin
      wm_deadline <= now + COARSE_W'(cfg.wm_interval);
    end
  end

  // ---------------------------------------------------------------------------
  // Watermark candidate
  // ---------------------------------------------------------------------------
  // min(now - L, oldest held), where the oldest held may still sit in the input
  // register. The three compares run in parallel.
  logic head_below;
  logic in_below;
  logic in_before_head;

  assign head_below     = time_lt(entry[0].ts, release_time);
  assign in_below       = time_lt(in_single.ts, release_time);
  assign in_before_head = time_lt(in_single.ts, entry[0].ts);

  always_ff @(posedge gclk) begin
    if (!rst_n || cmd.time_load) begin
      wm_candidate_valid <= 1'b0;
    end else begin
      wm_candidate_valid <= wm_request && release_time_valid;
    end
  end

  always_ff @(posedge gclk) begin
    if (wm_request) begin
      if (in_valid && in_below && (!entry_valid[0] || in_before_head)) begin
        wm_candidate <= in_single.ts;
      end else if (entry_valid[0] && head_below) begin
        wm_candidate <= entry[0].ts;
      end else begin
        wm_candidate <= release_time;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output and last beat
  // ---------------------------------------------------------------------------
  always_ff @(posedge gclk) begin
    if (!rst_n || cmd.time_load) begin
      out_valid  <= 1'b0;
      last_valid <= 1'b0;
    end else begin
      out_valid <= release_beat || wm_emit;
      if (release_beat || wm_emit) begin
        last_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (release_beat) begin
      out_beat.wm <= drop;
      if (join_now) begin
        out_beat.single.ts      <= entry[0].ts;
        out_beat.single.crystal <= joined_crystal;
        out_beat.single.layer   <= joined_layer;
        out_beat.single.energy  <= joined_energy;
      end else if (drop) begin
        out_beat.single.ts      <= opener_ts;
        out_beat.single.crystal <= '0;
        out_beat.single.layer   <= 1'b0;
        out_beat.single.energy  <= '0;
      end else begin
        out_beat.single <= passthrough ? in_single : entry[0];
      end
      last_time <= opener_ts;
    end else if (wm_emit) begin
      out_beat.wm             <= 1'b1;
      out_beat.single.ts      <= wm_candidate;
      out_beat.single.crystal <= '0;
      out_beat.single.layer   <= 1'b0;
      out_beat.single.energy  <= '0;
      last_time               <= wm_candidate;
    end
  end

  assign sorted.valid = out_valid;
  assign sorted.data  = out_beat;

  // ---------------------------------------------------------------------------
  // Counters and status
  // ---------------------------------------------------------------------------
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      late_q      <= 1'b0;
      early_q     <= 1'b0;
      recovered_q <= 1'b0;
      unpaired_q  <= 1'b0;
    end else begin
      late_q      <= late;
      early_q     <= early;
      recovered_q <= join_now;
      unpaired_q  <= drop;
    end
  end

  assign inc_sort_late     = cnt_inc_t'(late_q);
  assign inc_sort_early    = cnt_inc_t'(early_q);
  assign inc_ics_recovered = cnt_inc_t'(recovered_q);
  assign inc_ics_unpaired  = cnt_inc_t'(unpaired_q);

  // Drain watermarks to come
  // The flag takes out_valid to cover its own clock of lag, since draining
  // changes only in or just after a beat clock. Its inputs change only after
  // an edge of the gated clock, so the gate opens for the flag in the clock
  // after, when its next value differs. On the free clock it would be the
  // only register there, and the clock tree would balance it with a chain
  // of buffers that toggles in every clock.
  assign drain_busy_next = draining || out_valid;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      drain_busy <= 1'b0;
    end else begin
      drain_busy <= drain_busy_next;
    end
  end

  assign idle = !in_valid && !entry_valid[0] && !out_valid && !(drain_busy && !cfg.run);

endmodule
