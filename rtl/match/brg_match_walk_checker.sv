// =============================================================================
// brg_match_walk_checker.sv : time-walk timestamps, loads and table checks
// =============================================================================

module brg_match_walk_checker
  import brg_pkg::*;
#(
    parameter int JOIN_LATENCY   = 4,
    parameter int OUTPUT_LATENCY = 3
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           walk_enable,
    input logic                           in_valid,
    input energy_event_t                  in_data,
    input logic                           busy,
    input logic                           tbl_req,
    input logic                           tbl_we,
    input logic          [ TBL_SEL_W-1:0] tbl_sel,
    input logic          [TBL_ADDR_W-1:0] tbl_addr,
    input logic          [TBL_DATA_W-1:0] tbl_wdata,
    input logic                           tbl_ack,
    input logic          [TBL_DATA_W-1:0] tbl_rdata,
    input logic          [    SKEW_W-1:0] join_skew,
    input logic          [HIT_TIME_W-1:0] join_hit,
    input logic                           out_valid,
    input time_t                          out_ts,
    input logic                           out_partial
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  localparam int SEG_WORDS = TBL_WALK_DESC_BASE;
  localparam int SEG_LAST = WALK_SEGS - 1;
  localparam int WALK16_MAX = 2 ** (WALK16_W - 1) - 1;
  localparam int WALK16_MIN = -(2 ** (WALK16_W - 1));
  localparam int FINE_SCALE = 2 ** FINE_EXTRA_W;

  // ---------------------------------------------------------------------------
  // Table shadow
  // ---------------------------------------------------------------------------
  // The table keeps its contents through reset, so the shadow does too. An
  // entry counts as known from its first write. A write reaches the shadow at
  // its ack, and a reset before the ack drops the entry, because the write may
  // or may not have been taken.
  logic [WALK_WORD_W-1:0] shadow_word [TBL_WALK_SIZE];
  logic                   shadow_known[TBL_WALK_SIZE];
  logic                   write_pending;
  logic [ TBL_ADDR_W-1:0] write_addr;
  logic [WALK_WORD_W-1:0] write_word;

  initial begin
    for (int entry = 0; entry < TBL_WALK_SIZE; entry++) begin
      shadow_known[entry] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (write_pending) shadow_known[write_addr] <= 1'b0;
      write_pending <= 1'b0;
    end else if (tbl_req && tbl_we && tbl_sel == TBL_WALK && int'(tbl_addr) < TBL_WALK_SIZE) begin
      write_pending <= 1'b1;
      write_addr    <= tbl_addr;
      write_word    <= tbl_wdata[WALK_WORD_W-1:0];
    end else if (tbl_ack && write_pending) begin
      shadow_word[write_addr]  <= write_word;
      shadow_known[write_addr] <= 1'b1;
      write_pending            <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Read-back
  // ---------------------------------------------------------------------------
  localparam logic [TBL_DATA_W-1:0] DESC_FIELDS =
      TBL_DATA_W'(((2 ** WALK_BASE_W - 1) << WALK_BASE_LSB) |
                  ((2 ** WALK_SHIFT_W - 1) << WALK_SHIFT_LSB));

  logic                  read_pending;
  logic [TBL_ADDR_W-1:0] read_addr;
  logic [TBL_DATA_W-1:0] read_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else if (tbl_req) begin
      read_pending <= !tbl_we && tbl_sel == TBL_WALK;
    end else if (tbl_ack) begin
      read_pending <= 1'b0;
    end
    if (tbl_req) begin
      read_addr <= tbl_addr;
    end
  end

  assign read_expected = (int'(read_addr) >= TBL_WALK_DESC_BASE) ?
      TBL_DATA_W'(shadow_word[read_addr]) & DESC_FIELDS : TBL_DATA_W'(shadow_word[read_addr]);

  a_walk_readback :
  assert property (tbl_ack && read_pending && shadow_known[read_addr] |-> tbl_rdata == read_expected)
  else
    $error(
        "WALK entry %0d reads 0x%0h, written 0x%0h",
        $sampled(
            read_addr
        ),
        $sampled(
            tbl_rdata
        ),
        $sampled(
            read_expected
        )
    );

  // ---------------------------------------------------------------------------
  // Record at the join
  // ---------------------------------------------------------------------------
  logic          [JOIN_LATENCY-1:0] sent;
  energy_event_t                    join_record;

  brg_delay_checker #(
      .LATENCY(JOIN_LATENCY),
      .WIDTH  ($bits(energy_event_t))
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .sent     (sent),
      .sent_last(join_record)
  );

  // ---------------------------------------------------------------------------
  // Reference correction
  // ---------------------------------------------------------------------------
  int                      u;
  int                      shift;
  int                      quotient;
  int                      segment;
  int                      position;
  int                      start;
  int                      rise;
  int                      walk;
  longint                  product;
  longint                  half;
  longint                  walk_sum;
  longint                  correction;
  logic                    join_walk;
  logic                    below;
  logic                    past;
  logic                    in_curve;
  logic                    saturated;
  logic                    saturated_low;
  logic                    slope_tie;
  logic                    time_tie;
  logic                    table_known;
  logic   [HIT_TIME_W-1:0] fine_sum;
  time_t                   expected_ts;

  assign join_walk = sent[JOIN_LATENCY-1] && join_record.status == EV_OK && walk_enable;

  // u = S256 - 256 WALK_BASE, k and f from u >> (s + 8), then
  // WALK16 = sat20(16 W[k] + ((D[k] f + 2^(s + 3)) >>> (s + 4)))
  always_comb begin
    int desc_entry;
    int seg_entry;
    int base;
    int drop;
    desc_entry = TBL_WALK_DESC_BASE + int'(join_record.block);
    base       = int'(shadow_word[desc_entry][WALK_BASE_LSB+:WALK_BASE_W]);
    shift      = int'(shadow_word[desc_entry][WALK_SHIFT_LSB+:WALK_SHIFT_W]);
    u          = int'(join_record.walk_sum) - base * (2 ** LANE_FRAC_W);
    quotient   = u >>> (shift + LANE_FRAC_W);
    below      = u < 0;
    past       = quotient > SEG_LAST;
    in_curve   = !below && !past;
    if (below) begin
      segment  = 0;
      position = 0;
    end else if (past) begin
      segment  = SEG_LAST;
      position = (1 << (shift + LANE_FRAC_W)) - 1;
    end else begin
      segment  = quotient;
      position = u % (1 << (shift + LANE_FRAC_W));
    end
    seg_entry     = int'(join_record.block) * WALK_SEGS + segment;
    start         = int'($signed(shadow_word[seg_entry][WALK_W_LSB+:WALK_VALUE_W]));
    rise          = int'($signed(shadow_word[seg_entry][WALK_D_LSB+:WALK_VALUE_W]));
    product       = longint'(rise) * longint'(position);
    drop          = shift + LANE_FRAC_W - FINE_EXTRA_W;
    half          = longint'(1) <<< (drop - 1);
    walk_sum      = longint'(start) * FINE_SCALE + ((product + half) >>> drop);
    saturated     = walk_sum > WALK16_MAX || walk_sum < WALK16_MIN;
    saturated_low = walk_sum < WALK16_MIN;
    slope_tie     = ((product + half) & (2 * half - 1)) == 0;
    walk          = int'(walk_sum);
    if (walk_sum > WALK16_MAX) walk = WALK16_MAX;
    if (walk_sum < WALK16_MIN) walk = WALK16_MIN;
    correction  = longint'($signed(join_skew)) * FINE_SCALE + (join_walk ? longint'(walk) : 0);
    table_known = !join_walk || (shadow_known[desc_entry] && shadow_known[seg_entry]);
    fine_sum    = join_hit - HIT_TIME_W'(correction) + HIT_TIME_W'(FINE_SCALE / 2);
    expected_ts = fine_sum[HIT_TIME_W-1:FINE_EXTRA_W];
    time_tie    = fine_sum[FINE_EXTRA_W-1:0] == '0;
  end

  // ---------------------------------------------------------------------------
  // Timestamp
  // ---------------------------------------------------------------------------
  a_walk_table_loaded :
  assert property (join_walk |-> table_known)
  else $error("WALK_EN set with a WALK entry never written for block %0d", join_record.block);

  a_walk_timestamp :
  assert property (out_valid |-> out_ts == $past(expected_ts, OUTPUT_LATENCY))
  else
    $error(
        "single at 0x%0h, expected 0x%0h from hit, SKEW and WALK16",
        $sampled(
            out_ts
        ),
        $past(
            expected_ts, OUTPUT_LATENCY
        )
    );

  // ---------------------------------------------------------------------------
  // Setting and table held while records are in flight
  // ---------------------------------------------------------------------------
  a_walk_enable_stable :
  assert property ($past(rst_n) && busy |-> $stable(walk_enable))
  else $error("WALK_EN changed with records in the matcher");

  a_walk_table_quiet :
  assert property (tbl_req && tbl_sel == TBL_WALK |-> !busy && !in_valid)
  else $error("WALK table access with records in the matcher");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_walk_below :
  cover property (join_walk && below);
  c_walk_past :
  cover property (join_walk && past);
  c_walk_shift0 :
  cover property (join_walk && shift == 0);
  c_walk_shift15 :
  cover property (join_walk && shift == WALK_SEGS - 1);
  c_walk_f_zero :
  cover property (join_walk && in_curve && position == 0);
  c_walk_f_max :
  cover property (join_walk && in_curve && position == (1 << (shift + LANE_FRAC_W)) - 1);
  c_walk_negative_d :
  cover property (join_walk && rise < 0);
  c_walk_saturated :
  cover property (join_walk && saturated);
  c_walk_saturated_low :
  cover property (join_walk && saturated_low);
  c_walk_slope_tie :
  cover property (join_walk && in_curve && slope_tie);
  c_walk_time_tie :
  cover property (out_valid && $past(join_walk && time_tie, OUTPUT_LATENCY));
  c_walk_off :
  cover property (out_valid && !walk_enable);
  c_walk_partial :
  cover property (out_valid && out_partial && walk_enable);

endmodule

bind brg_match brg_match_walk_checker u_match_walk_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .walk_enable(cfg.walk_enable),
    .in_valid   (energies.valid),
    .in_data    (energies.data),
    .busy       (|stage_valid),
    .tbl_req    (tbl.req),
    .tbl_we     (tbl.we),
    .tbl_sel    (tbl.sel),
    .tbl_addr   (tbl.addr),
    .tbl_wdata  (tbl.wdata),
    .tbl_ack    (tbl.ack),
    .tbl_rdata  (tbl.rdata),
    .join_skew  (join_record.skew),
    .join_hit   (join_entries[match_slot]),
    .out_valid  (singles.valid),
    .out_ts     (singles.data.ts),
    .out_partial(singles.partial)
);
