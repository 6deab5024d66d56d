// =============================================================================
// brg_match_walk.sv : time-walk correction and its table
// =============================================================================

module brg_match_walk
  import brg_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   cg_open,
    input  logic                   test_cg_en,
    input  logic                   walk_enable,
    input  logic                   event_valid,
    input  logic                   event_ok,
    input  logic [    BLOCK_W-1:0] event_block,
    input  logic [ANGER_SUM_W-1:0] event_sum,
    input  logic [     SKEW_W-1:0] join_skew,
    output logic [ WALK_SUM_W-1:0] correction,
    input  logic                   table_req,
    input  logic                   table_we,
    input  logic [ TBL_ADDR_W-1:0] table_addr,
    input  logic [ TBL_DATA_W-1:0] table_wdata,
    output logic                   table_ack,
    output logic [ TBL_DATA_W-1:0] table_rdata,
    output logic                   busy
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int SEG_WORDS = TBL_WALK_DESC_BASE;
  localparam int SEG_ADDR_W = $clog2(SEG_WORDS);
  localparam int WALK_ADDR_W = $clog2(TBL_WALK_SIZE);
  localparam int SEG_LAST = WALK_SEGS - 1;

  // walk stages, aligned with the record stages of brg_match
  localparam int AT_CENTRE = 0;
  localparam int AT_COMPARE = 1;
  localparam int AT_JOIN = 2;
  localparam int NUM_AT = AT_JOIN + 1;

  typedef logic [WALK_SHIFT_W-1:0] shift_t;
  typedef logic [WALK_POS_W-1:0] position_t;

  logic [NUM_AT-1:0] walk_stage;
  logic              event_load;
  logic              table_access;
  logic              walk_active;
  logic              walk_gclk;

  assign event_load  = event_valid && event_ok && walk_enable;
  assign walk_active = event_load || (|walk_stage) || table_req || table_access || table_ack;

  // Walk records and table accesses only, so the matcher's traffic with
  // WALK_EN clear does not clock these registers.
  brg_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (walk_active || cg_open),
      .test_enable(test_cg_en),
      .gclk       (walk_gclk)
  );

  always_ff @(posedge walk_gclk) begin
    if (!rst_n) begin
      walk_stage <= '0;
    end else begin
      walk_stage <= {walk_stage[NUM_AT-2:0], event_load};
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------
  logic   [ NUM_BLOCKS-1:0][WALK_BASE_W-1:0] desc_base;
  shift_t [ NUM_BLOCKS-1:0]                  desc_shift;

  // ---------------------------------------------------------------------------
  // Offset and clamp flags
  // ---------------------------------------------------------------------------
  logic   [   WALK_U_W-1:0]                  offset_next;
  shift_t                                    shift_next;
  logic                                      below_next;
  logic                                      past_next;
  logic   [WALK_BASE_W-1:0]                  centre_offset;
  shift_t                                    centre_shift;
  logic                                      centre_below;
  logic                                      centre_past;
  logic   [    BLOCK_W-1:0]                  centre_block;

  assign shift_next  = desc_shift[event_block];
  assign offset_next = {1'b0, event_sum} - {1'b0, desc_base[event_block]};
  assign below_next  = offset_next[WALK_U_W-1];

  // past the last segment when a bit at or above s + 4 is set
  always_comb begin
    past_next = 1'b0;
    for (int bit_index = WALK_SEG_W; bit_index < WALK_BASE_W; bit_index++) begin
      if (bit_index >= int'(shift_next) + WALK_SEG_W) begin
        past_next = past_next || offset_next[bit_index];
      end
    end
    past_next = past_next && !below_next;
  end

  always_ff @(posedge walk_gclk) begin
    if (event_load) begin
      centre_offset <= offset_next[WALK_BASE_W-1:0];
      centre_shift  <= shift_next;
      centre_below  <= below_next;
      centre_past   <= past_next;
      centre_block  <= event_block;
    end
  end

  // ---------------------------------------------------------------------------
  // Segment and position
  // ---------------------------------------------------------------------------
  logic      [WALK_SEG_W-1:0] quotient;
  position_t                  position_mask;
  logic      [WALK_SEG_W-1:0] segment;
  position_t                  position_next;
  position_t                  compare_position;
  shift_t                     compare_shift;

  assign quotient      = WALK_SEG_W'(centre_offset >> centre_shift);
  assign position_mask = position_t'((WALK_BASE_W'(1) << centre_shift) - 1'b1);

  always_comb begin
    if (centre_below) begin
      segment       = '0;
      position_next = '0;
    end else if (centre_past) begin
      segment       = WALK_SEG_W'(SEG_LAST);
      position_next = position_mask;
    end else begin
      segment       = quotient;
      position_next = position_t'(centre_offset) & position_mask;
    end
  end

  always_ff @(posedge walk_gclk) begin
    if (walk_stage[AT_CENTRE]) begin
      compare_position <= position_next;
      compare_shift    <= centre_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------
  logic                   access_we;
  logic [WALK_ADDR_W-1:0] access_addr;
  logic [WALK_WORD_W-1:0] access_wdata;
  logic                   access_desc;
  logic [    BLOCK_W-1:0] access_block;
  logic [ TBL_DATA_W-1:0] desc_rdata;
  logic                   table_busy;

  always_ff @(posedge walk_gclk) begin
    if (!rst_n) begin
      table_access <= 1'b0;
      table_ack    <= 1'b0;
    end else begin
      table_access <= table_req;
      table_ack    <= table_access;
    end
  end

  always_ff @(posedge walk_gclk) begin
    if (table_req) begin
      access_we    <= table_we;
      access_addr  <= table_addr[WALK_ADDR_W-1:0];
      access_wdata <= table_wdata[WALK_WORD_W-1:0];
    end
  end

  assign access_desc  = access_addr >= WALK_ADDR_W'(TBL_WALK_DESC_BASE);
  assign access_block = access_addr[BLOCK_W-1:0];

  always_ff @(posedge walk_gclk) begin
    if (table_access && access_desc && access_we) begin
      desc_base[access_block]  <= access_wdata[WALK_BASE_LSB+:WALK_BASE_W];
      desc_shift[access_block] <= access_wdata[WALK_SHIFT_LSB+:WALK_SHIFT_W];
    end
  end

  // descriptor read-back, other bits zero
  always_ff @(posedge walk_gclk) begin
    if (table_access && access_desc && !access_we) begin
      desc_rdata                               <= '0;
      desc_rdata[WALK_BASE_LSB+:WALK_BASE_W]   <= desc_base[access_block];
      desc_rdata[WALK_SHIFT_LSB+:WALK_SHIFT_W] <= desc_shift[access_block];
    end
  end

  assign table_busy = table_access || table_ack;

  // ---------------------------------------------------------------------------
  // Segment words
  // ---------------------------------------------------------------------------
  logic                   seg_en;
  logic                   seg_we;
  logic [ SEG_ADDR_W-1:0] seg_addr;
  logic [WALK_WORD_W-1:0] seg_rdata;
  logic                   seg_table;
  logic                   seg_gclk;

  assign seg_table = table_access && !access_desc;
  assign seg_en    = walk_stage[AT_CENTRE] || seg_table;
  assign seg_we    = seg_table && access_we;
  assign seg_addr  = seg_table ? SEG_ADDR_W'(access_addr) : {centre_block, segment};

  // The 4,096 flops of the array take a clock only when they are read or
  // written, so the matcher's own clock does not reach them at load with
  // WALK_EN clear.
  brg_clock_gate u_segment_gate (
      .clk        (clk),
      .enable     (seg_en || cg_open),
      .test_enable(test_cg_en),
      .gclk       (seg_gclk)
  );

  brg_ram_sp #(
      .DEPTH(SEG_WORDS),
      .WIDTH(WALK_WORD_W)
  ) u_segments (
      .clk        (seg_gclk),
      .en         (seg_en),
      .we         (seg_we),
      .addr       (seg_addr),
      .read_fields(1'b1),
      .wdata      (access_wdata),
      .rdata      (seg_rdata)
  );

  assign table_rdata = access_desc ? desc_rdata : TBL_DATA_W'(seg_rdata);

  // ---------------------------------------------------------------------------
  // Slope product
  // ---------------------------------------------------------------------------
  // The segment word and the position only load for walk records, so the
  // multiplier inputs hold still otherwise.
  logic signed [  WALK_VALUE_W-1:0] seg_start;
  logic signed [  WALK_VALUE_W-1:0] seg_rise;
  logic signed [WALK_PRODUCT_W-1:0] rise_wide;
  logic signed [WALK_PRODUCT_W-1:0] position_wide;
  logic signed [WALK_PRODUCT_W-1:0] product_next;
  logic signed [WALK_PRODUCT_W-1:0] join_product;
  logic signed [  WALK_VALUE_W-1:0] join_start;
  shift_t                           join_shift;

  assign seg_start     = seg_rdata[WALK_W_LSB+:WALK_VALUE_W];
  assign seg_rise      = seg_rdata[WALK_D_LSB+:WALK_VALUE_W];
  assign rise_wide     = WALK_PRODUCT_W'(seg_rise);
  assign position_wide = WALK_PRODUCT_W'(compare_position);
  assign product_next  = rise_wide * position_wide;

  always_ff @(posedge walk_gclk) begin
    if (walk_stage[AT_COMPARE]) begin
      join_product <= product_next;
      join_start   <= seg_start;
      join_shift   <= compare_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------
  localparam logic signed [WALK_SUM_W-1:0] WALK_MAX = WALK_SUM_W'(2 ** (WALK_VALUE_W - 1) - 1);
  localparam logic signed [WALK_SUM_W-1:0] WALK_MIN = -WALK_SUM_W'(2 ** (WALK_VALUE_W - 1));

  logic signed [WALK_PRODUCT_W-1:0] slope_wide;
  logic signed [  WALK_VALUE_W-1:0] slope;
  logic signed [    WALK_SUM_W-1:0] walk_sum;
  logic signed [  WALK_VALUE_W-1:0] walk;
  logic signed [    WALK_SUM_W-1:0] skew_wide;

  // |D * f| < 2^15 * 2^s, so the floored quotient fits the value width
  assign slope_wide = join_product >>> join_shift;
  assign slope      = WALK_VALUE_W'(slope_wide);
  assign walk_sum   = WALK_SUM_W'(join_start) + WALK_SUM_W'(slope);

  always_comb begin
    if (walk_sum > WALK_MAX) begin
      walk = WALK_VALUE_W'(WALK_MAX);
    end else if (walk_sum < WALK_MIN) begin
      walk = WALK_VALUE_W'(WALK_MIN);
    end else begin
      walk = WALK_VALUE_W'(walk_sum);
    end
  end

  assign skew_wide = WALK_SUM_W'($signed(join_skew));
  assign correction = walk_stage[AT_JOIN] ? skew_wide + WALK_SUM_W'(walk) : skew_wide;

  assign busy = (|walk_stage) || table_busy;

  logic unused_inputs;

  assign unused_inputs = ^{table_addr, table_wdata, slope_wide};

endmodule
