// Mutant tests

task automatic mut_test_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "mut_pd_short_ramp": mut_test_pd_short_ramp();
    "mut_cal_smooth_wide": mut_test_cal_smooth_wide();
    "mut_start_underflow": mut_test_start_underflow();
    default: found = 1'b0;
  endcase
endtask

// Predistortion window of a clamped ramp
// A ramp below the minimum runs MinRamp cycles, so the window ends at MinRamp - advance.
task automatic mut_test_pd_short_ramp();
  int unsigned advances[3] = '{1, 40, 63};
  tb_profile_t prof;
  logic [31:0] value;
  int node;
  set_watchdog(1_000_000);

  $display("pd short ramp: fill the shadow bank of profile 0 and swap it in");
  apb_read(RegPdStatus, value);
  for (int i = 0; i < PdEntries; i++) begin
    node = int'(rnd_range(0, 40000)) - 20000;
    apb_write(WinPd + ApbAddrW'(4 * (2048 * (!value[0]) + i)), 32'(node));
  end
  apb_write(RegPdSwap, 32'h1);
  wait_clk(8);
  apb_read(RegPdStatus, value);
  if (value[0] == model.pd_sel[0]) $display("  profile 0 now uses bank %0d", value[0]);
  else tb_error("PD_STATUS after the swap differs from the model");

  prof = short_profile();
  prof.idle = 16'(MinIdle);
  prof.ramp = 16'd20;
  prof.ret = 16'd8;
  prof.pd_en = 1'b1;
  prof.pd_step = pd_step_for(prof.ramp);
  prof.ret_step = ret_step_for(prof);
  write_profile(0, prof);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, random_pcode());
  write_frame(0, 0, 3, 0);

  foreach (advances[a]) begin
    $display("pd short ramp: ramp %0d clamped to %0d, advance %0d", prof.ramp, MinRamp,
             advances[a]);
    if (a > 0) rewrite_tables();
    apb_write(RegCalAdvance, 32'(advances[a]));
    commit();
    if (a == 0) arm();
    run_frames(1, 20_000);
    check_flags($sformatf("advance %0d", advances[a]));
    clear_flags();
  end
  disarm();
endtask

// Start word that saturates below zero
// The saturated start is FCW 0, so N is 0 and a negative noise value would clamp the modulus and
// set the same range flag. The test therefore parks on an integer word at a moment when the first
// two accumulators are zero, which keeps every modulus at exactly N.
task automatic mut_test_start_underflow();
  tb_profile_t prof;
  bit zeroed;
  int attempts;
  set_watchdog(2_000_000);

  $display("start underflow: park on an integer word with the modulator residues at zero");
  zeroed = 1'b0;
  attempts = 0;
  while (!zeroed && attempts < 300) begin
    reset_dut(4);
    wait_clk(attempts);
    apb_write(RegPark, {1'b0, 7'd118, 24'd0});
    wait_pfd(12);
    zeroed = (model.mash.acc1 == 0) && (model.mash.acc2 == 0);
    attempts++;
  end
  if (!zeroed) begin
    tb_error("no park write left the first two accumulators at zero");
    return;
  end
  $display("  residues at zero after %0d attempts", attempts);

  apb_write(RegModLimits, {16'd0, 8'd255, 8'd0});
  prof = short_profile();
  prof.start = {7'd0, 24'h000100};
  prof.slope = 32'd0;
  prof.ret_step = 32'd0;
  write_profile(0, prof);
  write_chirp(0, 16'hFFFE, 8'd0, 8'd0, 3'd0);
  write_pcode(0, random_pcode());
  write_frame(0, 0, 2, 1);
  commit();
  clear_flags();
  model.range_events = 0;
  model.clamp_events = 0;

  $display("start underflow: start 0x100 x 2^8 with offset -2 x 2^16, limits 0 to 255");
  arm();
  run_frames(1, 20_000);
  check_flags("underflowing start");
  if (model.range_events == 0) tb_error("the model saw no saturated start word");
  if (model.clamp_events != 0)
    tb_error($sformatf("%0d clamped moduli also set the range flag", model.clamp_events));
  $display("  %0d saturated start words, %0d clamped moduli", model.range_events,
           model.clamp_events);
endtask

`ifdef IMF_TB_NO_CAL
task automatic mut_test_cal_smooth_wide();
  tb_error("test mut_cal_smooth_wide needs the plant models");
endtask
`else

// Table update with node values whose neighbour sums leave the 18-bit range
// Predistortion is off, so the table does not move the RF and a pass at mu 15 changes each
// node by a few LSB only. The result then follows the smoothing of the old table.
localparam int MutSmoothLevel = 100_000;
localparam int MutSmoothTol = 64;

task automatic mut_test_cal_smooth_wide();
  tb_profile_t prof;
  logic [31:0] status;
  logic [31:0] value;
  int table_old[PdEntries];
  int table_new[PdEntries];
  longint u[PdEntries+4];
  longint expected;
  longint dev;
  longint worst;
  int passes;
  set_watchdog(64'd2_000_000);

  $display("cal smooth wide: recipe with predistortion off, K 1, mu 15");
  cal_start_tracking();
  prof = recipe_profile();
  prof.pd_en = 1'b0;
  prof.ret_step = ret_step_for(prof);
  cal_ramp_len = prof.ramp;
  cal_idle_len = prof.idle;
  cal_advance_len = 24;
  cal_chirp_len = longint'(prof.idle) + prof.ramp + prof.ret;
  cal_start_word = longint'(prof.start) <<< 8;
  cal_slope_word = longint'($signed(prof.slope));
  write_profile(0, prof);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, '0);
  write_frame(0, 0, 1, 1);
  apb_write(RegCalAdvance, 32'd24);
  commit();

  // Positive level on the low half, negative on the high half, small steps on top
  for (int i = 0; i < PdEntries; i++)
    table_old[i] = ((i < PdEntries / 2) ? MutSmoothLevel : -MutSmoothLevel) + 37 * (i % 11);
  apb_read(RegPdStatus, status);
  cal_sync_model(status);
  for (int i = 0; i < PdEntries; i++) apb_write(cal_pd_addr(!status[0], 0, i), 32'(table_old[i]));
  apb_write(RegPdSwap, 32'h1);
  wait_clk(4);
  cal_read_active(0, table_new);
  foreach (table_new[i])
    if (table_new[i] != table_old[i])
      tb_error($sformatf(
               "node %0d reads %0d after the swap, written %0d", i, table_new[i], table_old[i]));

  clear_flags();
  cal_configure(u_beat.cal_scale(), u_beat.beat_nom(RecipeSlope), 1, 15);
  apb_read(RegPdStatus, value);
  cal_start_frame();
  wait_frames_done(40_000);
  cal_wait_sel(0, value[0]);
  cal_status_report("one pass", status, passes);
  if (status[5:4] != 2'd1) tb_error($sformatf("pass result %0d, expected updated", status[5:4]));
  apb_write(RegCalCtrl, cal_ctrl_word(1'b0, 1'b0, 1, 15));
  cal_passes_to_model();
  cal_read_active(0, table_new);

  // Smoothing of the old table from the specification, U mirrored about the end nodes
  for (int i = 0; i < PdEntries; i++) u[i+2] = table_old[i];
  u[0] = u[4];
  u[1] = u[3];
  u[PdEntries+2] = u[PdEntries];
  u[PdEntries+3] = u[PdEntries-1];
  worst = 0;
  for (int i = 0; i < PdEntries; i++) begin
    expected = cal_floor_div(u[i] + 2 * u[i+1] + 2 * u[i+2] + 2 * u[i+3] + u[i+4] + 4, 8);
    dev = longint'(table_new[i]) - expected;
    if (dev < 0) dev = -dev;
    if (dev > worst) worst = dev;
    if (dev > MutSmoothTol)
      tb_error($sformatf(
               "node %0d is %0d, smoothing of the old table gives %0d", i, table_new[i], expected));
  end
  $display("  largest node step against the smoothed old table: %0d LSB", worst);
  wait_frames_done(40_000);
  beat_enable = 1'b0;
endtask
`endif
