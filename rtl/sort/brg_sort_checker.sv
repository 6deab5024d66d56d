// =============================================================================
// brg_sort_checker.sv : order, occupancy and recovery checks for brg_sort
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
    input single_t           entry      [DEPTH],
    input cfg_t              cfg,
    input logic              in_partial,
    input logic  [DEPTH-1:0] entry_partial,
    input logic  [DEPTH-1:0] entry_due,
    input logic              passthrough,
    input logic              head_changed,
    input logic              check_valid,
    input logic              pair_join,
    input logic              join_now,
    input logic              drop,
    input cnt_inc_t          inc_ics_recovered,
    input cnt_inc_t          inc_ics_unpaired,
    input logic              idle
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

  // A watermark that leaves with RUN clear is a drain watermark, and the
  // unit may not read idle in the two clocks that decide it.
  a_drain_not_idle :
  assert property (out_valid && out_beat.wm && !cfg.run |-> !$past(idle && !cfg.run)
      && !$past(idle && !cfg.run, 2))
  else $error("drain watermark %h after idle was reported", out_beat.single.ts);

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
  // Scatter recovery reference
  // ---------------------------------------------------------------------------
  // The pair rule is worked out here from the two oldest entries, apart from
  // the registered check in the sorter. The limits are those of the clock in
  // which the sorter reloads its check, because software may change them
  // while RUN is clear and partials drain.
  logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] check_adj;
  logic [ICS_WINDOW_W-1:0]               check_window;
  logic [ENERGY_W-1:0]                   check_e_low;
  logic [ENERGY_W-1:0]                   check_e_high;
  logic [BLOCK_W-1:0] opener_block;
  logic [BLOCK_W-1:0] candidate_block;
  time_t              pair_gap;
  logic [ENERGY_W:0]  pair_sum;
  logic               partner;
  logic               opener_partial;
  time_t              opener_ts;
  logic               ref_last_valid;
  time_t              ref_last;
  logic               drop_after_last;
  single_t            joined;
  logic               out_joined;
  logic               out_dropped;
  logic               after_load;

  assign opener_block    = entry[0].crystal[LOCAL_XTAL_W-1:XTAL_W];
  assign candidate_block = entry[1].crystal[LOCAL_XTAL_W-1:XTAL_W];
  assign pair_gap        = entry[1].ts - entry[0].ts;
  assign pair_sum        = (ENERGY_W + 1)'(entry[0].energy) + (ENERGY_W + 1)'(entry[1].energy);

  always_ff @(posedge clk) begin
    if (head_changed) begin
      check_adj    <= cfg.ics_adj;
      check_window <= cfg.ics_window;
      check_e_low  <= cfg.e_low;
      check_e_high <= cfg.e_high;
    end
  end

  assign partner = entry_valid[1] && entry_partial[1] && opener_block != candidate_block
      && (check_adj[opener_block][candidate_block] || check_adj[candidate_block][opener_block])
      && pair_gap <= (time_t'(check_window) << FRAC_W)
      && pair_sum >= (ENERGY_W + 1)'(check_e_low) && pair_sum <= (ENERGY_W + 1)'(check_e_high);

  assign opener_partial = release_now && (passthrough ? in_partial : entry_partial[0]);
  assign opener_ts      = passthrough ? in_single.ts : entry[0].ts;

  // the beat leaving in this clock is already part of the sorter's last beat
  assign ref_last_valid  = last_seen_valid || out_valid;
  assign ref_last        = out_valid ? out_beat.single.ts : last_seen;
  assign drop_after_last = !ref_last_valid || time_lt(ref_last, opener_ts);

  always_comb begin
    joined        = entry[0];
    joined.energy = pair_sum[ENERGY_W-1:0];
    if (entry[1].energy > entry[0].energy) begin
      joined.crystal = entry[1].crystal;
      joined.layer   = entry[1].layer;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_joined  <= 1'b0;
      out_dropped <= 1'b0;
      after_load  <= 1'b0;
    end else begin
      out_joined  <= join_now;
      out_dropped <= drop;
      after_load  <= time_load;
    end
  end

  // ---------------------------------------------------------------------------
  // Scatter recovery outcomes
  // ---------------------------------------------------------------------------
  a_ics_check_holds :
  assert property (check_valid ? entry_valid[0] && pair_join == (entry_partial[0] && partner)
                   : !pair_join)
  else $error("valid pair check differs from the two oldest entries");

  a_ics_join_pair :
  assert property (join_now |-> release_now && !passthrough && entry_valid[0] && entry_partial[0]
                   && check_valid && partner)
  else $error("sorter joined entries that are not a recovery pair");

  a_ics_join_when_partner :
  assert property (release_now && !passthrough && entry_valid[0] && entry_partial[0] && check_valid
                   && partner |-> join_now)
  else $error("partial opener with a partner in the window was not joined");

  a_ics_join_output :
  assert property (join_now |=> out_valid && !out_beat.wm && out_beat.single == $past(joined))
  else $error("recovered single differs from its pair");

  a_ics_partial_not_single :
  assert property (opener_partial && !join_now |=> !out_valid || out_beat.wm)
  else $error("a partial left the sorter as a single");

  a_ics_drop_beat :
  assert property (drop |=> out_valid == $past(drop_after_last)
                   && (!out_valid || (out_beat.wm && out_beat.single.ts == $past(opener_ts))))
  else $error("unpaired partial left the wrong beat");

  a_ics_drop_is_partial :
  assert property (drop |-> opener_partial)
  else $error("unpaired count without a partial release");

  a_ics_partial_waits :
  assert property (entry_valid[0] && entry_partial[0] && !check_valid
                   && !(in_valid && entry_valid[DEPTH-1]) |-> !release_now)
  else $error("partial head released before its check was valid");

  a_ics_single_head_due :
  assert property (entry_valid[0] && entry_due[0] && !entry_partial[0] |-> release_now)
  else $error("due single held at the head");

  a_ics_counts :
  assert property (inc_ics_recovered == cnt_inc_t'(out_joined)
                   && inc_ics_unpaired == cnt_inc_t'(out_dropped))
  else $error("recovery counts differ from the outcomes");

  // Every partial that enters is late, a member of a recovered single,
  // unpaired or still held. Partials held at a time load end uncounted, as at
  // a reset, so the books restart after it.
  logic [15:0] partials_in;
  logic [15:0] partials_late;
  logic [15:0] partials_joined;
  logic [15:0] partials_unpaired;
  logic [15:0] partials_held;

  always_comb begin
    partials_held = '0;
    for (int i = 0; i < DEPTH; i++) begin
      partials_held += 16'(entry_valid[i] && entry_partial[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || time_load) begin
      partials_in       <= '0;
      partials_late     <= '0;
      partials_joined   <= '0;
      partials_unpaired <= '0;
    end else begin
      partials_in       <= partials_in + 16'(in_valid && in_partial);
      partials_late     <= partials_late + 16'(in_valid && in_partial && late);
      if (!after_load) begin
        partials_joined   <= partials_joined + 16'(inc_ics_recovered) * 16'd2;
        partials_unpaired <= partials_unpaired + 16'(inc_ics_unpaired);
      end
    end
  end

  a_ics_partial_outcome :
  assert property (!after_load |-> partials_in == partials_late + partials_held
                   + partials_joined + 16'(inc_ics_recovered) * 16'd2
                   + partials_unpaired + 16'(inc_ics_unpaired))
  else $error("partials in %0d, late %0d, joined %0d, unpaired %0d, held %0d", partials_in,
              partials_late, partials_joined + 16'(inc_ics_recovered) * 16'd2,
              partials_unpaired + 16'(inc_ics_unpaired), partials_held);

  // ---------------------------------------------------------------------------
  // Scatter recovery cases
  // ---------------------------------------------------------------------------
  c_ics_join_equal_time :
  cover property (join_now && entry[0].ts == entry[1].ts);

  c_ics_join_window_end :
  cover property (join_now && pair_gap == (time_t'(check_window) << FRAC_W));

  c_ics_join_both_due :
  cover property (join_now && entry_due[0] && entry_due[1]);

  c_ics_join_new_head :
  cover property (join_now && insert && time_lt(in_single.ts, entry[1].ts));

  c_ics_unpaired_watermark :
  cover property (drop && drop_after_last);

  c_ics_unpaired_silent :
  cover property (drop && !drop_after_last);

  c_ics_wait_reload :
  cover property (entry_valid[0] && entry_partial[0] && entry_due[0] && !check_valid && !release_now);

  c_ics_early_partial :
  cover property (early && opener_partial);

  // ---------------------------------------------------------------------------
  // Tracked single
  // ---------------------------------------------------------------------------
  // A single is tracked from the input register until it leaves as a beat, as
  // late, joined or unpaired. Only a single with no identical copy held is
  // picked, and tracking stops when an identical single arrives, because
  // copies cannot be told apart. A recovered single on the output is not a
  // copy of either member.
  logic       tracked_held;
  logic       tracked_gone;
  single_t    tracked;
  logic [1:0] pick_phase;
  logic [5:0] tracked_copies;
  logic [5:0] input_copies;
  logic       tracked_late;
  logic       tracked_out;
  logic       tracked_taken;
  logic       in_taken;
  logic       pick;

  always_comb begin
    tracked_copies = 6'(in_valid && in_single == tracked) + 6'(tracked_out);
    input_copies = 6'(in_valid) + 6'(out_valid && !out_beat.wm && out_beat.single == in_single);
    for (int i = 0; i < DEPTH; i++) begin
      tracked_copies += 6'(entry_valid[i] && entry[i] == tracked);
      input_copies += 6'(entry_valid[i] && entry[i] == in_single);
    end
  end

  assign tracked_late  = in_valid && in_single == tracked && late;
  assign tracked_out   = out_valid && !out_beat.wm && !out_joined && out_beat.single == tracked;
  assign in_taken      = drop && passthrough;
  assign tracked_taken = (in_taken && in_single == tracked)
      || (drop && !passthrough && entry[0] == tracked)
      || (join_now && (entry[0] == tracked || entry[1] == tracked));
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
        tracked_held <= !late && !in_taken;
        tracked_gone <= late || in_taken;
      end else if (tracked_held && (tracked_late || tracked_out || tracked_taken)) begin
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
    .entry             (entry),
    .cfg               (cfg),
    .in_partial        (in_partial),
    .entry_partial     (entry_partial),
    .entry_due         (entry_due),
    .passthrough       (passthrough),
    .head_changed      (head_changed),
    .check_valid       (check_valid),
    .pair_join         (pair_join),
    .join_now          (join_now),
    .drop              (drop),
    .inc_ics_recovered (inc_ics_recovered),
    .inc_ics_unpaired  (inc_ics_unpaired),
    .idle              (idle)
);
