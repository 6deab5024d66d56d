// =============================================================================
// brg_energy_hist_checker.sv : RAM port and update FIFO checks
// =============================================================================

module brg_energy_hist_checker (
    input logic clk,
    input logic rst_n,
    input logic update,
    input logic drop,
    input logic push,
    input logic pop,
    input logic fifo_full,
    input logic fifo_empty,
    input logic read,
    input logic write,
    input logic pending,
    input logic clearing,
    input logic clear,
    input logic tbl_access,
    input logic idle
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  a_one_access :
  assert property ($onehot0({read, write, clearing, tbl_access}))
  else $error("two accesses to the histogram RAM in one clock");

  a_write_follows_read :
  assert property (read |=> write)
  else $error("histogram read without its write");

  a_pending_write :
  assert property (pending |-> write && !read)
  else $error("pending write not taken");

  // ---------------------------------------------------------------------------
  // Update FIFO
  // ---------------------------------------------------------------------------
  a_no_push_full :
  assert property (push |-> !fifo_full)
  else $error("update pushed into a full FIFO");

  a_no_pop_empty :
  assert property (pop |-> !fifo_empty)
  else $error("update popped from an empty FIFO");

  a_drop_when_full :
  assert property (update |-> (drop != push) && (fifo_full -> drop))
  else $error("update neither queued nor dropped");

  a_drop_needs_update :
  assert property (drop |-> update)
  else $error("drop without an update");

  // ---------------------------------------------------------------------------
  // Clear and table access while idle
  // ---------------------------------------------------------------------------
  a_clear_idle :
  assert property (clear |-> idle)
  else $error("histogram clear while busy");

  a_clear_drops :
  assert property ((clear || clearing) && update |-> drop)
  else $error("update queued during a clear pass");

  a_table_idle :
  assert property (tbl_access |-> idle && !update)
  else $error("histogram table access while busy");

  a_clear_busy :
  assert property (clear |=> !idle)
  else $error("unit idle during a clear pass");

endmodule

bind brg_energy_hist brg_energy_hist_checker u_hist_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .update    (update),
    .drop      (drop),
    .push      (push),
    .pop       (pop),
    .fifo_full (fifo_full),
    .fifo_empty(fifo_empty),
    .read      (read),
    .write     (write),
    .pending   (pending_q),
    .clearing  (clearing_q),
    .clear     (clear),
    .tbl_access(tbl_access),
    .idle      (idle)
);
