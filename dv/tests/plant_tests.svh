// Tests on the second PLL plant

task automatic plant_test_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cal_linearity_type2": plant_test_linearity_type2();
    default: found = 1'b0;
  endcase
endtask

localparam int PlantSplitChirps = 8;

// Error of the uncorrected chirps by ramp cycle, summed over chirps
real plant_err_sum[int];
real plant_err_sq;
longint plant_err_count;

// Accumulate the RF error over the ADC window of the first chirps, which run on the loaded table
task automatic plant_collect_uncorrected();
  int chirp_index;
  longint k;
  bit in_ramp;
  chirp_index = 0;
  k = 0;
  in_ramp = 1'b0;
  while (!cal_measure_on) @(negedge clk);
  while (chirp_index < PlantSplitChirps) begin
    @(negedge clk);
    if (!rst_n || stb_phase != 1) continue;
    if (tx_en != 0) begin
      k = in_ramp ? k + 1 : 0;
      in_ramp = 1'b1;
    end else if (in_ramp) begin
      in_ramp = 1'b0;
      chirp_index++;
    end
    if (adc_valid) begin
      real err;
      err = f_rf - 4.0 * CalRefHz *
          (real'(cal_start_word) + real'(k) * real'(cal_slope_word)) / 4294967296.0;
      if (plant_err_sum.exists(int'(k))) plant_err_sum[int'(k)] += err;
      else plant_err_sum[int'(k)] = err;
      plant_err_sq += err * err;
      plant_err_count++;
    end
  end
endtask

// Split the uncorrected error into the part every chirp repeats and the part that varies
task automatic plant_report_split();
  real repeat_sq;
  real total_sq;
  real spread_sq;
  real repeat_est;
  if (plant_err_count == 0 || plant_err_sum.size() == 0) begin
    tb_error("no uncorrected chirp measured for the error split");
    return;
  end
  repeat_sq = 0.0;
  foreach (plant_err_sum[k]) begin
    real mean;
    mean = plant_err_sum[k] / PlantSplitChirps;
    repeat_sq += mean * mean;
  end
  repeat_sq = repeat_sq / plant_err_sum.size();
  total_sq = plant_err_sq / plant_err_count;
  spread_sq = total_sq - repeat_sq;

  // The mean over n chirps keeps 1/n of the varying part's power
  repeat_est = repeat_sq - spread_sq / (PlantSplitChirps - 1);
  $display(
      "PLANT uncorrected chirps 0 to %0d: rms %.1f kHz, mean over chirps by cycle %.1f kHz rms, spread around it %.1f kHz rms, repeated part estimated at %.1f kHz rms",
      PlantSplitChirps - 1, $sqrt(total_sq) / 1e3, $sqrt(repeat_sq) / 1e3, $sqrt(
      (spread_sq > 0.0) ? spread_sq : 0.0) / 1e3, $sqrt((repeat_est > 0.0) ? repeat_est : 0.0
      ) / 1e3);
endtask

// Linearity on the type 2 loop, recipe, 32 chirps
task automatic plant_test_linearity_type2();
  $display("linearity type 2: integrating loop filter, relock at reset");
  u_pll.use_loop_type(2);
  reset_dut(8);
  plant_err_sq = 0.0;
  plant_err_count = 0;
  fork
    plant_collect_uncorrected();
  join_none
  cal_test_linearity();
  plant_report_split();
endtask
