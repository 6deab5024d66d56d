// =============================================================================
// tb_match.sv : matcher testbench for partials and ADC orphans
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
  expected_t expected       [$];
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
  // Skew table
  // ---------------------------------------------------------------------------
  task automatic skew_write(input int addr, input logic [SKEW_W-1:0] skew);
    int waited = 0;
    @(negedge clk);
    tbl.req   = 1'b1;
    tbl.we    = 1'b1;
    tbl.sel   = TBL_SKEW;
    tbl.addr  = TBL_ADDR_W'(addr);
    tbl.wdata = TBL_DATA_W'(skew);
    @(negedge clk);
    tbl.req = 1'b0;
    while (!tbl.ack) begin
      waited++;
      if (waited > TBL_MAX_LATENCY) begin
        fail($sformatf("no table ack for skew address %0d", addr));
        return;
      end
      @(negedge clk);
    end
  endtask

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
          fail($sformatf("single 0x%0h partial %0d, expected 0x%0h partial %0d", singles.data,
                         singles.partial, want.single, want.partial));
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
    hit.frac       = FRAC_W'($urandom);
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
      outcome.single.ts      = {hit.coarse, hit.frac};
      outcome.single.crystal = {cfg.sector_id, record.block, record.crystal};
      outcome.single.layer   = record.layer;
      outcome.single.energy  = record.energy;
      outcome.partial       = record.partial;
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
      fail($sformatf("only %0d partial singles and %0d partial orphans", partial_singles,
                     partial_orphans));
    end
    $display("partials: %0d singles (%0d partials), %0d ADC orphans (%0d partials)",
             singles_seen, partial_singles, orphans_sent, partial_orphans);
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
      "partials": test_partials();
      default:    $fatal(1, "unknown test %s", test_name);
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
