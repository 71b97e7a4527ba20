// Coverage tests

task automatic cov_test_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cov_trigger": cov_test_trigger();
    "cov_trigger_pfd_edge": cov_test_trigger_pfd_edge();
    "cov_double_sync": cov_test_double_sync(0);
    "cov_sync_pair": cov_test_double_sync(1);
    "cov_pd_saturate": cov_test_pd_saturate();
    "cov_arm_commit_apply": cov_test_arm_commit_apply();
    "cov_sync_apply": cov_test_sync_apply();
    "cov_reset_states": cov_test_reset_states();
    "cov_cal_limits", "cov_cal_positive_limits", "cov_cal_retarget_update", "cov_beat_origin",
        "cov_update_stops", "cov_engine_swap":
    cov_cal_dispatch(name);
    default: found = 1'b0;
  endcase
endtask

// Key scenarios of the test plan
// Each bit is set for one clock just after the edge that completes the scenario.
typedef enum int unsigned {
  CovSwapAtStart,
  CovCrossNearLimit,
  CovSyncInFrame,
  CovFracZeroPlain,
  CovCommitInFrame,
  CovArmWithCommit,
  CovCalDiverged,
  CovCalDiscarded,
  CovScenarios
} cov_scenario_e;

bit [CovScenarios-1:0] cov_now = '0;
int unsigned cov_hits[CovScenarios];
longint unsigned cov_seen_clk = 0;
bit cov_sync_q = 1'b0;
bit cov_read_valid = 1'b0;
logic [ApbAddrW-1:0] cov_read_addr;
logic [ApbDataW-1:0] cov_read_data;

// Capture each completing read at its edge
always @(posedge clk) begin
  cov_read_valid <= rst_n && psel && penable && pready === 1'b1 && !pwrite;
  cov_read_addr  <= {paddr[ApbAddrW-1:2], 2'b00};
  cov_read_data  <= prdata;
end

// Look at the bench state once every edge has been handled
always begin
  @(posedge clk);
  #1;
  cov_now = '0;
  if (rst_n) begin
    cov_observe();
    for (int s = 0; s < CovScenarios; s++) if (cov_now[s]) cov_hits[s]++;
  end
  cov_sync_q = sync_pin;
end

function automatic void cov_observe();
  imf_expect_t e;
  imf_expect_t p;
  longint n_now;
  longint n_prev;
  longint limit_min;
  longint limit_max;

  // Transfer completed at this edge
  if (apb_last_clk == clk_count && apb_last_clk != cov_seen_clk && !apb_pred_err) begin
    cov_seen_clk = apb_last_clk;
    if (apb_fire_write && {apb_fire_addr[ApbAddrW-1:2], 2'b00} == RegPdSwap &&
        apb_fire_wdata[7:0] != 0 && model.lead_running && apb_last_cycle >= 0 &&
        model.lead_expect(
            apb_last_cycle
        ).chirp_start)
      cov_now[CovSwapAtStart] = 1'b1;
    if (apb_fire_write && {apb_fire_addr[ApbAddrW-1:2], 2'b00} == RegCtrl && apb_fire_strb[0]) begin
      if (apb_fire_wdata[2] && model.lead_running) cov_now[CovCommitInFrame] = 1'b1;
      if (apb_fire_wdata[2] && apb_fire_wdata[0]) cov_now[CovArmWithCommit] = 1'b1;
    end
  end

  // Lead cycle stepped at this edge
  if (pfd_stb_seen() && current_cycle >= 1) begin
    e = model.lead_expect(current_cycle);
    p = model.lead_expect(current_cycle - 1);
    n_now = e.corrected >>> (FracW + SubW);
    n_prev = p.corrected >>> (FracW + SubW);
    limit_min = longint'(model.mod_limits[7:0]);
    limit_max = longint'(model.mod_limits[15:8]);
    if (e.in_frame && p.in_frame && n_now != n_prev &&
        ((n_now >= limit_min - 2 && n_now <= limit_min + 2) ||
         (n_now >= limit_max - 2 && n_now <= limit_max + 2)))
    begin
      cov_now[CovCrossNearLimit] = 1'b1;
      cov_corner.sample(CovCornerCrossNearLimit);
    end
    if (((e.corrected >>> SubW) & ((longint'(1) << FracW) - 1)) == 0 && !model.mash_ctrl[0] &&
        longint'(e.modulus) == n_now) begin
      cov_now[CovFracZeroPlain] = 1'b1;
      cov_corner.sample(CovCornerFracZeroPlain);
    end
  end

  // Sync edge inside a running frame
  if (sync_pin && !cov_sync_q && model.lead_running) cov_now[CovSyncInFrame] = 1'b1;

  // Calibration results read back
  if (cov_read_valid && cov_read_addr == RegCalStatus) begin
    if (cov_read_data[5:4] == CalResDiverged) cov_now[CovCalDiverged] = 1'b1;
    if (cov_read_data[5:4] == CalResDiscarded) cov_now[CovCalDiscarded] = 1'b1;
  end
endfunction

// The latest edge was a PFD edge
function automatic bit pfd_stb_seen();
  return stb_phase == 1;
endfunction

task automatic cov_expect_equal(string what, longint seen, longint expected);
  if (seen != expected) tb_error($sformatf("%s: %0d, expected %0d", what, seen, expected));
endtask

// Fail unless the scenario was seen since the test started
task automatic cov_expect_hit(cov_scenario_e s, string what);
  $display("  scenario %s seen %0d times", what, cov_hits[s]);
  if (cov_hits[s] == 0) tb_error($sformatf("scenario %s never happened", what));
endtask

// Short single-entry configuration with its own TX mask
task automatic cov_short_config(bit [15:0] tx_mask, int unsigned loops, int unsigned count);
  tb_profile_t prof;
  prof = short_profile();
  prof.tx_mask = tx_mask;
  write_profile(0, prof);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, 128'h0123_4567);
  write_frame(0, 0, loops, count);
endtask

// Raise sync_i at the next negedge, so the DUT sees it at the following edge
task automatic cov_sync_pulse(int unsigned high_clocks);
  sync_pin = 1'b1;
  last_sync_pfd = (stb_phase == 0) ? longint'(pfd_count) : longint'(pfd_count) - 1;
  repeat (high_clocks) @(negedge clk);
  sync_pin = 1'b0;
endtask

// First chirp start of the output timeline at or after a cycle
function automatic longint cov_first_start(longint from);
  foreach (start_cycles[i]) if (start_cycles[i] >= from) return start_cycles[i];
  return -1;
endfunction

// Software trigger as the sync source
task automatic cov_test_trigger();
  logic [31:0] value;
  set_watchdog(300_000);
  $display("trigger: frames started by CTRL.trigger");
  cov_short_config(16'h00F0, 2, 0);
  commit();

  // Select the trigger, arm and trigger in one write
  start_cycles.delete();
  apb_write(RegCtrl, 32'hB);
  $display("  trigger written on edge %0d of cycle %0d", apb_last_edge, apb_last_cycle);
  expect_trigger_start(apb_last_cycle);
  wait_pfd(40);

  // A trigger inside the frame is ignored and flagged
  apb_write(RegCtrl, 32'hB);
  wait_frames_done(5_000);
  cov_expect_equal("frames after a trigger inside the frame", model.frame_starts, 1);
  check_flags("after a trigger inside a frame");
  clear_flags();

  // Triggers on the two edges after a PFD edge
  for (int e = 1; e < ClocksPerPfd; e++) cov_trigger_at(e);
  cov_expect_equal("triggered frames", model.frame_starts, 3);

  // Back to the pin, where a trigger write is ignored
  apb_write(RegCtrl, 32'h9);
  wait_pfd(30);
  cov_expect_equal("frames after a trigger with the pin selected", model.frame_starts, 3);
  sync_edge(2);
  wait_frames_done(5_000);
  cov_expect_equal("frames after a pin sync", model.frame_starts, 4);
  disarm();
  apb_read(RegCtrl, value);
  check_flags("trigger end");
endtask

// A trigger write that completes on a PFD edge
task automatic cov_test_trigger_pfd_edge();
  set_watchdog(300_000);
  $display("trigger on a PFD edge: the write completes on edge 0 of a cycle");
  cov_short_config(16'h00F0, 1, 0);
  commit();
  apb_write(RegCtrl, 32'h3);
  for (int f = 0; f < 3; f++) cov_trigger_at(0);
  cov_expect_equal("triggered frames", model.frame_starts, 3);
  disarm();
  check_flags("trigger on a PFD edge");
endtask

// Trigger a frame by a write that completes on one edge of a PFD cycle
task automatic cov_trigger_at(int unsigned edge_in_cycle);
  bit err;
  start_cycles.delete();
  apb_write_at_phase(RegCtrl, 32'hB, 4'hF, edge_in_cycle, 2, err);
  if (err) tb_error("trigger write ended with PSLVERR");
  $display("  trigger completed on edge %0d of cycle %0d", apb_last_edge, apb_last_cycle);
  expect_trigger_start(apb_last_cycle);
  wait_frames_done(5_000);
endtask

// The first chirp of a triggered frame starts 12 cycles after the trigger cycle
task automatic expect_trigger_start(longint cycle);
  longint start;
  wait_pfd(SyncToChirp + 4);
  start = cov_first_start(cycle);
  if (start - cycle != SyncToChirp)
    tb_error($sformatf("trigger in cycle %0d: first chirp in cycle %0d", cycle, start));
endtask

// Two sync edges two clocks apart, in one PFD cycle or across a PFD edge
task automatic cov_test_double_sync(int unsigned first_edge);
  set_watchdog(200_000);
  $display("double sync: rising edges of sync_i at edge %0d and two clocks later", first_edge);
  cov_short_config(16'h0003, 1, 0);
  commit();
  arm();
  for (int f = 0; f < 2; f++) begin
    @(negedge clk);
    while (stb_phase != first_edge) @(negedge clk);
    start_cycles.delete();
    sync_pin = 1'b1;
    last_sync_pfd = (first_edge == 0) ? longint'(pfd_count) : longint'(pfd_count) - 1;
    @(negedge clk);
    sync_pin = 1'b0;
    @(negedge clk);
    sync_pin = 1'b1;
    repeat (3) @(negedge clk);
    sync_pin = 1'b0;
    $display("  first edge in cycle %0d", last_sync_pfd);
    wait_pfd(SyncToChirp + 4);
    if (cov_first_start(last_sync_pfd) - last_sync_pfd != SyncToChirp)
      tb_error($sformatf(
               "sync in cycle %0d: first chirp in cycle %0d",
               last_sync_pfd,
               cov_first_start(
                   last_sync_pfd
               )
               ));
    wait_frames_done(5_000);
    check_flags("after the second sync edge");
    clear_flags();
  end
  cov_expect_equal("frames", model.frame_starts, 2);
  disarm();
endtask

// Reset in each state of the sequencer, then a checked frame
task automatic cov_test_reset_states();
  localparam int States = 8;
  longint start;
  set_watchdog(1_500_000);
  $display("reset states: reset in each sequencer state");
  for (int state = 0; state < States; state++) begin
    reset_dut(8);
    cov_short_config(16'h0003, 3, 0);
    commit();
    if (state > 0) arm();
    wait_pfd(4);
    case (state)
      0: begin
        sync_edge(0);
        wait_pfd(SyncToChirp + 4);
        if (model.frame_starts != 0) tb_error("a sync while disarmed started a frame");
      end
      2: begin
        sync_pin = 1'b1;
        wait_clk(3);
        sync_pin = 1'b0;
      end
      3, 4, 5: begin
        sync_edge(0);
        cov_wait_lead(imf_phase_e'(state - 2), 400);
      end
      6: begin
        sync_edge(0);
        while (model.lead_running || model.frame_pending) @(negedge clk);
        @(negedge clk);
      end
      7: begin
        sync_edge(0);
        wait_pfd(SyncToChirp);
        apb_write(RegCtrl, 32'h5);
        while (model.lead_running) @(negedge clk);
        @(negedge clk);
      end
      default: ;
    endcase
    $display("  reset with arm %b, frame pending %b, lead running %b, output busy %b, commit %b",
             model.arm, model.frame_pending, model.lead_running, model.out_busy(current_cycle),
             model.commit_pending);
    if (state == 7 && !model.commit_pending) tb_error("no commit pending at the reset");
    if (state == 6 && !model.out_busy(current_cycle)) tb_error("output timeline idle at the reset");
  end

  // A frame after the last reset runs on time
  reset_dut(8);
  cov_short_config(16'h0003, 2, 0);
  commit();
  arm();
  start_cycles.delete();
  sync_edge(1);
  wait_pfd(SyncToChirp + 4);
  start = cov_first_start(last_sync_pfd);
  if (start - last_sync_pfd != SyncToChirp)
    tb_error($sformatf("sync in cycle %0d: first chirp in cycle %0d", last_sync_pfd, start));
  wait_frames_done(5_000);
  check_flags("after the resets");
endtask

// Wait until the lead timeline is in a phase of a frame
task automatic cov_wait_lead(imf_phase_e phase, int unsigned max_pfd);
  longint unsigned limit;
  limit = pfd_count + max_pfd;
  while (!(model.lead_running && current_cycle >= 0 &&
           model.lead_expect(current_cycle).phase == phase) && pfd_count < limit)
    @(negedge clk);
  if (pfd_count >= limit) tb_error($sformatf("lead phase %s not reached", phase.name()));
endtask

// Predistortion that drives the corrected FCW past both ends of its range
task automatic cov_test_pd_saturate();
  tb_profile_t prof;
  logic [31:0] status;
  set_watchdog(400_000);
  $display("pd saturate: corrected FCW below zero and above the top");
  for (int p = 0; p < 2; p++) begin
    prof = short_profile();
    prof.start = (p == 0) ? 31'd0 : 31'h7FFF_FFFF;
    prof.slope = 32'd0;
    prof.pd_en = 1'b1;
    prof.tx_mask = 16'(1 << p);
    prof.ret_step = 32'd1;
    write_profile(p, prof);
    for (int i = 0; i < PdEntries; i++) begin
      apb_write(WinPd + ApbAddrW'(4 * (2048 + 256 * p + i)),
                (p == 0) ? 32'(-100_000 + 7 * i) : 32'(100_000 - 5 * i));
    end
  end
  apb_write(RegPdSwap, 32'h3);
  wait_clk(4);
  apb_read(RegPdStatus, status);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_chirp(1, 16'd0, 8'd0, 8'd1, 3'd1);
  write_pcode(0, 128'h11);
  write_pcode(1, 128'h22);
  write_frame(0, 1, 2, 1);
  apb_write(RegCalAdvance, 32'd5);
  commit();
  arm();
  sync_edge(0);
  wait_frames_done(10_000);
  $display("  model: %0d saturations, %0d clamped moduli", model.range_events, model.clamp_events);
  if (model.range_events == 0) tb_error("no FCW saturation in the model");
  check_flags("after saturated predistortion");
endtask

// Reset, commit a configuration, fill the other table and commit on edge 0 of a PFD cycle
// Both tables then hold the entry, so a later commit never fetches an unwritten one.
task automatic cov_first_commit(input longint apply_delay, output longint commit_clk);
  bit err;
  reset_dut(8);
  cov_short_config(16'h0001, 1, 0);
  commit();
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, 128'h0123_4567);
  wait_pfd(10);
  model.idle_apply_delay = apply_delay;
  apb_write_at_phase(RegCtrl, 32'h4, 4'hF, 0, 2, err);
  commit_clk = apb_last_clk;
endtask

// arm and commit in one write at each clock around the apply of a pending commit
task automatic cov_test_arm_commit_apply();
  localparam int Offsets = 24;
  logic [31:0] value;
  longint commit_clk;
  longint apply_clk;
  longint offset;
  set_watchdog(600_000);
  $display("arm commit apply: find the apply clock of an idle commit");
  apply_clk = -1;
  for (int d = 0; d < Offsets && apply_clk < 0; d++) begin
    cov_first_commit(-1, commit_clk);
    wait_clk(d);
    apb_read(RegCtrl, value);
    if (!value[2]) apply_clk = longint'(apb_last_clk) - commit_clk - 1;
  end
  $display("  idle commit applied %0d clocks after its write", apply_clk);
  if (apply_clk < 0) begin
    tb_error("idle commit never applied");
    return;
  end

  $display("arm commit apply: arm and commit written at each clock");
  for (int d = 0; d < Offsets; d++) begin
    cov_first_commit(apply_clk, commit_clk);
    wait_clk(d);
    apb_write(RegCtrl, 32'h5);
    offset = longint'(apb_last_clk) - commit_clk;
    wait_clk(60);
    apb_read(RegCtrl, value);
    $display("  written %0d clocks after the commit (apply at %0d): arm %b commit %b", offset,
             apply_clk, value[0], value[2]);
    if (value[0] !== 1'b1) tb_error($sformatf("arm clear after arm and commit at %0d", offset));
    if (value[2] !== 1'b0)
      tb_error($sformatf("commit pending after arm and commit at %0d", offset));
    check_flags("after arm and commit");
  end
  cov_expect_hit(CovArmWithCommit, "arm and commit in one write");
endtask

// Sync at each clock around the apply of an idle commit
// The model applies an idle commit at once, so the event scoreboard is off and the test
// tells the configuration of each frame from its TX mask.
task automatic cov_test_sync_apply();
  localparam int Offsets = 30;
  localparam bit [15:0] MaskOld = 16'h00A5;
  localparam bit [15:0] MaskNew = 16'h5A00;
  bit [15:0] seen_mask[Offsets];
  logic [31:0] value;
  longint start;
  int switches;
  int olds;
  bit err;
  set_watchdog(2_000_000);
  $display("sync apply: sync at each clock after an idle commit");
  for (int d = 0; d < Offsets; d++) begin
    reset_dut(8);
    check_evt_en = 1'b1;
    check_mod_en = 1'b1;
    cov_short_config(MaskOld, 1, 0);
    commit();
    arm();
    wait_pfd(4);
    cov_short_config(MaskNew, 1, 0);
    check_evt_en = 1'b0;
    check_mod_en = 1'b0;
    apb_write_at_phase(RegCtrl, 32'h5, 4'hF, 0, 2, err);
    wait_clk(d);
    start_cycles.delete();
    cov_sync_pulse(4);
    wait_pfd(SyncToChirp + MinIdle + 8);
    seen_mask[d] = tx_en;
    start = cov_first_start(last_sync_pfd);
    if (start - last_sync_pfd != SyncToChirp)
      tb_error($sformatf(
               "offset %0d: sync in cycle %0d, first chirp in cycle %0d", d, last_sync_pfd, start));
    wait_frames_done(5_000);
    wait_pfd(10);
    apb_read(RegCtrl, value);
    if (value[2] !== 1'b0) tb_error($sformatf("offset %0d: commit still pending", d));
    apb_read(WinProfActive + ApbAddrW'(ProfTx), value);
    if (value[15:0] !== MaskNew)
      tb_error($sformatf("offset %0d: active TX mask 0x%0h after the frame", d, value[15:0]));
    $display("  sync %0d clocks after the commit: frame TX mask 0x%0h", d, seen_mask[d]);
    if (seen_mask[d] !== MaskOld && seen_mask[d] !== MaskNew)
      tb_error($sformatf("offset %0d: TX mask 0x%0h in the ramp", d, seen_mask[d]));
  end
  check_evt_en = 1'b1;
  check_mod_en = 1'b1;

  // Early syncs run the old configuration, late ones the new, with one change between
  switches = 0;
  olds = 0;
  for (int d = 0; d < Offsets; d++) begin
    if (seen_mask[d] === MaskOld) olds++;
    if (d > 0 && seen_mask[d] !== seen_mask[d-1]) switches++;
  end
  if (seen_mask[0] !== MaskOld) tb_error("a sync right after the commit ran the new configuration");
  if (seen_mask[Offsets-1] !== MaskNew) tb_error("a late sync ran the old configuration");
  if (switches != 1)
    tb_error($sformatf("the configuration changed %0d times over the offsets", switches));
  $display("  %0d offsets ran the old configuration", olds);
endtask

`ifdef IMF_TB_NO_PLANT
task automatic cov_cal_dispatch(input string name);
  tb_error($sformatf("test %s needs the plant models", name));
endtask
`else
task automatic cov_cal_dispatch(input string name);
  if (name == "cov_cal_limits") cov_test_cal_limits();
  else if (name == "cov_cal_positive_limits") cov_test_cal_positive_limits();
  else if (name == "cov_beat_origin") cov_test_beat_origin();
  else if (name == "cov_update_stops") cov_test_update_stops();
  else if (name == "cov_engine_swap") cov_test_engine_swap();
  else cov_test_cal_retarget_update();
endtask

// Calibration pushed to the limits of its arithmetic
// The engine is frozen throughout, so it never writes a bank and the modulus scoreboard stays on.
task automatic cov_test_cal_limits();
  localparam longint BeatOffset = longint'(1) << 28;
  localparam int unsigned CalProfileTx = 16'h0001;
  tb_profile_t prof;
  logic [31:0] status;
  logic [31:0] value;
  longint nominal;
  longint expected_mean;
  longint mean_error;
  int passes;
  set_watchdog(3_000_000);
  $display("cal limits: frozen engine, slope error far beyond the table range");

  // Profile with a step that puts the first ramp cycles on far apart nodes
  prof = recipe_profile();
  prof.idle = 16'd200;
  prof.ramp = 16'd512;
  prof.ret = 16'd32;
  prof.adc_start = 16'd64;
  prof.adc_len = 16'd416;
  prof.pd_en = 1'b1;
  prof.pd_step = 32'h4000_0000;
  prof.tx_mask = CalProfileTx;
  prof.ret_step = ret_step_for(prof);
  write_profile(0, prof);
  for (int i = 0; i < PdEntries; i++) apb_write(WinPd + ApbAddrW'(4 * (2048 + i)), 32'd0);
  apb_write(RegPdSwap, 32'h1);
  wait_clk(4);
  for (int i = 0; i < PdEntries; i++) apb_write(WinPd + ApbAddrW'(4 * i), 32'd0);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, '0);
  write_frame(0, 0, 400, 1);
  apb_write(RegCalAdvance, 32'd0);
  commit();

  nominal = u_beat.beat_nom(RecipeSlope);
  apb_write(RegMonLatency, 32'(u_beat.mon_latency()));
  apb_write(RegMonCfg, {8'd0, 8'd8, 16'd512});
  apb_write(RegCalScale, 32'h7FFF);
  apb_write(RegCalBeatNom, 32'(nominal + BeatOffset));
  apb_write(RegCalConvThr, 32'd1000);
  apb_write(RegCalMinSamples, 32'd64);
  beat_enable = 1'b1;
  arm();
  sync_edge(0);
  cov_wait_chirps(2);

  // A bus swap pending when calibration starts applies during its first pass
  wait_pfd(100);
  apb_write(RegPdSwap, 32'h1);
  apb_write(RegCalCtrl, cov_cal_ctrl(1'b1, 8'd0));
  cov_wait_passes(1, 6, passes);

  // Slope error high, then low, over passes of 48 chirps
  for (int sign = 0; sign < 2; sign++) begin
    apb_write(RegCalBeatNom, 32'((sign == 0) ? nominal + BeatOffset : nominal - BeatOffset));
    apb_write(RegCalCtrl, cov_cal_ctrl(1'b1, 8'd48));
    cov_wait_passes(passes + 2, 100, passes);
    apb_read(RegCalMean, value);
    apb_read(RegCalStatus, status);
    expected_mean = ((sign == 0) ? -BeatOffset : BeatOffset) * 4 / 256;
    $display("  beat offset %s: CAL_MEAN %0d, expected about %0d, status 0x%0h",
             (sign == 0) ? "high" : "low", $signed(value), expected_mean, status[5:0]);
    mean_error = longint'($signed(value)) - expected_mean;
    if (mean_error < 0) mean_error = -mean_error;
    if (mean_error * 50 > BeatOffset * 4 / 256)
      tb_error("CAL_MEAN more than 2% off the slope error");
    if (status[5:4] != CalResNone) tb_error("a frozen pass reported a result");
    if (status[1]) tb_error("previous-valid set by a frozen pass");
  end
  apb_read(RegFlags, value);
  if (value[5]) tb_error("converged flag set by passes far above the threshold");
  if (value[4]) tb_error("diverged flag set by frozen passes");
  if (!value[7]) tb_error("pass-done flag clear after passes");

  // Silence the monitor: an empty pass is discarded even with no minimum count
  apb_write(RegCalMinSamples, 32'd0);
  apb_write(RegMonCfg, {8'd0, 8'd2, 16'hFFFF});
  apb_write(RegCalCtrl, cov_cal_ctrl(1'b1, 8'd2));
  cov_wait_passes(passes + 2, 8, passes);
  apb_read(RegCalStatus, status);
  apb_read(RegCalRms, value);
  $display("  empty pass: status 0x%0h, CAL_RMS %0d", status[5:0], value[17:0]);
  if (status[5:4] != CalResDiscarded) tb_error("an empty frozen pass was not discarded");

  // With the minimum count back the silent pass is discarded
  apb_write(RegCalMinSamples, 32'd64);
  cov_wait_passes(passes + 2, 8, passes);
  apb_read(RegCalStatus, status);
  if (status[5:4] != CalResDiscarded) tb_error("a silent pass was not discarded");
  cov_expect_hit(CovCalDiscarded, "discarded pass");

  // One update from the saturated error, which drives every written node to the table limit
  // The engine now writes the bank, which the model leaves out.
  check_mod_en = 1'b0;
  apb_write(RegMonCfg, {8'd0, 8'd8, 16'd512});
  apb_write(RegCalCtrl, {8'd0, 8'd4, 4'd0, 4'd0, 8'd1});
  cov_wait_passes(passes + 2, 12, passes);
  apb_read(RegCalStatus, status);
  $display("  unfrozen pass: status 0x%0h", status[5:0]);
  if (status[5:4] != CalResUpdated) tb_error("an unfrozen pass after frozen ones did not update");
  apb_write(RegCalCtrl, cov_cal_ctrl(1'b0, 8'd2));
  beat_enable = 1'b0;
endtask

// Positive node sums past the accumulator limit and an update below the table limit
// A step of 32 nodes per PFD cycle gives each ramp sample a weight of up to 2^27 on one node,
// so a node hit in 16 chirps of a pass saturates its sum. An expected advance above the plant,
// the largest fraction, so that c > 0, and a negative CAL_SCALE make every binned e positive.
// The active table is at the lower limit, so U saturates on every node with G > 0 and equals
// the limit where G = 0, and the smoothed table is the limit.
task automatic cov_test_cal_positive_limits();
  localparam longint BeatOffset = longint'(1) << 28;
  localparam int unsigned Chirps = 128;
  localparam int TableMin = -(1 << (PdW - 1));
  localparam int MeanLimit = -int'(BeatOffset * 4 / 256 / 2);
  tb_profile_t prof;
  logic [31:0] status;
  logic [31:0] sel_before;
  logic [31:0] sel_after;
  logic [31:0] value;
  longint nominal;
  int passes;
  int wrong;
  set_watchdog(1_500_000);
  $display("cal positive limits: node sums above the accumulator range, update below the table");

  // Short ramp with 241-cycle chirps, so the sampling phase moves by one cycle per chirp
  prof = recipe_profile();
  prof.idle = 16'd160;
  prof.ramp = 16'd64;
  prof.ret = 16'd17;
  prof.adc_start = 16'd8;
  prof.adc_len = 16'd48;
  prof.pd_en = 1'b1;
  prof.pd_step = 32'h2000_0000;
  prof.tx_mask = 16'h0001;
  prof.ret_step = ret_step_for(prof);
  write_profile(0, prof);

  // Active bank at the lower limit, shadow bank away from it
  for (int i = 0; i < PdEntries; i++) apb_write(WinPd + ApbAddrW'(4 * (2048 + i)), 32'(TableMin));
  apb_write(RegPdSwap, 32'h1);
  wait_clk(4);
  for (int i = 0; i < PdEntries; i++) apb_write(WinPd + ApbAddrW'(4 * i), 32'(1000 + 37 * i));
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, '0);
  write_frame(0, 0, Chirps + 8, 1);
  apb_write(RegCalAdvance, 32'd0);
  commit();
  apb_read(RegPdStatus, sel_before);
  $display("  PD_STATUS before the pass 0x%0h", sel_before[15:0]);
  if (sel_before[0] !== 1'b1) tb_error("bank 1 of profile 0 not active after the bus swap");

  // Expected advance above the plant, largest fraction, negative scale
  nominal = u_beat.beat_nom(RecipeSlope);
  apb_write(RegMonLatency, 32'((15 << 8) | u_beat.mon_latency()));
  apb_write(RegMonCfg, {8'd0, 8'd8, 16'd512});
  apb_write(RegCalScale, 32'h8000);
  apb_write(RegCalBeatNom, 32'(nominal + BeatOffset));
  apb_write(RegCalConvThr, 32'd1000);
  apb_write(RegCalMinSamples, 32'd64);

  // The engine writes the bank, which the model leaves out
  check_mod_en = 1'b0;
  beat_enable  = 1'b1;
  apb_write(RegCalCtrl, {8'd0, 8'(Chirps), 4'd0, 4'd0, 8'h01});
  arm();
  sync_edge(0);
  cov_wait_passes(1, Chirps + 4, passes);
  apb_read(RegCalStatus, status);
  apb_read(RegCalMean, value);
  $display("  pass of %0d chirps: status 0x%0h, CAL_MEAN %0d", Chirps, status[5:0], $signed(value));
  if (status[5:4] != CalResUpdated) tb_error("the first pass did not update");
  if ($signed(value) > MeanLimit)
    tb_error("CAL_MEAN not below half the slope error of the beat offset");

  // The update swap applies at a chirp start of the running frame
  cov_wait_chirps(2);
  wait_clk(10);
  apb_read(RegPdStatus, sel_after);
  $display("  PD_STATUS after the update 0x%0h", sel_after[15:0]);
  if (sel_after[0] === sel_before[0]) tb_error("update swap not applied");
  if (sel_after[8] !== 1'b0) tb_error("update swap still pending");
  apb_read(RegFlags, value);
  if (value[4]) tb_error("diverged flag after the first pass");

  // Every node of the new active bank is the lower limit
  wrong = 0;
  for (int i = 0; i < PdEntries; i++) begin
    apb_read(WinPd + ApbAddrW'(4 * (2048 * int'(sel_after[0]) + i)), value);
    if ($signed(value) != TableMin) begin
      if (wrong < 8)
        tb_error($sformatf(
                 "node %0d after the update: %0d, expected %0d", i, $signed(value), TableMin));
      wrong++;
    end
  end
  $display("  %0d of %0d nodes off the lower limit", wrong, PdEntries);
  if (wrong == 0) $display("  all nodes at the lower limit %0d", TableMin);
  apb_write(RegCalCtrl, 32'h0);
  beat_enable = 1'b0;
  wait_frames_done(5_000);
  disarm();
endtask

// Retarget while the engine updates, with a bus swap of the new profile pending
// Profile 0 is calibrated and profile 1 follows it in the table. A swap of profile 1 requested
// in its chirp stays pending until the next chirp, and the retarget is swept across the update.
task automatic cov_test_cal_retarget_update();
  localparam int Attempts = 12;
  tb_profile_t prof;
  logic [31:0] status;
  logic [31:0] sel_before;
  logic [31:0] value;
  set_watchdog(3_000_000);
  $display("cal retarget update: CAL_CTRL.profile changed at points of the first update");
  for (int a = 0; a < Attempts; a++) begin
    reset_dut(8);
    check_mod_en = 1'b1;
    for (int p = 0; p < 2; p++) begin
      prof = recipe_profile();
      prof.idle = 16'd200;
      prof.ramp = 16'd512;
      prof.ret = 16'd32;
      prof.adc_start = 16'd64;
      prof.adc_len = 16'd416;
      prof.pd_en = (p == 0);
      prof.pd_step = pd_step_for(prof.ramp);
      prof.tx_mask = 16'(1 << p);
      prof.ret_step = ret_step_for(prof);
      write_profile(p, prof);
      for (int i = 0; i < PdEntries; i++) begin
        apb_write(WinPd + ApbAddrW'(4 * (2048 + 256 * p + i)), 32'd0);
      end
    end
    apb_write(RegPdSwap, 32'h3);
    wait_clk(4);
    for (int i = 0; i < PdEntries; i++) apb_write(WinPd + ApbAddrW'(4 * i), 32'd0);
    write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
    write_chirp(1, 16'd0, 8'd0, 8'd0, 3'd1);
    write_pcode(0, '0);
    write_frame(0, 1, 3, 1);
    commit();
    apb_write(RegMonLatency, 32'(u_beat.mon_latency()));
    apb_write(RegCalScale, 32'(u_beat.cal_scale()));
    apb_write(RegCalBeatNom, 32'(u_beat.beat_nom(RecipeSlope)));
    apb_write(RegCalMinSamples, 32'd16);
    apb_write(RegCalCtrl, {8'd0, 8'd1, 4'd0, 4'd4, 8'd0, 8'd1});
    beat_enable  = 1'b1;
    check_mod_en = 1'b0;
    arm();
    sync_edge(0);

    // Profile 1 starts in the output timeline as the pass of profile 0 ends
    cov_wait_chirps(2);
    wait_clk(40 * a);
    apb_read(RegPdStatus, sel_before);
    apb_write(RegPdSwap, 32'h2);
    apb_write(RegCalCtrl, {8'd0, 8'd1, 4'd0, 4'd4, 1'b0, 3'd1, 4'd1});
    apb_read(RegCalStatus, status);
    $display("  retarget %0d clocks into the chirp of profile 1: status 0x%0h", 40 * a,
             status[5:0]);
    cov_wait_chirps(1);
    wait_clk(10);
    apb_read(RegPdStatus, value);
    if (value[1] == sel_before[1]) tb_error("bus swap of profile 1 not applied at the next chirp");
    if (value[9]) tb_error("bus swap of profile 1 still pending after the next chirp start");
    apb_read(RegFlags, value);
    if (value[4]) tb_error("diverged flag after a retarget");
    apb_write(RegCalCtrl, 32'h0);
    beat_enable = 1'b0;
    disarm();
  end
endtask

// A beat circle moved over the origin, with runs of rejected samples
// MON_CFG.min_mag is stepped so that the runs are one sample, a few samples, MON_CFG.max_gap
// samples and longer. A run of four at the recipe's CAL_BEAT_NOM gives the monitor a ramp
// cycle count of 20, whose advance product has a nonzero low carry word. The engine is
// frozen, so the modulus scoreboard stays on.
task automatic cov_test_beat_origin();
  localparam int unsigned MaxGap = 4;
  localparam int unsigned MinMags[3] = '{160, 400, 800};
  int passes;
  int unsigned count;
  set_watchdog(3_000_000);
  $display("beat origin: beat circle through the origin, runs of rejections");
  program_recipe(12, 1);
  apb_write(RegMonLatency, 32'(u_beat.mon_latency()));
  apb_write(RegCalScale, 32'(u_beat.cal_scale()));
  apb_write(RegCalBeatNom, 32'(u_beat.beat_nom(RecipeSlope)));
  apb_write(RegCalMinSamples, 32'd64);
  apb_write(RegMonCfg, {8'd0, 8'(MaxGap), 16'(MinMags[0])});
  apb_write(RegCalCtrl, cov_cal_ctrl(1'b1, 8'd2));
  u_beat.i_offset = 16384.0;
  beat_enable = 1'b1;
  arm();
  sync_edge(0);
  foreach (MinMags[m]) begin
    apb_write(RegMonCfg, {8'd0, 8'(MaxGap), 16'(MinMags[m])});
    cov_wait_chirps(3);
    $display("  min_mag %0d: %0d samples taken, %0d rejected, %0d chirp ends", MinMags[m],
             model.mon.taken, model.mon.rejected, model.mon.ends);
  end
  cov_wait_passes(2, 4, passes);
  apb_write(RegCalCtrl, cov_cal_ctrl(1'b0, 8'd2));
  beat_enable = 1'b0;
  u_beat.i_offset = 0.0;
  wait_frames_done(100_000);
  foreach (model.mon.run_lengths[r]) $display("  runs of %0d accepted after: %0d", r,
                                              model.mon.run_lengths[r]);
  count = model.mon.run_lengths.exists(MaxGap) ? model.mon.run_lengths[MaxGap] : 0;
  if (count == 0) tb_error("no run of max_gap rejections ended by an accepted sample");
  if (!model.mon.run_lengths.exists(1)) tb_error("no single rejection");
  if (model.mon.ends == 0) tb_error("no run longer than max_gap");
  check_flags("after the beat origin runs");
  clear_flags();
  check_flags("after clearing the flags");
endtask

// Events that meet a running table update: disable, freeze, commit, retarget and a write
// of the calibrated profile. The engine writes the bank, which the model leaves out.
task automatic cov_test_update_stops();
  localparam int Stops = 5;
  tb_profile_t prof;
  logic [31:0] value;
  bit met;
  set_watchdog(4_000_000);
  $display("update stops: events written while the engine updates the table");
  for (int stop = 0; stop < Stops; stop++) begin
    reset_dut(8);
    for (int p = 0; p < 2; p++) begin
      prof = recipe_profile();
      prof.idle = 16'd200;
      prof.ramp = 16'd512;
      prof.ret = 16'd32;
      prof.adc_start = 16'd64;
      prof.adc_len = 16'd416;
      prof.pd_en = (p == 0);
      prof.pd_step = pd_step_for(prof.ramp);
      prof.tx_mask = 16'(1 << p);
      prof.ret_step = ret_step_for(prof);
      write_profile(p, prof);
    end
    for (int i = 0; i < PdEntries; i++) apb_write(WinPd + ApbAddrW'(4 * (2048 + i)), 32'd0);
    apb_write(RegPdSwap, 32'h1);
    wait_clk(4);
    for (int i = 0; i < PdEntries; i++) apb_write(WinPd + ApbAddrW'(4 * i), 32'd0);
    write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
    write_chirp(1, 16'd0, 8'd0, 8'd0, 3'd1);
    write_pcode(0, '0);
    write_frame(0, 1, 4, 1);
    commit();
    rewrite_tables();
    apb_write(RegMonLatency, 32'(u_beat.mon_latency()));
    apb_write(RegCalScale, 32'(u_beat.cal_scale()));
    apb_write(RegCalBeatNom, 32'(u_beat.beat_nom(RecipeSlope)));
    apb_write(RegCalMinSamples, 32'd16);
    apb_write(RegCalCtrl, {8'd0, 8'd1, 4'd0, 4'd4, 8'd1});
    beat_enable  = 1'b1;
    check_mod_en = 1'b0;
    arm();
    sync_edge(0);

    // Refused accesses to the calibrated profile, and a write to a bank with a swap pending
    if (stop == 0) begin
      bit err;
      apb_write_err(WinPd + ApbAddrW'(4 * 5), 32'd0, 4'hF, err);
      if (!err) tb_error("a write to a bank owned by the engine completed");
      apb_write_err(RegPdSwap, 32'h1, 4'hF, err);
      if (!err) tb_error("a swap of the calibrated profile completed");
      wait_pfd(SyncToChirp + 8);
      apb_write(RegPdSwap, 32'h2);
      apb_write_err(WinPd + ApbAddrW'(4 * (2048 * int'(!model.pd_sel[1]) + 256 + 5)), 32'd0,
                    4'hF, err);
      if (!err) tb_error("a write to a shadow bank with a swap pending completed");
    end

    // Write the event once the update of the first pass runs
    met = 1'b0;
    while (!met && pfd_count < 20_000) begin
      @(negedge clk);
      met = (peek_update_busy === 1'b1);
    end
    if (!met) begin
      tb_error($sformatf("event %0d: no update started", stop));
      continue;
    end
    case (stop)
      0: apb_write(RegCalCtrl, {8'd0, 8'd1, 4'd0, 4'd4, 8'd0});
      1: apb_write(RegCalCtrl, {8'd0, 8'd1, 4'd0, 4'd4, 8'd3});
      2: apb_write(RegCtrl, {29'd0, 1'b1, 1'b0, 1'b1});
      3: apb_write(RegCalCtrl, {8'd0, 8'd1, 4'd0, 4'd4, 1'b0, 3'd1, 4'd1});
      default: apb_write(WinProfShadow + ProfTx, 32'h0001_0003);
    endcase
    $display("  event %0d written at clock %0d, update running %b", stop, apb_last_clk,
             peek_update_busy);
    wait_frames_done(20_000);
    beat_enable = 1'b0;
    apb_read(RegFlags, value);
    if (value[FlagCalDiv]) tb_error($sformatf("event %0d: diverged flag set", stop));
    apb_write(RegCalCtrl, 32'h0);
    clear_flags();
  end
  check_mod_en = 1'b1;
endtask

// Engine swap requests one and two cycles before, at, and one and two cycles after a lead
// chirp start. Profile 0 is calibrated with one chirp a pass and profile 1 follows it. The
// first run measures the lag from the ramp end of profile 0 to the request, and the idle of
// profile 1 then places the next chirp start around the request.
// Engine swap requests one and two cycles before, at, and one and two cycles after a lead
// chirp start. Profile 0 is calibrated with one chirp a pass and profile 1 follows it. The
// first run measures the lag from the ramp end of profile 0 to the request, and the return of
// profile 0 then places the chirp start of profile 1 around the request.
task automatic cov_test_engine_swap();
  localparam int Targets[6] = '{0, 1, 0, -1, 2, -2};
  tb_profile_t prof;
  longint lag;
  longint request;
  longint ramp_end;
  longint ret;
  bit seen;
  set_watchdog(6_000_000);
  $display("engine swap: swap requests of the engine around a chirp start");
  lag = -1;
  foreach (Targets[a]) begin
    reset_dut(8);
    prof = recipe_profile();
    prof.idle = 16'd200;
    prof.ramp = 16'd512;
    ret = (lag < 0) ? 64 : lag + longint'(Targets[a]);
    prof.ret = 16'(ret);
    prof.adc_start = 16'd64;
    prof.adc_len = 16'd416;
    prof.pd_en = 1'b1;
    prof.pd_step = pd_step_for(prof.ramp);
    prof.tx_mask = 16'h0001;
    prof.ret_step = ret_step_for(prof);
    write_profile(0, prof);
    prof = short_profile();
    prof.tx_mask = 16'h0002;
    write_profile(1, prof);
    for (int i = 0; i < PdEntries; i++) apb_write(WinPd + ApbAddrW'(4 * (2048 + i)), 32'd0);
    apb_write(RegPdSwap, 32'h1);
    wait_clk(4);
    for (int i = 0; i < PdEntries; i++) apb_write(WinPd + ApbAddrW'(4 * i), 32'd0);
    write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
    write_chirp(1, 16'd0, 8'd0, 8'd0, 3'd1);
    write_pcode(0, '0);
    write_frame(0, 1, 3, 1);
    commit();
    apb_write(RegMonLatency, 32'(u_beat.mon_latency()));
    apb_write(RegCalScale, 32'(u_beat.cal_scale()));
    apb_write(RegCalBeatNom, 32'(u_beat.beat_nom(RecipeSlope)));
    apb_write(RegCalMinSamples, 32'd16);
    apb_write(RegCalCtrl, {8'd0, 8'd1, 4'd0, 4'd4, 8'd1});
    beat_enable  = 1'b1;
    check_mod_en = 1'b0;
    arm();
    sync_edge(0);

    // Lead cycle of the first engine request and the ramp end of profile 0 before it
    seen = 1'b0;
    while (!seen && pfd_count < 30_000) begin
      @(negedge clk);
      seen = (peek_engine_swap === 1'b1);
    end
    if (!seen) begin
      tb_error($sformatf("run %0d: no engine swap request", a));
      continue;
    end
    request = current_cycle;
    ramp_end = -1;
    foreach (model.chirp_log[c])
      if (model.chirp_log[c].profile == 0 &&
          model.chirp_log[c].lead_start + model.chirp_log[c].idle_len +
          model.chirp_log[c].ramp_len <= request)
        ramp_end = model.chirp_log[c].lead_start + model.chirp_log[c].idle_len +
            model.chirp_log[c].ramp_len;
    $display("  run %0d: return of profile 0 %0d, request in lead cycle %0d, %0d after the ramp end",
             a, ret, request, request - ramp_end);
    if (lag < 0) lag = request - ramp_end;
    wait_frames_done(40_000);
    beat_enable = 1'b0;
    apb_write(RegCalCtrl, 32'h0);
  end
  check_mod_en = 1'b1;
  $display("  engine requests before %0d, at %0d, after %0d chirp starts",
           cov_swap_hits[CovSourceEngine][CovBeforeStart],
           cov_swap_hits[CovSourceEngine][CovAtStart],
           cov_swap_hits[CovSourceEngine][CovAfterStart]);
  for (int t = CovBeforeStart; t <= CovAfterStart; t++)
    if (cov_swap_hits[CovSourceEngine][t] == 0)
      tb_error($sformatf("no engine request %s a chirp start", cov_timing_e'(t)));
endtask

function automatic logic [31:0] cov_cal_ctrl(bit en, bit [7:0] chirps);
  return {8'd0, chirps, 4'd0, 4'd4, 1'b0, 3'd0, 2'b00, 1'b1, en};
endfunction

task automatic cov_wait_chirps(int unsigned n);
  int unsigned seen;
  seen = 0;
  while (seen < n) begin
    @(negedge clk);
    if (stb_phase == 1 && chirp_start) seen++;
  end
endtask

// Wait for CAL_PASSES to reach a count, within a number of chirps
task automatic cov_wait_passes(int target, int max_chirps, output int passes);
  logic [31:0] value;
  int chirps;
  chirps = 0;
  do begin
    cov_wait_chirps(1);
    chirps++;
    apb_read(RegCalPasses, value);
    passes = int'(value[15:0]);
  end while (passes < target && chirps < max_chirps);
  $display("  %0d passes after %0d chirps", passes, chirps);
  if (passes < target) tb_error($sformatf("only %0d of %0d passes", passes, target));
endtask
`endif
