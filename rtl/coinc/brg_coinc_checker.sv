// =============================================================================
// brg_coinc_checker.sv : stream and pair order checks of a comparator
// =============================================================================

module brg_coinc_checker
  import brg_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             clear,
    input logic                             beat_valid,
    input time_t                            beat_time,
    input logic                             pair_valid,
    input time_t                            pair_time,
    input logic                             wm_valid,
    input time_t                            wm,
    input logic  [$clog2(GROUP_SIZE+1)-1:0] count,
    input logic                             held_valid,
    input logic                             group_open
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // ---------------------------------------------------------------------------
  // Input stream
  // ---------------------------------------------------------------------------
  logic  last_valid;
  time_t last_time;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      last_valid <= 1'b0;
    end else if (beat_valid) begin
      last_valid <= 1'b1;
      last_time  <= beat_time;
    end
  end

  a_beat_spacing :
  assert property (beat_valid |=> !beat_valid)
  else $error("comparator beats on consecutive clocks");

  a_beat_order :
  assert property (beat_valid && last_valid |-> time_le(last_time, beat_time))
  else $error("comparator input out of time order");

  // ---------------------------------------------------------------------------
  // Group state
  // ---------------------------------------------------------------------------
  a_count_range :
  assert property (count <= ($clog2(GROUP_SIZE + 1))'(GROUP_SIZE));

  a_open_count :
  assert property (group_open == (count != '0));

  a_held_pair :
  assert property (held_valid |-> count >= 2);

  // ---------------------------------------------------------------------------
  // Pairs ahead of the watermark that closed their group
  // ---------------------------------------------------------------------------
  a_pair_not_behind :
  assert property (pair_valid && wm_valid |-> time_le(wm, pair_time))
  else $error("pair written after a watermark beyond its time");

  a_pair_then_mark :
  assert property (pair_valid |=> clear || (wm_valid && time_lt($past(pair_time), wm)))
  else $error("closing watermark not after the pair");

  a_mark_monotonic :
  assert property (wm_valid && $past(wm_valid) |-> time_le($past(wm), wm))
  else $error("comparator watermark went back");

endmodule

bind brg_coinc_window brg_coinc_checker u_coinc_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .beat_valid(beat_valid),
    .beat_time (beat.single.ts),
    .pair_valid(pair_valid),
    .pair_time (pair.ts),
    .wm_valid  (wm_valid),
    .wm        (wm),
    .count     (count),
    .held_valid(held_valid),
    .group_open(group_open)
);
