// PLL plant model

module imf_pll_model #(
  parameter real RefHz = 160.0e6,
  parameter real ClkHz = 480.0e6,
  parameter real VcoLowHz = 19.0e9,
  parameter real VcoHighHz = 20.25e9,
  parameter real LoopHz = 1.0e6,
  parameter real PoleRatio = 2.0,
  parameter real ZeroRatio = 4.0,
  parameter int unsigned LoopType = 1,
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

  // Type 1: two real poles at PoleRatio times the loop gain
  localparam real PoleCoef = 1.0 - $exp(-2.0 * Pi * LoopHz * PoleRatio * PfdPeriod);

  // Type 2: integrator with its zero and one pole, at the loop gain divided and multiplied by
  // ZeroRatio, for a phase margin of about 60 degrees at the band centre
  localparam real IntCoef = PdGain * 2.0 * Pi * LoopHz / ZeroRatio * PfdPeriod;
  localparam real HighPoleCoef = 1.0 - $exp(-2.0 * Pi * LoopHz * ZeroRatio * PfdPeriod);

  int unsigned loop_type = LoopType;
  real phase_err_q;
  real integ_q;
  real pole1_q;
  real pole2_q;
  real f_vco_q;
  real phi_q;
  int  mod_q;
  bit  started_q;

  // Select the loop filter from the command line
  initial begin
    int unsigned requested;
    if ($value$plusargs("PLL_LOOP_TYPE=%d", requested)) use_loop_type(requested);
  end

  function automatic void use_loop_type(input int unsigned kind);
    if (kind != 1 && kind != 2) $fatal(1, "PLL loop type %0d, expected 1 or 2", kind);
    loop_type = kind;
    $display("PLL plant: type %0d loop, %.2f MHz loop gain at the band centre", kind,
             LoopHz / 1.0e6);
  endfunction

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
    if (loop_type == 2) begin
      phase_err_q = 0.0;
      integ_q = v;
    end else begin
      phase_err_q = v / PdGain;
      integ_q = 0.0;
    end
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
          if (loop_type == 2) begin
            integ_q = integ_q + IntCoef * phase_err_q;
            pole2_q = pole2_q + HighPoleCoef * (PdGain * phase_err_q + integ_q - pole2_q);
          end else begin
            pole1_q = pole1_q + PoleCoef * (PdGain * phase_err_q - pole1_q);
            pole2_q = pole2_q + PoleCoef * (pole1_q - pole2_q);
          end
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
