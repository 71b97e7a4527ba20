// Cascade calibration engine testbench

`timescale 1ns / 1ps

module imf_cpc_tb;
  import imf_cpc_pkg::*;
  import imf_cpc_model_pkg::*;

  localparam longint unsigned WatchdogDefault = 4_000_000;
  localparam int unsigned ApbTimeout = 16;
  localparam int unsigned ErrorsShown = 30;
  localparam int unsigned IdleLimit = 2_000_000;

  logic                    clk;
  logic                    rst_n;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [    CpcAddrW-1:0] paddr;
  logic [    CpcDataW-1:0] pwdata;
  logic [             3:0] pstrb;
  logic [             2:0] pprot;
  logic [    CpcDataW-1:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    rx_valid;
  logic                    rx_first;
  logic                    rx_last;
  logic [     CpcSetW-1:0] rx_data;
  logic [       CpcTx-1:0] rx_tx;
  logic                    rx_frame;
  logic                    frame_start;
  logic [   CpcCodesW-1:0] tx_offset;
  logic [CpcRxPhasesW-1:0] rx_phase;
  logic                    corr_update;
  logic                    irq;

  imf_cpc_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .rx_valid_i   (rx_valid),
      .rx_first_i   (rx_first),
      .rx_last_i    (rx_last),
      .rx_data_i    (rx_data),
      .rx_tx_i      (rx_tx),
      .rx_frame_i   (rx_frame),
      .frame_start_i(frame_start),
      .tx_offset_o  (tx_offset),
      .rx_phase_o   (rx_phase),
      .corr_update_o(corr_update),
      .irq_o        (irq)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Bench state
  imf_cpc_model    model;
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
  longint          reads_checked = 0;
  longint          writes_checked = 0;
  longint          edge_checks = 0;
  longint          output_checks = 0;
  longint          results_checked = 0;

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

  function automatic real rnd_real();
    return real'(rnd()) / 4294967296.0;
  endfunction

  `include "imf_cpc_tb_cross.svh"
  `include "imf_cpc_tb_bus.svh"
  `include "imf_cpc_tb_io.svh"
  `include "imf_cpc_tb_run.svh"
  `include "cpc_tests.svh"
  `include "cpc_scene_tests.svh"
  `include "cpc_bus_tests.svh"
  `include "imf_cpc_tb_cov.svh"
  `include "cpc_cov_tests.svh"

  // Summary and verdict
  task automatic finish_test();
    idle(32);
    $display("SCOREBOARD reads checked %0d, writes checked %0d, output edges checked %0d, result words checked %0d, edges %0d",
             reads_checked, writes_checked, output_checks, results_checked, edge_count);
    $display("CROSSING output changes checked at edges %0d, reset edges checked %0d",
             cross_changes, cross_reset_checks);
    $display("MODEL sets taken %0d refused %0d, windows counted %0d dropped %0d ignored %0d, runs started %0d solved %0d accepted %0d rejected %0d failed %0d, applies %0d",
             model.sets_taken, model.sets_refused, model.windows_counted, model.windows_dropped,
             model.windows_ignored, model.runs_started, model.runs_solved, model.accepted_runs,
             model.rejected_runs, model.failed_runs, model.applied_count);
    $display("LATENCY worst solve latency %0d edges from the closing window's last measured set to the result edge (limit %0d)",
             model.latency_worst, CpcSolveBudget);
    if (tb_errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, tb_errors);
      $error("test %s failed", test_name);
      $finish;
    end
  endtask

  always @(negedge rst_n) cross_reset_fall();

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
    frame_start = 1'b0;
    model = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("MAX_CLK=%d", watchdog_limit))
      $display("watchdog at %0d clocks", watchdog_limit);
    trace = $test$plusargs("CPC_TRACE");
    model.trace = trace;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'hD134_2543_DE82_EF95);
    if (rng_state == 0) rng_state = 1;
    $display("TEST %s starts with seed %0d", test_name, seed);

    #0.5 reset_dut(CrossBound);
    cpc_test(test_name, found);
    if (!found) scene_test(test_name, found);
    if (!found) bus_test(test_name, found);
    if (!found) cov_test(test_name, found);
    if (!found) tb_error($sformatf("unknown test %s", test_name));
    finish_test();
  end

endmodule
