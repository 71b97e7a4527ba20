// Sync events at frame and reset boundaries

task automatic sync_test_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "sync_after_last_frame": sync_test_after_last_frame();
    "trigger_after_last_frame": sync_test_trigger_after_last_frame();
    "count_lowered_after_last_frame": sync_test_count_lowered();
    "sync_high_reset_release": sync_test_reset_release();
    "arm_read_after_last_frame": sync_test_arm_read();
    default: found = 1'b0;
  endcase
endtask

// One chirp of the shortest profile per frame
localparam int unsigned SyncChirpCycles = MinIdle + MinRamp + MinReturn;
localparam logic [31:0] SyncCtrlArmSource = 32'h3;
localparam logic [31:0] SyncCtrlTrigger = 32'hA;
localparam logic [31:0] SyncCtrlArmTrigger = 32'hB;
localparam logic [31:0] SyncCtrlArmCommit = 32'h5;

// Frames the test expects since the last reset, and frame strobes seen on the pin
longint unsigned sync_frames = 0;
longint unsigned sync_strobes = 0;

always @(negedge clk) if (rst_n && frame_start === 1'b1) sync_strobes++;

// Write the single-entry frame of the shortest chirp
task automatic sync_short_config(int unsigned count);
  write_profile(0, short_profile());
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, random_pcode());
  write_frame(0, 0, 1, count);
  apb_write(RegCalAdvance, 32'd0);
endtask

// Reset and commit a fresh configuration, so that every case starts alike
task automatic sync_fresh_start(int unsigned count);
  reset_dut(8);
  start_cycles.delete();
  sync_frames = 0;
  sync_strobes = 0;
  sync_short_config(count);
  commit();
endtask

// Last output cycle of a one-chirp frame started in cycle P
function automatic longint sync_frame_end(longint sync_cycle);
  return sync_cycle + SyncToChirp + SyncChirpCycles - 1;
endfunction

// Raise sync_i so that the DUT first sees it at one edge of a chosen PFD cycle
task automatic sync_at(longint cycle, int unsigned edge_in_cycle);
  longint next_cycle;
  @(negedge clk);
  while (1) begin
    next_cycle = (stb_phase == 0) ? longint'(pfd_count) : longint'(pfd_count) - 1;
    if (next_cycle > cycle || (next_cycle == cycle && stb_phase > edge_in_cycle)) begin
      tb_error($sformatf("sync aimed at edge %0d of cycle %0d came too late", edge_in_cycle,
                         cycle));
      return;
    end
    if (next_cycle == cycle && stb_phase == edge_in_cycle) break;
    @(negedge clk);
  end
  if (sync_pin) tb_error("sync_i already high before the aimed edge");
  sync_pin = 1'b1;
  last_sync_pfd = cycle;
  repeat (4) @(negedge clk);
  sync_pin = 1'b0;
endtask

// Check the first chirp of the frame started by an event in cycle P
task automatic sync_expect_start(string what, longint sync_cycle);
  longint start;
  start = -1;
  foreach (start_cycles[i]) if (start < 0 && start_cycles[i] >= sync_cycle) start = start_cycles[i];
  if (start != sync_cycle + SyncToChirp)
    tb_error($sformatf("%s: event in cycle %0d, first chirp start in cycle %0d, expected %0d",
                       what, sync_cycle, start, sync_cycle + SyncToChirp));
endtask

// Fail on any chirp start after a cycle
task automatic sync_expect_no_start(string what, longint after_cycle);
  foreach (start_cycles[i])
  if (start_cycles[i] > after_cycle)
    tb_error($sformatf("%s: chirp start in cycle %0d after the frame that ended in cycle %0d",
                       what, start_cycles[i], after_cycle));
endtask

// Read back the frame counter, arm and the sync-during-frame flag
task automatic sync_expect_state(string what, bit arm_expected, bit flag_expected);
  logic [31:0] value;
  apb_read(RegFrameCtr, value);
  $display("  %s: FRAME_CTR %0d, frame strobes %0d, expected %0d", what, value, sync_strobes,
           sync_frames);
  if (value != 32'(sync_frames))
    tb_error($sformatf("%s: FRAME_CTR %0d, expected %0d", what, value, sync_frames));
  if (sync_strobes != sync_frames)
    tb_error($sformatf("%s: %0d frame strobes, expected %0d", what, sync_strobes, sync_frames));
  if (model.frame_starts != sync_frames)
    tb_error($sformatf("%s: model started %0d frames, expected %0d", what, model.frame_starts,
                       sync_frames));
  apb_read(RegCtrl, value);
  if (value[0] !== arm_expected)
    tb_error($sformatf("%s: CTRL.arm reads %b, expected %b", what, value[0], arm_expected));
  apb_read(RegFlags, value);
  if (value[FlagSyncFrame] !== flag_expected)
    tb_error($sformatf("%s: sync-during-frame flag reads %b, expected %b", what,
                       value[FlagSyncFrame], flag_expected));
  check_flags(what);
  clear_flags();
endtask

// Pin sync in the last cycle of a counted frame or at an edge of the cycle after it
task automatic sync_pin_case(int unsigned edge_in_cycle, bit in_frame);
  longint sync_cycle;
  longint end_cycle;
  longint target;
  string what;
  sync_fresh_start(1);
  arm();
  sync_edge((edge_in_cycle + 1) % ClocksPerPfd);
  sync_cycle = last_sync_pfd;
  sync_frames++;
  end_cycle = sync_frame_end(sync_cycle);
  target = in_frame ? end_cycle : end_cycle + 1;
  what = $sformatf("pin sync at edge %0d of cycle P + %0d", edge_in_cycle, target - sync_cycle);
  $display("  frame started by the sync in cycle %0d, last return ends with cycle %0d", sync_cycle,
           end_cycle);

  // Send the second sync
  sync_at(target, edge_in_cycle);
  $display("  %s, cycle %0d", what, target);
  wait_pfd(SyncToChirp + 8);
  wait_frames_done(2_000);
  wait_pfd(20);

  // Check the outcome
  sync_expect_start(what, sync_cycle);
  if (model.out_busy_end != end_cycle)
    tb_error($sformatf("%s: model ends the frame with cycle %0d, expected %0d", what,
                       model.out_busy_end, end_cycle));
  sync_expect_no_start(what, end_cycle);
  sync_expect_state(what, 1'b0, in_frame);
endtask

// FRAME_COUNT 1, a sync in the last cycle and at each edge of the cycle after the frame
task automatic sync_test_after_last_frame();
  set_watchdog(400_000);
  $display("sync after last frame: FRAME_COUNT 1, pin source");

  // Sync at the last clock of the frame
  sync_pin_case(ClocksPerPfd - 1, 1'b1);

  // Sync at each edge of the cycle after it
  for (int e = 0; e < ClocksPerPfd; e++) sync_pin_case(e, 1'b0);
endtask

// Trigger write that completes at an edge of a chosen cycle
task automatic sync_trigger_at(logic [31:0] ctrl, longint cycle, int unsigned edge_in_cycle);
  bit err;
  apb_write_at_lead(RegCtrl, ctrl, cycle, edge_in_cycle, err);
  if (err) tb_error("trigger write ended with PSLVERR");
endtask

// Trigger the next frame with arm kept set
task automatic sync_trigger(output longint cycle);
  apb_write(RegCtrl, SyncCtrlArmTrigger);
  cycle = apb_last_cycle;
  sync_frames++;
endtask

// Two counted frames by trigger, then a trigger write at an edge of the cycle after them
task automatic sync_trigger_case(int unsigned edge_in_cycle, bit with_arm);
  longint first_cycle;
  longint sync_cycle;
  longint end_cycle;
  longint target;
  string what;
  sync_fresh_start(2);
  apb_write(RegCtrl, SyncCtrlArmSource);

  // Run the two counted frames
  sync_trigger(first_cycle);
  wait_frames_done(2_000);
  sync_expect_start("first counted frame", first_cycle);
  sync_trigger(sync_cycle);
  end_cycle = sync_frame_end(sync_cycle);
  target = end_cycle + 1;
  what = $sformatf("trigger write 0x%0h at edge %0d of cycle P + %0d", with_arm ?
                   SyncCtrlArmTrigger : SyncCtrlTrigger, edge_in_cycle, target - sync_cycle);
  $display("  last counted frame triggered in cycle %0d, last return ends with cycle %0d",
           sync_cycle, end_cycle);

  // Trigger after the last counted frame
  sync_trigger_at(with_arm ? SyncCtrlArmTrigger : SyncCtrlTrigger, target, edge_in_cycle);
  $display("  %s, cycle %0d", what, target);
  wait_pfd(SyncToChirp + 8);
  wait_frames_done(2_000);
  wait_pfd(20);
  sync_expect_start(what, sync_cycle);
  if (model.out_busy_end < end_cycle)
    tb_error($sformatf("%s: model ended the counted frame with cycle %0d, expected %0d", what,
                       model.out_busy_end, end_cycle));
  if (!with_arm) begin
    sync_expect_no_start(what, end_cycle);
    sync_expect_state(what, 1'b0, 1'b0);
    return;
  end

  // The write with arm set starts the first frame of a new count of two
  sync_frames++;
  sync_expect_start(what, target);
  sync_expect_no_start(what, sync_frame_end(target));
  sync_expect_state($sformatf("%s, first frame of the new arm", what), 1'b1, 1'b0);
  sync_trigger(sync_cycle);
  wait_frames_done(2_000);
  wait_pfd(20);
  sync_expect_start("second frame of the new arm", sync_cycle);
  sync_expect_state($sformatf("%s, second frame of the new arm", what), 1'b0, 1'b0);
endtask

// FRAME_COUNT 2 with the trigger source, trigger writes with and without arm after the frames
task automatic sync_test_trigger_after_last_frame();
  set_watchdog(600_000);
  $display("trigger after last frame: FRAME_COUNT 2, trigger source");
  for (int with_arm = 0; with_arm < 2; with_arm++)
    for (int e = 0; e < ClocksPerPfd; e++) sync_trigger_case(e, with_arm[0]);
endtask

// FRAME_COUNT 0, then a commit in frame n lowers it to n and a sync follows the frame
task automatic sync_test_count_lowered();
  longint sync_cycle;
  longint end_cycle;
  string what;
  set_watchdog(800_000);
  $display("count lowered after last frame: FRAME_COUNT 0 lowered by a commit in the frame");
  for (int e = 0; e < ClocksPerPfd; e++) begin
    int unsigned frames;
    frames = e + 1;
    sync_fresh_start(0);
    arm();

    // Run the frames, the last one still running
    for (int f = 0; f < frames; f++) begin
      sync_edge((f + e) % ClocksPerPfd);
      sync_frames++;
      if (f < frames - 1) wait_frames_done(2_000);
    end
    sync_cycle = last_sync_pfd;
    end_cycle = sync_frame_end(sync_cycle);

    // Lower the count to the frames started
    wait_pfd(40);
    rewrite_tables();
    apb_write(RegFrameCount, 32'(frames));
    apb_write(RegCtrl, SyncCtrlArmCommit);
    $display("  FRAME_COUNT %0d committed in cycle %0d of frame %0d, lead frame running %0d",
             frames, current_cycle, frames, model.lead_running);
    if (!model.lead_running || !model.commit_pending)
      tb_error("the commit did not complete inside the running lead frame");

    // Sync at an edge of the cycle after the frame
    what = $sformatf("pin sync at edge %0d of cycle P + %0d after FRAME_COUNT %0d", e,
                     end_cycle + 1 - sync_cycle, frames);
    sync_at(end_cycle + 1, e);
    $display("  %s, cycle %0d", what, end_cycle + 1);
    wait_pfd(SyncToChirp + 8);
    wait_frames_done(2_000);
    wait_pfd(20);
    sync_expect_start(what, sync_cycle);
    if (model.commit_pending) tb_error($sformatf("%s: commit still pending", what));
    sync_expect_no_start(what, end_cycle);
    sync_expect_state(what, 1'b0, 1'b0);
  end
endtask

// Reset with sync_i high, released at one edge of the PFD cycle
task automatic sync_reset_high(int unsigned release_edge);
  @(negedge clk);
  #1;
  reset_assert();
  sync_pin = 1'b1;
  psel = 1'b0;
  penable = 1'b0;
  repeat (8) @(negedge clk);
  while (stb_phase != release_edge) @(negedge clk);
  reset_release();
  start_cycles.delete();
  sync_frames = 0;
  sync_strobes = 0;
endtask

// sync_i high across the reset release, at each release edge, with and without an arm write
task automatic sync_test_reset_release();
  longint sync_cycle;
  string what;
  set_watchdog(600_000);
  $display("sync high at reset release: held for 20 clocks after the release");
  for (int with_arm = 0; with_arm < 2; with_arm++)
    for (int release_edge = 0; release_edge < ClocksPerPfd; release_edge++) begin
      what = $sformatf("release at edge %0d%s", release_edge,
                       with_arm ? ", commit and arm written at once" : "");
      $display("  %s", what);

      // Fill entry 0 of both chirp and both phase-code tables before the reset. The commit
      // right after the release fetches entry 0 from RAM that reset leaves alone, and an
      // unwritten word would put unknown values on the fetch in four-state simulation.
      sync_short_config(1);
      commit();
      rewrite_tables();
      commit();
      sync_reset_high(release_edge);

      // Write commit and arm in the first clock after the release
      if (with_arm) begin
        apb_setup_now = 1'b1;
        apb_write(RegCtrl, SyncCtrlArmCommit);
        $display("  commit and arm completed at clock %0d after the release", apb_last_clk - 1);
      end

      // Hold sync_i to 20 clocks after the release
      while (clk_count < 20) @(negedge clk);
      sync_pin = 1'b0;
      wait_pfd(SyncToChirp + 40);
      if (start_cycles.size() != 0)
        tb_error($sformatf("%s: chirp start in cycle %0d", what, start_cycles[0]));
      sync_expect_state(what, with_arm[0], 1'b0);
      if (!with_arm) continue;

      // A rising edge while armed starts a frame
      start_cycles.delete();
      sync_short_config(1);
      commit();
      sync_edge(release_edge);
      sync_cycle = last_sync_pfd;
      sync_frames++;
      wait_pfd(SyncToChirp + 4);
      wait_frames_done(2_000);
      wait_pfd(20);
      sync_expect_start($sformatf("%s, sync after the release", what), sync_cycle);
      sync_expect_state($sformatf("%s, frame after the release", what), 1'b0, 1'b0);
    end
endtask

// Setup and completing edges of every transfer, taken from the pins
longint unsigned sync_setup_clk = 0;
longint unsigned sync_done_clk = 0;

always @(posedge clk) begin
  bit setup;
  bit done;
  setup = rst_n && psel === 1'b1 && penable === 1'b0;
  done  = rst_n && psel === 1'b1 && penable === 1'b1 && pready === 1'b1;
  #1;
  if (setup) sync_setup_clk = clk_count;
  if (done) sync_done_clk = clk_count;
end

// Start a read whose setup edge is a chosen clock, unless that edge has passed
task automatic sync_read_at_setup(input logic [ApbAddrW-1:0] addr, input longint setup,
                                  output logic [31:0] value, output bit placed);
  while (longint'(clk_count) + 1 < setup) @(negedge clk);
  placed = longint'(clk_count) + 1 == setup;
  if (!placed) return;
  apb_setup_now = 1'b1;
  apb_read(addr, value);
endtask

// Give the clock of an edge of a PFD cycle, at a negedge
function automatic longint sync_edge_clk(longint cycle, int unsigned edge_in_cycle);
  return longint'(pfd_edge_clk) + (cycle - current_cycle) * longint'(ClocksPerPfd) +
      longint'(edge_in_cycle);
endfunction

// Name an edge by its offset from E, the first edge after the last output cycle of a frame
function automatic string sync_edge_name(longint offset);
  if (offset == 0) return "E";
  return (offset < 0) ? $sformatf("E - %0d", -offset) : $sformatf("E + %0d", offset);
endfunction

// Spec failures and reads that disagree with the model, over all runs
int unsigned sync_spec_fails = 0;
int unsigned sync_model_misses = 0;

// One frame run, a single read of addr with its setup edge at E + offset
task automatic sync_arm_read_case(logic [ApbAddrW-1:0] addr, int offset, int unsigned count,
                                  bit trigger_source);
  longint sync_cycle;
  longint end_cycle;
  longint unsigned edge_e;
  longint unsigned setup;
  logic [31:0] value;
  logic [31:0] ctrl_arm;
  bit arm_expected;
  bit spec_ok;
  bit model_ok;
  bit placed;
  string what;
  sync_fresh_start(count);

  // Run the counted frames
  if (trigger_source) begin
    apb_write(RegCtrl, SyncCtrlArmSource);
    for (int f = 0; f < count; f++) begin
      sync_trigger(sync_cycle);
      if (f < count - 1) wait_frames_done(2_000);
    end
  end else begin
    arm();
    for (int f = 0; f < count; f++) begin
      sync_edge(f % ClocksPerPfd);
      sync_cycle = last_sync_pfd;
      sync_frames++;
      if (f < count - 1) wait_frames_done(2_000);
    end
  end
  end_cycle = sync_frame_end(sync_cycle);

  // Place E at the PFD edge of the cycle after the last output cycle
  @(negedge clk);
  edge_e = sync_edge_clk(end_cycle + 1, 0);
  setup = longint'(edge_e) + offset;
  what = $sformatf("%s, FRAME_COUNT %0d, %s read at s = %s", trigger_source ? "trigger" : "pin",
                   count, addr == RegCtrl ? "CTRL" : "STATUS", sync_edge_name(offset));
  sync_read_at_setup(addr, setup, value, placed);
  if (!placed) begin
    tb_error($sformatf("%s: setup edge %0d already passed", what, setup));
    return;
  end

  // Check the edges on the pins
  if (sync_setup_clk != setup)
    tb_error($sformatf("%s: setup seen at clock %0d, aimed at %0d", what, sync_setup_clk, setup));
  if (sync_done_clk != apb_last_clk)
    tb_error($sformatf("%s: completion seen at clock %0d, driver at %0d", what, sync_done_clk,
                       apb_last_clk));
  if (sync_done_clk != setup + 2)
    tb_error($sformatf("%s: completed at s + %0d", what, longint'(sync_done_clk) - longint'(setup)));

  // Check the value against the sentence under test
  arm_expected = offset <= -2;
  spec_ok = value[0] === arm_expected;
  if (addr == RegStatus && offset == -1) spec_ok = value === 32'h28;
  model_ok = ((value ^ apb_pred_rdata) & apb_pred_rmask) == 0;
  $display("  read %s count %0d %s s=%s value 0x%02h done=%s model 0x%02h mask 0x%02h %s %s",
           trigger_source ? "trigger" : "pin", count, addr == RegCtrl ? "CTRL" : "STATUS",
           sync_edge_name(offset), value,
           sync_edge_name(longint'(sync_done_clk) - longint'(edge_e)),
           apb_pred_rdata, apb_pred_rmask, spec_ok ? "spec-pass" : "spec-FAIL",
           model_ok ? "model-agrees" : "model-MISPREDICTS");
  if (!model_ok) sync_model_misses++;
  if (!spec_ok) begin
    sync_spec_fails++;
    if (addr == RegStatus && offset == -1)
      tb_error($sformatf("%s: STATUS 0x%0h, expected 0x28", what, value));
    else
      tb_error($sformatf("%s: arm reads %b, expected %b", what, value[0], arm_expected));
  end

  // Check that E followed the last output cycle
  wait_frames_done(2_000);
  wait_pfd(20);
  sync_expect_start(what, sync_cycle);
  if (model.out_busy_end != end_cycle)
    tb_error($sformatf("%s: model ends the frame with cycle %0d, expected %0d", what,
                       model.out_busy_end, end_cycle));
  sync_expect_no_start(what, end_cycle);
  apb_read(RegCtrl, ctrl_arm);
  if (ctrl_arm[0] !== 1'b0) tb_error($sformatf("%s: arm still set after the frame", what));
endtask

// Reads of CTRL and STATUS with setup edges from E - 4 to E + 1 after the last counted frame
task automatic sync_test_arm_read();
  set_watchdog(2_000_000);
  $display("arm read after last frame: one read per frame run, setup edge s relative to E");
  for (int source = 1; source >= 0; source--)
    for (int count = 1; count <= 2; count++)
      for (int reg_index = 0; reg_index < 2; reg_index++)
        for (int offset = -4; offset <= 1; offset++)
          sync_arm_read_case(reg_index == 0 ? RegCtrl : RegStatus, offset, count, source[0]);
  $display("arm read after last frame: %0d spec failures, %0d reads the model mispredicts",
           sync_spec_fails, sync_model_misses);
endtask
