// Calibration engine unit testbench

`timescale 1ns / 1ps

module imf_cal_tb;
  import imf_pkg::*;
  import imf_cal_model_pkg::*;

  localparam int RecordLag = 24;
  localparam int RingSize = 128;
  localparam int SettleClocks = 8;
  localparam int AbortClocks = 4;
  localparam int DiscardLimit = CalDiscardReport;
  localparam int DecisionLimit = CalDecideReport;
  localparam int UpdateEarliest = CalUpdateEarliest;
  localparam int UpdateLimit = 1030;
  localparam int UpdateSpan = 900;
  localparam int LeadGapMin = 150;

  logic                               clk;
  logic                               rst_n;
  logic                               mon_valid;
  imf_mon_out_t                       mon;
  imf_rec_t                           rec_out;
  imf_cal_cfg_t                       cal_cfg;
  imf_mon_cfg_t                       mon_cfg;
  logic            [    AdvanceW-1:0] advance;
  imf_profile_t    [ NumProfiles-1:0] prof;
  logic                               commit_apply;
  imf_pd2cal_t                        pd_in;
  imf_cal2pd_t                        pd_out;
  imf_cal_status_t                    status;
  logic                               flag_div;
  logic                               flag_conv;
  logic                               flag_pass;

  imf_cal u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .mon_valid_i   (mon_valid),
      .mon_i         (mon),
      .rec_i         (rec_out),
      .cal_cfg_i     (cal_cfg),
      .mon_cfg_i     (mon_cfg),
      .advance_i     (advance),
      .prof_i        (prof),
      .commit_apply_i(commit_apply),
      .pd_i          (pd_in),
      .pd_o          (pd_out),
      .status_o      (status),
      .flag_div_o    (flag_div),
      .flag_conv_o   (flag_conv),
      .flag_pass_o   (flag_pass)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Bench state
  string       test_name;
  int unsigned errors = 0;
  longint      edge_count = 0;
  longint      max_clocks = 3000000;
  int          read_latency = 1;
  bit          trace = 0;
  int          segments = 30;
  int unsigned errors_shown = 30;

  function automatic void fail(string msg);
    errors++;
    if (errors <= errors_shown) $display("ERROR edge %0d: %s", edge_count, msg);
  endfunction

  always @(posedge clk) edge_count <= edge_count + 1;

  // Cycle watchdog
  always @(negedge clk) begin
    if (edge_count > max_clocks) begin
      fail($sformatf("watchdog: no end after %0d clocks", max_clocks));
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "calibration bench watchdog");
    end
  end

  // Predistortion side of the table interface

  logic signed [PdW-1:0] bank          [2][NumProfiles][PdEntries];
  logic [NumProfiles-1:0] sel_q;
  logic [NumProfiles-1:0] pend_q;
  logic [NumProfiles-1:0] swap_done_q;
  logic [NumProfiles-1:0] bus_touch_q;
  logic [1:0] busy;
  logic [NumProfiles-1:0] bus_swap;
  logic bus_write;
  int unsigned bus_write_profile;
  int unsigned bus_write_index;
  int bus_write_value;
  logic [3:0] read_valid_q;
  logic signed [PdW-1:0] read_data_q[4];
  imf_rec_t lead_rec;
  int lead_slot;

  // Grant in the clock of the request when the RAM is free
  always_comb begin
    pd_in = '0;
    pd_in.sel = sel_q;
    pd_in.pend = pend_q;
    pd_in.swap_done = swap_done_q;
    pd_in.bus_touch = bus_touch_q;
    pd_in.rd_gnt = pd_out.rd_req && !busy[sel_q[pd_out.profile]];
    pd_in.wr_gnt = pd_out.wr_req && !busy[!sel_q[pd_out.profile]] && !pend_q[pd_out.profile];
    pd_in.rd_valid = read_valid_q[read_latency-1];
    pd_in.rd_data = read_data_q[read_latency-1];
  end

  // Swap, read and write registers
  bit swap_seen;
  int unsigned swap_profile;
  bit write_seen;
  int unsigned write_index;
  int write_value;
  int unsigned write_profile;
  bit read_seen;
  int unsigned read_profile;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q <= '0;
      pend_q <= '0;
      swap_done_q <= '0;
      bus_touch_q <= '0;
      read_valid_q <= '0;
    end else begin
      logic [NumProfiles-1:0] sel_next;
      logic [NumProfiles-1:0] pend_next;
      logic [NumProfiles-1:0] done_next;
      logic [NumProfiles-1:0] touch_next;
      bit apply_point;
      sel_next = sel_q;
      pend_next = pend_q;
      done_next = '0;
      touch_next = '0;

      // Apply pending swaps at a lead chirp start or outside a lead frame
      apply_point = !lead_rec.in_frame || (lead_rec.chirp_start && lead_slot == 0);
      for (int p = 0; p < NumProfiles; p++) begin
        if (pend_q[p] && apply_point) begin
          sel_next[p] = !sel_q[p];
          pend_next[p] = 1'b0;
          done_next[p] = 1'b1;
        end
      end

      // Take the engine's swap request
      swap_seen = 1'b0;
      if (pd_out.swap_req) begin
        swap_seen = 1'b1;
        swap_profile = pd_out.profile;
        if (pend_q[pd_out.profile])
          fail($sformatf("engine swap request for profile %0d while its swap is pending",
                         pd_out.profile));
        pend_next[pd_out.profile] = 1'b1;
      end

      // Take bus swaps of profiles the engine does not own
      for (int p = 0; p < NumProfiles; p++) begin
        if (bus_swap[p] && !(pd_out.own && pd_out.profile == p) && !pend_q[p]) begin
          pend_next[p]  = 1'b1;
          touch_next[p] = 1'b1;
        end
      end

      // Bus write to a shadow bank the engine does not own
      if (bus_write && !(pd_out.own && pd_out.profile == bus_write_profile) &&
          !pend_q[bus_write_profile]) begin
        bank[!sel_q[bus_write_profile]][bus_write_profile][bus_write_index] <= PdW'(bus_write_value);
        touch_next[bus_write_profile] = 1'b1;
      end

      // Engine read of the active bank
      read_seen = 1'b0;
      read_valid_q <= {read_valid_q[2:0], pd_out.rd_req && pd_in.rd_gnt};
      read_data_q[1] <= read_data_q[0];
      read_data_q[2] <= read_data_q[1];
      read_data_q[3] <= read_data_q[2];
      if (pd_out.rd_req && pd_in.rd_gnt) begin
        read_seen = 1'b1;
        read_profile = pd_out.profile;
        read_data_q[0] <= bank[sel_q[pd_out.profile]][pd_out.profile][pd_out.rd_index];
      end

      // Engine write of the shadow bank
      write_seen = 1'b0;
      if (pd_out.wr_req && pd_in.wr_gnt) begin
        write_seen = 1'b1;
        write_index = pd_out.wr_index;
        write_value = int'(pd_out.wr_data);
        write_profile = pd_out.profile;
        bank[!sel_q[pd_out.profile]][pd_out.profile][pd_out.wr_index] <= pd_out.wr_data;
      end

      sel_q <= sel_next;
      pend_q <= pend_next;
      swap_done_q <= done_next;
      bus_touch_q <= touch_next;
    end
  end

  // Record timeline

  typedef struct {
    imf_rec_t rec;
    bit       cycle_start;
    int       ramp_len;
  } ring_t;

  ring_t       ring           [RingSize];
  longint      drive_edge = 0;
  int          gap_left = 60;
  int          frame_chirps_left = 0;
  int          chirp_pos = 0;
  int          chirp_idle = 0;
  int          chirp_ramp = 0;
  int          chirp_ret = 0;
  int          chirp_prof = 0;
  int          chirp_counter = 0;
  int          lead_frame_end_age = 0;

  // Scenario knobs
  int          gap_min = LeadGapMin;
  int          gap_max = 400;
  int          frame_min = 2;
  int          frame_max = 5;
  int          cal_share = 85;
  int          accept_share = 95;
  int          spacing_exact_share = 40;
  int          bus_share = 10;
  int          bus_touch_share = 2;
  longint      error_amp = 2000;
  longint      noise_amp = 200;
  bit          no_accept = 1'b0;

  // Start the next chirp of the lead timeline
  function automatic void next_chirp();
    int p;
    p = ($urandom_range(0, 99) < cal_share) ? cal_cfg.profile : $urandom_range(0, NumProfiles - 1);
    chirp_prof = p;
    chirp_idle = int'(prof[p].idle) + $urandom_range(0, 20);
    if (chirp_idle < MinIdle) chirp_idle = MinIdle;
    chirp_ramp = (int'(prof[p].ramp) < MinRamp) ? MinRamp : int'(prof[p].ramp);
    chirp_ret = (int'(prof[p].ret) < MinReturn) ? MinReturn : int'(prof[p].ret);
    chirp_pos = 0;
    chirp_counter = (chirp_counter + 1) & 16'hFFFF;
  endfunction

  // Record of the current lead cycle
  function automatic imf_rec_t lead_record();
    imf_rec_t r;
    int k;
    r = '0;
    if (gap_left > 0) return r;
    k = chirp_pos - chirp_idle;
    r.in_frame = 1'b1;
    r.chirp_start = chirp_pos == 0;
    r.phase = (k < 0) ? PhaseIdle : (k < chirp_ramp) ? PhaseRamp : PhaseReturn;
    r.profile = ProfileW'(chirp_prof);
    r.k = KW'(k);
    r.adc = k >= int'(prof[chirp_prof].adc_start) &&
        k < int'(prof[chirp_prof].adc_start) + int'(prof[chirp_prof].adc_len) && k < chirp_ramp;
    r.chirp = LoopW'(chirp_counter);
    return r;
  endfunction

  // Step the lead timeline by one PFD cycle
  function automatic void step_lead_cycle();
    if (gap_left > 0) begin
      gap_left--;
      lead_frame_end_age++;
      if (gap_left == 0) begin
        frame_chirps_left = $urandom_range(frame_min, frame_max);
        next_chirp();
      end
      return;
    end
    chirp_pos++;
    if (chirp_pos == chirp_idle + chirp_ramp + chirp_ret) begin
      frame_chirps_left--;
      if (frame_chirps_left > 0) begin
        next_chirp();
      end else begin
        gap_left = $urandom_range(gap_min, gap_max);
        lead_frame_end_age = 0;
      end
    end
  endfunction

  // Monitor stream

  typedef struct {
    longint       due;
    imf_mon_out_t out;
  } mon_item_t;

  mon_item_t   mon_queue      [$];
  longint      next_arrival = 0;
  bit          mon_has_first = 0;
  int          mon_run = 0;
  bit          mon_ended = 0;
  longint      chirp_bias = 0;
  int          chirp_accept = 100;

  // Decide one eligible sample as the monitor would
  function automatic imf_mon_out_t monitor_sample(imf_rec_t r);
    imf_mon_out_t out;
    int k_m;
    bit take;
    out = '0;
    out.profile = r.profile;
    out.k = r.k;
    out.adc = r.adc;
    out.chirp = r.chirp;
    out.phase = BeatPhaseW'($urandom);
    out.mag = MagW'($urandom_range(0, 40000));
    take = !no_accept && $urandom_range(0, 99) < chirp_accept;
    if (mon_ended) begin
      out.ended = 1'b1;
    end else if (!take) begin
      mon_run++;
      if (mon_run > int'(mon_cfg.max_gap)) begin
        mon_ended = 1'b1;
        out.ended = 1'b1;
      end
    end else begin
      out.accepted = 1'b1;
      out.first = !mon_has_first;
      mon_has_first = 1'b1;
      mon_run = 0;
      if (!out.first) begin
        longint e_s;
        k_m = int'($signed(r.k)) - int'(mon_cfg.latency);
        e_s = ((k_m >= 0) ? chirp_bias : 0) + longint'($urandom_range(0, 2 * noise_amp)) -
            noise_amp;
        out.slope_err = SlopeErrW'(e_s);
      end
    end
    return out;
  endfunction

  // Scoreboard

  typedef struct {
    imf_cal_pass_t pass;
    longint        evaluated;
    longint        first_read;
    longint        bus_accesses;
    imf_cal_model  snapshot;
    bit            reported;
    longint        report_edge;
  } pending_t;

  imf_cal_model model;
  imf_cal_model_status_t shown;
  int unsigned shown_profile = 0;
  int          reset_hold = 0;
  bit          start_near = 0;
  bit          result_due = 0;
  bit          busy_check = 0;
  pending_t    pending        [$];
  int          write_count    [PdEntries];
  int          write_value_of [PdEntries];
  longint      settle_until = 0;
  longint      own_settle_until = 0;
  longint      abort_until = -1;
  bit          swap_expected = 0;
  int          active_of_model[PdEntries];
  bit          frozen_passes_seen = 0;

  // Figures
  int unsigned passes_checked = 0;
  int unsigned passes_of_kind[4] = '{0, 0, 0, 0};
  int unsigned words_checked = 0;
  int unsigned samples_sent = 0;
  int unsigned aborts = 0;
  int unsigned resets = 0;
  int unsigned bus_swaps_applied_mid = 0;
  longint      worst_report = 0;
  longint      best_update_report = 0;

  // Requests from the test sequence
  bit          cfg_request = 0;
  imf_cal_cfg_t cfg_next;
  bit          commit_request = 0;
  int          commit_advance = 0;
  bit          reset_request = 0;
  logic [NumProfiles-1:0] bus_swap_request = '0;

  function automatic imf_cal_model_cfg_t model_cfg();
    imf_cal_model_cfg_t c;
    c.en = cal_cfg.en;
    c.freeze = cal_cfg.freeze;
    c.profile = cal_cfg.profile;
    c.mu = cal_cfg.mu_shift;
    c.chirps = cal_cfg.chirps;
    c.scale = int'($signed(cal_cfg.scale));
    c.beat_nom = int'($signed(cal_cfg.beat_nom));
    c.conv_thr = cal_cfg.conv_thr;
    c.min_samples = cal_cfg.min_samples;
    c.advance = advance;
    c.latency = mon_cfg.latency;
    c.latency_frac = mon_cfg.latency_frac;
    c.pd_step = longint'(prof[cal_cfg.profile].pd_step);
    return c;
  endfunction

  // End the unreported pass of an aborted update
  function automatic void abort_pending();
    if (pending.size() == 0) return;
    model = pending[0].snapshot;
    pending.delete();
    abort_until = edge_count + AbortClocks;
    aborts++;
  endfunction

  // Active table of the calibrated profile as the model sees it
  function automatic void active_table(output int t[PdEntries]);
    for (int i = 0; i < PdEntries; i++) t[i] = int'(bank[sel_q[cal_cfg.profile]][cal_cfg.profile][i]);
  endfunction

  function automatic bit chirp_starts(ring_t slot);
    return slot.cycle_start && slot.rec.in_frame && slot.rec.chirp_start;
  endfunction

  // First clock after the last ramp cycle
  function automatic bit ramp_ends(ring_t slot);
    return slot.cycle_start && slot.rec.in_frame && slot.rec.phase == PhaseReturn &&
        int'($signed(slot.rec.k)) == slot.ramp_len;
  endfunction

  // Feed one record event of the output timeline to the model
  function automatic void record_event(ring_t slot);
    imf_cal_pass_t pass;
    int t[PdEntries];
    imf_cal_model snapshot;
    pending_t item;
    if (!ramp_ends(slot) || int'(slot.rec.profile) != int'(cal_cfg.profile)) return;
    snapshot = model.clone();
    active_table(t);
    if (!model.chirp_end(int'(slot.rec.chirp), t, pass)) return;
    if (trace)
      $display("cal: edge %0d chirp %0d ramp ends pass %0d (%s)", drive_edge, slot.rec.chirp,
               pass.passes, pass.result.name());
    if (pending.size() != 0) fail("a pass ended while the previous one was not reported");
    item.pass = pass;
    item.evaluated = drive_edge;
    item.first_read = -1;
    item.bus_accesses = 0;
    item.snapshot = snapshot;
    item.reported = 0;
    pending.push_back(item);
    foreach (write_count[i]) write_count[i] = 0;
  endfunction

  // Compare the status outputs with what the engine must show
  function automatic void compare_status(string where);
    if (status.busy !== shown.busy)
      fail($sformatf("%s: busy %0b, expected %0b", where, status.busy, shown.busy));
    if (status.stopped !== shown.stopped)
      fail($sformatf("%s: stopped %0b, expected %0b", where, status.stopped, shown.stopped));
    if (status.prev_valid !== shown.prev_valid)
      fail($sformatf("%s: previous valid %0b, expected %0b", where, status.prev_valid,
                     shown.prev_valid));
    if (status.result !== 2'(shown.result))
      fail($sformatf("%s: result %0d, expected %0d", where, status.result, shown.result));
    if (status.passes !== 16'(shown.passes))
      fail($sformatf("%s: passes %0d, expected %0d", where, status.passes, shown.passes));
    if (status.rms !== CalRmsW'(shown.rms))
      fail($sformatf("%s: rms %0d, expected %0d", where, status.rms, shown.rms));
    if (status.mean !== CalMeanW'(shown.mean))
      fail($sformatf("%s: mean %0d, expected %0d", where, $signed(status.mean), shown.mean));
  endfunction

  // Latest clock after the last ramp end that may show the report
  function automatic longint report_limit(pending_t item);
    case (item.pass.result)
      CalPassDiscarded: return DiscardLimit;
      CalPassUpdated: return UpdateLimit + item.bus_accesses;
      default: return DecisionLimit;
    endcase
  endfunction

  // Check the report of the oldest pass
  function automatic void check_report();
    pending_t item;
    imf_cal_pass_t pass;
    string where;
    if (pending.size() == 0) begin
      fail("pass-done pulse without a pass in the model");
      return;
    end
    item = pending.pop_front();
    pass = item.pass;
    model.pass_end();
    where = $sformatf("pass %0d (%s, rms %0d, mean %0d, count %0d)", pass.passes,
                      pass.result.name(), pass.rms, pass.mean, pass.count);
    passes_checked++;
    if (trace)
      $display("cal: edge %0d %s reported %0d clocks after its last ramp end", edge_count, where,
               edge_count + 1 - item.evaluated);
    passes_of_kind[int'(pass.result)]++;
    if (edge_count + 1 - item.evaluated > worst_report)
      worst_report = edge_count + 1 - item.evaluated;

    // A pass without an update reports at a fixed clock, an update no earlier than its bound
    if (pass.result != CalPassUpdated && edge_count + 1 - item.evaluated != report_limit(item))
      fail($sformatf("%s: reported %0d clocks after its last ramp end, expected %0d", where,
                     edge_count + 1 - item.evaluated, report_limit(item)));
    if (pass.result == CalPassUpdated) begin
      if (edge_count + 1 - item.evaluated < UpdateEarliest)
        fail($sformatf("%s: reported %0d clocks after its last ramp end, earliest %0d", where,
                       edge_count + 1 - item.evaluated, UpdateEarliest));
      if (best_update_report == 0 || edge_count + 1 - item.evaluated < best_update_report)
        best_update_report = edge_count + 1 - item.evaluated;
    end

    // Reported fields and flags
    if (pass.result != CalPassDiscarded) begin
      shown.rms  = pass.rms;
      shown.mean = pass.mean;
    end
    shown.passes = pass.passes;
    shown.prev_valid = pass.prev_valid;
    case (pass.result)
      CalPassDiscarded: shown.result = CalResDiscarded;
      CalPassUpdated: shown.result = CalResUpdated;
      CalPassDiverged: shown.result = CalResDiverged;
      default: shown.result = CalResNone;
    endcase
    if (pass.result == CalPassDiverged) shown.stopped = 1'b1;
    shown.busy = cal_cfg.en && !shown.stopped;
    compare_status(where);
    if (flag_conv !== pass.converged)
      fail($sformatf("%s: converged flag %0b, expected %0b", where, flag_conv, pass.converged));
    if (flag_div !== pass.diverged)
      fail($sformatf("%s: diverged flag %0b, expected %0b", where, flag_div, pass.diverged));

    // Every node of an update written with the model's value
    if (pass.result == CalPassUpdated) begin
      int wrong;
      wrong = 0;
      for (int i = 0; i < PdEntries; i++) begin
        int value;
        value = int'(bank[!sel_q[pass.profile]][pass.profile][i]);
        words_checked++;
        if (write_count[i] == 0 || value != pass.words[i]) begin
          wrong++;
          if (wrong <= 5)
            fail($sformatf("%s: node %0d written %0d times, shadow %0d, expected %0d", where, i,
                           write_count[i], value, pass.words[i]));
        end
      end
      if (wrong > 5) fail($sformatf("%s: %0d nodes wrong in all", where, wrong));
    end

    // Swap request of an update or a rollback, taken at the edge that shows the report
    if (pass.swap) begin
      swap_expected = 1'b1;
      if (!swap_seen)
        fail($sformatf("%s: no swap request taken at the edge of the report", where));
      else if (swap_profile != pass.profile)
        fail($sformatf("%s: swap request for profile %0d", where, swap_profile));
    end

    // Update span from its first table read to the swap request
    if (pass.result == CalPassUpdated && item.first_read >= 0 &&
        edge_count + 1 - item.first_read > UpdateSpan + item.bus_accesses)
      fail($sformatf("%s: update took %0d clocks from its first read, limit %0d", where,
                     edge_count + 1 - item.first_read, UpdateSpan + item.bus_accesses));
  endfunction

  // Check the outputs of the last rising edge
  logic prev_valid_last = 0;
  function automatic void check_outputs();
    if (trace && status.prev_valid !== prev_valid_last)
      $display("cal: edge %0d previous valid %0b, expected %0b", edge_count, status.prev_valid,
               shown.prev_valid);
    prev_valid_last = status.prev_valid;
    if (rst_n && edge_count > 2) begin
      // Pass reports and swap requests
      swap_expected = 1'b0;
      if (flag_pass) check_report();
      else if (flag_conv || flag_div) fail("converged or diverged flag without a pass-done pulse");
      if (swap_seen && !swap_expected)
        fail($sformatf("swap request for profile %0d outside the report of an update or rollback",
                       swap_profile));

      // Start of the update
      if (pending.size() != 0 && pending[0].pass.result == CalPassUpdated &&
          pending[0].first_read < 0 && pd_out.rd_req)
        pending[0].first_read = edge_count + 1;

      // Pass report deadline
      if (pending.size() != 0 &&
          edge_count + 1 - pending[0].evaluated > report_limit(pending[0])) begin
        fail($sformatf("pass %0d (%s) not reported within %0d clocks of its last ramp end",
                       pending[0].pass.passes, pending[0].pass.result.name(),
                       report_limit(pending[0])));
        pending[0].bus_accesses = 1 << 30;
      end

      // Steady status
      if (!flag_pass && edge_count >= settle_until) compare_status("steady");

      // Ownership
      if (edge_count >= settle_until && edge_count >= own_settle_until) begin
        if (pd_out.own !== cal_cfg.en)
          fail($sformatf("own %0b with CAL_CTRL.en %0b", pd_out.own, cal_cfg.en));
        if (cal_cfg.en && pd_out.profile !== cal_cfg.profile)
          fail($sformatf("table profile %0d, calibrated profile %0d", pd_out.profile,
                         cal_cfg.profile));
      end


      // Table writes and reads only for an update
      if (write_seen) begin
        bit expected;
        expected = (pending.size() != 0 && pending[0].pass.result == CalPassUpdated) ||
            edge_count <= abort_until;
        if (!expected) begin
          fail($sformatf("table write of node %0d outside an update", write_index));
        end else if (pending.size() != 0) begin
          if (write_profile != pending[0].pass.profile)
            fail($sformatf("table write for profile %0d, expected %0d", write_profile,
                           pending[0].pass.profile));
          if (write_value != pending[0].pass.words[write_index])
            fail($sformatf("node %0d written as %0d, expected %0d", write_index, write_value,
                           pending[0].pass.words[write_index]));
          write_count[write_index]++;
        end
      end
      if (read_seen) begin
        bit expected;
        expected = (pending.size() != 0 && pending[0].pass.result == CalPassUpdated) ||
            edge_count <= abort_until;
        if (!expected) fail("table read outside an update");
        else if (read_profile != cal_cfg.profile && edge_count > abort_until)
          fail($sformatf("table read of profile %0d", read_profile));
      end
    end
  endfunction

  // Drive the inputs of the next edge
  function automatic void drive_inputs();
    ring_t  slot;
    longint e;
    e = edge_count + 1;
    drive_edge = e;

    // Reset
    if (reset_request) begin
      reset_request = 0;
      rst_n = 1'b0;
      reset_hold = 3;
      swap_seen = 0;
      write_seen = 0;
      read_seen = 0;
      resets++;
      model.reset();
      pending.delete();
      mon_queue.delete();
      swap_expected = 0;
      cal_cfg.en = 1'b0;
      cal_cfg.freeze = 1'b0;
      cal_cfg.profile = '0;
      cal_cfg.mu_shift = 4'd4;
      cal_cfg.chirps = 8'd8;
      cal_cfg.min_samples = 16'd64;
      shown = model.status;
      gap_left = gap_min;
      frame_chirps_left = 0;
      commit_request = 0;
      cfg_request = 0;
      settle_until = e + 6;
    end else if (!rst_n && reset_hold > 0) begin
      reset_hold--;
    end else if (!rst_n && e > 3) begin
      rst_n = 1'b1;
      model.set_cfg(model_cfg());
      settle_until = e + 6;
    end

    // Settings from the test sequence, kept clear of output chirp starts and ramp ends
    commit_apply = 1'b0;
    busy_check = 0;
    start_near = 0;
    for (longint d = e - RecordLag - 4; d <= e - RecordLag + 4; d++)
      if (d >= 0 && (chirp_starts(ring[d%RingSize]) || ramp_ends(ring[d%RingSize]))) start_near = 1;

    // Hold an end of the count while a pass that ended without an update awaits its report
    result_due = pending.size() != 0 && pending[0].pass.result != CalPassUpdated;
    if (rst_n && cfg_request && !start_near &&
        !(result_due && (cfg_next.en != cal_cfg.en || cfg_next.profile != cal_cfg.profile))) begin
      imf_cal_model_cfg_t snapshot;
      bit enabling;
      bit ending;
      cfg_request = 0;
      enabling = cfg_next.en && !cal_cfg.en;
      ending = (cal_cfg.en && !cfg_next.en) || (cfg_next.profile != cal_cfg.profile);
      if (ending || enabling) abort_pending();
      cal_cfg = cfg_next;
      model.set_cfg(model_cfg());
      if (trace)
        $display("cal: edge %0d CAL_CTRL en %0b freeze %0b profile %0d mu %0d K %0d min %0d thr %0d",
                 e, cal_cfg.en, cal_cfg.freeze, cal_cfg.profile, cal_cfg.mu_shift, cal_cfg.chirps,
                 cal_cfg.min_samples, cal_cfg.conv_thr);
      if (enabling) begin
        shown.passes = 0;
        shown.stopped = 0;
      end
      if (enabling || cfg_next.profile != shown_profile) shown.prev_valid = 0;
      shown_profile = cfg_next.profile;
      if (!cal_cfg.en) shown.stopped = 0;
      shown.busy = cal_cfg.en && !shown.stopped;
      busy_check = 1;
      own_settle_until = e + SettleClocks;
    end
    if (rst_n && commit_request && !start_near && !result_due && gap_left > 0 &&
        lead_frame_end_age >= 20) begin
      commit_request = 0;
      commit_apply = 1'b1;
      advance = AdvanceW'(commit_advance);
      abort_pending();
      model.commit();
      model.set_cfg(model_cfg());
      if (trace) $display("cal: edge %0d commit applied, advance %0d", e, advance);
      shown.prev_valid = 0;
      settle_until = e + SettleClocks;
    end

    // Swaps and bus touches that the engine samples at this edge
    if (rst_n) begin
      for (int p = 0; p < NumProfiles; p++) begin
        if (swap_done_q[p] && p == int'(cal_cfg.profile)) begin
          if (pending.size() != 0 && !pending[0].reported)
            fail("swap of the calibrated profile applied during an update");
          if (model.state == imf_cal_model::StateCount && model.started.size() != 0)
            bus_swaps_applied_mid++;
          model.swap_applied();
        end
        if (trace && (bus_touch_q[p] || swap_done_q[p]))
          $display("cal: edge %0d profile %0d%s%s", e, p, bus_touch_q[p] ? " bus touch" : "",
                   swap_done_q[p] ? " swap applied" : "");
        if (bus_touch_q[p] && p == int'(cal_cfg.profile)) begin
          model.bus_touch();
          shown.prev_valid = 0;
          settle_until = e + SettleClocks;
        end
      end
    end

    // Lead record and slot
    if (!rst_n) begin
      lead_rec = '0;
      lead_slot = 0;
    end else begin
      lead_slot = (lead_slot + 1) % ClocksPerPfd;
      if (lead_slot == 0) step_lead_cycle();
      lead_rec = lead_record();
    end
    slot.rec = lead_rec;
    slot.cycle_start = lead_slot == 0;
    slot.ramp_len = chirp_ramp;
    ring[e%RingSize] = slot;
    rec_out = (e >= RecordLag) ? ring[(e-RecordLag)%RingSize].rec : '0;

    // Ramp ends, chirp starts and monitor results of the output timeline
    if (rst_n && e >= RecordLag) begin
      ring_t out_slot;
      out_slot = ring[(e-RecordLag)%RingSize];
      record_event(out_slot);
      if (chirp_starts(out_slot) && out_slot.rec.in_frame &&
          int'(out_slot.rec.profile) == int'(cal_cfg.profile)) begin
        bit counts;
        counts = model.chirp_start(int'(out_slot.rec.chirp));
        if (trace)
          $display("cal: edge %0d chirp %0d starts, %s", e, out_slot.rec.chirp,
                   counts ? "in the pass" : "not counted");
      end
      if (out_slot.cycle_start && out_slot.rec.chirp_start) begin
        mon_has_first = 0;
        mon_run = 0;
        mon_ended = 0;
        chirp_bias = longint'($urandom_range(0, 2 * error_amp)) - error_amp;
        chirp_accept = ($urandom_range(0, 9) == 0) ? $urandom_range(20, 90) : accept_share;
      end
      if (e >= next_arrival) begin
        next_arrival = e + SamplePeriod +
            (($urandom_range(0, 99) < spacing_exact_share) ? 0 : $urandom_range(0, 10));
        if (cal_cfg.en && rec_out.profile == cal_cfg.profile &&
            (rec_out.phase == PhaseIdle || rec_out.phase == PhaseRamp) && rec_out.in_frame) begin
          mon_item_t item;
          imf_cal_sample_t s;
          item.due = e + MonPipeLat;
          item.out = monitor_sample(rec_out);
          mon_queue.push_back(item);

          // Hand the model the sample at its arrival, in order with the chirp events
          s.chirp = int'(item.out.chirp);
          s.k = int'($signed(item.out.k));
          s.adc = item.out.adc;
          s.accepted = item.out.accepted;
          s.first = item.out.first;
          s.slope_err = longint'($signed(item.out.slope_err));
          model.sample(s);
        end
      end
    end
    mon_valid = 1'b0;
    if (rst_n && mon_queue.size() != 0 && mon_queue[0].due == e) begin
      mon = mon_queue.pop_front().out;
      mon_valid = 1'b1;
      samples_sent++;
    end

    // Bus traffic on the bank RAMs
    busy = '0;
    if (rst_n && lead_rec.in_frame && lead_slot < 2 && prof[lead_rec.profile].pd_en) begin
      int k;
      k = int'($signed(lead_rec.k));
      if (k >= -int'(advance) && k < chirp_ramp - int'(advance)) busy[sel_q[lead_rec.profile]] = 1'b1;
    end
    bus_write = 1'b0;
    bus_swap = '0;
    if (rst_n && $urandom_range(0, 99) < bus_share) begin
      int b;
      b = $urandom_range(0, 1);
      if (!busy[b]) begin
        busy[b] = 1'b1;
        if (pending.size() != 0 && pending[0].first_read >= 0) pending[0].bus_accesses++;
      end
    end
    if (rst_n && $urandom_range(0, 999) < bus_touch_share) begin
      bus_write = 1'b1;
      bus_write_profile = $urandom_range(0, NumProfiles - 1);
      bus_write_index = $urandom_range(0, PdEntries - 1);
      bus_write_value = $urandom_range(0, 2 * 131071) - 131071;
      if (busy[!sel_q[bus_write_profile]]) bus_write = 1'b0;
      else busy[!sel_q[bus_write_profile]] = 1'b1;
    end
    if (rst_n) begin
      bus_swap = bus_swap_request;
      bus_swap_request = '0;
    end
  endfunction

  // Check first, then drive, so that a request never overtakes a report
  always @(negedge clk) begin
    check_outputs();
    drive_inputs();

    // Check busy in the clock in which a CAL_CTRL write completes
    if (busy_check) begin
      #0.5;
      if (status.busy !== shown.busy)
        fail($sformatf("busy %0b in the clock of the CAL_CTRL write, expected %0b", status.busy,
                       shown.busy));
    end
  end

  // Settings

  // Random profile set with a step near the ramp's nominal
  task automatic random_profiles(int ramp_max, int step_over);
    for (int p = 0; p < NumProfiles; p++) begin
      longint nominal;
      prof[p] = '0;
      prof[p].idle = LenW'($urandom_range(40, 320));
      prof[p].ramp = LenW'($urandom_range(40, ramp_max));
      prof[p].ret = LenW'(($urandom_range(0, 2) == 0) ? $urandom_range(4, 9) : $urandom_range(13, 30));
      prof[p].adc_start = LenW'($urandom_range(0, 30));
      prof[p].adc_len = LenW'($urandom_range(10, ramp_max));
      prof[p].pd_en = $urandom_range(0, 3) != 0;
      nominal = (longint'(255) << 24) / ((prof[p].ramp < MinRamp) ? MinRamp : prof[p].ramp);
      prof[p].pd_step = PdStepW'(nominal + nominal * $urandom_range(0, step_over) / 100);
    end
  endtask

  // Fill both banks of every profile
  task automatic fill_banks(int limit_share);
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < NumProfiles; p++) begin
        for (int i = 0; i < PdEntries; i++) begin
          int value;
          case ($urandom_range(0, 99) < limit_share ? $urandom_range(0, 1) : 2)
            0: value = 131071 - $urandom_range(0, 200);
            1: value = -131072 + $urandom_range(0, 200);
            default: value = $urandom_range(0, 40000) - 20000;
          endcase
          bank[b][p][i] = PdW'(value);
        end
      end
    end
  endtask

  // Random engine settings, calibration off
  function automatic imf_cal_cfg_t random_cal_cfg(int profile);
    imf_cal_cfg_t c;
    c = '0;
    c.profile = ProfileW'(profile);
    c.mu_shift = CalMuW'($urandom_range(0, 10));
    c.chirps = CalChirpW'($urandom_range(0, 4));
    c.scale = CalScaleW'($urandom_range(0, 6000) - 3000);
    if ($urandom_range(0, 3) == 0) c.scale = CalScaleW'(2560);
    c.beat_nom = BeatNomW'($urandom);
    c.conv_thr = CalRmsW'($urandom_range(0, 3000));
    c.min_samples = LenW'(($urandom_range(0, 3) == 0) ? 0 : $urandom_range(0, 200));
    return c;
  endfunction

  // Apply settings at the next edge and wait for them
  task automatic apply_cfg(imf_cal_cfg_t c);
    cfg_next = c;
    cfg_request = 1;
    while (cfg_request) @(negedge clk);
  endtask

  // Wait for a number of lead chirp starts
  task automatic wait_chirps(int n);
    int seen;
    seen = 0;
    while (seen < n) begin
      @(negedge clk);
      if (lead_rec.chirp_start && lead_slot == 0) seen++;
    end
  endtask

  task automatic wait_idle_engine(int limit);
    int waited;
    waited = 0;
    while (pending.size() != 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // Wait until a pass is evaluated and not yet reported
  task automatic wait_pending(int limit);
    int waited;
    waited = 0;
    while (pending.size() == 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  task automatic clocks(int n);
    repeat (n) @(negedge clk);
  endtask

  // Change freeze, mu and thresholds between passes
  task automatic random_runtime_change(ref imf_cal_cfg_t c);
    if (pending.size() != 0) return;
    if ($urandom_range(0, 3) == 0) c.freeze = !c.freeze;
    if ($urandom_range(0, 3) == 0) c.mu_shift = CalMuW'($urandom_range(0, 10));
    if ($urandom_range(0, 3) == 0) c.conv_thr = CalRmsW'($urandom_range(0, 3000));
    if ($urandom_range(0, 3) == 0) c.min_samples = LenW'($urandom_range(0, 150));
    if ($urandom_range(0, 3) == 0) c.chirps = CalChirpW'($urandom_range(0, 4));
  endtask

  // Tests

  // One enabled stretch with random events
  task automatic random_segment(int chirps, bit events);
    imf_cal_cfg_t c;
    int target;
    c = random_cal_cfg($urandom_range(0, NumProfiles - 1));
    mon_cfg.latency = MonLatW'($urandom_range(0, 12));
    mon_cfg.latency_frac = MonLatFracW'($urandom_range(0, 15));
    mon_cfg.max_gap = MaxGapW'($urandom_range(2, 10));
    apply_cfg(c);
    clocks(4);

    // A bus swap of the next profile pending at enable
    if (events && c.chirps >= 2 && $urandom_range(0, 2) == 0) begin
      bus_swap_request[c.profile] = 1'b1;
      clocks(2);
    end
    c.en = 1'b1;
    apply_cfg(c);
    $display("cal: segment profile %0d K %0d mu %0d scale %0d min %0d thr %0d advance %0d latency %0d+%0d/16",
             c.profile, c.chirps, c.mu_shift, $signed(c.scale), c.min_samples, c.conv_thr,
             advance, mon_cfg.latency, mon_cfg.latency_frac);
    for (int n = 0; n < chirps; n++) begin
      wait_chirps(1);
      if (!events) continue;
      case ($urandom_range(0, 19))
        0, 1, 2: begin
          random_runtime_change(c);
          apply_cfg(c);
        end
        3: begin
          // End a pass in its update or at a random point
          wait_pending(20000);
          clocks($urandom_range(0, 700));
          c.en = 1'b0;
          apply_cfg(c);
          clocks($urandom_range(50, 400));
          c.en = 1'b1;
          apply_cfg(c);
        end
        4: begin
          wait_pending(20000);
          clocks($urandom_range(0, 700));
          c.profile = ProfileW'($urandom_range(0, NumProfiles - 1));
          apply_cfg(c);
        end
        5: begin
          wait_pending(20000);
          commit_advance = $urandom_range(0, 63);
          commit_request = 1;
          while (commit_request) @(negedge clk);
        end
        default: ;
      endcase
    end
    wait_idle_engine(UpdateLimit * 2);
    c.en = 1'b0;
    apply_cfg(c);
    clocks(10);
  endtask

  task automatic test_random(int segments);
    random_profiles(300, 8);
    fill_banks(10);
    for (int s = 0; s < segments; s++) random_segment($urandom_range(4, 12), 1);
  endtask

  // Tables and errors at the limits
  task automatic test_limits();
    random_profiles(200, 0);
    for (int s = 0; s < segments; s++) begin
      fill_banks(90);
      error_amp = (s % 2 == 0) ? 200000 : 20000000;
      noise_amp = error_amp / 8;
      random_segment($urandom_range(4, 8), 0);
    end
  endtask

  // Passes with no accepted sample, or with too few
  task automatic test_empty(bit none);
    imf_cal_cfg_t c;
    random_profiles(200, 0);
    fill_banks(10);
    for (int s = 0; s < 16; s++) begin
      c = random_cal_cfg($urandom_range(0, NumProfiles - 1));
      c.chirps = CalChirpW'($urandom_range(1, 2));
      no_accept = none;
      accept_share = none ? 0 : $urandom_range(10, 60);
      c.min_samples = LenW'((s < 3) ? 0 : $urandom_range(0, 120));
      apply_cfg(c);
      c.en = 1'b1;
      apply_cfg(c);
      wait_chirps(8);
      wait_idle_engine(UpdateLimit * 2);
      c.en = 1'b0;
      apply_cfg(c);
      clocks(10);
    end
    no_accept = 0;
    accept_share = 95;
  endtask

  // Divergence, rollback and restart
  task automatic test_diverge();
    imf_cal_cfg_t c;
    random_profiles(250, 0);
    fill_banks(0);
    for (int s = 0; s < 10; s++) begin
      c = random_cal_cfg($urandom_range(0, NumProfiles - 1));
      c.chirps = 8'd1;
      c.min_samples = 16'd1;
      c.freeze = 1'b0;
      error_amp = 50;
      noise_amp = 10;
      apply_cfg(c);
      c.en = 1'b1;
      apply_cfg(c);
      wait_chirps(4);
      error_amp = 20000;
      noise_amp = 2000;
      wait_chirps(4);

      // Commit and retarget a stopped engine, which stays stopped
      wait_idle_engine(UpdateLimit * 2);
      commit_advance = $urandom_range(0, 63);
      commit_request = 1;
      while (commit_request) @(negedge clk);
      wait_chirps(2);
      c.profile = ProfileW'((c.profile + 1) % NumProfiles);
      apply_cfg(c);
      wait_chirps(2);
      $display("cal: diverge round %0d, stopped %0b after a commit and a retarget", s,
               status.stopped);
      c.en = 1'b0;
      wait_idle_engine(UpdateLimit * 2);
      apply_cfg(c);
      clocks(10);
    end
    error_amp = 2000;
    noise_amp = 200;
  endtask

  // Reset in the middle of passes and updates
  task automatic test_reset();
    random_profiles(250, 0);
    fill_banks(10);
    for (int s = 0; s < 12; s++) begin
      fork
        random_segment(6, 1);
        begin
          wait_pending(40000);
          clocks($urandom_range(0, 600));
          reset_request = 1;
        end
      join_any
      disable fork;
      while (!rst_n || reset_request) @(negedge clk);
      clocks(20);
    end
  endtask

  initial begin
    int seed;
    rst_n = 1'b0;
    mon_valid = 1'b0;
    mon = '0;
    rec_out = '0;
    commit_apply = 1'b0;
    bus_write = 1'b0;
    bus_swap = '0;
    busy = '0;
    lead_rec = '0;
    lead_slot = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cal_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("MAX_CLK=%d", max_clocks)) ;
    if ($value$plusargs("READ_LATENCY=%d", read_latency)) ;
    trace = $test$plusargs("CAL_TRACE");
    if ($value$plusargs("ERRORS_SHOWN=%d", errors_shown)) ;
    if ($value$plusargs("SEGMENTS=%d", segments)) ;
    void'($urandom(seed));
    model = new();
    cal_cfg = '0;
    cal_cfg.mu_shift = 4'd4;
    cal_cfg.chirps = 8'd8;
    cal_cfg.min_samples = 16'd64;
    mon_cfg = '0;
    mon_cfg.min_mag = 16'd512;
    mon_cfg.max_gap = 8'd8;
    advance = AdvanceW'($urandom_range(0, 63));
    random_profiles(300, 0);
    fill_banks(0);
    model.set_cfg(model_cfg());
    shown = model.status;
    $display("cal: test %s, seed %0d, read latency %0d", test_name, seed, read_latency);
    repeat (4) @(negedge clk);
    while (!rst_n) @(negedge clk);
    case (test_name)
      "cal_random": test_random(segments);
      "cal_limits": test_limits();
      "cal_empty": test_empty(1);
      "cal_few": test_empty(0);
      "cal_diverge": test_diverge();
      "cal_reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    clocks(50);

    // Report
    $display("cal: %0d passes checked (%0d discarded, %0d updated, %0d diverged, %0d frozen), %0d words",
             passes_checked, passes_of_kind[CalPassDiscarded], passes_of_kind[CalPassUpdated],
             passes_of_kind[CalPassDiverged], passes_of_kind[CalPassFrozen], words_checked);
    $display("cal: %0d samples, %0d aborted updates, %0d resets, %0d bus swaps restarting a pass",
             samples_sent, aborts, resets, bus_swaps_applied_mid);
    $display("cal: model saturations: %0d errors, %0d node sums, %0d updated nodes",
             model.errors_saturated, model.nodes_saturated, model.updates_saturated);
    $display("cal: longest report after the last ramp end %0d clocks", worst_report);
    $display("cal: earliest update report after the last ramp end %0d clocks", best_update_report);
    if (passes_checked == 0) fail("no pass checked");
    if (pending.size() != 0) fail("a pass was never reported");
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "calibration bench failed");
    end
    $finish;
  end

endmodule
