// =============================================================================
// brg_ram_sp.sv : single-port RAM wrapper, macros or flops
// =============================================================================

// Read data appears on the clock after a read and holds until the next read.
// Arrays of up to FLOP_MAX_BITS bits stay in flops. Larger ones are tiled from
// 256 x 32 macros when at most 256 deep, otherwise from 2048 x 39 macros.
module brg_ram_sp #(
  parameter int  DEPTH = 256,
  parameter int  WIDTH = 32,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  wdata,
  output logic [WIDTH-1:0]  rdata
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  localparam int FLOP_MAX_BITS = 4096;
  localparam int SMALL_DEPTH   = 256;
  localparam int SMALL_WIDTH   = 32;
  localparam int LARGE_DEPTH   = 2048;
  localparam int LARGE_WIDTH   = 39;
  localparam bit USE_FLOPS     = (DEPTH * WIDTH) <= FLOP_MAX_BITS;
  localparam bit USE_SMALL     = !USE_FLOPS && (DEPTH <= SMALL_DEPTH);
  localparam int TILE_DEPTH    = USE_SMALL ? SMALL_DEPTH : LARGE_DEPTH;
  localparam int TILE_WIDTH    = USE_SMALL ? SMALL_WIDTH : LARGE_WIDTH;
  localparam int TILE_ADDR_W   = $clog2(TILE_DEPTH);
  localparam int ROWS          = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS          = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W         = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_WIDTH     = COLS * TILE_WIDTH;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem [DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macros

    logic [PAD_WIDTH-1:0]             wdata_pad;
    logic [ROWS-1:0][PAD_WIDTH-1:0]   row_rdata;
    logic [TILE_ADDR_W-1:0]           tile_addr;
    logic [ROW_W-1:0]                 row_sel;

    assign wdata_pad = PAD_WIDTH'(wdata);
    assign tile_addr = TILE_ADDR_W'(addr);

    if (ROWS > 1) begin : g_row_sel
      logic [ROW_W-1:0] row_sel_q;

      assign row_sel = addr[ADDR_W-1:TILE_ADDR_W];

      // row of the last read, for the output mux
      always_ff @(posedge clk) begin
        if (en && !we) begin
          row_sel_q <= row_sel;
        end
      end

      assign rdata = WIDTH'(row_rdata[row_sel_q]);
    end else begin : g_one_row
      assign row_sel   = '0;
      assign rdata     = WIDTH'(row_rdata[0]);
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_ce;
      logic row_clk;

      assign row_ce = en && (row_sel == ROW_W'(row));

      // A macro draws clock power on every edge, enabled or not, so each row
      // is clocked only in the clocks that access it. The macros hold no scan
      // state, so the gate takes no test enable.
      brg_clock_gate u_row_gate (
        .clk        (clk),
        .enable     (row_ce),
        .test_enable(1'b0),
        .gclk       (row_clk)
      );

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (USE_SMALL) begin : g_small
          fakeram7_256x32 u_ram (
            .clk     (row_clk),
            .ce_in   (row_ce),
            .we_in   (we),
            .addr_in (tile_addr),
            .wd_in   (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out  (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_large
          fakeram7_2048x39 u_ram (
            .clk     (row_clk),
            .ce_in   (row_ce),
            .we_in   (we),
            .addr_in (tile_addr),
            .wd_in   (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out  (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

  end

endmodule
