// PLL plant model

// A discrete-time third-order PLL updated once per PFD cycle. The divider
// counts div_mod_i VCO cycles per PFD cycle, the phase error integrates the
// difference between those counts and the VCO cycles actually seen, and a
// two-pole loop filter with finite DC gain drives a quadratic VCO.
//
// Loop settings (defaults)
//
//   reference after doubling     160 MHz PFD, 480 MHz clock
//   VCO band                     19.0 GHz at v = 0 to 20.25 GHz at v = 1
//   VCO gain                     1.667 GHz/V at 19.0 GHz, 0.833 GHz/V at 20.25 GHz
//   loop gain                    1 MHz at band centre (1.33 MHz at 19.0 GHz)
//   filter poles                 two real poles at twice the loop gain
//   RF                           four times the VCO
//
// The loop filter has finite DC gain, so a frequency ramp R is tracked with
// a lag R / K that follows the VCO gain. On the recipe's ramp (76.0 GHz,
// 60 MHz/us at RF, 40 us) this gives an uncorrected RF error of about
// -7.9 MHz mean and 7.96 MHz rms over ramp cycles 320 to 6079, with a
// modulator noise floor of about 55 kHz rms. The bench measures both figures
// again on every linearity run.
module imf_pll_model #(
  parameter real RefHz = 160.0e6,
  parameter real ClkHz = 480.0e6,
  parameter real VcoLowHz = 19.0e9,
  parameter real VcoHighHz = 20.25e9,
  parameter real LoopHz = 1.0e6,
  parameter real PoleRatio = 2.0,
  parameter real ParkN = 118.75,
  parameter int unsigned RfMultiplier = 4
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       pfd_stb_i,
  input  logic [7:0] div_mod_i,
  output real        f_rf_o,
  output real        phi_rf_o
);

  localparam real Pi = 3.14159265358979323846;
  localparam real PfdPeriod = 1.0 / RefHz;
  localparam real ClkPeriod = 1.0 / ClkHz;

  // VCO curve f = low + alpha v + beta v^2, gain ratio 2:1 over the band
  localparam real Alpha = (VcoHighHz - VcoLowHz) / 0.75;
  localparam real Beta = -Alpha / 4.0;
  localparam real KvCentre = Alpha + Beta;
  localparam real PdGain = 2.0 * Pi * LoopHz / KvCentre;
  localparam real PoleCoef = 1.0 - $exp(-2.0 * Pi * LoopHz * PoleRatio * PfdPeriod);

  real phase_err_q;
  real pole1_q;
  real pole2_q;
  real f_vco_q;
  real phi_q;
  int  mod_q;
  bit  started_q;

  function automatic real vco_hz(input real v);
    return VcoLowHz + Alpha * v + Beta * v * v;
  endfunction

  function automatic real vco_gain(input real v);
    return Alpha + 2.0 * Beta * v;
  endfunction

  // Solve the quadratic curve for the tuning voltage
  function automatic real vco_tune(input real f_hz);
    real disc;
    disc = Alpha * Alpha - 4.0 * Beta * (VcoLowHz - f_hz);
    if (disc < 0.0) disc = 0.0;
    return (-Alpha + $sqrt(disc)) / (2.0 * Beta);
  endfunction

  // Lock the loop at a given N
  task automatic lock_at(input real n);
    real v;
    v = vco_tune(n * RefHz);
    pole1_q = v;
    pole2_q = v;
    phase_err_q = v / PdGain;
    f_vco_q = vco_hz(v);
  endtask

  // Loop gain in Hz at a VCO frequency, for reports
  function automatic real loop_hz_at(input real f_vco_hz);
    return PdGain * vco_gain(vco_tune(f_vco_hz)) / (2.0 * Pi);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_at(ParkN);
      mod_q = 0;
      started_q = 1'b0;
    end else begin
      // Advance the RF phase over the clock just ended
      phi_q = phi_q + RfMultiplier * f_vco_q * ClkPeriod;

      // Close the loop over the PFD cycle just ended
      if (pfd_stb_i) begin
        if (started_q) begin
          phase_err_q = phase_err_q + mod_q - f_vco_q * PfdPeriod;
          pole1_q = pole1_q + PoleCoef * (PdGain * phase_err_q - pole1_q);
          pole2_q = pole2_q + PoleCoef * (pole1_q - pole2_q);
          f_vco_q = vco_hz(pole2_q);
        end
        mod_q = div_mod_i;
        started_q = 1'b1;
      end
    end

    // Publish after the update
    f_rf_o <= RfMultiplier * f_vco_q;
    phi_rf_o <= phi_q;
  end

endmodule
