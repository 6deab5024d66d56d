// =============================================================================
// brg_tbl_if.sv : indirect table access, register block to one unit
// =============================================================================

interface brg_tbl_if;
  import brg_pkg::*;

  // request, one clock
  logic                   req;
  logic                   we;
  logic [TBL_SEL_W-1:0]   sel;
  logic [TBL_ADDR_W-1:0]  addr;
  logic [TBL_DATA_W-1:0]  wdata;

  // completion, one clock, at most TBL_MAX_LATENCY clocks after req
  logic                   ack;
  logic [TBL_DATA_W-1:0]  rdata;

  modport host (
    output req,
    output we,
    output sel,
    output addr,
    output wdata,
    input  ack,
    input  rdata
  );

  modport unit (
    input  req,
    input  we,
    input  sel,
    input  addr,
    input  wdata,
    output ack,
    output rdata
  );
endinterface
