// =============================================================================
// brg_energy_checker.sv : latency and window checks for brg_energy
// =============================================================================

module brg_energy_checker
  import brg_pkg::*;
#(
    parameter int LATENCY = 5
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic          [ENERGY_W-1:0] e_low,
    input logic          [ENERGY_W-1:0] e_high,
    input logic                         in_valid,
    input anger_event_t                 in_data,
    input logic                         out_valid,
    input energy_event_t                out_data,
    input cnt_inc_t                     inc_energy_reject,
    input logic                         tbl_req,
    input logic                         tbl_ack
);

  localparam int TABLE_LATENCY = 3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  logic         [LATENCY-1:0] sent;
  anger_event_t               sent_data[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else begin
      sent <= {sent[LATENCY-2:0], in_valid};
    end
    sent_data[0] <= in_data;
    for (int s = 1; s < LATENCY; s++) begin
      sent_data[s] <= sent_data[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Fixed latency
  // ---------------------------------------------------------------------------
  a_latency :
  assert property (out_valid == sent[LATENCY-1])
  else $error("energy record not %0d clocks after its position record", LATENCY);

  a_header_kept :
  assert property (
    out_valid |-> (out_data.block == sent_data[LATENCY-1].block)
        && (out_data.coarse == sent_data[LATENCY-1].coarse)
        && (out_data.crystal == sent_data[LATENCY-1].crystal)
  )
  else $error("block, coarse or crystal changed in the pipeline");

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  a_status :
  assert property (
    out_valid |-> (sent_data[LATENCY-1].status == EV_OK) ?
        (out_data.status inside {EV_OK, EV_ENERGY}) :
        ((out_data.status == sent_data[LATENCY-1].status) && (out_data.energy == '0))
  )
  else $error("status changed other than by the window");

  a_window :
  assert property (
    out_valid && (out_data.status == EV_OK) |->
        (out_data.energy >= e_low) && (out_data.energy <= e_high)
  )
  else $error("ok record outside the energy window");

  a_reject_count :
  assert property (
    inc_energy_reject == cnt_inc_t'(out_valid && (out_data.status == EV_ENERGY)
        && (sent_data[LATENCY-1].status == EV_OK))
  )
  else $error("energy reject not counted once");

  a_table_ack :
  assert property (tbl_req |-> ##TABLE_LATENCY tbl_ack)
  else $error("table request not acknowledged after %0d clocks", TABLE_LATENCY);

endmodule

bind brg_energy brg_energy_checker #(
    .LATENCY(LATENCY)
) u_energy_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .e_low            (cfg.e_low),
    .e_high           (cfg.e_high),
    .in_valid         (positions.valid),
    .in_data          (positions.data),
    .out_valid        (energies.valid),
    .out_data         (energies.data),
    .inc_energy_reject(inc_energy_reject),
    .tbl_req          (tbl.req),
    .tbl_ack          (tbl.ack)
);
