// Interference block testbench

`timescale 1ns / 1ps

module imf_ifm_tb;
  import imf_ifm_pkg::*;
  import imf_ifm_model_pkg::*;

  localparam longint unsigned WatchdogDefault = 3_000_000;
  localparam int unsigned ApbTimeout = 16;
  localparam int unsigned ErrorsShown = 30;
  localparam int unsigned DrainLimit = 200_000;

  // Output set as the monitor saw it
  typedef struct {
    logic [SetW-1:0]       data;
    logic [NumStreams-1:0] mask;
    bit                    first;
    bit                    last;
    bit                    interfered;
    bit                    unrepairable;
    longint                edge_no;
  } ifm_out_log_t;

  logic                  clk;
  logic                  rst_n;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [  IfmAddrW-1:0] paddr;
  logic [  IfmDataW-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [  IfmDataW-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  rx_valid;
  logic                  rx_first;
  logic                  rx_last;
  logic [      SetW-1:0] rx_data;
  logic                  out_valid;
  logic                  out_first;
  logic                  out_last;
  logic [      SetW-1:0] out_data;
  logic [NumStreams-1:0] out_mask;
  logic                  out_interfered;
  logic                  out_unrepairable;
  logic                  irq;

  imf_ifm_top u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (pprot),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .rx_valid_i        (rx_valid),
      .rx_first_i        (rx_first),
      .rx_last_i         (rx_last),
      .rx_data_i         (rx_data),
      .out_valid_o       (out_valid),
      .out_first_o       (out_first),
      .out_last_o        (out_last),
      .out_data_o        (out_data),
      .out_mask_o        (out_mask),
      .out_interfered_o  (out_interfered),
      .out_unrepairable_o(out_unrepairable),
      .irq_o             (irq)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Bench state
  imf_ifm_model    model;
  ifm_out_log_t    out_log            [$];
  string           test_name;
  int unsigned     seed;
  longint          edge_count = 0;
  longint unsigned watchdog_limit = WatchdogDefault;
  int unsigned     tb_errors = 0;
  longint unsigned rng_state;
  bit              idle_junk = 1'b1;
  bit              check_irq = 1'b1;
  bit              trace = 1'b0;

  // Scoreboard figures
  longint          outputs_checked = 0;
  longint          reads_checked = 0;
  longint          reads_unchecked = 0;
  longint          writes_checked = 0;
  longint          accesses_seen = 0;
  longint          delay_min = 0;
  longint          delay_max = 0;
  longint          edge_checks = 0;

  // Errors
  function automatic void tb_error(string msg);
    tb_errors++;
    if (tb_errors <= ErrorsShown) $display("ERROR edge %0d: %s", edge_count, msg);
    if (tb_errors == ErrorsShown) $display("ERROR further errors counted only");
  endfunction

  function automatic void check(input bit ok, input string what);
    if (!ok) tb_error(what);
  endfunction

  function automatic void set_watchdog(longint unsigned clocks);
    watchdog_limit = edge_count + clocks;
  endfunction

  // Random numbers from the test seed
  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  function automatic logic [SetW-1:0] rnd_set();
    logic [SetW-1:0] value;
    for (int i = 0; i < SetW / 32; i++) value[32*i+:32] = rnd();
    return value;
  endfunction

  `include "imf_ifm_tb_bus.svh"
  `include "imf_ifm_tb_io.svh"
  `include "ifm_tests.svh"
  `include "ifm_scene_tests.svh"
  `include "ifm_review_tests.svh"
  `include "ifm_bus_tests.svh"
  `include "imf_ifm_tb_cov.svh"
  `include "ifm_cov_tests.svh"

  // Summary and verdict
  task automatic finish_test();
    int unsigned limit;
    limit = 0;
    while (!model.drained() && limit < DrainLimit && rst_n) begin
      @(negedge clk);
      limit++;
    end
    repeat (Latency + 2 * SetPeriod) @(negedge clk);
    if (model.expected.size() != 0)
      tb_error($sformatf("%0d expected outputs never came, first due at edge %0d",
                         model.expected.size(), model.expected[0].edge_no));
    $display("SCOREBOARD outputs checked %0d, reads checked %0d, writes checked %0d, edges %0d",
             outputs_checked, reads_checked, writes_checked, edge_count);
    $display("SCOREBOARD reads left unchecked while REF_LEVEL settles %0d", reads_unchecked);
    $display("EVENTS takes with a tick %0d, long windows framed %0d, writes at a set 0 take %0d, cnt_clear at a copy %0d, flag clears met by a set %0d",
             model.take_with_tick, model.long_framed, model.write_at_open,
             model.cnt_clear_at_copy, model.clears_met());
    $display("MODEL sets taken %0d sent %0d, windows opened %0d done %0d refused %0d",
             model.sets_taken, model.sets_sent, model.windows_opened, model.windows_done,
             model.windows_refused);
    if (tb_errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, tb_errors);
      $error("test %s failed", test_name);
      $finish;
    end
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (edge_count > longint'(watchdog_limit)) begin
      tb_error($sformatf("watchdog: test ran past %0d clocks", watchdog_limit));
      $display("TEST %s FAILED (%0d errors)", test_name, tb_errors);
      $error("test %s hung", test_name);
      $finish;
    end
  end

  // Test selection
  initial begin
    bit found;

    // Start high and fall before the first edge, so that a design started
    // from random state sees the falling edge of its asynchronous reset
    rst_n = 1'b1;
    bus_idle();
    rx_idle();
    model = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("MAX_CLK=%d", watchdog_limit))
      $display("watchdog at %0d clocks", watchdog_limit);
    trace = $test$plusargs("IFM_TRACE");
    model.trace = trace;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'hD134_2543_DE82_EF95);
    if (rng_state == 0) rng_state = 1;
    $display("TEST %s starts with seed %0d", test_name, seed);

    #0.5 reset_dut(4);
    ifm_test(test_name, found);
    if (!found) scene_test(test_name, found);
    if (!found) review_test(test_name, found);
    if (!found) bus_test(test_name, found);
    if (!found) cov_test(test_name, found);
    if (!found) tb_error($sformatf("unknown test %s", test_name));
    finish_test();
  end

endmodule
