// =============================================================================
// brg_pe_queue.sv : trigger queue, pile-up marking and start check
// =============================================================================

module brg_pe_queue
  import brg_pkg::*;
  import brg_pe_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        cg_open,
    input logic                                        test_cg_en,
    input logic                                        reject_both,
    input logic         [PILEUP_LEN_W-1:0]             pileup_len,
    input logic         [  NUM_BLOCKS-1:0][SLOT_W-1:0] block_kernel,
    input kernel_desc_t [KERNEL_SLOTS-1:0]             desc,

    // ingest side
    input logic                                       store_we,
    input logic  [SAMPLE_IDX_W-1:0]                   store_index,
    input logic                                       trig_valid,
    input trig_t                                      trig,
    input logic  [  NUM_BLOCKS-1:0][SAMPLE_IDX_W-1:0] decided_index,

    // room downstream
    input logic agen_free,
    input logic retire_room,
    input logic inflight_room,

    // start of MAC work
    output logic        start,
    output pe_start_t   start_info,
    output pe_context_t start_context,

    // every record leaves through the retire order
    output logic       retire_push,
    output pe_retire_t retire_data,

    output cnt_inc_t inc_queue_ovf,
    output logic     empty
);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  localparam int EVAL_STAGES = 4;
  localparam int EVAL_CNT_W = 3;
  localparam logic [SAMPLE_IDX_W-1:0] STALE_BASE = SAMPLE_IDX_W'(STORE_DEPTH - 1);

  trig_t [TRIG_QUEUE_DEPTH-1:0]                  entry;
  logic  [TRIG_QUEUE_DEPTH-1:0]                  entry_pileup;
  logic  [     QUEUE_PTR_W-1:0]                  head;
  logic  [     QUEUE_PTR_W-1:0]                  tail;
  logic  [   QUEUE_COUNT_W-1:0]                  count;
  logic  [      NUM_BLOCKS-1:0][QUEUE_PTR_W-1:0] last_entry;
  logic  [      NUM_BLOCKS-1:0]                  last_valid;

  logic                                          full;
  logic                                          push;
  logic                                          drop;
  logic                                          mark;
  logic                                          pop;
  logic                                          head_pileup;

  assign full        = (count == QUEUE_COUNT_W'(TRIG_QUEUE_DEPTH));
  assign empty       = (count == '0);
  assign push        = trig_valid && !full;
  assign drop        = trig_valid && full;
  assign mark        = trig_valid && trig.close && reject_both && last_valid[trig.block];
  assign head_pileup = entry_pileup[head];

  // ---------------------------------------------------------------------------
  // Clock gates
  // ---------------------------------------------------------------------------
  // The queue clock runs only for a trigger, a head evaluation and a pop, so
  // a head that waits for its window holds its stage registers unclocked. The
  // write clock runs only for the store writes that the start check tracks.
  logic queue_clk;
  logic write_clk;
  logic queue_enable;
  logic write_enable;
  logic eval_load;

  assign queue_enable = !rst_n || cg_open || trig_valid || eval_load || pop;
  assign write_enable = !rst_n || cg_open || store_we;

  brg_clock_gate u_queue_gate (
      .clk        (clk),
      .enable     (queue_enable),
      .test_enable(test_cg_en),
      .gclk       (queue_clk)
  );

  brg_clock_gate u_write_gate (
      .clk        (clk),
      .enable     (write_enable),
      .test_enable(test_cg_en),
      .gclk       (write_clk)
  );

  // ---------------------------------------------------------------------------
  // Pointers and occupancy
  // ---------------------------------------------------------------------------
  always_ff @(posedge queue_clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push) begin
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      count <= count + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries and pile-up flags
  // ---------------------------------------------------------------------------
  always_ff @(posedge queue_clk) begin
    if (push) begin
      entry[tail] <= trig;
    end
  end

  always_ff @(posedge queue_clk) begin
    if (!rst_n) begin
      entry_pileup <= '0;
    end else begin
      if (mark) begin
        entry_pileup[last_entry[trig.block]] <= 1'b1;
      end
      if (push) begin
        entry_pileup[tail] <= trig.tail || trig.close;
      end
    end
  end

  // Most recent entry per block, for reject-both. A dropped trigger clears it
  // because the entry in the queue is then no longer the one just before.
  always_ff @(posedge queue_clk) begin
    if (!rst_n) begin
      last_valid <= '0;
    end else begin
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        if (pop && last_valid[block] && (last_entry[block] == head)) begin
          last_valid[block] <= 1'b0;
        end
      end
      if (push) begin
        last_valid[trig.block] <= 1'b1;
        last_entry[trig.block] <= tail;
      end else if (drop) begin
        last_valid[trig.block] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Written index and fill since reset
  // ---------------------------------------------------------------------------
  logic [SAMPLE_IDX_W-1:0] written_index;
  logic [      FILL_W-1:0] fill;

  always_ff @(posedge write_clk) begin
    if (!rst_n) begin
      written_index <= '0;
      fill          <= '0;
    end else if (store_we) begin
      written_index <= store_index;
      if (fill != FILL_W'(STORE_DEPTH)) begin
        fill <= fill + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head evaluation pipeline
  // ---------------------------------------------------------------------------
  // The head is evaluated over EVAL_STAGES clocks. Each stage holds at most
  // one add, and a pop or an empty queue restarts the count.
  logic [EVAL_CNT_W-1:0] eval_count;
  logic                  eval_done;
  logic [    SLOT_W-1:0] head_kernel;

  assign head_kernel = block_kernel[entry[head].block];
  assign eval_done   = (eval_count == EVAL_CNT_W'(EVAL_STAGES));
  assign eval_load   = !empty && !eval_done;

  always_ff @(posedge queue_clk) begin
    if (!rst_n || pop || empty) begin
      eval_count <= '0;
    end else if (!eval_done) begin
      eval_count <= eval_count + 1'b1;
    end
  end

  // stage 1, descriptor of the head
  logic         [SAMPLE_IDX_W-1:0] e1_index;
  logic         [     BLOCK_W-1:0] e1_block;
  logic         [      SLOT_W-1:0] e1_kernel;
  kernel_type_e                    e1_ktype;
  logic         [       TAP_W-1:0] e1_len_m1;
  logic         [    OFFSET_W-1:0] e1_offset;
  logic         [   OUT_CNT_W-1:0] e1_outputs;
  logic         [         TAP_W:0] e1_steps_per_output;

  always_ff @(posedge queue_clk) begin
    if (eval_load) begin
      e1_index   <= entry[head].index;
      e1_block   <= entry[head].block;
      e1_kernel  <= head_kernel;
      e1_ktype   <= desc[head_kernel].ktype;
      e1_len_m1  <= desc[head_kernel].len_m1;
      e1_offset  <= desc[head_kernel].offset;
      e1_outputs <= output_count(desc[head_kernel].nout);
      if (is_folded(desc[head_kernel].ktype)) begin
        e1_steps_per_output <= ((TAP_W + 1)'(desc[head_kernel].len_m1) + (TAP_W + 1)'(2)) >> 1;
      end else begin
        e1_steps_per_output <= (TAP_W + 1)'(desc[head_kernel].len_m1) + 1'b1;
      end
    end
  end

  // stage 2, window indices and step count
  logic         [ STORE_IDX_W-1:0] e2_newest;
  logic         [SAMPLE_IDX_W-1:0] e2_ready_index;
  logic         [SAMPLE_IDX_W-1:0] e2_oldest;
  logic         [SAMPLE_IDX_W-1:0] e2_decided_need;
  logic         [     STEPS_W-1:0] e2_steps;
  logic         [     BLOCK_W-1:0] e2_block;
  logic         [      SLOT_W-1:0] e2_kernel;
  kernel_type_e                    e2_ktype;
  logic         [       TAP_W-1:0] e2_len_m1;
  logic         [   OUT_CNT_W-1:0] e2_outputs;
  logic         [     STEPS_W-1:0] e1_steps;

  always_comb begin
    case (e1_outputs)
      OUT_CNT_W'(1): e1_steps = STEPS_W'(e1_steps_per_output);
      OUT_CNT_W'(2): e1_steps = STEPS_W'(e1_steps_per_output) << 1;
      default:       e1_steps = STEPS_W'(e1_steps_per_output) << 2;
    endcase
  end

  always_ff @(posedge queue_clk) begin
    if (eval_load) begin
      e2_newest       <= STORE_IDX_W'(e1_index + SAMPLE_IDX_W'(e1_offset));
      e2_ready_index  <= e1_index + SAMPLE_IDX_W'(e1_offset) + SAMPLE_IDX_W'(e1_outputs) - 1'b1;
      e2_oldest       <= e1_index + SAMPLE_IDX_W'(e1_offset) - SAMPLE_IDX_W'(e1_len_m1);
      e2_decided_need <= e1_index + SAMPLE_IDX_W'(pileup_len) - 1'b1;
      e2_steps        <= (e1_steps < STEPS_W'(MIN_STEPS)) ? STEPS_W'(MIN_STEPS) : e1_steps;
      e2_block        <= e1_block;
      e2_kernel       <= e1_kernel;
      e2_ktype        <= e1_ktype;
      e2_len_m1       <= e1_len_m1;
      e2_outputs      <= e1_outputs;
    end
  end

  // stage 3, worst-case stalls, ceil(steps / 3) as ((steps + 2) * 171) >> 9
  // A third of an 8-bit step count fits in 7 bits.
  localparam int THIRD_PROD_W = STEPS_W + 8;
  localparam int THIRD_W = STEPS_W - 1;
  logic [THIRD_PROD_W-1:0] e2_third_product;
  logic [     THIRD_W-1:0] e3_third;
  logic [     STEPS_W-1:0] e3_steps;
  logic [     STEPS_W-1:0] e2_steps_round;

  assign e2_steps_round   = e2_steps + STEPS_W'(2);
  assign e2_third_product = THIRD_PROD_W'(e2_steps_round) * THIRD_PROD_W'(171);

  always_ff @(posedge queue_clk) begin
    if (eval_load) begin
      e3_third <= THIRD_W'(e2_third_product >> 9);
      e3_steps <= e2_steps;
    end
  end

  // stage 4, oldest age allowed at start
  // The quarters stay under 128 (at most 96 for 8-bit steps), so the limit
  // lies in 384 .. 511 and only its low 7 bits are held.
  localparam int AGE_LIMIT_W = 7;
  localparam logic [SAMPLE_IDX_W-1:0] AGE_LIMIT_BASE = SAMPLE_IDX_W'(STORE_DEPTH - (1 << AGE_LIMIT_W));

  logic [ AGE_LIMIT_W-1:0] e4_age_limit;
  logic [SAMPLE_IDX_W-1:0] age_limit;
  logic [       STEPS_W:0] e3_quarters;

  assign e3_quarters = ((STEPS_W + 1)'(e3_steps) + (STEPS_W + 1)'(e3_third) + (STEPS_W + 1)'(4)) >> 2;

  always_ff @(posedge queue_clk) begin
    if (eval_load) begin
      e4_age_limit <= AGE_LIMIT_W'(STALE_BASE - SAMPLE_IDX_W'(e3_quarters));
    end
  end

  assign age_limit = AGE_LIMIT_BASE | SAMPLE_IDX_W'(e4_age_limit);

  // ---------------------------------------------------------------------------
  // Start decision
  // ---------------------------------------------------------------------------
  logic [SAMPLE_IDX_W-1:0] written_ahead;
  logic [SAMPLE_IDX_W-1:0] decided_ahead;
  logic [SAMPLE_IDX_W-1:0] oldest_age;
  logic                    window_ready;
  logic                    stale;
  logic                    pop_pileup;
  logic                    pop_stale;

  assign written_ahead = written_index - e2_ready_index;
  assign decided_ahead = decided_index[e2_block] - e2_decided_need;
  assign oldest_age = written_index - e2_oldest;
  assign window_ready  = eval_done && (fill != '0) && !written_ahead[SAMPLE_IDX_W-1]
                         && !decided_ahead[SAMPLE_IDX_W-1];

  // A window reaching back before the first write since reset is stale as
  // well, because those words hold no samples.
  assign stale = (oldest_age >= age_limit) || (oldest_age >= SAMPLE_IDX_W'(fill));

  assign pop_pileup = !empty && head_pileup && retire_room;
  assign pop_stale = !empty && !head_pileup && window_ready && stale && retire_room;
  assign start      = !empty && !head_pileup && window_ready && !stale && retire_room
                      && inflight_room && agen_free;
  assign pop = pop_pileup || pop_stale || start;

  assign start_info.block = e2_block;
  assign start_info.kernel = e2_kernel;
  assign start_info.ktype = e2_ktype;
  assign start_info.len_m1 = e2_len_m1;
  assign start_info.outputs = e2_outputs;
  assign start_info.newest = e2_newest;
  assign start_info.oldest = e2_oldest[STORE_IDX_W-1:0];

  assign start_context.block = entry[head].block;
  assign start_context.baseline = entry[head].baseline;

  assign retire_push = pop;
  assign retire_data.block = entry[head].block;
  assign retire_data.coarse = entry[head].coarse;
  always_comb begin
    if (pop_pileup) begin
      retire_data.status = EV_PILEUP;
    end else if (pop_stale) begin
      retire_data.status = EV_STALE;
    end else begin
      retire_data.status = EV_OK;
    end
  end

  assign inc_queue_ovf = cnt_inc_t'(drop);

endmodule
