// =============================================================================
// brg_anger.sv : Anger ratios and crystal lookup
// =============================================================================

module brg_anger
  import brg_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            cg_open,
    input  logic            test_cg_en,
    // verilator lint_off UNUSEDSIGNAL
    // The unit reads no configuration field. The port is kept for a uniform unit interface.
    input  cfg_t            cfg,
    // verilator lint_on UNUSEDSIGNAL
           brg_event_if.dst events,
           brg_anger_if.src positions,
           brg_tbl_if.unit  tbl,
    output cnt_inc_t        inc_sum_zero,
    output logic            idle
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int PAIR_W = LANE_E_W + 1;
  localparam int NUM_W = ANGER_SUM_W + 1;
  localparam int LZ_W = $clog2(ANGER_SUM_W + 1);
  localparam int RECIP_W = 16;
  localparam int ERR_W = RECIP_W + 1;
  localparam int MANT_PROD_W = ANGER_SUM_W + RECIP_W;
  localparam int STEP_PROD_W = RECIP_W + ERR_W;
  localparam int RATIO_W = NUM_W + RECIP_W;
  localparam int SCALE_W = 5;
  localparam int POSMAP_W = $clog2(TBL_POSMAP_SIZE);
  localparam int BIN_CENTRE = MAP_BINS / 2;
  localparam int BIN_HALF_W = MAP_BIN_W - 1;

  // 32 X = NX * r1 / 2^(28 - lz), with r1 scaled by 2^33 / m
  localparam int RATIO_SHIFT = 28;

  localparam logic [ERR_W:0] RECIP_TWO = (ERR_W + 1)'(1) << ERR_W;

  // pipeline depth from events to positions
  localparam int LATENCY = 11;

  typedef struct packed {
    ev_status_e            status;
    logic [BLOCK_W-1:0]    block;
    coarse_t               coarse;
    logic [FRAC_SUM_W-1:0] frac_sum;
  } head_t;

  typedef logic [ANGER_SUM_W-1:0] sum_t;
  typedef logic signed [NUM_W-1:0] num_t;

  function automatic logic [LZ_W-1:0] leading_zeros(input sum_t value);
    logic [LZ_W-1:0] count;
    count = LZ_W'(ANGER_SUM_W);
    for (int b = 0; b < ANGER_SUM_W; b++) begin
      if (value[b]) begin
        count = LZ_W'(ANGER_SUM_W - 1 - b);
      end
    end
    return count;
  endfunction

  // (32 X + 32) clamped to the map
  function automatic logic [MAP_BIN_W-1:0] map_bin(input logic signed [RATIO_W-1:0] ratio,
                                                   input logic [SCALE_W-1:0] shift);
    logic signed [RATIO_W-1:0] scaled;
    logic                      in_range;
    scaled   = ratio >>> shift;
    in_range = (scaled[RATIO_W-1:BIN_HALF_W] == '0) || (scaled[RATIO_W-1:BIN_HALF_W] == '1);
    if (in_range) begin
      return {~scaled[BIN_HALF_W], scaled[BIN_HALF_W-1:0]};
    end else if (scaled[RATIO_W-1]) begin
      return '0;
    end else begin
      return '1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  logic             gclk;
  logic [LATENCY:1] valid;
  logic             table_busy;

  brg_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (events.valid || (|valid) || tbl.req || table_busy || cg_open),
      .test_enable(test_cg_en),
      .gclk       (gclk)
  );

  // ---------------------------------------------------------------------------
  // Stage control
  // ---------------------------------------------------------------------------
  // An ok event with a nonzero sum is the only one that loads the arithmetic
  // registers, so every multiplier input holds still for other records.
  head_t               head      [1:LATENCY-1];
  logic  [LATENCY-1:1] work;
  logic  [LATENCY-1:3] zero;
  logic                event_ok;
  logic  [ PAIR_W-1:0] sum_ab_s1;
  logic  [ PAIR_W-1:0] sum_cd_s1;
  logic  [ PAIR_W-1:0] sum_ac_s1;
  logic  [ PAIR_W-1:0] sum_bd_s1;
  sum_t                sum_s2;
  num_t                num_x_s2;
  num_t                num_y_s2;

  assign event_ok = (events.data.status == EV_OK);

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      valid <= '0;
      work  <= '0;
      zero  <= '0;
    end else begin
      valid <= {valid[LATENCY-1:1], events.valid};
      work  <= {work[LATENCY-2:1], events.valid && event_ok};
      zero  <= {zero[LATENCY-2:3], 1'b0};
      if (valid[2] && work[2] && (sum_s2 == '0)) begin
        work[3] <= 1'b0;
        zero[3] <= 1'b1;
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (events.valid) begin
      head[1] <= '{
          status: events.data.status,
          block: events.data.block,
          coarse: events.data.coarse,
          frac_sum: event_ok ? events.data.frac_sum : '0
      };
    end
    for (int s = 2; s <= LATENCY - 1; s++) begin
      if (valid[s-1]) begin
        head[s] <= head[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sums and numerators
  // ---------------------------------------------------------------------------

  always_ff @(posedge gclk) begin
    if (events.valid && event_ok) begin
      sum_ab_s1 <= PAIR_W'(events.data.lane[0]) + PAIR_W'(events.data.lane[1]);
      sum_cd_s1 <= PAIR_W'(events.data.lane[2]) + PAIR_W'(events.data.lane[3]);
      sum_ac_s1 <= PAIR_W'(events.data.lane[0]) + PAIR_W'(events.data.lane[2]);
      sum_bd_s1 <= PAIR_W'(events.data.lane[1]) + PAIR_W'(events.data.lane[3]);
    end
  end

  always_ff @(posedge gclk) begin
    if (valid[1] && work[1]) begin
      sum_s2   <= ANGER_SUM_W'(sum_ab_s1) + ANGER_SUM_W'(sum_cd_s1);
      num_x_s2 <= $signed({2'b00, sum_bd_s1}) - $signed({2'b00, sum_ac_s1});
      num_y_s2 <= $signed({2'b00, sum_ab_s1}) - $signed({2'b00, sum_cd_s1});
    end
  end

  // ---------------------------------------------------------------------------
  // Normalisation and seed
  // ---------------------------------------------------------------------------
  logic [   LZ_W-1:0] lz_s3;
  sum_t               mant_s3;
  sum_t               mant_s4;
  logic [RECIP_W-1:0] seed;
  logic [RECIP_W-2:0] seed_s4;
  logic [SCALE_W-1:0] shift_s4;
  sum_t               sum_q    [3:LATENCY-1];
  num_t               num_x_q  [        3:7];
  num_t               num_y_q  [        3:7];
  logic [SCALE_W-1:0] shift_q  [        5:8];

  always_ff @(posedge gclk) begin
    if (valid[2] && work[2]) begin
      lz_s3   <= leading_zeros(sum_s2);
      mant_s3 <= sum_s2 << leading_zeros(sum_s2);
    end
  end

  // Every seed lies between 32800 and 65408, so its top bit is always set
  // and is not registered.
  logic unused_seed_top;

  assign unused_seed_top = seed[RECIP_W-1];

  brg_recip_seed u_recip_seed (
      .index(mant_s3[ANGER_SUM_W-2-:RECIP_SEED_W]),
      .seed (seed)
  );

  always_ff @(posedge gclk) begin
    if (valid[3] && work[3]) begin
      mant_s4  <= mant_s3;
      seed_s4  <= seed[RECIP_W-2:0];
      shift_s4 <= SCALE_W'(RATIO_SHIFT) - SCALE_W'(lz_s3);
    end
  end

  // ---------------------------------------------------------------------------
  // Newton-Raphson step
  // ---------------------------------------------------------------------------
  logic [              ERR_W-1:0] prod_s5;
  logic [              ERR_W-1:0] err_s6;
  logic [STEP_PROD_W-RECIP_W-1:0] step_prod;
  logic [            RECIP_W-1:0] recip_s7;
  logic [            RECIP_W-2:0] seed_q    [5:6];

  assign step_prod = (STEP_PROD_W - RECIP_W)'((STEP_PROD_W'({1'b1, seed_q[6]}) * STEP_PROD_W'(err_s6)) >> RECIP_W);

  always_ff @(posedge gclk) begin
    if (valid[4] && work[4]) begin
      prod_s5 <= ERR_W'((MANT_PROD_W'(mant_s4) * MANT_PROD_W'({1'b1, seed_s4})) >> (MANT_PROD_W - ERR_W));
      seed_q[5] <= seed_s4;
      shift_q[5] <= shift_s4;
    end
    if (valid[5] && work[5]) begin
      err_s6     <= ERR_W'(RECIP_TWO - {1'b0, prod_s5});
      seed_q[6]  <= seed_q[5];
      shift_q[6] <= shift_q[5];
    end
    if (valid[6] && work[6]) begin
      recip_s7   <= step_prod[RECIP_W] ? '1 : step_prod[RECIP_W-1:0];
      shift_q[7] <= shift_q[6];
    end
  end

  // ---------------------------------------------------------------------------
  // Ratios and map bins
  // ---------------------------------------------------------------------------
  logic signed [  RATIO_W-1:0] ratio_x_s8;
  logic signed [  RATIO_W-1:0] ratio_y_s8;
  logic        [MAP_BIN_W-1:0] bin_x_s9;
  logic        [MAP_BIN_W-1:0] bin_y_s9;

  always_ff @(posedge gclk) begin
    if (valid[7] && work[7]) begin
      ratio_x_s8 <= RATIO_W'(num_x_q[7]) * $signed({1'b0, recip_s7});
      ratio_y_s8 <= RATIO_W'(num_y_q[7]) * $signed({1'b0, recip_s7});
      shift_q[8] <= shift_q[7];
    end
  end

  always_ff @(posedge gclk) begin
    if (valid[8]) begin
      if (work[8]) begin
        bin_x_s9 <= map_bin(ratio_x_s8, shift_q[8]);
        bin_y_s9 <= map_bin(ratio_y_s8, shift_q[8]);
      end else if (zero[8]) begin
        bin_x_s9 <= MAP_BIN_W'(BIN_CENTRE);
        bin_y_s9 <= MAP_BIN_W'(BIN_CENTRE);
      end else begin
        bin_x_s9 <= '0;
        bin_y_s9 <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Carried operands
  // ---------------------------------------------------------------------------
  always_ff @(posedge gclk) begin
    if (valid[2] && work[2]) begin
      sum_q[3]   <= sum_s2;
      num_x_q[3] <= num_x_s2;
      num_y_q[3] <= num_y_s2;
    end
    for (int s = 4; s <= 7; s++) begin
      if (valid[s-1] && work[s-1]) begin
        num_x_q[s] <= num_x_q[s-1];
        num_y_q[s] <= num_y_q[s-1];
      end
    end
    for (int s = 4; s <= LATENCY - 1; s++) begin
      if (valid[s-1] && work[s-1]) begin
        sum_q[s] <= sum_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Position map
  // ---------------------------------------------------------------------------
  localparam int POSMAP_PACK = 4;

  logic                   lookup;
  logic                   table_write;
  logic [MAP_ENTRY_W-1:0] map_entry;
  logic [  MAP_BIN_W-1:0] bin_x_s10;
  logic [  MAP_BIN_W-1:0] bin_y_s10;
  logic                   posmap_s10;

  assign lookup = valid[9] && head[9].status == EV_OK;
  assign table_write = tbl.we && (tbl.sel == TBL_POSMAP)
                       && (tbl.addr < TBL_ADDR_W'(TBL_POSMAP_SIZE));

  brg_tbl_ram #(
      .DEPTH(TBL_POSMAP_SIZE),
      .WIDTH(MAP_ENTRY_W),
      .PACK (POSMAP_PACK)
  ) u_posmap (
      .clk        (gclk),
      .rst_n      (rst_n),
      .data_en    (lookup),
      .data_we    (1'b0),
      .data_addr  ({head[9].block, bin_y_s9, bin_x_s9}),
      .data_wdata ('0),
      .data_rdata (map_entry),
      .table_req  (tbl.req),
      .table_we   (table_write),
      .table_addr (tbl.addr[POSMAP_W-1:0]),
      .table_wdata(tbl.wdata[MAP_ENTRY_W-1:0]),
      .table_ack  (tbl.ack),
      .table_rdata(tbl.rdata),
      .table_busy (table_busy)
  );

  always_ff @(posedge gclk) begin
    if (valid[9]) begin
      bin_x_s10  <= bin_x_s9;
      bin_y_s10  <= bin_y_s9;
      posmap_s10 <= lookup;
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  anger_event_t result;
  logic         sum_zero_q;

  always_ff @(posedge gclk) begin
    if (valid[LATENCY-1]) begin
      result <= '{
          status: head[LATENCY-1].status,
          block: head[LATENCY-1].block,
          coarse: head[LATENCY-1].coarse,
          sum: work[LATENCY-1] ? sum_q[LATENCY-1] : '0,
          frac_sum: head[LATENCY-1].frac_sum,
          ix: bin_x_s10,
          iy: bin_y_s10,
          crystal: posmap_s10 ? map_entry[XTAL_W-1:0] : '0,
          layer: posmap_s10 && map_entry[XTAL_W],
          sum_zero: zero[LATENCY-1]
      };
    end
  end

  assign positions.data  = result;
  assign positions.valid = valid[LATENCY];

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      sum_zero_q <= 1'b0;
    end else begin
      sum_zero_q <= valid[2] && work[2] && (sum_s2 == '0);
    end
  end

  assign inc_sum_zero = cnt_inc_t'(sum_zero_q);

  assign idle = !events.valid && !(|valid) && !table_busy;

endmodule
