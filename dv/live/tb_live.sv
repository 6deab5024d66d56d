// =============================================================================
// tb_live.sv : directed testbench of the live-time unit
// =============================================================================

module tb_live
  import brg_pkg::*;
#(
    parameter int RANDOMS_COUNT_W = RS_COUNT_W
);

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  localparam int     COUNT_MAX    = (1 << LT_COUNT_W) - 1;
  localparam int     PASS_CLOCKS  = LT_WORDS;
  localparam longint RANDOMS_MAX  = (longint'(1) << RANDOMS_COUNT_W) - 1;
  localparam int     LOCAL_SECTOR = 5;

  logic     clk = 1'b0;
  logic     rst_n;
  cfg_t     cfg;
  coarse_t  now;
  coarse_t  stride;
  logic     stream_idle;
  cnt_inc_t inc_frames;
  cnt_inc_t inc_saturated;
  cnt_inc_t inc_drop;
  logic     idle;

  brg_merge_if merged ();
  brg_dead_if  dead ();
  brg_live_if  live ();

  always #5 clk = ~clk;

  brg_live #(
      .RANDOMS_COUNT_W(RANDOMS_COUNT_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cg_open         (!rst_n),
      .test_cg_en      (1'b0),
      .cfg             (cfg),
      .now             (now),
      .merged          (merged.dst),
      .dead            (dead.dst),
      .stream_idle     (stream_idle),
      .live            (live.src),
      .inc_lt_frames   (inc_frames),
      .inc_lt_saturated(inc_saturated),
      .inc_lt_drop     (inc_drop),
      .idle            (idle)
  );

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  typedef struct {
    longint     frame;
    logic       open;
    logic       stop;
    int         log2;
    longint     dead      [NUM_BLOCKS];
    int         counts    [int];
    logic       saturated;
    int         lost;
    longint     span;
    logic       randoms;
    int         window;
    longint     local_singles  [NUM_BLOCKS];
    longint     remote_singles [NUM_IMPORTS][NUM_BLOCKS];
  } frame_t;

  typedef struct {
    logic [LM_W-1:0] word;
    logic            dropped;
  } out_t;

  string  test_name;
  int     errors;
  longint cycle;
  longint watchdog;
  out_t   words          [$];
  int     count_frames;
  int     count_saturated;
  int     count_drop;
  int     count_dropped;
  int     gate_clocks;
  logic   ready_random;
  int     ready_percent;
  int     next_record;
  coarse_t first_drop_now;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + stride;
  end

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("TEST FAILED: watchdog at %0d clocks in %s", cycle, test_name);
      $finish;
    end
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("error at clock %0d: %s", cycle, text);
  endfunction

  task automatic clocks(input longint count);
    repeat (count) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Live output
  // ---------------------------------------------------------------------------
  logic            held_valid;
  logic [LM_W-1:0] held_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      if (live.valid && live.ready) begin
        words.push_back('{word: live.word, dropped: 1'b0});
      end else if (live.valid && live.expired) begin
        words.push_back('{word: live.word, dropped: 1'b1});
        if (count_dropped == 0) first_drop_now <= now;
        count_dropped <= count_dropped + 1;
      end
      if (held_valid && !live.valid) begin
        fail("a live word was withdrawn before list mode took it");
      end else if (held_valid && live.word != held_word) begin
        fail($sformatf("a held live word changed from %h to %h", held_word, live.word));
      end
      held_valid      <= live.valid && !live.ready && !live.expired;
      held_word       <= live.word;
      count_frames    <= count_frames + int'(inc_frames);
      count_saturated <= count_saturated + int'(inc_saturated);
      count_drop      <= count_drop + int'(inc_drop);
      gate_clocks     <= gate_clocks + int'(dut.u_clock_gate.enable);
    end
  end

  always @(negedge clk) begin
    if (ready_random) live.ready <= ($urandom_range(99) < ready_percent);
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic coarse_t frame_len(input int log2);
    return coarse_t'(1) << log2;
  endfunction

  function automatic coarse_t frame_start(input longint frame, input int log2);
    return coarse_t'(frame) << log2;
  endfunction

  task automatic start(input int log2, input coarse_t start_time, input logic wait_pass = 1'b1);
    @(negedge clk);
    rst_n          = 1'b0;
    cfg            = '0;
    cfg.lt_enable  = 1'b1;
    cfg.lt_log2    = LT_LOG2_W'(log2);
    cfg.window     = WINDOW_W'(4);
    cfg.fan        = 16'hFFFE;
    cfg.sector_id  = SECTOR_W'(LOCAL_SECTOR);
    merged.valid   = 1'b0;
    merged.data    = '0;
    dead.valid     = 1'b0;
    dead.coarse    = '0;
    dead.amount    = '0;
    stream_idle    = 1'b0;
    live.ready     = 1'b1;
    ready_random   = 1'b0;
    ready_percent  = 100;
    stride         = 1;
    now            = start_time;
    clocks(3);
    now   = start_time;
    rst_n = 1'b1;
    words.delete();
    count_frames    = 0;
    count_saturated = 0;
    count_drop      = 0;
    count_dropped   = 0;
    gate_clocks     = 0;
    next_record     = 0;
    if (wait_pass) wait_idle(PASS_CLOCKS + 64, "clearing pass");
  endtask

  task automatic wait_idle(input int limit, input string what);
    int waited = 0;
    @(negedge clk);
    while (!idle && waited < limit) begin
      clocks(1);
      waited++;
    end
    if (!idle) fail($sformatf("unit not idle %0d clocks into the %s", limit, what));
  endtask

  task automatic set_run(input logic value);
    cfg.run = value;
    if (value) stream_idle = 1'b0;
  endtask

  // one merged beat, then one clock without, as the merge gives at most one
  // beat per two clocks
  task automatic beat(input logic wm, input time_t ts, input int index, input int origin = 0,
                      input logic layer = 1'b0);
    merged.valid               = 1'b1;
    merged.data                = '0;
    merged.data.wm             = wm;
    merged.data.single.ts      = ts;
    merged.data.single.crystal = CRYSTAL_W'(index);
    merged.data.single.crystal[CRYSTAL_W-1-:SECTOR_W] = SECTOR_W'(origin == 0 ? LOCAL_SECTOR : 9);
    merged.data.single.layer   = layer;
    merged.data.single.energy  = 16'd511;
    merged.data.origin         = ORIGIN_W'(origin);
    @(negedge clk);
    merged.valid = 1'b0;
    @(negedge clk);
  endtask

  // local single in the next clock only, faster than the merge can give
  task automatic single_now(input int index);
    merged.valid               = 1'b1;
    merged.data                = '0;
    merged.data.single.ts      = coarse_to_time(now - 20);
    merged.data.single.crystal = CRYSTAL_W'(index);
    merged.data.single.energy  = 16'd511;
    @(negedge clk);
    merged.valid = 1'b0;
  endtask

  // local single a few periods behind now
  task automatic single(input int index, input int lag = 20, input logic layer = 1'b0);
    beat(1'b0, coarse_to_time(now - coarse_t'(lag)) + time_t'(index % 4096), index, 0, layer);
  endtask

  // import single of a given sector and OWNED flag, a few periods behind now
  task automatic remote(input int origin, input int index, input int sector, input logic owned,
                        input int lag = 20);
    merged.valid               = 1'b1;
    merged.data                = '0;
    merged.data.single.ts      = coarse_to_time(now - coarse_t'(lag)) + time_t'(index % 4096);
    merged.data.single.crystal = CRYSTAL_W'(index);
    merged.data.single.crystal[CRYSTAL_W-1-:SECTOR_W] = SECTOR_W'(sector);
    merged.data.single.energy  = 16'd511;
    merged.data.origin         = ORIGIN_W'(origin);
    merged.data.owned          = owned;
    @(negedge clk);
    merged.valid = 1'b0;
    @(negedge clk);
  endtask

  task automatic mark(input coarse_t coarse);
    beat(1'b1, coarse_to_time(coarse), 0);
  endtask

  // dead amount of the clock's now for every block
  task automatic report_dead(input int amount [NUM_BLOCKS]);
    dead.valid  = 1'b1;
    dead.coarse = now;
    for (int b = 0; b < NUM_BLOCKS; b++) dead.amount[b] = DEAD_AMOUNT_W'(amount[b]);
    @(negedge clk);
    dead.valid  = 1'b0;
    dead.amount = '0;
  endtask

  task automatic run_until(input coarse_t target);
    while (coarse_lt(now, target)) @(negedge clk);
  endtask

  // Steps now up to a target in strides of 4096 from a multiple of 4096, so
  // that now still lands on every frame boundary on the way.
  task automatic skip_to(input coarse_t target);
    localparam coarse_t STEP = coarse_t'(1) << 12;
    stride = 1;
    while (now[11:0] != '0 && coarse_lt(now, target)) @(negedge clk);
    if (coarse_lt(now + 2 * STEP, target)) begin
      stride = STEP;
      while (coarse_lt(now + 2 * STEP, target)) @(negedge clk);
    end
    stride = 1;
    while (coarse_lt(now, target)) @(negedge clk);
  endtask

  // RUN clear, the stream drained, and the last sweep out
  task automatic stop_and_drain(input coarse_t sweep_by, input int limit = 40_000);
    set_run(1'b0);
    clocks(4);
    stream_idle = 1'b1;
    clocks(4);
    if (coarse_lt(now, sweep_by)) skip_to(sweep_by);
    wait_idle(limit, "final sweep");
  endtask

  // ---------------------------------------------------------------------------
  // Frame records
  // ---------------------------------------------------------------------------
  // The larger record functions are kept out of line (no_inline_task), because
  // copies at every call made the initial process too large to compile in the
  // coverage build. Such a function must read nothing but its arguments.
  function automatic frame_t empty_frame(input longint frame, input int log2, input logic open,
                                         input logic stop);
    /*verilator no_inline_task*/
    frame_t record;
    record.frame     = frame;
    record.open      = open;
    record.stop      = stop;
    record.log2      = log2;
    for (int b = 0; b < NUM_BLOCKS; b++) record.dead[b] = 0;
    record.saturated = 1'b0;
    record.lost      = 0;
    record.span      = -1;
    record.randoms   = 1'b0;
    record.window    = 0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      record.local_singles[b] = 0;
      for (int j = 0; j < NUM_IMPORTS; j++) record.remote_singles[j][b] = 0;
    end
    return record;
  endfunction

  // The window and RS_EN of a record are those of cfg when it is made, so a
  // test makes its records before it changes either.
  function automatic frame_t new_frame(input longint frame, input int log2, input logic open,
                                       input logic stop = 1'b0);
    frame_t record;
    record         = empty_frame(frame, log2, open, stop);
    record.randoms = cfg.rs_enable;
    record.window  = int'(cfg.window);
    return record;
  endfunction

  function automatic longint randoms_sum(input longint count, input int amount);
    return (count + amount > RANDOMS_MAX) ? RANDOMS_MAX : count + amount;
  endfunction

  // a local single adds to its crystal and to N of its block
  function automatic void add_count(ref frame_t record, input int index, input int amount = 1);
    int value;
    value = record.counts.exists(index) ? record.counts[index] : 0;
    value += amount;
    record.counts[index] = (value > COUNT_MAX) ? COUNT_MAX : value;
    if (value >= COUNT_MAX) record.saturated = 1'b1;
    record.local_singles[index/256] = randoms_sum(record.local_singles[index/256], amount);
  endfunction

  // An import single adds to M of its import and block when it came through
  // an owned import and FAN, as cfg holds it now, accepts its sector.
  function automatic void add_remote(ref frame_t record, input int origin, input int index,
                                     input int sector, input logic owned, input int amount = 1);
    int block;
    int offset;
    block  = (index / 256) % NUM_BLOCKS;
    offset = (sector - int'(cfg.sector_id)) & (NUM_SECTORS - 1);
    if (owned && cfg.fan[offset]) begin
      record.remote_singles[origin-1][block] = randoms_sum(record.remote_singles[origin-1][block],
                                                           amount);
    end
  endfunction

  function automatic logic [LM_W-1:0] tag(input logic [3:0] subtype, input longint frame);
    logic [LM_W-1:0] word;
    word                                     = '0;
    word[63:62]                              = LM_TAG;
    word[61:58]                              = subtype;
    word[LT_FRAME_LSB+:LT_FRAME_W]           = LT_FRAME_W'(frame);
    return word;
  endfunction

  // R = 2 W N M / 2^log2 as a truncated 32-bit mantissa and its exponent
  function automatic logic [LM_W-1:0] estimate_word(input frame_t record, input int b,
                                                    input int j, input int k);
    logic [LM_W-1:0] word;
    logic [63:0]     product;
    logic [63:0]     mantissa;
    int              top;
    int              exponent;
    product = 64'(2 * record.window) * 64'(record.local_singles[b])
            * 64'(record.remote_singles[j][k]);
    top = 63;
    while (!product[top]) top--;
    mantissa = (top >= 31) ? product >> (top - 31) : product << (31 - top);
    exponent = top - 31 - record.log2;
    word                                   = tag(TAG_RANDOMS, record.frame);
    word[RS_SATURATED_BIT]                 = (record.local_singles[b] == RANDOMS_MAX)
                                           || (record.remote_singles[j][k] == RANDOMS_MAX);
    word[RS_BLOCK_LSB+:BLOCK_W]            = BLOCK_W'(b);
    word[RS_IMPORT_LSB+:IMPORT_W]          = IMPORT_W'(j);
    word[RS_REMOTE_LSB+:BLOCK_W]           = BLOCK_W'(k);
    word[RS_EXP_LSB+:RS_EXP_W]             = RS_EXP_W'(exponent);
    word[RS_MANT_W-1:0]                    = mantissa[RS_MANT_W-1:0];
    return word;
  endfunction

  function automatic logic randoms_saturated(input frame_t record);
    /*verilator no_inline_task*/
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (record.local_singles[b] == RANDOMS_MAX) return 1'b1;
      for (int j = 0; j < NUM_IMPORTS; j++) begin
        if (record.remote_singles[j][b] == RANDOMS_MAX) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // header, dead, pair and estimate words of one record in output order
  function automatic void frame_words(input frame_t record, output logic [LM_W-1:0] expected [$],
                                      output int pairs, output int saturated,
                                      output int estimates);
    /*verilator no_inline_task*/
    logic [LM_W-1:0] word;

    expected.delete();
    word                                 = tag(TAG_FRAME, record.frame);
    word[LT_OPEN_BIT]                    = record.open;
    word[LT_STOP_BIT]                    = record.stop;
    word[LT_LOG2_LSB+:LT_LOG2_W]         = LT_LOG2_W'(record.log2);
    word[LT_WINDOW_LSB+:LT_WINDOW_W]     = LT_WINDOW_W'(record.window - 1);
    word[COARSE_W-1:0]                   = frame_start(record.frame, record.log2);
    expected.push_back(word);
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      word                               = tag(TAG_DEAD, record.frame);
      word[LT_BLOCK_LSB+:BLOCK_W]        = BLOCK_W'(b);
      word[LT_DEAD_W-1:0]                = LT_DEAD_W'(record.dead[b]);
      expected.push_back(word);
    end
    pairs     = 0;
    saturated = 0;
    for (int pair = 0; pair < LT_WORDS / 2; pair++) begin
      int even;
      int odd;
      even = record.counts.exists(2 * pair) ? record.counts[2*pair] : 0;
      odd  = record.counts.exists(2 * pair + 1) ? record.counts[2*pair+1] : 0;
      if (even != 0 || odd != 0) begin
        word                              = tag(TAG_PAIR, record.frame);
        word[LT_PAIR_LSB+:LT_PAIR_W]      = LT_PAIR_W'(pair);
        word[LT_ODD_LSB+:LT_COUNT_W]      = LT_COUNT_W'(odd);
        word[LT_COUNT_W-1:0]              = LT_COUNT_W'(even);
        expected.push_back(word);
        pairs++;
      end
      saturated += int'(even == COUNT_MAX) + int'(odd == COUNT_MAX);
    end
    estimates = 0;
    if (record.randoms) begin
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        for (int j = 0; j < NUM_IMPORTS; j++) begin
          for (int k = 0; k < NUM_BLOCKS; k++) begin
            if (record.local_singles[b] != 0 && record.remote_singles[j][k] != 0) begin
              expected.push_back(estimate_word(record, b, j, k));
              estimates++;
            end
          end
        end
      end
    end
  endfunction

  // every mismatch between a record and the output from a given word on
  function automatic void compare_frame(input frame_t record, input string what,
                                       input out_t observed [$], inout int position,
                                       output string problems [$]);
    /*verilator no_inline_task*/
    logic [LM_W-1:0] expected [$];
    logic [LM_W-1:0] word;
    int              pairs;
    int              estimates;
    int              saturated;
    int              dropped_pairs;
    int              dropped_estimates;

    frame_words(record, expected, pairs, saturated, estimates);
    dropped_pairs     = 0;
    dropped_estimates = 0;
    for (int i = 0; i < expected.size(); i++) begin
      if (position >= observed.size()) begin
        problems.push_back($sformatf("%s: output ends at word %0d of %0d", what, i,
                                     expected.size() + 1));
        return;
      end
      if (observed[position].dropped) begin
        if (expected[i][61:58] == TAG_PAIR) dropped_pairs++;
        if (expected[i][61:58] == TAG_RANDOMS) dropped_estimates++;
      end else if (observed[position].word != expected[i]) begin
        problems.push_back($sformatf("%s: word %0d is %h, expected %h", what, i,
                                     observed[position].word, expected[i]));
      end
      position++;
    end

    if (record.randoms) begin
      if (position >= observed.size()) begin
        problems.push_back($sformatf("%s: no randoms trailer", what));
        return;
      end
      word                                     = tag(TAG_RANDOMS, record.frame);
      word[RS_END_BIT]                         = 1'b1;
      word[RS_SATURATED_BIT]                   = randoms_saturated(record);
      word[RS_LOST_LSB+:RS_WORD_COUNT_W]       = RS_WORD_COUNT_W'(dropped_estimates);
      word[RS_WRITTEN_LSB+:RS_WORD_COUNT_W]    = RS_WORD_COUNT_W'(estimates - dropped_estimates);
      if (observed[position].word != word) begin
        problems.push_back($sformatf(
                           "%s: randoms trailer %h, expected %h (%0d estimates, %0d dropped)", what,
                           observed[position].word, word, estimates, dropped_estimates));
      end
      position++;
    end

    if (position >= observed.size()) begin
      problems.push_back($sformatf("%s: no trailer", what));
      return;
    end
    word = observed[position].word;
    position++;
    if (word[63:62] != LM_TAG || word[61:58] != TAG_FRAME || !word[LT_TRAILER_BIT]) begin
      problems.push_back($sformatf("%s: trailer expected, found %h", what, word));
      return;
    end
    if (word[LT_FRAME_LSB+:LT_FRAME_W] != LT_FRAME_W'(record.frame)) begin
      problems.push_back($sformatf("%s: trailer of frame %0d mod 4", what,
                                   word[LT_FRAME_LSB+:LT_FRAME_W]));
    end
    if (word[LT_SATURATED_BIT] != (saturated != 0)) begin
      problems.push_back($sformatf("%s: saturation bit %b, expected %b", what,
                                   word[LT_SATURATED_BIT], saturated != 0));
    end
    if (int'(word[LT_LOST_LSB+:LT_PAIR_COUNT_W]) != dropped_pairs) begin
      problems.push_back($sformatf("%s: %0d pair words lost, %0d dropped", what,
                                   word[LT_LOST_LSB+:LT_PAIR_COUNT_W], dropped_pairs));
    end
    if (int'(word[LT_WRITTEN_LSB+:LT_PAIR_COUNT_W]) != pairs - dropped_pairs) begin
      problems.push_back($sformatf("%s: %0d pair words written, %0d taken", what,
                                   word[LT_WRITTEN_LSB+:LT_PAIR_COUNT_W], pairs - dropped_pairs));
    end
    if (record.span >= 0 && longint'(word[LT_SPAN_W-1:0]) != record.span) begin
      problems.push_back($sformatf("%s: span %0d, expected %0d", what, word[LT_SPAN_W-1:0],
                                   record.span));
    end
    if (word[31] != 1'b0) begin
      problems.push_back($sformatf("%s: trailer %h has bits outside its fields", what, word));
    end
  endfunction

  // Words of one record from the next unread output word on. Dropped words
  // are skipped, and both trailers are compared field by field.
  function automatic void check_frame(input frame_t record, input string what);
    string problems [$];
    compare_frame(record, what, words, next_record, problems);
    foreach (problems[i]) fail(problems[i]);
  endfunction

  function automatic void check_done(input string what);
    if (next_record != words.size()) begin
      fail($sformatf("%s: %0d words after the last expected frame", what,
                     words.size() - next_record));
      for (int i = next_record; i < words.size() && i < next_record + 4; i++) begin
        $display("  extra word %h", words[i].word);
      end
    end
  endfunction

  function automatic void check_counter(input string name, input int value, input int expected);
    if (value != expected) fail($sformatf("%s is %0d, expected %0d", name, value, expected));
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "tb_live_tests.svh"

  initial begin
    errors   = 0;
    cycle    = 0;
    watchdog = 200_000;
    rst_n    = 1'b0;
    cfg      = '0;
    now      = '0;
    stride   = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "frames";
    run_test(test_name);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
