// =============================================================================
// brg_tdc_checker.sv : TDC latency, lookup and code-density checks
// =============================================================================

module brg_tdc_checker
  import brg_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   run,
    input logic                   accept,
    input logic                   hit_valid,
    input logic                   word_valid,
    input logic                   table_ram_access,
    input logic                   table_req,
    input logic                   table_ack,
    input logic                   build_we,
    input logic                   build,
    input logic                   clear,
    input logic                   table_write,
    input logic                   fine_ack,
    input logic [ TBL_DATA_W-1:0] table_rdata,
    input logic [  CD_LOG2_W-1:0] cd_log2,
    input logic [  CD_LOG2_W-1:0] log2_eff,
    input logic [FINE_CODE_W-1:0] build_code,
    input logic [     FINE_W-1:0] build_value,
    input logic [ CD_COUNT_W-1:0] histogram       [CD_BINS]
);

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  localparam int HIT_LATENCY = 3;
  localparam int TABLE_LATENCY = 3;
  localparam int BUILD_START = 4;
  localparam int SUM_W = CD_COUNT_W + FINE_CODE_W + 1;
  localparam int PASS_W = $clog2(CD_BINS + 1);
  localparam int LOG2_MIN = 12;
  localparam int LOG2_MAX = 24;
  localparam int CENTRE_SHIFT = FINE_W - 1;
  localparam longint FINE_MAX = (longint'(1) << FINE_W) - 1;

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  // ---------------------------------------------------------------------------
  // Hit path
  // ---------------------------------------------------------------------------
  a_hit_latency :
  assert property (accept |-> ##HIT_LATENCY hit_valid)
  else $error("accepted TDC word did not leave after %0d clocks", HIT_LATENCY);

  a_hit_source :
  assert property (hit_valid |-> $past(accept, HIT_LATENCY))
  else $error("hit without an accepted word");

  // A lookup is a fine RAM read for a word. RUN clear for two clocks means
  // the one word in flight has left.
  a_no_lookup_stopped :
  assert property (!run && $past(!run) |-> !word_valid)
  else $error("fine table lookup while stopped");

  a_one_ram_user :
  assert property ($onehot0({word_valid, table_ram_access, build_we}))
  else $error("fine RAM shared in one clock");

  // Both tables answer on one schedule, so the unit's clock gate must stay open
  // for the whole access.
  a_table_ack :
  assert property (table_req |-> ##TABLE_LATENCY table_ack)
  else $error("table request not answered after %0d clocks", TABLE_LATENCY);

  a_fine_width :
  assert property (fine_ack |-> table_rdata[TBL_DATA_W-1:FINE_W] == '0)
  else $error("FINE read-back 0x%08h has bits above the entry", $sampled(table_rdata));

  // ---------------------------------------------------------------------------
  // Code-density total
  // ---------------------------------------------------------------------------
  logic [    SUM_W-1:0] bin_total;
  logic                 bins_counted;
  logic [CD_LOG2_W-1:0] log2_prev;
  logic [CD_LOG2_W-1:0] log2_expected;

  always_comb begin
    if (cd_log2 < CD_LOG2_W'(LOG2_MIN)) begin
      log2_expected = CD_LOG2_W'(LOG2_MIN);
    end else if (cd_log2 > CD_LOG2_W'(LOG2_MAX)) begin
      log2_expected = CD_LOG2_W'(LOG2_MAX);
    end else begin
      log2_expected = cd_log2;
    end
  end

  a_log2_clamp :
  assert property (log2_eff == log2_expected)
  else $error("CD_LOG2 %0d used as %0d", $sampled(cd_log2), $sampled(log2_eff));

  always_comb begin
    bin_total = '0;
    for (int bin = 0; bin < CD_BINS; bin++) begin
      bin_total = bin_total + SUM_W'(histogram[bin]);
    end
  end

  // Bins written through the table port, or a limit changed under a count,
  // make the total the software's own.
  always_ff @(posedge clk) begin
    log2_prev <= log2_eff;
    if (!rst_n || clear) begin
      bins_counted <= 1'b1;
    end else if (table_write || (log2_eff != log2_prev && bin_total != '0)) begin
      bins_counted <= 1'b0;
    end
  end

  a_density_total :
  assert property (bins_counted |-> bin_total <= (SUM_W'(1) << log2_eff))
  else
    $error(
        "code-density bins hold %0d hits, limit %0d",
        $sampled(
            bin_total
        ),
        SUM_W'(1) << $sampled(
            log2_eff
        )
    );

  // ---------------------------------------------------------------------------
  // Build pass
  // ---------------------------------------------------------------------------
  logic [PASS_W-1:0] pass_length;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_length <= '0;
    end else if (build_we) begin
      pass_length <= pass_length + 1'b1;
    end else begin
      pass_length <= '0;
    end
  end

  a_build_start :
  assert property (build |-> ##BUILD_START build_we && build_code == '0)
  else $error("build pass did not start %0d clocks after the command", BUILD_START);

  a_build_order :
  assert property ($past(rst_n) && build_we && $past(build_we)
                   |-> build_code == $past(build_code) + 1'b1)
  else $error("build pass skipped a code");

  a_build_length :
  assert property ($past(rst_n) && !build_we && $past(build_we) |-> pass_length == PASS_W'(CD_BINS))
  else $error("build pass wrote %0d codes", $sampled(pass_length));

  a_build_first :
  assert property ($past(rst_n) && build_we && !$past(build_we) |-> build_code == '0);

  // ---------------------------------------------------------------------------
  // Build values
  // ---------------------------------------------------------------------------
  logic   [CD_LOG2_W-1:0] build_log2;
  longint                 centre_sum;
  longint                 centre_rounded;
  logic   [   FINE_W-1:0] centre_expected;
  logic                   centre_half;

  always_ff @(posedge clk) begin
    if (build) begin
      build_log2 <= log2_eff;
    end
  end

  // The bins hold still during a pass, so the centre is taken from them directly.
  always_comb begin
    centre_sum = longint'(histogram[build_code]);
    for (int bin = 0; bin < CD_BINS; bin++) begin
      if (bin < int'(build_code)) begin
        centre_sum = centre_sum + 2 * longint'(histogram[bin]);
      end
    end
    centre_rounded = ((centre_sum << CENTRE_SHIFT) + ((longint'(1) << build_log2) >> 1)) >>
        build_log2;
    centre_expected = FINE_W'((centre_rounded > FINE_MAX) ? FINE_MAX : centre_rounded);
    centre_half = build_log2 > CD_LOG2_W'(CENTRE_SHIFT) &&
        ((centre_sum << CENTRE_SHIFT) & ((longint'(1) << build_log2) - 1)) ==
        (longint'(1) << build_log2) >> 1;
  end

  c_build_clamped :
  cover property (build_we && centre_rounded > FINE_MAX);

  c_build_half_up :
  cover property (build_we && centre_half);

  a_build_value :
  assert property (build_we |-> build_value == centre_expected)
  else
    $error(
        "FINE code %0d built as %0d, expected %0d",
        $sampled(
            build_code
        ),
        $sampled(
            build_value
        ),
        $sampled(
            centre_expected
        )
    );

endmodule

bind brg_tdc brg_tdc_checker u_tdc_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (cfg.run),
    .accept          (accept),
    .hit_valid       (hit_valid_q),
    .word_valid      (word_valid),
    .table_ram_access(u_fine_ram.stage_access),
    .table_req       (tbl.req),
    .table_ack       (tbl.ack),
    .build_we        (build_we),
    .build           (cmd.cd_build),
    .clear           (cmd.cd_clear),
    .table_write     (u_density.table_write),
    .fine_ack        (fine_ack),
    .table_rdata     (tbl.rdata),
    .cd_log2         (cfg.cd_log2),
    .log2_eff        (u_density.log2_eff),
    .build_code      (build_code),
    .build_value     (build_value),
    .histogram       (u_density.histogram)
);
