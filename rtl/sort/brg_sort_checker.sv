// =============================================================================
// brg_sort_checker.sv : order and occupancy checks for brg_sort
// =============================================================================

module brg_sort_checker
  import brg_pkg::*;
#(
    parameter int DEPTH = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              time_load,
    input logic              out_valid,
    input beat_t             out_beat,
    input logic  [DEPTH-1:0] entry_valid,
    input logic              release_now,
    input logic              insert,
    input logic              late,
    input logic              in_valid,
    input logic              release_time_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Reference of the last beat
  // ---------------------------------------------------------------------------
  time_t last_seen;
  logic  last_seen_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || time_load) begin
      last_seen_valid <= 1'b0;
    end else if (out_valid) begin
      last_seen_valid <= 1'b1;
      last_seen       <= out_beat.single.ts;
    end
  end

  // ---------------------------------------------------------------------------
  // Output stream
  // ---------------------------------------------------------------------------
  a_monotonic :
  assert property (out_valid && last_seen_valid |-> time_le(last_seen, out_beat.single.ts))
  else $error("sorter output went back in time");

  a_watermark_advances :
  assert property (out_valid && out_beat.wm && last_seen_valid |-> time_lt(
      last_seen, out_beat.single.ts
  ))
  else $error("sorter repeated a watermark");

  // ---------------------------------------------------------------------------
  // Insertion array
  // ---------------------------------------------------------------------------
  a_packed :
  assert property (((entry_valid + 1'b1) & entry_valid) == '0)
  else $error("sorter entries are not packed from the head");

  a_no_overfill :
  assert property (insert && !release_now |-> !entry_valid[DEPTH-1])
  else $error("insert into a full sorter without a release");

  a_single_outcome :
  assert property (in_valid |-> (late ^ insert) || (release_now && !insert && !late))
  else $error("a single had no outcome or two");

  a_release_holds_entry :
  assert property (release_now && !in_valid |-> entry_valid[0])
  else $error("release from an empty sorter");

  // ---------------------------------------------------------------------------
  // Release threshold
  // ---------------------------------------------------------------------------
  // The threshold register still holds a time of the old base for one clock.
  a_threshold_after_reset :
  assert property ($rose(rst_n) |-> !release_time_valid)
  else $error("release threshold valid in the first clock after reset");

  a_threshold_after_load :
  assert property (time_load |=> !release_time_valid)
  else $error("release threshold valid in the clock after a time load");

endmodule

bind brg_sort brg_sort_checker #(
    .DEPTH(DEPTH)
) u_sort_checker (
    .clk               (gclk),
    .rst_n             (rst_n),
    .time_load         (cmd.time_load),
    .out_valid         (out_valid),
    .out_beat          (out_beat),
    .entry_valid       (entry_valid),
    .release_now       (release_now),
    .insert            (insert),
    .late              (late),
    .in_valid          (in_valid),
    .release_time_valid(release_time_valid)
);
