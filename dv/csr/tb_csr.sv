// =============================================================================
// tb_csr.sv : register block testbench top
// =============================================================================

module tb_csr;
  import brg_pkg::*;
  import brg_csr_tb_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam int WATCHDOG_CLOCKS = 200_000;

  logic clk;

  brg_csr_tb_if bus (.clk(clk));
  brg_tbl_if tbl_ingest ();
  brg_tbl_if tbl_pulse ();
  brg_tbl_if tbl_anger ();
  brg_tbl_if tbl_energy ();
  brg_tbl_if tbl_tdc ();
  brg_tbl_if tbl_match ();

  brg_csr dut (
      .clk         (clk),
      .rst_n       (bus.rst_n),
      .test_cg_en  (bus.test_cg_en),
      .psel        (bus.psel),
      .penable     (bus.penable),
      .pwrite      (bus.pwrite),
      .paddr       (bus.paddr),
      .pwdata      (bus.pwdata),
      .pstrb       (bus.pstrb),
      .pprot       (bus.pprot),
      .prdata      (bus.prdata),
      .pready      (bus.pready),
      .pslverr     (bus.pslverr),
      .time_sync   (bus.time_sync),
      .cfg         (bus.cfg),
      .cmd         (bus.cmd),
      .now         (bus.now),
      .cg_open     (bus.cg_open),
      .unit_idle   (bus.unit_idle),
      .idle_terms  (bus.unit_idle),
      .import_stale(bus.import_stale),
      .cd_done     (bus.cd_done),
      .cnt_inc     (bus.cnt_inc),
      .snap_busy   (bus.snap_busy),
      .snap_start  (bus.snap_start),
      .snap_held   (bus.snap_held),
      .snap_index  (bus.snap_index),
      .snap_value  (bus.snap_value),
      .tbl_ingest  (tbl_ingest.host),
      .tbl_pulse   (tbl_pulse.host),
      .tbl_anger   (tbl_anger.host),
      .tbl_energy  (tbl_energy.host),
      .tbl_tdc     (tbl_tdc.host),
      .tbl_match   (tbl_match.host),
      .irq         (bus.irq)
  );

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d clocks", WATCHDOG_CLOCKS);
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    csr_env  env;
    csr_test test;

    env                       = new(bus);
    env.tbl_vif[OWNER_INGEST] = tbl_ingest;
    env.tbl_vif[OWNER_PULSE]  = tbl_pulse;
    env.tbl_vif[OWNER_ANGER]  = tbl_anger;
    env.tbl_vif[OWNER_ENERGY] = tbl_energy;
    env.tbl_vif[OWNER_TDC]    = tbl_tdc;
    env.tbl_vif[OWNER_MATCH]  = tbl_match;
    test                      = new(env);
    test.run();
    $finish;
  end

endmodule
