// =============================================================================
// brg_coinc_window_formal.sv : proof harness of one window comparator
// =============================================================================

module brg_coinc_window_formal
  import brg_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 beat_valid,
    input logic                 beat_wm,
    input logic [          5:0] beat_step,
    input logic [   FRAC_W-1:0] beat_frac,
    input logic [ ORIGIN_W-1:0] beat_origin,
    input logic                 beat_owned,
    input logic [CRYSTAL_W-1:0] beat_crystal,
    input logic                 beat_layer
);

  localparam int COUNT_W = $clog2(GROUP_SIZE + 1);

  // The stream starts a few periods before the wrap, so windows cross it.
  localparam time_t START_TIME = coarse_to_time('1 - COARSE_W'(40));

  // ---------------------------------------------------------------------------
  // Symbolic configuration
  // ---------------------------------------------------------------------------
  // Registers without reset or input keep a free initial value for the whole
  // trace, which makes them symbolic constants.
  logic [   WINDOW_W-1:0] window;
  logic [NUM_SECTORS-1:0] fan;
  logic [   SECTOR_W-1:0] sector_id;

  always_ff @(posedge clk) begin
    window    <= window;
    fan       <= fan;
    sector_id <= sector_id;
  end

  // ---------------------------------------------------------------------------
  // Ordered input stream
  // ---------------------------------------------------------------------------
  logic   started = 1'b0;
  logic   spaced;
  time_t  stream_time;
  time_t  beat_time;
  mbeat_t beat;

  assign beat_time = {stream_time[TIME_W-1:FRAC_W] + COARSE_W'(beat_step), beat_frac};

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      stream_time <= START_TIME;
      spaced      <= 1'b1;
    end else begin
      spaced <= !beat_valid;
      if (beat_valid) begin
        stream_time <= beat_time;
      end
    end
  end

  always_comb begin
    beat.wm             = beat_wm;
    beat.single.ts      = beat_time;
    beat.single.crystal = beat_crystal;
    beat.single.layer   = beat_layer && !beat_wm;
    beat.single.energy  = '0;
    beat.origin         = beat_wm ? '0 : beat_origin;
    beat.owned          = beat_owned && !beat_wm && beat_origin != '0;
  end

  // Beats come at most every other clock in time order, local singles carry
  // the local sector and import singles another one.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (window >= WINDOW_W'(1) && window <= WINDOW_W'(GROUP_SIZE));
    assume (!beat_valid || spaced);
    assume (beat_step != '0 || beat_frac >= stream_time[FRAC_W-1:0]);
    assume (beat_step <= 6'(GROUP_SIZE + 2));
    assume (!(beat_origin == '0) || beat_crystal[CRYSTAL_W-1-:SECTOR_W] == sector_id);
    assume (beat_origin == '0 || beat_crystal[CRYSTAL_W-1-:SECTOR_W] != sector_id);
  end

  // ---------------------------------------------------------------------------
  // Comparator
  // ---------------------------------------------------------------------------
  logic                         pair_valid;
  pair_t                        pair;
  logic                         wm_valid;
  time_t                        wm;
  cnt_inc_t [COINC_NUM_CNT-1:0] inc;
  logic                         group_open;
  logic                         busy;

  brg_coinc_window u_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .cg_open   (1'b1),
      .test_cg_en(1'b0),
      .clear     (1'b0),
      .window    (window),
      .fan       (fan),
      .sector_id (sector_id),
      .beat_valid(beat_valid),
      .beat      (beat),
      .pair_valid(pair_valid),
      .pair      (pair),
      .wm_valid  (wm_valid),
      .wm        (wm),
      .inc       (inc),
      .group_open(group_open),
      .busy      (busy)
  );

  // ---------------------------------------------------------------------------
  // Previous outputs
  // ---------------------------------------------------------------------------
  logic  pair_q;
  time_t pair_time_q;
  logic  wm_valid_q;
  time_t wm_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_q     <= 1'b0;
      wm_valid_q <= 1'b0;
    end else begin
      pair_q     <= pair_valid;
      wm_valid_q <= wm_valid;
    end
    pair_time_q <= pair.ts;
    wm_q        <= wm;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic a_local;
  logic b_local;

  assign a_local = pair.crystal_a[CRYSTAL_W-1-:SECTOR_W] == sector_id;
  assign b_local = pair.crystal_b[CRYSTAL_W-1-:SECTOR_W] == sector_id;

  p_group_size :
  assert property (@(posedge clk) !rst_n || u_window.count <= COUNT_W'(GROUP_SIZE));

  p_open_count :
  assert property (@(posedge clk) !rst_n || group_open == (u_window.count != '0));

  p_held_pair :
  assert property (@(posedge clk) !rst_n || !u_window.held_valid || u_window.count >= 2);

  p_one_local :
  assert property (@(posedge clk) !rst_n || !pair_valid || (a_local != b_local));

  p_pair_not_behind :
  assert property (@(posedge clk) !rst_n || !pair_valid || !wm_valid || time_le(wm, pair.ts));

  p_pair_then_mark :
  assert property (@(posedge clk) !rst_n || !pair_q || (wm_valid && time_lt(pair_time_q, wm)));

  p_mark_monotonic :
  assert property (@(posedge clk) !rst_n || !wm_valid || !wm_valid_q || time_le(wm_q, wm));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_pair :
  cover property (@(posedge clk) rst_n && pair_valid);

  c_overflow :
  cover property (@(posedge clk) rst_n && u_window.overflows);

endmodule
