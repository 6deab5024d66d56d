// =============================================================================
// brg_top_port_checker.sv : protocol checks bound to the brg_top ports
// =============================================================================

module brg_top_port_checker
  import brg_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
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
      .tvalid(m_exp_tvalid),
      .tready(m_exp_tready),
      .tdata (m_exp_tdata)
  );

  brg_link_order_checker u_export_order (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_exp_tvalid),
      .tready(m_exp_tready),
      .tdata (m_exp_tdata)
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
