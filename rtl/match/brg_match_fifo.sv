// =============================================================================
// brg_match_fifo.sv : one block's hit FIFO with head purge
// =============================================================================

module brg_match_fifo
  import brg_pkg::*;
#(
    parameter  int DEPTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int HIT_W   = HIT_TIME_W
) (
    input logic clk,
    input logic rst_n,

    // hit push
    input logic             push,
    input logic [HIT_W-1:0] push_hit,

    // removal by the record at the join
    input logic               join_here,
    input logic [COUNT_W-1:0] join_pop,

    // head purge limits
    input coarse_t expire_time,
    input logic    purge_valid,
    input coarse_t purge_bound,

    output logic [  DEPTH-1:0][HIT_W-1:0] entries,
    output logic [COUNT_W-1:0]            count,
    output logic [COUNT_W-1:0]            shift,
    output logic [COUNT_W-1:0]            kept,
    output logic                          remove,
    output logic                          push_out
);

  logic    [  HIT_W-1:0] entry     [DEPTH];
  logic    [  HIT_W-1:0] moved     [DEPTH];
  logic    [COUNT_W-1:0] pop_count;
  logic    [COUNT_W-1:0] remaining;
  coarse_t               oldest;
  logic                  timed_out;
  logic                  stale;

  // ---------------------------------------------------------------------------
  // Removal
  // ---------------------------------------------------------------------------

  // The head is the oldest hit of the block, so one compare per limit keeps
  // it fresh. A record at the join owns the FIFO in that clock.
  assign oldest    = entry[0][HIT_W-1:FINE_W];
  assign timed_out = !coarse_lt(expire_time, oldest);
  assign stale     = purge_valid && coarse_lt(oldest, purge_bound);
  assign remove    = !join_here && (count != '0) && (timed_out || stale);
  assign pop_count = join_here ? join_pop : COUNT_W'(remove);
  assign remaining = count - pop_count;
  assign push_out  = push && (remaining == COUNT_W'(DEPTH));
  assign shift     = pop_count + COUNT_W'(push_out);
  assign kept      = remaining - COUNT_W'(push_out);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= kept + COUNT_W'(push);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries, oldest in slot 0
  // ---------------------------------------------------------------------------
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_move
    logic [DEPTH:0][HIT_W-1:0] source;

    for (genvar step = 0; step <= DEPTH; step++) begin : g_source
      if (slot + step < DEPTH) begin : g_inside
        assign source[step] = entry[slot+step];
      end else begin : g_outside
        assign source[step] = '0;
      end
    end

    always_comb begin
      moved[slot] = source[0];
      for (int step = 1; step <= DEPTH; step++) begin
        if (shift == COUNT_W'(step)) begin
          moved[slot] = source[step];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (push && COUNT_W'(slot) == kept) begin
        entry[slot] <= push_hit;
      end else if (shift != '0) begin
        entry[slot] <= moved[slot];
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      entries[slot] = entry[slot];
    end
  end

endmodule
