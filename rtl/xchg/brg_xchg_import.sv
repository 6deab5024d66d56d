// =============================================================================
// brg_xchg_import.sv : one import link, its FIFO and stale state
// =============================================================================

module brg_xchg_import
  import brg_pkg::*;
  import brg_xchg_pkg::*;
#(
    parameter int INDEX = 0
) (
    // The logic runs on the unit's gated clock. The free clock is there for
    // the bound checks only.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         gate_clk,
    input logic                         rst_n,
    input logic                         cg_open,
    input logic                         test_cg_en,
    input logic                         time_load,
    input logic                         run,
    input logic                         link_enable,
    input logic                         link_owned,
    input coarse_t                      now,
    input coarse_t                      wait_time,
    input logic    [STALE_OFFSET_W-1:0] limit_step,
    input logic                         stale_rearm,
    input coarse_t                      stale_time,
    input logic                         stale_time_valid,
    input logic    [STALE_OFFSET_W-1:0] stale_offset,
    input time_t                        merge_time,
    input logic                         merge_time_valid,
    input logic                         merge_emit,
    input logic                         behind_due_any,

    input  logic              s_tvalid,
    output logic              s_tready,
    input  logic [LINK_W-1:0] s_tdata,

    input  logic      take,
    output frontier_t entry,
    output logic      membership_change,

    output logic                    stale,
    output logic                    stale_rise,
    output logic                    single_accepted,
    output logic [LEAF_DROPS_W-1:0] discarded,
    output logic [LEAF_DROPS_W-1:0] order_errors,
    output logic                    behind_due,
    output logic                    gate_enable,
    output logic                    gate_open,
    output logic                    entry_change,
    output logic                    busy
);

  localparam int DEPTH = 16;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic                       active;

  logic                       accept;
  logic                       in_valid;
  logic                       in_run;
  logic    [ LINK_TYPE_W-1:0] in_type;
  beat_t                      link_beat;

  logic                       fifo_push;
  logic                       fifo_pop;
  logic                       fifo_store;
  beat_t                      fifo_beat;
  logic                       fifo_empty;
  logic    [     COUNT_W-1:0] fifo_count;
  logic    [       PTR_W-1:0] write_ptr;
  logic    [       PTR_W-1:0] write_index;
  logic    [       PTR_W-1:0] read_ptr;

  logic                       head_valid;
  single_t                    head;
  logic                       frontier_valid;
  time_t                      frontier_time;
  logic    [LEAF_DROPS_W-1:0] leaf_discarded;
  logic    [LEAF_DROPS_W-1:0] leaf_order_drops;
  logic                       leaf_busy;
  logic                       frontier_moved;

  coarse_t                    wait_deadline;
  logic                       wait_valid;
  logic                       in_tree;
  logic                       in_tree_q;
  logic                       owned_q;
  logic                       wait_due;
  logic                       open_q;
  logic                       iclk;

  assign active = run && link_enable;

  // ---------------------------------------------------------------------------
  // Link input
  // ---------------------------------------------------------------------------
  // Ready counts the beat still to be classified as a FIFO place, so at most
  // DEPTH beats are held and the push never meets a full FIFO. While RUN is
  // clear, beats are discarded at classification and need no room.
  logic room;

  assign room = (COUNT_W + 1)'(fifo_count) + (COUNT_W + 1)'(in_valid) < (COUNT_W + 1)'(DEPTH);
  assign s_tready = rst_n && link_enable && (!run || room);
  assign accept = s_tvalid && s_tready;

  // The sender's sector and the reserved bits are ignored on receipt.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINK_W-1:0] link_word;
  assign link_word = s_tdata;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    link_beat.wm             = link_word[LINK_TYPE_LSB+:LINK_TYPE_W] == LINK_WATERMARK;
    link_beat.single.ts      = link_word[LINK_TIME_LSB+:TIME_W];
    link_beat.single.crystal = link_word[LINK_CRYSTAL_LSB+:CRYSTAL_W];
    link_beat.single.layer   = link_word[LINK_LAYER_BIT];
    link_beat.single.energy  = link_word[LINK_ENERGY_LSB+:ENERGY_W];
  end

  always_ff @(posedge iclk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= accept;
    end
  end

  // A beat is classified by RUN at the edge that accepts it, not by RUN one
  // clock later when its outcome is taken.
  always_ff @(posedge iclk) begin
    if (accept) begin
      in_run  <= run;
      in_type <= link_word[LINK_TYPE_LSB+:LINK_TYPE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Type check
  // ---------------------------------------------------------------------------
  logic type_ok;
  logic in_discard;
  logic in_invalid;

  assign type_ok         = in_type == LINK_SINGLE || in_type == LINK_WATERMARK;
  assign in_discard      = in_valid && !in_run;
  assign in_invalid      = in_valid && in_run && !type_ok;
  assign fifo_push       = in_valid && in_run && type_ok;
  assign single_accepted = fifo_push && in_type == LINK_SINGLE;

  // ---------------------------------------------------------------------------
  // FIFO and leaf
  // ---------------------------------------------------------------------------
  // A beat accepted with RUN set is written straight into the word after the
  // last pushed one, and the push a clock later, once the beat is classified,
  // makes it visible. The ready rule keeps that word free.
  assign fifo_empty  = fifo_count == '0;
  assign write_index = write_ptr + PTR_W'(fifo_push);
  assign fifo_store  = accept && run;

  always_ff @(posedge iclk) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      fifo_count <= '0;
    end else begin
      write_ptr  <= write_index;
      read_ptr   <= read_ptr + PTR_W'(fifo_pop);
      fifo_count <= fifo_count + COUNT_W'(fifo_push) - COUNT_W'(fifo_pop);
    end
  end

  // The pointers wrap by overflow
  if (DEPTH != 2 ** PTR_W) begin : g_depth_check
    $error("brg_xchg_import: DEPTH must be a power of two");
  end

  // Each word is clocked only when it is written, so that it needs no load
  // mux. The word gates are write strobes and take no test enable, because
  // a held-open gate would overwrite the queued beats.
  beat_t [DEPTH-1:0] fifo_word;

  for (genvar w = 0; w < DEPTH; w++) begin : g_word
    logic  word_clk;
    beat_t word;

    brg_clock_gate u_word_gate (
        .clk        (iclk),
        .enable     (fifo_store && write_index == PTR_W'(w)),
        .test_enable(1'b0),
        .gclk       (word_clk)
    );

    always_ff @(posedge word_clk) begin
      word <= link_beat;
    end

    assign fifo_word[w] = word;
  end

  assign fifo_beat = fifo_word[read_ptr];

  brg_xchg_leaf u_leaf (
      .clk             (iclk),
      .rst_n           (rst_n),
      .clear           (time_load),
      .discard         (!active),
      .stale           (stale),
      .merge_time      (merge_time),
      .merge_time_valid(merge_time_valid),
      .fifo_empty      (fifo_empty),
      .fifo_beat       (fifo_beat),
      .fifo_pop        (fifo_pop),
      .take            (take),
      .head_valid      (head_valid),
      .head            (head),
      .frontier_valid  (frontier_valid),
      .frontier_time   (frontier_time),
      .discarded       (leaf_discarded),
      .order_drops     (leaf_order_drops),
      .moved           (frontier_moved),
      .busy            (leaf_busy)
  );

  assign discarded    = leaf_discarded + LEAF_DROPS_W'(in_discard);
  assign order_errors = leaf_order_drops + LEAF_DROPS_W'(in_invalid);
  assign busy         = in_valid || !fifo_empty || leaf_busy;

  // ---------------------------------------------------------------------------
  // Stale detection
  // ---------------------------------------------------------------------------
  // The wait for a first beat is armed on the first active clock after reset,
  // RUN, the enable or a time load, with now already showing the new time,
  // and in no other clock.
  always_ff @(posedge iclk) begin
    if (!rst_n || time_load || !active) begin
      wait_valid <= 1'b0;
    end else begin
      wait_valid <= 1'b1;
    end
  end

  // A changed STALE_LIMIT moves an armed wait by the change. The arming
  // itself takes the registered limit, so a rearm never adds a change twice.
  logic rearm_wait;

  assign rearm_wait = stale_rearm && active && wait_valid && !frontier_valid;

  always_ff @(posedge iclk) begin
    if (active && !wait_valid) begin
      wait_deadline <= wait_time;
    end else if (rearm_wait) begin
      wait_deadline <= wait_deadline + COARSE_W'(signed'(limit_step));
    end
  end

  // Only a starved input, with no single and nothing queued, can be behind.
  // An input that holds data is waiting for the merge, not for its link, and
  // marking it would turn a stall elsewhere into losses here.
  logic starved;
  logic behind;
  logic caught_up;

  assign starved = !head_valid && fifo_empty && !in_valid;
  assign wait_due = wait_valid && !frontier_valid && coarse_lt(wait_deadline, now);
  assign behind = starved && frontier_valid && stale_time_valid && time_lt(
      frontier_time, coarse_to_time(stale_time)
  );
  // behind is too slow for the gate enable, so a deadline against now opens
  // the gate in the clock in which behind first holds, and the mark itself
  // still comes from behind.
  // The deadline is armed in the clock after the leaf moves its frontier,
  // when the new frontier shows, and again in a rearm clock. Reset, a time
  // load and a stop disarm it, and leave no frontier to arm until the next
  // beat.
  // A move while the import is inactive is its drain, which arms nothing.
  // It leaves moved_q clear, so the gate shuts as soon as the drain ends.
  coarse_t behind_deadline;
  logic    behind_armed;
  logic    moved_q;
  logic    rearm_behind;
  logic    deadline_check;

  always_ff @(posedge iclk) begin
    if (!rst_n) begin
      moved_q <= 1'b0;
    end else begin
      moved_q <= frontier_moved && active;
    end
  end

  always_ff @(posedge iclk) begin
    if (!rst_n || time_load || !active) begin
      behind_armed <= 1'b0;
    end else if (moved_q) begin
      behind_armed <= frontier_valid;
    end
  end

  assign rearm_behind = stale_rearm && behind_armed;

  always_ff @(posedge iclk) begin
    if (moved_q || rearm_behind) begin
      behind_deadline <= frontier_time[TIME_W-1:FRAC_W] + COARSE_W'(stale_offset);
    end
  end

  // A deadline reaches the gate two clocks after the clock that loads it.
  // After a rearm or a first frontier, behind can first hold in the clock
  // between, so the gate is kept open in that clock. A later frontier follows
  // an armed deadline that is no later than its own. A stop clock disarms
  // the deadline, so it sets no check.
  always_ff @(posedge iclk) begin
    if (!rst_n) begin
      deadline_check <= 1'b0;
    end else begin
      deadline_check <= (rearm_behind || (moved_q && !behind_armed)) && !stale && active;
    end
  end

  assign behind_due = behind_armed && active && !stale && starved && frontier_valid
      && coarse_lt(behind_deadline, now);

  assign caught_up = frontier_valid && !behind && (!merge_time_valid || time_le(
      merge_time, frontier_time
  ));

  // A rejoin waits for a clock without an emit. caught_up compares against the
  // merge output time before the emit, which the emitted beat can pass.
  always_ff @(posedge iclk) begin
    if (!rst_n || !active) begin
      stale <= 1'b0;
    end else if (!stale) begin
      stale <= wait_due || behind;
    end else if (caught_up && !merge_emit) begin
      stale <= 1'b0;
    end
  end

  // A rise is counted only in a clock in which the stale register loads it.
  assign stale_rise = active && !stale && (wait_due || behind) && gate_open;

  // ---------------------------------------------------------------------------
  // Merge entry
  // ---------------------------------------------------------------------------
  assign in_tree = active && !stale;

  always_ff @(posedge iclk) begin
    if (!rst_n) begin
      in_tree_q <= 1'b0;
    end else begin
      in_tree_q <= in_tree;
    end
  end

  assign membership_change = in_tree != in_tree_q;

  always_ff @(posedge iclk) begin
    owned_q <= link_owned;
  end

  always_comb begin
    entry.single  = head_valid;
    entry.owned   = link_owned;
    entry.origin  = ORIGIN_W'(INDEX + 1);
    entry.head    = head;
    entry.head.ts = frontier_time;
    if (!in_tree) begin
      entry.rank = RANK_ABSENT;
    end else if (!frontier_valid) begin
      entry.rank = RANK_BLOCK;
    end else begin
      entry.rank = RANK_TIME;
    end
  end

  // ---------------------------------------------------------------------------
  // Import clock gate
  // ---------------------------------------------------------------------------
  // The behind deadline takes a wide compare with the ungated time, too slow
  // for the gate enable in the same clock. brg_xchg registers the flags of
  // all imports as one on the free clock, and that flag opens the gate a
  // clock later. It is taken only while the deadline is armed, which holds
  // in that clock whenever the gate was shut in the clock before, and
  // otherwise open_q holds the gate open.
  // A held single keeps the gate open instead of the take, which comes late
  // in the clock. A stale input with a frontier stays open until it rejoins,
  // because the rejoin follows the merge output. A stop must reach this state
  // even for an input already out of the tree.
  logic work;

  assign work = accept || in_valid || !fifo_empty || head_valid || moved_q
      || (active && !wait_valid) || wait_due || (behind_due_any && behind_armed)
      || (stale && frontier_valid)
      || rearm_wait || rearm_behind || deadline_check
      || membership_change || link_owned != owned_q || time_load
      || (!active && (stale || wait_valid || behind_armed || frontier_valid)) || !rst_n || cg_open;

  // open_q sits behind the gate, which stays open one clock after the work
  // to clear it.
  assign gate_enable = work || open_q;
  assign gate_open   = gate_enable || test_cg_en;

  brg_clock_gate u_import_gate (
      .clk        (gate_clk),
      .enable     (gate_enable),
      .test_enable(test_cg_en),
      .gclk       (iclk)
  );

  // The entry can differ from the last clock only after the registers loaded
  // or when membership or ownership changes. The merge takes every entry in
  // the first clock after reset by itself.
  always_ff @(posedge iclk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= work;
    end
  end

  assign entry_change = open_q || membership_change || link_owned != owned_q;

endmodule
