// Delay-line beat model

// The beat phase is the RF phase difference across a delay line of DelayS
// seconds. It is sampled every 12 clocks while enable_i is high, turned into
// I and Q of AmpFraction of full scale, given Gaussian noise of NoiseLsb rms
// per component from a fixed-seed generator, quantized to 16 bits and
// presented AdcLatency clocks after the sampling edge.
//
// Defaults and the firmware settings derived from them
//
//   delay line                   2.5 ns at RF (1.2 clocks)
//   amplitude                    0.5 of full scale (16384 LSB)
//   noise                        3 LSB rms on I and on Q
//   ADC latency                  8 clocks, plus one clock to the monitor
//   MON_LATENCY, sampling phase  3 + 0/16 at phases 0 and 2, 4 + 13/16 at 1
//   CAL_SCALE                    10.0 table LSB per phase LSB (2560)
//   CAL_BEAT_NOM at 0x266666     245.76 phase LSB per PFD cycle (16106125)
//
// The sampling phase is the number of clocks from a PFD edge to the sampling
// edge. The PLL model steps its RF at each PFD edge, so the RF is a staircase
// with one level per PFD cycle. A sample measures the mean RF over the delay
// line, the DelayS before its sampling edge, and at phase 1 that window holds
// 0.2 clock of the previous level. mon_latency_at() derives the MON_LATENCY
// setting of a sampling phase from this timing, and mon_latency() is the
// whole-cycle figure that ignores it.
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
  localparam real PfdClocks = ClkHz / RefHz;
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

  // Offset added to I, which a test sets to move the beat circle over the origin
  real                i_offset = 0.0;

  // Derived firmware settings, MON_LATENCY in whole PFD cycles from the
  // centre of the delay line
  function automatic int unsigned mon_latency();
    real clocks;
    clocks = real'(AdcLatency) + 1.0 + DelayS / (2.0 * ClkPeriod);
    return int'($floor(clocks * RefHz / ClkHz + 0.5));
  endfunction

  // Mean staircase level over the clocks t_end - width to t_end, where level j
  // holds from the PFD edge at clock j x PfdClocks to the next one
  function automatic real mean_level(input real t_end, input real width);
    real t;
    real sum;
    t   = t_end - width;
    sum = 0.0;
    while (t < t_end) begin
      real level;
      real seg_end;
      level   = $floor(t / PfdClocks);
      seg_end = (level + 1.0) * PfdClocks;
      if (seg_end > t_end) seg_end = t_end;
      sum += level * (seg_end - t);
      t = seg_end;
    end
    return sum / width;
  endfunction

  // Delay in PFD cycles from the RF level a sample measures to its ramp index.
  // The sample is taken phase clocks after a PFD edge, and valid_o is high in
  // the clock that starts AdcLatency clocks later. The monitor counts the
  // sample in the PFD cycle of that clock. At phase 0 the edge that samples
  // valid_o is the next PFD edge, so this counts it one cycle earlier than
  // the edge would. At phase 2 both readings give the same cycle.
  function automatic real delay_cycles(input int unsigned phase);
    real index;
    index = $floor(real'(phase + AdcLatency) / PfdClocks);
    return index - mean_level(real'(phase), DelayS / ClkPeriod);
  endfunction

  // Delay that a MON_LATENCY value programs, cycles less fraction / 16
  function automatic real setting_cycles(input int unsigned setting);
    return real'(setting & 32'hFF) - real'((setting >> 8) & 32'hF) / 16.0;
  endfunction

  // MON_LATENCY for a sampling phase, fraction in bits 11:8 and cycles in 7:0,
  // the delay rounded to a sixteenth of a PFD cycle
  function automatic int unsigned mon_latency_at(input int unsigned phase);
    real delay;
    int unsigned cycles;
    int unsigned fraction;
    delay = delay_cycles(phase % int'(PfdClocks));
    cycles = int'($ceil(delay - 1.0e-9));
    fraction = int'($floor(16.0 * (real'(cycles) - delay) + 0.5));
    if (fraction >= 16) begin
      cycles   = cycles - 1;
      fraction = 0;
    end
    return (fraction << 8) | cycles;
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
          ival = AmpFraction * FullScale * $cos(2.0 * Pi * beat) + i_offset + NoiseLsb * gaussian();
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
