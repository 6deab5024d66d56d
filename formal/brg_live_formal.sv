// =============================================================================
// brg_live_formal.sv : proof harness of the live-time count RAM
// =============================================================================

module brg_live_formal
  import brg_pkg::*;
#(
    parameter int WORDS = LT_WORDS
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    inc_push,
    input logic [LOCAL_XTAL_W-1:0] inc_crystal,
    input logic                    inc_parity,
    input logic                    sweep_start,
    input logic                    sweep_parity,
    input logic                    pair_pop
);

  localparam int ADDR_W = $clog2(WORDS);

  typedef logic [LT_COUNT_W-1:0] count_t;
  typedef logic [LT_WORD_W-1:0]  word_t;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // ---------------------------------------------------------------------------
  // Count RAM and its increments
  // ---------------------------------------------------------------------------
  logic                    inc_full;
  logic                    inc_empty;
  logic                    pair_valid;
  logic [   LT_PAIR_W-1:0] pair_index;
  count_t                  pair_odd;
  count_t                  pair_even;
  logic                    pairs_done;
  logic                    count_saturated;
  logic                    clearing;
  logic                    busy;

  brg_live_counts #(
      .WORDS(WORDS)
  ) u_counts (
      .clk            (clk),
      .rst_n          (rst_n),
      .inc_push       (inc_push),
      .inc_crystal    (inc_crystal),
      .inc_parity     (inc_parity),
      .inc_full       (inc_full),
      .inc_empty      (inc_empty),
      .sweep_start    (sweep_start),
      .sweep_parity   (sweep_parity),
      .pair_pop       (pair_pop),
      .pair_valid     (pair_valid),
      .pair_index     (pair_index),
      .pair_odd       (pair_odd),
      .pair_even      (pair_even),
      .pairs_done     (pairs_done),
      .count_saturated(count_saturated),
      .busy           (busy)
  );

  // ---------------------------------------------------------------------------
  // Input constraints
  // ---------------------------------------------------------------------------
  // A sweep starts only when the last one has handed over all its pairs, and
  // a pair word is taken only when one waits. Increments are free in every
  // clock, also of the parity being swept and into a full FIFO.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (!sweep_start || (pairs_done && !clearing));
    assume (!pair_pop || pair_valid);
  end

  // ---------------------------------------------------------------------------
  // Tracked word
  // ---------------------------------------------------------------------------
  // The RAM model stores only the word at its free constant address, and the
  // harness follows every operation through its read, modify and write
  // stages. The shadow holds both counts of the tracked word with every
  // operation applied up to and including the last write stage.
  typedef struct packed {
    logic valid;
    logic hit;
    logic sweep;
    logic parity;
  } stage_t;

  logic [ADDR_W-1:0] tracked;
  word_t             stored;
  word_t             read_data;
  stage_t            issue;
  stage_t            read_stage;
  stage_t            modify_stage;
  stage_t            write_stage;
  count_t            shadow [2];
  logic              known;
  word_t             shadow_word;

  assign clearing  = u_counts.clearing;
  assign tracked   = u_counts.u_ram.tracked;
  assign stored    = u_counts.u_ram.word;
  assign read_data = u_counts.u_ram.rdata;

  assign issue.valid  = u_counts.issue_inc || u_counts.issue_sweep;
  assign issue.hit    = u_counts.issue_op.addr == tracked;
  assign issue.sweep  = u_counts.issue_op.sweep;
  assign issue.parity = u_counts.issue_op.parity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_stage   <= '0;
      modify_stage <= '0;
      write_stage  <= '0;
    end else begin
      read_stage   <= issue.valid ? issue : '0;
      modify_stage <= read_stage;
      write_stage  <= modify_stage;
    end
  end

  function automatic count_t applied(input count_t count, input logic sweep);
    if (sweep) return '0;
    return (count == '1) ? count : count + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known <= 1'b0;
    end else if (clearing && u_counts.clear_addr == tracked) begin
      known     <= 1'b1;
      shadow[0] <= '0;
      shadow[1] <= '0;
    end else if (write_stage.valid && write_stage.hit) begin
      shadow[write_stage.parity] <= applied(shadow[write_stage.parity], write_stage.sweep);
    end
  end

  assign shadow_word = {1'b0, shadow[1], shadow[0]};

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The tracked word holds the counts of every operation written so far.
  always_comb begin
    if (rst_n && known) begin
      p_word : assert (stored == shadow_word);
    end
  end

  // An operation on the tracked word reads the shadow, from the RAM or
  // forwarded from the operation before it, so a sweep takes exactly the
  // count of its parity and an increment adds to the current count.
  always_comb begin
    if (rst_n && known && modify_stage.valid && modify_stage.hit) begin
      p_modify_source : assert (u_counts.source == shadow_word);
    end
  end

  // The write stage holds the shadow with its own operation applied. Since
  // the other count is carried through from the read, a count after a sweep
  // equals the other parity's increments written since that read.
  always_comb begin
    if (rst_n && known && write_stage.valid && write_stage.hit) begin
      p_write_word : assert (u_counts.write_word[LT_WORD_W-1] == 1'b0
          && u_counts.write_word[write_stage.parity*LT_COUNT_W+:LT_COUNT_W]
             == applied(shadow[write_stage.parity], write_stage.sweep)
          && u_counts.write_word[!write_stage.parity*LT_COUNT_W+:LT_COUNT_W]
             == shadow[!write_stage.parity]);
      p_write_enable : assert (u_counts.write_enable
          || (write_stage.sweep && shadow[write_stage.parity] == '0));
    end
  end

  // Read data of the tracked word is the stored word, unless the operation
  // before it writes in this clock, which the design forwards.
  always_comb begin
    if (rst_n && known && read_stage.valid && read_stage.hit
        && !(write_stage.valid && write_stage.hit)) begin
      p_read_data : assert (read_data == stored);
    end
  end

  // The stages of the harness follow those of the design.
  always_comb begin
    if (rst_n) begin
      p_stages : assert (read_stage.valid == u_counts.read_valid
          && modify_stage.valid == u_counts.modify_valid
          && write_stage.valid == u_counts.write_valid
          && (!read_stage.valid || (read_stage.hit == (u_counts.read_op.addr == tracked)
              && read_stage.sweep == u_counts.read_op.sweep
              && read_stage.parity == u_counts.read_op.parity))
          && (!modify_stage.valid || (modify_stage.hit == (u_counts.modify_op.addr == tracked)
              && modify_stage.sweep == u_counts.modify_op.sweep
              && modify_stage.parity == u_counts.modify_op.parity))
          && (!write_stage.valid || write_stage.hit == (u_counts.write_addr == tracked)));
      p_spacing : assert (!(read_stage.valid && modify_stage.valid)
          && !(modify_stage.valid && write_stage.valid)
          && !(issue.valid && (read_stage.valid || (write_stage.valid && u_counts.write_enable))));
      p_clear_quiet : assert (!clearing || !(read_stage.valid || modify_stage.valid
          || write_stage.valid));
    end
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && known) begin
      c_forward : cover (modify_stage.valid && modify_stage.hit && u_counts.modify_forward);
      c_sweep_forwarded : cover (modify_stage.valid && modify_stage.hit
          && modify_stage.sweep && u_counts.modify_forward && shadow[modify_stage.parity] != '0);
      c_increment_in_sweep : cover (write_stage.valid && write_stage.hit && write_stage.sweep
          && read_stage.valid && read_stage.hit && !read_stage.sweep);
    end
  end

endmodule
