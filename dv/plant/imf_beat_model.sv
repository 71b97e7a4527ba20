// Delay-line beat model

// The beat phase is the RF phase difference across a delay line of DelayS
// seconds. It is sampled every 12 clocks while enable_i is high, turned into
// I and Q of AmpFraction of full scale, given Gaussian noise of NoiseLsb rms
// per component from a fixed-seed generator, quantized to 16 bits and
// presented AdcLatency clocks after the sampling edge.
//
// Defaults and the firmware settings derived from them
//
//   delay line                   2.5 ns at RF
//   amplitude                    0.5 of full scale (16384 LSB)
//   noise                        3 LSB rms on I and on Q
//   ADC latency                  8 clocks, plus one clock to the monitor
//   MON_LATENCY                  3 PFD cycles
//   CAL_SCALE                    10.0 table LSB per phase LSB (2560)
//   CAL_BEAT_NOM at 0x266666     245.76 phase LSB per PFD cycle (16106125)
//
// The monitor sees a sample one clock after valid_o rises, and the sample
// measures the mean RF frequency over the delay, centred DelayS / 2 before
// the sampling edge. MON_LATENCY is that total delay rounded to PFD cycles.
module imf_beat_model #(
    parameter real DelayS = 2.5e-9,
    parameter real AmpFraction = 0.5,
    parameter real NoiseLsb = 3.0,
    parameter int unsigned AdcLatency = 8,
    parameter int unsigned SamplePeriod = 12,
    parameter int unsigned Seed = 32'h5EED_BEA7,
    parameter real ClkHz = 480.0e6,
    parameter real RefHz = 160.0e6,
    parameter int unsigned RfMultiplier = 4
) (
    input     logic        clk_i,
    input     logic        rst_ni,
    input var real         f_rf_i,
    input var real         phi_rf_i,
    input     logic        enable_i,
    output    logic        valid_o,
    output    logic [15:0] i_o,
    output    logic [15:0] q_o
);

  localparam real Pi = 3.14159265358979323846;
  localparam real ClkPeriod = 1.0 / ClkHz;
  localparam real FullScale = 32768.0;
  localparam int unsigned HistDepth = 64;
  localparam real PhaseLsbTurns = 1.0 / 262144.0;
  localparam real TableLsbRfHz = RfMultiplier * RefHz / 4194304.0;

  // Phase history at each clock edge and frequency of each clock interval
  real                hist_phi        [HistDepth];
  real                hist_f          [HistDepth];
  int unsigned        hist_ptr;
  int unsigned        hist_fill;

  // Samples in flight through the ADC
  int unsigned        pipe_due        [        $];
  logic        [15:0] pipe_i          [        $];
  logic        [15:0] pipe_q          [        $];

  int unsigned        clk_count;
  int unsigned        sample_count;
  logic               enable_q;
  int unsigned        rng_q;
  real                last_beat_turns;

  // Derived firmware settings
  function automatic int unsigned mon_latency();
    real clocks;
    clocks = real'(AdcLatency) + 1.0 + DelayS / (2.0 * ClkPeriod);
    return int'($floor(clocks * RefHz / ClkHz + 0.5));
  endfunction

  // Table LSB per phase LSB with 8 fraction bits
  function automatic int cal_scale();
    real ratio;
    ratio = (PhaseLsbTurns / DelayS) / TableLsbRfHz;
    return int'($floor(ratio * 256.0 + 0.5));
  endfunction

  // Expected phase advance per PFD cycle of the ramp with 16 fraction bits
  function automatic longint beat_nom(input longint slope);
    real rf_hz_per_cycle;
    real advance_lsb;
    rf_hz_per_cycle = RfMultiplier * RefHz * real'(slope) / 4294967296.0;
    advance_lsb = rf_hz_per_cycle * DelayS * 262144.0;
    return longint'($floor(advance_lsb * 65536.0 + 0.5));
  endfunction

  // Beat phase in phase LSB per Hz of RF
  function automatic real lsb_per_rf_hz();
    return DelayS * 262144.0;
  endfunction

  // Draw from a xorshift generator, uniform in (0, 1)
  function automatic real uniform();
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 17);
    rng_q = rng_q ^ (rng_q << 5);
    return (real'(rng_q) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = uniform();
    u2 = uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic logic [15:0] quantize(input real value);
    real r;
    r = $floor(value + 0.5);
    if (r > 32767.0) r = 32767.0;
    if (r < -32768.0) r = -32768.0;
    return 16'(int'(r));
  endfunction

  // Phase at the given number of clocks before the newest edge
  function automatic real phase_back(input real clocks);
    int unsigned whole;
    real part;
    int unsigned index;
    whole = int'($floor(clocks));
    part  = clocks - real'(whole);
    index = (hist_ptr + HistDepth - whole) % HistDepth;
    return hist_phi[index] - hist_f[index] * part * ClkPeriod;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_ptr = 0;
      hist_fill = 0;
      clk_count = 0;
      sample_count = 0;
      enable_q = 1'b0;
      rng_q = Seed;
      pipe_due.delete();
      pipe_i.delete();
      pipe_q.delete();
      valid_o <= 1'b0;
      i_o <= '0;
      q_o <= '0;
    end else begin
      real phi_now;
      real beat;
      real ival;
      real qval;

      // Record the phase at this edge and the frequency that led to it
      phi_now = phi_rf_i + f_rf_i * ClkPeriod;
      hist_ptr = (hist_ptr + 1) % HistDepth;
      hist_phi[hist_ptr] = phi_now;
      hist_f[hist_ptr] = f_rf_i;
      if (hist_fill < HistDepth) hist_fill++;
      clk_count++;

      // Sample every 12 clocks from the enable
      if (enable_i && !enable_q) sample_count = 0;
      if (enable_i && hist_fill > DelayS / ClkPeriod + 2.0) begin
        if (sample_count == 0) begin
          beat = phi_now - phase_back(DelayS / ClkPeriod);
          last_beat_turns = beat;
          ival = AmpFraction * FullScale * $cos(2.0 * Pi * beat) + NoiseLsb * gaussian();
          qval = AmpFraction * FullScale * $sin(2.0 * Pi * beat) + NoiseLsb * gaussian();
          pipe_due.push_back(clk_count + AdcLatency);
          pipe_i.push_back(quantize(ival));
          pipe_q.push_back(quantize(qval));
        end
        sample_count = (sample_count + 1) % SamplePeriod;
      end
      enable_q = enable_i;

      // Present a converted sample for one clock
      if (pipe_due.size() > 0 && pipe_due[0] == clk_count) begin
        valid_o <= 1'b1;
        i_o <= pipe_i.pop_front();
        q_o <= pipe_q.pop_front();
        void'(pipe_due.pop_front());
      end else begin
        valid_o <= 1'b0;
      end
    end
  end

endmodule
