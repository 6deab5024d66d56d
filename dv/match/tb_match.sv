// =============================================================================
// tb_match.sv : matcher testbench, partials, orphans and time walk
// =============================================================================

module tb_match;
  import brg_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  localparam int WATCHDOG = 200_000;
  localparam int LAYER_SIZE = NUM_BLOCKS * 256;
  localparam int CRYSTALS = 8;

  logic     clk = 1'b0;
  logic     rst_n;
  cfg_t     cfg;
  coarse_t  now;
  cnt_inc_t inc_tdc_orphan;
  cnt_inc_t inc_adc_orphan;
  cnt_inc_t inc_singles;
  logic     idle;

  brg_energy_if energies ();
  brg_hit_if hits ();
  brg_single_if singles ();
  brg_tbl_if tbl ();

  always #5 clk = ~clk;

  brg_match dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cg_open       (1'b0),
      .test_cg_en    (1'b0),
      .cfg           (cfg),
      .now           (now),
      .energies      (energies.dst),
      .hits          (hits.dst),
      .singles       (singles.src),
      .tbl           (tbl.unit),
      .inc_tdc_orphan(inc_tdc_orphan),
      .inc_adc_orphan(inc_adc_orphan),
      .inc_singles   (inc_singles),
      .idle          (idle)
  );

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  typedef struct {
    single_t single;
    logic    partial;
  } expected_t;

  string     test_name;
  int        errors;
  longint    cycle;
  expected_t expected        [$];
  int        singles_seen;
  int        partial_singles;
  int        orphans_sent;
  int        partial_orphans;
  int        orphans_counted;
  int        singles_counted;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + 1'b1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at %0d clocks", cycle);
      $finish;
    end
    if (rst_n) begin
      orphans_counted += int'(inc_adc_orphan);
      singles_counted += int'(inc_singles);
    end
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("error at clock %0d: %s", cycle, text);
  endfunction

  task automatic clocks(input int count);
    repeat (count) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  logic [    SKEW_W-1:0] skew_model[TBL_SKEW_SIZE];
  logic [TBL_DATA_W-1:0] walk_model[TBL_WALK_SIZE];

  // one access, answered 1 to TBL_MAX_LATENCY clocks after the request
  task automatic table_access(input logic [TBL_SEL_W-1:0] sel, input int addr, input bit we,
                              input logic [TBL_DATA_W-1:0] wdata,
                              output logic [TBL_DATA_W-1:0] rdata);
    int waited = 1;
    @(negedge clk);
    tbl.req   = 1'b1;
    tbl.we    = we;
    tbl.sel   = sel;
    tbl.addr  = TBL_ADDR_W'(addr);
    tbl.wdata = wdata;
    @(negedge clk);
    tbl.req = 1'b0;
    while (!tbl.ack) begin
      waited++;
      if (waited > TBL_MAX_LATENCY) begin
        fail($sformatf("no answer from table %0d address %0d", sel, addr));
        return;
      end
      @(negedge clk);
    end
    rdata = tbl.rdata;
  endtask

  task automatic skew_write(input int addr, input logic [SKEW_W-1:0] skew);
    logic [TBL_DATA_W-1:0] unused;
    table_access(TBL_SKEW, addr, 1'b1, TBL_DATA_W'(skew), unused);
    skew_model[addr] = skew;
  endtask

  task automatic walk_write(input int addr, input logic [TBL_DATA_W-1:0] data);
    logic [TBL_DATA_W-1:0] unused;
    table_access(TBL_WALK, addr, 1'b1, data, unused);
    walk_model[addr] = data;
  endtask

  // ---------------------------------------------------------------------------
  // Time-walk reference
  // ---------------------------------------------------------------------------
  localparam int SUM_MAX = 2 ** ANGER_SUM_W - 1;
  localparam int WALK_SUM_MAX = 2 ** WALK_S_W - 1;
  localparam int UNIT = 2 ** LANE_FRAC_W;
  localparam int WORD_LIMIT = 2 ** (WALK_VALUE_W - 1);
  localparam int WALK16_LIMIT = 2 ** (WALK16_W - 1);

  typedef enum int {
    SEEN_BELOW,
    SEEN_PAST,
    SEEN_SHIFT0,
    SEEN_SHIFT15,
    SEEN_F_ZERO,
    SEEN_F_MAX,
    SEEN_NEGATIVE_D,
    SEEN_SATURATED_HIGH,
    SEEN_SATURATED_LOW,
    SEEN_SLOPE_TIE,
    SEEN_TIME_TIE,
    SEEN_OFF,
    SEEN_PARTIAL,
    NUM_SEEN
  } seen_e;

  int seen[NUM_SEEN];

  function automatic int signed16(input logic [TBL_DATA_W-1:0] word, input int lsb);
    int value = int'(word >> lsb) & 'hFFFF;
    return (value >= WORD_LIMIT) ? value - 2 * WORD_LIMIT : value;
  endfunction

  function automatic int base_of(input int block);
    return int'(walk_model[TBL_WALK_DESC_BASE+block] & 32'h0003_FFFF);
  endfunction

  function automatic int shift_of(input int block);
    return int'((walk_model[TBL_WALK_DESC_BASE+block] >> 24) & 32'hF);
  endfunction

  // floor(a / 2^n) for any sign of a
  function automatic longint floor_div(input longint a, input int n);
    longint scale;
    longint residue;
    scale   = longint'(1) << n;
    residue = ((a % scale) + scale) % scale;
    return (a - residue) / scale;
  endfunction

  // u = S256 - 256 WALK_BASE, k = clamp(u >> (s + 8), 0, 15), f the rest of
  // u in its segment, then WALK16 = sat20(16 W[k] + round(D[k] f / 2^(s + 4)))
  // with the quotient rounded half up
  function automatic int walk16_of(input int block, input int walk_sum, input bit tally);
    logic   [TBL_DATA_W-1:0] word;
    int                      shift;
    int                      width;
    longint                  u;
    int                      k;
    longint                  f;
    longint                  product;
    longint                  half;
    longint                  total;
    int                      start;
    int                      rise;
    shift = shift_of(block);
    width = shift + LANE_FRAC_W;
    u     = longint'(walk_sum) - longint'(base_of(block)) * UNIT;
    if (u < 0) begin
      k = 0;
      f = 0;
    end else if ((u >> width) > 15) begin
      k = 15;
      f = (longint'(1) << width) - 1;
    end else begin
      k = int'(u >> width);
      f = u - (longint'(k) << width);
    end
    word    = walk_model[block*WALK_SEGS+k];
    start   = signed16(word, 0);
    rise    = signed16(word, 16);
    product = longint'(rise) * f;
    half    = longint'(1) << (shift + 3);
    total   = 16 * longint'(start) + floor_div(product + half, shift + 4);
    if (tally) begin
      if (u < 0) seen[SEEN_BELOW]++;
      if (u >= 0 && (u >> width) > 15) seen[SEEN_PAST]++;
      if (shift == 0) seen[SEEN_SHIFT0]++;
      if (shift == 15) seen[SEEN_SHIFT15]++;
      if (u >= 0 && (u >> width) <= 15 && f == 0) seen[SEEN_F_ZERO]++;
      if (u >= 0 && (u >> width) <= 15 && f == (longint'(1) << width) - 1) seen[SEEN_F_MAX]++;
      if (rise < 0) seen[SEEN_NEGATIVE_D]++;
      if (total >= WALK16_LIMIT) seen[SEEN_SATURATED_HIGH]++;
      if (total < -WALK16_LIMIT) seen[SEEN_SATURATED_LOW]++;
      if (u >= 0 && (product + half) % (2 * half) == 0) seen[SEEN_SLOPE_TIE]++;
    end
    if (total >= WALK16_LIMIT) return WALK16_LIMIT - 1;
    if (total < -WALK16_LIMIT) return -WALK16_LIMIT;
    return int'(total);
  endfunction

  // 16 SKEW, plus WALK16 with WALK_EN set, in 1/16 LSB
  function automatic longint correction_of(input energy_event_t record);
    int skew;
    int address;
    int walk16;
    address = int'(record.layer) * LAYER_SIZE + int'(record.block) * 256 + int'(record.crystal);
    skew = int'($signed(skew_model[address]));
    if (!cfg.walk_enable) return 16 * longint'(skew);
    walk16 = walk16_of(int'(record.block), int'(record.walk_sum), 1'b0);
    return 16 * longint'(skew) + longint'(walk16);
  endfunction

  // ({coarse, FINE16} - 16 SKEW - WALK16 + 8) >> 4, 60 bits modular
  function automatic time_t timestamp_of(input hit_t hit, input energy_event_t record);
    logic [HIT_TIME_W-1:0] fine;
    fine = {hit.coarse, hit.frac} - HIT_TIME_W'(correction_of(record)) + HIT_TIME_W'(8);
    return fine[HIT_TIME_W-1:FINE_EXTRA_W];
  endfunction

  // one time in eight the fraction's low bits put the time exactly half way
  function automatic logic [FINE_W-1:0] pick_fraction(input energy_event_t record);
    logic [FINE_W-1:0] fraction;
    logic [HIT_TIME_W-1:0] correction;
    fraction = FINE_W'($urandom);
    if ($urandom_range(7) == 0) begin
      correction = HIT_TIME_W'(correction_of(record));
      fraction[FINE_EXTRA_W-1:0] = FINE_EXTRA_W'(correction) + FINE_EXTRA_W'(8);
    end
    return fraction;
  endfunction

  // ---------------------------------------------------------------------------
  // Singles
  // ---------------------------------------------------------------------------
  expected_t want;

  always @(negedge clk) begin
    if (rst_n && singles.valid) begin
      singles_seen++;
      partial_singles += int'(singles.partial);
      if (expected.size() == 0) begin
        fail("single with no matched record sent");
      end else begin
        want = expected.pop_front();
        if (singles.data !== want.single || singles.partial !== want.partial) begin
          fail($sformatf(
               "single 0x%0h partial %0d, expected 0x%0h partial %0d",
               singles.data,
               singles.partial,
               want.single,
               want.partial
               ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // One record of a block, with its hit three clocks ahead when it has one, so
  // that the record sees the hit. Blocks take turns, so each block's hits and
  // records stay in time order.
  task automatic send(input int block, input bit ok, input bit partial, input bit with_hit);
    energy_event_t record;
    hit_t          hit;
    expected_t     outcome;
    record         = '0;
    record.status  = ok ? EV_OK : ev_status_e'($urandom_range(1, 3));
    record.block   = BLOCK_W'(block);
    record.coarse  = now - coarse_t'(40);
    record.crystal = XTAL_W'($urandom_range(CRYSTALS - 1));
    record.layer   = 1'($urandom_range(1));
    record.energy  = ok ? ENERGY_W'($urandom) : '0;
    record.partial = ok && partial;
    hit.block      = record.block;
    hit.coarse     = record.coarse + coarse_t'($signed($urandom_range(0, 6)) - 3);
    hit.frac       = pick_fraction(record);
    if (with_hit) begin
      @(negedge clk);
      hits.valid = 1'b1;
      hits.data  = hit;
      @(negedge clk);
      hits.valid = 1'b0;
      clocks(1);
    end else begin
      clocks(3);
    end
    energies.valid = 1'b1;
    energies.data  = record;
    @(negedge clk);
    energies.valid = 1'b0;
    if (ok && with_hit) begin
      outcome.single.ts      = timestamp_of(hit, record);
      outcome.single.crystal = {cfg.sector_id, record.block, record.crystal};
      outcome.single.layer   = record.layer;
      outcome.single.energy  = record.energy;
      outcome.partial        = record.partial;
      expected.push_back(outcome);
    end
    if (ok && !with_hit) begin
      orphans_sent++;
      partial_orphans += int'(record.partial);
    end
    // A record also sees hits of the next two clocks, so the next hit waits.
    clocks($urandom_range(2, 5));
  endtask

  task automatic drain();
    clocks(4);
    while (!idle) @(negedge clk);
    clocks(4);
    if (expected.size() != 0) fail($sformatf("%0d singles never left", expected.size()));
  endtask

  // partials and full events, each with and without a hit, and non-ok records
  task automatic test_partials();
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        for (int crystal = 0; crystal < CRYSTALS; crystal++) begin
          skew_write(layer * LAYER_SIZE + block * 256 + crystal, '0);
        end
      end
    end
    repeat (600) begin
      send($urandom_range(NUM_BLOCKS - 1), $urandom_range(7) != 0, $urandom_range(1),
           $urandom_range(3) != 0);
    end
    drain();
    if (orphans_counted != orphans_sent) begin
      fail($sformatf("ADC_ORPHAN counted %0d, expected %0d", orphans_counted, orphans_sent));
    end
    if (singles_counted != singles_seen) begin
      fail($sformatf("SINGLES counted %0d, %0d singles seen", singles_counted, singles_seen));
    end
    if (partial_singles < 100 || partial_orphans < 30) begin
      fail($sformatf(
           "only %0d partial singles and %0d partial orphans", partial_singles, partial_orphans));
    end
    $display("partials: %0d singles (%0d partials), %0d ADC orphans (%0d partials)", singles_seen,
             partial_singles, orphans_sent, partial_orphans);
  endtask

  // ---------------------------------------------------------------------------
  // Time-walk tests
  // ---------------------------------------------------------------------------
  localparam int WALK_PHASES = 6;
  localparam int WALK_BURSTS = 120;
  localparam int BURST_MAX = 8;

  task automatic load_skews();
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        for (int crystal = 0; crystal < CRYSTALS; crystal++) begin
          skew_write(layer * LAYER_SIZE + block * 256 + crystal, SKEW_W'($urandom));
        end
      end
    end
  endtask

  // A continuous curve keeps W[k+1] = W[k] + D[k] and stays inside 16 bits.
  // Descriptors carry random bits outside their fields, which must not read
  // back. One block takes shift 0 and another shift 15.
  task automatic load_walk(input bit continuous);
    int shift_zero_block;
    int shift_max_block;
    shift_zero_block = $urandom_range(NUM_BLOCKS - 1);
    shift_max_block  = (shift_zero_block + $urandom_range(1, NUM_BLOCKS - 1)) % NUM_BLOCKS;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      int                    shift;
      int                    base;
      int                    start;
      int                    rise;
      logic [TBL_DATA_W-1:0] desc;
      shift = $urandom_range(15);
      if (block == shift_zero_block) shift = 0;
      if (block == shift_max_block) shift = 15;
      case ($urandom_range(
          3
      ))
        0: base = $urandom_range(3);
        1: base = SUM_MAX - $urandom_range(3);
        default: base = $urandom_range(SUM_MAX);
      endcase
      desc = $urandom;
      desc[WALK_BASE_LSB+:WALK_BASE_W] = WALK_BASE_W'(base);
      desc[WALK_SHIFT_LSB+:WALK_SHIFT_W] = WALK_SHIFT_W'(shift);
      walk_write(TBL_WALK_DESC_BASE + block, desc);
      start = $urandom_range(8000) - 4000;
      for (int k = 0; k < WALK_SEGS; k++) begin
        if (continuous) begin
          rise = $urandom_range(3000) - 1500;
        end else begin
          start = int'($signed(WALK_VALUE_W'($urandom)));
          rise  = int'($signed(WALK_VALUE_W'($urandom)));
        end
        walk_write(block * WALK_SEGS + k, {WALK_VALUE_W'(rise), WALK_VALUE_W'(start)});
        start = start + rise;
      end
    end
    // descriptors read back with only their fields
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      logic [TBL_DATA_W-1:0] data;
      logic [TBL_DATA_W-1:0] want;
      want = walk_model[TBL_WALK_DESC_BASE+block] & 32'h0F03_FFFF;
      table_access(TBL_WALK, TBL_WALK_DESC_BASE + block, 1'b0, '0, data);
      if (data !== want) begin
        fail($sformatf("WALK descriptor %0d reads 0x%0h, expected 0x%0h", block, data, want));
      end
    end
  endtask

  // near 0, near the top, on both sides of a segment edge, near the base, on
  // a half-way product, or anywhere, all in 1/256 of a unit
  function automatic int pick_sum(input int block);
    longint base;
    int     width;
    longint sum;
    base  = longint'(base_of(block)) * UNIT;
    width = shift_of(block) + LANE_FRAC_W;
    case ($urandom_range(
        10
    ))
      0: sum = $urandom_range(3 * UNIT);
      1: sum = WALK_SUM_MAX - $urandom_range(3 * UNIT);
      2, 3, 4: sum = base + (longint'($urandom_range(WALK_SEGS)) << width) + $urandom_range(2) - 1;
      5: sum = base + $urandom_range(4 * UNIT) - 2 * UNIT;
      // f an odd multiple of 2^(s + 3), a tie of the slope's rounding for odd D
      6:
      sum = base + (longint'($urandom_range(WALK_SEGS - 1)) << width) +
          (longint'(2 * $urandom_range(15) + 1) << (width - 5));
      7, 8: sum = base + (longint'($urandom) % (longint'(WALK_SEGS) << width));
      default: sum = $urandom_range(WALK_SUM_MAX);
    endcase
    if (sum < 0) sum = 0;
    if (sum > WALK_SUM_MAX) sum = WALK_SUM_MAX;
    return int'(sum);
  endfunction

  // Hits first, one a clock, then the records back to back. Every record has
  // its hit, so each takes the front hit of its block in record order.
  task automatic walk_burst();
    int            count;
    energy_event_t burst     [BURST_MAX];
    hit_t          burst_hits[BURST_MAX];
    coarse_t       start;
    expected_t     outcome;
    count = $urandom_range(1, BURST_MAX);
    start = now - coarse_t'(40);
    for (int i = 0; i < count; i++) begin
      energy_event_t record;
      bit            ok;
      ok                   = $urandom_range(7) != 0;
      record               = '0;
      record.status        = ok ? EV_OK : ev_status_e'($urandom_range(1, 3));
      record.block         = BLOCK_W'($urandom_range(NUM_BLOCKS - 1));
      record.coarse        = start + coarse_t'(i);
      record.crystal       = XTAL_W'($urandom_range(CRYSTALS - 1));
      record.layer         = 1'($urandom_range(1));
      record.energy        = ENERGY_W'($urandom);
      record.partial       = ok && $urandom_range(3) == 0;
      record.walk_sum      = WALK_S_W'(pick_sum(int'(record.block)));
      burst[i]             = record;
      burst_hits[i].block  = record.block;
      burst_hits[i].coarse = record.coarse + coarse_t'($signed($urandom_range(0, 6)) - 3);
      burst_hits[i].frac   = pick_fraction(record);
    end
    for (int i = 0; i < count; i++) begin
      hits.valid = 1'b1;
      hits.data  = burst_hits[i];
      @(negedge clk);
    end
    hits.valid = 1'b0;
    for (int i = 0; i < count; i++) begin
      energies.valid = 1'b1;
      energies.data  = burst[i];
      @(negedge clk);
      if (burst[i].status == EV_OK) begin
        outcome.single.ts      = timestamp_of(burst_hits[i], burst[i]);
        outcome.single.crystal = {cfg.sector_id, burst[i].block, burst[i].crystal};
        outcome.single.layer   = burst[i].layer;
        outcome.single.energy  = burst[i].energy;
        outcome.partial        = burst[i].partial;
        expected.push_back(outcome);
        if (cfg.walk_enable) begin
          void'(walk16_of(int'(burst[i].block), int'(burst[i].walk_sum), 1'b1));
          seen[SEEN_PARTIAL] += int'(burst[i].partial);
        end else begin
          seen[SEEN_OFF]++;
        end
        if (({burst_hits[i].frac} - FINE_W'(correction_of(burst[i]))) % 16 == 8) begin
          seen[SEEN_TIME_TIE] += int'(cfg.walk_enable);
        end
      end
    end
    energies.valid = 1'b0;
    clocks($urandom_range(0, 3));
  endtask

  // WALK_EN and the table change only while the matcher is idle
  task automatic walk_phase(input bit enable, input bit continuous);
    drain();
    load_walk(continuous);
    cfg.walk_enable = enable;
    repeat (WALK_BURSTS) walk_burst();
    drain();
  endtask

  task automatic report_seen(input bit require);
    string names[NUM_SEEN] = '{
        "below",
        "past",
        "shift0",
        "shift15",
        "f_zero",
        "f_max",
        "negative_d",
        "saturated_high",
        "saturated_low",
        "slope_tie",
        "time_tie",
        "off",
        "partial"
    };
    for (int item = 0; item < NUM_SEEN; item++) begin
      $display("walk case %s: %0d", names[item], seen[item]);
      if (require && seen[item] == 0) fail($sformatf("walk case %s never seen", names[item]));
    end
    $display("walk: %0d singles checked", singles_seen);
  endtask

  // random tables of both kinds, WALK_EN on and off between phases
  task automatic test_walk_random();
    load_skews();
    for (int phase = 0; phase < WALK_PHASES; phase++) begin
      walk_phase(phase % 3 != 2, phase % 2 == 1);
    end
    report_seen(1'b1);
  endtask

  // WALK_EN clear: timestamps less SKEW alone whatever the table holds
  task automatic test_walk_off();
    load_skews();
    for (int phase = 0; phase < 2; phase++) begin
      walk_phase(1'b0, phase == 1);
    end
    report_seen(1'b0);
  endtask

  // WALK_EN clear from a random start state, with the WALK table never written
  task automatic test_walk_random_state();
    load_skews();
    cfg.walk_enable = 1'b0;
    repeat (WALK_BURSTS) walk_burst();
    drain();
    report_seen(1'b0);
    if (seen[SEEN_OFF] == 0) fail("no single with WALK_EN clear");
  endtask

  // A reset lands on records in flight with WALK_EN set, and clears WALK_EN as
  // the register block does. The records in flight are lost.
  task automatic test_walk_reset();
    load_skews();
    for (int round = 0; round < 4; round++) begin
      drain();
      load_walk(round % 2 == 1);
      cfg.walk_enable = 1'b1;
      repeat (20) walk_burst();
      fork
        walk_burst();
        begin
          clocks($urandom_range(2, 8));
          rst_n = 1'b0;
        end
      join
      cfg.walk_enable = 1'b0;
      hits.valid      = 1'b0;
      energies.valid  = 1'b0;
      clocks(6);
      rst_n = 1'b1;
      expected.delete();
      clocks(2);
      drain();
      cfg.walk_enable = 1'b1;
      repeat (20) walk_burst();
    end
    drain();
    report_seen(1'b0);
  endtask

  // every entry written and read back, SKEW entries between them
  task automatic test_walk_table();
    logic [TBL_DATA_W-1:0] data;
    logic [TBL_DATA_W-1:0] want;
    load_skews();
    for (int addr = 0; addr < TBL_WALK_SIZE; addr++) begin
      walk_write(addr, $urandom);
    end
    for (int pass = 0; pass < 2; pass++) begin
      // the second pass reads the table after a reset
      if (pass == 1) begin
        rst_n = 1'b0;
        clocks(4);
        rst_n = 1'b1;
        clocks(2);
      end
      for (int addr = TBL_WALK_SIZE - 1; addr >= 0; addr--) begin
        want = walk_model[addr];
        if (addr >= TBL_WALK_DESC_BASE) want = want & 32'h0F03_FFFF;
        table_access(TBL_WALK, addr, 1'b0, '0, data);
        if (data !== want) begin
          fail($sformatf("WALK entry %0d reads 0x%0h, expected 0x%0h", addr, data, want));
        end
        if (addr % 9 == 0) begin
          int skew_addr;
          skew_addr = $urandom_range(1) * LAYER_SIZE + $urandom_range(NUM_BLOCKS - 1) * 256 +
              $urandom_range(CRYSTALS - 1);
          table_access(TBL_SKEW, skew_addr, 1'b0, '0, data);
          if (data !== TBL_DATA_W'($signed(skew_model[skew_addr]))) begin
            fail($sformatf("SKEW entry %0d reads 0x%0h after WALK traffic", skew_addr, data));
          end
        end
      end
    end
    walk_phase(1'b1, 1'b0);
    report_seen(1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    rst_n           = 1'b0;
    errors          = 0;
    cycle           = 0;
    now             = coarse_t'(64'h0000_0123_4567_0000);
    singles_seen    = 0;
    partial_singles = 0;
    orphans_sent    = 0;
    partial_orphans = 0;
    orphans_counted = 0;
    singles_counted = 0;
    seen            = '{default: 0};
    walk_model      = '{default: '0};
    cfg             = '0;
    cfg.match_tol   = 8'd8;
    cfg.hit_timeout = 16'd2048;
    cfg.sector_id   = SECTOR_W'($urandom);
    energies.valid  = 1'b0;
    hits.valid      = 1'b0;
    tbl.req         = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "partials";
    clocks(4);
    rst_n = 1'b1;
    clocks(2);
    case (test_name)
      "partials":    test_partials();
      "walk_random": test_walk_random();
      "walk_off":    test_walk_off();
      "walk_table":  test_walk_table();
      "walk_reset":  test_walk_reset();
      "walk_random_state": test_walk_random_state();
      default:    $fatal(1, "unknown test %s", test_name);
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
