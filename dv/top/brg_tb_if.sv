// =============================================================================
// brg_tb_if.sv : testbench view of the brg_top ports
// =============================================================================

interface brg_tb_if
  import brg_pkg::*;
(
    input logic clk
);

  logic                          rst_n;

  // ADC and TDC
  logic                          adc_strobe;
  logic [   NUM_LANES*ADC_W-1:0] adc_data;
  logic                          tdc_valid;
  logic [                  31:0] tdc_word;

  // gating, time sync and test
  logic                          gate_in;
  logic                          time_sync;
  logic                          test_cg_en;

  // APB4
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [                  15:0] paddr;
  logic [                  31:0] pwdata;
  logic [                   3:0] pstrb;
  logic [                   2:0] pprot;
  logic [                  31:0] prdata;
  logic                          pready;
  logic                          pslverr;

  // export
  logic                          m_exp_tvalid;
  logic                          m_exp_tready;
  logic [            LINK_W-1:0] m_exp_tdata;

  // imports
  logic [       NUM_IMPORTS-1:0] s_imp_tvalid;
  logic [       NUM_IMPORTS-1:0] s_imp_tready;
  logic [NUM_IMPORTS*LINK_W-1:0] s_imp_tdata;

  // list mode
  logic                          m_lm_tvalid;
  logic                          m_lm_tready;
  logic [              LM_W-1:0] m_lm_tdata;

  logic                          irq;

  // CTRL.RUN as the block holds it, from the writes seen on APB
  logic                          run;

  always @(posedge clk) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else if (psel && penable && pready && pwrite && !pslverr &&
                 paddr == brg_reg_pkg::REG_CTRL && pstrb[0]) begin
      run <= pwdata[brg_reg_pkg::CTRL_RUN];
    end
  end

  // clocks with the sorter's core gate enable high, driven from the testbench top
  logic           sort_gate_enable;
  longint         sort_gate_clocks = 0;

  always @(posedge clk) if (sort_gate_enable === 1'b1) sort_gate_clocks <= sort_gate_clocks + 1;

  // clocks with brg_live's core gate enable and its count RAM enabled
  logic           live_gate_enable;
  logic           live_ram_enable;
  longint         live_gate_clocks = 0;
  longint         live_ram_clocks = 0;

  always @(posedge clk) if (live_gate_enable === 1'b1) live_gate_clocks <= live_gate_clocks + 1;
  always @(posedge clk) if (live_ram_enable === 1'b1) live_ram_clocks <= live_ram_clocks + 1;

  // clocks with each enable of brg_pulse_eng high
  localparam int PE_ENABLES = 8;

  string pe_enable_names[PE_ENABLES] = '{
      "core gate", "queue gate", "write tracking gate", "retire gate", "store bank 0 macros",
      "store bank 1 macros", "COEF macro", "any enable"
  };

  logic   [PE_ENABLES-1:0] pe_enable;
  longint                  pe_enable_clocks[PE_ENABLES] = '{default: 0};

  always @(posedge clk) begin
    for (int index = 0; index < PE_ENABLES; index++) begin
      if (pe_enable[index] === 1'b1) pe_enable_clocks[index] <= pe_enable_clocks[index] + 1;
    end
  end

  // clock count and time base mirror
  logic    [63:0] cycle = '0;
  longint         now_offset = 0;
  coarse_t        now;

  always @(posedge clk) cycle <= cycle + 1;

  assign now = coarse_t'(longint'(cycle) + now_offset);

endinterface
