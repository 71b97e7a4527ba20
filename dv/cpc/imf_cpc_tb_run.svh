// Synthetic beats, frames and full register checks
//
// Tasks and functions for tests:
//   chan_phase[c], chan_amp[c], beat_noise  beat of channel c = 16 t + r (turns, LSBs)
//   set_phases(tx_turns, rx_turns, spread)  channel phases from transmitter and receiver parts
//   beat_window(tx, sets, motion)           a window of beats of transmitter tx, which adds
//                                           the REF value written and, with tx_applied, the
//                                           recorded code as the chirp controller would
//   write_ref_table(values)                 REF of all 256 channels
//   program_cfg(settings)                       the settings registers from a cfg struct
//   send_frame(spacing, gap)                frame strobe, every measured window and the
//                                           closing window of the programmed settings
//   check_registers()                       read every mapped register
//   check_results()                         read both words of all 256 channel results

real    chan_phase     [CpcChannels];
real    chan_amp       [CpcChannels];
real    ref_turns      [CpcChannels];
real    close_motion = 0.0;
bit     beat_follows_ref = 1'b1;
int     beat_noise = 4;
int     window_tail = 2;

function automatic void set_phases(real tx_turns[CpcTx], real rx_turns[CpcRx], real spread,
                                   real amp);
  for (int t = 0; t < CpcTx; t++)
    for (int r = 0; r < CpcRx; r++) begin
      chan_phase[CpcRx*t+r] = tx_turns[t] + rx_turns[r] + spread * (rnd_real() - 0.5);
      chan_amp[CpcRx*t+r] = amp;
    end
endfunction

function automatic void random_phases(real amp, real spread);
  real tx_turns[CpcTx];
  real rx_turns[CpcRx];
  foreach (tx_turns[t]) tx_turns[t] = rnd_real();
  foreach (rx_turns[r]) rx_turns[r] = rnd_real();
  set_phases(tx_turns, rx_turns, spread, amp);
endfunction

function automatic int saturate16(real v);
  longint x;
  x = round_real(v);
  if (x > 32767) x = 32767;
  if (x < -32768) x = -32768;
  return int'(x);
endfunction

// A beat at the NCO frequency on every receiver, set n measured at m = n - skip
function automatic void beat_window(ref logic [CpcSetW-1:0] sets[$], input int tx,
                                    input int count, input real motion);
  real step;
  real ph;
  int skip;
  real code_turns;
  sets.delete();
  step = real'(model.cfg.freq) / 4294967296.0;
  code_turns = 0.0;
  if (model.cfg.tx_applied) begin
    code_turns = real'(model.record_codes[CpcCodeW*tx+:CpcCodeW]) / 256.0;
    if (model.cfg.tx_sign) code_turns = -code_turns;
  end
  skip = int'(model.cfg.skip);
  for (int n = 0; n < count; n++) begin
    logic [CpcSetW-1:0] set;
    for (int r = 0; r < CpcRx; r++) begin
      int c = CpcRx * tx + r;
      real v;
      ph = step * real'(n - skip) + chan_phase[c] + motion + code_turns;
      if (beat_follows_ref) ph += ref_turns[c];
      v = chan_amp[c] * $cos(2.0 * 3.141592653589793 * ph);
      if (beat_noise > 0) v += real'(int'(rnd() % (2 * beat_noise + 1)) - beat_noise);
      set[CpcSampleW*r+:CpcSampleW] = 16'(saturate16(v));
    end
    sets.push_back(set);
  end
endfunction

function automatic int window_sets();
  return int'(model.cfg.skip) + int'(model.cfg.len) + window_tail;
endfunction

task automatic write_ref_table(input int unsigned values[CpcChannels]);
  for (int c = 0; c < CpcChannels; c++) begin
    reg_write(CpcWinRef + 12'(4 * c), values[c]);
    ref_turns[c] = real'(values[c] & 32'h3FFFF) / 262144.0;
  end
endtask

task automatic write_ref_zero();
  int unsigned values[CpcChannels];
  foreach (values[c]) values[c] = 0;
  write_ref_table(values);
endtask

task automatic write_ref_random();
  int unsigned values[CpcChannels];
  foreach (values[c]) values[c] = rnd() & 32'h3FFFF;
  write_ref_table(values);
endtask

// Settings registers from a settings struct
task automatic program_cfg(input imf_cpc_cfg_t c);
  reg_write(CpcRegMask, {c.rx_mask, c.tx_mask});
  reg_write(CpcRegRun, {10'b0, c.win_en, c.tx_sign, 1'b0, c.mu, 3'b0, c.chirps, c.ref_rx,
                        c.ref_tx});
  reg_write(CpcRegMeas, {3'b0, c.len, 4'b0, c.skip});
  reg_write(CpcRegFreq, c.freq);
  reg_write(CpcRegWinStep, c.win_step);
  reg_write(CpcRegClip, {16'b0, c.clip});
  reg_write(CpcRegMagMin, c.mag_min);
  reg_write(CpcRegResidMax, {15'b0, c.resid_max});
  reg_write(CpcRegMotionMax, {15'b0, c.motion_max});
  reg_write(CpcRegStep, {4'b0, c.max_rejects, 7'b0, c.max_step});
endtask

// Recommended settings for a short window
function automatic imf_cpc_cfg_t base_cfg(int len);
  imf_cpc_cfg_t c;
  c = model.cfg;
  c.tx_mask = '1;
  c.rx_mask = '1;
  c.ref_tx = '0;
  c.ref_rx = '0;
  c.chirps = 1;
  c.mu = 1;
  c.tx_sign = 1'b0;
  c.win_en = 1'b1;
  c.skip = 4;
  c.len = 13'(len);
  c.freq = 32'(round_real(4294967296.0 * 5.0 / real'(len)));
  c.win_step = 32'(round_real(4294967296.0 / real'(len)));
  c.clip = 32767;
  c.mag_min = 0;
  c.resid_max = 2185;
  c.motion_max = 1456;
  c.max_step = 21845;
  c.max_rejects = 3;
  c.tx_applied = 1'b0;
  return c;
endfunction

// Arm a single run
task automatic arm_run();
  reg_write(CpcRegCtrl, {29'b0, model.cfg.tx_applied, model.cont, 1'b1});
endtask

task automatic set_ctrl(input bit cont, input bit tx_applied);
  reg_write(CpcRegCtrl, {29'b0, tx_applied, cont, 1'b0});
endtask

task automatic clear_tracking_cmd();
  reg_write(CpcRegCtrl, {23'b0, 1'b1, 5'b0, model.cfg.tx_applied, model.cont, 1'b0});
endtask

task automatic clear_counters_cmd();
  reg_write(CpcRegCtrl, {22'b0, 1'b1, 6'b0, model.cfg.tx_applied, model.cont, 1'b0});
endtask

// A frame of the programmed settings: strobe, measured windows, closing window
task automatic send_frame_tx(input int spacing, input int gap, input logic [CpcTx-1:0] mask,
                             input int chirps, input bit closing);
  logic [CpcSetW-1:0] sets[$];
  bit first;
  frame_strobe();
  idle(gap);
  first = 1'b1;
  for (int k = 0; k < chirps; k++)
    for (int t = 0; t < CpcTx; t++)
      if (mask[t]) begin
        beat_window(sets, t, window_sets(), 0.0);
        send_window(sets, CpcTx'(1) << t, first, spacing);
        first = 1'b0;
        idle(gap);
      end
  if (closing) begin
    beat_window(sets, int'(model.cfg.ref_tx), window_sets(), close_motion);
    send_window(sets, CpcTx'(1) << model.cfg.ref_tx, first, spacing);
    idle(gap);
  end
endtask

task automatic send_frame(input int spacing, input int gap);
  send_frame_tx(spacing, gap, model.cfg.tx_mask, int'(model.cfg.chirps), 1'b1);
endtask

// Read every mapped register; the monitor compares each with the model
task automatic check_registers();
  logic [31:0] v;
  bit err;
  for (int a = 0; a <= CpcRegStep; a += 4) apb_read(12'(a), v, err);
  for (int a = CpcRegFault; a <= CpcRegMotion; a += 4) apb_read(12'(a), v, err);
  for (int a = CpcRegCntRuns; a < CpcRegRecord + 16; a += 4) apb_read(12'(a), v, err);
  for (int a = CpcWinFiltTx; a < 12'h200; a += 4) apb_read(12'(a), v, err);
endtask

// Read every channel result; the engine must be idle
task automatic check_results();
  logic [31:0] v;
  bit err;
  check(model.state == CpcIdle, "results read while the engine is busy");
  for (int c = 0; c < CpcChannels; c++) begin
    apb_read(CpcWinResult + 12'(8 * c), v, err);
    apb_read(CpcWinResult + 12'(8 * c + 4), v, err);
    results_checked += 2;
  end
endtask

task automatic check_all();
  check_registers();
  check_results();
endtask

// Report of the last solve as the model has it
function automatic void report_run();
  $display("RUN ref fault %b resid fault %b motion fault %b, resid %0d motion %0d, tx est %04h rx est %04h, faults tx %04h rx %04h chip %01h",
           model.sol_ref_fault, model.sol_resid_fault, model.sol_motion_fault,
           model.sol_max_resid, model.sol_motion, model.sol_tx_has, model.sol_rx_has,
           model.sol_tx_fault, model.sol_rx_fault, model.sol_chip_fault);
endfunction
