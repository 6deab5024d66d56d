// =============================================================================
// brg_tbl_ram.sv : table memory with datapath and table ports
// =============================================================================

// PACK entries share one memory word, entry 0 in the low bits. Table reads and
// writes take three clocks from request to ack. Because a memory word has no
// write mask, a table write of a packed entry reads its word in the first
// clock and writes the merged word back in the third. The datapath port reads
// one entry, or with PACK = 1 also writes one, and its read data appears on
// the clock after the read and holds until the next read of either port.
// Table accesses come only while the datapath port is quiet.
module brg_tbl_ram
  import brg_pkg::*;
#(
  parameter int  DEPTH  = 2048,
  parameter int  WIDTH  = 16,
  parameter int  PACK   = 1,
  parameter bit  SIGNED = 1'b0,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic                  clk,
  input  logic                  rst_n,

  input  logic                  data_en,
  input  logic                  data_we,
  input  logic [    ADDR_W-1:0] data_addr,
  input  logic [     WIDTH-1:0] data_wdata,
  output logic [     WIDTH-1:0] data_rdata,

  input  logic                  table_req,
  input  logic                  table_we,
  input  logic [    ADDR_W-1:0] table_addr,
  input  logic [     WIDTH-1:0] table_wdata,
  output logic                  table_ack,
  output logic [TBL_DATA_W-1:0] table_rdata,
  output logic                  table_busy
);

  localparam int LANE_SHIFT  = $clog2(PACK);
  localparam int LANE_W      = (PACK > 1) ? LANE_SHIFT : 1;
  localparam int WORDS       = DEPTH / PACK;
  localparam int WORD_ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int WORD_W      = PACK * WIDTH;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef logic [     LANE_W-1:0] lane_t;
  typedef logic [     WIDTH-1:0]  entry_t;

  if (PACK < 1 || (PACK & (PACK - 1)) != 0 || DEPTH % PACK != 0) begin : g_bad_pack
    $error("PACK must be a power of two that divides DEPTH");
  end

  function automatic word_addr_t word_of(input logic [ADDR_W-1:0] addr);
    return word_addr_t'(addr >> LANE_SHIFT);
  endfunction

  function automatic lane_t lane_of(input logic [ADDR_W-1:0] addr);
    return lane_t'(addr & ADDR_W'(PACK - 1));
  endfunction

  // A shift, not a part select, because with PACK = 1 the one-bit lane could
  // index past the word.
  function automatic entry_t pick(input logic [WORD_W-1:0] word, input lane_t lane);
    return entry_t'(word >> (lane * WIDTH));
  endfunction

  // ---------------------------------------------------------------------------
  // Table pipeline
  // ---------------------------------------------------------------------------
  logic                  stage_access;
  logic                  stage_capture;
  logic                  stage_write;
  logic                  table_we_q;
  logic [    ADDR_W-1:0] table_addr_q;
  entry_t                table_wdata_q;
  entry_t                table_rdata_q;
  logic [    WORD_W-1:0] ram_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_access  <= 1'b0;
      stage_capture <= 1'b0;
      table_ack     <= 1'b0;
    end else begin
      stage_access  <= table_req;
      stage_capture <= stage_access;
      table_ack     <= stage_capture;
    end
  end

  // Only a packed table writes back, so an unpacked one has no write stage.
  if (PACK > 1) begin : g_write_stage
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_write <= 1'b0;
      end else begin
        stage_write <= stage_capture && table_we_q;
      end
    end
  end else begin : g_no_write_stage
    assign stage_write = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (table_req) begin
      table_we_q    <= table_we;
      table_addr_q  <= table_addr;
      table_wdata_q <= table_wdata;
    end
  end

  // read-back, held at the entry width and extended to the data register
  always_ff @(posedge clk) begin
    if (stage_capture) begin
      table_rdata_q <= pick(ram_rdata, lane_of(table_addr_q));
    end
  end

  if (SIGNED) begin : g_signed_rdata
    assign table_rdata = TBL_DATA_W'($signed(table_rdata_q));
  end else begin : g_unsigned_rdata
    assign table_rdata = TBL_DATA_W'(table_rdata_q);
  end

  assign table_busy  = stage_access || stage_capture || stage_write || table_ack;

  // ---------------------------------------------------------------------------
  // Memory port
  // ---------------------------------------------------------------------------
  logic              ram_en;
  logic              ram_we;
  word_addr_t        ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic              table_turn;
  logic              direct_write;
  lane_t             data_lane_q;

  assign table_turn   = stage_access || stage_write;
  assign direct_write = stage_access && table_we_q && (PACK == 1);
  assign ram_en       = data_en || table_turn;
  assign ram_we       = (data_en && data_we) || direct_write || stage_write;
  assign ram_addr     = table_turn ? word_of(table_addr_q) : word_of(data_addr);

  if (PACK > 1) begin : g_packed
    logic [WORD_W-1:0] merged_q;

    // read word with the written entry replaced
    always_ff @(posedge clk) begin
      if (stage_capture) begin
        for (int lane = 0; lane < PACK; lane++) begin
          merged_q[lane*WIDTH+:WIDTH] <= (lane_t'(lane) == lane_of(table_addr_q)) ? table_wdata_q
              : ram_rdata[lane*WIDTH+:WIDTH];
        end
      end
    end

    assign ram_wdata = merged_q;

    // datapath writes only reach unpacked tables
    logic unused_data_wdata;

    assign unused_data_wdata = ^data_wdata;
  end else begin : g_single
    assign ram_wdata = table_turn ? WORD_W'(table_wdata_q) : WORD_W'(data_wdata);
  end

  brg_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .read_fields(1'b1),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // lane of the last datapath read
  always_ff @(posedge clk) begin
    if (data_en && !data_we) begin
      data_lane_q <= lane_of(data_addr);
    end
  end

  assign data_rdata = pick(ram_rdata, data_lane_q);

endmodule
