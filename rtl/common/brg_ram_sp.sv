// =============================================================================
// brg_ram_sp.sv : single-port RAM wrapper, macros or flops
// =============================================================================

// Read data appears on the clock after a read and holds until the next read of
// the same field. A write stores every field. A read fetches the fields set in
// read_fields and may leave the others at any value.
//
// Arrays of up to ENABLE_MAX_BITS bits are flops with load enables. Arrays of up
// to FLOP_MAX_BITS bits are flops in groups of up to GROUP_MAX_W bits, each
// group with a clock gate that opens only to write it. Larger arrays are tiled
// from the macro that gives the fewest instances (then the least area), with no
// field split across two macros and the fields spread evenly over the columns.
module brg_ram_sp #(
  parameter int  DEPTH   = 256,
  parameter int  WIDTH   = 32,
  parameter int  FIELD_W = WIDTH,
  localparam int FIELDS  = WIDTH / FIELD_W,
  localparam int ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [FIELDS-1:0] read_fields,
  input  logic [WIDTH-1:0]  wdata,
  output logic [WIDTH-1:0]  rdata
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  localparam int FLOP_MAX_BITS = 16384;
  localparam int NUM_KINDS     = 3;
  localparam int KIND_256X32   = 0;
  localparam int KIND_256X256  = 1;
  localparam int KIND_2048X39  = 2;

  localparam int KIND_DEPTH [NUM_KINDS] = '{256, 256, 2048};
  localparam int KIND_WIDTH [NUM_KINDS] = '{32, 256, 39};

  // whole fields per macro, or the bare width for an array of one field
  function automatic int kind_fields(int kind);
    if (FIELDS == 1) begin
      return 1;
    end
    return KIND_WIDTH[kind] / FIELD_W;
  endfunction

  function automatic int kind_cols(int kind);
    if (FIELDS == 1) begin
      return (WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind];
    end
    if (kind_fields(kind) == 0) begin
      return 0;
    end
    return (FIELDS + kind_fields(kind) - 1) / kind_fields(kind);
  endfunction

  function automatic int kind_count(int kind);
    return ((DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind]) * kind_cols(kind);
  endfunction

  function automatic int best_kind();
    int best = -1;
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      if (kind_cols(kind) > 0) begin
        if (best < 0 || kind_count(kind) < kind_count(best) ||
            (kind_count(kind) == kind_count(best) &&
             KIND_DEPTH[kind] * KIND_WIDTH[kind] < KIND_DEPTH[best] * KIND_WIDTH[best])) begin
          best = kind;
        end
      end
    end
    return best;
  endfunction

  localparam bit USE_FLOPS   = (DEPTH * WIDTH) <= FLOP_MAX_BITS;
  localparam int KIND        = best_kind();
  localparam int TILE_DEPTH  = KIND_DEPTH[KIND];
  localparam int TILE_WIDTH  = KIND_WIDTH[KIND];
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS        = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS        = kind_cols(KIND);
  localparam int COL_FIELDS  = (FIELDS == 1) ? 1 : (FIELDS + COLS - 1) / COLS;
  localparam int COL_BITS    = (FIELDS == 1) ? TILE_WIDTH : COL_FIELDS * FIELD_W;
  localparam int ROW_W       = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_FIELDS  = COLS * COL_FIELDS;
  localparam int PAD_WIDTH   = COLS * COL_BITS;

  // ---------------------------------------------------------------------------
  // Flop arrays
  // ---------------------------------------------------------------------------
  // The proofs run with every clock gate open, where gates that act as write
  // enables would load every group in every clock. The small arrays that the
  // proofs cover therefore keep load enables.
  localparam int ENABLE_MAX_BITS = 4096;

  // A gate per group rather than per word leaks less, and the merge of the
  // written word into its group is shared by all groups.
  localparam int GROUP_MAX_W     = 64;

  function automatic int group_words();
    int words = 1;
    while (2 * words * WIDTH <= GROUP_MAX_W && DEPTH % (2 * words) == 0) begin
      words = 2 * words;
    end
    return words;
  endfunction

  localparam bit USE_ENABLES  = (DEPTH * WIDTH) <= ENABLE_MAX_BITS;
  localparam int GROUP_WORDS  = group_words();
  localparam int GROUPS       = DEPTH / GROUP_WORDS;
  localparam int GROUP_W      = GROUP_WORDS * WIDTH;
  localparam int LANE_SHIFT   = $clog2(GROUP_WORDS);
  localparam int LANE_W       = (GROUP_WORDS > 1) ? LANE_SHIFT : 1;
  localparam int GROUP_ADDR_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  if (USE_ENABLES) begin : g_flops

    logic [WIDTH-1:0] mem [DEPTH];
    logic             unused_read_fields;

    // every field is read
    assign unused_read_fields = ^read_fields;

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else if (USE_FLOPS) begin : g_groups

    logic                    write;
    logic                    read;
    logic                    write_clk;
    logic                    read_clk;
    logic [GROUP_ADDR_W-1:0] group_addr;
    logic [      LANE_W-1:0] lane;
    logic [     GROUP_W-1:0] groups [GROUPS];
    logic [     GROUP_W-1:0] group_rdata;
    logic [     GROUP_W-1:0] group_wdata;
    logic                    unused_read_fields;

    // every field is read
    assign unused_read_fields = ^read_fields;

    assign write       = en && we;
    assign read        = en && !we;
    assign group_addr  = GROUP_ADDR_W'(addr >> LANE_SHIFT);
    assign lane        = LANE_W'(addr & ADDR_W'(GROUP_WORDS - 1));
    assign group_rdata = groups[group_addr];

    // group with the written word replaced
    always_comb begin
      for (int part = 0; part < GROUP_WORDS; part++) begin
        group_wdata[part*WIDTH+:WIDTH] = (LANE_W'(part) == lane) ? wdata
            : group_rdata[part*WIDTH+:WIDTH];
      end
    end

    // A group sees a clock edge only when written and the read register only
    // when read, so no flop has a load enable. These gates are the write and
    // read enables and take no test enable, because an open gate would load
    // its flops in every clock.
    brg_clock_gate u_write_gate (
      .clk        (clk),
      .enable     (write),
      .test_enable(1'b0),
      .gclk       (write_clk)
    );

    brg_clock_gate u_read_gate (
      .clk        (clk),
      .enable     (read),
      .test_enable(1'b0),
      .gclk       (read_clk)
    );

    for (genvar index = 0; index < GROUPS; index++) begin : g_group
      logic               group_clk;
      logic [GROUP_W-1:0] value;

      brg_clock_gate u_group_gate (
        .clk        (write_clk),
        .enable     (write && (group_addr == GROUP_ADDR_W'(index))),
        .test_enable(1'b0),
        .gclk       (group_clk)
      );

      always_ff @(posedge group_clk) begin
        value <= group_wdata;
      end

      assign groups[index] = value;
    end

    always_ff @(posedge read_clk) begin
      rdata <= WIDTH'(group_rdata >> (lane * WIDTH));
    end

  end else begin : g_macros

    logic [PAD_WIDTH-1:0]           wdata_pad;
    logic [ROWS-1:0][PAD_WIDTH-1:0] row_rdata;
    logic [PAD_FIELDS-1:0]          fields_pad;
    logic [COLS-1:0]                col_read;
    logic [TILE_ADDR_W-1:0]         tile_addr;
    logic [ROW_W-1:0]               row_sel;

    assign wdata_pad  = PAD_WIDTH'(wdata);
    assign fields_pad = PAD_FIELDS'(read_fields);
    assign tile_addr  = TILE_ADDR_W'(addr);

    // columns that hold a requested field
    for (genvar col = 0; col < COLS; col++) begin : g_col_read
      assign col_read[col] = |fields_pad[col*COL_FIELDS+:COL_FIELDS];
    end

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
      assign row_sel = '0;
      assign rdata   = WIDTH'(row_rdata[0]);
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic                  tile_ce;
        logic                  tile_clk;
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_ce    = en && (row_sel == ROW_W'(row)) && (we || col_read[col]);
        assign tile_wdata = TILE_WIDTH'(wdata_pad[col*COL_BITS+:COL_BITS]);
        assign row_rdata[row][col*COL_BITS+:COL_BITS] = COL_BITS'(tile_rdata);

        // A macro draws clock power on every edge, enabled or not, so each
        // macro is clocked only in the clocks that access it. The macros hold
        // no scan state, so the gate takes no test enable.
        brg_clock_gate u_tile_gate (
          .clk        (clk),
          .enable     (tile_ce),
          .test_enable(1'b0),
          .gclk       (tile_clk)
        );

        if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_ram (
            .clk     (tile_clk),
            .ce_in   (tile_ce),
            .we_in   (we),
            .addr_in (tile_addr),
            .wd_in   (tile_wdata),
            .rd_out  (tile_rdata)
          );
        end else if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_ram (
            .clk     (tile_clk),
            .ce_in   (tile_ce),
            .we_in   (we),
            .addr_in (tile_addr),
            .wd_in   (tile_wdata),
            .rd_out  (tile_rdata)
          );
        end else if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_ram (
            .clk     (tile_clk),
            .ce_in   (tile_ce),
            .we_in   (we),
            .addr_in (tile_addr),
            .wd_in   (tile_wdata),
            .rd_out  (tile_rdata)
          );
        end else begin : g_no_macro
          $error("brg_ram_sp: no macro holds a %0d-bit field", FIELD_W);
        end
      end
    end

  end

endmodule
