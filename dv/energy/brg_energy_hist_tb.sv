// =============================================================================
// brg_energy_hist_tb.sv : packed histogram testbench
// =============================================================================

module brg_energy_hist_tb;
  import brg_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int DEPTH = 4096;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WORDS = DEPTH / 2;
  localparam int TABLE_LATENCY = 3;
  localparam int BIN_MAX = 65535;
  localparam int WATCHDOG = 2_000_000;

  typedef int int_list_t[$];

  logic clk = 1'b0;

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                  rst_n;
  logic                  update;
  logic [    ADDR_W-1:0] update_addr;
  logic                  drop;
  logic                  clear;
  logic                  table_req;
  logic                  table_we;
  logic [    ADDR_W-1:0] table_addr;
  logic [HIST_BIN_W-1:0] table_wdata;
  logic                  table_ack;
  logic [HIST_BIN_W-1:0] table_rdata;
  logic                  idle;

  brg_energy_hist #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .update     (update),
      .update_addr(update_addr),
      .drop       (drop),
      .clear      (clear),
      .table_req  (table_req),
      .table_we   (table_we),
      .table_addr (table_addr),
      .table_wdata(table_wdata),
      .table_ack  (table_ack),
      .table_rdata(table_rdata),
      .idle       (idle)
  );

  // ---------------------------------------------------------------------------
  // Reference counts
  // ---------------------------------------------------------------------------
  int expected [DEPTH];
  bit known    [DEPTH];
  int errors;
  int updates;
  int drops;
  int forwards;
  int clocks;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // An update counts unless the unit drops it in its own clock.
  always @(posedge clk) begin
    clocks++;
    if (rst_n && update) begin
      updates++;
      if (drop) begin
        drops++;
      end else if (expected[update_addr] < BIN_MAX) begin
        expected[update_addr]++;
      end
    end
    if (rst_n && u_dut.forward) begin
      forwards++;
    end
    if (clocks > WATCHDOG) begin
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Inputs change after the falling edge, and outputs are read there.
  task automatic step();
    @(negedge clk);
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    @(negedge clk);
    update      = 1'b0;
    update_addr = '0;
    clear       = 1'b0;
    table_req   = 1'b0;
    table_we    = 1'b0;
    table_addr  = '0;
    table_wdata = '0;
    repeat (4) step();
    rst_n = 1'b1;
    step();
  endtask

  task automatic wait_idle();
    while (!idle) step();
  endtask

  task automatic clear_pass();
    int length;
    wait_idle();
    clear = 1'b1;
    step();
    clear  = 1'b0;
    length = 0;
    while (!idle) begin
      step();
      length++;
    end
    if (length != WORDS) begin
      fail($sformatf("clear pass took %0d clocks, expected %0d", length, WORDS));
    end
    foreach (expected[bin]) begin
      expected[bin] = 0;
      known[bin]    = 1'b1;
    end
  endtask

  task automatic table_access(input bit write, input int bin, input int value, output int data);
    int wait_clocks;
    table_req   = 1'b1;
    table_we    = write;
    table_addr  = ADDR_W'(bin);
    table_wdata = HIST_BIN_W'(value);
    step();
    table_req   = 1'b0;
    wait_clocks = 1;
    while (!table_ack) begin
      step();
      wait_clocks++;
    end
    if (wait_clocks != TABLE_LATENCY) begin
      fail($sformatf("table answer after %0d clocks, expected %0d", wait_clocks, TABLE_LATENCY));
    end
    data = int'(table_rdata);
    step();
  endtask

  task automatic table_write(input int bin, input int value);
    int data;
    wait_idle();
    table_access(1, bin, value, data);
    expected[bin] = value;
    known[bin]    = 1'b1;
  endtask

  task automatic check_bin(input int bin);
    int data;
    wait_idle();
    table_access(0, bin, 0, data);
    if (known[bin] && data != expected[bin]) begin
      fail($sformatf("bin %0d reads %0d, expected %0d", bin, data, expected[bin]));
    end
  endtask

  task automatic check_all();
    for (int bin = 0; bin < DEPTH; bin++) begin
      check_bin(bin);
    end
  endtask

  // one update per entry, gaps in clocks between them
  task automatic send(input int_list_t targets, input int_list_t gaps);
    foreach (targets[i]) begin
      update      = 1'b1;
      update_addr = ADDR_W'(targets[i]);
      step();
      update = 1'b0;
      if (gaps[i] > 0) repeat (gaps[i]) step();
    end
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_burst();
    int_list_t targets;
    int_list_t gaps;
    repeat (40) begin
      targets.push_back(1234);
      gaps.push_back(0);
    end
    send(targets, gaps);
    check_bin(1234);
    check_bin(1235);
    if (drops != 0) fail($sformatf("%0d updates of one bin dropped", drops));
  endtask

  // both bins of one word in turn, then both of two neighbouring words
  task automatic test_halves();
    int_list_t targets;
    int_list_t gaps;
    repeat (30) begin
      targets.push_back(2 * 100);
      targets.push_back(2 * 100 + 1);
      gaps.push_back(0);
      gaps.push_back(0);
    end
    repeat (20) begin
      targets.push_back(2 * 501 + 1);
      targets.push_back(2 * 502);
      targets.push_back(2 * 501);
      gaps.push_back(0);
      gaps.push_back(1);
      gaps.push_back(0);
    end
    send(targets, gaps);
    for (int bin = 198; bin < 204; bin++) check_bin(bin);
    for (int bin = 1000; bin < 1008; bin++) check_bin(bin);
    if (forwards == 0) fail("no update was forwarded");
  endtask

  task automatic test_saturate();
    int_list_t targets;
    int_list_t gaps;
    table_write(2 * 300, BIN_MAX - 2);
    table_write(2 * 300 + 1, 16'h1234);
    table_write(2 * 301, BIN_MAX);
    table_write(2 * 301 + 1, BIN_MAX - 1);
    repeat (6) begin
      targets.push_back(2 * 300);
      gaps.push_back(0);
    end
    repeat (4) begin
      targets.push_back(2 * 301 + 1);
      targets.push_back(2 * 301);
      gaps.push_back(0);
      gaps.push_back(2);
    end
    send(targets, gaps);
    for (int bin = 600; bin < 604; bin++) check_bin(bin);
  endtask

  // table writes beside counted bins, then counts on top of them
  task automatic test_table_neighbour();
    int_list_t targets;
    int_list_t gaps;
    targets = '{10, 11, 11, 4001, 4001};
    gaps = '{0, 3, 0, 0, 0};
    send(targets, gaps);
    table_write(10, 777);
    check_bin(11);
    table_write(4000, 5);
    check_bin(4001);
    table_write(11, 40000);
    check_bin(10);
    check_bin(11);
    targets = '{10, 11, 4000, 4001, 10};
    gaps = '{0, 0, 0, 0, 0};
    send(targets, gaps);
    foreach (targets[i]) check_bin(targets[i]);
    check_bin(4000);
  endtask

  // random bins in bursts, some past the FIFO, then every bin read back
  task automatic test_random();
    int_list_t targets;
    int_list_t gaps;
    int        length;
    int        choice;
    while (targets.size() < 6000) begin
      length = $urandom_range(24, 1);
      for (int i = 0; i < length; i++) begin
        choice = $urandom_range(3);
        case (choice)
          0: targets.push_back($urandom_range(DEPTH - 1));
          1: targets.push_back(2 * $urandom_range(15) + $urandom_range(1));
          2: targets.push_back(targets.size() > 0 ? targets[$] ^ 1 : 0);
          default: targets.push_back(targets.size() > 0 ? targets[$] : 0);
        endcase
        gaps.push_back(0);
      end
      gaps[$] = $urandom_range(30);
    end
    send(targets, gaps);
    check_all();
    if (drops == 0) fail("no update met a full FIFO");
    $display("random: %0d updates, %0d dropped, %0d forwarded", updates, drops, forwards);
  endtask

  task automatic test_clear_meet();
    int dropped;
    send(int_list_t'{5, 6, 7}, int_list_t'{0, 0, 0});
    wait_idle();
    dropped     = drops;
    clear       = 1'b1;
    update      = 1'b1;
    update_addr = ADDR_W'(9);
    step();
    clear       = 1'b0;
    update_addr = ADDR_W'(8);
    repeat (100) step();
    update = 1'b0;
    foreach (expected[bin]) begin
      expected[bin] = 0;
      known[bin]    = 1'b1;
    end
    wait_idle();
    if (drops - dropped != 101)
      fail($sformatf("%0d updates dropped in a clear pass, expected 101", drops - dropped));
    check_all();
  endtask

  // counts survive a reset taken while idle, and counting goes on after it
  task automatic test_reset_keep();
    send(int_list_t'{40, 41, 41, 40, 41, 7, 6}, int_list_t'{0, 0, 0, 3, 0, 0, 9});
    wait_idle();
    reset_unit();
    check_all();
    send(int_list_t'{41, 40, 6}, int_list_t'{0, 0, 0});
    wait_idle();
    reset_unit();
    check_all();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "halves";
    errors   = 0;
    updates  = 0;
    drops    = 0;
    forwards = 0;
    clocks   = 0;
    foreach (expected[bin]) begin
      expected[bin] = 0;
      known[bin]    = 1'b0;
    end
    $display("test %s", name);
    reset_unit();
    clear_pass();

    case (name)
      "burst":           test_burst();
      "halves":          test_halves();
      "saturate":        test_saturate();
      "table_neighbour": test_table_neighbour();
      "random":          test_random();
      "clear_meet":      test_clear_meet();
      "reset_keep":      test_reset_keep();
      default:           fail($sformatf("unknown test %s", name));
    endcase

    $display("updates %0d, dropped %0d, forwarded %0d", updates, drops, forwards);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
