// =============================================================================
// brg_pulse_eng_checker.sv : table port, coefficient and result checks
// =============================================================================

module brg_pulse_eng_checker
  import brg_pkg::*;
  import brg_pe_pkg::*;
#(
    parameter int COEF_ADDR_W = SLOT_W + TAP_W
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   core_enable,
    input logic                   tbl_req,
    input logic                   tbl_we,
    input logic [  TBL_SEL_W-1:0] tbl_sel,
    input logic [ TBL_ADDR_W-1:0] tbl_addr,
    input logic [ TBL_DATA_W-1:0] tbl_wdata,
    input logic                   tbl_ack,
    input logic [ TBL_DATA_W-1:0] tbl_rdata,
    input logic                   coef_ack,
    input logic                   coef_busy,
    input logic                   desc_ack,
    input logic                   issue_valid,
    input logic [COEF_ADDR_W-1:0] issue_addr,
    input logic [     COEF_W-1:0] coef_rdata,

    input logic                                      handover,
    input logic signed [NUM_CHANNELS-1:0][ACC_W-1:0] corr_acc,
    input baselines_t                                corr_baseline,
    input logic signed [      SUMH_W-1:0]            corr_sumh,
    input logic        [     SHIFT_W-1:0]            corr_shift,
    input logic                                      result_push,
    input pe_result_t                                result,
    input logic                                      lane_valid,
    input logic                                      lane_negative,
    input logic                                      lane_clamped,
    input logic        [ LANE_FRAC_W-1:0]            lane_frac,
    input logic        [     SHIFT_W-1:0]            lane_shift
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  // ---------------------------------------------------------------------------
  // Table port
  // ---------------------------------------------------------------------------
  a_table_answer :
  assert property (tbl_req |-> ##[1:TBL_MAX_LATENCY] tbl_ack)
  else $error("table request not acknowledged within %0d clocks", TBL_MAX_LATENCY);

  a_one_answer :
  assert property (!(coef_ack && desc_ack))
  else $error("coefficient and descriptor answers in one clock");

  a_table_gate_open :
  assert property (tbl_req || coef_busy || desc_ack |-> core_enable)
  else $error("core clock gate closed during a table access");

  a_table_quiet :
  assert property (coef_busy |-> !issue_valid)
  else $error("MAC operand issued during a coefficient table access");

  // ---------------------------------------------------------------------------
  // Reference coefficients
  // ---------------------------------------------------------------------------
  // Coefficients are tracked from their first table write, because they hold
  // unknown values after power-up and keep them through a reset.
  logic [COEF_W-1:0] ref_coef      [int];
  logic              write_pending;
  int                write_key;
  logic [COEF_W-1:0] write_coef;
  logic              read_expected;
  logic [COEF_W-1:0] read_entry;
  int                table_key;
  logic              issued;
  int                issued_key;

  function automatic logic coef_known(input int key);
    return ref_coef.exists(key);
  endfunction

  function automatic logic [COEF_W-1:0] coef_entry(input int key);
    return ref_coef.exists(key) ? ref_coef[key] : '0;
  endfunction

  assign table_key = int'(tbl_addr[COEF_ADDR_W-1:0]);

  // A write reaches the reference at its ack, when the word is written back.
  // A reset before the ack may or may not have written the word, so the entry
  // is dropped. An associative array takes no nonblocking write, and writes
  // come only during a table access, when no operand is checked.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (write_pending) ref_coef.delete(write_key);
      write_pending <= 1'b0;
    end else if (tbl_req && tbl_we && (tbl_sel == TBL_COEF)) begin
      write_pending <= 1'b1;
      write_key     <= table_key;
      write_coef    <= tbl_wdata[COEF_W-1:0];
    end else if (tbl_ack && write_pending) begin
      ref_coef[write_key] = write_coef;
      write_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_req) begin
      read_expected <= !tbl_we && (tbl_sel == TBL_COEF) && coef_known(table_key);
      read_entry    <= coef_entry(table_key);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= 1'b0;
    end else begin
      issued <= issue_valid;
    end
    if (issue_valid) begin
      issued_key <= int'(issue_addr);
    end
  end

  a_table_read :
  assert property (tbl_ack && read_expected |-> tbl_rdata == TBL_DATA_W'($signed(read_entry)))
  else $error("coefficient read returned 0x%0h, entry written was 0x%0h", tbl_rdata, read_entry);

  a_coef_operand :
  assert property (issued && coef_known(issued_key) |-> coef_rdata == coef_entry(issued_key))
  else $error("coefficient 0x%0h at address %0d", coef_rdata, issued_key);

  c_coef_odd_tap :
  cover property (issued && coef_known(issued_key) && issued_key[0]);

  // ---------------------------------------------------------------------------
  // Corrected lanes and their fraction sum
  // ---------------------------------------------------------------------------
  // The correction registers load at a handover and hold for at least five
  // clocks, and the result leaves a fixed number of clocks later.
  localparam int RESULT_LATENCY = 8;
  localparam longint BASELINE_ZERO = 64'd1 << (BASELINE_W - 1);
  localparam longint LANE_TOP = (64'd1 << LANE_E_W) - 1;
  localparam longint FRAC_MASK = (64'd1 << LANE_FRAC_W) - 1;

  logic       correcting;
  pe_result_t reference;

  function automatic pe_result_t corrected(
      input logic signed [NUM_CHANNELS-1:0][ACC_W-1:0] acc, input baselines_t baseline,
      input logic signed [SUMH_W-1:0] sumh, input logic [SHIFT_W-1:0] shift);
    pe_result_t value;
    longint     x;
    longint     whole;
    longint     frac;
    longint     frac_sum;
    int         scale;
    scale    = BASE_FRAC_W + int'(shift);
    frac_sum = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      x     = (longint'($signed(acc[c])) <<< BASE_FRAC_W)
          - (longint'(baseline[c]) - BASELINE_ZERO) * longint'(sumh);
      whole = x >>> scale;
      frac = ((x <<< LANE_FRAC_W) >>> scale) & FRAC_MASK;
      if (whole < 0) begin
        whole = 0;
        frac  = 0;
      end else if (whole > LANE_TOP) begin
        whole = LANE_TOP;
        frac  = 0;
      end
      value.lane[c] = LANE_E_W'(whole);
      frac_sum += frac;
    end
    value.frac_sum = FRAC_SUM_W'(frac_sum);
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      correcting <= 1'b0;
    end else begin
      correcting <= handover;
    end
  end

  assign reference = corrected(corr_acc, corr_baseline, corr_sumh, corr_shift);

  a_result_latency :
  assert property (result_push |-> $past(correcting, RESULT_LATENCY))
  else $error("corrected lanes not %0d clocks after their handover", RESULT_LATENCY);

  a_result_lanes :
  assert property (result_push |-> result.lane == $past(reference.lane, RESULT_LATENCY))
  else $error("corrected lanes differ from the baseline correction of the outputs");

  a_result_fraction :
  assert property (result_push |-> result.frac_sum == $past(reference.frac_sum, RESULT_LATENCY))
  else $error("fraction sum differs from the baseline correction of the outputs");

  c_fraction_clamped_low :
  cover property (lane_valid && lane_clamped && lane_negative && (lane_frac != '0));

  c_fraction_clamped_high :
  cover property (lane_valid && lane_clamped && !lane_negative && (lane_frac != '0));

  c_fraction_exact :
  cover property (lane_valid && !lane_clamped && (lane_shift < SHIFT_W'(LANE_FRAC_W - BASE_FRAC_W))
      && (lane_frac != '0));

endmodule

bind brg_pulse_eng brg_pulse_eng_checker #(
    .COEF_ADDR_W(COEF_ADDR_W)
) u_pulse_eng_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .core_enable(core_enable),
    .tbl_req    (tbl.req),
    .tbl_we     (tbl.we),
    .tbl_sel    (tbl.sel),
    .tbl_addr   (tbl.addr),
    .tbl_wdata  (tbl.wdata),
    .tbl_ack    (tbl.ack),
    .tbl_rdata  (tbl.rdata),
    .coef_ack   (coef_ack),
    .coef_busy  (coef_busy),
    .desc_ack   (desc_ack),
    .issue_valid(issue.valid),
    .issue_addr ({issue.kernel, issue.tap}),
    .coef_rdata (coef_rdata),

    .handover     (u_peak.handover),
    .corr_acc     (u_peak.corr_acc),
    .corr_baseline(u_peak.corr_baseline),
    .corr_sumh    (u_peak.corr_sumh),
    .corr_shift   (u_peak.corr_shift),
    .result_push  (result_push),
    .result       (result),
    .lane_valid   (u_peak.x4_valid),
    .lane_negative(u_peak.x4_diff[brg_pe_pkg::DIFF_W-1]),
    .lane_clamped (u_peak.clamped),
    .lane_frac    (u_peak.lane_frac),
    .lane_shift   (u_peak.x4_shift)
);
