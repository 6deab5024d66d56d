// =============================================================================
// brg_pe_peak.sv : peak output pick and baseline correction
// =============================================================================

module brg_pe_peak
  import brg_pkg::*;
  import brg_pe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // accumulated outputs
    input logic                                      out_valid,
    input logic                                      out_final,
    input logic signed [NUM_CHANNELS-1:0][ACC_W-1:0] acc,

    // trigger context and its kernel
    input  baselines_t                baseline,
    input  logic signed [ SUMH_W-1:0] sumh,
    input  logic        [SHIFT_W-1:0] shift,
    output logic                      context_pop,

    // corrected lanes
    output logic       result_push,
    output pe_result_t result,
    output logic       busy
);

  typedef logic signed [NUM_CHANNELS-1:0][ACC_W-1:0] lanes_t;

  // ---------------------------------------------------------------------------
  // Four-lane sum
  // ---------------------------------------------------------------------------
  logic                         q1_valid;
  logic                         q1_final;
  lanes_t                       q1_acc;
  logic signed [LANE_SUM_W-1:0] q1_sum_low;
  logic signed [LANE_SUM_W-1:0] q1_sum_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q1_valid <= 1'b0;
    end else begin
      q1_valid <= out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      q1_final    <= out_final;
      q1_acc      <= acc;
      q1_sum_low  <= LANE_SUM_W'($signed(acc[0])) + LANE_SUM_W'($signed(acc[1]));
      q1_sum_high <= LANE_SUM_W'($signed(acc[2])) + LANE_SUM_W'($signed(acc[3]));
    end
  end

  logic                         q2_valid;
  logic                         q2_final;
  lanes_t                       q2_acc;
  logic signed [LANE_SUM_W-1:0] q2_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q2_valid <= 1'b0;
    end else begin
      q2_valid <= q1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (q1_valid) begin
      q2_final <= q1_final;
      q2_acc   <= q1_acc;
      q2_sum   <= q1_sum_low + q1_sum_high;
    end
  end

  // ---------------------------------------------------------------------------
  // Peak, ties to the earliest output
  // ---------------------------------------------------------------------------
  logic                         best_valid;
  logic signed [LANE_SUM_W-1:0] best_sum;
  lanes_t                       best_acc;
  logic                         take;
  logic                         handover;

  assign take     = !best_valid || (q2_sum > best_sum);
  assign handover = q2_valid && q2_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_valid <= 1'b0;
    end else if (q2_valid) begin
      best_valid <= !q2_final;
    end
  end

  always_ff @(posedge clk) begin
    if (q2_valid && take && !q2_final) begin
      best_sum <= q2_sum;
      best_acc <= q2_acc;
    end
  end

  // ---------------------------------------------------------------------------
  // Correction, one lane per clock
  // ---------------------------------------------------------------------------
  localparam int LANE_IDX_W = CHANNEL_W;

  lanes_t                       corr_acc;
  baselines_t                   corr_baseline;
  logic signed [    SUMH_W-1:0] corr_sumh;
  logic        [   SHIFT_W-1:0] corr_shift;
  logic                         lane_active;
  logic        [LANE_IDX_W-1:0] lane;

  assign context_pop = handover;

  always_ff @(posedge clk) begin
    if (handover) begin
      corr_acc      <= take ? q2_acc : best_acc;
      corr_baseline <= baseline;
      corr_sumh     <= sumh;
      corr_shift    <= shift;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_active <= 1'b0;
      lane        <= '0;
    end else if (handover) begin
      lane_active <= 1'b1;
      lane        <= '0;
    end else if (lane_active) begin
      lane <= lane + 1'b1;
      if (lane == LANE_IDX_W'(NUM_CHANNELS - 1)) begin
        lane_active <= 1'b0;
      end
    end
  end

  // operand registers, loaded only for a lane in service
  logic                         x0_valid;
  logic                         x0_last;
  logic signed [BASELINE_W-1:0] x0_offset_baseline;
  logic signed [    SUMH_W-1:0] x0_sumh;
  logic signed [     ACC_W-1:0] x0_acc;
  logic        [   SHIFT_W-1:0] x0_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x0_valid <= 1'b0;
      x0_last  <= 1'b0;
    end else begin
      x0_valid <= lane_active;
      x0_last  <= lane_active && (lane == LANE_IDX_W'(NUM_CHANNELS - 1));
    end
  end

  // baseline - 32768 in 12.4 is the baseline with its top bit inverted
  always_ff @(posedge clk) begin
    if (lane_active) begin
      x0_offset_baseline <= {
        ~corr_baseline[lane][BASELINE_W-1], corr_baseline[lane][BASELINE_W-2:0]
      };
      x0_sumh <= corr_sumh;
      x0_acc <= $signed(corr_acc[lane]);
      x0_shift <= corr_shift;
    end
  end

  // partial products on the two halves of SUMH
  logic                      x1_valid;
  logic                      x1_last;
  logic signed [ CORR_W-1:0] x1_product_low;
  logic signed [ CORR_W-1:0] x1_product_high;
  logic signed [  ACC_W-1:0] x1_acc;
  logic        [SHIFT_W-1:0] x1_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x1_valid <= 1'b0;
      x1_last  <= 1'b0;
    end else begin
      x1_valid <= x0_valid;
      x1_last  <= x0_last;
    end
  end

  always_ff @(posedge clk) begin
    if (x0_valid) begin
      x1_product_low  <= CORR_W'(x0_offset_baseline * $signed({1'b0, x0_sumh[SUMH_LO_W-1:0]}));
      x1_product_high <= CORR_W'(x0_offset_baseline * $signed(x0_sumh[SUMH_LO_W+:SUMH_HI_W]));
      x1_acc          <= x0_acc;
      x1_shift        <= x0_shift;
    end
  end

  // baseline term
  logic                      x2_valid;
  logic                      x2_last;
  logic signed [ CORR_W-1:0] x2_correction;
  logic signed [  ACC_W-1:0] x2_acc;
  logic        [SHIFT_W-1:0] x2_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x2_valid <= 1'b0;
      x2_last  <= 1'b0;
    end else begin
      x2_valid <= x1_valid;
      x2_last  <= x1_last;
    end
  end

  always_ff @(posedge clk) begin
    if (x1_valid) begin
      x2_correction <= (x1_product_high <<< SUMH_LO_W) + x1_product_low;
      x2_acc        <= x1_acc;
      x2_shift      <= x1_shift;
    end
  end

  // corrected lane before scaling, low half and its borrow first
  localparam int DIFF_LO_W = DIFF_W / 2;
  localparam int DIFF_HI_W = DIFF_W - DIFF_LO_W;

  logic signed [   DIFF_W-1:0] minuend;
  logic signed [   DIFF_W-1:0] subtrahend;
  logic                        x3_valid;
  logic                        x3_last;
  logic        [  DIFF_LO_W:0] x3_low;
  logic        [DIFF_HI_W-1:0] x3_minuend_high;
  logic        [DIFF_HI_W-1:0] x3_subtrahend_high;
  logic        [  SHIFT_W-1:0] x3_shift;

  assign minuend    = DIFF_W'(x2_acc) <<< BASE_FRAC_W;
  assign subtrahend = DIFF_W'(x2_correction);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x3_valid <= 1'b0;
      x3_last  <= 1'b0;
    end else begin
      x3_valid <= x2_valid;
      x3_last  <= x2_last;
    end
  end

  always_ff @(posedge clk) begin
    if (x2_valid) begin
      x3_low             <= {1'b0, minuend[DIFF_LO_W-1:0]} - {1'b0, subtrahend[DIFF_LO_W-1:0]};
      x3_minuend_high    <= minuend[DIFF_W-1:DIFF_LO_W];
      x3_subtrahend_high <= subtrahend[DIFF_W-1:DIFF_LO_W];
      x3_shift           <= x2_shift;
    end
  end

  logic                      x4_valid;
  logic                      x4_last;
  logic signed [ DIFF_W-1:0] x4_diff;
  logic        [SHIFT_W-1:0] x4_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x4_valid <= 1'b0;
      x4_last  <= 1'b0;
    end else begin
      x4_valid <= x3_valid;
      x4_last  <= x3_last;
    end
  end

  always_ff @(posedge clk) begin
    if (x3_valid) begin
      x4_diff <= {
        x3_minuend_high - x3_subtrahend_high - DIFF_HI_W'(x3_low[DIFF_LO_W]), x3_low[DIFF_LO_W-1:0]
      };
      x4_shift <= x3_shift;
    end
  end

  // shift, clamp at zero, saturate
  // The lane keeps eight bits below its floor. (x4_diff << 8) >>> (shift + 4)
  // equals (x4_diff << 4) >>> shift, so the barrel shift takes SHIFT alone.
  localparam int FRAC_LEFT_W = LANE_FRAC_W - BASE_FRAC_W;
  localparam int SCALED_W = DIFF_W + FRAC_LEFT_W;
  localparam int WHOLE_W = SCALED_W - LANE_FRAC_W;

  localparam logic signed [WHOLE_W-1:0] LANE_MAX = WHOLE_W'(2 ** LANE_E_W - 1);

  logic signed [    SCALED_W-1:0]               scaled;
  logic signed [     WHOLE_W-1:0]               whole;
  logic        [    LANE_E_W-1:0]               lane_value;
  logic        [ LANE_FRAC_W-1:0]               lane_frac;
  logic                                         clamped;
  logic        [  FRAC_SUM_W-1:0]               frac_sum;
  logic        [  FRAC_SUM_W-1:0]               frac_sum_raw;
  logic        [  FRAC_SUM_W-1:0]               frac_total;
  logic        [NUM_CHANNELS-2:0][LANE_E_W-1:0] lane_values;

  assign scaled    = $signed({x4_diff, {FRAC_LEFT_W{1'b0}}}) >>> x4_shift;
  assign whole     = scaled[SCALED_W-1:LANE_FRAC_W];
  assign lane_frac = scaled[LANE_FRAC_W-1:0];

  always_comb begin
    if (whole < 0) begin
      lane_value = '0;
      clamped    = 1'b1;
    end else if (whole > LANE_MAX) begin
      lane_value = '1;
      clamped    = 1'b1;
    end else begin
      lane_value = LANE_E_W'(whole);
      clamped    = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (x4_valid) begin
      lane_values <= {lane_value, lane_values[NUM_CHANNELS-2:1]};
    end
  end

  // fraction sum of the lanes so far, cleared with the last lane
  // The sum is formed before the clamp is known, so the adder runs beside the
  // saturation compare rather than after it.
  assign frac_sum_raw = frac_sum + FRAC_SUM_W'(lane_frac);
  assign frac_total   = clamped ? frac_sum : frac_sum_raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frac_sum <= '0;
    end else if (x4_valid) begin
      frac_sum <= x4_last ? '0 : frac_total;
    end
  end

  assign result_push = x4_valid && x4_last;
  assign result = '{lane: {lane_value, lane_values}, frac_sum: frac_total};
  assign busy        = q1_valid || q2_valid || best_valid || lane_active || x0_valid || x1_valid
                       || x2_valid || x3_valid || x4_valid;

endmodule
