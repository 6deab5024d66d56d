// =============================================================================
// brg_fifo_checker.sv : handshake and occupancy checks for brg_fifo
// =============================================================================

module brg_fifo_checker #(
  parameter int DEPTH = 8,
  parameter int WIDTH = 32,
  localparam int COUNT_W = $clog2(DEPTH + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic               flush,
  input logic               push,
  input logic               full,
  input logic               pop,
  input logic               empty,
  input logic [COUNT_W-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_count_range: assert property (count <= COUNT_W'(DEPTH));

  a_full_flag: assert property (full == (count == COUNT_W'(DEPTH)));

  a_empty_flag: assert property (empty == (count == '0));

  a_no_push_full: assert property (push |-> !full)
    else $error("push into a full FIFO");

  a_no_pop_empty: assert property (pop |-> !empty)
    else $error("pop from an empty FIFO");

  a_count_step: assert property (
    !flush |=> count == $past(count) + COUNT_W'($past(push && !full)) - COUNT_W'($past(pop && !empty))
  );

endmodule

bind brg_fifo brg_fifo_checker #(
  .DEPTH (DEPTH),
  .WIDTH (WIDTH)
) u_fifo_checker (
  .clk   (clk),
  .rst_n (rst_n),
  .flush (flush),
  .push  (push),
  .full  (full),
  .pop   (pop),
  .empty (empty),
  .count (count)
);
