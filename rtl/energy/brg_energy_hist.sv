// =============================================================================
// brg_energy_hist.sv : saturating histogram on a single-port RAM
// =============================================================================

module brg_energy_hist
  import brg_pkg::*;
#(
    parameter  int DEPTH      = 4096,
    parameter  int FIFO_DEPTH = 8,
    localparam int ADDR_W     = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input  logic              update,
    input  logic [ADDR_W-1:0] update_addr,
    output logic              drop,

    input logic clear,

    input  logic                  tbl_access,
    input  logic                  tbl_we,
    input  logic [    ADDR_W-1:0] tbl_addr,
    input  logic [HIST_BIN_W-1:0] tbl_wdata,
    output logic [HIST_BIN_W-1:0] rdata,

    output logic idle
);

  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Update FIFO
  // ---------------------------------------------------------------------------
  logic               push;
  logic               pop;
  logic               fifo_full;
  logic               fifo_empty;
  logic [ ADDR_W-1:0] head_addr;
  logic [COUNT_W-1:0] fifo_count;
  logic               clearing_q;
  logic [ ADDR_W-1:0] clear_addr_q;

  // Updates that meet a clear pass are dropped, because the pass owns the RAM.
  assign push = update && !fifo_full && !clear && !clearing_q;
  assign drop = update && !push;

  brg_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(ADDR_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (push),
      .push_data(update_addr),
      .full     (fifo_full),
      .pop      (pop),
      .pop_data (head_addr),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Read-modify-write
  // ---------------------------------------------------------------------------
  // A read takes one clock and its write the next. The bin written last is
  // remembered, so a following update of the same bin skips the read and
  // writes its count plus one at once.
  logic                  pending_q;
  logic                  known_q;
  logic [    ADDR_W-1:0] bin_addr_q;
  logic [HIST_BIN_W-1:0] bin_value_q;
  logic                  forward;
  logic                  read;
  logic                  write;
  logic [HIST_BIN_W-1:0] source;
  logic [HIST_BIN_W-1:0] count_next;

  assign forward    = !pending_q && !fifo_empty && known_q && (head_addr == bin_addr_q);
  assign read       = !pending_q && !fifo_empty && !forward;
  assign write      = pending_q || forward;
  assign pop        = read || forward;
  assign source     = pending_q ? rdata : bin_value_q;
  assign count_next = (&source) ? source : source + 1'b1;

  // ---------------------------------------------------------------------------
  // Clear pass
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q    <= 1'b0;
      known_q      <= 1'b0;
      clearing_q   <= 1'b0;
      clear_addr_q <= '0;
    end else begin
      pending_q <= read;
      if (clear || clearing_q || (tbl_access && tbl_we) || read) begin
        known_q <= 1'b0;
      end else if (write) begin
        known_q <= 1'b1;
      end
      if (clear) begin
        clearing_q   <= 1'b1;
        clear_addr_q <= '0;
      end else if (clearing_q) begin
        clearing_q   <= (clear_addr_q != ADDR_W'(DEPTH - 1));
        clear_addr_q <= clear_addr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      bin_addr_q <= head_addr;
    end
    if (write) begin
      bin_value_q <= count_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Bin RAM
  // ---------------------------------------------------------------------------
  logic                  ram_en;
  logic                  ram_we;
  logic [    ADDR_W-1:0] ram_addr;
  logic [HIST_BIN_W-1:0] ram_wdata;

  always_comb begin
    ram_en = read || write || clearing_q || tbl_access;
    ram_we = write || clearing_q || (tbl_access && tbl_we);
    if (clearing_q) begin
      ram_addr  = clear_addr_q;
      ram_wdata = '0;
    end else if (tbl_access) begin
      ram_addr  = tbl_addr;
      ram_wdata = tbl_wdata;
    end else begin
      ram_addr  = write ? bin_addr_q : head_addr;
      ram_wdata = count_next;
    end
  end

  brg_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(HIST_BIN_W)
  ) u_bins (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(rdata)
  );

  assign idle = (fifo_count == '0) && !pending_q && !clearing_q;

endmodule
