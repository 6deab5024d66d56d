// =============================================================================
// brg_top_port_checker.sv : protocol checks bound to the brg_top ports
// =============================================================================

module brg_top_port_checker
  import brg_pkg::*;
  import brg_reg_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          time_sync,
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic [                  15:0] paddr,
    input logic [                  31:0] pwdata,
    input logic [                   3:0] pstrb,
    input logic [                  31:0] prdata,
    input logic                          pready,
    input logic                          pslverr,
    input logic                          m_exp_tvalid,
    input logic                          m_exp_tready,
    input logic [            LINK_W-1:0] m_exp_tdata,
    input logic [       NUM_IMPORTS-1:0] s_imp_tvalid,
    input logic [       NUM_IMPORTS-1:0] s_imp_tready,
    input logic [NUM_IMPORTS*LINK_W-1:0] s_imp_tdata,
    input logic                          m_lm_tvalid,
    input logic                          m_lm_tready,
    input logic [              LM_W-1:0] m_lm_tdata
);

  // ---------------------------------------------------------------------------
  // Reset behaviour
  // ---------------------------------------------------------------------------
  logic reset_clocked;

  // synchronous reset settles the outputs one edge after rst_n falls
  always_ff @(posedge clk) reset_clocked <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking

  a_quiet_in_reset :
  assert property (!rst_n && reset_clocked === 1'b1 |-> !pready && s_imp_tready == '0 && !m_exp_tvalid && !m_lm_tvalid)
  else $error("a port is active while rst_n is low");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic       apb_done;
  logic       lm_beat;
  logic       run_seen;
  logic [7:0] stale_seen;

  assign apb_done = psel && penable && pready;
  assign lm_beat  = m_lm_tvalid && m_lm_tready;

  // RUN and the stale imports as the bus has shown them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_seen   <= 1'b0;
      stale_seen <= '0;
    end else if (apb_done && pwrite && !pslverr && paddr == brg_reg_pkg::REG_CTRL) begin
      run_seen <= pwdata[brg_reg_pkg::CTRL_RUN];
    end else if (apb_done && !pwrite && paddr == brg_reg_pkg::REG_STATUS) begin
      stale_seen <= stale_seen | prdata[brg_reg_pkg::STATUS_IMPORT_STALE+:8];
    end
  end

  c_lm_prompt :
  cover property (lm_beat && m_lm_tdata[63:62] == LM_PROMPT);
  c_lm_delayed :
  cover property (lm_beat && m_lm_tdata[63:62] == LM_DELAYED);
  c_lm_time_tag :
  cover property (lm_beat && m_lm_tdata[63:62] == LM_TAG && m_lm_tdata[61:58] == TAG_TIME);
  c_lm_gate_tag :
  cover property (lm_beat && m_lm_tdata[63:62] == LM_TAG && m_lm_tdata[61:58] == TAG_GATE);
  c_lm_drop_tag :
  cover property (lm_beat && m_lm_tdata[63:62] == LM_TAG && m_lm_tdata[61:58] == TAG_DROP);
  c_lm_layer_time_tag :
  cover property (lm_beat && m_lm_tdata[63:62] == LM_TAG && m_lm_tdata[61:58] == TAG_TIME &&
                  m_lm_tdata[TAG_FORMAT_BIT]);
  c_lm_snapshot :
  cover property (lm_beat && m_lm_tdata[63:62] == LM_SNAPSHOT);
  c_lm_stall :
  cover property (m_lm_tvalid && !m_lm_tready);

  c_export_single :
  cover property (m_exp_tvalid && m_exp_tready && m_exp_tdata[LINK_TYPE_LSB+:2] == LINK_SINGLE);
  c_export_stall :
  cover property (m_exp_tvalid && !m_exp_tready);

  c_table_refused_running :
  cover property (apb_done && pslverr && run_seen && paddr == brg_reg_pkg::REG_TBL_DATA);
  c_time_load_ignored :
  cover property (apb_done && !pwrite && paddr == brg_reg_pkg::REG_IRQ_STATUS &&
                  prdata[brg_reg_pkg::IRQ_TIME_IGNORED]);
  c_import_stale :
  cover property (apb_done && !pwrite && paddr == brg_reg_pkg::REG_STATUS &&
                  prdata[brg_reg_pkg::STATUS_IMPORT_STALE+:8] != '0);
  c_import_rejoin :
  cover property (apb_done && !pwrite && paddr == brg_reg_pkg::REG_STATUS && run_seen &&
                  (stale_seen & ~prdata[brg_reg_pkg::STATUS_IMPORT_STALE+:8]) != '0);

  // ---------------------------------------------------------------------------
  // Protocols
  // ---------------------------------------------------------------------------
  brg_apb_checker u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  brg_axis_checker #(
      .WIDTH(LINK_W)
  ) u_export (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid   (m_exp_tvalid),
      .tready   (m_exp_tready),
      .tdata    (m_exp_tdata)
  );

  // time load requests from either source, accepted or not
  logic time_load;

  assign time_load = time_sync || (apb_done && pwrite && paddr == REG_CMD && pstrb[0] &&
                                   pwdata[CMD_TIME_LOAD]);

  brg_link_order_checker u_export_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .time_load(time_load),
      .tvalid   (m_exp_tvalid),
      .tready   (m_exp_tready),
      .tdata    (m_exp_tdata)
  );

  brg_drain_checker u_drain (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .m_exp_tvalid(m_exp_tvalid),
      .m_exp_tready(m_exp_tready),
      .m_exp_tdata (m_exp_tdata),
      .m_lm_tvalid (m_lm_tvalid),
      .m_lm_tready (m_lm_tready),
      .m_lm_tdata  (m_lm_tdata)
  );

  brg_axis_checker #(
      .WIDTH(LM_W)
  ) u_list_mode (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_lm_tvalid),
      .tready(m_lm_tready),
      .tdata (m_lm_tdata)
  );

  for (genvar i = 0; i < NUM_IMPORTS; i++) begin : g_import
    brg_axis_checker #(
        .WIDTH(LINK_W)
    ) u_import (
        .clk   (clk),
        .rst_n (rst_n),
        .tvalid(s_imp_tvalid[i]),
        .tready(s_imp_tready[i]),
        .tdata (s_imp_tdata[i*LINK_W+:LINK_W])
    );
  end

endmodule
