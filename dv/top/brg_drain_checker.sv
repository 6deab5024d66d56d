// =============================================================================
// brg_drain_checker.sv : no stream output after a drained STATUS.IDLE
// =============================================================================

module brg_drain_checker
  import brg_pkg::*;
  import brg_reg_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [      15:0] paddr,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [      31:0] prdata,
    input logic              pready,
    input logic              pslverr,
    input logic              m_exp_tvalid,
    input logic              m_exp_tready,
    input logic [LINK_W-1:0] m_exp_tdata,
    input logic              m_lm_tvalid,
    input logic              m_lm_tready,
    input logic [  LM_W-1:0] m_lm_tdata
);

  logic apb_done;
  logic ctrl_write;
  logic idle_read;
  logic export_beat;
  logic lm_beat;
  logic snapshot_word;
  logic drop_tag;
  logic drained;
  logic snapshot_since;

  assign apb_done      = psel && penable && pready;
  assign ctrl_write    = apb_done && pwrite && !pslverr && paddr == REG_CTRL && pstrb[0];
  assign idle_read     = apb_done && !pwrite && !pslverr && paddr == REG_STATUS &&
                         prdata[STATUS_IDLE];
  assign export_beat   = m_exp_tvalid && m_exp_tready;
  assign lm_beat       = m_lm_tvalid && m_lm_tready;
  assign snapshot_word = m_lm_tdata[63:62] == LM_SNAPSHOT;
  assign drop_tag      = m_lm_tdata[63:62] == LM_TAG && m_lm_tdata[61:58] == TAG_DROP;

  // Drained from a STATUS read with IDLE set until a CTRL write sets RUN. Snapshots
  // are taken at any time, so their words, and drop tags once one of them was written,
  // are not words of the stream.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained        <= 1'b0;
      snapshot_since <= 1'b0;
    end else if (ctrl_write && pwdata[CTRL_RUN]) begin
      drained        <= 1'b0;
      snapshot_since <= 1'b0;
    end else begin
      if (idle_read) drained <= 1'b1;
      if (drained && lm_beat && snapshot_word) snapshot_since <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  a_no_export_after_idle :
  assert property (disable iff (!rst_n) drained |-> !export_beat)
  else $error("%m: export beat 0x%032h after STATUS.IDLE read set with RUN clear",
             $sampled(m_exp_tdata));

  a_no_list_mode_after_idle :
  assert property (disable iff (!rst_n)
                   drained && lm_beat |-> snapshot_word || (drop_tag && snapshot_since))
  else $error("%m: list-mode word 0x%016h after STATUS.IDLE read set with RUN clear",
             $sampled(m_lm_tdata));

endmodule
