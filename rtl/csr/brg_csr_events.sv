// =============================================================================
// brg_csr_events.sv : idle state, commands and interrupts
// =============================================================================

module brg_csr_events
  import brg_pkg::*;
  import brg_reg_pkg::*;
#(
    localparam int NUM_CMD = CMD_CNT_CLEAR + 1
) (
    input logic clk,
    input logic rst_n,
    input logic cg_open,
    input logic test_cg_en,

    // idle
    input  logic                 run,
    input  logic [NUM_UNITS-1:0] idle_terms,
    input  logic                 snap_pending,
    output logic                 idle,

    // commands
    input  logic [NUM_CMD-1:0] cmd_request,
    output logic               snapshot,
    output logic               flood_clear,
    output logic               spec_clear,
    output logic               cd_build,
    output logic               cd_clear,
    output logic               counter_clear,

    // interrupt sources
    input logic                       time_ignored,
    input logic                       cd_done,
    input logic     [NUM_IMPORTS-1:0] import_stale,
    input cnt_inc_t [    NUM_CNT-1:0] cnt_inc,

    // interrupt status
    input  logic [NUM_IRQ-1:0] irq_clear,
    input  logic [NUM_IRQ-1:0] irq_mask,
    output logic [NUM_IRQ-1:0] irq_status,
    output logic               irq
);

  // A unit may drop its idle output a clock or two after a clear or build
  // command. IDLE is held low for SETTLE_CLOCKS so that a table access cannot
  // meet the pass in that gap.
  localparam int SETTLE_CLOCKS = 3;
  localparam int SETTLE_W = $clog2(SETTLE_CLOCKS + 1);

  // every command but TIME_LOAD, which the time base takes
  localparam int HELD_CMD_W = NUM_CMD - 1;

  logic [   SETTLE_W-1:0] settle_count;
  logic                   pass_request;
  logic                   pass_accept;
  logic                   cmd_ignored;
  logic                   cd_done_q;
  logic [NUM_IMPORTS-1:0] import_stale_q;
  logic                   lm_drop;
  logic [    NUM_IRQ-1:0] irq_set;
  logic [    NUM_IRQ-1:0] irq_status_next;
  logic                   irq_next;
  logic [ HELD_CMD_W-1:0] command_q;
  logic [ HELD_CMD_W-1:0] command_next;
  logic                   events_change;
  logic                   events_clk;

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  assign idle = !run && (&idle_terms) && (settle_count == '0) && !snap_pending;

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  assign pass_request = cmd_request[CMD_FLOOD_CLEAR] || cmd_request[CMD_SPEC_CLEAR]
                     || cmd_request[CMD_CD_BUILD] || cmd_request[CMD_CD_CLEAR];
  assign pass_accept = pass_request && idle;
  assign cmd_ignored = pass_request && !idle;

  assign command_next = {
    cmd_request[CMD_SNAPSHOT],
    cmd_request[CMD_FLOOD_CLEAR] && idle,
    cmd_request[CMD_SPEC_CLEAR] && idle,
    cmd_request[CMD_CD_BUILD] && idle,
    cmd_request[CMD_CD_CLEAR] && idle,
    cmd_request[CMD_CNT_CLEAR]
  };

  always_ff @(posedge events_clk) begin
    if (!rst_n) begin
      command_q <= '0;
    end else begin
      command_q <= command_next;
    end
  end

  assign {snapshot, flood_clear, spec_clear, cd_build, cd_clear, counter_clear} = command_q;

  always_ff @(posedge events_clk) begin
    if (!rst_n) begin
      settle_count <= '0;
    end else if (pass_accept) begin
      settle_count <= SETTLE_W'(SETTLE_CLOCKS);
    end else begin
      settle_count <= settle_count - SETTLE_W'(settle_count != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt events
  // ---------------------------------------------------------------------------
  always_ff @(posedge events_clk) begin
    if (!rst_n) begin
      cd_done_q      <= 1'b0;
      import_stale_q <= '0;
    end else begin
      cd_done_q      <= cd_done;
      import_stale_q <= import_stale;
    end
  end

  assign lm_drop = (cnt_inc[CNT_LM_DROP_PROMPT] != '0) || (cnt_inc[CNT_LM_DROP_DELAYED] != '0)
                || (cnt_inc[CNT_LM_DROP_TAG] != '0) || (cnt_inc[CNT_LM_DROP_SNAPSHOT] != '0)
                || (cnt_inc[CNT_LM_DROP_LIVE] != '0);

  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_TIME_IGNORED] = time_ignored;
    irq_set[IRQ_CMD_IGNORED]  = cmd_ignored;
    irq_set[IRQ_CD_DONE]      = cd_done && !cd_done_q;
    irq_set[IRQ_IMPORT_STALE] = |(import_stale & ~import_stale_q);
    irq_set[IRQ_LM_DROP]      = lm_drop;
    irq_set[IRQ_QUEUE_OVF]    = (cnt_inc[CNT_QUEUE_OVF] != '0);
    irq_set[IRQ_SORT_LATE]    = (cnt_inc[CNT_SORT_LATE] != '0);
    irq_set[IRQ_IMPORT_ORDER] = (cnt_inc[CNT_IMPORT_ORDER] != '0);
    irq_set[IRQ_STROBE_ERR]   = (cnt_inc[CNT_STROBE_ERR] != '0);
  end

  // ---------------------------------------------------------------------------
  // Status and line
  // ---------------------------------------------------------------------------
  // A set and a clear of one bit in the same clock leave it set.
  assign irq_status_next = (irq_status & ~irq_clear) | irq_set;
  assign irq_next        = |(irq_status & irq_mask);

  always_ff @(posedge events_clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq        <= irq_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  // Every register of this block loads its next value, so the gate opens only
  // in a clock in which one of them changes.
  assign events_change = command_q != command_next || settle_count != '0 || pass_accept
      || cd_done_q != cd_done || import_stale_q != import_stale
      || irq_status != irq_status_next || irq != irq_next;

  brg_clock_gate u_gate (
      .clk        (clk),
      .enable     (events_change || !rst_n || cg_open),
      .test_enable(test_cg_en),
      .gclk       (events_clk)
  );

endmodule
