// =============================================================================
// brg_fifo_formal.sv : proof harness of the flop FIFO
// =============================================================================

module brg_fifo_formal #(
  parameter int DEPTH = 4,
  parameter int WIDTH = 4,
  localparam int COUNT_W = $clog2(DEPTH + 1)
) (
  input logic             clk,
  input logic             rst_n,
  input logic             flush,
  input logic             push,
  input logic [WIDTH-1:0] push_data,
  input logic             pop,
  input logic             pick
);

  logic               full;
  logic               empty;
  logic [WIDTH-1:0]   pop_data;
  logic [COUNT_W-1:0] count;

  brg_fifo #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH)
  ) u_fifo (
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

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference occupancy
  // ---------------------------------------------------------------------------
  logic               accepted;
  logic               delivered;
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] count_q;
  logic               accepted_q;
  logic               delivered_q;
  logic               step_valid;

  assign accepted  = push && held != COUNT_W'(DEPTH);
  assign delivered = pop && held != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held       <= '0;
      step_valid <= 1'b0;
    end else begin
      held       <= held + COUNT_W'(accepted) - COUNT_W'(delivered);
      step_valid <= 1'b1;
    end
    count_q     <= count;
    accepted_q  <= push && !full;
    delivered_q <= pop && !empty;
  end

  // ---------------------------------------------------------------------------
  // Tracked word
  // ---------------------------------------------------------------------------
  // One accepted word, chosen freely, is followed through the FIFO. Its data
  // and the number of words ahead of it decide the beat that must carry it.
  logic               tracking;
  logic               tracked_done;
  logic [WIDTH-1:0]   tracked_data;
  logic [COUNT_W-1:0] ahead;
  logic               tracked_out;

  assign tracked_out = tracking && delivered && ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tracking     <= 1'b0;
      tracked_done <= 1'b0;
    end else if (!tracking && !tracked_done && accepted && pick) begin
      tracking     <= 1'b1;
      tracked_data <= push_data;
      ahead        <= held - COUNT_W'(delivered);
    end else if (tracking && delivered) begin
      if (ahead == '0) begin
        tracking     <= 1'b0;
        tracked_done <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  p_count_range: assert property (@(posedge clk) !rst_n || count <= COUNT_W'(DEPTH));

  p_full_flag: assert property (@(posedge clk) !rst_n || full == (count == COUNT_W'(DEPTH)));

  p_empty_flag: assert property (@(posedge clk) !rst_n || empty == (count == '0));

  p_count_step: assert property (@(posedge clk)
    !rst_n || !step_valid || count == count_q + COUNT_W'(accepted_q) - COUNT_W'(delivered_q));

  p_count_matches: assert property (@(posedge clk) !rst_n || count == held);

  p_tracked_held: assert property (@(posedge clk) !rst_n || !tracking || ahead < count);

  p_tracked_order: assert property (@(posedge clk) !rst_n || !tracked_out || pop_data == tracked_data);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_full :
  cover property (@(posedge clk) rst_n && full && push && pop);

  c_tracked_out :
  cover property (@(posedge clk) rst_n && tracked_out && ahead == '0 && count == COUNT_W'(DEPTH));

endmodule
