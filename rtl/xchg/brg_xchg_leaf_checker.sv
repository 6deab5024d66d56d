// =============================================================================
// brg_xchg_leaf_checker.sv : prefetch and frontier checks
// =============================================================================

module brg_xchg_leaf_checker
  import brg_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic        discard,
    input logic        take,
    input logic        drop,
    input logic  [1:0] count,
    input logic        frontier_valid,
    input time_t       frontier_time,
    input logic        fetch_single,
    input single_t     fetched,
    input single_t     head
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  a_count_range :
  assert property (count <= 2'd2)
  else $error("leaf prefetch holds more than two singles");

  a_take_needs_head :
  assert property (take |-> count != '0)
  else $error("merge took from an empty leaf");

  a_take_or_drop :
  assert property (!(take && drop))
  else $error("leaf head taken and dropped in one clock");

  // Frontiers only rise while the input stays in service. The merge relies on
  // this when it acts on a snapshot one clock old.
  a_frontier_rises :
  assert property (frontier_valid && !clear && !discard |=> !frontier_valid || $past(
      clear
  ) || $past(
      discard
  ) || time_le(
      $past(frontier_time), frontier_time
  ))
  else $error("leaf frontier went back in time");

  // ---------------------------------------------------------------------------
  // Reference slots
  // ---------------------------------------------------------------------------
  // Kept singles queue up in fetch order. Every take, drop or discard removes
  // the oldest, so a single handed to the merge can never be taken again.
  single_t    ref_slot [2];
  logic [1:0] ref_count;
  logic       ref_remove;

  assign ref_remove = (take || drop || discard) && ref_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_count <= '0;
    end else begin
      ref_count <= ref_count + 2'(fetch_single) - 2'(ref_remove);
    end
    if (ref_remove) begin
      ref_slot[0] <= ref_slot[1];
    end
    if (fetch_single) begin
      if (ref_count == '0 || (ref_count == 2'd1 && ref_remove)) begin
        ref_slot[0] <= fetched;
      end else begin
        ref_slot[1] <= fetched;
      end
    end
  end

  a_emitted_once :
  assert property (take |-> ref_count != '0 && head == ref_slot[0])
  else $error("merge took a single that is not the oldest one fetched");

endmodule

bind brg_xchg_leaf brg_xchg_leaf_checker u_leaf_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .discard       (discard),
    .take          (take),
    .drop          (head_drop),
    .count         (count),
    .frontier_valid(frontier_valid),
    .frontier_time (frontier_time),
    .fetch_single  (fetch_single),
    .fetched       (fifo_beat.single),
    .head          (head)
);
