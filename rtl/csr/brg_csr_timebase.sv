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
  // Only the low digit counts on the ungated clock. Each higher digit is
  // clocked only when the digits below carry, or at a load or reset, so its
  // clock is a carry strobe and takes no test enable.
  localparam int LOW_W = 4;
  localparam int MID_W = 4;
  localparam int HIGH_W = COARSE_W - LOW_W - MID_W;

  logic [ LOW_W-1:0] now_low;
  logic [ MID_W-1:0] now_mid;
  logic [HIGH_W-1:0] now_high;
  logic              mid_clk;
  logic              high_clk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_low <= '0;
    end else if (time_load) begin
      now_low <= preset[LOW_W-1:0];
    end else begin
      now_low <= now_low + 1'b1;
    end
  end

  brg_clock_gate u_mid_gate (
      .clk        (clk),
      .enable     (&now_low || time_load || !rst_n),
      .test_enable(1'b0),
      .gclk       (mid_clk)
  );

  always_ff @(posedge mid_clk) begin
    if (!rst_n) begin
      now_mid <= '0;
    end else if (time_load) begin
      now_mid <= preset[LOW_W+:MID_W];
    end else begin
      now_mid <= now_mid + 1'b1;
    end
  end

  // mid_clk already runs only in a clock in which the low digit carries
  brg_clock_gate u_high_gate (
      .clk        (mid_clk),
      .enable     (&now_mid || time_load || !rst_n),
      .test_enable(1'b0),
      .gclk       (high_clk)
  );

  always_ff @(posedge high_clk) begin
    if (!rst_n) begin
      now_high <= '0;
    end else if (time_load) begin
      now_high <= preset[COARSE_W-1:LOW_W+MID_W];
    end else begin
      now_high <= now_high + 1'b1;
    end
  end

  assign now = {now_high, now_mid, now_low};

endmodule
