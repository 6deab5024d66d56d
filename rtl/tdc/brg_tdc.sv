// =============================================================================
// brg_tdc.sv : TDC coarse extension and fine tables
// =============================================================================

module brg_tdc
  import brg_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  cg_open,
    input  logic                  test_cg_en,
    input  cfg_t                  cfg,
    input  cmd_t                  cmd,
    input  coarse_t               now,
    input  logic                  tdc_valid,
    input  logic           [31:0] tdc_word,
           brg_hit_if.src         hits,
           brg_tbl_if.unit        tbl,
    output logic                  cd_done,
    output cnt_inc_t              inc_tdc_hits,
    output cnt_inc_t              inc_tdc_discard,
    output logic                  idle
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
  logic table_stage1;
  logic table_stage2;
  logic table_ack_q;
  logic word_valid;
  logic extend_valid;
  logic hit_valid_q;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  assign enable = tdc_valid || word_valid || extend_valid || hit_valid_q || density_busy ||
                  cmd.cd_build || cmd.cd_clear || tbl.req || table_stage1 || table_stage2 ||
                  table_ack_q || cg_open;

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

  assign accept          = rst_n && tdc_valid && cfg.run;
  assign inc_tdc_hits    = cnt_inc_t'(accept);
  assign inc_tdc_discard = cnt_inc_t'(rst_n && tdc_valid && !cfg.run);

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
      extend_valid <= 1'b0;
      hit_valid_q  <= 1'b0;
    end else begin
      word_valid   <= accept;
      extend_valid <= word_valid;
      hit_valid_q  <= extend_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Table requests
  // ---------------------------------------------------------------------------
  logic                   table_we_q;
  logic                   table_fine_q;
  logic [FINE_ADDR_W-1:0] table_addr_q;
  logic [     FINE_W-1:0] table_wdata_q;
  logic [ CD_COUNT_W-1:0] table_cd_wdata_q;
  logic [ CD_COUNT_W-1:0] density_rdata;
  logic [ CD_COUNT_W-1:0] density_rdata_q;
  logic [ TBL_DATA_W-1:0] table_rdata_q;
  logic                   table_ram_access;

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
      table_we_q       <= tbl.we;
      table_fine_q     <= tbl.sel == TBL_FINE;
      table_addr_q     <= tbl.addr[FINE_ADDR_W-1:0];
      table_wdata_q    <= tbl.wdata[FINE_W-1:0];
      table_cd_wdata_q <= tbl.wdata[CD_COUNT_W-1:0];
    end
  end

  assign table_ram_access = table_stage1 && table_fine_q;

  // ---------------------------------------------------------------------------
  // Fine table RAM
  // ---------------------------------------------------------------------------
  logic                   ram_en;
  logic                   ram_we;
  logic [FINE_ADDR_W-1:0] ram_addr;
  logic [     FINE_W-1:0] ram_wdata;
  logic [     FINE_W-1:0] ram_rdata;
  logic                   build_we;
  logic [FINE_CODE_W-1:0] build_code;
  logic [     FINE_W-1:0] build_value;

  // Lookups, table access and the build pass never overlap: the last two
  // run only while the unit is idle and stopped.
  always_comb begin
    ram_en    = build_we || table_ram_access || word_valid;
    ram_we    = build_we || (table_ram_access && table_we_q);
    ram_wdata = build_we ? build_value : table_wdata_q;
    if (build_we) begin
      ram_addr = {cfg.cd_block, build_code};
    end else if (table_ram_access) begin
      ram_addr = table_addr_q;
    end else begin
      ram_addr = {word_q.block, word_q.code};
    end
  end

  brg_ram_sp #(
      .DEPTH(TBL_FINE_SIZE),
      .WIDTH(FINE_W)
  ) u_fine_ram (
      .clk  (gclk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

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
      .table_write(table_stage1 && table_we_q && !table_fine_q),
      .table_bin  (table_addr_q[FINE_CODE_W-1:0]),
      .table_wdata(table_cd_wdata_q),
      .table_rdata(density_rdata),
      .fine_we    (build_we),
      .fine_code  (build_code),
      .fine_value (build_value),
      .done       (cd_done),
      .busy       (density_busy)
  );

  // ---------------------------------------------------------------------------
  // Table read data
  // ---------------------------------------------------------------------------
  always_ff @(posedge gclk) begin
    if (table_stage1) begin
      density_rdata_q <= density_rdata;
    end
  end

  always_ff @(posedge gclk) begin
    if (table_stage2) begin
      table_rdata_q <= table_fine_q ? TBL_DATA_W'(ram_rdata) : TBL_DATA_W'(density_rdata_q);
    end
  end

  assign tbl.ack = table_ack_q;
  assign tbl.rdata = table_rdata_q;

  assign idle = !(word_valid || extend_valid || hit_valid_q || density_busy || table_stage1 ||
                  table_stage2 || table_ack_q);

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{cfg, cmd, tbl.addr, tbl.wdata};

endmodule
