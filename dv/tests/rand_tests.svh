// Random regression and its directed tests

task automatic rand_test_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "random_regress": rand_test_regress();
    "sync_arm_window": rand_test_sync_arm_window();
    "commit_count_lower": rand_test_commit_count_lower();
    "swap_near_start": rand_test_swap_near_start();
    "cal_cut_sweep": rand_test_cal_cut_sweep();
    default: found = 1'b0;
  endcase
endtask

localparam int unsigned RandFrames = 128;
localparam int unsigned RandEpochs = 4;
localparam int unsigned RandMaxChirps = 400;
localparam int RandPdAmplitude = 30000;

// Counts of what the run exercised, kept across resets, and a trace of each
int unsigned rand_count[string];
bit rand_trace = 1'b0;
longint unsigned rand_frames_done = 0;
longint unsigned rand_chirps_done = 0;

// Calibration episode, in the closed loop under +RAND_CAL_LOOP
bit rand_cal_on = 1'b0;
bit rand_cal_loop = 1'b0;
bit rand_cal_beat = 1'b0;
int unsigned rand_cal_profile = 0;
longint rand_cal_since = 0;

// Transmitter selects in the chirp entries and offsets on tx_offset_i, under +RAND_TX
bit rand_tx = 1'b0;

// Sticky flags the model had set at the last look, for reads during frames
bit [NumFlags-1:0] rand_flag_snap = '0;
longint rand_flag_snap_cycle = 0;

function automatic void rand_note(string kind, int unsigned n = 1);
  if (rand_count.exists(kind)) rand_count[kind] += n;
  else rand_count[kind] = n;
  if (rand_trace)
    $display(
        "random: %s at clock %0d, lead %0d, arm %b busy %b%b frames %0d of %0d, commit %b, apply -%0d +%0d, sel %h pend %h",
        kind,
        clk_count,
        rand_lead_now(),
        model.arm,
        model.frame_pending,
        model.lead_running,
        model.frames_this_arm,
        model.active_count[15:0],
        model.commit_pending,
        rand_apply_behind(),
        rand_apply_ahead(),
        model.pd_sel,
        model.pd_pend
    );
endfunction

function automatic int unsigned rand_seen(string kind);
  return rand_count.exists(kind) ? rand_count[kind] : 0;
endfunction

function automatic longint rand_lead_now();
  return longint'(pfd_count) - 1;
endfunction

// Lead cycles until the next point at which pending bank swaps apply
function automatic longint rand_apply_ahead();
  if (model.frame_pending) return model.frame.lead_start - rand_lead_now();
  if (!model.lead_running && model.swap_end_lead >= 0) return model.swap_end_lead - rand_lead_now();
  if (!model.lead_running) return 1_000_000;
  if (model.chirp == null) return 0;
  return model.chirp.lead_start + model.chirp.length() - rand_lead_now();
endfunction

// Lead cycles since the last chirp start or frame end
function automatic longint rand_apply_behind();
  longint last;
  last = model.lead_end;
  if (model.chirp_log.size() > 0 && model.chirp_log[$].lead_start > last)
    last = model.chirp_log[$].lead_start;
  return rand_lead_now() - last;
endfunction

// No commit is being applied at a clock that the specification leaves open
function automatic bit rand_commit_settled();
  if (longint'(clk_count) - model.last_commit_clk < 48) return 1'b0;
  if (model.commit_pending && model.commit_apply_lead >= 0) return 1'b0;
  if (model.last_lead >= model.commit_end_lead - 2 &&
      model.last_lead <= model.commit_end_lead + CommitSlack + 2)
    return 1'b0;
  if (model.commit_pending && model.lead_running && model.chirp != null && model.chirp.last &&
      model.chirp.lead_start + model.chirp.length() - rand_lead_now() < 10)
    return 1'b0;
  return 1'b1;
endfunction

// CTRL and STATUS reads stay clear of the cycle in which the last counted frame clears arm
function automatic bit rand_arm_settled();
  longint distance;
  if (model.arm_clear_cycle < 0) return 1'b1;
  distance = model.arm_clear_cycle - rand_lead_now();
  return distance > 4 || distance < -4;
endfunction

// A sync is taken on a configuration the model knows
function automatic bit rand_sync_ok();
  if (model.sync_src) return 1'b0;
  if (longint'(clk_count) - model.last_commit_clk < 60) return 1'b0;
  if (model.commit_pending && !model.lead_busy()) return 1'b0;
  return 1'b1;
endfunction

// A bank write or swap request of profile p waits while an engine swap of p is outstanding
function automatic bit rand_bank_ok(int unsigned p);
  return model.sel_settled(p);
endfunction

// Profiles that calibration may own. In the closed loop the model tells the clock of an engine
// swap from the modulus, so the profile keeps predistortion on in both copies. Otherwise it
// keeps it off, and the engine never updates.
function automatic bit rand_cal_candidate(int unsigned p);
  if (rand_cal_loop) return model.active_prof[p][6][16] && model.shadow_prof[p][6][16];
  return !model.active_prof[p][6][16] && !model.shadow_prof[p][6][16];
endfunction

// Flags that the model predicts at this clock
function automatic bit [NumFlags-1:0] rand_flag_mask();
  bit [NumFlags-1:0] mask;
  mask = '1;
  if (!model.cal_settled()) mask[7:4] = 4'b0100;
  if (model.mon.flag_near(model.now_clk, MonFlagSlack)) mask[6] = 1'b0;
  return mask;
endfunction

// Bus access with its PSLVERR counted, the driver compares both with the model
task automatic rand_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, input string kind);
  bit err;
  apb_write_err(addr, data, strb, err);
  if (err && !apb_aborted) rand_note({"pslverr ", kind});
endtask

task automatic rand_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
  bit err;
  apb_read_err(addr, data, err);
  if (err && !apb_aborted) rand_note("pslverr read");
  if (addr == RegCalPasses && !err && !apb_aborted) model.cal_passes_seen_at(int'(data[15:0]));
endtask

// Short chirp profile near the minimum lengths, some below them
function automatic tb_profile_t rand_profile(int unsigned p);
  tb_profile_t prof;
  int signed slope;
  prof.start = {7'(rnd_range(119, 125)), 24'(rnd())};
  case (rnd() % 4)
    0: slope = -int'(rnd_range(1, 32'h0030_0000));
    1: slope = 0;
    default: slope = int'(rnd_range(1, 32'h0030_0000));
  endcase
  prof.slope = 32'(slope);
  prof.idle = 16'((rnd() % 8 == 0) ? rnd_range(0, 63) : rnd_range(64, 110));
  prof.ramp = 16'((rnd() % 8 == 0) ? rnd_range(0, 63) : rnd_range(64, 140));
  prof.ret = 16'((rnd() % 8 == 0) ? rnd_range(0, 7) : rnd_range(8, 24));
  prof.adc_start = 16'(rnd_range(0, 100));
  prof.adc_len = 16'(rnd_range(0, 120));
  prof.tx_mask = 16'(rnd());
  prof.pd_en = (rnd() % 2 == 0);
  if (rand_cal_on && p == rand_cal_profile) prof.pd_en = rand_cal_loop;
  prof.pd_step = pd_step_for(prof.ramp);
  prof.ret_step = (rnd() % 6 == 0) ? 32'(rnd_range(0, 32'h0400_0000)) : ret_step_for(prof);
  return prof;
endfunction

task automatic rand_write_profile(int unsigned p, tb_profile_t prof);
  logic [ApbAddrW-1:0] base;
  base = WinProfShadow + ApbAddrW'(p * ProfStride);
  rand_write(base + ProfStart, {1'b0, prof.start}, 4'hF, "shadow");
  rand_write(base + ProfSlope, prof.slope, 4'hF, "shadow");
  rand_write(base + ProfTiming, {prof.ramp, prof.idle}, 4'hF, "shadow");
  rand_write(base + ProfReturn, {16'd0, prof.ret}, 4'hF, "shadow");
  rand_write(base + ProfRetStep, prof.ret_step, 4'hF, "shadow");
  rand_write(base + ProfAdc, {prof.adc_len, prof.adc_start}, 4'hF, "shadow");
  rand_write(base + ProfTx, {15'd0, prof.pd_en, prof.tx_mask}, 4'hF, "shadow");
  rand_write(base + ProfPdStep, prof.pd_step, 4'hF, "shadow");
  rand_note("profile writes");
endtask

task automatic rand_write_entry(int unsigned j);
  logic [ApbAddrW-1:0] base;
  bit [31:0] word1;
  base = WinChirp + ApbAddrW'(j * ChirpStride);
  rand_write(base, {8'(rnd()), 8'(rnd_range(0, 40)), 16'($signed(16'(rnd())) >>> 3)}, 4'hF,
             "shadow");
  word1 = {29'd0, 3'(rnd())};

  // Draw the select only under the plusarg, so that the other seeds keep their stimulus
  if (rand_tx) begin
    word1[8:4] = 5'(rnd());
    if (rnd() % 8 == 0) word1[31:9] = 23'(rnd());
    if (word1[8]) rand_note("entries with a transmitter select");
  end
  rand_write(base + 4, word1, 4'hF, "shadow");
endtask

task automatic rand_write_pcode(int unsigned j);
  bit [PcodeW-1:0] words;
  logic [ApbAddrW-1:0] base;
  words = random_pcode();
  base  = WinPcode + ApbAddrW'(j * PcodeStride);
  for (int w = 0; w < 4; w++) rand_write(base + ApbAddrW'(4 * w), words[32*w+:32], 4'hF, "shadow");
endtask

// Frame range, loops and count, with the frame length bounded in chirps
task automatic rand_write_frame();
  int unsigned first;
  int unsigned entries;
  int unsigned loops;
  int unsigned pick;
  pick = rnd() % 100;
  if (pick < 20) entries = rnd_range(1, 8);
  else if (pick < 45) entries = rnd_range(9, 64);
  else if (pick < 75) entries = rnd_range(65, 200);
  else entries = NumChirps;
  first = rnd_range(0, NumChirps - entries);
  pick  = rnd() % 100;
  loops = (pick < 60) ? 1 : (pick < 85) ? 2 : (pick < 95) ? 3 : 0;
  while (loops > 1 && entries * loops > RandMaxChirps) loops--;
  if (rnd() % 20 == 0)
    rand_write(RegFrameRange, {16'd0, 8'(first), 8'(first + entries - 1)}, 4'hF, "shadow");
  else rand_write(RegFrameRange, {16'd0, 8'(first + entries - 1), 8'(first)}, 4'hF, "shadow");
  rand_write(RegFrameLoops, {16'd0, 16'(loops)}, 4'hF, "shadow");
  rand_write(RegFrameCount, {16'd0, 16'(rnd_range(0, 4))}, 4'hF, "shadow");
  rand_write(RegCalAdvance, 32'(rnd_range(0, 63)), 4'hF, "shadow");
endtask

// Bring-up after reset: every profile, both chirp and phase-code tables, both banks
task automatic rand_bring_up();
  logic [31:0] status;
  $display("random: bring-up at clock %0d", clk_count);
  for (int p = 0; p < NumProfiles; p++) rand_write_profile(p, rand_profile(p));
  for (int j = 0; j < NumChirps; j++) rand_write_entry(j);
  for (int j = 0; j < NumPcodes; j++) rand_write_pcode(j);
  rand_write_frame();
  apb_write(RegIrqEn, 32'(rnd() % 16));
  apb_write(RegMashCtrl, 32'(rnd() % 2));
  apb_write(RegMashSeed, rnd());

  // Load both banks of every profile, swapping between them while disarmed
  for (int p = 0; p < NumProfiles; p++)
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < PdEntries; i++)
        apb_write(WinPd + ApbAddrW'(4 * (2048 * (!model.pd_sel[p]) + 256 * p + i)),
                  32'($signed(rnd_range(0, 2 * RandPdAmplitude)) - RandPdAmplitude));
      apb_write(RegPdSwap, 32'(1) << p);
      wait_clk(8);
    end
  apb_read(RegPdStatus, status);
  commit();
  rand_note("commits idle");

  // Fill the tables that the commit made shadow
  for (int j = 0; j < NumChirps; j++) rand_write_entry(j);
  for (int j = 0; j < NumPcodes; j++) rand_write_pcode(j);
  wait_clk(60);
endtask

// Shadow configuration, refused as a whole while a commit is pending
task automatic rand_reconfigure();
  int unsigned profiles;
  int unsigned entries;
  if (!rand_commit_settled()) return;
  if (model.commit_pending) begin
    for (int n = 0; n < 4; n++) begin
      case (rnd() % 4)
        0: rand_write(WinProfShadow + ApbAddrW'(4 * (rnd() % 64)), rnd(), 4'hF, "pending");
        1: rand_write(RegFrameRange + ApbAddrW'(4 * (rnd() % 3)), rnd(), 4'hF, "pending");
        2: rand_write(WinChirp + ApbAddrW'(4 * (rnd() % 512)), rnd(), 4'hF, "pending");
        default: rand_write(WinPcode + ApbAddrW'(4 * (rnd() % 1024)), rnd(), 4'hF, "pending");
      endcase
    end
    return;
  end
  profiles = (rnd() % 4 == 0) ? NumProfiles : rnd_range(0, 3);
  for (int n = 0; n < int'(profiles); n++) begin
    int unsigned p;
    p = (profiles == NumProfiles) ? n : rnd() % NumProfiles;
    rand_write_profile(p, rand_profile(p));
  end
  entries = (rnd() % 5 == 0) ? NumChirps : rnd_range(0, 24);
  for (int n = 0; n < int'(entries); n++) begin
    rand_write_entry((entries == NumChirps) ? n : rnd() % NumChirps);
    if (rnd() % 4 == 0) rand_write_pcode(rnd() % NumPcodes);
  end
  if (rnd() % 2 == 0) rand_write_frame();
  rand_note("reconfigurations");
endtask

// Commit, in a frame or between frames, sometimes with arm in the same write
task automatic rand_commit();
  bit with_arm;
  bit busy;
  if (!rand_commit_settled() || model.frame_pending) return;
  busy = model.lead_busy();

  // An idle commit applies at a clock that the model does not know, so with the engine on it
  // waits until no pass report is due
  if (rand_cal_on && !busy && !rand_cal_idle()) return;
  with_arm = !model.arm && (rnd() % 3 == 0);
  if (model.arm && model.commit_pending) return;
  rand_write(RegCtrl, {29'd0, 1'b1, model.sync_src, with_arm | model.arm}, 4'hF, "ctrl");
  rand_note(busy ? "commits in frame" : "commits idle");
  if (with_arm) rand_note("arm with commit");
  if (rand_cal_on) rand_note(busy ? "cal commits in frame" : "cal commits idle");
endtask

// Sync pulse on a random clock of the PFD cycle
task automatic rand_sync();
  int unsigned edge_in_cycle;
  bit busy;
  bit armed;
  if (!rand_sync_ok()) return;
  edge_in_cycle = rnd() % ClocksPerPfd;
  busy = model.out_busy(current_cycle);
  armed = model.arm;
  sync_edge(edge_in_cycle);
  rand_note($sformatf("syncs on edge %0d", edge_in_cycle));
  if (busy) rand_note("syncs in frame");
  else if (!armed) rand_note("syncs disarmed");
endtask

// Trigger write with the trigger source selected in the same write, then the pin again
task automatic rand_trigger();
  if (!rand_sync_ok()) return;
  rand_write(RegCtrl, {28'd0, 1'b1, 1'b0, 1'b1, model.arm}, 4'hF, "ctrl");
  rand_note("triggers");
  wait_clk(rnd_range(0, 6));
  rand_write(RegCtrl, {30'd0, 1'b0, model.arm}, 4'hF, "ctrl");
endtask

task automatic rand_arm(bit set);
  if (set && (!model.config_valid || !rand_commit_settled())) return;
  rand_write(RegCtrl, {30'd0, model.sync_src, set}, 4'hF, "ctrl");
  rand_note(set ? "arm writes" : "disarm writes");
endtask

// Timed registers completing on a random clock of the PFD cycle
task automatic rand_timed_write();
  bit err;
  int unsigned edge_in_cycle;
  edge_in_cycle = rnd() % ClocksPerPfd;
  if (rnd() % 3 != 0) begin
    apb_write_at_phase(RegPark, {1'b0, 7'(rnd_range(119, 126)), 24'(rnd())}, 4'hF, edge_in_cycle, 2,
                       err);
    rand_note(model.lead_running ? "park writes in frame" : "park writes");
  end else if (rnd() % 2 == 0) begin
    apb_write_at_phase(RegMashSeed, rnd(), 4'hF, edge_in_cycle, 2, err);
    rand_note("seed writes");
  end else begin
    apb_write_at_phase(RegMashCtrl, 32'(rnd() % 2), 4'hF, edge_in_cycle, 2, err);
    rand_note("dither writes");
  end
endtask

// Bus swap request of one or two profiles
task automatic rand_swap();
  bit [7:0] mask;
  bit err;
  mask = 8'(1) << (rnd() % NumProfiles);
  if (rnd() % 4 == 0) mask |= 8'(1) << (rnd() % NumProfiles);

  // Keep a request clear of the apply of a pending swap
  for (int p = 0; p < NumProfiles; p++) if (mask[p] && !rand_bank_ok(p)) return;

  // Write again a shadow bank that an update cut short left partly written
  for (int p = 0; p < NumProfiles; p++) begin
    bit known;
    known = 1'b1;
    for (int i = 0; i < PdEntries; i++) known &= model.pd_known[!model.pd_sel[p]][p][i];
    if (!mask[p] || known || model.cal_owns(p) || model.pd_pend[p]) continue;
    for (int i = 0; i < PdEntries; i++)
      rand_write(WinPd + ApbAddrW'(4 * (2048 * (!model.pd_sel[p]) + 256 * p + i)),
                 32'($signed(rnd_range(0, 2 * RandPdAmplitude)) - RandPdAmplitude), 4'hF, "bank");
    rand_note("shadow banks written again after a cut update");
  end
  apb_write_err(RegPdSwap, 32'(mask), 4'hF, err);
  if (apb_aborted) return;
  if (err) rand_note("pslverr swap owned");
  else rand_note(model.lead_running ? "swaps in frame" : "swaps idle");
  wait_clk(8);
endtask

// Bank entries, mostly to the shadow bank, some to the active one
task automatic rand_bank();
  int unsigned p;
  int unsigned bank;
  logic [31:0] value;
  p = rnd() % NumProfiles;
  if (!model.sel_settled(p)) return;
  for (int n = rnd_range(1, 12); n > 0; n--) begin
    bank = (rnd() % 6 == 0) ? model.pd_sel[p] : !model.pd_sel[p];
    if (rnd() % 3 == 0)
      rand_read(WinPd + ApbAddrW'(4 * (2048 * bank + 256 * p + rnd() % 256)), value);
    else begin
      if (model.pd_pend[p]) rand_note("bank writes pending");
      rand_write(WinPd + ApbAddrW'(4 * (2048 * bank + 256 * p + rnd() % 256)),
                 32'($signed(rnd_range(0, 2 * RandPdAmplitude)) - RandPdAmplitude), 4'hF, "bank");
    end
  end
  rand_note("bank bursts");
endtask

// PD_STATUS against the model on profiles without an outstanding engine swap, also during
// frames, where the model masks it
task automatic rand_check_pd_status();
  logic [31:0] value;
  bit [NumProfiles-1:0] mask;
  for (int p = 0; p < NumProfiles; p++) mask[p] = model.sel_settled(p);
  rand_read(RegPdStatus, value);
  if (apb_aborted) return;
  if (((value[7:0] ^ apb_pred_rdata[7:0]) & mask) != 0 ||
      ((value[15:8] ^ apb_pred_rdata[15:8]) & mask) != 0)
    tb_error($sformatf(
             "PD_STATUS 0x%0h, expected sel 0x%0h pend 0x%0h on profiles 0x%0h",
             value[15:0],
             apb_pred_rdata[7:0],
             apb_pred_rdata[15:8],
             mask
             ));
  rand_note("pd status checks");
endtask

// FRAME_CTR and CHIRP_CTR away from chirp starts of the output timeline
function automatic bit rand_counters_steady();
  longint now;
  now = current_cycle;
  for (int i = model.chirp_log.size() - 1; i >= 0 && i >= int'(model.chirp_log.size()) - 3; i--) begin
    longint start;
    start = model.chirp_log[i].lead_start + LeadD;
    if (now >= start - 4 && now <= start + 4) return 1'b0;
    start = start + model.chirp_log[i].length();
    if (now >= start - 4 && now <= start + 4) return 1'b0;
  end
  if (model.frame_pending && model.frame.lead_start + LeadD - now < 8) return 1'b0;
  return 1'b1;
endfunction

task automatic rand_check_counters();
  logic [31:0] value;
  if (!rand_counters_steady()) return;
  rand_read(RegFrameCtr, value);
  if (!apb_aborted && value != 32'(model.frame_ctr))
    tb_error($sformatf("FRAME_CTR %0d, expected %0d", value, model.frame_ctr));
  if (!rand_counters_steady()) return;
  rand_read(RegChirpCtr, value);
  if (!apb_aborted && value != 32'(model.chirp_ctr))
    tb_error($sformatf("CHIRP_CTR %0d, expected %0d", value, model.chirp_ctr));
  rand_note("counter checks");
endtask

// FLAGS: exact between frames, sticky bits during frames
task automatic rand_check_flags();
  logic [31:0] value;
  bit [NumFlags-1:0] mask;
  bit quiet;
  // A commit that sets the configuration flag applies at a clock that the model does not know
  if (!rand_commit_settled()) return;
  mask = rand_flag_mask();
  quiet = !model.out_busy(current_cycle) && current_cycle > model.out_busy_end + 16;
  if (current_cycle - rand_flag_snap_cycle >= 30) begin
    rand_read(RegFlags, value);
    if (apb_aborted) return;
    if ((value[7:0] & rand_flag_snap & mask) != (rand_flag_snap & mask))
      tb_error($sformatf(
               "FLAGS 0x%0h lost sticky bits 0x%0h", value[7:0], rand_flag_snap & mask & ~value[7:0]
               ));
    rand_flag_snap = model.flags;
    rand_flag_snap_cycle = current_cycle;
    rand_note("flag checks");
  end
  if (!quiet) return;

  // Clear some flags and compare the interrupt between frames
  if (rnd() % 2 == 0) begin
    rand_write(RegFlags, 32'(rnd()), 4'hF, "flags");
    rand_flag_snap = model.flags;
    rand_flag_snap_cycle = current_cycle;
    rand_note("flag clears");
  end
  wait_clk(3);
  mask = rand_flag_mask();
  if (irq !== (|(model.flags & model.irq_en[7:0] & mask)))
    tb_error($sformatf("irq_o %b with FLAGS 0x%0h and IRQ_EN 0x%0h", irq, model.flags,
                       model.irq_en[7:0]));
  rand_note("irq checks");
endtask

// Registers for random reads, and registers that refuse writes
logic [ApbAddrW-1:0] RandReadRegs[$] = '{
    RegId,
    RegIrqEn,
    RegFrameRange,
    RegFrameLoops,
    RegFrameCount,
    RegPark,
    RegMashCtrl,
    RegMashSeed,
    RegModLimits,
    RegCalAdvance,
    RegMonCfg,
    RegMonLatency,
    RegCalStatus,
    RegCalPasses
};

logic [ApbAddrW-1:0] RandReadOnlyRegs[$] = '{
    RegId,
    RegStatus,
    RegFrameCtr,
    RegChirpCtr,
    RegCalStatus,
    RegCalRms,
    RegCalMean,
    RegCalPasses,
    RegPdStatus,
    WinProfActive + 16'h24
};

// Reads over the map and accesses that must end with PSLVERR
task automatic rand_reads();
  logic [31:0] value;
  logic [ApbAddrW-1:0] addr;
  int unsigned pick;
  pick = rnd() % 12;
  case (pick)
    0: if (rand_commit_settled() && rand_arm_settled()) rand_read(RegCtrl, value);
    1: if (rand_arm_settled()) rand_read(RegStatus, value);
    2: rand_read(WinProfShadow + ApbAddrW'(4 * (rnd() % 64)), value);
    3: rand_read(WinProfActive + ApbAddrW'(4 * (rnd() % 64)), value);
    4: rand_read(WinChirp + ApbAddrW'(4 * (rnd() % 512)), value);
    5: rand_read(WinPcode + ApbAddrW'(4 * (rnd() % 1024)), value);
    6: begin
      addr = RandReadRegs[rnd()%RandReadRegs.size()];
      rand_read(addr, value);
    end
    7: begin
      rand_write(16'h0088 + ApbAddrW'(4 * (rnd() % 30)), rnd(), 4'hF, "unmapped");
      rand_note("error probes");
    end
    8: begin
      rand_write(RandReadOnlyRegs[rnd()%RandReadOnlyRegs.size()], rnd(), 4'hF, "read-only");
      rand_note("error probes");
    end
    9: begin
      if (!rand_commit_settled()) return;
      rand_write(WinChirp + ApbAddrW'(4 * (rnd() % 512)), rnd(), 4'(rnd_range(0, 14)), "strobe");
      rand_note("error probes");
    end
    10: begin
      rand_read(16'h8000 + 16'(4 * (rnd() % 8192)), value);
      rand_note("error probes");
    end
    default: begin
      rand_write(RegIrqEn, 32'(rnd() % 16), 4'(rnd()), "irq");
    end
  endcase
endtask

// Calibration episode. CAL_MIN_SAMPLES stays above 0, where the design updates after an empty
// pass (cal_empty of the engine bench). Outside the closed loop an episode either runs frozen
// with the beat on, so the engine reports and never writes, or runs without the beat, so every
// pass is discarded.
task automatic rand_cal_enable();
  int unsigned candidates[$];
  int unsigned p;
  bit freeze;
  if (rand_cal_loop && model.commit_pending) return;
  for (int q = 0; q < NumProfiles; q++) if (rand_cal_candidate(q)) candidates.push_back(q);
  if (candidates.size() == 0) return;
  p = candidates[rnd()%candidates.size()];
  apb_write(RegMonLatency, 32'(u_beat.mon_latency_at(rnd() % ClocksPerPfd)));
  apb_write(RegMonCfg, {8'd0, 8'(rnd_range(2, 12)), 16'd512});
  apb_write(RegCalScale, 32'(u_beat.cal_scale()));
  apb_write(RegCalBeatNom, 32'(u_beat.beat_nom(longint'($signed(model.active_prof[p][1])))));
  apb_write(RegCalConvThr, 32'(rnd_range(0, 2000)));
  apb_write(RegCalMinSamples, 32'(rnd_range(1, 40)));
  rand_cal_profile = p;
  rand_cal_on = 1'b1;
  rand_cal_since = current_cycle;
  rand_cal_beat = rand_cal_loop || (rnd() % 2 == 0);
  freeze = rand_cal_loop ? (rnd() % 4 == 0) : rand_cal_beat;
  beat_enable = rand_cal_beat;
  rand_write(RegCalCtrl, rand_cal_word(1'b1, freeze), 4'hF, "cal");
  $display("random: calibration on profile %0d from cycle %0d, %s, beat %s", p, current_cycle,
           freeze ? "frozen" : "learning", rand_cal_beat ? "on" : "off");
  rand_note(rand_cal_beat ? "cal enables with beat" : "cal enables without beat");
  if (freeze) rand_note("cal enables frozen");
endtask

function automatic logic [31:0] rand_cal_word(bit en, bit freeze);
  return {8'd0, 8'(rnd_range(1, 4)), 4'd0, 4'(rnd_range(1, 6)), 1'b0, 3'(rand_cal_profile), 2'b00,
          freeze, en};
endfunction

// Toggle freeze, outside the closed loop only while the beat is off. In the closed loop a toggle
// may meet a pass, its decision or its update.
task automatic rand_cal_freeze();
  if (rand_cal_beat && !rand_cal_loop) return;
  if (!rand_cal_idle()) rand_note("cal freeze toggles in a pass end");
  rand_write(RegCalCtrl, {model.cal_ctrl[31:2], !model.cal_ctrl[1], 1'b1}, 4'hF, "cal");
  rand_note(model.cal_ctrl[1] ? "cal freezes" : "cal unfreezes");
endtask

// Move calibration to another profile, at any point of a pass or its update. CAL_PASSES read
// right after tells the model whether an update that the move cut had reported.
task automatic rand_cal_retarget();
  int unsigned candidates[$];
  int unsigned p;
  for (int q = 0; q < NumProfiles; q++)
    if (q != int'(rand_cal_profile) && rand_cal_candidate(q)) candidates.push_back(q);
  if (candidates.size() == 0) return;
  p = candidates[rnd()%candidates.size()];
  if (!rand_cal_idle()) rand_note("cal retargets in a pass end");
  rand_write(RegCalCtrl, {model.cal_ctrl[31:7], 3'(p), model.cal_ctrl[3:0]}, 4'hF, "cal");
  rand_cal_passes_read();
  rand_cal_profile = p;
  rand_cal_since = current_cycle;
  rand_note("cal retargets");
endtask

// No pass result or engine swap is outstanding
function automatic bit rand_cal_idle();
  if (model.fork_open || !model.sel_settled(rand_cal_profile)) return 1'b0;
  if (model.now_clk <= model.cal_window_end) return 1'b0;
  foreach (model.cal_events[n])
    if (model.cal_events[n].kind == CalEvRampEnd && model.cal_events[n].ramp_end_clk <= model.now_clk)
      return 1'b0;
  return 1'b1;
endfunction

// Disable at any point of a pass or its update, then let the engine's last swap settle and compare
// the banks. CAL_PASSES read right after tells the model whether a cut update had reported.
task automatic rand_cal_disable();
  logic [31:0] status;
  if (!rand_cal_idle()) rand_note("cal disables in a pass end");
  rand_write(RegCalCtrl, {model.cal_ctrl[31:1], 1'b0}, 4'hF, "cal");
  rand_cal_passes_read();
  beat_enable = 1'b0;
  rand_cal_on = 1'b0;
  rand_note("cal disables");
  cal_wait_quiet(20_000);
  for (int tries = 0; tries < 2000; tries++) begin
    if (rand_apply_ahead() > 8 && rand_apply_behind() > 3) break;
    wait_pfd(1);
  end
  apb_read(RegPdStatus, status);
  cal_check_banks(status);
  $display("random: calibration off on profile %0d, PD_STATUS 0x%0h", rand_cal_profile,
           status[15:0]);
endtask

// Count the engine passes and updates of the model before it is reset
function automatic void rand_note_engine();
  rand_note("engine passes", int'(model.cal_passes_seen));
  rand_note("engine updates", int'(model.cal_updates_seen));
  rand_note("engine reports cut", int'(model.cal_cuts));
  rand_note("engine reports left open", int'(model.cal_cuts_open));
endfunction

// Reset during a transfer, then an access in the first clock after release
task automatic rand_reset();
  logic [31:0] value;
  bit err;
  int unsigned kind;
  kind = rnd() % 4;
  rand_frames_done += model.frame_starts;
  rand_chirps_done += model.chirp_starts;
  rand_note_engine();
  rand_note_offsets();
  $display("random: reset in cycle %0d, %s", current_cycle,
           model.out_busy(current_cycle) ? "frame busy" : "no frame");
  if (model.out_busy(current_cycle)) rand_note("resets in frame");
  fork
    case (kind)
      0: apb_read_err(WinChirp + ApbAddrW'(4 * (rnd() % 512)), value, err);
      1: apb_write_err(RegIrqEn, rnd(), 4'hF, err);
      2: apb_write_err(WinPd + ApbAddrW'(4 * (rnd() % 4096)), rnd(), 4'hF, err);
      default: apb_write_err(RegPdSwap, 32'(1) << (rnd() % NumProfiles), 4'hF, err);
    endcase
    begin
      wait_clk(rnd_range(0, 8));
      #1;
      reset_assert();
    end
  join
  beat_enable = 1'b0;
  wait_clk(rnd_range(1, 20));
  reset_release();
  rand_note("resets");

  // First access in the first clock after release
  apb_setup_now = 1'b1;
  case (rnd() % 4)
    0: begin
      rand_read(RegId, value);
      if (value !== IdValue) tb_error($sformatf("ID after reset 0x%0h", value));
    end
    1: rand_write(RegCtrl, 32'h1, 4'hF, "ctrl");
    2: rand_read(RegCtrl, value);
    default: rand_read(RegPdStatus, value);
  endcase
  rand_note("accesses after reset");
  rand_cal_on = 1'b0;
  rand_flag_snap = '0;
  rand_flag_snap_cycle = 0;
  check_flags("after reset");
endtask

// Change tx_offset_i at random clocks from a generator of its own, in bursts of one change per
// clock now and then, so that the other draws of the run stay as they are
task automatic rand_offsets();
  longint unsigned state;
  state = 64'hA076_1D64_78BD_642F ^ (longint'(seed) << 17);
  forever begin
    int unsigned gap;
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    gap = (state[9:0] < 64) ? 1 : 1 + int'(state[40:32]);
    wait_clk(gap);
    for (int w = 0; w < PcodeW / 32; w++) begin
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      tx_offset[32*w+:32] = state[47:16];
    end
    rand_note("offset changes");
  end
endtask

// Offset samples the model took since the last reset
function automatic void rand_note_offsets();
  if (model.offsets_taken > 0) rand_note("frames with sampled offsets", int'(model.offsets_taken));
endfunction

// Mixed traffic until the frame target, with resets spread over it
task automatic rand_test_regress();
  int unsigned target;
  int unsigned resets_done;
  longint unsigned next_report;
  if (!$value$plusargs("RAND_FRAMES=%d", target)) target = RandFrames;
  rand_trace = $test$plusargs("RAND_TRACE");
  rand_cal_loop = $test$plusargs("RAND_CAL_LOOP");
  rand_tx = $test$plusargs("RAND_TX");
  if (rand_tx) begin
    $display("random regress: transmitter selects and offsets drawn");
    fork
      rand_offsets();
    join_none
  end
  set_watchdog(64'd30_000_000);
  $display("random regress: %0d frames over %0d resets", target, RandEpochs - 1);
  resets_done = 0;
  next_report = 0;
  rand_bring_up();
  while (rand_frames_done + model.frame_starts < target) begin
    int unsigned pick;

    // Reset in mid-traffic once a share of the frames has run
    if (resets_done + 1 < RandEpochs &&
        rand_frames_done + model.frame_starts >= target * (resets_done + 1) / RandEpochs) begin
      wait_pfd(rnd_range(0, 3000));
      if (rand_cal_on) beat_enable = 1'b0;
      rand_reset();
      resets_done++;
      next_report = 0;
      rand_bring_up();
      continue;
    end

    pick = rnd() % 100;
    if (pick < 16) wait_pfd(rnd_range(10, 1500));
    else if (pick < 34) begin
      if ((model.arm && !model.out_busy(current_cycle)) || rnd() % 4 == 0) rand_sync();
    end else if (pick < 40) rand_arm(1'b1);
    else if (pick < 41) rand_arm(1'b0);
    else if (pick < 47) rand_reconfigure();
    else if (pick < 52) rand_commit();
    else if (pick < 56) rand_timed_write();
    else if (pick < 60) rand_swap();
    else if (pick < 65) rand_bank();
    else if (pick < 75) rand_reads();
    else if (pick < 79) rand_check_pd_status();
    else if (pick < 83) rand_check_counters();
    else if (pick < 87) rand_check_flags();
    else if (pick < 88) rand_trigger();
    else if (pick < 90) begin
      if (!rand_cal_on) rand_cal_enable();
      else if (current_cycle - rand_cal_since > 3000) rand_cal_disable();
    end else if (pick < 92) begin
      if (rand_cal_on) begin
        if (rnd() % 2 == 0) rand_cal_retarget();
        else rand_cal_freeze();
      end
    end else wait_clk(rnd_range(1, 40));

    // A CAL_PASSES read settles an update that a commit may have cut
    if (model.cal_cut_open()) rand_cal_passes_read();

    if (pfd_count >= next_report) begin
      $display("random: clock %0d, %0d frames, %0d chirps, %0d resets", clk_total,
               rand_frames_done + model.frame_starts, rand_chirps_done + model.chirp_starts,
               resets_done);
      next_report = pfd_count + 200_000;
    end
  end

  // Wind down and compare the end state
  $display("random: wind down");
  wait_clk(12);
  rand_arm(1'b0);
  wait_frames_done(200_000);
  if (rand_cal_on) rand_cal_disable();
  wait_pfd(20);
  check_flags("random regress end");
  rand_frames_done += model.frame_starts;
  rand_chirps_done += model.chirp_starts;
  rand_note_engine();
  rand_note_offsets();
  rand_report(target);
endtask

// What the closed loop must have cut into a pass end
string rand_cal_cut_kinds[$] = '{
    "cal retargets",
    "cal commits in frame",
    "cal disables in a pass end",
    "cal freeze toggles in a pass end",
    "cal retargets in a pass end"
};

// What a run with transmitter selects and offsets must have exercised
string rand_tx_kinds[$] = '{
    "entries with a transmitter select",
    "offset changes",
    "frames with sampled offsets"
};

// Print what the run exercised and require every kind it was meant to
task automatic rand_report(int unsigned target);
  string required[$];
  $display("RANDOM frames %0d, chirps %0d, %.1f chirps per frame, %0d clocks", rand_frames_done,
           rand_chirps_done, real'(rand_chirps_done) / ((rand_frames_done > 0) ? rand_frames_done : 1),
           clk_total);
  foreach (rand_count[kind]) $display("RANDOM %s: %0d", kind, rand_count[kind]);
  if (rand_frames_done < target)
    tb_error($sformatf("only %0d of %0d frames ran", rand_frames_done, target));
  required = '{
      "commits idle",
      "commits in frame",
      "arm with commit",
      "syncs on edge 0",
      "syncs on edge 1",
      "syncs on edge 2",
      "syncs in frame",
      "triggers",
      "swaps idle",
      "swaps in frame",
      "bank bursts",
      "park writes",
      "park writes in frame",
      "cal enables with beat",
      "cal enables without beat",
      "cal enables frozen",
      "cal disables",
      "cal freezes",
      "cal unfreezes",
      "resets",
      "accesses after reset",
      "pslverr pending",
      "pslverr bank",
      "pslverr unmapped",
      "pslverr read-only",
      "pslverr strobe",
      "pd status checks",
      "counter checks",
      "flag checks",
      "irq checks"
  };
  foreach (required[i]) begin
    if (rand_cal_loop &&
        (required[i] == "cal enables without beat" || required[i] == "cal enables frozen"))
      continue;
    if (rand_seen(required[i]) == 0) tb_error($sformatf("the run exercised no %s", required[i]));
  end
  if (rand_tx)
    foreach (rand_tx_kinds[i])
      if (rand_seen(rand_tx_kinds[i]) == 0)
        tb_error($sformatf("the run exercised no %s", rand_tx_kinds[i]));
  if (rand_cal_loop && rand_seen("engine updates") == 0)
    tb_error("the closed loop ran no engine update");
  if (rand_cal_loop)
    foreach (rand_cal_cut_kinds[i])
      if (rand_seen(rand_cal_cut_kinds[i]) == 0)
        tb_error($sformatf("the closed loop exercised no %s", rand_cal_cut_kinds[i]));
  if (rand_seen("resets") != RandEpochs - 1)
    tb_error($sformatf("%0d resets, expected %0d", rand_seen("resets"), RandEpochs - 1));
endtask

// Sync while disarmed followed by an arm write, and sync while armed followed by a disarm
// write, each write completing 2 to 11 clocks after the clock that first sees the sync
task automatic rand_test_sync_arm_window();
  int unsigned mismatched;
  set_watchdog(3_000_000);
  write_config(1, 1, 1);
  commit();
  mismatched = 0;
  for (int armed = 0; armed < 2; armed++)
    for (int edge_in_cycle = 0; edge_in_cycle < ClocksPerPfd; edge_in_cycle++)
      for (int gap = 0; gap < 10; gap++) begin
        longint unsigned seen_clk;
        longint unsigned frames_before;
        int unsigned starts_before;
        int unsigned expected;
        int unsigned seen;
        if (armed) arm();
        else disarm();
        wait_pfd(20);
        frames_before = model.frame_starts;
        starts_before = start_cycles.size();

        // Raise the pin and start the write in the same clock, or gap clocks later
        @(negedge clk);
        while (stb_phase != edge_in_cycle) @(negedge clk);
        sync_pin = 1'b1;
        seen_clk = clk_count + 1;
        fork
          begin
            wait_clk(2);
            sync_pin = 1'b0;
          end
        join_none
        if (gap > 0) wait_clk(gap);
        apb_setup_now = 1'b1;
        apb_write(RegCtrl, armed ? 32'h0 : 32'h1);
        wait_pfd(1000);
        expected = (model.frame_starts != frames_before);
        seen = (start_cycles.size() != starts_before);
        $display(
            "sync arm window: %s, sync seen on edge %0d, write %0d clocks later: frame expected %0d, seen %0d",
            armed ? "armed then disarmed" : "disarmed then armed", edge_in_cycle,
            apb_last_clk - seen_clk, expected, seen);
        if (expected != seen) begin
          mismatched++;
          tb_error($sformatf(
                   "sync seen on edge %0d, %s write %0d clocks later: frame expected %0d, seen %0d",
                   edge_in_cycle,
                   armed ? "disarm" : "arm",
                   apb_last_clk - seen_clk,
                   expected,
                   seen
                   ));
        end
        disarm();
        wait_pfd(20);
        clear_flags();
      end
  $display("sync arm window: %0d of 60 cases mismatched", mismatched);
endtask

// A commit in the fourth frame of an open-ended arm lowers FRAME_COUNT to 1 or 3. The commit
// write carries arm 1, since every CTRL write sets arm, and arm is already set. The running
// frame is the last, so arm reads 0 after it and a later sync starts nothing.
task automatic rand_test_commit_count_lower();
  logic [31:0] value;
  set_watchdog(3_000_000);
  for (int variant = 0; variant < 2; variant++) begin
    int unsigned count;
    count = variant ? 3 : 1;
    write_config(2, 2, 0);
    commit();
    arm();
    for (int f = 0; f < 4; f++) begin
      sync_edge(f % ClocksPerPfd);
      if (f < 3) wait_frames_done(20_000);
    end
    wait_pfd(100);
    rewrite_tables();
    apb_write(RegFrameCount, 32'(count));
    apb_write(RegCtrl, 32'h5);
    $display("count lower: FRAME_COUNT %0d committed in frame 4", count);
    wait_frames_done(20_000);
    wait_pfd(20);
    apb_read(RegCtrl, value);
    $display("count lower: CTRL 0x%0h after the frame, model arm %0d", value, model.arm);
    if (value[0] !== 1'b0)
      tb_error($sformatf("arm still set after the running frame with FRAME_COUNT %0d", count));
    sync_edge(0);
    wait_pfd(40);
    wait_frames_done(20_000);
    disarm();
    wait_pfd(800);
    clear_flags();
  end
endtask

// Swap requests of profile 0 completing from 2 clocks before to 9 clocks after the PFD edge of a
// chirp-start cycle, alone and with an earlier request pending. PD_STATUS 10 cycles later
// against the model, which applies a pending swap at that edge before it takes the request.
task automatic rand_test_swap_near_start();
  logic [31:0] value;
  int unsigned swap_clocks;
  int unsigned mismatched;
  set_watchdog(4_000_000);
  write_config(1, 400, 1);
  commit();
  apb_write(RegPdSwap, 32'h1);
  swap_clocks = apb_last_clocks;
  wait_clk(8);
  $display("swap near start: a swap request takes %0d clocks", swap_clocks);
  arm();
  sync_edge(0);
  wait_pfd(20);
  mismatched = 0;
  for (int second = 0; second < 2; second++)
    for (int offset = -2; offset <= 9; offset++) begin
      longint lead;
      longint aim_clk;
      longint done_clk;
      longint done_cycle;
      int unsigned done_edge;
      while (model.chirp == null || model.chirp.lead_start + model.chirp.length() - rand_lead_now() < 30)
        wait_pfd(1);
      lead = model.chirp.lead_start + model.chirp.length();
      if (second) begin
        apb_write(RegPdSwap, 32'h1);
        wait_clk(4);
      end

      // Start the request so that it completes offset clocks after the edge of cycle lead
      @(negedge clk);
      while (longint'((3 - stb_phase) % 3) + 3 * (lead - longint'(pfd_count)) + longint'(offset)
             != longint'(swap_clocks))
        @(negedge clk);
      aim_clk = clk_count + swap_clocks + 1;
      apb_setup_now = 1'b1;
      apb_write(RegPdSwap, 32'h1);
      done_clk = apb_last_clk;
      done_cycle = apb_last_cycle;
      done_edge = apb_last_edge;
      wait_pfd(10);
      apb_read(RegPdStatus, value);
      $display(
          "swap near start: %s request %0d clocks from the chirp-start edge of lead %0d, done in lead %0d edge %0d: PD_STATUS sel %b pend %b, model sel %b pend %b",
          second ? "second" : "single", offset, lead, done_cycle, done_edge, value[0], value[8],
          model.pd_sel[0], model.pd_pend[0]);
      if (done_clk != aim_clk) tb_error($sformatf("request done at clock %0d, aimed at %0d", done_clk, aim_clk));
      if (value[0] !== model.pd_sel[0] || value[8] !== model.pd_pend[0]) begin
        mismatched++;
        tb_error($sformatf(
                 "%s swap request %0d clocks from a chirp-start edge: PD_STATUS sel %b pend %b, expected sel %b pend %b",
                 second ? "second" : "single",
                 offset,
                 value[0],
                 value[8],
                 model.pd_sel[0],
                 model.pd_pend[0]
                 ));
        model.pd_sel[0]  = value[0];
        model.pd_pend[0] = value[8];
      end
    end
  $display("swap near start: %0d of 24 cases mismatched", mismatched);
  disarm();
  wait_frames_done(200_000);
endtask

// Clock of the PFD edge that starts cycle c, seen from a falling edge
function automatic longint rand_edge_clk(longint c);
  return longint'(clk_count) + longint'((3 - stb_phase) % 3) + 3 * (c - longint'(pfd_count)) + 1;
endfunction

// Calibration control word of the sweep, K 1 and mu 4
function automatic logic [31:0] rand_cut_word(bit en, bit freeze, int unsigned p);
  return {8'd0, 8'd1, 4'd0, 4'd4, 1'b0, 3'(p), 2'b00, freeze, en};
endfunction

// Hand the model a CAL_PASSES read, which tells whether a cut update had reported
task automatic rand_cal_passes_read();
  logic [31:0] value;
  apb_read(RegCalPasses, value);
  model.cal_passes_seen_at(int'(value[15:0]));
endtask

// Write CAL_CTRL so that it completes offset clocks after the output chirp start or ramp end of
// the chirp after the running one, then let the engine settle and compare the banks
task automatic rand_cut_trial(string kind, bit at_start, int offset, logic [31:0] word);
  logic [31:0] status;
  longint c;
  longint t;
  apb_read(RegCalPasses, status);
  if (!model.lead_running && !model.frame_pending) begin
    arm(1'b0);
    sync_edge(0);
  end
  @(negedge clk);
  while (model.chirp == null) @(negedge clk);
  c = model.chirp.lead_start + model.chirp.length() + LeadD;
  if (!at_start) c += model.chirp.idle_len + model.chirp.ramp_len;
  t = rand_edge_clk(c) + offset;
  while (longint'(clk_count) + longint'(apb_last_clocks) + 1 < t) @(negedge clk);
  apb_setup_now = 1'b1;
  apb_write(RegCalCtrl, word);
  if (longint'(apb_last_clk) != t)
    tb_error($sformatf("%s write done at clock %0d, aimed at %0d", kind, apb_last_clk, t));
  rand_cal_passes_read();
  $display("cal cut sweep: %s %0d clocks after the %s, engine passes %0d, cuts %0d, open %0d",
           kind, offset, at_start ? "chirp start" : "ramp end", model.cal.status.passes,
           model.cal_cuts, model.cal_cuts_open);

  // Compare the banks and the status once the engine has settled
  cal_wait_chirps(2, 20_000);
  for (int n = 0; n < 3000 && !model.cal_settled(); n++) @(negedge clk);
  if (model.cal_settled()) rand_note("cut sweep settled checks");
  apb_read(RegPdStatus, status);
  cal_check_banks(status);
  apb_read(RegCalPasses, status);
  apb_read(RegCalStatus, status);
endtask

// Calibration control writes around the chirp start and the ramp end of a pass, and around the
// report clocks, with the closed loop on: enable, freeze and unfreeze, disable and retarget. The
// model predicts each outcome, or takes the one the design shows where the order is free.
task automatic rand_test_cal_cut_sweep();
  int near[$];
  int report[$];
  set_watchdog(64'd20_000_000);
  cal_program(1'b0, 1500, 24);
  cal_load_banks(0, 0);
  cal_configure(u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), 1, 4);
  cal_start_frame();
  cal_wait_chirps(3, 20_000);
  for (int d = -6; d <= 6; d++) near.push_back(d);
  near.push_back(-30);
  near.push_back(30);
  report = '{20, 52, 53, 54, 55, 56, 57, 127, 128, 129, 130, 131, 132, 140, 300, 354, 355, 356,
             380, 390, 400, 420, 500, 1100};

  // Enable around a chirp start, the case that the regression met
  foreach (near[i]) begin
    apb_write(RegCalCtrl, rand_cut_word(1'b0, 1'b0, 0));
    cal_wait_quiet(20_000);
    rand_cut_trial("enable", 1'b1, near[i], rand_cut_word(1'b1, 1'b0, 0));
  end

  // Freeze and unfreeze around the ramp end and the decision
  foreach (near[i]) rand_cut_trial("freeze", 1'b0, near[i], rand_cut_word(1'b1, 1'b1, 0));
  foreach (near[i]) rand_cut_trial("unfreeze", 1'b0, near[i], rand_cut_word(1'b1, 1'b0, 0));
  for (int d = 110; d <= 140; d += 2) begin
    rand_cut_trial("freeze", 1'b0, d, rand_cut_word(1'b1, 1'b1, 0));
    rand_cut_trial("unfreeze", 1'b0, d, rand_cut_word(1'b1, 1'b0, 0));
  end

  // Disable and retarget a learning, a frozen and a discarding engine around its reports
  for (int mode = 0; mode < 3; mode++) begin
    apb_write(RegCalMinSamples, (mode == 2) ? 32'hFFFF : 32'd64);
    foreach (report[i]) begin
      rand_cut_trial("disable", 1'b0, report[i], rand_cut_word(1'b0, mode == 1, 0));
      apb_write(RegCalCtrl, rand_cut_word(1'b1, mode == 1, 0));
      rand_cut_trial("retarget", 1'b0, report[i], rand_cut_word(1'b1, mode == 1, 1));
      apb_write(RegCalCtrl, rand_cut_word(1'b1, mode == 1, 0));
    end
  end
  apb_write(RegCalMinSamples, 32'd64);
  $display("cal cut sweep: %0d reports cut, %0d left open and %0d of them settled by the design",
           model.cal_cuts, model.cal_cuts_open, model.cal_cuts_resolved);
  $display("cal cut sweep: %0d trials settled for the status checks",
           rand_seen("cut sweep settled checks"));
  if (model.cal_cuts == 0 || model.cal_cuts_open == 0 || model.cal_cuts_resolved == 0)
    tb_error("the sweep did not cut a report, or left no outcome open");
  disarm();
  wait_frames_done(2_000_000);
  beat_enable = 1'b0;
endtask
