// =============================================================================
// brg_xchg_pkg.sv : merge tree entry and its ordering
// =============================================================================

package brg_xchg_pkg;
  import brg_pkg::*;

  // Rank orders entries before their time does. An input with no valid
  // frontier ranks lowest, so that it holds the merge until it is seen or
  // marked stale, and an input outside the merge ranks highest.
  typedef enum logic [1:0] {
    RANK_BLOCK  = 2'd0,
    RANK_TIME   = 2'd1,
    RANK_ABSENT = 2'd2
  } rank_e;

  typedef struct packed {
    rank_e               rank;
    logic                single;
    logic                owned;
    logic [ORIGIN_W-1:0] origin;
    single_t             head;
  } frontier_t;

  // L + STALE_LIMIT, and the step of STALE_LIMIT at a write
  localparam int STALE_OFFSET_W = STALE_LIMIT_W + 1;

  // singles an import discards or drops for order in one clock
  localparam int LEAF_DROPS_W = 2;

  localparam int GROUPS = 3;
  localparam int NODE_INPUTS = 3;
  localparam int BRANCH_W = 2;

  // Lower-index operand first, so that ties go to it.
  function automatic logic frontier_le(input rank_e rank_a, input time_t time_a,
                                       input rank_e rank_b, input time_t time_b);
    if (rank_a != rank_b) begin
      return rank_a < rank_b;
    end
    if (rank_a == RANK_TIME) begin
      return time_le(time_a, time_b);
    end
    return 1'b1;
  endfunction

endpackage
