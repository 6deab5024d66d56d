// =============================================================================
// brg_live_checker.sv : RAM, FIFO, count and handshake checks for brg_live
// =============================================================================

module brg_live_checker
  import brg_pkg::*;
#(
    parameter  int WORDS  = LT_WORDS,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input logic                 clk,
    input logic                 gclk,
    input logic                 rst_n,
    input logic                 run,
    input logic                 run_q,
    input cfg_t                 cfg,
    input logic                 merged_valid,
    input logic                 merged_local,
    input mbeat_t               merged_data,
    input logic                 dead_valid,
    input logic                 live_valid,
    input logic  [  LM_W-1:0]   live_word,
    input logic                 live_expired,
    input logic                 live_ready,
    input cnt_inc_t             inc_lt_frames,
    input cnt_inc_t             inc_lt_saturated,
    input cnt_inc_t             inc_lt_drop,
    input logic                 idle,
    input logic                 activity,
    // measurement and frames
    input logic                 measuring,
    input logic                 waiting,
    input logic                 start_request,
    input logic                 frame_open,
    input logic                 frame_ends,
    input logic                 meas_close,
    input logic                 beat_valid,
    input logic                 beat_wake,
    input logic                 span_due,
    input logic                 single_seen,
    input logic                 single_counted,
    input logic                 single_parity,
    input logic                 single_drop,
    // randoms counts
    input logic                 inc_randoms,
    input logic                 inc_randoms_parity,
    input logic                 inc_randoms_local,
    input logic  [IMPORT_W-1:0] inc_randoms_import,
    input logic  [ BLOCK_W-1:0] inc_randoms_block,
    input logic                 randoms_busy,
    input logic                 beat_remote,
    input logic  [IMPORT_W-1:0] beat_import,
    // sweep
    input logic                 sweep_pending,
    input logic                 sweep_running,
    input logic                 sweep_parity,
    // count RAM and its operations
    input logic                 ram_en,
    input logic                 ram_we,
    input logic                 clearing,
    input logic                 issue_inc,
    input logic                 issue_sweep,
    input logic  [ADDR_W-1:0]   issue_addr,
    input logic                 issue_parity,
    input logic                 write_valid,
    input logic                 write_now,
    input logic  [ADDR_W-1:0]   write_addr,
    input logic  [LT_WORD_W-1:0] write_word,
    input logic                 modify_valid,
    input logic                 modify_forward,
    input logic  [2*LT_COUNT_W-1:0] source,
    input logic                 walk_active,
    input logic                 walk_parity,
    input logic                 counts_busy,
    // crystal FIFO
    input logic                 inc_push,
    input logic                 inc_parity,
    input logic                 inc_full,
    input logic                 inc_pop,
    input logic                 inc_empty
);

  localparam int COUNT_MAX   = (1 << LT_COUNT_W) - 1;
  localparam int KIND_W      = $bits(LM_TAG);
  localparam int SUBTYPE_W   = $bits(TAG_FRAME);
  localparam int SUBTYPE_MSB = LM_W - KIND_W - 1;
  localparam int PART_W      = 2;

  typedef logic [LT_COUNT_W-1:0] count_t;

  default clocking cb @(posedge gclk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  logic                 local_single;
  logic                 any_issue;
  logic                 live_tag;
  logic [SUBTYPE_W-1:0] live_subtype;

  assign local_single = merged_valid && merged_local;
  assign any_issue    = issue_inc || issue_sweep;
  assign live_tag     = live_word[LM_W-1-:KIND_W] == LM_TAG;
  assign live_subtype = live_word[SUBTYPE_MSB-:SUBTYPE_W];

  // ---------------------------------------------------------------------------
  // Count RAM
  // ---------------------------------------------------------------------------
  a_ram_one_access :
  assert property (!(any_issue && write_now) && !(clearing && (any_issue || write_now)))
  else $error("count RAM read and written in one clock");

  a_ram_enable_in_work :
  assert property (ram_en |-> clearing || (issue_inc && !inc_empty)
                   || (issue_sweep && walk_active) || (write_now && write_valid))
  else $error("count RAM enabled outside an operation, a sweep or the clearing pass");

  a_ram_write_is_write :
  assert property (ram_en |-> ram_we == (clearing || write_now))
  else $error("count RAM write enable differs from the operation");

  // ---------------------------------------------------------------------------
  // Crystal FIFO
  // ---------------------------------------------------------------------------
  a_fifo_push_full :
  assert property (!(inc_push && inc_full))
  else $error("single pushed into a full crystal FIFO");

  a_fifo_full_dropped :
  assert property (single_seen && single_counted && inc_full |=> inc_lt_drop == cnt_inc_t'(1))
  else $error("single refused by a full crystal FIFO not counted in LT_DROP");

  a_fifo_pop_empty :
  assert property (!(inc_pop && inc_empty))
  else $error("crystal FIFO popped while empty");

  // ---------------------------------------------------------------------------
  // Singles book-keeping
  // ---------------------------------------------------------------------------
  // Every local single that arrives while a measurement is open or waits
  // ends as one increment or one LT_DROP count, and no other single does. A
  // waiting measurement is given up in the clock in which RUN falls.
  longint singles_in;
  longint increments_out;
  longint drops_out;
  longint in_flight;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      singles_in     <= 0;
      increments_out <= 0;
      drops_out      <= 0;
    end else begin
      if (local_single && (measuring || (waiting && run) || start_request)) begin
        singles_in <= singles_in + 1;
      end
      if (issue_inc) increments_out <= increments_out + 1;
      drops_out <= drops_out + longint'(inc_lt_drop);
    end
  end

  assign in_flight = singles_in - increments_out - drops_out;

  a_singles_bounded :
  assert property (in_flight >= 0 && in_flight <= longint'(LT_FIFO_DEPTH + 2))
  else $error("singles in %0d, increments %0d, drops %0d", singles_in, increments_out, drops_out);

  a_singles_counted :
  assert property (idle |-> in_flight == 0)
  else $error("idle with %0d local singles neither counted nor dropped", in_flight);

  a_single_once :
  assert property (!(inc_push && single_drop))
  else $error("a single both counted and dropped");

  // ---------------------------------------------------------------------------
  // Sweep against new counts
  // ---------------------------------------------------------------------------
  a_no_count_swept_parity :
  assert property (inc_push && sweep_pending |-> inc_parity != sweep_parity)
  else $error("a count entered parity %0d while its sweep runs or waits", sweep_parity);

  a_no_increment_in_walk :
  assert property (issue_inc && walk_active |-> issue_parity != walk_parity)
  else $error("an increment of parity %0d while the sweep walks it", walk_parity);

  // ---------------------------------------------------------------------------
  // Live words
  // ---------------------------------------------------------------------------
  logic                 live_moved;
  logic                 is_pair;
  logic                 is_trailer;
  logic [LT_PAIR_W-1:0] pair_index;
  count_t               pair_even;
  count_t               pair_odd;
  logic [ADDR_W-1:0]    even_addr;
  logic [ADDR_W-1:0]    odd_addr;

  assign live_moved = live_valid && (live_ready || live_expired);
  assign is_pair    = live_tag && live_subtype == TAG_PAIR;
  assign is_trailer = live_tag && live_subtype == TAG_FRAME && live_word[LT_TRAILER_BIT];
  assign pair_index = live_word[LT_PAIR_LSB+:LT_PAIR_W];
  assign pair_even  = live_word[LT_COUNT_W-1:0];
  assign pair_odd   = live_word[LT_ODD_LSB+:LT_COUNT_W];
  assign even_addr  = ADDR_W'({pair_index, 1'b0});
  assign odd_addr   = ADDR_W'({pair_index, 1'b1});

  // ---------------------------------------------------------------------------
  // Count reference
  // ---------------------------------------------------------------------------
  // Every operation is followed through its read, modify and write clocks,
  // and the reference takes it in its write clock. An operation reads the
  // reference word, from the RAM or forwarded, and writes it back with its
  // own count applied and the other count untouched. A sweep therefore
  // leaves in the other parity exactly the increments written since it read
  // the word, and the pair word carries the count the sweep read. This is
  // the simulation form of the proof of formal/brg_live.sby.
  typedef struct packed {
    logic              valid;
    logic              sweep;
    logic              parity;
    logic [ADDR_W-1:0] addr;
  } stage_t;

  count_t counts     [2][WORDS];
  count_t taken      [WORDS];
  logic   was_taken  [WORDS];
  stage_t read_stage;
  stage_t modify_stage;
  stage_t write_stage;
  int     saturated_taken;
  int     saturated_counted;
  logic   settled;

  function automatic count_t applied(input count_t count, input logic sweep);
    if (sweep) return '0;
    return (count == count_t'(COUNT_MAX)) ? count : count + 1'b1;
  endfunction

  function automatic logic [LT_WORD_W-1:0] reference_word(input logic [ADDR_W-1:0] addr);
    return {1'b0, counts[1][addr], counts[0][addr]};
  endfunction

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      read_stage   <= '0;
      modify_stage <= '0;
      write_stage  <= '0;
    end else begin
      read_stage   <= '{valid: any_issue, sweep: issue_sweep, parity: issue_parity,
                        addr: issue_addr};
      modify_stage <= read_stage;
      write_stage  <= modify_stage;
    end
  end

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      for (int i = 0; i < WORDS; i++) begin
        counts[0][i] <= '0;
        counts[1][i] <= '0;
        was_taken[i] <= 1'b0;
      end
      saturated_taken   <= 0;
      saturated_counted <= 0;
      settled           <= 1'b0;
    end else begin
      saturated_counted <= saturated_counted + int'(inc_lt_saturated);
      if (!clearing) settled <= 1'b1;
      if (write_stage.valid) begin
        counts[write_stage.parity][write_stage.addr] <= applied(
            counts[write_stage.parity][write_stage.addr], write_stage.sweep);
      end
      if (modify_stage.valid && modify_stage.sweep) begin
        taken[modify_stage.addr]     <= counts[modify_stage.parity][modify_stage.addr];
        was_taken[modify_stage.addr] <= 1'b1;
        if (counts[modify_stage.parity][modify_stage.addr] == count_t'(COUNT_MAX)) begin
          saturated_taken <= saturated_taken + 1;
        end
      end
      if (live_moved && is_trailer) begin
        for (int i = 0; i < WORDS; i++) was_taken[i] <= 1'b0;
      end
    end
  end

  a_stage_valid :
  assert property (modify_stage.valid == modify_valid && write_stage.valid == write_valid
                   && (!write_valid || write_stage.addr == write_addr))
  else $error("operation stages of the reference differ from the unit");

  a_modify_source :
  assert property (settled && modify_stage.valid
                   |-> source == (2 * LT_COUNT_W)'(reference_word(modify_stage.addr)))
  else $error("operation on word %0d read %h, the word holds %h", $sampled(modify_stage.addr),
              $sampled(source), $sampled(reference_word(modify_stage.addr)));

  a_write_word :
  assert property (settled && write_stage.valid |-> write_word[LT_WORD_W-1] == 1'b0
                   && write_word[write_stage.parity*LT_COUNT_W+:LT_COUNT_W] == applied(
      counts[write_stage.parity][write_stage.addr], write_stage.sweep)
                   && write_word[!write_stage.parity*LT_COUNT_W+:LT_COUNT_W]
                      == counts[!write_stage.parity][write_stage.addr])
  else $error("word %0d written as %h from %h", $sampled(write_stage.addr),
              $sampled(write_word), $sampled(reference_word(write_stage.addr)));

  a_write_skipped_zero :
  assert property (settled && write_valid && !write_now |-> write_stage.sweep
                   && counts[write_stage.parity][write_stage.addr] == '0)
  else $error("write of word %0d skipped with a count", $sampled(write_stage.addr));

  // ---------------------------------------------------------------------------
  // Pair words
  // ---------------------------------------------------------------------------
  a_pair_counts :
  assert property (settled && live_moved && is_pair |-> was_taken[even_addr]
                   && was_taken[odd_addr] && taken[even_addr] == pair_even
                   && taken[odd_addr] == pair_odd && (pair_even != '0 || pair_odd != '0))
  else $error("pair word %0d holds %0d and %0d, the sweep read %0d and %0d",
              $sampled(pair_index), $sampled(pair_even), $sampled(pair_odd),
              $sampled(taken[even_addr]), $sampled(taken[odd_addr]));

  function automatic int parity_total(input logic parity);
    int total = 0;
    for (int i = 0; i < WORDS; i++) total += int'(counts[parity][i]);
    return total;
  endfunction

  a_swept_parity_zero :
  assert property (settled && live_moved && is_trailer |-> parity_total(sweep_parity) == 0)
  else $error("counts of parity %0d left after its sweep, %0d in all", sweep_parity,
              parity_total(sweep_parity));

  a_saturated_counted :
  assert property (idle |-> saturated_counted == saturated_taken)
  else $error("LT_SATURATED %0d, counts read at the limit %0d", saturated_counted,
              saturated_taken);

  // ---------------------------------------------------------------------------
  // Randoms settings of the measurement
  // ---------------------------------------------------------------------------
  // RS_EN and WINDOW of the RUN rise that started the measurement. They hold
  // until the next opening, which comes after the last sweep.
  logic                measuring_q;
  logic                rise_randoms;
  logic [WINDOW_W-1:0] rise_window;
  logic                meas_randoms;
  logic [WINDOW_W-1:0] meas_window;
  logic                randoms_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      measuring_q  <= 1'b0;
      rise_randoms <= 1'b0;
      meas_randoms <= 1'b0;
    end else begin
      measuring_q <= measuring;
      if (start_request) begin
        rise_randoms <= cfg.rs_enable;
        rise_window  <= cfg.window;
      end
      if (measuring && !measuring_q) begin
        meas_randoms <= rise_randoms;
        meas_window  <= rise_window;
      end
    end
  end

  assign randoms_on = (measuring && !measuring_q) ? rise_randoms : meas_randoms;

  // ---------------------------------------------------------------------------
  // Randoms increments
  // ---------------------------------------------------------------------------
  // The expectation follows every merged single from its arrival clock on the
  // free-running clock, so a single that the gate hides is still expected.
  logic                 merged_accepted;
  logic [SECTOR_W-1:0]  merged_offset;
  logic                 arrival;
  logic                 arrival_local;
  logic                 arrival_accepted;
  logic [IMPORT_W-1:0]  arrival_import;
  logic [ BLOCK_W-1:0]  arrival_block;
  logic                 expect_increment;

  assign merged_offset   = merged_data.single.crystal[CRYSTAL_W-1-:SECTOR_W] - cfg.sector_id;
  assign merged_accepted = merged_valid && !merged_data.wm && (merged_data.origin != '0)
                         && merged_data.owned && cfg.fan[merged_offset];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival <= 1'b0;
    end else begin
      arrival          <= merged_valid && !merged_data.wm;
      arrival_local    <= merged_data.origin == '0;
      arrival_accepted <= merged_accepted;
      arrival_import   <= IMPORT_W'(merged_data.origin - 1'b1);
      arrival_block    <= merged_data.single.crystal[LOCAL_XTAL_W-1-:BLOCK_W];
    end
  end

  assign expect_increment = arrival && randoms_on && single_counted
                          && (arrival_local ? !inc_full : arrival_accepted);

  a_randoms_increment :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    expect_increment |=> inc_randoms && inc_randoms_parity == $past(single_parity)
                         && inc_randoms_local == $past(arrival_local)
                         && inc_randoms_block == $past(arrival_block)
                         && (inc_randoms_local || inc_randoms_import == $past(arrival_import)))
  else $error("counted single without its randoms increment");

  a_randoms_no_increment :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    !expect_increment |=> !inc_randoms)
  else $error("randoms increment without a counted single");

  // The beat's randoms fields hold unless the beat of the clock before can be
  // counted in an open measurement with RS_EN.
  a_randoms_fields_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    $past(rst_n) && !(measuring && randoms_on) |-> $stable(beat_remote) && $stable(beat_import))
  else $error("randoms fields of a beat loaded without RS_EN");

  a_randoms_import_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    $past(rst_n) && !(measuring && randoms_on && arrival_accepted) |-> $stable(beat_import))
  else $error("import index of a beat loaded for a single the randoms counts do not take");

  a_randoms_parity_free :
  assert property (inc_randoms && sweep_pending |-> inc_randoms_parity != sweep_parity)
  else $error("randoms increment of parity %0d while its frame waits or is swept",
              inc_randoms_parity);

  // ---------------------------------------------------------------------------
  // Randoms words
  // ---------------------------------------------------------------------------
  // Order of the moved words of a frame: header, dead and pair words, then
  // with randoms the estimate words and the randoms trailer, then the trailer.
  typedef enum logic [PART_W-1:0] {
    PART_OUTSIDE,
    PART_FRAME,
    PART_ESTIMATES,
    PART_RANDOMS
  } part_e;

  part_e                      part;
  logic                       is_header;
  logic                       is_estimate;
  logic                       is_randoms_trailer;
  logic [RS_WORD_COUNT_W-1:0] estimates_taken;
  logic [RS_WORD_COUNT_W-1:0] estimates_dropped;

  assign is_header          = live_tag && live_subtype == TAG_FRAME && !live_word[LT_TRAILER_BIT];
  assign is_estimate        = live_tag && live_subtype == TAG_RANDOMS && !live_word[RS_END_BIT];
  assign is_randoms_trailer = live_tag && live_subtype == TAG_RANDOMS && live_word[RS_END_BIT];

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      part <= PART_OUTSIDE;
    end else if (live_moved) begin
      if (is_header) begin
        part              <= PART_FRAME;
        estimates_taken   <= '0;
        estimates_dropped <= '0;
      end else if (is_estimate) begin
        part <= PART_ESTIMATES;
        if (live_ready) estimates_taken <= estimates_taken + 1'b1;
        else estimates_dropped <= estimates_dropped + 1'b1;
      end else if (is_randoms_trailer) begin
        part <= PART_RANDOMS;
      end else if (is_trailer) begin
        part <= PART_OUTSIDE;
      end
    end
  end

  a_header_window :
  assert property (live_valid && is_header |-> live_word[LT_WINDOW_LSB+:LT_WINDOW_W]
                   == LT_WINDOW_W'(meas_window - 1'b1))
  else $error("header window field %0d, the measurement's WINDOW is %0d",
              live_word[LT_WINDOW_LSB+:LT_WINDOW_W], meas_window);

  a_frame_words_first :
  assert property (live_moved && !is_header && !is_estimate && !is_randoms_trailer
                   && !is_trailer |-> part == PART_FRAME)
  else $error("dead or pair word outside the frame part of a sweep");

  a_estimate_in_randoms :
  assert property (live_moved && is_estimate |-> meas_randoms
                   && part inside {PART_FRAME, PART_ESTIMATES})
  else $error("estimate word outside the randoms part of a sweep");

  a_randoms_trailer_once :
  assert property (live_moved && is_randoms_trailer |-> meas_randoms
                   && part inside {PART_FRAME, PART_ESTIMATES})
  else $error("randoms trailer twice, out of order or without randoms");

  a_randoms_trailer_last :
  assert property (live_moved && is_trailer |-> part == (meas_randoms ? PART_RANDOMS : PART_FRAME))
  else $error("trailer not right after the randoms trailer");

  a_randoms_trailer_counts :
  assert property (live_moved && is_randoms_trailer
                   |-> live_word[RS_WRITTEN_LSB+:RS_WORD_COUNT_W] == estimates_taken
                   && live_word[RS_LOST_LSB+:RS_WORD_COUNT_W] == estimates_dropped)
  else $error("randoms trailer counts %0d written and %0d lost, %0d and %0d moved",
              live_word[RS_WRITTEN_LSB+:RS_WORD_COUNT_W],
              live_word[RS_LOST_LSB+:RS_WORD_COUNT_W], estimates_taken, estimates_dropped);

  // ---------------------------------------------------------------------------
  // Live handshake
  // ---------------------------------------------------------------------------
  a_live_hold :
  assert property (live_valid && !live_ready && !live_expired |=> live_valid
                   && $stable(live_word))
  else $error("live word changed before list mode took it");

  a_live_known :
  assert property (live_valid |-> !$isunknown(live_word));

  a_live_tag :
  assert property (live_valid |-> live_tag
                   && live_subtype inside {TAG_FRAME, TAG_DEAD, TAG_PAIR, TAG_RANDOMS})
  else $error("live word %h is not a live-time tag", live_word);

  // ---------------------------------------------------------------------------
  // Quiet at idle traffic
  // ---------------------------------------------------------------------------
  // With RUN set and steady, an open measurement, no local single, no dead
  // amount, now not at a frame boundary, no beat that ends a frame and no
  // sweep, the core clock gate stays shut, so nothing in the unit loads. A
  // dead amount and a boundary each keep it open one clock longer.
  a_gate_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    $past(rst_n) && run && run_q && measuring && !local_single && !(merged_accepted && randoms_on)
    && !beat_valid
    && !beat_wake && !dead_valid && $past(!dead_valid) && !span_due && $past(!span_due)
    && !sweep_pending && !counts_busy && !inc_randoms && !randoms_busy && inc_lt_drop == '0
    && inc_lt_frames == '0 && inc_lt_saturated == '0 |-> !activity)
  else $error("live-time core gate open at idle traffic");

  // ---------------------------------------------------------------------------
  // Nothing moves while the gate may be shut
  // ---------------------------------------------------------------------------
  // Checked on the free clock, so it bites when the gate is held open.
  a_shut_gate_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    !activity |=> $stable({run_q, measuring, waiting, frame_open, beat_valid, live_valid,
                           live_expired, sweep_pending, sweep_running, inc_randoms, clearing,
                           walk_active}))
  else $error("live-time state changed in a clock that does not open the core gate");

  a_expired_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) live_expired |-> sweep_pending)
  else $error("sweep expiry held with no frame to sweep");

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  c_live_forward :
  cover property (modify_valid && modify_forward);

  // The operation forwarded from has left its write clock one clock before.
  logic retired_sweep;

  always_ff @(posedge gclk) begin
    if (write_stage.valid) retired_sweep <= write_stage.sweep;
  end

  c_live_increment_then_sweep :
  cover property (modify_valid && modify_forward && modify_stage.sweep && !retired_sweep);

  c_live_sweep_then_increment :
  cover property (modify_valid && modify_forward && !modify_stage.sweep && retired_sweep);

  c_live_sweep_held :
  cover property (sweep_running && live_valid && !live_ready && !live_expired);

  c_live_deadline_drop :
  cover property (live_valid && live_expired && !live_ready);

  c_live_drain_end :
  cover property (meas_close && frame_ends);

  c_live_waiting :
  cover property (waiting);

  c_live_saturated :
  cover property (inc_lt_saturated != '0);

  c_live_clear_single :
  cover property (clearing && local_single && (measuring || waiting || start_request));

  c_live_quiet_frame :
  cover property (@(posedge clk) run && measuring && frame_open && !activity);

  c_live_estimate_dropped :
  cover property (live_valid && live_expired && !live_ready && is_estimate);

  c_live_randoms_saturated :
  cover property (live_moved && is_randoms_trailer && live_word[RS_SATURATED_BIT]);

  c_live_import_counted :
  cover property (inc_randoms && !inc_randoms_local);

endmodule

bind brg_live brg_live_checker #(
    .WORDS(WORDS)
) u_live_checker (
    .clk             (clk),
    .gclk            (gclk),
    .rst_n           (rst_n),
    .run             (cfg.run),
    .run_q           (run_q),
    .cfg             (cfg),
    .merged_valid    (merged.valid),
    .merged_local    (merged_local),
    .merged_data     (merged.data),
    .dead_valid      (dead.valid),
    .live_valid      (live.valid),
    .live_word       (live.word),
    .live_expired    (live.expired),
    .live_ready      (live.ready),
    .inc_lt_frames   (inc_lt_frames),
    .inc_lt_saturated(inc_lt_saturated),
    .inc_lt_drop     (inc_lt_drop),
    .idle            (idle),
    .activity        (activity),
    .measuring       (meas_state == MEAS_OPEN),
    .waiting         (meas_state == MEAS_WAITING),
    .start_request   (start_request),
    .frame_open      (frame_open),
    .frame_ends      (frame_ends),
    .meas_close      (meas_close),
    .beat_valid      (beat_valid),
    .beat_wake       (beat_wake),
    .span_due        (span_due),
    .single_seen     (single_seen),
    .single_counted  (single_counted),
    .single_parity   (single_parity),
    .single_drop     (single_drop),
    .inc_randoms       (inc_randoms),
    .inc_randoms_parity(inc_randoms_parity),
    .inc_randoms_local (inc_randoms_local),
    .inc_randoms_import(inc_randoms_import),
    .inc_randoms_block (inc_randoms_block),
    .randoms_busy      (randoms_busy),
    .beat_remote       (beat_remote),
    .beat_import       (beat_import),
    .sweep_pending   (u_sweep.pending),
    .sweep_running   (u_sweep.running),
    .sweep_parity    (sweep_parity),
    .ram_en          (u_counts.ram_en),
    .ram_we          (u_counts.ram_we),
    .clearing        (u_counts.clearing),
    .issue_inc       (u_counts.issue_inc),
    .issue_sweep     (u_counts.issue_sweep),
    .issue_addr      (u_counts.issue_op.addr),
    .issue_parity    (u_counts.issue_op.parity),
    .write_valid     (u_counts.write_valid),
    .write_now       (u_counts.write_now),
    .write_addr      (u_counts.write_addr),
    .write_word      (u_counts.write_word),
    .modify_valid    (u_counts.modify_valid),
    .modify_forward  (u_counts.modify_forward),
    .source          (u_counts.source),
    .walk_active     (u_counts.walk_active),
    .walk_parity     (u_counts.walk_parity),
    .counts_busy     (u_counts.busy),
    .inc_push        (u_counts.inc_push),
    .inc_parity      (u_counts.inc_parity),
    .inc_full        (u_counts.inc_full),
    .inc_pop         (u_counts.inc_pop),
    .inc_empty       (u_counts.inc_empty)
);
