// =============================================================================
// brg_tdc.sv : TDC coarse extension and fine tables
// =============================================================================

module brg_tdc
  import brg_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            cg_open,
    input  logic                            test_cg_en,
    input  cfg_t                            cfg,
    input  cmd_t                            cmd,
    input  coarse_t                         now,
    input  logic                            tdc_valid,
    input  logic           [TDC_WORD_W-1:0] tdc_word,
           brg_hit_if.src                   hits,
           brg_tbl_if.unit                  tbl,
    output logic                            cd_done,
    output cnt_inc_t                        inc_tdc_hits,
    output cnt_inc_t                        inc_tdc_discard,
    output logic                            idle
);

  // ---------------------------------------------------------------------------
  // Hit word fields
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BLOCK_W-1:0]      block;
    logic [FINE_CODE_W-1:0]  code;
    logic [HIT_COARSE_W-1:0] coarse;
  } tdc_word_t;

  localparam int FINE_ADDR_W = BLOCK_W + FINE_CODE_W;
  localparam int HIGH_W = COARSE_W - HIT_COARSE_W;

  logic gclk;
  logic enable;
  logic accept;
  logic density_busy;
  logic table_busy;
  logic word_valid;
  logic discard_q;
  logic extend_valid;
  logic hit_valid_q;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  assign enable = tdc_valid || word_valid || discard_q || extend_valid || hit_valid_q || density_busy ||
                  cmd.cd_build || cmd.cd_clear || tbl.req || table_busy || cg_open;

  brg_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_cg_en),
      .gclk       (gclk)
  );

  // ---------------------------------------------------------------------------
  // Input
  // ---------------------------------------------------------------------------
  tdc_word_t word_q;
  coarse_t   now_q;

  // The counts leave a clock after the word, so that no path runs from the
  // tdc_valid pin through this unit into the counters.
  assign accept          = rst_n && tdc_valid && cfg.run;
  assign inc_tdc_hits    = cnt_inc_t'(word_valid);
  assign inc_tdc_discard = cnt_inc_t'(discard_q);

  always_ff @(posedge gclk) begin
    if (accept) begin
      word_q <= tdc_word;
      now_q  <= now;
    end
  end

  // ---------------------------------------------------------------------------
  // Coarse extension
  // ---------------------------------------------------------------------------
  logic                  wrapped;
  logic    [ HIGH_W-1:0] now_high_prev;
  coarse_t               coarse_ext;
  logic    [BLOCK_W-1:0] extend_block;
  coarse_t               extend_coarse;

  // a hit count above the time base's low bits belongs to the previous wrap
  assign wrapped = word_q.coarse > now_q[HIT_COARSE_W-1:0];
  assign now_high_prev = now_q[COARSE_W-1:HIT_COARSE_W] - 1'b1;
  assign coarse_ext    = wrapped ? {now_high_prev, word_q.coarse}
                                 : {now_q[COARSE_W-1:HIT_COARSE_W], word_q.coarse};

  always_ff @(posedge gclk) begin
    if (word_valid) begin
      extend_block  <= word_q.block;
      extend_coarse <= coarse_ext;
    end
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      word_valid   <= 1'b0;
      discard_q    <= 1'b0;
      extend_valid <= 1'b0;
      hit_valid_q  <= 1'b0;
    end else begin
      word_valid   <= accept;
      discard_q    <= tdc_valid && !cfg.run;
      extend_valid <= word_valid;
      hit_valid_q  <= extend_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Fine table RAM
  // ---------------------------------------------------------------------------
  logic                   fine_req;
  logic                   fine_ack;
  logic                   fine_busy;
  logic [ TBL_DATA_W-1:0] fine_table_rdata;
  logic                   data_en;
  logic [FINE_ADDR_W-1:0] data_addr;
  logic [     FINE_W-1:0] ram_rdata;
  logic                   build_we;
  logic [FINE_CODE_W-1:0] build_code;
  logic [     FINE_W-1:0] build_value;

  assign fine_req  = tbl.req && (tbl.sel == TBL_FINE);

  // Lookups and the build pass share the datapath port. The build pass runs
  // only while the unit is idle and stopped, so the two never meet.
  assign data_en   = build_we || word_valid;
  assign data_addr = build_we ? {cfg.cd_block, build_code} : {word_q.block, word_q.code};

  brg_tbl_ram #(
      .DEPTH (TBL_FINE_SIZE),
      .WIDTH (FINE_W),
      .PACK  (1),
      .SIGNED(1'b0)
  ) u_fine_ram (
      .clk        (gclk),
      .rst_n      (rst_n),
      .data_en    (data_en),
      .data_we    (build_we),
      .data_addr  (data_addr),
      .data_wdata (build_value),
      .data_rdata (ram_rdata),
      .table_req  (fine_req),
      .table_we   (tbl.we),
      .table_addr (tbl.addr[FINE_ADDR_W-1:0]),
      .table_wdata(tbl.wdata[FINE_W-1:0]),
      .table_ack  (fine_ack),
      .table_rdata(fine_table_rdata),
      .table_busy (fine_busy)
  );

  // ---------------------------------------------------------------------------
  // Code-density table port
  // ---------------------------------------------------------------------------
  logic                   density_stage1;
  logic                   density_stage2;
  logic                   density_ack;
  logic                   density_we_q;
  logic [FINE_CODE_W-1:0] density_bin_q;
  logic [ CD_COUNT_W-1:0] density_wdata_q;
  logic [ CD_COUNT_W-1:0] density_rdata;
  logic [ CD_COUNT_W-1:0] density_rdata_q;

  // same three clocks as the fine table
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      density_stage1 <= 1'b0;
      density_stage2 <= 1'b0;
      density_ack    <= 1'b0;
    end else begin
      density_stage1 <= tbl.req && (tbl.sel == TBL_CDHIST);
      density_stage2 <= density_stage1;
      density_ack    <= density_stage2;
    end
  end

  always_ff @(posedge gclk) begin
    if (tbl.req) begin
      density_we_q    <= tbl.we;
      density_bin_q   <= tbl.addr[FINE_CODE_W-1:0];
      density_wdata_q <= tbl.wdata[CD_COUNT_W-1:0];
    end
    if (density_stage1) begin
      density_rdata_q <= density_rdata;
    end
  end

  assign table_busy = fine_busy || density_stage1 || density_stage2 || density_ack;

  // ---------------------------------------------------------------------------
  // Table answer
  // ---------------------------------------------------------------------------
  assign tbl.ack = fine_ack || density_ack;
  assign tbl.rdata = density_ack ? TBL_DATA_W'(density_rdata_q) : fine_table_rdata;

  // ---------------------------------------------------------------------------
  // Hit output
  // ---------------------------------------------------------------------------
  hit_t hit_q;

  always_ff @(posedge gclk) begin
    if (extend_valid) begin
      hit_q <= '{block: extend_block, coarse: extend_coarse, frac: ram_rdata};
    end
  end

  assign hits.valid = hit_valid_q;
  assign hits.data  = hit_q;

  // ---------------------------------------------------------------------------
  // Code density
  // ---------------------------------------------------------------------------
  logic count_valid;

  assign count_valid = word_valid && cfg.cd_mode && (word_q.block == cfg.cd_block);

  brg_tdc_density u_density (
      .clk        (gclk),
      .rst_n      (rst_n),
      .cd_log2    (cfg.cd_log2),
      .clear      (cmd.cd_clear),
      .build      (cmd.cd_build),
      .count_valid(count_valid),
      .count_code (word_q.code),
      .table_write(density_stage1 && density_we_q),
      .table_bin  (density_bin_q),
      .table_wdata(density_wdata_q),
      .table_rdata(density_rdata),
      .fine_we    (build_we),
      .fine_code  (build_code),
      .fine_value (build_value),
      .done       (cd_done),
      .busy       (density_busy)
  );

  assign idle = !(word_valid || extend_valid || hit_valid_q || density_busy || table_busy);

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{cfg, cmd, tbl.addr, tbl.wdata};

endmodule
