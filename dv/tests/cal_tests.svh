// Calibration tests

// Magnitude of a real
function automatic real abs_real(real value);
  return (value < 0.0) ? -value : value;
endfunction

task automatic cal_test_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cal_linearity": cal_test_linearity();
    "cal_linearity_hold": cal_test_linearity_hold();
    "cal_bringup": cal_test_bringup();
    "cal_apb_swap_update": cal_test_apb_swap_update();
    "cal_diverge": cal_test_diverge();
    "cal_freeze": cal_test_freeze();
    "cal_los": cal_test_los();
    "cal_disable_mid": cal_test_abort(0);
    "cal_commit_mid": cal_test_abort(1);
    "cal_reset_mid": cal_test_reset_mid();
    "cal_retarget": cal_test_retarget();
    "cal_advance": cal_test_advance();
    "cal_zero_ref": cal_test_zero_ref();
    "cal_beat_nom_mismatch": cal_test_beat_nom_mismatch();
    "cal_freeze_worse": cal_test_freeze_worse();
    "cal_latency_phase": cal_test_latency_phase();
    "cal_no_samples": cal_test_no_samples();
    default: found = 1'b0;
  endcase
endtask

localparam real CalRefHz = 160.0e6;
localparam int unsigned CalRmsLimitHz = 100_000;
localparam int unsigned CalUncorrectedHz = 2_000_000;
localparam real CalTableLsbRfHz = 4.0 * CalRefHz / 4194304.0;
localparam int CalHoldChirps = 72;
localparam int CalZeroChirps = 28;
localparam int CalZeroK = 4;
localparam int CalZeroFill = 2000;
localparam real CalSlopeHz = 4.0 * CalRefHz * real'(RecipeSlope) / 4294967296.0;

// Sampling phase of the beat, in clocks after a PFD edge. The plant's RF steps at each PFD
// edge, and at phase 2 the delay line's window lies inside one step, so the sample reads one
// level of the staircase. At phase 1 it reaches 0.2 clock back across the step.
localparam int unsigned CalBeatPhase = 2;
int unsigned cal_beat_phase = CalBeatPhase;
longint unsigned cal_beat_since = 0;

// MON_LATENCY that cal_configure writes instead of the beat model's, when not negative
int cal_latency_force = -1;

// Per-chirp error of the plant against the ideal ramp
real cal_chirp_rms[$];
real cal_chirp_mean[$];
bit cal_measure_on = 1'b0;
int unsigned cal_ramp_len = 6400;
int unsigned cal_idle_len = 800;
int unsigned cal_advance_len = 24;
longint cal_chirp_len = 7360;
longint cal_start_word;
longint cal_slope_word;
int cal_dump_fd = 0;

// Error of one chosen chirp by ramp-relative cycle, negative in its idle
int cal_capture_chirp = -1;
real cal_capture[int];

// Mean idle error of each chirp over the 128 cycles before the window
real cal_chirp_ref[$];

// Output-timeline position, counted from the chirp_start_o pulses
int cal_out_chirp = -1;
longint cal_out_pos = 0;

// Calibration control word
function automatic logic [31:0] cal_ctrl_word(bit en, bit freeze, int unsigned chirps,
                                              int unsigned mu);
  return {8'd0, 8'(chirps), 4'd0, 4'(mu), 1'b0, 3'd0, 2'b00, freeze, en};
endfunction

// Table word address
function automatic logic [ApbAddrW-1:0] cal_pd_addr(int unsigned bank, int unsigned p,
                                                    int unsigned i);
  return WinPd + ApbAddrW'(4 * (2048 * bank + 256 * p + i));
endfunction

// Measure the RF error over the ADC window of every chirp
task automatic cal_measure();
  real sum;
  real sum_sq;
  longint count;
  longint k;
  longint idle_k;
  real ref_sum;
  int ref_count;
  bit in_ramp;
  bit in_idle;
  in_ramp = 1'b0;
  in_idle = 1'b0;
  k = 0;
  idle_k = 0;
  sum = 0.0;
  sum_sq = 0.0;
  count = 0;
  ref_sum = 0.0;
  ref_count = 0;
  forever begin
    @(negedge clk);
    if (!rst_n || !cal_measure_on) begin
      in_ramp = 1'b0;
      in_idle = 1'b0;
      continue;
    end
    if (stb_phase != 1) continue;

    // Index the idle from the chirp start, against the start word
    if (chirp_start) begin
      in_idle = 1'b1;
      idle_k = -longint'(cal_idle_len);
      ref_sum = 0.0;
      ref_count = 0;
    end
    if (in_idle && tx_en == 0 && idle_k < 0) begin
      real err;
      err = f_rf - 4.0 * CalRefHz * real'(cal_start_word) / 4294967296.0;
      if (int'(cal_chirp_rms.size()) == cal_capture_chirp) cal_capture[int'(idle_k)] = err;
      if (idle_k >= -longint'(cal_advance_len) - 136 && idle_k < -longint'(cal_advance_len) - 8)
      begin
        ref_sum += err;
        ref_count++;
      end
      idle_k++;
    end

    // Index the ramp by the TX enable of the output timeline
    if (tx_en != 0) begin
      if (!in_ramp) k = 0;
      else k++;
      in_ramp = 1'b1;
      in_idle = 1'b0;
    end else if (in_ramp) begin
      in_ramp = 1'b0;
      if (count > 0) begin
        cal_chirp_mean.push_back(sum / count);
        cal_chirp_rms.push_back($sqrt(sum_sq / count));
        cal_chirp_ref.push_back((ref_count > 0) ? ref_sum / ref_count : 0.0);
      end
      sum = 0.0;
      sum_sq = 0.0;
      count = 0;
    end

    // Keep the whole ramp of the chosen chirp
    if (tx_en != 0 && int'(cal_chirp_rms.size()) == cal_capture_chirp)
      cal_capture[int'(k)] = f_rf - 4.0 * CalRefHz *
          (real'(cal_start_word) + real'(k) * real'(cal_slope_word)) / 4294967296.0;

    // Compare with the ideal FCW of the same output cycle
    if (adc_valid) begin
      real ideal;
      real err;
      ideal = 4.0 * CalRefHz * (real'(cal_start_word) + real'(k) * real'(cal_slope_word)) / 4294967296.0;
      err = f_rf - ideal;
      sum += err;
      sum_sq += err * err;
      count++;
      if (cal_dump_fd != 0) $fdisplay(cal_dump_fd, "%0d %0d %.1f", cal_chirp_rms.size(), k, err);
    end
  end
endtask

// Count output chirps and the cycle inside each
task automatic cal_track_output();
  forever begin
    @(negedge clk);
    if (!rst_n) begin
      cal_out_chirp = -1;
      continue;
    end
    if (stb_phase != 1) continue;
    if (chirp_start) begin
      cal_out_chirp++;
      cal_out_pos = 0;
    end else begin
      cal_out_pos++;
    end
  end
endtask

// Every sample of the beat reaches the monitor at the pinned phase. The negedge before the
// monitor's edge shows that edge's phase, 9 clocks after the sampling edge.
task automatic cal_check_phase();
  forever begin
    @(negedge clk);
    if (rst_n && beat_enable && mon_valid && clk_count >= cal_beat_since + 9 &&
        stb_phase != cal_beat_phase)
      tb_error($sformatf("beat sample at phase %0d, pinned at %0d", stb_phase, cal_beat_phase));
  end
endtask

// Stop the beat and pin its next start to a sampling phase
task automatic cal_set_beat_phase(int unsigned phase);
  if (beat_enable) begin
    beat_enable = 1'b0;
    wait_clk(12);
  end
  cal_beat_phase = phase;
endtask

// Start the error measurement and the output position counter once
bit cal_tracking = 1'b0;
task automatic cal_start_tracking();
  if (cal_tracking) return;
  cal_tracking = 1'b1;
  fork
    cal_measure();
    cal_track_output();
    cal_check_phase();
  join_none
endtask

// Check the bank selection against the model, which predicts the engine's swaps
function automatic void cal_sync_model(logic [31:0] status);
  cal_check_banks(status);
endfunction

// Fill both banks of a profile while no frame runs, swapping between them
task automatic cal_load_banks(int unsigned p, int value);
  logic [31:0] status;
  int unsigned shadow;
  cal_wait_quiet(4000);
  for (int pass = 0; pass < 2; pass++) begin
    apb_read(RegPdStatus, status);

    cal_sync_model(status);
    shadow = status[p] ? 0 : 1;
    for (int i = 0; i < PdEntries; i++) apb_write(cal_pd_addr(shadow, p, i), 32'(value));
    apb_write(RegPdSwap, 32'(1) << p);

    // Outside a frame the swap applies within 4 clocks of the write, so a read started after
    // them shows it
    wait_clk(4);
    apb_read(RegPdStatus, status);
    if (status[8+p]) tb_error($sformatf("swap of profile %0d still pending outside a frame", p));
    if (status[p] != shadow[0]) tb_error($sformatf("swap of profile %0d did not toggle sel", p));
  end
endtask

// Read the active bank of a profile
task automatic cal_read_active(int unsigned p, output int table_out[PdEntries]);
  logic [31:0] status;
  logic [31:0] value;
  apb_read(RegPdStatus, status);
  for (int i = 0; i < PdEntries; i++) begin
    apb_read(cal_pd_addr(status[p], p, i), value);
    table_out[i] = int'($signed(value[PdW-1:0]));
  end
endtask

// Recipe or short profile with predistortion on
task automatic cal_program(bit recipe, int unsigned loops, int unsigned advance);
  tb_profile_t prof;
  cal_start_tracking();
  prof = recipe_profile();
  if (!recipe) begin
    prof.idle = 16'd200;
    prof.ramp = 16'd512;
    prof.ret = 16'd32;
    prof.adc_start = 16'd64;
    prof.adc_len = 16'd416;
    prof.pd_step = pd_step_for(prof.ramp);
  end
  prof.pd_en = 1'b1;
  prof.ret_step = ret_step_for(prof);
  cal_ramp_len = prof.ramp;
  cal_idle_len = prof.idle;
  cal_advance_len = advance;
  cal_chirp_len = longint'(prof.idle) + prof.ramp + prof.ret;
  cal_start_word = longint'(prof.start) <<< 8;
  cal_slope_word = longint'($signed(prof.slope));
  write_profile(0, prof);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, '0);
  write_frame(0, 0, loops, 1);
  apb_write(RegCalAdvance, 32'(advance));
  commit();
endtask

// Monitor and calibration settings from the beat model
task automatic cal_configure(int scale, longint beat_nom, int unsigned chirps, int unsigned mu);
  int unsigned latency;
  latency = (cal_latency_force >= 0) ? cal_latency_force : u_beat.mon_latency_at(cal_beat_phase);
  apb_write(RegMonLatency, 32'(latency));
  apb_write(RegMonCfg, {8'd0, 8'd8, 16'd512});
  apb_write(RegCalScale, 32'(scale));
  apb_write(RegCalBeatNom, 32'(beat_nom));
  apb_write(RegCalConvThr, 32'(longint'(CalRmsLimitHz) * 4194304 / 640_000_000));
  apb_write(RegCalMinSamples, 32'd64);
  $display("  sampling phase %0d, MON_LATENCY %0d + %0d/16, CAL_SCALE %0d, CAL_BEAT_NOM %0d",
           cal_beat_phase, latency & 8'hFF, (latency >> 8) & 4'hF, scale, beat_nom);
  apb_write(RegCalCtrl, cal_ctrl_word(1'b1, 1'b0, chirps, mu));
endtask

// Hand the model CAL_PASSES after a disable, which tells it whether an update that the disable
// may have cut had reported
task automatic cal_passes_to_model();
  logic [31:0] count;
  apb_read(RegCalPasses, count);
  model.cal_passes_seen_at(int'(count[15:0]));
endtask

// Report the calibration status
task automatic cal_status_report(string where, output logic [31:0] status, output int passes);
  logic [31:0] rms;
  logic [31:0] mean;
  logic [31:0] count;
  logic [31:0] count_after;

  // Read again when a pass ended between the reads, so the four agree
  do begin
    apb_read(RegCalPasses, count);
    apb_read(RegCalStatus, status);
    apb_read(RegCalRms, rms);
    apb_read(RegCalMean, mean);
    apb_read(RegCalPasses, count_after);
  end while (count_after != count);
  model.cal_passes_seen_at(int'(count[15:0]));
  passes = int'(count[15:0]);
  $display("  %s: passes %0d, CAL_RMS %0d LSB (%.1f kHz), CAL_MEAN %.3f LSB, status 0x%0h", where,
           passes, rms[17:0], real'(rms[17:0]) * 0.152587890625, real'($signed(mean)) / 256.0,
           status[5:0]);
endtask

// Start the frame and the beat, sampled cal_beat_phase clocks after a PFD edge. A running beat
// stops for 12 clocks first, so its last sample keeps the monitor's spacing.
task automatic cal_start_frame();
  cal_set_beat_phase(cal_beat_phase);
  @(negedge clk);
  while (stb_phase != cal_beat_phase) @(negedge clk);
  beat_enable = 1'b1;
  cal_beat_since = clk_count;
  cal_measure_on = 1'b1;
  arm(1'b0);
  sync_edge(0);
endtask

// Wait for n chirp starts of the output timeline
task automatic cal_wait_chirps(int unsigned n, longint unsigned max_pfd);
  longint unsigned limit;
  int unsigned seen;
  limit = pfd_count + max_pfd;
  seen  = 0;
  while (seen < n && pfd_count < limit) begin
    @(negedge clk);
    if (stb_phase == 1 && chirp_start) seen++;
  end
  if (seen < n) tb_error($sformatf("only %0d of %0d chirps started", seen, n));
endtask

// Run the recipe under calibration for a number of chirps, logging each swap and each chirp.
// The chirp index of each applied swap goes to swap_chirps.
task automatic cal_run_logged(int fill, int unsigned chirps, int unsigned k_chirps, int unsigned mu,
                              output int swap_chirps[$]);
  logic [31:0] status;
  logic [31:0] pd_status;
  logic [31:0] prev_pd;
  logic [31:0] prev_cal;
  logic [31:0] rms;
  logic [31:0] mean;
  logic [31:0] count;
  int passes;
  int last_chirp;
  int first;
  int out0;
  string dump_name;
  if ($value$plusargs("CAL_DUMP=%s", dump_name)) cal_dump_fd = $fopen(dump_name, "w");
  cal_program(1'b1, chirps, 24);
  cal_load_banks(0, fill);
  clear_flags();
  cal_configure(u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), k_chirps, mu);
  first = cal_chirp_rms.size();
  out0  = cal_out_chirp + 1;
  cal_start_frame();

  // Poll the engine and the banks, and log each change against the lead timeline
  apb_read(RegPdStatus, prev_pd);
  apb_read(RegCalStatus, prev_cal);
  last_chirp = -1;
  swap_chirps.delete();
  while (cal_out_chirp - out0 < int'(chirps) && model.out_busy(
      current_cycle
  )) begin
    apb_read(RegCalStatus, status);
    apb_read(RegPdStatus, pd_status);
    if (status[0] != prev_cal[0])
      $display(
          "  engine %s at lead chirp %0d cycle %0d",
          status[0] ? "busy" : "idle",
          cal_lead_chirp(),
          cal_lead_pos()
      );
    if (pd_status[8] && !prev_pd[8])
      $display("  swap requested at lead chirp %0d cycle %0d", cal_lead_chirp(), cal_lead_pos());
    if (pd_status[0] != prev_pd[0]) begin
      $display("  swap applied at lead chirp %0d cycle %0d", cal_lead_chirp(), cal_lead_pos());
      swap_chirps.push_back(cal_lead_chirp() - out0);
    end
    prev_cal = status;
    prev_pd  = pd_status;

    // Report each chirp once it has been measured
    if (int'(cal_chirp_rms.size()) > first && int'(cal_chirp_rms.size()) - 1 - first != last_chirp)
    begin
      last_chirp = cal_chirp_rms.size() - 1 - first;
      apb_read(RegCalRms, rms);
      apb_read(RegCalMean, mean);
      apb_read(RegCalPasses, count);
      $display(
          "  chirp %0d: rms %.1f kHz, mean %.1f kHz, idle %.1f kHz, passes %0d, CAL_RMS %0d LSB (%.1f kHz), CAL_MEAN %.3f LSB",
          last_chirp, cal_chirp_rms[$] / 1e3, cal_chirp_mean[$] / 1e3, cal_chirp_ref[$] / 1e3,
          count[15:0], rms[17:0], real'(rms[17:0]) * CalTableLsbRfHz / 1e3, real'($signed(mean)
          ) / 256.0);
    end
  end
  wait_frames_done(20_000);
  cal_measure_on = 1'b0;
  if (cal_dump_fd != 0) $fclose(cal_dump_fd);
  cal_dump_fd = 0;
  cal_status_report("end", status, passes);
  $display("  swaps applied at chirps %p", swap_chirps);
  if (int'(cal_chirp_rms.size()) - first < int'(chirps))
    tb_error($sformatf("only %0d of %0d chirps measured", cal_chirp_rms.size() - first, chirps));
endtask

// Figures of the chirps first to last - 1: rms over all their ADC samples, mean error, mean
// idle error before the window, and its standard deviation from chirp to chirp
function automatic void cal_block_figures(int first, int last, output real rms, output real mean,
                                          output real idle, output real idle_sd);
  real ms;
  real var_sum;
  int  n;
  ms = 0.0;
  mean = 0.0;
  idle = 0.0;
  n = 0;
  for (int c = first; c < last && c < int'(cal_chirp_rms.size()); c++) begin
    ms += cal_chirp_rms[c] * cal_chirp_rms[c];
    mean += cal_chirp_mean[c];
    idle += cal_chirp_ref[c];
    n++;
  end
  if (n == 0) n = 1;
  rms = $sqrt(ms / n);
  mean = mean / n;
  idle = idle / n;
  var_sum = 0.0;
  for (int c = first; c < last && c < int'(cal_chirp_rms.size()); c++)
  var_sum += (cal_chirp_ref[c] - idle) * (cal_chirp_ref[c] - idle);
  idle_sd = $sqrt(var_sum / n);
endfunction

// Print one line per block of chirps that ran on one table, from the swap chirps
task automatic cal_report_blocks(string tag, int first, int chirps, int swap_chirps[$]);
  int bounds[$];
  bounds.push_back(0);
  foreach (swap_chirps[i]) if (swap_chirps[i] < chirps) bounds.push_back(swap_chirps[i]);
  bounds.push_back(chirps);
  for (int b = 0; b + 1 < bounds.size(); b++) begin
    real rms;
    real mean;
    real idle;
    real idle_sd;
    if (bounds[b+1] <= bounds[b]) continue;
    cal_block_figures(first + bounds[b], first + bounds[b+1], rms, mean, idle, idle_sd);
    $display(
        "%s block %0d, chirps %0d to %0d, %0d updates: rms %.1f kHz, mean %.1f kHz, idle %.1f kHz",
        tag, b, bounds[b], bounds[b+1] - 1, b, rms / 1e3, mean / 1e3, idle / 1e3);
  end
endtask

// Linearity on the plant: recipe, 32 chirps
task automatic cal_test_linearity();
  int swap_chirps[$];
  int first;
  set_watchdog(64'd3_000_000);
  first = cal_chirp_rms.size();
  cal_run_logged(0, 36, 8, 4, swap_chirps);
  cal_report_blocks("LINEARITY", first, 36, swap_chirps);
  if (int'(cal_chirp_rms.size()) - first >= 32) begin
    $display(
        "LINEARITY uncorrected rms %.1f kHz, chirp 31 rms %.1f kHz, %0d updates applied before chirp 31",
        cal_chirp_rms[first] / 1e3, cal_chirp_rms[first+31] / 1e3, cal_count_below(swap_chirps, 32
        ));
    if (cal_chirp_rms[first] <= CalUncorrectedHz) tb_error("uncorrected error not above 2 MHz");
    if (cal_chirp_rms[first+31] >= CalRmsLimitHz)
      tb_error("rms error not below 100 kHz after 32 chirps");
  end
  beat_enable = 1'b0;
endtask

// Linearity held over 72 chirps: every block after the third update stays below the target
task automatic cal_test_linearity_hold();
  int swap_chirps[$];
  int first;
  int checked;
  int bounds[$];
  set_watchdog(64'd7_000_000);
  first = cal_chirp_rms.size();
  cal_run_logged(0, CalHoldChirps, 8, 4, swap_chirps);
  cal_report_blocks("HOLD", first, CalHoldChirps, swap_chirps);
  if (swap_chirps.size() < 4) tb_error($sformatf("only %0d updates applied", swap_chirps.size()));
  foreach (swap_chirps[i]) if (swap_chirps[i] < CalHoldChirps) bounds.push_back(swap_chirps[i]);
  bounds.push_back(CalHoldChirps);

  // Each block whose table came from the third update or a later one, and each of its chirps
  checked = 0;
  for (int b = 2; b + 1 < bounds.size(); b++) begin
    real rms;
    real mean;
    real idle;
    real idle_sd;
    cal_block_figures(first + bounds[b], first + bounds[b+1], rms, mean, idle, idle_sd);
    checked++;
    if (rms >= CalRmsLimitHz)
      tb_error($sformatf(
               "block of chirps %0d to %0d at %.1f kHz rms, not below 100 kHz",
               bounds[b],
               bounds[b+1] - 1,
               rms / 1e3
               ));
    for (int c = bounds[b]; c < bounds[b+1]; c++)
    if (cal_chirp_rms[first+c] >= CalRmsLimitHz)
      tb_error($sformatf(
               "chirp %0d at %.1f kHz rms, not below 100 kHz", c, cal_chirp_rms[first+c] / 1e3));
  end
  $display("HOLD %0d blocks after the third update checked against 100 kHz", checked);
  if (checked < 5) tb_error("fewer than 5 blocks after the third update");
  beat_enable = 1'b0;
endtask

// Lead-timeline chirp and cycle of the current output cycle
function automatic int cal_lead_chirp();
  return (cal_out_pos + LeadD >= cal_chirp_len) ? cal_out_chirp + 1 : cal_out_chirp;
endfunction

function automatic longint cal_lead_pos();
  return (cal_out_pos + LeadD >= cal_chirp_len) ? cal_out_pos + LeadD - cal_chirp_len :
      cal_out_pos + LeadD;
endfunction

// Count the entries of a list below a bound
function automatic int cal_count_below(int values[$], int bound);
  int n;
  n = 0;
  foreach (values[i]) if (values[i] < bound) n++;
  return n;
endfunction

// Bring-up: load both banks while disarmed, swaps apply at once
task automatic cal_test_bringup();
  logic [31:0] status;
  int values[PdEntries];
  cal_program(1'b0, 1, 0);
  for (int p = 0; p < NumProfiles; p++) cal_load_banks(p, 100 + p);
  for (int p = 0; p < NumProfiles; p += 3) begin
    cal_read_active(p, values);
    foreach (values[i])
    if (values[i] != 100 + p) begin
      tb_error($sformatf("profile %0d entry %0d reads %0d", p, i, values[i]));
      break;
    end
  end
  apb_read(RegPdStatus, status);
  if (status[15:8] != 0) tb_error("a swap is still pending after bring-up");
endtask

// Calibration control word with a profile
function automatic logic [31:0] cal_ctrl_profile(bit en, bit freeze, int unsigned p,
                                                 int unsigned chirps, int unsigned mu);
  return {8'd0, 8'(chirps), 4'd0, 4'(mu), 1'b0, 3'(p), 2'b00, freeze, en};
endfunction

// Read one bank of a profile
task automatic cal_read_bank(int unsigned p, int unsigned bank, output int table_out[PdEntries]);
  logic [31:0] value;
  for (int i = 0; i < PdEntries; i++) begin
    apb_read(cal_pd_addr(bank, p, i), value);
    table_out[i] = int'($signed(value[PdW-1:0]));
  end
endtask

// Count the entries in which two tables differ
function automatic int cal_table_diffs(int a[PdEntries], int b[PdEntries]);
  int n;
  n = 0;
  for (int i = 0; i < PdEntries; i++) if (a[i] != b[i]) n++;
  return n;
endfunction

// Wait until CAL_PASSES reaches a count, checked at each output chirp start
task automatic cal_wait_passes(int target, int max_chirps, output logic [31:0] status,
                               output int passes);
  logic [31:0] count;
  for (int c = 0; c < max_chirps; c++) begin
    apb_read(RegCalPasses, count);
    if (int'(count[15:0]) >= target) break;
    cal_wait_chirps(1, 40_000);
  end
  cal_status_report($sformatf("waited for pass %0d", target), status, passes);
  if (passes < target) tb_error($sformatf("only %0d of %0d passes ended", passes, target));
endtask

// Wait until the active bank of a profile differs from a given one
task automatic cal_wait_sel(int unsigned p, bit sel_before);
  logic [31:0] value;
  int polls;
  polls = 0;
  do begin
    apb_read(RegPdStatus, value);
    polls++;
  end while (value[p] == sel_before && polls < 2000);
  if (value[p] == sel_before) tb_error($sformatf("profile %0d did not swap", p));
endtask

// Wait for an output cycle of the current chirp, or of the next one if it has passed
task automatic cal_wait_out_pos(longint pos);
  int chirp;
  chirp = (cal_out_pos < pos) ? cal_out_chirp : cal_out_chirp + 1;
  while (!(cal_out_chirp == chirp && cal_out_pos >= pos)) @(negedge clk);
endtask

// Least-squares slope of the captured ramp error over the ADC window, in Hz per cycle
function automatic real cal_capture_slope(int first, int last);
  real sx;
  real sy;
  real sxx;
  real sxy;
  real n;
  sx  = 0.0;
  sy  = 0.0;
  sxx = 0.0;
  sxy = 0.0;
  n   = 0.0;
  for (int k = first; k < last; k++) begin
    if (!cal_capture.exists(k)) continue;
    sx += real'(k);
    sy += cal_capture[k];
    sxx += real'(k) * real'(k);
    sxy += real'(k) * cal_capture[k];
    n += 1.0;
  end
  if (n < 2.0) return 0.0;
  return (n * sxy - sx * sy) / (n * sxx - sx * sx);
endfunction

// A bus swap of the calibrated profile is refused, also during an update
task automatic cal_test_apb_swap_update();
  logic [31:0] status;
  logic [31:0] pd_status;
  logic [31:0] prev_pd;
  logic [31:0] count;
  logic [31:0] flags;
  bit err;
  int passes;
  int requests;
  int since_ramp_end;
  int engine_swaps;
  int covered;
  int applied;
  set_watchdog(64'd1_500_000);
  cal_program(1'b0, 14, 24);
  cal_load_banks(0, 0);
  clear_flags();
  cal_configure(u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), 2, 2);
  cal_start_frame();

  // Request swaps from each ramp end until the engine's own request shows
  requests = 0;
  since_ramp_end = 0;
  engine_swaps = 0;
  covered = 0;
  applied = 0;
  apb_read(RegPdStatus, prev_pd);
  while (cal_out_chirp < 24 && model.out_busy(
      current_cycle
  )) begin
    apb_read(RegPdStatus, pd_status);
    if (pd_status[8] && !prev_pd[8]) begin
      engine_swaps++;
      $display(
          "  engine swap request %0d at lead chirp %0d cycle %0d, %0d bus requests since the ramp end",
          engine_swaps, cal_lead_chirp(), cal_lead_pos(), since_ramp_end);
      if (since_ramp_end > 0) covered++;
    end
    if (pd_status[0] != prev_pd[0]) applied++;
    prev_pd = pd_status;
    if (cal_out_pos >= 200 && cal_out_pos < 712) since_ramp_end = 0;
    if ((cal_out_pos >= 712 || cal_out_pos < 200) && !pd_status[8]) begin
      apb_write_err(RegPdSwap, 32'h1, 4'hF, err);
      requests++;
      since_ramp_end++;
      if (!err) tb_error("bus swap of the calibrated profile accepted");
      apb_write_err(cal_pd_addr(!pd_status[0], 0, 17), 32'h123, 4'hF, err);
      if (!err) tb_error("bus write to the calibrated profile's shadow bank accepted");
    end
  end
  apb_read(RegCalPasses, count);
  $display("  %0d bus swap requests, %0d engine requests, %0d swaps applied, %0d passes", requests,
           engine_swaps, applied, count[15:0]);
  if (engine_swaps < 3) tb_error("fewer than 3 engine updates seen");
  if (covered != engine_swaps) tb_error("a pass had no bus request during its end-of-pass work");
  if (applied != engine_swaps) tb_error("swaps applied differ from the engine's requests");
  apb_read(RegFlags, flags);
  if (flags[FlagSwapColl]) tb_error("collision flag set by a refused swap");
  cal_status_report("end", status, passes);
  disarm();
  wait_frames_done(200_000);
  beat_enable = 1'b0;
endtask

// Wrong-sign scale drives divergence and the rollback
task automatic cal_test_diverge();
  logic [31:0] status;
  logic [31:0] flags;
  logic [31:0] pd_status;
  logic [31:0] prev_pd;
  int history[$][PdEntries];
  int values[PdEntries];
  int passes;
  int updates;
  bit stopped;
  bit rolled_back;
  set_watchdog(64'd2_000_000);
  cal_program(1'b0, 40, 24);
  cal_load_banks(0, 0);
  cal_read_active(0, values);
  history.push_back(values);
  cal_configure(-u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), 2, 2);
  cal_start_frame();

  // Keep the active table after each update, until the engine stops
  apb_read(RegPdStatus, prev_pd);
  stopped = 1'b0;
  rolled_back = 1'b0;
  updates = 0;
  while (!rolled_back && model.out_busy(
      current_cycle
  )) begin
    apb_read(RegPdStatus, pd_status);
    apb_read(RegCalStatus, status);
    if (status[2] && !stopped) begin
      stopped = 1'b1;
      cal_status_report("stopped", status, passes);
    end
    if (pd_status[0] != prev_pd[0]) begin
      if (stopped) begin
        rolled_back = 1'b1;
        $display("  rollback swap applied at lead chirp %0d", cal_lead_chirp());
      end else begin
        updates++;
        cal_read_bank(0, pd_status[0], values);
        history.push_back(values);
        cal_status_report($sformatf("update %0d active", updates), status, passes);
      end
    end
    prev_pd = pd_status;
  end
  if (!stopped) tb_error("engine did not stop after divergence");
  apb_read(RegFlags, flags);
  if (!flags[FlagCalDiv]) tb_error("diverged flag not set");
  if (status[5:4] != CalResDiverged) tb_error("last result is not diverged");
  disarm();
  wait_frames_done(400_000);

  // Check that the table active before the last update is active again
  cal_read_active(0, values);
  if (updates == 0) begin
    tb_error("no update before the divergence");
  end else begin
    int diffs;
    diffs = cal_table_diffs(values, history[updates-1]);
    $display(
        "  %0d updates before divergence, active table differs from the one before the last update in %0d entries",
        updates, diffs);
    if (diffs != 0) tb_error("rolled-back table is not the table active before the last update");
  end
  beat_enable = 1'b0;

  // Clear the diverged flag, which a stopped engine does not raise again
  clear_flags();
  apb_read(RegFlags, flags);
  if (flags[FlagCalDiv]) tb_error("diverged flag still set after the clear");
endtask

// Freeze measures and reports, writes nothing and clears previous-valid
task automatic cal_test_freeze();
  logic [31:0] status;
  logic [31:0] pd_before;
  logic [31:0] pd_after;
  int passes;
  int first_passes;
  int polls;
  set_watchdog(64'd1_500_000);
  cal_program(1'b0, 14, 24);
  cal_load_banks(0, 0);
  cal_configure(u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), 2, 4);
  cal_start_frame();

  // Wait for an updated pass
  passes = 0;
  for (int c = 0; c < 40 && passes < 2; c++) begin
    cal_wait_chirps(1, 4_000);
    cal_status_report("learning", status, passes);
  end
  if (!status[1]) tb_error("previous-valid not set after an update");

  // CAL_PASSES counts the pass when it ends, its update takes up to 900 clocks and the swap
  // waits for the next chirp start, so let that swap apply before taking the bank
  wait_clk(900);
  polls = 0;
  do begin
    apb_read(RegPdStatus, pd_before);
    polls++;
  end while (pd_before[8] && polls < 4000);
  if (pd_before[8]) tb_error("the update swap of the last learning pass did not apply");

  // Freeze and let two passes end
  apb_write(RegCalCtrl, cal_ctrl_word(1'b1, 1'b1, 2, 4));
  apb_read(RegPdStatus, pd_before);
  first_passes = passes;
  for (int c = 0; c < 40 && passes < first_passes + 2; c++) begin
    cal_wait_chirps(1, 4_000);
    cal_status_report("frozen", status, passes);
  end
  apb_read(RegPdStatus, pd_after);
  if (passes < first_passes + 2) tb_error("frozen engine stopped reporting passes");
  if (pd_after[0] != pd_before[0] || pd_after[8]) tb_error("frozen engine swapped the table");
  if (status[1]) tb_error("previous-valid still set after a frozen pass");
  disarm();
  wait_frames_done(400_000);
  beat_enable = 1'b0;
endtask

// Loss of signal for a whole pass discards it
task automatic cal_test_los();
  logic [31:0] status;
  logic [31:0] rms_before;
  logic [31:0] rms_after;
  logic [31:0] mean_before;
  logic [31:0] mean_after;
  logic [31:0] pd_before;
  logic [31:0] pd_after;
  int table_before[PdEntries];
  int table_after[PdEntries];
  int passes;
  int before_passes;
  set_watchdog(64'd2_000_000);
  cal_program(1'b0, 30, 24);
  cal_load_banks(0, 0);
  cal_configure(u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), 2, 4);
  cal_start_frame();
  cal_wait_passes(2, 12, status, passes);

  // Raise min_mag above every vector, then let the partly silent pass settle
  cal_wait_chirps(1, 4_000);
  apb_write(RegMonCfg, {8'd0, 8'd255, 16'hFFFF});
  cal_wait_chirps(4, 8_000);
  cal_status_report("silenced", status, before_passes);
  apb_read(RegCalRms, rms_before);
  apb_read(RegCalMean, mean_before);
  apb_read(RegPdStatus, pd_before);
  cal_read_active(0, table_before);
  if (!status[1]) tb_error("previous-valid clear before the silent passes");

  // Watch at least two whole silent passes
  cal_wait_chirps(6, 10_000);
  cal_status_report("after silence", status, passes);
  apb_read(RegCalRms, rms_after);
  apb_read(RegCalMean, mean_after);
  apb_read(RegPdStatus, pd_after);
  cal_read_active(0, table_after);
  if (passes < before_passes + 2)
    tb_error($sformatf("%0d passes ended while silenced", passes - before_passes));
  if (status[5:4] != CalResDiscarded) tb_error("silenced pass not discarded");
  if (rms_after != rms_before || mean_after != mean_before)
    tb_error("CAL_RMS or CAL_MEAN changed by a discarded pass");
  if (!status[1]) tb_error("previous-valid changed by a discarded pass");
  if (pd_after[0] != pd_before[0] || pd_after[8]) tb_error("a discarded pass swapped the table");
  if (cal_table_diffs(table_before, table_after) != 0)
    tb_error("a discarded pass changed the active table");
  disarm();
  wait_frames_done(400_000);
  beat_enable = 1'b0;
endtask

// Disable or commit in mid-pass ends it without a result or swap
task automatic cal_test_abort(bit use_commit);
  logic [31:0] status;
  logic [31:0] pd_before;
  logic [31:0] pd_after;
  int passes;
  int before_passes;
  set_watchdog(64'd1_500_000);
  cal_program(1'b0, use_commit ? 6 : 14, 24);
  cal_load_banks(0, 0);
  cal_configure(u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), 8, 4);
  cal_start_frame();
  cal_wait_chirps(4, 20_000);
  cal_status_report("mid-pass", status, before_passes);
  apb_read(RegPdStatus, pd_before);
  if (use_commit) begin
    write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
    write_pcode(0, '0);
    apb_write(RegCalAdvance, 32'd24);
    apb_write(RegCtrl, {29'd0, 1'b1, 1'b0, 1'b0});
    wait_frames_done(400_000);

    // Run a second frame, too short to finish a pass begun before the commit
    write_frame(0, 0, 4, 1);
    commit();
    arm(1'b0);
    sync_edge(0);
    cal_wait_chirps(4, 20_000);
    wait_frames_done(400_000);
  end else begin
    apb_write(RegCalCtrl, cal_ctrl_word(1'b0, 1'b0, 8, 4));
    cal_passes_to_model();
    cal_wait_chirps(8, 20_000);
  end
  cal_status_report("after abort", status, passes);
  apb_read(RegPdStatus, pd_after);
  if (passes != before_passes) tb_error("a pass ended after the abort");
  if (pd_after[0] != pd_before[0] || pd_after[8]) tb_error("the aborted pass swapped the table");
  if (status[1]) tb_error("previous-valid set after the abort");
  disarm();
  wait_frames_done(400_000);
  beat_enable = 1'b0;
endtask

// Reset during an update leaves the block in its reset state
task automatic cal_test_reset_mid();
  logic [31:0] status;
  logic [31:0] value;
  int passes;
  int target;
  set_watchdog(64'd1_500_000);
  cal_program(1'b0, 14, 24);
  cal_load_banks(0, 0);
  cal_configure(u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), 1, 1);
  cal_start_frame();
  cal_wait_passes(2, 8, status, passes);

  // Find the next pass's chirp from the engine's last swap request
  apb_read(RegPdStatus, value);
  while (!value[8]) apb_read(RegPdStatus, value);
  target = cal_lead_chirp() + 1;
  while (!(cal_out_chirp == target && cal_out_pos >= 712)) @(negedge clk);

  // Assert the reset between clock edges, 40 PFD cycles after that ramp's end, inside the end-of-pass work
  wait_pfd(40);
  apb_read(RegPdStatus, value);
  $display("  reset at output chirp %0d cycle %0d, PD_STATUS 0x%0h", cal_out_chirp, cal_out_pos,
           value[15:0]);
  beat_enable = 1'b0;
  cal_measure_on = 1'b0;
  @(posedge clk);
  #1;
  reset_assert();
  psel = 1'b0;
  penable = 1'b0;
  repeat (4) @(negedge clk);
  reset_release();
  check_mod_en = 1'b1;

  // Check every calibration register against its reset value
  apb_read(RegCalStatus, value);
  if (value != 0) tb_error($sformatf("CAL_STATUS 0x%0h after reset", value));
  apb_read(RegCalPasses, value);
  if (value != 0) tb_error("CAL_PASSES not zero after reset");
  apb_read(RegCalRms, value);
  if (value != 0) tb_error("CAL_RMS not zero after reset");
  apb_read(RegCalMean, value);
  if (value != 0) tb_error("CAL_MEAN not zero after reset");
  apb_read(RegCalCtrl, value);
  if (value != cal_ctrl_word(1'b0, 1'b0, 8, 4))
    tb_error($sformatf("CAL_CTRL 0x%0h after reset", value));
  apb_read(RegPdStatus, value);
  if (value != 0) tb_error("PD_STATUS not zero after reset");
  apb_read(RegFlags, value);
  if (value != 0) tb_error($sformatf("FLAGS 0x%0h after reset", value));

  // Calibrate again from the reset state
  cal_program(1'b0, 6, 24);
  cal_load_banks(0, 0);
  cal_configure(u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), 1, 1);
  cal_start_frame();
  cal_wait_passes(1, 6, status, passes);
  if (status[5:4] != CalResUpdated) tb_error("first pass after the reset did not update");
  disarm();
  wait_frames_done(400_000);
  beat_enable = 1'b0;
endtask

// Retarget after convergence: the new profile's first pass must not diverge
task automatic cal_test_retarget();
  logic [31:0] status;
  logic [31:0] flags;
  logic [31:0] rms0;
  logic [31:0] rms1;
  logic [31:0] pd_before;
  logic [31:0] pd_after;
  bit err;
  int passes;
  tb_profile_t prof;
  set_watchdog(64'd3_000_000);
  cal_start_tracking();

  // Profile 0 on the short ramp, profile 1 the same ramp higher in the band
  prof = recipe_profile();
  prof.idle = 16'd800;
  prof.ramp = 16'd512;
  prof.ret = 16'd32;
  prof.adc_start = 16'd64;
  prof.adc_len = 16'd416;
  prof.pd_step = pd_step_for(prof.ramp);
  prof.pd_en = 1'b1;
  prof.ret_step = 32'hFFFF_FFFF;
  cal_ramp_len = prof.ramp;
  cal_chirp_len = 1344;
  cal_start_word = longint'(prof.start) <<< 8;
  cal_slope_word = longint'($signed(prof.slope));
  write_profile(0, prof);
  prof.start = {7'd122, 24'h000000};
  write_profile(1, prof);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_chirp(1, 16'd0, 8'd0, 8'd0, 3'd1);
  write_pcode(0, '0);
  write_frame(0, 1, 40, 1);
  apb_write(RegCalAdvance, 32'd24);
  commit();
  cal_load_banks(0, 0);
  cal_load_banks(1, 0);
  clear_flags();
  cal_configure(u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), 2, 2);
  cal_start_frame();

  // Converge on profile 0
  cal_wait_passes(5, 60, status, passes);
  apb_read(RegCalRms, rms0);
  if (!status[1]) tb_error("previous-valid not set on profile 0");

  // Move the engine to profile 1
  apb_write(RegCalCtrl, cal_ctrl_profile(1'b1, 1'b0, 1, 2, 2));
  apb_read(RegCalStatus, status);
  if (status[1]) tb_error("previous-valid still set after the profile changed");
  apb_read(RegPdStatus, pd_before);
  cal_wait_passes(passes + 1, 20, status, passes);
  apb_read(RegCalRms, rms1);
  apb_read(RegFlags, flags);
  $display("  profile 0 CAL_RMS %0d LSB, first profile 1 pass CAL_RMS %0d LSB, result %0d",
           rms0[17:0], rms1[17:0], status[5:4]);
  if (rms1[17:0] <= 2 * rms0[17:0])
    tb_error("profile 1 pass not above twice profile 0's rms, the case is not exercised");
  if (flags[FlagCalDiv] || status[2]) tb_error("divergence flagged on the new profile");
  if (status[5:4] != CalResUpdated) tb_error("first pass of the new profile did not update");

  // Release of profile 0 and a second update of profile 1
  apb_read(RegPdStatus, pd_before);
  cal_sync_model(pd_before);
  apb_write_err(cal_pd_addr(!pd_before[0], 0, 3), 32'd5, 4'hF, err);
  if (err) tb_error("bus write to profile 0's shadow bank refused after the retarget");
  cal_wait_passes(passes + 1, 20, status, passes);
  apb_read(RegPdStatus, pd_after);
  if (pd_after[0] != pd_before[0]) tb_error("profile 0 swapped after the retarget");
  apb_read(RegFlags, flags);
  if (flags[FlagCalDiv]) tb_error("divergence flagged on the second pass of the new profile");
  disarm();
  wait_frames_done(400_000);
  beat_enable = 1'b0;
endtask

// Floor of a quotient
function automatic longint cal_floor_div(longint num, longint den);
  longint q;
  q = num / den;
  if (num % den != 0 && ((num < 0) != (den < 0))) q--;
  return q;
endfunction

// Table after one pass of K 1 on a zero table, from the captured error of the plant and the
// rules of interface.rst. The samples measure every fourth cycle, at k_m = phase mod 4. With
// wrap set the samples are binned by the advanced position with an 8-bit index instead, the
// rule that the design review rejected, which carries the ramp's end into node 0.
function automatic void cal_predict_table(int phase, int unsigned mu, bit wrap,
                                          output int table_out[PdEntries], output real ref_hz);
  longint step;
  longint g[PdEntries];
  longint u[PdEntries+4];
  int first;
  int pre;
  int blocks;
  int lat;
  real ref_sum;
  step = longint'(pd_step_for(16'(cal_ramp_len)));
  lat  = int'(u_beat.mon_latency_at(cal_beat_phase) & 8'hFF);
  foreach (g[i]) g[i] = 0;

  // Reference, the mean over the last complete block of 32 samples before the window
  first = -int'(cal_idle_len) - lat;
  while (((first % 4) + 4) % 4 != phase) first++;
  pre = 0;
  while (first + 4 * pre < -int'(cal_advance_len)) pre++;
  blocks = pre / 32;
  ref_hz = 0.0;
  if (blocks > 0) begin
    ref_sum = 0.0;
    for (int n = 32 * (blocks - 1); n < 32 * blocks; n++) begin
      int km;
      km = first + 4 * n;
      if (km < -int'(cal_idle_len)) km = -int'(cal_idle_len);
      if (cal_capture.exists(km)) ref_sum += cal_capture[km];
    end
    ref_hz = ref_sum / 32.0;
  end else if (pre > 0) begin
    int km;
    km = first + 4 * (pre - 1);
    if (cal_capture.exists(km)) ref_hz = cal_capture[km];
  end

  // Binning with the interpolation weights
  for (int km = phase; km < int'(cal_ramp_len) - lat; km += 4) begin
    longint x;
    longint e;
    longint w;
    int i;
    int f;
    if (!cal_capture.exists(km)) continue;
    x = longint'(wrap ? km + int'(cal_advance_len) : km) * step;
    if (!wrap && x >= (longint'(255) << 24)) continue;
    i = int'((x >>> 24) & 255);
    f = int'((x >>> 14) & 1023);
    e = longint'($floor((cal_capture[km] - ref_hz) / CalTableLsbRfHz));
    w = cal_floor_div(e * step, longint'(1) << 21);
    g[i] += cal_floor_div(w * (1024 - f), 1024);
    g[(i+1)%PdEntries] += cal_floor_div(w * f, 1024);
  end

  // Update and smoothing, U mirrored about the end nodes
  for (int i = 0; i < PdEntries; i++) begin
    longint v;
    v = (mu > 0) ? -cal_floor_div(g[i] + (longint'(1) << (mu - 1)), longint'(1) << mu) : -g[i];
    if (v > 131071) v = 131071;
    if (v < -131072) v = -131072;
    u[i+2] = v;
  end
  u[0] = u[4];
  u[1] = u[3];
  u[PdEntries+2] = u[PdEntries];
  u[PdEntries+3] = u[PdEntries-1];
  for (int i = 0; i < PdEntries; i++)
  table_out[i] = int'(cal_floor_div(u[i] + 2 * u[i+1] + 2 * u[i+2] + 2 * u[i+3] + u[i+4] + 4, 8));
endfunction

// Rms of the captured error over ramp cycles first to last - 1
function automatic real cal_capture_rms(int first, int last);
  real sum_sq;
  int  n;
  sum_sq = 0.0;
  n = 0;
  for (int k = first; k < last; k++) begin
    if (!cal_capture.exists(k)) continue;
    sum_sq += cal_capture[k] * cal_capture[k];
    n++;
  end
  return (n > 0) ? $sqrt(sum_sq / n) : 0.0;
endfunction

// One calibration run on the recipe with K 1 and mu 1, returning the figures of its last chirp.
// The chirp after the first update is captured.
task automatic cal_run_recipe(int unsigned advance, int fill, longint beat_nom, int unsigned chirps,
                              output real rms_end, output real mean_end);
  logic [31:0] status;
  int first;
  int passes;
  cal_program(1'b1, chirps, advance);
  cal_load_banks(0, fill);
  clear_flags();
  first = cal_chirp_rms.size();
  cal_capture.delete();
  cal_capture_chirp = first + 1;
  cal_configure(u_beat.cal_scale(), beat_nom, 1, 1);
  cal_start_frame();
  for (int c = 0; c < int'(chirps); c++) begin
    cal_wait_chirps(1, 40_000);
    if (c > 0) begin
      cal_status_report($sformatf("chirp %0d", c), status, passes);
      $display("  chirp %0d: rms %.1f kHz, mean %.1f kHz", c - 1, cal_chirp_rms[$] / 1e3,
               cal_chirp_mean[$] / 1e3);
    end
  end
  wait_frames_done(40_000);
  $display("  chirp %0d: rms %.1f kHz, mean %.1f kHz", chirps - 1, cal_chirp_rms[$] / 1e3,
           cal_chirp_mean[$] / 1e3);
  rms_end  = cal_chirp_rms[$];
  mean_end = cal_chirp_mean[$];
endtask

// Ramp cycles before the recipe's ADC window
localparam int CalRampStart = 320;

// Node tolerance of cal_advance. The capture takes the RF once per PFD cycle, while a sample
// sees it through the delay line and the monitor's latency, which counts where the error
// changes fast (relative part). The I/Q noise, 7.6 phase LSB per sample, leaves about
// 25 table LSB on a node, and the floors of e_s add up to 31 LSB by the ramp's end (absolute).
localparam real CalNodeRel = 0.02;
localparam real CalNodeAbs = 150.0;

// Advance 24 against advance 0, and the nodes learned at the ramp's ends
task automatic cal_test_advance();
  logic [31:0] status;
  logic [31:0] value;
  int values[PdEntries];
  int predicted[PdEntries];
  int wrapped[PdEntries];
  int nodes[7] = '{0, 1, 2, 128, 253, 254, 255};
  real ref_hz;
  real best_cost;
  int best_phase;
  int worst;
  int worst_node;
  int distinct;
  real rms_24;
  real rms_0;
  real start_24;
  real start_0;
  real mean_end;
  int passes;
  set_watchdog(64'd3_000_000);

  // Advance 24, then read the table of the first update
  cal_program(1'b1, 1, 24);
  cal_load_banks(0, 0);
  cal_capture.delete();
  cal_capture_chirp = cal_chirp_rms.size();
  cal_configure(u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), 1, 1);
  apb_read(RegPdStatus, value);
  cal_start_frame();
  wait_frames_done(40_000);
  cal_wait_sel(0, value[0]);
  cal_status_report("one chirp", status, passes);
  apb_write(RegCalCtrl, cal_ctrl_word(1'b0, 1'b0, 1, 1));
  cal_passes_to_model();
  cal_read_active(0, values);

  // Sample phase that fits the table best
  best_cost  = 1.0e30;
  best_phase = 0;
  for (int phase = 0; phase < 4; phase++) begin
    real cost;
    cal_predict_table(phase, 1, 1'b0, predicted, ref_hz);
    cost = 0.0;
    foreach (values[i]) cost += (real'(values[i]) - predicted[i]) ** 2;
    if (cost < best_cost) begin
      best_cost  = cost;
      best_phase = phase;
    end
  end
  cal_predict_table(best_phase, 1, 1'b0, predicted, ref_hz);
  cal_predict_table(best_phase, 1, 1'b1, wrapped, ref_hz);
  $display("  sample phase %0d, reference %.1f kHz", best_phase, ref_hz / 1e3);

  // Every node against the prediction, the ends also against the rejected rule
  worst = 0;
  worst_node = 0;
  foreach (values[i]) begin
    int diff;
    diff = values[i] - predicted[i];
    if (diff < 0) diff = -diff;
    if (diff > worst) begin
      worst = diff;
      worst_node = i;
    end
    if (real'(diff) > CalNodeRel * abs_real(real'(predicted[i])) + CalNodeAbs)
      tb_error($sformatf("node %0d is %0d, predicted %0d", i, values[i], predicted[i]));
  end
  foreach (nodes[n])
    $display(
        "  node %0d: table %0d, predicted %0d, binned by the advanced position %0d",
        nodes[n],
        values[nodes[n]],
        predicted[nodes[n]],
        wrapped[nodes[n]]
    );
  $display("ADVANCE_NODES worst difference %0d LSB at node %0d", worst, worst_node);
  distinct = 0;
  foreach (nodes[n])
    if (abs_real(
            real'(wrapped[nodes[n]] - predicted[nodes[n]])
        ) > 2.0 * (CalNodeRel * abs_real(
            real'(predicted[nodes[n]])
        ) + CalNodeAbs))
      distinct++;
  if (distinct == 0) tb_error("the two binning rules agree at the ends, the case is not exercised");

  // Seven updates at each advance. The ramp start, where the lag builds up within about 1 us,
  // shows the advance after the first update. Binning by the advanced position would cancel
  // the advance and give both runs the same figure within the noise.
  cal_run_recipe(24, 0, u_beat.beat_nom(RecipeSlope), 8, rms_24, mean_end);
  start_24 = cal_capture_rms(0, CalRampStart);
  apb_write(RegCalCtrl, cal_ctrl_word(1'b0, 1'b0, 1, 1));
  cal_passes_to_model();
  cal_run_recipe(0, 0, u_beat.beat_nom(RecipeSlope), 8, rms_0, mean_end);
  start_0 = cal_capture_rms(0, CalRampStart);
  apb_write(RegCalCtrl, cal_ctrl_word(1'b0, 1'b0, 1, 1));
  cal_passes_to_model();
  $display(
      "ADVANCE ramp cycles 0 to %0d after one update: advance 24 %.1f kHz, advance 0 %.1f kHz rms",
      CalRampStart - 1, start_24 / 1e3, start_0 / 1e3);
  $display("ADVANCE ADC window of the last chirp: advance 24 %.1f kHz, advance 0 %.1f kHz rms",
           rms_24 / 1e3, rms_0 / 1e3);
  if (!(start_24 < 0.5 * start_0))
    tb_error("ramp start after one update with advance 24 not below half of advance 0");
  beat_enable = 1'b0;
endtask

// The zero reference comes from idle samples before the predistortion window, so a constant
// table offset of +305 kHz must be learned away. A reference inside the window would see the
// offset already applied and keep it. With K 4 and mu 3 the pass gain 2 x K / 2^mu is 1, so a
// block of K chirps after an update carries the reference error of the pass that taught it.
// That error is the plant's idle error over a 32-sample block: its mean over the run, plus 4
// standard deviations of its K-chirp average, plus 4 x 2.06 kHz / sqrt(K) for the I/Q noise
// (7.6 phase LSB, 11.6 kHz per sample, over 32 samples). The floor of each e_s lowers P by
// up to 2^-9 phase LSB per sample, which the loop turns into at most 2.5 kHz over the ADC
// window. The ramp's own noise floor, about 53 kHz rms, is correlated over about one loop
// time constant (25.6 PFD cycles), so its mean over the 5760-cycle window has a standard
// deviation of floor x sqrt(25.6 / 5760), and a block carries the new table's realization
// less the one learned from the last, sqrt(2) times that. Each block after the third update
// must stay within 4 standard deviations of these, and the limit below half the offset.
task automatic cal_test_zero_ref();
  int swap_chirps[$];
  int bounds[$];
  int first;
  int checked;
  real rms;
  real mean;
  real idle;
  real idle_sd;
  real limit;
  real offset_hz;
  set_watchdog(64'd3_000_000);
  first = cal_chirp_rms.size();
  offset_hz = real'(CalZeroFill) * CalTableLsbRfHz;
  cal_run_logged(CalZeroFill, CalZeroChirps, CalZeroK, 3, swap_chirps);
  cal_report_blocks("ZERO_REF", first, CalZeroChirps, swap_chirps);

  // Limit from the idle error of the whole run
  cal_block_figures(first, first + CalZeroChirps, rms, mean, idle, idle_sd);
  begin
    real floor_rms;
    real floor_mean;
    real floor_idle;
    real floor_sd;
    real ref_sd;
    cal_block_figures(first + CalZeroK, first + CalZeroChirps, floor_rms, floor_mean, floor_idle,
                      floor_sd);
    ref_sd = (idle_sd + 2.06e3) / $sqrt(real'(CalZeroK));
    floor_sd = floor_rms * $sqrt(2.0 * 25.6 / 5760.0);
    limit = abs_real(idle) + 2.5e3 + 4.0 * $sqrt(ref_sd * ref_sd + floor_sd * floor_sd);
    $display("ZERO_REF ramp floor %.1f kHz rms, its window mean %.1f kHz sd", floor_rms / 1e3,
             floor_sd / 1e3);
  end
  $display(
      "ZERO_REF table offset %.1f kHz, first chirp mean %.1f kHz, idle error %.1f kHz mean, %.1f kHz sd, limit %.1f kHz",
      offset_hz / 1e3, cal_chirp_mean[first] / 1e3, idle / 1e3, idle_sd / 1e3, limit / 1e3);
  if (limit >= 0.5 * offset_hz)
    tb_error("limit not below half the offset, the case is not exercised");

  // Every complete block after the third update
  foreach (swap_chirps[i]) if (swap_chirps[i] < CalZeroChirps) bounds.push_back(swap_chirps[i]);
  if (bounds.size() < 4) tb_error($sformatf("only %0d updates applied", bounds.size()));
  checked = 0;
  for (int b = 2; b + 1 < bounds.size(); b++) begin
    cal_block_figures(first + bounds[b], first + bounds[b+1], rms, mean, idle, idle_sd);
    checked++;
    if (abs_real(mean) > limit)
      tb_error($sformatf(
               "block of chirps %0d to %0d keeps a mean of %.1f kHz, limit %.1f kHz",
               bounds[b],
               bounds[b+1] - 1,
               mean / 1e3,
               limit / 1e3
               ));
  end
  if (checked < 2) tb_error("fewer than 2 blocks after the third update");
  beat_enable = 1'b0;
endtask

// A known CAL_BEAT_NOM error is learned as a slope, and CAL_MEAN reports it
task automatic cal_test_beat_nom_mismatch();
  logic [31:0] status;
  logic [31:0] mean_nom;
  logic [31:0] mean_off;
  longint nominal;
  longint offset;
  real predicted_mean;
  real seen_mean;
  real exact_nom;
  real predicted_slope;
  real slope;
  real rms_end;
  real mean_end;
  int passes;
  set_watchdog(64'd3_000_000);
  nominal = u_beat.beat_nom(RecipeSlope);
  offset = nominal / 512;
  exact_nom = 4.0 * CalRefHz * real'(RecipeSlope) / 4294967296.0 * 2.5e-9 * 262144.0 * 65536.0;

  // First pass with the nominal value
  cal_program(1'b1, 1, 24);
  cal_load_banks(0, 0);
  cal_configure(u_beat.cal_scale(), nominal, 1, 1);
  cal_start_frame();
  wait_frames_done(40_000);
  cal_status_report("nominal pass", status, passes);
  apb_read(RegCalMean, mean_nom);
  apb_write(RegCalCtrl, cal_ctrl_word(1'b0, 1'b0, 1, 1));

  // Same first pass with the offset value, then three more updates
  cal_program(1'b1, 2, 24);
  cal_load_banks(0, 0);
  cal_configure(u_beat.cal_scale(), nominal + offset, 1, 1);
  cal_start_frame();
  cal_wait_passes(1, 4, status, passes);
  apb_read(RegCalMean, mean_off);
  wait_frames_done(40_000);
  apb_write(RegCalCtrl, cal_ctrl_word(1'b0, 1'b0, 1, 1));
  cal_passes_to_model();
  predicted_mean = -4.0 * real'(offset) / 65536.0;
  seen_mean = real'($signed(mean_off) - $signed(mean_nom)) / 256.0;
  $display("  CAL_MEAN nominal %.3f, offset %.3f LSB: change %.3f LSB, predicted %.3f LSB",
           real'($signed(mean_nom)) / 256.0, real'($signed(mean_off)) / 256.0, seen_mean,
           predicted_mean);
  if (abs_real(seen_mean - predicted_mean) > 0.01 * abs_real(predicted_mean) + 0.02)
    tb_error("CAL_MEAN change differs from the predicted residual");

  cal_run_recipe(24, 0, nominal + offset, 8, rms_end, mean_end);
  cal_capture.delete();
  cal_capture_chirp = cal_chirp_rms.size();
  cal_program(1'b1, 1, 24);
  cal_start_frame();
  wait_frames_done(40_000);
  slope = cal_capture_slope(320, 6080);
  predicted_slope = real'(offset) / exact_nom * 4.0 * CalRefHz * real'(RecipeSlope) / 4294967296.0;
  $display("BEAT_NOM offset %0d (1/512): learned RF slope error %.1f Hz per cycle, predicted %.1f",
           offset, slope, predicted_slope);
  if (abs_real(slope - predicted_slope) > 0.2 * abs_real(predicted_slope))
    tb_error("learned slope error differs from the prediction by more than 20 percent");
  apb_write(RegCalCtrl, cal_ctrl_word(1'b0, 1'b0, 1, 1));
  cal_passes_to_model();
  beat_enable = 1'b0;
endtask

// A frozen pass clears previous-valid, so a worse pass after it updates without rollback
task automatic cal_test_freeze_worse();
  logic [31:0] status;
  logic [31:0] count;
  logic [31:0] rms_frozen;
  logic [31:0] rms_worse;
  logic [31:0] flags;
  logic [31:0] pd_before;
  logic [31:0] pd_after;
  int passes;
  int frozen_at;
  set_watchdog(64'd2_000_000);
  cal_program(1'b0, 40, 24);
  cal_load_banks(0, 0);
  clear_flags();
  cal_configure(u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), 2, 2);
  cal_start_frame();
  cal_wait_passes(3, 20, status, passes);
  if (!status[1]) tb_error("previous-valid not set after updates");

  // Freeze one pass, then worsen the next at once
  apb_write(RegCalCtrl, cal_ctrl_word(1'b1, 1'b1, 2, 2));
  apb_read(RegCalPasses, count);
  frozen_at = int'(count[15:0]) + 1;
  do
    apb_read(RegCalPasses, count);
  while (int'(count[15:0]) < frozen_at && model.out_busy(
      current_cycle
  ));

  // Write the new beat in the idle of the next chirp, whose samples do not use it, so that no
  // sample in flight meets the write
  apb_write(RegCalBeatNom, 32'(u_beat.beat_nom(RecipeSlope) * 103 / 100));
  apb_write(RegCalCtrl, cal_ctrl_word(1'b1, 1'b0, 2, 2));
  apb_read(RegCalRms, rms_frozen);
  apb_read(RegCalStatus, status);
  apb_read(RegPdStatus, pd_before);
  if (status[1]) tb_error("previous-valid set after a frozen pass");
  cal_wait_passes(frozen_at + 1, 20, status, passes);
  apb_read(RegCalRms, rms_worse);
  apb_read(RegFlags, flags);
  cal_wait_chirps(2, 4_000);
  apb_read(RegPdStatus, pd_after);
  $display("  frozen pass CAL_RMS %0d LSB, worse pass CAL_RMS %0d LSB, result %0d",
           rms_frozen[17:0], rms_worse[17:0], status[5:4]);
  if (rms_worse[17:0] <= 2 * rms_frozen[17:0])
    tb_error("worse pass not above twice the frozen rms, the case is not exercised");
  if (flags[FlagCalDiv] || status[2]) tb_error("divergence flagged after a frozen pass");
  if (status[5:4] != CalResUpdated) tb_error("worse pass did not update");
  if (pd_after[0] == pd_before[0]) tb_error("worse pass did not swap");
  disarm();
  wait_frames_done(400_000);
  beat_enable = 1'b0;
endtask

// Runs of the linearity setup per sampling phase
localparam int CalPhaseChirps = 32;

// One linearity run from a zero table at a sampling phase, with the beat model's MON_LATENCY
// or a forced one. Returns the mean RF error of the block after the third update, the
// statistical limit on it and the mean that the setting predicts: the plant's delay less the
// programmed one, times the slope.
task automatic cal_phase_run(int unsigned phase, int force_setting, output real mean,
                             output real limit, output real predicted);
  int swap_chirps[$];
  int bounds[$];
  int first;
  int setting;
  int last;
  real rms;
  real idle;
  real idle_sd;
  real run_rms;
  real run_mean;
  real ref_sd;
  real floor_hz;
  real floor_sd;
  real sum_sq;
  string tag;
  cal_set_beat_phase(phase);
  cal_latency_force = force_setting;
  setting = (force_setting >= 0) ? force_setting : int'(u_beat.mon_latency_at(phase));
  predicted = (u_beat.delay_cycles(phase) - u_beat.setting_cycles(setting)) * CalSlopeHz;
  tag = $sformatf("PHASE %0d MON_LATENCY %0d + %0d/16", phase, setting & 8'hFF,
                  (setting >> 8) & 4'hF);
  $display("%s: plant delay %.4f cycles, programmed %.4f, predicted mean %.1f kHz", tag,
           u_beat.delay_cycles(phase), u_beat.setting_cycles(setting), predicted / 1e3);
  first = cal_chirp_rms.size();
  cal_run_logged(0, CalPhaseChirps, 8, 4, swap_chirps);
  apb_write(RegCalCtrl, cal_ctrl_word(1'b0, 1'b0, 8, 4));
  cal_passes_to_model();
  beat_enable = 1'b0;
  cal_report_blocks(tag, first, CalPhaseChirps, swap_chirps);

  // Noise terms from the whole run and from the chirps after the first update
  cal_block_figures(first, first + CalPhaseChirps, run_rms, run_mean, idle, idle_sd);
  sum_sq = 0.0;
  for (int c = first + 8; c < first + CalPhaseChirps; c++)
    sum_sq += cal_chirp_rms[c] * cal_chirp_rms[c] - cal_chirp_mean[c] * cal_chirp_mean[c];
  floor_hz = $sqrt(sum_sq / real'(CalPhaseChirps - 8));
  ref_sd = (idle_sd + 2.06e3) / $sqrt(8.0);
  floor_sd = floor_hz * $sqrt(2.0 * 25.6 / 5760.0);
  limit = abs_real(idle) + 2.5e3 + 4.0 * $sqrt(ref_sd * ref_sd + floor_sd * floor_sd);

  // Block after the third update
  mean = 0.0;
  foreach (swap_chirps[i]) if (swap_chirps[i] < CalPhaseChirps) bounds.push_back(swap_chirps[i]);
  if (bounds.size() < 3) begin
    tb_error($sformatf("%s: only %0d updates applied", tag, bounds.size()));
    return;
  end
  last = (bounds.size() > 3) ? bounds[3] : CalPhaseChirps;
  if (last - bounds[2] < 4)
    tb_error($sformatf("%s: block after the third update has %0d chirps", tag, last - bounds[2]));
  cal_block_figures(first + bounds[2], first + last, rms, mean, idle, idle_sd);
  $display(
      "%s: chirps %0d to %0d after the third update, rms %.1f kHz, mean %.1f kHz; floor %.1f kHz rms about the mean, statistical limit %.1f kHz",
      tag, bounds[2], last - 1, rms / 1e3, mean / 1e3, floor_hz / 1e3, limit / 1e3);
endtask

// Sampling phase against MON_LATENCY. The linearity setup runs at each sampling phase with the
// beat model's setting for it. With K 8 and mu 4 the pass gain 2 x K / 2^mu is 1, so the block
// after the third update carries the error of the pass that taught it, as in cal_zero_ref: the
// mean of the idle reference, the K-chirp noise of the reference (idle sd and 2.06 kHz of I/Q
// noise over 32 samples, divided by sqrt(K)), up to 2.5 kHz from the floors of e_s, and the
// window mean of the ramp floor, floor x sqrt(2 x 25.6 / 5760) with the floor taken about each
// chirp's mean, the noise at 4 standard deviations. A setting that misses the plant's delay by
// x PFD cycles leaves a mean of x times the slope, 375 kHz per cycle. The fraction's
// sixteenths leave up to 1/32 cycle, 11.7 kHz, which the limit around zero adds. Then phase 1
// runs with the fraction forced to zero and the nearest whole cycles. Its mean must match the
// predicted 62.5 kHz within the statistical limit and lie outside the limit around zero.
task automatic cal_test_latency_phase();
  real mean[3];
  real limit[3];
  real predicted[3];
  real zero_limit[3];
  real forced_mean;
  real forced_limit;
  real forced_predicted;
  int forced;
  set_watchdog(64'd12_000_000);
  for (int p = 0; p < 3; p++) begin
    cal_phase_run(p, -1, mean[p], limit[p], predicted[p]);
    zero_limit[p] = limit[p] + abs_real(predicted[p]);
    if (abs_real(predicted[p]) > CalSlopeHz / 32.0 + 1.0)
      tb_error($sformatf("phase %0d: setting misses the plant by more than 1/32 cycle", p));
    if (abs_real(mean[p]) > zero_limit[p])
      tb_error($sformatf(
               "phase %0d: mean %.1f kHz after the third update, limit %.1f kHz",
               p,
               mean[p] / 1e3,
               zero_limit[p] / 1e3
               ));
  end

  // The offset phase with a whole-cycle setting
  forced = int'($floor(u_beat.delay_cycles(1) + 0.5));
  cal_phase_run(1, forced, forced_mean, forced_limit, forced_predicted);
  $display(
      "LATENCY_PHASE phase 1 with fraction 0: mean %.1f kHz, predicted %.1f kHz, limit %.1f kHz",
      forced_mean / 1e3, forced_predicted / 1e3, forced_limit / 1e3);
  if (abs_real(forced_mean - forced_predicted) > forced_limit)
    tb_error($sformatf(
             "phase 1 with fraction 0: mean %.1f kHz, predicted %.1f kHz, limit %.1f kHz",
             forced_mean / 1e3,
             forced_predicted / 1e3,
             forced_limit / 1e3
             ));
  if (abs_real(forced_mean) <= zero_limit[1])
    tb_error("phase 1 with fraction 0 is within the limit around zero, the case is not exercised");
  for (int p = 0; p < 3; p++)
    $display(
        "LATENCY_PHASE phase %0d: mean %.1f kHz, predicted %.1f kHz, limit %.1f kHz",
        p,
        mean[p] / 1e3,
        predicted[p] / 1e3,
        zero_limit[p] / 1e3
    );
  cal_set_beat_phase(CalBeatPhase);
  cal_latency_force = -1;
endtask

// A pass with no accepted sample is discarded whatever CAL_MIN_SAMPLES holds (interface.rst,
// Pass, step 1). With a minimum of zero and K 1, a frame of four chirps with the beat runs two
// updated passes, on chirps 0 and 2, since each update's swap applies at the start of the
// chirp after next. They set CAL_RMS and previous-valid. A second frame of four chirps without
// the beat gives four passes in which no sample arrives: a discarded pass ends some 50 clocks
// after its ramp, inside the 32-cycle return, and needs no swap, so every chirp is one pass.
// Each is counted in CAL_PASSES with the pass-done flag and reads discarded, while CAL_RMS,
// CAL_MEAN, previous-valid, the converged and diverged flags and the table stay as they were.
task automatic cal_test_no_samples();
  logic [31:0] status;
  logic [31:0] rms_before;
  logic [31:0] rms_after;
  logic [31:0] mean_before;
  logic [31:0] mean_after;
  logic [31:0] pd_before;
  logic [31:0] pd_after;
  logic [31:0] flags;
  int table_before[PdEntries];
  int table_after[PdEntries];
  int passes;
  int before_passes;
  set_watchdog(64'd1_000_000);
  cal_program(1'b0, 4, 24);
  cal_load_banks(0, 0);
  cal_configure(u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), 1, 2);
  apb_write(RegCalMinSamples, 32'd0);

  // Two passes with samples, the second one's swap applying when the frame ends
  cal_start_frame();
  wait_frames_done(40_000);
  beat_enable = 1'b0;
  cal_measure_on = 1'b0;
  wait_clk(2000);
  cal_status_report("with samples", status, before_passes);
  if (before_passes != 2 || status[5:4] != CalResUpdated || !status[1] || status[2])
    tb_error("the frame with samples did not end in two updates, the case is not exercised");
  apb_read(RegCalRms, rms_before);
  apb_read(RegCalMean, mean_before);
  apb_read(RegPdStatus, pd_before);
  cal_read_active(0, table_before);
  if (pd_before[8]) tb_error("the last update's swap still pending outside a frame");

  // Four passes without a sample
  clear_flags();
  arm(1'b0);
  sync_edge(0);
  wait_frames_done(40_000);
  wait_clk(2000);
  cal_status_report("without samples", status, passes);
  apb_read(RegCalRms, rms_after);
  apb_read(RegCalMean, mean_after);
  apb_read(RegPdStatus, pd_after);
  apb_read(RegFlags, flags);
  cal_read_active(0, table_after);
  if (passes != before_passes + 4)
    tb_error($sformatf("%0d passes counted without samples, expected 4", passes - before_passes));
  if (status[5:4] != CalResDiscarded) tb_error("a pass without samples not discarded");
  if (!status[1]) tb_error("previous-valid changed by a pass without samples");
  if (status[2]) tb_error("engine stopped by a pass without samples");
  if (rms_after != rms_before || mean_after != mean_before)
    tb_error("CAL_RMS or CAL_MEAN changed by a pass without samples");
  if (!flags[FlagCalPass]) tb_error("pass-done flag not set by a discarded pass");
  if (flags[FlagCalConv]) tb_error("converged flag set by a pass without samples");
  if (flags[FlagCalDiv]) tb_error("diverged flag set by a pass without samples");
  if (pd_after[7:0] != pd_before[7:0] || pd_after[8]) tb_error("a pass without samples swapped");
  if (cal_table_diffs(table_before, table_after) != 0)
    tb_error("a pass without samples changed the active table");
endtask
