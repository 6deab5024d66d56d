// =============================================================================
// brg_tdc_density.sv : code-density histogram and fine table builder
// =============================================================================

module brg_tdc_density
  import brg_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [CD_LOG2_W-1:0] cd_log2,
    input logic                 clear,
    input logic                 build,

    // counted hits
    input logic                   count_valid,
    input logic [FINE_CODE_W-1:0] count_code,

    // table port
    input  logic                   table_write,
    input  logic [FINE_CODE_W-1:0] table_bin,
    input  logic [ CD_COUNT_W-1:0] table_wdata,
    output logic [ CD_COUNT_W-1:0] table_rdata,

    // fine table writes of the build pass
    output logic                   fine_we,
    output logic [FINE_CODE_W-1:0] fine_code,
    output logic [     FINE_W-1:0] fine_value,

    output logic done,
    output logic busy
);

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  localparam int LOG2_MIN = 12;
  localparam int LOG2_MAX = CD_COUNT_W;
  localparam int TOTAL_W = CD_COUNT_W + 1;
  localparam int SCALE_W = $clog2(LOG2_MAX - LOG2_MIN + 1);
  localparam logic [FINE_W-1:0] FINE_MAX = '1;

  // Centres are summed at the scale of the smallest CD_LOG2, which needs no
  // shift. A larger setting shifts right by its distance from it, rounding.
  localparam int BIN_SHIFT = FINE_W - 1 - LOG2_MIN;
  localparam int PREFIX_SHIFT = BIN_SHIFT + 1;
  localparam int ACCUM_W = CD_COUNT_W + FINE_CODE_W + PREFIX_SHIFT + 1;

  logic [CD_LOG2_W-1:0] log2_eff;
  logic [  TOTAL_W-1:0] total_last;
  logic [  SCALE_W-1:0] shift;
  logic [  ACCUM_W-1:0] half_unit;

  // out-of-range settings are held to the supported 12 to 24
  always_comb begin
    if (cd_log2 < CD_LOG2_W'(LOG2_MIN)) begin
      log2_eff = CD_LOG2_W'(LOG2_MIN);
    end else if (cd_log2 > CD_LOG2_W'(LOG2_MAX)) begin
      log2_eff = CD_LOG2_W'(LOG2_MAX);
    end else begin
      log2_eff = cd_log2;
    end
  end

  assign total_last = (TOTAL_W'(1) << log2_eff) - 1'b1;
  assign shift      = SCALE_W'(log2_eff - CD_LOG2_W'(LOG2_MIN));
  assign half_unit  = (ACCUM_W'(1) << shift) >> 1;

  logic                   scan_active;
  logic [FINE_CODE_W-1:0] scan_code;

  // ---------------------------------------------------------------------------
  // Hit counting
  // ---------------------------------------------------------------------------
  logic [ CD_COUNT_W-1:0] histogram    [CD_BINS];
  logic [    TOTAL_W-1:0] total;
  logic                   counting;
  logic                   update_valid;
  logic [FINE_CODE_W-1:0] update_code;
  logic [ CD_COUNT_W-1:0] update_value;
  logic [ CD_COUNT_W-1:0] read_value;

  assign counting = count_valid && !done;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      total <= '0;
      done  <= 1'b0;
    end else if (counting) begin
      total <= total + 1'b1;
      if (total >= total_last) begin
        done <= 1'b1;
      end
    end
  end

  // Back-to-back hits on one code take the value being written, not the bin.
  assign read_value = (update_valid && update_code == count_code) ? update_value : histogram[count_code];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= counting;
    end
  end

  // A bin stops at its maximum, because with CD_LOG2 at 24 a single code
  // could otherwise wrap to zero.
  always_ff @(posedge clk) begin
    if (counting) begin
      update_code  <= count_code;
      update_value <= (read_value == '1) ? read_value : read_value + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Bins
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      histogram <= '{default: '0};
    end else if (table_write) begin
      histogram[table_bin] <= table_wdata;
    end else if (update_valid) begin
      histogram[update_code] <= update_value;
    end
  end

  // The table port and the build pass never run together, so they share a read mux.
  logic [FINE_CODE_W-1:0] stopped_bin;
  logic [ CD_COUNT_W-1:0] stopped_value;

  assign stopped_bin   = scan_active ? scan_code : table_bin;
  assign stopped_value = histogram[stopped_bin];
  assign table_rdata   = stopped_value;

  // ---------------------------------------------------------------------------
  // Build pass
  // ---------------------------------------------------------------------------
  logic                   bin_valid;
  logic [FINE_CODE_W-1:0] bin_code;
  logic [ CD_COUNT_W-1:0] bin_value;
  logic                   round_valid;
  logic [FINE_CODE_W-1:0] round_code;
  logic [    SCALE_W-1:0] build_shift;
  logic [    ACCUM_W-1:0] accumulator;
  logic [    ACCUM_W-1:0] rounded;
  logic [    ACCUM_W-1:0] scaled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_active <= 1'b0;
      scan_code   <= '0;
      bin_valid   <= 1'b0;
      round_valid <= 1'b0;
      fine_we     <= 1'b0;
    end else begin
      if (build) begin
        scan_active <= 1'b1;
        scan_code   <= '0;
      end else if (scan_active) begin
        scan_active <= scan_code != FINE_CODE_W'(CD_BINS - 1);
        scan_code   <= scan_code + 1'b1;
      end
      bin_valid   <= scan_active;
      round_valid <= bin_valid;
      fine_we     <= round_valid;
    end
  end

  // bin read
  always_ff @(posedge clk) begin
    if (scan_active) begin
      bin_code  <= scan_code;
      bin_value <= stopped_value;
    end
  end

  // The accumulator starts at the rounding half and gains twice each bin, so
  // the centre of a code is one add and the prefix never meets the shifter.
  always_ff @(posedge clk) begin
    if (build) begin
      build_shift <= shift;
      accumulator <= half_unit;
    end else if (bin_valid) begin
      accumulator <= accumulator + (ACCUM_W'(bin_value) << PREFIX_SHIFT);
      rounded     <= accumulator + (ACCUM_W'(bin_value) << BIN_SHIFT);
      round_code  <= bin_code;
    end
  end

  // scale and clamp
  assign scaled = rounded >> build_shift;

  always_ff @(posedge clk) begin
    if (round_valid) begin
      fine_code  <= round_code;
      fine_value <= (scaled > ACCUM_W'(FINE_MAX)) ? FINE_MAX : scaled[FINE_W-1:0];
    end
  end

  assign busy = scan_active || bin_valid || round_valid || fine_we || update_valid;

endmodule
