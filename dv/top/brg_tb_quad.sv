// =============================================================================
// brg_tb_quad.sv : testbench of four instances on one chip
// =============================================================================

module brg_tb_quad;

  timeunit 1ns; timeprecision 1ps;

  import brg_pkg::*;
  import brg_tb_pkg::*;
  import brg_tb_quad_pkg::*;

  localparam longint DEFAULT_WATCHDOG = 4_000_000;

  logic clk = 1'b0;

  always #1.389 clk = !clk;

  brg_tb_if tb_if[CHIP_SECTORS] (.clk(clk));

  // ---------------------------------------------------------------------------
  // Sectors 0, 4, 8 and 12
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < CHIP_SECTORS; k++) begin : g_sector
    brg_top u_dut (
        .clk         (clk),
        .rst_n       (tb_if[k].rst_n),
        .adc_strobe  (tb_if[k].adc_strobe),
        .adc_data    (tb_if[k].adc_data),
        .tdc_valid   (tb_if[k].tdc_valid),
        .tdc_word    (tb_if[k].tdc_word),
        .gate_in     (tb_if[k].gate_in),
        .time_sync   (tb_if[k].time_sync),
        .test_cg_en  (tb_if[k].test_cg_en),
        .psel        (tb_if[k].psel),
        .penable     (tb_if[k].penable),
        .pwrite      (tb_if[k].pwrite),
        .paddr       (tb_if[k].paddr),
        .pwdata      (tb_if[k].pwdata),
        .pstrb       (tb_if[k].pstrb),
        .pprot       (tb_if[k].pprot),
        .prdata      (tb_if[k].prdata),
        .pready      (tb_if[k].pready),
        .pslverr     (tb_if[k].pslverr),
        .m_exp_tvalid(tb_if[k].m_exp_tvalid),
        .m_exp_tready(tb_if[k].m_exp_tready),
        .m_exp_tdata (tb_if[k].m_exp_tdata),
        .s_imp_tvalid(tb_if[k].s_imp_tvalid),
        .s_imp_tready(tb_if[k].s_imp_tready),
        .s_imp_tdata (tb_if[k].s_imp_tdata),
        .m_lm_tvalid (tb_if[k].m_lm_tvalid),
        .m_lm_tready (tb_if[k].m_lm_tready),
        .m_lm_tdata  (tb_if[k].m_lm_tdata),
        .irq         (tb_if[k].irq)
    );

    assign tb_if[k].sort_gate_enable = u_dut.u_sort.u_clock_gate.enable;
    assign tb_if[k].live_gate_enable = u_dut.u_live.u_clock_gate.enable;
    assign tb_if[k].live_ram_enable  = u_dut.u_live.u_counts.ram_en;
    assign tb_if[k].pe_enable[0] = u_dut.u_pulse_eng.core_enable;
    assign tb_if[k].pe_enable[1] = u_dut.u_pulse_eng.u_queue.queue_enable;
    assign tb_if[k].pe_enable[2] = u_dut.u_pulse_eng.u_queue.write_enable;
    assign tb_if[k].pe_enable[3] = u_dut.u_pulse_eng.u_retire.retire_enable;
    assign tb_if[k].pe_enable[4] = u_dut.u_pulse_eng.u_store.g_bank[0].u_bank.en;
    assign tb_if[k].pe_enable[5] = u_dut.u_pulse_eng.u_store.g_bank[1].u_bank.en;
    assign tb_if[k].pe_enable[6] = u_dut.u_pulse_eng.u_coef_ram.u_ram.en;
    assign tb_if[k].pe_enable[7] = |tb_if[k].pe_enable[6:0];
  end

  // ---------------------------------------------------------------------------
  // Port trace of the four sectors
  // ---------------------------------------------------------------------------
  logic [            CHIP_SECTORS-1:0] trace_rst_n;
  logic [            CHIP_SECTORS-1:0] trace_psel;
  logic [            CHIP_SECTORS-1:0] trace_penable;
  logic [            CHIP_SECTORS-1:0] trace_pwrite;
  logic [         CHIP_SECTORS*32-1:0] trace_prdata;
  logic [            CHIP_SECTORS-1:0] trace_pready;
  logic [            CHIP_SECTORS-1:0] trace_pslverr;
  logic [            CHIP_SECTORS-1:0] trace_exp_tvalid;
  logic [     CHIP_SECTORS*LINK_W-1:0] trace_exp_tdata;
  logic [CHIP_SECTORS*NUM_IMPORTS-1:0] trace_imp_tready;
  logic [            CHIP_SECTORS-1:0] trace_lm_tvalid;
  logic [       CHIP_SECTORS*LM_W-1:0] trace_lm_tdata;
  logic [            CHIP_SECTORS-1:0] trace_irq;

  for (genvar k = 0; k < CHIP_SECTORS; k++) begin : g_trace
    assign trace_rst_n[k]                               = tb_if[k].rst_n;
    assign trace_psel[k]                                = tb_if[k].psel;
    assign trace_penable[k]                             = tb_if[k].penable;
    assign trace_pwrite[k]                              = tb_if[k].pwrite;
    assign trace_prdata[k*32+:32]                       = tb_if[k].prdata;
    assign trace_pready[k]                              = tb_if[k].pready;
    assign trace_pslverr[k]                             = tb_if[k].pslverr;
    assign trace_exp_tvalid[k]                          = tb_if[k].m_exp_tvalid;
    assign trace_exp_tdata[k*LINK_W+:LINK_W]            = tb_if[k].m_exp_tdata;
    assign trace_imp_tready[k*NUM_IMPORTS+:NUM_IMPORTS] = tb_if[k].s_imp_tready;
    assign trace_lm_tvalid[k]                           = tb_if[k].m_lm_tvalid;
    assign trace_lm_tdata[k*LM_W+:LM_W]                 = tb_if[k].m_lm_tdata;
    assign trace_irq[k]                                 = tb_if[k].irq;
  end

  brg_port_trace #(
      .INSTANCES(CHIP_SECTORS)
  ) u_port_trace (
      .clk         (clk),
      .rst_n       (trace_rst_n),
      .psel        (trace_psel),
      .penable     (trace_penable),
      .pwrite      (trace_pwrite),
      .prdata      (trace_prdata),
      .pready      (trace_pready),
      .pslverr     (trace_pslverr),
      .m_exp_tvalid(trace_exp_tvalid),
      .m_exp_tdata (trace_exp_tdata),
      .s_imp_tready(trace_imp_tready),
      .m_lm_tvalid (trace_lm_tvalid),
      .m_lm_tdata  (trace_lm_tdata),
      .irq         (trace_irq)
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
    vif_t    vifs[CHIP_SECTORS];
    brg_quad quad;
    vifs[0] = tb_if[0];
    vifs[1] = tb_if[1];
    vifs[2] = tb_if[2];
    vifs[3] = tb_if[3];
    foreach (vifs[k]) vifs[k].rst_n = 1'b0;
    quad = new(vifs);
    quad.run_test();
    $finish;
  end

endmodule
