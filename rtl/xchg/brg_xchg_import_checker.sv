// =============================================================================
// brg_xchg_import_checker.sv : import beat classification checks
// =============================================================================

module brg_xchg_import_checker
  import brg_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       run,
    input logic       s_tvalid,
    input logic       s_tready,
    input logic [1:0] s_type,
    input logic       in_valid,
    input logic       fifo_push,
    input logic       in_discard,
    input logic       in_invalid
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  logic accepted;
  logic type_ok;

  assign accepted = s_tvalid && s_tready;
  assign type_ok  = s_type == LINK_SINGLE || s_type == LINK_WATERMARK;

  // ---------------------------------------------------------------------------
  // One outcome per beat
  // ---------------------------------------------------------------------------
  a_one_outcome :
  assert property (in_valid |-> $onehot({fifo_push, in_discard, in_invalid}))
  else $error("import beat with no outcome or with more than one");

  a_no_outcome_without_beat :
  assert property (!in_valid |-> !fifo_push && !in_discard && !in_invalid)
  else $error("import outcome without a beat in the input register");

  // ---------------------------------------------------------------------------
  // RUN at the accepting edge decides
  // ---------------------------------------------------------------------------
  a_run_clear_discards :
  assert property (accepted && !run |=> in_discard)
  else $error("beat accepted with RUN clear was not discarded");

  a_run_set_enters :
  assert property (accepted && run && type_ok |=> fifo_push)
  else $error("beat accepted with RUN set did not enter the import FIFO");

  a_run_set_invalid :
  assert property (accepted && run && !type_ok |=> in_invalid)
  else $error("invalid beat accepted with RUN set was not counted as an order error");

endmodule

bind brg_xchg_import brg_xchg_import_checker u_import_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .run       (run),
    .s_tvalid  (s_tvalid),
    .s_tready  (s_tready),
    .s_type    (s_tdata[LINK_TYPE_LSB+:2]),
    .in_valid  (in_valid),
    .fifo_push (fifo_push),
    .in_discard(in_discard),
    .in_invalid(in_invalid)
);
