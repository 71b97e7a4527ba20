// Cascade scene target tests

import imf_cpc_scene_pkg::*;

// Targets
localparam real EstimateLimitDeg = 0.5;
localparam real RmsLimitDeg = 1.0;
localparam int unsigned EstimationRuns = 100;
localparam int unsigned AcquireRuns = 2;
localparam real LoStepDeg = 20.0;
localparam int unsigned TrackRunsMax = 8;

// Scene timing on the stream
localparam int unsigned SceneGap = 96;
localparam int unsigned SceneTestFrames = 16;
localparam longint unsigned SceneFrameClocks = 400_000;
localparam int unsigned SceneResultWait = 16_384;

// Control bits
localparam logic [CpcDataW-1:0] SceneStart = 32'h0000_0001;
localparam logic [CpcDataW-1:0] SceneCont = 32'h0000_0002;
localparam logic [CpcDataW-1:0] SceneApplied = 32'h0000_0004;
localparam logic [CpcDataW-1:0] SceneClear = 32'h0000_0100;
localparam logic [CpcDataW-1:0] SceneFlagsAll = 32'h0000_07FF;

// Flags
localparam int unsigned SceneFlagClip = 2;
localparam int unsigned SceneFlagRefFault = 4;
localparam int unsigned SceneFlagChanFault = 5;
localparam int unsigned SceneFlagResidual = 6;
localparam int unsigned SceneFlagMotion = 7;
localparam int unsigned SceneFlagStep = 8;
localparam int unsigned SceneFlagDone = 9;

// Register image after a run
typedef struct {
  logic [CpcDataW-1:0] flags;
  logic [CpcDataW-1:0] status;
  logic [CpcDataW-1:0] fault;
  logic [CpcDataW-1:0] chip_fault;
  logic [CpcDataW-1:0] acquired;
  logic [CpcDataW-1:0] motion;
  logic [CpcDataW-1:0] accepted;
  logic [CpcDataW-1:0] failed;
  logic [CpcDataW-1:0] filt_tx[CpcTx];
  logic [CpcDataW-1:0] filt_rx[CpcRx];
  logic [CpcDataW-1:0] est_tx[CpcTx];
  logic [CpcDataW-1:0] est_rx[CpcRx];
} scene_regs_t;

// Settings of the scene tests
int unsigned scene_ref_tx = 0;
int unsigned scene_ref_rx = 0;
bit scene_applied = 1'b0;

// Read all result registers through the checked bus
task automatic scene_read_regs(output scene_regs_t regs);
  logic [CpcDataW-1:0] value;
  reg_read(CpcRegFlags, regs.flags);
  reg_read(CpcRegStatus, regs.status);
  reg_read(CpcRegFault, regs.fault);
  reg_read(CpcRegChipFault, regs.chip_fault);
  reg_read(CpcRegAcquired, regs.acquired);
  reg_read(CpcRegMotion, regs.motion);
  reg_read(CpcRegCntRuns, value);
  regs.accepted = value & 32'h0000_FFFF;
  reg_read(CpcRegCntFails, value);
  regs.failed = value & 32'h0000_FFFF;
  for (int t = 0; t < CpcTx; t++) begin
    reg_read(CpcWinFiltTx + CpcAddrW'(4 * t), regs.filt_tx[t]);
    reg_read(CpcWinEstTx + CpcAddrW'(4 * t), regs.est_tx[t]);
  end
  for (int r = 0; r < CpcRx; r++) begin
    reg_read(CpcWinFiltRx + CpcAddrW'(4 * r), regs.filt_rx[r]);
    reg_read(CpcWinEstRx + CpcAddrW'(4 * r), regs.est_rx[r]);
  end
endtask

// Program the recommended settings with the scene's window, beat and
// reference table
task automatic scene_setup(input imf_cpc_scene scene);
  logic [CpcDataW-1:0] run;
  run = '0;
  run[3:0] = 4'(scene_ref_tx);
  run[7:4] = 4'(scene_ref_rx);
  run[12:8] = CpcChirpsReset;
  run[18:16] = CpcMuReset;
  run[20] = scene.down;
  run[21] = 1'b1;
  reg_write(CpcRegRun, run);
  reg_write(CpcRegMeas, {3'd0, 13'(SceneLen), 4'd0, 12'(SceneSkip)});
  reg_write(CpcRegFreq, freq_word());
  reg_write(CpcRegWinStep, win_step_word());
  reg_write(CpcRegMagMin, scene.mag_min());
  for (int t = 0; t < CpcTx; t++) begin
    for (int r = 0; r < CpcRx; r++) begin
      reg_write(CpcWinRef + CpcAddrW'(4 * (CpcRx * t + r)), 32'(scene.ref_phase(t, r)));
    end
  end
  reg_write(CpcRegCtrl, SceneClear);
  reg_write(CpcRegFlags, SceneFlagsAll);
  $display("scene: seed %0d, %s-chirp, ref_tx %0d, ref_rx %0d, FREQ 0x%08h, MAG_MIN %0d",
           scene.seed, scene.down ? "down" : "up", scene_ref_tx, scene_ref_rx, freq_word(),
           scene.mag_min());
endtask

// Start a frame, send its 16 measured windows and the closing window, and
// wait for the run's result
// The codes of the frame are those the engine shows at the frame start,
// before pending corrections become active.
task automatic scene_frame(input imf_cpc_scene scene, input bit arm, output bit done);
  set_t sets[$];
  logic [CpcDataW-1:0] flags;
  int unsigned t;
  int unsigned waited;
  scene.codes = tx_offset;
  if (arm) reg_write(CpcRegCtrl, SceneStart | (scene_applied ? SceneApplied : '0));
  reg_write(CpcRegFlags, SceneFlagsAll);
  frame_strobe();
  for (int k = 0; k < ChirpsPerFrame; k++) begin
    t = (k < CpcTx) ? k : scene_ref_tx;
    scene.window(t, k, sets);
    send_window(sets, CpcTx'(1) << t, k == 0, ClocksPerSet);
    idle(SceneGap);
  end
  scene.frame++;

  // Poll the run done flag
  done   = 1'b0;
  waited = 0;
  while (!done && waited < SceneResultWait) begin
    reg_read(CpcRegFlags, flags);
    done = flags[SceneFlagDone];
    waited += 16;
    idle(12);
  end
  check(!arm || done, $sformatf("scene: frame %0d gave no result", scene.frame - 1));
endtask

// Apply pending corrections with an empty frame start and return the rms
// error of the active corrections over the live channels
task automatic scene_apply(input imf_cpc_scene scene, output real rms);
  logic [CpcCodesW-1:0] frame_codes;
  frame_codes = scene.codes;
  frame_strobe();
  idle(4);
  scene.codes = tx_offset;
  rms = scene.rms_error(rx_phase);
  scene.codes = frame_codes;
endtask

// Worst difference of the estimates from the scene's truth in degrees
function automatic real scene_est_error(input imf_cpc_scene scene, input scene_regs_t regs,
                                        input string what);
  real worst;
  real error;
  worst = 0.0;
  for (int t = 0; t < CpcTx; t++) begin
    if (scene.dead_chip >= 0 && int'(t / CpcPerChip) == scene.dead_chip) continue;
    check(regs.est_tx[t][31], $sformatf("%s: transmitter %0d has no estimate", what, t));
    error = phase_degrees(
        regs.est_tx[t][CpcPhaseW-1:0] - scene.truth_tx(t, scene_ref_tx, scene_applied, scene.down));
    error = (error < 0.0) ? -error : error;
    if (error > worst) worst = error;
  end
  for (int r = 0; r < CpcRx; r++) begin
    if (scene.dead_rx == r) continue;
    if (scene.dead_chip >= 0 && int'(r / CpcPerChip) == scene.dead_chip) continue;
    check(regs.est_rx[r][31], $sformatf("%s: receiver %0d has no estimate", what, r));
    error = phase_degrees(regs.est_rx[r][CpcPhaseW-1:0] - scene.truth_rx(r, scene_ref_rx));
    error = (error < 0.0) ? -error : error;
    if (error > worst) worst = error;
  end
  return worst;
endfunction

// Check that a run changed no filtered phase or acquired bit of the listed
// transmitters and receivers
function automatic void scene_unchanged(input scene_regs_t prior, input scene_regs_t after,
                                        input logic [CpcTx-1:0] tx, input logic [CpcRx-1:0] rx,
                                        input string what);
  for (int t = 0; t < CpcTx; t++) begin
    if (!tx[t]) continue;
    check(after.filt_tx[t] == prior.filt_tx[t], $sformatf(
          "%s: X of transmitter %0d changed from 0x%07h to 0x%07h",
          what,
          t,
          prior.filt_tx[t],
          after.filt_tx[t]
          ));
    check(after.acquired[t] == prior.acquired[t], $sformatf(
          "%s: acquired bit of transmitter %0d changed", what, t));
  end
  for (int r = 0; r < CpcRx; r++) begin
    if (!rx[r]) continue;
    check(after.filt_rx[r] == prior.filt_rx[r], $sformatf(
          "%s: X of receiver %0d changed from 0x%07h to 0x%07h",
          what,
          r,
          prior.filt_rx[r],
          after.filt_rx[r]
          ));
    check(after.acquired[16+r] == prior.acquired[16+r], $sformatf(
          "%s: acquired bit of receiver %0d changed", what, r));
  end
endfunction

function automatic logic [CpcTx-1:0] chip_bits(input int chip);
  return (chip < 0) ? '0 : CpcTx'(4'hF) << (CpcPerChip * chip);
endfunction

// Run frames with the codes applied until AcquireRuns accepted runs are
// active, and return the rms error then
task automatic scene_acquire(input imf_cpc_scene scene, input string what, output real rms);
  scene_regs_t regs;
  bit done;
  int unsigned accepted;
  int unsigned runs;
  accepted = 0;
  runs = 0;
  rms = 360.0;
  while (accepted < AcquireRuns && runs < 2 * AcquireRuns + 2) begin
    scene_frame(scene, 1'b1, done);
    scene_read_regs(regs);
    runs++;
    if (regs.flags[SceneFlagRefFault] || regs.flags[SceneFlagResidual] ||
        regs.flags[SceneFlagMotion] || regs.flags[SceneFlagStep]) begin
      $display("%s: run %0d not accepted, flags 0x%03h", what, runs, regs.flags);
    end else begin
      accepted++;
    end
    scene_apply(scene, rms);
    $display("%s: run %0d, %0d accepted and applied, rms error %.3f degrees", what, runs, accepted,
             rms);
  end
  check(accepted == AcquireRuns, $sformatf("%s: %0d of %0d runs accepted", what, accepted, runs));
endtask

// Estimation: fresh phases in every run, every estimate against the truth
task automatic scene_estimation(input int unsigned seed, input bit down);
  imf_cpc_scene scene;
  scene_regs_t regs;
  bit done;
  int unsigned runs;
  real worst;
  real error;
  scene = new(seed);
  scene.down = down;
  if (!$value$plusargs("SCENE_RUNS=%d", runs)) runs = EstimationRuns;
  scene_applied = 1'b0;
  scene_setup(scene);
  worst = 0.0;
  for (int unsigned n = 0; n < runs; n++) begin
    scene.draw_phases();
    reg_write(CpcRegCtrl, SceneClear);
    scene_frame(scene, 1'b1, done);
    scene_read_regs(regs);
    check(
        !regs.flags[SceneFlagRefFault] && !regs.flags[SceneFlagChanFault] &&
          !regs.flags[SceneFlagResidual] && !regs.flags[SceneFlagMotion],
        $sformatf("estimation: run %0d flags 0x%03h", n, regs.flags));
    check(regs.fault == '0 && regs.chip_fault == '0, $sformatf(
          "estimation: run %0d faults 0x%08h 0x%01h", n, regs.fault, regs.chip_fault));
    error = scene_est_error(scene, regs, $sformatf("estimation run %0d", n));
    if (error > worst) worst = error;
    $display("estimation: run %0d, worst error %.4f degrees, %.4f over all runs", n, error, worst);
  end
  $display("FIGURE estimation worst error over %0d runs: %.4f degrees (target below %.1f)", runs,
           worst, EstimateLimitDeg);
  check(worst < EstimateLimitDeg, $sformatf(
        "estimation: worst error %.4f degrees, target below %.1f", worst, EstimateLimitDeg));
endtask

// Acquisition: rms error once two accepted runs are applied
task automatic scene_acquisition(input int unsigned seed, input bit down);
  imf_cpc_scene scene;
  real rms;
  scene = new(seed);
  scene.down = down;
  scene_applied = 1'b1;
  scene_setup(scene);
  scene_acquire(scene, "acquisition", rms);
  $display("FIGURE acquisition rms error after %0d accepted runs: %.3f degrees (target below %.1f)",
           AcquireRuns, rms, RmsLimitDeg);
  check(rms < RmsLimitDeg, $sformatf(
        "acquisition: rms error %.3f degrees, target below %.1f", rms, RmsLimitDeg));
endtask

// Tracking: a 20 degree LO step of one transceiver, back below 1 degree rms
// within 8 runs
task automatic scene_tracking(input int unsigned seed, input bit down);
  imf_cpc_scene scene;
  scene_regs_t regs;
  bit done;
  real rms;
  int unsigned needed;
  scene = new(seed);
  scene.down = down;
  scene_applied = 1'b1;
  scene_setup(scene);
  scene_acquire(scene, "tracking", rms);
  scene.step_lo(1, LoStepDeg);
  rms = scene.rms_error(rx_phase);
  $display("tracking: LO of transceiver 1 stepped by %.1f degrees, rms error %.3f degrees",
           LoStepDeg, rms);
  needed = 0;
  while (rms >= RmsLimitDeg && needed < TrackRunsMax) begin
    scene_frame(scene, 1'b1, done);
    scene_read_regs(regs);
    needed++;
    check(
        !regs.flags[SceneFlagRefFault] && !regs.flags[SceneFlagResidual] &&
          !regs.flags[SceneFlagMotion],
        $sformatf("tracking: run %0d after the step failed, flags 0x%03h", needed, regs.flags));
    scene_apply(scene, rms);
    $display("tracking: run %0d after the step, flags 0x%03h, rms error %.3f degrees", needed,
             regs.flags, rms);
  end
  $display(
      "FIGURE tracking runs after a %.0f degree step: %0d, rms error %.3f degrees (target below %.1f within %0d runs)",
      LoStepDeg, needed, rms, RmsLimitDeg, TrackRunsMax);
  check(
      rms < RmsLimitDeg, $sformatf(
      "tracking: rms error %.3f degrees after %0d runs, target below %.1f", rms, needed, RmsLimitDeg
      ));
endtask

// One faulted run after acquisition: flags, faults and unchanged corrections
task automatic scene_fault_run(
    input imf_cpc_scene scene, input string what, input int unsigned flag,
    input logic [CpcTx-1:0] tx_faults, input logic [CpcRx-1:0] rx_faults,
    input logic [CpcChips-1:0] chip_faults, input bit fails, output scene_regs_t after);
  scene_regs_t prior;
  logic [CpcCodesW-1:0] codes_before;
  logic [CpcRxPhasesW-1:0] rx_before;
  bit done;
  real rms;
  scene_read_regs(prior);
  codes_before = tx_offset;
  rx_before = rx_phase;
  scene_frame(scene, 1'b1, done);
  scene_read_regs(after);
  $display("%s: flags 0x%03h, FAULT 0x%08h, CHIP_FAULT 0x%01h, MOTION 0x%08h", what, after.flags,
           after.fault, after.chip_fault, after.motion);
  check(after.flags[flag], $sformatf("%s: flag %0d not set in the run", what, flag));
  check(after.fault == {rx_faults, tx_faults}, $sformatf(
        "%s: FAULT 0x%08h, expected 0x%08h", what, after.fault, {rx_faults, tx_faults}));
  check(after.chip_fault[CpcChips-1:0] == chip_faults, $sformatf(
        "%s: CHIP_FAULT 0x%01h, expected 0x%01h", what, after.chip_fault, chip_faults));
  if (fails) begin
    check(after.failed == prior.failed + 1, $sformatf("%s: run not counted as failed", what));
    check(after.accepted == prior.accepted, $sformatf("%s: failed run counted as accepted", what));
    scene_unchanged(prior, after, '1, '1, what);
    check(!after.status[4], $sformatf("%s: failed run left corrections pending", what));
    scene_apply(scene, rms);
    check(tx_offset == codes_before && rx_phase == rx_before, $sformatf(
          "%s: corrections changed after a failed run", what));
  end else begin
    check(after.failed == prior.failed, $sformatf("%s: run counted as failed", what));
    scene_unchanged(prior, after, tx_faults, rx_faults, what);
    scene_apply(scene, rms);
    for (int t = 0; t < CpcTx; t++) begin
      if (tx_faults[t]) begin
        check(tx_offset[8*t+:8] == codes_before[8*t+:8], $sformatf(
              "%s: code of faulted transmitter %0d changed", what, t));
      end
    end
    for (int r = 0; r < CpcRx; r++) begin
      if (rx_faults[r]) begin
        check(rx_phase[18*r+:18] == rx_before[18*r+:18], $sformatf(
              "%s: correction of faulted receiver %0d changed", what, r));
      end
    end
  end
endtask

// Faults: a dead transceiver, a clipping stream and a moving reflector
task automatic scene_faults(input int unsigned seed);
  imf_cpc_scene scene;
  scene_regs_t regs;
  real rms;
  scene = new(seed);
  scene_applied = 1'b1;
  scene_setup(scene);
  scene_acquire(scene, "faults", rms);

  // Kill transceiver 2
  scene.dead_chip = 2;
  scene_fault_run(scene, "faults dead transceiver", SceneFlagChanFault, chip_bits(2), chip_bits(2),
                  4'b0100, 1'b0, regs);
  scene.dead_chip = -1;

  // Drive receiver 5 into the rails
  scene.clip_rx   = 5;
  scene_fault_run(scene, "faults clipping stream", SceneFlagClip, '0, 16'h0020, '0, 1'b0, regs);
  check(regs.flags[SceneFlagChanFault], "faults clipping stream: no channel fault flag");
  scene.clip_rx = -1;

  // Move the target at 5 cm/s
  scene.speed   = 0.05;
  scene_fault_run(scene, "faults moving reflector", SceneFlagMotion, '0, '0, '0, 1'b1, regs);
  scene.speed = 0.0;
endtask

// C2: a moving reflector fails by motion, and the static run after it passes
task automatic scene_c2(input int unsigned seed);
  imf_cpc_scene scene;
  scene_regs_t regs;
  scene_regs_t prior;
  bit done;
  real rms;
  scene = new(seed);
  scene_applied = 1'b1;
  scene_setup(scene);
  scene_acquire(scene, "c2", rms);
  scene.speed = 0.05;
  scene_fault_run(scene, "c2 moving reflector", SceneFlagMotion, '0, '0, '0, 1'b1, regs);
  scene.speed = 0.0;
  prior = regs;
  scene_frame(scene, 1'b1, done);
  scene_read_regs(regs);
  $display("c2 static run: flags 0x%03h, MOTION 0x%08h", regs.flags, regs.motion);
  check(
      !regs.flags[SceneFlagMotion] && !regs.flags[SceneFlagRefFault] &&
        !regs.flags[SceneFlagResidual],
      $sformatf("c2 static run: failed, flags 0x%03h", regs.flags));
  check(regs.motion[31], "c2 static run: empty motion list");
  check(regs.accepted == prior.accepted + 1, "c2 static run: not accepted");
  scene_apply(scene, rms);
  $display("c2 static run: rms error %.3f degrees", rms);
  check(rms < RmsLimitDeg, $sformatf("c2 static run: rms error %.3f degrees", rms));
endtask

// C6: a transceiver dead for the first runs and then recovered, the others
// tracking throughout
task automatic scene_c6(input int unsigned seed);
  localparam int unsigned DeadRuns = 3;
  imf_cpc_scene scene;
  scene_regs_t regs;
  bit done;
  real rms;
  real error;
  scene = new(seed);
  scene_applied = 1'b1;
  scene_setup(scene);
  scene.dead_chip = 3;
  for (int n = 0; n < DeadRuns; n++) begin
    scene_frame(scene, 1'b1, done);
    scene_read_regs(regs);
    check(regs.chip_fault[CpcChips-1:0] == 4'b1000, $sformatf(
          "c6 dead run %0d: CHIP_FAULT 0x%01h", n, regs.chip_fault));
    check(
        !regs.flags[SceneFlagRefFault] && !regs.flags[SceneFlagResidual] &&
          !regs.flags[SceneFlagMotion] && !regs.flags[SceneFlagStep],
        $sformatf("c6 dead run %0d: flags 0x%03h", n, regs.flags));
    check(regs.acquired == {4'h0, 12'hFFF, 4'h0, 12'hFFF}, $sformatf(
          "c6 dead run %0d: ACQUIRED 0x%08h", n, regs.acquired));
    error = scene_est_error(scene, regs, $sformatf("c6 dead run %0d", n));
    scene_apply(scene, rms);
    $display(
        "c6 dead run %0d: worst estimate error %.4f, rms error %.3f degrees over the live channels",
        n, error, rms);
    check(error < EstimateLimitDeg, $sformatf("c6 dead run %0d: estimate error %.4f", n, error));
    if (n > 0) check(rms < RmsLimitDeg, $sformatf("c6 dead run %0d: rms error %.3f", n, rms));
  end

  // Recover and check all 256 channels
  scene.dead_chip = -1;
  for (int n = 0; n < AcquireRuns; n++) begin
    scene_frame(scene, 1'b1, done);
    scene_read_regs(regs);
    check(regs.chip_fault == '0 && regs.fault == '0, $sformatf(
          "c6 recovered run %0d: faults 0x%08h 0x%01h", n, regs.fault, regs.chip_fault));
    check(regs.acquired == '1, $sformatf("c6 recovered run %0d: ACQUIRED 0x%08h", n, regs.acquired
          ));
    scene_apply(scene, rms);
    $display("c6 recovered run %0d: flags 0x%03h, rms error %.3f degrees", n, regs.flags, rms);
  end
  check(rms < RmsLimitDeg, $sformatf("c6 recovered: rms error %.3f degrees", rms));
endtask

// C7: a dead transceiver that holds ref_rx, and a dead receiver elsewhere
task automatic scene_c7(input int unsigned seed);
  imf_cpc_scene scene;
  scene_regs_t regs;
  scene_regs_t prior;
  bit done;
  real rms;
  scene = new(seed);
  scene_applied = 1'b1;
  scene_ref_tx = 4;
  scene_ref_rx = 0;
  scene_setup(scene);
  scene_acquire(scene, "c7", rms);

  // Transceiver 0 holds ref_rx and dies
  scene.dead_chip = 0;
  scene_read_regs(prior);
  scene_frame(scene, 1'b1, done);
  scene_read_regs(regs);
  $display("c7 dead ref_rx: flags 0x%03h, FAULT 0x%08h, CHIP_FAULT 0x%01h", regs.flags, regs.fault,
           regs.chip_fault);
  check(regs.flags[SceneFlagRefFault], "c7 dead ref_rx: no reference fault");
  check(regs.chip_fault[CpcChips-1:0] == 4'b0001, $sformatf(
        "c7 dead ref_rx: CHIP_FAULT 0x%01h, expected transceiver 0 alone", regs.chip_fault));
  check(regs.failed == prior.failed + 1, "c7 dead ref_rx: run not counted as failed");
  scene_unchanged(prior, regs, '1, '1, "c7 dead ref_rx");
  scene_apply(scene, rms);
  scene.dead_chip = -1;

  // Receiver 13 alone dies
  scene.dead_rx   = 13;
  scene_fault_run(scene, "c7 dead receiver", SceneFlagChanFault, '0, 16'h2000, '0, 1'b0, regs);
  scene.dead_rx = -1;
  scene_ref_tx  = 0;
endtask

task automatic scene_test(input string name, output bit found);
  int unsigned seed;
  int unsigned frames;
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  if (!$value$plusargs("SCENE_RUNS=%d", frames)) frames = EstimationRuns;
  if (frames < SceneTestFrames) frames = SceneTestFrames;

  // Allow every frame its windows, reads and result
  set_watchdog(longint'(frames) * SceneFrameClocks);
  found = 1'b1;
  case (name)
    "scene_estimation": scene_estimation(seed, 1'b0);
    "scene_estimation_down": scene_estimation(seed, 1'b1);
    "scene_acquisition": scene_acquisition(seed, 1'b0);
    "scene_acquisition_down": scene_acquisition(seed, 1'b1);
    "scene_tracking": scene_tracking(seed, 1'b0);
    "scene_faults": scene_faults(seed);
    "c2_motion": scene_c2(seed);
    "c6_dead_recovered": scene_c6(seed);
    "c7_dead_reference": scene_c7(seed);
    default: found = 1'b0;
  endcase
endtask
