// =============================================================================
// brg_pe_retire.sv : in-order record release and loss counts
// =============================================================================

module brg_pe_retire
  import brg_pkg::*;
  import brg_pe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cg_open,
    input logic test_cg_en,

    // records in queue order
    input  logic       retire_push,
    input  pe_retire_t retire_data,
    output logic       retire_room,

    // contexts of started triggers
    input  logic        start,
    input  pe_context_t start_context,
    input  logic        context_pop,
    output pe_context_t context_head,
    output logic        inflight_room,

    // corrected lanes from the core
    input logic       result_push,
    input pe_result_t result,

    // event stream
    output logic      event_valid,
    output pe_event_t event_data,
    output cnt_inc_t  inc_stale,
    output cnt_inc_t  inc_pileup,
    output cnt_inc_t  inc_events,
    output logic      busy
);

  localparam int RETIRE_COUNT_W = $clog2(RETIRE_DEPTH + 1);
  localparam int CONTEXT_W = $bits(pe_context_t);
  localparam int RETIRE_W = $bits(pe_retire_t);
  localparam int RESULT_W = $bits(pe_result_t);

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  // Open for a push or a pop of any FIFO and for the clock after a release,
  // which clears the event strobe and the increments.
  logic retire_clk;
  logic retire_enable;
  logic retire_pop;

  assign retire_enable = !rst_n || cg_open || retire_push || start || context_pop || result_push
                         || retire_pop || event_valid;

  brg_clock_gate u_retire_gate (
      .clk        (clk),
      .enable     (retire_enable),
      .test_enable(test_cg_en),
      .gclk       (retire_clk)
  );

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  logic                            retire_full;
  logic                            retire_empty;
  pe_retire_t                      retire_head;
  logic                            context_empty;
  logic                            result_empty;
  logic                            result_pop;
  pe_result_t                      result_head;

  // The context and result FIFOs are as deep as the in-flight limit, so
  // their full flags and the occupancy counts are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [RETIRE_COUNT_W-1:0] retire_count;
  logic                            context_full;
  logic       [    INFLIGHT_W-1:0] context_count;
  logic                            result_full;
  logic       [    INFLIGHT_W-1:0] result_count;
  /* verilator lint_on UNUSEDSIGNAL */

  brg_fifo #(
      .DEPTH(RETIRE_DEPTH),
      .WIDTH(RETIRE_W)
  ) u_retire_fifo (
      .clk      (retire_clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (retire_push),
      .push_data(retire_data),
      .full     (retire_full),
      .pop      (retire_pop),
      .pop_data (retire_head),
      .empty    (retire_empty),
      .count    (retire_count)
  );

  brg_fifo #(
      .DEPTH(INFLIGHT_MAX),
      .WIDTH(CONTEXT_W)
  ) u_context_fifo (
      .clk      (retire_clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (start),
      .push_data(start_context),
      .full     (context_full),
      .pop      (context_pop),
      .pop_data (context_head),
      .empty    (context_empty),
      .count    (context_count)
  );

  brg_fifo #(
      .DEPTH(INFLIGHT_MAX),
      .WIDTH(RESULT_W)
  ) u_result_fifo (
      .clk      (retire_clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (result_push),
      .push_data(result),
      .full     (result_full),
      .pop      (result_pop),
      .pop_data (result_head),
      .empty    (result_empty),
      .count    (result_count)
  );

  // ---------------------------------------------------------------------------
  // Triggers between start and release
  // ---------------------------------------------------------------------------
  // Each context and each result belongs to one such trigger, so bounding
  // them by the FIFO depth keeps both FIFOs from overflowing.
  logic [INFLIGHT_W-1:0] inflight;
  logic                  release_ok;
  logic                  release_other;

  assign release_other = !retire_empty && (retire_head.status != EV_OK);
  assign release_ok    = !retire_empty && (retire_head.status == EV_OK) && !result_empty;
  assign retire_pop    = release_other || release_ok;
  assign result_pop    = release_ok;
  assign retire_room   = !retire_full;
  assign inflight_room = (inflight != INFLIGHT_W'(INFLIGHT_MAX));

  always_ff @(posedge retire_clk) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + INFLIGHT_W'(start) - INFLIGHT_W'(release_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // Event output
  // ---------------------------------------------------------------------------
  logic stale_q;
  logic pileup_q;
  logic events_q;

  always_ff @(posedge retire_clk) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
      stale_q     <= 1'b0;
      pileup_q    <= 1'b0;
      events_q    <= 1'b0;
    end else begin
      event_valid <= retire_pop;
      stale_q     <= release_other && (retire_head.status == EV_STALE);
      pileup_q    <= release_other && (retire_head.status == EV_PILEUP);
      events_q    <= release_ok;
    end
  end

  assign inc_stale  = cnt_inc_t'(stale_q);
  assign inc_pileup = cnt_inc_t'(pileup_q);
  assign inc_events = cnt_inc_t'(events_q);

  always_ff @(posedge retire_clk) begin
    if (retire_pop) begin
      event_data.status   <= retire_head.status;
      event_data.block    <= retire_head.block;
      event_data.coarse   <= retire_head.coarse;
      event_data.lane     <= release_ok ? result_head.lane : '0;
      event_data.frac_sum <= release_ok ? result_head.frac_sum : '0;
    end
  end

  assign busy = !retire_empty || !context_empty || (inflight != '0);

endmodule
