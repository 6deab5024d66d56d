// =============================================================================
// brg_coinc_window.sv : earliest-winner coincidence window comparator
// =============================================================================

module brg_coinc_window
  import brg_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         cg_open,
    input  logic                         test_cg_en,
    input  logic                         clear,
    input  logic     [     WINDOW_W-1:0] window,
    input  logic     [  NUM_SECTORS-1:0] fan,
    input  logic     [     SECTOR_W-1:0] sector_id,
    input  logic                         beat_valid,
    input  mbeat_t                       beat,
    output logic                         pair_valid,
    output pair_t                        pair,
    output logic                         wm_valid,
    output time_t                        wm,
    output cnt_inc_t [COINC_NUM_CNT-1:0] inc,
    output logic                         group_open,
    output logic     [ DELAY_HELD_W-1:0] held,
    output logic                         busy
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int MEMBER_W = $clog2(GROUP_SIZE);
  localparam int COUNT_W = $clog2(GROUP_SIZE + 1);
  localparam int SPAN_W = FRAC_W + WINDOW_W;
  localparam int DELTA_W = TOF_W + 1;

  typedef struct packed {
    time_t                ts;
    logic [CRYSTAL_W-1:0] crystal;
    logic                 layer;
    logic [ENERGY_W-1:0]  energy;
  } member_t;

  // ---------------------------------------------------------------------------
  // Group state
  // ---------------------------------------------------------------------------
  logic                     stage_clk;
  logic                     store_clk;
  time_t                    open_time;
  logic    [   COUNT_W-1:0] count;
  logic    [   COUNT_W-1:0] count_local;
  logic    [   COUNT_W-1:0] count_import;
  member_t [GROUP_SIZE-1:0] member;
  logic    [GROUP_SIZE-1:0] member_local;
  logic    [GROUP_SIZE-1:0] member_fan_ok;
  logic    [GROUP_SIZE-1:0] member_owned;
  logic                     held_valid;
  logic    [  MEMBER_W-1:0] held_first;
  logic                     held_owned;
  member_t                  held_a;
  member_t                  held_b;
  logic                     held_a_local;

  // ---------------------------------------------------------------------------
  // Stage 1: distance from the open time
  // ---------------------------------------------------------------------------
  logic                     s1_valid;
  mbeat_t                   s1_beat;
  time_t                    s1_delta;
  logic    [  SECTOR_W-1:0] s1_fan_index;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= beat_valid;
    end
  end

  always_ff @(posedge stage_clk) begin
    if (beat_valid) begin
      s1_beat <= beat;
    end
  end

  // The delta uses the open time before the beat ahead has set it. That is
  // safe only because input beats are at least two clocks apart.
  assign s1_delta     = s1_beat.single.ts - open_time;
  assign s1_fan_index = s1_beat.single.crystal[CRYSTAL_W-1-:SECTOR_W] - sector_id;

  // ---------------------------------------------------------------------------
  // Stage 2: membership and earliest winner
  // ---------------------------------------------------------------------------
  logic                 s2_valid;
  single_t              s2_single;
  logic                 s2_wm;
  logic                 s2_owned;
  logic                 s2_local;
  logic                 s2_fan_ok;
  logic                 s2_delta_high_zero;
  logic    [SPAN_W-1:0] s2_delta_low;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge stage_clk) begin
    if (s1_valid) begin
      s2_single          <= s1_beat.single;
      s2_wm              <= s1_beat.wm;
      s2_owned           <= s1_beat.owned;
      s2_local           <= (s1_beat.origin == '0);
      s2_fan_ok          <= fan[s1_fan_index];
      s2_delta_high_zero <= (s1_delta[TIME_W-1:SPAN_W] == '0);
      s2_delta_low       <= s1_delta[SPAN_W-1:0];
    end
  end

  logic                     in_window;
  logic                     is_single;
  logic                     joins;
  logic                     overflows;
  logic                     closes;
  logic                     opens;
  logic    [GROUP_SIZE-1:0] partner_ok;
  logic                     partner_found;
  logic    [  MEMBER_W-1:0] partner_index;
  logic                     take_pair;
  member_t                  arriving;

  assign in_window = group_open && s2_delta_high_zero && (s2_delta_low < {window, {FRAC_W{1'b0}}});
  assign is_single = !s2_wm;
  assign joins = s2_valid && is_single && in_window && (count != COUNT_W'(GROUP_SIZE));
  assign overflows = s2_valid && is_single && in_window && (count == COUNT_W'(GROUP_SIZE));
  assign closes = s2_valid && group_open && !in_window;
  assign opens = s2_valid && is_single && !in_window;

  assign arriving.ts = s2_single.ts;
  assign arriving.crystal = s2_single.crystal;
  assign arriving.layer = s2_single.layer;
  assign arriving.energy = s2_single.energy;

  // valid partners among held members
  always_comb begin
    for (int i = 0; i < GROUP_SIZE; i++) begin
      partner_ok[i] = (COUNT_W'(i) < count) && (member_local[i] != s2_local)
                    && (s2_local ? member_fan_ok[i] : s2_fan_ok);
    end
  end

  // earliest partner
  always_comb begin
    partner_found = 1'b0;
    partner_index = '0;
    for (int i = GROUP_SIZE - 1; i >= 0; i--) begin
      if (partner_ok[i]) begin
        partner_found = 1'b1;
        partner_index = MEMBER_W'(i);
      end
    end
  end

  assign take_pair = joins && partner_found && (!held_valid || (partner_index < held_first));

  // group registers
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      group_open   <= 1'b0;
      count        <= '0;
      count_local  <= '0;
      count_import <= '0;
      held_valid   <= 1'b0;
    end else if (opens) begin
      group_open   <= 1'b1;
      count        <= COUNT_W'(1);
      count_local  <= COUNT_W'(s2_local);
      count_import <= COUNT_W'(!s2_local);
      held_valid   <= 1'b0;
    end else if (closes) begin
      group_open   <= 1'b0;
      count        <= '0;
      count_local  <= '0;
      count_import <= '0;
      held_valid   <= 1'b0;
    end else if (joins) begin
      count        <= count + 1'b1;
      count_local  <= count_local + COUNT_W'(s2_local);
      count_import <= count_import + COUNT_W'(!s2_local);
      if (take_pair) begin
        held_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge store_clk) begin
    if (opens) begin
      open_time <= s2_single.ts;
    end
  end

  // member store
  always_ff @(posedge store_clk) begin
    if (opens || joins) begin
      for (int i = 0; i < GROUP_SIZE; i++) begin
        if ((opens && i == 0) || (joins && COUNT_W'(i) == count)) begin
          member[i]        <= arriving;
          member_local[i]  <= s2_local;
          member_fan_ok[i] <= s2_fan_ok;
          member_owned[i]  <= s2_owned;
        end
      end
    end
  end

  // held pair, first member earlier
  always_ff @(posedge store_clk) begin
    if (take_pair) begin
      held_first   <= partner_index;
      held_a       <= member[partner_index];
      held_a_local <= member_local[partner_index];
      held_b       <= arriving;
      held_owned   <= s2_local ? member_owned[partner_index] : s2_owned;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: close outcome and counters
  // ---------------------------------------------------------------------------
  logic                         s3_valid;
  logic                         s3_emit;
  logic                         close_emit;
  member_t                      s3_first;
  member_t                      s3_second;
  logic                         s3_first_local;
  time_t                        s3_open_time;
  time_t                        s3_wm;
  cnt_inc_t [COINC_NUM_CNT-1:0] outcome;

  assign close_emit = closes && held_valid && held_owned;

  always_comb begin
    outcome = '0;
    if (closes) begin
      if (held_valid) begin
        outcome[COINC_CNT_PAIRS]       = cnt_inc_t'(held_owned);
        outcome[COINC_CNT_ELSEWHERE]   = cnt_inc_t'(!held_owned);
        outcome[COINC_CNT_MULT_LOCAL]  = cnt_inc_t'(count_local - 1'b1);
        outcome[COINC_CNT_MULT_IMPORT] = cnt_inc_t'(count_import - 1'b1);
      end else begin
        outcome[COINC_CNT_UNP_LOCAL]  = cnt_inc_t'(count_local);
        outcome[COINC_CNT_UNP_IMPORT] = cnt_inc_t'(count_import);
      end
    end
    if (overflows) begin
      outcome[COINC_CNT_OVF_LOCAL]  = cnt_inc_t'(s2_local);
      outcome[COINC_CNT_OVF_IMPORT] = cnt_inc_t'(!s2_local);
    end
  end

  // The pair, elsewhere and overflow outcomes count one at most, so they are
  // registered as one bit and only the member counts take the full width.
  logic     pairs_q;
  logic     elsewhere_q;
  logic     overflow_local_q;
  logic     overflow_import_q;
  cnt_inc_t multiple_local_q;
  cnt_inc_t multiple_import_q;
  cnt_inc_t unpaired_local_q;
  cnt_inc_t unpaired_import_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s3_valid          <= 1'b0;
      s3_emit           <= 1'b0;
      pairs_q           <= 1'b0;
      elsewhere_q       <= 1'b0;
      overflow_local_q  <= 1'b0;
      overflow_import_q <= 1'b0;
      multiple_local_q  <= '0;
      multiple_import_q <= '0;
      unpaired_local_q  <= '0;
      unpaired_import_q <= '0;
    end else begin
      s3_valid          <= s2_valid;
      s3_emit           <= close_emit;
      pairs_q           <= outcome[COINC_CNT_PAIRS][0];
      elsewhere_q       <= outcome[COINC_CNT_ELSEWHERE][0];
      overflow_local_q  <= outcome[COINC_CNT_OVF_LOCAL][0];
      overflow_import_q <= outcome[COINC_CNT_OVF_IMPORT][0];
      multiple_local_q  <= outcome[COINC_CNT_MULT_LOCAL];
      multiple_import_q <= outcome[COINC_CNT_MULT_IMPORT];
      unpaired_local_q  <= outcome[COINC_CNT_UNP_LOCAL];
      unpaired_import_q <= outcome[COINC_CNT_UNP_IMPORT];
    end
  end

  always_comb begin
    inc                        = '0;
    inc[COINC_CNT_PAIRS]       = cnt_inc_t'(pairs_q);
    inc[COINC_CNT_ELSEWHERE]   = cnt_inc_t'(elsewhere_q);
    inc[COINC_CNT_MULT_LOCAL]  = multiple_local_q;
    inc[COINC_CNT_MULT_IMPORT] = multiple_import_q;
    inc[COINC_CNT_UNP_LOCAL]   = unpaired_local_q;
    inc[COINC_CNT_UNP_IMPORT]  = unpaired_import_q;
    inc[COINC_CNT_OVF_LOCAL]   = cnt_inc_t'(overflow_local_q);
    inc[COINC_CNT_OVF_IMPORT]  = cnt_inc_t'(overflow_import_q);
  end

  // stream watermark, held down to the open time
  always_ff @(posedge stage_clk) begin
    if (s2_valid) begin
      s3_wm <= opens ? s2_single.ts : (group_open && !closes) ? open_time : s2_single.ts;
    end
  end

  always_ff @(posedge store_clk) begin
    if (close_emit) begin
      s3_first       <= held_a;
      s3_second      <= held_b;
      s3_first_local <= held_a_local;
      s3_open_time   <= open_time;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: pair out, crystal order and TOF
  // ---------------------------------------------------------------------------
  logic                first_is_a;
  logic  [DELTA_W-1:0] delta_first;
  logic  [DELTA_W-1:0] delta_second;
  logic                s4_valid;
  time_t               s4_wm;

  // The local member is A when both crystal addresses are equal.
  assign first_is_a = (s3_first.crystal < s3_second.crystal)
                    || ((s3_first.crystal == s3_second.crystal) && s3_first_local);
  assign delta_first = s3_first.ts[DELTA_W-1:0] - s3_second.ts[DELTA_W-1:0];
  assign delta_second = s3_second.ts[DELTA_W-1:0] - s3_first.ts[DELTA_W-1:0];

  // A clear drops only what the comparator decides in its own clock. A pair
  // whose group closed a clock earlier has been counted, so it is still written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
      s4_valid   <= 1'b0;
    end else begin
      pair_valid <= s3_emit;
      s4_valid   <= s3_valid;
    end
  end

  always_ff @(posedge store_clk) begin
    if (s3_emit) begin
      pair.ts <= s3_open_time;
      if (first_is_a) begin
        pair.crystal_a <= s3_first.crystal;
        pair.crystal_b <= s3_second.crystal;
        pair.layer_a   <= s3_first.layer;
        pair.layer_b   <= s3_second.layer;
        pair.energy_a  <= s3_first.energy;
        pair.energy_b  <= s3_second.energy;
        pair.tof       <= TOF_W'(delta_first >> 1);
      end else begin
        pair.crystal_a <= s3_second.crystal;
        pair.crystal_b <= s3_first.crystal;
        pair.layer_a   <= s3_second.layer;
        pair.layer_b   <= s3_first.layer;
        pair.energy_a  <= s3_second.energy;
        pair.energy_b  <= s3_first.energy;
        pair.tof       <= TOF_W'(delta_second >> 1);
      end
    end
  end

  always_ff @(posedge stage_clk) begin
    if (s3_valid) begin
      s4_wm <= s3_wm;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: watermark out, one clock behind the pair
  // ---------------------------------------------------------------------------
  // The watermark behind a pair already under way is written even in a clear
  // clock, so the pair is never left without its closing watermark.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wm_valid <= 1'b0;
    end else if (s4_valid) begin
      wm_valid <= 1'b1;
    end else if (clear) begin
      wm_valid <= 1'b0;
    end
  end

  always_ff @(posedge stage_clk) begin
    if (s4_valid) begin
      wm <= s4_wm;
    end
  end

  // ---------------------------------------------------------------------------
  // Clock gates
  // ---------------------------------------------------------------------------
  // The stage data loads for a few clocks of each beat, and the members, the
  // held pair and the pair stages load only for singles and pairs. Each group
  // takes its own gate, so watermarks clock neither group for long.
  brg_clock_gate u_stage_gate (
      .clk        (clk),
      .enable     (beat_valid || s1_valid || s2_valid || s3_valid || s4_valid || !rst_n || cg_open),
      .test_enable(test_cg_en),
      .gclk       (stage_clk)
  );

  brg_clock_gate u_store_gate (
      .clk        (clk),
      .enable     (opens || joins || close_emit || s3_emit || !rst_n || cg_open),
      .test_enable(test_cg_en),
      .gclk       (store_clk)
  );

  // ---------------------------------------------------------------------------
  // Singles held
  // ---------------------------------------------------------------------------
  // The input stages hold at most one single, because beats are two clocks
  // apart.
  assign held = DELAY_HELD_W'(count) + DELAY_HELD_W'(s1_valid && !s1_beat.wm)
              + DELAY_HELD_W'(s2_valid && !s2_wm);

  assign busy = s1_valid || s2_valid || s3_valid || s4_valid || pair_valid;

endmodule
