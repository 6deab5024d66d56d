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
    input logic [ ENERGY_W-1:0] in_energy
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
  logic [        15:0] latency;
  logic [        15:0] interval;
  logic [ENERGY_W-1:0] marker;

  always_ff @(posedge clk) begin
    latency  <= latency;
    interval <= interval;
    marker   <= marker;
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
  logic     idle;

  assign singles.valid        = in_valid;
  assign singles.data.ts      = coarse_to_time(now - in_age) | time_t'(in_frac);
  assign singles.data.crystal = in_crystal;
  assign singles.data.layer   = in_layer;
  assign singles.data.energy  = in_energy;

  brg_sort u_sort (
      .clk           (clk),
      .rst_n         (rst_n),
      .cg_open       (1'b1),
      .test_cg_en    (1'b0),
      .cfg           (cfg),
      .cmd           (cmd),
      .now           (now),
      .singles       (singles),
      .sorted        (sorted),
      .inc_sort_late (inc_late),
      .inc_sort_early(inc_early),
      .idle          (idle)
  );

  // ---------------------------------------------------------------------------
  // Input constraints
  // ---------------------------------------------------------------------------
  // Singles reach the sorter a bounded time after their timestamp, and a time
  // load is accepted only while the sorter and its source are idle.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (latency <= 16'(LATENCY_MAX));
    assume (interval <= 16'(INTERVAL_MAX));
    assume (in_age <= COARSE_W'(AGE_MAX));
    assume (in_frac < FRAC_W'(4));
    assume (in_crystal == '0);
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
  // must sit in exactly one place until it leaves once, as a beat or as late.
  logic       marker_seen;
  logic       marker_gone;
  logic [5:0] copies;
  logic       marker_late;
  logic       marker_out;

  assign marker_late = u_sort.in_valid && u_sort.in_single.energy == marker && u_sort.late;
  assign marker_out  = sorted.valid && !sorted.data.wm && sorted.data.single.energy == marker;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_seen <= 1'b0;
      marker_gone <= 1'b0;
    end else begin
      if (in_valid && in_energy == marker) begin
        marker_seen <= 1'b1;
      end
      if (marker_late || marker_out) begin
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
  // Reachability
  // ---------------------------------------------------------------------------
  c_marker_out :
  cover property (@(posedge clk) rst_n && marker_out);

  c_marker_late :
  cover property (@(posedge clk) rst_n && marker_late);

  c_watermark :
  cover property (@(posedge clk) rst_n && sorted.valid && sorted.data.wm && last_seen_valid);

endmodule
