// =============================================================================
// brg_xchg_import_checker.sv : import beat classification checks
// =============================================================================

module brg_xchg_import_checker
  import brg_pkg::*;
  import brg_xchg_pkg::STALE_OFFSET_W;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      run,
    input logic                      s_tvalid,
    input logic                      s_tready,
    input logic [               1:0] s_type,
    input beat_t                     s_beat,
    input logic                      in_valid,
    input logic                      fifo_push,
    input logic                      fifo_pop,
    input beat_t                     fifo_beat,
    input logic                      in_discard,
    input logic                      in_invalid,
    input logic                      time_load,
    input logic                      active,
    input coarse_t                   now,
    input logic [STALE_OFFSET_W-1:0] stale_offset,
    input coarse_t                   stale_time,
    input logic                      stale_time_valid,
    input logic                      starved,
    input logic                      frontier_valid,
    input time_t                     frontier_time,
    input logic                      stale,
    input logic                      cg_open,
    input logic                      gate_enable,
    input logic                      fifo_empty,
    input logic                      head_valid,
    input logic                      wait_valid,
    input logic                      behind_armed,
    input logic                      membership_change,
    input logic                      owner_change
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

  // ---------------------------------------------------------------------------
  // FIFO order
  // ---------------------------------------------------------------------------
  localparam int REF_DEPTH = 16;
  localparam int REF_PTR_W = $clog2(REF_DEPTH);

  beat_t                ref_word [REF_DEPTH];
  beat_t                ref_in;
  logic [REF_PTR_W-1:0] ref_head;
  logic [REF_PTR_W-1:0] ref_tail;
  logic [  REF_PTR_W:0] ref_count;

  always_ff @(posedge clk) begin
    if (accepted) begin
      ref_in <= s_beat;
    end
    if (!rst_n) begin
      ref_head  <= '0;
      ref_tail  <= '0;
      ref_count <= '0;
    end else begin
      if (fifo_push) begin
        ref_word[ref_tail] <= ref_in;
        ref_tail           <= ref_tail + 1'b1;
      end
      if (fifo_pop) begin
        ref_head <= ref_head + 1'b1;
      end
      ref_count <= ref_count + (REF_PTR_W + 1)'(fifo_push) - (REF_PTR_W + 1)'(fifo_pop);
    end
  end

  a_fifo_room :
  assert property (fifo_push |-> ref_count < (REF_PTR_W + 1)'(REF_DEPTH))
  else $error("import FIFO push beyond its depth");

  a_fifo_order :
  assert property (fifo_pop |-> ref_count != '0 && fifo_beat == ref_word[ref_head])
  else $error("import FIFO gave a beat other than the oldest one pushed");

  // ---------------------------------------------------------------------------
  // Stale bound against the gates held open
  // ---------------------------------------------------------------------------
  // The reference is the bound registered on the free clock, which is what
  // every import reads when no gate is ever shut.
  coarse_t reference_bound;
  logic    reference_valid;
  logic    reference_behind;

  always_ff @(posedge clk) begin
    reference_bound <= now - COARSE_W'(stale_offset);
    reference_valid <= rst_n && !time_load;
  end

  assign reference_behind = starved && frontier_valid && reference_valid
      && time_lt(frontier_time, coarse_to_time(reference_bound));

  a_stale_bound :
  assert property (stale_time_valid == reference_valid
                   && (!reference_valid || stale_time == reference_bound))
  else $error("stale bound %0h (valid %0b), with the gates open %0h (valid %0b)",
              $sampled(stale_time), $sampled(stale_time_valid), $sampled(reference_bound),
              $sampled(reference_valid));

  a_stale_when_behind :
  assert property (active && !stale && reference_behind |=> stale)
  else $error("import behind the stale bound was not marked stale in the next clock");

  // ---------------------------------------------------------------------------
  // Unused import gate
  // ---------------------------------------------------------------------------
  // A disabled import that has held nothing for three clocks is not clocked
  // once the last two of them had no forced gate and no change of membership
  // or ownership, because the gate stays open one clock after its work. The
  // check also runs in the first clock after reset, whose history is the
  // reset values.
  logic holds_nothing;
  logic quiet;

  assign holds_nothing = !active && !stale && !frontier_valid && !wait_valid && !behind_armed
      && !s_tvalid && !in_valid && fifo_empty && !head_valid && !time_load;
  assign quiet = holds_nothing && !cg_open && !membership_change && !owner_change;

  a_unused_gate_shut :
  assert property (disable iff (!rst_n)
                   quiet && ($past(quiet) || !$past(rst_n)) && $past(holds_nothing, 2)
                   |-> !gate_enable)
  else $error("import gate enabled with the import disabled and holding nothing");

endmodule

bind brg_xchg_import brg_xchg_import_checker u_import_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .run               (run),
    .s_tvalid          (s_tvalid),
    .s_tready          (s_tready),
    .s_type            (s_tdata[LINK_TYPE_LSB+:2]),
    .s_beat            (link_beat),
    .in_valid          (in_valid),
    .fifo_push         (fifo_push),
    .fifo_pop          (fifo_pop),
    .fifo_beat         (fifo_beat),
    .in_discard        (in_discard),
    .in_invalid        (in_invalid),
    .time_load         (time_load),
    .active            (active),
    .now               (now),
    .stale_offset      (stale_offset),
    .stale_time        (stale_time),
    .stale_time_valid  (stale_time_valid),
    .starved           (starved),
    .frontier_valid    (frontier_valid),
    .frontier_time     (frontier_time),
    .stale             (stale),
    .cg_open           (cg_open),
    .gate_enable       (gate_enable),
    .fifo_empty        (fifo_empty),
    .head_valid        (head_valid),
    .wait_valid        (wait_valid),
    .behind_armed      (behind_armed),
    .membership_change (membership_change),
    .owner_change      (link_owned != owned_q)
);
