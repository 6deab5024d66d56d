// =============================================================================
// brg_energy_hist.sv : saturating histogram, two bins per RAM word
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

    input  logic                  table_req,
    input  logic                  table_we,
    input  logic [    ADDR_W-1:0] table_addr,
    input  logic [HIST_BIN_W-1:0] table_wdata,
    output logic                  table_ack,
    output logic [HIST_BIN_W-1:0] table_rdata,

    output logic idle
);

  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int HALVES = 2;
  localparam int WORDS = DEPTH / HALVES;
  localparam int WORD_ADDR_W = ADDR_W - 1;
  localparam int WORD_W = HALVES * HIST_BIN_W;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef logic [HIST_BIN_W-1:0] bin_t;
  typedef logic [WORD_W-1:0] word_t;

  // bin 2k in the low half, bin 2k + 1 in the high half
  function automatic word_addr_t word_of(input logic [ADDR_W-1:0] addr);
    return word_addr_t'(addr >> 1);
  endfunction

  function automatic bin_t half_of(input word_t word, input logic half);
    return word[half*HIST_BIN_W+:HIST_BIN_W];
  endfunction

  function automatic word_t with_half(input word_t word, input logic half, input bin_t value);
    word_t merged;
    merged                              = word;
    merged[half*HIST_BIN_W+:HIST_BIN_W] = value;
    return merged;
  endfunction

  // ---------------------------------------------------------------------------
  // Update FIFO
  // ---------------------------------------------------------------------------
  logic                     push;
  logic                     pop;
  logic                     fifo_full;
  logic                     fifo_empty;
  logic       [ ADDR_W-1:0] head_addr;
  logic       [COUNT_W-1:0] fifo_count;
  logic                     clearing_q;
  word_addr_t               clear_addr_q;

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
  // A read takes one clock and its write the next. The word written last is
  // kept whole, so a following update of either bin in it skips the read and
  // writes at once, and an update of the other half sees the new value.
  word_t      ram_rdata;
  logic       pending_q;
  logic       known_q;
  word_addr_t word_addr_q;
  logic       half_q;
  word_t      word_value_q;
  logic       forward;
  logic       read;
  logic       write;
  logic       half;
  word_t      source_word;
  bin_t       source;
  bin_t       count_next;
  word_t      word_next;

  assign forward     = !pending_q && !fifo_empty && known_q && (word_of(head_addr) == word_addr_q);
  assign read        = !pending_q && !fifo_empty && !forward;
  assign write       = pending_q || forward;
  assign pop         = read || forward;
  assign half        = pending_q ? half_q : head_addr[0];
  assign source_word = pending_q ? ram_rdata : word_value_q;
  assign source      = half_of(source_word, half);
  assign count_next  = (&source) ? source : source + 1'b1;
  assign word_next   = with_half(source_word, half, count_next);

  // ---------------------------------------------------------------------------
  // Table pipeline
  // ---------------------------------------------------------------------------
  // Table writes of one bin read the word first, because the macro has no
  // write mask.
  logic               stage_access;
  logic               stage_capture;
  logic               stage_write;
  logic               table_we_q;
  logic  [ADDR_W-1:0] table_addr_q;
  bin_t               table_wdata_q;
  word_t              table_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_access  <= 1'b0;
      stage_capture <= 1'b0;
      stage_write   <= 1'b0;
      table_ack     <= 1'b0;
    end else begin
      stage_access  <= table_req;
      stage_capture <= stage_access;
      stage_write   <= stage_capture && table_we_q;
      table_ack     <= stage_capture;
    end
  end

  always_ff @(posedge clk) begin
    if (table_req) begin
      table_we_q    <= table_we;
      table_addr_q  <= table_addr;
      table_wdata_q <= table_wdata;
    end
    if (stage_capture) begin
      table_word_q <= with_half(ram_rdata, table_addr_q[0], table_wdata_q);
      table_rdata  <= half_of(ram_rdata, table_addr_q[0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Clear pass and update state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q    <= 1'b0;
      known_q      <= 1'b0;
      clearing_q   <= 1'b0;
      clear_addr_q <= '0;
    end else begin
      pending_q <= read;
      if (clear || clearing_q || (table_req && table_we) || read) begin
        known_q <= 1'b0;
      end else if (write) begin
        known_q <= 1'b1;
      end
      if (clear) begin
        clearing_q   <= 1'b1;
        clear_addr_q <= '0;
      end else if (clearing_q) begin
        clearing_q   <= (clear_addr_q != WORD_ADDR_W'(WORDS - 1));
        clear_addr_q <= clear_addr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      word_addr_q <= word_of(head_addr);
      half_q      <= head_addr[0];
    end
    if (write) begin
      word_value_q <= word_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Bin RAM
  // ---------------------------------------------------------------------------
  logic       table_turn;
  logic       ram_en;
  logic       ram_we;
  word_addr_t ram_addr;
  word_t      ram_wdata;

  assign table_turn = stage_access || stage_write;

  always_comb begin
    ram_en = read || write || clearing_q || table_turn;
    ram_we = write || clearing_q || stage_write;
    if (clearing_q) begin
      ram_addr  = clear_addr_q;
      ram_wdata = '0;
    end else if (table_turn) begin
      ram_addr  = word_of(table_addr_q);
      ram_wdata = table_word_q;
    end else begin
      ram_addr  = write ? word_addr_q : word_of(head_addr);
      ram_wdata = word_next;
    end
  end

  brg_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_bins (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .read_fields(1'b1),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign idle = (fifo_count == '0) && !pending_q && !clearing_q && !stage_access && !stage_capture &&
      !stage_write && !table_ack;

endmodule
