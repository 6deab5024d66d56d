// =============================================================================
// brg_xchg_export.sv : export queue and link output
// =============================================================================

module brg_xchg_export
  import brg_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                cg_open,
    input logic                test_cg_en,
    input logic                time_load,
    input logic [SECTOR_W-1:0] sector_id,

    input logic  beat_valid,
    input beat_t beat,

    output logic              m_tvalid,
    input  logic              m_tready,
    output logic [LINK_W-1:0] m_tdata,

    output logic single_queued,
    output logic single_dropped,
    output logic busy
);

  localparam int DEPTH = 8;

  logic  load;
  logic  link_valid;
  logic  queue_pop;
  beat_t queue_head;
  logic  queue_empty;
  logic  queue_busy;

  brg_xchg_queue #(
      .DEPTH(DEPTH)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .cg_open       (cg_open),
      .test_cg_en    (test_cg_en),
      .time_load     (time_load),
      .beat_valid    (beat_valid),
      .beat          (beat),
      .pop           (queue_pop),
      .head          (queue_head),
      .empty         (queue_empty),
      .single_queued (single_queued),
      .single_dropped(single_dropped),
      .busy          (queue_busy)
  );

  // ---------------------------------------------------------------------------
  // Link register
  // ---------------------------------------------------------------------------
  // Valid is masked by reset because the register clears only at the first
  // edge of reset, and no beat may leave while the unit is held in reset.
  assign m_tvalid  = rst_n && link_valid;
  assign load      = !link_valid || m_tready;
  assign queue_pop = rst_n && load && !queue_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid <= 1'b0;
    end else if (load) begin
      link_valid <= !queue_empty;
    end
  end

  // Only the fields are held. The other link bits are zero by the beat format.
  logic  [LINK_TYPE_W-1:0] link_type;
  logic  [   SECTOR_W-1:0] link_sector;
  logic  [  CRYSTAL_W-1:0] link_crystal;
  logic                    link_layer;
  logic  [   ENERGY_W-1:0] link_energy;
  time_t                   link_time;

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      link_sector <= sector_id;
      link_time   <= queue_head.single.ts;
      if (queue_head.wm) begin
        link_type    <= LINK_WATERMARK;
        link_crystal <= '0;
        link_layer   <= 1'b0;
        link_energy  <= '0;
      end else begin
        link_type    <= LINK_SINGLE;
        link_crystal <= queue_head.single.crystal;
        link_layer   <= queue_head.single.layer;
        link_energy  <= queue_head.single.energy;
      end
    end
  end

  always_comb begin
    m_tdata                              = '0;
    m_tdata[LINK_TYPE_LSB+:LINK_TYPE_W]  = link_type;
    m_tdata[LINK_SECTOR_LSB+:SECTOR_W]   = link_sector;
    m_tdata[LINK_CRYSTAL_LSB+:CRYSTAL_W] = link_crystal;
    m_tdata[LINK_LAYER_BIT]              = link_layer;
    m_tdata[LINK_ENERGY_LSB+:ENERGY_W]   = link_energy;
    m_tdata[LINK_TIME_LSB+:TIME_W]       = link_time;
  end

  assign busy = queue_busy || link_valid;

endmodule
