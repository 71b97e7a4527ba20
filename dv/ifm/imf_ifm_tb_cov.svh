// Functional coverage of the interference block

// The groups sample the driver's pins, the monitor's output sets, the completed
// APB transfers and the model, after the bench has handled each edge. None of
// them reads a signal inside the design.

typedef enum int {
  CovLengthOne,
  CovLengthShort,
  CovLengthDelay,
  CovLengthLong
} cov_length_e;

typedef enum int {
  CovCloseLast,
  CovCloseFraming
} cov_close_e;

typedef enum int {
  CovModeOff,
  CovModePerStream,
  CovModeJoint,
  CovModeBoth
} cov_mode_e;

typedef enum int {
  CovResultClean,
  CovResultRepairable,
  CovResultUnrepairable
} cov_result_e;

typedef enum int {
  CovBurstStart,
  CovBurstMiddle,
  CovBurstEnd,
  CovBurstAcross
} cov_burst_e;

typedef enum int {
  CovVoteBelow,
  CovVoteEqual,
  CovVoteAbove
} cov_vote_e;

typedef enum int {
  CovBehindNone,
  CovBehindWaiting,
  CovBehindOpen
} cov_behind_e;

typedef enum int {
  CovRefuseFull,
  CovRefuseFramed
} cov_refuse_e;

typedef enum int {
  CovErrUnmappedRead,
  CovErrUnmappedWrite,
  CovErrReadOnly,
  CovErrShiftZero,
  CovErrVoteZero,
  CovErrVoteHigh,
  CovErrTaperHigh
} cov_error_e;

typedef enum int {
  CovStrobeNone,
  CovStrobePartial,
  CovStrobeFull
} cov_strobe_e;

typedef enum int {
  CovResetIdle,
  CovResetWindow,
  CovResetDrain,
  CovResetTransfer
} cov_reset_e;

// Settings of each window at its set 0
covergroup cg_settings with function sample (
    int floor_value, int k, int shift, int clip, int vote, int guard_pre, int guard_post,
    int max_masked, bit detect, bit repair, bit ref_clear
);
  cp_floor: coverpoint floor_value {
    bins zero = {0};
    bins inside_range = {[1 : 65534]};
    bins top = {65535};
  }
  cp_k: coverpoint k {
    bins zero = {0};
    bins inside_range = {[1 : 254]};
    bins top = {255};
  }
  cp_shift: coverpoint shift {
    bins one = {1};
    bins inside_range = {[2 : 14]};
    bins fifteen = {15};
  }
  cp_clip: coverpoint clip {
    bins zero = {0};
    bins inside_range = {[1 : 32766]};
    bins full_scale = {32767};
    bins negative_full_scale = {32768};
    bins above_full_scale = {[32769 : 65535]};
  }
  cp_vote: coverpoint vote {
    bins one = {1};
    bins inside_range = {[2 : 15]};
    bins sixteen = {16};
  }
  cp_guard_pre: coverpoint guard_pre {
    bins zero = {0};
    bins inside_range = {[1 : 30]};
    bins top = {31};
  }
  cp_guard_post: coverpoint guard_post {
    bins zero = {0};
    bins inside_range = {[1 : 30]};
    bins top = {31};
  }
  cp_max_masked: coverpoint max_masked {
    bins zero = {0};
    bins inside_range = {[1 : 8190]};
    bins top = {8191};
  }
  cp_detect: coverpoint detect {bins off = {0}; bins on = {1};}
  cp_repair: coverpoint repair {bins off = {0}; bins on = {1};}
  cp_ref_clear: coverpoint ref_clear {bins none = {0}; bins carried = {1};}
  x_guards: cross cp_guard_pre, cp_guard_post;
endgroup

// Each finished window, at its out_last_o
covergroup cg_window with function sample (
    cov_length_e length, cov_close_e close, int taper, cov_mode_e mode, bit masked,
    bit repair, cov_result_e result, int max_masked
);
  cp_length: coverpoint length {
    bins one = {CovLengthOne};
    bins below_delay = {CovLengthShort};
    bins delay = {CovLengthDelay};
    bins long_window = {CovLengthLong};
  }
  cp_close: coverpoint close {bins by_last = {CovCloseLast}; bins by_framing = {CovCloseFraming};}
  cp_taper: coverpoint taper {
    bins code0 = {0};
    bins code1 = {1};
    bins code2 = {2};
    bins code3 = {3};
    bins code4 = {4};
    bins code5 = {5};
    bins code6 = {6};
  }
  cp_mode: coverpoint mode {
    bins off = {CovModeOff};
    bins per_stream = {CovModePerStream};
    bins joint = {CovModeJoint};
    bins both = {CovModeBoth};
  }
  cp_masked: coverpoint masked {bins clean = {0}; bins masked = {1};}
  cp_repair: coverpoint repair {bins off = {0}; bins on = {1};}
  cp_result: coverpoint result {
    bins clean = {CovResultClean};
    bins repairable = {CovResultRepairable};
    bins unrepairable = {CovResultUnrepairable};
  }
  cp_max_masked: coverpoint max_masked {
    bins zero = {0};
    bins inside_range = {[1 : 8190]};
    bins top = {8191};
  }
  x_length_close: cross cp_length, cp_close;
  x_taper_masked: cross cp_taper, cp_masked;
  x_mode_masked: cross cp_mode, cp_masked;
  x_repair_masked: cross cp_repair, cp_masked;
  x_result_max: cross cp_result, cp_max_masked;
endgroup

// Masked runs of a window's output sets, by position
covergroup cg_burst with function sample (cov_burst_e position);
  cp_position: coverpoint position {
    bins start = {CovBurstStart};
    bins middle = {CovBurstMiddle};
    bins end_of_window = {CovBurstEnd};
    bins across_delay = {CovBurstAcross};
  }
endgroup

// Raw flags of a set against the vote of a joint window
covergroup cg_vote with function sample (int votes, cov_vote_e relation);
  cp_votes: coverpoint votes {
    bins none = {0};
    bins one = {1};
    bins several = {[2 : 15]};
    bins all_streams = {16};
  }
  cp_relation: coverpoint relation {
    bins below = {CovVoteBelow};
    bins equal = {CovVoteEqual};
    bins above = {CovVoteAbove};
  }
endgroup

// Clocks from the previous take of the same window
covergroup cg_spacing with function sample (int gap);
  cp_gap: coverpoint gap {
    bins eight = {8};
    bins twelve = {12};
    bins irregular = {[9 : 11], [13 : 1000000]};
  }
endgroup

// Drain ticks, by what waits behind the draining window
covergroup cg_drain with function sample (cov_behind_e behind, bit take);
  cp_behind: coverpoint behind {
    bins none = {CovBehindNone};
    bins waiting = {CovBehindWaiting};
    bins open_window = {CovBehindOpen};
  }
  cp_take: coverpoint take {bins alone = {0}; bins with_take = {1};}
endgroup

// Window queue depth as it changes, as STATUS reads it, and the refusals
covergroup cg_queue with function sample (int depth);
  cp_depth: coverpoint depth {
    bins empty = {0};
    bins one = {1};
    bins two = {2};
    bins three = {3};
    bins full = {4};
  }
endgroup

covergroup cg_status with function sample (int depth, bit open, bit dropping);
  cp_depth: coverpoint depth {
    bins empty = {0};
    bins one = {1};
    bins two = {2};
    bins three = {3};
    bins full = {4};
  }
  cp_open: coverpoint open {bins closed = {0}; bins open_window = {1};}
  cp_dropping: coverpoint dropping {bins taking = {0}; bins dropping = {1};}
endgroup

covergroup cg_refusal with function sample (cov_refuse_e cause);
  cp_cause: coverpoint cause {
    bins four_waiting = {CovRefuseFull};
    bins framed_fourth = {CovRefuseFramed};
  }
endgroup

// Sticky flags set and cleared
covergroup cg_flags with function sample (int flag, bit raised);
  cp_flag: coverpoint flag {
    bins overrun = {IfmFlagOverrun};
    bins framing = {IfmFlagFraming};
    bins clip = {IfmFlagClip};
    bins unrepairable = {IfmFlagUnrepairable};
    bins window_done = {IfmFlagWindowDone};
  }
  cp_change: coverpoint raised {bins cleared = {0}; bins raised = {1};}
  x_flag_change: cross cp_flag, cp_change;
endgroup

// Cause of each PSLVERR
covergroup cg_error with function sample (cov_error_e cause);
  cp_cause: coverpoint cause {
    bins unmapped_read = {CovErrUnmappedRead};
    bins unmapped_write = {CovErrUnmappedWrite};
    bins read_only = {CovErrReadOnly};
    bins shift_zero = {CovErrShiftZero};
    bins vote_zero = {CovErrVoteZero};
    bins vote_above_16 = {CovErrVoteHigh};
    bins taper_above_6 = {CovErrTaperHigh};
  }
endgroup

// Byte strobes of the writes against their response
covergroup cg_write with function sample (cov_strobe_e strobe, bit refused);
  cp_strobe: coverpoint strobe {
    bins none = {CovStrobeNone};
    bins partial = {CovStrobePartial};
    bins full = {CovStrobeFull};
  }
  cp_refused: coverpoint refused {bins accepted = {0}; bins refused = {1};}
  x_strobe_refused: cross cp_strobe, cp_refused;
endgroup

// Phase that a reset finds
covergroup cg_reset with function sample (cov_reset_e phase);
  cp_phase: coverpoint phase {
    bins idle = {CovResetIdle};
    bins mid_window = {CovResetWindow};
    bins mid_drain = {CovResetDrain};
    bins mid_transfer = {CovResetTransfer};
  }
endgroup

cg_settings cov_settings = new();
cg_window cov_window = new();
cg_burst cov_burst = new();
cg_vote cov_vote = new();
cg_spacing cov_spacing = new();
cg_drain cov_drain = new();
cg_queue cov_queue = new();
cg_status cov_status = new();
cg_refusal cov_refusal = new();
cg_flags cov_flags = new();
cg_error cov_error = new();
cg_write cov_write = new();
cg_reset cov_reset = new();

// Bench state of the samplers
typedef struct {
  imf_ifm_cfg_t cfg;
  cov_close_e   close;
} cov_window_t;

cov_window_t cov_windows[$];
longint cov_taken_q = 0;
longint cov_opened_q = 0;
longint cov_refused_q = 0;
longint cov_framings_q = 0;
longint cov_last_take = 0;
bit cov_open_q = 1'b0;
int cov_waiting_q = 0;
bit [IfmNumFlags-1:0] cov_flags_q = '0;
longint cov_out_index = 0;
longint cov_run_start = 0;
bit cov_in_run = 1'b0;

// Forget the windows and the flag state that a reset loses
function automatic void cov_restart();
  cov_windows.delete();
  cov_open_q = 1'b0;
  cov_waiting_q = 0;
  cov_flags_q = '0;
  cov_in_run = 1'b0;
  cov_out_index = 0;
endfunction

// Window that the set of this edge went to
function automatic imf_ifm_window cov_taking_window();
  if (model.open) return model.current;
  return model.waiting[model.waiting.size()-1];
endfunction

// Closes, opens, refusals and takes of this edge
function automatic void cov_input_side(longint t);
  bit taken;
  bit opened;
  bit framed_now;
  imf_ifm_window w;
  taken = (model.sets_taken != cov_taken_q);
  opened = (model.windows_opened != cov_opened_q);
  framed_now = (model.framings != cov_framings_q);

  // A framing event while a window was open closes that window
  if (cov_open_q && framed_now && cov_windows.size() != 0)
    cov_windows[$].close = CovCloseFraming;

  // Refused windows
  if (model.windows_refused != cov_refused_q)
    cov_refusal.sample((cov_open_q && framed_now) ? CovRefuseFramed : CovRefuseFull);

  if (!taken) return;
  w = cov_taking_window();

  // Opened window: its settings and the queue it found
  if (opened) begin
    cov_windows.push_back('{cfg: w.cfg, close: CovCloseLast});
    cov_settings.sample(int'(w.cfg.det.floor), int'(w.cfg.det.k), int'(w.cfg.det.shift),
                        int'(w.cfg.det.clip), int'(w.cfg.mask.vote), int'(w.cfg.mask.guard_pre),
                        int'(w.cfg.mask.guard_post), int'(w.cfg.out.max_masked),
                        w.cfg.det.detect_en, w.cfg.out.repair_en, w.cfg.det.ref_clear);
  end else cov_spacing.sample(int'(t - cov_last_take));
  cov_last_take = t;

  // Raw flags of the set against the window's vote
  if (w.cfg.det.detect_en && w.cfg.mask.joint_en && w.raw.size() != 0) begin
    int votes;
    votes = $countones(w.raw[w.raw.size()-1]);
    cov_vote.sample(votes, (votes < int'(w.cfg.mask.vote)) ? CovVoteBelow :
                    (votes == int'(w.cfg.mask.vote)) ? CovVoteEqual : CovVoteAbove);
  end
endfunction

// Drain ticks and queue depth
function automatic void cov_drain_side(bit taken);
  if (model.tick_now) begin
    cov_behind_e behind;
    behind = CovBehindNone;
    if (model.waiting.size() > 1) behind = CovBehindWaiting;
    if (model.open) behind = CovBehindOpen;
    cov_drain.sample(behind, taken);
  end
  if (model.waiting.size() != cov_waiting_q) cov_queue.sample(model.waiting.size());
  cov_waiting_q = model.waiting.size();
endfunction

// Sticky flags whose value the model knows
function automatic void cov_flag_side(longint t);
  for (int i = 0; i < IfmNumFlags; i++) begin
    bit flag;
    bit known;
    model.flags[i].value(t, flag, known);
    if (known && flag != cov_flags_q[i]) begin
      cov_flags.sample(i, flag);
      cov_flags_q[i] = flag;
    end
  end
endfunction

// Transfer that completed at this edge
function automatic void cov_bus_side(longint t);
  imf_ifm_bus_pred_t done;
  logic [IfmAddrW-1:0] word;
  logic [IfmDataW-1:0] merged;
  if (!model.bus_done_valid || model.bus_done.setup + 2 != t) return;
  done = model.bus_done;
  word = {done.addr[IfmAddrW-1:2], 2'b00};

  // Writes by their strobes
  if (done.write)
    cov_write.sample((done.strb == 4'h0) ? CovStrobeNone :
                     (done.strb == 4'hF) ? CovStrobeFull : CovStrobePartial, done.err);

  // Read of STATUS
  if (!done.write && !done.err && word == IfmRegStatus)
    cov_status.sample(int'(done.rdata[4:2]), done.rdata[0], done.rdata[1]);
  if (!done.err) return;

  // Every cause of the error; a refused write leaves the register as it was
  if (!model.mapped(done.addr)) begin
    cov_error.sample(done.write ? CovErrUnmappedWrite : CovErrUnmappedRead);
    return;
  end
  if (!model.writable(done.addr)) begin
    cov_error.sample(CovErrReadOnly);
    return;
  end
  merged = model.merge(done.addr, done.wdata, done.strb);
  if (word == IfmRegThresh && merged[27:24] == 0) cov_error.sample(CovErrShiftZero);
  if (word == IfmRegMask) begin
    if (merged[4:0] == 0) cov_error.sample(CovErrVoteZero);
    if (merged[4:0] > 16) cov_error.sample(CovErrVoteHigh);
    if (merged[26:24] > 6) cov_error.sample(CovErrTaperHigh);
  end
endfunction

// Close a masked run of output sets
function automatic void cov_close_run(longint last_set, bit window_end);
  if (cov_run_start == 0) cov_burst.sample(CovBurstStart);
  if (window_end && last_set > 0) cov_burst.sample(CovBurstEnd);
  if (cov_run_start > 0 && !window_end) cov_burst.sample(CovBurstMiddle);
  if (cov_run_start < DelaySets && last_set >= DelaySets) cov_burst.sample(CovBurstAcross);
  cov_in_run = 1'b0;
endfunction

// Output set seen by the monitor at this edge
function automatic void cov_output_side();
  cov_window_t info;
  cov_length_e length;
  cov_mode_e mode;
  cov_result_e result;
  if (out_valid !== 1'b1) return;
  cov_out_index = out_first ? 0 : cov_out_index + 1;
  if (out_first) cov_in_run = 1'b0;

  // Masked runs
  if (out_mask != '0 && !cov_in_run) begin
    cov_in_run = 1'b1;
    cov_run_start = cov_out_index;
  end else if (out_mask == '0 && cov_in_run) cov_close_run(cov_out_index - 1, 1'b0);
  if (out_last !== 1'b1) return;
  if (cov_in_run) cov_close_run(cov_out_index, 1'b1);

  // Window figures, with the settings taken at its set 0
  if (cov_windows.size() == 0) return;
  info = cov_windows.pop_front();
  if (cov_out_index == 0) length = CovLengthOne;
  else if (cov_out_index < DelaySets - 1) length = CovLengthShort;
  else if (cov_out_index == DelaySets - 1) length = CovLengthDelay;
  else length = CovLengthLong;
  mode = cov_mode_e'({info.cfg.mask.joint_en, info.cfg.mask.per_stream_en});
  result = out_unrepairable ? CovResultUnrepairable :
      out_interfered ? CovResultRepairable : CovResultClean;
  cov_window.sample(length, info.close, int'(info.cfg.out.taper), mode, out_interfered,
                    info.cfg.out.repair_en, result, int'(info.cfg.out.max_masked));
endfunction

// Sample after every edge once the monitor has stepped the model
always begin
  @(posedge clk);
  #0.5;
  if (rst_n !== 1'b1 || model == null) begin
    cov_restart();
  end else begin
    bit taken;
    taken = (model.sets_taken != cov_taken_q);
    cov_input_side(edge_count);
    cov_drain_side(taken);
    cov_flag_side(edge_count);
    cov_bus_side(edge_count);
    cov_output_side();
    cov_open_q = model.open;
  end
  if (model != null) begin
    cov_taken_q = model.sets_taken;
    cov_opened_q = model.windows_opened;
    cov_refused_q = model.windows_refused;
    cov_framings_q = model.framings;
  end
end

// Phase that a reset finds, after the first one
always @(negedge rst_n) begin
  if (model != null && edge_count > 0) begin
    if (model.bus_busy) cov_reset.sample(CovResetTransfer);
    else if (model.open) cov_reset.sample(CovResetWindow);
    else if (model.waiting.size() != 0 || model.expected.size() != 0)
      cov_reset.sample(CovResetDrain);
    else cov_reset.sample(CovResetIdle);
  end
end
