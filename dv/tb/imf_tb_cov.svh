// Functional coverage of the test plan

// Every group samples the ports and the model after the edge has been handled. Two groups
// peek into the design where no port shows the event: the engine swap request at the
// predistortion unit (u_dut.u_pd.cal_i.swap_req) and the running table update
// (u_dut.u_cal.upd_busy).

// Design nets that no port shows
// The netlist build has neither net, and its runs use no test that needs them.
`ifndef IMF_NETLIST
wire peek_update_busy = u_dut.u_cal.upd_busy;
wire peek_engine_swap = u_dut.u_pd.cal_i.swap_req;
`else
wire peek_update_busy = 1'b0;
wire peek_engine_swap = 1'b0;
`endif

typedef enum int {
  CovDirUp,
  CovDirDown,
  CovDirCw
} cov_direction_e;

typedef enum int {
  CovSignNegative,
  CovSignZero,
  CovSignPositive
} cov_sign_e;

typedef enum int {
  CovSourceBus,
  CovSourceEngine
} cov_source_e;

typedef enum int {
  CovBeforeStart,
  CovAtStart,
  CovAfterStart,
  CovAwayFromStart
} cov_timing_e;

typedef enum int {
  CovSyncPin,
  CovSyncTrigger
} cov_sync_source_e;

typedef enum int {
  CovStateIdle,
  CovStateArmed,
  CovStateInFrame
} cov_state_e;

typedef enum int {
  CovErrUnmapped,
  CovErrReadOnly,
  CovErrLocked,
  CovErrStrobe,
  CovErrBankActive,
  CovErrBankPending,
  CovErrBankOwned,
  CovErrSwapOwned,
  CovErrNone
} cov_error_e;

typedef enum int {
  CovPassDiscarded,
  CovPassFrozen,
  CovPassDiverged,
  CovPassUpdated
} cov_pass_e;

typedef enum int {
  CovStopDisable,
  CovStopFreeze,
  CovStopCommit,
  CovStopRetarget,
  CovStopProfileWrite
} cov_stop_e;

typedef enum int {
  CovRunOne,
  CovRunShort,
  CovRunMaxGap,
  CovRunEnded
} cov_run_e;

typedef enum int {
  CovCornerSwapAtStart,
  CovCornerCrossNearLimit,
  CovCornerSyncInFrame,
  CovCornerFracZeroPlain,
  CovCornerBeatNearOrigin
} cov_corner_e;

typedef enum int {
  CovSeqIdle,
  CovSeqArmed,
  CovSeqSynced,
  CovSeqIdlePhase,
  CovSeqRamp,
  CovSeqReturn,
  CovSeqDrain,
  CovSeqCommit
} cov_seq_e;

// Modulus offset from the integer part of the corrected FCW
covergroup cg_modulus with function sample (int offset, bit dither);
  cp_offset: coverpoint offset {
    bins minus3 = {-3};
    bins minus2 = {-2};
    bins minus1 = {-1};
    bins zero = {0};
    bins plus1 = {1};
    bins plus2 = {2};
    bins plus3 = {3};
    bins plus4 = {4};
  }
  cp_dither: coverpoint dither {bins off = {0}; bins on = {1};}
  x_offset_dither: cross cp_offset, cp_dither;
endgroup

// Chirps as they start in the lead timeline
covergroup cg_chirp with function sample (
    int profile, cov_direction_e direction, cov_sign_e offset_sign, bit jitter
);
  cp_profile: coverpoint profile {
    bins p0 = {0};
    bins p1 = {1};
    bins p2 = {2};
    bins p3 = {3};
    bins p4 = {4};
    bins p5 = {5};
    bins p6 = {6};
    bins p7 = {7};
  }
  cp_direction: coverpoint direction {
    bins up = {CovDirUp};
    bins down = {CovDirDown};
    bins cw = {CovDirCw};
  }
  cp_offset: coverpoint offset_sign {
    bins negative = {CovSignNegative};
    bins zero = {CovSignZero};
    bins positive = {CovSignPositive};
  }
  cp_jitter: coverpoint jitter {bins none = {0}; bins some = {1};}
  x_offset_jitter: cross cp_offset, cp_jitter;
endgroup

// Loops of a frame at its first chirp
covergroup cg_frame with function sample (int loops);
  cp_loops: coverpoint loops {bins one = {1}; bins several = {[2 : 65535]};}
endgroup

// Bank swap requests against the nearest lead chirp start
covergroup cg_swap with function sample (cov_source_e source, cov_timing_e timing);
  cp_source: coverpoint source {bins bus = {CovSourceBus}; bins engine = {CovSourceEngine};}
  cp_timing: coverpoint timing {
    bins before_start = {CovBeforeStart};
    bins at_start = {CovAtStart};
    bins after_start = {CovAfterStart};
  }
  x_source_timing: cross cp_source, cp_timing;
endgroup

// Sync events against the state they find
covergroup cg_sync with function sample (cov_sync_source_e source, cov_state_e state);
  cp_source: coverpoint source {bins pin = {CovSyncPin}; bins trigger = {CovSyncTrigger};}
  cp_state: coverpoint state {
    bins idle = {CovStateIdle};
    bins armed = {CovStateArmed};
    bins in_frame = {CovStateInFrame};
  }
  x_source_state: cross cp_source, cp_state;
endgroup

// Commit writes against the state they find
covergroup cg_commit with function sample (bit in_frame, bit with_arm);
  cp_in_frame: coverpoint in_frame {bins idle = {0}; bins in_frame = {1};}
  cp_arm: coverpoint with_arm {bins alone = {0}; bins with_arm = {1};}
  x_frame_arm: cross cp_in_frame, cp_arm;
endgroup

// Cause of each PSLVERR
covergroup cg_error with function sample (cov_error_e cause);
  cp_cause: coverpoint cause {
    bins unmapped = {CovErrUnmapped};
    bins read_only = {CovErrReadOnly};
    bins locked = {CovErrLocked};
    bins strobe = {CovErrStrobe};
    bins bank_active = {CovErrBankActive};
    bins bank_pending = {CovErrBankPending};
    bins bank_owned = {CovErrBankOwned};
    bins swap_owned = {CovErrSwapOwned};
  }
endgroup

// Sticky flags set and cleared
covergroup cg_flags with function sample (int flag, bit flag_set);
  cp_flag: coverpoint flag {
    bins mod_range = {FlagModRange};
    bins swap_collision = {FlagSwapColl};
    bins sync_in_frame = {FlagSyncFrame};
    bins config_error = {FlagConfig};
    bins cal_diverged = {FlagCalDiv};
    bins cal_converged = {FlagCalConv};
    bins monitor = {FlagMonitor};
    bins cal_pass = {FlagCalPass};
  }
  cp_change: coverpoint flag_set {bins cleared = {0}; bins raised = {1};}
  x_flag_change: cross cp_flag, cp_change;
endgroup

// Calibration pass results
covergroup cg_cal_pass with function sample (cov_pass_e result, bit converged);
  cp_result: coverpoint result {
    bins discarded = {CovPassDiscarded};
    bins frozen = {CovPassFrozen};
    bins diverged = {CovPassDiverged};
    bins updated = {CovPassUpdated};
  }
  cp_converged: coverpoint converged {bins no = {0}; bins yes = {1};}
endgroup

// Events that meet a running table update
covergroup cg_update_stop with function sample (cov_stop_e stop_kind);
  cp_stop: coverpoint stop_kind {
    bins disable_engine = {CovStopDisable};
    bins freeze = {CovStopFreeze};
    bins commit = {CovStopCommit};
    bins retarget = {CovStopRetarget};
    bins profile_write = {CovStopProfileWrite};
  }
endgroup

// Monitor rejection runs against MON_CFG.max_gap
covergroup cg_mon_run with function sample (cov_run_e run);
  cp_run: coverpoint run {
    bins one = {CovRunOne};
    bins short_run = {CovRunShort};
    bins max_gap = {CovRunMaxGap};
    bins ended = {CovRunEnded};
  }
endgroup

// Corner cases of the requirements
covergroup cg_corner with function sample (cov_corner_e corner);
  cp_corner: coverpoint corner {
    bins swap_at_start = {CovCornerSwapAtStart};
    bins cross_near_limit = {CovCornerCrossNearLimit};
    bins sync_in_frame = {CovCornerSyncInFrame};
    bins frac_zero_plain = {CovCornerFracZeroPlain};
    bins beat_near_origin = {CovCornerBeatNearOrigin};
  }
endgroup

// Sequencer state at a reset
covergroup cg_reset with function sample (cov_seq_e state);
  cp_state: coverpoint state {
    bins idle = {CovSeqIdle};
    bins armed = {CovSeqArmed};
    bins synced = {CovSeqSynced};
    bins idle_phase = {CovSeqIdlePhase};
    bins ramp = {CovSeqRamp};
    bins return_phase = {CovSeqReturn};
    bins drain = {CovSeqDrain};
    bins commit = {CovSeqCommit};
  }
endgroup

cg_modulus cov_modulus = new();
cg_chirp cov_chirp = new();
cg_frame cov_frame = new();
cg_swap cov_swap = new();
cg_sync cov_sync = new();
cg_commit cov_commit = new();
cg_error cov_error = new();
cg_flags cov_flags = new();
cg_cal_pass cov_cal_pass = new();
cg_update_stop cov_update_stop = new();
cg_mon_run cov_mon_run = new();
cg_corner cov_corner = new();
cg_reset cov_reset = new();

// Bench state of the samplers
typedef struct {
  cov_source_e source;
  longint cycle;
} cov_request_t;

localparam int CovStartWindow = 2;
localparam int CovNearOrigin = 1024;

// Classified swap requests, for the tests that aim at them
int unsigned cov_swap_hits[2][4];

cov_request_t cov_requests[$];
bit [NumFlags-1:0] cov_flags_q = '0;
longint unsigned cov_passes_q = 0;
longint unsigned cov_runs_q = 0;
bit cov_engine_swap_q = 1'b0;
cov_state_e cov_state_before = CovStateIdle;
bit cov_lead_busy_before = 1'b0;
cov_error_e cov_error_cause = CovErrNone;
bit [31:0] cov_cal_ctrl_before = '0;
bit cov_sync_seen_q = 1'b0;
bit cov_resync = 1'b1;
bit cov_update_before = 1'b0;

// State of the sequencer that a sync event or a write finds
function automatic cov_state_e cov_seq_state(longint cycle);
  if (model.out_busy(cycle)) return CovStateInFrame;
  return model.arm ? CovStateArmed : CovStateIdle;
endfunction

// Snapshot before each edge, for the events that the edge changes
always @(negedge clk) begin
  if (rst_n && model != null) begin
    cov_state_before = cov_seq_state(current_cycle);
    cov_lead_busy_before = model.lead_busy() || model.out_busy(current_cycle);
    cov_cal_ctrl_before = model.cal_ctrl;
    cov_update_before = (peek_update_busy === 1'b1);
  end
end

// Cause of the error of a transfer, from the model state before it completes
function automatic cov_error_e cov_cause(bit write, logic [ApbAddrW-1:0] paddr,
                                         logic [ApbDataW-1:0] wdata, logic [3:0] strb);
  logic [ApbAddrW-1:0] addr;
  int unsigned index;
  int unsigned p;
  bit bank;
  bit [NumProfiles-1:0] active;
  bit [NumProfiles-1:0] pending;
  addr = {paddr[ApbAddrW-1:2], 2'b00};
  if (addr < WinProfShadow) begin
    if (addr inside {RegId, RegStatus, RegFrameCtr, RegChirpCtr, RegCalStatus, RegCalRms,
                     RegCalMean, RegCalPasses, RegPdStatus})
      return write ? CovErrReadOnly : CovErrNone;
    if (addr inside {RegFrameRange, RegFrameLoops, RegFrameCount, RegCalAdvance})
      return (write && model.commit_pending) ? CovErrLocked : CovErrNone;
    if (addr == RegPdSwap) begin
      for (int q = 0; q < NumProfiles; q++)
        if (write && strb[0] && wdata[q] && model.cal_owns(q)) return CovErrSwapOwned;
      return CovErrNone;
    end
    if (addr inside {RegCtrl, RegFlags, RegIrqEn, RegPark, RegMashCtrl, RegMashSeed,
                     RegModLimits, RegCalCtrl, RegCalScale, RegCalBeatNom, RegCalConvThr,
                     RegCalMinSamples, RegMonCfg, RegMonLatency})
      return CovErrNone;
    return CovErrUnmapped;
  end
  if (addr < WinProfActive) return (write && model.commit_pending) ? CovErrLocked : CovErrNone;
  if (addr < WinProfActive + ApbAddrW'(NumProfiles * ProfStride))
    return write ? CovErrReadOnly : CovErrNone;
  if ((addr >= WinChirp && addr < WinChirp + ApbAddrW'(NumChirps * ChirpStride)) ||
      (addr >= WinPcode && addr < WinPcode + ApbAddrW'(NumPcodes * PcodeStride))) begin
    if (!write) return CovErrNone;
    if (strb != 4'hF) return CovErrStrobe;
    return model.commit_pending ? CovErrLocked : CovErrNone;
  end
  if (addr >= WinPd && addr < WinPd + ApbAddrW'(2 * PdRamDepth * 4)) begin
    if (!write) return CovErrNone;
    index = (addr - WinPd) / 4;
    bank = index[11];
    p = index[10:8];
    active = model.seen_sel(model.now_clk, 1);
    pending = model.seen_pend(model.now_clk, 1);
    if (strb != 4'hF) return CovErrStrobe;
    if (model.cal_owns(p)) return CovErrBankOwned;
    if (active[p] == bank) return CovErrBankActive;
    if (pending[p]) return CovErrBankPending;
    return CovErrNone;
  end
  return CovErrUnmapped;
endfunction

function automatic void cov_before_transfer();
  cov_error_cause = cov_cause(apb_fire_write, apb_fire_addr, apb_fire_wdata, apb_fire_strb);
endfunction

// Sample the transfer that completes at this edge
function automatic void cov_transfer();
  logic [ApbAddrW-1:0] addr;
  int unsigned cal_profile;
  addr = {apb_fire_addr[ApbAddrW-1:2], 2'b00};
  cal_profile = cov_cal_ctrl_before[6:4];
  if (apb_pred_err) begin
    if (cov_error_cause != CovErrNone) cov_error.sample(cov_error_cause);
    return;
  end
  if (!apb_fire_write) return;

  // Commits and triggers
  if (addr == RegCtrl && apb_fire_strb[0]) begin
    if (apb_fire_wdata[2]) cov_commit.sample(cov_lead_busy_before, apb_fire_wdata[0]);
    if (apb_fire_wdata[3] && apb_fire_wdata[1]) cov_sync.sample(CovSyncTrigger, cov_state_before);
  end

  // Bus swap requests
  if (addr == RegPdSwap && apb_fire_strb[0] && apb_fire_wdata[NumProfiles-1:0] != '0 &&
      apb_last_cycle >= 0)
    cov_requests.push_back('{source: CovSourceBus, cycle: apb_last_cycle});

  // Events that meet a running update of the calibrated profile
  if (cov_update_before) begin
    if (addr == RegCalCtrl) begin
      if (!model.cal_ctrl[0]) cov_update_stop.sample(CovStopDisable);
      else if (model.cal_ctrl[6:4] != cov_cal_ctrl_before[6:4])
        cov_update_stop.sample(CovStopRetarget);
      else if (model.cal_ctrl[1] != cov_cal_ctrl_before[1]) cov_update_stop.sample(CovStopFreeze);
    end
    if (addr == RegCtrl && apb_fire_strb[0] && apb_fire_wdata[2])
      cov_update_stop.sample(CovStopCommit);
    if (addr >= WinProfShadow + ApbAddrW'(cal_profile * ProfStride) &&
        addr < WinProfShadow + ApbAddrW'((cal_profile + 1) * ProfStride))
      cov_update_stop.sample(CovStopProfileWrite);
  end
endfunction

// Classify the swap requests whose window of lead cycles has been stepped
function automatic void cov_swap_requests(longint cycle);
  while (cov_requests.size() > 0 && cov_requests[0].cycle + CovStartWindow <= cycle) begin
    cov_request_t request;
    cov_timing_e timing;
    request = cov_requests.pop_front();
    timing = CovAwayFromStart;
    for (int d = CovStartWindow; d >= -CovStartWindow; d--) begin
      if (request.cycle + d < 0 || request.cycle + d < cycle - RingSize + 1) continue;
      if (!model.lead_expect(request.cycle + d).chirp_start) continue;
      if (d == 0) timing = CovAtStart;
      else if (d > 0 && timing != CovAtStart) timing = CovBeforeStart;
      else if (d < 0 && timing == CovAwayFromStart) timing = CovAfterStart;
    end
    cov_swap_hits[request.source][timing]++;
    if (timing != CovAwayFromStart) cov_swap.sample(request.source, timing);
    if (timing == CovAtStart) cov_corner.sample(CovCornerSwapAtStart);
  end
endfunction

// Chirp and frame starts of the lead cycle just stepped
// The corner cases that need two lead cycles are sampled where the bench spots them.
function automatic void cov_lead_cycle(longint cycle);
  imf_expect_t e;
  longint offset;
  bit [63:0] entry;
  cov_direction_e direction;
  cov_sign_e sign;
  e = model.lead_expect(cycle);
  offset = longint'(e.modulus) - (e.corrected >>> (FracW + SubW));
  cov_modulus.sample(int'(offset), model.mash_ctrl[0]);
  if (e.chirp_start && model.chirp != null) begin
    entry = model.chirp_ram[model.table_active][model.chirp.entry];
    direction = (model.chirp.slope > 0) ? CovDirUp : (model.chirp.slope < 0) ? CovDirDown : CovDirCw;
    sign = ($signed(entry[15:0]) < 0) ? CovSignNegative :
        (entry[15:0] == 0) ? CovSignZero : CovSignPositive;
    cov_chirp.sample(int'(model.chirp.profile), direction, sign, entry[23:16] != 0);
  end
  if (e.frame_start && model.frame != null) cov_frame.sample(int'(model.frame.loops));
  cov_swap_requests(cycle);
endfunction

// Sticky flags, calibration passes and monitor runs that the model changed
function automatic void cov_model_changes();
  for (int f = 0; f < NumFlags; f++)
    if (model.flags[f] != cov_flags_q[f]) cov_flags.sample(f, model.flags[f]);
  cov_flags_q = model.flags;
  if (model.cal_passes_seen != cov_passes_q) begin
    cov_passes_q = model.cal_passes_seen;
    case (model.last_pass.result)
      imf_cal_model_pkg::CalPassDiscarded: cov_cal_pass.sample(CovPassDiscarded, model.last_pass.converged);
      imf_cal_model_pkg::CalPassFrozen: cov_cal_pass.sample(CovPassFrozen, model.last_pass.converged);
      imf_cal_model_pkg::CalPassDiverged: cov_cal_pass.sample(CovPassDiverged, model.last_pass.converged);
      default: cov_cal_pass.sample(CovPassUpdated, model.last_pass.converged);
    endcase
  end
  if (model.mon.runs_closed != cov_runs_q) begin
    cov_runs_q = model.mon.runs_closed;
    if (model.mon.last_run_ended) cov_mon_run.sample(CovRunEnded);
    else if (model.mon.last_run == model.mon.max_gap) cov_mon_run.sample(CovRunMaxGap);
    else if (model.mon.last_run == 1) cov_mon_run.sample(CovRunOne);
    else cov_mon_run.sample(CovRunShort);
  end
endfunction

// Sample after every edge once the bench has handled it
always begin
  @(posedge clk);
  #2;
  if (rst_n && model != null) begin
    if (cov_resync) begin
      cov_resync = 1'b0;
      cov_flags_q = model.flags;
      cov_passes_q = model.cal_passes_seen;
      cov_runs_q = model.mon.runs_closed;
    end
    if (apb_last_clk == clk_count) cov_transfer();
    if (pfd_stb_seen() && current_cycle >= 0) cov_lead_cycle(current_cycle);
    if (sync_pin && !cov_sync_seen_q && current_cycle >= 0) begin
      cov_sync.sample(CovSyncPin, cov_state_before);
      if (cov_state_before == CovStateInFrame) cov_corner.sample(CovCornerSyncInFrame);
    end
    if (peek_engine_swap === 1'b1 && !cov_engine_swap_q && current_cycle >= 0)
      cov_requests.push_back('{source: CovSourceEngine, cycle: current_cycle});
    if (mon_valid === 1'b1 && $signed(mon_i) > -CovNearOrigin && $signed(mon_i) < CovNearOrigin &&
        $signed(mon_q) > -CovNearOrigin && $signed(mon_q) < CovNearOrigin)
      cov_corner.sample(CovCornerBeatNearOrigin);
    cov_model_changes();
  end
  cov_engine_swap_q = (peek_engine_swap === 1'b1);
  cov_sync_seen_q = sync_pin;
end

// Sequencer state that a reset finds
always @(negedge rst_n) begin
  imf_expect_t e;
  cov_seq_e state;
  if (model != null && current_cycle >= 0) begin
    e = model.lead_expect(current_cycle);
    if (model.lead_running && e.phase == PhaseIdle) state = CovSeqIdlePhase;
    else if (model.lead_running && e.phase == PhaseRamp) state = CovSeqRamp;
    else if (model.lead_running) state = CovSeqReturn;
    else if (model.frame_pending) state = CovSeqSynced;
    else if (model.commit_pending) state = CovSeqCommit;
    else if (model.out_busy(current_cycle)) state = CovSeqDrain;
    else if (model.arm) state = CovSeqArmed;
    else state = CovSeqIdle;
    cov_reset.sample(state);
  end
  cov_requests.delete();
  cov_resync = 1'b1;
end
