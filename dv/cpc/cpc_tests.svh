// Engine tests against the model

// Settings, references and beats for a run; the engine is then ready to arm
task automatic prepare(input imf_cpc_cfg_t c, input bit ref_random);
  program_cfg(c);
  if (ref_random) write_ref_random();
  else write_ref_zero();
  random_phases(8000.0, 0.002);
endtask

// One single run of the programmed settings, then every check
task automatic single_run(input int spacing, input int gap);
  arm_run();
  send_frame(spacing, gap);
  wait_idle();
  report_run();
  check_all();
endtask

// Wait for the clock before the result edge
task automatic wait_result_clock();
  int unsigned limit;
  limit = 0;
  while (run_done_probe !== 1'b1 && limit < IdleLimit) begin
    @(negedge clk);
    limit++;
  end
  check(limit < IdleLimit, "no result edge");
endtask

//------------------------------------------------------------------------------
// Runs

task automatic t_smoke();
  imf_cpc_cfg_t c;
  c = base_cfg(64);
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  single_run(8, 4);
  check(model.runs_solved == 1, "smoke: the run did not solve");
endtask

task automatic t_chirps();
  imf_cpc_cfg_t c;
  int counts[4] = '{2, 3, 7, 16};
  foreach (counts[i]) begin
    c = base_cfg(64);
    c.chirps = 5'(counts[i]);
    if (counts[i] > 3) c.tx_mask = 16'(1 << rnd_range(0, 15)) | 16'h0001;
    prepare(c, 1'b1);
    single_run(8, 3);
  end
  check(model.runs_solved == 4, "chirps: not every run solved");
endtask

task automatic t_masks();
  imf_cpc_cfg_t c;
  c = base_cfg(64);
  c.tx_mask = 16'hF0F5;
  c.rx_mask = 16'h0FF3;
  prepare(c, 1'b1);
  single_run(8, 2);
  c.tx_mask = 16'h0F0F;
  c.rx_mask = 16'hFF0F;
  c.ref_rx = 4;
  prepare(c, 1'b1);
  single_run(8, 2);
  c.tx_mask = 16'h0001;
  c.rx_mask = 16'h0001;
  prepare(c, 1'b1);
  single_run(8, 2);
endtask

task automatic t_ref_other();
  imf_cpc_cfg_t c;
  c = base_cfg(96);
  c.ref_tx = 5;
  c.ref_rx = 9;
  prepare(c, 1'b1);
  single_run(8, 2);
  c.ref_tx = 15;
  c.ref_rx = 15;
  c.tx_mask = 16'h7FFF;
  prepare(c, 1'b1);
  single_run(8, 2);
  check(model.sol_ref_fault, "ref_other: ref_tx outside TX_MASK must fail for reference");
endtask

// Continuous mode: the solve overlaps the next frame's first window
task automatic t_cont_overlap();
  imf_cpc_cfg_t c;
  c = base_cfg(64);
  c.tx_mask = 16'h0013;
  prepare(c, 1'b0);
  set_ctrl(1'b1, 1'b0);
  for (int f = 0; f < 6; f++) send_frame(8, 0);
  set_ctrl(1'b0, 1'b0);
  wait_idle();
  check_all();
  check(model.runs_solved >= 2, "cont_overlap: fewer than two runs solved");
endtask

// Start while a run collects and while it solves
task automatic t_start_busy();
  imf_cpc_cfg_t c;
  logic [CpcSetW-1:0] sets[$];
  c = base_cfg(64);
  c.tx_mask = 16'h0003;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  arm_run();
  fork
    send_frame(8, 2);
    begin
      idle(200);
      arm_run();
    end
  join
  wait_idle();
  check(model.armed, "start_busy: the second start did not arm");
  send_frame(8, 2);
  wait_idle();
  arm_run();
  fork
    send_frame(8, 0);
    begin
      while (model.state != CpcSolve) @(negedge clk);
      arm_run();
    end
  join
  wait_idle();
  send_frame(8, 2);
  wait_idle();
  check_all();
endtask

// Runs that end without a result
task automatic t_incomplete();
  imf_cpc_cfg_t c;
  c = base_cfg(64);
  c.tx_mask = 16'h000F;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  arm_run();
  send_frame_tx(8, 2, 16'h0003, 1, 1'b0);
  check(model.state == CpcCollect, "incomplete: run not collecting");
  arm_run();
  send_frame(8, 2);
  wait_idle();
  check_all();
  set_ctrl(1'b1, 1'b0);
  send_frame_tx(8, 2, 16'h0007, 1, 1'b0);
  set_ctrl(1'b0, 1'b0);
  idle(40);
  check(model.state == CpcIdle, "incomplete: clearing cont did not end the run");
  check_all();
endtask

// Windows that no run takes
task automatic t_ignored_tags();
  imf_cpc_cfg_t c;
  logic [CpcSetW-1:0] sets[$];
  c = base_cfg(64);
  c.tx_mask = 16'h0007;
  c.chirps = 2;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  arm_run();
  frame_strobe();
  beat_window(sets, 0, window_sets(), 0.0);
  send_window(sets, 16'h0001, 1'b1, 8);
  send_window(sets, 16'h0000, 1'b0, 8);
  send_window(sets, 16'h0011, 1'b0, 8);
  beat_window(sets, 5, window_sets(), 0.0);
  send_window(sets, 16'h0020, 1'b0, 8);
  for (int k = 0; k < 2; k++)
    for (int t = 0; t < 3; t++) begin
      if (k == 0 && t == 0) continue;
      beat_window(sets, t, window_sets(), 0.0);
      send_window(sets, 16'(1 << t), 1'b0, 8);
    end
  beat_window(sets, 1, window_sets(), 0.0);
  send_window(sets, 16'h0002, 1'b0, 8);
  beat_window(sets, 0, window_sets(), 0.0);
  send_window(sets, 16'h0001, 1'b0, 8);
  wait_idle();
  check_all();
  check(model.windows_ignored == 4, "ignored_tags: not four ignored windows");
endtask

// Short windows, framing closes and sets outside a window
task automatic t_short_framed();
  imf_cpc_cfg_t c;
  logic [CpcSetW-1:0] sets[$];
  logic [CpcSetW-1:0] part[$];
  c = base_cfg(64);
  c.tx_mask = 16'h0003;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  arm_run();
  frame_strobe();
  beat_window(sets, 0, window_sets(), 0.0);
  part = sets[0:40];
  send_window(part, 16'h0001, 1'b1, 8);
  send_set(sets[0], 1'b0, 1'b0, 16'h0, 1'b0);
  idle(8);
  for (int n = 0; n < 30; n++) begin
    send_set(sets[n], n == 0, 1'b0, 16'h0001, 1'b0);
    idle(7);
  end
  send_set(sets[0], 1'b1, 1'b1, 16'h0001, 1'b0);
  idle(8);
  send_window(sets, 16'h0001, 1'b0, 8);
  beat_window(sets, 1, window_sets(), 0.0);
  part = sets[0:int'(c.skip)+int'(c.len)-1];
  send_window(part, 16'h0002, 1'b0, 8);
  beat_window(sets, 0, window_sets(), 0.0);
  send_window(sets, 16'h0001, 1'b0, 8);
  wait_idle();
  check_all();
  check(model.windows_dropped >= 3, "short_framed: too few dropped windows");
endtask

// Overrun inside the measured range drops the window (C4)
task automatic overrun_case(input int refuse_at);
  imf_cpc_cfg_t c;
  logic [CpcSetW-1:0] sets[$];
  logic [CpcSetW-1:0] extra[$];
  int gaps[$];
  c = base_cfg(128);
  c.tx_mask = 16'h0003;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  arm_run();
  frame_strobe();
  beat_window(sets, 0, window_sets(), 0.0);
  gaps.delete();
  foreach (sets[n]) gaps.push_back(8);

  // A set three clocks after set refuse_at - 1, then the window goes on
  extra.delete();
  for (int n = 0; n < refuse_at; n++) extra.push_back(sets[n]);
  extra.push_back(sets[refuse_at]);
  for (int n = refuse_at; n < sets.size(); n++) extra.push_back(sets[n]);
  gaps.push_back(8);
  gaps[refuse_at - 1] = 3;
  gaps[refuse_at] = 5;
  send_window_gaps(extra, 16'h0001, 1'b1, gaps);
  idle(4);
  beat_window(sets, 1, window_sets(), 0.0);
  send_window(sets, 16'h0002, 1'b0, 8);
  if (model.tx_count[0] == 0) begin
    beat_window(sets, 0, window_sets(), 0.0);
    send_window(sets, 16'h0001, 1'b0, 8);
  end
  beat_window(sets, 0, window_sets(), 0.0);
  send_window(sets, 16'h0001, 1'b0, 8);
  wait_idle();
  check_all();
endtask

task automatic t_overrun_inside();
  overrun_case(70);
  check(model.windows_dropped >= 1, "overrun_inside: the window was not dropped");
endtask

task automatic t_overrun_after();
  overrun_case(int'(base_cfg(128).skip) + 128 + 1);
  check(model.windows_dropped == 0, "overrun_after: a window was dropped");
endtask

// One set every 8 clocks for a full run at len 1,024
task automatic t_fastest_rate();
  imf_cpc_cfg_t c;
  c = base_cfg(1024);
  c.skip = 0;
  prepare(c, 1'b1);
  set_ctrl(1'b0, 1'b0);
  window_tail = 0;
  set_watchdog(400_000);
  arm_run();
  send_frame(8, 0);
  wait_idle();
  check_all();
  check(model.sets_refused == 0 && model.windows_counted == 17, "fastest_rate: sets lost");
endtask

// Window limits: len 64 and 4,096, skip 4,095
task automatic t_limits();
  imf_cpc_cfg_t c;
  c = base_cfg(64);
  c.skip = 0;
  c.tx_mask = 16'h0003;
  prepare(c, 1'b0);
  single_run(8, 1);
  c = base_cfg(4096);
  c.skip = 4095;
  c.tx_mask = 16'h0001;
  set_watchdog(600_000);
  prepare(c, 1'b0);
  single_run(8, 1);
endtask

task automatic t_win_off();
  imf_cpc_cfg_t c;
  c = base_cfg(80);
  c.win_en = 1'b0;
  c.tx_mask = 16'h00FF;
  prepare(c, 1'b1);
  single_run(8, 1);
endtask

// Clip bits on a few channels
task automatic t_clip_bits();
  imf_cpc_cfg_t c;
  c = base_cfg(64);
  c.clip = 12000;
  c.tx_mask = 16'h000F;
  prepare(c, 1'b0);
  chan_amp[CpcRx * 1 + 3] = 20000.0;
  chan_amp[CpcRx * 2 + 7] = 32767.0;
  chan_amp[CpcRx * 0 + 5] = 14000.0;
  single_run(8, 1);
  c.clip = 16'h8000;
  prepare(c, 1'b0);
  for (int r = 0; r < CpcRx; r++) chan_amp[r] = 40000.0;
  single_run(8, 1);
endtask

// Magnitude test: a dead receiver and a dead transceiver
task automatic t_mag_min();
  imf_cpc_cfg_t c;
  c = base_cfg(64);
  c.tx_mask = 16'h00FF;
  prepare(c, 1'b0);
  for (int t = 0; t < CpcTx; t++) begin
    chan_amp[CpcRx * t + 6] = 10.0;
    for (int r = 12; r < 16; r++) chan_amp[CpcRx * t + r] = 0.0;
  end
  c.mag_min = 32'd64;
  program_cfg(c);
  single_run(8, 1);
  c.mag_min = 32'hFFFF_FFFF;
  program_cfg(c);
  single_run(8, 1);
endtask

//------------------------------------------------------------------------------
// Bus

task automatic t_bus_errors();
  imf_cpc_cfg_t c;
  logic [31:0] v;
  bit err;
  expect_error(1'b0, 12'h03C, 0);
  expect_error(1'b1, 12'h054, 0);
  expect_error(1'b0, 12'h090, 0);
  expect_error(1'b0, 12'h200, 0);
  expect_error(1'b1, 12'h3FC, 0);
  expect_error(1'b1, CpcRegId, 1);
  expect_error(1'b1, CpcRegStatus, 1);
  expect_error(1'b1, CpcRegFault, 1);
  expect_error(1'b1, CpcRegCntRuns, 1);
  expect_error(1'b1, CpcRegCodes, 1);
  expect_error(1'b1, CpcRegRecord + 4, 1);
  expect_error(1'b1, CpcWinEstRx + 8, 1);
  expect_error(1'b1, CpcWinResult + 12'h10, 1);
  expect_error(1'b1, CpcRegRun, 32'h0000_0000);
  expect_error(1'b1, CpcRegRun, 32'h0000_1100);
  expect_error(1'b1, CpcRegMeas, {3'b0, 13'd63, 16'd0});
  expect_error(1'b1, CpcRegMeas, {3'b0, 13'd4097, 16'd0});
  reg_write(CpcRegMeas, {3'b0, 13'd64, 16'd0});
  reg_write(CpcRegMeas, {3'b0, 13'd4096, 16'd0});
  reg_write(CpcRegRun, 32'h0000_1000);
  apb_write_strb(CpcRegRun, 32'h0000_0000, 4'h0, err);
  check(!err, "bus_errors: a write without strobes refused");
  apb_write_strb(CpcRegRun, 32'h0000_0000, 4'h2, err);
  check(err, "bus_errors: a partial write leaving chirps 0 accepted");
  apb_write_strb(CpcRegMeas, 32'h0000_0000, 4'h8, err);
  check(err, "bus_errors: a partial write leaving len 0 accepted");
  apb_write_strb(CpcRegId, 32'h0, 4'h0, err);
  check(err, "bus_errors: a write without strobes to ID accepted");
  check_registers();

  // Table accesses while collecting and solving
  c = base_cfg(64);
  c.tx_mask = 16'h0003;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  arm_run();
  fork
    send_frame(8, 0);
    begin
      while (model.state != CpcCollect) @(negedge clk);
      idle(30);
      expect_error(1'b0, CpcWinRef, 0);
      expect_error(1'b1, CpcWinRef + 8, 5);
      expect_error(1'b0, CpcWinResult + 4, 0);
      while (model.state != CpcSolve) @(negedge clk);
      idle(3);
      expect_error(1'b0, CpcWinRef + 12, 0);
      expect_error(1'b1, CpcWinRef + 12, 5);
      expect_error(1'b0, CpcWinResult, 0);
    end
  join
  wait_idle();
  check_all();
endtask

// REF words with partial strobes
task automatic t_ref_strobes();
  logic [31:0] v;
  bit err;
  write_ref_zero();
  for (int c = 0; c < 32; c++) begin
    apb_write_strb(CpcWinRef + 12'(4 * c), rnd(), 4'(rnd()), err);
    check(!err, "ref_strobes: REF write refused");
    apb_read(CpcWinRef + 12'(4 * c), v, err);
  end
  apb_write_strb(CpcWinRef + 12'h40, 32'hFFFF_FFFF, 4'h8, err);
  apb_read(CpcWinRef + 12'h40, v, err);
endtask

//------------------------------------------------------------------------------
// Clear, reset and frame strobes

// Clear at once, during a solve and on the frame strobe's clock (C5)
task automatic t_clear();
  imf_cpc_cfg_t c;
  c = base_cfg(64);
  c.tx_mask = 16'h0007;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  single_run(8, 1);
  frame_strobe();
  idle(4);
  clear_tracking_cmd();
  check_registers();
  single_run(8, 1);

  // During a solve
  arm_run();
  fork
    send_frame(8, 0);
    begin
      while (model.state != CpcSolve) @(negedge clk);
      idle(5);
      clear_tracking_cmd();
    end
  join
  wait_idle();
  check_all();
  single_run(8, 1);

  // Frame start acting at the clear's edge: the write's setup comes three
  // clocks before, and the strobe one clock before
  fork
    clear_tracking_cmd();
    begin
      idle(2);
      frame_strobe();
    end
  join
  idle(4);
  check_registers();
  frame_strobe();
  idle(4);
  check_registers();
endtask

// Reset alone in mid-run, and an access on the first clock after it
task automatic t_reset_midrun();
  imf_cpc_cfg_t c;
  logic [31:0] v;
  bit err;
  c = base_cfg(64);
  c.tx_mask = 16'h0007;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  arm_run();
  fork
    send_frame(8, 0);
    begin
      idle(900);
      reset_dut(CrossBound);
      apb_read(CpcRegStatus, v, err);
      check(!err, "reset_midrun: read after reset refused");
    end
  join
  check(model.state == CpcIdle, "reset_midrun: a run survived the reset");
  check_registers();
  program_cfg(c);
  arm_run();
  send_frame(8, 1);
  wait_idle();
  check_all();
endtask

// Reset between frame strobe and the frame's first window (C5)
task automatic t_reset_frame_gap();
  imf_cpc_cfg_t c;
  logic [CpcSetW-1:0] sets[$];
  c = base_cfg(64);
  c.tx_mask = 16'h0003;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  single_run(8, 1);
  frame_strobe();
  idle(3);
  reset_dut(CrossBound);
  program_cfg(c);
  set_ctrl(1'b1, 1'b0);
  beat_window(sets, 0, window_sets(), 0.0);
  send_window(sets, 16'h0001, 1'b1, 8);
  check(model.state == CpcIdle, "reset_frame_gap: a run started without a frame record");
  send_frame(8, 1);
  set_ctrl(1'b0, 1'b0);
  wait_idle();
  check_all();
endtask

// Frame strobe at the result edge: the result waits for the next strobe
task automatic t_frame_at_pending();
  imf_cpc_cfg_t c;
  c = base_cfg(64);
  c.tx_mask = 16'h0003;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b0);
  arm_run();
  fork
    send_frame(8, 0);
    begin
      while (model.state != CpcSolve) @(negedge clk);

      // Hold the strobe through the solve and drop it on the clock before
      // the result edge, which only the result probe announces. Every edge
      // of the hold is a frame start of its own, and the last acts at the
      // result edge.
      frame_start = 1'b1;
      wait_result_clock();
      frame_start = 1'b0;
      @(negedge clk);
      check(model.frame_acted && model.result_edge == edge_count,
            "frame_at_pending: no frame start acted at the result edge");
    end
  join
  check(model.pending, "frame_at_pending: result not pending after a strobe at its edge");
  idle(3);
  frame_strobe();
  idle(3);
  check(!model.pending, "frame_at_pending: result not applied by the next strobe");
  check_all();
endtask

//------------------------------------------------------------------------------
// Tracking

// Step guard: rejections up to max_rejects, then a reload
task automatic t_step_guard();
  imf_cpc_cfg_t c;
  real tx_turns[CpcTx];
  real rx_turns[CpcRx];
  c = base_cfg(64);
  c.tx_mask = 16'h000F;
  c.max_rejects = 2;
  c.max_step = 2000;
  program_cfg(c);
  write_ref_zero();
  foreach (tx_turns[t]) tx_turns[t] = 0.1 * real'(t);
  foreach (rx_turns[r]) rx_turns[r] = 0.05 * real'(r);
  set_phases(tx_turns, rx_turns, 0.0005, 8000.0);
  set_ctrl(1'b0, 1'b0);
  single_run(8, 1);
  tx_turns[2] += 0.25;
  set_phases(tx_turns, rx_turns, 0.0005, 8000.0);
  for (int k = 0; k < 3; k++) single_run(8, 1);
  check(model.rejected_runs == 2 && model.reloaded_runs == 1,
        "step_guard: expected two rejections and a reload");
  single_run(8, 1);
endtask

// Applied codes with both signs
task automatic tx_applied_case(input bit sign);
  imf_cpc_cfg_t c;
  c = base_cfg(64);
  c.tx_mask = 16'h00FF;
  c.tx_sign = sign;
  c.tx_applied = 1'b1;
  c.mu = 0;
  prepare(c, 1'b0);
  set_ctrl(1'b0, 1'b1);
  for (int k = 0; k < 3; k++) begin
    single_run(8, 1);
    frame_strobe();
    idle(3);
  end
  check(model.applied_count >= 2, "tx_applied: corrections not applied");
endtask

task automatic t_tx_applied_0();
  tx_applied_case(1'b0);
endtask

task automatic t_tx_applied_1();
  tx_applied_case(1'b1);
endtask

//------------------------------------------------------------------------------
// Random settings and beats

task automatic t_random();
  imf_cpc_cfg_t c;
  int runs;
  runs = rnd_range(3, 5);
  for (int k = 0; k < runs; k++) begin
    c = base_cfg(rnd_range(64, 160));
    c.tx_mask = 16'(rnd()) | 16'(1 << rnd_range(0, 15));
    c.rx_mask = 16'(rnd()) | 16'(1 << rnd_range(0, 15));
    if (rnd_range(0, 3) != 0) begin
      c.ref_tx = 4'(rnd());
      c.ref_rx = 4'(rnd());
      c.tx_mask[c.ref_tx] = 1'b1;
      c.rx_mask[c.ref_rx] = 1'b1;
    end
    c.chirps = 5'(rnd_range(1, 2));
    c.mu = 3'(rnd());
    c.tx_sign = 1'(rnd());
    c.win_en = rnd_range(0, 3) != 0;
    c.skip = 12'(rnd_range(0, 20));
    c.freq = rnd();
    c.clip = 16'(rnd_range(20000, 32768));
    c.mag_min = rnd_range(0, 3) == 0 ? rnd_range(0, 400) : 0;
    c.resid_max = 17'(rnd_range(500, 4000));
    c.motion_max = 17'(rnd_range(500, 4000));
    c.max_step = 17'(rnd_range(1000, 30000));
    c.max_rejects = 4'(rnd_range(0, 3));
    c.tx_applied = 1'(rnd());
    program_cfg(c);
    if (k == 0 || rnd_range(0, 2) == 0) write_ref_random();
    random_phases(real'(rnd_range(2000, 16000)), 0.01 * rnd_real());
    close_motion = 0.01 * (rnd_real() - 0.5);
    beat_noise = rnd_range(0, 200);
    set_ctrl(1'b0, c.tx_applied);
    single_run(rnd_range(8, 12), rnd_range(0, 20));
    if (rnd_range(0, 1)) begin
      frame_strobe();
      idle(rnd_range(1, 5));
    end
  end
endtask

// Start from random state; the reset must bring every register home
task automatic t_random_init();
  check_registers();
  t_smoke();
endtask

//------------------------------------------------------------------------------
// Engine reset against the crossing outputs

// Corrections active from a first run, and with pend a second run's
// corrections pending
task automatic cross_prepare(input imf_cpc_cfg_t c, input bit pend, input string what);
  real tx_turns[CpcTx];
  real rx_turns[CpcRx];
  program_cfg(c);
  set_ctrl(1'b0, 1'b0);

  // Clear tracking, so that the first run loads new phases past the guard
  clear_tracking_cmd();
  foreach (tx_turns[t]) tx_turns[t] = rnd_real();
  foreach (rx_turns[r]) rx_turns[r] = rnd_real();
  set_phases(tx_turns, rx_turns, 0.002, 8000.0);
  single_run(8, 1);
  frame_strobe();
  check(model.active_codes != '0 && tx_offset == model.active_codes,
        $sformatf("%s: no codes active before the reset", what));
  if (pend) begin
    tx_turns[1] += 0.03;
    set_phases(tx_turns, rx_turns, 0.002, 8000.0);
    single_run(8, 1);
    check(model.pending && model.pend_codes != model.active_codes,
          $sformatf("%s: no new corrections pending before the reset", what));
  end
endtask

// After the reset: an access on the first clock, zero outputs, and no run
// until the next frame start
task automatic cross_after_reset(input imf_cpc_cfg_t c, input string what);
  logic [CpcSetW-1:0] sets[$];
  logic [31:0] v;
  int started;
  int solved;
  reg_read(CpcRegStatus, v);
  check(v[1:0] == 2'd0 && v[4:2] == 3'b000, $sformatf("%s: STATUS 0x%08h after the reset", what, v));
  check(tx_offset === '0 && rx_phase === '0 && corr_update === 1'b0,
        $sformatf("%s: corrections not zero after the reset", what));
  program_cfg(c);
  set_ctrl(1'b1, 1'b0);
  started = model.runs_started;
  beat_window(sets, 0, window_sets(), 0.0);
  send_window(sets, 16'h0001, 1'b1, 8);
  reg_read(CpcRegStatus, v);
  check(v[1:0] == 2'd0 && model.runs_started == started,
        $sformatf("%s: a run started before the first frame start after the reset", what));
  set_ctrl(1'b0, 1'b0);
  solved = model.runs_solved;
  single_run(8, 1);
  check(model.runs_solved == solved + 1,
        $sformatf("%s: no run after the first frame start after the reset", what));
endtask

// Reset at offsets within the clock while corrections are active
task automatic t_reset_offsets_active();
  realtime offsets[5] = '{0.1, 0.6, 1.0, 1.4, 1.9};
  imf_cpc_cfg_t c;
  string what;
  c = base_cfg(64);
  c.tx_mask = 16'h0003;
  c.mu = 0;
  prepare(c, 1'b0);
  foreach (offsets[k]) begin
    what = $sformatf("reset_offsets_active, %0.1f ns after an edge", offsets[k]);
    cross_prepare(c, k % 2 == 1, what);
    idle(rnd_range(0, 6));
    reset_after(1.0 + offsets[k], CrossBound + k % 3);
    cross_after_reset(c, what);
  end
endtask

// Reset around the edge f that samples the strobe and around the edge
// f + 1 at which the frame start acts and applies pending corrections.
// Offsets are from edge f. None falls on a falling clock edge, where the
// bench drives its inputs and Verilator orders the reset differently.
task automatic t_reset_offsets_frame();
  realtime offsets[9] = '{-0.9, -0.1, 0.1, 1.2, 1.9, 2.1, 3.2, 3.9, 5.2};
  imf_cpc_cfg_t c;
  logic [CpcCodesW-1:0] shown;
  logic [CpcCodesW-1:0] pend;
  string what;
  c = base_cfg(64);
  c.tx_mask = 16'h0003;
  c.mu = 0;
  prepare(c, 1'b0);
  foreach (offsets[k]) begin
    what = $sformatf("reset_offsets_frame, %0.1f ns from the strobe's edge", offsets[k]);
    cross_prepare(c, 1'b1, what);
    shown = model.active_codes;
    pend = model.pend_codes;

    // Strobe at edge f, one clock on from this falling edge
    fork
      begin
        frame_start = 1'b1;
        @(negedge clk);
        frame_start = 1'b0;
      end
      reset_after(1.0 + offsets[k], CrossBound + 1);
    join

    // The values at the fall: applied only when the reset came after f + 1
    if (offsets[k] > 2.0)
      check(cross_old_tx == pend && cross_old_update === (offsets[k] < 4.0),
            $sformatf("%s: the apply at f + 1 not shown before the reset", what));
    else
      check(cross_old_tx == shown && cross_old_update === 1'b0,
            $sformatf("%s: corrections changed before the frame start acted", what));
    cross_after_reset(c, what);
  end
endtask

task automatic cpc_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "smoke": t_smoke();
    "chirps": t_chirps();
    "masks": t_masks();
    "ref_other": t_ref_other();
    "cont_overlap": t_cont_overlap();
    "start_busy": t_start_busy();
    "incomplete": t_incomplete();
    "ignored_tags": t_ignored_tags();
    "short_framed": t_short_framed();
    "overrun_inside": t_overrun_inside();
    "overrun_after": t_overrun_after();
    "fastest_rate": t_fastest_rate();
    "limits": t_limits();
    "win_off": t_win_off();
    "clip_bits": t_clip_bits();
    "mag_min": t_mag_min();
    "bus_errors": t_bus_errors();
    "ref_strobes": t_ref_strobes();
    "clear": t_clear();
    "reset_midrun": t_reset_midrun();
    "reset_frame_gap": t_reset_frame_gap();
    "frame_at_pending": t_frame_at_pending();
    "step_guard": t_step_guard();
    "tx_applied_0": t_tx_applied_0();
    "tx_applied_1": t_tx_applied_1();
    "random": t_random();
    "random_init": t_random_init();
    "reset_offsets_active": t_reset_offsets_active();
    "reset_offsets_frame": t_reset_offsets_frame();
    default: found = 1'b0;
  endcase
endtask
