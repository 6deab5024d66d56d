// =============================================================================
// brg_port_trace.sv : clock-by-clock trace of the brg_top outputs
// =============================================================================

module brg_port_trace
  import brg_pkg::*;
#(
    parameter int INSTANCES = 1
) (
    input logic                                    clk,
    input logic [                   INSTANCES-1:0] rst_n,
    input logic [                   INSTANCES-1:0] psel,
    input logic [                   INSTANCES-1:0] penable,
    input logic [                   INSTANCES-1:0] pwrite,
    input logic [                INSTANCES*32-1:0] prdata,
    input logic [                   INSTANCES-1:0] pready,
    input logic [                   INSTANCES-1:0] pslverr,
    input logic [                   INSTANCES-1:0] m_exp_tvalid,
    input logic [            INSTANCES*LINK_W-1:0] m_exp_tdata,
    input logic [       INSTANCES*NUM_IMPORTS-1:0] s_imp_tready,
    input logic [                   INSTANCES-1:0] m_lm_tvalid,
    input logic [              INSTANCES*LM_W-1:0] m_lm_tdata,
    input logic [                   INSTANCES-1:0] irq
);

  timeunit 1ns; timeprecision 1ps;

  // Outputs are taken as they stood just before each rising edge, so that
  // drives at the edge itself, blocking or not, cannot race the trace.
  clocking trace_cb @(posedge clk);
    default input #1step;
    input rst_n, psel, penable, pwrite, prdata, pready, pslverr;
    input m_exp_tvalid, m_exp_tdata, s_imp_tready, m_lm_tvalid, m_lm_tdata, irq;
  endclocking

  // ---------------------------------------------------------------------------
  // Line formats
  // ---------------------------------------------------------------------------
  // One group per instance, in the order of the port table. The masked form
  // prints a dash for data that the protocols leave open: stream data while its
  // valid is low, pready outside the access phase, and prdata and pslverr outside
  // an access phase that pready ends.
  function automatic string group_raw(int k);
    return $sformatf("exp %b %h imp %b lm %b %h apb %b %b %h irq %b", trace_cb.m_exp_tvalid[k],
                     trace_cb.m_exp_tdata[k*LINK_W+:LINK_W],
                     trace_cb.s_imp_tready[k*NUM_IMPORTS+:NUM_IMPORTS], trace_cb.m_lm_tvalid[k],
                     trace_cb.m_lm_tdata[k*LM_W+:LM_W], trace_cb.pready[k], trace_cb.pslverr[k],
                     trace_cb.prdata[k*32+:32], trace_cb.irq[k]);
  endfunction

  function automatic string group_masked(int k);
    logic  access;
    logic  ended;
    string exp_data;
    string lm_data;
    string apb;
    access   = trace_cb.psel[k] && trace_cb.penable[k];
    ended    = access && trace_cb.pready[k];
    exp_data = trace_cb.m_exp_tvalid[k] === 1'b0 ? "-" :
        $sformatf("%h", trace_cb.m_exp_tdata[k*LINK_W+:LINK_W]);
    lm_data = trace_cb.m_lm_tvalid[k] === 1'b0 ? "-" :
        $sformatf("%h", trace_cb.m_lm_tdata[k*LM_W+:LM_W]);
    if (ended !== 1'b1) apb = access === 1'b1 ? $sformatf("%b - -", trace_cb.pready[k]) : "- - -";
    else if (trace_cb.pwrite[k] === 1'b1) apb = $sformatf("1 %b -", trace_cb.pslverr[k]);
    else apb = $sformatf("1 %b %h", trace_cb.pslverr[k], trace_cb.prdata[k*32+:32]);
    return $sformatf("exp %b %s imp %b lm %b %s apb %s irq %b", trace_cb.m_exp_tvalid[k], exp_data,
                     trace_cb.s_imp_tready[k*NUM_IMPORTS+:NUM_IMPORTS], trace_cb.m_lm_tvalid[k],
                     lm_data, apb, trace_cb.irq[k]);
  endfunction

  function automatic string line(bit masked);
    string text;
    text = "";
    for (int k = 0; k < INSTANCES; k++) begin
      if (k > 0) text = {text, " | "};
      text = {text, masked ? group_masked(k) : group_raw(k)};
    end
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Trace files
  // ---------------------------------------------------------------------------
  // +PORT_TRACE=file writes the outputs as they are, +PORT_TRACE_MASKED=file
  // with the open fields masked. Either file gets a line with the clock number
  // (rising edges since time 0) whenever its text changes, from the first clock
  // in which every instance is out of reset.
  int     raw_file;
  int     masked_file;
  string  raw_last;
  string  masked_last;
  bit     started;
  longint clock_count;

  initial begin
    string name;
    raw_file    = 0;
    masked_file = 0;
    started     = 0;
    clock_count = 0;
    if ($value$plusargs("PORT_TRACE=%s", name)) begin
      raw_file = $fopen(name, "w");
      if (raw_file == 0) $fatal(1, "port trace: cannot open %s", name);
      $display("port trace to %s", name);
    end
    if ($value$plusargs("PORT_TRACE_MASKED=%s", name)) begin
      masked_file = $fopen(name, "w");
      if (masked_file == 0) $fatal(1, "port trace: cannot open %s", name);
      $display("masked port trace to %s", name);
    end
  end

  always @(trace_cb) begin
    string text;
    if (!started && &trace_cb.rst_n === 1'b1) started = 1;
    if (started && raw_file != 0) begin
      text = line(0);
      if (text != raw_last) $fdisplay(raw_file, "%0d %s", clock_count, text);
      raw_last = text;
    end
    if (started && masked_file != 0) begin
      text = line(1);
      if (text != masked_last) $fdisplay(masked_file, "%0d %s", clock_count, text);
      masked_last = text;
    end
    clock_count++;
  end

  final begin
    if (raw_file != 0) $fclose(raw_file);
    if (masked_file != 0) $fclose(masked_file);
  end

endmodule
