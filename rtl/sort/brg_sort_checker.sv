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
    input logic              release_time_valid,
    input logic              early,
    input logic              next_valid,
    input single_t           next_single,
    input single_t           in_single,
    input single_t           entry      [DEPTH]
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

  a_early_needs_release :
  assert property (early |-> release_now)
  else $error("early count without a release");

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

  // ---------------------------------------------------------------------------
  // Tracked single
  // ---------------------------------------------------------------------------
  // A single is tracked from the input register until it leaves as a beat or
  // as late. Only a single with no identical copy held is picked, and tracking
  // stops when an identical single arrives, because copies cannot be told apart.
  logic       tracked_held;
  logic       tracked_gone;
  single_t    tracked;
  logic [1:0] pick_phase;
  logic [5:0] tracked_copies;
  logic [5:0] input_copies;
  logic       tracked_late;
  logic       tracked_out;
  logic       pick;

  always_comb begin
    tracked_copies = 6'(in_valid && in_single == tracked)
        + 6'(out_valid && !out_beat.wm && out_beat.single == tracked);
    input_copies = 6'(in_valid) + 6'(out_valid && !out_beat.wm && out_beat.single == in_single);
    for (int i = 0; i < DEPTH; i++) begin
      tracked_copies += 6'(entry_valid[i] && entry[i] == tracked);
      input_copies += 6'(entry_valid[i] && entry[i] == in_single);
    end
  end

  assign tracked_late = in_valid && in_single == tracked && late;
  assign tracked_out  = out_valid && !out_beat.wm && out_beat.single == tracked;
  assign pick = in_valid && !tracked_held && pick_phase == '0 && input_copies == 6'd1
      && !(next_valid && next_single == in_single);

  always_ff @(posedge clk) begin
    if (!rst_n || time_load) begin
      tracked_held <= 1'b0;
      tracked_gone <= 1'b0;
      pick_phase   <= '0;
    end else begin
      pick_phase <= pick_phase + 1'b1;
      if ((tracked_held || tracked_gone) && next_valid && next_single == tracked) begin
        tracked_held <= 1'b0;
        tracked_gone <= 1'b0;
      end else if (pick) begin
        tracked      <= in_single;
        tracked_held <= !late;
        tracked_gone <= late;
      end else if (tracked_held && (tracked_late || tracked_out)) begin
        tracked_held <= 1'b0;
        tracked_gone <= 1'b1;
      end
    end
  end

  a_single_once :
  assert property (tracked_held || tracked_gone |-> 7'(tracked_copies) + 7'(tracked_gone) == 7'd1)
  else $error("tracked single held %0d times after it %0s", tracked_copies,
              tracked_gone ? "left" : "entered");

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
    .release_time_valid(release_time_valid),
    .early             (early),
    .next_valid        (singles.valid),
    .next_single       (singles.data),
    .in_single         (in_single),
    .entry             (entry)
);
