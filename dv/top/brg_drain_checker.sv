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

  // The last word of a snapshot latched after a command leaves no earlier than this
  // many clocks after the command's access phase.
  localparam int SNAPSHOT_SPAN = 2 * (NUM_CNT - 1);

  logic        apb_done;
  logic        ctrl_write;
  logic        command_write;
  logic        interval_write;
  logic        idle_read;
  logic        export_beat;
  logic        lm_beat;
  logic        snapshot_word;
  logic        snapshot_first;
  logic        snapshot_last;
  logic        drop_tag;
  logic        drained;
  logic        snapshot_since;
  logic        commanded;
  logic        started;
  logic        periodic;
  logic [31:0] interval;
  logic        owed;
  logic        owed_at_read;
  logic [63:0] clock;
  logic [63:0] owed_from;
  logic        periodic_allowed;

  assign apb_done       = psel && penable && pready;
  assign ctrl_write     = apb_done && pwrite && !pslverr && paddr == REG_CTRL && pstrb[0];
  assign command_write  = apb_done && pwrite && !pslverr && paddr == REG_CMD && pstrb[0] &&
                          pwdata[CMD_SNAPSHOT];
  assign interval_write = apb_done && pwrite && !pslverr && paddr == REG_SNAP_INTERVAL;
  assign idle_read      = apb_done && !pwrite && !pslverr && paddr == REG_STATUS &&
                          prdata[STATUS_IDLE];
  assign export_beat    = m_exp_tvalid && m_exp_tready;
  assign lm_beat        = m_lm_tvalid && m_lm_tready;
  assign snapshot_word  = m_lm_tdata[63:62] == LM_SNAPSHOT;
  assign snapshot_first = snapshot_word && m_lm_tdata[61:56] == '0;
  assign snapshot_last  = snapshot_word && m_lm_tdata[61:56] == 6'(NUM_CNT - 1);
  assign drop_tag       = m_lm_tdata[63:62] == LM_TAG && m_lm_tdata[61:58] == TAG_DROP;

  // Drained from a STATUS read with IDLE set until a CTRL write sets RUN. Drop tags
  // are left out once a snapshot word has been written since.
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

  // snapshot settings as written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      periodic <= 1'b0;
      interval <= '0;
    end else begin
      if (ctrl_write) periodic <= pwdata[CTRL_SNAP_PERIODIC];
      for (int b = 0; b < 4; b++) begin
        if (interval_write && pstrb[b]) interval[8*b+:8] <= pwdata[8*b+:8];
      end
    end
  end

  // SNAPSHOT commands and snapshot starts since the last read with IDLE set. A first
  // word in the clock of the read counts as a start after it, as the read does not
  // check words of its own clock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commanded <= 1'b0;
      started   <= 1'b0;
    end else if (idle_read) begin
      commanded <= 1'b0;
      started   <= lm_beat && snapshot_first;
    end else begin
      if (command_write) commanded <= 1'b1;
      if (lm_beat && snapshot_first) started <= 1'b1;
    end
  end

  // A command is owed a snapshot until the last word of one latched after it has left.
  // A drop tag late enough also ends the debt, because that word may have been dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clock        <= '0;
      owed         <= 1'b0;
      owed_from    <= '0;
      owed_at_read <= 1'b0;
    end else begin
      clock <= clock + 1;
      if (command_write) begin
        owed      <= 1'b1;
        owed_from <= clock;
      end else if (lm_beat && (snapshot_last || drop_tag) && clock >= owed_from + SNAPSHOT_SPAN) begin
        owed <= 1'b0;
      end
      if (idle_read) owed_at_read <= owed;
    end
  end

  // The deadlines of periodic snapshots are not seen on the ports, so one that starts
  // after the read counts as due after it, unless a command was owed at the read.
  assign periodic_allowed = periodic && interval != '0 && !owed_at_read &&
                            (started || snapshot_first);

  default clocking cb @(posedge clk);
  endclocking

  a_no_export_after_idle :
  assert property (disable iff (!rst_n) drained |-> !export_beat)
  else $error("%m: export beat 0x%032h after STATUS.IDLE read set with RUN clear",
             $sampled(m_exp_tdata));

  a_no_list_mode_after_idle :
  assert property (disable iff (!rst_n)
                   drained && lm_beat && !snapshot_word |-> drop_tag && snapshot_since)
  else $error("%m: list-mode word 0x%016h after STATUS.IDLE read set with RUN clear",
             $sampled(m_lm_tdata));

  a_no_snapshot_after_idle :
  assert property (disable iff (!rst_n)
                   drained && lm_beat && snapshot_word |-> commanded || periodic_allowed)
  else $error("%m: snapshot word 0x%016h after STATUS.IDLE read set, with no snapshot requested since",
             $sampled(m_lm_tdata));

endmodule
