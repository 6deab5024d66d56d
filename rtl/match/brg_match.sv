// =============================================================================
// brg_match.sv : joins block events to TDC hits
// =============================================================================

module brg_match
  import brg_pkg::*;
(
  input  logic             clk,
  input  logic             rst_n,
  input  logic             cg_open,
  input  logic             test_cg_en,
  input  cfg_t             cfg,
  input  coarse_t          now,
         brg_energy_if.dst energies,
         brg_hit_if.dst    hits,
         brg_single_if.src singles,
         brg_tbl_if.unit   tbl,
  output cnt_inc_t         inc_tdc_orphan,
  output cnt_inc_t         inc_adc_orphan,
  output cnt_inc_t         inc_singles,
  output logic             idle
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int FIFO_DEPTH = 8;
  localparam int WINDOW = 4;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int POP_W = $clog2(WINDOW + 1);
  localparam int SLOT_SEL_W = $clog2(WINDOW);
  localparam int HIT_W = COARSE_W + FRAC_W;
  localparam int SKEW_ADDR_W = BLOCK_W + XTAL_W;
  localparam int LOW_W = 32;
  localparam int HIGH_W = TIME_W - LOW_W;

  // event pipeline stages
  localparam int ST_EVENT = 0;
  localparam int ST_CENTRE = 1;
  localparam int ST_BOUNDS = 2;
  localparam int ST_HIT = 3;
  localparam int ST_TS_LOW = 4;
  localparam int NUM_ST = 6;

  // hit input delay, so that a hit arriving with an event is pushed first
  localparam int HIT_DELAY = 2;

  logic                               gclk;
  logic                               enable;
  logic [    NUM_ST-1:0]              stage_valid;
  logic [ HIT_DELAY-1:0]              hit_valid;
  logic                               table_stage1;
  logic                               table_stage2;
  logic                               table_ack_q;
  logic [NUM_BLOCKS-1:0][COUNT_W-1:0] fifo_count;
  logic                               fifo_busy;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  always_comb begin
    fifo_busy = 1'b0;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      fifo_busy = fifo_busy || (fifo_count[block] != '0);
    end
  end

  assign enable = energies.valid || hits.valid || (|stage_valid) || (|hit_valid) || fifo_busy ||
                  tbl.req || table_stage1 || table_stage2 || table_ack_q ||
                  (inc_tdc_orphan != '0) || (inc_adc_orphan != '0) || cg_open;

  brg_clock_gate u_clock_gate (
    .clk        (clk),
    .enable     (enable),
    .test_enable(test_cg_en),
    .gclk       (gclk)
  );

  // ---------------------------------------------------------------------------
  // Valid pipelines
  // ---------------------------------------------------------------------------
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      hit_valid   <= '0;
    end else begin
      stage_valid <= {stage_valid[NUM_ST-2:0], energies.valid};
      hit_valid   <= {hit_valid[HIT_DELAY-2:0], hits.valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Hit input
  // ---------------------------------------------------------------------------
  hit_t hit_stage[HIT_DELAY];

  always_ff @(posedge gclk) begin
    if (hits.valid) begin
      hit_stage[0] <= hits.data;
    end
    for (int stage = 1; stage < HIT_DELAY; stage++) begin
      if (hit_valid[stage-1]) begin
        hit_stage[stage] <= hit_stage[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event input and window bounds
  // ---------------------------------------------------------------------------
  energy_event_t event_in;
  energy_event_t event_offset;
  energy_event_t event_join;
  coarse_t       centre;
  coarse_t       bound_old;
  coarse_t       bound_new;

  always_ff @(posedge gclk) begin
    if (energies.valid) begin
      event_in <= energies.data;
    end
  end

  // strobe time less the expected hit offset
  always_ff @(posedge gclk) begin
    if (stage_valid[ST_EVENT]) begin
      event_offset <= event_in;
      centre       <= event_in.coarse - COARSE_W'($signed(cfg.match_offset));
    end
  end

  always_ff @(posedge gclk) begin
    if (stage_valid[ST_CENTRE]) begin
      event_join <= event_offset;
      bound_old  <= centre - COARSE_W'(cfg.match_tol);
      bound_new  <= centre + COARSE_W'(cfg.match_tol);
    end
  end

  // ---------------------------------------------------------------------------
  // Skew RAM
  // ---------------------------------------------------------------------------
  logic                   table_we_q;
  logic [SKEW_ADDR_W-1:0] table_addr_q;
  logic [     SKEW_W-1:0] table_wdata_q;
  logic [ TBL_DATA_W-1:0] table_rdata_q;
  logic                   ram_en;
  logic                   ram_we;
  logic [SKEW_ADDR_W-1:0] ram_addr;
  logic [     SKEW_W-1:0] ram_rdata;
  logic [     SKEW_W-1:0] skew_join;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      table_stage1 <= 1'b0;
      table_stage2 <= 1'b0;
      table_ack_q  <= 1'b0;
    end else begin
      table_stage1 <= tbl.req;
      table_stage2 <= table_stage1;
      table_ack_q  <= table_stage2;
    end
  end

  always_ff @(posedge gclk) begin
    if (tbl.req) begin
      table_we_q    <= tbl.we;
      table_addr_q  <= tbl.addr[SKEW_ADDR_W-1:0];
      table_wdata_q <= tbl.wdata[SKEW_W-1:0];
    end
  end

  // Table access only happens while the unit is idle, so it never meets a
  // lookup.
  assign ram_en   = stage_valid[ST_EVENT] || table_stage1;
  assign ram_we   = table_stage1 && table_we_q;
  assign ram_addr = table_stage1 ? table_addr_q : {event_in.block, event_in.crystal};

  brg_ram_sp #(
    .DEPTH(TBL_SKEW_SIZE),
    .WIDTH(SKEW_W)
  ) u_skew_ram (
    .clk  (gclk),
    .en   (ram_en),
    .we   (ram_we),
    .addr (ram_addr),
    .wdata(table_wdata_q),
    .rdata(ram_rdata)
  );

  always_ff @(posedge gclk) begin
    if (stage_valid[ST_CENTRE]) begin
      skew_join <= ram_rdata;
    end
  end

  always_ff @(posedge gclk) begin
    if (table_stage2) begin
      table_rdata_q <= TBL_DATA_W'($signed(ram_rdata));
    end
  end

  assign tbl.ack   = table_ack_q;
  assign tbl.rdata = table_rdata_q;

  // ---------------------------------------------------------------------------
  // Hit FIFOs
  // ---------------------------------------------------------------------------
  logic    [NUM_BLOCKS-1:0][WINDOW-1:0][HIT_W-1:0] fifo_head;
  logic    [NUM_BLOCKS-1:0]                        expire;
  logic    [NUM_BLOCKS-1:0]                        push_out;
  logic    [     POP_W-1:0]                        event_pop;
  coarse_t                                         expire_time;

  // Registered from the previous clock's time, so a hit expires once
  // now - coarse exceeds HIT_TIMEOUT.
  always_ff @(posedge gclk) begin
    expire_time <= now - COARSE_W'(cfg.hit_timeout);
  end

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_fifo
    brg_match_fifo #(
      .DEPTH (FIFO_DEPTH),
      .WINDOW(WINDOW)
    ) u_fifo (
      .clk        (gclk),
      .rst_n      (rst_n),
      .push       (hit_valid[HIT_DELAY-1] && hit_stage[HIT_DELAY-1].block == BLOCK_W'(block)),
      .push_hit   ({hit_stage[HIT_DELAY-1].coarse, hit_stage[HIT_DELAY-1].frac}),
      .event_here (stage_valid[ST_BOUNDS] && event_join.block == BLOCK_W'(block)),
      .event_pop  (event_pop),
      .expire_time(expire_time),
      .head       (fifo_head[block]),
      .count      (fifo_count[block]),
      .expire     (expire[block]),
      .push_out   (push_out[block])
    );
  end

  // ---------------------------------------------------------------------------
  // Join
  // ---------------------------------------------------------------------------
  logic [    WINDOW-1:0][HIT_W-1:0] head;
  logic [   COUNT_W-1:0]            head_count;
  logic [    WINDOW-1:0]            too_old;
  logic [    WINDOW-1:0]            not_new;
  logic [     POP_W-1:0]            old_run;
  logic [SLOT_SEL_W-1:0]            match_slot;
  logic                             matched;
  logic                             event_ok;

  assign head       = fifo_head[event_join.block];
  assign head_count = fifo_count[event_join.block];
  assign event_ok   = event_join.status == EV_OK;

  // one 44-bit compare per bound and entry
  always_comb begin
    for (int slot = 0; slot < WINDOW; slot++) begin
      too_old[slot] = (head_count > COUNT_W'(slot)) &&
          coarse_lt(head[slot][HIT_W-1:FRAC_W], bound_old);
      not_new[slot] = !coarse_lt(bound_new, head[slot][HIT_W-1:FRAC_W]);
    end
  end

  // Only the leading run of too-old hits is removed. With hits in time
  // order this is every too-old hit among the first four.
  always_comb begin
    old_run = POP_W'(WINDOW);
    for (int slot = WINDOW - 1; slot >= 0; slot--) begin
      if (!too_old[slot]) begin
        old_run = POP_W'(slot);
      end
    end
  end

  assign match_slot = SLOT_SEL_W'(old_run);
  assign matched    = (old_run != POP_W'(WINDOW)) && (head_count > COUNT_W'(old_run)) &&
                      not_new[match_slot];
  assign event_pop = old_run + POP_W'(matched);

  // ---------------------------------------------------------------------------
  // Timestamp less skew
  // ---------------------------------------------------------------------------
  logic                       single_join;
  logic    [       HIT_W-1:0] hit_low_stage;
  logic    [      SKEW_W-1:0] skew_low_stage;
  logic    [LOCAL_XTAL_W-1:0] xtal_low_stage;
  logic    [    ENERGY_W-1:0] energy_low_stage;
  logic                       single_low;
  logic    [         LOW_W:0] low_diff;
  logic    [       LOW_W-1:0] ts_low;
  logic                       borrow;
  logic                       skew_negative;
  logic    [      HIGH_W-1:0] hit_high;
  logic    [LOCAL_XTAL_W-1:0] xtal_high_stage;
  logic    [    ENERGY_W-1:0] energy_high_stage;
  logic                       single_high;
  single_t                    single_q;

  assign single_join = event_ok && matched;

  always_ff @(posedge gclk) begin
    if (stage_valid[ST_BOUNDS]) begin
      single_low       <= single_join;
      hit_low_stage    <= head[match_slot];
      skew_low_stage   <= skew_join;
      xtal_low_stage   <= {event_join.block, event_join.crystal};
      energy_low_stage <= event_join.energy;
    end
  end

  // low 32 bits first, the borrow and the skew sign finish the top
  assign low_diff = {1'b0, hit_low_stage[LOW_W-1:0]} - {1'b0, LOW_W'($signed(skew_low_stage))};

  always_ff @(posedge gclk) begin
    if (stage_valid[ST_HIT]) begin
      single_high       <= single_low;
      ts_low            <= low_diff[LOW_W-1:0];
      borrow            <= low_diff[LOW_W];
      skew_negative     <= skew_low_stage[SKEW_W-1];
      hit_high          <= hit_low_stage[TIME_W-1:LOW_W];
      xtal_high_stage   <= xtal_low_stage;
      energy_high_stage <= energy_low_stage;
    end
  end

  always_ff @(posedge gclk) begin
    if (stage_valid[ST_TS_LOW]) begin
      single_q.ts      <= {hit_high + HIGH_W'(skew_negative) - HIGH_W'(borrow), ts_low};
      single_q.crystal <= {cfg.sector_id, xtal_high_stage};
      single_q.energy  <= energy_high_stage;
    end
  end

  logic single_valid_q;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      single_valid_q <= 1'b0;
    end else begin
      single_valid_q <= stage_valid[ST_TS_LOW] && single_high;
    end
  end

  assign singles.valid = single_valid_q;
  assign singles.data  = single_q;
  assign inc_singles   = cnt_inc_t'(single_valid_q);

  // ---------------------------------------------------------------------------
  // Orphan counts
  // ---------------------------------------------------------------------------
  logic [POP_W-1:0] event_orphans;

  assign event_orphans = stage_valid[ST_BOUNDS] ? old_run : '0;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      inc_tdc_orphan <= '0;
      inc_adc_orphan <= '0;
    end else begin
      inc_tdc_orphan <= cnt_inc_t'(event_orphans) + cnt_inc_t'($countones(
          expire
      )) + cnt_inc_t'($countones(
          push_out
      ));
      inc_adc_orphan <= cnt_inc_t'(stage_valid[ST_BOUNDS] && event_ok && !matched);
    end
  end

  assign idle = !(|stage_valid || |hit_valid || fifo_busy || table_stage1 || table_stage2 ||
                  table_ack_q);

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{cfg, tbl.sel, tbl.addr, tbl.wdata, event_join.coarse};

endmodule
