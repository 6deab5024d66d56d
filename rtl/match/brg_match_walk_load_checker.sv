// =============================================================================
// brg_match_walk_load_checker.sv : load rules of the walk registers
// =============================================================================

module brg_match_walk_load_checker
  import brg_pkg::*;
#(
    parameter int NUM_AT = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  walk_enable,
    input logic                  event_valid,
    input logic                  event_ok,
    input logic                  event_load,
    input logic [    NUM_AT-1:0] walk_stage,
    input logic                  seg_en,
    input logic                  seg_table,
    input logic                  table_req,
    input logic                  table_ack,
    input logic [WALK_POS_W-1:0] position,
    input logic [  WALK16_W-1:0] walk16
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q); a_walk_load_ok :
  assert property (event_load |-> event_valid && event_ok && walk_enable)
  else $error("walk registers loaded without an ok record and WALK_EN");

  for (genvar stage = 0; stage < NUM_AT; stage++) begin : g_stage
    a_walk_stage_ok :
    assert property (walk_stage[stage] |-> $past(event_valid && event_ok && walk_enable, stage + 1))
    else $error("walk stage %0d loads without an ok record and WALK_EN", stage);
  end

  a_walk_segment_read :
  assert property (seg_en |-> seg_table || walk_stage[0])
  else $error("segment array read outside a walk record or table access");

  a_walk_position_held :
  assert property (!walk_stage[0] |=> $stable(position))
  else $error("multiplier position loaded outside a walk record");

  a_walk16_zero :
  assert property (!walk_stage[NUM_AT-1] |-> walk16 == '0)
  else $error("WALK16 0x%0h without a walk record at the join", $sampled(walk16));

  a_walk_table_ack :
  assert property (table_req |-> ##[1:TBL_MAX_LATENCY] table_ack)
  else $error("WALK table request without an answer");

  a_walk_ack_cause :
  assert property (table_ack |-> $past(table_req, 2))
  else $error("WALK table answer without a request");

endmodule

bind brg_match_walk brg_match_walk_load_checker #(
    .NUM_AT(NUM_AT)
) u_walk_load_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .walk_enable(walk_enable),
    .event_valid(event_valid),
    .event_ok   (event_ok),
    .event_load (event_load),
    .walk_stage (walk_stage),
    .seg_en     (seg_en),
    .seg_table  (seg_table),
    .table_req  (table_req),
    .table_ack  (table_ack),
    .position   (compare_position),
    .walk16     (walk16)
);
