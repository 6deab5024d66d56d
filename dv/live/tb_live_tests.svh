// =============================================================================
// tb_live_tests.svh : directed tests of the live-time unit
// =============================================================================

// ---------------------------------------------------------------------------
// Two frames with singles, dead amounts and a stop
// ---------------------------------------------------------------------------
task automatic test_frames();
  localparam int LOG2 = 18;
  coarse_t  f;
  frame_t   first;
  frame_t   second;
  coarse_t  opened;
  coarse_t  stopped;
  int       amount [NUM_BLOCKS];

  watchdog = 700_000;
  f        = frame_len(LOG2);
  start(LOG2, 5 * f - 30_000);
  first  = new_frame(4, LOG2, 1'b1);
  second = new_frame(5, LOG2, 1'b0, 1'b1);

  // singles before RUN are not counted at all
  single(100);
  single(101);

  set_run(1'b1);
  opened = now;
  clocks(2);
  if (idle) fail("unit idle with a measurement open");

  // frame 4
  single(7);
  single(7, 20, 1'b1);
  single(300);
  add_count(first, 7, 2);
  add_count(first, 300);
  beat(1'b0, coarse_to_time(now - 20), 301, 3);
  mark(now - 20);
  single(2047);
  add_count(first, 2047);
  for (int b = 0; b < NUM_BLOCKS; b++) amount[b] = (b == 2) ? 5 : ((b == 6) ? 1 : 0);
  report_dead(amount);
  clocks(3);
  report_dead(amount);
  first.dead[2] = 10;
  first.dead[6] = 2;
  first.span    = longint'(5 * f - opened);

  // frame 5 opens on a mark at its start, and one single at its first
  // coarse time is counted in it
  run_until(5 * f + 20);
  for (int b = 0; b < NUM_BLOCKS; b++) amount[b] = b + 1;
  report_dead(amount);
  for (int b = 0; b < NUM_BLOCKS; b++) second.dead[b] = b + 1;
  beat(1'b0, coarse_to_time(5 * f), 12, 0);
  add_count(second, 12);
  single(13);
  single(12);
  add_count(second, 13);
  add_count(second, 12);
  clocks(100);
  set_run(1'b0);
  stopped = now;
  second.span = longint'(stopped - 5 * f);
  clocks(10);
  stream_idle = 1'b1;
  skip_to(6 * f + 16);
  wait_idle(40_000, "final sweep");

  check_frame(first, "frame 4");
  check_frame(second, "frame 5");
  check_done("frames");
  check_counter("LT_FRAMES", count_frames, 2);
  check_counter("LT_DROP", count_drop, 0);
  check_counter("LT_SATURATED", count_saturated, 0);
endtask

// ---------------------------------------------------------------------------
// A block dead throughout a frame of 2^30 periods
// ---------------------------------------------------------------------------
// Block 0 reports the largest amount that a block can send, 127 strobes from a
// far look-back at PILEUP_LEN 128 after a gap saturated at 255. Now steps 127
// periods a clock and a report comes every fourth clock, so each report stands
// for 127 strobes and 2^28 dead strobes of block 0 fit in the frame. The span
// is not checked, because now does not count clocks.
task automatic test_dead_limit();
  localparam int LOG2 = 30;
  localparam int AMOUNT_MAX = 127;
  localparam longint DEAD_MAX = longint'(1) << 28;
  coarse_t f;
  frame_t  opening;
  frame_t  full;
  longint  total;
  int      amount [NUM_BLOCKS];

  watchdog = 10_000_000;
  f        = frame_len(LOG2);
  start(LOG2, 3 * f - 40_000);
  opening = new_frame(2, LOG2, 1'b1);
  full    = new_frame(3, LOG2, 1'b0);
  set_run(1'b1);
  run_until(3 * f);
  mark(3 * f);

  total  = 0;
  stride = AMOUNT_MAX;
  while (total < DEAD_MAX) begin
    for (int b = 0; b < NUM_BLOCKS; b++) amount[b] = 0;
    amount[0] = (DEAD_MAX - total >= AMOUNT_MAX) ? AMOUNT_MAX : int'(DEAD_MAX - total);
    amount[5] = 1;
    total += amount[0];
    full.dead[5]++;
    if (total == DEAD_MAX) stride = 1;
    if (!coarse_lt(now, 4 * f)) fail("dead reports ran past the frame");
    report_dead(amount);
    clocks(3);
  end
  full.dead[0] = total;
  skip_to(4 * f + 2);
  mark(4 * f);
  skip_to(4 * f + 20);
  while (words.size() < 20) clocks(1);
  clocks(50);

  check_frame(opening, "frame 2");
  check_frame(full, "frame 3");
  check_counter("LT_FRAMES", count_frames, 2);
endtask

// ---------------------------------------------------------------------------
// A count saturating at 2^19 - 1
// ---------------------------------------------------------------------------
task automatic test_saturate();
  localparam int LOG2 = 21;
  localparam int HOT  = 2 * 77 + 1;
  coarse_t f;
  frame_t  full;
  frame_t  after;

  watchdog = 1_400_000;
  f        = frame_len(LOG2);
  start(LOG2, 2 * f + 100);
  full  = new_frame(2, LOG2, 1'b1);
  after = new_frame(3, LOG2, 1'b0, 1'b1);
  set_run(1'b1);
  clocks(2);

  for (int i = 0; i < COUNT_MAX + 6; i++) begin
    single(HOT, 20, 1'(i % 3 == 0));
    add_count(full, HOT);
  end
  for (int i = 0; i < 3; i++) begin
    single(HOT - 1);
    add_count(full, HOT - 1);
  end
  skip_to(3 * f + 8);
  mark(3 * f);
  single(HOT);
  single(HOT);
  add_count(after, HOT, 2);
  clocks(200);
  check_counter("LT_SATURATED after the first sweep", count_saturated, 1);
  stop_and_drain(4 * f + 16);

  check_frame(full, "saturated frame");
  check_frame(after, "frame after");
  check_done("saturate");
  check_counter("LT_SATURATED", count_saturated, 1);
  check_counter("LT_FRAMES", count_frames, 2);
endtask

// ---------------------------------------------------------------------------
// Bursts on one word, for forwarding between operations
// ---------------------------------------------------------------------------
task automatic burst(ref frame_t record, input int first, input int second, input int length,
                     input int gap);
  for (int i = 0; i < length; i++) begin
    single((i % 2 == 0) ? first : second);
    add_count(record, (i % 2 == 0) ? first : second);
    clocks(gap);
  end
endtask

task automatic test_forward();
  localparam int LOG2 = 18;
  localparam int WORD = 2 * 300;
  coarse_t f;
  frame_t  open;
  frame_t  next;

  watchdog = 700_000;
  f        = frame_len(LOG2);
  start(LOG2, 4 * f + 100);
  open = new_frame(4, LOG2, 1'b1);
  next = new_frame(5, LOG2, 1'b0, 1'b1);
  set_run(1'b1);
  clocks(2);

  // one word, then two words of one pair, two groups and two words with
  // equal low address bits, each with gaps of 0 to 4 idle clocks
  for (int gap = 0; gap < 5; gap++) begin
    burst(open, WORD, WORD, 24, gap);
    burst(open, WORD, WORD + 1, 24, gap);
    burst(open, WORD, WORD + 64, 24, gap);
    burst(open, WORD, WORD + 32, 24, gap);
    burst(open, 0, LT_WORDS - 1, 8, gap);
  end
  for (int i = 0; i < 40; i++) begin
    int index = (i % 5 == 4) ? WORD + 2 : WORD;
    single(index);
    add_count(open, index);
  end

  // a burst across the frame end
  skip_to(5 * f - 10);
  burst(open, WORD, WORD, 4, 0);
  while (coarse_lt(now, 5 * f + 2)) clocks(1);
  mark(5 * f);
  burst(next, WORD, WORD, 30, 0);
  burst(next, WORD, WORD + 1, 30, 1);
  stop_and_drain(6 * f + 16);

  check_frame(open, "frame 4");
  check_frame(next, "frame 5");
  check_done("forward");
endtask

// ---------------------------------------------------------------------------
// A sweep while singles of the next frame hit the same words
// ---------------------------------------------------------------------------
task automatic test_sweep_overlap();
  localparam int LOG2 = 18;
  coarse_t f;
  frame_t  swept;
  frame_t  next;
  int      targets [$];

  watchdog = 700_000;
  f        = frame_len(LOG2);
  start(LOG2, 4 * f + 100);
  swept = new_frame(4, LOG2, 1'b1);
  next  = new_frame(5, LOG2, 1'b0, 1'b1);
  set_run(1'b1);
  clocks(2);

  for (int i = 0; i < 32; i++) targets.push_back(i);
  for (int i = 0; i < 8; i++) targets.push_back(5 * 32 + 3 * i);
  targets.push_back(LT_WORDS - 2);
  targets.push_back(LT_WORDS - 1);
  foreach (targets[i]) begin
    single(targets[i]);
    add_count(swept, targets[i]);
    if (i % 3 == 0) begin
      single(targets[i]);
      add_count(swept, targets[i]);
    end
  end

  // list mode takes every third word, so the sweep is long, and the singles
  // come at the shortest service of the pulse engine, one in seven clocks,
  // because increments take the RAM before the sweep
  skip_to(5 * f + 2);
  mark(5 * f);
  ready_random  = 1'b1;
  ready_percent = 30;
  for (int round = 0; round < 8; round++) begin
    foreach (targets[i]) begin
      int index = targets[(i * 7 + round) % targets.size()];
      single(index);
      add_count(next, index);
      clocks(5);
    end
  end
  ready_random = 1'b0;
  live.ready   = 1'b1;
  if (count_frames != 1) fail("the sweep of frame 4 did not end during the singles of frame 5");
  stop_and_drain(6 * f + 16);

  check_frame(swept, "frame 4");
  check_frame(next, "frame 5");
  check_done("sweep_overlap");
endtask

// ---------------------------------------------------------------------------
// The clearing pass over random RAM contents
// ---------------------------------------------------------------------------
task automatic test_clear_pass();
  localparam int LOG2 = 18;
  coarse_t f;
  frame_t  even;
  frame_t  odd;
  int      busy;

  watchdog = 700_000;
  f        = frame_len(LOG2);
  start(LOG2, 4 * f + 100, 1'b0);
  even = new_frame(4, LOG2, 1'b1);
  odd  = new_frame(5, LOG2, 1'b0, 1'b1);

  // RUN rises during the pass, and its singles are dropped
  busy = 0;
  set_run(1'b1);
  for (int i = 0; i < 3; i++) begin
    single(40 + i);
    clocks(100);
  end
  for (int i = 0; i < PASS_CLOCKS - 400; i++) begin
    if (idle) busy++;
    clocks(1);
  end
  if (busy != 0) fail($sformatf("unit idle in %0d clocks of the clearing pass", busy));
  clocks(200);
  check_counter("LT_DROP in the pass", count_drop, 3);

  // a count in every group and each parity reads every word
  for (int group = 0; group < LT_GROUPS; group++) begin
    single(group * LT_GROUP_WORDS + group % LT_GROUP_WORDS);
    add_count(even, group * LT_GROUP_WORDS + group % LT_GROUP_WORDS);
  end
  skip_to(5 * f + 2);
  mark(5 * f);
  for (int group = 0; group < LT_GROUPS; group++) begin
    single(group * LT_GROUP_WORDS + (group + 7) % LT_GROUP_WORDS);
    add_count(odd, group * LT_GROUP_WORDS + (group + 7) % LT_GROUP_WORDS);
  end
  stop_and_drain(6 * f + 16);

  check_frame(even, "frame 4");
  check_frame(odd, "frame 5");
  check_done("clear_pass");
  check_counter("LT_DROP", count_drop, 3);
endtask

// ---------------------------------------------------------------------------
// A measurement that waits for a sweep, then opens
// ---------------------------------------------------------------------------
task automatic test_open_after_sweep();
  localparam int LOG2 = 18;
  localparam int LOG2_NEXT = 19;
  coarse_t f;
  coarse_t f_next;
  frame_t  stopped;
  frame_t  reopened;
  coarse_t opened;
  coarse_t fall;
  longint  frame_next;
  int      waited;

  watchdog = 900_000;
  f        = frame_len(LOG2);
  f_next   = frame_len(LOG2_NEXT);
  start(LOG2, 4 * f + 100);
  stopped = new_frame(4, LOG2, 1'b1, 1'b1);
  set_run(1'b1);
  opened = now;
  clocks(2);
  single(5);
  single(6);
  add_count(stopped, 5);
  add_count(stopped, 6);
  clocks(50);
  set_run(1'b0);
  fall = now;
  stopped.span = longint'(fall - opened);
  clocks(5);
  stream_idle = 1'b1;

  // list mode holds the sweep, and RUN rises meanwhile
  live.ready = 1'b0;
  skip_to(5 * f + 40);
  cfg.lt_log2 = LT_LOG2_W'(LOG2_NEXT);
  set_run(1'b1);
  single(9);
  single(10);
  clocks(20);

  // LT_LOG2 is taken at the RUN rise, also while the opening waits
  cfg.lt_log2 = LT_LOG2_W'(LOG2_NEXT + 2);
  if (idle) fail("unit idle while a measurement waits");
  check_counter("LT_DROP while waiting", count_drop, 2);
  live.ready = 1'b1;
  waited = 0;
  while (count_frames == 0 && waited < 1000) begin
    clocks(1);
    waited++;
  end
  if (count_frames == 0) fail("the sweep of frame 4 did not end");
  clocks(4);

  // the frame that holds now opens with the new length
  opened     = now;
  frame_next = longint'(now >> LOG2_NEXT);
  reopened   = new_frame(frame_next, LOG2_NEXT, 1'b1, 1'b1);
  single(11);
  single(11);
  add_count(reopened, 11, 2);
  clocks(20);
  set_run(1'b0);
  clocks(5);
  stream_idle = 1'b1;
  skip_to(coarse_t'(frame_next + 1) * f_next + 16);
  wait_idle(40_000, "final sweep");

  check_frame(stopped, "stopped frame");
  check_frame(reopened, "reopened frame");
  check_done("open_after_sweep");
  check_counter("LT_DROP", count_drop, 2);
  check_counter("LT_FRAMES", count_frames, 2);
endtask

// ---------------------------------------------------------------------------
// A sweep past its deadline
// ---------------------------------------------------------------------------
task automatic test_deadline();
  localparam int LOG2 = 18;
  coarse_t f;
  frame_t  late;
  frame_t  next;

  watchdog = 900_000;
  f        = frame_len(LOG2);
  start(LOG2, 4 * f + 100);
  late = new_frame(4, LOG2, 1'b1);
  next = new_frame(5, LOG2, 1'b0, 1'b1);
  set_run(1'b1);
  clocks(2);
  for (int i = 0; i < 24; i++) begin
    single(64 + 4 * i);
    add_count(late, 64 + 4 * i);
  end
  skip_to(5 * f + 2);
  mark(5 * f);

  // nothing is dropped before the deadline
  live.ready = 1'b0;
  skip_to(6 * f - LT_DEADLINE_MARGIN - 8);
  check_counter("live words dropped before the deadline", count_dropped, 0);
  clocks(60);
  live.ready = 1'b1;
  if (count_dropped == 0) fail("no live word dropped past the deadline");
  else if (first_drop_now != 6 * f - LT_DEADLINE_MARGIN) begin
    fail($sformatf("first live word dropped at now %h, the deadline is %h", first_drop_now,
                   6 * f - LT_DEADLINE_MARGIN));
  end
  clocks(200);
  stop_and_drain(6 * f + 16);

  check_frame(late, "late frame");
  check_frame(next, "frame 5");
  check_done("deadline");
endtask

// ---------------------------------------------------------------------------
// A full crystal FIFO under beats in every clock
// ---------------------------------------------------------------------------
// The merge never gives a beat in two clocks running, so this drives the
// port beyond its contract to reach the drop of a full FIFO.
task automatic test_fifo_full();
  localparam int LOG2 = 18;
  localparam int HOT  = 901;
  coarse_t f;
  frame_t  record;

  watchdog = 700_000;
  f        = frame_len(LOG2);
  start(LOG2, 4 * f + 100);
  record = new_frame(4, LOG2, 1'b1, 1'b1);
  set_run(1'b1);
  clocks(2);
  for (int i = 0; i < 24; i++) single_now(HOT);
  clocks(40);
  if (count_drop == 0) fail("no single dropped for a full crystal FIFO");
  add_count(record, HOT, 24 - count_drop);
  stop_and_drain(5 * f + 16);

  check_frame(record, "frame 4");
  check_done("fifo_full");
endtask

// ---------------------------------------------------------------------------
// RUN clear for a while inside a frame, with the stream not drained
// ---------------------------------------------------------------------------
task automatic test_run_gap();
  localparam int LOG2 = 18;
  coarse_t f;
  frame_t  gapped;
  frame_t  last;
  coarse_t opened;
  coarse_t fall;
  coarse_t rise;
  coarse_t stopped;

  watchdog = 700_000;
  f        = frame_len(LOG2);
  start(LOG2, 5 * f - 20_000);
  gapped = new_frame(4, LOG2, 1'b1);
  last   = new_frame(5, LOG2, 1'b0, 1'b1);
  set_run(1'b1);
  opened = now;
  clocks(100);
  single(3);
  add_count(gapped, 3);
  set_run(1'b0);
  fall = now;
  clocks(500);
  single(4);
  add_count(gapped, 4);
  set_run(1'b1);
  rise = now;
  gapped.span = longint'(fall - opened) + longint'(5 * f - rise);
  run_until(5 * f + 4);
  mark(5 * f);
  single(5);
  add_count(last, 5);
  clocks(300);
  set_run(1'b0);
  stopped   = now;
  last.span = longint'(stopped - 5 * f);
  clocks(5);
  stream_idle = 1'b1;
  skip_to(6 * f + 16);
  wait_idle(40_000, "final sweep");

  check_frame(gapped, "frame 4");
  check_frame(last, "frame 5");
  check_done("run_gap");
  check_counter("LT_DROP", count_drop, 0);
endtask

// ---------------------------------------------------------------------------
// RUN past a frame's end, then a drain before any beat ends that frame
// ---------------------------------------------------------------------------
// The drain ends frame 4 as its end beat would, because RUN was set past its
// end, and closes frame 5 in the next clock with the clocks RUN covered.
task automatic test_drain_past_end();
  localparam int LOG2 = 18;
  coarse_t f;
  frame_t  first;
  frame_t  stopped;
  coarse_t opened;
  coarse_t fall;

  watchdog = 700_000;
  f        = frame_len(LOG2);
  start(LOG2, 5 * f - 20_000);
  first   = new_frame(4, LOG2, 1'b1);
  stopped = new_frame(5, LOG2, 1'b0, 1'b1);
  set_run(1'b1);
  opened = now;
  clocks(10);
  single(8);
  add_count(first, 8);
  run_until(5 * f + 100);
  set_run(1'b0);
  fall = now;
  first.span   = longint'(5 * f - opened);
  stopped.span = longint'(fall - 5 * f);
  clocks(5);
  stream_idle = 1'b1;
  skip_to(6 * f + 16);
  wait_idle(40_000, "final sweep");

  check_frame(first, "frame 4");
  check_frame(stopped, "frame 5");
  check_done("drain_past_end");
  check_counter("LT_FRAMES", count_frames, 2);
endtask

// ---------------------------------------------------------------------------
// Singles of the next frame aimed at the words the sweep reads next
// ---------------------------------------------------------------------------
// The walk position is read from the count store, so that an increment and a
// sweep meet on one word in both orders.
task automatic test_sweep_race();
  localparam int LOG2   = 18;
  localparam int GROUPS = 8;
  coarse_t f;
  frame_t  swept;
  frame_t  next;
  int      aimed;

  watchdog = 700_000;
  f        = frame_len(LOG2);
  start(LOG2, 4 * f + 100);
  swept = new_frame(4, LOG2, 1'b1);
  next  = new_frame(5, LOG2, 1'b0, 1'b1);
  set_run(1'b1);
  clocks(2);
  for (int i = 0; i < GROUPS * LT_GROUP_WORDS; i++) begin
    single(i * 5 % (GROUPS * LT_GROUP_WORDS));
    add_count(swept, i * 5 % (GROUPS * LT_GROUP_WORDS));
  end

  skip_to(5 * f + 2);
  mark(5 * f);
  ready_random  = 1'b1;
  ready_percent = 50;
  aimed         = 0;
  while (count_frames == 0 && aimed < 4000) begin
    int index;
    index = int'({dut.u_counts.walk_group, dut.u_counts.walk_slot, dut.u_counts.walk_half})
          + $urandom_range(2);
    index = index % LT_WORDS;
    single(index);
    add_count(next, index);
    clocks($urandom_range(3));
    aimed++;
  end
  ready_random = 1'b0;
  live.ready   = 1'b1;
  stop_and_drain(6 * f + 16);

  check_frame(swept, "frame 4");
  check_frame(next, "frame 5");
  check_done("sweep_race");
endtask

// ---------------------------------------------------------------------------
// Every crystal counted, so every pair word is written
// ---------------------------------------------------------------------------
task automatic test_all_pairs();
  localparam int LOG2 = 18;
  coarse_t f;
  frame_t  full;
  frame_t  next;

  watchdog = 700_000;
  f        = frame_len(LOG2);
  start(LOG2, 4 * f + 100);
  full = new_frame(4, LOG2, 1'b1);
  next = new_frame(5, LOG2, 1'b0, 1'b1);
  set_run(1'b1);
  clocks(2);
  for (int i = 0; i < LT_WORDS; i++) begin
    single(LT_WORDS - 1 - i);
    add_count(full, LT_WORDS - 1 - i, 1 + i % 3);
    if (i % 3 != 0) single(LT_WORDS - 1 - i);
    if (i % 3 == 2) single(LT_WORDS - 1 - i);
  end
  skip_to(5 * f + 2);
  mark(5 * f);
  single(17);
  add_count(next, 17);
  stop_and_drain(6 * f + 16);

  check_frame(full, "frame 4");
  check_frame(next, "frame 5");
  check_done("all_pairs");
endtask

// ---------------------------------------------------------------------------
// A waiting measurement cancelled, and LT_LOG2 clamped at both ends
// ---------------------------------------------------------------------------
task automatic test_clamp_cancel();
  localparam int LOG2_LOW  = 12;
  localparam int LOG2_HIGH = 31;
  coarse_t f;
  coarse_t f_high;
  frame_t  low;
  frame_t  high;

  watchdog = 700_000;
  f        = frame_len(LT_LOG2_MIN);
  f_high   = frame_len(LT_LOG2_MAX);
  start(LOG2_LOW, 4 * f + 100, 1'b0);

  // RUN rises and falls in the clearing pass
  set_run(1'b1);
  clocks(100);
  single(30);
  clocks(100);
  set_run(1'b0);
  clocks(10);
  single(31);
  wait_idle(PASS_CLOCKS, "clearing pass");
  check_counter("LT_DROP of the cancelled wait", count_drop, 1);

  // LT_LOG2 below 18
  low = new_frame(4, LT_LOG2_MIN, 1'b1, 1'b1);
  set_run(1'b1);
  clocks(4);
  single(32);
  add_count(low, 32);
  clocks(20);
  stop_and_drain(5 * f + 16);

  // LT_LOG2 above 30
  cfg.lt_log2 = LT_LOG2_W'(LOG2_HIGH);
  high = new_frame(longint'(now >> LT_LOG2_MAX), LT_LOG2_MAX, 1'b1, 1'b1);
  set_run(1'b1);
  clocks(4);
  single(33);
  add_count(high, 33);
  clocks(20);
  stop_and_drain(coarse_t'(high.frame + 1) * f_high + 16);

  check_frame(low, "frame of 2^18");
  check_frame(high, "frame of 2^30");
  check_done("clamp_cancel");
  check_counter("LT_DROP", count_drop, 1);
endtask

// ---------------------------------------------------------------------------
// Randoms over four frames, WINDOW 16
// ---------------------------------------------------------------------------
// Frame 4 holds singles of blocks 0, 2 and 7 and imports that pass or fail
// the OWNED and FAN tests, frame 5 is opened by an import single, frame 6
// has no singles and gives eleven words, and frame 7 ends at the stop.
task automatic test_rs_frames();
  localparam int LOG2 = 18;
  coarse_t f;
  frame_t  first;
  frame_t  second;
  frame_t  empty;
  frame_t  last;

  watchdog = 1_500_000;
  f        = frame_len(LOG2);
  start(LOG2, 4 * f + 100);
  cfg.rs_enable = 1'b1;
  cfg.window    = WINDOW_W'(16);
  first  = new_frame(4, LOG2, 1'b1);
  second = new_frame(5, LOG2, 1'b0);
  empty  = new_frame(6, LOG2, 1'b0);
  last   = new_frame(7, LOG2, 1'b0, 1'b1);
  set_run(1'b1);
  clocks(2);

  // later writes of WINDOW and RS_EN wait for the next measurement
  cfg.window    = WINDOW_W'(3);
  cfg.rs_enable = 1'b0;

  // frame 4
  for (int i = 0; i < 6; i++) begin
    single(i);
    add_count(first, i);
  end
  for (int i = 0; i < 3; i++) begin
    single(2 * 256 + 17);
    add_count(first, 2 * 256 + 17);
  end
  single(7 * 256 + 255);
  add_count(first, 7 * 256 + 255);
  remote(1, 3 * 256 + 4, 9, 1'b1);
  add_remote(first, 1, 3 * 256 + 4, 9, 1'b1);
  remote(1, 3 * 256 + 5, 9, 1'b0);
  add_remote(first, 1, 3 * 256 + 5, 9, 1'b0);
  remote(2, 1, LOCAL_SECTOR, 1'b1);
  add_remote(first, 2, 1, LOCAL_SECTOR, 1'b1);
  for (int j = 1; j <= NUM_IMPORTS; j++) begin
    remote(j, (j - 1) * 256 + j, (LOCAL_SECTOR + j) % NUM_SECTORS, 1'b1);
    add_remote(first, j, (j - 1) * 256 + j, (LOCAL_SECTOR + j) % NUM_SECTORS, 1'b1);
  end

  // FAN is taken in the clock of each single
  cfg.fan = 16'hFFEE;
  remote(1, 3 * 256 + 6, 9, 1'b1);
  add_remote(first, 1, 3 * 256 + 6, 9, 1'b1);
  remote(8, 7 * 256, 12, 1'b1);
  add_remote(first, 8, 7 * 256, 12, 1'b1);
  cfg.fan = 16'hFFFE;
  remote(8, 7 * 256, 12, 1'b1);
  add_remote(first, 8, 7 * 256, 12, 1'b1);

  // watermarks of imports are not counted
  beat(1'b1, coarse_to_time(now - 20), 3 * 256, 1);
  beat(1'b1, coarse_to_time(now - 20), 3 * 256, 6);

  // frame 5 opens on an import single at its start, counted in it
  run_until(5 * f + 20);
  remote(3, 256, 9, 1'b1);
  add_remote(second, 3, 256, 9, 1'b1);
  for (int i = 0; i < 4; i++) begin
    single(256 + 2 * i);
    add_count(second, 256 + 2 * i);
    remote(3, 4 * 256 + i, 10, 1'b1);
    add_remote(second, 3, 4 * 256 + i, 10, 1'b1);
  end
  single(6 * 256 + 9);
  add_count(second, 6 * 256 + 9);
  remote(5, 5 * 256, 6, 1'b1);
  add_remote(second, 5, 5 * 256, 6, 1'b1);

  // frame 6 without singles, frame 7 to the stop
  skip_to(6 * f + 2);
  mark(6 * f);
  skip_to(7 * f + 2);
  mark(7 * f);
  single(40);
  add_count(last, 40);
  remote(4, 2 * 256, 0, 1'b1);
  add_remote(last, 4, 2 * 256, 0, 1'b1);
  stop_and_drain(7 * f + 100);

  check_frame(first, "frame 4");
  check_frame(second, "frame 5");
  check_frame(empty, "frame 6");
  check_frame(last, "frame 7");
  check_done("rs_frames");
  check_counter("LT_FRAMES", count_frames, 4);
endtask

// ---------------------------------------------------------------------------
// RS_EN without LT_EN, then LT_EN without RS_EN, then both, WINDOW 1 and 2^30
// ---------------------------------------------------------------------------
// Import singles open the core gate only while the measurement counts
// randoms.
task automatic test_rs_off();
  localparam int LOG2 = 30;
  coarse_t f;
  frame_t  plain;
  frame_t  counted;
  int      gate_before;

  watchdog = 300_000;
  f        = frame_len(LOG2);
  start(LOG2, 2 * f + 100);
  cfg.lt_enable = 1'b0;
  cfg.rs_enable = 1'b1;
  cfg.window    = WINDOW_W'(1);
  set_run(1'b1);
  clocks(8);
  gate_before = gate_clocks;
  for (int i = 0; i < 6; i++) begin
    single(i);
    remote(1 + i, 256 * i, 9, 1'b1);
  end
  clocks(4);
  check_counter("gate clocks without LT_EN", gate_clocks - gate_before, 0);
  if (!idle) fail("unit not idle with RS_EN and no LT_EN");
  set_run(1'b0);
  clocks(8);
  check_counter("words without LT_EN", words.size(), 0);

  // LT_EN alone
  cfg.lt_enable = 1'b1;
  cfg.rs_enable = 1'b0;
  plain = new_frame(2, LOG2, 1'b1, 1'b1);
  set_run(1'b1);
  clocks(8);
  gate_before = gate_clocks;
  for (int i = 0; i < 6; i++) remote(1 + i, 256 * i, 9, 1'b1);
  clocks(4);
  check_counter("gate clocks for import singles without RS_EN", gate_clocks - gate_before, 0);
  single(300);
  add_count(plain, 300);
  stop_and_drain(now);

  // both
  cfg.rs_enable = 1'b1;
  counted = new_frame(2, LOG2, 1'b1, 1'b1);
  set_run(1'b1);
  clocks(8);
  gate_before = gate_clocks;
  for (int i = 0; i < 6; i++) begin
    remote(1 + i, 256 * i + 3, 9, 1'b1);
    add_remote(counted, 1 + i, 256 * i + 3, 9, 1'b1);
  end
  clocks(4);
  if (gate_clocks == gate_before) fail("import singles left the gate shut with RS_EN");
  for (int i = 0; i < 5; i++) begin
    single(7 * 256 + i);
    add_count(counted, 7 * 256 + i);
  end
  remote(8, 7 * 256, 9, 1'b1);
  add_remote(counted, 8, 7 * 256, 9, 1'b1);
  stop_and_drain(now);

  check_frame(plain, "frame without randoms");
  check_frame(counted, "frame with randoms");
  check_done("rs_off");
endtask

// ---------------------------------------------------------------------------
// A mantissa that loses set bits, WINDOW 15
// ---------------------------------------------------------------------------
// P = 30 * 17001 * 16999 lies between 2^32 and 2^34, so two bits of it are
// cut, one of them set.
task automatic test_rs_truncate();
  localparam int LOG2 = 20;
  localparam int N    = 17001;
  localparam int M    = 16999;
  coarse_t f;
  frame_t  record;

  watchdog = 400_000;
  f        = frame_len(LOG2);
  start(LOG2, 4 * f + 100);
  cfg.rs_enable = 1'b1;
  cfg.window    = WINDOW_W'(15);
  record = new_frame(4, LOG2, 1'b1, 1'b1);
  set_run(1'b1);
  clocks(2);
  for (int i = 0; i < N; i++) begin
    single(6 * 256 + i % 5);
    if (i < M) remote(5, 2 * 256 + i % 7, 9, 1'b1);
  end
  add_count(record, 6 * 256, (N + 4) / 5);
  for (int c = 1; c < 5; c++) add_count(record, 6 * 256 + c, (N + 4 - c) / 5);
  add_remote(record, 5, 2 * 256, 9, 1'b1, M);
  stop_and_drain(now);

  check_frame(record, "frame 4");
  check_done("rs_truncate");
endtask

// ---------------------------------------------------------------------------
// A stalled consumer past the deadline with 512 estimate words
// ---------------------------------------------------------------------------
task automatic test_rs_deadline();
  localparam int LOG2 = 18;
  coarse_t f;
  frame_t  late;
  frame_t  next;

  watchdog = 900_000;
  f        = frame_len(LOG2);
  start(LOG2, 4 * f + 100);
  cfg.rs_enable = 1'b1;
  late = new_frame(4, LOG2, 1'b1);
  next = new_frame(5, LOG2, 1'b0, 1'b1);
  set_run(1'b1);
  clocks(2);
  for (int b = 0; b < NUM_BLOCKS; b++) begin
    single(b * 256 + 3 * b);
    add_count(late, b * 256 + 3 * b);
  end
  for (int j = 1; j <= NUM_IMPORTS; j++) begin
    for (int k = 0; k < NUM_BLOCKS; k++) begin
      for (int i = 0; i <= (j + k) % 3; i++) begin
        remote(j, k * 256 + i, 9, 1'b1);
        add_remote(late, j, k * 256 + i, 9, 1'b1);
      end
    end
  end
  skip_to(5 * f + 2);
  mark(5 * f);

  // list mode takes nothing until about 100 words past the deadline
  live.ready = 1'b0;
  skip_to(6 * f - LT_DEADLINE_MARGIN - 8);
  check_counter("live words dropped before the deadline", count_dropped, 0);
  while (count_dropped < 100) clocks(1);
  live.ready = 1'b1;
  single(21);
  add_count(next, 21);
  remote(2, 21, 9, 1'b1);
  add_remote(next, 2, 21, 9, 1'b1);
  stop_and_drain(6 * f + 16);

  check_frame(late, "late frame");
  check_frame(next, "frame 5");
  check_done("rs_deadline");
endtask

// ---------------------------------------------------------------------------
// Randoms counts at 2^RANDOMS_COUNT_W - 1
// ---------------------------------------------------------------------------
// Frame 4 saturates N of block 0 and an M with partners, frame 5 only an N
// without partner, and frame 6 stays one below the limit.
task automatic test_rs_saturate();
  localparam int LOG2 = 18;
  coarse_t f;
  frame_t  both;
  frame_t  alone;
  frame_t  below;

  watchdog = 900_000;
  f        = frame_len(LOG2);
  if (RANDOMS_MAX > 255) fail("randoms counts too wide for this test");
  start(LOG2, 4 * f + 100);
  cfg.rs_enable = 1'b1;
  cfg.window    = WINDOW_W'(5);
  both  = new_frame(4, LOG2, 1'b1);
  alone = new_frame(5, LOG2, 1'b0);
  below = new_frame(6, LOG2, 1'b0, 1'b1);
  set_run(1'b1);
  clocks(2);

  for (int i = 0; i < RANDOMS_MAX + 5; i++) begin
    single(i % 200);
    add_count(both, i % 200);
  end
  for (int i = 0; i < 2; i++) begin
    single(256 + i);
    add_count(both, 256 + i);
  end
  for (int i = 0; i < 3; i++) begin
    remote(1, i, 9, 1'b1);
    add_remote(both, 1, i, 9, 1'b1);
  end
  for (int i = 0; i < RANDOMS_MAX + 1; i++) begin
    remote(2, 2 * 256 + i % 100, 9, 1'b1);
    add_remote(both, 2, 2 * 256 + i % 100, 9, 1'b1);
  end
  remote(3, 3 * 256, 9, 1'b1);
  add_remote(both, 3, 3 * 256, 9, 1'b1);

  skip_to(5 * f + 2);
  mark(5 * f);
  for (int i = 0; i < RANDOMS_MAX; i++) begin
    single(3 * 256 + i % 50);
    add_count(alone, 3 * 256 + i % 50);
  end

  skip_to(6 * f + 2);
  mark(6 * f);
  for (int i = 0; i < RANDOMS_MAX - 1; i++) begin
    single(4 * 256 + i);
    add_count(below, 4 * 256 + i);
    remote(1, 0, 9, 1'b1);
    add_remote(below, 1, 0, 9, 1'b1);
  end
  stop_and_drain(6 * f + 100);

  check_frame(both, "frame 4");
  check_frame(alone, "frame 5");
  check_frame(below, "frame 6");
  check_done("rs_saturate");
endtask

// ---------------------------------------------------------------------------
// RS_EN and WINDOW taken at a RUN rise whose opening waits
// ---------------------------------------------------------------------------
task automatic test_rs_wait();
  localparam int LOG2      = 18;
  localparam int LOG2_NEXT = 19;
  coarse_t f;
  coarse_t f_next;
  frame_t  stopped;
  frame_t  reopened;
  longint  frame_next;
  int      waited;

  watchdog = 900_000;
  f        = frame_len(LOG2);
  f_next   = frame_len(LOG2_NEXT);
  start(LOG2, 4 * f + 100);
  cfg.rs_enable = 1'b1;
  cfg.window    = WINDOW_W'(16);
  stopped = new_frame(4, LOG2, 1'b1, 1'b1);
  set_run(1'b1);
  clocks(2);
  single(2 * 256 + 5);
  add_count(stopped, 2 * 256 + 5);
  remote(7, 5 * 256, 9, 1'b1);
  add_remote(stopped, 7, 5 * 256, 9, 1'b1);
  clocks(20);
  set_run(1'b0);
  clocks(5);
  stream_idle = 1'b1;

  // list mode holds the sweep while RUN rises with new settings
  live.ready    = 1'b0;
  skip_to(5 * f + 40);
  cfg.lt_log2   = LT_LOG2_W'(LOG2_NEXT);
  cfg.window    = WINDOW_W'(7);
  set_run(1'b1);
  single(9);
  remote(1, 9, 9, 1'b1);
  clocks(20);
  cfg.window    = WINDOW_W'(2);
  cfg.rs_enable = 1'b0;
  cfg.lt_log2   = LT_LOG2_W'(LOG2_NEXT + 2);
  live.ready    = 1'b1;
  waited        = 0;
  while (count_frames == 0 && waited < 1000) begin
    clocks(1);
    waited++;
  end
  if (count_frames == 0) fail("the sweep of frame 4 did not end");
  clocks(4);

  frame_next       = longint'(now >> LOG2_NEXT);
  reopened         = new_frame(frame_next, LOG2_NEXT, 1'b1, 1'b1);
  reopened.randoms = 1'b1;
  reopened.window  = 7;
  single(3 * 256 + 11);
  add_count(reopened, 3 * 256 + 11);
  remote(1, 4 * 256, 9, 1'b1);
  add_remote(reopened, 1, 4 * 256, 9, 1'b1);
  remote(1, 4 * 256, 9, 1'b1);
  add_remote(reopened, 1, 4 * 256, 9, 1'b1);
  clocks(20);
  set_run(1'b0);
  clocks(5);
  stream_idle = 1'b1;
  skip_to(coarse_t'(frame_next + 1) * f_next + 16);
  wait_idle(40_000, "final sweep");

  check_frame(stopped, "stopped frame");
  check_frame(reopened, "reopened frame");
  check_done("rs_wait");
  check_counter("LT_DROP", count_drop, 1);
endtask

task automatic run_test(input string name);
  case (name)
    "frames":           test_frames();
    "dead_limit":       test_dead_limit();
    "saturate":         test_saturate();
    "forward":          test_forward();
    "sweep_overlap":    test_sweep_overlap();
    "clear_pass":       test_clear_pass();
    "open_after_sweep": test_open_after_sweep();
    "deadline":         test_deadline();
    "fifo_full":        test_fifo_full();
    "run_gap":          test_run_gap();
    "drain_past_end":   test_drain_past_end();
    "sweep_race":       test_sweep_race();
    "all_pairs":        test_all_pairs();
    "clamp_cancel":     test_clamp_cancel();
    "rs_frames":        test_rs_frames();
    "rs_off":           test_rs_off();
    "rs_truncate":      test_rs_truncate();
    "rs_deadline":      test_rs_deadline();
    "rs_saturate":      test_rs_saturate();
    "rs_wait":          test_rs_wait();
    default:            fail($sformatf("unknown test %s", name));
  endcase
endtask
