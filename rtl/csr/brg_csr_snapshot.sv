// =============================================================================
// brg_csr_snapshot.sv : counter shadow for list-mode snapshots
// =============================================================================

module brg_csr_snapshot
  import brg_pkg::*;
#(
    localparam int NUM_USED = NUM_CNT_USED
) (
    input  logic                            clk,
    input  logic                            gated_clk,
    input  logic                            rst_n,
    input  logic [ NUM_USED-1:0][CNT_W-1:0] counters,
    input  logic                            snap_latch,
    input  logic [CNT_IDX_W-1:0]            snap_index,
    output logic [    CNT_W-1:0]            snap_value
);

  logic [ NUM_USED-1:0][CNT_W-1:0] shadow;
  logic                            latched;
  logic [CNT_IDX_W-1:0]            value_index;
  logic                            value_load;
  logic [    CNT_W-1:0]            value_next;

  // ---------------------------------------------------------------------------
  // Shadow on the gated clock
  // ---------------------------------------------------------------------------
  always_ff @(posedge gated_clk) begin
    if (snap_latch) begin
      shadow <= counters;
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  // The output follows shadow[snap_index] one clock late, as a register loaded
  // only when the index or the shadow has changed. The shadow changes only at
  // a latch, which latched marks for the following clock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latched <= 1'b0;
    end else begin
      latched <= snap_latch;
    end
  end

  assign value_load = latched || (snap_index != value_index);

  // reserved indices read zero
  always_comb begin
    value_next = '0;
    for (int i = 0; i < NUM_USED; i++) begin
      if (snap_index == CNT_IDX_W'(i)) begin
        value_next = shadow[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (value_load) begin
      value_index <= snap_index;
      snap_value  <= value_next;
    end
  end

endmodule
