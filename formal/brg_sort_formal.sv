// =============================================================================
// brg_sort_formal.sv : proof harness of the singles sorter
// =============================================================================

module brg_sort_formal
  import brg_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 run,
    input logic                 time_load,
    input logic                 in_valid,
    input logic [ COARSE_W-1:0] in_age,
    input logic [   FRAC_W-1:0] in_frac,
    input logic [CRYSTAL_W-1:0] in_crystal,
    input logic                 in_layer,
    input logic [ ENERGY_W-1:0] in_energy,
    input logic                 in_partial
);

  localparam int DEPTH = 32;
  localparam int AGE_MAX = 15;
  localparam int LATENCY_MAX = 48;
  localparam int INTERVAL_MAX = 8;

  // The time base starts a few clocks before the wrap, so traces cross it.
  localparam coarse_t START_TIME = '1 - COARSE_W'(7);

  // ---------------------------------------------------------------------------
  // Configuration and time base
  // ---------------------------------------------------------------------------
  // Registers without reset or input keep a free initial value for the whole
  // trace, which makes them symbolic constants.
  logic [                  15:0] latency;
  logic [                  15:0] interval;
  logic [          ENERGY_W-1:0] marker;
  logic [      ICS_WINDOW_W-1:0] window;
  logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] adjacency;
  logic [          ENERGY_W-1:0] e_low;
  logic [          ENERGY_W-1:0] e_high;

  always_ff @(posedge clk) begin
    latency   <= latency;
    interval  <= interval;
    marker    <= marker;
    window    <= window;
    adjacency <= adjacency;
    e_low     <= e_low;
    e_high    <= e_high;
  end

  cfg_t    cfg;
  cmd_t    cmd;
  coarse_t now;
  logic    started = 1'b0;

  always_comb begin
    cfg              = '0;
    cfg.run          = run;
    cfg.sort_latency = latency;
    cfg.wm_interval  = interval;
    cfg.ics_window   = window;
    cfg.ics_adj      = adjacency;
    cfg.e_low        = e_low;
    cfg.e_high       = e_high;
    cmd              = '0;
    cmd.time_load    = time_load;
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!started || time_load) begin
      now <= START_TIME;
    end else begin
      now <= now + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sorter
  // ---------------------------------------------------------------------------
  brg_single_if singles ();
  brg_beat_if   sorted ();

  cnt_inc_t inc_late;
  cnt_inc_t inc_early;
  cnt_inc_t inc_recovered;
  cnt_inc_t inc_unpaired;
  logic     idle;

  assign singles.valid        = in_valid;
  assign singles.partial      = in_partial;
  assign singles.data.ts      = coarse_to_time(now - in_age) | time_t'(in_frac);
  assign singles.data.crystal = in_crystal;
  assign singles.data.layer   = in_layer;
  assign singles.data.energy  = in_energy;

  brg_sort u_sort (
      .clk              (clk),
      .rst_n            (rst_n),
      .cg_open          (1'b1),
      .test_cg_en       (1'b0),
      .cfg              (cfg),
      .cmd              (cmd),
      .now              (now),
      .singles          (singles),
      .sorted           (sorted),
      .inc_sort_late    (inc_late),
      .inc_sort_early   (inc_early),
      .inc_ics_recovered(inc_recovered),
      .inc_ics_unpaired (inc_unpaired),
      .idle             (idle)
  );

  // ---------------------------------------------------------------------------
  // Input constraints
  // ---------------------------------------------------------------------------
  // Singles reach the sorter a bounded time after their timestamp, and a time
  // load is accepted only while the sorter and its source are idle. Only the
  // block bits of the crystal address are free.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (latency <= 16'(LATENCY_MAX));
    assume (interval <= 16'(INTERVAL_MAX));
    assume (in_age <= COARSE_W'(AGE_MAX));
    assume (in_frac < FRAC_W'(4));
    assume (in_crystal[CRYSTAL_W-1:LOCAL_XTAL_W] == '0 && in_crystal[XTAL_W-1:0] == '0);
    assume (!time_load || (idle && !in_valid));
  end

  // ---------------------------------------------------------------------------
  // Last beat out
  // ---------------------------------------------------------------------------
  logic  last_seen_valid;
  time_t last_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || time_load) begin
      last_seen_valid <= 1'b0;
    end else if (sorted.valid) begin
      last_seen_valid <= 1'b1;
      last_seen       <= sorted.data.single.ts;
    end
  end

  // ---------------------------------------------------------------------------
  // Marked single
  // ---------------------------------------------------------------------------
  // The one input single whose energy equals the free marker is followed. It
  // must sit in exactly one place until it leaves once, as a beat, as late,
  // joined or unpaired. A recovered single carries a sum, so it is never
  // taken for the marker.
  logic       marker_seen;
  logic       marker_gone;
  logic [5:0] copies;
  logic       marker_late;
  logic       marker_out;
  logic       marker_taken;

  assign marker_late  = u_sort.in_valid && u_sort.in_single.energy == marker && u_sort.late;
  assign marker_out   = sorted.valid && !sorted.data.wm && !u_sort.recovered_q
      && sorted.data.single.energy == marker;
  assign marker_taken = (u_sort.drop && u_sort.passthrough && u_sort.in_single.energy == marker)
      || (u_sort.drop && !u_sort.passthrough && u_sort.entry[0].energy == marker)
      || (u_sort.join_now && (u_sort.entry[0].energy == marker || u_sort.entry[1].energy == marker));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_seen <= 1'b0;
      marker_gone <= 1'b0;
    end else begin
      if (in_valid && in_energy == marker) begin
        marker_seen <= 1'b1;
      end
      if (marker_late || marker_out || marker_taken) begin
        marker_gone <= 1'b1;
      end
    end
  end

  always_comb begin
    assume (!(in_valid && in_energy == marker) || !marker_seen);
  end

  always_comb begin
    copies = 6'(u_sort.in_valid && u_sort.in_single.energy == marker) + 6'(marker_out);
    for (int i = 0; i < DEPTH; i++) begin
      copies += 6'(u_sort.entry_valid[i] && u_sort.entry[i].energy == marker);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  p_monotonic :
  assert property (@(posedge clk)
      !rst_n || !sorted.valid || !last_seen_valid || time_le(last_seen, sorted.data.single.ts));

  p_watermark_advances :
  assert property (@(posedge clk)
      !rst_n || !sorted.valid || !sorted.data.wm || !last_seen_valid
      || time_lt(last_seen, sorted.data.single.ts));

  p_single_once :
  assert property (@(posedge clk)
      !rst_n || !marker_seen || 7'(copies) + 7'(marker_gone) == 7'd1);

  p_single_outcome :
  assert property (@(posedge clk)
      !rst_n || !u_sort.in_valid || (u_sort.late ^ u_sort.insert)
      || (u_sort.release_now && !u_sort.insert && !u_sort.late));

  p_early_releases :
  assert property (@(posedge clk) !rst_n || !u_sort.early || u_sort.release_now);

  p_packed :
  assert property (@(posedge clk)
      !rst_n || ((u_sort.entry_valid + 1'b1) & u_sort.entry_valid) == '0);

  p_no_overfill :
  assert property (@(posedge clk)
      !rst_n || !u_sort.insert || u_sort.release_now || !u_sort.entry_valid[DEPTH-1]);

  // ---------------------------------------------------------------------------
  // Scatter recovery
  // ---------------------------------------------------------------------------
  // The pair rule of the two oldest entries, from the free limits.
  logic [BLOCK_W-1:0] opener_block;
  logic [BLOCK_W-1:0] candidate_block;
  time_t              pair_gap;
  logic [ENERGY_W:0]  pair_sum;
  logic               partner;
  logic               plain_partial;
  logic               plain_partial_q;

  assign opener_block    = u_sort.entry[0].crystal[LOCAL_XTAL_W-1:XTAL_W];
  assign candidate_block = u_sort.entry[1].crystal[LOCAL_XTAL_W-1:XTAL_W];
  assign pair_gap        = u_sort.entry[1].ts - u_sort.entry[0].ts;
  assign pair_sum        = (ENERGY_W + 1)'(u_sort.entry[0].energy)
      + (ENERGY_W + 1)'(u_sort.entry[1].energy);

  assign partner = u_sort.entry_valid[1] && u_sort.entry_partial[1]
      && opener_block != candidate_block
      && (adjacency[opener_block][candidate_block] || adjacency[candidate_block][opener_block])
      && pair_gap <= (time_t'(window) << FRAC_W)
      && pair_sum >= (ENERGY_W + 1)'(e_low) && pair_sum <= (ENERGY_W + 1)'(e_high);

  // a partial leaving in this clock without a join
  assign plain_partial = u_sort.release_now && !u_sort.join_now
      && (u_sort.passthrough ? u_sort.in_partial : u_sort.entry_partial[0]);

  always_ff @(posedge clk) begin
    plain_partial_q <= rst_n && plain_partial;
  end

  // A valid check holds the rule of the entries in place, which makes the
  // two properties after it inductive.
  p_check_holds :
  assert property (@(posedge clk)
      !rst_n || (u_sort.check_valid ? u_sort.entry_valid[0]
      && u_sort.pair_join == (u_sort.entry_partial[0] && partner) : !u_sort.pair_join));

  p_join_when_partner :
  assert property (@(posedge clk)
      !rst_n || !(u_sort.release_now && !u_sort.passthrough && u_sort.entry_valid[0]
      && u_sort.entry_partial[0] && u_sort.check_valid && partner) || u_sort.join_now);

  p_join_pair :
  assert property (@(posedge clk)
      !rst_n || !u_sort.join_now || (u_sort.entry_valid[0] && u_sort.entry_partial[0]
      && u_sort.check_valid && partner));

  p_partial_not_single :
  assert property (@(posedge clk)
      !rst_n || !plain_partial_q || !sorted.valid || sorted.data.wm);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_marker_out :
  cover property (@(posedge clk) rst_n && marker_out);

  c_marker_late :
  cover property (@(posedge clk) rst_n && marker_late);

  c_watermark :
  cover property (@(posedge clk) rst_n && sorted.valid && sorted.data.wm && last_seen_valid);

  c_join :
  cover property (@(posedge clk) rst_n && u_sort.join_now);

  c_unpaired :
  cover property (@(posedge clk) rst_n && u_sort.drop && u_sort.entry_valid[1]);

endmodule
