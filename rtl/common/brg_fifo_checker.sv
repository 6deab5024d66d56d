// =============================================================================
// brg_fifo_checker.sv : handshake, occupancy and order checks for brg_fifo
// =============================================================================

module brg_fifo_checker #(
  parameter int DEPTH = 8,
  parameter int WIDTH = 32,
  localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int COUNT_W = $clog2(DEPTH + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic               flush,
  input logic               push,
  input logic [WIDTH-1:0]   push_data,
  input logic               full,
  input logic               pop,
  input logic [WIDTH-1:0]   pop_data,
  input logic               empty,
  input logic [COUNT_W-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0]   ref_word [DEPTH];
  logic [PTR_W-1:0]   ref_head;
  logic [PTR_W-1:0]   ref_tail;
  logic [COUNT_W-1:0] ref_count;
  logic               ref_push;
  logic               ref_pop;

  assign ref_push = push && ref_count != COUNT_W'(DEPTH);
  assign ref_pop  = pop && ref_count != '0;

  function automatic logic [PTR_W-1:0] ref_next(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ref_head  <= '0;
      ref_tail  <= '0;
      ref_count <= '0;
    end else begin
      if (ref_push) begin
        ref_word[ref_tail] <= push_data;
        ref_tail           <= ref_next(ref_tail);
      end
      if (ref_pop) begin
        ref_head <= ref_next(ref_head);
      end
      ref_count <= ref_count + COUNT_W'(ref_push) - COUNT_W'(ref_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Flags and occupancy
  // ---------------------------------------------------------------------------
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

  a_count_matches: assert property (count == ref_count)
    else $error("FIFO occupancy %0d, reference count %0d", count, ref_count);

  // ---------------------------------------------------------------------------
  // Data order
  // ---------------------------------------------------------------------------
  a_data_order: assert property (ref_pop |-> pop_data === ref_word[ref_head])
    else $error("FIFO popped a word other than the oldest one pushed");

endmodule

bind brg_fifo brg_fifo_checker #(
  .DEPTH (DEPTH),
  .WIDTH (WIDTH)
) u_fifo_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .flush     (flush),
  .push      (push),
  .push_data (push_data),
  .full      (full),
  .pop       (pop),
  .pop_data  (pop_data),
  .empty     (empty),
  .count     (count)
);
