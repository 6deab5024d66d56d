// =============================================================================
// brg_coinc_checker.sv : stream and pair order checks of a comparator
// =============================================================================

module brg_coinc_checker
  import brg_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               clear,
    input logic                               beat_valid,
    input mbeat_t                             beat,
    input logic    [            SECTOR_W-1:0] sector_id,
    input logic                               pair_valid,
    input pair_t                              pair,
    input logic                               wm_valid,
    input time_t                              wm,
    input logic    [$clog2(GROUP_SIZE+1)-1:0] count,
    input logic                               held_valid,
    input logic                               group_open,
    input logic                               opens,
    input logic                               joins,
    input logic                               closes,
    input single_t                            arriving,
    input logic                               arriving_local
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q || clear);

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
      last_time  <= beat.single.ts;
    end
  end

  a_beat_spacing :
  assert property (beat_valid |=> !beat_valid)
  else $error("comparator beats on consecutive clocks");

  a_beat_order :
  assert property (beat_valid && last_valid |-> time_le(last_time, beat.single.ts))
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
  assert property (pair_valid && wm_valid |-> time_le(wm, pair.ts))
  else $error("pair written after a watermark beyond its time");

  // Locality is read from the crystal address, which is only sound while local
  // singles carry SECTOR_ID and import singles another sector. The check stops
  // at the first beat that breaks this, such as an import of a local crystal.
  logic sectors_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sectors_kept <= 1'b1;
    end else if (beat_valid && !beat.wm
                 && (beat.origin == '0) != (beat.single.crystal[CRYSTAL_W-1-:SECTOR_W] == sector_id)) begin
      sectors_kept <= 1'b0;
    end
  end

  a_one_local :
  assert property (pair_valid && sectors_kept |-> (pair.crystal_a[CRYSTAL_W-1-:SECTOR_W] == sector_id)
                                  != (pair.crystal_b[CRYSTAL_W-1-:SECTOR_W] == sector_id))
  else $error("pair crystals %0h and %0h do not have exactly one local member",
              pair.crystal_a, pair.crystal_b);

  a_pair_then_mark :
  assert property (pair_valid |=> clear || (wm_valid && time_lt($past(pair.ts), wm)))
  else $error("closing watermark not after the pair");

  a_mark_monotonic :
  assert property ($past(rst_n) && wm_valid && $past(wm_valid) |-> time_le($past(wm), wm))
  else $error("comparator watermark went back");

  // ---------------------------------------------------------------------------
  // Pair members
  // ---------------------------------------------------------------------------
  // The checker keeps whole singles of the group, so a pair must name two of
  // them with their crystal, energy and layer, in crystal order.
  localparam int COUNT_W = $clog2(GROUP_SIZE + 1);

  single_t [GROUP_SIZE-1:0] shadow;
  logic    [GROUP_SIZE-1:0] shadow_local;
  single_t [GROUP_SIZE-1:0] closed;
  logic    [GROUP_SIZE-1:0] closed_local;
  logic    [   COUNT_W-1:0] closed_count;

  always_ff @(posedge clk) begin
    for (int i = 0; i < GROUP_SIZE; i++) begin
      if ((opens && i == 0) || (joins && COUNT_W'(i) == count)) begin
        shadow[i]       <= arriving;
        shadow_local[i] <= arriving_local;
      end
    end
    if (closes) begin
      closed       <= shadow;
      closed_local <= shadow_local;
      closed_count <= count;
    end
  end

  logic [GROUP_SIZE-1:0] match_a;
  logic [GROUP_SIZE-1:0] match_b;

  always_comb begin
    for (int i = 0; i < GROUP_SIZE; i++) begin
      match_a[i] = COUNT_W'(i) < closed_count && closed[i].crystal == pair.crystal_a
                && closed[i].energy == pair.energy_a && closed[i].layer == pair.layer_a;
      match_b[i] = COUNT_W'(i) < closed_count && closed[i].crystal == pair.crystal_b
                && closed[i].energy == pair.energy_b && closed[i].layer == pair.layer_b;
    end
  end

  a_pair_members :
  assert property (pair_valid |-> match_a != '0 && match_b != '0)
  else $error("pair %0h layer %0d and %0h layer %0d are not members of the closed group",
              pair.crystal_a, pair.layer_a, pair.crystal_b, pair.layer_b);

  a_pair_crystal_order :
  assert property (pair_valid |-> pair.crystal_a < pair.crystal_b
                                  || (pair.crystal_a == pair.crystal_b
                                      && (match_a & closed_local) != '0
                                      && (match_b & ~closed_local) != '0))
  else $error("pair member A %0h is not the lower crystal or the local one", pair.crystal_a);

endmodule

bind brg_coinc_window brg_coinc_checker u_coinc_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .beat_valid    (beat_valid),
    .beat          (beat),
    .sector_id     (sector_id),
    .pair_valid    (pair_valid),
    .pair          (pair),
    .wm_valid      (wm_valid),
    .wm            (wm),
    .count         (count),
    .held_valid    (held_valid),
    .group_open    (group_open),
    .opens         (opens),
    .joins         (joins),
    .closes        (closes),
    .arriving      (s2_single),
    .arriving_local(s2_local)
);
