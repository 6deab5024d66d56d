// =============================================================================
// brg_live_checker.sv : RAM, FIFO, count and handshake checks for brg_live
// =============================================================================

module brg_live_checker
  import brg_pkg::*;
#(
    parameter int WORDS = LT_WORDS,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              run,
    input coarse_t           now,
    input logic              merged_valid,
    input logic              merged_local,
    input logic [ADDR_W-1:0] merged_index,
    input logic              live_valid,
    input logic [LM_W-1:0]   live_word,
    input logic              live_expired,
    input logic              live_ready,
    input cnt_inc_t          inc_lt_frames,
    input cnt_inc_t          inc_lt_saturated,
    input cnt_inc_t          inc_lt_drop,
    input logic              idle,
    // count RAM and its requests
    input logic              ram_en,
    input logic              ram_we,
    input logic [ADDR_W-1:0] ram_addr,
    input logic              read_request,
    input logic              write_request,
    // operations and passes
    input logic              increment_issue,
    input logic [ADDR_W-1:0] increment_addr,
    input logic              increment_parity,
    input logic              sweep_issue,
    input logic [ADDR_W-1:0] sweep_addr,
    input logic              op_busy,
    input logic              forward,
    input logic              clearing,
    input logic              sweep_busy,
    input logic              sweep_waiting,
    input logic              sweep_parity,
    input logic              sweep_stop,
    // crystal FIFO
    input logic              fifo_push,
    input logic              fifo_pop,
    input logic              fifo_full,
    input logic              fifo_empty,
    input logic              push_parity,
    // measurement
    input logic              measuring,
    input logic              waiting,
    input logic              gate_enable,
    input logic              activity
);

  localparam int COUNT_MAX = (1 << LT_COUNT_W) - 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic local_single;

  assign local_single = merged_valid && merged_local;

  // ---------------------------------------------------------------------------
  // Count RAM
  // ---------------------------------------------------------------------------
  a_ram_one_access :
  assert property (!(read_request && write_request))
  else $error("count RAM read and written in one clock");

  a_ram_enable_in_work :
  assert property (ram_en |-> op_busy || clearing || sweep_busy)
  else $error("count RAM enabled outside an operation, a sweep or the clearing pass");

  a_ram_clear_writes :
  assert property (clearing && ram_en |-> ram_we)
  else $error("count RAM read during the clearing pass");

  // ---------------------------------------------------------------------------
  // Crystal FIFO
  // ---------------------------------------------------------------------------
  a_fifo_push_full :
  assert property (local_single && fifo_full && !fifo_pop && measuring |-> !fifo_push
                   ##1 inc_lt_drop != '0)
  else $error("single pushed into a full crystal FIFO or not counted as dropped");

  a_fifo_pop_empty :
  assert property (fifo_pop |-> !fifo_empty)
  else $error("crystal FIFO popped while empty");

  // ---------------------------------------------------------------------------
  // Singles book-keeping
  // ---------------------------------------------------------------------------
  // Every local single seen while a measurement is open or waits must come
  // out as exactly one increment or one LT_DROP count.
  longint singles_in;
  longint increments_out;
  longint drops_out;
  int     in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      singles_in     <= 0;
      increments_out <= 0;
      drops_out      <= 0;
    end else begin
      if (local_single && (measuring || waiting)) singles_in <= singles_in + 1;
      if (increment_issue) increments_out <= increments_out + 1;
      drops_out <= drops_out + longint'(inc_lt_drop);
    end
  end

  assign in_flight = int'(singles_in - increments_out - drops_out);

  a_singles_bounded :
  assert property (in_flight >= 0 && in_flight <= LT_FIFO_DEPTH + 2)
  else $error("singles in %0d, increments %0d, drops %0d", singles_in, increments_out, drops_out);

  a_singles_counted :
  assert property (idle |-> in_flight == 0)
  else $error("idle with %0d local singles neither counted nor dropped", in_flight);

  a_no_count_unmeasured :
  assert property (!measuring && !waiting && !op_busy && fifo_empty |-> inc_lt_drop == '0
                   || $past(local_single))
  else $error("LT_DROP counted with no measurement");

  // ---------------------------------------------------------------------------
  // Sweep against new counts
  // ---------------------------------------------------------------------------
  a_no_count_swept_parity :
  assert property (fifo_push && (sweep_busy || sweep_waiting) |-> push_parity != sweep_parity)
  else $error("a count entered parity %0d while its sweep runs or waits", sweep_parity);

  a_sweep_after_increments :
  assert property (sweep_issue |-> fifo_empty || !fifo_pop)
  else $error("sweep took the RAM from a waiting increment");

  // ---------------------------------------------------------------------------
  // Count reference
  // ---------------------------------------------------------------------------
  // Both counts of every word follow the increments in issue order, and a
  // sweep takes the swept parity's count in its own issue clock. The pair
  // words must carry exactly the counts taken, and once a sweep has ended
  // its parity must be zero in every word, read or not. This is the
  // simulation form of the proof of formal/brg_live.sby.
  int          counts   [2][WORDS];
  int          taken    [WORDS];
  logic        was_taken[WORDS];
  int          saturated_taken;
  int          saturated_counted;
  logic        taken_parity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WORDS; i++) begin
        counts[0][i]  <= 0;
        counts[1][i]  <= 0;
        was_taken[i]  <= 1'b0;
      end
      saturated_taken   <= 0;
      saturated_counted <= 0;
    end else begin
      saturated_counted <= saturated_counted + int'(inc_lt_saturated);
      if (increment_issue && counts[increment_parity][increment_addr] < COUNT_MAX) begin
        counts[increment_parity][increment_addr] <= counts[increment_parity][increment_addr] + 1;
      end
      if (sweep_issue) begin
        taken[sweep_addr]                <= counts[sweep_parity][sweep_addr];
        was_taken[sweep_addr]            <= 1'b1;
        taken_parity                     <= sweep_parity;
        counts[sweep_parity][sweep_addr] <= 0;
        if (counts[sweep_parity][sweep_addr] == COUNT_MAX) saturated_taken <= saturated_taken + 1;
      end
      if (live_moved && is_trailer) begin
        for (int i = 0; i < WORDS; i++) was_taken[i] <= 1'b0;
      end
    end
  end

  logic live_moved;
  logic is_pair;
  logic is_trailer;
  logic [LT_PAIR_W-1:0] pair_index;
  int   pair_even;
  int   pair_odd;

  assign live_moved = live_valid && (live_ready || live_expired);
  assign is_pair    = live_word[63:62] == LM_TAG && live_word[61:58] == TAG_PAIR;
  assign is_trailer = live_word[63:62] == LM_TAG && live_word[61:58] == TAG_FRAME
      && live_word[LT_TRAILER_BIT];
  assign pair_index = live_word[LT_PAIR_LSB+:LT_PAIR_W];
  assign pair_even  = int'(live_word[LT_COUNT_W-1:0]);
  assign pair_odd   = int'(live_word[LT_ODD_LSB+:LT_COUNT_W]);

  a_pair_counts :
  assert property (live_moved && is_pair |-> int'(pair_index) * 2 + 1 < WORDS
                   && was_taken[2*pair_index] && was_taken[2*pair_index+1]
                   && taken[2*pair_index] == pair_even && taken[2*pair_index+1] == pair_odd
                   && (pair_even != 0 || pair_odd != 0))
  else $error("pair word %0d holds %0d and %0d, the sweep read %0d and %0d", pair_index,
              pair_even, pair_odd, taken[2*pair_index], taken[2*pair_index+1]);

  function automatic int parity_total(input logic parity);
    int total = 0;
    for (int i = 0; i < WORDS; i++) total += counts[parity][i];
    return total;
  endfunction

  a_swept_parity_zero :
  assert property (live_moved && is_trailer |-> parity_total(taken_parity) == 0)
  else $error("counts of parity %0d left after its sweep, %0d in all", taken_parity,
              parity_total(taken_parity));

  a_saturated_counted :
  assert property (live_moved && is_trailer |=> saturated_counted == saturated_taken)
  else $error("LT_SATURATED %0d, counts read at the limit %0d", saturated_counted,
              saturated_taken);

  // ---------------------------------------------------------------------------
  // Live handshake
  // ---------------------------------------------------------------------------
  a_live_hold :
  assert property (live_valid && !live_ready && !live_expired |=> live_valid
                   && $stable(live_word))
  else $error("live word changed before list mode took it");

  a_live_known :
  assert property (live_valid |-> !$isunknown(live_word));

  a_live_tag :
  assert property (live_valid |-> live_word[63:62] == LM_TAG
                   && live_word[61:58] inside {TAG_FRAME, TAG_DEAD, TAG_PAIR})
  else $error("live word %h is not a live-time tag", live_word);

  a_frames_one :
  assert property (inc_lt_frames <= cnt_inc_t'(1));

  // ---------------------------------------------------------------------------
  // Quiet at idle traffic
  // ---------------------------------------------------------------------------
  // With RUN set and neither singles, dead amounts, frame boundaries nor a
  // sweep, the core clock gate stays closed.
  a_gate_quiet :
  assert property (gate_enable |-> activity)
  else $error("live-time core gate open without activity");

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  c_live_forward :
  cover property (forward);

  c_live_increment_then_sweep :
  cover property (increment_issue ##1 sweep_issue && sweep_addr == $past(increment_addr));

  c_live_sweep_held :
  cover property (sweep_busy && live_valid && !live_ready && !live_expired);

  c_live_deadline_drop :
  cover property (live_valid && live_expired && !live_ready);

  c_live_drain_stop :
  cover property (sweep_busy && sweep_stop);

  c_live_waiting :
  cover property (waiting && !measuring);

  c_live_saturated :
  cover property (inc_lt_saturated != '0);

  c_live_clear_single :
  cover property (clearing && local_single);

  c_live_run_idle :
  cover property (run && measuring && !gate_enable);

endmodule
