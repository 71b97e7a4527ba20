// Calibration chain of the model

// Output-timeline record of output cycle n
function automatic imf_mon_rec_t out_record(longint cycle);
  imf_mon_rec_t rec;
  imf_expect_t e;
  rec = '{phase: PhaseOff, default: 0};
  rec.phase = PhaseOff;
  if (cycle < LeadD) return rec;
  e = model.lead_expect(cycle - LeadD);
  rec.in_frame = e.in_frame;
  rec.chirp_start = e.chirp_start;
  rec.phase = e.phase;
  rec.profile = e.profile;
  rec.k = e.k;
  rec.adc = e.adc_valid;
  rec.serial = e.serial;
  return rec;
endfunction

// Monitor settings as the registers hold them before this edge
function automatic void cal_mon_settings();
  model.mon.cal_en = model.cal_ctrl[0];
  model.mon.cal_profile = model.cal_ctrl[6:4];
  model.mon.beat_nom = longint'($signed(model.cal_beat_nom));
  model.mon.min_mag = model.mon_cfg[15:0];
  model.mon.max_gap = model.mon_cfg[23:16];
  model.mon.latency = model.mon_latency[7:0];
endfunction

// Take the strobe of this edge into the monitor and step the chain
function automatic void cal_chain_clock(longint arrival_cycle);
  cal_mon_settings();
  if (mon_valid === 1'b1)
    model.mon.strobe(longint'(clk_count), arrival_cycle, out_record(arrival_cycle), mon_i, mon_q);
  model.mon.clock(longint'(clk_count));
  if (model.mon.flags_due(longint'(clk_count)) > 0) model.flags[FlagMonitor] = 1;
  model.cal_deliver();
endfunction

// Compare the bank selection with the model where no engine swap is outstanding
function automatic void cal_check_banks(logic [31:0] status);
  for (int p = 0; p < NumProfiles; p++) begin
    if (!model.sel_settled(p)) continue;
    if (status[p] !== model.pd_sel[p] || status[8+p] !== model.pd_pend[p])
      tb_error($sformatf(
               "PD_STATUS profile %0d: sel %b pend %b, expected %b %b",
               p,
               status[p],
               status[8+p],
               model.pd_sel[p],
               model.pd_pend[p]
               ));
  end
endfunction

// Wait until no engine result or swap is outstanding, so that the banks are known
task automatic cal_wait_quiet(longint unsigned max_clocks);
  longint unsigned limit;
  limit = clk_count + max_clocks;
  while (!model.cal_quiet() && clk_count < limit) @(negedge clk);
  if (!model.cal_quiet()) tb_error($sformatf("engine not settled after %0d clocks", max_clocks));
endtask
