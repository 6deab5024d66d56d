// =============================================================================
// brg_top_checker.sv : counter strobes and idle terms of brg_top
// =============================================================================

// A counter strobe held in a gated flop must be cleared by the next edge, so
// the unit's gate has to stay open while any strobe of the unit is non-zero.
// Otherwise brg_csr adds the stale amount on every clock while the gate is shut.
module brg_top_checker
  import brg_pkg::*;
(
  input logic                        clk,
  input logic                        rst_n,
  input logic                        ingest_enable,
  input logic                        anger_enable,
  input logic                        energy_enable,
  input logic                        tdc_enable,
  input logic                        match_enable,
  input logic                        sort_enable,
  input logic                        xchg_enable,
  input logic                        coinc_enable,
  input logic                        lm_enable,
  input logic                        live_enable,
  input cnt_inc_t [NUM_CNT-1:0]      cnt_inc,
  input logic     [NUM_UNITS-1:0]    unit_idle,
  input logic     [NUM_UNITS-1:0]    idle_terms
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  a_ingest_strobes: assert property (
    (|{cnt_inc[CNT_TRIGGERS], cnt_inc[CNT_TAIL_TRIGGERS], cnt_inc[CNT_STROBE_ERR]}) |-> ingest_enable
  );

  a_anger_strobes: assert property ((|cnt_inc[CNT_SUM_ZERO]) |-> anger_enable);

  a_energy_strobes: assert property (
    (|{cnt_inc[CNT_ENERGY_REJECT], cnt_inc[CNT_HIST_DROP]}) |-> energy_enable
  );

  a_tdc_strobes: assert property (
    (|{cnt_inc[CNT_TDC_HITS], cnt_inc[CNT_TDC_DISCARD]}) |-> tdc_enable
  );

  a_match_strobes: assert property (
    (|{cnt_inc[CNT_TDC_ORPHAN], cnt_inc[CNT_ADC_ORPHAN], cnt_inc[CNT_SINGLES]}) |-> match_enable
  );

  a_sort_strobes: assert property (
    (|{cnt_inc[CNT_SORT_LATE], cnt_inc[CNT_SORT_EARLY]}) |-> sort_enable
  );

  a_xchg_strobes: assert property (
    (|{cnt_inc[CNT_EXPORT_SINGLES], cnt_inc[CNT_EXPORT_DROP], cnt_inc[CNT_LOCAL_OVF],
       cnt_inc[CNT_IMPORT_SINGLES], cnt_inc[CNT_IMPORT_DISCARD], cnt_inc[CNT_IMPORT_ORDER],
       cnt_inc[CNT_IMPORT_STALE]}) |-> xchg_enable
  );

  a_coinc_strobes: assert property (
    (|cnt_inc[CNT_DELAY_DROP:CNT_P_PAIRS]) |-> coinc_enable
  );

  a_lm_strobes: assert property (
    (|{cnt_inc[CNT_SNAPSHOTS:CNT_LM_WORDS], cnt_inc[CNT_LM_PACKED_WORDS:CNT_LM_DROP_LIVE]})
        |-> lm_enable
  );

  a_live_strobes: assert property (
    (|{cnt_inc[CNT_LT_FRAMES], cnt_inc[CNT_LT_SATURATED], cnt_inc[CNT_LT_DROP]}) |-> live_enable
  );

  // STATUS.IDLE from its terms equals the AND of UNIT_IDLE in every clock
  a_idle_terms: assert property ((&idle_terms) == (&unit_idle));

endmodule

bind brg_top brg_top_checker u_top_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .ingest_enable (u_adc_ingest.u_clock_gate.enable),
  .anger_enable  (u_anger.u_clock_gate.enable),
  .energy_enable (u_energy.u_clock_gate.enable),
  .tdc_enable    (u_tdc.u_clock_gate.enable),
  .match_enable  (u_match.u_clock_gate.enable),
  .sort_enable   (u_sort.u_clock_gate.enable),
  .xchg_enable   (u_xchg.u_clock_gate.enable),
  .coinc_enable  (u_coinc.u_clock_gate.enable),
  .lm_enable     (u_lm.u_clock_gate.enable),
  .live_enable   (u_live.u_clock_gate.enable),
  .cnt_inc       (cnt_inc),
  .unit_idle     (unit_idle),
  .idle_terms    (idle_terms)
);
