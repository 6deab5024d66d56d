// =============================================================================
// brg_match_fifo.sv : one block's hit FIFO with expiry
// =============================================================================

module brg_match_fifo
  import brg_pkg::*;
#(
  parameter  int DEPTH   = 8,
  parameter  int WINDOW  = 4,
  localparam int COUNT_W = $clog2(DEPTH + 1),
  localparam int POP_W   = $clog2(WINDOW + 1),
  localparam int HIT_W   = COARSE_W + FRAC_W
) (
  input logic clk,
  input logic rst_n,

  // hit push
  input logic             push,
  input logic [HIT_W-1:0] push_hit,

  // event removal from the head
  input logic             event_here,
  input logic [POP_W-1:0] event_pop,

  // expiry, for hits at or before this time
  input coarse_t expire_time,

  output logic [ WINDOW-1:0][HIT_W-1:0] head,
  output logic [COUNT_W-1:0]            count,
  output logic                          expire,
  output logic                          push_out
);

  logic    [  HIT_W-1:0] entry     [DEPTH];
  logic    [COUNT_W-1:0] pop_count;
  logic    [COUNT_W-1:0] remaining;
  logic    [COUNT_W-1:0] shift;
  logic    [COUNT_W-1:0] tail_slot;
  coarse_t               oldest;

  // ---------------------------------------------------------------------------
  // Removal
  // ---------------------------------------------------------------------------

  // An event on this block in the same clock takes precedence, and the
  // oldest hit is checked for expiry again on the next clock.
  assign oldest    = entry[0][HIT_W-1:FRAC_W];
  assign expire    = !event_here && (count != '0) && !coarse_lt(expire_time, oldest);
  assign pop_count = event_here ? COUNT_W'(event_pop) : COUNT_W'(expire);
  assign remaining = count - pop_count;
  assign push_out  = push && (remaining == COUNT_W'(DEPTH));
  assign shift     = pop_count + COUNT_W'(push_out);
  assign tail_slot = remaining - COUNT_W'(push_out);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= tail_slot + COUNT_W'(push);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries, oldest in slot 0
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (push && COUNT_W'(slot) == tail_slot) begin
        entry[slot] <= push_hit;
      end else if (shift != '0 && slot + int'(shift) < DEPTH) begin
        entry[slot] <= entry[slot+int'(shift)];
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < WINDOW; slot++) begin
      head[slot] = entry[slot];
    end
  end

endmodule
