// =============================================================================
// tb_ingest.sv : ingest against its own forced-gate copy
// =============================================================================

module tb_ingest;
  import brg_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and the two units
  // ---------------------------------------------------------------------------
  localparam int NUM_UNITS = 2;
  localparam int GATED = 0;
  localparam int FORCED = 1;

  logic                       clk = 1'b0;
  logic                       rst_n;
  logic                       cg_force;
  logic                       test_cg_en;
  logic                       adc_strobe;
  logic [NUM_LANES*ADC_W-1:0] adc_data;
  logic                       tbl_req;
  logic [     TBL_ADDR_W-1:0] tbl_addr;
  cfg_t                       cfg;
  coarse_t                    now;

  logic     [NUM_UNITS-1:0] cg_open;
  logic     [NUM_UNITS-1:0] unit_test_cg_en;
  cnt_inc_t [NUM_UNITS-1:0] inc_triggers;
  cnt_inc_t [NUM_UNITS-1:0] inc_tail_triggers;
  cnt_inc_t [NUM_UNITS-1:0] inc_strobe_err;
  cnt_inc_t [NUM_UNITS-1:0] inc_pending_ovf;
  logic     [NUM_UNITS-1:0] idle;

  brg_ingest_if ingest[NUM_UNITS] ();
  brg_dead_if dead[NUM_UNITS] ();
  brg_tbl_if tbl[NUM_UNITS] ();

  always #5 clk = ~clk;

  // The gated copy opens its gates only in reset, as CG_ENABLE set does.
  assign cg_open[GATED]         = !rst_n;
  assign cg_open[FORCED]        = !rst_n || cg_force;
  assign unit_test_cg_en[GATED] = 1'b0;
  assign unit_test_cg_en[FORCED] = test_cg_en;

  for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_unit
    assign tbl[unit].req   = tbl_req;
    assign tbl[unit].we    = 1'b0;
    assign tbl[unit].sel   = TBL_SEL_W'(0);
    assign tbl[unit].addr  = tbl_addr;
    assign tbl[unit].wdata = '0;

    brg_adc_ingest dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .cg_open          (cg_open[unit]),
        .test_cg_en       (unit_test_cg_en[unit]),
        .cfg              (cfg),
        .now              (now),
        .adc_strobe       (adc_strobe),
        .adc_data         (adc_data),
        .ingest           (ingest[unit].src),
        .dead             (dead[unit].src),
        .tbl              (tbl[unit].unit),
        .inc_triggers     (inc_triggers[unit]),
        .inc_tail_triggers(inc_tail_triggers[unit]),
        .inc_strobe_err   (inc_strobe_err[unit]),
        .inc_pending_ovf  (inc_pending_ovf[unit]),
        .idle             (idle[unit])
    );
  end

  // ---------------------------------------------------------------------------
  // Port comparison
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                                    store_we;
    logic [SAMPLE_IDX_W-1:0]                 store_index;
    logic [NUM_BLOCKS-1:0][STORE_WORD_W-1:0] store_word;
    logic                                    trig_valid;
    trig_t                                   trig;
    logic [NUM_BLOCKS-1:0][SAMPLE_IDX_W-1:0] decided_index;
    logic                                    dead_valid;
    coarse_t                                 dead_coarse;
    logic [NUM_BLOCKS-1:0][DEAD_AMOUNT_W-1:0] dead_amount;
    logic                                    tbl_ack;
    logic [TBL_DATA_W-1:0]                   tbl_rdata;
    cnt_inc_t                                inc_triggers;
    cnt_inc_t                                inc_tail_triggers;
    cnt_inc_t                                inc_strobe_err;
    cnt_inc_t                                inc_pending_ovf;
    logic                                    idle;
  } ports_t;

  ports_t ports[NUM_UNITS];

  for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_ports
    // Data under a clear valid is left out, because registers without a
    // reset differ between the copies until their first load.
    assign ports[unit] = '{
        store_we: ingest[unit].store_we,
        store_index: ingest[unit].store_index,
        store_word: ingest[unit].store_we ? ingest[unit].store_word : '0,
        trig_valid: ingest[unit].trig_valid,
        trig: ingest[unit].trig_valid ? ingest[unit].trig : '0,
        decided_index: ingest[unit].decided_index,
        dead_valid: dead[unit].valid,
        dead_coarse: dead[unit].valid ? dead[unit].coarse : '0,
        dead_amount: dead[unit].amount,
        tbl_ack: tbl[unit].ack,
        tbl_rdata: tbl[unit].ack ? tbl[unit].rdata : '0,
        inc_triggers: inc_triggers[unit],
        inc_tail_triggers: inc_tail_triggers[unit],
        inc_strobe_err: inc_strobe_err[unit],
        inc_pending_ovf: inc_pending_ovf[unit],
        idle: idle[unit]
    };
  end

  int errors;
  int cycles;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && cycles > 0 && ports[GATED] !== ports[FORCED]) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR: clock %0d, ports differ: gated %h, forced %h", cycles, ports[GATED],
                 ports[FORCED]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events seen
  // ---------------------------------------------------------------------------
  typedef enum int {
    EV_STROBE,
    EV_STROBE_ERR,
    EV_RESET_IN_FLIGHT,
    EV_TRIGGER,
    EV_TAIL,
    EV_QUIET,
    EV_OPEN_NO_FIRE,
    EV_RISE_ARMED,
    EV_FREEZE,
    EV_LIFT,
    EV_DEAD,
    EV_TABLE_READ,
    NUM_EVENTS
  } event_t;

  int seen[NUM_EVENTS];

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (g_unit[GATED].dut.accept) seen[EV_STROBE]++;
      if (inc_strobe_err[GATED] != '0) seen[EV_STROBE_ERR]++;
      if (inc_triggers[GATED] != '0) seen[EV_TRIGGER]++;
      if (inc_tail_triggers[GATED] != '0) seen[EV_TAIL]++;
      if (dead[GATED].valid) seen[EV_DEAD]++;
      if (tbl[GATED].ack) seen[EV_TABLE_READ]++;
    end else if (|g_unit[GATED].dut.stage_valid[3:0]) begin
      seen[EV_RESET_IN_FLIGHT]++;
    end
  end

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block_events
    always @(posedge clk) begin
      if (rst_n === 1'b1 && g_unit[GATED].dut.stage_valid[3]) begin
        if (g_unit[GATED].dut.quiet[block]) seen[EV_QUIET]++;
        else if (!g_unit[GATED].dut.fire[block]) seen[EV_OPEN_NO_FIRE]++;
        if (g_unit[GATED].dut.g_block[block].u_block.armed &&
            g_unit[GATED].dut.g_block[block].u_block.step_armed &&
            g_unit[GATED].dut.g_block[block].u_block.rise_high &&
            !g_unit[GATED].dut.g_block[block].u_block.above_rearm) begin
          seen[EV_RISE_ARMED]++;
        end
        if (g_unit[GATED].dut.g_block[block].u_block.hold) seen[EV_FREEZE]++;
        if (g_unit[GATED].dut.g_block[block].u_block.lifted) seen[EV_LIFT]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int activity;
  int gate_mode;
  int base[NUM_LANES];
  int pulse[NUM_BLOCKS];
  int pulse_age[NUM_BLOCKS];

  function automatic logic [BLOCK_SUM_W-1:0] pick(int low, int high);
    return BLOCK_SUM_W'($signed(low + int'($urandom_range(0, high - low))));
  endfunction

  task automatic draw_config();
    cfg.run         = ($urandom % 8) != 0;
    cfg.reject_both = $urandom % 2;
    foreach (cfg.trig_thresh[block]) begin
      cfg.trig_thresh[block]  = pick(50, 1500);
      cfg.rearm_thresh[block] = ($urandom % 6 == 0) ? pick(-100, 0) : pick(0, 800);
    end
    cfg.baseline_hold = BASELINE_HOLD_W'($urandom_range(0, 20));
    cfg.pileup_step   = ($urandom % 4 == 0) ? pick(-50, 0) : pick(0, 300);
    cfg.freeze_max    = FREEZE_MAX_W'(($urandom % 3 == 0) ? $urandom_range(0, 10) :
                                                            $urandom_range(0, 200));
    cfg.pileup_len    = PILEUP_LEN_W'(($urandom % 5 == 0) ? $urandom : $urandom_range(0, 12));
  endtask

  task automatic draw_samples();
    foreach (pulse[block]) begin
      if (pulse[block] == 0 && activity != 0 && $urandom % activity == 0) begin
        pulse[block]     = $urandom_range(20, 1000);
        pulse_age[block] = 0;
      end
      if (pulse[block] != 0) begin
        pulse_age[block]++;
        if (pulse_age[block] > 3) pulse[block] = pulse[block] * 3 / 4;
        if (pulse[block] < 5) pulse[block] = 0;
        if (activity == 60 && $urandom % 30 == 0) pulse[block] += $urandom_range(50, 600);
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int value;
      if ($urandom % 2000 == 0) base[lane] += $urandom_range(0, 400) - 200;
      value = base[lane] + $urandom_range(0, 12) - 6 + pulse[lane/NUM_CHANNELS] / 2;
      if (activity == 60 && $urandom % 500 == 0) value = $urandom % 4096;
      if (value < 0) value = 0;
      if (value > 4095) value = 4095;
      adc_data[lane*ADC_W+:ADC_W] = ADC_W'(value);
    end
  endtask

  initial begin
    int clocks;
    int since;
    bit missing;

    if (!$value$plusargs("CLOCKS=%d", clocks)) clocks = 1_000_000;
    if (!$value$plusargs("GATES=%d", gate_mode)) gate_mode = 0;

    cfg        = '0;
    rst_n      = 1'b0;
    cg_force   = 1'b0;
    test_cg_en = 1'b0;
    adc_strobe = 1'b0;
    adc_data   = '0;
    tbl_req    = 1'b0;
    tbl_addr   = '0;
    now        = '0;
    activity   = 60;
    since      = 0;
    draw_config();
    foreach (base[lane]) base[lane] = 2048 + $urandom_range(0, 200) - 100;
    foreach (pulse[block]) pulse[block] = 0;

    repeat (4) @(posedge clk);

    // Gate modes of the forced copy: 0 CG_FORCE set, 1 test_cg_en set,
    // 2 both drawn anew every few hundred clocks, and now and then every clock.
    while (cycles < clocks) begin
      @(posedge clk);
      #1;
      cycles++;
      now = now + 1'b1;
      if ($urandom % 5000 == 0) now = {$urandom, $urandom};

      rst_n = (cycles < 4 || ($urandom % 3000) != 0);
      case (gate_mode)
        0: cg_force = 1'b1;
        1: test_cg_en = 1'b1;
        default: begin
          if ($urandom % 300 == 0 || ($urandom % 2 == 0 && cycles % 5000 < 500)) begin
            cg_force   = $urandom % 2;
            test_cg_en = $urandom % 3 == 0;
          end
        end
      endcase

      if ($urandom % 2000 == 0) draw_config();
      if ($urandom % 300 == 0) cfg.run = !cfg.run;
      if ($urandom % 3000 == 0) activity = ($urandom % 3 == 0) ? 60 : ($urandom % 2) ? 3000 : 0;

      tbl_req  = ($urandom % 50) == 0;
      tbl_addr = TBL_ADDR_W'($urandom % NUM_LANES);

      // mostly one strobe in four clocks, some wider and some too close
      since++;
      adc_strobe = 1'b0;
      if ((since >= STROBE_PERIOD && $urandom % 8 != 0) || $urandom % 40 == 0) begin
        adc_strobe = 1'b1;
        if (since >= STROBE_PERIOD) since = 0;
        draw_samples();
      end else if ($urandom % 2 == 0) begin
        adc_data = {NUM_LANES{12'($urandom)}};
      end
    end

    missing = 0;
    foreach (seen[kind]) begin
      event_t name;
      name = event_t'(kind);
      $display("%-20s %0d", name.name(), seen[kind]);
      if (seen[kind] == 0) begin
        $display("ERROR: no %s seen", name.name());
        missing = 1;
      end
    end
    if (errors == 0 && !missing) $display("TEST PASSED");
    else $display("TEST FAILED: %0d port differences", errors);
    $finish;
  end

endmodule
