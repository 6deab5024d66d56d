// =============================================================================
// brg_match_walk.sv : time-walk correction and its table
// =============================================================================

module brg_match_walk
  import brg_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  cg_open,
    input  logic                  test_cg_en,
    input  logic                  walk_enable,
    input  logic                  event_valid,
    input  logic                  event_ok,
    input  logic [   BLOCK_W-1:0] event_block,
    input  logic [  WALK_S_W-1:0] event_sum,
    output logic [  WALK16_W-1:0] walk16,
    input  logic                  table_req,
    input  logic                  table_we,
    input  logic [TBL_ADDR_W-1:0] table_addr,
    input  logic [TBL_DATA_W-1:0] table_wdata,
    output logic                  table_ack,
    output logic [TBL_DATA_W-1:0] table_rdata,
    output logic                  busy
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
  typedef logic [LANE_FRAC_W-1:0] fraction_t;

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
  logic   [NUM_BLOCKS-1:0][WALK_BASE_W-1:0] desc_base;
  shift_t [NUM_BLOCKS-1:0]                  desc_shift;

  // ---------------------------------------------------------------------------
  // Offset and clamp flags
  // ---------------------------------------------------------------------------
  // The offset is kept in whole units of S, u >> 8, and the eight fraction
  // bits of u, which are those of S256, travel beside it.
  localparam int UNITS_W = WALK_BASE_W + 1;

  logic      [ANGER_SUM_W-1:0] sum_units;
  fraction_t                   sum_fraction;
  logic      [    UNITS_W-1:0] offset_next;
  shift_t                      shift_next;
  logic                        below_next;
  logic                        past_next;
  logic      [WALK_BASE_W-1:0] centre_offset;
  fraction_t                   centre_fraction;
  shift_t                      centre_shift;
  logic                        centre_below;
  logic                        centre_past;
  logic      [    BLOCK_W-1:0] centre_block;

  assign sum_units    = event_sum[WALK_S_W-1:LANE_FRAC_W];
  assign sum_fraction = event_sum[LANE_FRAC_W-1:0];
  assign shift_next   = desc_shift[event_block];
  assign offset_next  = {1'b0, sum_units} - {1'b0, desc_base[event_block]};
  assign below_next   = offset_next[UNITS_W-1];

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
      centre_offset   <= offset_next[WALK_BASE_W-1:0];
      centre_fraction <= sum_fraction;
      centre_shift    <= shift_next;
      centre_below    <= below_next;
      centre_past     <= past_next;
      centre_block    <= event_block;
    end
  end

  // ---------------------------------------------------------------------------
  // Segment and position
  // ---------------------------------------------------------------------------
  // the slope is shifted by s + 3 first and by the last bit after its round
  localparam int SLOPE_SHIFT = LANE_FRAC_W - FINE_EXTRA_W - 1;
  localparam int SCALE_W = $clog2(2 ** WALK_SHIFT_W + SLOPE_SHIFT);

  typedef logic [SCALE_W-1:0] scale_t;

  logic      [ WALK_SEG_W-1:0] quotient;
  logic      [WALK_BASE_W-1:0] unit_mask;
  logic      [ WALK_SEG_W-1:0] segment;
  position_t                   position_next;
  position_t                   compare_position;
  scale_t                      compare_scale;

  assign quotient  = WALK_SEG_W'(centre_offset >> centre_shift);
  assign unit_mask = (WALK_BASE_W'(1) << centre_shift) - 1'b1;

  always_comb begin
    if (centre_below) begin
      segment       = '0;
      position_next = '0;
    end else if (centre_past) begin
      segment       = WALK_SEG_W'(SEG_LAST);
      position_next = position_t'({unit_mask, {LANE_FRAC_W{1'b1}}});
    end else begin
      segment       = quotient;
      position_next = position_t'({centre_offset & unit_mask, centre_fraction});
    end
  end

  always_ff @(posedge walk_gclk) begin
    if (walk_stage[AT_CENTRE]) begin
      compare_position <= position_next;
      compare_scale    <= scale_t'(centre_shift) + scale_t'(SLOPE_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------
  logic                     access_we;
  logic   [WALK_ADDR_W-1:0] access_addr;
  logic   [WALK_WORD_W-1:0] access_wdata;
  logic                     access_desc;
  logic   [    BLOCK_W-1:0] access_block;
  logic   [WALK_BASE_W-1:0] read_base;
  shift_t                   read_shift;
  logic   [ TBL_DATA_W-1:0] desc_rdata;
  logic                     table_busy;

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

  // descriptor read-back
  always_ff @(posedge walk_gclk) begin
    if (table_access && access_desc && !access_we) begin
      read_base  <= desc_base[access_block];
      read_shift <= desc_shift[access_block];
    end
  end

  always_comb begin
    desc_rdata                               = '0;
    desc_rdata[WALK_BASE_LSB+:WALK_BASE_W]   = read_base;
    desc_rdata[WALK_SHIFT_LSB+:WALK_SHIFT_W] = read_shift;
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
  logic signed [      WALK_POS_W:0] position_signed;
  logic signed [WALK_PRODUCT_W-1:0] rise_wide;
  logic signed [WALK_PRODUCT_W-1:0] position_wide;
  logic signed [WALK_PRODUCT_W-1:0] product_next;
  logic signed [WALK_PRODUCT_W-1:0] join_product;
  logic signed [  WALK_VALUE_W-1:0] join_start;
  scale_t                           join_scale;

  assign seg_start       = seg_rdata[WALK_W_LSB+:WALK_VALUE_W];
  assign seg_rise        = seg_rdata[WALK_D_LSB+:WALK_VALUE_W];
  assign position_signed = {1'b0, compare_position};
  assign rise_wide       = WALK_PRODUCT_W'(seg_rise);
  assign position_wide   = WALK_PRODUCT_W'(position_signed);
  assign product_next    = rise_wide * position_wide;

  always_ff @(posedge walk_gclk) begin
    if (walk_stage[AT_COMPARE]) begin
      join_product <= product_next;
      join_start   <= seg_start;
      join_scale   <= compare_scale;
    end
  end

  // ---------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------
  // The slope and 32 W are summed in 1/32 LSB with a carry in of one, and the
  // last shift then rounds the slope half up and adds 16 W in one adder.
  localparam int SLOPE_W = WALK16_W + 1;
  localparam int RAW_W = SLOPE_W + 1;
  localparam logic signed [SLOPE_W-1:0] WALK16_MAX = SLOPE_W'(2 ** (WALK16_W - 1) - 1);
  localparam logic signed [SLOPE_W-1:0] WALK16_MIN = -SLOPE_W'(2 ** (WALK16_W - 1));

  logic signed [WALK_PRODUCT_W-1:0] slope_wide;
  logic signed [       SLOPE_W-1:0] slope_fine;
  logic signed [       SLOPE_W-1:0] start_fine;
  logic signed [         RAW_W-1:0] raw_fine;
  logic signed [       SLOPE_W-1:0] walk_raw;
  logic signed [      WALK16_W-1:0] walk_value;

  // |D f| < 2^(s + 23), so the slope fits 21 bits after the first shift
  assign slope_wide = join_product >>> join_scale;
  assign slope_fine = SLOPE_W'(slope_wide);
  assign start_fine = {join_start, (FINE_EXTRA_W + 1)'(0)};
  assign raw_fine   = RAW_W'(slope_fine) + RAW_W'(start_fine) + RAW_W'(1);
  assign walk_raw   = SLOPE_W'(raw_fine >>> 1);

  always_comb begin
    if (walk_raw > WALK16_MAX) begin
      walk_value = WALK16_W'(WALK16_MAX);
    end else if (walk_raw < WALK16_MIN) begin
      walk_value = WALK16_W'(WALK16_MIN);
    end else begin
      walk_value = WALK16_W'(walk_raw);
    end
  end

  // Anything but a walk record at the join gives 0, so the data registers of
  // these stages, which have no reset, never reach a timestamp with WALK_EN
  // clear.
  assign walk16 = walk_stage[AT_JOIN] ? walk_value : '0;

  assign busy   = (|walk_stage) || table_busy;

  logic unused_inputs;

  assign unused_inputs = ^{table_addr, table_wdata, slope_wide, raw_fine[0]};

endmodule
