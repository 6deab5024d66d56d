// =============================================================================
// brg_live_counts.sv : crystal count RAM, increments and sweep reads
// =============================================================================

module brg_live_counts
  import brg_pkg::*;
#(
    parameter int WORDS = LT_WORDS
) (
    input  logic                    clk,
    input  logic                    rst_n,

    // increments
    input  logic                    inc_push,
    input  logic [LOCAL_XTAL_W-1:0] inc_crystal,
    input  logic                    inc_parity,
    output logic                    inc_full,
    output logic                    inc_empty,

    // sweep reads
    input  logic                    sweep_start,
    input  logic                    sweep_parity,
    input  logic                    pair_pop,
    output logic                    pair_valid,
    output logic [   LT_PAIR_W-1:0] pair_index,
    output logic [  LT_COUNT_W-1:0] pair_odd,
    output logic [  LT_COUNT_W-1:0] pair_even,
    output logic                    pairs_done,
    output logic                    count_saturated,

    output logic                    busy
);

  // ---------------------------------------------------------------------------
  // Sizes and word layout
  // ---------------------------------------------------------------------------
  localparam int ADDR_W          = $clog2(WORDS);
  localparam int GROUPS          = WORDS / LT_GROUP_WORDS;
  localparam int GROUP_W         = $clog2(GROUPS);
  localparam int GROUP_PAIRS     = LT_GROUP_WORDS / 2;
  localparam int PAIR_SLOT_W     = $clog2(GROUP_PAIRS);
  localparam int PAIR_DEPTH      = 4;
  localparam int PAIR_COUNT_W    = $clog2(PAIR_DEPTH + 1);
  localparam int IN_FLIGHT_W     = 2;

  typedef logic [ADDR_W-1:0]       addr_t;
  typedef logic [LT_WORD_W-1:0]    word_t;
  typedef logic [LT_COUNT_W-1:0]   count_t;
  typedef logic [2*LT_COUNT_W-1:0] count_pair_t;

  typedef struct packed {
    addr_t crystal;
    logic  parity;
  } inc_entry_t;

  typedef struct packed {
    logic  sweep;
    logic  parity;
    addr_t addr;
  } op_t;

  typedef struct packed {
    logic [ADDR_W-2:0]    index;
    count_t               odd;
    count_t               even;
  } pair_entry_t;

  // Even-frame count in the low field, odd-frame count above it. The top bit
  // of a RAM word is always written zero, so it is not held.
  function automatic count_t count_of(input count_pair_t counts, input logic parity);
    return counts[parity*LT_COUNT_W+:LT_COUNT_W];
  endfunction

  function automatic count_pair_t with_count(input count_pair_t counts, input logic parity,
                                             input count_t count);
    count_pair_t merged;
    merged                                = counts;
    merged[parity*LT_COUNT_W+:LT_COUNT_W] = count;
    return merged;
  endfunction

  // ---------------------------------------------------------------------------
  // Crystal FIFO
  // ---------------------------------------------------------------------------
  inc_entry_t                   inc_entry;
  inc_entry_t                   inc_head;
  logic                         inc_pop;

  assign inc_entry.crystal = inc_crystal[ADDR_W-1:0];
  assign inc_entry.parity  = inc_parity;

  /* verilator lint_off PINCONNECTEMPTY */
  brg_fifo #(
      .DEPTH(LT_FIFO_DEPTH),
      .WIDTH($bits(inc_entry_t))
  ) u_inc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (inc_push),
      .push_data(inc_entry),
      .full     (inc_full),
      .pop      (inc_pop),
      .pop_data (inc_head),
      .empty    (inc_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Clearing pass
  // ---------------------------------------------------------------------------
  logic  clearing;
  addr_t clear_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing   <= 1'b1;
      clear_addr <= '0;
    end else if (clearing) begin
      clear_addr <= clear_addr + 1'b1;
      if (clear_addr == addr_t'(WORDS - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep walk over the dirty groups
  // ---------------------------------------------------------------------------
  logic [1:0][GROUPS-1:0]    dirty;
  logic                      walk_active;
  logic                      walk_parity;
  logic [GROUP_W-1:0]        walk_group;
  logic [PAIR_SLOT_W-1:0]    walk_slot;
  logic                      walk_half;
  logic [IN_FLIGHT_W-1:0]    pairs_in_flight;
  logic [GROUPS-1:0]         search;
  logic                      next_found;
  logic [GROUP_W-1:0]        next_group;
  logic [PAIR_COUNT_W-1:0]   pair_count;
  logic                      pair_room;
  logic                      group_last;

  // groups still to be read: all at the start, then those above the walk
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      search[g] = sweep_start ? dirty[sweep_parity][g]
                              : dirty[walk_parity][g] && (g > int'(walk_group));
    end
  end

  always_comb begin
    next_found = 1'b0;
    next_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (search[g]) begin
        next_found = 1'b1;
        next_group = GROUP_W'(g);
      end
    end
  end

  // A pair's first read reserves a place for its word in the pair FIFO.
  assign pair_room  = (PAIR_COUNT_W + 1)'(pair_count) + (PAIR_COUNT_W + 1)'(pairs_in_flight)
                    < (PAIR_COUNT_W + 1)'(PAIR_DEPTH);
  assign group_last = (walk_slot == '1) && walk_half;

  // ---------------------------------------------------------------------------
  // Operation issue
  // ---------------------------------------------------------------------------
  // One operation per two clocks: a read, its data the next clock, the
  // modify stage and the write. A read never shares a clock with a write.
  logic        read_valid;
  op_t         read_op;
  logic        modify_valid;
  op_t         modify_op;
  logic        modify_forward;
  count_pair_t modify_data;
  logic        write_valid;
  logic        write_enable;
  addr_t       write_addr;
  count_pair_t write_counts;
  word_t       write_word;
  logic        write_now;
  logic        issue_free;
  logic        issue_inc;
  logic        issue_sweep;
  op_t         issue_op;

  assign write_word  = word_t'(write_counts);
  assign write_now   = write_valid && write_enable;
  assign issue_free  = !clearing && !read_valid && !write_now;
  assign issue_inc   = issue_free && !inc_empty;
  assign issue_sweep = issue_free && inc_empty && walk_active && (walk_half || pair_room);
  assign inc_pop     = issue_inc;

  always_comb begin
    if (issue_inc) begin
      issue_op.sweep  = 1'b0;
      issue_op.parity = inc_head.parity;
      issue_op.addr   = inc_head.crystal;
    end else begin
      issue_op.sweep  = 1'b1;
      issue_op.parity = walk_parity;
      issue_op.addr   = {walk_group, walk_slot, walk_half};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty           <= '0;
      walk_active     <= 1'b0;
      walk_half       <= 1'b0;
      pairs_in_flight <= '0;
    end else begin
      // an increment's mark wins over the clear of its group
      if (issue_sweep && group_last) begin
        dirty[walk_parity][walk_group] <= 1'b0;
      end
      if (issue_inc) begin
        dirty[inc_head.parity][inc_head.crystal[ADDR_W-1-:GROUP_W]] <= 1'b1;
      end

      if (sweep_start) begin
        walk_active <= next_found;
        walk_half   <= 1'b0;
      end else if (issue_sweep) begin
        walk_half <= !walk_half;
        if (group_last) begin
          walk_active <= next_found;
        end
      end

      pairs_in_flight <= pairs_in_flight + IN_FLIGHT_W'(issue_sweep && !walk_half)
                       - IN_FLIGHT_W'(modify_valid && modify_op.sweep && modify_op.addr[0]);
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_start) begin
      walk_parity <= sweep_parity;
      walk_group  <= next_group;
      walk_slot   <= '0;
    end else if (issue_sweep && walk_half) begin
      walk_slot <= walk_slot + 1'b1;
      if (group_last) begin
        walk_group <= next_group;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read, modify and write stages
  // ---------------------------------------------------------------------------
  word_t  ram_rdata;
  count_pair_t source;
  count_t count;
  logic   count_full;
  logic   count_zero;
  count_pair_t modify_word;
  logic   modify_write;
  count_t even_count;
  logic   pair_done;
  logic   pair_push;
  pair_entry_t pair_entry;
  pair_entry_t pair_head;
  logic   pair_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid   <= 1'b0;
      modify_valid <= 1'b0;
      write_valid  <= 1'b0;
    end else begin
      read_valid   <= issue_inc || issue_sweep;
      modify_valid <= read_valid;
      write_valid  <= modify_valid;
    end
  end

  // An operation issued two clocks earlier writes its word in this read's data
  // clock, after the RAM was read, so that word is taken from the write stage.
  always_ff @(posedge clk) begin
    if (issue_inc || issue_sweep) begin
      read_op <= issue_op;
    end
    if (read_valid) begin
      modify_op      <= read_op;
      modify_data    <= count_pair_t'(ram_rdata);
      modify_forward <= write_valid && (write_addr == read_op.addr);
    end
  end

  assign source     = modify_forward ? write_counts : modify_data;
  assign count      = count_of(source, modify_op.parity);
  assign count_full = (count == '1);
  assign count_zero = (count == '0);

  // increments saturate, sweep reads zero the count they read
  always_comb begin
    if (modify_op.sweep) begin
      modify_word  = with_count(source, modify_op.parity, '0);
      modify_write = !count_zero;
    end else begin
      modify_word  = with_count(source, modify_op.parity, count_full ? count : count + 1'b1);
      modify_write = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (modify_valid) begin
      write_enable <= modify_write;
      write_addr   <= modify_op.addr;
      write_counts <= modify_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Pair words
  // ---------------------------------------------------------------------------
  assign pair_done        = modify_valid && modify_op.sweep && modify_op.addr[0];
  assign pair_push        = pair_done && (!count_zero || (even_count != '0));
  assign pair_entry.index = modify_op.addr[ADDR_W-1:1];
  assign pair_entry.odd   = count;
  assign pair_entry.even  = even_count;
  assign count_saturated  = modify_valid && modify_op.sweep && count_full;

  always_ff @(posedge clk) begin
    if (modify_valid && modify_op.sweep && !modify_op.addr[0]) begin
      even_count <= count;
    end
  end

  // A pair's first read reserves its place, so the pair FIFO never fills.
  /* verilator lint_off PINCONNECTEMPTY */
  brg_fifo #(
      .DEPTH(PAIR_DEPTH),
      .WIDTH($bits(pair_entry_t))
  ) u_pair_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (pair_push),
      .push_data(pair_entry),
      .full     (),
      .pop      (pair_pop),
      .pop_data (pair_head),
      .empty    (pair_empty),
      .count    (pair_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pair_valid = !pair_empty;
  assign pair_index = LT_PAIR_W'(pair_head.index);
  assign pair_odd   = pair_head.odd;
  assign pair_even  = pair_head.even;
  assign pairs_done = !walk_active && (pairs_in_flight == '0) && pair_empty;

  // ---------------------------------------------------------------------------
  // Count RAM
  // ---------------------------------------------------------------------------
  logic  ram_en;
  logic  ram_we;
  addr_t ram_addr;
  word_t ram_wdata;

  always_comb begin
    if (clearing) begin
      ram_en    = rst_n;
      ram_we    = 1'b1;
      ram_addr  = clear_addr;
      ram_wdata = '0;
    end else begin
      ram_en    = issue_inc || issue_sweep || write_now;
      ram_we    = write_now;
      ram_addr  = write_now ? write_addr : issue_op.addr;
      ram_wdata = write_word;
    end
  end

  brg_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(LT_WORD_W)
  ) u_ram (
      .clk        (clk),
      .en         (ram_en),
      .we         (ram_we),
      .addr       (ram_addr),
      .read_fields(1'b1),
      .wdata      (ram_wdata),
      .rdata      (ram_rdata)
  );

  // the macro word is one bit wider than the two counts
  logic unused_ram_top;

  assign unused_ram_top = ram_rdata[LT_WORD_W-1];

  assign busy = clearing || !inc_empty || read_valid || modify_valid || write_valid || walk_active
              || (pairs_in_flight != '0) || !pair_empty;

endmodule
