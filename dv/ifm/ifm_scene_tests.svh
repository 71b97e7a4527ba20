// Scene tests

import imf_ifm_scene_pkg::*;

// Scene sizes and targets
localparam int unsigned SceneSets = 256;
localparam int unsigned SceneWarmWindows = 24;
localparam int unsigned SceneWindows = 16;
localparam int unsigned SceneSpacing = 12;
localparam int unsigned SceneGap = 96;
localparam int unsigned FalseAlarmSets = SceneSets;
localparam int unsigned FalseAlarmWindows = 1000;
localparam real RepairLimitDb = 3.0;
localparam real UnrepairedMinDb = 15.0;
localparam real RemovalMinDb = 20.0;

// Recommended control word, with and without repair
localparam logic [IfmDataW-1:0] CtrlDetect = 32'h0000_0001;
localparam logic [IfmDataW-1:0] CtrlRepair = 32'h0000_0002;
localparam logic [IfmDataW-1:0] CtrlJoint = 32'h0000_0008;
localparam logic [IfmDataW-1:0] CtrlRefClear = 32'h0000_0100;
localparam logic [IfmDataW-1:0] SceneCtrl = CtrlDetect | CtrlRepair | CtrlJoint | CtrlRefClear;
localparam logic [IfmDataW-1:0] SceneCtrlNoRepair = CtrlDetect | CtrlJoint | CtrlRefClear;

// Register write that must succeed
task automatic scene_write(input logic [IfmAddrW-1:0] addr, input logic [IfmDataW-1:0] data);
  bit err;
  apb_write(addr, data, err);
  check(!err, $sformatf("scene: write 0x%03h = 0x%08h refused", addr, data));
endtask

// Settings other than the recommended ones, for studies only
// +SCENE_THRESH, +SCENE_MASK, +SCENE_CLIP and +SCENE_MAX_MASKED replace the
// reset values, and the test then prints that its figures are not the
// recommended ones.
task automatic scene_settings(output bit recommended);
  logic [IfmDataW-1:0] value;
  recommended = 1'b1;
  if ($value$plusargs("SCENE_THRESH=%h", value)) begin
    scene_write(IfmRegThresh, value);
    recommended = 1'b0;
  end
  if ($value$plusargs("SCENE_MASK=%h", value)) begin
    scene_write(IfmRegMask, value);
    recommended = 1'b0;
  end
  if ($value$plusargs("SCENE_CLIP=%h", value)) begin
    scene_write(IfmRegClip, value);
    recommended = 1'b0;
  end
  if ($value$plusargs("SCENE_MAX_MASKED=%h", value)) begin
    scene_write(IfmRegMaxMasked, value);
    recommended = 1'b0;
  end
  if (!recommended)
    $display("scene: settings changed by plusargs, figures are not at the recommended settings");
endtask

// Send windows first to first + count - 1 of a scene and collect their outputs
// The control word carries a reference clear, so every pass starts from the
// same state.
task automatic scene_pass(input imf_ifm_scene scene, input int unsigned first,
                          input int unsigned count, input bit interfered,
                          input logic [IfmDataW-1:0] ctrl, ref set_t outputs[$],
                          ref logic [NumStreams-1:0] masks[$]);
  set_t window_sets[$];
  int unsigned expected;
  scene_write(IfmRegCtrl, ctrl);
  out_log.delete();
  outputs.delete();
  masks.delete();

  // Send the windows at the ADC rate
  for (int unsigned w = first; w < first + count; w++) begin
    scene.draw(w);
    if (interfered) scene.interfered_window(window_sets);
    else scene.clean_window(window_sets);
    send_window(window_sets, SceneSpacing);
    idle(SceneGap);
  end
  wait_drained();

  // Check that every window came out whole with its marks
  expected = count * scene.sets;
  check(out_log.size() == expected, $sformatf(
        "scene: %0d outputs, expected %0d", out_log.size(), expected));
  foreach (out_log[i]) begin
    check(out_log[i].first == (i % scene.sets == 0), $sformatf("scene: output %0d first mark", i));
    check(out_log[i].last == (i % scene.sets == scene.sets - 1), $sformatf(
          "scene: output %0d last mark", i));
    outputs.push_back(out_log[i].data);
    masks.push_back(out_log[i].mask);
  end
  out_log.delete();
endtask

// Repair and burst removal on the interfered scene
// Three passes run the same windows clean, interfered with repair and
// interfered with repair_en clear. Warm-up windows train the reference
// levels after the clear and are not measured.
task automatic scene_figures(input bit judge_repair, input bit judge_removal);
  imf_ifm_scene scene;
  set_t clean_out[$];
  set_t repaired_out[$];
  set_t unrepaired_out[$];
  logic [NumStreams-1:0] clean_mask[$];
  logic [NumStreams-1:0] repaired_mask[$];
  logic [NumStreams-1:0] unrepaired_mask[$];
  set_t clean_win[$];
  set_t repaired_win[$];
  set_t unrepaired_win[$];
  set_t input_clean[$];
  set_t input_interfered[$];
  set_t clean_weighted[$];
  logic [NumStreams-1:0] window_mask[$];
  logic [NumStreams-1:0] ideal_mask[$];
  set_t ideal_win[$];
  sample_row_t weight[$];
  sample_row_t ideal_weight[$];
  logic [IfmDataW-1:0] mask_reg;
  int unsigned windows;
  int unsigned total;
  int unsigned base;
  int unsigned taper;
  int unsigned masked_sets;
  int unsigned repair_misses;
  int unsigned unrepaired_misses;
  int unsigned removal_misses;
  int unsigned clean_masked;
  bit recommended;
  bit err;
  real floor_clean;
  real floor_repaired;
  real floor_unrepaired;
  real rise_repaired;
  real rise_unrepaired;
  real burst_energy;
  real residual;
  real residual_strict;
  real removal;
  real removal_strict;
  real worst_repair;
  real worst_unrepaired;
  real worst_removal;
  real worst_strict;
  real sum_repair;
  real rise_ideal;
  real worst_ideal;
  real sum_burst;
  real sum_residual;

  windows = SceneWindows;
  void'($value$plusargs("SCENE_WINDOWS=%d", windows));
  total = SceneWarmWindows + windows;
  set_watchdog(longint'(3) * total * (SceneSets * SceneSpacing + SceneGap) + 200_000);
  scene = new(seed, SceneSets);
  scene_settings(recommended);
  apb_read(IfmRegMask, mask_reg, err);
  check(!err, "scene: MASK read refused");
  taper = mask_reg[26:24];
  $display("scene: %0d sets a window, %0d warm-up and %0d measured windows, taper code %0d",
           SceneSets, SceneWarmWindows, windows, taper);
  for (int j = 0; j < NumTargets; j++)
    $display(
        "scene: target %0d at %.4f of the set rate, amplitude %.0f, phase step %.3f rad",
        j,
        scene.target_freq[j],
        scene.target_amp[j],
        scene.target_step[j]
    );

  // Run the three passes
  $display("scene: clean pass");
  scene_pass(scene, 0, total, 1'b0, SceneCtrl, clean_out, clean_mask);
  $display("scene: interfered pass with repair");
  scene_pass(scene, 0, total, 1'b1, SceneCtrl, repaired_out, repaired_mask);
  if (judge_repair) begin
    $display("scene: interfered pass with repair_en clear");
    scene_pass(scene, 0, total, 1'b1, SceneCtrlNoRepair, unrepaired_out, unrepaired_mask);
  end
  if (tb_errors != 0) return;

  // Measure each window
  worst_repair = -1.0e9;
  worst_unrepaired = 1.0e9;
  worst_removal = 1.0e9;
  worst_strict = 1.0e9;
  sum_repair = 0.0;
  worst_ideal = -1.0e9;
  sum_burst = 0.0;
  sum_residual = 0.0;
  repair_misses = 0;
  unrepaired_misses = 0;
  removal_misses = 0;
  clean_masked = 0;
  for (int unsigned w = SceneWarmWindows; w < total; w++) begin
    base = w * SceneSets;
    scene.draw(w);
    scene.clean_window(input_clean);
    scene.interfered_window(input_interfered);
    clean_win = clean_out[base:base+SceneSets-1];
    repaired_win = repaired_out[base:base+SceneSets-1];
    window_mask = repaired_mask[base:base+SceneSets-1];
    masked_sets = 0;
    foreach (window_mask[n]) if (window_mask[n] != '0) masked_sets++;
    for (int unsigned n = base; n < base + SceneSets; n++) if (clean_mask[n] != '0) clean_masked++;

    // Compare the range-spectrum floors
    if (judge_repair) begin
      unrepaired_win = unrepaired_out[base:base+SceneSets-1];
      floor_clean = spectrum_floor_db(clean_win);
      floor_repaired = spectrum_floor_db(repaired_win);
      floor_unrepaired = spectrum_floor_db(unrepaired_win);
      rise_repaired = floor_repaired - floor_clean;
      rise_unrepaired = floor_unrepaired - floor_clean;
      sum_repair += rise_repaired;

      // Repair with the burst's own sets flagged, as a bound for the scene
      ideal_mask.delete();
      for (int n = 0; n < SceneSets; n++) begin
        ideal_mask.push_back(
            (n + int'(mask_reg[20:16]) >= int'(scene.burst_first) &&
                              n <= int'(scene.burst_last) + int'(mask_reg[12:8])) ? '1 : '0);
      end
      repair_weights(ideal_mask, taper, ideal_weight);
      ideal_win.delete();
      foreach (input_interfered[n]) begin
        ideal_win.push_back(apply_weight(input_interfered[n], ideal_weight[n]));
      end
      rise_ideal = spectrum_floor_db(ideal_win) - floor_clean;
      if (rise_ideal > worst_ideal) worst_ideal = rise_ideal;
      if (rise_repaired > worst_repair) worst_repair = rise_repaired;
      if (rise_unrepaired < worst_unrepaired) worst_unrepaired = rise_unrepaired;
      if (rise_repaired > RepairLimitDb) repair_misses++;
      if (rise_unrepaired < UnrepairedMinDb) unrepaired_misses++;
    end

    // Compare the burst energy with what repair left of it
    // The clean part goes through the weights the block applied, so the
    // residual is the interference left in the output.
    repair_weights(window_mask, taper, weight);
    clean_weighted.delete();
    foreach (input_clean[n]) clean_weighted.push_back(apply_weight(input_clean[n], weight[n]));
    burst_energy = energy(input_interfered, input_clean, scene.burst_first, scene.burst_last);
    residual = energy(repaired_win, clean_weighted, scene.burst_first, scene.burst_last);
    residual_strict = energy(repaired_win, clean_win, scene.burst_first, scene.burst_last);
    removal = power_db(burst_energy) - power_db(residual);
    removal_strict = power_db(burst_energy) - power_db(residual_strict);
    sum_burst += burst_energy;
    sum_residual += residual;
    if (removal < worst_removal) worst_removal = removal;
    if (removal_strict < worst_strict) worst_strict = removal_strict;
    if (removal < RemovalMinDb) removal_misses++;

    if (judge_repair)
      $display(
          "scene: window %0d burst sets %0d..%0d, masked sets %0d, floor %.2f dB, repaired %.2f dB, unrepaired %.2f dB, removal %.1f dB",
          w,
          scene.burst_first,
          scene.burst_last,
          masked_sets,
          floor_clean,
          rise_repaired,
          rise_unrepaired,
          removal
      );
    else
      $display(
          "scene: window %0d burst sets %0d..%0d, masked sets %0d, removal %.1f dB, output minus clean output %.1f dB",
          w,
          scene.burst_first,
          scene.burst_last,
          masked_sets,
          removal,
          removal_strict
      );
  end

  // Report and judge the figures
  if (judge_repair) begin
    $display(
        "FIGURE repair: floor rise after repair worst %.2f dB, mean %.2f dB (limit %.1f dB), %0d of %0d windows over",
        worst_repair, sum_repair / windows, RepairLimitDb, repair_misses, windows);
    $display(
        "FIGURE repair: floor rise without repair lowest %.2f dB (at least %.1f dB), %0d of %0d windows under",
        worst_unrepaired, UnrepairedMinDb, unrepaired_misses, windows);
    $display("FIGURE repair: %0d masked sets in the measured clean windows", clean_masked);
    $display(
        "FIGURE repair: floor rise with exactly the burst's sets flagged worst %.2f dB (not judged)",
        worst_ideal);
    check(clean_masked == 0, "repair: the clean reference windows carry a mask");
    check(unrepaired_misses == 0, $sformatf(
          "repair: %0d windows whose interference raises the floor less than %.1f dB",
          unrepaired_misses,
          UnrepairedMinDb
          ));
    check(repair_misses == 0, $sformatf(
          "repair: %0d windows with the floor more than %.1f dB above the clean window",
          repair_misses,
          RepairLimitDb
          ));
  end
  if (judge_removal) begin
    $display(
        "FIGURE removal: burst energy removed worst %.1f dB, over all bursts %.1f dB (at least %.1f dB), %0d of %0d bursts under",
        worst_removal, power_db(sum_burst) - power_db(sum_residual), RemovalMinDb, removal_misses,
        windows);
    $display("FIGURE removal: output minus clean output, worst %.1f dB (not judged)", worst_strict);
    check(removal_misses == 0, $sformatf(
          "removal: %0d bursts with less than %.1f dB removed", removal_misses, RemovalMinDb));
  end
  check(recommended, "scene: figures taken away from the recommended settings");
endtask

// No masked sample over interference-free windows at the recommended settings
// Windows are counted from the reference clear, so the bootstrap of the
// reference levels counts too.
task automatic scene_false_alarms();
  imf_ifm_scene scene;
  set_t window_sets[$];
  ifm_out_log_t entry;
  int unsigned windows;
  int unsigned window_index;
  int unsigned window_masked;
  int unsigned masked_windows;
  int unsigned last_masked_window;
  longint unsigned masked;
  longint unsigned outputs;
  longint unsigned interfered;
  bit recommended;

  windows = FalseAlarmWindows;
  void'($value$plusargs("SCENE_WINDOWS=%d", windows));
  set_watchdog(longint'(windows) * (FalseAlarmSets * SceneSpacing + SceneGap) + 200_000);
  scene = new(seed, FalseAlarmSets);
  scene_settings(recommended);
  scene_write(IfmRegCtrl, SceneCtrl);
  $display("scene: %0d interference-free windows of %0d sets", windows, FalseAlarmSets);
  masked = 0;
  outputs = 0;
  interfered = 0;
  masked_windows = 0;
  last_masked_window = 0;
  window_index = 0;
  window_masked = 0;

  // Send the windows and count every masked sample as it leaves
  for (int unsigned w = 0; w <= windows; w++) begin
    if (w < windows) begin
      scene.draw(w);
      scene.clean_window(window_sets);
      send_window(window_sets, SceneSpacing);
      idle(SceneGap);
    end else begin
      wait_drained();
    end
    while (out_log.size() != 0) begin
      entry = out_log.pop_front();
      outputs++;
      masked += $countones(entry.mask);
      window_masked += $countones(entry.mask);
      if (entry.last) begin
        if (entry.interfered) interfered++;
        if (window_masked != 0) begin
          masked_windows++;
          last_masked_window = window_index;
        end
        window_index++;
        window_masked = 0;
      end
    end
    if (w % 100 == 99)
      $display("scene: %0d windows sent, %0d masked samples so far", w + 1, masked);
  end

  $display(
      "FIGURE false alarms: %0d masked samples in %0d windows (%0d windows with a mask, the last one window %0d), %0d windows flagged interfered",
      masked, window_index, masked_windows, last_masked_window, interfered);
  check(outputs == longint'(windows) * FalseAlarmSets, $sformatf(
        "false alarms: %0d outputs, expected %0d", outputs, windows * FalseAlarmSets));
  check(window_index == windows, $sformatf("false alarms: %0d windows ended", window_index));
  check(masked == 0, $sformatf("false alarms: %0d masked samples", masked));
  check(recommended, "scene: figures taken away from the recommended settings");
endtask

task automatic scene_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "scene_repair": scene_figures(1'b1, 1'b0);
    "scene_removal": scene_figures(1'b0, 1'b1);
    "scene_false_alarms": scene_false_alarms();
    default: found = 1'b0;
  endcase
endtask
