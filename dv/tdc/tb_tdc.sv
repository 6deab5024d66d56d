// =============================================================================
// tb_tdc.sv : fine table, hit and code-density build testbench
// =============================================================================

module tb_tdc;
  import brg_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  localparam int WATCHDOG = 2_000_000;
  localparam int FINE_LIMIT = (1 << FINE_W) - 1;
  localparam int BIN_LIMIT = (1 << CD_COUNT_W) - 1;
  localparam int BUILD_CLOCKS = 200;

  logic                      clk = 1'b0;
  logic                      rst_n;
  cfg_t                      cfg;
  cmd_t                      cmd;
  coarse_t                   now;
  logic                      tdc_valid;
  logic     [TDC_WORD_W-1:0] tdc_word;
  logic                      cd_done;
  cnt_inc_t                  inc_tdc_hits;
  cnt_inc_t                  inc_tdc_discard;
  logic                      idle;

  brg_hit_if hits ();
  brg_tbl_if tbl ();

  always #5 clk = ~clk;

  brg_tdc dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cg_open        (1'b0),
      .test_cg_en     (1'b0),
      .cfg            (cfg),
      .cmd            (cmd),
      .now            (now),
      .tdc_valid      (tdc_valid),
      .tdc_word       (tdc_word),
      .hits           (hits.src),
      .tbl            (tbl.unit),
      .cd_done        (cd_done),
      .inc_tdc_hits   (inc_tdc_hits),
      .inc_tdc_discard(inc_tdc_discard),
      .idle           (idle)
  );

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  typedef logic [FINE_W-1:0] fine_t;

  string  test_name;
  int     errors;
  longint cycle;
  fine_t  fine_ref       [TBL_FINE_SIZE];
  bit     fine_known     [TBL_FINE_SIZE];
  hit_t   expected_hits  [            $];
  int     hits_checked;
  int     values_checked;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (!rst_n) now <= coarse_t'({$urandom, $urandom});
    else now <= now + 1'b1;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at %0d clocks", cycle);
      $finish;
    end
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("error at clock %0d: %s", cycle, text);
  endfunction

  task automatic clocks(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (!idle) begin
      waited++;
      if (waited > BUILD_CLOCKS) begin
        fail("unit never became idle");
        return;
      end
      @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------
  task automatic table_access(input logic [TBL_SEL_W-1:0] sel, input bit write, input int addr,
                              input logic [31:0] data, output logic [31:0] rdata);
    int waited = 0;
    @(negedge clk);
    if (!idle) fail("table access while the unit is busy");
    tbl.req   = 1'b1;
    tbl.we    = write;
    tbl.sel   = sel;
    tbl.addr  = TBL_ADDR_W'(addr);
    tbl.wdata = data;
    @(negedge clk);
    tbl.req = 1'b0;
    while (!tbl.ack) begin
      waited++;
      if (waited > TBL_MAX_LATENCY) begin
        fail($sformatf("no ack from table %0d address %0d", sel, addr));
        return;
      end
      @(negedge clk);
    end
    rdata = tbl.rdata;
  endtask

  // bits above the entry are written as noise and must not stick
  task automatic fine_write(input int addr, input fine_t value);
    logic [31:0] unused;
    table_access(TBL_FINE, 1'b1, addr, {16'($urandom), value}, unused);
    fine_ref[addr]   = value;
    fine_known[addr] = 1'b1;
  endtask

  task automatic fine_check(input int addr, input string what);
    logic [31:0] rdata;
    table_access(TBL_FINE, 1'b0, addr, $urandom, rdata);
    values_checked++;
    if (rdata !== 32'(fine_ref[addr])) begin
      fail($sformatf("%s: FINE[%0d] read 0x%08h, expected 0x%04h", what, addr, rdata, fine_ref[addr]
           ));
    end
  endtask

  task automatic bin_write(input int bin, input int value);
    logic [31:0] unused;
    table_access(TBL_CDHIST, 1'b1, bin, {8'($urandom), CD_COUNT_W'(value)}, unused);
  endtask

  task automatic bin_read(input int bin, output int value);
    logic [31:0] rdata;
    table_access(TBL_CDHIST, 1'b0, bin, $urandom, rdata);
    if (rdata[31:CD_COUNT_W] !== '0) fail($sformatf("CDHIST[%0d] read 0x%08h", bin, rdata));
    value = int'(rdata[CD_COUNT_W-1:0]);
  endtask

  // ---------------------------------------------------------------------------
  // Reference build
  // ---------------------------------------------------------------------------
  function automatic int log2_used(input int log2);
    if (log2 < 12) return 12;
    if (log2 > 24) return 24;
    return log2;
  endfunction

  // centre of each bin: exact left shift up to 15, rounded half up above
  function automatic void centres(input int counts[CD_BINS], input int log2,
                                  output fine_t value[CD_BINS]);
    longint below = 0;
    longint twice;
    longint centre;
    int     used = log2_used(log2);
    for (int c = 0; c < CD_BINS; c++) begin
      twice = 2 * below + longint'(counts[c]);
      if (used <= 15) centre = twice << (15 - used);
      else centre = (twice + (longint'(1) << (used - 16))) >> (used - 15);
      value[c] = (centre > FINE_LIMIT) ? fine_t'(FINE_LIMIT) : fine_t'(centre);
      below += longint'(counts[c]);
    end
  endfunction

  // bins loaded through the table port, built into one block, then every
  // FINE entry of that block and a few of the others read back
  task automatic build_case(input string what, input int block, input int log2,
                            input int counts[CD_BINS]);
    fine_t value  [CD_BINS];
    int    other;
    for (int c = 0; c < CD_BINS; c++) bin_write(c, counts[c]);
    cfg.cd_block = BLOCK_W'(block);
    cfg.cd_log2  = CD_LOG2_W'(log2);
    run_build();
    centres(counts, log2, value);
    for (int c = 0; c < CD_BINS; c++) begin
      fine_ref[block*CD_BINS+c]   = value[c];
      fine_known[block*CD_BINS+c] = 1'b1;
      fine_check(block * CD_BINS + c, what);
    end
    repeat (8) begin
      other = $urandom_range(TBL_FINE_SIZE - 1);
      if (fine_known[other]) fine_check(other, {what, ", other block"});
    end
  endtask

  task automatic run_build();
    @(negedge clk);
    cmd.cd_build = 1'b1;
    @(negedge clk);
    cmd.cd_build = 1'b0;
    if (idle) fail("unit idle in the clock after CD_BUILD");
    clocks(CD_BINS);
    wait_idle();
  endtask

  function automatic void spread(output int counts[CD_BINS], input int total);
    int left = total;
    for (int c = 0; c < CD_BINS; c++) begin
      counts[c] = (c == CD_BINS - 1) ? left : $urandom_range(0, 2 * left / (CD_BINS - c));
      if (counts[c] > BIN_LIMIT) counts[c] = BIN_LIMIT;
      left -= counts[c];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Hits
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n && hits.valid) check_hit(hits.data);
  end

  function automatic void check_hit(input hit_t hit);
    hit_t expected;
    if (expected_hits.size() == 0) begin
      fail("hit with no word sent");
      return;
    end
    expected = expected_hits.pop_front();
    hits_checked++;
    if (hit !== expected) begin
      fail($sformatf(
           "hit block %0d coarse 0x%011h frac 0x%04h, expected %0d 0x%011h 0x%04h",
           hit.block,
           hit.coarse,
           hit.frac,
           expected.block,
           expected.coarse,
           expected.frac
           ));
    end
  endfunction

  // Word sent at this negedge, so the unit samples it with the current now.
  task automatic send_word(input int block, input int code, input bit wrap);
    logic    [HIT_COARSE_W-1:0] low;
    hit_t                       expected;
    coarse_t                    base;
    low  = now[HIT_COARSE_W-1:0];
    base = {now[COARSE_W-1:HIT_COARSE_W], {HIT_COARSE_W{1'b0}}};
    if (wrap && low != '1) begin
      low = HIT_COARSE_W'($urandom_range(int'(now[HIT_COARSE_W-1:0]) + 1, (1 << HIT_COARSE_W) - 1));
      base = base - (coarse_t'(1) << HIT_COARSE_W);
    end else begin
      low = low - HIT_COARSE_W'($urandom_range(0, 200));
      if (low > now[HIT_COARSE_W-1:0]) base = base - (coarse_t'(1) << HIT_COARSE_W);
    end
    tdc_valid = 1'b1;
    tdc_word  = {BLOCK_W'(block), FINE_CODE_W'(code), low};
    if (cfg.run) begin
      expected.block  = BLOCK_W'(block);
      expected.coarse = base | coarse_t'(low);
      expected.frac   = fine_ref[block*CD_BINS+code];
      expected_hits.push_back(expected);
    end
    @(negedge clk);
    tdc_valid = 1'b0;
  endtask

  task automatic stop_run();
    @(negedge clk);
    cfg.run = 1'b0;
    clocks(6);
    if (expected_hits.size() != 0) fail($sformatf("%0d hits never left", expected_hits.size()));
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // every entry at full 16-bit patterns, read back, looked up by hits, and
  // kept through a reset
  task automatic test_fine();
    fine_t patterns[8] = '{
        16'hFFFF,
        16'h0000,
        16'h8000,
        16'h7FFF,
        16'hA5A5,
        16'h5A5A,
        16'h0001,
        16'hFFFE
    };
    int addrs[$];
    for (int addr = 0; addr < TBL_FINE_SIZE; addr++) begin
      fine_write(addr, (addr < 2 * $size(patterns)) ? patterns[addr%$size(patterns
                 )] : fine_t'($urandom));
      addrs.push_back(addr);
    end
    addrs.shuffle();
    foreach (addrs[i]) fine_check(addrs[i], "after the fill");

    // one walking bit per entry of a block
    for (int bit_index = 0; bit_index < FINE_W; bit_index++) begin
      fine_write(5 * CD_BINS + bit_index, fine_t'(1) << bit_index);
      fine_write(6 * CD_BINS + bit_index, ~(fine_t'(1) << bit_index));
    end
    for (int bit_index = 0; bit_index < FINE_W; bit_index++) begin
      fine_check(5 * CD_BINS + bit_index, "walking one");
      fine_check(6 * CD_BINS + bit_index, "walking zero");
    end

    // lookups at full rate, with words of the previous wrap mixed in
    cfg.run = 1'b1;
    for (int count = 0; count < 3000; count++) begin
      send_word($urandom_range(NUM_BLOCKS - 1), $urandom_range(CD_BINS - 1), $urandom_range(9
                ) == 0);
    end
    stop_run();

    // words while stopped give no hit
    for (int count = 0; count < 20; count++) begin
      send_word($urandom_range(NUM_BLOCKS - 1), $urandom_range(CD_BINS - 1), 1'b0);
    end
    clocks(6);

    apply_reset();
    addrs.shuffle();
    for (int i = 0; i < 64; i++) fine_check(addrs[i], "after a reset");
    if (hits_checked < 3000) fail($sformatf("only %0d hits checked", hits_checked));
    $display("fine: %0d read-backs and %0d hits checked", values_checked, hits_checked);
  endtask

  // directed bins at CD_LOG2 12, 16 and 24, the clamped settings, and
  // saturated bins
  task automatic test_build();
    int counts[CD_BINS];

    // CD_LOG2 12: odd first bin gives an exact half, last codes over the top
    counts = '{default: 0};
    counts[0] = 1;
    counts[1] = 3;
    counts[2] = 2;
    counts[3] = 4090;
    counts[CD_BINS-2] = 1;
    counts[CD_BINS-1] = 6;
    build_case("CD_LOG2 12 directed", 0, 12, counts);
    if (fine_ref[0] != 8) fail("bin 0 of one hit not centred at 8");
    if (fine_ref[CD_BINS-1] != FINE_LIMIT) fail("last code not clamped at CD_LOG2 12");
    spread(counts, 1 << 12);
    build_case("CD_LOG2 12 random", 1, 12, counts);

    // CD_LOG2 16: one odd bin rounds half up, one even bin is exact
    counts = '{default: 0};
    counts[0] = 1;
    counts[1] = 2;
    counts[2] = 3;
    counts[CD_BINS-1] = (1 << 16) - 6;
    build_case("CD_LOG2 16 directed", 2, 16, counts);
    if (fine_ref[2*CD_BINS] != 1) fail("half LSB at CD_LOG2 16 not rounded up");
    spread(counts, 1 << 16);
    build_case("CD_LOG2 16 random", 3, 16, counts);

    // CD_LOG2 24: 2 x sum + bin at, below and above a half of 512
    counts = '{default: 0};
    counts[0] = 256;
    counts[1] = 255;
    counts[2] = 1;
    counts[3] = 2;
    counts[CD_BINS-1] = (1 << 24) - 1024;
    build_case("CD_LOG2 24 directed", 4, 24, counts);
    if (fine_ref[4*CD_BINS] != 1 || fine_ref[4*CD_BINS+1] != 1 || fine_ref[4*CD_BINS+2] != 2) begin
      fail("round half up at CD_LOG2 24 differs from the directed values");
    end
    spread(counts, 1 << 24);
    build_case("CD_LOG2 24 random", 5, 24, counts);

    // settings outside 12 to 24
    spread(counts, 1 << 12);
    build_case("CD_LOG2 3 as 12", 6, 3, counts);
    spread(counts, 1 << 24);
    build_case("CD_LOG2 31 as 24", 7, 31, counts);
    spread(counts, 1 << 13);
    build_case("CD_LOG2 13", 6, 13, counts);
    spread(counts, 1 << 15);
    build_case("CD_LOG2 15", 7, 15, counts);
    spread(counts, 1 << 20);
    build_case("CD_LOG2 20", 0, 20, counts);

    // every bin saturated, the widest prefix the pass can meet
    counts = '{default: BIN_LIMIT};
    build_case("CD_LOG2 24 saturated", 1, 24, counts);
    build_case("CD_LOG2 12 saturated", 2, 12, counts);
    $display("build: %0d FINE values checked", values_checked);
  endtask

  // hits counted into the bins until the total, then built
  task automatic test_count();
    int counts    [CD_BINS];
    int read_back;
    int block;
    int code;
    int counted;
    counts  = '{default: 0};
    counted = 0;
    block   = $urandom_range(NUM_BLOCKS - 1);
    for (int addr = 0; addr < TBL_FINE_SIZE; addr++) fine_write(addr, fine_t'($urandom));
    cfg.cd_block = BLOCK_W'(block);
    cfg.cd_log2  = CD_LOG2_W'(12);
    cfg.cd_mode  = 1'b1;
    cfg.run      = 1'b1;
    while (counted < (1 << 12) + 50) begin
      if ($urandom_range(3) == 0) begin
        send_word((block + 1 + $urandom_range(NUM_BLOCKS - 2)) % NUM_BLOCKS, $urandom_range(
                  CD_BINS - 1), 1'b0);
      end else begin
        // codes weighted to the low half, as a real line would be uneven
        code = ($urandom_range(1) == 0) ? $urandom_range(CD_BINS / 2 - 1) :
            $urandom_range(CD_BINS - 1);
        if (counted < (1 << 12)) counts[code]++;
        counted++;
        send_word(block, code, 1'b0);
      end
    end
    stop_run();
    cfg.cd_mode = 1'b0;
    if (!cd_done) fail("CD_DONE clear after the total");
    for (int c = 0; c < CD_BINS; c++) begin
      bin_read(c, read_back);
      if (read_back != counts[c])
        fail($sformatf("CDHIST[%0d] %0d, expected %0d", c, read_back, counts[c]));
    end
    begin
      fine_t value[CD_BINS];
      run_build();
      centres(counts, 12, value);
      for (int c = 0; c < CD_BINS; c++) begin
        fine_ref[block*CD_BINS+c] = value[c];
        fine_check(block * CD_BINS + c, "counted build");
      end
    end
    $display("count: %0d hits counted, %0d FINE values checked", 1 << 12, values_checked);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n     = 1'b0;
    tdc_valid = 1'b0;
    tbl.req   = 1'b0;
    cmd       = '0;
    expected_hits.delete();
    clocks(4);
    rst_n = 1'b1;
    clocks(2);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    rst_n          = 1'b0;
    errors         = 0;
    hits_checked   = 0;
    values_checked = 0;
    cycle          = 0;
    cfg            = '0;
    cmd            = '0;
    tdc_valid      = 1'b0;
    tdc_word       = '0;
    tbl.req        = 1'b0;
    tbl.we         = 1'b0;
    tbl.sel        = '0;
    tbl.addr       = '0;
    tbl.wdata      = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fine";
    apply_reset();
    case (test_name)
      "fine":  test_fine();
      "build": test_build();
      "count": test_count();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    clocks(8);
    if (expected_hits.size() != 0) fail($sformatf("%0d hits never left", expected_hits.size()));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
