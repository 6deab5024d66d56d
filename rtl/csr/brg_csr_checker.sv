// =============================================================================
// brg_csr_checker.sv : APB4, table handshake and command checks
// =============================================================================

module brg_csr_checker
  import brg_pkg::*;
  import brg_reg_pkg::*;
#(
    localparam int NUM_OWNERS = 6
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,

    // table window
    input logic                  idle,
    input logic [ TBL_SEL_W-1:0] tbl_sel,
    input logic                  tbl_launch,
    input logic                  tbl_advance,
    input logic                  tbl_ack,
    input logic [NUM_OWNERS-1:0] tbl_req,
    input logic [NUM_OWNERS-1:0] tbl_unit_ack,

    // sector and time-walk correction
    input logic [SECTOR_W-1:0] sector_id,
    input logic                walk_enable,

    // commands and time
    input cmd_t                    cmd,
    input coarse_t                 now,
    input coarse_t                 time_preset,
    input logic    [NUM_UNITS-1:0] cg_open,

    // snapshots
    input logic                                snap_due,
    input logic                                snap_latch,
    input logic                                snap_start,
    input logic                                snap_held,
    input logic                                snap_busy,
    input logic [NUM_CNT_USED-1:0][CNT_W-1:0] counters,
    input logic [NUM_CNT_USED-1:0][CNT_W-1:0] shadow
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
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_not_ready :
  assert property (disable iff (1'b0) !rst_n |-> !pready && !pslverr)
  else $error("PREADY or PSLVERR while in reset");

  a_reset_gates_open :
  assert property (disable iff (1'b0) !rst_n |-> &cg_open)
  else $error("a clock gate is closed in reset");

  // ---------------------------------------------------------------------------
  // APB4 requester rules
  // ---------------------------------------------------------------------------
  a_setup_then_access :
  assert property (psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  a_request_stable :
  assert property (psel && (!penable || !pready) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("APB request changed before PREADY");

  // ---------------------------------------------------------------------------
  // APB4 completer rules
  // ---------------------------------------------------------------------------
  a_error_with_ready :
  assert property (pslverr |-> pready)
  else $error("PSLVERR without PREADY");

  a_ready_in_access :
  assert property (pready |-> psel && penable)
  else $error("PREADY outside an access phase");

  a_register_no_wait :
  assert property (psel && !penable && !tbl_launch |=> pready)
  else $error("register access with a wait state");

  a_table_wait_min :
  assert property (tbl_launch |=> !pready ##1 !pready)
  else $error("table access answered before the unit could ack");

  a_table_wait_max :
  assert property (tbl_launch |-> ##[3:TBL_MAX_LATENCY+2] pready)
  else $error("table access not completed within the ack latency");

  a_table_only_idle :
  assert property (tbl_launch |-> idle)
  else $error("table access launched while not idle");

  a_table_advance_ok :
  assert property (tbl_advance |-> !pslverr)
  else $error("table access that went ahead ended with PSLVERR");

  // ---------------------------------------------------------------------------
  // Sector
  // ---------------------------------------------------------------------------
  a_sector_write_busy :
  assert property (psel && !penable && pwrite && (paddr == REG_SECTOR_ID) && !idle |=> pslverr)
  else $error("SECTOR_ID write while not idle went ahead");

  a_sector_stable :
  assert property (!$stable(sector_id) |-> $past(
      !rst_n || (psel && penable && pready && !pslverr && pwrite && (paddr == REG_SECTOR_ID))
  ))
  else $error("SECTOR_ID changed without an accepted write");

  // ---------------------------------------------------------------------------
  // Time-walk enable
  // ---------------------------------------------------------------------------
  logic walk_write_busy;
  logic walk_table_busy;

  assign walk_write_busy = psel && !penable && pwrite && (paddr == REG_WALK_CTRL) && !idle;
  assign walk_table_busy = psel && !penable && (paddr == REG_TBL_DATA) && (tbl_sel == TBL_WALK)
      && !idle;

  a_walk_write_busy :
  assert property (walk_write_busy |=> pslverr && $stable(walk_enable) ##1 $stable(walk_enable))
  else $error("WALK_CTRL write while not idle went ahead");

  a_walk_stable :
  assert property (!$stable(walk_enable) |-> $past(
      !rst_n || (psel && penable && pready && !pslverr && pwrite && (paddr == REG_WALK_CTRL))
  ))
  else $error("WALK_EN changed without an accepted write");

  // The write is decided in its setup clock, two clocks before the new value
  // shows.
  a_walk_idle :
  assert property (!$stable(walk_enable) |-> $past(!rst_n) || $past(!rst_n, 2) || $past(idle, 2))
  else $error("WALK_EN changed by a write taken while not idle");

  a_walk_reset :
  assert property (disable iff (1'b0) !rst_n |=> !walk_enable)
  else $error("WALK_EN not cleared by reset");

  c_walk_ctrl_refused :
  cover property (walk_write_busy ##1 pslverr);

  c_walk_table_refused :
  cover property (walk_table_busy ##1 pslverr);

  // ---------------------------------------------------------------------------
  // Table handshake
  // ---------------------------------------------------------------------------
  a_req_one_unit :
  assert property ($onehot0(tbl_req))
  else $error("table request to more than one unit");

  a_req_from_launch :
  assert property (|tbl_req |-> $past(tbl_launch))
  else $error("table request without an APB access");

  a_req_pulse :
  assert property (|tbl_req |=> !(|tbl_req) until tbl_ack)
  else $error("second table request before the ack");

  a_ack_latency :
  assert property (|tbl_req |-> ##[1:TBL_MAX_LATENCY] tbl_ack)
  else $error("unit did not ack within TBL_MAX_LATENCY");

  a_ack_one_clock :
  assert property (|tbl_unit_ack |=> !(|tbl_unit_ack))
  else $error("table ack longer than one clock");

  a_ack_owner :
  assert property (|tbl_unit_ack |-> tbl_ack)
  else $error("table ack from a unit that was not asked");

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  a_flood_clear_idle :
  assert property (cmd.flood_clear |-> $past(idle) && !$past(cmd.flood_clear))
  else $error("flood clear while not idle or longer than one clock");

  a_spec_clear_idle :
  assert property (cmd.spec_clear |-> $past(idle) && !$past(cmd.spec_clear))
  else $error("spectra clear while not idle or longer than one clock");

  a_cd_build_idle :
  assert property (cmd.cd_build |-> $past(idle) && !$past(cmd.cd_build))
  else $error("code-density build while not idle or longer than one clock");

  a_cd_clear_idle :
  assert property (cmd.cd_clear |-> $past(idle) && !$past(cmd.cd_clear))
  else $error("code-density clear while not idle or longer than one clock");

  a_snapshot_pulse :
  assert property (cmd.snapshot |=> !cmd.snapshot)
  else $error("snapshot command longer than one clock");

  // ---------------------------------------------------------------------------
  // Snapshots
  // ---------------------------------------------------------------------------
  // A command or deadline latches in its own clock unless brg_lm still writes
  // the words of the previous snapshot, and a held request latches as soon
  // as the shadow is free.
  a_snapshot_command_latch :
  assert property (cmd.snapshot && !snap_start && !snap_busy |-> snap_latch)
  else $error("snapshot command did not latch in the clock it took effect");

  a_snapshot_due_latch :
  assert property (snap_due && !snap_start && !snap_busy |-> snap_latch)
  else $error("snapshot deadline did not latch in the clock it fell due");

  a_snapshot_held :
  assert property ((cmd.snapshot || snap_due) && (snap_start || snap_busy) |=> snap_held)
  else $error("snapshot request lost while the shadow was read");

  a_snapshot_held_latch :
  assert property (snap_held && !snap_start && !snap_busy |-> snap_latch)
  else $error("held snapshot request did not latch once the shadow was free");

  a_snapshot_latch_free :
  assert property (snap_latch |-> !snap_start && !snap_busy)
  else $error("shadow latched while brg_lm read it");

  a_snapshot_values :
  assert property (snap_latch |=> shadow == $past(counters))
  else $error("shadow differs from the counters of the latch clock");

  // ---------------------------------------------------------------------------
  // Idle across a snapshot
  // ---------------------------------------------------------------------------
  // From the clock of the request to the last word, including the clock before
  // brg_lm sees snap_start.
  logic snapshot_work;

  assign snapshot_work = cmd.snapshot || snap_due || snap_held || snap_start || snap_busy;

  a_idle_snapshot :
  assert property (snapshot_work |-> !idle)
  else $error("idle while a snapshot is requested, held or written");

  a_status_snapshot :
  assert property (psel && !penable && !pwrite && (paddr == REG_STATUS) && snapshot_work
                   |=> !prdata[STATUS_IDLE])
  else $error("STATUS.IDLE read set in a clock with snapshot work");

  c_status_snapshot_command :
  cover property (psel && !penable && !pwrite && (paddr == REG_STATUS) && cmd.snapshot);

  c_status_snapshot_due :
  cover property (psel && !penable && !pwrite && (paddr == REG_STATUS) && snap_due);

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  a_time_load_idle :
  assert property (cmd.time_load |-> $past(idle))
  else $error("time load while not idle");

  a_time_count :
  assert property (rst_n && !cmd.time_load |=> now == $past(now) + 1'b1)
  else $error("time base did not advance by one");

  a_time_load :
  assert property (cmd.time_load |=> now == $past(time_preset))
  else $error("time base not loaded from the preset");

endmodule

bind brg_csr brg_csr_checker u_csr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .prdata(prdata),
    .idle(idle),
    .tbl_sel(tbl_sel),
    .tbl_launch(tbl_launch),
    .tbl_advance(tbl_advance),
    .tbl_ack(tbl_ack),
    .tbl_req({
      tbl_match.req, tbl_tdc.req, tbl_energy.req, tbl_anger.req, tbl_pulse.req, tbl_ingest.req
    }),
    .tbl_unit_ack({
      tbl_match.ack, tbl_tdc.ack, tbl_energy.ack, tbl_anger.ack, tbl_pulse.ack, tbl_ingest.ack
    }),
    .sector_id(cfg.sector_id),
    .walk_enable(cfg.walk_enable),
    .cmd(cmd),
    .now(now),
    .time_preset(time_preset),
    .cg_open(cg_open),
    .snap_due(u_snapshot.due),
    .snap_latch(u_snapshot.snap_latch),
    .snap_start(snap_start),
    .snap_held(snap_held),
    .snap_busy(snap_busy),
    .counters(counters[NUM_CNT_USED-1:0]),
    .shadow(u_snapshot.shadow)
);
