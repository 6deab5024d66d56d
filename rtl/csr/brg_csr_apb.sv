// =============================================================================
// brg_csr_apb.sv : APB4 slave phases, errors and table wait
// =============================================================================

module brg_csr_apb
  import brg_pkg::*;
  import brg_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_STRB_W-1:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // decode of the present address
    input logic [APB_DATA_W-1:0] read_data,
    input logic                  addr_mapped,
    input logic                  addr_read_only,
    input logic                  addr_tbl_data,
    input logic                  addr_idle_write,
    input logic                  tbl_in_range,
    input logic                  idle,

    // table window
    output logic                  tbl_stage,
    output logic                  tbl_launch,
    input  logic                  tbl_ack,
    input  logic [TBL_DATA_W-1:0] tbl_rdata,

    // effects of a transfer
    output logic busy,
    output logic read_capture,
    output logic write_en,
    output logic tbl_advance
);

  typedef enum logic [1:0] {
    APB_IDLE       = 2'd0,
    APB_RESPOND    = 2'd1,
    APB_TABLE_WAIT = 2'd2
  } apb_state_e;

  localparam logic [APB_STRB_W-1:0] FULL_STROBE = '1;

  apb_state_e                  state;
  logic                        capture;
  logic                        complete;
  logic                        error;
  logic                        decode_error;
  logic                        table_go;
  logic                        error_q;
  logic                        table_q;
  logic       [APB_DATA_W-1:0] rdata_q;

  // ---------------------------------------------------------------------------
  // Decode at capture
  // ---------------------------------------------------------------------------
  // A transfer is decoded in its setup clock, so the access phase can answer
  // from flops. An access phase met in APB_IDLE (setup lost to a reset) is
  // decoded there and answered one clock later.
  assign capture = rst_n && psel && (state == APB_IDLE);

  // STATUS.IDLE comes late from the other units, so it reaches only the
  // request and the phase state. The table window is staged at every
  // table-data capture and read data is loaded from the decode alone, which
  // is exact because a table-data read decodes to zero.
  assign decode_error = !addr_mapped || (pwrite && addr_read_only);

  always_comb begin
    error = decode_error;
    if (pwrite && addr_idle_write && !idle) begin
      error = 1'b1;
    end
    if (addr_tbl_data) begin
      if (!idle || !tbl_in_range || (pwrite && (pstrb != FULL_STROBE))) begin
        error = 1'b1;
      end
    end
  end

  assign table_go     = addr_tbl_data && !error;
  assign tbl_stage    = capture && addr_tbl_data;
  assign tbl_launch   = capture && table_go;
  assign read_capture = capture && !pwrite;

  // ---------------------------------------------------------------------------
  // Phase state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= APB_IDLE;
      error_q <= 1'b0;
      table_q <= 1'b0;
    end else begin
      unique case (state)
        APB_IDLE: begin
          if (capture) begin
            error_q <= error;
            table_q <= table_go;
            state   <= table_go ? APB_TABLE_WAIT : APB_RESPOND;
          end
        end
        APB_TABLE_WAIT: begin
          if (tbl_ack) begin
            state <= APB_RESPOND;
          end
        end
        APB_RESPOND: begin
          state <= APB_IDLE;
        end
        default: begin
          state <= APB_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (read_capture) begin
      rdata_q <= decode_error ? '0 : read_data;
    end else if ((state == APB_TABLE_WAIT) && tbl_ack && !pwrite) begin
      rdata_q <= tbl_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  assign pready      = rst_n && (state == APB_RESPOND);
  assign pslverr     = pready && error_q;
  assign prdata      = rdata_q;
  assign busy        = (state != APB_IDLE);
  assign complete    = pready && psel && penable;
  assign write_en    = complete && pwrite && !error_q && !table_q;
  assign tbl_advance = complete && table_q;

endmodule
