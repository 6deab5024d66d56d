// =============================================================================
// brg_xchg_leaf.sv : merge leaf with two-entry prefetch
// =============================================================================

module brg_xchg_leaf
  import brg_pkg::*;
  import brg_xchg_pkg::LEAF_DROPS_W;
(
    input logic  clk,
    input logic  rst_n,
    input logic  clear,
    input logic  discard,
    input logic  stale,
    input time_t merge_time,
    input logic  merge_time_valid,

    input  logic  fifo_empty,
    input  beat_t fifo_beat,
    output logic  fifo_pop,

    input logic take,

    output logic                       head_valid,
    output single_t                    head,
    output logic                       frontier_valid,
    output time_t                      frontier_time,
    output logic    [LEAF_DROPS_W-1:0] discarded,
    output logic    [LEAF_DROPS_W-1:0] order_drops,
    output logic                       moved,
    output logic                       busy
);

  localparam int SLOTS = 2;
  localparam int COUNT_W = 2;

  single_t               slot         [SLOTS];
  logic    [COUNT_W-1:0] count;
  time_t                 last_time;
  logic                  last_valid;

  logic                  fetch;
  logic                  fetch_bad;
  logic                  fetch_keep;
  logic                  fetch_single;
  logic                  head_drop;
  logic                  remove;

  // ---------------------------------------------------------------------------
  // Fetch checks
  // ---------------------------------------------------------------------------
  // Watermarks are taken even with both slots full, because they never
  // occupy a slot.
  assign fetch = !fifo_empty && (discard || fifo_beat.wm || count < COUNT_W'(SLOTS));
  // The merge output can pass an input while it is out of the tree (stopped
  // or stale), so every input checks fetched beats against it.
  assign fetch_bad = (last_valid && time_lt(
      fifo_beat.single.ts, last_time
  )) || (merge_time_valid && time_lt(
      fifo_beat.single.ts, merge_time
  ));
  assign fetch_keep = fetch && !discard && !fetch_bad;
  assign fetch_single = fetch_keep && !fifo_beat.wm;
  assign fifo_pop = fetch;

  // A stale input's head single that the merge output has passed can never
  // be emitted in order, so it is dropped to let the input rejoin.
  assign head_drop = stale && !take && count != '0 && merge_time_valid && time_lt(
      slot[0].ts, merge_time
  );
  assign remove = (take || head_drop || discard) && count != '0;

  // ---------------------------------------------------------------------------
  // Prefetch slots
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + COUNT_W'(fetch_single) - COUNT_W'(remove);
    end
  end

  always_ff @(posedge clk) begin
    if (remove) begin
      slot[0] <= slot[1];
    end
    if (fetch_single) begin
      if (count == '0 || (count == COUNT_W'(1) && remove)) begin
        slot[0] <= fifo_beat.single;
      end else begin
        slot[1] <= fifo_beat.single;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Last beat taken
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || clear || discard) begin
      last_valid <= 1'b0;
    end else if (fetch_keep) begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_keep) begin
      last_time <= fifo_beat.single.ts;
    end
  end

  // ---------------------------------------------------------------------------
  // Frontier and counts
  // ---------------------------------------------------------------------------
  assign head_valid     = count != '0;
  assign head           = slot[0];
  assign frontier_valid = head_valid || last_valid;
  assign frontier_time  = head_valid ? slot[0].ts : last_time;
  assign discarded      = discard ? LEAF_DROPS_W'(fetch) + LEAF_DROPS_W'(count != '0) : '0;
  assign order_drops    = LEAF_DROPS_W'(fetch && !discard && fetch_bad) + LEAF_DROPS_W'(head_drop);
  assign moved          = fetch_keep || remove;
  assign busy           = count != '0;

endmodule
