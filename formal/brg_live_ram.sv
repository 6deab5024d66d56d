// =============================================================================
// brg_live_ram.sv : one-word model of brg_ram_sp for the live-time proof
// =============================================================================

// Same module name and ports as rtl/common/brg_ram_sp.sv, which the proof
// reads in its place. Only the word at the free constant address tracked is
// stored. A read of any other address returns a free value in every clock,
// which covers every content the other words could hold.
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
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [FIELDS-1:0] read_fields,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [WIDTH-1:0]  wdata,
  output logic [WIDTH-1:0]  rdata
);

  logic [ADDR_W-1:0] tracked;
  logic [WIDTH-1:0]  word;
  logic [WIDTH-1:0]  other;

  // The proof script turns the undriven other into a free input.
  always_ff @(posedge clk) begin
    tracked <= tracked;
    if (en && we && addr == tracked) begin
      word <= wdata;
    end
    if (en && !we) begin
      rdata <= (addr == tracked) ? word : other;
    end
  end

endmodule
