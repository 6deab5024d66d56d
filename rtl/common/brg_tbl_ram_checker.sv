// =============================================================================
// brg_tbl_ram_checker.sv : port sharing checks for brg_tbl_ram
// =============================================================================

module brg_tbl_ram_checker #(
  parameter int PACK = 1
) (
  input logic clk,
  input logic rst_n,
  input logic data_en,
  input logic data_we,
  input logic table_req,
  input logic table_ack,
  input logic stage_access,
  input logic stage_capture,
  input logic stage_write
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
  // Port sharing
  // ---------------------------------------------------------------------------
  a_table_quiet_datapath: assert property (
    (stage_access || stage_capture || stage_write) |-> !data_en
  ) else $error("datapath access during a table access");

  a_request_spacing: assert property (
    table_req |-> !(stage_access || stage_capture || stage_write)
  ) else $error("table request while one is in flight");

  // A constant antecedent warns in lint when PACK is 1, so the check is
  // generated only for packed tables.
  if (PACK > 1) begin : g_packed
    a_packed_no_data_write: assert property (!(data_en && data_we))
      else $error("datapath write to a packed table");
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  a_ack_latency: assert property (table_req |-> ##3 table_ack);

  a_ack_once: assert property (table_ack |-> $past(stage_capture));

  c_packed_write: cover property (stage_write);

endmodule

bind brg_tbl_ram brg_tbl_ram_checker #(
  .PACK (PACK)
) u_tbl_ram_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .data_en       (data_en),
  .data_we       (data_we),
  .table_req     (table_req),
  .table_ack     (table_ack),
  .stage_access  (stage_access),
  .stage_capture (stage_capture),
  .stage_write   (stage_write)
);
