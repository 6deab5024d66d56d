// =============================================================================
// brg_xchg_node.sv : three-way tournament node
// =============================================================================

module brg_xchg_node
  import brg_pkg::*;
  import brg_xchg_pkg::*;
(
    input  frontier_t [NODE_INPUTS-1:0] contender,
    output logic      [   BRANCH_W-1:0] branch,
    output frontier_t                   winner
);

  logic first_le_second;
  logic first_le_third;
  logic second_le_third;

  // one compare level
  assign first_le_second = frontier_le(
      contender[0].rank, contender[0].head.ts, contender[1].rank, contender[1].head.ts
  );
  assign first_le_third = frontier_le(
      contender[0].rank, contender[0].head.ts, contender[2].rank, contender[2].head.ts
  );
  assign second_le_third = frontier_le(
      contender[1].rank, contender[1].head.ts, contender[2].rank, contender[2].head.ts
  );

  always_comb begin
    if (first_le_second && first_le_third) begin
      branch = BRANCH_W'(0);
    end else if (!first_le_second && second_le_third) begin
      branch = BRANCH_W'(1);
    end else begin
      branch = BRANCH_W'(2);
    end
    winner = contender[branch];
  end

endmodule
