// =============================================================================
// brg_energy.sv : crystal gain, energy window and histograms
// =============================================================================

module brg_energy
  import brg_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             cg_open,
    input  logic             test_cg_en,
    // verilator lint_off UNUSEDSIGNAL
    // Only the energy fields of the configuration are read here.
    input  cfg_t             cfg,
    input  cmd_t             cmd,
    // verilator lint_on UNUSEDSIGNAL
           brg_anger_if.dst  positions,
           brg_energy_if.src energies,
           brg_tbl_if.unit   tbl,
    output cnt_inc_t         inc_energy_reject,
    output cnt_inc_t         inc_hist_drop,
    output logic             idle
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int GAIN_ADDR_W = $clog2(TBL_GAIN_SIZE);
  localparam int HIST_ADDR_W = $clog2(TBL_FLOOD_SIZE);
  localparam int PRODUCT_W = ANGER_SUM_W + GAIN_W;
  localparam int SCALED_W = PRODUCT_W - GAIN_FRAC_W;
  localparam int SELECT_W = $clog2(SPEC_SELECTS);
  localparam int SPEC_BIN_W = $clog2(SPEC_BINS);

  // Each lane's fraction is floored to 1/256 of a unit, half a step low on
  // average, so the walk sum of four lanes takes 2/256 back.
  localparam int WALK_SUM_CENTRE = 2;

  // pipeline depth from positions to energies
  localparam int LATENCY = 5;

  typedef struct packed {
    ev_status_e           status;
    logic [BLOCK_W-1:0]   block;
    coarse_t              coarse;
    logic [XTAL_W-1:0]    crystal;
    logic                 layer;
    logic [MAP_BIN_W-1:0] ix;
    logic [MAP_BIN_W-1:0] iy;
  } head_t;

  function automatic logic [SPEC_BIN_W-1:0] spectrum_bin(input logic [ENERGY_W-1:0] energy,
                                                         input logic [SPEC_SHIFT_W-1:0] shift);
    logic [ENERGY_W-1:0] scaled;
    scaled = energy >> shift;
    return (scaled >= ENERGY_W'(SPEC_BINS)) ? '1 : scaled[SPEC_BIN_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  logic             gclk;
  logic [LATENCY:1] valid;
  logic             flood_idle;
  logic             spec_idle;
  logic             gain_busy;
  logic             activity;

  assign activity = positions.valid || (|valid) || !flood_idle || !spec_idle || tbl.req
      || gain_busy || cmd.flood_clear || cmd.spec_clear;

  brg_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (activity || cg_open),
      .test_enable(test_cg_en),
      .gclk       (gclk)
  );

  // ---------------------------------------------------------------------------
  // Stage control
  // ---------------------------------------------------------------------------
  // Only ok records load the gain read and the multiplier operands.
  head_t               head     [1:LATENCY-1];
  logic  [LATENCY-1:1] work;
  logic                event_ok;

  assign event_ok = (positions.data.status == EV_OK);

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      valid <= '0;
      work  <= '0;
    end else begin
      valid <= {valid[LATENCY-1:1], positions.valid};
      work  <= {work[LATENCY-2:1], positions.valid && event_ok};
    end
  end

  always_ff @(posedge gclk) begin
    if (positions.valid) begin
      head[1] <= '{
          status: positions.data.status,
          block: positions.data.block,
          coarse: positions.data.coarse,
          crystal: positions.data.crystal,
          layer: positions.data.layer,
          ix: positions.data.ix,
          iy: positions.data.iy
      };
    end
    for (int s = 2; s <= LATENCY - 1; s++) begin
      if (valid[s-1]) begin
        head[s] <= head[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gain lookup
  // ---------------------------------------------------------------------------
  // The layer is moved to the bottom of the RAM address, so the two layers of
  // one crystal share a word and one macro holds the whole table.
  localparam int GAIN_PACK = NUM_LAYERS;

  logic                   gain_lookup;
  logic                   gain_req;
  logic                   gain_ack;
  logic [     GAIN_W-1:0] gain_rdata;
  logic [ TBL_DATA_W-1:0] gain_table_rdata;
  logic [GAIN_ADDR_W-1:0] gain_table_addr;

  assign gain_lookup     = positions.valid && event_ok;
  assign gain_req        = tbl.req && (tbl.sel == TBL_GAIN);
  assign gain_table_addr = {tbl.addr[LOCAL_XTAL_W-1:0], tbl.addr[LOCAL_XTAL_W+:LAYER_W]};

  brg_tbl_ram #(
      .DEPTH (TBL_GAIN_SIZE),
      .WIDTH (GAIN_W),
      .PACK  (GAIN_PACK),
      .SIGNED(1'b0)
  ) u_gain (
      .clk        (gclk),
      .rst_n      (rst_n),
      .data_en    (gain_lookup),
      .data_we    (1'b0),
      .data_addr  ({positions.data.block, positions.data.crystal, positions.data.layer}),
      .data_wdata ('0),
      .data_rdata (gain_rdata),
      .table_req  (gain_req),
      .table_we   (tbl.we),
      .table_addr (gain_table_addr),
      .table_wdata(tbl.wdata[GAIN_W-1:0]),
      .table_ack  (gain_ack),
      .table_rdata(gain_table_rdata),
      .table_busy (gain_busy)
  );

  // ---------------------------------------------------------------------------
  // Energy
  // ---------------------------------------------------------------------------
  logic [ANGER_SUM_W-1:0] sum_s1;
  logic [ANGER_SUM_W-1:0] sum_s2;
  logic [ANGER_SUM_W-1:0] sum_s3;
  logic [ FRAC_SUM_W-1:0] frac_s1;
  logic [ FRAC_SUM_W-1:0] frac_s2;
  logic [ FRAC_SUM_W-1:0] frac_s3;
  logic [   WALK_S_W-1:0] walk_sum_s4;
  logic [     GAIN_W-1:0] gain_s2;
  logic [   SCALED_W-1:0] scaled_s3;
  logic [   ENERGY_W-1:0] energy_s4;

  always_ff @(posedge gclk) begin
    if (gain_lookup) begin
      sum_s1  <= positions.data.sum;
      frac_s1 <= positions.data.frac_sum;
    end
    if (valid[1] && work[1]) begin
      sum_s2  <= sum_s1;
      frac_s2 <= frac_s1;
      gain_s2 <= gain_rdata;
    end
    if (valid[2] && work[2]) begin
      scaled_s3 <= SCALED_W'((PRODUCT_W'(sum_s2) * PRODUCT_W'(gain_s2)) >> GAIN_FRAC_W);
      sum_s3    <= sum_s2;
      frac_s3   <= frac_s2;
    end
    if (valid[3] && work[3]) begin
      energy_s4   <= (scaled_s3[SCALED_W-1:ENERGY_W] != '0) ? '1 : scaled_s3[ENERGY_W-1:0];
      walk_sum_s4 <= {sum_s3, LANE_FRAC_W'(0)} + WALK_S_W'(frac_s3) + WALK_S_W'(WALK_SUM_CENTRE);
    end
  end

  // ---------------------------------------------------------------------------
  // Spectrum select match
  // ---------------------------------------------------------------------------
  logic [SPEC_SELECTS-1:0] match_s1;
  logic                    spec_hit_s2;
  logic [    SELECT_W-1:0] spec_index_s2;
  logic                    spec_hit_q    [3:4];
  logic [    SELECT_W-1:0] spec_index_q  [3:4];

  always_ff @(posedge gclk) begin
    if (gain_lookup) begin
      for (int i = 0; i < SPEC_SELECTS; i++) begin
        match_s1[i] <= cfg.spec_sel[i].enable
            && (cfg.spec_sel[i].crystal == {positions.data.block, positions.data.crystal})
            && (cfg.spec_sel[i].layer == positions.data.layer);
      end
    end
  end

  // lowest matching select
  always_ff @(posedge gclk) begin
    if (valid[1] && work[1]) begin
      spec_hit_s2   <= |match_s1;
      spec_index_s2 <= '0;
      for (int i = SPEC_SELECTS - 1; i >= 0; i--) begin
        if (match_s1[i]) begin
          spec_index_s2 <= SELECT_W'(i);
        end
      end
    end
    if (valid[2] && work[2]) begin
      spec_hit_q[3]   <= spec_hit_s2;
      spec_index_q[3] <= spec_index_s2;
    end
    if (valid[3] && work[3]) begin
      spec_hit_q[4]   <= spec_hit_q[3];
      spec_index_q[4] <= spec_index_q[3];
    end
  end

  // ---------------------------------------------------------------------------
  // Window and output
  // ---------------------------------------------------------------------------
  energy_event_t                   result;
  logic                            in_window;
  logic                            in_partial;
  logic                            reject_q;
  logic                            flood_update_q;
  logic                            spec_update_q;
  logic          [HIST_ADDR_W-1:0] flood_addr_q;
  logic          [HIST_ADDR_W-1:0] spec_addr_q;

  assign in_window = (energy_s4 >= cfg.e_low) && (energy_s4 <= cfg.e_high);

  // Scatter recovery: below the window but at or above ICS_E_LOW, the event
  // goes on as a partial, which only the sorter can join or drop. E_HIGH
  // still bounds it when E_LOW is set above E_HIGH.
  assign in_partial = cfg.ics_enable && (energy_s4 >= cfg.ics_e_low) && (energy_s4 < cfg.e_low)
      && (energy_s4 <= cfg.e_high);

  always_ff @(posedge gclk) begin
    if (valid[LATENCY-1]) begin
      result <= '{
          status: (work[LATENCY-1] && !in_window && !in_partial) ? EV_ENERGY
                                                                  : head[LATENCY-1].status,
          block: head[LATENCY-1].block,
          coarse: head[LATENCY-1].coarse,
          crystal: head[LATENCY-1].crystal,
          layer: head[LATENCY-1].layer,
          energy: work[LATENCY-1] ? energy_s4 : '0,
          partial: work[LATENCY-1] && in_partial,
          // walk sum on to the time-walk correction of brg_match
          walk_sum: work[LATENCY-1] ? walk_sum_s4 : '0
      };
      flood_addr_q <= {head[LATENCY-1].iy, head[LATENCY-1].ix};
      spec_addr_q <= {spec_index_q[LATENCY-1], spectrum_bin(energy_s4, cfg.spec_shift)};
    end
  end

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      reject_q       <= 1'b0;
      flood_update_q <= 1'b0;
      spec_update_q  <= 1'b0;
    end else begin
      reject_q <= valid[LATENCY-1] && work[LATENCY-1] && !in_window && !in_partial;
      flood_update_q <= valid[LATENCY-1] && work[LATENCY-1]
          && (head[LATENCY-1].block == cfg.flood_block) && (in_window || !cfg.flood_window_only);
      spec_update_q <= valid[LATENCY-1] && work[LATENCY-1] && spec_hit_q[LATENCY-1];
    end
  end

  assign energies.valid    = valid[LATENCY];
  assign energies.data     = result;
  assign inc_energy_reject = cnt_inc_t'(reject_q);

  // ---------------------------------------------------------------------------
  // Histograms
  // ---------------------------------------------------------------------------
  logic                  flood_req;
  logic                  spec_req;
  logic                  flood_ack;
  logic                  spec_ack;
  logic                  flood_drop;
  logic                  spec_drop;
  logic [HIST_BIN_W-1:0] flood_rdata;
  logic [HIST_BIN_W-1:0] spec_rdata;

  assign flood_req = tbl.req && (tbl.sel == TBL_FLOOD);
  assign spec_req  = tbl.req && (tbl.sel == TBL_SPECTRA);

  brg_energy_hist #(
      .DEPTH(TBL_FLOOD_SIZE)
  ) u_flood (
      .clk        (gclk),
      .rst_n      (rst_n),
      .update     (flood_update_q),
      .update_addr(flood_addr_q),
      .drop       (flood_drop),
      .clear      (cmd.flood_clear),
      .table_req  (flood_req),
      .table_we   (tbl.we),
      .table_addr (HIST_ADDR_W'(tbl.addr)),
      .table_wdata(tbl.wdata[HIST_BIN_W-1:0]),
      .table_ack  (flood_ack),
      .table_rdata(flood_rdata),
      .idle       (flood_idle)
  );

  brg_energy_hist #(
      .DEPTH(TBL_SPECTRA_SIZE)
  ) u_spectra (
      .clk        (gclk),
      .rst_n      (rst_n),
      .update     (spec_update_q),
      .update_addr(spec_addr_q),
      .drop       (spec_drop),
      .clear      (cmd.spec_clear),
      .table_req  (spec_req),
      .table_we   (tbl.we),
      .table_addr (HIST_ADDR_W'(tbl.addr)),
      .table_wdata(tbl.wdata[HIST_BIN_W-1:0]),
      .table_ack  (spec_ack),
      .table_rdata(spec_rdata),
      .idle       (spec_idle)
  );

  assign inc_hist_drop = cnt_inc_t'(flood_drop) + cnt_inc_t'(spec_drop);

  // ---------------------------------------------------------------------------
  // Table answer
  // ---------------------------------------------------------------------------
  logic [TBL_SEL_W-1:0] tbl_sel_q;

  always_ff @(posedge gclk) begin
    if (tbl.req) begin
      tbl_sel_q <= tbl.sel;
    end
  end

  always_comb begin
    case (tbl_sel_q)
      TBL_GAIN:    tbl.rdata = gain_table_rdata;
      TBL_FLOOD:   tbl.rdata = TBL_DATA_W'(flood_rdata);
      TBL_SPECTRA: tbl.rdata = TBL_DATA_W'(spec_rdata);
      default:     tbl.rdata = '0;
    endcase
  end

  assign tbl.ack = gain_ack || flood_ack || spec_ack;

  assign idle    = !activity;

endmodule
