// =============================================================================
// brg_pe_bank_checker.sv : sample bank access checks
// =============================================================================

module brg_pe_bank_checker
  import brg_pkg::*;
(
    input logic                        clk,
    input logic [               1:0] bank_write,
    input logic [               1:0] bank_read,
    input logic                        even_read,
    input logic                        odd_read,
    input logic [BANK_ADDR_W-1:0]      even_addr,
    input logic [BANK_ADDR_W-1:0]      odd_addr,
    input logic [    BLOCK_W-1:0]      read_block
);

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // One access per bank and clock
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_no_read_on_write :
    assert property (!(bank_write[bank] && bank_read[bank]))
    else $error("bank %0d read and written in one clock", bank);
  end

  // ---------------------------------------------------------------------------
  // Known read requests
  // ---------------------------------------------------------------------------
  a_even_known :
  assert property (even_read |-> !$isunknown({even_addr, read_block}))
  else $error("even bank read with unknown address");

  a_odd_known :
  assert property (odd_read |-> !$isunknown({odd_addr, read_block}))
  else $error("odd bank read with unknown address");

endmodule

bind brg_pe_store brg_pe_bank_checker u_bank_checker (
    .clk       (clk),
    .bank_write(bank_write),
    .bank_read (bank_read),
    .even_read (even_read),
    .odd_read  (odd_read),
    .even_addr (even_addr),
    .odd_addr  (odd_addr),
    .read_block(read_block)
);
