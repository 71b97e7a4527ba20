// Commit and sync tests

task automatic commit_test_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "commit_lowered_sync_tail": commit_test_lowered_sync_tail();
    "arm_end_sync": commit_test_arm_end_sync();
    default: found = 1'b0;
  endcase
endtask

// PFD cycles from the lead end to the later sync of commit_lowered_sync_tail
localparam int unsigned CommitLateSync = 20;

// Frame and chirp starts seen on the pins, by PFD cycle
bit commit_watch = 1'b0;
longint commit_frame_cycles[$];
longint commit_chirp_cycles[$];

always @(negedge clk) begin
  if (commit_watch && rst_n && current_cycle >= 0 && clk_count == pfd_edge_clk) begin
    if (frame_start === 1'b1) commit_frame_cycles.push_back(current_cycle);
    if (chirp_start === 1'b1) commit_chirp_cycles.push_back(current_cycle);
  end
end

// Two profiles and two entries with a known frame length, one loop
task automatic commit_tail_config(input int unsigned count, output longint frame_cycles);
  tb_profile_t prof;
  longint idle[2];
  longint ramp[2];
  longint ret[2];
  bit [7:0] jitter;
  for (int p = 0; p < 2; p++) begin
    prof = short_profile();
    prof.start = {7'(rnd_range(119, 126)), 24'(rnd())};
    prof.slope = 32'($signed(rnd_range(0, 32'h0060_0000)) - 32'sh0030_0000);
    prof.idle = 16'(rnd_range(64, 120));
    prof.ramp = 16'(rnd_range(64, 200));
    prof.tx_mask = 16'(rnd());
    prof.ret_step = ret_step_for(prof);
    write_profile(p, prof);
    idle[p] = prof.idle;
    ramp[p] = prof.ramp;
    ret[p] = (prof.ret < MinReturn) ? MinReturn : prof.ret;
  end

  // Entry j runs profile j
  frame_cycles = 0;
  for (int j = 0; j < 2; j++) begin
    jitter = 8'(rnd() % 16);
    write_chirp(j, 16'(rnd()) >>> 3, jitter, 8'(j), 3'(j));
    write_pcode(j, random_pcode());
    frame_cycles += ((idle[j] + jitter < MinIdle) ? MinIdle : idle[j] + jitter) +
        ((ramp[j] < MinRamp) ? MinRamp : ramp[j]) + ret[j];
  end
  write_frame(0, 1, 1, count);
  apb_write(RegCalAdvance, 32'(rnd_range(0, 63)));
endtask

// Wait for the negedge before edge edge_in_cycle of PFD cycle cycle
task automatic commit_wait_edge(longint cycle, int unsigned edge_in_cycle);
  longint next_cycle;
  @(negedge clk);
  forever begin
    next_cycle = (stb_phase == 0) ? longint'(pfd_count) : longint'(pfd_count) - 1;
    if (next_cycle > cycle || (next_cycle == cycle && stb_phase > edge_in_cycle)) begin
      tb_error($sformatf("edge %0d of cycle %0d already passed", edge_in_cycle, cycle));
      return;
    end
    if (next_cycle == cycle && stb_phase == edge_in_cycle) return;
    @(negedge clk);
  end
endtask

// Raise sync_i so that edge edge_in_cycle of PFD cycle cycle first sees it, for 4 clocks
task automatic commit_sync_at(longint cycle, int unsigned edge_in_cycle);
  commit_wait_edge(cycle, edge_in_cycle);
  sync_pin = 1'b1;
  last_sync_pfd = cycle;
  repeat (4) @(negedge clk);
  sync_pin = 1'b0;
endtask

// Two CTRL reads back to back, the first completing on edge edge_in_cycle of PFD cycle cycle and
// the second four clocks later
task automatic commit_read_pair(input longint cycle, input int unsigned edge_in_cycle,
                                output logic [31:0] first, output logic [31:0] second);
  bit first_err;
  bit second_err;
  longint first_cycle;
  int unsigned first_edge;
  longint second_clk;
  longint first_clk;
  @(negedge clk);
  while (longint'(pfd_count) < cycle ||
         (longint'(pfd_count) == cycle && (stb_phase + 2) % ClocksPerPfd != edge_in_cycle))
    @(negedge clk);
  if (longint'(pfd_count) != cycle) tb_error($sformatf("CTRL read: cycle %0d already passed", cycle));
  apb_setup_now = 1'b1;
  fork
    begin
      apb_read_err(RegCtrl, first, first_err);
      first_cycle = apb_last_cycle;
      first_edge = apb_last_edge;
      first_clk = longint'(apb_last_clk);
    end

    // Queue the second read behind the first
    begin
      @(negedge clk);
      apb_read_err(RegCtrl, second, second_err);
      second_clk = longint'(apb_last_clk);
    end
  join
  if (first_err || second_err) tb_error("CTRL read: PSLVERR");
  if (first_cycle != cycle || first_edge != edge_in_cycle || second_clk != first_clk + 4)
    tb_error($sformatf(
             "CTRL reads completed on edge %0d of cycle %0d and %0d clocks later, aimed at edge %0d of cycle %0d and 4 clocks later",
             first_edge,
             first_cycle,
             second_clk - first_clk,
             edge_in_cycle,
             cycle
             ));
endtask

// Run frames up to FRAME_COUNT, which a commit in the last frame lowers to the frames started or
// which is set from the start, with a sync in the tail of the last frame and a later sync.
// A negative tail places no tail sync. late_clock counts clocks from edge 0 of the lead end.
task automatic commit_tail_case(input int unsigned frames, input bit lower, input int tail,
                                input int unsigned tail_edge, input longint late_clock,
                                output bit failed);
  int unsigned errors_before;
  longint frame_cycles;
  longint unused_cycles;
  longint sync_cycle;
  longint lead_end;
  longint out_end;
  longint late_cycle;
  logic [31:0] ctrl_in_last;
  logic [31:0] ctrl_after_end;
  logic [31:0] frame_ctr;
  logic [31:0] flags_value;
  logic [31:0] status;
  int unsigned late_starts;
  longint first_late;
  string where;
  string count_word;
  errors_before = tb_errors;
  count_word = lower ? "count lowered" : "count set";
  where = $sformatf("%0d frames, %s, %s", frames, count_word,
                    (tail < 0) ? "no tail sync" :
                    $sformatf("tail sync at lead end + %0d edge %0d", tail, tail_edge));

  // Start from reset with FRAME_COUNT 3 or 0 to be lowered, or with the final count
  reset_dut(8);
  commit_watch = 1'b0;
  commit_frame_cycles.delete();
  commit_chirp_cycles.delete();
  commit_tail_config(!lower ? frames : (frames == 1) ? 3 : 0, frame_cycles);
  commit();
  arm();
  commit_watch = 1'b1;

  // Run the frames before the busy one
  for (int f = 1; f < frames; f++) begin
    sync_edge(rnd() % ClocksPerPfd);
    wait_frames_done(20_000);
  end

  // Stage the lowered count and start the busy frame
  if (lower) commit_tail_config(frames, unused_cycles);
  sync_cycle = longint'(pfd_count) + 2;
  commit_sync_at(sync_cycle, rnd() % ClocksPerPfd);
  lead_end = sync_cycle + SyncToChirp - LeadD + frame_cycles - 1;
  out_end = lead_end + LeadD;

  // Commit in mid-frame
  wait_pfd(20);
  if (lower) apb_write(RegCtrl, 32'h5);
  late_cycle = lead_end + late_clock / ClocksPerPfd;

  // Tail sync and later sync, and CTRL reads after edge 0 of the last output cycle and a PFD cycle
  // after the output end. Place the reads so that data two edges old, as PD_STATUS gives it, still
  // shows the state after edge 0 of the last output cycle and after the output end.
  fork
    begin
      if (tail >= 0) commit_sync_at(lead_end + tail, tail_edge);
      commit_sync_at(late_cycle, late_clock % ClocksPerPfd);
    end
    commit_read_pair(out_end, 2, ctrl_in_last, ctrl_after_end);
  join
  if (model.lead_end != lead_end)
    tb_error($sformatf("%s: model ended the frame in lead cycle %0d, the test in %0d", where,
                       model.lead_end, lead_end));
  while (current_cycle < late_cycle + SyncToChirp + 8) wait_pfd(1);

  // Read the outcome
  apb_read(RegFrameCtr, frame_ctr);
  apb_read(RegFlags, flags_value);
  apb_read(RegStatus, status);
  late_starts = 0;
  first_late = -1;
  foreach (commit_chirp_cycles[i])
    if (commit_chirp_cycles[i] > out_end) begin
      if (late_starts == 0) first_late = commit_chirp_cycles[i];
      late_starts++;
    end
  $display("  %s: lead end %0d, output end %0d, later sync at edge %0d of cycle %0d", where,
           lead_end, out_end, late_clock % ClocksPerPfd, late_cycle);
  $display("    arm %b then %b, commit %b then %b, FRAME_CTR %0d, sync flag %b, frame starts %0d, chirp starts after the end %0d",
           ctrl_in_last[0], ctrl_after_end[0], ctrl_in_last[2], ctrl_after_end[2], frame_ctr,
           flags_value[FlagSyncFrame], commit_frame_cycles.size(), late_starts);

  // Compare with the specification
  if (ctrl_in_last[0] !== 1'b1)
    tb_error($sformatf("%s: CTRL.arm reads 0 in the last output cycle", where));
  if (ctrl_in_last[2] !== 1'b0)
    tb_error($sformatf("%s: commit still pending %0d cycles after the lead end", where, LeadD - 1));
  if (ctrl_after_end[0] !== 1'b0)
    tb_error($sformatf("%s: CTRL.arm still set after the output end", where));
  if (flags_value[FlagSyncFrame] !== (tail >= 0))
    tb_error($sformatf("%s: sync-during-frame flag %b", where, flags_value[FlagSyncFrame]));
  if (frame_ctr !== 32'(frames))
    tb_error($sformatf("%s: FRAME_CTR %0d, expected %0d", where, frame_ctr, frames));
  if (commit_frame_cycles.size() != frames)
    tb_error($sformatf("%s: %0d frame starts on frame_start_o, expected %0d", where,
                       commit_frame_cycles.size(), frames));
  else if (commit_frame_cycles[$] != sync_cycle + SyncToChirp)
    tb_error($sformatf("%s: busy frame started in cycle %0d, expected %0d", where,
                       commit_frame_cycles[$], sync_cycle + SyncToChirp));
  if (late_starts != 0)
    tb_error($sformatf("%s: %0d chirp starts after the output end, first in cycle %0d", where,
                       late_starts, first_late));
  if (status[0] !== 1'b0) tb_error($sformatf("%s: STATUS reads armed at the end", where));
  check_flags(where);
  commit_watch = 1'b0;
  failed = tb_errors != errors_before;
endtask

// FRAME_COUNT lowered by a commit in mid-frame, with a sync on every edge from the last lead
// cycle of the frame to its last output cycle
task automatic commit_test_lowered_sync_tail();
  int unsigned cases;
  string failures[$];
  bit failed;
  set_watchdog(4_000_000);
  cases = 0;
  for (int frames = 1; frames <= 2; frames++) begin
    $display("commit lowered sync tail: FRAME_COUNT lowered to %0d in frame %0d", frames, frames);
    for (int tail = -1; tail <= int'(LeadD); tail++) begin
      for (int unsigned tail_edge = 0; tail_edge < ClocksPerPfd; tail_edge++) begin
        if (tail < 0 && tail_edge > 0) break;
        commit_tail_case(frames, 1'b1, tail, tail_edge,
                         CommitLateSync * ClocksPerPfd + cases % ClocksPerPfd, failed);
        cases++;
        if (failed)
          failures.push_back($sformatf("%0d frames, tail +%0d edge %0d", frames, tail, tail_edge));
      end
    end
  end
  $display("commit lowered sync tail: %0d of %0d cases failed", failures.size(), cases);
  foreach (failures[i]) $display("  failed: %s", failures[i]);
endtask

// A sync at each edge of the first output cycle after the last counted frame, with FRAME_COUNT
// set from the start or lowered in the last frame
task automatic commit_test_arm_end_sync();
  int unsigned cases;
  string failures[$];
  string count_word;
  bit failed;
  set_watchdog(2_000_000);
  cases = 0;
  for (int lower = 0; lower <= 1; lower++)
    for (int frames = 1; frames <= 2; frames++)
      for (int unsigned late_edge = 0; late_edge < ClocksPerPfd; late_edge++) begin
        count_word = lower ? "lowered" : "set";
        $display("arm end sync: %0d frames, count %s, sync at edge %0d after the output end",
                 frames, count_word, late_edge);
        commit_tail_case(frames, lower[0], -1, 0, (LeadD + 1) * ClocksPerPfd + late_edge, failed);
        cases++;
        if (failed)
          failures.push_back($sformatf("%0d frames, count %s, edge %0d", frames, count_word,
                                       late_edge));
      end
  $display("arm end sync: %0d of %0d cases failed", failures.size(), cases);
  foreach (failures[i]) $display("  failed: %s", failures[i]);
endtask
