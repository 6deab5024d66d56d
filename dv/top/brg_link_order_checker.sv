// =============================================================================
// brg_link_order_checker.sv : time order of singles and watermarks on a link
// =============================================================================

module brg_link_order_checker
  import brg_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              time_load,
    input logic              tvalid,
    input logic              tready,
    input logic [LINK_W-1:0] tdata
);

  time_t       last_time;
  logic        last_valid;
  logic  [1:0] kind;
  time_t       beat_time;

  assign kind      = tdata[LINK_TYPE_LSB+:2];
  assign beat_time = tdata[TIME_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || time_load) begin
      last_valid <= 1'b0;
    end else if (tvalid && tready) begin
      last_valid <= 1'b1;
      last_time  <= beat_time;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // A time load clears the last beat, so the first beat after a load that
  // moves time back is not compared with the old time.
  default disable iff (!rst_n || !rst_n_q); a_known_type :
  assert property (tvalid |-> kind == LINK_SINGLE || kind == LINK_WATERMARK)
  else $error("%m: beat type %b", kind);

  a_monotonic :
  assert property (tvalid && tready && last_valid |-> time_le(last_time, beat_time))
  else $error("%m: beat time 0x%014h behind 0x%014h", beat_time, last_time);

  a_watermark_advances :
  assert property (tvalid && tready && last_valid && kind == LINK_WATERMARK |-> time_lt(
      last_time, beat_time
  ))
  else $error("%m: watermark 0x%014h does not advance past 0x%014h", beat_time, last_time);

endmodule
