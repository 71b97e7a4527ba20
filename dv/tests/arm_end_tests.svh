// Sync events at the edge after the last counted frame

task automatic arm_end_test_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "arm_end_trigger_edges": arm_end_test_trigger_edges();
    "arm_end_pin_write": arm_end_test_pin_write();
    "arm_end_commit_apply": arm_end_test_commit_apply();
    default: found = 1'b0;
  endcase
endtask

// Outcome of one case, seen on the DUT, predicted by the model or expected
typedef struct {
  longint start;
  bit arm_mid;
  bit arm_after;
  bit flag;
  longint frames;
} arm_end_outcome_t;

string arm_end_rows[$];

// Describe an outcome
function automatic string arm_end_text(arm_end_outcome_t outcome);
  string frame_text;
  frame_text = (outcome.start < 0) ? "no frame" :
      $sformatf("first chirp in cycle %0d, arm %b in the frame", outcome.start, outcome.arm_mid);
  return $sformatf("%s, arm %b after, flag %b, FRAME_CTR %0d", frame_text, outcome.arm_after,
                   outcome.flag, outcome.frames);
endfunction

// Compare two outcomes, arm in the frame only where a frame ran
function automatic bit arm_end_same(arm_end_outcome_t a, arm_end_outcome_t b);
  return a.start == b.start && (a.start < 0 || a.arm_mid == b.arm_mid) &&
      a.arm_after == b.arm_after && a.flag == b.flag && a.frames == b.frames;
endfunction

// Read the DUT and the model's predictions after an event, counting chirp starts after a cycle
task automatic arm_end_observe(input longint after_cycle, input longint event_cycle,
                             output arm_end_outcome_t seen, output arm_end_outcome_t predicted);
  logic [31:0] value;

  // Read arm while a frame started by the event would run
  while (current_cycle < event_cycle + SyncToChirp + 40) wait_pfd(1);
  apb_read(RegCtrl, value);
  seen.arm_mid = value[0];
  predicted.arm_mid = apb_pred_rdata[0];

  // Let that frame end
  while (current_cycle < event_cycle + SyncToChirp + SyncChirpCycles + 20) wait_pfd(1);
  seen.start = -1;
  foreach (start_cycles[i])
  if (seen.start < 0 && start_cycles[i] > after_cycle) seen.start = start_cycles[i];
  predicted.start = -1;
  if (model.frame != null && model.frame.sync_cycle + SyncToChirp > after_cycle)
    predicted.start = model.frame.sync_cycle + SyncToChirp;

  // Read arm, the flag and the frame counter
  apb_read(RegCtrl, value);
  seen.arm_after = value[0];
  predicted.arm_after = apb_pred_rdata[0];
  apb_read(RegFlags, value);
  seen.flag = value[FlagSyncFrame];
  predicted.flag = apb_pred_rdata[FlagSyncFrame];
  apb_read(RegFrameCtr, value);
  seen.frames = longint'(value);
  predicted.frames = longint'(apb_pred_rdata);
  if (longint'(sync_strobes) != seen.frames)
    tb_error($sformatf("%0d frame strobes on frame_start_o, FRAME_CTR %0d", sync_strobes,
                       seen.frames));
endtask

// Compare the DUT and the model with the expected outcome and keep a summary row
task automatic arm_end_judge(string what, arm_end_outcome_t expected, arm_end_outcome_t seen,
                           arm_end_outcome_t predicted);
  bit dut_ok;
  bit model_ok;
  dut_ok = arm_end_same(seen, expected);
  model_ok = arm_end_same(predicted, expected);
  $display("  %s", what);
  $display("    seen      %s", arm_end_text(seen));
  $display("    expected  %s", arm_end_text(expected));
  $display("    model     %s", arm_end_text(predicted));
  if (!dut_ok) tb_error($sformatf("%s: seen %s, expected %s", what, arm_end_text(seen),
                                  arm_end_text(expected)));
  if (!model_ok)
    tb_error($sformatf("%s: model predicts %s, expected %s", what, arm_end_text(predicted),
                       arm_end_text(expected)));
  arm_end_rows.push_back($sformatf("%s: DUT %s, model %s", what, dut_ok ? "as expected" : "DIFFERS",
                                 model_ok ? "as expected" : "DIFFERS"));
endtask

// Print one row per case
task automatic arm_end_summary(string test);
  $display("%s: %0d cases", test, arm_end_rows.size());
  foreach (arm_end_rows[i]) $display("  %s", arm_end_rows[i]);
endtask

// Give the cycle and the edge of a clock offset from E
function automatic longint arm_end_cycle_of(longint end_cycle, int offset);
  int clocks;
  clocks = int'(ClocksPerPfd);
  return end_cycle + 1 + longint'((offset < 0) ? -((-offset + clocks - 1) / clocks) :
                                  offset / clocks);
endfunction

function automatic int unsigned arm_end_phase_of(int offset);
  return unsigned'(((offset % int'(ClocksPerPfd)) + int'(ClocksPerPfd)) % int'(ClocksPerPfd));
endfunction

// FRAME_COUNT 1 by trigger, then a CTRL write completing at an edge around E
task automatic arm_end_trigger_case(logic [31:0] ctrl, int offset);
  longint sync_cycle;
  longint end_cycle;
  longint cycle;
  arm_end_outcome_t expected;
  arm_end_outcome_t seen;
  arm_end_outcome_t predicted;
  string what;
  sync_fresh_start(1);
  apb_write(RegCtrl, SyncCtrlArmSource);
  sync_trigger(sync_cycle);
  end_cycle = sync_frame_end(sync_cycle);
  cycle = arm_end_cycle_of(end_cycle, offset);
  what = $sformatf("write 0x%0h at %s (edge %0d of cycle P + %0d)", ctrl, sync_edge_name(offset),
                   arm_end_phase_of(offset), cycle - sync_cycle);

  // Write at the edge
  sync_trigger_at(ctrl, cycle, arm_end_phase_of(offset));
  arm_end_observe(end_cycle, cycle, seen, predicted);
  sync_expect_start("counted frame", sync_cycle);

  // Set the expected outcome
  expected = '{start: -1, arm_mid: 1'b0, arm_after: 1'b0, flag: offset < 0, frames: 1};
  if (offset >= 0 && ctrl[0]) begin
    expected.start = cycle + SyncToChirp;
    expected.arm_mid = 1'b1;
    expected.frames = 2;
  end
  arm_end_judge(what, expected, seen, predicted);
endtask

// Trigger writes of 0xB and 0xA at E - 1 to E + 2 after one counted frame
task automatic arm_end_test_trigger_edges();
  set_watchdog(400_000);
  $display("arm end trigger edges: FRAME_COUNT 1, trigger source, E is edge 0 of cycle P + %0d",
           SyncToChirp + SyncChirpCycles);
  for (int with_arm = 1; with_arm >= 0; with_arm--)
    for (int offset = -1; offset <= 2; offset++)
      arm_end_trigger_case(with_arm ? SyncCtrlArmTrigger : SyncCtrlTrigger, offset);
  arm_end_summary("arm end trigger edges");
endtask

// FRAME_COUNT 1 by sync_i, then an arm write at E or E + 1 and a rising edge first seen at E
task automatic arm_end_pin_case(int write_offset);
  longint sync_cycle;
  longint end_cycle;
  longint event_cycle;
  arm_end_outcome_t expected;
  arm_end_outcome_t seen;
  arm_end_outcome_t predicted;
  string what;
  bit err;
  sync_fresh_start(1);
  arm();
  sync_edge(0);
  sync_cycle = last_sync_pfd;
  end_cycle = sync_frame_end(sync_cycle);
  event_cycle = end_cycle + 1;
  what = $sformatf("arm write 0x1 at %s, sync_i first seen at E (edge 0 of cycle P + %0d)",
                   sync_edge_name(write_offset), event_cycle - sync_cycle);

  // Raise sync_i and write arm
  fork
    sync_at(event_cycle, 0);
    begin
      apb_write_at_lead(RegCtrl, 32'h1, arm_end_cycle_of(end_cycle, write_offset),
                        arm_end_phase_of(write_offset), err);
      if (err) tb_error("arm write ended with PSLVERR");
    end
  join
  arm_end_observe(end_cycle, event_cycle, seen, predicted);
  sync_expect_start("counted frame", sync_cycle);

  // A write at or before the event's edge lets it start a frame of a new count of one
  expected = '{start: -1, arm_mid: 1'b0, arm_after: 1'b1, flag: 1'b0, frames: 1};
  if (write_offset <= 0) begin
    expected.start = event_cycle + SyncToChirp;
    expected.arm_mid = 1'b1;
    expected.arm_after = 1'b0;
    expected.frames = 2;
  end
  arm_end_judge(what, expected, seen, predicted);
  if (write_offset <= 0) return;

  // Check that the later write armed a new count of one
  sync_edge(0);
  event_cycle = last_sync_pfd;
  arm_end_observe(end_cycle, event_cycle, seen, predicted);
  expected = '{start: event_cycle + SyncToChirp, arm_mid: 1'b1, arm_after: 1'b0, flag: 1'b0,
               frames: 2};
  arm_end_judge($sformatf("  then sync_i in cycle P + %0d", event_cycle - sync_cycle), expected, seen,
              predicted);
endtask

// Arm writes with sync_i at E, pin source
task automatic arm_end_test_pin_write();
  set_watchdog(300_000);
  $display("arm end pin write: FRAME_COUNT 1, pin source, E is edge 0 of cycle P + %0d",
           SyncToChirp + SyncChirpCycles);
  arm_end_pin_case(0);
  arm_end_pin_case(1);
  arm_end_summary("arm end pin write");
endtask
// Lead before E from which a write has one outcome
localparam int ArmEndSafeClocks = 6 * ClocksPerPfd;

// Last CTRL read of the apply search, in clocks after E
localparam int ArmEndLastRead = 12;

// Errors of the test's own checks, apart from the bench's comparison with the model
int unsigned arm_end_check_errors = 0;

function automatic void arm_end_fail(string msg);
  arm_end_check_errors++;
  tb_error(msg);
endfunction

// Count output mismatches with the model, which the scoreboards report only up to their limit
function automatic int unsigned arm_end_output_mismatches();
  return mod_errors + start_errors + tx_errors + adc_errors + phase_errors + frame_errors +
      stable_errors;
endfunction

// Run one counted frame with the pin source and stage the same configuration during it
task automatic arm_end_commit_setup(output longint sync_cycle, output longint end_cycle);
  sync_fresh_start(1);
  arm();
  sync_edge(0);
  sync_cycle = last_sync_pfd;
  end_cycle = sync_frame_end(sync_cycle);
  wait_pfd(40);
  rewrite_tables();
  apb_write(RegFrameCount, 32'd1);
endtask

// Write commit and arm at a clock offset from E
task automatic arm_end_commit_write(input longint end_cycle, input int offset);
  bit err;
  apb_write_at_lead(RegCtrl, SyncCtrlArmCommit, arm_end_cycle_of(end_cycle, offset),
                    arm_end_phase_of(offset), err);
  if (err) arm_end_fail("commit and arm write ended with PSLVERR");
endtask

// Read CTRL so that it completes at a chosen clock
task automatic arm_end_read_ctrl_at(input longint clock, output logic [31:0] value,
                                    output bit placed);
  sync_read_at_setup(RegCtrl, clock - 2, value, placed);
  if (placed && longint'(apb_last_clk) != clock)
    arm_end_fail($sformatf("CTRL read completed at clock %0d, aimed at %0d", apb_last_clk, clock));
endtask

// Write 0x5 at a clock offset from E and find its apply clock with one CTRL read per run. As in
// arm_apply it is the clock before the first read that shows commit clear. The run of that read
// goes on to check arm, a later sync_i edge and the frame counter.
task automatic arm_end_apply_case(input int offset, input int first_read);
  longint sync_cycle;
  longint end_cycle;
  longint e_clk;
  longint apply_offset;
  longint late_sync;
  longint late_start;
  logic [31:0] value;
  logic [31:0] frames;
  bit placed;
  bit late;
  bit arm_at_apply;
  bit arm_after;
  bit arm_last;
  bit flag;
  int unsigned late_starts;
  int unsigned runs;
  int unsigned checks_before;
  int unsigned bus_before;
  int unsigned outputs_before;
  int unsigned check_errors;
  string what;
  string reads;
  string start_text;
  what = $sformatf("0x5 written at %s", sync_edge_name(offset));
  checks_before = arm_end_check_errors;
  bus_before = apb_errors;
  outputs_before = arm_end_output_mismatches();
  apply_offset = -1000;
  runs = 0;
  reads = "";

  // Search the apply clock
  for (int read_offset = first_read; read_offset <= ArmEndLastRead; read_offset++) begin
    arm_end_commit_setup(sync_cycle, end_cycle);
    e_clk = sync_edge_clk(end_cycle + 1, 0);
    arm_end_commit_write(end_cycle, offset);
    if (longint'(apb_last_clk) != e_clk + offset)
      arm_end_fail($sformatf("%s: write completed at clock %0d, aimed at %0d", what, apb_last_clk,
                             e_clk + offset));
    arm_end_read_ctrl_at(e_clk + read_offset, value, placed);
    runs++;
    if (!placed) begin
      arm_end_fail($sformatf("%s: CTRL read at %s could not be placed", what,
                             sync_edge_name(read_offset)));
      break;
    end
    reads = {reads, $sformatf(" %0h", value[2:0])};
    if (value[2] === 1'b0) begin
      if (read_offset == first_read)
        arm_end_fail($sformatf("%s: commit already applied at the first read, at %s", what,
                               sync_edge_name(read_offset)));
      else apply_offset = read_offset - 1;
      break;
    end
    if (read_offset == ArmEndLastRead)
      arm_end_fail($sformatf("%s: commit still pending at %s", what,
                             sync_edge_name(ArmEndLastRead)));
  end
  $display("  %s: CTRL reads from %s in %0d runs:%s", what, sync_edge_name(first_read), runs,
           reads);
  if (apply_offset == -1000) begin
    arm_end_rows.push_back($sformatf("%s: apply clock not measured", what));
    return;
  end
  late = apply_offset >= 0;
  arm_at_apply = value[0];

  // Check the apply clock and arm at the apply
  if (offset <= -ArmEndSafeClocks && apply_offset >= -1)
    arm_end_fail($sformatf("%s: applied at %s, expected before E - 1", what,
                           sync_edge_name(int'(apply_offset))));
  if (late && arm_at_apply !== 1'b1)
    arm_end_fail($sformatf("%s: applied at %s, then CTRL.arm reads 0", what,
                           sync_edge_name(int'(apply_offset))));
  if (!late && apply_offset < -1 && arm_at_apply !== 1'b1)
    arm_end_fail($sformatf("%s: applied at %s, then CTRL.arm reads 0 before the frame ends",
                           what, sync_edge_name(int'(apply_offset))));

  // Read arm after the frame
  while (current_cycle < end_cycle + 8) wait_pfd(1);
  apb_read(RegCtrl, value);
  arm_after = value[0];
  if (arm_after !== late)
    arm_end_fail($sformatf("%s: applied at %s, CTRL.arm reads %b after the frame, expected %b",
                           what, sync_edge_name(int'(apply_offset)), arm_after, late));

  // Send a later sync and let a frame it starts run out
  late_sync = current_cycle + 4;
  sync_at(late_sync, 0);
  while (current_cycle < late_sync + SyncToChirp + SyncChirpCycles + 20) wait_pfd(1);
  sync_expect_start("counted frame", sync_cycle);
  late_starts = 0;
  late_start = -1;
  foreach (start_cycles[i])
  if (start_cycles[i] > end_cycle) begin
    if (late_starts == 0) late_start = start_cycles[i];
    late_starts++;
  end
  start_text = (late_starts == 0) ? "no frame" :
      $sformatf("%0d chirp starts, first in cycle S + %0d", late_starts, late_start - late_sync);

  // Read arm, the flag and the frame counter
  apb_read(RegCtrl, value);
  arm_last = value[0];
  apb_read(RegFlags, value);
  flag = value[FlagSyncFrame];
  apb_read(RegFrameCtr, frames);

  // Check the later sync's outcome
  if (late && (late_starts != 1 || late_start != late_sync + SyncToChirp))
    arm_end_fail($sformatf("%s: later sync in cycle S: %s, expected one in cycle S + %0d", what,
                           start_text, SyncToChirp));
  if (!late && late_starts != 0)
    arm_end_fail($sformatf("%s: later sync in cycle S: %s, expected no frame", what, start_text));
  if (arm_last !== 1'b0)
    arm_end_fail($sformatf("%s: CTRL.arm reads 1 after the later sync", what));
  if (flag !== 1'b0)
    arm_end_fail($sformatf("%s: later sync set the sync-during-frame flag", what));
  if (frames != (late ? 32'd2 : 32'd1) || longint'(sync_strobes) != longint'(frames))
    arm_end_fail($sformatf("%s: FRAME_CTR %0d, %0d frame strobes, expected %0d", what, frames,
                           sync_strobes, late ? 2 : 1));

  // Keep a summary row
  check_errors = arm_end_check_errors - checks_before;
  arm_end_rows.push_back($sformatf(
                         "%s: applied at %s, arm %b then %b, later sync %s, arm %b, flag %b, FRAME_CTR %0d: %s, bench %0d bus and %0d output mismatches",
                         what,
                         sync_edge_name(int'(apply_offset)),
                         arm_at_apply,
                         arm_after,
                         start_text,
                         arm_last,
                         flag,
                         frames,
                         (check_errors == 0) ? "as the row requires" :
                             $sformatf("%0d check errors", check_errors),
                         apb_errors - bus_before,
                         arm_end_output_mismatches() - outputs_before
                         ));
endtask

// Commit and arm in one write in the last counted frame, at L - 40 and at each clock from
// E - 21 to E - 1, FRAME_COUNT 1
task automatic arm_end_test_commit_apply();
  set_watchdog(2_000_000);
  arm_end_rows.delete();
  $display("arm end commit apply: FRAME_COUNT 1, pin source, E is edge 0 of cycle P + %0d",
           SyncToChirp + SyncChirpCycles);

  // Write 40 cycles before the last lead cycle
  arm_end_apply_case(-int'(ClocksPerPfd * (LeadD + 41)), -int'(ClocksPerPfd * 8));

  // Write at each clock of the frame's tail
  for (int offset = -21; offset <= -1; offset++) arm_end_apply_case(offset, offset + 4);

  arm_end_summary("arm end commit apply");
  $display("arm end commit apply: %0d errors of the test's checks, %0d from the bench",
           arm_end_check_errors, tb_errors - arm_end_check_errors);
  $display("arm end commit apply: bench %0d bus and %0d output mismatches", apb_errors,
           arm_end_output_mismatches());
endtask
