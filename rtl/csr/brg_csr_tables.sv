// =============================================================================
// brg_csr_tables.sv : indirect table window routed to owning units
// =============================================================================

module brg_csr_tables
  import brg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // window registers
    input  logic [ TBL_SEL_W-1:0] tbl_sel,
    input  logic [TBL_ADDR_W-1:0] tbl_addr,
    output logic                  tbl_in_range,

    // access from the APB side
    input  logic                  stage,
    input  logic                  launch,
    input  logic                  write,
    input  logic [TBL_DATA_W-1:0] write_data,
    output logic                  ack,
    output logic [TBL_DATA_W-1:0] ack_data,

    brg_tbl_if.host tbl_ingest,
    brg_tbl_if.host tbl_pulse,
    brg_tbl_if.host tbl_anger,
    brg_tbl_if.host tbl_energy,
    brg_tbl_if.host tbl_tdc,
    brg_tbl_if.host tbl_match
);

  // owning units, one request line each
  localparam int OWNER_INGEST = 0;
  localparam int OWNER_PULSE = 1;
  localparam int OWNER_ANGER = 2;
  localparam int OWNER_ENERGY = 3;
  localparam int OWNER_TDC = 4;
  localparam int OWNER_MATCH = 5;
  localparam int NUM_OWNERS = 6;

  localparam int SIZE_W = TBL_ADDR_W + 1;

  logic [NUM_OWNERS-1:0]                 owner;
  logic [    SIZE_W-1:0]                 table_size;
  logic [NUM_OWNERS-1:0]                 req_q;
  logic [NUM_OWNERS-1:0]                 owner_q;
  logic                                  we_q;
  logic [ TBL_SEL_W-1:0]                 sel_q;
  logic [TBL_ADDR_W-1:0]                 addr_q;
  logic [TBL_DATA_W-1:0]                 wdata_q;
  logic [NUM_OWNERS-1:0]                 unit_ack;
  logic [NUM_OWNERS-1:0][TBL_DATA_W-1:0] unit_rdata;

  // ---------------------------------------------------------------------------
  // Owner and size
  // ---------------------------------------------------------------------------
  always_comb begin
    owner      = '0;
    table_size = '0;
    unique case (tbl_sel)
      TBL_COEF: begin
        owner[OWNER_PULSE] = 1'b1;
        table_size         = SIZE_W'(TBL_COEF_SIZE);
      end
      TBL_DESC: begin
        owner[OWNER_PULSE] = 1'b1;
        table_size         = SIZE_W'(TBL_DESC_SIZE);
      end
      TBL_POSMAP: begin
        owner[OWNER_ANGER] = 1'b1;
        table_size         = SIZE_W'(TBL_POSMAP_SIZE);
      end
      TBL_GAIN: begin
        owner[OWNER_ENERGY] = 1'b1;
        table_size          = SIZE_W'(TBL_GAIN_SIZE);
      end
      TBL_SKEW: begin
        owner[OWNER_MATCH] = 1'b1;
        table_size         = SIZE_W'(TBL_SKEW_SIZE);
      end
      TBL_FINE: begin
        owner[OWNER_TDC] = 1'b1;
        table_size       = SIZE_W'(TBL_FINE_SIZE);
      end
      TBL_FLOOD: begin
        owner[OWNER_ENERGY] = 1'b1;
        table_size          = SIZE_W'(TBL_FLOOD_SIZE);
      end
      TBL_SPECTRA: begin
        owner[OWNER_ENERGY] = 1'b1;
        table_size          = SIZE_W'(TBL_SPECTRA_SIZE);
      end
      TBL_CDHIST: begin
        owner[OWNER_TDC] = 1'b1;
        table_size       = SIZE_W'(TBL_CDHIST_SIZE);
      end
      TBL_BASELINE: begin
        owner[OWNER_INGEST] = 1'b1;
        table_size          = SIZE_W'(TBL_BASELINE_SIZE);
      end
      TBL_WALK: begin
        owner[OWNER_MATCH] = 1'b1;
        table_size         = SIZE_W'(TBL_WALK_SIZE);
      end
      default: begin
      end
    endcase
  end

  // An unknown selection has size zero, so no address is in range
  assign tbl_in_range = ({1'b0, tbl_addr} < table_size);

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q   <= '0;
      owner_q <= '0;
    end else begin
      req_q <= launch ? owner : '0;
      if (stage) begin
        owner_q <= owner;
      end
    end
  end

  // The window is staged on every table-data capture, also one that fails.
  // The owners act on it only with a request.
  always_ff @(posedge clk) begin
    if (stage) begin
      we_q    <= write;
      sel_q   <= tbl_sel;
      addr_q  <= tbl_addr;
      wdata_q <= write_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit ports
  // ---------------------------------------------------------------------------
  assign tbl_ingest.req           = req_q[OWNER_INGEST];
  assign tbl_pulse.req            = req_q[OWNER_PULSE];
  assign tbl_anger.req            = req_q[OWNER_ANGER];
  assign tbl_energy.req           = req_q[OWNER_ENERGY];
  assign tbl_tdc.req              = req_q[OWNER_TDC];
  assign tbl_match.req            = req_q[OWNER_MATCH];

  assign tbl_ingest.we            = we_q;
  assign tbl_pulse.we             = we_q;
  assign tbl_anger.we             = we_q;
  assign tbl_energy.we            = we_q;
  assign tbl_tdc.we               = we_q;
  assign tbl_match.we             = we_q;

  assign tbl_ingest.sel           = sel_q;
  assign tbl_pulse.sel            = sel_q;
  assign tbl_anger.sel            = sel_q;
  assign tbl_energy.sel           = sel_q;
  assign tbl_tdc.sel              = sel_q;
  assign tbl_match.sel            = sel_q;

  assign tbl_ingest.addr          = addr_q;
  assign tbl_pulse.addr           = addr_q;
  assign tbl_anger.addr           = addr_q;
  assign tbl_energy.addr          = addr_q;
  assign tbl_tdc.addr             = addr_q;
  assign tbl_match.addr           = addr_q;

  assign tbl_ingest.wdata         = wdata_q;
  assign tbl_pulse.wdata          = wdata_q;
  assign tbl_anger.wdata          = wdata_q;
  assign tbl_energy.wdata         = wdata_q;
  assign tbl_tdc.wdata            = wdata_q;
  assign tbl_match.wdata          = wdata_q;

  assign unit_ack[OWNER_INGEST]   = tbl_ingest.ack;
  assign unit_ack[OWNER_PULSE]    = tbl_pulse.ack;
  assign unit_ack[OWNER_ANGER]    = tbl_anger.ack;
  assign unit_ack[OWNER_ENERGY]   = tbl_energy.ack;
  assign unit_ack[OWNER_TDC]      = tbl_tdc.ack;
  assign unit_ack[OWNER_MATCH]    = tbl_match.ack;

  assign unit_rdata[OWNER_INGEST] = tbl_ingest.rdata;
  assign unit_rdata[OWNER_PULSE]  = tbl_pulse.rdata;
  assign unit_rdata[OWNER_ANGER]  = tbl_anger.rdata;
  assign unit_rdata[OWNER_ENERGY] = tbl_energy.rdata;
  assign unit_rdata[OWNER_TDC]    = tbl_tdc.rdata;
  assign unit_rdata[OWNER_MATCH]  = tbl_match.rdata;

  // ---------------------------------------------------------------------------
  // Completion from the owner only
  // ---------------------------------------------------------------------------
  always_comb begin
    ack_data = '0;
    for (int unit = 0; unit < NUM_OWNERS; unit++) begin
      if (owner_q[unit]) begin
        ack_data |= unit_rdata[unit];
      end
    end
  end

  assign ack = |(unit_ack & owner_q);

endmodule
