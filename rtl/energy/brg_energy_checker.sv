// =============================================================================
// brg_energy_checker.sv : latency and window checks for brg_energy
// =============================================================================

module brg_energy_checker
  import brg_pkg::*;
#(
    parameter int LATENCY = 5
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic          [  ENERGY_W-1:0] e_low,
    input logic          [  ENERGY_W-1:0] e_high,
    input logic                           ics_enable,
    input logic          [  ENERGY_W-1:0] ics_e_low,
    input logic                           flood_window_only,
    input logic          [   BLOCK_W-1:0] flood_block,
    input logic                           flood_update,
    input logic                           in_valid,
    input anger_event_t                   in_data,
    input logic                           out_valid,
    input energy_event_t                  out_data,
    input cnt_inc_t                       inc_energy_reject,
    input logic                           tbl_req,
    input logic                           tbl_we,
    input logic          [ TBL_SEL_W-1:0] tbl_sel,
    input logic          [TBL_ADDR_W-1:0] tbl_addr,
    input logic          [TBL_DATA_W-1:0] tbl_wdata,
    input logic                           tbl_ack,
    input logic          [TBL_DATA_W-1:0] tbl_rdata
);

  localparam int TABLE_LATENCY = 3;

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  logic         [LATENCY-1:0] sent;
  anger_event_t               sent_last;

  brg_delay_checker #(
      .LATENCY(LATENCY),
      .WIDTH  ($bits(anger_event_t))
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .sent     (sent),
      .sent_last(sent_last)
  );

  // ---------------------------------------------------------------------------
  // Fixed latency
  // ---------------------------------------------------------------------------
  a_latency :
  assert property (out_valid == sent[LATENCY-1])
  else $error("energy record not %0d clocks after its position record", LATENCY);

  a_header_kept :
  assert property (
    out_valid |-> (out_data.block == sent_last.block)
        && (out_data.coarse == sent_last.coarse)
        && (out_data.crystal == sent_last.crystal)
        && (out_data.layer == sent_last.layer)
  )
  else $error("block, coarse, crystal or layer changed in the pipeline");

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // The limits and ICS_EN are taken in the clock of the classification, one
  // clock before the record leaves.
  logic [ENERGY_W-1:0] e_low_q;
  logic [ENERGY_W-1:0] e_high_q;
  logic [ENERGY_W-1:0] ics_e_low_q;
  logic                ics_enable_q;
  logic                flood_window_only_q;
  logic [ BLOCK_W-1:0] flood_block_q;
  logic                full_event;
  logic                partial_event;
  logic                was_ok;

  always_ff @(posedge clk) begin
    e_low_q             <= e_low;
    e_high_q            <= e_high;
    ics_e_low_q         <= ics_e_low;
    ics_enable_q        <= ics_enable;
    flood_window_only_q <= flood_window_only;
    flood_block_q       <= flood_block;
  end

  assign was_ok = sent_last.status == EV_OK;
  assign full_event = (out_data.energy >= e_low_q) && (out_data.energy <= e_high_q);
  assign partial_event = ics_enable_q && (out_data.energy >= ics_e_low_q)
      && (out_data.energy < e_low_q) && (out_data.energy <= e_high_q);

  a_status :
  assert property (
    out_valid |-> was_ok ?
        (out_data.status inside {EV_OK, EV_ENERGY}) :
        ((out_data.status == sent_last.status) && (out_data.energy == '0)
            && !out_data.partial)
  )
  else $error("status changed other than by the window");

  // The walk sum goes on to the time-walk correction with every ok record,
  // whatever the window decides.
  localparam int WALK_SUM_CENTRE = 2;

  logic [WALK_S_W-1:0] walk_sum_due;

  assign walk_sum_due = (WALK_S_W'(sent_last.sum) << LANE_FRAC_W) + WALK_S_W'(sent_last.frac_sum)
      + WALK_S_W'(WALK_SUM_CENTRE);

  a_walk_sum :
  assert property (out_valid && was_ok |-> out_data.walk_sum == walk_sum_due)
  else $error("walk sum %0d, expected %0d", $sampled(out_data.walk_sum), $sampled(walk_sum_due));

  a_walk_sum_zero :
  assert property (out_valid && !was_ok |-> out_data.walk_sum == '0)
  else $error("record that is not ok carries walk sum %0d", $sampled(out_data.walk_sum));

  a_window :
  assert property (
    out_valid && (out_data.status == EV_OK) && !out_data.partial |-> full_event
  )
  else $error("full event outside the energy window");

  a_partial :
  assert property (
    out_valid && out_data.partial |-> (out_data.status == EV_OK) && partial_event
  )
  else $error("partial with energy %0d outside its band or with ICS_EN clear",
              out_data.energy);

  a_reject :
  assert property (
    out_valid && was_ok && (out_data.status == EV_ENERGY) |-> !full_event && !partial_event
  )
  else $error("energy %0d rejected inside a window", out_data.energy);

  a_pass :
  assert property (
    out_valid && was_ok && (out_data.status == EV_OK) |-> (out_data.partial == !full_event)
  )
  else $error("energy %0d passed with the wrong partial flag", out_data.energy);

  // A partial is outside the window for a flood histogram that counts only
  // the window.
  a_flood_partial :
  assert property (
    out_valid && out_data.partial && flood_window_only_q |-> !flood_update
  )
  else $error("partial counted in a window-only flood histogram");

  a_flood_count :
  assert property (
    out_valid && was_ok |-> flood_update == ((out_data.block == flood_block_q)
        && (!flood_window_only_q || ((out_data.status == EV_OK) && !out_data.partial)))
  )
  else $error("flood histogram update differs from the rule");

  c_energy_partial :
  cover property (out_valid && out_data.partial);
  c_energy_partial_at_ics_e_low :
  cover property (out_valid && out_data.partial && (out_data.energy == ics_e_low_q));
  c_energy_partial_below_e_low :
  cover property (out_valid && out_data.partial && (out_data.energy == e_low_q - 1'b1));
  c_energy_reject_below_ics_e_low :
  cover property (out_valid && was_ok && ics_enable_q && (out_data.status == EV_ENERGY)
      && (out_data.energy < ics_e_low_q));
  c_energy_partial_flood_outside :
  cover property (out_valid && out_data.partial && flood_window_only_q
      && (out_data.block == flood_block_q));

  a_reject_count :
  assert property (
    inc_energy_reject == cnt_inc_t'(out_valid && (out_data.status == EV_ENERGY)
        && (sent_last.status == EV_OK))
  )
  else $error("energy reject not counted once");

  a_table_ack :
  assert property (tbl_req |-> ##TABLE_LATENCY tbl_ack)
  else $error("table request not acknowledged after %0d clocks", TABLE_LATENCY);

  // ---------------------------------------------------------------------------
  // Reference gains
  // ---------------------------------------------------------------------------
  // Entries are tracked from their first table write, because the gain table
  // holds unknown values after power-up and keeps them through a reset.
  localparam int PRODUCT_W = ANGER_SUM_W + GAIN_W;

  typedef logic [GAIN_W-1:0] gain_t;

  gain_t                 ref_gain         [int];
  logic                  write_pending;
  int                    write_key;
  gain_t                 write_gain;
  logic                  read_expected;
  gain_t                 read_gain;
  logic                  gain_checked;
  int                    gain_key;
  logic  [PRODUCT_W-1:0] expected_product;
  logic  [ ENERGY_W-1:0] expected_energy;

  function automatic logic gain_known(input int key);
    return ref_gain.exists(key);
  endfunction

  function automatic gain_t gain_entry(input int key);
    return ref_gain.exists(key) ? ref_gain[key] : '0;
  endfunction

  // A write reaches the reference at its ack, when the word is written back.
  // A reset before the ack may or may not have written the word, so the entry
  // is dropped. An associative array takes no nonblocking write, and writes
  // come only during a table access, when no record is checked.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (write_pending) ref_gain.delete(write_key);
      write_pending <= 1'b0;
    end else if (tbl_req && (tbl_sel == TBL_GAIN) && (int'(tbl_addr) < TBL_GAIN_SIZE)
                 && tbl_we) begin
      write_pending <= 1'b1;
      write_key     <= int'(tbl_addr);
      write_gain    <= tbl_wdata[GAIN_W-1:0];
    end else if (tbl_ack && write_pending) begin
      ref_gain[write_key] = write_gain;
      write_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_req) begin
      read_expected <= !tbl_we && (tbl_sel == TBL_GAIN) && gain_known(int'(tbl_addr));
      read_gain     <= gain_entry(int'(tbl_addr));
    end
  end

  assign gain_key = int'({
    sent_last.layer, sent_last.block, sent_last.crystal
  });
  assign gain_checked = out_valid && (sent_last.status == EV_OK) && gain_known(gain_key);
  assign expected_product = PRODUCT_W'(sent_last.sum) * PRODUCT_W'(gain_entry(gain_key));
  assign expected_energy = (expected_product[PRODUCT_W-1:GAIN_FRAC_W+ENERGY_W] != '0) ? '1
      : expected_product[GAIN_FRAC_W+:ENERGY_W];

  a_table_read :
  assert property (tbl_ack && read_expected |-> tbl_rdata == TBL_DATA_W'(read_gain))
  else $error("gain read returned 0x%0h, entry written was 0x%0h", tbl_rdata, read_gain);

  a_energy_gain :
  assert property (gain_checked |-> out_data.energy == expected_energy)
  else $error("energy 0x%0h, expected 0x%0h", out_data.energy, expected_energy);

endmodule

bind brg_energy brg_energy_checker #(
    .LATENCY(LATENCY)
) u_energy_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .e_low            (cfg.e_low),
    .e_high           (cfg.e_high),
    .ics_enable       (cfg.ics_enable),
    .ics_e_low        (cfg.ics_e_low),
    .flood_window_only(cfg.flood_window_only),
    .flood_block      (cfg.flood_block),
    .flood_update     (flood_update_q),
    .in_valid         (positions.valid),
    .in_data          (positions.data),
    .out_valid        (energies.valid),
    .out_data         (energies.data),
    .inc_energy_reject(inc_energy_reject),
    .tbl_req          (tbl.req),
    .tbl_we           (tbl.we),
    .tbl_sel          (tbl.sel),
    .tbl_addr         (tbl.addr),
    .tbl_wdata        (tbl.wdata),
    .tbl_ack          (tbl.ack),
    .tbl_rdata        (tbl.rdata)
);
