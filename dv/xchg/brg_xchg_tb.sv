// =============================================================================
// brg_xchg_tb.sv : sorter and exchange testbench top
// =============================================================================

module brg_xchg_tb;
  import brg_pkg::*;
  import brg_xchg_tb_pkg::*;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  brg_xchg_tb_if tb (.clk(clk));
  brg_single_if  single_link ();
  brg_beat_if    sorted_link ();
  brg_merge_if   merged_link ();

  assign single_link.valid   = tb.single_valid;
  assign single_link.data    = tb.single_data;
  assign single_link.partial = 1'b0;

  assign tb.sorted_valid   = sorted_link.valid;
  assign tb.sorted_data    = sorted_link.data;
  assign tb.merged_valid   = merged_link.valid;
  assign tb.merged_data    = merged_link.data;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  brg_sort u_sort (
    .clk            (clk),
    .rst_n          (tb.rst_n),
    .cg_open        (tb.cg_open),
    .test_cg_en     (1'b0),
    .cfg            (tb.cfg),
    .cmd            (tb.cmd),
    .now            (tb.now),
    .singles        (single_link.dst),
    .sorted         (sorted_link.src),
    .inc_sort_late  (tb.inc_sort_late),
    .inc_sort_early (tb.inc_sort_early),
    .idle           (tb.sort_idle)
  );

  brg_xchg u_xchg (
    .clk                (clk),
    .rst_n              (tb.rst_n),
    .cg_open            (tb.cg_open),
    .test_cg_en         (1'b0),
    .cfg                (tb.cfg),
    .cmd                (tb.cmd),
    .now                (tb.now),
    .sorted             (sorted_link.dst),
    .m_exp_tvalid       (tb.m_exp_tvalid),
    .m_exp_tready       (tb.m_exp_tready),
    .m_exp_tdata        (tb.m_exp_tdata),
    .s_imp_tvalid       (tb.s_imp_tvalid),
    .s_imp_tready       (tb.s_imp_tready),
    .s_imp_tdata        (tb.s_imp_tdata),
    .merged             (merged_link.src),
    .import_stale       (tb.import_stale),
    .inc_export_singles (tb.inc_export_singles),
    .inc_export_drop    (tb.inc_export_drop),
    .inc_local_ovf      (tb.inc_local_ovf),
    .inc_import_singles (tb.inc_import_singles),
    .inc_import_discard (tb.inc_import_discard),
    .inc_import_order   (tb.inc_import_order),
    .inc_import_stale   (tb.inc_import_stale),
    .idle               (tb.xchg_idle)
  );

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    xchg_test test;
    test = new(tb);
    test.run();
    $finish;
  end

endmodule
