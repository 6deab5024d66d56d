// =============================================================================
// brg_live.sv : per-crystal live time over aligned frames
// =============================================================================

module brg_live
  import brg_pkg::*;
#(
    // smaller count RAMs serve the formal proof
    parameter int WORDS           = LT_WORDS,
    // narrow randoms counts let testbenches reach saturation
    parameter int RANDOMS_COUNT_W = RS_COUNT_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             cg_open,
    input  logic             test_cg_en,
    // The unit reads a few fields of the shared configuration and of the
    // merged beat.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t             cfg,
    input  coarse_t          now,
           brg_merge_if.dst  merged,
    /* verilator lint_on UNUSEDSIGNAL */
           brg_dead_if.dst   dead,
    // units 0 to 7 idle
    input  logic             stream_idle,
           brg_live_if.src   live,
    output cnt_inc_t         inc_lt_frames,
    output cnt_inc_t         inc_lt_saturated,
    output cnt_inc_t         inc_lt_drop,
    output logic             idle
);

  // ---------------------------------------------------------------------------
  // Sizes, states and records
  // ---------------------------------------------------------------------------
  localparam int DEAD_IDX_W   = BLOCK_W;
  localparam int MEAS_STATE_W = 2;

  // LT_LOG2 is used clamped to LT_LOG2_MIN to LT_LOG2_MAX. Its top bit is
  // then set, the offset mask is set below LT_LOG2_MIN and clear from
  // LT_LOG2_MAX up, and frame bounds are multiples of 2^LT_LOG2_MIN. The
  // registers hold only the bits that can change.
  localparam int LOG2_HELD_W = LT_LOG2_W - 1;
  localparam int MASK_HELD_W = LT_LOG2_MAX - LT_LOG2_MIN;
  localparam int BOUND_W     = COARSE_W - LT_LOG2_MIN;

  typedef logic [LT_LOG2_W-1:0]   log2_t;
  typedef logic [LOG2_HELD_W-1:0] log2_held_t;
  typedef logic [MASK_HELD_W-1:0] mask_held_t;
  typedef logic [BOUND_W-1:0]     bound_t;
  typedef logic [WINDOW_W-1:0]    window_t;
  typedef logic [LT_FRAME_W-1:0]  frame_t;

  if (LT_LOG2_MIN < 2 ** LOG2_HELD_W || LT_LOG2_MAX >= 2 ** LT_LOG2_W) begin : g_log2_check
    $error("brg_live: the clamped LT_LOG2 values must all have the top bit set");
  end

  typedef enum logic [MEAS_STATE_W-1:0] {
    MEAS_CLOSED,
    MEAS_WAITING,
    MEAS_OPEN
  } meas_state_e;

  function automatic log2_t clamp_log2(input log2_t log2);
    if (log2 < log2_t'(LT_LOG2_MIN)) begin
      return log2_t'(LT_LOG2_MIN);
    end
    if (log2 > log2_t'(LT_LOG2_MAX)) begin
      return log2_t'(LT_LOG2_MAX);
    end
    return log2;
  endfunction

  // full values of the held fields
  function automatic log2_t log2_of(input log2_held_t held);
    return {1'b1, held};
  endfunction

  function automatic coarse_t mask_of(input mask_held_t held);
    return {(COARSE_W - LT_LOG2_MAX)'(0), held, {LT_LOG2_MIN{1'b1}}};
  endfunction

  function automatic coarse_t time_of(input bound_t bound);
    return {bound, LT_LOG2_MIN'(0)};
  endfunction

  function automatic bound_t bound_of(input coarse_t time_value);
    return bound_t'(time_value >> LT_LOG2_MIN);
  endfunction

  // offset bits of a coarse time within its frame
  function automatic coarse_t offset_mask(input log2_t log2);
    coarse_t mask;
    for (int i = 0; i < COARSE_W; i++) begin
      mask[i] = (i < int'(log2));
    end
    return mask;
  endfunction

  // the frame length F, one bit above the offset mask
  function automatic coarse_t frame_length(input coarse_t mask);
    return {mask[COARSE_W-2:0], 1'b1} & ~mask;
  endfunction

  // parity of the frame that holds a time
  function automatic logic parity_of(input coarse_t time_value, input coarse_t mask);
    return |(time_value & frame_length(mask));
  endfunction

  // k mod 4 of the frame that holds a time
  function automatic frame_t frame_of(input coarse_t time_value, input coarse_t mask);
    coarse_t length;
    length = frame_length(mask);
    return {|(time_value & {length[COARSE_W-2:0], 1'b0}), |(time_value & length)};
  endfunction

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  logic gclk;
  logic activity;

  brg_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (activity || cg_open),
      .test_enable(test_cg_en),
      .gclk       (gclk)
  );

  // ---------------------------------------------------------------------------
  // RUN edges
  // ---------------------------------------------------------------------------
  // run_q sits behind the gate. A change of RUN opens it, so no edge is missed.
  logic run_q;
  logic run_rise;
  logic run_fall;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= cfg.run;
    end
  end

  assign run_rise = cfg.run && !run_q;
  assign run_fall = !cfg.run && run_q;

  // ---------------------------------------------------------------------------
  // Measurement
  // ---------------------------------------------------------------------------
  meas_state_e meas_state;
  log2_held_t  meas_log2_q;
  log2_t       meas_log2;
  mask_held_t  meas_mask_q;
  coarse_t     meas_mask;
  log2_held_t  wait_log2_q;
  log2_t       wait_log2;
  logic        meas_randoms;
  logic        wait_randoms;
  window_t     meas_window;
  window_t     wait_window;
  coarse_t     open_time;
  logic        unit_busy;
  logic        start_request;
  logic        open_now;
  logic        close_armed;
  logic        close_frame;
  logic        close_past;
  logic        close_stop;
  logic        close_ready;
  logic        meas_close;
  log2_t       open_log2;
  coarse_t     open_mask;
  logic        open_randoms;
  window_t     open_window;
  logic        frame_open;
  bound_t      frame_start_q;
  bound_t      frame_end_q;
  coarse_t     frame_end;
  frame_t      frame_number;
  logic        frame_opened;
  bound_t      span_end_q;
  coarse_t     span_end;

  assign meas_log2 = log2_of(meas_log2_q);
  assign meas_mask = mask_of(meas_mask_q);
  assign wait_log2 = log2_of(wait_log2_q);
  assign frame_end = time_of(frame_end_q);
  assign span_end  = time_of(span_end_q);

  // LT_EN, LT_LOG2, RS_EN and WINDOW are taken at the RUN rise, also when the
  // opening waits.
  assign start_request = run_rise && cfg.lt_enable && (meas_state == MEAS_CLOSED);
  assign open_now      = cfg.run && !unit_busy
                       && (start_request || (meas_state == MEAS_WAITING));
  assign open_log2     = (meas_state == MEAS_WAITING) ? wait_log2 : clamp_log2(cfg.lt_log2);
  assign open_mask     = offset_mask(open_log2);
  assign open_randoms  = (meas_state == MEAS_WAITING) ? wait_randoms : cfg.rs_enable;
  assign open_window   = (meas_state == MEAS_WAITING) ? wait_window : cfg.window;

  // ---------------------------------------------------------------------------
  // Frame that holds now, for openings
  // ---------------------------------------------------------------------------
  // A local single up to 8 periods ahead of now can end a frame before now
  // leaves it. A RUN rise in those clocks opens the frame after it, because
  // the ended frame waits for its sweep. The rise also reopens when a beat
  // decided in its own clock ends the frame without a successor.
  logic    reopen_now;
  logic    reopen_next;
  logic    frame_gone;
  coarse_t now_mask;
  coarse_t now_frame_start;
  coarse_t now_frame_end;
  frame_t  now_frame;

  assign reopen_now      = run_rise && (meas_state == MEAS_OPEN) && frame_gone;
  assign reopen_next     = coarse_lt(now, frame_end);
  assign now_mask        = (meas_state == MEAS_OPEN) ? meas_mask : open_mask;
  assign now_frame_start = now & ~now_mask;
  assign now_frame_end   = (now | now_mask) + 1'b1;
  assign now_frame       = frame_of(now, now_mask);

  // ---------------------------------------------------------------------------
  // Merged beats
  // ---------------------------------------------------------------------------
  logic                    meas_active;
  coarse_t                 merged_time;
  logic                    merged_local;
  logic [SECTOR_W-1:0]     merged_offset;
  logic                    merged_remote;
  logic                    beat_capture;
  logic                    beat_wake;
  logic                    beat_valid;
  logic                    beat_local;
  coarse_t                 beat_time;
  logic [LOCAL_XTAL_W-1:0] beat_crystal;
  logic                    beat_remote;
  logic [IMPORT_W-1:0]     beat_import;

  assign merged_time  = merged.data.single.ts[TIME_W-1:FRAC_W];
  assign merged_local = !merged.data.wm && (merged.data.origin == '0);
  assign meas_active  = (meas_state == MEAS_OPEN) || ((meas_state == MEAS_WAITING) && cfg.run);

  // import singles that pass the OWNED and FAN tests of the randoms counts
  assign merged_offset = merged.data.single.crystal[CRYSTAL_W-1-:SECTOR_W] - cfg.sector_id;
  assign merged_remote = !merged.data.wm && (merged.data.origin != '0) && merged.data.owned
                       && cfg.fan[merged_offset];

  // Only local singles, counted import singles and beats that end the frame
  // open the gate, so the watermarks of an idle stream pass unseen. Another
  // beat is taken only in a clock that opens the measurement or the frame,
  // because whether it met an open gate otherwise depends on the gate setting.
  assign beat_wake = merged.valid && meas_active
                   && (merged_local || (merged_remote && meas_randoms && (meas_state == MEAS_OPEN))
                       || (frame_open && !coarse_lt(merged_time, frame_end)));
  assign beat_capture = merged.valid
                      && (beat_wake || ((meas_active || start_request) && (run_rise || open_now)));

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= beat_capture;
    end
  end

  always_ff @(posedge gclk) begin
    if (beat_capture) begin
      beat_local   <= merged_local;
      beat_time    <= merged_time;
      beat_crystal <= merged.data.single.crystal[LOCAL_XTAL_W-1:0];
    end
  end

  // The randoms fields load only when the decision clock will find the
  // measurement open with RS_EN, and the import index only for an import
  // single the counts take. meas_randoms is taken at the opening, so its next
  // value is used.
  logic randoms_next;
  logic randoms_capture;

  assign randoms_next    = open_now ? open_randoms : meas_randoms;
  assign randoms_capture = beat_capture && randoms_next
                         && (open_now || (meas_state == MEAS_OPEN));

  always_ff @(posedge gclk) begin
    if (randoms_capture) begin
      beat_remote <= merged_remote;
    end
    if (randoms_capture && merged_remote) begin
      beat_import <= IMPORT_W'(merged.data.origin - 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Frame ends
  // ---------------------------------------------------------------------------
  // run_past: RUN was set in a clock with now at or past the open frame's end,
  // which moved the span deadline beyond it. A beat is decided in the clock
  // after its arrival, so run_q holds RUN of the arrival clock.
  logic    run_past;
  logic    beat_ends;
  logic    beat_follows;
  logic    frame_ends;
  logic    frame_shut;
  coarse_t meas_length;
  logic    single_seen;
  logic    single_counted;
  logic    single_parity;
  logic    single_push;
  logic    single_drop;
  logic    inc_full;
  logic    inc_empty;

  assign meas_length   = frame_length(meas_mask);
  assign run_past      = coarse_lt(frame_end, span_end);
  assign beat_ends     = beat_valid && (meas_state == MEAS_OPEN) && frame_open
                       && !coarse_lt(beat_time, frame_end);
  assign beat_follows  = run_q || run_past;

  // The drain close ends the open frame. When now had already passed its end
  // with RUN set, the close first ends it as that frame's end beat would, and
  // closes in the next clock with the frame that follows.
  // stream_idle arrives late from the other units. The close terms are formed
  // without it, and it is applied in the last gate of each. A held beat blocks
  // the close, so beat_ends is clear whenever a close term is set.
  assign close_armed   = (meas_state == MEAS_OPEN) && !cfg.run && !beat_valid;
  assign close_frame   = close_armed && frame_open;
  assign close_past    = close_frame && run_past;
  assign close_stop    = close_armed && !(frame_open && run_past);

  assign close_ready   = close_armed && stream_idle;
  assign meas_close    = close_stop && stream_idle;
  assign frame_ends    = beat_ends || (close_frame && stream_idle);
  assign frame_shut    = (beat_ends && !beat_follows) || (close_frame && !run_past && stream_idle);

  // RUN is set wherever frame_gone is used, so no close ends the frame there
  assign frame_gone    = !frame_open || (beat_ends && !beat_follows);

  assign single_seen    = beat_valid && beat_local;
  assign single_counted = (meas_state == MEAS_OPEN) && (beat_ends ? beat_follows : frame_open);
  assign single_parity  = frame_number[0] ^ beat_ends;
  assign single_push    = single_seen && single_counted && !inc_full;
  assign single_drop    = single_seen && !single_push;

  // randoms counts: local singles the crystal counts take, and counted
  // import singles of the frame
  logic randoms_request;

  assign randoms_request = meas_randoms
                         && (single_push || (beat_valid && beat_remote && single_counted));

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      meas_state   <= MEAS_CLOSED;
      frame_open   <= 1'b0;
      meas_randoms <= 1'b0;
      wait_randoms <= 1'b0;
    end else begin
      if (start_request) begin
        wait_randoms <= cfg.rs_enable;
      end
      if (open_now) begin
        meas_randoms <= open_randoms;
      end

      unique case (meas_state)
        MEAS_CLOSED: begin
          if (open_now) begin
            meas_state <= MEAS_OPEN;
          end else if (start_request) begin
            meas_state <= MEAS_WAITING;
          end
        end
        MEAS_WAITING: begin
          if (!cfg.run) begin
            meas_state <= MEAS_CLOSED;
          end else if (open_now) begin
            meas_state <= MEAS_OPEN;
          end
        end
        MEAS_OPEN: begin
          if (meas_close) begin
            meas_state <= MEAS_CLOSED;
          end
        end
        default: meas_state <= MEAS_CLOSED;
      endcase

      if (open_now || reopen_now) begin
        frame_open <= 1'b1;
      end else if (frame_shut) begin
        frame_open <= 1'b0;
      end
    end
  end

  // A load takes the frame that holds now. Any other step moves to the frame
  // that follows.
  logic frame_load;
  logic frame_step_early;
  logic frame_step;

  assign frame_load       = open_now || (reopen_now && !reopen_next);
  assign frame_step_early = frame_load || reopen_now || (beat_ends && beat_follows);
  assign frame_step       = frame_step_early || (close_past && stream_idle);

  always_ff @(posedge gclk) begin
    if (start_request) begin
      wait_log2_q <= LOG2_HELD_W'(clamp_log2(cfg.lt_log2));
      wait_window <= cfg.window;
    end
    if (open_now) begin
      meas_log2_q <= LOG2_HELD_W'(open_log2);
      meas_mask_q <= open_mask[LT_LOG2_MAX-1:LT_LOG2_MIN];
      meas_window <= open_window;
      open_time   <= now;
    end

    if (frame_step) begin
      frame_start_q <= frame_load ? bound_of(now_frame_start) : frame_end_q;
      frame_end_q   <= frame_load ? bound_of(now_frame_end) : bound_of(frame_end + meas_length);
      frame_number  <= frame_load ? now_frame : frame_number + 1'b1;
      frame_opened  <= frame_load || reopen_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Span
  // ---------------------------------------------------------------------------
  // The span deadline is the end of the frame that holds now. It is armed at
  // the opening and at each RUN rise, and moves at each crossing.
  coarse_t                      segment_start;
  logic                         span_due;
  logic                         span_close;
  logic                         span_add;
  logic                         span_parity;
  logic [LT_SPAN_W-1:0]         span_delta;
  logic [1:0][LT_SPAN_W-1:0]    span_count;
  logic                         span_take;
  logic [LT_SPAN_W-1:0]         span_snapshot;
  logic                         sweep_parity;

  assign span_due   = (meas_state == MEAS_OPEN) && cfg.run && !run_rise
                    && !coarse_lt(now, span_end);
  assign span_close = run_fall && (meas_state == MEAS_OPEN);

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      span_add <= 1'b0;
    end else begin
      span_add <= span_due || span_close;
    end
  end

  always_ff @(posedge gclk) begin
    if (open_now || (run_rise && (meas_state == MEAS_OPEN))) begin
      span_end_q    <= bound_of(now_frame_end);
      segment_start <= now;
    end else if (span_due) begin
      span_end_q    <= bound_of(span_end + meas_length);
      segment_start <= span_end;
    end

    if (span_due) begin
      span_delta  <= span_end[LT_SPAN_W-1:0] - segment_start[LT_SPAN_W-1:0];
      span_parity <= parity_of(segment_start, meas_mask);
    end else if (span_close) begin
      span_delta  <= now[LT_SPAN_W-1:0] - segment_start[LT_SPAN_W-1:0];
      span_parity <= parity_of(segment_start, meas_mask);
    end
  end

  // the sweep start takes the span of its parity and zeroes it
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      span_count <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (span_take && (sweep_parity == p[0])) begin
          span_count[p] <= (span_add && (span_parity == p[0])) ? span_delta : '0;
        end else if (span_add && (span_parity == p[0])) begin
          span_count[p] <= span_count[p] + span_delta;
        end
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (span_take) begin
      span_snapshot <= span_count[sweep_parity];
    end
  end

  // ---------------------------------------------------------------------------
  // Dead strobes
  // ---------------------------------------------------------------------------
  logic                                         dead_open;
  coarse_t                                      dead_threshold;
  logic                                         dead_take;
  logic                                         dead_add;
  logic                                         dead_parity;
  logic [NUM_BLOCKS-1:0][DEAD_AMOUNT_W-1:0]     dead_amount;
  logic [1:0][NUM_BLOCKS-1:0][LT_DEAD_W-1:0]    dead_count;
  logic [NUM_BLOCKS-1:0][LT_DEAD_W-1:0]         dead_sum;
  logic                                         dead_read;
  logic [DEAD_IDX_W-1:0]                        dead_index;

  // amounts from before the opening clock are not counted
  assign dead_open      = (meas_state == MEAS_OPEN) || open_now;
  assign dead_threshold = (meas_state == MEAS_OPEN) ? open_time : now;
  assign dead_take      = dead.valid && dead_open && !coarse_lt(dead.coarse, dead_threshold);

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      dead_add <= 1'b0;
    end else begin
      dead_add <= dead_take;
    end
  end

  always_ff @(posedge gclk) begin
    if (dead_take) begin
      dead_amount <= dead.amount;
      dead_parity <= parity_of(dead.coarse, now_mask);
    end
  end

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_dead_sum
    assign dead_sum[b] = dead_count[dead_parity][b] + LT_DEAD_W'(dead_amount[b]);
  end

  // the sweep reads a count as it writes the block's dead word, and zeroes it
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      dead_count <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        for (int b = 0; b < NUM_BLOCKS; b++) begin
          if (dead_read && (sweep_parity == p[0]) && (dead_index == DEAD_IDX_W'(b))) begin
            dead_count[p][b] <= (dead_add && (dead_parity == p[0]))
                              ? LT_DEAD_W'(dead_amount[b]) : '0;
          end else if (dead_add && (dead_parity == p[0])) begin
            dead_count[p][b] <= dead_sum[b];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Count RAM
  // ---------------------------------------------------------------------------
  logic                  sweep_start;
  logic                  pair_pop;
  logic                  pair_valid;
  logic [ LT_PAIR_W-1:0] pair_index;
  logic [LT_COUNT_W-1:0] pair_odd;
  logic [LT_COUNT_W-1:0] pair_even;
  logic                  pairs_done;
  logic                  count_saturated;
  logic                  counts_busy;

  brg_live_counts #(
      .WORDS(WORDS)
  ) u_counts (
      .clk            (gclk),
      .rst_n          (rst_n),
      .inc_push       (single_push),
      .inc_crystal    (beat_crystal),
      .inc_parity     (single_parity),
      .inc_full       (inc_full),
      .inc_empty      (inc_empty),
      .sweep_start    (sweep_start),
      .sweep_parity   (sweep_parity),
      .pair_pop       (pair_pop),
      .pair_valid     (pair_valid),
      .pair_index     (pair_index),
      .pair_odd       (pair_odd),
      .pair_even      (pair_even),
      .pairs_done     (pairs_done),
      .count_saturated(count_saturated),
      .busy           (counts_busy)
  );

  // ---------------------------------------------------------------------------
  // Randoms counts
  // ---------------------------------------------------------------------------
  // The request is registered, so it leaves the decision clock's fan-out.
  logic                inc_randoms;
  logic                inc_randoms_parity;
  logic                inc_randoms_local;
  logic [IMPORT_W-1:0] inc_randoms_import;
  logic [ BLOCK_W-1:0] inc_randoms_block;
  logic                scan_start;
  logic                estimate_valid;
  rs_estimate_t        estimate;
  logic                estimate_pop;
  logic                scan_done;
  logic                scan_saturated;
  logic                randoms_busy;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      inc_randoms <= 1'b0;
    end else begin
      inc_randoms <= randoms_request;
    end
  end

  always_ff @(posedge gclk) begin
    if (randoms_request) begin
      inc_randoms_parity <= single_parity;
      inc_randoms_local  <= beat_local;
      inc_randoms_import <= beat_import;
      inc_randoms_block  <= beat_crystal[LOCAL_XTAL_W-1-:BLOCK_W];
    end
  end

  // The randoms gate hangs below the unit gate, which is open in every clock
  // that it is, so the free clock drives a single gate and needs no tree.
  brg_live_randoms #(
      .COUNT_W(RANDOMS_COUNT_W)
  ) u_randoms (
      .clk           (gclk),
      .rst_n         (rst_n),
      .cg_open       (cg_open),
      .test_cg_en    (test_cg_en),
      .inc_valid     (inc_randoms),
      .inc_parity    (inc_randoms_parity),
      .inc_local     (inc_randoms_local),
      .inc_import    (inc_randoms_import),
      .inc_block     (inc_randoms_block),
      .scan_start    (scan_start),
      .scan_parity   (sweep_parity),
      .window        (meas_window),
      .log2          (meas_log2),
      .estimate_valid(estimate_valid),
      .estimate      (estimate),
      .estimate_pop  (estimate_pop),
      .scan_done     (scan_done),
      .scan_saturated(scan_saturated),
      .busy          (randoms_busy)
  );

  // ---------------------------------------------------------------------------
  // Sweep
  // ---------------------------------------------------------------------------
  logic                 frame_done;
  logic                 sweep_busy;
  logic                 sweep_wake;
  logic [LT_DEAD_W-1:0] dead_swept;

  assign span_take  = sweep_start;
  assign dead_swept = dead_count[sweep_parity][dead_index];

  brg_live_sweep u_sweep (
      .clk            (gclk),
      .rst_n          (rst_n),
      .now            (now),
      .job_push       (frame_ends),
      .job_start      (frame_start_q),
      .job_frame      (frame_number),
      .job_opened     (frame_opened),
      .job_stopped    (meas_close),
      .meas_log2      (meas_log2),
      .meas_mask      (meas_mask),
      .meas_window    (meas_window),
      .meas_randoms   (meas_randoms),
      .inc_empty      (inc_empty),
      .sweep_start    (sweep_start),
      .sweep_parity   (sweep_parity),
      .span_snapshot  (span_snapshot),
      .dead_read      (dead_read),
      .dead_index     (dead_index),
      .dead_swept     (dead_swept),
      .pair_pop       (pair_pop),
      .pair_valid     (pair_valid),
      .pair_index     (pair_index),
      .pair_odd       (pair_odd),
      .pair_even      (pair_even),
      .pairs_done     (pairs_done),
      .count_saturated(count_saturated),
      .randoms_busy   (randoms_busy),
      .scan_start     (scan_start),
      .estimate_valid (estimate_valid),
      .estimate       (estimate),
      .estimate_pop   (estimate_pop),
      .scan_done      (scan_done),
      .scan_saturated (scan_saturated),
      .live_valid     (live.valid),
      .live_word      (live.word),
      .live_expired   (live.expired),
      .live_ready     (live.ready),
      .frame_done     (frame_done),
      .busy           (sweep_busy),
      .wake           (sweep_wake)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic frames_strobe;
  logic saturated_strobe;
  logic drop_strobe;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      frames_strobe    <= 1'b0;
      saturated_strobe <= 1'b0;
      drop_strobe      <= 1'b0;
    end else begin
      frames_strobe    <= frame_done;
      saturated_strobe <= count_saturated;
      drop_strobe      <= single_drop;
    end
  end

  assign inc_lt_frames    = cnt_inc_t'(frames_strobe);
  assign inc_lt_saturated = cnt_inc_t'(saturated_strobe);
  assign inc_lt_drop      = cnt_inc_t'(drop_strobe);

  // ---------------------------------------------------------------------------
  // Activity and idle
  // ---------------------------------------------------------------------------
  logic strobes;

  assign unit_busy = counts_busy || sweep_busy || randoms_busy || inc_randoms || dead_add
                   || span_add;
  assign strobes   = frames_strobe || saturated_strobe || drop_strobe;

  assign activity = (cfg.run != run_q) || beat_wake || beat_valid
                  || (dead.valid && dead_open) || dead_add
                  || span_due || span_add || close_ready
                  || ((meas_state == MEAS_WAITING) && !unit_busy)
                  || counts_busy || sweep_wake || randoms_busy || inc_randoms || strobes;

  assign idle = (meas_state == MEAS_CLOSED) && !unit_busy && !beat_valid && !strobes;

endmodule
