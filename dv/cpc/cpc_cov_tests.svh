// Directed tests for the coverage plan

// A run with each transceiver dead in turn, then a residual fault, a motion
// fault and an accepted run with the sign set and no applied codes
task automatic cov_test_faults();
  imf_cpc_cfg_t c;
  int solved;
  solved = model.runs_solved;
  set_ctrl(1'b0, 1'b0);

  // Dead transceivers, with both references on the next one
  for (int k = 0; k < CpcChips; k++) begin
    c = base_cfg(64);
    c.ref_tx = 4'(CpcPerChip * ((k + 1) % CpcChips));
    c.ref_rx = 4'(CpcPerChip * ((k + 1) % CpcChips) + 1);
    c.mag_min = 32'd64;
    prepare(c, 1'b0);
    for (int t = 0; t < CpcTx; t++)
      for (int r = 0; r < CpcRx; r++)
        if (t / CpcPerChip == k || r / CpcPerChip == k) chan_amp[CpcRx*t+r] = 0.0;
    single_run(8, 1);
    check(model.sol_chip_fault[k] && !model.sol_ref_fault,
          $sformatf("cov_faults: transceiver %0d not faulted alone", k));
  end

  // Residual fault from a spread above resid_max
  c = base_cfg(64);
  c.tx_mask = 16'h00FF;
  c.resid_max = 17'd20;
  program_cfg(c);
  write_ref_zero();
  random_phases(8000.0, 0.05);
  single_run(8, 1);
  check(model.sol_resid_fault, "cov_faults: no residual fault");

  // Motion fault from a closing window that moved
  c.resid_max = CpcResidMaxReset;
  program_cfg(c);
  random_phases(8000.0, 0.002);
  close_motion = 0.05;
  single_run(8, 1);
  close_motion = 0.0;
  check(model.sol_motion_fault, "cov_faults: no motion fault");

  // Accepted run with the sign set and no applied codes, from cleared
  // tracking so that the step guard cannot trip
  c.tx_sign = 1'b1;
  program_cfg(c);
  clear_tracking_cmd();
  single_run(8, 1);
  check(model.sol_run.cfg.tx_sign && !model.sol_run.cfg.tx_applied &&
            model.accepted_runs > 0 && model.rejects == 0,
        "cov_faults: the run with the sign set was not accepted");
  frame_strobe();
  idle(3);
  check(model.runs_solved - solved == 7, "cov_faults: not every run solved");
endtask

// A run that starts on the frame strobe's clock, a one-set window, and a
// setting written while a run collects
task automatic cov_test_start_edges();
  imf_cpc_cfg_t c;
  logic [CpcSetW-1:0] sets[$];
  int started;
  int counted;
  c = base_cfg(64);
  c.tx_mask = 16'h0001;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  frame_strobe();
  idle(4);
  arm_run();
  started = model.runs_started;

  // Frame start acting at the edge of set 0, one clock after the strobe
  beat_window(sets, 0, window_sets(), 0.0);
  fork
    frame_strobe();
    begin
      idle(1);
      send_window(sets, 16'h0001, 1'b1, 8);
    end
  join
  check(model.runs_started == started + 1, "cov_start_edges: no run started with the strobe");

  // CLIP written during the run, which keeps its snapshot
  reg_write(CpcRegClip, 32'd100);
  beat_window(sets, 0, window_sets(), 0.0);
  send_window(sets, 16'h0001, 1'b0, 8);
  wait_idle();
  check(!model.sol_ref_fault && model.reg_tx_fault == '0,
        "cov_start_edges: the run did not use its snapshot");
  reg_write(CpcRegClip, {16'b0, c.clip});
  check_all();

  // A window of one set with no window open
  counted = model.windows_counted;
  send_set(sets[0], 1'b1, 1'b1, 16'h0001, 1'b0);
  idle(8);
  check(!model.open && model.windows_counted == counted, "cov_start_edges: one-set window");
  check_registers();
endtask

// The last measured set at the edge at which clearing cont ends the run
task automatic cov_test_cont_end();
  imf_cpc_cfg_t c;
  logic [CpcSetW-1:0] sets[$];
  int last;
  int counted;
  c = base_cfg(64);
  c.tx_mask = 16'h0003;
  prepare(c, 1'b0);
  frame_strobe();
  idle(4);
  set_ctrl(1'b1, 1'b0);
  counted = model.windows_counted;

  // Set `last` reaches the engine 8 last + 1 edges after the fork, and the
  // write acts 4 edges after the clocks the branch waits
  last = int'(c.skip) + int'(c.len) - 1;
  beat_window(sets, 0, window_sets(), 0.0);
  fork
    send_window(sets, 16'h0001, 1'b1, 8);
    begin
      idle(8 * last - 3);
      set_ctrl(1'b0, 1'b0);
    end
  join
  idle(30);
  check(model.state == CpcIdle, "cov_cont_end: the run did not end");
  check(model.windows_counted == counted, "cov_cont_end: the window counted");

  // No run has solved here, so the channel results are still undefined
  check_registers();
endtask

// Table reads through a run start and its result edge
task automatic cov_test_table_edges();
  imf_cpc_cfg_t c;
  logic [31:0] v;
  bit err;
  bit done;
  int solved;
  int reads;
  c = base_cfg(64);
  c.tx_mask = 16'h0001;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  frame_strobe();
  idle(2);
  arm_run();
  solved = model.runs_solved;
  done = 1'b0;
  reads = 0;
  fork
    begin
      send_frame(8, 0);
      wait_idle();
      done = 1'b1;
    end
    while (!done) begin
      apb_read(CpcWinRef + 12'(4 * (reads % CpcChannels)), v, err);
      reads++;
    end
  join
  check(model.runs_solved == solved + 1, "cov_table_edges: the run did not solve");
  $display("cov_table_edges: %0d table reads", reads);
  check_all();
endtask

// A clear at the result edge, from the latency of a first run
task automatic cov_test_clear_result();
  imf_cpc_cfg_t c;
  longint latency;
  c = base_cfg(64);
  c.tx_mask = 16'h0003;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  single_run(8, 1);
  latency = model.result_edge - model.count_edge;
  $display("cov_clear_result: result edge %0d edges after the count", latency);
  check(latency >= 5, "cov_clear_result: result edge too early to aim a clear at");

  // The write's setup comes latency - 3 edges after the count
  arm_run();
  fork
    send_frame(8, 1);
    begin
      while (model.state != CpcSolve) @(negedge clk);
      idle(int'(latency) - 4);
      clear_tracking_cmd();
    end
  join
  wait_idle();
  if (model.result_edge - model.count_edge != latency)
    $display("cov_clear_result: latency %0d in the second run, the clear missed the result edge",
             model.result_edge - model.count_edge);
  frame_strobe();
  idle(3);
  check_all();
endtask

// Counter and flag clears back to back while sets overrun
task automatic cov_test_clear_events();
  imf_cpc_cfg_t c;
  logic [CpcSetW-1:0] sets[$];
  int refused;
  c = base_cfg(64);
  program_cfg(c);
  set_ctrl(1'b0, 1'b0);
  beat_window(sets, 0, 40, 0.0);
  refused = model.sets_refused;

  // Counters
  fork
    send_window(sets, 16'h0001, 1'b0, 4);
    repeat (50) clear_counters_cmd();
  join
  idle(30);
  check_registers();

  // Flags
  fork
    send_window(sets, 16'h0001, 1'b0, 4);
    repeat (50) reg_write(CpcRegFlags, 32'h0000_07FF);
  join
  idle(30);
  check_registers();
  check(model.sets_refused - refused >= 30, "cov_clear_events: too few overruns");
endtask

// A measured window far longer than its measured sets, past the count of
// sets that the engine keeps for a window
task automatic cov_test_long_window();
  imf_cpc_cfg_t c;
  logic [CpcSetW-1:0] sets[$];
  int counted;
  c = base_cfg(64);
  c.tx_mask = 16'h0001;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  arm_run();
  frame_strobe();
  idle(2);
  counted = model.windows_counted;
  beat_window(sets, 0, 16400, 0.0);
  send_window(sets, 16'h0001, 1'b1, 8);
  beat_window(sets, 0, window_sets(), 0.0);
  send_window(sets, 16'h0001, 1'b0, 8);
  wait_idle();
  check(model.windows_counted == counted + 2, "cov_long_window: the windows did not count");
  check_all();
endtask

// Dispatch
task automatic cov_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cov_faults": cov_test_faults();
    "cov_start_edges": cov_test_start_edges();
    "cov_cont_end": cov_test_cont_end();
    "cov_table_edges": cov_test_table_edges();
    "cov_clear_result": cov_test_clear_result();
    "cov_clear_events": cov_test_clear_events();
    "cov_long_window": cov_test_long_window();
    default: found = 1'b0;
  endcase
endtask
