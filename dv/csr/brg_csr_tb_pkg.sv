// =============================================================================
// brg_csr_tb_pkg.sv : register block drivers, scoreboard and tests
// =============================================================================

package brg_csr_tb_pkg;
  import brg_pkg::*;
  import brg_reg_pkg::*;
  import brg_model_pkg::*;

  import "DPI-C" function int brg_regs_lookup(
    input  string  name,
    output longint value
  );
  import "DPI-C" function int brg_regs_count();

  // ---------------------------------------------------------------------------
  // Table owners, in the order of the testbench table ports
  // ---------------------------------------------------------------------------
  localparam int OWNER_INGEST = U_INGEST;
  localparam int OWNER_PULSE = U_PULSE;
  localparam int OWNER_ANGER = U_ANGER;
  localparam int OWNER_ENERGY = U_ENERGY;
  localparam int OWNER_TDC = U_TDC;
  localparam int OWNER_MATCH = U_MATCH;
  localparam int NUM_OWNERS = 6;
  localparam int NUM_TABLES = 11;

  localparam int APB_WAIT_LIMIT = 32;

  // Counters above LM_PACKED_WORDS are not built and read zero, and brg_top
  // ties their increments to zero, so the drivers leave them at zero as well.
  localparam int NUM_BUILT_CNT = NUM_CNT_USED;

  // pins in one clock, as sampled at its closing edge
  typedef struct {
    logic                                  rst_n;
    logic                                  psel;
    logic                                  penable;
    logic                                  pwrite;
    logic [15:0]                           paddr;
    logic [31:0]                           pwdata;
    logic [3:0]                            pstrb;
    logic [31:0]                           prdata;
    logic                                  pready;
    logic                                  pslverr;
    logic                                  time_sync;
    cfg_t                                  cfg;
    cmd_t                                  cmd;
    coarse_t                               now;
    logic [NUM_UNITS-1:0]                  cg_open;
    logic [NUM_UNITS-1:0]                  unit_idle;
    logic [NUM_IMPORTS-1:0]                import_stale;
    logic                                  cd_done;
    cnt_inc_t [NUM_CNT-1:0]                cnt_inc;
    logic                                  snap_busy;
    logic                                  snap_start;
    logic                                  snap_held;
    logic [CNT_IDX_W-1:0]                  snap_index;
    logic [CNT_W-1:0]                      snap_value;
    logic                                  irq;
    logic [NUM_OWNERS-1:0]                 req;
    logic [NUM_OWNERS-1:0]                 we;
    logic [NUM_OWNERS-1:0][TBL_SEL_W-1:0]  sel;
    logic [NUM_OWNERS-1:0][TBL_ADDR_W-1:0] addr;
    logic [NUM_OWNERS-1:0][TBL_DATA_W-1:0] wdata;
    logic [NUM_OWNERS-1:0]                 ack;
    logic [NUM_OWNERS-1:0][TBL_DATA_W-1:0] rdata;
  } csr_sample_t;

  // one table request seen by a responder
  typedef struct {
    logic                  we;
    logic [TBL_SEL_W-1:0]  sel;
    logic [TBL_ADDR_W-1:0] addr;
    logic [TBL_DATA_W-1:0] wdata;
  } tbl_request_t;

  // ---------------------------------------------------------------------------
  // Address and mask helpers
  // ---------------------------------------------------------------------------
  function automatic reg_addr_t entry(input reg_addr_t base, input int index);
    return reg_addr_t'(int'(base) + 4 * index);
  endfunction

  function automatic logic [31:0] field_mask(input int width, input int lsb);
    return 32'(((64'd1 << width) - 1) << lsb);
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[lane*8+:8] = {8{strobe[lane]}};
    return mask;
  endfunction

  // ICS_ADJ word that holds bit (row, column) of the configuration matrix
  function automatic int ics_adj_bit(input int row, input int column);
    logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] matrix;
    logic [1:0][31:0]                      words;
    matrix              = '0;
    matrix[row][column] = 1'b1;
    words               = matrix;
    return int'(words[row/4]);
  endfunction

  // ===========================================================================
  // APB requester
  // ===========================================================================
  class csr_apb_master;
    virtual brg_csr_tb_if vif;
    int                   waits;
    bit                   aborted;

    function new(virtual brg_csr_tb_if vif);
      this.vif = vif;
    endfunction

    // Called just after a rising edge. Returns just after the edge that ends
    // the transfer, so calls can follow each other without an idle clock.
    task transfer(input logic write, input logic [15:0] addr, input logic [31:0] data,
                  input logic [3:0] strb, output logic [31:0] rdata, output logic error);
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= data;
      vif.pstrb   <= write ? strb : 4'h0;
      vif.pprot   <= 3'($urandom_range(0, 7));
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      waits   = 0;
      aborted = 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          aborted = 1;
          break;
        end
        if (vif.pready) break;
        waits++;
        if (waits > APB_WAIT_LIMIT) $fatal(1, "APB transfer at 0x%0h never ended", addr);
      end
      rdata = vif.prdata;
      error = vif.pslverr;
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF,
               output logic error);
      logic [31:0] unused;
      transfer(1'b1, addr, data, strb, unused, error);
    endtask

    task read(input logic [15:0] addr, output logic [31:0] data, output logic error);
      transfer(1'b0, addr, '0, 4'h0, data, error);
    endtask
  endclass

  // ===========================================================================
  // Stand-in table owner
  // ===========================================================================
  class csr_table_responder;
    virtual brg_tbl_if           vif;
    virtual brg_csr_tb_if        bus;
    int                          unit;
    logic                 [31:0] memory[int];
    tbl_request_t                log         [$];
    int                          min_latency;
    int                          max_latency;

    function new(int unit, virtual brg_tbl_if vif, virtual brg_csr_tb_if bus);
      this.unit   = unit;
      this.vif    = vif;
      this.bus    = bus;
      min_latency = 1;
      max_latency = TBL_MAX_LATENCY;
    endfunction

    // unwritten entries read as a pattern of their location
    function logic [31:0] content(input int sel, input int addr);
      int key;
      key = (sel << 16) | addr;
      if (memory.exists(key)) return memory[key];
      return {4'(sel), 12'h5A5, 16'(addr)};
    endfunction

    task run();
      tbl_request_t request;
      int           latency;
      vif.ack   <= 1'b0;
      vif.rdata <= '0;
      forever begin
        @(posedge bus.clk);
        if (bus.rst_n && vif.req) begin
          request.we    = vif.we;
          request.sel   = vif.sel;
          request.addr  = vif.addr;
          request.wdata = vif.wdata;
          log.push_back(request);
          latency = $urandom_range(min_latency, max_latency);
          repeat (latency - 1) begin
            @(posedge bus.clk);
            if (!bus.rst_n) break;
          end
          if (bus.rst_n) begin
            if (request.we && request.sel != TBL_BASELINE) begin
              memory[(int'(request.sel)<<16)|int'(request.addr)] = request.wdata;
            end
            vif.ack <= 1'b1;
            vif.rdata <= request.we ? 32'($urandom()) : content(
                int'(request.sel), int'(request.addr)
            );
            @(posedge bus.clk);
            vif.ack <= 1'b0;
          end
        end
      end
    endtask
  endclass

  // ===========================================================================
  // Environment
  // ===========================================================================
  class csr_env;
    virtual brg_csr_tb_if bus;
    virtual brg_tbl_if    tbl_vif     [NUM_OWNERS];
    brg_csr_model         model;
    csr_apb_master        master;
    csr_table_responder   responder   [NUM_OWNERS];
    int                   errors;
    int                   mismatches;
    int                   inc_mode;
    int                   inc_density;
    int                   busy_clocks;
    int                   starts;

    function new(virtual brg_csr_tb_if bus);
      this.bus    = bus;
      model       = new();
      master      = new(bus);
      errors      = 0;
      mismatches  = 0;
      inc_mode    = 0;
      inc_density = 4;
      busy_clocks = 0;
      starts      = 0;
    endfunction

    function void check(input bit condition, input string what);
      if (!condition) begin
        errors++;
        $error("test: %s", what);
      end
    endfunction

    function void sample (output csr_sample_t s);
      s.rst_n        = bus.rst_n;
      s.psel         = bus.psel;
      s.penable      = bus.penable;
      s.pwrite       = bus.pwrite;
      s.paddr        = bus.paddr;
      s.pwdata       = bus.pwdata;
      s.pstrb        = bus.pstrb;
      s.prdata       = bus.prdata;
      s.pready       = bus.pready;
      s.pslverr      = bus.pslverr;
      s.time_sync    = bus.time_sync;
      s.cfg          = bus.cfg;
      s.cmd          = bus.cmd;
      s.now          = bus.now;
      s.cg_open      = bus.cg_open;
      s.unit_idle    = bus.unit_idle;
      s.import_stale = bus.import_stale;
      s.cd_done      = bus.cd_done;
      s.cnt_inc      = bus.cnt_inc;
      s.snap_busy    = bus.snap_busy;
      s.snap_start   = bus.snap_start;
      s.snap_held    = bus.snap_held;
      s.snap_index   = bus.snap_index;
      s.snap_value   = bus.snap_value;
      s.irq          = bus.irq;
      for (int u = 0; u < NUM_OWNERS; u++) begin
        s.req[u]   = tbl_vif[u].req;
        s.we[u]    = tbl_vif[u].we;
        s.sel[u]   = tbl_vif[u].sel;
        s.addr[u]  = tbl_vif[u].addr;
        s.wdata[u] = tbl_vif[u].wdata;
        s.ack[u]   = tbl_vif[u].ack;
        s.rdata[u] = tbl_vif[u].rdata;
      end
    endfunction

    task monitor();
      csr_sample_t s;
      forever begin
        @(posedge bus.clk);
        sample (s);
        score(s);
      end
    endtask

    function void mismatch(input string what, input logic [63:0] observed,
                           input logic [63:0] expected);
      mismatches++;
      $error("model: %s observed 0x%0h expected 0x%0h", what, observed, expected);
    endfunction

    function m_csr_in_t model_inputs(input csr_sample_t s);
      m_csr_in_t in;
      in.rst_n        = s.rst_n;
      in.psel         = s.psel;
      in.penable      = s.penable;
      in.pwrite       = s.pwrite;
      in.paddr        = s.paddr;
      in.pwdata       = s.pwdata;
      in.pstrb        = s.pstrb;
      in.time_sync    = s.time_sync;
      in.unit_idle    = s.unit_idle;
      in.import_stale = s.import_stale;
      in.cd_done      = s.cd_done;
      in.cnt_inc      = s.cnt_inc;
      in.snap_busy    = s.snap_busy;
      in.snap_index   = s.snap_index;
      in.tbl_ack      = '0;
      in.tbl_rdata    = '0;
      for (int u = 0; u < NUM_OWNERS; u++) begin
        in.tbl_ack[u]   = s.ack[u];
        in.tbl_rdata[u] = s.rdata[u];
      end
      return in;
    endfunction

    // pins of one clock against the model's outputs, then the model's clock
    function void score(input csr_sample_t s);
      m_csr_out_t                  e;
      logic                        complete;
      logic       [NUM_OWNERS-1:0] req_vector;
      if (s.rst_n !== 1'b1) begin
        model.outputs(1, e);
        if (s.pready !== 1'b0 || s.pslverr !== 1'b0) begin
          mismatch("PREADY/PSLVERR in reset", 64'({s.pready, s.pslverr}), 0);
        end
        if (s.cg_open !== e.cg_open) mismatch("cg_open in reset", 64'(s.cg_open), 64'(e.cg_open));
        model.clock(model_inputs(s));
        return;
      end
      if (!model.started) return;
      model.outputs(0, e);
      if (s.pready !== e.pready) mismatch("pready", 64'(s.pready), 64'(e.pready));
      if (s.pslverr !== e.pslverr) mismatch("pslverr", 64'(s.pslverr), 64'(e.pslverr));
      complete = e.pready && s.psel && s.penable;
      if (complete && !s.pwrite && s.prdata !== e.prdata) begin
        mismatch($sformatf("prdata at 0x%0h", s.paddr), 64'(s.prdata), 64'(e.prdata));
      end
      if (s.cmd !== e.cmd) mismatch("cmd", 64'(s.cmd), 64'(e.cmd));
      if (s.now !== e.now) mismatch("now", 64'(s.now), 64'(e.now));
      if (s.irq !== e.irq) mismatch("irq", 64'(s.irq), 64'(e.irq));
      if (s.cg_open !== e.cg_open) mismatch("cg_open", 64'(s.cg_open), 64'(e.cg_open));
      if (s.cfg !== e.cfg) begin
        mismatches++;
        $error("model: cfg differs, observed %p expected %p", s.cfg, e.cfg);
      end
      if (s.snap_start !== e.snap_start) begin
        mismatch("snap_start", 64'(s.snap_start), 64'(e.snap_start));
      end
      if (s.snap_held !== e.snap_held) mismatch("snap_held", 64'(s.snap_held), 64'(e.snap_held));
      if (e.snap_known && s.snap_value !== e.snap_value) begin
        mismatch("snap_value", 64'(s.snap_value), 64'(e.snap_value));
      end
      req_vector = e.tbl_req ? NUM_OWNERS'(1 << e.tbl_unit) : '0;
      if (s.req !== req_vector) mismatch("table req", 64'(s.req), 64'(req_vector));
      if (e.tbl_req) begin
        if (s.we[e.tbl_unit] !== e.tbl_we || s.sel[e.tbl_unit] !== e.tbl_sel
            || s.addr[e.tbl_unit] !== e.tbl_addr
            || (e.tbl_we && s.wdata[e.tbl_unit] !== e.tbl_wdata)) begin
          mismatches++;
          $error("model: table request to unit %0d differs", e.tbl_unit);
        end
      end
      model.clock(model_inputs(s));
    endfunction

    // counter increments: 0 none, 1 sparse random, 2 every counter every clock
    task drive_increments();
      cnt_inc_t [NUM_CNT-1:0] amounts;
      forever begin
        @(posedge bus.clk);
        amounts = '0;
        for (int i = 0; i < NUM_BUILT_CNT; i++) begin
          if (inc_mode == 2) amounts[i] = cnt_inc_t'($urandom_range(1, 31));
          else if (inc_mode == 1 && $urandom_range(0, 99) < inc_density) begin
            amounts[i] = cnt_inc_t'($urandom_range(1, 31));
          end
        end
        if (inc_mode != 3) bus.cnt_inc <= amounts;
      end
    endtask

    // brg_lm stand-in: the shadow is read for busy_clocks clocks after each
    // start, from the clock after the start
    task drive_busy();
      int remaining;
      remaining = 0;
      forever begin
        @(posedge bus.clk);
        if (bus.rst_n !== 1'b1) begin
          remaining = 0;
          bus.snap_busy <= 1'b0;
        end else if (bus.snap_start === 1'b1) begin
          starts++;
          remaining = busy_clocks;
          bus.snap_busy <= (busy_clocks > 0);
        end else if (remaining > 0) begin
          remaining--;
          if (remaining == 0) bus.snap_busy <= 1'b0;
        end
      end
    endtask

    task start();
      bus.rst_n        <= 1'b0;
      bus.test_cg_en   <= 1'b0;
      bus.psel         <= 1'b0;
      bus.penable      <= 1'b0;
      bus.pwrite       <= 1'b0;
      bus.paddr        <= '0;
      bus.pwdata       <= '0;
      bus.pstrb        <= '0;
      bus.pprot        <= '0;
      bus.time_sync    <= 1'b0;
      bus.unit_idle    <= '1;
      bus.import_stale <= '0;
      bus.cd_done      <= 1'b0;
      bus.cnt_inc      <= '0;
      bus.snap_busy    <= 1'b0;
      bus.snap_index   <= '0;
      for (int u = 0; u < NUM_OWNERS; u++) begin
        responder[u] = new(u, tbl_vif[u], bus);
      end
      fork
        monitor();
        drive_increments();
        drive_busy();
        responder[OWNER_INGEST].run();
        responder[OWNER_PULSE].run();
        responder[OWNER_ANGER].run();
        responder[OWNER_ENERGY].run();
        responder[OWNER_TDC].run();
        responder[OWNER_MATCH].run();
      join_none
    endtask

    task clocks(input int count);
      repeat (count) @(posedge bus.clk);
    endtask

    task reset(input int length = 4);
      bus.rst_n <= 1'b0;
      clocks(length);
      bus.rst_n <= 1'b1;
    endtask

    // control outputs are known once reset has been seen
    function void check_known();
      check(!$isunknown({bus.pready, bus.pslverr, bus.cmd, bus.now, bus.irq, bus.cg_open,
                         bus.snap_start, bus.snap_held}),
            "control output unknown after reset");
      check(!$isunknown(bus.cfg), "cfg unknown after reset");
      for (int u = 0; u < NUM_OWNERS; u++) begin
        check(!$isunknown(tbl_vif[u].req), $sformatf("table req %0d unknown after reset", u));
      end
    endfunction

    task write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
      logic error;
      master.write(addr, data, strb, error);
      check(!error, $sformatf("write to 0x%0h ended with PSLVERR", addr));
    endtask

    task read(input logic [15:0] addr, output logic [31:0] data);
      logic error;
      master.read(addr, data, error);
      check(!error, $sformatf("read of 0x%0h ended with PSLVERR", addr));
    endtask

    // access that must end at once with PSLVERR
    task expect_error(input logic write, input logic [15:0] addr, input logic [3:0] strb = 4'hF);
      logic [31:0] data;
      logic        error;
      master.transfer(write, addr, 32'($urandom()), strb, data, error);
      check(error, $sformatf("%s 0x%0h without PSLVERR", write ? "write" : "read", addr));
      check(master.waits == 0, $sformatf(
            "PSLVERR at 0x%0h after %0d wait states", addr, master.waits));
      if (!write) check(data == 0, $sformatf("read data 0x%0h with PSLVERR", data));
    endtask

    function int requests_logged();
      int total = 0;
      for (int u = 0; u < NUM_OWNERS; u++) total += responder[u].log.size();
      return total;
    endfunction
  endclass

  // ===========================================================================
  // Tests
  // ===========================================================================
  class csr_test;
    csr_env env;
    string  name;
    int     header_checks;

    function new(csr_env env);
      this.env = env;
    endfunction

    task run();
      if (!$value$plusargs("TEST=%s", name)) name = "regs";
      env.start();
      env.reset(5);
      @(posedge env.bus.clk);
      env.check_known();
      case (name)
        "regs":     test_regs();
        "tables":   test_tables();
        "counters": test_counters();
        "timebase": test_timebase();
        "commands": test_commands();
        "snapshot": test_snapshot();
        "irq":      test_irq();
        "reset":    test_reset();
        "random":   test_random();
        "header":   test_header();
        "ics_regs": test_ics_regs();
        "ics_counters": test_ics_counters();
        "lt_regs":  test_lt_regs();
        "lt_counters": test_lt_counters();
        "lm_regs":  test_lm_regs();
        "sector_id": test_sector_id();
        "lm_counters": test_lm_counters();
        "walk_ctrl": test_walk_ctrl();
        "walk_table": test_walk_table();
        "idle_snapshot": test_idle_snapshot();
        default:    $fatal(1, "unknown test %s", name);
      endcase
      env.clocks(4);
      if (env.errors == 0 && env.mismatches == 0) begin
        $display("TEST PASSED %s", name);
      end else begin
        $error("TEST FAILED %s: %0d test errors, %0d model errors", name, env.errors,
               env.mismatches);
      end
    endtask

    // -------------------------------------------------------------------------
    // Register access, strobes and every PSLVERR case
    // -------------------------------------------------------------------------
    task test_regs();
      logic [15:0] list[$];
      logic [31:0] data;
      logic [15:0] addr;
      logic        error;
      logic [15:0] unmapped[$] = '{
          16'h008C,
          16'h0090,
          16'h009C,
          16'h012C,
          16'h017C,
          16'h0300,
          16'h03FC,
          16'h0400,
          16'h8000,
          16'hFFFC,
          16'h0002,
          16'h0105
      };

      env.model.rw_addresses(list);

      // reset values
      foreach (list[i]) begin
        env.read(list[i], data);
        env.check(data == env.model.reset_value(int'(list[i])), $sformatf(
                  "reset value of 0x%0h is 0x%0h", list[i], data));
      end
      env.read(REG_ID, data);
      env.check(data == env.model.reset_value(env.model.address_of("ID")), "ID value");
      addr = 16'(env.model.address_of("VERSION"));
      env.read(addr, data);
      env.check(data == env.model.reset_value(int'(addr)), $sformatf("VERSION value 0x%0h", data));
      env.read(REG_STATUS, data);
      env.check(data[STATUS_IDLE] && data[STATUS_UNIT_IDLE+:NUM_UNITS] == '1, "STATUS after reset");
      env.read(REG_CMD, data);
      env.check(data == 0, "CMD reads zero");

      // strobed writes and read-back; SECTOR_ID and WALK_CTRL refuse writes
      // while RUN is set, which the model's PSLVERR follows
      repeat (600) begin
        addr = list[$urandom_range(0, list.size()-1)];
        if (addr inside {REG_SECTOR_ID, REG_WALK_CTRL}) begin
          env.master.write(addr, $urandom(), 4'($urandom_range(0, 15)), error);
        end else begin
          env.write(addr, $urandom(), 4'($urandom_range(0, 15)));
        end
        if ($urandom_range(0, 1) == 1) env.read(list[$urandom_range(0, list.size()-1)], data);
        env.read(addr, data);
      end
      foreach (list[i]) env.read(list[i], data);
      env.write(REG_CTRL, 0);

      // writes to read-only registers
      env.expect_error(1'b1, REG_ID);
      env.expect_error(1'b1, 16'(env.model.address_of("VERSION")));
      env.expect_error(1'b1, REG_STATUS);
      env.expect_error(1'b1, REG_TIME_NOW_L);
      env.expect_error(1'b1, REG_TIME_NOW_H);
      env.expect_error(1'b1, REG_COUNTER);
      env.expect_error(1'b1, REG_COUNTER + 16'(4 * $urandom_range(1, NUM_CNT - 1)), 4'h1);

      // unmapped addresses
      repeat (40) begin
        addr = 16'($urandom());
        if (env.model.access(int'(addr)) == ACCESS_NONE) unmapped.push_back(addr);
      end
      foreach (unmapped[i]) begin
        if (env.model.access(int'(unmapped[i])) == ACCESS_NONE) begin
          env.expect_error(1'b0, unmapped[i]);
          env.expect_error(1'b1, unmapped[i]);
        end else begin
          env.read(unmapped[i], data);
        end
      end

      // table window errors while idle
      env.write(REG_TBL_SEL, 32'(TBL_GAIN));
      env.write(REG_TBL_ADDR, 5);
      env.expect_error(1'b1, REG_TBL_DATA, 4'h7);
      env.expect_error(1'b1, REG_TBL_DATA, 4'h0);
      for (int sel = NUM_TABLES; sel < 16; sel++) begin
        env.write(REG_TBL_SEL, sel);
        env.write(REG_TBL_ADDR, 0);
        env.expect_error(1'b0, REG_TBL_DATA);
        env.expect_error(1'b1, REG_TBL_DATA);
      end
      for (int sel = 0; sel < NUM_TABLES; sel++) begin
        env.write(REG_TBL_SEL, sel);
        env.write(REG_TBL_ADDR, env.model.table_size(sel));
        env.expect_error(1'b0, REG_TBL_DATA);
        env.write(REG_TBL_ADDR, 32'hFFFF);
        env.expect_error(1'b1, REG_TBL_DATA);
      end
      env.read(REG_TBL_ADDR, data);
      env.check(data == 32'hFFFF, "TBL_ADDR moved on a refused access");
      env.check(env.requests_logged() == 0, "a refused table access reached a unit");

      // table window while running or while a unit is busy
      env.write(REG_TBL_SEL, 32'(TBL_COEF));
      env.write(REG_TBL_ADDR, 3);
      env.write(REG_CTRL, 32'h1 << CTRL_RUN);
      env.expect_error(1'b0, REG_TBL_DATA);
      env.expect_error(1'b1, REG_TBL_DATA);
      env.write(REG_CTRL, 0);
      env.bus.unit_idle[$urandom_range(0, NUM_UNITS-1)] <= 1'b0;
      @(posedge env.bus.clk);
      env.expect_error(1'b0, REG_TBL_DATA);
      env.expect_error(1'b1, REG_TBL_DATA);
      env.bus.unit_idle <= '1;
      @(posedge env.bus.clk);
      env.read(REG_TBL_ADDR, data);
      env.check(data == 3, "TBL_ADDR moved on a refused access");
      env.check(env.requests_logged() == 0, "a refused table access reached a unit");
    endtask

    // -------------------------------------------------------------------------
    // Table window while idle
    // -------------------------------------------------------------------------
    task test_tables();
      logic         [31:0] data;
      logic         [31:0] written [int];
      int                  owner;
      int                  first;
      int                  size;
      int                  logged  [NUM_OWNERS];
      tbl_request_t        request;

      for (int round = 0; round < 2; round++) begin
        for (int sel = 0; sel < NUM_TABLES; sel++) begin
          owner = env.model.table_owner(sel);
          size  = env.model.table_size(sel);
          first = (round == 0) ? size - 3 : $urandom_range(0, size - 3);
          foreach (logged[u]) logged[u] = env.responder[u].log.size();

          // writes with auto-increment
          env.write(REG_TBL_SEL, sel);
          env.write(REG_TBL_ADDR, first);
          for (int k = 0; k < 3; k++) begin
            data = $urandom();
            env.write(REG_TBL_DATA, data);
            env.check(env.master.waits >= 2 && env.master.waits <= TBL_MAX_LATENCY + 1, $sformatf(
                      "table write with %0d wait states", env.master.waits));
            if (sel != int'(TBL_BASELINE)) written[(sel<<16)|(first+k)] = data;
            request = env.responder[owner].log[$];
            env.check(
                request.we && int'(request.sel) == sel && int'(request.addr) == first + k
                      && request.wdata == data,
                $sformatf("table %0d write request differs", sel));
          end
          env.read(REG_TBL_ADDR, data);
          env.check(data == first + 3, "TBL_ADDR after three accesses");
          if (first + 3 == env.model.table_size(sel)) begin
            env.expect_error(1'b1, REG_TBL_DATA);
            env.read(REG_TBL_ADDR, data);
            env.check(data == first + 3, "TBL_ADDR moved past the table end");
          end

          // reads back
          env.write(REG_TBL_ADDR, first);
          for (int k = 0; k < 3; k++) begin
            env.read(REG_TBL_DATA, data);
            env.check(env.master.waits >= 2 && env.master.waits <= TBL_MAX_LATENCY + 1, $sformatf(
                      "table read with %0d wait states", env.master.waits));
            if (written.exists((sel << 16) | (first + k))) begin
              env.check(data == written[(sel<<16)|(first+k)], $sformatf(
                        "table %0d entry %0d read 0x%0h", sel, first + k, data));
            end
            request = env.responder[owner].log[$];
            env.check(!request.we && int'(request.sel) == sel && int'(request.addr) == first + k,
                      $sformatf("table %0d read request differs", sel));
          end

          // routing
          for (int u = 0; u < NUM_OWNERS; u++) begin
            env.check(env.responder[u].log.size() == logged[u] + ((u == owner) ? 6 : 0), $sformatf(
                      "table %0d requests reached unit %0d", sel, u));
          end
        end
      end

      // running: refused at once, nothing reaches a unit
      first = env.requests_logged();
      env.write(REG_CTRL, 32'h1 << CTRL_RUN);
      env.expect_error(1'b0, REG_TBL_DATA);
      env.expect_error(1'b1, REG_TBL_DATA);
      env.check(env.requests_logged() == first, "table access while running reached a unit");
      env.write(REG_CTRL, 0);
    endtask

    // -------------------------------------------------------------------------
    // Counters
    // -------------------------------------------------------------------------
    task test_counters();
      logic     [       31:0] data;
      cnt_inc_t [NUM_CNT-1:0] pattern;

      env.inc_mode = 1;
      env.inc_density = 30;
      env.clocks(400);
      env.inc_mode = 0;
      env.clocks(2);
      for (int i = 0; i < NUM_CNT; i++) env.read(REG_COUNTER + 16'(4 * i), data);

      // reads while counting
      env.inc_mode = 2;
      for (int i = 0; i < NUM_CNT; i++) env.read(REG_COUNTER + 16'(4 * i), data);

      // clear and increment in one clock
      pattern = '0;
      for (int i = 0; i < NUM_BUILT_CNT; i++) pattern[i] = cnt_inc_t'(1 + (i % 31));
      env.write(REG_CMD, 32'h1 << CMD_CNT_CLEAR);
      env.inc_mode = 3;
      env.bus.cnt_inc <= pattern;
      @(posedge env.bus.clk);
      env.bus.cnt_inc <= '0;
      env.inc_mode = 0;
      env.clocks(2);
      for (int i = 0; i < NUM_CNT; i++) begin
        env.read(REG_COUNTER + 16'(4 * i), data);
        env.check(data == 32'(pattern[i]), $sformatf("counter %0d is %0d after the clear", i, data
                  ));
      end

      // clear under dense traffic, then while running
      env.inc_mode = 2;
      env.write(REG_CTRL, 32'h1 << CTRL_RUN);
      env.write(REG_CMD, 32'h1 << CMD_CNT_CLEAR);
      env.clocks(3);
      env.inc_mode = 0;
      env.clocks(2);
      for (int i = 0; i < NUM_CNT; i++) env.read(REG_COUNTER + 16'(4 * i), data);
    endtask

    // -------------------------------------------------------------------------
    // Time base
    // -------------------------------------------------------------------------
    task test_timebase();
      logic    [31:0] low;
      logic    [31:0] high;
      coarse_t        time_start;
      coarse_t        time_end;
      coarse_t        wrap_preset;

      wrap_preset = '1 - coarse_t'(40);
      env.write(REG_TIME_PRESET_L, wrap_preset[31:0]);
      env.write(REG_TIME_PRESET_H, 32'(wrap_preset[COARSE_W-1:32]));
      env.write(REG_CMD, 32'h1 << CMD_TIME_LOAD);
      env.clocks(2);
      env.check(env.bus.now - wrap_preset < 8, "time base not loaded near the wrap");

      // pairs across the wrap
      repeat (12) begin
        time_start = env.bus.now;
        env.read(REG_TIME_NOW_L, low);
        env.read(REG_TIME_NOW_H, high);
        time_end = env.bus.now;
        env.check(({high[COARSE_W-33:0], low} - time_start) < 4, $sformatf(
                  "TIME_NOW pair 0x%0h_%08h far from 0x%0h", high, low, time_start));
        env.check(time_end - time_start < 8, "time base step");
      end
      env.check(env.bus.now < 200, "time base did not wrap");

      // TIME_NOW_H keeps the high part of the last TIME_NOW_L read
      env.write(REG_CMD, 32'h1 << CMD_TIME_LOAD);
      env.clocks(2);
      env.read(REG_TIME_NOW_L, low);
      env.clocks(60);
      env.read(REG_ID, high);
      env.read(REG_TIME_NOW_H, high);
      env.check(high == 32'(wrap_preset[COARSE_W-1:32]), "TIME_NOW_H not held from the low read");
      env.read(REG_TIME_NOW_L, low);
      env.read(REG_TIME_NOW_H, high);
      env.check(high == 0, "TIME_NOW_H after the wrap");

      // time_sync while running is ignored and flagged
      env.write(REG_TIME_PRESET_L, 32'h1000_0000);
      env.write(REG_TIME_PRESET_H, 32'h0);
      env.write(REG_CTRL, 32'h1 << CTRL_RUN);
      pulse_time_sync(3);
      env.clocks(3);
      env.check(env.bus.now < 44'h1000_0000, "time_sync during RUN loaded the time base");
      env.read(REG_IRQ_STATUS, low);
      env.check(low[IRQ_TIME_IGNORED], "ignored time_sync not flagged");
      env.write(REG_IRQ_STATUS, 32'h1 << IRQ_TIME_IGNORED);
      env.write(REG_CMD, 32'h1 << CMD_TIME_LOAD);
      env.read(REG_IRQ_STATUS, low);
      env.check(low[IRQ_TIME_IGNORED], "ignored TIME_LOAD not flagged");
      env.write(REG_IRQ_STATUS, 32'h1 << IRQ_TIME_IGNORED);

      // a busy unit also blocks the load
      env.write(REG_CTRL, 0);
      env.bus.unit_idle[U_SORT] <= 1'b0;
      pulse_time_sync(1);
      env.clocks(3);
      env.check(env.bus.now < 44'h1000_0000, "time_sync with a busy unit loaded the time base");
      env.bus.unit_idle <= '1;
      env.write(REG_IRQ_STATUS, 32'h1 << IRQ_TIME_IGNORED);

      // time_sync while idle loads
      env.clocks(2);
      pulse_time_sync(2);
      env.clocks(2);
      env.check(env.bus.now - 44'h1000_0000 < 4, "time_sync while idle did not load");
      env.read(REG_IRQ_STATUS, low);
      env.check(!low[IRQ_TIME_IGNORED], "accepted time_sync flagged");

      // a level held across reset is no edge
      env.bus.time_sync <= 1'b1;
      env.reset(3);
      env.clocks(6);
      env.check(env.bus.now < 16, "time_sync held across reset loaded the time base");
      env.bus.time_sync <= 1'b0;
      env.clocks(2);
    endtask

    task pulse_time_sync(input int length);
      env.bus.time_sync <= 1'b1;
      env.clocks(length);
      env.bus.time_sync <= 1'b0;
      @(posedge env.bus.clk);
    endtask

    // -------------------------------------------------------------------------
    // Commands
    // -------------------------------------------------------------------------
    task test_commands();
      logic [31:0] data;
      int          pass_bits[4] = '{CMD_FLOOD_CLEAR, CMD_SPEC_CLEAR, CMD_CD_BUILD, CMD_CD_CLEAR};

      foreach (pass_bits[k]) begin
        // running
        env.write(REG_CTRL, 32'h1 << CTRL_RUN);
        env.write(REG_CMD, 32'h1 << pass_bits[k]);
        @(posedge env.bus.clk);
        env.check(env.bus.cmd == '0, "command acted while running");
        env.read(REG_IRQ_STATUS, data);
        env.check(data[IRQ_CMD_IGNORED], "ignored command not flagged");
        env.write(REG_IRQ_STATUS, 32'h1 << IRQ_CMD_IGNORED);

        // stopped with a unit still busy
        env.write(REG_CTRL, 0);
        env.bus.unit_idle[$urandom_range(0, NUM_UNITS-2)] <= 1'b0;
        @(posedge env.bus.clk);
        env.write(REG_CMD, 32'h1 << pass_bits[k]);
        @(posedge env.bus.clk);
        env.check(env.bus.cmd == '0, "command acted with a unit busy");
        env.read(REG_IRQ_STATUS, data);
        env.check(data[IRQ_CMD_IGNORED], "ignored command not flagged");
        env.write(REG_IRQ_STATUS, 32'h1 << IRQ_CMD_IGNORED);
        env.bus.unit_idle <= '1;
        @(posedge env.bus.clk);

        // idle
        env.write(REG_CMD, 32'h1 << pass_bits[k]);
        @(posedge env.bus.clk);
        env.check(env.bus.cmd != '0, "command did not act while idle");
        env.read(REG_STATUS, data);
        env.check(!data[STATUS_IDLE], "IDLE set right after a clear or build command");
        env.clocks(4);
        env.read(REG_STATUS, data);
        env.check(data[STATUS_IDLE], "IDLE not back after a clear or build command");
        env.read(REG_IRQ_STATUS, data);
        env.check(!data[IRQ_CMD_IGNORED], "accepted command flagged");
      end

      // IDLE clear for exactly three clocks, reads back to back at both clock parities
      for (int offset = 0; offset < 2; offset++) begin
        env.write(REG_CMD, 32'h1 << CMD_FLOOD_CLEAR);
        env.clocks(offset);
        for (int k = 0; k < 3; k++) begin
          env.read(REG_STATUS, data);
          env.check(data[STATUS_IDLE] == (offset + 2 * k > 2), $sformatf(
                    "IDLE %0d in read %0d, offset %0d", data[STATUS_IDLE], k, offset));
        end
      end

      // always accepted
      env.write(REG_CTRL, 32'h1 << CTRL_RUN);
      env.write(REG_CMD, 32'h1 << CMD_SNAPSHOT);
      @(posedge env.bus.clk);
      env.check(env.bus.cmd.snapshot, "snapshot did not act while running");
      env.write(REG_CMD, 32'h1 << CMD_CNT_CLEAR);
      env.write(REG_CMD, 32'h7F);
      env.read(REG_IRQ_STATUS, data);
      env.check(data[IRQ_CMD_IGNORED] && data[IRQ_TIME_IGNORED], "mixed command flags");
      env.write(REG_IRQ_STATUS, '1);
      env.write(REG_CTRL, 0);

      // strobes gate the command byte
      env.write(REG_CMD, 32'h7F, 4'hE);
      @(posedge env.bus.clk);
      env.check(env.bus.cmd == '0, "command acted without its byte strobe");
      env.write(REG_CMD, 32'h7E, 4'h1);
      env.clocks(6);
    endtask

    // -------------------------------------------------------------------------
    // Snapshot shadow
    // -------------------------------------------------------------------------
    task test_snapshot();
      logic    [31:0] base   [NUM_CNT];
      logic    [31:0] data;
      coarse_t        clear_now;
      coarse_t        arm_now;
      longint         expected;
      int             earlier;

      // random increments, every word against the model
      env.inc_mode    = 1;
      env.inc_density = 50;
      repeat (3) begin
        env.clocks($urandom_range(20, 80));
        latch_snapshot();
        for (int i = 0; i < NUM_CNT; i++) begin
          env.bus.snap_index <= CNT_IDX_W'(i);
          @(posedge env.bus.clk);
        end
        repeat (40) begin
          env.bus.snap_index <= CNT_IDX_W'($urandom());
          @(posedge env.bus.clk);
        end
      end

      // SNAPSHOT and CNT_CLEAR in one write, with single increments in the
      // access clock A and in A + 1 and A + 2. The latch in A + 1 takes the
      // increment of A and the values before the clear.
      env.inc_mode = 3;
      env.bus.cnt_inc <= '0;
      env.clocks(2);
      for (int i = 0; i < NUM_CNT; i++) env.read(entry(REG_COUNTER, i), base[i]);
      fork
        env.write(REG_CMD, (32'h1 << CMD_SNAPSHOT) | (32'h1 << CMD_CNT_CLEAR));
        begin
          @(posedge env.bus.clk);
          env.bus.cnt_inc[CNT_STROBE_ERR] <= 5'd1;
          @(posedge env.bus.clk);
          env.bus.cnt_inc <= '0;
          env.bus.cnt_inc[CNT_TRIGGERS] <= 5'd1;
          @(posedge env.bus.clk);
          env.bus.cnt_inc <= '0;
          env.bus.cnt_inc[CNT_QUEUE_OVF] <= 5'd1;
          @(posedge env.bus.clk);
          env.bus.cnt_inc <= '0;
        end
      join
      env.check(env.master.waits == 0, "CMD write with wait states");
      env.check(base[CNT_TRIGGERS] != 0 && base[CNT_QUEUE_OVF] != 0,
                "counters zero before the clear");
      for (int i = 0; i < NUM_CNT; i++) begin
        ics_snapshot_expect(i, longint'(base[i]) + ((i == CNT_STROBE_ERR) ? 1 : 0),
                            "snapshot with clear");
      end
      for (int i = 0; i < NUM_CNT; i++) begin
        env.read(entry(REG_COUNTER, i), data);
        expected = (i == CNT_TRIGGERS || i == CNT_QUEUE_OVF) ? 1 : 0;
        env.check(data == 32'(expected), $sformatf(
                  "counter %0d reads %0d after the clear, expected %0d", i, data, expected));
      end

      // TRIGGERS counts every clock from the clear, so its word names the clock
      // of the periodic latch, the first SNAP_INTERVAL periods after the arm.
      env.bus.cnt_inc[CNT_TRIGGERS] <= 5'd1;
      env.write(REG_CMD, 32'h1 << CMD_CNT_CLEAR);
      clear_now = env.bus.now;
      env.write(REG_SNAP_INTERVAL, 32'd40);
      earlier = env.starts;
      env.write(REG_CTRL, 32'h1 << CTRL_SNAP_PERIODIC);
      arm_now = env.bus.now;
      for (int k = 0; k < 100 && env.starts == earlier; k++) @(posedge env.bus.clk);
      env.write(REG_CTRL, 32'h0);
      env.bus.cnt_inc <= '0;
      env.check(env.starts == earlier + 1, $sformatf(
                "%0d periodic snapshots in the first interval", env.starts - earlier));
      expected = longint'(arm_now) + 40 - longint'(clear_now);
      ics_snapshot_expect(CNT_TRIGGERS, expected, "periodic snapshot");

      // requests while the words are read are held and merge into one
      env.busy_clocks = 60;
      earlier = env.starts;
      latch_snapshot();
      env.clocks(5);
      repeat (3) begin
        env.write(REG_CMD, 32'h1 << CMD_SNAPSHOT);
        env.clocks(3);
      end
      env.clocks(80);
      env.check(env.starts == earlier + 2, $sformatf(
                "%0d snapshots from one request and three held", env.starts - earlier));
      env.busy_clocks = 0;
      env.check(env.model.snap_known, "snapshot never compared");
    endtask

    // -------------------------------------------------------------------------
    // Interrupts
    // -------------------------------------------------------------------------
    task test_irq();
      logic [31:0] data;
      int sources[7] = '{
          CNT_QUEUE_OVF,
          CNT_SORT_LATE,
          CNT_IMPORT_ORDER,
          CNT_STROBE_ERR,
          CNT_LM_DROP_PROMPT,
          CNT_LM_DROP_TAG,
          CNT_LM_DROP_SNAPSHOT
      };

      // masked sources do not raise the line
      env.write(REG_IRQ_MASK, 0);
      foreach (sources[k]) begin
        env.inc_mode = 3;
        env.bus.cnt_inc[sources[k]] <= 5'd1;
        @(posedge env.bus.clk);
        env.bus.cnt_inc <= '0;
        env.clocks(3);
        env.check(!env.bus.irq, "masked interrupt raised the line");
      end
      env.bus.cd_done <= 1'b1;
      env.bus.import_stale[5] <= 1'b1;
      env.clocks(3);
      env.read(REG_IRQ_STATUS, data);
      env.check(data == 32'h1FC, $sformatf("IRQ_STATUS 0x%0h after every unit event", data));
      env.bus.cd_done <= 1'b0;

      // mask one at a time
      for (int bit_index = 0; bit_index < NUM_IRQ; bit_index++) begin
        env.write(REG_IRQ_MASK, 32'h1 << bit_index);
        env.clocks(2);
      end
      env.write(REG_IRQ_MASK, 32'h1FF);

      // write one to clear, byte by byte
      env.write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'h2);
      env.read(REG_IRQ_STATUS, data);
      env.check(data == 32'h0FC, "byte 1 clear");
      env.write(REG_IRQ_STATUS, 32'h0000_00F0, 4'h1);
      env.read(REG_IRQ_STATUS, data);
      env.check(data == 32'h00C, "byte 0 clear");

      // a level still high sets nothing new, a new rising edge does
      env.write(REG_IRQ_STATUS, '1);
      env.bus.import_stale[2] <= 1'b1;
      env.clocks(2);
      env.read(REG_IRQ_STATUS, data);
      env.check(data == (32'h1 << IRQ_IMPORT_STALE), "second stale edge");
      env.write(REG_IRQ_STATUS, '1);

      // a set in the clock of its clear wins
      env.bus.cnt_inc[CNT_SORT_LATE] <= 5'd3;
      env.write(REG_IRQ_STATUS, 32'h1 << IRQ_SORT_LATE);
      env.bus.cnt_inc <= '0;
      env.clocks(2);
      env.read(REG_IRQ_STATUS, data);
      env.check(data[IRQ_SORT_LATE], "set lost to a clear in the same clock");
      env.write(REG_IRQ_STATUS, '1);
      env.clocks(3);
      env.check(!env.bus.irq, "line high with a clear status");
      env.bus.import_stale <= '0;
      env.inc_mode = 0;
    endtask

    // -------------------------------------------------------------------------
    // Reset in mid-traffic and the first clock after reset
    // -------------------------------------------------------------------------
    task test_reset();
      logic [31:0] data;
      logic        error;

      for (int round = 0; round < 6; round++) begin
        env.inc_mode = 1;
        env.write(REG_IRQ_MASK, 32'h1FF);
        env.write(REG_FAN, $urandom());
        env.write(REG_TBL_SEL, 32'(TBL_POSMAP));
        env.write(REG_TBL_ADDR, $urandom_range(0, 100));
        env.responder[OWNER_ANGER].min_latency = TBL_MAX_LATENCY;
        fork
          begin
            if (round % 2 == 0) env.master.read(REG_TBL_DATA, data, error);
            else env.master.write(REG_FAN, 32'h1234, 4'hF, error);
          end
          begin
            env.clocks((round % 2 == 0) ? 1 + round : 1);
            env.bus.rst_n <= 1'b0;
            env.inc_mode = 0;
          end
        join
        env.check(env.master.aborted, "transfer not cut by reset");
        env.clocks(2 + round);
        env.responder[OWNER_ANGER].min_latency = 1;

        // setup phase in the first clock after reset
        env.bus.rst_n <= 1'b1;
        if (round < 3) begin
          env.master.read(REG_FAN, data, error);
          env.check(!error && data == RST_FAN, "read in the first clock after reset");
        end else begin
          env.master.write(REG_FAN, 32'h0000_0F0F, 4'hF, error);
          env.check(!error, "write in the first clock after reset");
        end
        env.check(env.master.waits == 0, "wait state in the first transfer after reset");
        @(posedge env.bus.clk);
        env.check_known();
        env.read(REG_TBL_ADDR, data);
        env.check(data == 0, "TBL_ADDR not reset");
        env.read(REG_IRQ_STATUS, data);
        env.check(data == 0, "IRQ_STATUS not reset");
      end
      env.inc_mode = 0;

      // table access after reset
      env.write(REG_TBL_SEL, 32'(TBL_FINE));
      env.write(REG_TBL_DATA, 32'hABCD);
      env.write(REG_TBL_ADDR, 0);
      env.read(REG_TBL_DATA, data);
      env.check(data == 32'hABCD, "table read after reset");
    endtask

    // -------------------------------------------------------------------------
    // Random traffic against the model
    // -------------------------------------------------------------------------
    task test_random();
      logic [15:0] list   [$];
      logic [31:0] data;
      logic        error;
      logic [15:0] addr;
      int          choice;
      logic [ 3:0] strobe;

      env.model.rw_addresses(list);
      env.inc_mode = 1;
      env.inc_density = 10;
      repeat (1500) begin
        choice = $urandom_range(0, 99);
        if (choice < 30) begin
          addr = list[$urandom_range(0, list.size()-1)];
          if (addr == REG_CG_CTRL || addr == REG_CTRL) addr = REG_FAN;
          env.master.write(addr, $urandom(), 4'($urandom()), error);
        end else if (choice < 50) begin
          env.master.read(16'($urandom_range(0, 'h320)) & 16'hFFFC, data, error);
        end else if (choice < 55) begin
          env.master.write(REG_CTRL, 32'($urandom_range(0, 1)), 4'hF, error);
        end else if (choice < 60) begin
          env.master.write(REG_CG_CTRL, $urandom(), 4'($urandom()), error);
        end else if (choice < 66) begin
          env.master.write(REG_TBL_SEL, $urandom_range(0, 11), 4'hF, error);
          env.master.write(REG_TBL_ADDR, $urandom_range(0, 40), 4'hF, error);
        end else if (choice < 78) begin
          strobe = ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'hF;
          env.master.transfer(1'($urandom()), REG_TBL_DATA, $urandom(), strobe, data, error);
        end else if (choice < 82) begin
          env.master.write(REG_CMD, $urandom() & 32'h7F, 4'hF, error);
        end else if (choice < 86) begin
          env.master.write(REG_IRQ_STATUS, $urandom(), 4'($urandom()), error);
        end else if (choice < 90) begin
          env.bus.unit_idle <= ($urandom_range(0, 2) == 0) ? NUM_UNITS'($urandom()) : '1;
          env.bus.time_sync <= 1'($urandom());
          env.bus.cd_done <= 1'($urandom());
          env.bus.import_stale <= NUM_IMPORTS'($urandom());
          env.bus.test_cg_en <= ($urandom_range(0, 3) == 0);
          @(posedge env.bus.clk);
        end else if (choice < 94) begin
          env.busy_clocks = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 140);
          env.bus.snap_index <= CNT_IDX_W'($urandom());
          env.master.write(REG_CMD, 32'h1 << CMD_SNAPSHOT, 4'hF, error);
        end else if (choice < 99) begin
          env.clocks($urandom_range(1, 5));
        end else begin
          env.reset($urandom_range(1, 4));
        end
      end
      env.inc_mode = 0;
    endtask

    // -------------------------------------------------------------------------
    // Scatter recovery registers
    // -------------------------------------------------------------------------
    task ics_expect(input logic [15:0] addr, input logic [31:0] want, input string what);
      logic [31:0] data;
      env.read(addr, data);
      env.check(data == want, $sformatf("%s: 0x%0h reads 0x%0h, expected 0x%0h", what, addr,
                                        data, want));
    endtask

    // byte strobes, every pattern on every register, each read under its field
    task register_strobes(input logic [15:0] address[], input logic [31:0] field[]);
      logic [31:0] start;
      logic [31:0] value;
      logic [31:0] want;
      logic [ 3:0] strobe;
      foreach (address[i]) begin
        for (int pattern = 0; pattern < 16; pattern++) begin
          strobe = 4'(pattern);
          start  = $urandom();
          value  = $urandom();
          env.write(address[i], start);
          env.write(address[i], value, strobe);
          want = ((start & ~strobe_mask(strobe)) | (value & strobe_mask(strobe))) & field[i];
          ics_expect(address[i], want, $sformatf("strobe %b", strobe));
        end
      end
    endtask

    task ics_reset_values(input string what);
      ics_expect(REG_ICS_E_LOW, 0, what);
      ics_expect(REG_ICS_WINDOW, RST_ICS_WINDOW, what);
      ics_expect(entry(REG_ICS_ADJ, 0), 0, what);
      ics_expect(entry(REG_ICS_ADJ, 1), 0, what);
      ics_expect(REG_CTRL, 0, what);
      env.check(env.bus.cfg.ics_e_low == '0 && env.bus.cfg.ics_window == ICS_WINDOW_W'(RST_ICS_WINDOW)
                && env.bus.cfg.ics_adj == '0 && !env.bus.cfg.ics_enable,
                $sformatf("%s: scatter recovery configuration not at its reset values", what));
    endtask

    task test_ics_regs();
      logic [15:0] address [4];
      logic [31:0] field   [4];
      logic [31:0] value;
      logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] matrix;

      address = '{REG_ICS_E_LOW, REG_ICS_WINDOW, entry(REG_ICS_ADJ, 0), entry(REG_ICS_ADJ, 1)};
      field   = '{field_mask(ENERGY_W, 0), field_mask(ICS_WINDOW_W, 0), '1, '1};
      ics_reset_values("after reset");

      // read-back, bits above each field read zero
      foreach (address[i]) begin
        env.write(address[i], '1);
        ics_expect(address[i], field[i], "all ones");
        env.write(address[i], '0);
        ics_expect(address[i], '0, "all zeros");
        repeat (8) begin
          value = $urandom();
          env.write(address[i], value);
          ics_expect(address[i], value & field[i], "read-back");
        end
      end

      // ICS_WINDOW keeps values outside 1 to 4
      for (int window = 0; window < 8; window++) begin
        env.write(REG_ICS_WINDOW, window);
        env.clocks(1);
        env.check(int'(env.bus.cfg.ics_window) == window, $sformatf(
                  "ICS_WINDOW %0d not passed on", window));
        ics_expect(REG_ICS_WINDOW, window, "window value");
      end
      env.write(REG_ICS_E_LOW, 32'hABCD_1234);
      env.clocks(1);
      env.check(env.bus.cfg.ics_e_low == 16'h1234, "ICS_E_LOW not passed on");

      register_strobes(address, field);

      // adjacency layout: one bit, then one row byte by its own strobe
      for (int row = 0; row < NUM_BLOCKS; row++) begin
        for (int column = 0; column < NUM_BLOCKS; column++) begin
          env.write(entry(REG_ICS_ADJ, 0), 0);
          env.write(entry(REG_ICS_ADJ, 1), 0);
          env.write(entry(REG_ICS_ADJ, row / 4), 32'h1 << (8 * (row % 4) + column));
          env.clocks(1);
          matrix              = '0;
          matrix[row][column] = 1'b1;
          env.check(env.bus.cfg.ics_adj == matrix, $sformatf(
                    "ICS_ADJ bit of block %0d to block %0d gives matrix 0x%0h", row, column,
                    env.bus.cfg.ics_adj));
          env.check(ics_adj_bit(row, column) == 32'h1 << (8 * (row % 4) + column), $sformatf(
                    "ICS_ADJ layout of block %0d to block %0d", row, column));
        end
        env.write(entry(REG_ICS_ADJ, 0), 0);
        env.write(entry(REG_ICS_ADJ, 1), 0);
        env.write(entry(REG_ICS_ADJ, row / 4), '1, 4'(1 << (row % 4)));
        env.clocks(1);
        matrix      = '0;
        matrix[row] = '1;
        env.check(env.bus.cfg.ics_adj == matrix, $sformatf("ICS_ADJ row byte of block %0d", row));
      end

      // CTRL.ICS_EN alone, then beside the other bits
      env.write(REG_CTRL, 32'h1 << CTRL_ICS_EN);
      env.clocks(1);
      env.check(env.bus.cfg.ics_enable && !env.bus.cfg.run && !env.bus.cfg.lm_doi,
                "CTRL.ICS_EN not passed on alone");
      ics_expect(REG_CTRL, 32'h1 << CTRL_ICS_EN, "CTRL.ICS_EN");
      env.write(REG_CTRL, 0, 4'h1);
      env.clocks(1);
      env.check(env.bus.cfg.ics_enable, "CTRL.ICS_EN cleared by a write without its byte");
      env.write(REG_CTRL, 0, 4'h2);
      env.clocks(1);
      env.check(!env.bus.cfg.ics_enable, "CTRL.ICS_EN not cleared by its byte");
      env.write(REG_CTRL, '1);
      ics_expect(REG_CTRL, field_mask(CTRL_RS_EN + 1, 0), "CTRL all ones");
      env.write(REG_CTRL, ~(32'h1 << CTRL_ICS_EN));
      env.clocks(1);
      env.check(!env.bus.cfg.ics_enable && env.bus.cfg.lm_doi, "CTRL.ICS_EN beside LM_DOI");
      env.write(REG_CTRL, 0);

      // reset returns every field
      foreach (address[i]) env.write(address[i], '1);
      env.write(REG_CTRL, 32'h1 << CTRL_ICS_EN);
      env.reset(3);
      @(posedge env.bus.clk);
      ics_reset_values("after a second reset");
    endtask

    // -------------------------------------------------------------------------
    // Scatter recovery counters and their snapshot words
    // -------------------------------------------------------------------------
    task ics_counter_expect(input longint recovered, input longint unpaired, input string what);
      logic [31:0] data;
      env.read(entry(REG_COUNTER, CNT_ICS_RECOVERED), data);
      env.check(data == 32'(recovered), $sformatf("%s: ICS_RECOVERED %0d, expected %0d", what,
                                                  data, recovered));
      env.read(entry(REG_COUNTER, CNT_ICS_UNPAIRED), data);
      env.check(data == 32'(unpaired), $sformatf("%s: ICS_UNPAIRED %0d, expected %0d", what,
                                                 data, unpaired));
    endtask

    // a snapshot command, returning after the clock in which it latches
    task latch_snapshot();
      env.write(REG_CMD, 32'h1 << CMD_SNAPSHOT);
      @(posedge env.bus.clk);
    endtask

    task ics_snapshot_expect(input int index, input longint value, input string what);
      env.bus.snap_index <= CNT_IDX_W'(index);
      env.clocks(2);
      env.check(env.bus.snap_value == CNT_W'(value), $sformatf(
                "%s: snapshot word %0d is %0d, expected %0d", what, index, env.bus.snap_value,
                value));
    endtask

    task test_ics_counters();
      logic     [       31:0] data;
      longint                 recovered;
      longint                 unpaired;
      cnt_inc_t [NUM_CNT-1:0] others;
      cnt_inc_t               amount;

      env.inc_mode = 3;
      ics_counter_expect(0, 0, "after reset");

      // increments of 0 to 31 on both, then on one at a time
      recovered = 0;
      unpaired  = 0;
      for (int step = 0; step < 300; step++) begin
        env.bus.cnt_inc <= '0;
        amount = cnt_inc_t'($urandom_range(0, 31));
        if (step % 3 != 2) begin
          env.bus.cnt_inc[CNT_ICS_RECOVERED] <= amount;
          recovered += amount;
        end
        amount = cnt_inc_t'($urandom_range(0, 31));
        if (step % 3 != 1) begin
          env.bus.cnt_inc[CNT_ICS_UNPAIRED] <= amount;
          unpaired += amount;
        end
        @(posedge env.bus.clk);
      end
      env.bus.cnt_inc <= '0;
      env.clocks(2);
      ics_counter_expect(recovered, unpaired, "after increments");

      // increments of every other counter leave both alone
      others = '0;
      for (int i = 0; i < NUM_BUILT_CNT; i++) others[i] = cnt_inc_t'($urandom_range(1, 31));
      others[CNT_ICS_RECOVERED] = '0;
      others[CNT_ICS_UNPAIRED]  = '0;
      env.bus.cnt_inc <= others;
      env.clocks(20);
      env.bus.cnt_inc <= '0;
      env.clocks(2);
      ics_counter_expect(recovered, unpaired, "after other counters counted");
      for (int i = NUM_CNT_USED; i < NUM_CNT; i++) begin
        env.read(entry(REG_COUNTER, i), data);
        env.check(data == 0, $sformatf("reserved counter %0d reads %0d", i, data));
      end

      // snapshot words hold the values of the latch clock
      latch_snapshot();
      env.bus.cnt_inc[CNT_ICS_RECOVERED] <= 5'd7;
      env.bus.cnt_inc[CNT_ICS_UNPAIRED]  <= 5'd9;
      @(posedge env.bus.clk);
      env.bus.cnt_inc <= '0;
      ics_snapshot_expect(CNT_ICS_RECOVERED, recovered, "latched");
      ics_snapshot_expect(CNT_ICS_UNPAIRED, unpaired, "latched");
      ics_snapshot_expect(NUM_CNT_USED, 0, "reserved");
      recovered += 7;
      unpaired  += 9;
      ics_counter_expect(recovered, unpaired, "after the latch");
      latch_snapshot();
      ics_snapshot_expect(CNT_ICS_UNPAIRED, unpaired, "second latch");
      ics_snapshot_expect(CNT_ICS_RECOVERED, recovered, "second latch");

      // clear, then a clear in the clock of an increment
      env.write(REG_CMD, 32'h1 << CMD_CNT_CLEAR);
      env.clocks(1);
      ics_counter_expect(0, 0, "after a clear");
      env.write(REG_CMD, 32'h1 << CMD_CNT_CLEAR);
      env.bus.cnt_inc[CNT_ICS_RECOVERED] <= 5'd31;
      env.bus.cnt_inc[CNT_ICS_UNPAIRED]  <= 5'd1;
      @(posedge env.bus.clk);
      env.bus.cnt_inc <= '0;
      env.clocks(2);
      ics_counter_expect(31, 1, "clear in the clock of an increment");
      env.inc_mode = 0;
    endtask

    // -------------------------------------------------------------------------
    // Live-time registers
    // -------------------------------------------------------------------------
    task test_lt_regs();
      logic [31:0] value;
      logic [31:0] want;
      logic [31:0] start;
      logic [ 3:0] strobe;

      ics_expect(REG_LT_LOG2, RST_LT_LOG2, "after reset");
      ics_expect(REG_LT_LOG2, 32'h18, "after reset");
      ics_expect(REG_VERSION, BRG_VERSION_VALUE, "after reset");
      env.check(env.bus.cfg.lt_log2 == LT_LOG2_W'(RST_LT_LOG2) && !env.bus.cfg.lt_enable,
                "live-time configuration not at its reset values");

      // STATUS while brg_live clears its RAM after reset, and from then on
      env.bus.unit_idle <= '1;
      env.bus.unit_idle[U_LIVE] <= 1'b0;
      env.reset(3);
      env.clocks(2);
      ics_expect(REG_STATUS, field_mask(NUM_UNITS - 1, STATUS_UNIT_IDLE), "clearing pass");
      ics_expect(REG_STATUS, 32'h07FF_0000, "clearing pass");
      env.bus.unit_idle[U_LIVE] <= 1'b1;
      env.clocks(2);
      ics_expect(REG_STATUS, 32'h0FFF_0001, "clearing pass ended");
      env.bus.unit_idle[U_LIVE] <= 1'b0;
      env.clocks(2);
      ics_expect(REG_STATUS, 32'h07FF_0000, "live time busy");
      env.bus.unit_idle[U_LIVE] <= 1'b1;
      env.clocks(2);

      // every 5-bit value reads back and reaches the units unclamped
      for (int log2 = 0; log2 < 32; log2++) begin
        env.write(REG_LT_LOG2, 32'hFFFF_FFE0 | log2);
        env.clocks(1);
        env.check(int'(env.bus.cfg.lt_log2) == log2, $sformatf("LT_LOG2 %0d not passed on", log2));
        ics_expect(REG_LT_LOG2, log2, "LT_LOG2 value");
      end
      for (int pattern = 0; pattern < 16; pattern++) begin
        strobe = 4'(pattern);
        start  = $urandom();
        value  = $urandom();
        env.write(REG_LT_LOG2, start);
        env.write(REG_LT_LOG2, value, strobe);
        want = ((start & ~strobe_mask(strobe)) | (value & strobe_mask(strobe))) & 32'h1F;
        ics_expect(REG_LT_LOG2, want, $sformatf("LT_LOG2 strobe %b", strobe));
      end

      // CTRL.LT_EN alone, by its byte, and beside the other bits
      env.write(REG_CTRL, 32'h1 << CTRL_LT_EN);
      env.clocks(1);
      env.check(env.bus.cfg.lt_enable && !env.bus.cfg.run && !env.bus.cfg.ics_enable,
                "CTRL.LT_EN not passed on alone");
      ics_expect(REG_CTRL, 32'h0000_0800, "CTRL.LT_EN");
      env.write(REG_CTRL, 0, 4'h1);
      env.clocks(1);
      env.check(env.bus.cfg.lt_enable, "CTRL.LT_EN cleared by a write without its byte");
      env.write(REG_CTRL, 0, 4'h2);
      env.clocks(1);
      env.check(!env.bus.cfg.lt_enable, "CTRL.LT_EN not cleared by its byte");
      env.write(REG_CTRL, '1);
      ics_expect(REG_CTRL, 32'h0000_3FFF, "CTRL all ones");
      env.write(REG_CTRL, ~(32'h1 << CTRL_LT_EN));
      env.clocks(1);
      env.check(!env.bus.cfg.lt_enable && env.bus.cfg.ics_enable, "CTRL.LT_EN beside ICS_EN");
      env.write(REG_CTRL, 0);

      // CG_FORCE bit 27 holds the live-time gate open, bit 28 is not built
      env.write(REG_CG_CTRL, 32'h1 | (32'h1 << (CG_FORCE_LSB + U_LIVE)));
      env.clocks(1);
      env.check(env.bus.cg_open == NUM_UNITS'(1) << U_LIVE, $sformatf(
                "CG_FORCE bit 27 opens gates 0x%0h", env.bus.cg_open));
      ics_expect(REG_CG_CTRL, 32'h0800_0001, "CG_FORCE bit 27");
      env.write(REG_CG_CTRL, 32'hFFFF_FFFF);
      ics_expect(REG_CG_CTRL, 32'h0FFF_0001, "CG_CTRL all ones");
      env.write(REG_CG_CTRL, RST_CG_CTRL);
      env.clocks(1);
      env.check(env.bus.cg_open == '0, "gates forced after CG_FORCE was cleared");

      // reset returns both fields
      env.write(REG_LT_LOG2, 5);
      env.write(REG_CTRL, 32'h1 << CTRL_LT_EN);
      env.reset(3);
      @(posedge env.bus.clk);
      ics_expect(REG_LT_LOG2, 32'h18, "after a second reset");
      ics_expect(REG_CTRL, 0, "after a second reset");
    endtask

    // -------------------------------------------------------------------------
    // Counter ranges
    // -------------------------------------------------------------------------
    task counter_range_expect(input int first, input longint expected[$], input string what);
      logic [31:0] data;
      foreach (expected[i]) begin
        env.read(entry(REG_COUNTER, first + i), data);
        env.check(data == 32'(expected[i]), $sformatf("%s: counter %0d reads %0d, expected %0d",
                                                      what, first + i, data, expected[i]));
      end
    endtask

    // Each counter of the range alone, then together, then every other
    // counter, which must leave the range alone, and the reserved indices,
    // which read zero.
    task counter_range_increments(input int first, ref longint total[$]);
      logic     [       31:0] data;
      cnt_inc_t [NUM_CNT-1:0] others;
      cnt_inc_t               amount;

      counter_range_expect(first, total, "after reset");
      for (int step = 0; step < 400; step++) begin
        env.bus.cnt_inc <= '0;
        foreach (total[i]) begin
          if (step < 40 ? (step % 4 == i) : ($urandom_range(0, 3) != 0)) begin
            amount = cnt_inc_t'($urandom_range(0, 31));
            env.bus.cnt_inc[first + i] <= amount;
            total[i] += amount;
          end
        end
        @(posedge env.bus.clk);
        if (step == 39) begin
          env.bus.cnt_inc <= '0;
          env.clocks(2);
          counter_range_expect(first, total, "after single increments");
        end
      end
      env.bus.cnt_inc <= '0;
      env.clocks(2);
      counter_range_expect(first, total, "after increments");

      others = '0;
      for (int i = 0; i < NUM_BUILT_CNT; i++) others[i] = cnt_inc_t'($urandom_range(1, 31));
      foreach (total[i]) others[first + i] = '0;
      env.bus.cnt_inc <= others;
      env.clocks(20);
      env.bus.cnt_inc <= '0;
      env.clocks(2);
      counter_range_expect(first, total, "after other counters counted");
      for (int i = NUM_CNT_USED; i < NUM_CNT; i++) begin
        env.read(entry(REG_COUNTER, i), data);
        env.check(data == 0, $sformatf("reserved counter %0d reads %0d", i, data));
      end
    endtask

    // -------------------------------------------------------------------------
    // Live-time counters and LM_DROP_LIVE
    // -------------------------------------------------------------------------
    task test_lt_counters();
      logic   [31:0] data;
      longint        total[$];

      env.inc_mode = 3;
      env.check(NUM_CNT_USED == 59, $sformatf("%0d counters built", NUM_CNT_USED));
      total = '{0, 0, 0, 0};
      counter_range_increments(CNT_LT_FRAMES, total);

      // snapshot words of the latch clock
      latch_snapshot();
      env.bus.cnt_inc[CNT_LM_DROP_LIVE] <= 5'd3;
      @(posedge env.bus.clk);
      env.bus.cnt_inc <= '0;
      for (int i = 0; i < 4; i++) ics_snapshot_expect(CNT_LT_FRAMES + i, total[i], "latched");
      ics_snapshot_expect(NUM_CNT_USED, 0, "reserved");
      total[3] += 3;
      counter_range_expect(CNT_LT_FRAMES, total, "after the latch");

      // LM_DROP_LIVE alone sets IRQ_STATUS.LM_DROP
      env.write(REG_IRQ_STATUS, '1);
      env.write(REG_IRQ_MASK, 32'h1 << IRQ_LM_DROP);
      env.clocks(2);
      env.read(REG_IRQ_STATUS, data);
      env.check(data == 0, $sformatf("IRQ_STATUS 0x%0h before the drop", data));
      env.check(!env.bus.irq, "irq before the drop");
      for (int i = 0; i < 3; i++) begin
        env.bus.cnt_inc[CNT_LT_FRAMES + i] <= 5'd1;
      end
      @(posedge env.bus.clk);
      env.bus.cnt_inc <= '0;
      env.clocks(2);
      env.read(REG_IRQ_STATUS, data);
      env.check(data == 0, $sformatf("IRQ_STATUS 0x%0h from counters 53 to 55", data));
      env.bus.cnt_inc[CNT_LM_DROP_LIVE] <= 5'd1;
      @(posedge env.bus.clk);
      env.bus.cnt_inc <= '0;
      env.clocks(2);
      env.read(REG_IRQ_STATUS, data);
      env.check(data == 32'h1 << IRQ_LM_DROP, $sformatf("IRQ_STATUS 0x%0h after LM_DROP_LIVE",
                                                        data));
      env.check(env.bus.irq, "irq not raised by LM_DROP_LIVE");
      env.write(REG_IRQ_STATUS, 32'h1 << IRQ_LM_DROP);
      env.clocks(2);
      env.check(!env.bus.irq, "irq held after the clear");
      env.write(REG_IRQ_MASK, 0);

      // clear
      env.write(REG_CMD, 32'h1 << CMD_CNT_CLEAR);
      env.clocks(1);
      total = '{default: 0};
      counter_range_expect(CNT_LT_FRAMES, total, "after a clear");
      env.inc_mode = 0;
    endtask

    // -------------------------------------------------------------------------
    // List-mode packing registers
    // -------------------------------------------------------------------------
    task lm_reset_values(input string what);
      ics_expect(REG_LM_TOF_SHIFT, 32'h0000_0000, what);
      ics_expect(REG_LM_TOF_SHORT, 32'h0000_000C, what);
      ics_expect(REG_LM_E_DROP, 32'h0000_0000, what);
      ics_expect(REG_LM_E_SHORT, 32'h0000_0007, what);
      ics_expect(REG_LM_E_BASE, 32'h0000_0000, what);
      ics_expect(REG_LM_FLUSH, 32'h0000_0200, what);
      ics_expect(REG_CTRL, 32'h0000_0000, what);
      env.check(env.bus.cfg.lm_tof_shift == 0 && env.bus.cfg.lm_tof_short == 12
                && !env.bus.cfg.lm_e_drop && env.bus.cfg.lm_e_short == 7
                && env.bus.cfg.lm_e_base == 0 && env.bus.cfg.lm_flush == 512
                && !env.bus.cfg.lm_compress,
                $sformatf("%s: packing configuration not at its reset values", what));
    endtask

    task test_lm_regs();
      logic [15:0] address[6];
      logic [31:0] field  [6];
      logic [31:0] initial_value[6];
      logic [31:0] value;

      address = '{REG_LM_TOF_SHIFT, REG_LM_TOF_SHORT, REG_LM_E_DROP, REG_LM_E_SHORT,
                  REG_LM_E_BASE, REG_LM_FLUSH};
      field   = '{32'h7, 32'hF, 32'h1, 32'h7, 32'hFF, 32'hFFFF};
      initial_value = '{32'h0, 32'hC, 32'h0, 32'h7, 32'h0, 32'h200};
      lm_reset_values("after reset");
      ics_expect(REG_VERSION, BRG_VERSION_VALUE, "after reset");

      // field widths, bits above each field read zero
      foreach (address[i]) begin
        env.write(address[i], '1);
        ics_expect(address[i], field[i], "all ones");
        env.write(address[i], '0);
        ics_expect(address[i], '0, "all zeros");
        for (int b = 0; b < 32; b++) begin
          env.write(address[i], 32'h1 << b);
          ics_expect(address[i], (32'h1 << b) & field[i], $sformatf("bit %0d alone", b));
        end
        repeat (8) begin
          value = $urandom();
          env.write(address[i], value);
          ics_expect(address[i], value & field[i], "read-back");
        end
      end

      // values outside the used ranges read back and reach brg_lm unclamped
      for (int v = 0; v < 16; v++) begin
        env.write(REG_LM_TOF_SHIFT, 32'hFFFF_FFF0 | v);
        env.write(REG_LM_TOF_SHORT, 32'hFFFF_FFF0 | v);
        env.write(REG_LM_E_SHORT, 32'hFFFF_FFF0 | v);
        env.clocks(1);
        env.check(int'(env.bus.cfg.lm_tof_shift) == v % 8, $sformatf(
                  "LM_TOF_SHIFT %0d passed on as %0d", v, env.bus.cfg.lm_tof_shift));
        env.check(int'(env.bus.cfg.lm_tof_short) == v, $sformatf(
                  "LM_TOF_SHORT %0d passed on as %0d", v, env.bus.cfg.lm_tof_short));
        env.check(int'(env.bus.cfg.lm_e_short) == v % 8, $sformatf(
                  "LM_E_SHORT %0d passed on as %0d", v, env.bus.cfg.lm_e_short));
        ics_expect(REG_LM_TOF_SHORT, v, "LM_TOF_SHORT value");
        ics_expect(REG_LM_E_SHORT, v % 8, "LM_E_SHORT value");
      end
      env.write(REG_LM_FLUSH, 0);
      env.clocks(1);
      env.check(env.bus.cfg.lm_flush == 0, "LM_FLUSH 0 not passed on as written");
      ics_expect(REG_LM_FLUSH, 0, "LM_FLUSH 0");
      env.write(REG_LM_FLUSH, 32'hABCD_FFFF);
      env.write(REG_LM_E_BASE, 32'h1234_56A5);
      env.write(REG_LM_E_DROP, 32'hFFFF_FFFF);
      env.clocks(1);
      env.check(env.bus.cfg.lm_flush == 16'hFFFF && env.bus.cfg.lm_e_base == 8'hA5
                && env.bus.cfg.lm_e_drop, "LM_FLUSH, LM_E_BASE or LM_E_DROP not passed on");
      env.write(REG_LM_E_DROP, 32'hFFFF_FFFE);
      env.clocks(1);
      env.check(!env.bus.cfg.lm_e_drop, "LM_E_DROP set by a write of bit 0 clear");

      register_strobes(address, field);

      // CTRL.LM_COMPRESS alone, by its byte, and beside the other bits
      env.write(REG_CTRL, 32'h1 << CTRL_LM_COMPRESS);
      env.clocks(1);
      env.check(env.bus.cfg.lm_compress && !env.bus.cfg.run && !env.bus.cfg.lt_enable
                && !env.bus.cfg.lm_doi, "CTRL.LM_COMPRESS not passed on alone");
      ics_expect(REG_CTRL, 32'h0000_1000, "CTRL.LM_COMPRESS");
      env.write(REG_CTRL, 0, 4'hD);
      env.clocks(1);
      env.check(env.bus.cfg.lm_compress, "CTRL.LM_COMPRESS cleared by a write without its byte");
      env.write(REG_CTRL, 0, 4'h2);
      env.clocks(1);
      env.check(!env.bus.cfg.lm_compress, "CTRL.LM_COMPRESS not cleared by its byte");
      env.write(REG_CTRL, '1);
      ics_expect(REG_CTRL, 32'h0000_3FFF, "CTRL all ones");
      env.write(REG_CTRL, ~(32'h1 << CTRL_LM_COMPRESS));
      env.clocks(1);
      env.check(!env.bus.cfg.lm_compress && env.bus.cfg.lt_enable && env.bus.cfg.lm_doi,
                "CTRL.LM_COMPRESS beside LT_EN and LM_DOI");
      env.check(env.bus.cfg.rs_enable, "CTRL.RS_EN set by an all-ones write");
      env.write(REG_CTRL, ~(32'h1 << CTRL_RS_EN));
      env.clocks(1);
      env.check(!env.bus.cfg.rs_enable && env.bus.cfg.lm_compress, "CTRL.RS_EN beside LM_COMPRESS");
      env.write(REG_CTRL, 0);

      // writes while RUN is set are stored, brg_lm takes them at the next rise
      env.write(REG_CTRL, (32'h1 << CTRL_RUN) | (32'h1 << CTRL_LM_COMPRESS));
      foreach (address[i]) begin
        value = $urandom();
        env.write(address[i], value);
        ics_expect(address[i], value & field[i], "written while RUN is set");
      end
      env.write(REG_CTRL, 32'h1 << CTRL_RUN);
      env.clocks(1);
      env.check(!env.bus.cfg.lm_compress && env.bus.cfg.run,
                "CTRL.LM_COMPRESS not cleared while RUN is set");
      env.write(REG_CTRL, 0);

      // reset returns every field
      foreach (address[i]) env.write(address[i], initial_value[i] ^ field[i]);
      env.write(REG_CTRL, 32'h1 << CTRL_LM_COMPRESS);
      env.reset(3);
      @(posedge env.bus.clk);
      lm_reset_values("after a second reset");
    endtask

    // -------------------------------------------------------------------------
    // SECTOR_ID, written only while idle
    // -------------------------------------------------------------------------
    task sector_refused(input logic [31:0] held, input string what);
      env.expect_error(1'b1, REG_SECTOR_ID, 4'($urandom_range(0, 15)));
      env.expect_error(1'b1, REG_SECTOR_ID);
      env.check(env.bus.cfg.sector_id == SECTOR_W'(held), $sformatf(
                "%s: SECTOR_ID passed on as %0d after a refused write", what,
                env.bus.cfg.sector_id));
      ics_expect(REG_SECTOR_ID, held, what);
    endtask

    task test_sector_id();
      logic [31:0] data;

      ics_expect(REG_SECTOR_ID, 0, "after reset");

      // every value while idle, bits above the field ignored
      for (int v = 0; v < 16; v++) begin
        env.write(REG_SECTOR_ID, 32'hFFFF_FFF0 | v);
        env.clocks(1);
        env.check(int'(env.bus.cfg.sector_id) == v, $sformatf("SECTOR_ID %0d not passed on", v));
        ics_expect(REG_SECTOR_ID, v, "written while idle");
      end
      env.write(REG_SECTOR_ID, 32'h5);

      // refused while RUN is set, reads still answered
      env.write(REG_CTRL, 32'h1 << CTRL_RUN);
      repeat (4) sector_refused(5, "RUN set");
      env.write(REG_CTRL, (32'h1 << CTRL_RUN) | (32'h1 << CTRL_LM_COMPRESS));
      sector_refused(5, "RUN set with LM_COMPRESS");

      // accepted in the first transfer after RUN clears
      env.write(REG_CTRL, 0);
      env.write(REG_SECTOR_ID, 32'hA);
      ics_expect(REG_SECTOR_ID, 32'hA, "written after RUN cleared");
      env.read(REG_STATUS, data);
      env.check(data[STATUS_IDLE], $sformatf("STATUS 0x%0h with RUN clear", data));

      // refused while any one unit holds work, then while several do
      for (int u = 0; u < NUM_UNITS; u++) begin
        env.bus.unit_idle    <= '1;
        env.bus.unit_idle[u] <= 1'b0;
        @(posedge env.bus.clk);
        sector_refused(32'hA, $sformatf("unit %0d busy", u));
      end
      repeat (4) begin
        env.bus.unit_idle <= NUM_UNITS'($urandom()) & ~NUM_UNITS'(1 << $urandom_range(0, 11));
        @(posedge env.bus.clk);
        sector_refused(32'hA, "several units busy");
      end
      env.bus.unit_idle <= '1;
      @(posedge env.bus.clk);
      env.write(REG_SECTOR_ID, 32'h3);
      ics_expect(REG_SECTOR_ID, 32'h3, "written once every unit is idle");

      // refused in the settle clocks after an accepted clearing command
      env.write(REG_CMD, 32'h1 << CMD_FLOOD_CLEAR);
      env.expect_error(1'b1, REG_SECTOR_ID);
      env.clocks(4);
      env.write(REG_SECTOR_ID, 32'hC);
      ics_expect(REG_SECTOR_ID, 32'hC, "written after the settle clocks");

      // the refusal leaves the registers beside it alone
      env.write(REG_CG_CTRL, RST_CG_CTRL);
      env.write(REG_IRQ_MASK, 32'h1);
      env.write(REG_CTRL, 32'h1 << CTRL_RUN);
      env.expect_error(1'b1, REG_SECTOR_ID);
      ics_expect(REG_CG_CTRL, RST_CG_CTRL, "beside a refused SECTOR_ID write");
      ics_expect(REG_IRQ_MASK, 32'h1, "beside a refused SECTOR_ID write");
      ics_expect(REG_IRQ_STATUS, 0, "a refused SECTOR_ID write raises no interrupt");
      env.write(REG_IRQ_MASK, 0);
      env.write(REG_CTRL, 0);

      // reset returns the field
      env.write(REG_SECTOR_ID, 32'h7);
      env.reset(3);
      @(posedge env.bus.clk);
      ics_expect(REG_SECTOR_ID, 0, "after a second reset");
    endtask

    // -------------------------------------------------------------------------
    // WALK_CTRL
    // -------------------------------------------------------------------------
    localparam logic [31:0] WALK_FIELD = 32'h1 << WALK_CTRL_EN;

    task walk_expect(input bit enable, input string what);
      ics_expect(REG_WALK_CTRL, enable ? WALK_FIELD : 0, what);
      env.check(env.bus.cfg.walk_enable == enable, $sformatf(
                "%s: WALK_EN passed on as %0d", what, env.bus.cfg.walk_enable));
    endtask

    task walk_refused(input bit held, input string what);
      env.expect_error(1'b1, REG_WALK_CTRL, 4'($urandom_range(0, 15)));
      env.expect_error(1'b1, REG_WALK_CTRL);
      env.expect_error(1'b1, REG_WALK_CTRL, 4'h1);
      walk_expect(held, what);
    endtask

    task test_walk_ctrl();
      logic [31:0] data;
      logic [15:0] address[] = '{REG_WALK_CTRL};
      logic [31:0] field[] = '{WALK_FIELD};

      walk_expect(0, "after reset");

      // set and clear while idle, bits above the field read zero
      env.write(REG_WALK_CTRL, 32'hFFFF_FFFF);
      walk_expect(1, "all ones written");
      env.write(REG_WALK_CTRL, 32'hFFFF_FFFE);
      walk_expect(0, "field cleared, other bits set");
      env.write(REG_WALK_CTRL, WALK_FIELD);
      walk_expect(1, "field written");

      // a strobe without byte 0 keeps the field
      env.write(REG_WALK_CTRL, 0, 4'hE);
      walk_expect(1, "zero written without byte 0");
      env.write(REG_WALK_CTRL, 0, 4'h1);
      walk_expect(0, "zero written with byte 0");
      register_strobes(address, field);

      // refused while RUN is set, reads still answered
      env.write(REG_WALK_CTRL, WALK_FIELD);
      env.write(REG_CTRL, 32'h1 << CTRL_RUN);
      repeat (4) walk_refused(1, "RUN set");
      env.write(REG_CTRL, 0);
      env.write(REG_WALK_CTRL, 0);
      env.write(REG_CTRL, 32'h1 << CTRL_RUN);
      env.expect_error(1'b1, REG_WALK_CTRL);
      walk_expect(0, "set while RUN is set");
      env.write(REG_CTRL, 0);

      // accepted in the first transfer after RUN clears
      env.write(REG_WALK_CTRL, WALK_FIELD);
      walk_expect(1, "written after RUN cleared");
      env.read(REG_STATUS, data);
      env.check(data[STATUS_IDLE], $sformatf("STATUS 0x%0h with RUN clear", data));

      // refused while any one unit holds work, then while several do
      for (int u = 0; u < NUM_UNITS; u++) begin
        env.bus.unit_idle    <= '1;
        env.bus.unit_idle[u] <= 1'b0;
        @(posedge env.bus.clk);
        walk_refused(1, $sformatf("unit %0d busy", u));
      end
      repeat (4) begin
        env.bus.unit_idle <= NUM_UNITS'($urandom()) & ~NUM_UNITS'(1 << $urandom_range(0, 11));
        @(posedge env.bus.clk);
        walk_refused(1, "several units busy");
      end
      env.bus.unit_idle <= '1;
      @(posedge env.bus.clk);
      env.write(REG_WALK_CTRL, 0);
      walk_expect(0, "cleared once every unit is idle");

      // refused in the settle clocks after an accepted clearing command
      env.write(REG_CMD, 32'h1 << CMD_SPEC_CLEAR);
      env.expect_error(1'b1, REG_WALK_CTRL);
      walk_expect(0, "written in the settle clocks");
      env.clocks(4);
      env.write(REG_WALK_CTRL, WALK_FIELD);
      walk_expect(1, "written after the settle clocks");

      // the refusal leaves the registers beside it alone
      env.write(REG_SECTOR_ID, 32'h9);
      env.write(REG_LM_FLUSH, 32'h1234);
      env.write(REG_CTRL, 32'h1 << CTRL_RUN);
      env.expect_error(1'b1, REG_WALK_CTRL);
      ics_expect(REG_SECTOR_ID, 32'h9, "beside a refused WALK_CTRL write");
      ics_expect(REG_LM_FLUSH, 32'h1234, "beside a refused WALK_CTRL write");
      ics_expect(REG_IRQ_STATUS, 0, "a refused WALK_CTRL write raises no interrupt");
      walk_expect(1, "after a refused write");

      // reset clears the field, in a run and while idle
      env.reset(3);
      @(posedge env.bus.clk);
      walk_expect(0, "after a reset in a run");
      env.write(REG_WALK_CTRL, WALK_FIELD);
      walk_expect(1, "set again after reset");
      env.reset(3);
      @(posedge env.bus.clk);
      walk_expect(0, "after a reset while idle");
      ics_expect(REG_CTRL, 0, "after a reset while idle");
    endtask

    // -------------------------------------------------------------------------
    // Table 10, WALK
    // -------------------------------------------------------------------------
    task walk_table_refused(input logic [15:0] addr, input string what);
      int          logged;
      logic [31:0] data;
      logged = env.requests_logged();
      env.write(REG_TBL_ADDR, addr);
      env.expect_error(1'b0, REG_TBL_DATA);
      env.expect_error(1'b1, REG_TBL_DATA);
      env.read(REG_TBL_ADDR, data);
      env.check(data == 32'(addr), $sformatf("%s: TBL_ADDR 0x%0h moved to 0x%0h", what, addr,
                                             data));
      env.check(env.requests_logged() == logged, $sformatf(
                "%s: refused access at 0x%0h reached a unit", what, addr));
    endtask

    task test_walk_table();
      logic         [31:0] data;
      logic         [31:0] written [TBL_WALK_SIZE];
      int                  logged  [NUM_OWNERS];
      tbl_request_t        request;

      // every entry written with auto-increment, across the segment words
      // into the descriptors
      foreach (logged[u]) logged[u] = env.responder[u].log.size();
      env.write(REG_TBL_SEL, 32'(TBL_WALK));
      env.write(REG_TBL_ADDR, 0);
      for (int a = 0; a < TBL_WALK_SIZE; a++) begin
        written[a] = $urandom();
        env.write(REG_TBL_DATA, written[a]);
        env.check(env.master.waits >= 2 && env.master.waits <= TBL_MAX_LATENCY + 1, $sformatf(
                  "table write with %0d wait states", env.master.waits));
        request = env.responder[OWNER_MATCH].log[$];
        env.check(request.we && request.sel == TBL_WALK && int'(request.addr) == a
                  && request.wdata == written[a], $sformatf("WALK write %0d request differs", a));
        if (a == TBL_WALK_DESC_BASE - 1) begin
          env.read(REG_TBL_ADDR, data);
          env.check(data == TBL_WALK_DESC_BASE, $sformatf(
                    "TBL_ADDR 0x%0h after the last segment word", data));
        end
      end
      env.read(REG_TBL_ADDR, data);
      env.check(data == TBL_WALK_SIZE, $sformatf("TBL_ADDR 0x%0h after the last descriptor", data));

      // read back, starting in the segment words and running into the descriptors
      env.write(REG_TBL_ADDR, 0);
      for (int a = 0; a < TBL_WALK_SIZE; a++) begin
        env.read(REG_TBL_DATA, data);
        env.check(data == written[a], $sformatf("WALK entry %0d read 0x%0h, written 0x%0h", a,
                                                data, written[a]));
        request = env.responder[OWNER_MATCH].log[$];
        env.check(!request.we && request.sel == TBL_WALK && int'(request.addr) == a,
                  $sformatf("WALK read %0d request differs", a));
      end
      env.write(REG_TBL_ADDR, TBL_WALK_DESC_BASE - 2);
      for (int k = 0; k < 4; k++) begin
        env.read(REG_TBL_DATA, data);
        env.check(data == written[TBL_WALK_DESC_BASE-2+k], $sformatf(
                  "WALK entry %0d read 0x%0h across the descriptor border",
                  TBL_WALK_DESC_BASE - 2 + k, data));
      end

      // every request went to brg_match alone
      for (int u = 0; u < NUM_OWNERS; u++) begin
        env.check(env.responder[u].log.size() == logged[u]
                  + ((u == OWNER_MATCH) ? 2 * TBL_WALK_SIZE + 4 : 0), $sformatf(
                  "WALK requests reached unit %0d", u));
      end

      // past the table end and a partial write
      walk_table_refused(16'(TBL_WALK_SIZE), "table end");
      walk_table_refused(16'(TBL_WALK_SIZE + 1), "past the table end");
      walk_table_refused(16'hFF, "past the table end");
      walk_table_refused(16'hFFFF, "past the table end");
      env.write(REG_TBL_ADDR, TBL_WALK_SIZE - 1);
      env.expect_error(1'b1, REG_TBL_DATA, 4'h3);
      env.read(REG_TBL_DATA, data);
      env.check(data == written[TBL_WALK_SIZE-1], "partial WALK write changed the entry");
      env.read(REG_TBL_ADDR, data);
      env.check(data == TBL_WALK_SIZE, "TBL_ADDR after the last descriptor read");

      // refused while RUN is set or a unit holds work
      env.write(REG_CTRL, 32'h1 << CTRL_RUN);
      walk_table_refused(16'd5, "RUN set");
      walk_table_refused(16'(TBL_WALK_DESC_BASE), "RUN set");
      env.write(REG_CTRL, 0);
      env.bus.unit_idle[U_MATCH] <= 1'b0;
      @(posedge env.bus.clk);
      walk_table_refused(16'd7, "brg_match busy");
      env.bus.unit_idle <= '1;
      @(posedge env.bus.clk);
      env.write(REG_TBL_ADDR, 7);
      env.read(REG_TBL_DATA, data);
      env.check(data == written[7], "WALK entry 7 after the refused accesses");
    endtask

    // -------------------------------------------------------------------------
    // Packing counters
    // -------------------------------------------------------------------------
    task test_lm_counters();
      logic   [31:0] data;
      longint        total[$];

      env.inc_mode = 3;
      env.check(CNT_LM_COUNT_RECORDS == 57 && CNT_LM_PACKED_WORDS == 58 && NUM_CNT_USED == 59,
                "packing counters not at indices 57 and 58");
      total = '{0, 0};
      counter_range_increments(CNT_LM_COUNT_RECORDS, total);

      // snapshot words of the latch clock
      latch_snapshot();
      env.bus.cnt_inc[CNT_LM_COUNT_RECORDS] <= 5'd3;
      env.bus.cnt_inc[CNT_LM_PACKED_WORDS]  <= 5'd2;
      @(posedge env.bus.clk);
      env.bus.cnt_inc <= '0;
      for (int i = 0; i < 2; i++) begin
        ics_snapshot_expect(CNT_LM_COUNT_RECORDS + i, total[i], "latched");
      end
      ics_snapshot_expect(NUM_CNT_USED, 0, "reserved");
      total[0] += 3;
      total[1] += 2;
      counter_range_expect(CNT_LM_COUNT_RECORDS, total, "after the latch");

      // neither raises an interrupt
      env.write(REG_IRQ_STATUS, '1);
      env.write(REG_IRQ_MASK, '1);
      env.bus.cnt_inc[CNT_LM_COUNT_RECORDS] <= 5'd31;
      env.bus.cnt_inc[CNT_LM_PACKED_WORDS]  <= 5'd31;
      @(posedge env.bus.clk);
      env.bus.cnt_inc <= '0;
      env.clocks(2);
      total[0] += 31;
      total[1] += 31;
      env.read(REG_IRQ_STATUS, data);
      env.check(data == 0, $sformatf("IRQ_STATUS 0x%0h from the packing counters", data));
      env.check(!env.bus.irq, "irq raised by the packing counters");
      env.write(REG_IRQ_MASK, 0);
      counter_range_expect(CNT_LM_COUNT_RECORDS, total, "after the interrupt check");

      // counting with the counter gates held open by CG_ENABLE clear
      env.write(REG_CG_CTRL, 0);
      env.bus.cnt_inc[CNT_LM_PACKED_WORDS] <= 5'd1;
      @(posedge env.bus.clk);
      env.bus.cnt_inc <= '0;
      env.clocks(2);
      total[1] += 1;
      counter_range_expect(CNT_LM_COUNT_RECORDS, total, "with CG_ENABLE clear");
      env.write(REG_CG_CTRL, RST_CG_CTRL);

      // clear, then a clear in the clock of an increment
      env.write(REG_CMD, 32'h1 << CMD_CNT_CLEAR);
      env.clocks(1);
      total = '{default: 0};
      counter_range_expect(CNT_LM_COUNT_RECORDS, total, "after a clear");
      env.write(REG_CMD, 32'h1 << CMD_CNT_CLEAR);
      env.bus.cnt_inc[CNT_LM_COUNT_RECORDS] <= 5'd17;
      env.bus.cnt_inc[CNT_LM_PACKED_WORDS]  <= 5'd4;
      @(posedge env.bus.clk);
      env.bus.cnt_inc <= '0;
      env.clocks(2);
      total = '{17, 4};
      counter_range_expect(CNT_LM_COUNT_RECORDS, total, "clear in the clock of an increment");
      env.inc_mode = 0;
    endtask

    // -------------------------------------------------------------------------
    // Software header against the packages
    // -------------------------------------------------------------------------
    task header_value(input string symbol, input int expected);
      longint value;
      header_checks++;
      if (brg_regs_lookup(symbol, value) == 0) begin
        env.check(0, $sformatf("%s missing from the header check", symbol));
      end else begin
        env.check(value == {32'h0, 32'(expected)}, $sformatf(
                  "%s is 0x%0h in the header, 0x%0h in the RTL", symbol, value, expected));
      end
    endtask

    task test_header();
      cfg_t probe;
      probe = '0;
      header_checks = 0;
      header_value("BRG_ID_VALUE", int'(BRG_ID_VALUE));
      header_value("BRG_VERSION_VALUE", int'(BRG_VERSION_VALUE));
      header_value("BRG_REG_ID", int'(REG_ID));
      header_value("BRG_REG_CTRL", int'(REG_CTRL));
      header_value("BRG_REG_STATUS", int'(REG_STATUS));
      header_value("BRG_REG_CMD", int'(REG_CMD));
      header_value("BRG_REG_IRQ_STATUS", int'(REG_IRQ_STATUS));
      header_value("BRG_REG_IRQ_MASK", int'(REG_IRQ_MASK));
      header_value("BRG_REG_SECTOR_ID", int'(REG_SECTOR_ID));
      header_value("BRG_REG_CG_CTRL", int'(REG_CG_CTRL));
      header_value("BRG_REG_TIME_PRESET_L", int'(REG_TIME_PRESET_L));
      header_value("BRG_REG_TIME_PRESET_H", int'(REG_TIME_PRESET_H));
      header_value("BRG_REG_TIME_NOW_L", int'(REG_TIME_NOW_L));
      header_value("BRG_REG_TIME_NOW_H", int'(REG_TIME_NOW_H));
      header_value("BRG_REG_BASELINE_HOLD", int'(REG_BASELINE_HOLD));
      header_value("BRG_REG_PILEUP_STEP", int'(REG_PILEUP_STEP));
      header_value("BRG_REG_PILEUP_LEN", int'(REG_PILEUP_LEN));
      header_value("BRG_REG_FREEZE_MAX", int'(REG_FREEZE_MAX));
      header_value("BRG_REG_BLOCK_KERNEL", int'(REG_BLOCK_KERNEL));
      header_value("BRG_REG_E_LOW", int'(REG_E_LOW));
      header_value("BRG_REG_E_HIGH", int'(REG_E_HIGH));
      header_value("BRG_REG_FLOOD_BLOCK", int'(REG_FLOOD_BLOCK));
      header_value("BRG_REG_SPEC_SHIFT", int'(REG_SPEC_SHIFT));
      header_value("BRG_REG_CD_BLOCK", int'(REG_CD_BLOCK));
      header_value("BRG_REG_CD_LOG2", int'(REG_CD_LOG2));
      header_value("BRG_REG_MATCH_OFFSET", int'(REG_MATCH_OFFSET));
      header_value("BRG_REG_MATCH_TOL", int'(REG_MATCH_TOL));
      header_value("BRG_REG_HIT_TIMEOUT", int'(REG_HIT_TIMEOUT));
      header_value("BRG_REG_SORT_LATENCY", int'(REG_SORT_LATENCY));
      header_value("BRG_REG_WM_INTERVAL", int'(REG_WM_INTERVAL));
      header_value("BRG_REG_STALE_LIMIT", int'(REG_STALE_LIMIT));
      header_value("BRG_REG_WINDOW", int'(REG_WINDOW));
      header_value("BRG_REG_FAN", int'(REG_FAN));
      header_value("BRG_REG_DELAY_OFFSET", int'(REG_DELAY_OFFSET));
      header_value("BRG_REG_LM_ESHIFT", int'(REG_LM_ESHIFT));
      header_value("BRG_REG_TAG_INTERVAL", int'(REG_TAG_INTERVAL));
      header_value("BRG_REG_SNAP_INTERVAL", int'(REG_SNAP_INTERVAL));
      header_value("BRG_REG_VERSION", int'(REG_VERSION));
      header_value("BRG_REG_ICS_E_LOW", int'(REG_ICS_E_LOW));
      header_value("BRG_REG_ICS_WINDOW", int'(REG_ICS_WINDOW));
      header_value("BRG_REG_ICS_ADJ", int'(REG_ICS_ADJ));
      header_value("BRG_VERSION_MINOR_LSB", VERSION_MINOR_LSB);
      header_value("BRG_VERSION_MAJOR_LSB", VERSION_MAJOR_LSB);
      header_value("BRG_REG_TRIG_THRESH", int'(REG_TRIG_THRESH));
      header_value("BRG_REG_REARM_THRESH", int'(REG_REARM_THRESH));
      header_value("BRG_REG_IMPORT_CFG", int'(REG_IMPORT_CFG));
      header_value("BRG_REG_TBL_SEL", int'(REG_TBL_SEL));
      header_value("BRG_REG_TBL_ADDR", int'(REG_TBL_ADDR));
      header_value("BRG_REG_TBL_DATA", int'(REG_TBL_DATA));
      header_value("BRG_REG_LT_LOG2", int'(REG_LT_LOG2));
      header_value("BRG_REG_LM_TOF_SHIFT", int'(REG_LM_TOF_SHIFT));
      header_value("BRG_REG_LM_TOF_SHORT", int'(REG_LM_TOF_SHORT));
      header_value("BRG_REG_LM_E_DROP", int'(REG_LM_E_DROP));
      header_value("BRG_REG_LM_E_SHORT", int'(REG_LM_E_SHORT));
      header_value("BRG_REG_LM_E_BASE", int'(REG_LM_E_BASE));
      header_value("BRG_REG_LM_FLUSH", int'(REG_LM_FLUSH));
      header_value("BRG_REG_WALK_CTRL", int'(REG_WALK_CTRL));
      header_value("BRG_REG_SPEC_SEL", int'(REG_SPEC_SEL));
      header_value("BRG_REG_COUNTER", int'(REG_COUNTER));
      header_value("BRG_NUM_BLOCKS", int'(NUM_BLOCKS));
      header_value("BRG_NUM_IMPORTS", int'(NUM_IMPORTS));
      header_value("BRG_NUM_SPEC_SEL", int'(SPEC_SELECTS));
      header_value("BRG_NUM_COUNTERS", int'(NUM_CNT));
      header_value("BRG_NUM_UNITS", int'(NUM_UNITS));
      header_value("BRG_NUM_ICS_ADJ", $bits(probe.ics_adj) / 32);
      header_value("BRG_CTRL_RUN", int'(CTRL_RUN));
      header_value("BRG_CTRL_REJECT_BOTH", int'(CTRL_REJECT_BOTH));
      header_value("BRG_CTRL_FLOOD_WINDOW_ONLY", int'(CTRL_FLOOD_WINDOW_ONLY));
      header_value("BRG_CTRL_CD_MODE", int'(CTRL_CD_MODE));
      header_value("BRG_CTRL_DELAYED_EN", int'(CTRL_DELAYED_EN));
      header_value("BRG_CTRL_TAG_EN", int'(CTRL_TAG_EN));
      header_value("BRG_CTRL_SNAP_PERIODIC", int'(CTRL_SNAP_PERIODIC));
      header_value("BRG_CTRL_GATE_RISE", int'(CTRL_GATE_RISE));
      header_value("BRG_CTRL_GATE_FALL", int'(CTRL_GATE_FALL));
      header_value("BRG_CTRL_LM_DOI", int'(CTRL_LM_DOI));
      header_value("BRG_CTRL_ICS_EN", int'(CTRL_ICS_EN));
      header_value("BRG_CTRL_LT_EN", int'(CTRL_LT_EN));
      header_value("BRG_CTRL_LM_COMPRESS", int'(CTRL_LM_COMPRESS));
      header_value("BRG_CTRL_RS_EN", int'(CTRL_RS_EN));
      header_value("BRG_CTRL_MASK", int'(field_mask(CTRL_RS_EN + 1, 0)));
      header_value("BRG_STATUS_IDLE", int'(STATUS_IDLE));
      header_value("BRG_STATUS_CD_DONE", int'(STATUS_CD_DONE));
      header_value("BRG_STATUS_SNAP_BUSY", int'(STATUS_SNAP_BUSY));
      header_value("BRG_STATUS_IMPORT_STALE", int'(STATUS_IMPORT_STALE));
      header_value("BRG_STATUS_IMPORT_STALE_MASK", int'(field_mask(NUM_IMPORTS, STATUS_IMPORT_STALE
                   )));
      header_value("BRG_STATUS_UNIT_IDLE", int'(STATUS_UNIT_IDLE));
      header_value("BRG_STATUS_UNIT_IDLE_MASK", int'(field_mask(NUM_UNITS, STATUS_UNIT_IDLE)));
      header_value("BRG_CMD_TIME_LOAD", int'(CMD_TIME_LOAD));
      header_value("BRG_CMD_SNAPSHOT", int'(CMD_SNAPSHOT));
      header_value("BRG_CMD_FLOOD_CLEAR", int'(CMD_FLOOD_CLEAR));
      header_value("BRG_CMD_SPEC_CLEAR", int'(CMD_SPEC_CLEAR));
      header_value("BRG_CMD_CD_BUILD", int'(CMD_CD_BUILD));
      header_value("BRG_CMD_CD_CLEAR", int'(CMD_CD_CLEAR));
      header_value("BRG_CMD_CNT_CLEAR", int'(CMD_CNT_CLEAR));
      header_value("BRG_IRQ_TIME_IGNORED", int'(IRQ_TIME_IGNORED));
      header_value("BRG_IRQ_CMD_IGNORED", int'(IRQ_CMD_IGNORED));
      header_value("BRG_IRQ_CD_DONE", int'(IRQ_CD_DONE));
      header_value("BRG_IRQ_IMPORT_STALE", int'(IRQ_IMPORT_STALE));
      header_value("BRG_IRQ_LM_DROP", int'(IRQ_LM_DROP));
      header_value("BRG_IRQ_QUEUE_OVF", int'(IRQ_QUEUE_OVF));
      header_value("BRG_IRQ_SORT_LATE", int'(IRQ_SORT_LATE));
      header_value("BRG_IRQ_IMPORT_ORDER", int'(IRQ_IMPORT_ORDER));
      header_value("BRG_IRQ_STROBE_ERR", int'(IRQ_STROBE_ERR));
      header_value("BRG_IRQ_MASK_ALL", int'(field_mask(NUM_IRQ, 0)));
      header_value("BRG_CG_ENABLE", int'(CG_ENABLE));
      header_value("BRG_CG_FORCE_LSB", int'(CG_FORCE_LSB));
      header_value("BRG_CG_FORCE_MASK", int'(field_mask(NUM_UNITS, CG_FORCE_LSB)));
      header_value("BRG_UNIT_INGEST", int'(U_INGEST));
      header_value("BRG_UNIT_PULSE", int'(U_PULSE));
      header_value("BRG_UNIT_ANGER", int'(U_ANGER));
      header_value("BRG_UNIT_ENERGY", int'(U_ENERGY));
      header_value("BRG_UNIT_TDC", int'(U_TDC));
      header_value("BRG_UNIT_MATCH", int'(U_MATCH));
      header_value("BRG_UNIT_SORT", int'(U_SORT));
      header_value("BRG_UNIT_XCHG", int'(U_XCHG));
      header_value("BRG_UNIT_COINC", int'(U_COINC));
      header_value("BRG_UNIT_LM", int'(U_LM));
      header_value("BRG_UNIT_CSR", int'(U_CSR));
      header_value("BRG_UNIT_LIVE", int'(U_LIVE));
      header_value("BRG_IMPORT_EN", int'(IMPORT_EN));
      header_value("BRG_IMPORT_OWNED", int'(IMPORT_OWNED));
      header_value("BRG_IMPORT_SECTOR_LSB", int'(IMPORT_SECTOR_LSB));
      header_value("BRG_IMPORT_SECTOR_MASK", int'(field_mask(SECTOR_W, IMPORT_SECTOR_LSB)));
      header_value("BRG_SPEC_SEL_CRYSTAL_LSB", int'(0));
      header_value("BRG_SPEC_SEL_CRYSTAL_MASK", int'(field_mask(LOCAL_XTAL_W, 0)));
      header_value("BRG_SPEC_SEL_LAYER", int'(SPEC_SEL_LAYER));
      header_value("BRG_SPEC_SEL_EN", int'(SPEC_SEL_EN));
      header_value("BRG_SECTOR_ID_MASK", int'(field_mask($bits(probe.sector_id), 0)));
      header_value("BRG_TIME_PRESET_H_MASK", int'(field_mask(COARSE_W - 32, 0)));
      header_value("BRG_BASELINE_HOLD_MASK", int'(field_mask($bits(probe.baseline_hold), 0)));
      header_value("BRG_PILEUP_STEP_MASK", int'(field_mask($bits(probe.pileup_step), 0)));
      header_value("BRG_PILEUP_LEN_MASK", int'(field_mask($bits(probe.pileup_len), 0)));
      header_value("BRG_FREEZE_MAX_MASK", int'(field_mask($bits(probe.freeze_max), 0)));
      header_value("BRG_E_LOW_MASK", int'(field_mask($bits(probe.e_low), 0)));
      header_value("BRG_E_HIGH_MASK", int'(field_mask($bits(probe.e_high), 0)));
      header_value("BRG_FLOOD_BLOCK_MASK", int'(field_mask($bits(probe.flood_block), 0)));
      header_value("BRG_SPEC_SHIFT_MASK", int'(field_mask($bits(probe.spec_shift), 0)));
      header_value("BRG_CD_BLOCK_MASK", int'(field_mask($bits(probe.cd_block), 0)));
      header_value("BRG_CD_LOG2_MASK", int'(field_mask($bits(probe.cd_log2), 0)));
      header_value("BRG_MATCH_OFFSET_MASK", int'(field_mask($bits(probe.match_offset), 0)));
      header_value("BRG_MATCH_TOL_MASK", int'(field_mask($bits(probe.match_tol), 0)));
      header_value("BRG_HIT_TIMEOUT_MASK", int'(field_mask($bits(probe.hit_timeout), 0)));
      header_value("BRG_SORT_LATENCY_MASK", int'(field_mask($bits(probe.sort_latency), 0)));
      header_value("BRG_WM_INTERVAL_MASK", int'(field_mask($bits(probe.wm_interval), 0)));
      header_value("BRG_STALE_LIMIT_MASK", int'(field_mask($bits(probe.stale_limit), 0)));
      header_value("BRG_WINDOW_MASK", int'(field_mask($bits(probe.window), 0)));
      header_value("BRG_FAN_MASK", int'(field_mask($bits(probe.fan), 0)));
      header_value("BRG_DELAY_OFFSET_MASK", int'(field_mask($bits(probe.delay_offset), 0)));
      header_value("BRG_LM_ESHIFT_MASK", int'(field_mask($bits(probe.lm_eshift), 0)));
      header_value("BRG_ICS_E_LOW_MASK", int'(field_mask($bits(probe.ics_e_low), 0)));
      header_value("BRG_ICS_WINDOW_MASK", int'(field_mask($bits(probe.ics_window), 0)));
      header_value("BRG_THRESH_MASK", int'(field_mask($bits(probe.trig_thresh[0]), 0)));
      header_value("BRG_TBL_SEL_MASK", int'(field_mask(TBL_SEL_W, 0)));
      header_value("BRG_TBL_ADDR_MASK", int'(field_mask(TBL_ADDR_W, 0)));
      header_value("BRG_LT_LOG2_MASK", int'(field_mask($bits(probe.lt_log2), 0)));
      header_value("BRG_LT_LOG2_MIN", LT_LOG2_MIN);
      header_value("BRG_LT_LOG2_MAX", LT_LOG2_MAX);
      header_value("BRG_LM_TOF_SHIFT_MASK", int'(field_mask($bits(probe.lm_tof_shift), 0)));
      header_value("BRG_LM_TOF_SHORT_MASK", int'(field_mask($bits(probe.lm_tof_short), 0)));
      header_value("BRG_LM_E_DROP_MASK", int'(field_mask($bits(probe.lm_e_drop), 0)));
      header_value("BRG_LM_E_SHORT_MASK", int'(field_mask($bits(probe.lm_e_short), 0)));
      header_value("BRG_LM_E_BASE_MASK", int'(field_mask($bits(probe.lm_e_base), 0)));
      header_value("BRG_LM_FLUSH_MASK", int'(field_mask($bits(probe.lm_flush), 0)));
      header_value("BRG_LM_TOF_SHORT_MIN", PACK_TOF_SHORT_MIN);
      header_value("BRG_LM_E_SHORT_MIN", PACK_E_SHORT_MIN);
      header_value("BRG_LM_FLUSH_MIN", 1);
      header_value("BRG_WALK_CTRL_EN", WALK_CTRL_EN);
      header_value("BRG_WALK_CTRL_MASK", int'(field_mask($bits(probe.walk_enable), WALK_CTRL_EN)));
      header_value("BRG_RST_CG_CTRL", int'(RST_CG_CTRL));
      header_value("BRG_RST_BASELINE_HOLD", int'(RST_BASELINE_HOLD));
      header_value("BRG_RST_PILEUP_STEP", int'(RST_PILEUP_STEP));
      header_value("BRG_RST_PILEUP_LEN", int'(RST_PILEUP_LEN));
      header_value("BRG_RST_FREEZE_MAX", int'(RST_FREEZE_MAX));
      header_value("BRG_RST_E_HIGH", int'(RST_E_HIGH));
      header_value("BRG_RST_CD_LOG2", int'(RST_CD_LOG2));
      header_value("BRG_RST_MATCH_TOL", int'(RST_MATCH_TOL));
      header_value("BRG_RST_HIT_TIMEOUT", int'(RST_HIT_TIMEOUT));
      header_value("BRG_RST_SORT_LATENCY", int'(RST_SORT_LATENCY));
      header_value("BRG_RST_WM_INTERVAL", int'(RST_WM_INTERVAL));
      header_value("BRG_RST_STALE_LIMIT", int'(RST_STALE_LIMIT));
      header_value("BRG_RST_WINDOW", int'(RST_WINDOW));
      header_value("BRG_RST_FAN", int'(RST_FAN));
      header_value("BRG_RST_DELAY_OFFSET", int'(RST_DELAY_OFFSET));
      header_value("BRG_RST_LM_ESHIFT", int'(RST_LM_ESHIFT));
      header_value("BRG_RST_ICS_WINDOW", int'(RST_ICS_WINDOW));
      header_value("BRG_RST_TRIG_THRESH", int'(RST_TRIG_THRESH));
      header_value("BRG_RST_REARM_THRESH", int'(RST_REARM_THRESH));
      header_value("BRG_RST_LT_LOG2", int'(RST_LT_LOG2));
      header_value("BRG_RST_LM_TOF_SHORT", int'(RST_LM_TOF_SHORT));
      header_value("BRG_RST_LM_E_SHORT", int'(RST_LM_E_SHORT));
      header_value("BRG_RST_LM_FLUSH", int'(RST_LM_FLUSH));
      header_value("BRG_RST_STATUS_CLEARING", int'(field_mask(NUM_UNITS - 1, STATUS_UNIT_IDLE)));
      header_value("BRG_RST_STATUS", int'(field_mask(NUM_UNITS, STATUS_UNIT_IDLE) | (32'd1 << STATUS_IDLE)));
      header_value("BRG_TBL_COEF", int'(TBL_COEF));
      header_value("BRG_TBL_DESC", int'(TBL_DESC));
      header_value("BRG_TBL_POSMAP", int'(TBL_POSMAP));
      header_value("BRG_TBL_GAIN", int'(TBL_GAIN));
      header_value("BRG_TBL_SKEW", int'(TBL_SKEW));
      header_value("BRG_TBL_FINE", int'(TBL_FINE));
      header_value("BRG_TBL_FLOOD", int'(TBL_FLOOD));
      header_value("BRG_TBL_SPECTRA", int'(TBL_SPECTRA));
      header_value("BRG_TBL_CDHIST", int'(TBL_CDHIST));
      header_value("BRG_TBL_BASELINE", int'(TBL_BASELINE));
      header_value("BRG_TBL_WALK", int'(TBL_WALK));
      header_value("BRG_TBL_COEF_SIZE", int'(TBL_COEF_SIZE));
      header_value("BRG_TBL_DESC_SIZE", int'(TBL_DESC_SIZE));
      header_value("BRG_TBL_POSMAP_SIZE", int'(TBL_POSMAP_SIZE));
      header_value("BRG_TBL_GAIN_SIZE", int'(TBL_GAIN_SIZE));
      header_value("BRG_TBL_SKEW_SIZE", int'(TBL_SKEW_SIZE));
      header_value("BRG_TBL_FINE_SIZE", int'(TBL_FINE_SIZE));
      header_value("BRG_TBL_FLOOD_SIZE", int'(TBL_FLOOD_SIZE));
      header_value("BRG_TBL_SPECTRA_SIZE", int'(TBL_SPECTRA_SIZE));
      header_value("BRG_TBL_CDHIST_SIZE", int'(TBL_CDHIST_SIZE));
      header_value("BRG_TBL_BASELINE_SIZE", int'(TBL_BASELINE_SIZE));
      header_value("BRG_TBL_WALK_SIZE", int'(TBL_WALK_SIZE));
      header_value("BRG_WALK_SEGMENTS", WALK_SEGS);
      header_value("BRG_WALK_W_LSB", WALK_W_LSB);
      header_value("BRG_WALK_W_MASK", int'(field_mask(WALK_VALUE_W, WALK_W_LSB)));
      header_value("BRG_WALK_D_LSB", WALK_D_LSB);
      header_value("BRG_WALK_D_MASK", int'(field_mask(WALK_VALUE_W, WALK_D_LSB)));
      header_value("BRG_WALK_BASE_LSB", WALK_BASE_LSB);
      header_value("BRG_WALK_BASE_MASK", int'(field_mask(WALK_BASE_W, WALK_BASE_LSB)));
      header_value("BRG_WALK_SHIFT_LSB", WALK_SHIFT_LSB);
      header_value("BRG_WALK_SHIFT_MASK", int'(field_mask(WALK_SHIFT_W, WALK_SHIFT_LSB)));
      header_value("BRG_FINE_WIDTH", FINE_W);
      header_value("BRG_FINE_MASK", int'(field_mask(FINE_W, 0)));
      header_value("BRG_POSMAP_CRYSTAL_MASK", int'(field_mask(XTAL_W, 0)));
      header_value("BRG_POSMAP_LAYER", int'(MAP_ENTRY_W - LAYER_W));
      header_value("BRG_DESC_TYPE_LSB", int'(DESC_TYPE_LSB));
      header_value("BRG_DESC_LEN_LSB", int'(DESC_LEN_LSB));
      header_value("BRG_DESC_OFFSET_LSB", int'(DESC_OFFSET_LSB));
      header_value("BRG_DESC_NOUT_LSB", int'(DESC_NOUT_LSB));
      header_value("BRG_DESC_SHIFT_LSB", int'(DESC_SHIFT_LSB));
      header_value("BRG_KERNEL_GENERAL", int'(KERNEL_GENERAL));
      header_value("BRG_KERNEL_SYMMETRIC", int'(KERNEL_SYMMETRIC));
      header_value("BRG_KERNEL_ANTISYMMETRIC", int'(KERNEL_ANTISYMMETRIC));
      header_value("BRG_NOUT_1", int'(NOUT_1));
      header_value("BRG_NOUT_2", int'(NOUT_2));
      header_value("BRG_NOUT_4", int'(NOUT_4));
      header_value("BRG_CNT_TRIGGERS", int'(CNT_TRIGGERS));
      header_value("BRG_CNT_TAIL_TRIGGERS", int'(CNT_TAIL_TRIGGERS));
      header_value("BRG_CNT_STROBE_ERR", int'(CNT_STROBE_ERR));
      header_value("BRG_CNT_QUEUE_OVF", int'(CNT_QUEUE_OVF));
      header_value("BRG_CNT_STALE", int'(CNT_STALE));
      header_value("BRG_CNT_PILEUP", int'(CNT_PILEUP));
      header_value("BRG_CNT_PE_EVENTS", int'(CNT_PE_EVENTS));
      header_value("BRG_CNT_PE_BUSY", int'(CNT_PE_BUSY));
      header_value("BRG_CNT_SUM_ZERO", int'(CNT_SUM_ZERO));
      header_value("BRG_CNT_ENERGY_REJECT", int'(CNT_ENERGY_REJECT));
      header_value("BRG_CNT_HIST_DROP", int'(CNT_HIST_DROP));
      header_value("BRG_CNT_TDC_HITS", int'(CNT_TDC_HITS));
      header_value("BRG_CNT_TDC_DISCARD", int'(CNT_TDC_DISCARD));
      header_value("BRG_CNT_TDC_ORPHAN", int'(CNT_TDC_ORPHAN));
      header_value("BRG_CNT_ADC_ORPHAN", int'(CNT_ADC_ORPHAN));
      header_value("BRG_CNT_SINGLES", int'(CNT_SINGLES));
      header_value("BRG_CNT_SORT_LATE", int'(CNT_SORT_LATE));
      header_value("BRG_CNT_SORT_EARLY", int'(CNT_SORT_EARLY));
      header_value("BRG_CNT_EXPORT_SINGLES", int'(CNT_EXPORT_SINGLES));
      header_value("BRG_CNT_EXPORT_DROP", int'(CNT_EXPORT_DROP));
      header_value("BRG_CNT_LOCAL_OVF", int'(CNT_LOCAL_OVF));
      header_value("BRG_CNT_IMPORT_SINGLES", int'(CNT_IMPORT_SINGLES));
      header_value("BRG_CNT_IMPORT_DISCARD", int'(CNT_IMPORT_DISCARD));
      header_value("BRG_CNT_IMPORT_ORDER", int'(CNT_IMPORT_ORDER));
      header_value("BRG_CNT_IMPORT_STALE", int'(CNT_IMPORT_STALE));
      header_value("BRG_CNT_P_PAIRS", int'(CNT_P_PAIRS));
      header_value("BRG_CNT_P_ELSEWHERE", int'(CNT_P_ELSEWHERE));
      header_value("BRG_CNT_P_MULT_LOCAL", int'(CNT_P_MULT_LOCAL));
      header_value("BRG_CNT_P_MULT_IMPORT", int'(CNT_P_MULT_IMPORT));
      header_value("BRG_CNT_P_UNPAIRED_LOCAL", int'(CNT_P_UNPAIRED_LOCAL));
      header_value("BRG_CNT_P_UNPAIRED_IMPORT", int'(CNT_P_UNPAIRED_IMPORT));
      header_value("BRG_CNT_P_OVF_LOCAL", int'(CNT_P_OVF_LOCAL));
      header_value("BRG_CNT_P_OVF_IMPORT", int'(CNT_P_OVF_IMPORT));
      header_value("BRG_CNT_D_PAIRS", int'(CNT_D_PAIRS));
      header_value("BRG_CNT_D_ELSEWHERE", int'(CNT_D_ELSEWHERE));
      header_value("BRG_CNT_D_MULT_LOCAL", int'(CNT_D_MULT_LOCAL));
      header_value("BRG_CNT_D_MULT_IMPORT", int'(CNT_D_MULT_IMPORT));
      header_value("BRG_CNT_D_UNPAIRED_LOCAL", int'(CNT_D_UNPAIRED_LOCAL));
      header_value("BRG_CNT_D_UNPAIRED_IMPORT", int'(CNT_D_UNPAIRED_IMPORT));
      header_value("BRG_CNT_D_OVF_LOCAL", int'(CNT_D_OVF_LOCAL));
      header_value("BRG_CNT_D_OVF_IMPORT", int'(CNT_D_OVF_IMPORT));
      header_value("BRG_CNT_DELAY_DROP", int'(CNT_DELAY_DROP));
      header_value("BRG_CNT_LM_WORDS", int'(CNT_LM_WORDS));
      header_value("BRG_CNT_LM_DROP_PROMPT", int'(CNT_LM_DROP_PROMPT));
      header_value("BRG_CNT_LM_DROP_DELAYED", int'(CNT_LM_DROP_DELAYED));
      header_value("BRG_CNT_LM_DROP_TAG", int'(CNT_LM_DROP_TAG));
      header_value("BRG_CNT_LM_DROP_SNAPSHOT", int'(CNT_LM_DROP_SNAPSHOT));
      header_value("BRG_CNT_TIME_TAGS", int'(CNT_TIME_TAGS));
      header_value("BRG_CNT_GATE_TAGS", int'(CNT_GATE_TAGS));
      header_value("BRG_CNT_SNAPSHOTS", int'(CNT_SNAPSHOTS));
      header_value("BRG_CNT_DELAY_FLUSH", int'(CNT_DELAY_FLUSH));
      header_value("BRG_CNT_ICS_RECOVERED", int'(CNT_ICS_RECOVERED));
      header_value("BRG_CNT_ICS_UNPAIRED", int'(CNT_ICS_UNPAIRED));
      header_value("BRG_CNT_LT_FRAMES", int'(CNT_LT_FRAMES));
      header_value("BRG_CNT_LT_SATURATED", int'(CNT_LT_SATURATED));
      header_value("BRG_CNT_LT_DROP", int'(CNT_LT_DROP));
      header_value("BRG_CNT_LM_DROP_LIVE", int'(CNT_LM_DROP_LIVE));
      header_value("BRG_CNT_LM_COUNT_RECORDS", int'(CNT_LM_COUNT_RECORDS));
      header_value("BRG_CNT_LM_PACKED_WORDS", int'(CNT_LM_PACKED_WORDS));
      header_value("BRG_LINK_TYPE_LSB", int'(LINK_TYPE_LSB));
      header_value("BRG_LINK_TYPE_SINGLE", int'(LINK_SINGLE));
      header_value("BRG_LINK_TYPE_WATERMARK", int'(LINK_WATERMARK));
      header_value("BRG_LINK_SECTOR_LSB", int'(LINK_SECTOR_LSB));
      header_value("BRG_LINK_SECTOR_WIDTH", int'(SECTOR_W));
      header_value("BRG_LINK_LAYER_BIT", int'(LINK_LAYER_BIT));
      header_value("BRG_LINK_ENERGY_LSB", int'(LINK_ENERGY_LSB));
      header_value("BRG_LINK_ENERGY_WIDTH", int'(ENERGY_W));
      header_value("BRG_LINK_CRYSTAL_LSB", int'(LINK_CRYSTAL_LSB));
      header_value("BRG_LINK_CRYSTAL_WIDTH", int'(CRYSTAL_W));
      header_value("BRG_LINK_TIME_LSB", int'(LINK_TIME_LSB));
      header_value("BRG_LINK_TIME_WIDTH", int'(TIME_W));
      header_value("BRG_COARSE_WIDTH", int'(COARSE_W));
      header_value("BRG_FRAC_WIDTH", int'(FRAC_W));
      header_value("BRG_LM_KIND_LSB", int'(LM_W - 2));
      header_value("BRG_LM_KIND_PROMPT", int'(LM_PROMPT));
      header_value("BRG_LM_KIND_DELAYED", int'(LM_DELAYED));
      header_value("BRG_LM_KIND_TAG", int'(LM_TAG));
      header_value("BRG_LM_KIND_SNAPSHOT", int'(LM_SNAPSHOT));
      header_value("BRG_LM_CRYSTAL_A_LSB", int'(LM_W - 2 - CRYSTAL_W));
      header_value("BRG_LM_CRYSTAL_B_LSB", int'(LM_W - 2 - 2 * CRYSTAL_W));
      header_value("BRG_LM_CRYSTAL_WIDTH", int'(CRYSTAL_W));
      header_value("BRG_LM_TOF_LSB", int'(2 * LM_ENERGY_W));
      header_value("BRG_LM_TOF_WIDTH", int'(TOF_W));
      header_value("BRG_LM_ENERGY_A_LSB", int'(LM_ENERGY_W));
      header_value("BRG_LM_ENERGY_B_LSB", int'(0));
      header_value("BRG_LM_ENERGY_WIDTH", int'(LM_ENERGY_W));
      header_value("BRG_LM_LAYER_A_BIT", int'(LM_LAYER_A_BIT));
      header_value("BRG_LM_DOI_ENERGY_A_LSB", int'(LM_LAYER_A_BIT - LM_DOI_ENERGY_W));
      header_value("BRG_LM_LAYER_B_BIT", int'(LM_LAYER_B_BIT));
      header_value("BRG_LM_DOI_ENERGY_B_LSB", int'(LM_LAYER_B_BIT - LM_DOI_ENERGY_W));
      header_value("BRG_LM_DOI_ENERGY_WIDTH", int'(LM_DOI_ENERGY_W));
      header_value("BRG_LM_TAG_SUBTYPE_LSB", int'(LM_W - 2 - 4));
      header_value("BRG_LM_TAG_TIME", int'(TAG_TIME));
      header_value("BRG_LM_TAG_GATE", int'(TAG_GATE));
      header_value("BRG_LM_TAG_DROP", int'(TAG_DROP));
      header_value("BRG_LM_TAG_FRAME", int'(TAG_FRAME));
      header_value("BRG_LM_TAG_DEAD", int'(TAG_DEAD));
      header_value("BRG_LM_TAG_PAIR", int'(TAG_PAIR));
      header_value("BRG_LM_TAG_SETTINGS", int'(TAG_FORMAT));
      header_value("BRG_LM_TAG_EDGE", int'(LM_W - 2 - 4 - 1));
      header_value("BRG_LM_TAG_FORMAT", int'(TAG_FORMAT_BIT));
      header_value("BRG_LM_TAG_PACKED", int'(TAG_PACKED_BIT));
      header_value("BRG_LM_TAG_TIME_WIDTH", int'(COARSE_W));
      header_value("BRG_LM_TAG_DROP_WIDTH", int'(CNT_W));
      header_value("BRG_LM_FMT_WALK", FMT_WALK_BIT);
      header_value("BRG_LM_FMT_SECTOR_LSB", FMT_SECTOR_LSB);
      header_value("BRG_LM_FMT_ESHIFT_LSB", FMT_ESHIFT_LSB);
      header_value("BRG_LM_FMT_TOF_SHIFT_LSB", FMT_TOF_SHIFT_LSB);
      header_value("BRG_LM_FMT_TOF_SHORT_LSB", FMT_TOF_SHORT_LSB);
      header_value("BRG_LM_FMT_E_DROP", FMT_E_DROP_BIT);
      header_value("BRG_LM_FMT_E_SHORT_LSB", FMT_E_SHORT_LSB);
      header_value("BRG_LM_FMT_E_BASE_LSB", FMT_E_BASE_LSB);
      header_value("BRG_LM_FMT_FLUSH_LSB", FMT_FLUSH_LSB);
      header_value("BRG_LM_PACK_START", PACK_START_BIT);
      header_value("BRG_LM_PACK_PAYLOAD_WIDTH", PACK_PAYLOAD_W);
      header_value("BRG_LM_PACK_RECORD_MAX", PACK_RECORD_MAX);
      header_value("BRG_LM_LT_FRAME_LSB", LT_FRAME_LSB);
      header_value("BRG_LM_LT_FRAME_WIDTH", LT_FRAME_W);
      header_value("BRG_LM_LT_TRAILER", LT_TRAILER_BIT);
      header_value("BRG_LM_LT_OPEN", LT_OPEN_BIT);
      header_value("BRG_LM_LT_STOP", LT_STOP_BIT);
      header_value("BRG_LM_LT_LOG2_LSB", LT_LOG2_LSB);
      header_value("BRG_LM_LT_LOG2_WIDTH", LT_LOG2_W);
      header_value("BRG_LM_LT_START_LSB", 0);
      header_value("BRG_LM_LT_START_WIDTH", COARSE_W);
      header_value("BRG_LM_LT_SATURATED", LT_SATURATED_BIT);
      header_value("BRG_LM_LT_LOST_LSB", LT_LOST_LSB);
      header_value("BRG_LM_LT_WRITTEN_LSB", LT_WRITTEN_LSB);
      header_value("BRG_LM_LT_PAIRS_WIDTH", LT_PAIR_COUNT_W);
      header_value("BRG_LM_LT_SPAN_LSB", 0);
      header_value("BRG_LM_LT_SPAN_WIDTH", LT_SPAN_W);
      header_value("BRG_LM_LT_BLOCK_LSB", LT_BLOCK_LSB);
      header_value("BRG_LM_LT_BLOCK_WIDTH", BLOCK_W);
      header_value("BRG_LM_LT_DEAD_LSB", 0);
      header_value("BRG_LM_LT_DEAD_WIDTH", LT_DEAD_W);
      header_value("BRG_LM_LT_PAIR_LSB", LT_PAIR_LSB);
      header_value("BRG_LM_LT_PAIR_WIDTH", LT_PAIR_W);
      header_value("BRG_LM_LT_ODD_LSB", LT_ODD_LSB);
      header_value("BRG_LM_LT_EVEN_LSB", 0);
      header_value("BRG_LM_LT_COUNT_WIDTH", LT_COUNT_W);
      header_value("BRG_LM_LT_WINDOW_LSB", LT_WINDOW_LSB);
      header_value("BRG_LM_LT_WINDOW_WIDTH", LT_WINDOW_W);
      header_value("BRG_LM_TAG_RANDOMS", int'(TAG_RANDOMS));
      header_value("BRG_LM_RS_END", RS_END_BIT);
      header_value("BRG_LM_RS_SATURATED", RS_SATURATED_BIT);
      header_value("BRG_LM_RS_BLOCK_LSB", RS_BLOCK_LSB);
      header_value("BRG_LM_RS_IMPORT_LSB", RS_IMPORT_LSB);
      header_value("BRG_LM_RS_REMOTE_LSB", RS_REMOTE_LSB);
      header_value("BRG_LM_RS_EXPONENT_LSB", RS_EXP_LSB);
      header_value("BRG_LM_RS_EXPONENT_WIDTH", RS_EXP_W);
      header_value("BRG_LM_RS_MANTISSA_LSB", 0);
      header_value("BRG_LM_RS_MANTISSA_WIDTH", RS_MANT_W);
      header_value("BRG_LM_RS_LOST_LSB", RS_LOST_LSB);
      header_value("BRG_LM_RS_WRITTEN_LSB", RS_WRITTEN_LSB);
      header_value("BRG_LM_RS_WORDS_WIDTH", RS_WORD_COUNT_W);
      header_value("BRG_LM_SNAP_INDEX_LSB", int'(LM_W - 2 - CNT_IDX_W));
      header_value("BRG_LM_SNAP_SEQUENCE_LSB", int'(LM_W - 2 - CNT_IDX_W - 8));
      header_value("BRG_LM_SNAP_VALUE_WIDTH", int'(CNT_W));
      header_value("BRG_REG_TRIG_THRESH_N(7)", int'(entry(REG_TRIG_THRESH, 7)));
      header_value("BRG_REG_REARM_THRESH_N(7)", int'(entry(REG_REARM_THRESH, 7)));
      header_value("BRG_REG_IMPORT_CFG_N(7)", int'(entry(REG_IMPORT_CFG, 7)));
      header_value("BRG_REG_SPEC_SEL_N(31)", int'(entry(REG_SPEC_SEL, 31)));
      header_value("BRG_REG_COUNTER_N(63)", int'(entry(REG_COUNTER, 63)));
      header_value("BRG_REG_ICS_ADJ_N(1)", int'(entry(REG_ICS_ADJ, 1)));
      header_value("BRG_ICS_ADJ_REG(7)", int'(entry(REG_ICS_ADJ, 1)));
      header_value("BRG_ICS_ADJ_ROW_LSB(7)", 24);
      header_value("BRG_ICS_ADJ_ROW_MASK(6)", int'(field_mask(NUM_BLOCKS, 16)));
      header_value("BRG_ICS_ADJ_BIT(5, 2)", ics_adj_bit(5, 2));
      header_value("BRG_BLOCK_KERNEL_MASK(7)", int'(field_mask(SLOT_W, 7 * SLOT_W)));
      header_value("BRG_TBL_COEF_ADDR(15, 31)", int'(TBL_COEF_SIZE - 1));
      header_value("BRG_TBL_DESC_ADDR(15, 1)", int'(TBL_DESC_SIZE - 1));
      header_value("BRG_TBL_POSMAP_ADDR(7, 63, 63)", int'(TBL_POSMAP_SIZE - 1));
      header_value("BRG_TBL_GAIN_ADDR(1, 7, 255)", int'(TBL_GAIN_SIZE - 1));
      header_value("BRG_TBL_SKEW_ADDR(1, 7, 255)", int'(TBL_SKEW_SIZE - 1));
      header_value("BRG_TBL_FINE_ADDR(7, 127)", int'(TBL_FINE_SIZE - 1));
      header_value("BRG_TBL_FLOOD_ADDR(63, 63)", int'(TBL_FLOOD_SIZE - 1));
      header_value("BRG_TBL_SPECTRA_ADDR(31, 127)", int'(TBL_SPECTRA_SIZE - 1));
      header_value("BRG_TBL_BASELINE_ADDR(7, 3)", int'(TBL_BASELINE_SIZE - 1));
      header_value("BRG_TBL_WALK_SEG_ADDR(7, 15)", int'(TBL_WALK_DESC_BASE - 1));
      header_value("BRG_TBL_WALK_DESC_ADDR(7)", int'(TBL_WALK_SIZE - 1));
      env.check(header_checks == brg_regs_count(), $sformatf(
                "%0d header values compared of %0d", header_checks, brg_regs_count()));
      header_against_model();
    endtask

    // addresses, field masks and the ID of the header against the block model
    task header_against_model();
      m_reg_t r;
      longint value;
      int     compared;
      string  symbol;
      compared = 0;
      foreach (env.model.map[i]) begin
        r      = env.model.map[i];
        symbol = {"BRG_REG_", r.name};
        if (brg_regs_lookup(symbol, value) == 0) begin
          env.check(0, $sformatf("%s missing from the header check", symbol));
        end else begin
          env.check(value == longint'(r.addr), $sformatf(
                    "%s is 0x%0h in the header, 0x%0h in the model", symbol, value, r.addr));
          compared++;
        end
        symbol = {"BRG_", r.name, "_MASK"};
        if (r.access == ACCESS_RW && r.count == 1 && brg_regs_lookup(symbol, value) != 0) begin
          env.check(value == longint'(r.mask), $sformatf(
                    "%s is 0x%0h in the header, 0x%0h in the model", symbol, value, r.mask));
          compared++;
        end
      end
      void'(brg_regs_lookup("BRG_ID_VALUE", value));
      env.check(value == longint'(env.model.reset_value(env.model.address_of("ID"))),
                "BRG_ID_VALUE differs from the model");
      $display("header against the model: %0d values compared", compared + 1);
    endtask

    // -------------------------------------------------------------------------
    // STATUS.IDLE across snapshots
    // -------------------------------------------------------------------------
    typedef struct packed {
      bit command;
      bit start;
      bit held;
      bit busy;
    } snapshot_pins_t;

    snapshot_pins_t snapshot_pins[$];
    int             command_reads;
    int             due_reads;
    int             held_reads;

    // one entry per clock, taken mid-clock, so entry n is clock n
    task sample_snapshot_pins();
      snapshot_pins_t pins;
      forever begin
        @(negedge env.bus.clk);
        pins.command = env.bus.cmd.snapshot;
        pins.start   = env.bus.snap_start;
        pins.held    = env.bus.snap_held;
        pins.busy    = env.bus.snap_busy;
        snapshot_pins.push_back(pins);
      end
    endtask

    // Back-to-back STATUS reads. The latch clock shows as snap_start in the
    // clock after it, so a read is checked once its access clock is sampled.
    task idle_status_reads(input int count, input string what);
      logic [31:0] data;
      int          setup;
      bit          latch;
      bit          work;
      for (int n = 0; n < count; n++) begin
        setup = snapshot_pins.size();
        env.read(REG_STATUS, data);
        latch = snapshot_pins[setup+1].start;
        work  = snapshot_pins[setup].command || snapshot_pins[setup].held || latch
             || snapshot_pins[setup].start || snapshot_pins[setup].busy;
        if (snapshot_pins[setup].command) command_reads++;
        if (snapshot_pins[setup].held) held_reads++;
        if (latch && !snapshot_pins[setup].command && !snapshot_pins[setup].held) due_reads++;
        env.check(data[STATUS_IDLE] == !work, $sformatf(
                  "%s: STATUS 0x%0h read in clock %0d, snapshot work %0d", what, data, setup,
                  work));
      end
    endtask

    task test_idle_snapshot();
      logic [31:0] data;
      int          logged;

      fork
        sample_snapshot_pins();
      join_none
      @(posedge env.bus.clk);
      env.busy_clocks = 2 * NUM_CNT;
      command_reads   = 0;
      due_reads       = 0;
      held_reads      = 0;

      // command, reads from the first transfer after the write
      env.read(REG_STATUS, data);
      env.check(data[STATUS_IDLE], $sformatf("STATUS 0x%0h before the snapshot", data));
      env.write(REG_CMD, 32'h1 << CMD_SNAPSHOT);
      idle_status_reads(NUM_CNT + 16, "command");
      env.check(command_reads == 1, $sformatf(
                "%0d reads in the clock the command took effect", command_reads));

      // a second command while the words are written is held
      env.write(REG_CMD, 32'h1 << CMD_SNAPSHOT);
      idle_status_reads(8, "first of two commands");
      env.write(REG_CMD, 32'h1 << CMD_SNAPSHOT);
      idle_status_reads(2 * NUM_CNT + 16, "held command");
      env.check(env.starts >= 3, $sformatf("%0d snapshots after three commands", env.starts));
      env.check(held_reads > 0, "no read while a request was held");

      // periodic deadlines, an odd interval moves the due clock across both
      // clocks of a transfer
      env.write(REG_SNAP_INTERVAL, 32'd201);
      env.write(REG_CTRL, 32'h1 << CTRL_SNAP_PERIODIC);
      idle_status_reads(5 * 201 / 2, "periodic");
      env.write(REG_CTRL, 32'h0);
      idle_status_reads(NUM_CNT + 16, "periodic stopped");
      env.check(due_reads > 0, "no read in the clock a deadline fell due");

      // a table access in the first transfer after the command is refused
      env.write(REG_TBL_SEL, 32'(TBL_GAIN));
      env.write(REG_TBL_ADDR, 32'h0);
      logged = env.requests_logged();
      env.write(REG_CMD, 32'h1 << CMD_SNAPSHOT);
      env.expect_error(1'b0, REG_TBL_DATA);
      env.check(env.requests_logged() == logged, "table access launched after a snapshot command");
      idle_status_reads(NUM_CNT + 16, "after the refused table access");
      env.busy_clocks = 0;
    endtask
  endclass

endpackage
