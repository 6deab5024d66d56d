// =============================================================================
// brg_top.sv : Baringo-CP sector coincidence processor
// =============================================================================

module brg_top
  import brg_pkg::*;
  import brg_reg_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  // ADC lanes, lane = 4 x block + channel
  input  logic                          adc_strobe,
  input  logic [NUM_LANES*ADC_W-1:0]    adc_data,

  // TDC hits
  input  logic                          tdc_valid,
  input  logic [TDC_WORD_W-1:0]         tdc_word,

  // gating, time sync and test
  input  logic                          gate_in,
  input  logic                          time_sync,
  input  logic                          test_cg_en,

  // APB4
  input  logic                          psel,
  input  logic                          penable,
  input  logic                          pwrite,
  input  logic [APB_ADDR_W-1:0]         paddr,
  input  logic [APB_DATA_W-1:0]         pwdata,
  input  logic [APB_STRB_W-1:0]         pstrb,
  input  logic [APB_PROT_W-1:0]         pprot,
  output logic [APB_DATA_W-1:0]         prdata,
  output logic                          pready,
  output logic                          pslverr,

  // singles export
  output logic                          m_exp_tvalid,
  input  logic                          m_exp_tready,
  output logic [LINK_W-1:0]             m_exp_tdata,

  // singles imports
  input  logic [NUM_IMPORTS-1:0]        s_imp_tvalid,
  output logic [NUM_IMPORTS-1:0]        s_imp_tready,
  input  logic [NUM_IMPORTS*LINK_W-1:0] s_imp_tdata,

  // list mode
  output logic                          m_lm_tvalid,
  input  logic                          m_lm_tready,
  output logic [LM_W-1:0]               m_lm_tdata,

  output logic                          irq
);

  // ---------------------------------------------------------------------------
  // Shared control
  // ---------------------------------------------------------------------------
  cfg_t                                cfg;
  cmd_t                                cmd;
  coarse_t                             now;
  logic [NUM_UNITS-1:0]                cg_open;
  logic [NUM_UNITS-1:0]                unit_idle;
  logic [NUM_UNITS-1:0]                idle_terms;
  logic                                coinc_held_idle;
  cnt_inc_t [NUM_CNT-1:0]              cnt_inc;
  logic [NUM_IMPORTS-1:0]              import_stale;
  logic                                cd_done;
  logic                                snap_start;
  logic                                snap_held;
  logic                                snap_busy;
  logic [CNT_IDX_W-1:0]                snap_index;
  logic [CNT_W-1:0]                    snap_value;

  // ---------------------------------------------------------------------------
  // Unit links
  // ---------------------------------------------------------------------------
  brg_ingest_if  ingest_link ();
  brg_event_if   event_link ();
  brg_anger_if   anger_link ();
  brg_energy_if  energy_link ();
  brg_hit_if     hit_link ();
  brg_single_if  single_link ();
  brg_beat_if    sorted_link ();
  brg_merge_if   merged_link ();
  brg_coinc_if   coinc_link ();
  brg_dead_if    dead_link ();
  brg_live_if    live_link ();

  brg_tbl_if     tbl_ingest ();
  brg_tbl_if     tbl_pulse ();
  brg_tbl_if     tbl_anger ();
  brg_tbl_if     tbl_energy ();
  brg_tbl_if     tbl_tdc ();
  brg_tbl_if     tbl_match ();

  // ---------------------------------------------------------------------------
  // Counter strobes
  // ---------------------------------------------------------------------------
  cnt_inc_t inc_triggers;
  cnt_inc_t inc_tail_triggers;
  cnt_inc_t inc_strobe_err;
  cnt_inc_t inc_pending_ovf;
  cnt_inc_t inc_queue_ovf;
  cnt_inc_t inc_stale;
  cnt_inc_t inc_pileup;
  cnt_inc_t inc_pe_events;
  cnt_inc_t inc_pe_busy;
  cnt_inc_t inc_sum_zero;
  cnt_inc_t inc_energy_reject;
  cnt_inc_t inc_hist_drop;
  cnt_inc_t inc_tdc_hits;
  cnt_inc_t inc_tdc_discard;
  cnt_inc_t inc_tdc_orphan;
  cnt_inc_t inc_adc_orphan;
  cnt_inc_t inc_singles;
  cnt_inc_t inc_sort_late;
  cnt_inc_t inc_sort_early;
  cnt_inc_t inc_ics_recovered;
  cnt_inc_t inc_ics_unpaired;
  cnt_inc_t inc_export_singles;
  cnt_inc_t inc_export_drop;
  cnt_inc_t inc_local_ovf;
  cnt_inc_t inc_import_singles;
  cnt_inc_t inc_import_discard;
  cnt_inc_t inc_import_order;
  cnt_inc_t inc_import_stale;
  cnt_inc_t [COINC_NUM_CNT-1:0] inc_prompt;
  cnt_inc_t [COINC_NUM_CNT-1:0] inc_delayed;
  cnt_inc_t inc_delay_drop;
  cnt_inc_t inc_delay_flush;
  cnt_inc_t inc_lm_words;
  cnt_inc_t inc_lm_drop_prompt;
  cnt_inc_t inc_lm_drop_delayed;
  cnt_inc_t inc_lm_drop_tag;
  cnt_inc_t inc_lm_drop_snapshot;
  cnt_inc_t inc_time_tags;
  cnt_inc_t inc_gate_tags;
  cnt_inc_t inc_snapshots;
  cnt_inc_t inc_lm_drop_live;
  cnt_inc_t inc_lm_records;
  cnt_inc_t inc_lm_packed_words;
  cnt_inc_t inc_lt_frames;
  cnt_inc_t inc_lt_saturated;
  cnt_inc_t inc_lt_drop;
  logic     stream_idle;

  assign unit_idle[U_CSR] = 1'b1;

  // STATUS.IDLE terms
  // A beat at the input of brg_coinc is still held in the merge register of
  // brg_xchg, whose idle flag covers it. STATUS.IDLE therefore takes only the
  // held state of brg_coinc, so the merge register reaches the table window
  // without a pass through brg_coinc. UNIT_IDLE[8] keeps the beat.
  always_comb begin
    idle_terms          = unit_idle;
    idle_terms[U_COINC] = coinc_held_idle;
  end

  always_comb begin
    cnt_inc                        = '0;
    cnt_inc[CNT_TRIGGERS]          = inc_triggers;
    cnt_inc[CNT_TAIL_TRIGGERS]     = inc_tail_triggers;
    cnt_inc[CNT_STROBE_ERR]        = inc_strobe_err;
    cnt_inc[CNT_QUEUE_OVF]         = inc_pending_ovf + inc_queue_ovf;
    cnt_inc[CNT_STALE]             = inc_stale;
    cnt_inc[CNT_PILEUP]            = inc_pileup;
    cnt_inc[CNT_PE_EVENTS]         = inc_pe_events;
    cnt_inc[CNT_PE_BUSY]           = inc_pe_busy;
    cnt_inc[CNT_SUM_ZERO]          = inc_sum_zero;
    cnt_inc[CNT_ENERGY_REJECT]     = inc_energy_reject;
    cnt_inc[CNT_HIST_DROP]         = inc_hist_drop;
    cnt_inc[CNT_TDC_HITS]          = inc_tdc_hits;
    cnt_inc[CNT_TDC_DISCARD]       = inc_tdc_discard;
    cnt_inc[CNT_TDC_ORPHAN]        = inc_tdc_orphan;
    cnt_inc[CNT_ADC_ORPHAN]        = inc_adc_orphan;
    cnt_inc[CNT_SINGLES]           = inc_singles;
    cnt_inc[CNT_SORT_LATE]         = inc_sort_late;
    cnt_inc[CNT_SORT_EARLY]        = inc_sort_early;
    cnt_inc[CNT_EXPORT_SINGLES]    = inc_export_singles;
    cnt_inc[CNT_EXPORT_DROP]       = inc_export_drop;
    cnt_inc[CNT_LOCAL_OVF]         = inc_local_ovf;
    cnt_inc[CNT_IMPORT_SINGLES]    = inc_import_singles;
    cnt_inc[CNT_IMPORT_DISCARD]    = inc_import_discard;
    cnt_inc[CNT_IMPORT_ORDER]      = inc_import_order;
    cnt_inc[CNT_IMPORT_STALE]      = inc_import_stale;
    for (int i = 0; i < COINC_NUM_CNT; i++) begin
      cnt_inc[CNT_P_PAIRS + i]     = inc_prompt[i];
      cnt_inc[CNT_D_PAIRS + i]     = inc_delayed[i];
    end
    cnt_inc[CNT_DELAY_DROP]        = inc_delay_drop;
    cnt_inc[CNT_LM_WORDS]          = inc_lm_words;
    cnt_inc[CNT_LM_DROP_PROMPT]    = inc_lm_drop_prompt;
    cnt_inc[CNT_LM_DROP_DELAYED]   = inc_lm_drop_delayed;
    cnt_inc[CNT_LM_DROP_TAG]       = inc_lm_drop_tag;
    cnt_inc[CNT_LM_DROP_SNAPSHOT]  = inc_lm_drop_snapshot;
    cnt_inc[CNT_TIME_TAGS]         = inc_time_tags;
    cnt_inc[CNT_GATE_TAGS]         = inc_gate_tags;
    cnt_inc[CNT_SNAPSHOTS]         = inc_snapshots;
    cnt_inc[CNT_DELAY_FLUSH]       = inc_delay_flush;
    cnt_inc[CNT_ICS_RECOVERED]     = inc_ics_recovered;
    cnt_inc[CNT_ICS_UNPAIRED]      = inc_ics_unpaired;
    cnt_inc[CNT_LT_FRAMES]         = inc_lt_frames;
    cnt_inc[CNT_LT_SATURATED]      = inc_lt_saturated;
    cnt_inc[CNT_LT_DROP]           = inc_lt_drop;
    cnt_inc[CNT_LM_DROP_LIVE]      = inc_lm_drop_live;
    cnt_inc[CNT_LM_COUNT_RECORDS]  = inc_lm_records;
    cnt_inc[CNT_LM_PACKED_WORDS]   = inc_lm_packed_words;
  end

  // ---------------------------------------------------------------------------
  // Event front end
  // ---------------------------------------------------------------------------
  brg_adc_ingest u_adc_ingest (
    .clk               (clk),
    .rst_n             (rst_n),
    .cg_open           (cg_open[U_INGEST]),
    .test_cg_en        (test_cg_en),
    .cfg               (cfg),
    .now               (now),
    .adc_strobe        (adc_strobe),
    .adc_data          (adc_data),
    .ingest            (ingest_link.src),
    .dead              (dead_link.src),
    .tbl               (tbl_ingest.unit),
    .inc_triggers      (inc_triggers),
    .inc_tail_triggers (inc_tail_triggers),
    .inc_strobe_err    (inc_strobe_err),
    .inc_pending_ovf   (inc_pending_ovf),
    .idle              (unit_idle[U_INGEST])
  );

  brg_pulse_eng u_pulse_eng (
    .clk           (clk),
    .rst_n         (rst_n),
    .cg_open       (cg_open[U_PULSE]),
    .test_cg_en    (test_cg_en),
    .cfg           (cfg),
    .ingest        (ingest_link.dst),
    .events        (event_link.src),
    .tbl           (tbl_pulse.unit),
    .inc_queue_ovf (inc_queue_ovf),
    .inc_stale     (inc_stale),
    .inc_pileup    (inc_pileup),
    .inc_events    (inc_pe_events),
    .inc_busy      (inc_pe_busy),
    .idle          (unit_idle[U_PULSE])
  );

  brg_anger u_anger (
    .clk          (clk),
    .rst_n        (rst_n),
    .cg_open      (cg_open[U_ANGER]),
    .test_cg_en   (test_cg_en),
    .cfg          (cfg),
    .events       (event_link.dst),
    .positions    (anger_link.src),
    .tbl          (tbl_anger.unit),
    .inc_sum_zero (inc_sum_zero),
    .idle         (unit_idle[U_ANGER])
  );

  brg_energy u_energy (
    .clk               (clk),
    .rst_n             (rst_n),
    .cg_open           (cg_open[U_ENERGY]),
    .test_cg_en        (test_cg_en),
    .cfg               (cfg),
    .cmd               (cmd),
    .positions         (anger_link.dst),
    .energies          (energy_link.src),
    .tbl               (tbl_energy.unit),
    .inc_energy_reject (inc_energy_reject),
    .inc_hist_drop     (inc_hist_drop),
    .idle              (unit_idle[U_ENERGY])
  );

  brg_tdc u_tdc (
    .clk             (clk),
    .rst_n           (rst_n),
    .cg_open         (cg_open[U_TDC]),
    .test_cg_en      (test_cg_en),
    .cfg             (cfg),
    .cmd             (cmd),
    .now             (now),
    .tdc_valid       (tdc_valid),
    .tdc_word        (tdc_word),
    .hits            (hit_link.src),
    .tbl             (tbl_tdc.unit),
    .cd_done         (cd_done),
    .inc_tdc_hits    (inc_tdc_hits),
    .inc_tdc_discard (inc_tdc_discard),
    .idle            (unit_idle[U_TDC])
  );

  brg_match u_match (
    .clk            (clk),
    .rst_n          (rst_n),
    .cg_open        (cg_open[U_MATCH]),
    .test_cg_en     (test_cg_en),
    .cfg            (cfg),
    .now            (now),
    .energies       (energy_link.dst),
    .hits           (hit_link.dst),
    .singles        (single_link.src),
    .tbl            (tbl_match.unit),
    .inc_tdc_orphan (inc_tdc_orphan),
    .inc_adc_orphan (inc_adc_orphan),
    .inc_singles    (inc_singles),
    .idle           (unit_idle[U_MATCH])
  );

  // ---------------------------------------------------------------------------
  // Singles back end
  // ---------------------------------------------------------------------------
  brg_sort u_sort (
    .clk               (clk),
    .rst_n             (rst_n),
    .cg_open           (cg_open[U_SORT]),
    .test_cg_en        (test_cg_en),
    .cfg               (cfg),
    .cmd               (cmd),
    .now               (now),
    .singles           (single_link.dst),
    .sorted            (sorted_link.src),
    .inc_sort_late     (inc_sort_late),
    .inc_sort_early    (inc_sort_early),
    .inc_ics_recovered (inc_ics_recovered),
    .inc_ics_unpaired  (inc_ics_unpaired),
    .idle              (unit_idle[U_SORT])
  );

  brg_xchg u_xchg (
    .clk                (clk),
    .rst_n              (rst_n),
    .cg_open            (cg_open[U_XCHG]),
    .test_cg_en         (test_cg_en),
    .cfg                (cfg),
    .cmd                (cmd),
    .now                (now),
    .sorted             (sorted_link.dst),
    .m_exp_tvalid       (m_exp_tvalid),
    .m_exp_tready       (m_exp_tready),
    .m_exp_tdata        (m_exp_tdata),
    .s_imp_tvalid       (s_imp_tvalid),
    .s_imp_tready       (s_imp_tready),
    .s_imp_tdata        (s_imp_tdata),
    .merged             (merged_link.src),
    .import_stale       (import_stale),
    .inc_export_singles (inc_export_singles),
    .inc_export_drop    (inc_export_drop),
    .inc_local_ovf      (inc_local_ovf),
    .inc_import_singles (inc_import_singles),
    .inc_import_discard (inc_import_discard),
    .inc_import_order   (inc_import_order),
    .inc_import_stale   (inc_import_stale),
    .idle               (unit_idle[U_XCHG])
  );

  brg_coinc u_coinc (
    .clk            (clk),
    .rst_n          (rst_n),
    .cg_open        (cg_open[U_COINC]),
    .test_cg_en     (test_cg_en),
    .cfg            (cfg),
    .cmd            (cmd),
    .merged         (merged_link.dst),
    .pairs          (coinc_link.src),
    .inc_prompt     (inc_prompt),
    .inc_delayed    (inc_delayed),
    .inc_delay_drop (inc_delay_drop),
    .inc_delay_flush(inc_delay_flush),
    .idle           (unit_idle[U_COINC]),
    .held_idle      (coinc_held_idle)
  );

  brg_lm u_lm (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cg_open              (cg_open[U_LM]),
    .test_cg_en           (test_cg_en),
    .cfg                  (cfg),
    .cmd                  (cmd),
    .now                  (now),
    .gate_in              (gate_in),
    .pairs                (coinc_link.dst),
    .live                 (live_link.dst),
    .m_lm_tvalid          (m_lm_tvalid),
    .m_lm_tready          (m_lm_tready),
    .m_lm_tdata           (m_lm_tdata),
    .snap_start           (snap_start),
    .snap_held            (snap_held),
    .snap_busy            (snap_busy),
    .snap_index           (snap_index),
    .snap_value           (snap_value),
    .inc_words            (inc_lm_words),
    .inc_drop_prompt      (inc_lm_drop_prompt),
    .inc_drop_delayed     (inc_lm_drop_delayed),
    .inc_drop_tag         (inc_lm_drop_tag),
    .inc_drop_snapshot    (inc_lm_drop_snapshot),
    .inc_drop_live        (inc_lm_drop_live),
    .inc_time_tags        (inc_time_tags),
    .inc_gate_tags        (inc_gate_tags),
    .inc_snapshots        (inc_snapshots),
    .inc_records          (inc_lm_records),
    .inc_packed_words     (inc_lm_packed_words),
    .idle                 (unit_idle[U_LM])
  );

  // ---------------------------------------------------------------------------
  // Live time, beside the comparators on the merged stream
  // ---------------------------------------------------------------------------
  assign stream_idle = &unit_idle[U_XCHG:U_INGEST];

  brg_live u_live (
    .clk              (clk),
    .rst_n            (rst_n),
    .cg_open          (cg_open[U_LIVE]),
    .test_cg_en       (test_cg_en),
    .cfg              (cfg),
    .now              (now),
    .merged           (merged_link.dst),
    .dead             (dead_link.dst),
    .stream_idle      (stream_idle),
    .live             (live_link.src),
    .inc_lt_frames    (inc_lt_frames),
    .inc_lt_saturated (inc_lt_saturated),
    .inc_lt_drop      (inc_lt_drop),
    .idle             (unit_idle[U_LIVE])
  );

  // ---------------------------------------------------------------------------
  // Registers, counters and time base
  // ---------------------------------------------------------------------------
  brg_csr u_csr (
    .clk          (clk),
    .rst_n        (rst_n),
    .test_cg_en   (test_cg_en),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .time_sync    (time_sync),
    .cfg          (cfg),
    .cmd          (cmd),
    .now          (now),
    .cg_open      (cg_open),
    .unit_idle    (unit_idle),
    .idle_terms   (idle_terms),
    .import_stale (import_stale),
    .cd_done      (cd_done),
    .cnt_inc      (cnt_inc),
    .snap_busy    (snap_busy),
    .snap_start   (snap_start),
    .snap_held    (snap_held),
    .snap_index   (snap_index),
    .snap_value   (snap_value),
    .tbl_ingest   (tbl_ingest.host),
    .tbl_pulse    (tbl_pulse.host),
    .tbl_anger    (tbl_anger.host),
    .tbl_energy   (tbl_energy.host),
    .tbl_tdc      (tbl_tdc.host),
    .tbl_match    (tbl_match.host),
    .irq          (irq)
  );

endmodule
