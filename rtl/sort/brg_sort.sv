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
  logic                active;

  logic                in_valid;
  single_t             in_single;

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

  time_t               last_time;
  logic                last_valid;

  logic                out_valid;
  beat_t               out_beat;
  logic                late_q;
  logic                early_q;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  assign wm_deadline_due = wm_deadline_valid && !coarse_lt(now, wm_deadline);

  assign active = singles.valid || in_valid || entry_valid[0] || out_valid
      || late_q || early_q || wm_request || wm_candidate_valid || wm_deadline_due
      || wm_start || !release_time_valid || (cfg.run != run_q) || cmd.time_load;

  brg_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (active || cg_open),
      .test_enable(test_cg_en),
      .gclk       (gclk)
  );

  // ---------------------------------------------------------------------------
  // Parallel compares
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0] after_new;
  logic [  DEPTH:0] place;
  logic [DEPTH-1:0] due_now;
  logic             in_due;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      after_new[i] = entry_valid[i] && time_lt(in_single.ts, entry[i].ts);
      place[i]     = !entry_valid[i] || after_new[i];
      due_now[i]   = entry_due[i] || (release_time_valid && time_le(entry[i].ts, release_time));
    end
    place[DEPTH] = 1'b1;
    in_due       = release_time_valid && time_le(in_single.ts, release_time);
  end

  // ---------------------------------------------------------------------------
  // Release, late and watermark decisions
  // ---------------------------------------------------------------------------
  logic  late_by_last;
  logic  late;
  logic  release_due;
  logic  release_full;
  logic  release_now;
  logic  passthrough;
  logic  insert;
  logic  shift_down;
  logic  early;
  logic  wm_emit;
  logic  draining;
  logic  drain_valid;
  time_t drain_until;

  assign late_by_last = in_valid && last_valid && time_lt(in_single.ts, last_time);
  assign release_due = entry_valid[0] && entry_due[0];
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

  always_ff @(posedge gclk) begin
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
  assign early = release_now && !(passthrough ? in_due : entry_due[0]);

  // ---------------------------------------------------------------------------
  // Insertion array
  // ---------------------------------------------------------------------------
  single_t             entry_next       [DEPTH];
  logic    [DEPTH-1:0] entry_valid_next;
  logic    [DEPTH-1:0] entry_due_next;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      entry_next[j]       = entry[j];
      entry_valid_next[j] = entry_valid[j];
      entry_due_next[j]   = due_now[j];

      if (insert && !shift_down) begin
        if (place[j]) begin
          if (j == 0 || !place[j-1]) begin
            entry_next[j]       = in_single;
            entry_valid_next[j] = 1'b1;
            entry_due_next[j]   = in_due;
          end else begin
            entry_next[j]       = entry[j-1];
            entry_valid_next[j] = entry_valid[j-1];
            entry_due_next[j]   = due_now[j-1];
          end
        end
      end else if (insert && shift_down) begin
        if (!place[j+1]) begin
          entry_next[j]       = entry[j+1];
          entry_valid_next[j] = entry_valid[j+1];
          entry_due_next[j]   = due_now[j+1];
        end else if (!place[j]) begin
          entry_next[j]       = in_single;
          entry_valid_next[j] = 1'b1;
          entry_due_next[j]   = in_due;
        end
      end else if (shift_down) begin
        if (j == DEPTH - 1) begin
          entry_valid_next[j] = 1'b0;
          entry_due_next[j]   = 1'b0;
        end else begin
          entry_next[j]       = entry[j+1];
          entry_valid_next[j] = entry_valid[j+1];
          entry_due_next[j]   = due_now[j+1];
        end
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

  always_ff @(posedge gclk) begin
    if (insert || shift_down) begin
      entry <= entry_next;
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

  always_ff @(posedge gclk) begin
    if (singles.valid) begin
      in_single <= singles.data;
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
  assign wm_arm   = wm_start || (run_rise && !wm_deadline_valid) || release_now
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
      out_valid <= release_now || wm_emit;
      if (release_now || wm_emit) begin
        last_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (release_now) begin
      out_beat.wm     <= 1'b0;
      out_beat.single <= passthrough ? in_single : entry[0];
      last_time       <= passthrough ? in_single.ts : entry[0].ts;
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
      late_q  <= 1'b0;
      early_q <= 1'b0;
    end else begin
      late_q  <= late;
      early_q <= early;
    end
  end

  assign inc_sort_late  = cnt_inc_t'(late_q);
  assign inc_sort_early = cnt_inc_t'(early_q);
  assign idle           = !in_valid && !entry_valid[0] && !out_valid;

endmodule
