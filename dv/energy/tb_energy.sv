// =============================================================================
// tb_energy.sv : gain table, energy and spectrum select testbench
// =============================================================================

module tb_energy;
  import brg_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  localparam int LATENCY = 5;
  localparam int LAYER_SIZE = NUM_BLOCKS * 256;
  localparam int CLEAR_CLOCKS = TBL_SPECTRA_SIZE / 2;
  localparam int WATCHDOG = 2_000_000;

  logic     clk = 1'b0;
  logic     rst_n;
  cfg_t     cfg;
  cmd_t     cmd;
  cnt_inc_t inc_energy_reject;
  cnt_inc_t inc_hist_drop;
  logic     idle;

  brg_anger_if positions ();
  brg_energy_if energies ();
  brg_tbl_if tbl ();

  always #5 clk = ~clk;

  brg_energy dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cg_open          (1'b0),
      .test_cg_en       (1'b0),
      .cfg              (cfg),
      .cmd              (cmd),
      .positions        (positions.dst),
      .energies         (energies.src),
      .tbl              (tbl.unit),
      .inc_energy_reject(inc_energy_reject),
      .inc_hist_drop    (inc_hist_drop),
      .idle             (idle)
  );

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  typedef logic [GAIN_W-1:0] gain_t;

  // record sent, classified when it leaves
  typedef struct {
    energy_event_t record;
    bit            ok;
    int            flood_bin;
  } sent_t;

  localparam gain_t UNITY_GAIN = gain_t'(1 << GAIN_FRAC_W);

  string         test_name;
  int            errors;
  longint        cycle;
  gain_t         gain_ref     [int];
  sent_t         expected     [               $];
  int            spectrum_ref [TBL_SPECTRA_SIZE];
  int            flood_ref    [TBL_FLOOD_SIZE];
  int            records;
  int            checked;
  int            second_layer;
  int            selected;
  int            drops;
  int            partials;
  int            full_events;
  int            rejects;
  int            rejects_counted;
  int            sums_checked;
  int            sums_rejected;
  int            sums_zero;
  cfg_t          cfg_classified;

  always @(posedge clk) cycle <= cycle + 1;

  // The unit classifies a record one clock before it leaves, with the
  // configuration of that clock.
  always @(posedge clk) cfg_classified <= cfg;

  always @(posedge clk) begin
    if (rst_n) rejects_counted += int'(inc_energy_reject);
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at %0d clocks", cycle);
      $finish;
    end
  end

  always @(posedge clk) begin
    if (rst_n) drops += int'(inc_hist_drop);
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
  task automatic table_access(input bit write, input logic [TBL_SEL_W-1:0] sel, input int addr,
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
        fail($sformatf("no table ack for table %0d address %0d", sel, addr));
        return;
      end
      @(negedge clk);
    end
    rdata = tbl.rdata;
  endtask

  function automatic int gain_addr(input int layer, input int block, input int crystal);
    return layer * LAYER_SIZE + block * 256 + crystal;
  endfunction

  task automatic gain_write(input int addr, input gain_t gain);
    logic [31:0] unused;
    // upper data bits are not part of the entry
    table_access(1, TBL_GAIN, addr, {16'($urandom), gain}, unused);
    gain_ref[addr] = gain;
  endtask

  task automatic gain_check(input int addr);
    logic [31:0] rdata;
    table_access(0, TBL_GAIN, addr, $urandom, rdata);
    if (rdata !== 32'(gain_ref[addr])) begin
      fail($sformatf("gain address %0d read 0x%08h, expected 0x%04h", addr, rdata, gain_ref[addr]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n && energies.valid) begin
      check_record(energies.data);
    end
  end

  function automatic void check_record(input energy_event_t record);
    sent_t         sent;
    energy_event_t want;
    bit            full;
    bit            partial;
    if (expected.size() == 0) begin
      fail("energy record with no position sent");
      return;
    end
    sent = expected.pop_front();
    want = sent.record;
    records++;
    if (sent.ok && record.walk_sum === want.walk_sum) begin
      sums_checked++;
      if (record.status == EV_ENERGY) sums_rejected++;
    end
    if (!sent.ok && record.walk_sum === '0) sums_zero++;
    if (sent.ok) begin
      full    = want.energy >= cfg_classified.e_low && want.energy <= cfg_classified.e_high;
      partial = cfg_classified.ics_enable && want.energy >= cfg_classified.ics_e_low
          && want.energy < cfg_classified.e_low && want.energy <= cfg_classified.e_high;
      want.partial = partial;
      if (!full && !partial) want.status = EV_ENERGY;
      full_events += int'(full);
      partials    += int'(partial);
      rejects     += int'(!full && !partial);
      if (want.block == cfg_classified.flood_block
          && (!cfg_classified.flood_window_only || full)) begin
        flood_ref[sent.flood_bin]++;
      end
    end
    if (record !== want) begin
      fail($sformatf(
           "status %0d block %0d layer %0d crystal %0d energy %0d partial %0d walk sum %0d, expected %0d %0d %0d %0d %0d %0d %0d",
           record.status,
           record.block,
           record.layer,
           record.crystal,
           record.energy,
           record.partial,
           record.walk_sum,
           want.status,
           want.block,
           want.layer,
           want.crystal,
           want.energy,
           want.partial,
           want.walk_sum
           ));
    end
  endfunction

  // lowest enabled select with this crystal and layer, or -1
  function automatic int spectrum_select(input int block, input int crystal, input int layer);
    for (int i = 0; i < SPEC_SELECTS; i++) begin
      if (cfg.spec_sel[i].enable && int'(cfg.spec_sel[i].crystal) == block * 256 + crystal
          && int'(cfg.spec_sel[i].layer) == layer) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int spectrum_bin(input longint energy);
    longint bin;
    bin = energy >> cfg.spec_shift;
    return (bin > SPEC_BINS - 1) ? SPEC_BINS - 1 : int'(bin);
  endfunction

  task automatic send_event(input int block, input int crystal, input int layer, input bit ok);
    // mostly within the window, some large enough to saturate
    send_sum(block, crystal, layer, ok,
             ($urandom_range(7) == 0) ? longint'($urandom) : longint'($urandom_range(4095)));
  endtask

  // The walk sum is 256 S + G + 2 in its 26 bits. A record that is not ok
  // may arrive with a fraction sum, which the unit must not pass on.
  task automatic send_sum(input int block, input int crystal, input int layer, input bit ok,
                          input longint sum, input int frac_sum = -1);
    anger_event_t event_data;
    sent_t        sent;
    gain_t        gain;
    longint       energy;
    int           select;
    event_data = '0;
    event_data.status = ok ? EV_OK : ev_status_e'($urandom_range(1, 3));
    event_data.block = BLOCK_W'(block);
    event_data.coarse = coarse_t'({$urandom, $urandom});
    if (frac_sum < 0) frac_sum = $urandom_range(4 * 255);
    event_data.frac_sum = FRAC_SUM_W'(frac_sum);
    if (ok) begin
      event_data.sum     = ANGER_SUM_W'(sum);
      event_data.ix      = MAP_BIN_W'($urandom);
      event_data.iy      = MAP_BIN_W'($urandom);
      event_data.crystal = XTAL_W'(crystal);
      event_data.layer   = 1'(layer);
    end
    sent                = '{record: '0, ok: ok, flood_bin: int'({event_data.iy, event_data.ix})};
    sent.record.status  = event_data.status;
    sent.record.block   = event_data.block;
    sent.record.coarse  = event_data.coarse;
    sent.record.crystal = event_data.crystal;
    sent.record.layer   = event_data.layer;
    if (ok) begin
      sent.record.walk_sum = WALK_S_W'((longint'(event_data.sum) << LANE_FRAC_W)
          + longint'(event_data.frac_sum) + 2);
      gain   = gain_ref[gain_addr(layer, block, crystal)];
      energy = (longint'(event_data.sum) * longint'(gain)) >> GAIN_FRAC_W;
      if (energy > 65535) energy = 65535;
      sent.record.energy = ENERGY_W'(energy);
      checked++;
      if (layer != 0) second_layer++;
      select = spectrum_select(block, crystal, layer);
      if (select >= 0) begin
        spectrum_ref[select*SPEC_BINS+spectrum_bin(energy)]++;
        selected++;
      end
    end
    @(negedge clk);
    positions.valid = 1'b1;
    positions.data  = event_data;
    expected.push_back(sent);
  endtask

  task automatic pause();
    @(negedge clk);
    positions.valid = 1'b0;
  endtask

  task automatic drain();
    pause();
    while (!idle) @(negedge clk);
    clocks(2);
    if (expected.size() != 0) fail($sformatf("%0d records never left", expected.size()));
  endtask

  task automatic histograms_clear();
    @(negedge clk);
    cmd.flood_clear = 1'b1;
    cmd.spec_clear  = 1'b1;
    @(negedge clk);
    cmd.flood_clear = 1'b0;
    cmd.spec_clear  = 1'b0;
    clocks(CLEAR_CLOCKS);
    while (!idle) @(negedge clk);
    foreach (spectrum_ref[i]) spectrum_ref[i] = 0;
    foreach (flood_ref[i]) flood_ref[i] = 0;
  endtask

  task automatic flood_check();
    logic [31:0] rdata;
    int          counted;
    counted = 0;
    for (int addr = 0; addr < TBL_FLOOD_SIZE; addr++) begin
      table_access(0, TBL_FLOOD, addr, $urandom, rdata);
      counted += flood_ref[addr];
      if (rdata !== 32'(flood_ref[addr])) begin
        fail($sformatf("flood bin %0d read %0d, expected %0d", addr, rdata, flood_ref[addr]));
      end
    end
    $display("flood: %0d events counted", counted);
  endtask

  task automatic spectra_check();
    logic [31:0] rdata;
    for (int addr = 0; addr < TBL_SPECTRA_SIZE; addr++) begin
      table_access(0, TBL_SPECTRA, addr, $urandom, rdata);
      if (rdata !== 32'(spectrum_ref[addr])) begin
        fail($sformatf(
             "spectrum %0d bin %0d read %0d, expected %0d",
             addr / SPEC_BINS,
             addr % SPEC_BINS,
             rdata,
             spectrum_ref[addr]
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // writes both layers of a few crystals in shuffled order, reads them back,
  // then again after a reset
  task automatic test_gain();
    int addrs[$];
    int base;
    for (int word = 0; word < 96; word++) begin
      base = $urandom_range(LAYER_SIZE - 1);
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        if ($urandom_range(3) != 0) addrs.push_back(layer * LAYER_SIZE + base);
      end
    end
    addrs.push_back(0);
    addrs.push_back(LAYER_SIZE - 1);
    addrs.push_back(LAYER_SIZE);
    addrs.push_back(TBL_GAIN_SIZE - 1);
    addrs.shuffle();
    foreach (addrs[i]) gain_write(addrs[i], gain_t'($urandom));
    // rewrite some entries beside entries already read
    for (int i = 0; i < addrs.size(); i += 3) begin
      gain_check(addrs[i]);
      gain_write(addrs[i], gain_t'($urandom));
    end
    // one layer of a crystal rewritten, the other read unchanged
    for (int crystal = 0; crystal < 16; crystal++) begin
      base = $urandom_range(LAYER_SIZE - 1);
      gain_write(base, 16'hFFFF);
      gain_write(LAYER_SIZE + base, 16'h0000);
      gain_check(base);
      gain_check(LAYER_SIZE + base);
      gain_write($urandom_range(1) * LAYER_SIZE + base, 16'h5AA5);
      gain_check(base);
      gain_check(LAYER_SIZE + base);
      addrs.push_back(base);
      addrs.push_back(LAYER_SIZE + base);
    end
    addrs.shuffle();
    foreach (addrs[i]) gain_check(addrs[i]);
    apply_reset();
    addrs.shuffle();
    foreach (addrs[i]) gain_check(addrs[i]);
    $display("gain: %0d entries written and read back", gain_ref.size());
  endtask

  // A reset between the read and the write-back of a GAIN write loses the
  // write, and the other layer of the crystal keeps its gain.
  task automatic test_reset_table_write();
    localparam int ENTRY = 2730;
    gain_write(ENTRY, 16'hefa9);
    gain_write(ENTRY + 1, 16'h5878);
    gain_write(ENTRY + LAYER_SIZE, 16'h3c21);
    @(negedge clk);
    tbl.req   = 1'b1;
    tbl.we    = 1'b1;
    tbl.sel   = TBL_GAIN;
    tbl.addr  = TBL_ADDR_W'(ENTRY);
    tbl.wdata = 32'h0000_c5f5;
    @(negedge clk);
    tbl.req = 1'b0;
    rst_n   = 1'b0;
    clocks(3);
    rst_n = 1'b1;
    clocks(2);
    gain_check(ENTRY);
    gain_check(ENTRY + 1);
    gain_check(ENTRY + LAYER_SIZE);
    gain_write(ENTRY, 16'hc5f5);
    gain_check(ENTRY);
    gain_check(ENTRY + LAYER_SIZE);
  endtask

  // Two blocks get different gains in their two layers. Events come at full
  // rate with a random layer, then the spectrum selects are checked with
  // selects that share a crystal but not its layer.
  task automatic test_lookup();
    int blocks  [2];
    int block;
    int crystal;
    blocks[0] = $urandom_range(NUM_BLOCKS - 1);
    blocks[1] = (blocks[0] + 1 + $urandom_range(NUM_BLOCKS - 2)) % NUM_BLOCKS;
    foreach (blocks[b]) begin
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        for (int c = 0; c < 256; c++) begin
          gain_write(gain_addr(layer, blocks[b], c), gain_t'($urandom_range(4096, 40000)));
        end
      end
    end
    histograms_clear();
    cfg.e_low  = ENERGY_W'($urandom_range(200, 600));
    cfg.e_high = ENERGY_W'($urandom_range(2000, 6000));
    for (int burst = 0; burst < 40; burst++) begin
      for (int count = 0; count < 200; count++) begin
        send_event(blocks[$urandom_range(1)], $urandom_range(255), $urandom_range(1),
                   $urandom_range(9) != 0);
      end
      drain();
      gain_write(gain_addr($urandom_range(1), blocks[$urandom_range(1)], $urandom_range(255)),
                 gain_t'($urandom));
    end
    $display("lookup: %0d records, %0d energies checked, %0d of them in layer 1", records, checked,
             second_layer);
    if (checked < 5000) fail($sformatf("only %0d energies checked", checked));
    if (second_layer < checked / 4) fail($sformatf("only %0d layer 1 events", second_layer));

    // spectrum selects, some on both layers of one crystal
    cfg.spec_shift = 4'd5;
    for (int i = 0; i < SPEC_SELECTS; i++) begin
      if (i % 4 == 1) begin
        cfg.spec_sel[i]       = cfg.spec_sel[i-1];
        cfg.spec_sel[i].layer = !cfg.spec_sel[i-1].layer;
      end else if (i % 8 == 2) begin
        cfg.spec_sel[i] = cfg.spec_sel[i-2];
      end else begin
        block                   = blocks[$urandom_range(1)];
        cfg.spec_sel[i].crystal = LOCAL_XTAL_W'(block * 256 + $urandom_range(15));
        cfg.spec_sel[i].layer   = 1'($urandom_range(1));
      end
      cfg.spec_sel[i].enable = (i % 8 != 7);
    end
    histograms_clear();
    selected = 0;
    drops    = 0;
    for (int count = 0; count < 3000; count++) begin
      block   = blocks[$urandom_range(1)];
      crystal = $urandom_range(15);
      send_event(block, crystal, $urandom_range(1), 1'b1);
      // spaced so that the update FIFO never fills
      pause();
      pause();
    end
    drain();
    if (drops != 0) fail($sformatf("%0d histogram updates dropped", drops));
    spectra_check();
    $display("spectra: %0d events counted in a select", selected);
    if (selected < 500) fail($sformatf("only %0d events in a select", selected));
  endtask

  // ---------------------------------------------------------------------------
  // Scatter recovery
  // ---------------------------------------------------------------------------
  int ics_blocks[2];

  // Unity gain on crystals 0 to 15 of both layers of two blocks, so that E
  // equals the Anger sum below 65536.
  task automatic ics_setup();
    ics_blocks[0] = $urandom_range(NUM_BLOCKS - 1);
    ics_blocks[1] = (ics_blocks[0] + 1 + $urandom_range(NUM_BLOCKS - 2)) % NUM_BLOCKS;
    foreach (ics_blocks[b]) begin
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        for (int c = 0; c < 16; c++) gain_write(gain_addr(layer, ics_blocks[b], c), UNITY_GAIN);
      end
    end
    cfg.e_low      = 16'd1000;
    cfg.e_high     = 16'd3000;
    cfg.ics_e_low  = 16'd400;
    cfg.ics_enable = 1'b0;
    histograms_clear();
  endtask

  // one ok event of energy E on a unity-gain crystal, with gaps that keep the
  // histogram update FIFOs from filling
  task automatic ics_send(input longint energy, input int gap = 2, input bit ok = 1'b1);
    send_sum(ics_blocks[$urandom_range(1)], $urandom_range(15), $urandom_range(1), ok, energy);
    repeat (gap) pause();
  endtask

  task automatic ics_edge_energies(output longint energies[$]);
    energies = '{
        0,
        longint'(cfg.ics_e_low) - 1,
        longint'(cfg.ics_e_low),
        longint'(cfg.ics_e_low) + 1,
        longint'(cfg.e_low) - 1,
        longint'(cfg.e_low),
        longint'(cfg.e_low) + 1,
        longint'(cfg.e_high) - 1,
        longint'(cfg.e_high),
        longint'(cfg.e_high) + 1,
        65535,
        65536 + 7
    };
    foreach (energies[i]) if (energies[i] < 0) energies[i] = 0;
  endtask

  task automatic counts_check(input string what);
    drain();
    if (rejects_counted != rejects) begin
      fail($sformatf("%s: ENERGY_REJECT counted %0d, expected %0d", what, rejects_counted,
                     rejects));
    end
    $display("%s: %0d full events, %0d partials, %0d rejects", what, full_events, partials,
             rejects);
  endtask

  task automatic counts_clear();
    full_events     = 0;
    partials        = 0;
    rejects         = 0;
    rejects_counted = 0;
  endtask

  // Every edge of the three limits with ICS_EN clear and set, with ICS_E_LOW
  // at 0, and with E_LOW above E_HIGH, where E_HIGH ends the partial band.
  task automatic test_ics_edges();
    longint energies[$];
    ics_setup();
    for (int round = 0; round < 4; round++) begin
      counts_clear();
      cfg.ics_enable = (round != 0);
      if (round == 2) cfg.ics_e_low = '0;
      if (round == 3) begin
        cfg.ics_e_low = 16'd400;
        cfg.e_low     = 16'd2000;
        cfg.e_high    = 16'd1500;
      end
      ics_edge_energies(energies);
      repeat (4) begin
        foreach (energies[i]) ics_send(energies[i], $urandom_range(0, 1));
        repeat (20) ics_send($urandom_range(0, 4000), 0, $urandom_range(4) != 0);
      end
      counts_check($sformatf("ICS_EN %0d, ICS_E_LOW %0d, E_LOW %0d, E_HIGH %0d", cfg.ics_enable,
                             cfg.ics_e_low, cfg.e_low, cfg.e_high));
      if (round == 0 && partials != 0) fail("partials with ICS_EN clear");
      if (round == 3 && full_events != 0) fail("full events with E_LOW above E_HIGH");
      if (round != 0 && partials < 4 * 4) fail($sformatf("only %0d partials", partials));
    end
  endtask

  // ICS_E_LOW at and above E_LOW leaves no band for partials
  task automatic test_ics_above();
    longint energies[$];
    int     offsets [3] = '{0, 1, 700};
    ics_setup();
    cfg.ics_enable = 1'b1;
    foreach (offsets[k]) begin
      counts_clear();
      cfg.ics_e_low = cfg.e_low + 16'(offsets[k]);
      ics_edge_energies(energies);
      foreach (energies[i]) ics_send(energies[i], 1);
      repeat (60) ics_send($urandom_range(0, 4000), 0);
      counts_check($sformatf("ICS_E_LOW %0d above E_LOW %0d", cfg.ics_e_low, cfg.e_low));
      if (partials != 0) fail($sformatf("%0d partials with ICS_E_LOW at or above E_LOW", partials));
    end
  endtask

  // The window-only flood histogram takes partials as outside the window, and
  // spectra count every ok event, partials included.
  task automatic test_ics_histograms();
    ics_setup();
    cfg.flood_block = BLOCK_W'(ics_blocks[0]);
    cfg.spec_shift  = 4'd5;
    for (int i = 0; i < SPEC_SELECTS; i++) begin
      cfg.spec_sel[i].crystal = LOCAL_XTAL_W'(ics_blocks[i%2] * 256 + (i / 2) % 16);
      cfg.spec_sel[i].layer   = 1'((i / 2) >= 16);
      cfg.spec_sel[i].enable  = 1'b1;
    end
    for (int round = 0; round < 3; round++) begin
      histograms_clear();
      counts_clear();
      selected               = 0;
      drops                  = 0;
      cfg.ics_enable         = (round != 2);
      cfg.flood_window_only  = (round != 1);
      repeat (1500) ics_send($urandom_range(200, 3500));
      counts_check($sformatf("FLOOD_WINDOW_ONLY %0d, ICS_EN %0d", cfg.flood_window_only,
                             cfg.ics_enable));
      if (drops != 0) fail($sformatf("%0d histogram updates dropped", drops));
      if (cfg.ics_enable && partials < 100) fail($sformatf("only %0d partials", partials));
      flood_check();
      spectra_check();
      $display("spectra: %0d events counted in a select", selected);
    end
  endtask

  // ICS_EN toggles between records at full rate, down to every clock
  task automatic test_ics_toggle();
    int hold;
    ics_setup();
    counts_clear();
    fork
      begin
        repeat (3000) ics_send($urandom_range(300, 1200), 0, $urandom_range(5) != 0);
        pause();
      end
      begin
        repeat (1200) begin
          hold = ($urandom_range(3) == 0) ? $urandom_range(2, 12) : 1;
          @(negedge clk);
          cfg.ics_enable = !cfg.ics_enable;
          repeat (hold - 1) @(negedge clk);
        end
      end
    join
    counts_check("ICS_EN toggled");
    if (partials < 300) fail($sformatf("only %0d partials", partials));
  endtask

  // ---------------------------------------------------------------------------
  // Walk sum passed on
  // ---------------------------------------------------------------------------
  // Every ok record carries the walk sum of the sum and fraction sum it was
  // sent with, whether the window keeps it, rejects it or saturates its
  // energy. Records that are not ok carry zero. The fraction sums 253 and 254
  // carry into S, and four lanes of 65535 with 1020 give the largest walk sum.
  task automatic test_sum();
    localparam longint LANES_TOP = NUM_CHANNELS * ((1 << LANE_E_W) - 1);
    longint edges[$];
    int     fractions[$];
    int     block;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      for (int c = 0; c < 16; c++) begin
        gain_write(gain_addr(layer, 0, c), gain_t'(1 << GAIN_FRAC_W));
        gain_write(gain_addr(layer, 1, c), gain_t'($urandom_range(4096, 65535)));
      end
    end
    cfg.e_low  = ENERGY_W'(1000);
    cfg.e_high = ENERGY_W'(30000);
    edges = '{0, 1, 2, 999, 1000, 30000, 30001, 65535, 65536, LANES_TOP - 1, LANES_TOP};
    fractions = '{0, 1, 253, 254, 255, 256, 4 * 255};
    for (int round = 0; round < 4; round++) begin
      foreach (edges[i]) begin
        foreach (fractions[f]) begin
          send_sum($urandom_range(1), $urandom_range(15), $urandom_range(1), 1'b1, edges[i],
                   fractions[f]);
          if ($urandom_range(1) == 0) pause();
        end
      end
    end
    for (int count = 0; count < 4000; count++) begin
      block = $urandom_range(1);
      send_sum(block, $urandom_range(15), $urandom_range(1), $urandom_range(7) != 0,
               longint'($urandom_range(int'(LANES_TOP))));
      if ($urandom_range(3) == 0) pause();
    end
    drain();
    $display("sum: %0d ok records with their walk sum, %0d of them rejected by the window",
             sums_checked, sums_rejected);
    $display("sum: %0d records not ok with zero", sums_zero);
    if (sums_checked < 3000) fail($sformatf("only %0d sums checked", sums_checked));
    if (sums_rejected < 100) fail($sformatf("only %0d rejected records with a sum", sums_rejected));
    if (sums_zero < 200) fail($sformatf("only %0d records that are not ok", sums_zero));
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n           = 1'b0;
    positions.valid = 1'b0;
    tbl.req         = 1'b0;
    cmd             = '0;
    expected.delete();
    clocks(4);
    rst_n = 1'b1;
    clocks(2);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    rst_n        = 1'b0;
    errors       = 0;
    records      = 0;
    checked      = 0;
    second_layer = 0;
    selected     = 0;
    drops        = 0;
    cycle        = 0;
    counts_clear();
    sums_checked  = 0;
    sums_rejected = 0;
    sums_zero     = 0;
    cfg          = '0;
    cfg.e_high   = '1;
    cmd          = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "gain";
    apply_reset();
    case (test_name)
      "gain":   test_gain();
      "lookup": test_lookup();
      "ics_edges": test_ics_edges();
      "ics_above": test_ics_above();
      "ics_histograms": test_ics_histograms();
      "ics_toggle": test_ics_toggle();
      "sum":    test_sum();
      "reset_table_write": test_reset_table_write();
      default:  $fatal(1, "unknown test %s", test_name);
    endcase
    drain();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
