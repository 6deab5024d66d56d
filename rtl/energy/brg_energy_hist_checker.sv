// =============================================================================
// brg_energy_hist_checker.sv : RAM port, packed word and update FIFO checks
// =============================================================================

module brg_energy_hist_checker
  import brg_pkg::*;
#(
    parameter  int DEPTH       = 4096,
    localparam int ADDR_W      = $clog2(DEPTH),
    localparam int WORDS       = DEPTH / 2,
    localparam int WORD_ADDR_W = ADDR_W - 1,
    localparam int WORD_W      = 2 * HIST_BIN_W
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   update,
    input logic                   drop,
    input logic                   push,
    input logic                   pop,
    input logic                   fifo_full,
    input logic                   fifo_empty,
    input logic                   read,
    input logic                   write,
    input logic                   forward,
    input logic                   pending,
    input logic                   clearing,
    input logic                   clear,
    input logic                   table_req,
    input logic                   stage_access,
    input logic                   stage_capture,
    input logic                   stage_write,
    input logic                   idle,
    input logic [     ADDR_W-1:0] head_addr,
    input logic                   half,
    input logic [     ADDR_W-1:0] table_addr,
    input logic [ HIST_BIN_W-1:0] table_wdata,
    input logic                   ram_en,
    input logic                   ram_we,
    input logic [WORD_ADDR_W-1:0] ram_addr,
    input logic [     WORD_W-1:0] ram_wdata,
    input logic [     WORD_W-1:0] ram_rdata
);

  typedef logic [HIST_BIN_W-1:0] bin_t;
  typedef logic [WORD_W-1:0] word_t;

  localparam bin_t BIN_MAX = '1;

  function automatic bin_t half_of(input word_t word, input logic select);
    return word[select*HIST_BIN_W+:HIST_BIN_W];
  endfunction

  function automatic word_t with_half(input word_t word, input logic select, input bin_t value);
    word_t merged;
    merged                                = word;
    merged[select*HIST_BIN_W+:HIST_BIN_W] = value;
    return merged;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  // ---------------------------------------------------------------------------
  // Shadow of the RAM words
  // ---------------------------------------------------------------------------
  // Words written since reset are shadowed. The RAM keeps its contents through
  // reset, but a write in a reset clock is not tracked, so reset forgets them.
  // A histogram never cleared holds unknown bins, and such words stay
  // unchecked until a clear or table write gives them a value.
  word_t                   shadow          [WORDS];
  logic  [      WORDS-1:0] shadow_valid;
  logic                    last_valid;
  logic  [WORD_ADDR_W-1:0] last_addr;
  word_t                   stored;
  logic                    stored_valid;
  bin_t                    stored_bin;
  bin_t                    counted_bin;
  logic                    saturated_kept;
  word_t                   expected_update;
  word_t                   expected_table;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      last_valid   <= 1'b0;
    end else if (ram_en && ram_we) begin
      shadow[ram_addr]       <= ram_wdata;
      shadow_valid[ram_addr] <= !$isunknown(ram_wdata);
      last_valid             <= 1'b1;
      last_addr              <= ram_addr;
    end
  end

  always_comb begin
    stored          = shadow[ram_addr];
    stored_valid    = shadow_valid[ram_addr];
    stored_bin      = half_of(stored, half);
    counted_bin     = (stored_bin == BIN_MAX) ? BIN_MAX : stored_bin + 1'b1;
    expected_update = with_half(stored, half, counted_bin);
    expected_table  = with_half(stored, table_addr[0], table_wdata);
    saturated_kept  = 1'b1;
    for (int select = 0; select < 2; select++) begin
      if (half_of(stored, 1'(select)) == BIN_MAX && half_of(ram_wdata, 1'(select)) != BIN_MAX) begin
        saturated_kept = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------
  a_one_access :
  assert property ($onehot0({read, write, clearing, stage_access, stage_write}))
  else $error("two accesses to the histogram RAM in one clock");

  a_write_follows_read :
  assert property (read |=> write)
  else $error("histogram read without its write");

  a_pending_write :
  assert property (pending |-> write && !read)
  else $error("pending write not taken");

  // ---------------------------------------------------------------------------
  // Packed words
  // ---------------------------------------------------------------------------
  a_forward_last_word :
  assert property (forward |-> last_valid && (head_addr[ADDR_W-1:1] == last_addr))
  else $error("forwarded update of a word other than the last written");

  a_update_word :
  assert property (write && stored_valid |-> ram_wdata == expected_update)
  else $error("update wrote other than its word with one bin counted");

  a_saturated_held :
  assert property (write && stored_valid |-> saturated_kept)
  else $error("saturated bin changed by an update");

  a_read_current :
  assert property ($past(rst_n) && pending && $past(stored_valid) |-> ram_rdata == $past(stored))
  else $error("histogram read returned a stale word");

  a_table_merge :
  assert property (stage_write && stored_valid |-> ram_wdata == expected_table)
  else $error("table write changed the other bin of its word");

  // ---------------------------------------------------------------------------
  // Update FIFO
  // ---------------------------------------------------------------------------
  a_no_push_full :
  assert property (push |-> !fifo_full)
  else $error("update pushed into a full FIFO");

  a_no_pop_empty :
  assert property (pop |-> !fifo_empty)
  else $error("update popped from an empty FIFO");

  a_drop_when_full :
  assert property (update |-> (drop != push) && (fifo_full -> drop))
  else $error("update neither queued nor dropped");

  a_drop_needs_update :
  assert property (drop |-> update)
  else $error("drop without an update");

  // ---------------------------------------------------------------------------
  // Clear and table access while idle
  // ---------------------------------------------------------------------------
  a_clear_idle :
  assert property (clear |-> idle)
  else $error("histogram clear while busy");

  a_clear_drops :
  assert property ((clear || clearing) && update |-> drop)
  else $error("update queued during a clear pass");

  a_table_idle :
  assert property (table_req |-> idle && !update)
  else $error("histogram table access while busy");

  a_table_quiet :
  assert property (
    (stage_access || stage_capture || stage_write) |-> !update && fifo_empty && !pending && !clearing
  )
  else $error("histogram update during a table access");

  a_clear_busy :
  assert property (clear |=> !idle)
  else $error("unit idle during a clear pass");

  c_forward_other_half :
  cover property (forward && (head_addr[0] != $past(half)));

endmodule

bind brg_energy_hist brg_energy_hist_checker #(
    .DEPTH(DEPTH)
) u_hist_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .update       (update),
    .drop         (drop),
    .push         (push),
    .pop          (pop),
    .fifo_full    (fifo_full),
    .fifo_empty   (fifo_empty),
    .read         (read),
    .write        (write),
    .forward      (forward),
    .pending      (pending_q),
    .clearing     (clearing_q),
    .clear        (clear),
    .table_req    (table_req),
    .stage_access (stage_access),
    .stage_capture(stage_capture),
    .stage_write  (stage_write),
    .idle         (idle),
    .head_addr    (head_addr),
    .half         (half),
    .table_addr   (table_addr_q),
    .table_wdata  (table_wdata_q),
    .ram_en       (ram_en),
    .ram_we       (ram_we),
    .ram_addr     (ram_addr),
    .ram_wdata    (ram_wdata),
    .ram_rdata    (ram_rdata)
);
