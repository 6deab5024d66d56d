// =============================================================================
// brg_csr_snapshot.sv : counter shadow for list-mode snapshots
// =============================================================================

module brg_csr_snapshot
  import brg_pkg::*;
(
    input  logic                            clk,
    input  logic                            gated_clk,
    input  logic [  NUM_CNT-1:0][CNT_W-1:0] counters,
    input  logic                            snap_latch,
    input  logic [CNT_IDX_W-1:0]            snap_index,
    output logic [    CNT_W-1:0]            snap_value
);

  logic [NUM_CNT-1:0][CNT_W-1:0] shadow;

  // shadow on the gated clock
  always_ff @(posedge gated_clk) begin
    if (snap_latch) begin
      shadow <= counters;
    end
  end

  always_ff @(posedge clk) begin
    snap_value <= shadow[snap_index];
  end

endmodule
