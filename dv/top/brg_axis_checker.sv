// =============================================================================
// brg_axis_checker.sv : AXI4-Stream handshake rules on one link
// =============================================================================

module brg_axis_checker #(
    parameter int WIDTH = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tvalid,
    input logic             tready,
    input logic [WIDTH-1:0] tdata
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // source holds a beat until it is taken
  a_valid_held :
  assert property (disable iff (!rst_n || !rst_n_q) tvalid && !tready |=> tvalid)
  else $error("%m: tvalid dropped before the handshake");

  a_data_held :
  assert property (disable iff (!rst_n || !rst_n_q) tvalid && !tready |=> $stable(tdata))
  else $error("%m: tdata changed while waiting");

  // known values outside reset
  a_valid_known :
  assert property (disable iff (!rst_n || !rst_n_q) !$isunknown(tvalid))
  else $error("%m: tvalid unknown");

  a_ready_known :
  assert property (disable iff (!rst_n || !rst_n_q) !$isunknown(tready))
  else $error("%m: tready unknown");

  a_data_known :
  assert property (disable iff (!rst_n || !rst_n_q) tvalid |-> !$isunknown(tdata))
  else $error("%m: tdata unknown in a valid beat");

endmodule
