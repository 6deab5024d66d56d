// =============================================================================
// brg_tb_top.sv : top-level testbench of Baringo-CP
// =============================================================================

module brg_tb_top;

  timeunit 1ns; timeprecision 1ps;

  import brg_pkg::*;
  import brg_tb_tests_pkg::*;

  localparam longint DEFAULT_WATCHDOG = 4_000_000;
  localparam longint DEFAULT_VCD_US   = 100;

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

`ifndef BRG_NETLIST
  assign tb_if.sort_gate_enable = u_dut.u_sort.u_clock_gate.enable;
  assign tb_if.live_gate_enable = u_dut.u_live.u_clock_gate.enable;
  assign tb_if.live_ram_enable  = u_dut.u_live.u_counts.ram_en;
  assign tb_if.pe_enable[0] = u_dut.u_pulse_eng.core_enable;
  assign tb_if.pe_enable[1] = u_dut.u_pulse_eng.u_queue.queue_enable;
  assign tb_if.pe_enable[2] = u_dut.u_pulse_eng.u_queue.write_enable;
  assign tb_if.pe_enable[3] = u_dut.u_pulse_eng.u_retire.retire_enable;
  assign tb_if.pe_enable[4] = u_dut.u_pulse_eng.u_store.g_bank[0].u_bank.en;
  assign tb_if.pe_enable[5] = u_dut.u_pulse_eng.u_store.g_bank[1].u_bank.en;
  assign tb_if.pe_enable[6] = u_dut.u_pulse_eng.u_coef_ram.u_ram.en;
  assign tb_if.pe_enable[7] = |tb_if.pe_enable[6:0];
`endif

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

  brg_port_trace u_port_trace (
      .clk         (clk),
      .rst_n       (tb_if.rst_n),
      .psel        (tb_if.psel),
      .penable     (tb_if.penable),
      .pwrite      (tb_if.pwrite),
      .prdata      (tb_if.prdata),
      .pready      (tb_if.pready),
      .pslverr     (tb_if.pslverr),
      .m_exp_tvalid(tb_if.m_exp_tvalid),
      .m_exp_tdata (tb_if.m_exp_tdata),
      .s_imp_tready(tb_if.s_imp_tready),
      .m_lm_tvalid (tb_if.m_lm_tvalid),
      .m_lm_tdata  (tb_if.m_lm_tdata),
      .irq         (tb_if.irq)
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
  // The dump runs from time 0, so that reset, configuration and table loading
  // are in it, and holds only the scopes in which the unit ports are found.
  // This block comes after the test's, so that the test thread keeps its random
  // seed. The netlist run has no unit scopes, so it leaves the block out.
`ifndef BRG_NETLIST
  initial begin
    string  vcd_file;
    longint vcd_us;
    if ($value$plusargs("VCD=%s", vcd_file)) begin
      if (!$value$plusargs("VCD_US=%d", vcd_us)) vcd_us = DEFAULT_VCD_US;
      $dumpfile(vcd_file);
      $dumpvars(0, clk, tb_if.run, tb_if.m_lm_tvalid, tb_if.m_lm_tready);

      // unit instances
      $dumpvars(1, u_dut.u_adc_ingest, u_dut.u_pulse_eng, u_dut.u_anger, u_dut.u_energy,
                u_dut.u_tdc, u_dut.u_match, u_dut.u_sort, u_dut.u_xchg, u_dut.u_coinc, u_dut.u_lm,
                u_dut.u_csr, u_dut.u_live);

      // interfaces between the units
      $dumpvars(1, u_dut.ingest_link, u_dut.event_link, u_dut.anger_link, u_dut.energy_link,
                u_dut.hit_link, u_dut.single_link, u_dut.sorted_link, u_dut.merged_link,
                u_dut.coinc_link, u_dut.dead_link, u_dut.live_link, u_dut.tbl_ingest,
                u_dut.tbl_pulse, u_dut.tbl_anger, u_dut.tbl_energy, u_dut.tbl_tdc, u_dut.tbl_match);
      $display("activity dump of the unit ports to %s", vcd_file);

      @(posedge tb_if.run);
      $display("activity: RUN set in cycle %0d, dump ends %0d us later", tb_if.cycle, vcd_us);
      fork
        repeat (vcd_us * longint'(CLOCKS_PER_US)) @(posedge clk);
        @(negedge tb_if.run);
      join_any
      disable fork;
      $dumpoff;
      $dumpflush;
      $display("activity dump ended at cycle %0d, RUN %0d", tb_if.cycle, tb_if.run);
    end
  end
`endif

endmodule
