// =============================================================================
// brg_xchg_queue.sv : beat FIFO with pending watermark
// =============================================================================

module brg_xchg_queue
  import brg_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic cg_open,
    input logic test_cg_en,
    input logic time_load,

    input logic  beat_valid,
    input beat_t beat,

    input  logic  pop,
    output beat_t head,
    output logic  empty,

    output logic single_queued,
    output logic single_dropped,
    output logic busy
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic                fifo_push;
  beat_t               fifo_data;
  logic                fifo_full;
  logic  [COUNT_W-1:0] fifo_count;
  logic  [  PTR_W-1:0] write_ptr;
  logic  [  PTR_W-1:0] read_ptr;

  logic                wm_pending;
  time_t               wm_time;
  logic                room;
  logic                new_single;
  logic                new_watermark;

  // ---------------------------------------------------------------------------
  // Push choice
  // ---------------------------------------------------------------------------
  // A pop in this clock does not make room, to keep the full flag off the
  // pop path.
  assign room           = !fifo_full;
  assign new_single     = beat_valid && !beat.wm;
  assign new_watermark  = beat_valid && beat.wm;
  assign single_queued  = new_single && room;
  assign single_dropped = new_single && !room;

  always_comb begin
    fifo_push = 1'b0;
    fifo_data = beat;
    if (beat_valid) begin
      fifo_push = room;
    end else if (wm_pending && room) begin
      fifo_push                = 1'b1;
      fifo_data.wm             = 1'b1;
      fifo_data.single.ts      = wm_time;
      fifo_data.single.crystal = '0;
      fifo_data.single.layer   = 1'b0;
      fifo_data.single.energy  = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pending watermark
  // ---------------------------------------------------------------------------
  // A queued single or a queued newer watermark implies the pending one, so
  // both discard it.
  always_ff @(posedge clk) begin
    if (!rst_n || time_load) begin
      wm_pending <= 1'b0;
    end else if (new_watermark && !room) begin
      wm_pending <= 1'b1;
    end else if (fifo_push) begin
      wm_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (new_watermark && !room) begin
      wm_time <= beat.single.ts;
    end
  end

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  // The unit gate opens for every import beat, so the FIFO has its own gate
  // that opens only for a push, a pop or reset.
  logic fifo_clk;

  brg_clock_gate u_fifo_gate (
      .clk        (clk),
      .enable     (fifo_push || pop || !rst_n || cg_open),
      .test_enable(test_cg_en),
      .gclk       (fifo_clk)
  );

  assign fifo_full = fifo_count == COUNT_W'(DEPTH);
  assign empty     = fifo_count == '0;

  always_ff @(posedge fifo_clk) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      fifo_count <= '0;
    end else begin
      write_ptr  <= write_ptr + PTR_W'(fifo_push);
      read_ptr   <= read_ptr + PTR_W'(pop);
      fifo_count <= fifo_count + COUNT_W'(fifo_push) - COUNT_W'(pop);
    end
  end

  // The pointers wrap by overflow
  if (DEPTH != 2 ** PTR_W) begin : g_depth_check
    $error("brg_xchg_queue: DEPTH must be a power of two");
  end

  // Each word is clocked only when it is written, so that it needs no load
  // mux. The word gates are write strobes and take no test enable, because
  // a held-open gate would overwrite the queued beats.
  beat_t [DEPTH-1:0] fifo_word;

  for (genvar w = 0; w < DEPTH; w++) begin : g_word
    logic  word_clk;
    beat_t word;

    brg_clock_gate u_word_gate (
        .clk        (fifo_clk),
        .enable     (fifo_push && write_ptr == PTR_W'(w)),
        .test_enable(1'b0),
        .gclk       (word_clk)
    );

    always_ff @(posedge word_clk) begin
      word <= fifo_data;
    end

    assign fifo_word[w] = word;
  end

  assign head = fifo_word[read_ptr];

  assign busy = !empty || wm_pending;

endmodule
