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
    input logic          [    SKEW_W-1:0] join_skew,
    input logic          [    TIME_W-1:0] join_hit,
    input logic                           out_valid,
    input time_t                          out_ts,
    input logic                           out_partial
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int SEG_WORDS = TBL_WALK_DESC_BASE;
  localparam int SEG_LAST = WALK_SEGS - 1;
  localparam int WALK_MAX = 2 ** (WALK_VALUE_W - 1) - 1;
  localparam int WALK_MIN = -(2 ** (WALK_VALUE_W - 1));

  // ---------------------------------------------------------------------------
  // Table shadow
  // ---------------------------------------------------------------------------
  // The table keeps its contents through reset, so the shadow does too. An
  // entry counts as known from its first write.
  logic [WALK_WORD_W-1:0] shadow_word [TBL_WALK_SIZE];
  logic                   shadow_known[TBL_WALK_SIZE];

  initial begin
    for (int entry = 0; entry < TBL_WALK_SIZE; entry++) begin
      shadow_known[entry] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tbl_req && tbl_we && tbl_sel == TBL_WALK && int'(tbl_addr) < TBL_WALK_SIZE) begin
      shadow_word[tbl_addr]  <= tbl_wdata[WALK_WORD_W-1:0];
      shadow_known[tbl_addr] <= 1'b1;
    end
  end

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
  int     offset;
  int     shift;
  int     quotient;
  int     segment;
  int     position;
  int     start;
  int     rise;
  int     walk_sum;
  int     walk;
  int     correction;
  longint product;
  logic   join_walk;
  logic   below;
  logic   past;
  logic   in_curve;
  logic   saturated;
  logic   table_known;
  time_t  expected_ts;

  assign join_walk = sent[JOIN_LATENCY-1] && join_record.status == EV_OK && walk_enable;

  always_comb begin
    int desc_entry;
    int seg_entry;
    desc_entry = TBL_WALK_DESC_BASE + int'(join_record.block);
    offset     = int'(join_record.sum) - int'(shadow_word[desc_entry][WALK_BASE_LSB+:WALK_BASE_W]);
    shift      = int'(shadow_word[desc_entry][WALK_SHIFT_LSB+:WALK_SHIFT_W]);
    quotient   = offset >>> shift;
    below      = offset < 0;
    past       = quotient > SEG_LAST;
    in_curve   = !below && !past;
    if (below) begin
      segment  = 0;
      position = 0;
    end else if (past) begin
      segment  = SEG_LAST;
      position = (1 << shift) - 1;
    end else begin
      segment  = quotient;
      position = offset % (1 << shift);
    end
    seg_entry   = int'(join_record.block) * WALK_SEGS + segment;
    start       = int'($signed(shadow_word[seg_entry][WALK_W_LSB+:WALK_VALUE_W]));
    rise        = int'($signed(shadow_word[seg_entry][WALK_D_LSB+:WALK_VALUE_W]));
    product     = longint'(rise) * longint'(position);
    walk_sum    = start + int'(product >>> shift);
    saturated   = walk_sum > WALK_MAX || walk_sum < WALK_MIN;
    walk        = (walk_sum > WALK_MAX) ? WALK_MAX : (walk_sum < WALK_MIN) ? WALK_MIN : walk_sum;
    correction  = int'($signed(join_skew)) + (join_walk ? walk : 0);
    table_known = !join_walk || (shadow_known[desc_entry] && shadow_known[seg_entry]);
    expected_ts = join_hit - TIME_W'(correction);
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
        "single at 0x%0h, expected hit less SKEW and WALK 0x%0h",
        out_ts,
        $past(
            expected_ts, OUTPUT_LATENCY
        )
    );

  // ---------------------------------------------------------------------------
  // Setting and table held while records are in flight
  // ---------------------------------------------------------------------------
  a_walk_enable_stable :
  assert property (busy |-> $stable(walk_enable))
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
  cover property (join_walk && in_curve && shift > 0 && position == (1 << shift) - 1);
  c_walk_negative_d :
  cover property (join_walk && rise < 0);
  c_walk_saturated :
  cover property (join_walk && saturated);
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
    .join_skew  (join_record.skew),
    .join_hit   (join_entries[match_slot]),
    .out_valid  (singles.valid),
    .out_ts     (singles.data.ts),
    .out_partial(singles.partial)
);

// -----------------------------------------------------------------------------
// Walk register loads
// -----------------------------------------------------------------------------

module brg_match_walk_load_checker
  import brg_pkg::*;
#(
    parameter int NUM_AT = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              walk_enable,
    input logic              event_valid,
    input logic              event_ok,
    input logic              event_load,
    input logic [NUM_AT-1:0] walk_stage,
    input logic              seg_en,
    input logic              seg_table,
    input logic              table_req,
    input logic              table_ack
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_walk_load_ok :
  assert property (event_load |-> event_valid && event_ok && walk_enable)
  else $error("walk registers loaded without an ok record and WALK_EN");

  for (genvar stage = 0; stage < NUM_AT; stage++) begin : g_stage
    a_walk_stage_ok :
    assert property (walk_stage[stage] |-> $past(event_valid && event_ok && walk_enable, stage + 1))
    else $error("walk stage %0d loads without an ok record and WALK_EN", stage);
  end

  a_walk_segment_read :
  assert property (seg_en |-> seg_table || walk_stage[0])
  else $error("segment array read outside a walk record or table access");

  a_walk_table_ack :
  assert property (table_req |-> ##[1:TBL_MAX_LATENCY] table_ack)
  else $error("WALK table request without an answer");

  a_walk_ack_cause :
  assert property (table_ack |-> $past(table_req, 2))
  else $error("WALK table answer without a request");

endmodule

bind brg_match_walk brg_match_walk_load_checker #(
    .NUM_AT(NUM_AT)
) u_walk_load_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .walk_enable(walk_enable),
    .event_valid(event_valid),
    .event_ok   (event_ok),
    .event_load (event_load),
    .walk_stage (walk_stage),
    .seg_en     (seg_en),
    .seg_table  (seg_table),
    .table_req  (table_req),
    .table_ack  (table_ack)
);
