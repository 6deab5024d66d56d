// =============================================================================
// brg_apb_checker.sv : APB4 protocol rules at the register port
// =============================================================================

module brg_apb_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  // phases
  a_setup_first :
  assert property ($past(rst_n) && $rose(psel) |-> !penable)
  else $error("APB transfer started in the access phase");

  a_access_follows :
  assert property (psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by access");

  a_held_in_access :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("APB request changed during wait states");

  // completer outputs
  a_ready_known :
  assert property (psel && penable |-> !$isunknown(pready))
  else $error("PREADY unknown in the access phase");

  a_rdata_known :
  assert property (psel && penable && pready && !pwrite && !pslverr |-> !$isunknown(prdata))
  else $error("PRDATA unknown on a read");

  a_slverr_known :
  assert property (psel && penable && pready |-> !$isunknown(pslverr))
  else $error("PSLVERR unknown");

  // PREADY is ignored outside the access phase, so no rule binds it there
  a_strobe_read :
  assert property (psel && !pwrite |-> pstrb == 4'h0)
  else $error("PSTRB set on a read");

endmodule
