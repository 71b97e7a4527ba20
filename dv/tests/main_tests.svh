// Top-level tests

task automatic main_test_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "recipe": test_recipe();
    "random_profiles": test_random_profiles(0);
    "random_init": test_random_profiles(1);
    "sync_latency": test_sync_latency();
    "sync_midframe": test_sync_midframe();
    "frame_count": test_frame_count();
    "min_clamp": test_min_clamp();
    "mod_boundary": test_mod_boundary();
    "frac_zero": test_frac_zero();
    "dither": test_dither();
    "commit_midframe": test_commit_midframe();
    "commit_sync": test_commit_sync();
    "arm_commit": test_arm_commit();
    "arm_before_commit": test_arm_before_commit();
    "pcode": test_pcode();
    "apb_random": test_apb_random();
    "loops_max": test_loops_max();
    "reset_midframe": test_reset_midframe();
    "pd_banks": test_pd_banks(0);
    "pd_swap_start": test_pd_banks(1);
    "write_timing": test_write_timing();
    "commit_window": test_commit_window();
    "arm_apply": test_arm_apply();
    default: found = 1'b0;
  endcase
endtask

// Random profile within the modulus limits
function automatic tb_profile_t random_profile(int unsigned kind);
  tb_profile_t prof;
  int signed   slope;
  prof.start = {7'(rnd_range(119, 126)), 24'(rnd())};
  case (kind % 3)
    0: slope = int'(rnd_range(1, 32'h0040_0000));
    1: slope = -int'(rnd_range(1, 32'h0040_0000));
    default: slope = 0;
  endcase
  prof.slope = 32'(slope);
  prof.idle = 16'(rnd_range(40, 200));
  prof.ramp = 16'(rnd_range(50, 400));
  prof.ret = 16'(rnd_range(4, 40));
  prof.adc_start = 16'(rnd_range(0, 300));
  prof.adc_len = 16'(rnd_range(0, 300));
  prof.tx_mask = 16'(rnd());
  prof.pd_en = 1'b0;
  prof.pd_step = pd_step_for(prof.ramp);
  prof.ret_step = (rnd() % 4 == 0) ? 32'(rnd_range(0, 32'h0100_0000)) : ret_step_for(prof);
  return prof;
endfunction

function automatic bit [PcodeW-1:0] random_pcode();
  bit [PcodeW-1:0] words;
  for (int w = 0; w < 4; w++) words[32*w+:32] = rnd();
  return words;
endfunction

// Run frames on sync pulses at random edges
task automatic run_frames(int unsigned frames, longint unsigned max_pfd);
  for (int f = 0; f < frames; f++) begin
    sync_edge(rnd() % ClocksPerPfd);
    $display("  frame %0d: sync in cycle %0d", f, last_sync_pfd);
    wait_frames_done(max_pfd);
  end
endtask

task automatic expect_equal(string what, longint seen, longint expected);
  if (seen != expected) tb_error($sformatf("%s: %0d, expected %0d", what, seen, expected));
endtask

// Recipe profile, short frame
task automatic test_recipe();
  logic [31:0] value;
  tb_profile_t prof;
  set_watchdog(200_000);
  $display("recipe: programming profile 0");
  program_recipe(2, 1);
  prof = recipe_profile();
  expect_equal("recipe start word", model.start_word(0),
               (longint'(118) << 32) + (longint'(24'hC00000) << 8));
  arm();
  run_frames(1, 40_000);
  expect_equal("frames started", model.frame_starts, 1);
  expect_equal("chirps started", model.chirp_starts, 2);
  apb_read(RegFrameCtr, value);
  apb_read(RegChirpCtr, value);
  apb_read(RegCtrl, value);
  if (value[0] !== 1'b0) tb_error("CTRL.arm still set after FRAME_COUNT frames");
  apb_read(RegStatus, value);
  check_flags("recipe end");
endtask

// Random profiles and chirp tables
task automatic test_random_profiles(bit short_run);
  int unsigned profiles;
  int unsigned entries;
  int unsigned first;
  int unsigned loops;
  int unsigned frames;
  tb_profile_t prof;
  set_watchdog(3_000_000);
  profiles = short_run ? 2 : rnd_range(1, NumProfiles);
  entries = short_run ? 2 : rnd_range(1, 6);
  first = rnd_range(0, NumChirps - entries);
  loops = short_run ? 1 : rnd_range(1, 3);
  frames = short_run ? 1 : rnd_range(2, 3);
  $display("random profiles: %0d profiles, entries %0d..%0d, %0d loops, %0d frames", profiles,
           first, first + entries - 1, loops, frames);
  for (int p = 0; p < profiles; p++) begin
    prof = random_profile(rnd());
    $display("  profile %0d: start 0x%0h slope %0d idle %0d ramp %0d return %0d", p, prof.start,
             $signed(prof.slope), prof.idle, prof.ramp, prof.ret);
    write_profile(p, prof);
  end
  for (int j = 0; j < entries; j++) begin
    bit [7:0] code;
    code = 8'(rnd());
    write_pcode(code, random_pcode());
    write_chirp(first + j, 16'($signed(rnd_range(0, 16'hFFFF)) >>> 2), 8'(rnd()), code,
                3'(rnd_range(0, profiles - 1)));
  end
  write_frame(first, first + entries - 1, loops, 0);
  apb_write(RegCalAdvance, 32'(rnd_range(0, 63)));
  apb_write(RegMashCtrl, 32'(rnd() % 2));
  apb_write(RegMashSeed, rnd());
  commit();
  arm();
  run_frames(frames, 200_000);
  disarm();
  check_flags("random profiles end");
endtask

// Sync to first chirp start over 1,000 frames
task automatic test_sync_latency();
  longint unsigned count[ClocksPerPfd];
  real sum[ClocksPerPfd];
  real sum_sq[ClocksPerPfd];
  real total;
  real total_sq;
  longint latency;
  int frames;
  tb_profile_t prof;
  set_watchdog(1_500_000);
  frames = 1000;
  prof   = short_profile();
  write_profile(0, prof);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, random_pcode());
  write_frame(0, 0, 1, 0);
  commit();
  arm();
  total = 0.0;
  total_sq = 0.0;
  foreach (count[e]) begin
    count[e] = 0;
    sum[e] = 0.0;
    sum_sq[e] = 0.0;
  end
  for (int f = 0; f < frames; f++) begin
    int unsigned edge_index;
    edge_index = f % ClocksPerPfd;
    start_cycles.delete();
    sync_edge(edge_index);
    wait_frames_done(1000);
    latency = -1;
    foreach (start_cycles[i])
    if (latency < 0 && start_cycles[i] >= last_sync_pfd) latency = start_cycles[i] - last_sync_pfd;
    if (latency != SyncToChirp)
      tb_error($sformatf(
               "frame %0d: sync in cycle %0d on edge %0d, first chirp after %0d cycles",
               f,
               last_sync_pfd,
               edge_index,
               latency
               ));
    count[edge_index]++;
    sum[edge_index] += real'(latency);
    sum_sq[edge_index] += real'(latency) * real'(latency);
    total += real'(latency);
    total_sq += real'(latency) * real'(latency);
    if (f % 100 == 99) $display("  %0d frames", f + 1);
  end
  for (int e = 0; e < ClocksPerPfd; e++)
    $display(
        "  edge %0d: %0d frames, mean %0.3f, variance %0.6f",
        e,
        count[e],
        sum[e] / count[e],
        sum_sq[e] / count[e] - (sum[e] / count[e]) ** 2
    );
  $display("  all: mean %0.3f, variance %0.6f", total / frames,
           total_sq / frames - (total / frames) ** 2);
  if (total_sq / frames - (total / frames) ** 2 != 0.0) tb_error("sync latency varies");
  expect_equal("frames started", model.frame_starts, frames);
  disarm();
endtask

// Sync during a frame is ignored and flagged
task automatic test_sync_midframe();
  tb_profile_t prof;
  set_watchdog(400_000);
  prof = short_profile();
  write_profile(0, prof);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, random_pcode());
  write_frame(0, 0, 4, 0);
  commit();
  arm();
  sync_edge(0);
  $display("sync midframe: frame started by sync in cycle %0d", last_sync_pfd);
  wait_pfd(6);
  sync_edge(2);
  $display("  sync before the first chirp in cycle %0d", last_sync_pfd);
  wait_pfd(200);
  sync_edge(1);
  $display("  sync in the ramp in cycle %0d", last_sync_pfd);
  wait_frames_done(2000);
  expect_equal("frames started", model.frame_starts, 1);
  if (!model.flags[FlagSyncFrame]) tb_error("model did not flag the sync during the frame");
  check_flags("after mid-frame sync");
  clear_flags();
  check_flags("after clearing");
  disarm();
  sync_edge(0);
  wait_pfd(40);
  expect_equal("frames started while disarmed", model.frame_starts, 1);
  check_flags("after sync while disarmed");

  $display("  sync in a frame after arm was cleared");
  arm();
  sync_edge(0);
  wait_pfd(100);
  disarm();
  sync_edge(2);
  $display("  sync in cycle %0d with arm clear", last_sync_pfd);
  wait_frames_done(2000);
  expect_equal("frames started", model.frame_starts, 2);
  if (!model.flags[FlagSyncFrame]) tb_error("model did not flag the sync in the disarmed frame");
  check_flags("after sync in a disarmed frame");
endtask

// FRAME_COUNT frames per arm, then disarm
task automatic test_frame_count();
  logic [31:0] value;
  tb_profile_t prof;
  set_watchdog(600_000);
  prof = short_profile();
  write_profile(0, prof);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, random_pcode());
  write_frame(0, 0, 2, 3);
  commit();
  arm();
  $display("frame count: four syncs with FRAME_COUNT 3, arm written again after two");
  run_frames(2, 2000);
  arm();
  sync_edge(0);
  $display("  frame 2: sync in cycle %0d", last_sync_pfd);
  while (model.lead_running || model.frame_pending) wait_pfd(1);
  $display("  last frame ended in lead cycle %0d, output busy to %0d", model.lead_end,
           model.out_busy_end);
  apb_read(RegCtrl, value);
  if (value[0] !== 1'b1)
    tb_error("CTRL.arm cleared before the last frame ended in the output timeline");
  while (pfd_count < model.lead_end + 4) wait_pfd(1);
  sync_edge(0);
  $display("  sync in cycle %0d before the output end", last_sync_pfd);
  if (last_sync_pfd > model.out_busy_end - 2) tb_error("sync missed the output-busy window");
  if (!model.flags[FlagSyncFrame]) tb_error("model did not flag the sync before the output end");
  wait_frames_done(2000);
  run_frames(1, 2000);
  expect_equal("frames started", model.frame_starts, 3);
  apb_read(RegCtrl, value);
  if (value[0] !== 1'b0) tb_error("CTRL.arm still set after three frames");
  apb_read(RegFrameCtr, value);
  check_flags("after counted frames");
  clear_flags();

  $display("  FRAME_COUNT 0: run until disarmed");
  apb_write(RegFrameCount, 32'd0);
  rewrite_tables();
  commit();
  arm();
  run_frames(2, 2000);
  sync_edge(1);
  wait_pfd(100);
  disarm();
  wait_frames_done(2000);
  sync_edge(0);
  wait_pfd(60);
  expect_equal("frames started", model.frame_starts, 6);
  apb_read(RegFrameCtr, value);
  apb_read(RegChirpCtr, value);
  check_flags("after disarm");
endtask

// Minimum lengths and configuration flag
task automatic test_min_clamp();
  tb_profile_t prof;
  set_watchdog(600_000);
  prof = short_profile();
  prof.idle = 16'd60;
  write_profile(0, prof);
  prof.idle = 16'd10;
  prof.ramp = 16'd20;
  prof.ret = 16'd2;
  prof.ret_step = ret_step_for(prof);
  write_profile(1, prof);
  prof.idle = 16'd0;
  prof.ramp = 16'd100;
  prof.ret = 16'd0;
  prof.ret_step = ret_step_for(prof);
  write_profile(2, prof);
  write_chirp(0, 16'd0, 8'd10, 8'd0, 3'd0);
  write_chirp(1, 16'h0100, 8'd0, 8'd1, 3'd1);
  write_chirp(2, 16'hFF00, 8'd63, 8'd2, 3'd2);
  for (int j = 0; j < 3; j++) write_pcode(j, random_pcode());
  write_frame(0, 0, 2, 0);
  commit();
  arm();
  $display("min clamp: entry 0 alone needs no clamp");
  run_frames(1, 2000);
  check_flags("no clamp");

  $display("  entries 0 to 2 with clamped lengths");
  write_frame(0, 2, 2, 0);
  rewrite_tables();
  commit();
  run_frames(1, 4000);
  if (!model.flags[FlagConfig]) tb_error("model did not flag the clamped chirp");
  check_flags("clamped chirps");
  clear_flags();

  $display("  last below first and zero loops");
  write_chirp(2, 16'hFF00, 8'd63, 8'd2, 3'd2);
  write_chirp(1, 16'h0100, 8'd0, 8'd1, 3'd1);
  write_pcode(2, random_pcode());
  write_pcode(1, random_pcode());
  write_frame(2, 1, 0, 0);
  apb_write(RegCalAdvance, 32'd0);
  rewrite_tables();
  commit();
  check_flags("after commit of last below first");
  run_frames(1, 4000);
  expect_equal("chirps in the last frame", model.chirp_ctr, 1);
  disarm();
endtask

// Ramps across integer N near the modulus limits, and FCW saturation
task automatic test_mod_boundary();
  tb_profile_t prof;
  set_watchdog(800_000);
  prof = short_profile();
  prof.ramp = 16'd200;
  prof.pd_step = pd_step_for(prof.ramp);

  prof.start = {7'd115, 24'h100000};
  prof.slope = -32'sd4_300_000;
  prof.ret_step = ret_step_for(prof);
  write_profile(0, prof);

  prof.start = {7'd123, 24'hF00000};
  prof.slope = 32'sd4_300_000;
  prof.ret_step = ret_step_for(prof);
  write_profile(1, prof);

  prof.start = {7'd127, 24'hFFFF00};
  prof.slope = 32'sd4_300_000;
  prof.ret_step = 32'hFFFF_FFFF;
  write_profile(2, prof);

  prof.start = {7'd0, 24'h000100};
  prof.slope = -32'sd4_300_000;
  write_profile(3, prof);

  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_chirp(1, 16'd0, 8'd5, 8'd0, 3'd1);
  write_chirp(2, 16'h7FFF, 8'd0, 8'd0, 3'd2);
  write_chirp(3, 16'h8000, 8'd0, 8'd0, 3'd3);
  write_pcode(0, random_pcode());
  write_frame(0, 1, 1, 0);
  apb_write(RegModLimits, {16'd0, 8'd124, 8'd115});
  commit();
  clear_flags();
  arm();
  $display("mod boundary: crossings below 115 and above 124");
  run_frames(1, 4000);
  $display("  model clamps %0d", model.clamp_events);
  if (model.clamp_events == 0) tb_error("model saw no clamped modulus");
  check_flags("after crossings");
  clear_flags();

  $display("  FCW saturation at both ends");
  write_frame(2, 3, 1, 0);
  rewrite_tables();
  commit();
  run_frames(1, 4000);
  if (model.range_events == 0) tb_error("model saw no FCW saturation");
  check_flags("after saturation");
  clear_flags();

  $display("  wider limits 100 to 140 with dither");
  apb_write(RegModLimits, {16'd0, 8'd140, 8'd100});
  apb_write(RegMashCtrl, 32'd1);
  write_frame(0, 1, 1, 0);
  rewrite_tables();
  commit();
  run_frames(1, 4000);
  check_flags("after wide limits");
  disarm();
endtask

// Integer N with dither off
task automatic test_frac_zero();
  tb_profile_t prof;
  longint sum;
  longint low;
  longint high;
  longint first_cycle;
  longint unsigned off_n;
  longint unsigned sampled;
  bit done;
  bit err;
  set_watchdog(600_000);
  prof = short_profile();
  prof.start = {7'd121, 24'd0};
  prof.slope = 32'd0;
  prof.ramp = 16'd300;

  $display("frac zero: PARK N 121 from lead cycle 0, accumulators zero");
  @(negedge clk);
  #1;
  reset_assert();
  repeat (8) @(negedge clk);
  while (stb_phase != 1) @(negedge clk);
  reset_release();
  apb_setup_now = 1'b1;
  apb_write_err(RegPark, {1'b0, 7'd121, 24'd0}, 4'hF, err);
  if (apb_last_cycle != 0 || apb_last_edge != 0)
    tb_error($sformatf(
             "PARK write completed in lead %0d edge %0d, not on PFD edge 0",
             apb_last_cycle,
             apb_last_edge
             ));
  off_n = 0;
  sampled = 0;
  done = 1'b0;
  fork
    begin
      write_profile(0, prof);
      write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
      write_pcode(0, random_pcode());
      write_frame(0, 0, 3, 0);
      commit();
      arm();
      run_frames(1, 4000);
      done = 1'b1;
    end
    begin
      while (pfd_count < LeadD) wait_pfd(1);
      while (!done) begin
        sampled++;
        if (div_mod !== 8'd121) off_n++;
        wait_pfd(1);
      end
    end
  join
  $display("  %0d of %0d cycles from PFD cycle 8 with a modulus other than N", off_n, sampled);
  if (off_n != 0) tb_error($sformatf("modulus left N on %0d cycles with zero accumulators", off_n));
  disarm();

  $display("frac zero: residues of fraction 0x123456, then N 121");
  apb_write(RegPark, {1'b0, 7'd121, 24'h123456});
  wait_pfd(50);
  apb_write_at_phase(RegPark, {1'b0, 7'd121, 24'd0}, 4'hF, 1, 2, err);
  first_cycle = apb_last_cycle + 1 + (LeadD - 1);
  sum = 0;
  low = 0;
  high = 0;
  done = 1'b0;
  fork
    begin
      rewrite_tables();
      commit();
      arm();
      run_frames(1, 4000);
      done = 1'b1;
    end
    begin
      while (longint'(pfd_count) < first_cycle + 1) wait_pfd(1);
      if (longint'(pfd_count) != first_cycle + 1) tb_error("residue sum started late");
      while (!done) begin
        sum += longint'(div_mod) - 121;
        if (sum < low) low = sum;
        if (sum > high) high = sum;
        wait_pfd(1);
      end
    end
  join
  $display("  running sum of (modulus - N) from cycle %0d: final %0d, range %0d to %0d",
           first_cycle, sum, low, high);
  if (low < -3 || high > 3)
    tb_error($sformatf("running sum of (modulus - N) left -3..3: %0d to %0d", low, high));
  disarm();
endtask

// Dither on, bit-exact stream
task automatic test_dither();
  tb_profile_t prof;
  set_watchdog(600_000);
  prof = random_profile(0);
  prof.ramp = 16'd500;
  prof.ret_step = ret_step_for(prof);
  write_profile(0, prof);
  prof = random_profile(1);
  write_profile(1, prof);
  write_chirp(0, 16'h1234, 8'd3, 8'd0, 3'd0);
  write_chirp(1, 16'hF000, 8'd0, 8'd0, 3'd1);
  write_pcode(0, random_pcode());
  write_frame(0, 1, 2, 0);
  apb_write(RegMashSeed, 32'(rnd_range(1, 32'h7F_FFFF)));
  apb_write(RegMashCtrl, 32'd1);
  commit();
  arm();
  $display("dither: seeded stream");
  run_frames(1, 8000);
  $display("  seed zero");
  apb_write(RegMashSeed, 32'd0);
  run_frames(1, 8000);
  $display("  dither off mid-run");
  apb_write(RegMashCtrl, 32'd0);
  wait_pfd(50);
  apb_write(RegMashCtrl, 32'd1);
  run_frames(1, 8000);
  disarm();
endtask

// Write a full configuration into the shadow side
task automatic write_config(int unsigned entries, int unsigned loops, int unsigned count);
  tb_profile_t prof;
  for (int p = 0; p < 2; p++) begin
    prof = short_profile();
    prof.start = {7'(rnd_range(119, 126)), 24'(rnd())};
    prof.slope = 32'($signed(rnd_range(0, 32'h0060_0000)) - 32'sh0030_0000);
    prof.idle = 16'(rnd_range(64, 120));
    prof.ramp = 16'(rnd_range(64, 200));
    prof.tx_mask = 16'(rnd());
    prof.ret_step = ret_step_for(prof);
    write_profile(p, prof);
  end
  for (int j = 0; j < entries; j++) begin
    write_chirp(j, 16'(rnd()) >>> 3, 8'(rnd() % 16), 8'(j), 3'(j % 2));
    write_pcode(j, random_pcode());
  end
  write_frame(0, entries - 1, loops, count);
  apb_write(RegCalAdvance, 32'(rnd_range(0, 63)));
endtask

// Commit under continuous frames
task automatic test_commit_midframe();
  logic [31:0] value;
  bit err;
  set_watchdog(800_000);
  write_config(3, 2, 0);
  commit();
  arm();
  $display("commit midframe: frame on configuration A");
  sync_edge(0);
  wait_pfd(150);
  write_config(3, 1, 0);
  apb_write(RegCtrl, 32'h5);
  $display("  commit pending in cycle %0d", current_cycle);
  wait_clk(60);
  apb_read(RegCtrl, value);
  if (value[2] !== 1'b1) tb_error("CTRL.commit does not read 1 while pending");
  apb_write_err(WinProfShadow + ProfSlope, 32'h1234, 4'hF, err);
  apb_write_err(RegFrameLoops, 32'd7, 4'hF, err);
  apb_write_err(WinChirp + 4, 32'd1, 4'hF, err);
  apb_write_err(WinPcode + 12, 32'd1, 4'hF, err);
  apb_write_err(RegCalAdvance, 32'd1, 4'hF, err);
  $display("  staging words while pending");
  apb_write_err(WinChirp + 16'h28, 32'h00AB_0123, 4'hF, err);
  if (!err) tb_error("chirp staging word accepted while a commit is pending");
  for (int w = 0; w < 3; w++) begin
    apb_write_err(WinPcode + 16'h50 + ApbAddrW'(4 * w), 32'h5A5A_0000 + w, 4'hF, err);
    if (!err) tb_error($sformatf("phase-code staging word %0d accepted while pending", w));
  end
  $display("  second commit write while pending");
  apb_write(RegCtrl, {29'd0, 1'b1, model.sync_src, model.arm});
  apb_read(RegCtrl, value);
  if (value[2] !== 1'b1) tb_error("CTRL.commit does not read 1 after the merged commit");
  wait_frames_done(20_000);
  $display("  next frame on configuration B");
  run_frames(2, 20_000);
  for (int w = 0; w < 8; w++) apb_read(WinProfActive + ApbAddrW'(4 * w), value);
  $display("  last words alone use the staging registers of before the commit");
  apb_write(WinChirp + 16'h2C, 32'd1);
  apb_read(WinChirp + 16'h28, value);
  apb_write(WinPcode + 16'h5C, 32'h1234_5678);
  for (int w = 0; w < 3; w++) apb_read(WinPcode + 16'h50 + ApbAddrW'(4 * w), value);
  disarm();
endtask

// Commit and sync in one clock, and sync one clock before
task automatic test_commit_sync();
  set_watchdog(800_000);
  write_config(2, 1, 0);
  commit();
  arm();
  for (int lead = 0; lead < 2; lead++) begin
    write_config(2, 1, 0);
    $display("commit sync: sync %0d clocks before the commit completes", lead);
    sync_pin = 1'b0;
    fork
      apb_write(RegCtrl, 32'h5);
      begin
        repeat (3 - lead) @(negedge clk);
        sync_pin = 1'b1;
        last_sync_pfd = (stb_phase == 0) ? longint'(pfd_count) : longint'(pfd_count) - 1;
        repeat (4) @(negedge clk);
        sync_pin = 1'b0;
      end
    join
    if (model.frame_starts + (model.frame_pending ? 1 : 0) != lead + 1 && !model.lead_busy())
      tb_error("model did not start a frame on the sync");
    if (!model.commit_pending) tb_error("model applied the commit before the frame");
    wait_frames_done(20_000);
    run_frames(1, 20_000);
  end
  disarm();
endtask

// arm and commit in one write
task automatic test_arm_commit();
  logic [31:0] value;
  set_watchdog(400_000);
  write_config(2, 2, 0);
  $display("arm commit: one write after reset");
  apb_write(RegCtrl, 32'h5);
  wait_clk(60);
  apb_read(RegCtrl, value);
  if (value[0] !== 1'b1) tb_error("CTRL.arm not set by arm with commit");
  run_frames(2, 20_000);
  check_flags("after arm with commit");
  disarm();
endtask

// arm before the first commit
task automatic test_arm_before_commit();
  logic [31:0] value;
  set_watchdog(400_000);
  write_config(2, 1, 0);
  $display("arm before commit: refused");
  arm();
  apb_read(RegCtrl, value);
  if (value[0] !== 1'b0) tb_error("CTRL.arm set before any commit");
  check_flags("after refused arm");
  sync_edge(0);
  wait_pfd(100);
  expect_equal("frames started", model.frame_starts, 0);
  clear_flags();
  commit();
  arm();
  run_frames(1, 20_000);
  check_flags("after first frame");
  disarm();
endtask

// Phase codes over random tables on the shortest legal chirp
task automatic test_pcode();
  tb_profile_t prof;
  int unsigned entries;
  set_watchdog(1_200_000);
  prof = short_profile();
  prof.tx_mask = 16'hA5C3;
  write_profile(0, prof);
  prof.idle = 16'd0;
  prof.ramp = 16'd0;
  prof.ret = 16'd0;
  prof.tx_mask = 16'h5A3C;
  prof.ret_step = 32'hFFFF_FFFF;
  write_profile(1, prof);
  $display("pcode: all 256 phase codes");
  for (int j = 0; j < NumPcodes; j++) write_pcode(j, random_pcode());
  entries = 16;
  for (int j = 0; j < entries; j++)
    write_chirp(j, 16'(rnd()) >>> 4, (j % 3 == 0) ? 8'(rnd()) : 8'd0, 8'(rnd()), 3'(j % 2));
  write_frame(0, entries - 1, 3, 0);
  commit();
  arm();
  run_frames(2, 40_000);
  check_flags("after phase codes");
  disarm();
endtask

// Random register traffic with error cases
task automatic test_apb_random();
  logic [31:0] value;
  logic [ApbAddrW-1:0] addr;
  logic [3:0] strb;
  bit err;
  int unsigned ops;
  logic [ApbAddrW-1:0] regs[$];
  logic [ApbAddrW-1:0] holes[$];
  set_watchdog(1_500_000);
  regs = '{
      RegId,
      RegStatus,
      RegFlags,
      RegIrqEn,
      RegFrameRange,
      RegFrameLoops,
      RegFrameCount,
      RegFrameCtr,
      RegChirpCtr,
      RegPark,
      RegMashCtrl,
      RegMashSeed,
      RegModLimits,
      RegCalAdvance,
      RegCalScale,
      RegCalBeatNom,
      RegCalConvThr,
      RegCalMinSamples,
      RegCalStatus,
      RegCalRms,
      RegCalMean,
      RegCalPasses,
      RegMonCfg,
      RegMonLatency,
      RegPdSwap,
      RegPdStatus,
      RegCalCtrl,
      RegCtrl
  };
  holes = '{
      16'h0038,
      16'h003C,
      16'h0068,
      16'h006C,
      16'h0078,
      16'h007C,
      16'h0088,
      16'h00FC,
      16'h0300,
      16'h0FFC,
      16'h1800,
      16'h1FFC,
      16'h3000,
      16'h3FFC,
      16'h8000,
      16'hFFFC
  };
  ops = 3000;
  $display("apb random: reset values");
  foreach (regs[i]) apb_read(regs[i], value);
  for (int w = 0; w < 16; w++) apb_read(WinProfShadow + ApbAddrW'(4 * w), value);

  $display("apb random: %0d transfers", ops);
  for (int n = 0; n < ops; n++) begin
    int unsigned kind;
    kind = rnd() % 100;
    strb = (rnd() % 4 == 0) ? 4'(rnd()) : 4'hF;
    if (kind < 30) begin
      addr = regs[rnd()%(regs.size()-2)];
      if (addr == RegModLimits) value = {16'd0, 8'(rnd_range(131, 160)), 8'(rnd_range(90, 115))};
      else if (addr == RegPark) value = {1'b0, 7'(rnd_range(119, 126)), 24'(rnd())};
      else value = rnd();
    end else if (kind < 45) begin
      addr  = ((rnd() % 2) ? WinProfShadow : WinProfActive) + ApbAddrW'(4 * (rnd() % 64));
      value = rnd();
    end else if (kind < 60) begin
      addr = (rnd() % 2) ? WinChirp + ApbAddrW'(4 * (rnd() % 512)) :
          WinPcode + ApbAddrW'(4 * (rnd() % 1024));
      value = rnd();
    end else if (kind < 80) begin
      addr  = WinPd + ApbAddrW'(4 * (rnd() % 4096));
      value = rnd();
    end else if (kind < 85) begin
      addr  = RegPdSwap;
      value = 32'(1) << (rnd() % NumProfiles);
    end else if (kind < 95) begin
      addr = holes[rnd()%holes.size()] + ApbAddrW'(4 * (rnd() % 2));
      if (addr >= 16'h8000) addr = 16'h8000 + 16'(rnd());
      value = rnd();
    end else begin
      addr  = RegFlags;
      value = rnd();
    end
    if (rnd() % 2 == 0) apb_read_err(addr, value, err);
    else if (addr inside {RegPark, RegMashCtrl, RegMashSeed, RegModLimits})
      apb_write_at_phase(addr, value, strb, 1 + rnd() % 2, 2, err);
    else apb_write_err(addr, value, strb, err);
    if (addr == RegPdSwap) wait_clk(8);
    if (n % 500 == 499) $display("  %0d transfers", n + 1);
  end

  $display("apb random: interrupt from the configuration flag");
  clear_flags();
  apb_write(RegIrqEn, 32'h08);
  wait_clk(4);
  if (irq !== 1'b0) tb_error("irq_o high with no flag");
  arm();
  wait_clk(4);
  if (irq !== (|(model.flags & model.irq_en[7:0])))
    tb_error("irq_o does not follow FLAGS and IRQ_EN");
  check_flags("after refused arm");
  clear_flags();
  wait_clk(4);
  if (irq !== 1'b0) tb_error("irq_o high after W1C");
  apb_write(RegIrqEn, 32'h0);

  $display("apb random: writes while a commit is pending");
  write_config(2, 4, 0);
  commit();
  arm();
  sync_edge(0);
  wait_pfd(40);
  rewrite_tables();
  apb_write(RegCtrl, 32'h5);
  wait_clk(60);
  for (int n = 0; n < 200; n++) begin
    addr = (rnd() % 2) ? WinProfShadow + ApbAddrW'(4 * (rnd() % 64)) :
        ((rnd() % 2) ? RegFrameRange + ApbAddrW'(4 * (rnd() % 3)) : WinChirp + 4);
    apb_write_err(addr, rnd(), 4'hF, err);
    if (!err) tb_error($sformatf("shadow write 0x%0h accepted while a commit is pending", addr));
    apb_read_err(addr, value, err);
  end
  wait_frames_done(40_000);
  disarm();
endtask

// 65,535 loops of the shortest chirp
task automatic test_loops_max();
  tb_profile_t prof;
  int unsigned loops;
  logic [31:0] value;
  if (!$value$plusargs("LOOPS=%d", loops)) loops = 65535;
  prof = short_profile();
  set_watchdog(longint'(loops) * 3 * 140 + 200_000);
  write_profile(0, prof);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, random_pcode());
  write_frame(0, 0, loops, 1);
  commit();
  arm();
  $display("loops max: %0d loops of a %0d-cycle chirp", loops, MinIdle + MinRamp + MinReturn);
  sync_edge(0);
  while (model.out_busy(
      current_cycle
  ) || model.frame_pending) begin
    wait_pfd(1000);
    if (pfd_count % 1_000_000 < 1000) $display("  %0d chirps", model.chirp_starts);
  end
  wait_pfd(20);
  expect_equal("chirps", model.chirp_starts, loops);
  apb_read(RegChirpCtr, value);
  if (value != loops) tb_error($sformatf("CHIRP_CTR %0d after %0d loops", value, loops));
  check_flags("after the long frame");
endtask

// Reset in mid-frame and mid-transfer, then an access in the first clock
task automatic test_reset_midframe();
  logic [31:0] value;
  bit err;
  set_watchdog(800_000);
  for (int round = 0; round < 2; round++) begin
    write_config(2, 8, 0);
    commit();
    arm();
    sync_edge(round);
    wait_pfd(300);
    $display("reset midframe %0d: reset during a transfer in cycle %0d", round, current_cycle);
    fork
      if (round == 0) apb_read_err(WinPcode + 16'h10, value, err);
      else apb_write_err(RegIrqEn, 32'hFF, 4'hF, err);
      begin
        wait_clk(2);
        #1;
        reset_assert();
      end
    join
    wait_clk(10);
    reset_release();
    apb_setup_now = 1'b1;
    apb_read(RegId, value);
    if (value !== IdValue) tb_error($sformatf("ID after reset 0x%0h", value));
    apb_read(RegCtrl, value);
    apb_read(RegIrqEn, value);
    apb_read(RegPdStatus, value);
    check_flags("after reset");
  end
  write_config(2, 2, 0);
  commit();
  arm();
  run_frames(2, 20_000);
  disarm();
endtask

// Predistortion tables, bank swaps and ownership
task automatic fill_bank(int unsigned bank, int unsigned p, int amplitude);
  for (int i = 0; i < PdEntries; i++)
    apb_write(WinPd + ApbAddrW'(4 * (2048 * bank + 256 * p + i)), 32'($signed(
              rnd_range(0, 2 * amplitude)) - amplitude));
endtask

task automatic test_pd_banks(bit start_swap);
  logic [31:0] value;
  bit err;
  tb_profile_t prof;
  longint lead;
  int unsigned amplitude;
  int unsigned swap_clocks;
  set_watchdog(1_500_000);
  amplitude = 131071;

  $display("pd banks: bring-up of both banks while disarmed");
  for (int p = 0; p < 2; p++) begin
    apb_write_err(WinPd + ApbAddrW'(4 * (256 * p)), 32'd5, 4'hF, err);
    if (!err) tb_error("write to the active bank accepted");
    fill_bank(1, p, amplitude);
    apb_write_err(WinPd + ApbAddrW'(4 * (2048 + 256 * p + 3)), 32'd5, 4'h3, err);
    apb_write(RegPdSwap, 32'(1) << p);
    swap_clocks = apb_last_clocks;
    wait_clk(8);
    apb_read(RegPdStatus, value);
    if (value[p] !== 1'b1)
      tb_error($sformatf("swap of profile %0d outside a frame not applied", p));
    fill_bank(0, p, amplitude);
  end

  for (int p = 0; p < 2; p++) begin
    prof = short_profile();
    prof.start = {7'(rnd_range(120, 124)), 24'(rnd())};
    prof.slope = 32'($signed(rnd_range(0, 32'h0040_0000)) - 32'sh0020_0000);
    prof.idle = 16'(rnd_range(64, 100));
    prof.ramp = 16'(rnd_range(200, 400));
    prof.pd_en = 1'b1;
    prof.pd_step = pd_step_for(prof.ramp);
    prof.ret_step = ret_step_for(prof);
    write_profile(p, prof);
  end
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_chirp(1, 16'h0800, 8'd4, 8'd1, 3'd1);
  write_pcode(0, random_pcode());
  write_pcode(1, random_pcode());
  write_frame(0, 1, 4, 0);
  apb_write(RegCalAdvance, 32'(rnd_range(1, 63)));
  commit();
  arm();
  $display("pd banks: frame with corrections");
  run_frames(1, 20_000);

  $display("pd banks: two requests inside one chirp");
  if (start_swap) begin
    $display("pd banks: swap requested in a chirp-start cycle");
    sync_edge(0);
    wait_pfd(30);
    lead = model.chirp_log[$].lead_start + model.chirp_log[$].length();
    $display("  swap request takes %0d clocks", swap_clocks);
    @(negedge clk);
    while (1 + (3 - stb_phase) % 3 + 3 * (lead - longint'(pfd_count)) != swap_clocks)
    @(negedge clk);
    apb_setup_now = 1'b1;
    apb_write(RegPdSwap, 32'h1);
    $display("  request completed in lead cycle %0d, chirp start in %0d", current_cycle, lead);
    if (current_cycle != lead) tb_error("missed the chirp-start cycle");
    if (model.pd_pend[0] !== 1'b1) tb_error("model applied the swap in its request cycle");
    wait_pfd(2);
    apb_read(RegPdStatus, value);
    $display("  PD_STATUS 0x%0h, model sel 0x%0h pend 0x%0h", value, model.pd_sel, model.pd_pend);
    if (value[15:0] !== {model.pd_pend, model.pd_sel}) tb_error("PD_STATUS after the request");
    apb_write(RegPdSwap, 32'h1);
    apb_read(RegPdStatus, value);
    $display("  PD_STATUS 0x%0h after the second request", value);
    if (value[15:0] !== {model.pd_pend, model.pd_sel})
      tb_error("PD_STATUS after the second request");
    apb_write_err(WinPd + ApbAddrW'(4 * (2048 * (!model.pd_sel[0]) + 7)), 32'd1, 4'hF, err);
    apb_write_err(WinPd + ApbAddrW'(4 * (2048 * model.pd_sel[0] + 7)), 32'd1, 4'hF, err);
    wait_frames_done(20_000);
    check_flags("after the collision");
    clear_flags();

  end else begin
    sync_edge(0);
    wait_pfd(30);
    lead = model.chirp_log[$].lead_start + model.chirp_log[$].length();
    while (pfd_count + 60 > lead) wait_pfd(1);
    apb_write(RegPdSwap, 32'h1);
    apb_write(RegPdSwap, 32'h1);
    apb_read(RegPdStatus, value);
    $display("  PD_STATUS 0x%0h after two requests", value);
    if (value[15:0] !== {model.pd_pend, model.pd_sel}) tb_error("PD_STATUS after two requests");
    apb_write_err(WinPd + ApbAddrW'(4 * (2048 * (!model.pd_sel[0]) + 7)), 32'd1, 4'hF, err);
    apb_write_err(WinPd + ApbAddrW'(4 * (2048 * model.pd_sel[0] + 7)), 32'd1, 4'hF, err);
    wait_frames_done(20_000);
    check_flags("after the collision");
    clear_flags();
  end

  $display("pd banks: refill the shadow banks and run again");
  fill_bank(!model.pd_sel[0], 0, amplitude / 4);
  apb_write(RegPdSwap, 32'h1);
  wait_clk(8);
  run_frames(1, 20_000);

  $display("pd banks: banks owned by calibration");
  apb_write(RegCalCtrl, {8'd0, 8'd8, 4'd4, 1'b0, 3'd5, 2'b00, 1'b0, 1'b1});
  apb_write_err(WinPd + ApbAddrW'(4 * (2048 * (!model.pd_sel[5]) + 256 * 5)), 32'd1, 4'hF, err);
  apb_write_err(WinPd + ApbAddrW'(4 * (2048 * model.pd_sel[5] + 256 * 5)), 32'd1, 4'hF, err);
  apb_write_err(RegPdSwap, 32'h20, 4'hF, err);
  apb_write(RegCalCtrl, 32'h0008_0400);
  disarm();
endtask

// Timed registers written on each edge of a PFD cycle
task automatic test_write_timing();
  bit err;
  set_watchdog(400_000);
  for (int round = 0; round < 4; round++)
    for (int edge_index = 0; edge_index < ClocksPerPfd; edge_index++) begin
      $display("write timing: round %0d, writes completing on edge %0d", round, edge_index);
      apb_write_at_phase(RegPark, {1'b0, 7'(rnd_range(119, 126)), 24'(rnd())}, 4'hF, edge_index, 2,
                         err);
      wait_pfd(20);
      apb_write_at_phase(RegMashSeed, rnd(), 4'hF, edge_index, 2, err);
      wait_pfd(20);
      apb_write_at_phase(RegMashCtrl, 32'(round % 2 == 0), 4'hF, edge_index, 2, err);
      wait_pfd(20);
      apb_write_at_phase(RegModLimits, {16'd0, 8'(rnd_range(122, 131)), 8'(rnd_range(115, 121))},
                         4'hF, edge_index, 2, err);
      wait_pfd(20);
    end
  apb_write(RegModLimits, {16'd0, ModMaxReset, ModMinReset});
  wait_pfd(20);
  check_flags("after timed writes");
  park_at_frame_edges();
endtask

// Sync first seen at edge 1 of the current cycle, returns the lead cycle of the frame start
task automatic sync_now(output longint frame_lead);
  @(negedge clk);
  while (stb_phase != 1) @(negedge clk);
  sync_pin = 1'b1;
  last_sync_pfd = longint'(pfd_count) - 1;
  frame_lead = last_sync_pfd + SyncToChirp - LeadD;
  fork
    begin
      repeat (4) @(negedge clk);
      sync_pin = 1'b0;
    end
  join_none
  @(negedge clk);
endtask

// PARK written next to the first and last lead cycle of a frame
task automatic park_at_frame_edges();
  tb_profile_t prof;
  longint frame_lead;
  longint last_lead;
  bit err;
  prof = short_profile();
  write_profile(0, prof);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, random_pcode());
  write_frame(0, 0, 1, 0);
  commit();
  arm();
  for (int round = 0; round < 3; round++) begin
    sync_now(frame_lead);
    last_lead = frame_lead + MinIdle + MinRamp + MinReturn - 1;
    $display("write timing: frame in lead cycles %0d to %0d, round %0d", frame_lead, last_lead,
             round);
    if (round < 2) begin
      apb_write_at_lead(RegPark, {1'b0, 7'(rnd_range(119, 126)), 24'(rnd())}, frame_lead - 1,
                        round == 0 ? 1 : 0, err);
      $display("  PARK completed on edge %0d of lead %0d", apb_last_edge, apb_last_cycle);
    end
    apb_write_at_lead(RegPark, {1'b0, 7'(rnd_range(119, 126)), 24'(rnd())}, last_lead, round, err);
    $display("  PARK completed on edge %0d of lead %0d", apb_last_edge, apb_last_cycle);
    wait_frames_done(2000);
    wait_pfd(20);
  end
  disarm();
  check_flags("after PARK writes at frame edges");
endtask

// Poll CTRL.commit after a commit, check it reads 1 up to edge 0 of lead cycle low_lead and
// 0 after edge 0 of lead cycle high_lead
task automatic poll_commit(string what, longint low_lead, longint high_lead);
  logic [31:0] value;
  longint first_zero_cycle;
  int unsigned first_zero_edge;
  int unsigned polls;
  first_zero_cycle = -1;
  polls = 0;
  while (polls < 40) begin
    apb_read(RegCtrl, value);
    polls++;
    if (value[2] === 1'b0 && first_zero_cycle < 0) begin
      first_zero_cycle = apb_last_cycle;
      first_zero_edge  = apb_last_edge;
    end
    if (value[2] === 1'b0 && (apb_last_cycle < low_lead ||
                              (apb_last_cycle == low_lead && apb_last_edge == 0)))
      tb_error($sformatf(
               "%s: commit applied before lead %0d, read 0 at lead %0d edge %0d",
               what,
               low_lead,
               apb_last_cycle,
               apb_last_edge
               ));
    if (value[2] === 1'b1 && (apb_last_cycle > high_lead ||
                              (apb_last_cycle == high_lead && apb_last_edge != 0)))
      tb_error($sformatf(
               "%s: commit still pending at lead %0d edge %0d, limit lead %0d",
               what,
               apb_last_cycle,
               apb_last_edge,
               high_lead
               ));
    if (value[2] === 1'b0 && apb_last_cycle > high_lead + 2) break;
  end
  $display("  %s: CTRL.commit first read 0 at lead %0d edge %0d, window %0d to %0d", what,
           first_zero_cycle, first_zero_edge, low_lead, high_lead);
  if (first_zero_cycle < 0) tb_error($sformatf("%s: commit never applied", what));
endtask

// When commits apply between frames
task automatic test_commit_window();
  longint frame_lead;
  longint last_lead;
  bit err;
  set_watchdog(600_000);
  write_config(2, 1, 0);
  $display("commit window: idle commit applies within 6 PFD cycles");
  apb_write_at_phase(RegCtrl, 32'h4, 4'hF, 1, 2, err);
  poll_commit("idle commit", -1, apb_last_cycle + 7);
  arm();
  run_frames(1, 20_000);

  $display("commit window: commit pending at the end of a frame");
  rewrite_tables();
  write_config(2, 1, 0);
  sync_now(frame_lead);
  wait_pfd(20);
  apb_write(RegCtrl, 32'h5);
  while (model.lead_running || model.frame_pending) wait_pfd(1);
  last_lead = model.lead_end;
  poll_commit("commit at the frame end", last_lead + 1 + CommitGap, last_lead + 1 + 6);
  wait_frames_done(20_000);
  run_frames(1, 20_000);

  $display("commit window: idle commit one cycle after a lead frame ended");
  rewrite_tables();
  write_config(2, 1, 0);
  sync_now(frame_lead);
  while (model.lead_running || model.frame_pending) wait_pfd(1);
  last_lead = model.lead_end;
  apb_write_at_lead(RegCtrl, 32'h5, last_lead + 2, 1, err);
  poll_commit("commit after the frame end", last_lead + 1 + CommitGap, apb_last_cycle + 7);
  wait_frames_done(20_000);
  run_frames(1, 20_000);
  disarm();
  check_flags("after the commit windows");
endtask

// Reset and commit the first configuration on edge 0 of a PFD cycle
task automatic first_commit(input longint apply_delay, output longint commit_clk);
  tb_profile_t prof;
  bit err;
  reset_dut(8);
  model.idle_apply_delay = apply_delay;
  prof = short_profile();
  write_profile(0, prof);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, 128'h0123);
  write_frame(0, 0, 1, 0);
  apb_write_at_phase(RegCtrl, 32'h4, 4'hF, 0, 2, err);
  commit_clk = apb_last_clk;
endtask

// arm written alone around the clock that applies the first commit
task automatic test_arm_apply();
  localparam int Offsets = 24;
  logic [31:0] value;
  longint commit_clk;
  longint read_at[Offsets];
  bit pending[Offsets];
  longint apply_clk;
  bit err;
  set_watchdog(400_000);
  $display("arm apply: CTRL.commit read at each clock after the first commit");
  apply_clk = -1;
  for (int d = 0; d < Offsets; d++) begin
    first_commit(-1, commit_clk);
    wait_clk(d);
    apb_read(RegCtrl, value);
    read_at[d] = longint'(apb_last_clk) - commit_clk;
    pending[d] = value[2];
    if (!value[2] && apply_clk < 0) apply_clk = read_at[d] - 1;
  end
  for (int d = 1; d < Offsets; d++)
    if (pending[d] && !pending[d-1]) tb_error("CTRL.commit read 1 again after reading 0");
  $display("  commit applied on the edge %0d clocks after the commit write", apply_clk);
  if (apply_clk < 0 || apply_clk > 3 * 6 + 2) tb_error("first commit not applied within 6 cycles");
  if (apply_clk < 0) return;

  $display("arm apply: arm alone at each clock, refused up to the apply clock");
  for (int d = 0; d < Offsets; d++) begin
    first_commit(apply_clk, commit_clk);
    wait_clk(d);
    apb_write(RegCtrl, 32'h1);
    if (longint'(apb_last_clk) - commit_clk != read_at[d])
      tb_error(
          $sformatf(
          "arm write at offset %0d, read at %0d", longint'(apb_last_clk) - commit_clk, read_at[d]));
    wait_clk(30);
    apb_read(RegCtrl, value);
    $display("  arm written %0d clocks after the commit: arm %b", read_at[d], value[0]);
    if (value[0] !== (read_at[d] > apply_clk))
      tb_error($sformatf("arm written %0d clocks after the commit reads %b", read_at[d], value[0]));
    check_flags("after arm at the apply clock");
  end
endtask
