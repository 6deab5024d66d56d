// =============================================================================
// brg_pulse_eng.sv : banked sample store and pre-added FIR engine
// =============================================================================

module brg_pulse_eng
  import brg_pkg::*;
  import brg_pe_pkg::*;
  import brg_reg_pkg::DESC_TYPE_LSB;
  import brg_reg_pkg::DESC_LEN_LSB;
  import brg_reg_pkg::DESC_OFFSET_LSB;
  import brg_reg_pkg::DESC_NOUT_LSB;
  import brg_reg_pkg::DESC_SHIFT_LSB;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             cg_open,
    input  logic             test_cg_en,
    // The engine reads only its own fields of the shared configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           brg_ingest_if.dst ingest,
           brg_event_if.src  events,
           brg_tbl_if.unit   tbl,
    output cnt_inc_t         inc_queue_ovf,
    output cnt_inc_t         inc_stale,
    output cnt_inc_t         inc_pileup,
    output cnt_inc_t         inc_events,
    output cnt_inc_t         inc_busy,
    output logic             idle
);

  localparam int COEF_DEPTH = KERNEL_SLOTS * MAX_TAPS;
  localparam int COEF_ADDR_W = SLOT_W + TAP_W;
  localparam int COEF_PACK = 2;
  localparam int DESC_WORD_W = 1;

  // ---------------------------------------------------------------------------
  // Core clock gate
  // ---------------------------------------------------------------------------
  logic gclk;
  logic core_enable;
  logic start;
  logic agen_busy;
  logic fetch_busy;
  logic mac_busy;
  logic peak_busy;
  logic coef_busy;
  logic desc_ack;

  assign core_enable = !rst_n || cg_open || start || agen_busy || fetch_busy || mac_busy
                       || peak_busy || tbl.req || coef_busy || desc_ack;

  // PE_BUSY takes the enable one clock late from a flop, so that the counter
  // input is not a combinational path from the unit's request pins.
  logic busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (busy_q != core_enable) begin
      busy_q <= core_enable;
    end
  end

  assign inc_busy = cnt_inc_t'(busy_q);

  brg_clock_gate u_core_gate (
      .clk        (clk),
      .enable     (core_enable),
      .test_enable(test_cg_en),
      .gclk       (gclk)
  );

  // ---------------------------------------------------------------------------
  // Kernel descriptors
  // ---------------------------------------------------------------------------
  kernel_desc_t [KERNEL_SLOTS-1:0] desc;
  logic                            desc_write;
  logic         [      SLOT_W-1:0] desc_slot;
  logic         [ DESC_WORD_W-1:0] desc_word;

  assign desc_write = tbl.req && tbl.we && (tbl.sel == TBL_DESC);
  assign desc_slot  = tbl.addr[DESC_WORD_W+:SLOT_W];
  assign desc_word  = tbl.addr[DESC_WORD_W-1:0];

  // Descriptors are table contents, so reset leaves them as loaded
  always_ff @(posedge gclk) begin
    if (desc_write) begin
      if (desc_word == '0) begin
        desc[desc_slot].ktype  <= kernel_type_e'(tbl.wdata[DESC_TYPE_LSB+:KERNEL_TYPE_W]);
        desc[desc_slot].len_m1 <= tbl.wdata[DESC_LEN_LSB+:TAP_W];
        desc[desc_slot].offset <= tbl.wdata[DESC_OFFSET_LSB+:OFFSET_W];
        desc[desc_slot].nout   <= nout_e'(tbl.wdata[DESC_NOUT_LSB+:NOUT_W]);
        desc[desc_slot].shift  <= tbl.wdata[DESC_SHIFT_LSB+:SHIFT_W];
      end else begin
        desc[desc_slot].sumh <= tbl.wdata[SUMH_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient memory and table port
  // ---------------------------------------------------------------------------
  mac_op_t                       issue;
  logic                          coef_table;
  logic         [    COEF_W-1:0] coef_rdata;
  logic                          coef_ack;
  logic         [TBL_DATA_W-1:0] table_coef_rdata;
  logic         [TBL_DATA_W-1:0] table_desc_rdata;
  kernel_desc_t                  table_desc;

  assign coef_table = tbl.req && (tbl.sel == TBL_COEF);
  assign table_desc = desc[desc_slot];

  brg_tbl_ram #(
      .DEPTH (COEF_DEPTH),
      .WIDTH (COEF_W),
      .PACK  (COEF_PACK),
      .SIGNED(1'b1)
  ) u_coef_ram (
      .clk        (gclk),
      .rst_n      (rst_n),
      .data_en    (issue.valid),
      .data_we    (1'b0),
      .data_addr  ({issue.kernel, issue.tap}),
      .data_wdata ('0),
      .data_rdata (coef_rdata),
      .table_req  (coef_table),
      .table_we   (tbl.we),
      .table_addr (tbl.addr[COEF_ADDR_W-1:0]),
      .table_wdata(tbl.wdata[COEF_W-1:0]),
      .table_ack  (coef_ack),
      .table_rdata(table_coef_rdata),
      .table_busy (coef_busy)
  );

  // descriptors answer in the next clock
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      desc_ack <= 1'b0;
    end else begin
      desc_ack <= tbl.req && !coef_table;
    end
  end

  always_ff @(posedge gclk) begin
    if (tbl.req && !tbl.we && (tbl.sel == TBL_DESC)) begin
      if (desc_word == '0) begin
        table_desc_rdata <= TBL_DATA_W'({
          table_desc.shift,
          1'b0,
          table_desc.nout,
          table_desc.offset,
          table_desc.len_m1,
          table_desc.ktype
        });
      end else begin
        table_desc_rdata <= TBL_DATA_W'(table_desc.sumh);
      end
    end
  end

  assign tbl.ack   = coef_ack || desc_ack;
  assign tbl.rdata = coef_ack ? table_coef_rdata : table_desc_rdata;

  // ---------------------------------------------------------------------------
  // Sample store
  // ---------------------------------------------------------------------------
  logic [     BLOCK_W-1:0] read_block;
  logic                    even_read;
  logic [ BANK_ADDR_W-1:0] even_addr;
  logic                    odd_read;
  logic [ BANK_ADDR_W-1:0] odd_addr;
  logic [STORE_WORD_W-1:0] even_data;
  logic [STORE_WORD_W-1:0] odd_data;

  brg_pe_store u_store (
      .clk        (clk),
      .core_clk   (gclk),
      .store_we   (ingest.store_we),
      .store_index(ingest.store_index[STORE_IDX_W-1:0]),
      .store_word (ingest.store_word),
      .read_block (read_block),
      .even_read  (even_read),
      .even_addr  (even_addr),
      .odd_read   (odd_read),
      .odd_addr   (odd_addr),
      .even_data  (even_data),
      .odd_data   (odd_data)
  );

  // ---------------------------------------------------------------------------
  // Trigger queue and start check
  // ---------------------------------------------------------------------------
  logic        agen_free;
  logic        retire_room;
  logic        inflight_room;
  pe_start_t   start_info;
  pe_context_t start_context;
  logic        retire_push;
  pe_retire_t  retire_data;
  logic        queue_empty;

  brg_pe_queue u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_open      (cg_open),
      .test_cg_en   (test_cg_en),
      .reject_both  (cfg.reject_both),
      .pileup_len   (cfg.pileup_len),
      .block_kernel (cfg.block_kernel),
      .desc         (desc),
      .store_we     (ingest.store_we),
      .store_index  (ingest.store_index),
      .trig_valid   (ingest.trig_valid),
      .trig         (ingest.trig),
      .decided_index(ingest.decided_index),
      .agen_free    (agen_free),
      .retire_room  (retire_room),
      .inflight_room(inflight_room),
      .start        (start),
      .start_info   (start_info),
      .start_context(start_context),
      .retire_push  (retire_push),
      .retire_data  (retire_data),
      .inc_queue_ovf(inc_queue_ovf),
      .empty        (queue_empty)
  );

  // ---------------------------------------------------------------------------
  // Core: address generator, operands, MAC lanes, peak and correction
  // ---------------------------------------------------------------------------
  logic                                      step_valid;
  step_desc_t                                step;
  logic                                      out_valid;
  logic                                      out_final;
  logic signed [NUM_CHANNELS-1:0][ACC_W-1:0] acc;
  pe_context_t                               context_head;
  logic        [      SLOT_W-1:0]            context_kernel;
  logic                                      context_pop;
  logic                                      result_push;
  pe_result_t                                result;

  brg_pe_agen u_agen (
      .clk       (gclk),
      .rst_n     (rst_n),
      .start     (start),
      .start_info(start_info),
      .free      (agen_free),
      .busy      (agen_busy),
      .store_we  (ingest.store_we),
      .store_odd (ingest.store_index[0]),
      .read_block(read_block),
      .even_read (even_read),
      .even_addr (even_addr),
      .odd_read  (odd_read),
      .odd_addr  (odd_addr),
      .step_valid(step_valid),
      .step      (step)
  );

  brg_pe_fetch u_fetch (
      .clk       (gclk),
      .rst_n     (rst_n),
      .step_valid(step_valid),
      .step      (step),
      .even_data (even_data),
      .odd_data  (odd_data),
      .issue     (issue),
      .busy      (fetch_busy)
  );

  brg_pe_mac u_mac (
      .clk         (gclk),
      .rst_n       (rst_n),
      .issue_valid (issue.valid),
      .issue_a_word(issue.a_word),
      .issue_b_word(issue.b_word),
      .issue_negate(issue.negate),
      .issue_first (issue.first),
      .issue_last  (issue.last),
      .issue_final (issue.final_out),
      .coef        (coef_rdata),
      .out_valid   (out_valid),
      .out_final   (out_final),
      .acc         (acc),
      .busy        (mac_busy)
  );

  assign context_kernel = cfg.block_kernel[context_head.block];

  brg_pe_peak u_peak (
      .clk        (gclk),
      .rst_n      (rst_n),
      .out_valid  (out_valid),
      .out_final  (out_final),
      .acc        (acc),
      .baseline   (context_head.baseline),
      .sumh       (desc[context_kernel].sumh),
      .shift      (desc[context_kernel].shift),
      .context_pop(context_pop),
      .result_push(result_push),
      .result     (result),
      .busy       (peak_busy)
  );

  // ---------------------------------------------------------------------------
  // Release in queue order
  // ---------------------------------------------------------------------------
  logic retire_busy;

  brg_pe_retire u_retire (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_open      (cg_open),
      .test_cg_en   (test_cg_en),
      .retire_push  (retire_push),
      .retire_data  (retire_data),
      .retire_room  (retire_room),
      .start        (start),
      .start_context(start_context),
      .context_pop  (context_pop),
      .context_head (context_head),
      .inflight_room(inflight_room),
      .result_push  (result_push),
      .result       (result),
      .event_valid  (events.valid),
      .event_data   (events.data),
      .inc_stale    (inc_stale),
      .inc_pileup   (inc_pileup),
      .inc_events   (inc_events),
      .busy         (retire_busy)
  );

  assign idle = queue_empty && !retire_busy && !agen_busy && !fetch_busy && !mac_busy
                && !peak_busy && !coef_busy && !desc_ack;

endmodule
