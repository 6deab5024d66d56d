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
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int SLOT_SEL_W = $clog2(FIFO_DEPTH);
  localparam int HIT_W = HIT_TIME_W;
  localparam int SKEW_ADDR_W = $clog2(TBL_SKEW_SIZE);
  localparam int LOW_W = 32;
  localparam int HIGH_W = HIT_TIME_W - LOW_W;

  // record pipeline stages
  localparam int ST_EVENT = 0;
  localparam int ST_CENTRE = 1;
  localparam int ST_COMPARE = 2;
  localparam int ST_JOIN = ST_COMPARE + 1;
  localparam int ST_TS_LOW = ST_JOIN + 1;
  localparam int ST_TS_HIGH = ST_TS_LOW + 1;
  localparam int NUM_ST = ST_TS_HIGH + 1;

  typedef struct packed {
    ev_status_e          status;
    logic [BLOCK_W-1:0]  block;
    logic [XTAL_W-1:0]   crystal;
    logic                layer;
    logic [ENERGY_W-1:0] energy;
    logic                partial;
    logic [SKEW_W-1:0]   skew;
  } record_t;

  logic                               gclk;
  logic                               enable;
  logic [    NUM_ST-1:0]              stage_valid;
  logic                               hit_valid;
  logic                               table_busy;
  logic                               walk_busy;
  logic [NUM_BLOCKS-1:0][COUNT_W-1:0] fifo_count;
  logic                               fifo_busy;
  logic [NUM_BLOCKS-1:0]              purge_valid;
  logic                               count_pending;
  logic                               single_valid_q;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  always_comb begin
    fifo_busy = 1'b0;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      fifo_busy = fifo_busy || (fifo_count[block] != '0);
    end
  end

  assign enable = energies.valid || hits.valid || (|stage_valid) || single_valid_q || hit_valid ||
                  fifo_busy ||
                  (|purge_valid) || count_pending || tbl.req || table_busy || walk_busy ||
                  cg_open;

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
      hit_valid   <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[NUM_ST-2:0], energies.valid};
      hit_valid   <= hits.valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Hit input
  // ---------------------------------------------------------------------------
  hit_t hit_in;

  always_ff @(posedge gclk) begin
    if (hits.valid) begin
      hit_in <= hits.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Record input and window bounds
  // ---------------------------------------------------------------------------
  energy_event_t              event_in;
  energy_event_t              event_centre;
  coarse_t                    centre;
  coarse_t                    bound_old_next;
  coarse_t                    bound_new_next;
  record_t                    record_stage   [ST_COMPARE:ST_JOIN];
  coarse_t                    bound_old;
  coarse_t                    bound_new;
  logic          [SKEW_W-1:0] ram_rdata;

  always_ff @(posedge gclk) begin
    if (energies.valid) begin
      event_in <= energies.data;
    end
  end

  // strobe time less the expected hit offset
  always_ff @(posedge gclk) begin
    if (stage_valid[ST_EVENT]) begin
      event_centre <= event_in;
      centre       <= event_in.coarse - COARSE_W'($signed(cfg.match_offset));
    end
  end

  assign bound_old_next = centre - COARSE_W'(cfg.match_tol);
  assign bound_new_next = centre + COARSE_W'(cfg.match_tol);

  always_ff @(posedge gclk) begin
    if (stage_valid[ST_CENTRE]) begin
      record_stage[ST_COMPARE] <= '{
          status: event_centre.status,
          block: event_centre.block,
          crystal: event_centre.crystal,
          layer: event_centre.layer,
          energy: event_centre.energy,
          partial: event_centre.partial,
          skew: ram_rdata
      };
      bound_old <= bound_old_next;
      bound_new <= bound_new_next;
    end
    if (stage_valid[ST_COMPARE]) begin
      record_stage[ST_JOIN] <= record_stage[ST_COMPARE];
    end
  end

  // ---------------------------------------------------------------------------
  // Skew RAM
  // ---------------------------------------------------------------------------
  // The layer is moved to the bottom of the RAM address, so the two layers of
  // one crystal share a word and one macro holds the whole table.
  localparam int SKEW_PACK = NUM_LAYERS;

  logic [SKEW_ADDR_W-1:0] skew_table_addr;
  logic                   skew_req;
  logic                   skew_ack;
  logic [ TBL_DATA_W-1:0] skew_rdata;

  assign skew_req        = tbl.req && tbl.sel == TBL_SKEW;
  assign skew_table_addr = {tbl.addr[LOCAL_XTAL_W-1:0], tbl.addr[LOCAL_XTAL_W+:LAYER_W]};

  brg_tbl_ram #(
      .DEPTH (TBL_SKEW_SIZE),
      .WIDTH (SKEW_W),
      .PACK  (SKEW_PACK),
      .SIGNED(1'b1)
  ) u_skew_ram (
      .clk        (gclk),
      .rst_n      (rst_n),
      .data_en    (stage_valid[ST_EVENT]),
      .data_we    (1'b0),
      .data_addr  ({event_in.block, event_in.crystal, event_in.layer}),
      .data_wdata ('0),
      .data_rdata (ram_rdata),
      .table_req  (skew_req),
      .table_we   (tbl.we),
      .table_addr (skew_table_addr),
      .table_wdata(tbl.wdata[SKEW_W-1:0]),
      .table_ack  (skew_ack),
      .table_rdata(skew_rdata),
      .table_busy (table_busy)
  );

  // ---------------------------------------------------------------------------
  // Purge bounds
  // ---------------------------------------------------------------------------
  coarse_t [NUM_BLOCKS-1:0] purge_bound;
  logic    [NUM_BLOCKS-1:0] purge_found;

  // A block purges against the lower bound of its record at the compare.
  // Bounds of one block only grow, so the last bound is then held, and it is
  // dropped once the block's FIFO is empty, which also covers a time load.
  always_comb begin
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      purge_found[block] = stage_valid[ST_CENTRE] && event_centre.block == BLOCK_W'(block);
    end
  end

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      purge_valid <= '0;
    end else begin
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        purge_valid[block] <= purge_found[block] || (purge_valid[block] && fifo_count[block] != '0);
      end
    end
  end

  always_ff @(posedge gclk) begin
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      if (purge_found[block]) begin
        purge_bound[block] <= bound_old_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hit FIFOs
  // ---------------------------------------------------------------------------
  logic    [NUM_BLOCKS-1:0][FIFO_DEPTH-1:0][HIT_W-1:0] fifo_entries;
  logic    [NUM_BLOCKS-1:0][   COUNT_W-1:0]            fifo_shift;
  logic    [NUM_BLOCKS-1:0][   COUNT_W-1:0]            fifo_kept;
  logic    [NUM_BLOCKS-1:0]                            removed;
  logic    [NUM_BLOCKS-1:0]                            push_out;
  logic    [   COUNT_W-1:0]                            join_pop;
  coarse_t                                             expire_time;

  // Registered from the previous clock's time, so a hit expires once
  // now - coarse exceeds HIT_TIMEOUT.
  always_ff @(posedge gclk) begin
    expire_time <= now - COARSE_W'(cfg.hit_timeout);
  end

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_fifo
    brg_match_fifo #(
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .clk        (gclk),
        .rst_n      (rst_n),
        .push       (hit_valid && hit_in.block == BLOCK_W'(block)),
        .push_hit   ({hit_in.coarse, hit_in.frac}),
        .join_here  (stage_valid[ST_JOIN] && record_stage[ST_JOIN].block == BLOCK_W'(block)),
        .join_pop   (join_pop),
        .expire_time(expire_time),
        .purge_valid(purge_valid[block]),
        .purge_bound(purge_bound[block]),
        .entries    (fifo_entries[block]),
        .count      (fifo_count[block]),
        .shift      (fifo_shift[block]),
        .kept       (fifo_kept[block]),
        .remove     (removed[block]),
        .push_out   (push_out[block])
    );
  end

  // ---------------------------------------------------------------------------
  // Window compare
  // ---------------------------------------------------------------------------
  logic    [   BLOCK_W-1:0]            compare_block;
  logic    [FIFO_DEPTH-1:0][HIT_W-1:0] compare_entries;
  logic    [   COUNT_W-1:0]            compare_count;
  logic                                compare_push;
  coarse_t                             push_coarse;
  logic                                push_old;
  logic                                push_new;
  logic    [  FIFO_DEPTH:0]            old_flag;
  logic    [  FIFO_DEPTH:0]            new_flag;
  logic    [  FIFO_DEPTH:0]            join_old_raw;
  logic    [  FIFO_DEPTH:0]            join_new_raw;
  logic    [   COUNT_W-1:0]            join_shift;
  logic    [   COUNT_W-1:0]            join_seen;

  assign compare_block   = record_stage[ST_COMPARE].block;
  assign compare_entries = fifo_entries[compare_block];
  assign compare_count   = fifo_count[compare_block];
  assign compare_push    = hit_valid && hit_in.block == compare_block;
  assign push_coarse     = hit_in.coarse;

  // A hit pushed at this edge lands in the first free slot, so its flags
  // stand in for every slot past the count, including one past a full FIFO.
  assign push_old        = coarse_lt(push_coarse, bound_old);
  assign push_new        = coarse_lt(bound_new, push_coarse);

  // one 44-bit compare per bound and entry
  always_comb begin
    for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
      old_flag[slot] = coarse_lt(compare_entries[slot][HIT_W-1:FINE_W], bound_old);
      new_flag[slot] = coarse_lt(bound_new, compare_entries[slot][HIT_W-1:FINE_W]);
      if (COUNT_W'(slot) >= compare_count) begin
        old_flag[slot] = push_old;
        new_flag[slot] = push_new;
      end
    end
    old_flag[FIFO_DEPTH] = push_old;
    new_flag[FIFO_DEPTH] = push_new;
  end

  // The FIFO still moves at this edge, so the shift and the hits kept are
  // registered with the flags and realign them at the join.
  always_ff @(posedge gclk) begin
    if (stage_valid[ST_COMPARE]) begin
      join_old_raw <= old_flag;
      join_new_raw <= new_flag;
      join_shift   <= fifo_shift[compare_block];
      join_seen    <= fifo_kept[compare_block] + COUNT_W'(compare_push);
    end
  end

  // ---------------------------------------------------------------------------
  // Join
  // ---------------------------------------------------------------------------
  localparam int PAD_W = 2 * FIFO_DEPTH + 1;

  record_t                             join_record;
  logic    [     PAD_W-1:0]            old_padded;
  logic    [     PAD_W-1:0]            new_padded;
  logic    [FIFO_DEPTH-1:0]            too_old;
  logic    [FIFO_DEPTH-1:0]            in_window;
  logic    [   COUNT_W-1:0]            old_run;
  logic    [SLOT_SEL_W-1:0]            match_slot;
  logic                                matched;
  logic                                event_ok;
  logic    [FIFO_DEPTH-1:0][HIT_W-1:0] join_entries;

  assign join_record  = record_stage[ST_JOIN];
  assign join_entries = fifo_entries[join_record.block];
  assign event_ok     = join_record.status == EV_OK;
  assign old_padded   = PAD_W'(join_old_raw);
  assign new_padded   = PAD_W'(join_new_raw);

  // Flags move with the FIFO. Hits pushed after the compare clock are not
  // seen by this record.
  always_comb begin
    for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
      too_old[slot]   = 1'b0;
      in_window[slot] = 1'b0;
      for (int step = 0; step <= FIFO_DEPTH; step++) begin
        if (join_shift == COUNT_W'(step)) begin
          too_old[slot]   = old_padded[slot+step];
          in_window[slot] = !old_padded[slot+step] && !new_padded[slot+step];
        end
      end
      if (COUNT_W'(slot) >= join_seen) begin
        too_old[slot]   = 1'b0;
        in_window[slot] = 1'b0;
      end
    end
  end

  // every leading too-old hit, then the next hit if it is in the window
  always_comb begin
    old_run = COUNT_W'(FIFO_DEPTH);
    for (int slot = FIFO_DEPTH - 1; slot >= 0; slot--) begin
      if (!too_old[slot]) begin
        old_run = COUNT_W'(slot);
      end
    end
  end

  assign match_slot = SLOT_SEL_W'(old_run);
  assign matched    = (old_run != COUNT_W'(FIFO_DEPTH)) && in_window[match_slot];
  assign join_pop   = old_run + COUNT_W'(matched);

  // ---------------------------------------------------------------------------
  // Time-walk correction
  // ---------------------------------------------------------------------------
  logic                  walk_req;
  logic                  walk_ack;
  logic [TBL_DATA_W-1:0] walk_rdata;
  logic [  WALK16_W-1:0] join_walk16;

  assign walk_req = tbl.req && tbl.sel == TBL_WALK;

  brg_match_walk u_walk (
      .clk        (gclk),
      .rst_n      (rst_n),
      .cg_open    (cg_open),
      .test_cg_en (test_cg_en),
      .walk_enable(cfg.walk_enable),
      .event_valid(stage_valid[ST_EVENT]),
      .event_ok   (event_in.status == EV_OK),
      .event_block(event_in.block),
      .event_sum  (event_in.walk_sum),
      .walk16     (join_walk16),
      .table_req  (walk_req),
      .table_we   (tbl.we),
      .table_addr (tbl.addr),
      .table_wdata(tbl.wdata),
      .table_ack  (walk_ack),
      .table_rdata(walk_rdata),
      .busy       (walk_busy)
  );

  // Only one table access is ever in flight, so the two answers never meet.
  // The walk module's busy covers its own table pipeline.
  assign tbl.ack   = skew_ack || walk_ack;
  assign tbl.rdata = walk_ack ? walk_rdata : skew_rdata;

  // ---------------------------------------------------------------------------
  // Timestamp less skew and walk
  // ---------------------------------------------------------------------------
  // The time is summed in 1/65536 of a period, 60 bits modular, and rounded
  // once when the four extra bits are dropped.
  localparam int ADJUST_W = WALK_CORR_W + 1;
  localparam logic signed [ADJUST_W-1:0] ROUND_HALF = ADJUST_W'(2 ** (FINE_EXTRA_W - 1));

  logic signed [          ADJUST_W-1:0] skew_fine;
  logic signed [          ADJUST_W-1:0] join_adjust;
  logic                                 single_low;
  logic        [             HIT_W-1:0] hit_low_stage;
  logic signed [          ADJUST_W-1:0] adjust_low_stage;
  logic        [      LOCAL_XTAL_W-1:0] xtal_low_stage;
  logic                                 layer_low_stage;
  logic        [          ENERGY_W-1:0] energy_low_stage;
  logic                                 partial_low_stage;
  logic                                 partial_high_stage;
  logic                                 partial_q;
  logic        [               LOW_W:0] low_sum;
  logic                                 single_high;
  logic        [LOW_W-FINE_EXTRA_W-1:0] ts_low;
  logic                                 carry;
  logic                                 adjust_negative;
  logic        [            HIGH_W-1:0] hit_high;
  logic        [      LOCAL_XTAL_W-1:0] xtal_high_stage;
  logic                                 layer_high_stage;
  logic        [          ENERGY_W-1:0] energy_high_stage;
  single_t                              single_q;

  // 8 - 16 SKEW - WALK16, with WALK16 already 0 for any record but a walk record
  assign skew_fine   = ADJUST_W'($signed({join_record.skew, FINE_EXTRA_W'(0)}));
  assign join_adjust = ROUND_HALF - skew_fine - ADJUST_W'($signed(join_walk16));

  always_ff @(posedge gclk) begin
    if (stage_valid[ST_JOIN]) begin
      single_low        <= event_ok && matched;
      hit_low_stage     <= join_entries[match_slot];
      adjust_low_stage  <= join_adjust;
      xtal_low_stage    <= {join_record.block, join_record.crystal};
      layer_low_stage   <= join_record.layer;
      energy_low_stage  <= join_record.energy;
      partial_low_stage <= join_record.partial;
    end
  end

  // low 32 bits first, the carry and the sign of the adjustment finish the top
  assign low_sum = {1'b0, hit_low_stage[LOW_W-1:0]} + {1'b0, LOW_W'(adjust_low_stage)};

  always_ff @(posedge gclk) begin
    if (stage_valid[ST_TS_LOW]) begin
      single_high        <= single_low;
      ts_low             <= low_sum[LOW_W-1:FINE_EXTRA_W];
      carry              <= low_sum[LOW_W];
      adjust_negative    <= adjust_low_stage[ADJUST_W-1];
      hit_high           <= hit_low_stage[HIT_W-1:LOW_W];
      xtal_high_stage    <= xtal_low_stage;
      layer_high_stage   <= layer_low_stage;
      energy_high_stage  <= energy_low_stage;
      partial_high_stage <= partial_low_stage;
    end
  end

  always_ff @(posedge gclk) begin
    if (stage_valid[ST_TS_HIGH]) begin
      single_q.ts      <= {hit_high + HIGH_W'(carry) - HIGH_W'(adjust_negative), ts_low};
      single_q.crystal <= {cfg.sector_id, xtal_high_stage};
      single_q.layer   <= layer_high_stage;
      single_q.energy  <= energy_high_stage;
      partial_q        <= partial_high_stage;
    end
  end

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      single_valid_q <= 1'b0;
    end else begin
      single_valid_q <= stage_valid[ST_TS_HIGH] && single_high;
    end
  end

  assign singles.valid   = single_valid_q;
  assign singles.data    = single_q;
  assign singles.partial = partial_q;
  assign inc_singles     = cnt_inc_t'(single_valid_q);

  // ---------------------------------------------------------------------------
  // Orphan counts
  // ---------------------------------------------------------------------------
  logic [   COUNT_W-1:0] join_orphans_q;
  logic                  adc_orphan_q;
  logic [NUM_BLOCKS-1:0] removed_q;
  logic [NUM_BLOCKS-1:0] push_out_q;

  // Removals are registered before they are summed, to keep the purge
  // compare out of the adder path.
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      join_orphans_q <= '0;
      adc_orphan_q   <= 1'b0;
      removed_q      <= '0;
      push_out_q     <= '0;
      inc_tdc_orphan <= '0;
    end else begin
      join_orphans_q <= stage_valid[ST_JOIN] ? old_run : '0;
      adc_orphan_q <= stage_valid[ST_JOIN] && event_ok && !matched;
      removed_q <= removed;
      push_out_q <= push_out;
      inc_tdc_orphan <= cnt_inc_t'(join_orphans_q) + cnt_inc_t'($countones(
          removed_q
      )) + cnt_inc_t'($countones(
          push_out_q
      ));
    end
  end

  // An ADC orphan is one record, so its strobe is registered as one bit.
  logic adc_orphan_strobe;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      adc_orphan_strobe <= 1'b0;
    end else begin
      adc_orphan_strobe <= adc_orphan_q;
    end
  end

  assign inc_adc_orphan = cnt_inc_t'(adc_orphan_strobe);

  assign count_pending = (join_orphans_q != '0) || adc_orphan_q || (|removed_q) ||
                         (|push_out_q) || (inc_tdc_orphan != '0) || adc_orphan_strobe;

  assign idle = !(|stage_valid || single_valid_q || hit_valid || fifo_busy || (|purge_valid) ||
                  count_pending || table_busy || walk_busy);

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{
    cfg, tbl.addr, tbl.wdata, event_centre.coarse, event_centre.walk_sum, low_sum[FINE_EXTRA_W-1:0]
  };

endmodule
