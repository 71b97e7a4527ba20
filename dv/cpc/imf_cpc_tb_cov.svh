// Functional coverage of the cascade calibration engine

// The groups sample the pins that the bench drives and sees at each edge, the
// APB transfers that complete and the model, after the monitor has stepped
// the model. None of them reads a signal inside the design.

typedef enum int {
  CovRunAccepted,
  CovRunRejected,
  CovRunReloaded,
  CovRunIncomplete,
  CovRunRefFault,
  CovRunResidual,
  CovRunMotion
} cov_run_e;

typedef enum int {
  CovFaultTx,
  CovFaultRx,
  CovFaultChip
} cov_fault_e;

typedef enum int {
  CovFateCounted,
  CovFateIgnored,
  CovFateShort,
  CovFateFramed,
  CovFateOverrun,
  CovFateClosing
} cov_fate_e;

typedef enum int {
  CovErrUnmappedRead,
  CovErrUnmappedWrite,
  CovErrReadOnly,
  CovErrResultWrite,
  CovErrChirpsZero,
  CovErrChirpsHigh,
  CovErrLenLow,
  CovErrLenHigh,
  CovErrRefBusyRead,
  CovErrRefBusyWrite,
  CovErrResultBusyRead
} cov_error_e;

// One value per row of the table of concurrent requests, two where a row
// names two cases
typedef enum int {
  CovMeetFrameResult,
  CovMeetFrameClear,
  CovMeetClearResult,
  CovMeetClearSolve,
  CovMeetFrameRunStart,
  CovMeetFrameCollect,
  CovMeetFrameRestart,
  CovMeetCountContEnd,
  CovMeetFirstLast,
  CovMeetFirstLastFraming,
  CovMeetOverrunBefore,
  CovMeetOverrunAfter,
  CovMeetStartCollect,
  CovMeetStartSolve,
  CovMeetSettingRun,
  CovMeetTableStart,
  CovMeetTableEnd,
  CovMeetCntClearEvent,
  CovMeetFlagClearEvent
} cov_meet_e;

// Outcome of each run, at its result edge or its incomplete end
covergroup cg_run with function sample (cov_run_e outcome);
  cp_outcome: coverpoint outcome {
    bins accepted = {CovRunAccepted};
    bins rejected = {CovRunRejected};
    bins reloaded = {CovRunReloaded};
    bins incomplete = {CovRunIncomplete};
    bins reference_fault = {CovRunRefFault};
    bins residual = {CovRunResidual};
    bins motion = {CovRunMotion};
  }
endgroup

// Fault bits of each solved run, by kind and transceiver
covergroup cg_fault with function sample (cov_fault_e kind, int chip);
  cp_kind: coverpoint kind {
    bins transmitter = {CovFaultTx};
    bins receiver = {CovFaultRx};
    bins transceiver = {CovFaultChip};
  }
  cp_chip: coverpoint chip {
    bins chip0 = {0};
    bins chip1 = {1};
    bins chip2 = {2};
    bins chip3 = {3};
  }
  x_kind_chip: cross cp_kind, cp_chip;
endgroup

// Fate of each judged window
covergroup cg_window with function sample (cov_fate_e fate);
  cp_fate: coverpoint fate {
    bins counted = {CovFateCounted};
    bins ignored_tag = {CovFateIgnored};
    bins short_window = {CovFateShort};
    bins framed = {CovFateFramed};
    bins overrun_dropped = {CovFateOverrun};
    bins closing = {CovFateClosing};
  }
endgroup

// Sign and applied codes of each run that updates the tracking
covergroup cg_track with function sample (bit tx_sign, bit tx_applied);
  cp_tx_sign: coverpoint tx_sign {bins plus = {0}; bins minus = {1};}
  cp_tx_applied: coverpoint tx_applied {bins plain = {0}; bins applied = {1};}
  x_sign_applied: cross cp_tx_sign, cp_tx_applied;
endgroup

// Cause of each PSLVERR
covergroup cg_error with function sample (cov_error_e cause);
  cp_cause: coverpoint cause {
    bins unmapped_read = {CovErrUnmappedRead};
    bins unmapped_write = {CovErrUnmappedWrite};
    bins read_only = {CovErrReadOnly};
    bins result_write = {CovErrResultWrite};
    bins chirps_zero = {CovErrChirpsZero};
    bins chirps_above_16 = {CovErrChirpsHigh};
    bins len_below_64 = {CovErrLenLow};
    bins len_above_4096 = {CovErrLenHigh};
    bins ref_read_busy = {CovErrRefBusyRead};
    bins ref_write_busy = {CovErrRefBusyWrite};
    bins result_read_busy = {CovErrResultBusyRead};
  }
endgroup

// Requests that meet at one edge
covergroup cg_meet with function sample (cov_meet_e meeting);
  cp_meeting: coverpoint meeting {
    bins frame_at_result = {CovMeetFrameResult};
    bins frame_at_clear = {CovMeetFrameClear};
    bins clear_at_result = {CovMeetClearResult};
    bins clear_in_solve = {CovMeetClearSolve};
    bins frame_at_run_start = {CovMeetFrameRunStart};
    bins frame_set_collecting = {CovMeetFrameCollect};
    bins frame_set_restarts = {CovMeetFrameRestart};
    bins count_at_cont_end = {CovMeetCountContEnd};
    bins first_last = {CovMeetFirstLast};
    bins first_last_framing = {CovMeetFirstLastFraming};
    bins overrun_before_count = {CovMeetOverrunBefore};
    bins overrun_after_count = {CovMeetOverrunAfter};
    bins start_collecting = {CovMeetStartCollect};
    bins start_solving = {CovMeetStartSolve};
    bins setting_in_run = {CovMeetSettingRun};
    bins table_at_run_start = {CovMeetTableStart};
    bins table_at_run_end = {CovMeetTableEnd};
    bins cnt_clear_at_event = {CovMeetCntClearEvent};
    bins flag_clear_at_event = {CovMeetFlagClearEvent};
  }
endgroup

cg_run cov_run = new();
cg_fault cov_fault = new();
cg_window cov_window = new();
cg_track cov_track = new();
cg_error cov_error = new();
cg_meet cov_meet = new();

// Model figures after the last edge
typedef struct {
  int started;
  int solved;
  int accepted;
  int rejected;
  int reloaded;
  int counted;
  int ignored;
  int dropped;
  int refused;
  int taken;
  int failed;
} cov_tally_t;

cov_tally_t cov_tally_q;
imf_cpc_state_e cov_state_q = CpcIdle;
bit cov_open_q = 1'b0;
bit cov_judged_q = 1'b0;
bit cov_counted_q = 1'b0;
bit cov_arm_due = 1'b0;
bit cov_clear_due = 1'b0;
bit cov_cnt_clear_due = 1'b0;
bit cov_cont_off_due = 1'b0;
bit cov_clear_wait_q = 1'b0;
longint cov_flag_until_q[CpcNumFlags];
imf_cpc_state_e cov_change_to = CpcIdle;
bit cov_valid_q = 1'b0;

// Pins at the edge, before the design's registers move, and the frame start
// that the model acted on there
logic cov_rst_n;
logic cov_pslverr;
logic cov_frame_start;
cpc_rx_pins_t cov_rx;

function automatic cov_tally_t cov_tally_now();
  cov_tally_t t;
  t.started = model.runs_started;
  t.solved = model.runs_solved;
  t.accepted = model.accepted_runs;
  t.rejected = model.rejected_runs;
  t.reloaded = model.reloaded_runs;
  t.counted = model.windows_counted;
  t.ignored = model.windows_ignored;
  t.dropped = model.windows_dropped;
  t.refused = model.sets_refused;
  t.taken = model.sets_taken;
  t.failed = model.failed_runs;
  return t;
endfunction

// Remember the model's state for the next edge
function automatic void cov_remember();
  cov_tally_q = cov_tally_now();
  cov_state_q = model.state;
  cov_open_q = model.open;
  cov_judged_q = model.open && !model.win_dropped && !model.win_counted &&
      (model.win_class == WinMeasured || model.win_class == WinClosing);
  cov_counted_q = model.open && model.win_counted;
  cov_arm_due = model.arm_pulse;
  cov_clear_due = model.clear_pulse;
  cov_cnt_clear_due = model.cnt_clear_pulse;
  cov_cont_off_due = model.cont_off_pulse;
  cov_clear_wait_q = model.clear_waiting;
  for (int f = 0; f < CpcNumFlags; f++) cov_flag_until_q[f] = model.flag_until[f];
  cov_valid_q = 1'b1;
endfunction

// Outcomes, faults and tracking of the runs that ended at this edge
function automatic void cov_run_side(cov_tally_t now, bit incomplete);
  if (incomplete) cov_run.sample(CovRunIncomplete);
  if (now.solved == cov_tally_q.solved) return;

  // Outcome
  if (model.sol_ref_fault) cov_run.sample(CovRunRefFault);
  if (!model.sol_ref_fault && model.sol_resid_fault) cov_run.sample(CovRunResidual);
  if (!model.sol_ref_fault && model.sol_motion_fault) cov_run.sample(CovRunMotion);
  if (now.rejected != cov_tally_q.rejected) cov_run.sample(CovRunRejected);
  if (now.reloaded != cov_tally_q.reloaded) cov_run.sample(CovRunReloaded);
  else if (now.accepted != cov_tally_q.accepted) cov_run.sample(CovRunAccepted);

  // Fault bits by transceiver
  for (int k = 0; k < CpcChips; k++) begin
    if (model.sol_tx_fault[CpcPerChip*k+:CpcPerChip] != '0) cov_fault.sample(CovFaultTx, k);
    if (model.sol_rx_fault[CpcPerChip*k+:CpcPerChip] != '0) cov_fault.sample(CovFaultRx, k);
    if (model.sol_chip_fault[k]) cov_fault.sample(CovFaultChip, k);
  end

  // Sign and applied codes of an update
  if (now.accepted != cov_tally_q.accepted)
    cov_track.sample(model.sol_run.cfg.tx_sign, model.sol_run.cfg.tx_applied);
endfunction

// Window fates at this edge
function automatic void cov_window_side(cov_tally_t now);
  if (now.counted != cov_tally_q.counted) begin
    if (cov_state_q == CpcCollect && model.state == CpcSolve) cov_window.sample(CovFateClosing);
    else cov_window.sample(CovFateCounted);
  end
  if (now.ignored != cov_tally_q.ignored) cov_window.sample(CovFateIgnored);
  if (now.dropped != cov_tally_q.dropped) begin
    if (now.refused != cov_tally_q.refused) cov_window.sample(CovFateOverrun);
    else if (cov_rx.first) cov_window.sample(CovFateFramed);
    else cov_window.sample(CovFateShort);
  end
endfunction

// Cause of a refused transfer that completed at this edge
function automatic void cov_bus_side(longint t);
  cpc_bus_pred_t done;
  logic [31:0] care;
  logic [31:0] merged;
  if (!model.bus_done_valid || model.bus_done.due != t) return;
  done = model.bus_done;

  // Settings written while a run collects or solves
  if (done.write && cov_pslverr === 1'b0 && done.addr >= CpcRegMask &&
      done.addr <= CpcRegStep && cov_state_q != CpcIdle)
    cov_meet.sample(CovMeetSettingRun);

  // Table access near a run start or a result edge, which may go either way
  if (done.table_access && done.err_either && cov_change_to != CpcSolve)
    cov_meet.sample(cov_change_to == CpcCollect ? CovMeetTableStart : CovMeetTableEnd);
  if (cov_pslverr !== 1'b1) return;

  // Every cause of the error
  if (done.table_access) begin
    if (done.addr >= CpcWinResult)
      cov_error.sample(done.write ? CovErrResultWrite : CovErrResultBusyRead);
    else cov_error.sample(done.write ? CovErrRefBusyWrite : CovErrRefBusyRead);
    return;
  end
  if (!model.reg_mapped(done.addr)) begin
    cov_error.sample(done.write ? CovErrUnmappedWrite : CovErrUnmappedRead);
    return;
  end
  if (!model.reg_writable(done.addr)) begin
    cov_error.sample(CovErrReadOnly);
    return;
  end
  merged = model.merge(model.reg_value(done.addr, 0, care), done.wdata, done.strb);
  if (done.addr == CpcRegRun)
    cov_error.sample(merged[12:8] == 0 ? CovErrChirpsZero : CovErrChirpsHigh);
  if (done.addr == CpcRegMeas)
    cov_error.sample(merged[28:16] < CpcLenMin ? CovErrLenLow : CovErrLenHigh);
endfunction

// Requests that met at this edge
function automatic void cov_meet_side(longint t, cov_tally_t now, bit incomplete);
  bit solved;
  bit clear_acts;
  bit taken;
  bit refused;
  bit events;
  solved = now.solved != cov_tally_q.solved;
  taken = now.taken != cov_tally_q.taken;
  refused = now.refused != cov_tally_q.refused;

  // Frame strobe against a result, a clear and a run start
  clear_acts = (cov_clear_due && cov_state_q != CpcSolve) || (solved && cov_clear_wait_q) ||
      (solved && cov_clear_due);
  if (cov_frame_start && solved && now.accepted != cov_tally_q.accepted)
    cov_meet.sample(CovMeetFrameResult);
  if (cov_frame_start && clear_acts) cov_meet.sample(CovMeetFrameClear);
  if (cov_frame_start && now.started != cov_tally_q.started)
    cov_meet.sample(CovMeetFrameRunStart);

  // Clear against a solve
  if (cov_clear_due && solved) cov_meet.sample(CovMeetClearResult);
  if (cov_clear_due && cov_state_q == CpcSolve && !solved) cov_meet.sample(CovMeetClearSolve);

  // Set 0 of a frame while collecting
  if (taken && cov_rx.first && cov_rx.frame && cov_state_q == CpcCollect) begin
    cov_meet.sample(CovMeetFrameCollect);
    if (now.started != cov_tally_q.started) cov_meet.sample(CovMeetFrameRestart);
  end

  // Last measured set at the edge that cont ends the run
  if (cov_cont_off_due && cov_state_q == CpcCollect && taken && !cov_rx.first && cov_judged_q &&
      model.win_taken == int'(model.snap.cfg.skip) + int'(model.snap.cfg.len))
    cov_meet.sample(CovMeetCountContEnd);

  // Window of one set
  if (taken && cov_rx.first && cov_rx.last)
    cov_meet.sample(cov_open_q ? CovMeetFirstLastFraming : CovMeetFirstLast);

  // Overrun before and after the last measured set
  if (refused && now.dropped != cov_tally_q.dropped) cov_meet.sample(CovMeetOverrunBefore);
  if (refused && cov_counted_q) cov_meet.sample(CovMeetOverrunAfter);

  // Start while busy
  if (cov_arm_due && cov_state_q == CpcCollect) cov_meet.sample(CovMeetStartCollect);
  if (cov_arm_due && cov_state_q == CpcSolve) cov_meet.sample(CovMeetStartSolve);

  // Counter clear at an event
  events = now.accepted != cov_tally_q.accepted || now.rejected != cov_tally_q.rejected ||
      now.failed != cov_tally_q.failed || now.counted != cov_tally_q.counted ||
      now.ignored != cov_tally_q.ignored || now.dropped != cov_tally_q.dropped || refused ||
      incomplete;
  if (cov_cnt_clear_due && events) cov_meet.sample(CovMeetCntClearEvent);

  // Flag clear at an event of the same flag
  if (model.bus_done_valid && model.bus_done.due == t && model.bus_done.write &&
      model.bus_done.addr == CpcRegFlags && cov_pslverr === 1'b0)
    for (int f = 0; f < CpcNumFlags; f++)
      if (model.bus_done.strb[f/8] && model.bus_done.wdata[f] &&
          model.flag_until[f] != cov_flag_until_q[f]) begin
        cov_meet.sample(CovMeetFlagClearEvent);
        break;
      end
endfunction

// Sample after every edge once the monitor has stepped the model
always begin
  @(posedge clk);
  cov_rst_n = rst_n;
  cov_pslverr = pslverr;
  cov_rx = '{rx_valid, rx_first, rx_last, rx_data, rx_tx, rx_frame};
  #0.5;
  if (cov_rst_n !== 1'b1 || model == null) begin
    cov_valid_q = 1'b0;
  end else begin
    cov_frame_start = model.frame_acted;
    if (cov_valid_q) begin
      cov_tally_t now;
      bit incomplete;
      now = cov_tally_now();
      incomplete = cov_state_q == CpcCollect &&
          (model.state == CpcIdle || now.started != cov_tally_q.started);
      if (model.state != cov_state_q || now.started != cov_tally_q.started)
        cov_change_to = model.state;
      cov_run_side(now, incomplete);
      cov_window_side(now);
      cov_bus_side(edge_count);
      cov_meet_side(edge_count, now, incomplete);
    end
    cov_remember();
  end
end
