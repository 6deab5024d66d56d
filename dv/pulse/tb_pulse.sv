// =============================================================================
// tb_pulse.sv : pulse engine testbench
// =============================================================================

module tb_pulse;
  import brg_pkg::*;
  import brg_model_pkg::*;
  import pe_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  localparam longint WATCHDOG_DEFAULT = 400_000;

  logic     clk = 1'b0;
  logic     rst_n;
  logic     cg_open;
  cfg_t     cfg;
  cnt_inc_t inc_queue_ovf;
  cnt_inc_t inc_stale;
  cnt_inc_t inc_pileup;
  cnt_inc_t inc_events;
  cnt_inc_t inc_busy;
  logic     idle;

  brg_ingest_if ingest ();
  brg_event_if  events ();
  brg_tbl_if    tbl ();

  always #5 clk = ~clk;

  brg_pulse_eng dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .cg_open       (cg_open),
    .test_cg_en    (1'b0),
    .cfg           (cfg),
    .ingest        (ingest.dst),
    .events        (events.src),
    .tbl           (tbl.unit),
    .inc_queue_ovf (inc_queue_ovf),
    .inc_stale     (inc_stale),
    .inc_pileup    (inc_pileup),
    .inc_events    (inc_events),
    .inc_busy      (inc_busy),
    .idle          (idle)
  );

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  brg_model_cfg        mcfg;
  brg_ingest_model     mingest;
  brg_pulse_unit_model pulse_model;
  pe_scoreboard        board;
  pe_kernel            slot_kernel[KERNEL_SLOTS];
  pe_trigger           pending[NUM_BLOCKS][$];
  pe_trigger           driven;

  typedef struct {
    int block;
    bit tail;
  } request_t;

  request_t            requests[longint][$];
  lanes_t              forced[longint];
  lanes_t              forced_baseline[longint];
  longint              cycle;
  longint              next_sample;
  longint              written;
  bit                  written_any;
  longint              decided[NUM_BLOCKS];
  longint              decided_cap[NUM_BLOCKS];
  longint              last_trigger[NUM_BLOCKS];
  bit                  last_trigger_valid[NUM_BLOCKS];
  bit                  strobes_on;
  int                  gap_min;
  int                  gap_max;
  int                  gap_count;
  longint              watchdog_limit;
  longint              busy_clocks;
  longint              start_count;
  longint              first_start_cycle;
  longint              last_start_cycle;
  longint              stall_by_state[8];
  int                  queue_ovf_total;
  int                  stale_total;
  int                  pileup_total;
  int                  events_total;
  string               test_name;

  function automatic logic [15:0] index_of(longint sample);
    return 16'(sample);
  endfunction

  // ---------------------------------------------------------------------------
  // Ingest model: strobe writes, picker and decided index
  // ---------------------------------------------------------------------------
  function automatic void request(longint sample, int block, bit tail = 0);
    request_t item;
    item.block = block;
    item.tail  = tail;
    requests[sample].push_back(item);
  endfunction

  function automatic void write_strobe();
    int values[NUM_BLOCKS][LANES];
    logic [NUM_BLOCKS-1:0][STORE_WORD_W-1:0] words;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        values[block][lane] = int'($urandom_range(4095)) - 2048;
        if (forced.exists(next_sample * NUM_BLOCKS + block)) begin
          values[block][lane] = forced[next_sample*NUM_BLOCKS+block][lane];
        end
        words[block][lane*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(values[block][lane]);
      end
    end
    ingest.store_we    = 1'b1;
    ingest.store_index = index_of(next_sample);
    ingest.store_word  = words;
    pulse_model.store(next_sample, values);

    if (requests.exists(next_sample)) begin
      request_t due[$];
      due = requests[next_sample];
      foreach (due[i]) begin
        pe_trigger trig = new();
        int        block = due[i].block;
        trig.block  = block;
        trig.sample = next_sample;
        trig.index  = index_of(next_sample);
        trig.coarse = coarse_t'(next_sample * NUM_BLOCKS + block);
        foreach (trig.baseline[lane]) trig.baseline[lane] = int'($urandom_range(65535));
        if (forced_baseline.exists(next_sample * NUM_BLOCKS + block)) begin
          foreach (trig.baseline[lane]) begin
            trig.baseline[lane] = forced_baseline[next_sample*NUM_BLOCKS+block][lane];
          end
        end
        trig.tail   = due[i].tail;
        trig.close  = last_trigger_valid[block]
                      && (next_sample - last_trigger[block] < longint'(cfg.pileup_len));
        trig.kernel = slot_kernel[cfg.block_kernel[block]];
        last_trigger[block]       = next_sample;
        last_trigger_valid[block] = 1;
        pending[block].push_back(trig);
      end
      requests.delete(next_sample);
    end
    next_sample++;
  endfunction

  function automatic void drive_clock();
    ingest.store_we   = 1'b0;
    ingest.trig_valid = 1'b0;
    driven            = null;

    // decisions of the previous strobe are complete unless a trigger waits
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      longint natural = (pending[block].size() != 0) ? pending[block][0].sample - 1
                                                      : next_sample - 1;
      if (natural > decided_cap[block]) natural = decided_cap[block];
      if (natural > decided[block]) decided[block] = natural;
      ingest.decided_index[block] = index_of(decided[block]);
    end

    if (strobes_on) begin
      gap_count++;
      if (gap_count >= gap_min && (gap_count >= gap_max || $urandom_range(1) == 1)) begin
        gap_count = 0;
        write_strobe();
      end
    end

    // picker, lowest block first
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      if (pending[block].size() != 0 && pending[block][0].sample < next_sample - 1) begin
        driven                 = pending[block].pop_front();
        ingest.trig_valid      = 1'b1;
        ingest.trig.block      = BLOCK_W'(driven.block);
        ingest.trig.index      = driven.index;
        ingest.trig.coarse     = driven.coarse;
        ingest.trig.tail       = driven.tail;
        ingest.trig.close      = driven.close;
        for (int lane = 0; lane < LANES; lane++) begin
          ingest.trig.baseline[lane] = BASELINE_W'(driven.baseline[lane]);
        end
        break;
      end
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n) drive_clock();
  end

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_limit) begin
      $fatal(1, "watchdog: %s still running after %0d clocks, %0d records due, %0d checked",
             test_name, cycle, board.expected.size(), board.checked);
    end
    if (rst_n) begin
      mcfg.take_pulse_cfg(cfg);
      if (ingest.trig_valid && driven != null) begin
        board.queued(driven, inc_queue_ovf != 0);
      end else if (inc_queue_ovf != 0) begin
        board.fail("queue overflow counted without a trigger");
      end
      board.track(written, decided);
      if (events.valid) begin
        board.observe(events.data, written);
      end
      if (ingest.store_we) begin
        written     = longint'(next_sample - 1);
        written_any = 1;
      end
      busy_clocks += longint'(inc_busy);
      queue_ovf_total += int'(inc_queue_ovf);
      stale_total += int'(inc_stale);
      pileup_total += int'(inc_pileup);
      events_total += int'(inc_events);
      if (dut.start) begin
        if (start_count == 0) first_start_cycle = cycle;
        last_start_cycle = cycle;
        start_count++;
      end
      if (dut.u_agen.active && dut.u_agen.stall) begin
        stall_by_state[int'(dut.u_agen.state)]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gated clock edges
  // ---------------------------------------------------------------------------
  longint core_edges = 0;
  longint queue_edges = 0;
  longint retire_edges = 0;
  longint write_edges = 0;
  longint macro_edges = 0;
  longint store_writes = 0;

  always @(posedge dut.gclk) core_edges++;
  always @(posedge dut.u_queue.queue_clk) queue_edges++;
  always @(posedge dut.u_retire.retire_clk) retire_edges++;
  always @(posedge dut.u_queue.write_clk) write_edges++;
  always @(posedge dut.u_store.g_bank[0].u_bank.g_macros.g_row[0].g_col[0].tile_clk) macro_edges++;
  always @(posedge dut.u_store.g_bank[0].u_bank.g_macros.g_row[0].g_col[1].tile_clk) macro_edges++;
  always @(posedge dut.u_store.g_bank[1].u_bank.g_macros.g_row[0].g_col[0].tile_clk) macro_edges++;
  always @(posedge dut.u_store.g_bank[1].u_bank.g_macros.g_row[0].g_col[1].tile_clk) macro_edges++;

  // clocks with each enable of the unit high
  localparam int ENABLES = 8;

  string        enable_names[ENABLES] = '{
      "core gate", "queue gate", "write tracking gate", "retire gate", "store bank 0 macros",
      "store bank 1 macros", "COEF macro", "any enable"
  };
  logic [ENABLES-1:0] enables;
  longint       enable_clocks[ENABLES] = '{default: 0};

  // The enables are counted in this process rather than a new one, because
  // another process ahead of the main thread would change the stimulus drawn
  // for each seed.
  always @(posedge clk) begin
    if (ingest.store_we) store_writes++;
    enables = {
      1'b0, dut.u_coef_ram.u_ram.en, dut.u_store.g_bank[1].u_bank.en,
      dut.u_store.g_bank[0].u_bank.en, dut.u_retire.retire_enable, dut.u_queue.write_enable,
      dut.u_queue.queue_enable, dut.core_enable
    };
    enables[ENABLES-1] = |enables[ENABLES-2:0];
    for (int index = 0; index < ENABLES; index++) begin
      if (enables[index] === 1'b1) enable_clocks[index]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------
  task automatic table_access(input bit write, input logic [TBL_SEL_W-1:0] sel,
                              input int addr, input logic [31:0] data,
                              output logic [31:0] rdata);
    int waited = 0;
    @(negedge clk);
    tbl.req   = 1'b1;
    tbl.we    = write;
    tbl.sel   = sel;
    tbl.addr  = TBL_ADDR_W'(addr);
    tbl.wdata = data;
    if (write) mcfg.table_write(int'(sel), addr, data);
    @(negedge clk);
    tbl.req = 1'b0;
    while (!tbl.ack) begin
      waited++;
      if (waited > TBL_MAX_LATENCY) begin
        board.fail($sformatf("no table ack for sel %0d addr %0d", sel, addr));
        return;
      end
      @(negedge clk);
    end
    rdata = tbl.rdata;
  endtask

  task automatic table_write(input logic [TBL_SEL_W-1:0] sel, input int addr, input logic [31:0] data);
    logic [31:0] unused;
    table_access(1, sel, addr, data, unused);
  endtask

  task automatic table_check(input logic [TBL_SEL_W-1:0] sel, input int addr);
    logic [31:0] rdata;
    logic [31:0] expected;
    expected = mcfg.table_read(int'(sel), addr);
    table_access(0, sel, addr, 32'd0, rdata);
    if (rdata !== expected) begin
      board.fail($sformatf("table sel %0d addr %0d read %h expected %h", sel, addr, rdata, expected));
    end
  endtask

  task automatic load_kernel(input int slot, input pe_kernel kern, input bit check = 0);
    table_write(TBL_DESC, slot * 2, kern.word0());
    table_write(TBL_DESC, slot * 2 + 1, 32'(kern.sumh));
    for (int tap = 0; tap < MAX_TAPS; tap++) begin
      table_write(TBL_COEF, slot * MAX_TAPS + tap, 32'(kern.coef[tap]));
    end
    if (check) begin
      table_check(TBL_DESC, slot * 2);
      table_check(TBL_DESC, slot * 2 + 1);
      table_check(TBL_COEF, slot * MAX_TAPS + 1);
    end
    slot_kernel[slot] = kern;
  endtask

  function automatic pe_kernel make_kernel(int ktype, int taps, int outputs, int offset,
                                           int shift = 2, int span = 2000);
    pe_kernel kern = new();
    kern.ktype   = ktype;
    kern.taps    = taps;
    kern.outputs = outputs;
    kern.offset  = offset;
    kern.shift   = shift;
    kern.randomize_coefs(span);
    return kern;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencing helpers
  // ---------------------------------------------------------------------------
  task automatic clocks(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_samples(input longint count);
    longint target = next_sample + count;
    while (next_sample < target) @(negedge clk);
  endtask

  task automatic drain();
    int quiet = 0;
    while (quiet < 8) begin
      @(negedge clk);
      if (idle && board.expected.size() == 0 && requests.size() == 0) quiet++;
      else quiet = 0;
      foreach (pending[block]) if (pending[block].size() != 0) quiet = 0;
    end
  endtask

  task automatic apply_reset(input longint first_sample, input int length = 5);
    rst_n   = 1'b0;
    cg_open = 1'b1;
    ingest.store_we   = 1'b0;
    ingest.trig_valid = 1'b0;
    tbl.req = 1'b0;
    clocks(length - 1);
    board.reset();
    requests.delete();
    foreach (pending[block]) pending[block].delete();
    next_sample = first_sample;
    written     = first_sample - 1;
    written_any = 0;
    foreach (decided[block]) begin
      decided[block]            = first_sample - 1;
      decided_cap[block]        = 64'h7fff_ffff_ffff;
      last_trigger_valid[block] = 0;
      ingest.decided_index[block] = index_of(first_sample - 1);
    end
    gap_count = 0;
    @(negedge clk);
    rst_n   = 1'b1;
    cg_open = 1'b0;
  endtask

  task automatic default_config();
    cfg              = '0;
    cfg.run          = 1'b1;
    cfg.pileup_len   = 8'd8;
    for (int block = 0; block < NUM_BLOCKS; block++) cfg.block_kernel[block] = SLOT_W'(block);
  endtask

  task automatic finish();
    drain();
    if (board.expected.size() != 0) begin
      board.fail($sformatf("%0d records never left", board.expected.size()));
    end
    if (queue_ovf_total != board.queue_ovf_total()) begin
      board.fail($sformatf("queue overflow counter %0d, model %0d", queue_ovf_total,
                           board.queue_ovf_total()));
    end
    if (stale_total != board.stale_total() || pileup_total != board.pileups_total()
        || events_total != board.events_total()) begin
      board.fail($sformatf("counters stale %0d pile-up %0d events %0d, model %0d %0d %0d",
                           stale_total, pileup_total, events_total, board.stale_total(),
                           board.pileups_total(), board.events_total()));
    end
    $display("%s: %0d records, %0d ok, %0d stale, %0d pile-up, %0d dropped", test_name,
             board.checked, board.ok_count, board.stale_count, board.pileup_count,
             board.drop_count);
    if (board.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", board.errors);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // every type at lengths 1, 2, 3, 31, 32, outputs 1, 2, 4, offsets 0 and 63
  task automatic test_kernels();
    int lengths[5] = '{1, 2, 3, 31, 32};
    int counts[3] = '{1, 2, 4};
    pe_kernel configs[$];
    gap_min = 4;
    gap_max = 6;
    for (int ktype = 0; ktype < 3; ktype++) begin
      foreach (lengths[l]) begin
        foreach (counts[c]) begin
          configs.push_back(make_kernel(ktype, lengths[l], counts[c], 0, c));
          configs.push_back(make_kernel(ktype, lengths[l], counts[c], 63, 3));
        end
      end
    end
    strobes_on = 1;
    while (configs.size() != 0) begin
      drain();
      for (int block = 0; block < NUM_BLOCKS && configs.size() != 0; block++) begin
        load_kernel(block, configs.pop_front(), block == 0);
      end
      wait_samples(40);
      for (int round = 0; round < 2; round++) begin
        for (int block = 0; block < NUM_BLOCKS; block++) begin
          request(next_sample + 2 + round * 150 + block % 3, block);
        end
      end
      wait_samples(300);
    end
    for (int state = 0; state < 7; state++) begin
      $display("stalls in address generator state %0d: %0d", state, stall_by_state[state]);
      if (stall_by_state[state] == 0) board.fail($sformatf("no stall seen in state %0d", state));
    end
  endtask

  // store wrap and 16-bit index wrap under steady traffic
  task automatic test_wrap();
    gap_min = 4;
    gap_max = 5;
    load_kernel(0, make_kernel(KERNEL_SYMMETRIC, 32, 2, 5), 1);
    load_kernel(1, make_kernel(KERNEL_GENERAL, 17, 4, 20));
    load_kernel(2, make_kernel(KERNEL_ANTISYMMETRIC, 9, 1, 63));
    load_kernel(3, make_kernel(KERNEL_SYMMETRIC, 7, 4, 1));
    for (int block = 4; block < NUM_BLOCKS; block++) begin
      load_kernel(block, make_kernel(block % 3, 1 + block * 3, 2, block * 7));
    end
    strobes_on = 1;
    for (longint sample = next_sample + 40; sample < next_sample + 1400; sample += 7) begin
      request(sample, int'(sample % NUM_BLOCKS));
    end
    wait_samples(1450);
  endtask

  // queue backlog of the reference kernel, released at once
  task automatic test_back_to_back();
    real per_trigger;
    gap_min = 4;
    gap_max = 4;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      load_kernel(block, make_kernel(KERNEL_SYMMETRIC, 32, 2, 4), block == 0);
    end
    strobes_on = 1;
    wait_samples(40);
    foreach (decided_cap[block]) decided_cap[block] = next_sample;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      request(next_sample + 1, block);
      request(next_sample + 1 + 2 * cfg.pileup_len, block);
    end
    wait_samples(4 + 2 * cfg.pileup_len + 8);
    foreach (decided_cap[block]) decided_cap[block] = 64'h7fff_ffff_ffff;
    wait_samples(300);
    per_trigger = real'(last_start_cycle - first_start_cycle) / real'(start_count - 1);
    $display("reference kernel back to back: %0d starts, %0.1f clocks per trigger", start_count,
             per_trigger);
    if (start_count != 16) board.fail($sformatf("%0d starts, expected 16", start_count));
    if (per_trigger > 48.0) board.fail("reference kernel over 48 clocks per trigger");
  endtask

  // twenty triggers against a queue that cannot start anything
  task automatic test_queue_full();
    gap_min = 4;
    gap_max = 4;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      load_kernel(block, make_kernel(KERNEL_GENERAL, 4, 1, 0));
    end
    cfg.pileup_len = 8'd2;
    strobes_on = 1;
    wait_samples(20);
    foreach (decided_cap[block]) decided_cap[block] = next_sample;
    for (int round = 0; round < 5; round++) begin
      for (int block = 0; block < 4; block++) begin
        request(next_sample + 1 + round * 4, block * 2);
      end
    end
    wait_samples(40);
    if (board.drop_count != 4) board.fail($sformatf("%0d drops, expected 4", board.drop_count));
    if (queue_ovf_total != 4) board.fail($sformatf("queue overflow count %0d", queue_ovf_total));
    foreach (decided_cap[block]) decided_cap[block] = 64'h7fff_ffff_ffff;
    wait_samples(100);
  endtask

  // under reject-both, a close trigger behind a dropped one leaves the older queued record ok
  task automatic test_reject_dropped();
    longint first;
    gap_min = 4;
    gap_max = 4;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      load_kernel(block, make_kernel(KERNEL_GENERAL, 4, 1, 0));
    end
    cfg.reject_both = 1'b1;
    cfg.pileup_len  = 8'd4;
    strobes_on = 1;
    wait_samples(20);
    foreach (decided_cap[block]) decided_cap[block] = next_sample;
    first = next_sample + 1;
    request(first, 0);
    for (int round = 0; round < 3; round++) begin
      for (int block = 1; block < NUM_BLOCKS; block++) begin
        if (round < 2 || block == 1) request(first + 1 + round * 5, block);
      end
    end
    request(first + 20, 0);
    request(first + 22, 0);
    wait_samples(40);
    if (board.drop_count != 2) board.fail($sformatf("%0d drops, expected 2", board.drop_count));
    foreach (decided_cap[block]) decided_cap[block] = 64'h7fff_ffff_ffff;
    wait_samples(100);
  endtask

  // windows lost before start, including the worst-case service limit
  task automatic test_stale();
    pe_kernel general;
    longint   trigger_sample;
    int       limit_age;
    gap_min = 4;
    gap_max = 4;
    general = make_kernel(KERNEL_GENERAL, 32, 4, 0);
    load_kernel(0, general, 1);
    load_kernel(1, make_kernel(KERNEL_SYMMETRIC, 32, 2, 0));
    load_kernel(2, make_kernel(KERNEL_GENERAL, 8, 1, 0));
    load_kernel(3, general);
    strobes_on = 1;

    // window before the first write since reset
    request(next_sample + 3, 1);
    wait_samples(60);
    if (board.stale_count != 1) board.fail("window older than reset did not leave stale");

    // held past the store depth
    decided_cap[2] = next_sample;
    request(next_sample + 1, 2);
    wait_samples(530);
    decided_cap[2] = 64'h7fff_ffff_ffff;
    wait_samples(20);
    if (board.stale_count != 2) board.fail("window overwritten while held did not leave stale");

    // worst-case service of m = 32, N = 4: stale once age + quarters + 1 reaches 512
    limit_age = STORE_DEPTH - 1 - (pulse_model.service(0) + 4) / 4;
    $display("general m = 32, N = 4: service %0d clocks, oldest age limit %0d",
             pulse_model.service(0), limit_age);
    for (int margin = 0; margin < 2; margin++) begin
      int block = margin == 0 ? 0 : 3;
      int stale_before = board.stale_count;
      trigger_sample = next_sample + 1;
      decided_cap[block] = next_sample;
      request(trigger_sample, block);
      // release so that the start sees age limit_age + margin - 1 or limit_age + margin
      while (next_sample - 1 - (trigger_sample - 31) < longint'(limit_age + margin - 1)) begin
        @(negedge clk);
      end
      decided_cap[block] = 64'h7fff_ffff_ffff;
      wait_samples(80);
      if (margin == 0 && board.stale_count != stale_before) begin
        board.fail("general m = 32, N = 4 within the service limit left stale");
      end
      if (margin == 1 && board.stale_count != stale_before + 1) begin
        board.fail("general m = 32, N = 4 beyond the service limit did not leave stale");
      end
    end
  endtask

  // partner at PILEUP_LEN - 1 with all blocks triggering on one strobe, and tails
  task automatic test_pileup(input bit reject_both);
    gap_min = 4;
    gap_max = 4;
    cfg.reject_both = reject_both;
    cfg.pileup_len  = 8'd24;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      load_kernel(block, make_kernel(block % 3, 16, 2, 3));
    end
    strobes_on = 1;
    wait_samples(40);
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      request(next_sample + 2, block);
      request(next_sample + 2 + cfg.pileup_len - 1, block);
      request(next_sample + 2 + 3 * cfg.pileup_len, block);
      request(next_sample + 2 + 4 * cfg.pileup_len, block);
    end
    wait_samples(6 * cfg.pileup_len);
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      request(next_sample + 2, block);
      request(next_sample + 5, block, 1);
      request(next_sample + 2 + 2 * cfg.pileup_len, block, 1);
      request(next_sample + 2 + 4 * cfg.pileup_len, block);
    end
    wait_samples(6 * cfg.pileup_len);
  endtask

  // reset in mid traffic, table access in the first clock after it
  task automatic test_reset();
    gap_min = 4;
    gap_max = 5;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      load_kernel(block, make_kernel(block % 3, 12 + block, 4, 2));
    end
    strobes_on = 1;
    for (int sample = 10; sample < 200; sample += 3) request(next_sample + sample, sample % 8);
    wait_samples(120);
    rst_n = 1'b0;
    cg_open = 1'b1;
    ingest.store_we   = 1'b0;
    ingest.trig_valid = 1'b0;
    clocks(3);
    stale_total  = board.stale_total();
    pileup_total = board.pileups_total();
    events_total = board.events_total();
    apply_reset(0);
    // descriptors and coefficients are table contents and survive reset
    table_check(TBL_DESC, 6);
    table_check(TBL_DESC, 7);
    table_check(TBL_COEF, 3 * MAX_TAPS + 2);
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      load_kernel(block, make_kernel((block + 1) % 3, 20 - block, 2, 9));
    end
    for (int sample = 40; sample < 300; sample += 5) request(next_sample + sample, sample % 8);
    wait_samples(320);
  endtask

  // reset of one clock with sixteen ok triggers queued behind m = 32, N = 4
  task automatic test_reset_one_clock();
    int waited = 0;
    gap_min = 4;
    gap_max = 4;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      load_kernel(block, make_kernel(KERNEL_GENERAL, 32, 4, 0));
    end
    cfg.pileup_len = 8'd2;
    strobes_on = 1;
    wait_samples(40);
    for (int trigger = 0; trigger < 18; trigger++) request(next_sample + 2 + trigger, trigger % 8);
    while (int'(dut.u_queue.count) != TRIG_QUEUE_DEPTH) begin
      @(negedge clk);
      waited++;
      if (waited > 400) begin
        board.fail("trigger queue never filled");
        break;
      end
    end
    $display("reset of one clock with %0d triggers queued", dut.u_queue.count);
    stale_total  = board.stale_total();
    pileup_total = board.pileups_total();
    events_total = board.events_total();
    apply_reset(0, 1);
    for (int sample = 20; sample < 200; sample += 9) request(next_sample + sample, sample % 8);
    wait_samples(220);
  endtask

  // A reset between the read and the write-back of a COEF write loses the
  // write, and the other entry of the word keeps its value.
  task automatic test_reset_table_write();
    localparam int ENTRY = 3 * MAX_TAPS + 10;
    logic [31:0] rdata;
    table_write(TBL_COEF, ENTRY, 32'h0000_1234);
    table_write(TBL_COEF, ENTRY + 1, 32'hffff_9876);
    @(negedge clk);
    tbl.req   = 1'b1;
    tbl.we    = 1'b1;
    tbl.sel   = TBL_COEF;
    tbl.addr  = TBL_ADDR_W'(ENTRY);
    tbl.wdata = 32'h0000_0c5f;
    @(negedge clk);
    tbl.req = 1'b0;
    apply_reset(0, 3);
    table_access(0, TBL_COEF, ENTRY, 32'd0, rdata);
    if (rdata !== 32'h0000_1234) board.fail($sformatf("cut COEF write: entry reads %h", rdata));
    table_access(0, TBL_COEF, ENTRY + 1, 32'd0, rdata);
    if (rdata !== 32'hffff_9876) board.fail($sformatf("other entry of the word reads %h", rdata));
    table_check(TBL_COEF, ENTRY + 1);
    table_write(TBL_COEF, ENTRY, 32'h0000_0c5f);
    table_check(TBL_COEF, ENTRY);
  endtask

  // enable duty at a tenth of rated load, mean 900 clocks between triggers
  task automatic test_duty();
    longint start_cycle;
    longint busy_start;
    longint enable_start[ENABLES];
    int     triggers = 0;
    real    duty;
    string  met;
    string  missed;
    gap_min = 4;
    gap_max = 4;
    cfg.pileup_len = 8'd40;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      load_kernel(block, make_kernel(KERNEL_SYMMETRIC, 32, 2, 8));
    end
    strobes_on = 1;
    wait_samples(20);
    start_cycle  = cycle;
    busy_start   = busy_clocks;
    enable_start = enable_clocks;
    for (longint sample = next_sample + 10; sample < next_sample + 60_000;) begin
      request(sample, $urandom_range(NUM_BLOCKS - 1));
      triggers++;
      sample += 1 + longint'(-225.0 * $ln(1.0 - real'($urandom_range(1_000_000)) / 1_000_001.0));
    end
    wait_samples(60_010);
    duty = 100.0 * real'(busy_clocks - busy_start) / real'(cycle - start_cycle);
    $display("core gate enable duty at 10%% load: %0.2f%% over %0d clocks, %0d triggers", duty,
             cycle - start_cycle, triggers);
    if (duty >= 20.0) board.fail("core gate enable duty at 10% load is 20% or more");
    for (int index = 0; index < ENABLES; index++) begin
      real share = 100.0 * real'(enable_clocks[index] - enable_start[index])
                   / real'(cycle - start_cycle);
      $display("%s duty at 10%% load: %0.2f%%", enable_names[index], share);
      if (share < 20.0) met = {met, met == "" ? "" : ", ", enable_names[index]};
      else missed = {missed, missed == "" ? "" : ", ", enable_names[index]};
    end
    $display("enables under 20%% at 10%% load: %s; at 20%% or more: %s", met,
             missed == "" ? "none" : missed);
  endtask

  // Strobes without triggers clock only the write tracking and the two macros
  // of the written bank. A trigger after the quiet run must still be served,
  // and with cg_open every gate runs in every clock.
  task automatic test_idle();
    localparam int QUIET_SAMPLES = 2000;
    longint core_start;
    longint queue_start;
    longint retire_start;
    longint write_start;
    longint macro_start;
    longint writes_start;
    longint writes;
    longint cycle_start;
    longint clocks_open;
    gap_min = 4;
    gap_max = 4;
    load_kernel(0, make_kernel(KERNEL_SYMMETRIC, 32, 2, 8));
    strobes_on = 1;
    wait_samples(8);

    core_start   = core_edges;
    queue_start  = queue_edges;
    retire_start = retire_edges;
    write_start  = write_edges;
    macro_start  = macro_edges;
    writes_start = store_writes;
    wait_samples(QUIET_SAMPLES);
    writes = store_writes - writes_start;
    $display("idle: %0d store writes, gated clock edges core %0d queue %0d retire %0d write %0d macro %0d",
             writes, core_edges - core_start, queue_edges - queue_start,
             retire_edges - retire_start, write_edges - write_start, macro_edges - macro_start);
    if (core_edges != core_start || queue_edges != queue_start || retire_edges != retire_start) begin
      board.fail("core, queue or retire clock ran without a trigger");
    end
    if (write_edges - write_start != writes) begin
      board.fail($sformatf("%0d write clock edges for %0d store writes", write_edges - write_start,
                           writes));
    end
    if (macro_edges - macro_start != 2 * writes) begin
      board.fail($sformatf("%0d macro clock edges for %0d store writes", macro_edges - macro_start,
                           writes));
    end

    request(next_sample + 2, 0);
    wait_samples(100);

    // gates held open
    @(negedge clk);
    cg_open      = 1'b1;
    core_start   = core_edges;
    queue_start  = queue_edges;
    retire_start = retire_edges;
    write_start  = write_edges;
    cycle_start  = cycle;
    request(next_sample + 2, 0);
    wait_samples(100);
    @(negedge clk);
    cg_open     = 1'b0;
    clocks_open = cycle - cycle_start;
    if (core_edges - core_start != clocks_open || queue_edges - queue_start != clocks_open
        || retire_edges - retire_start != clocks_open || write_edges - write_start != clocks_open) begin
      board.fail($sformatf("with cg_open over %0d clocks: core %0d queue %0d retire %0d write %0d edges",
                           clocks_open, core_edges - core_start, queue_edges - queue_start,
                           retire_edges - retire_start, write_edges - write_start));
    end
    request(next_sample + 2, 0);
    wait_samples(100);
  endtask

  // equal four-lane sums on different outputs, the earliest must win
  task automatic test_tie();
    pe_kernel unit;
    gap_min = 4;
    gap_max = 4;
    unit = make_kernel(KERNEL_GENERAL, 1, 4, 0, 0);
    unit.coef[0] = 1;
    unit.sumh    = 1;
    for (int block = 0; block < NUM_BLOCKS; block++) load_kernel(block, unit);
    strobes_on = 1;
    wait_samples(20);
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      longint first = next_sample + 4 + block * 3;
      int     winner = block % 4;
      for (int j = 0; j < 4; j++) begin
        lanes_t values;
        int     level = (j < winner) ? 100 : 400;
        values[0] = (j == winner) ? level - 90 : level / 4 + j * 7;
        values[1] = (j == winner) ? 90 : level / 4 - j * 7;
        values[2] = (j == winner) ? level / 2 : level / 4;
        values[3] = level - values[0] - values[1] - values[2];
        forced[first*NUM_BLOCKS+j*NUM_BLOCKS+block] = values;
      end
      request(first, block);
    end
    wait_samples(80);
  endtask

  // ---------------------------------------------------------------------------
  // Fraction bits
  // ---------------------------------------------------------------------------
  localparam int SAMPLE_MIN = -(1 << (SAMPLE_W - 1));
  localparam int SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam int BASELINE_OFFSET_MIN = -(1 << (BASELINE_W - 1));
  localparam int BASELINE_OFFSET_MAX = (1 << (BASELINE_W - 1)) - 1;
  localparam int GAIN_MARGIN_PERCENT = 106;
  localparam int BASELINE_STEP = 1 << BASE_FRAC_W;

  function automatic longint floor_div(longint numerator, longint divisor);
    longint quotient = numerator / divisor;
    if (numerator % divisor != 0 && numerator < 0) quotient--;
    return quotient;
  endfunction

  function automatic longint ceil_div(longint numerator, longint divisor);
    return -floor_div(-numerator, divisor);
  endfunction

  // Every tap is the same odd value C, so that a window of one sample value x
  // per lane gives X = C m (16 x - (bl - 32768)). C m lies between 1.06 and 2
  // times 2^(shift + 4), so a full-scale lane saturates and a lane of random x
  // and baseline can land anywhere in range.
  function automatic pe_kernel flat_kernel(int shift);
    pe_kernel kern = new();
    longint   scale = longint'(1) << (BASE_FRAC_W + shift);
    int       coef_low;
    int       coef_high;
    int       coef;
    kern.ktype   = $urandom_range(1) ? int'(KERNEL_SYMMETRIC) : int'(KERNEL_GENERAL);
    kern.taps    = (shift == 0) ? 1 : (shift <= 6) ? 3 : 31;
    kern.outputs = 1;
    kern.offset  = 0;
    kern.shift   = shift;
    coef_low     = int'((scale * GAIN_MARGIN_PERCENT / 100 + kern.taps - 1) / kern.taps);
    coef_high    = int'((2 * scale) / kern.taps);
    if (coef_high > 32767) coef_high = 32767;
    coef = $urandom_range(coef_high, coef_low) | 1;
    if (coef > coef_high) coef -= 2;
    foreach (kern.coef[k]) kern.coef[k] = (k < kern.stored_taps()) ? coef : 0;
    kern.program_sumh();
    return kern;
  endfunction

  // A window that is not flat gives X = C t with t = 16 S - m (bl - 32768) and
  // S the sum of its m samples. Steps of C alone are fine enough to land a
  // lane in (0, 1) or in [65535, 65536), which steps of C m never are. The
  // target t is drawn among those that keep nonzero bits below the floor.
  function automatic bit edge_target(pe_kernel kern, longint whole, output longint target);
    int     scale_w = BASE_FRAC_W + kern.shift;
    longint scale = longint'(1) << scale_w;
    longint coef = longint'(kern.coef[0]);
    longint first;
    longint last;
    longint start;
    longint candidate;
    target = 0;
    first  = ceil_div(whole * scale, coef);
    last   = floor_div((whole + 1) * scale - 1, coef);
    if (first < 1) first = 1;
    if (last < first) return 0;
    start = first + longint'($urandom_range(int'(last - first)));
    for (longint i = 0; i <= last - first; i++) begin
      candidate = first + (start - first + i) % (last - first + 1);
      if ((((coef * candidate) <<< LANE_FRAC_W) >>> scale_w) & FRAC_MASK) begin
        target = candidate;
        return 1;
      end
    end
    return 0;
  endfunction

  // baseline offset and window sum with 16 S - m offset equal to target
  function automatic bit place_target(longint target, int taps, output int offset,
                                      output longint sum);
    longint low;
    longint high;
    longint pick;
    offset = 0;
    sum    = 0;
    low    = ceil_div(longint'(BASELINE_STEP) * taps * SAMPLE_MIN - target, taps);
    high   = floor_div(longint'(BASELINE_STEP) * taps * SAMPLE_MAX - target, taps);
    if (low < BASELINE_OFFSET_MIN) low = BASELINE_OFFSET_MIN;
    if (high > BASELINE_OFFSET_MAX) high = BASELINE_OFFSET_MAX;
    if (high < low) return 0;
    pick = low + longint'($urandom_range(int'(high - low)));
    for (int step = 0; step < BASELINE_STEP; step++) begin
      if ((target + taps * pick) % BASELINE_STEP == 0) break;
      pick++;
    end
    if (pick > high) pick -= BASELINE_STEP;
    if (pick < low || (target + taps * pick) % BASELINE_STEP != 0) return 0;
    offset = int'(pick);
    sum    = (target + taps * pick) / BASELINE_STEP;
    return 1;
  endfunction

  // One trigger of a flat kernel: a lane clamped at zero, a saturated lane and
  // two lanes in range, in random lane order, each with an odd baseline offset
  // so that the bits below the floor are not all zero. With edges set, the two
  // in-range lanes move to (0, 1) and to exactly 65535 where the kernel can
  // reach them.
  function automatic void fraction_record(longint sample, int block, bit edges);
    pe_kernel kern = slot_kernel[cfg.block_kernel[block]];
    longint   scale = longint'(1) << (BASE_FRAC_W + kern.shift);
    longint   gain = longint'(kern.coef[0]) * longint'(kern.taps);
    longint   span;
    longint   edge_target_value;
    longint   edge_sum;
    int       edge_offset;
    int       order[LANES] = '{0, 1, 2, 3};
    longint   edge_whole[2] = '{0, LANE_TOP};
    int       level[LANES];
    int       offset[LANES];
    longint   sum[LANES];
    lanes_t   window[MAX_TAPS];
    lanes_t   baseline;
    order.shuffle();
    level[order[0]]  = SAMPLE_MIN + $urandom_range(100);
    offset[order[0]] = $urandom_range(BASELINE_OFFSET_MAX, 20000) | 1;
    // Near full scale against the lowest baseline offsets, 16 x - (bl - 32768)
    // exceeds 62500, which the margin of C m carries past 65535.
    level[order[1]]  = SAMPLE_MAX - $urandom_range(20);
    offset[order[1]] = BASELINE_OFFSET_MIN + ($urandom_range(2700) | 1);
    span = (longint'(LANE_TOP) * scale) / gain;
    for (int i = 2; i < LANES; i++) begin
      int lane = order[i];
      int target = $urandom_range(int'(span), 1);
      do begin
        offset[lane] = int'($urandom_range(BASELINE_OFFSET_MAX - BASELINE_OFFSET_MIN)) + BASELINE_OFFSET_MIN;
        level[lane]  = (target + offset[lane]) / 16;
        if (level[lane] < SAMPLE_MIN) level[lane] = SAMPLE_MIN;
        if (level[lane] > SAMPLE_MAX) level[lane] = SAMPLE_MAX;
        offset[lane] = 16 * level[lane] - target;
      end while (offset[lane] < BASELINE_OFFSET_MIN || offset[lane] > BASELINE_OFFSET_MAX);
    end
    foreach (sum[lane]) sum[lane] = longint'(level[lane]) * kern.taps;

    // lanes at the clamp edges
    if (edges) begin
      foreach (edge_whole[i]) begin
        if (edge_target(kern, edge_whole[i], edge_target_value)
            && place_target(edge_target_value, kern.taps, edge_offset, edge_sum)) begin
          offset[order[i+2]] = edge_offset;
          sum[order[i+2]]    = edge_sum;
        end
      end
    end

    // window samples, the sum spread over the taps
    foreach (window[k]) begin
      foreach (window[k][lane]) begin
        longint base = floor_div(sum[lane], kern.taps);
        window[k][lane] = int'(base) + int'(k < sum[lane] - base * kern.taps);
      end
    end
    foreach (baseline[lane]) baseline[lane] = offset[lane] - BASELINE_OFFSET_MIN;
    for (int k = 0; k < kern.taps; k++) forced[(sample-k)*NUM_BLOCKS+block] = window[k];
    forced_baseline[sample*NUM_BLOCKS+block] = baseline;
    request(sample, block);
  endfunction

  // SHIFT up to 4 keeps the bits below the floor exact, larger shifts floor them
  task automatic test_fraction();
    localparam int ROUNDS = 4;
    localparam int EDGE_ROUNDS = 2;
    localparam int SPACING = 64;
    int shifts[5] = '{0, 3, 4, 9, 15};
    int records;
    int edge_records;
    gap_min = 4;
    gap_max = 5;
    strobes_on = 1;
    records = 0;
    edge_records = 0;
    foreach (shifts[i]) begin
      drain();
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        load_kernel(block, flat_kernel(shifts[i]), block == 0);
      end
      wait_samples(40);
      for (int round = 0; round < ROUNDS + EDGE_ROUNDS; round++) begin
        for (int block = 0; block < NUM_BLOCKS; block++) begin
          fraction_record(next_sample + 40 + round * SPACING + block % 3, block, round >= ROUNDS);
          records++;
          // A single tap C above 16 steps the lane by more than 1 at SHIFT 0,
          // so only larger shifts are sure to reach both edges.
          if (round >= ROUNDS && shifts[i] > 0) edge_records++;
        end
      end
      wait_samples(40 + (ROUNDS + EDGE_ROUNDS) * SPACING + 80);
    end
    drain();
    $display("fraction: %0d records, %0d with a fraction sum, bits dropped at zero in %0d,",
             board.ok_count, board.fractions_nonzero, board.fractions_low);
    $display("fraction: at saturation in %0d, at both in %0d", board.fractions_high,
             board.fractions_both);
    $display("fraction: lanes with bits in (0, 1) %0d, at 65535 %0d, %0d needed of each",
             board.lanes_below_one, board.lanes_at_top, edge_records);
    if (board.ok_count != records) begin
      board.fail($sformatf("%0d ok records of %0d", board.ok_count, records));
    end
    if (board.fractions_both < records * 9 / 10) begin
      board.fail("too few records clamped at both ends");
    end
    if (board.fractions_nonzero < records * 9 / 10) begin
      board.fail("too few records with a fraction sum");
    end
    if (board.lanes_below_one < edge_records) begin
      board.fail("too few lanes in (0, 1) with bits below the floor");
    end
    if (board.lanes_at_top < edge_records) begin
      board.fail("too few lanes at 65535 with bits below the floor");
    end
  endtask

  // random kernels, rates and pile-up
  task automatic test_random();
    gap_min = 4;
    gap_max = 7;
    cfg.reject_both = $urandom_range(1);
    cfg.pileup_len  = 8'($urandom_range(2, 30));
    for (int round = 0; round < 6; round++) begin
      drain();
      for (int slot = 0; slot < KERNEL_SLOTS; slot++) begin
        load_kernel(slot, make_kernel($urandom_range(2), $urandom_range(1, 32),
                                      1 << $urandom_range(2), $urandom_range(63),
                                      $urandom_range(8), $urandom_range(1, 32767)));
      end
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        cfg.block_kernel[block] = SLOT_W'($urandom_range(KERNEL_SLOTS - 1));
      end
      strobes_on = 1;
      for (int count = 0; count < 40; count++) begin
        request(next_sample + $urandom_range(5, 480), $urandom_range(NUM_BLOCKS - 1),
                $urandom_range(9) == 0);
      end
      wait_samples(520);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint first_sample;
    string  rng_state;
    first_sample = 0;
    // Build the configuration and ingest stage without drawing from this thread's
    // generator. The unit model and the scoreboard take the two draws that the
    // stimulus of every listed seed was tuned with.
    rng_state          = process::self().get_randstate();
    mcfg               = new();
    mingest            = new(mcfg);
    pe_kernel::scratch = new();
    process::self().set_randstate(rng_state);
    pulse_model        = new(mcfg, mingest);
    board              = new(pulse_model);
    for (int slot = 0; slot < KERNEL_SLOTS; slot++) begin
      slot_kernel[slot] = new();
      slot_kernel[slot].taps = 1;
      slot_kernel[slot].outputs = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "kernels";
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = WATCHDOG_DEFAULT;
    if (test_name == "wrap") first_sample = 65536 - 300;
    cycle = 0;
    tbl.req = 1'b0;
    default_config();
    apply_reset(first_sample);
    case (test_name)
      "kernels":           test_kernels();
      "wrap":              test_wrap();
      "back_to_back":      test_back_to_back();
      "queue_full":        test_queue_full();
      "stale":             test_stale();
      "pileup_keep":       test_pileup(0);
      "pileup_both":       test_pileup(1);
      "reset":             test_reset();
      "reset_one_clock":   test_reset_one_clock();
      "reset_table_write": test_reset_table_write();
      "duty":              test_duty();
      "random":            test_random();
      "tie":               test_tie();
      "reject_dropped":    test_reject_dropped();
      "idle":              test_idle();
      "fraction":          test_fraction();
      default:             $fatal(1, "unknown test %s", test_name);
    endcase
    finish();
  end

endmodule
