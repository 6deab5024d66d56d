// =============================================================================
// tb_anger.sv : position map table and lookup testbench
// =============================================================================

module tb_anger;
  import brg_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  localparam int LATENCY = 11;
  localparam int BLOCK_SIZE = MAP_BINS * MAP_BINS;
  localparam int WATCHDOG = 2_000_000;

  logic     clk = 1'b0;
  logic     rst_n;
  cfg_t     cfg;
  cnt_inc_t inc_sum_zero;
  logic     idle;

  brg_event_if events ();
  brg_anger_if positions ();
  brg_tbl_if tbl ();

  always #5 clk = ~clk;

  brg_anger dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cg_open     (1'b0),
      .test_cg_en  (1'b0),
      .cfg         (cfg),
      .events      (events.dst),
      .positions   (positions.src),
      .tbl         (tbl.unit),
      .inc_sum_zero(inc_sum_zero),
      .idle        (idle)
  );

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  typedef logic [MAP_ENTRY_W-1:0] entry_t;

  string     test_name;
  int        errors;
  longint    cycle;
  entry_t    map_ref        [int];
  pe_event_t sent           [$];
  int        records;
  int        looked_up;
  int        second_layer;
  int        fractions;
  int        zero_fractions;

  always @(posedge clk) cycle <= cycle + 1;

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

  // ---------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------
  task automatic table_access(input bit write, input int addr, input logic [31:0] data,
                              output logic [31:0] rdata);
    int waited = 0;
    @(negedge clk);
    if (!idle) fail("table access while the unit is busy");
    tbl.req   = 1'b1;
    tbl.we    = write;
    tbl.sel   = TBL_POSMAP;
    tbl.addr  = TBL_ADDR_W'(addr);
    tbl.wdata = data;
    @(negedge clk);
    tbl.req = 1'b0;
    while (!tbl.ack) begin
      waited++;
      if (waited > TBL_MAX_LATENCY) begin
        fail($sformatf("no table ack for address %0d", addr));
        return;
      end
      @(negedge clk);
    end
    rdata = tbl.rdata;
  endtask

  function automatic entry_t random_entry();
    return entry_t'($urandom);
  endfunction

  task automatic map_write(input int addr, input entry_t entry);
    logic [31:0] unused;
    // upper data bits are not part of the entry
    table_access(1, addr, {23'($urandom), entry}, unused);
    map_ref[addr] = entry;
  endtask

  task automatic map_check(input int addr);
    logic [31:0] rdata;
    table_access(0, addr, $urandom, rdata);
    if (rdata !== 32'(map_ref[addr])) begin
      fail($sformatf("map address %0d read 0x%08h, expected 0x%03h", addr, rdata, map_ref[addr]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n && positions.valid) begin
      check_record(positions.data);
    end
  end

  function automatic void check_record(input anger_event_t record);
    pe_event_t entered;
    int        addr;
    int        lane_sum;
    if (sent.size() == 0) begin
      fail("position record with no event sent");
      return;
    end
    entered = sent.pop_front();
    records++;
    if (record.status != entered.status || record.block != entered.block) begin
      fail($sformatf(
           "record status %0d block %0d, sent %0d %0d",
           record.status,
           record.block,
           entered.status,
           entered.block
           ));
    end
    if (record.status != EV_OK) begin
      if (record.crystal != '0 || record.layer != 1'b0) fail("non-ok record carries a crystal");
      if (record.sum != '0 || record.frac_sum != '0) begin
        fail($sformatf("non-ok record carries sums %0d and %0d", record.sum, record.frac_sum));
      end
      return;
    end
    lane_sum = 0;
    foreach (entered.lane[c]) lane_sum += int'(entered.lane[c]);
    if (int'(record.sum) != lane_sum || record.sum_zero != (lane_sum == 0)) begin
      fail($sformatf("sum %0d flag %0d, lanes sum to %0d", record.sum, record.sum_zero, lane_sum));
    end
    if (record.frac_sum != entered.frac_sum) begin
      fail($sformatf("fraction sum %0d, sent %0d", record.frac_sum, entered.frac_sum));
    end
    fractions++;
    if (lane_sum == 0 && entered.frac_sum != '0) zero_fractions++;
    addr = int'(record.block) * BLOCK_SIZE + int'(record.iy) * MAP_BINS + int'(record.ix);
    if (map_ref.exists(addr)) begin
      looked_up++;
      if (map_ref[addr][MAP_ENTRY_W-1]) second_layer++;
      if (record.crystal !== map_ref[addr][XTAL_W-1:0]
          || record.layer !== map_ref[addr][MAP_ENTRY_W-1]) begin
        fail($sformatf(
             "layer %0d crystal 0x%02h at map address %0d, expected entry 0x%03h",
             record.layer,
             record.crystal,
             addr,
             map_ref[addr]
             ));
      end
    end
  endfunction

  // A record that is not ok may arrive with a fraction sum, which the unit
  // must not pass on.
  task automatic send_event(input int block, input bit ok, input bit zero, input int frac_sum = -1);
    pe_event_t event_data;
    event_data.status = ok ? EV_OK : ev_status_e'($urandom_range(1, 3));
    event_data.block  = BLOCK_W'(block);
    event_data.coarse = coarse_t'({$urandom, $urandom});
    for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
      event_data.lane[lane] = (ok && !zero) ? LANE_E_W'($urandom_range(65535)) : '0;
    end
    if (frac_sum < 0) frac_sum = $urandom_range(4 * 255);
    event_data.frac_sum = FRAC_SUM_W'(frac_sum);
    @(negedge clk);
    events.valid = 1'b1;
    events.data  = event_data;
    sent.push_back(event_data);
  endtask

  task automatic drain();
    @(negedge clk);
    events.valid = 1'b0;
    clocks(LATENCY + 2);
    if (sent.size() != 0) fail($sformatf("%0d events never left", sent.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // writes to the lanes of a few words in shuffled order, reads them back,
  // then again after a reset
  task automatic test_table();
    int addrs[$];
    int base;
    for (int word = 0; word < 96; word++) begin
      base = 4 * $urandom_range(TBL_POSMAP_SIZE / 4 - 1);
      for (int lane = 0; lane < 4; lane++) begin
        if ($urandom_range(3) != 0) addrs.push_back(base + lane);
      end
    end
    addrs.push_back(0);
    addrs.push_back(TBL_POSMAP_SIZE - 1);
    addrs.shuffle();
    foreach (addrs[i]) map_write(addrs[i], random_entry());
    // rewrite some entries beside entries already read
    for (int i = 0; i < addrs.size(); i += 3) begin
      map_check(addrs[i]);
      map_write(addrs[i], random_entry());
    end
    test_layer_lanes(addrs);
    addrs.shuffle();
    foreach (addrs[i]) map_check(addrs[i]);
    apply_reset();
    addrs.shuffle();
    foreach (addrs[i]) map_check(addrs[i]);
    $display("table: %0d entries written and read back", map_ref.size());
  endtask

  // A reset between the read and the write-back of a POSMAP write loses the
  // write, and the other entries of the word keep their values.
  task automatic test_reset_table_write();
    localparam int WORD = 4 * 1365;
    for (int lane = 0; lane < 4; lane++) map_write(WORD + lane, random_entry());
    @(negedge clk);
    tbl.req   = 1'b1;
    tbl.we    = 1'b1;
    tbl.sel   = TBL_POSMAP;
    tbl.addr  = TBL_ADDR_W'(WORD + 2);
    tbl.wdata = 32'(~map_ref[WORD+2]);
    @(negedge clk);
    tbl.req = 1'b0;
    rst_n   = 1'b0;
    clocks(3);
    rst_n = 1'b1;
    clocks(2);
    for (int lane = 0; lane < 4; lane++) map_check(WORD + lane);
    map_write(WORD + 2, ~map_ref[WORD+2]);
    for (int lane = 0; lane < 4; lane++) map_check(WORD + lane);
  endtask

  // Lane patterns whose entries differ in the layer bit alone or in every
  // bit, so an entry that spills into its neighbour or loses bit 8 shows up.
  task automatic test_layer_lanes(ref int addrs[$]);
    entry_t patterns[4][4] = '{
        '{9'h1FF, 9'h000, 9'h1FF, 9'h000},
        '{9'h000, 9'h1FF, 9'h000, 9'h1FF},
        '{9'h100, 9'h0FF, 9'h100, 9'h0FF},
        '{9'h155, 9'h0AA, 9'h1AA, 9'h055}
    };
    int base;
    int lane;
    for (int word = 0; word < 8; word++) begin
      base = 4 * $urandom_range(TBL_POSMAP_SIZE / 4 - 1);
      foreach (patterns[p]) begin
        for (int l = 0; l < 4; l++) map_write(base + l, patterns[p][l]);
        for (int l = 0; l < 4; l++) map_check(base + l);
      end
      // one lane set to the layer bit alone, the others read unchanged
      lane = $urandom_range(3);
      map_write(base + lane, 9'h100);
      for (int l = 0; l < 4; l++) begin
        map_check(base + l);
        addrs.push_back(base + l);
      end
    end
  endtask

  // fills two blocks of the map, then sends events at full rate with table
  // accesses in the quiet gaps
  task automatic test_lookup();
    int blocks[2];
    blocks[0] = $urandom_range(NUM_BLOCKS - 1);
    blocks[1] = (blocks[0] + 1 + $urandom_range(NUM_BLOCKS - 2)) % NUM_BLOCKS;
    foreach (blocks[b]) begin
      for (int addr = 0; addr < BLOCK_SIZE; addr++) begin
        map_write(blocks[b] * BLOCK_SIZE + addr, random_entry());
      end
    end
    for (int burst = 0; burst < 40; burst++) begin
      for (int count = 0; count < 200; count++) begin
        send_event(blocks[$urandom_range(1)], $urandom_range(9) != 0, $urandom_range(49) == 0);
      end
      drain();
      map_write(blocks[$urandom_range(1)] * BLOCK_SIZE + $urandom_range(BLOCK_SIZE - 1),
                random_entry());
      map_check(blocks[$urandom_range(1)] * BLOCK_SIZE + $urandom_range(BLOCK_SIZE - 1));
    end
    $display("lookup: %0d records, %0d crystals checked, %0d of them in layer 1", records,
             looked_up, second_layer);
    if (looked_up < 5000) fail($sformatf("only %0d crystals checked", looked_up));
    if (second_layer < looked_up / 4) fail($sformatf("only %0d layer 1 entries", second_layer));
  endtask

  // Fraction sums at their edges and at random pass with every ok record,
  // zero sums included, at full rate and with gaps.
  task automatic test_fraction();
    int edges[6] = '{0, 1, 255, 256, 4 * 255, (1 << FRAC_SUM_W) - 1};
    for (int round = 0; round < 20; round++) begin
      foreach (edges[i]) begin
        send_event($urandom_range(NUM_BLOCKS - 1), $urandom_range(5) != 0, $urandom_range(2) == 0,
                   edges[i]);
      end
      for (int count = 0; count < 200; count++) begin
        send_event($urandom_range(NUM_BLOCKS - 1), $urandom_range(5) != 0, $urandom_range(9) == 0);
        if ($urandom_range(7) == 0) begin
          @(negedge clk);
          events.valid = 1'b0;
        end
      end
      drain();
    end
    $display("fraction: %0d ok records checked, %0d of them with a zero sum and a fraction sum",
             fractions, zero_fractions);
    if (fractions < 3000) fail($sformatf("only %0d ok records checked", fractions));
    if (zero_fractions < 200) fail($sformatf("only %0d zero sums with a fraction", zero_fractions));
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n        = 1'b0;
    events.valid = 1'b0;
    tbl.req      = 1'b0;
    sent.delete();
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
    records        = 0;
    looked_up      = 0;
    second_layer   = 0;
    fractions      = 0;
    zero_fractions = 0;
    cycle          = 0;
    cfg            = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "table";
    apply_reset();
    case (test_name)
      "table": test_table();
      "lookup": test_lookup();
      "fraction": test_fraction();
      "reset_table_write": test_reset_table_write();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    drain();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
