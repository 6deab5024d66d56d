// =============================================================================
// brg_anger_checker.sv : latency and record checks for brg_anger
// =============================================================================

module brg_anger_checker
  import brg_pkg::*;
#(
    parameter int LATENCY       = 11,
    parameter int TABLE_LATENCY = 3,
    parameter int STAGE3_W      = 1,
    parameter int STAGE4_W      = 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          in_valid,
    input pe_event_t                     in_data,
    input logic                          out_valid,
    input anger_event_t                  out_data,
    input logic                          tbl_req,
    input logic                          tbl_we,
    input logic         [ TBL_SEL_W-1:0] tbl_sel,
    input logic         [TBL_ADDR_W-1:0] tbl_addr,
    input logic         [TBL_DATA_W-1:0] tbl_wdata,
    input logic                          tbl_ack,
    input logic         [TBL_DATA_W-1:0] tbl_rdata,
    input logic                          table_busy,
    input logic                          gate_enable,

    input logic                stage2_work,
    input logic                stage3_work,
    input logic [STAGE3_W-1:0] stage3,
    input logic [STAGE4_W-1:0] stage4
);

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
  logic      [LATENCY-1:0] sent;
  pe_event_t               sent_last;

  brg_delay_checker #(
      .LATENCY(LATENCY),
      .WIDTH  ($bits(pe_event_t))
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
  else $error("position record not %0d clocks after its event", LATENCY);

  a_header_kept :
  assert property (
    out_valid |-> (out_data.status == sent_last.status)
        && (out_data.block == sent_last.block)
        && (out_data.coarse == sent_last.coarse)
  )
  else $error("status, block or coarse changed in the pipeline");

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  a_not_ok_zero :
  assert property (
    out_valid && (out_data.status != EV_OK) |->
        (out_data.sum == '0) && (out_data.frac_sum == '0) && (out_data.ix == '0)
        && (out_data.iy == '0) && (out_data.crystal == '0) && !out_data.layer
        && !out_data.sum_zero
  )
  else $error("non-ok record carries arithmetic");

  logic [ANGER_SUM_W-1:0] lane_sum;

  assign lane_sum = ANGER_SUM_W'(sent_last.lane[0]) + ANGER_SUM_W'(sent_last.lane[1])
      + ANGER_SUM_W'(sent_last.lane[2]) + ANGER_SUM_W'(sent_last.lane[3]);

  a_sum :
  assert property (out_valid && (out_data.status == EV_OK) |-> out_data.sum == lane_sum)
  else $error("Anger sum %0d of lanes summing to %0d", $sampled(out_data.sum), $sampled(lane_sum));

  // The fraction sum passes with every ok record, a zero sum included.
  a_fraction_kept :
  assert property (
    out_valid && (out_data.status == EV_OK) |-> out_data.frac_sum == sent_last.frac_sum
  )
  else $error("fraction sum changed in the pipeline");

  a_zero_centre :
  assert property (
    out_valid && out_data.sum_zero |->
        (out_data.status == EV_OK) && (out_data.sum == '0)
        && (out_data.ix == MAP_BIN_W'(MAP_BINS / 2)) && (out_data.iy == MAP_BIN_W'(MAP_BINS / 2))
  )
  else $error("zero sum not placed at the map centre");

  // ---------------------------------------------------------------------------
  // Operand isolation
  // ---------------------------------------------------------------------------
  a_stage3_holds :
  assert property (!stage2_work |=> $stable(stage3))
  else $error("normalize stage loaded without ok work");

  a_stage4_holds :
  assert property (!stage3_work |=> $stable(stage4))
  else $error("seed stage loaded without ok work");

  // ---------------------------------------------------------------------------
  // Table port
  // ---------------------------------------------------------------------------
  a_table_ack :
  assert property (tbl_req |-> ##TABLE_LATENCY tbl_ack)
  else $error("table request not acknowledged %0d clocks later", TABLE_LATENCY);

  a_table_quiet :
  assert property (tbl_req || table_busy |-> !in_valid && !out_valid)
  else $error("table access while events flow");

  a_table_gate_open :
  assert property (tbl_req || table_busy |-> gate_enable)
  else $error("clock gate closed during a table access");

  // ---------------------------------------------------------------------------
  // Reference map
  // ---------------------------------------------------------------------------
  // Entries are tracked from their first table write, because the map holds
  // unknown values after power-up and keeps them through a reset.
  localparam int MAP_SIZE = TBL_POSMAP_SIZE;

  logic [MAP_ENTRY_W-1:0] ref_map       [int];
  logic                   write_pending;
  int                     write_key;
  logic [MAP_ENTRY_W-1:0] write_entry;
  logic                   read_expected;
  logic [MAP_ENTRY_W-1:0] read_entry;
  logic                   lookup_ok;
  logic [MAP_ENTRY_W-1:0] looked_up;
  int                     map_key;

  function automatic logic map_known(input int key);
    return ref_map.exists(key);
  endfunction

  function automatic logic [MAP_ENTRY_W-1:0] map_entry(input int key);
    return ref_map.exists(key) ? ref_map[key] : '0;
  endfunction

  // A write reaches the reference at its ack, when the word is written back.
  // A reset before the ack may or may not have written the word, so the entry
  // is dropped. An associative array takes no nonblocking write, and writes
  // come only during a table access, when no lookup is checked.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (write_pending) ref_map.delete(write_key);
      write_pending <= 1'b0;
    end else if (tbl_req && (tbl_sel == TBL_POSMAP) && (int'(tbl_addr) < MAP_SIZE) && tbl_we) begin
      write_pending <= 1'b1;
      write_key     <= int'(tbl_addr);
      write_entry   <= tbl_wdata[MAP_ENTRY_W-1:0];
    end else if (tbl_ack && write_pending) begin
      ref_map[write_key] = write_entry;
      write_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_req) begin
      read_expected <= !tbl_we && (tbl_sel == TBL_POSMAP) && map_known(int'(tbl_addr));
      read_entry    <= map_entry(int'(tbl_addr));
    end
  end

  assign lookup_ok = out_valid && (out_data.status == EV_OK);
  assign map_key   = int'({out_data.block, out_data.iy, out_data.ix});
  assign looked_up = {out_data.layer, out_data.crystal};

  a_table_read :
  assert property (tbl_ack && read_expected |-> tbl_rdata == TBL_DATA_W'(read_entry))
  else $error("table read returned 0x%0h, entry written was 0x%0h", tbl_rdata, read_entry);

  a_lookup_entry :
  assert property (lookup_ok && map_known(map_key) |-> looked_up == map_entry(map_key))
  else $error("entry 0x%0h at map address %0d", looked_up, map_key);

endmodule

bind brg_anger brg_anger_checker #(
    .LATENCY (LATENCY),
    .STAGE3_W($bits({lz_s3, mant_s3})),
    .STAGE4_W($bits({mant_s4, seed_s4, shift_s4}))
) u_anger_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (events.valid),
    .in_data    (events.data),
    .out_valid  (positions.valid),
    .out_data   (positions.data),
    .tbl_req    (tbl.req),
    .tbl_we     (tbl.we),
    .tbl_sel    (tbl.sel),
    .tbl_addr   (tbl.addr),
    .tbl_wdata  (tbl.wdata),
    .tbl_ack    (tbl.ack),
    .tbl_rdata  (tbl.rdata),
    .table_busy (table_busy),
    .gate_enable(u_clock_gate.enable),
    .stage2_work(valid[2] && work[2]),
    .stage3_work(valid[3] && work[3]),
    .stage3     ({lz_s3, mant_s3}),
    .stage4     ({mant_s4, seed_s4, shift_s4})
);
