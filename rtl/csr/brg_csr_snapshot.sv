// =============================================================================
// brg_csr_snapshot.sv : snapshot requests and counter shadow
// =============================================================================

module brg_csr_snapshot
  import brg_pkg::*;
#(
    localparam int NUM_USED = NUM_CNT_USED
) (
    input  logic                                  clk,
    input  logic                                  gated_clk,
    input  logic                                  rst_n,
    input  logic                                  cg_open,
    input  logic                                  test_cg_en,
    input  logic                                  command,
    input  logic                                  time_load,
    input  logic                                  periodic,
    input  logic [SNAP_INTERVAL_W-1:0]            interval,
    input  coarse_t                               now,
    input  logic [       NUM_USED-1:0][CNT_W-1:0] counters,
    input  logic                                  snap_busy,
    output logic                                  snap_start,
    output logic                                  snap_held,
    output logic                                  snap_wake,
    output logic                                  snap_pending,
    input  logic [      CNT_IDX_W-1:0]            snap_index,
    output logic [          CNT_W-1:0]            snap_value
);

  logic                            enabled;
  logic                            armed;
  logic                            arm;
  logic                            due;
  coarse_t                         deadline;
  logic                            request;
  logic                            snap_latch;
  logic                            held_next;
  logic                            port_change;
  logic                            port_clk;
  logic                            shadow_clk;
  logic                            shadow_busy;
  logic [ NUM_USED-1:0][CNT_W-1:0] shadow;
  logic [CNT_IDX_W-1:0]            value_index;
  logic                            value_load;
  logic [    CNT_W-1:0]            value_next;

  // ---------------------------------------------------------------------------
  // Periodic deadline
  // ---------------------------------------------------------------------------
  // The deadline sits behind the register gate, which snap_wake opens in
  // every clock that arms, moves or disarms it.
  assign enabled   = periodic && (interval != '0);
  assign arm       = enabled && !armed;
  assign due       = armed && !coarse_lt(now, deadline);
  assign snap_wake = time_load || due || (enabled != armed);

  always_ff @(posedge gated_clk) begin
    if (!rst_n || time_load) begin
      armed <= 1'b0;
    end else begin
      armed <= enabled;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (arm) begin
      deadline <= now + COARSE_W'(interval);
    end else if (due) begin
      deadline <= deadline + COARSE_W'(interval);
    end
  end

  // ---------------------------------------------------------------------------
  // Latch
  // ---------------------------------------------------------------------------
  // brg_lm reads the shadow from the clock after the latch until its last
  // word is written. A request meanwhile is held, and further requests merge
  // into it. A command pulse still high in the first clock of a reset does
  // not latch.
  assign request     = command || due;
  assign shadow_busy = snap_start || snap_busy;
  assign snap_latch  = rst_n && (request || snap_held) && !shadow_busy;

  // A request counts as work from its own clock, because brg_lm turns busy
  // only with snap_start in the clock after the latch.
  assign snap_pending = request || snap_held || shadow_busy;

  assign held_next = (request || snap_held) && shadow_busy;

  always_ff @(posedge port_clk) begin
    if (!rst_n) begin
      snap_start <= 1'b0;
      snap_held  <= 1'b0;
    end else begin
      snap_start <= snap_latch;
      snap_held  <= held_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow
  // ---------------------------------------------------------------------------
  // The shadow is clocked only by a latch, so that it needs no load mux. Its
  // gate is a load strobe and takes no test enable, because a held-open gate
  // would let the shadow follow the counters while brg_lm reads it.
  brg_clock_gate u_shadow_gate (
      .clk        (clk),
      .enable     (snap_latch),
      .test_enable(1'b0),
      .gclk       (shadow_clk)
  );

  always_ff @(posedge shadow_clk) begin
    shadow <= counters;
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  // The output follows shadow[snap_index] one clock late. The shadow changes
  // only at a latch, which snap_start marks for the following clock, so the
  // output needs a load only then or when the index has moved.
  assign value_load = snap_start || (snap_index != value_index);

  // reserved indices read zero
  always_comb begin
    value_next = '0;
    for (int i = 0; i < NUM_USED; i++) begin
      if (snap_index == CNT_IDX_W'(i)) begin
        value_next = shadow[i];
      end
    end
  end

  always_ff @(posedge port_clk) begin
    value_index <= snap_index;
    snap_value  <= value_next;
  end

  // The request flags and the read port load their next values, so their
  // gate opens only in a clock in which one of them changes.
  assign port_change = value_load || snap_start != snap_latch || snap_held != held_next;

  brg_clock_gate u_port_gate (
      .clk        (clk),
      .enable     (port_change || !rst_n || cg_open),
      .test_enable(test_cg_en),
      .gclk       (port_clk)
  );

endmodule
