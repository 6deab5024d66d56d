// =============================================================================
// brg_live_sweep.sv : sweep of ended live-time frames
// =============================================================================

module brg_live_sweep
  import brg_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input coarse_t now,

    // ended frames
    input logic                          job_push,
    input logic [COARSE_W-1:LT_LOG2_MIN] job_start,
    input logic [        LT_FRAME_W-1:0] job_frame,
    input logic                          job_opened,
    input logic                          job_stopped,

    // measurement
    input logic    [LT_LOG2_W-1:0] meas_log2,
    input coarse_t                 meas_mask,
    input logic    [ WINDOW_W-1:0] meas_window,
    input logic                    meas_randoms,

    // span and dead counts
    input  logic                 inc_empty,
    output logic                 sweep_start,
    output logic                 sweep_parity,
    input  logic [LT_SPAN_W-1:0] span_snapshot,
    output logic                 dead_read,
    output logic [  BLOCK_W-1:0] dead_index,
    input  logic [LT_DEAD_W-1:0] dead_swept,

    // pair words
    output logic                  pair_pop,
    input  logic                  pair_valid,
    input  logic [ LT_PAIR_W-1:0] pair_index,
    input  logic [LT_COUNT_W-1:0] pair_odd,
    input  logic [LT_COUNT_W-1:0] pair_even,
    input  logic                  pairs_done,
    input  logic                  count_saturated,

    // randoms words
    input  logic         randoms_busy,
    output logic         scan_start,
    input  logic         estimate_valid,
    input  rs_estimate_t estimate,
    output logic         estimate_pop,
    input  logic         scan_done,
    input  logic         scan_saturated,

    // list mode
    output logic            live_valid,
    output logic [LM_W-1:0] live_word,
    output logic            live_expired,
    input  logic            live_ready,

    // status
    output logic frame_done,
    output logic busy,
    output logic wake
);

  // ---------------------------------------------------------------------------
  // Sizes, states and records
  // ---------------------------------------------------------------------------
  localparam int JOB_DEPTH     = 2;
  localparam int START_DELAY   = 16;
  localparam int SWEEP_STATE_W = 4;

  // Frame starts are multiples of 2^LT_LOG2_MIN, and each deadline lies a
  // fixed offset above one, so only the bits from LT_LOG2_MIN up are held.
  localparam int BOUND_W = COARSE_W - LT_LOG2_MIN;

  typedef logic [LT_FRAME_W-1:0]     frame_t;
  typedef logic [BOUND_W-1:0]        bound_t;
  typedef logic [LIVE_SUBTYPE_W-1:0] subtype_held_t;

  if ((TAG_FRAME | TAG_DEAD | TAG_PAIR | TAG_RANDOMS) >= 2 ** LIVE_SUBTYPE_W) begin : g_subtype_check
    $error("brg_live_sweep: a sweep subtype needs the top subtype bit");
  end

  typedef enum logic [SWEEP_STATE_W-1:0] {
    SWEEP_IDLE,
    SWEEP_SETUP,
    SWEEP_WAIT,
    SWEEP_HEADER,
    SWEEP_DEAD,
    SWEEP_PAIRS,
    SWEEP_SCAN,
    SWEEP_ESTIMATES,
    SWEEP_RANDOMS,
    SWEEP_TRAILER,
    SWEEP_LAST
  } sweep_state_e;

  // an ended frame waiting for or under its sweep
  typedef struct packed {
    bound_t start;
    frame_t frame;
    logic   opened;
    logic   stopped;
  } job_t;

  // ---------------------------------------------------------------------------
  // Ended frames
  // ---------------------------------------------------------------------------
  job_t job_in;
  job_t job;
  logic job_pop;
  logic job_empty;

  assign job_in.start   = job_start;
  assign job_in.frame   = job_frame;
  assign job_in.opened  = job_opened;
  assign job_in.stopped = job_stopped;

  // At most two frames hold counts, the open one and the one being swept, so
  // the job FIFO never fills.
  /* verilator lint_off PINCONNECTEMPTY */
  brg_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH($bits(job_t))
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (job_push),
      .push_data(job_in),
      .full     (),
      .pop      (job_pop),
      .pop_data (job),
      .empty    (job_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Deadlines
  // ---------------------------------------------------------------------------
  sweep_state_e sweep_state;
  coarse_t      job_time;
  bound_t       start_deadline_q;
  bound_t       expire_deadline_q;
  coarse_t      start_deadline;
  coarse_t      expire_deadline;
  coarse_t      start_offset;
  coarse_t      expire_offset;
  logic         start_due;
  logic         start_ready;
  logic         expired;

  // (k + 1) F + 16 and (k + 2) F - 8192 from the frame start k F. Both
  // compares are registered, so the sweep starts a clock after its deadline
  // and the expiry deadline is held one below. A frame that the drain ended
  // has all its span and dead amounts, and is swept without the wait. The
  // frame start has no bits below LT_LOG2_MIN, so there a deadline takes those
  // of its offset, which are the same at every LT_LOG2.
  assign start_offset    = ({meas_mask[COARSE_W-2:0], 1'b1} & ~meas_mask) | coarse_t'(START_DELAY);
  assign expire_offset   = {meas_mask[COARSE_W-2:0], 1'b1} & ~coarse_t'(LT_DEADLINE_MARGIN);
  assign job_time        = {job.start, LT_LOG2_MIN'(0)};
  assign start_deadline  = {start_deadline_q, start_offset[LT_LOG2_MIN-1:0]};
  assign expire_deadline = {expire_deadline_q, expire_offset[LT_LOG2_MIN-1:0]};
  assign start_due       = !coarse_lt(now, start_deadline);

  always_ff @(posedge clk) begin
    if (sweep_state == SWEEP_SETUP) begin
      start_deadline_q  <= job.start + start_offset[COARSE_W-1:LT_LOG2_MIN];
      expire_deadline_q <= job.start + expire_offset[COARSE_W-1:LT_LOG2_MIN];
    end
  end

  // ---------------------------------------------------------------------------
  // Output word
  // ---------------------------------------------------------------------------
  logic                        out_valid;
  logic [LIVE_WORD_HELD_W-1:0] out_word;
  logic                        out_pair;
  logic                        out_estimate;
  logic                        out_moves;
  logic                        out_free;
  logic                        out_load;
  logic [LIVE_WORD_HELD_W-1:0] out_next;
  logic [ LT_PAIR_COUNT_W-1:0] pairs_written;
  logic [ LT_PAIR_COUNT_W-1:0] pairs_lost;
  logic                        frame_saturated;
  logic [ RS_WORD_COUNT_W-1:0] estimates_written;
  logic [ RS_WORD_COUNT_W-1:0] estimates_lost;
  logic                        randoms_saturated;

  assign sweep_parity = job.frame[0];
  assign sweep_start  = (sweep_state == SWEEP_WAIT) && start_ready && inc_empty;
  assign out_moves    = out_valid && (live_ready || expired);
  assign out_free     = !out_valid || out_moves;
  assign dead_read    = (sweep_state == SWEEP_DEAD) && out_free;
  assign pair_pop     = (sweep_state == SWEEP_PAIRS) && out_free && pair_valid;
  assign scan_start   = (sweep_state == SWEEP_SCAN) && !randoms_busy;
  assign estimate_pop = (sweep_state == SWEEP_ESTIMATES) && out_free && estimate_valid;
  assign job_pop      = (sweep_state == SWEEP_LAST) && out_moves;

  always_comb begin
    out_load                                  = 1'b0;
    out_next                                  = '0;
    out_next[TAG_SUBTYPE_LSB+:LIVE_SUBTYPE_W] = subtype_held_t'(TAG_FRAME);
    out_next[LT_FRAME_LSB+:LT_FRAME_W]        = job.frame;
    unique case (sweep_state)
      SWEEP_HEADER: begin
        out_load                             = out_free;
        out_next[LT_OPEN_BIT]                = job.opened;
        out_next[LT_STOP_BIT]                = job.stopped;
        out_next[LT_LOG2_LSB+:LT_LOG2_W]     = meas_log2;
        out_next[LT_WINDOW_LSB+:LT_WINDOW_W] = LT_WINDOW_W'(meas_window - 1'b1);
        out_next[COARSE_W-1:0]               = job_time;
      end
      SWEEP_DEAD: begin
        out_load                                  = out_free;
        out_next[TAG_SUBTYPE_LSB+:LIVE_SUBTYPE_W] = subtype_held_t'(TAG_DEAD);
        out_next[LT_BLOCK_LSB+:BLOCK_W]           = dead_index;
        out_next[LT_DEAD_W-1:0]                   = dead_swept;
      end
      SWEEP_PAIRS: begin
        out_load                                  = pair_pop;
        out_next[TAG_SUBTYPE_LSB+:LIVE_SUBTYPE_W] = subtype_held_t'(TAG_PAIR);
        out_next[LT_PAIR_LSB+:LT_PAIR_W]          = pair_index;
        out_next[LT_ODD_LSB+:LT_COUNT_W]          = pair_odd;
        out_next[LT_COUNT_W-1:0]                  = pair_even;
      end
      SWEEP_ESTIMATES: begin
        out_load                                  = estimate_pop;
        out_next[TAG_SUBTYPE_LSB+:LIVE_SUBTYPE_W] = subtype_held_t'(TAG_RANDOMS);
        out_next[RS_SATURATED_BIT]                = estimate.saturated;
        out_next[RS_BLOCK_LSB+:BLOCK_W]           = estimate.block;
        out_next[RS_IMPORT_LSB+:IMPORT_W]         = estimate.import_index;
        out_next[RS_REMOTE_LSB+:BLOCK_W]          = estimate.remote;
        out_next[RS_EXP_LSB+:RS_EXP_W]            = estimate.exponent;
        out_next[RS_MANT_W-1:0]                   = estimate.mantissa;
      end
      SWEEP_RANDOMS: begin
        out_load                                  = !out_valid;
        out_next[TAG_SUBTYPE_LSB+:LIVE_SUBTYPE_W] = subtype_held_t'(TAG_RANDOMS);
        out_next[RS_END_BIT]                      = 1'b1;
        out_next[RS_SATURATED_BIT]                = randoms_saturated;
        out_next[RS_LOST_LSB+:RS_WORD_COUNT_W]    = estimates_lost;
        out_next[RS_WRITTEN_LSB+:RS_WORD_COUNT_W] = estimates_written;
      end
      SWEEP_TRAILER: begin
        out_load                                  = !out_valid;
        out_next[LT_TRAILER_BIT]                  = 1'b1;
        out_next[LT_SATURATED_BIT]                = frame_saturated;
        out_next[LT_LOST_LSB+:LT_PAIR_COUNT_W]    = pairs_lost;
        out_next[LT_WRITTEN_LSB+:LT_PAIR_COUNT_W] = pairs_written;
        out_next[LT_SPAN_W-1:0]                   = span_snapshot;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sweep state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_state <= SWEEP_IDLE;
      out_valid   <= 1'b0;
      expired     <= 1'b0;
      start_ready <= 1'b0;
    end else begin
      // The expiry clears as the sweep ends, because the gate of an idle
      // sweep is shut and the flag would otherwise hold until the next job.
      expired <= (sweep_state != SWEEP_IDLE) && (sweep_state != SWEEP_SETUP) && !job_pop
               && !coarse_lt(now, expire_deadline);
      start_ready <= (sweep_state == SWEEP_WAIT) && (start_due || job.stopped);

      unique case (sweep_state)
        SWEEP_IDLE:      if (!job_empty) sweep_state <= SWEEP_SETUP;
        SWEEP_SETUP:     sweep_state <= SWEEP_WAIT;
        SWEEP_WAIT:      if (sweep_start) sweep_state <= SWEEP_HEADER;
        SWEEP_HEADER:    if (out_free) sweep_state <= SWEEP_DEAD;
        SWEEP_DEAD:      if (out_free && (dead_index == '1)) sweep_state <= SWEEP_PAIRS;
        SWEEP_PAIRS: begin
          if (pairs_done) sweep_state <= meas_randoms ? SWEEP_SCAN : SWEEP_TRAILER;
        end
        SWEEP_SCAN:      if (scan_start) sweep_state <= SWEEP_ESTIMATES;
        SWEEP_ESTIMATES: if (scan_done) sweep_state <= SWEEP_RANDOMS;
        SWEEP_RANDOMS:   if (!out_valid) sweep_state <= SWEEP_TRAILER;
        SWEEP_TRAILER:   if (!out_valid) sweep_state <= SWEEP_LAST;
        SWEEP_LAST:      if (out_moves) sweep_state <= SWEEP_IDLE;
        default:         sweep_state <= SWEEP_IDLE;
      endcase

      if (out_load) begin
        out_valid <= 1'b1;
      end else if (out_moves) begin
        out_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trailer counts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (sweep_start) begin
      dead_index <= '0;
    end else if (dead_read) begin
      dead_index <= dead_index + 1'b1;
    end

    if (sweep_start) begin
      pairs_written     <= '0;
      pairs_lost        <= '0;
      frame_saturated   <= 1'b0;
      estimates_written <= '0;
      estimates_lost    <= '0;
      randoms_saturated <= 1'b0;
    end else begin
      if (out_moves && out_pair) begin
        if (live_ready) begin
          pairs_written <= pairs_written + 1'b1;
        end else begin
          pairs_lost <= pairs_lost + 1'b1;
        end
      end
      if (out_moves && out_estimate) begin
        if (live_ready) begin
          estimates_written <= estimates_written + 1'b1;
        end else begin
          estimates_lost <= estimates_lost + 1'b1;
        end
      end
      if (count_saturated) begin
        frame_saturated <= 1'b1;
      end
      if (scan_done && scan_saturated) begin
        randoms_saturated <= 1'b1;
      end
    end

    if (out_load) begin
      out_word     <= out_next;
      out_pair     <= (sweep_state == SWEEP_PAIRS);
      out_estimate <= (sweep_state == SWEEP_ESTIMATES);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign live_valid   = out_valid;
  assign live_word    = {LIVE_WORD_TOP, out_word};
  assign live_expired = expired;

  logic pending;
  logic running;

  assign frame_done = job_pop;
  assign pending = !job_empty;
  assign running = (sweep_state != SWEEP_IDLE) && (sweep_state != SWEEP_WAIT);
  assign busy = pending || (sweep_state != SWEEP_IDLE);

  // A waiting sweep compares its deadline with the free-running now, so the
  // gate stays shut until it falls due.
  assign wake = running || ((sweep_state == SWEEP_IDLE) && !job_empty)
              || ((sweep_state == SWEEP_WAIT) && (start_due || job.stopped));

endmodule
