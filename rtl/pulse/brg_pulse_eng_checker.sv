// =============================================================================
// brg_pulse_eng_checker.sv : table port and coefficient checks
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
    input logic [     COEF_W-1:0] coef_rdata
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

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

  // An associative array takes no nonblocking write. Writes come only during a
  // table access, when no operand is checked.
  always @(posedge clk) begin
    if (tbl_req && tbl_we && (tbl_sel == TBL_COEF)) begin
      ref_coef[table_key] = tbl_wdata[COEF_W-1:0];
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
    .coef_rdata (coef_rdata)
);
