// =============================================================================
// brg_csr.sv : APB4 registers, counters, tables and time base
// =============================================================================

module brg_csr
  import brg_pkg::*;
  import brg_reg_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             test_cg_en,
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic           [ APB_ADDR_W-1:0] paddr,
    input  logic           [ APB_DATA_W-1:0] pwdata,
    input  logic           [ APB_STRB_W-1:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes are accepted and not checked.
    input  logic           [ APB_PROT_W-1:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic           [ APB_DATA_W-1:0] prdata,
    output logic                             pready,
    output logic                             pslverr,
    input  logic                             time_sync,
    output cfg_t                             cfg,
    output cmd_t                             cmd,
    output coarse_t                          now,
    output logic           [  NUM_UNITS-1:0] cg_open,
    input  logic           [  NUM_UNITS-1:0] unit_idle,
    input  logic           [  NUM_UNITS-1:0] idle_terms,
    input  logic           [NUM_IMPORTS-1:0] import_stale,
    input  logic                             cd_done,
    input  cnt_inc_t       [    NUM_CNT-1:0] cnt_inc,
    input  logic                             snap_busy,
    output logic                             snap_start,
    output logic                             snap_held,
    input  logic           [  CNT_IDX_W-1:0] snap_index,
    output logic           [      CNT_W-1:0] snap_value,
           brg_tbl_if.host                   tbl_ingest,
           brg_tbl_if.host                   tbl_pulse,
           brg_tbl_if.host                   tbl_anger,
           brg_tbl_if.host                   tbl_energy,
           brg_tbl_if.host                   tbl_tdc,
           brg_tbl_if.host                   tbl_match,
    output logic                             irq
);

  localparam int NUM_CMD = CMD_CNT_CLEAR + 1;

  logic                                gated_clk;
  logic                                gate_enable;
  logic                                apb_busy;
  logic                                idle;
  logic    [APB_DATA_W-1:0]            read_data;
  logic                                addr_mapped;
  logic                                addr_read_only;
  logic                                addr_tbl_data;
  logic                                addr_idle_write;
  logic                                read_capture;
  logic                                write_en;
  logic                                tbl_in_range;
  logic                                tbl_stage;
  logic                                tbl_launch;
  logic                                tbl_ack;
  logic    [TBL_DATA_W-1:0]            tbl_rdata;
  logic                                tbl_advance;
  logic    [ TBL_SEL_W-1:0]            tbl_sel;
  logic    [TBL_ADDR_W-1:0]            tbl_addr;
  logic    [   NUM_CMD-1:0]            cmd_request;
  logic    [   NUM_IRQ-1:0]            irq_clear;
  logic    [   NUM_IRQ-1:0]            irq_mask;
  logic    [   NUM_IRQ-1:0]            irq_status;
  logic                                cg_enable;
  logic    [ NUM_UNITS-1:0]            cg_force;
  coarse_t                             time_preset;
  logic                                time_ignored;
  logic                                counter_clear;
  logic                                snap_wake;
  logic                                snap_pending;
  logic    [   NUM_CNT-1:0][CNT_W-1:0] counters;

  // ---------------------------------------------------------------------------
  // Clock gates
  // ---------------------------------------------------------------------------
  assign cg_open = {NUM_UNITS{!rst_n || !cg_enable}} | cg_force;

  // The time base, commands, interrupts, counters, counter shadow and
  // snapshot read port have gates of their own. The register file, table
  // window and snapshot deadline sit behind this gate.
  assign gate_enable = psel || apb_busy || snap_wake || cg_open[U_CSR];

  brg_clock_gate u_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(test_cg_en),
      .gclk       (gated_clk)
  );

  // ---------------------------------------------------------------------------
  // APB side
  // ---------------------------------------------------------------------------
  brg_csr_apb u_apb (
      .clk            (gated_clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pstrb          (pstrb),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .read_data      (read_data),
      .addr_mapped    (addr_mapped),
      .addr_read_only (addr_read_only),
      .addr_tbl_data  (addr_tbl_data),
      .addr_idle_write(addr_idle_write),
      .tbl_in_range   (tbl_in_range),
      .idle           (idle),
      .tbl_stage      (tbl_stage),
      .tbl_launch     (tbl_launch),
      .tbl_ack        (tbl_ack),
      .tbl_rdata      (tbl_rdata),
      .busy           (apb_busy),
      .read_capture   (read_capture),
      .write_en       (write_en),
      .tbl_advance    (tbl_advance)
  );

  brg_csr_regs u_regs (
      .clk            (gated_clk),
      .rst_n          (rst_n),
      .addr           (paddr),
      .read_capture   (read_capture),
      .write_en       (write_en),
      .write_data     (pwdata),
      .write_strb     (pstrb),
      .read_data      (read_data),
      .addr_mapped    (addr_mapped),
      .addr_read_only (addr_read_only),
      .addr_tbl_data  (addr_tbl_data),
      .addr_idle_write(addr_idle_write),
      .idle           (idle),
      .cd_done        (cd_done),
      .import_stale   (import_stale),
      .unit_idle      (unit_idle),
      .irq_status     (irq_status),
      .now            (now),
      .counters       (counters),
      .tbl_advance    (tbl_advance),
      .tbl_sel        (tbl_sel),
      .tbl_addr       (tbl_addr),
      .cmd_request    (cmd_request),
      .irq_clear      (irq_clear),
      .cfg            (cfg),
      .irq_mask       (irq_mask),
      .cg_enable      (cg_enable),
      .cg_force       (cg_force),
      .time_preset    (time_preset)
  );

  brg_csr_tables u_tables (
      .clk         (gated_clk),
      .rst_n       (rst_n),
      .tbl_sel     (tbl_sel),
      .tbl_addr    (tbl_addr),
      .tbl_in_range(tbl_in_range),
      .stage       (tbl_stage),
      .launch      (tbl_launch),
      .write       (pwrite),
      .write_data  (pwdata),
      .ack         (tbl_ack),
      .ack_data    (tbl_rdata),
      .tbl_ingest  (tbl_ingest),
      .tbl_pulse   (tbl_pulse),
      .tbl_anger   (tbl_anger),
      .tbl_energy  (tbl_energy),
      .tbl_tdc     (tbl_tdc),
      .tbl_match   (tbl_match)
  );

  // ---------------------------------------------------------------------------
  // Commands, time base, counters and snapshots
  // ---------------------------------------------------------------------------
  brg_csr_events u_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_open      (cg_open[U_CSR]),
      .test_cg_en   (test_cg_en),
      .run          (cfg.run),
      .idle_terms   (idle_terms),
      .snap_pending (snap_pending),
      .idle         (idle),
      .cmd_request  (cmd_request),
      .snapshot     (cmd.snapshot),
      .flood_clear  (cmd.flood_clear),
      .spec_clear   (cmd.spec_clear),
      .cd_build     (cmd.cd_build),
      .cd_clear     (cmd.cd_clear),
      .counter_clear(counter_clear),
      .time_ignored (time_ignored),
      .cd_done      (cd_done),
      .import_stale (import_stale),
      .cnt_inc      (cnt_inc),
      .irq_clear    (irq_clear),
      .irq_mask     (irq_mask),
      .irq_status   (irq_status),
      .irq          (irq)
  );

  brg_csr_timebase u_timebase (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_sync   (time_sync),
      .idle        (idle),
      .load_request(cmd_request[CMD_TIME_LOAD]),
      .preset      (time_preset),
      .now         (now),
      .time_load   (cmd.time_load),
      .load_ignored(time_ignored)
  );

  brg_csr_counters u_counters (
      .clk       (clk),
      .rst_n     (rst_n),
      .cg_open   (cg_open[U_CSR]),
      .test_cg_en(test_cg_en),
      .clear     (counter_clear),
      .cnt_inc   (cnt_inc),
      .counters  (counters)
  );

  brg_csr_snapshot u_snapshot (
      .clk         (clk),
      .gated_clk   (gated_clk),
      .rst_n       (rst_n),
      .cg_open     (cg_open[U_CSR]),
      .test_cg_en  (test_cg_en),
      .command     (cmd.snapshot),
      .time_load   (cmd.time_load),
      .periodic    (cfg.snap_periodic),
      .interval    (cfg.snap_interval),
      .now         (now),
      .counters    (counters[NUM_CNT_USED-1:0]),
      .snap_busy   (snap_busy),
      .snap_start  (snap_start),
      .snap_held   (snap_held),
      .snap_wake   (snap_wake),
      .snap_pending(snap_pending),
      .snap_index  (snap_index),
      .snap_value  (snap_value)
  );

endmodule
