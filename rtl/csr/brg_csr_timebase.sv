// =============================================================================
// brg_csr_timebase.sv : coarse time base and its loads
// =============================================================================

module brg_csr_timebase
  import brg_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    time_sync,
    input  logic    idle,
    input  logic    load_request,
    input  coarse_t preset,
    output coarse_t now,
    output logic    time_load,
    output logic    load_ignored
);

  logic sync_q;
  logic sync_rise;
  logic request;

  // ---------------------------------------------------------------------------
  // Load requests
  // ---------------------------------------------------------------------------
  // Sampled through reset as well, so a level held across reset is no edge
  // and an edge in the first clock after reset is seen. It has no reset, so it
  // loads in every clock, because an enable taken from its own unknown start
  // value would keep it unknown.
  always_ff @(posedge clk) begin
    sync_q <= time_sync;
  end

  assign sync_rise    = time_sync && !sync_q;
  assign request      = sync_rise || load_request;
  assign load_ignored = request && !idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_load <= 1'b0;
    end else begin
      time_load <= request && idle;
    end
  end

  // ---------------------------------------------------------------------------
  // Counter
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else if (time_load) begin
      now <= preset;
    end else begin
      now <= now + 1'b1;
    end
  end

endmodule
