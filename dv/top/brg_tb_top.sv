// =============================================================================
// brg_tb_top.sv : top-level testbench of Baringo-CP
// =============================================================================

module brg_tb_top;

  timeunit 1ns; timeprecision 1ps;

  import brg_pkg::*;
  import brg_tb_tests_pkg::*;

  localparam longint DEFAULT_WATCHDOG = 4_000_000;
  localparam longint DEFAULT_VCD_US   = 20;

  logic clk = 1'b0;

  always #1.389 clk = !clk;

  brg_tb_if tb_if (.clk(clk));

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  brg_top u_dut (
      .clk         (clk),
      .rst_n       (tb_if.rst_n),
      .adc_strobe  (tb_if.adc_strobe),
      .adc_data    (tb_if.adc_data),
      .tdc_valid   (tb_if.tdc_valid),
      .tdc_word    (tb_if.tdc_word),
      .gate_in     (tb_if.gate_in),
      .time_sync   (tb_if.time_sync),
      .test_cg_en  (tb_if.test_cg_en),
      .psel        (tb_if.psel),
      .penable     (tb_if.penable),
      .pwrite      (tb_if.pwrite),
      .paddr       (tb_if.paddr),
      .pwdata      (tb_if.pwdata),
      .pstrb       (tb_if.pstrb),
      .pprot       (tb_if.pprot),
      .prdata      (tb_if.prdata),
      .pready      (tb_if.pready),
      .pslverr     (tb_if.pslverr),
      .m_exp_tvalid(tb_if.m_exp_tvalid),
      .m_exp_tready(tb_if.m_exp_tready),
      .m_exp_tdata (tb_if.m_exp_tdata),
      .s_imp_tvalid(tb_if.s_imp_tvalid),
      .s_imp_tready(tb_if.s_imp_tready),
      .s_imp_tdata (tb_if.s_imp_tdata),
      .m_lm_tvalid (tb_if.m_lm_tvalid),
      .m_lm_tready (tb_if.m_lm_tready),
      .m_lm_tdata  (tb_if.m_lm_tdata),
      .irq         (tb_if.irq)
  );

  // Port checks sit outside brg_top so that a random start state leaves them alone
  brg_top_port_checker u_top_port_checker (
      .clk         (clk),
      .rst_n       (tb_if.rst_n),
      .time_sync   (tb_if.time_sync),
      .psel        (tb_if.psel),
      .penable     (tb_if.penable),
      .pwrite      (tb_if.pwrite),
      .paddr       (tb_if.paddr),
      .pwdata      (tb_if.pwdata),
      .pstrb       (tb_if.pstrb),
      .prdata      (tb_if.prdata),
      .pready      (tb_if.pready),
      .pslverr     (tb_if.pslverr),
      .m_exp_tvalid(tb_if.m_exp_tvalid),
      .m_exp_tready(tb_if.m_exp_tready),
      .m_exp_tdata (tb_if.m_exp_tdata),
      .s_imp_tvalid(tb_if.s_imp_tvalid),
      .s_imp_tready(tb_if.s_imp_tready),
      .s_imp_tdata (tb_if.s_imp_tdata),
      .m_lm_tvalid (tb_if.m_lm_tvalid),
      .m_lm_tready (tb_if.m_lm_tready),
      .m_lm_tdata  (tb_if.m_lm_tdata)
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    longint limit;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = DEFAULT_WATCHDOG;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", limit);
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    string    name;
    brg_tests tests;
    tb_if.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    $display("test %s", name);
    tests = new(tb_if);
    tests.run(name);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Activity dump
  // ---------------------------------------------------------------------------
  // The dump starts at the edge that sets RUN, so the configuration writes and
  // table loading stay out of the switching activity. This block comes after the
  // test's, so that the test thread keeps its random seed.
  initial begin
    string  vcd_file;
    longint vcd_us;
    if ($value$plusargs("VCD=%s", vcd_file)) begin
      if (!$value$plusargs("VCD_US=%d", vcd_us)) vcd_us = DEFAULT_VCD_US;
      @(posedge tb_if.run);
      $display("activity dump of u_dut to %s for %0d us from cycle %0d", vcd_file, vcd_us,
               tb_if.cycle);
      $dumpfile(vcd_file);
      $dumpvars(0, u_dut);
      repeat (vcd_us * longint'(CLOCKS_PER_US)) @(posedge clk);
      $dumpoff;
      $dumpflush;
      $display("activity dump ended at cycle %0d", tb_if.cycle);
    end
  end

endmodule
