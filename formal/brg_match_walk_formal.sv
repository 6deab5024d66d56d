// =============================================================================
// brg_match_walk_formal.sv : proof harness of the time-walk correction
// =============================================================================

module brg_match_walk_formal
  import brg_pkg::*;
(
    input logic                clk,
    input logic                neighbour_valid,
    input logic                neighbour_ok,
    input logic [ BLOCK_W-1:0] neighbour_block,
    input logic [WALK_S_W-1:0] neighbour_sum
);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // One fixed sequence: reset, the descriptor and the one segment word the
  // reference selects are written, the tracked record passes between two free
  // neighbours, and both entries are read back. Every other table word keeps
  // the free value it had at the start.
  localparam int STEP_W = 5;
  localparam int STEP_DESC_WRITE = 1;
  localparam int STEP_SEG_WRITE = 4;
  localparam int STEP_EVENT = 8;
  localparam int STEP_JOIN = STEP_EVENT + 3;
  localparam int STEP_DESC_READ = 13;
  localparam int STEP_SEG_READ = 16;
  localparam int STEP_ACK = 2;
  localparam int STEP_LAST = 20;

  logic [STEP_W-1:0] step = '0;

  always_ff @(posedge clk) begin
    if (step != STEP_W'(STEP_LAST)) begin
      step <= step + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Free constants
  // ---------------------------------------------------------------------------
  logic [     BLOCK_W-1:0] block;
  logic [    WALK_S_W-1:0] sum;
  logic [ WALK_BASE_W-1:0] base;
  logic [WALK_SHIFT_W-1:0] shift;
  logic [WALK_VALUE_W-1:0] start;
  logic [WALK_VALUE_W-1:0] rise;
  logic [  TBL_DATA_W-1:0] desc_junk;
  logic                    walk_enable;

  always_ff @(posedge clk) begin
    block       <= block;
    sum         <= sum;
    base        <= base;
    shift       <= shift;
    start       <= start;
    rise        <= rise;
    desc_junk   <= desc_junk;
    walk_enable <= walk_enable;
  end

  // ---------------------------------------------------------------------------
  // Reference correction
  // ---------------------------------------------------------------------------
  localparam int WIDE_W = 2 * TBL_DATA_W;
  localparam int SEG_LAST = WALK_SEGS - 1;
  localparam int WALK16_MAX = 2 ** (WALK16_W - 1) - 1;
  localparam int WALK16_MIN = -(2 ** (WALK16_W - 1));

  logic signed [    WIDE_W-1:0] width;
  logic signed [    WIDE_W-1:0] u;
  logic signed [    WIDE_W-1:0] quotient;
  logic                         below;
  logic                         past;
  logic        [WALK_SEG_W-1:0] segment;
  logic signed [    WIDE_W-1:0] position;
  logic signed [    WIDE_W-1:0] product_reference;
  logic signed [    WIDE_W-1:0] product;
  logic signed [    WIDE_W-1:0] half;
  logic signed [    WIDE_W-1:0] total;
  logic signed [    WIDE_W-1:0] walk;
  logic signed [    WIDE_W-1:0] expected;

  always_comb begin
    width    = WIDE_W'(shift) + LANE_FRAC_W;
    u        = WIDE_W'(sum) - (WIDE_W'(base) <<< LANE_FRAC_W);
    quotient = u >>> width;
    below    = u < 0;
    past     = quotient > SEG_LAST;
    if (below) begin
      segment  = '0;
      position = '0;
    end else if (past) begin
      segment  = WALK_SEG_W'(SEG_LAST);
      position = (WIDE_W'(1) <<< width) - 1;
    end else begin
      segment  = WALK_SEG_W'(quotient);
      position = u - (quotient <<< width);
    end
    product_reference = WIDE_W'($signed(rise)) * position;
    // The product comes from the unit, whose operands p_operands proves. A
    // check against product_reference ran 20 minutes undecided.
    product = WIDE_W'($signed(u_walk.join_product));
    half = WIDE_W'(1) <<< (width - FINE_EXTRA_W - 1);
    total = (WIDE_W'($signed(start)) <<< FINE_EXTRA_W) +
        ((product + half) >>> (width - FINE_EXTRA_W));
    if (total > WALK16_MAX) begin
      walk = WALK16_MAX;
    end else if (total < WALK16_MIN) begin
      walk = WALK16_MIN;
    end else begin
      walk = total;
    end
    expected = walk_enable ? walk : '0;
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic                  rst_n;
  logic                  event_valid;
  logic                  event_ok;
  logic [   BLOCK_W-1:0] event_block;
  logic [  WALK_S_W-1:0] event_sum;
  logic [  WALK16_W-1:0] walk16;
  logic                  table_req;
  logic                  table_we;
  logic [TBL_ADDR_W-1:0] table_addr;
  logic [TBL_DATA_W-1:0] table_wdata;
  logic                  table_ack;
  logic [TBL_DATA_W-1:0] table_rdata;
  logic                  busy;
  logic [TBL_DATA_W-1:0] desc_word;
  logic [TBL_DATA_W-1:0] seg_word;
  logic [TBL_ADDR_W-1:0] desc_addr;
  logic [TBL_ADDR_W-1:0] seg_addr;
  logic                  neighbour_step;

  assign rst_n          = step != '0;
  assign neighbour_step = step == STEP_W'(STEP_EVENT - 1) || step == STEP_W'(STEP_EVENT + 1);

  always_comb begin
    desc_word                               = desc_junk;
    desc_word[WALK_BASE_LSB+:WALK_BASE_W]   = base;
    desc_word[WALK_SHIFT_LSB+:WALK_SHIFT_W] = shift;
    seg_word                                = '0;
    seg_word[WALK_W_LSB+:WALK_VALUE_W]      = start;
    seg_word[WALK_D_LSB+:WALK_VALUE_W]      = rise;
  end

  assign desc_addr = TBL_ADDR_W'(TBL_WALK_DESC_BASE) + TBL_ADDR_W'(block);
  assign seg_addr = TBL_ADDR_W'({block, segment});
  assign table_req   = step == STEP_W'(STEP_DESC_WRITE) || step == STEP_W'(STEP_SEG_WRITE) ||
                       step == STEP_W'(STEP_DESC_READ) || step == STEP_W'(STEP_SEG_READ);
  assign table_we = step == STEP_W'(STEP_DESC_WRITE) || step == STEP_W'(STEP_SEG_WRITE);
  assign table_addr  = (step == STEP_W'(STEP_DESC_WRITE) || step == STEP_W'(STEP_DESC_READ)) ?
      desc_addr : seg_addr;
  assign table_wdata = (step == STEP_W'(STEP_DESC_WRITE)) ? desc_word : seg_word;

  assign event_valid = step == STEP_W'(STEP_EVENT) || (neighbour_step && neighbour_valid);
  assign event_ok = (step == STEP_W'(STEP_EVENT)) ? 1'b1 : neighbour_ok;
  assign event_block = (step == STEP_W'(STEP_EVENT)) ? block : neighbour_block;
  assign event_sum = (step == STEP_W'(STEP_EVENT)) ? sum : neighbour_sum;

  brg_match_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .cg_open    (1'b0),
      .test_cg_en (1'b0),
      .walk_enable(walk_enable),
      .event_valid(event_valid),
      .event_ok   (event_ok),
      .event_block(event_block),
      .event_sum  (event_sum),
      .walk16     (walk16),
      .table_req  (table_req),
      .table_we   (table_we),
      .table_addr (table_addr),
      .table_wdata(table_wdata),
      .table_ack  (table_ack),
      .table_rdata(table_rdata),
      .busy       (busy)
  );

  // ---------------------------------------------------------------------------
  // Product stage
  // ---------------------------------------------------------------------------
  // D sign-extended and f zero-extended, from the registers at the multiplier
  logic signed [WALK_PRODUCT_W-1:0] operand_product;

  always_ff @(posedge clk) begin
    operand_product <= WALK_PRODUCT_W'($signed(u_walk.seg_rdata[WALK_D_LSB+:WALK_VALUE_W])) *
        WALK_PRODUCT_W'({1'b0, u_walk.compare_position});
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  localparam logic [TBL_DATA_W-1:0] DESC_FIELDS =
      TBL_DATA_W'(((2 ** WALK_BASE_W - 1) << WALK_BASE_LSB) |
                  ((2 ** WALK_SHIFT_W - 1) << WALK_SHIFT_LSB));

  logic operands_match;
  logic ack_step;

  assign operands_match = u_walk.seg_rdata == seg_word[WALK_WORD_W-1:0] &&
                          u_walk.compare_position == WALK_POS_W'(position) &&
                          WIDE_W'(u_walk.compare_scale) == width - FINE_EXTRA_W - 1;
  assign ack_step       = step == STEP_W'(STEP_DESC_WRITE + STEP_ACK) ||
                          step == STEP_W'(STEP_SEG_WRITE + STEP_ACK) ||
                          step == STEP_W'(STEP_DESC_READ + STEP_ACK) ||
                          step == STEP_W'(STEP_SEG_READ + STEP_ACK);

  always_comb begin
    if (step == STEP_W'(STEP_EVENT + 2) && walk_enable) begin
      p_operands : assert (operands_match);
    end
    if (step == STEP_W'(STEP_JOIN)) begin
      p_walk16 : assert (walk16 == WALK16_W'(expected));
    end
    if (step == STEP_W'(STEP_JOIN) && walk_enable) begin
      p_product : assert (u_walk.join_product == operand_product);
    end
    if (step != '0 && !walk_enable) begin
      p_off : assert (walk16 == '0);
    end
    if (step != '0) begin
      p_ack_timing : assert (table_ack == ack_step);
    end
    if (step == STEP_W'(STEP_DESC_READ + STEP_ACK)) begin
      p_desc_readback : assert (table_rdata == (desc_word & DESC_FIELDS));
    end
    if (step == STEP_W'(STEP_SEG_READ + STEP_ACK)) begin
      p_seg_readback : assert (table_rdata == seg_word);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover
  // ---------------------------------------------------------------------------
  logic tracked_walk;
  logic before_seen = 1'b0;
  logic after_seen = 1'b0;

  assign tracked_walk = step == STEP_W'(STEP_JOIN) && walk_enable;

  always_ff @(posedge clk) begin
    if (step == STEP_W'(STEP_EVENT - 1)) begin
      before_seen <= neighbour_valid && neighbour_ok;
    end
    if (step == STEP_W'(STEP_EVENT + 1)) begin
      after_seen <= neighbour_valid && neighbour_ok;
    end
  end

  always_comb begin
    c_below : cover (tracked_walk && below);
    c_past : cover (tracked_walk && past);
    c_shift15 : cover (tracked_walk && !below && !past && shift == WALK_SHIFT_W'(SEG_LAST));
    c_position_max :
    cover (tracked_walk && !below && !past && position == (WIDE_W'(1) <<< width) - 1);
    c_negative_rise : cover (tracked_walk && !below && $signed(rise) < 0 && position != '0);
    c_slope_tie :
    cover (tracked_walk && !below && ((product_reference + half) & ((half <<< 1) - 1)) == '0);
    c_saturated_high : cover (tracked_walk && total > WALK16_MAX);
    c_saturated_low : cover (tracked_walk && total < WALK16_MIN);
    c_neighbours : cover (tracked_walk && before_seen && after_seen);
  end

endmodule
