// Cascade radar scene

package imf_cpc_scene_pkg;

  import imf_cpc_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam real TwoPi = 2.0 * Pi;
  localparam real PhaseTurn = 262144.0;

  // Radar
  localparam real SpeedOfLight = 299792458.0;
  localparam real CarrierHz = 77.0e9;
  localparam real Lambda = SpeedOfLight / CarrierHz;
  localparam real SlopeHzPerS = 60.0e12;
  localparam real SetRateHz = 40.0e6;
  localparam int unsigned ClocksPerSet = 12;
  localparam real ChirpPeriodS = 46.0e-6;
  localparam real AdcStartS = 4.0e-6;
  localparam int unsigned ChirpsPerFrame = CpcTx + 1;

  // Windows: every window has WindowSets sets, of which sets SceneSkip to
  // SceneSkip + SceneLen - 1 are measured
  localparam int unsigned SceneSkip = 32;
  localparam int unsigned SceneLen = 1024;
  localparam int unsigned WindowSets = SceneSkip + SceneLen + 32;

  // Reflectors: the calibration target and a weaker one behind it
  localparam int unsigned NumReflectors = 2;
  localparam real ReflectorRange[NumReflectors] = '{5.0, 12.0};
  localparam real ReflectorAzimuthDeg[NumReflectors] = '{8.0, -25.0};
  localparam real ReflectorLevelDb[NumReflectors] = '{0.0, -10.0};
  localparam real BeatRms = 2000.0;
  localparam real SnrDb = 20.0;

  // A clipping stream is this much louder than the others
  localparam real ClipGain = 16.0;

  // Rails of the 16-bit samples
  localparam int SampleMax = 32767;
  localparam int SampleMin = -32768;

  typedef logic [CpcSetW-1:0] set_t;
  typedef logic [CpcPhaseW-1:0] phase_t;

  // Convert radians to the engine's phase unit, 2^18 to the turn
  function automatic phase_t to_phase(real radians);
    real turns;
    longint value;
    turns = radians / TwoPi;
    value = longint'($floor(turns * PhaseTurn + 0.5));
    return phase_t'(value);
  endfunction

  // Signed wrapped value of an 18-bit phase, in degrees
  function automatic real phase_degrees(phase_t value);
    int signed_value;
    signed_value = int'($signed(value));
    return real'(signed_value) * 360.0 / PhaseTurn;
  endfunction

  // Wrap radians into -pi to pi
  function automatic real wrap_radians(real value);
    return value - TwoPi * $floor((value + Pi) / TwoPi);
  endfunction

  // Round, then clip at the rails
  function automatic int quantize(real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > real'(SampleMax)) return SampleMax;
    if (rounded < real'(SampleMin)) return SampleMin;
    return int'(rounded);
  endfunction

  // Engine tables
  function automatic int cos_table(int unsigned index);
    return int'($floor(32767.0 * $cos(TwoPi * real'(index) / 1024.0) + 0.5));
  endfunction

  function automatic int sin_table(int unsigned index);
    return int'($floor(32767.0 * $sin(TwoPi * real'(index) / 1024.0) + 0.5));
  endfunction

  function automatic int hann_table(int unsigned index);
    int value;
    value = int'($floor(32768.0 * (1.0 - $cos(TwoPi * real'(index) / 1024.0)) + 0.5));
    return (value > 65535) ? 65535 : value;
  endfunction

  // Beat of a reflector at a range, and the NCO word that follows it
  function automatic real beat_hz(real range);
    return SlopeHzPerS * 2.0 * range / SpeedOfLight;
  endfunction

  function automatic logic [CpcNcoW-1:0] freq_word();
    return CpcNcoW'(longint'($floor(4294967296.0 * beat_hz(ReflectorRange[0]) / SetRateHz + 0.5)));
  endfunction

  function automatic logic [CpcNcoW-1:0] win_step_word();
    return CpcNcoW'(longint'($floor(4294967296.0 / real'(SceneLen) + 0.5)));
  endfunction

  class imf_cpc_scene;
    int unsigned seed;

    // Options
    bit down;
    int dead_chip;
    int dead_rx;
    int clip_rx;
    real speed;
    real noise_gain;

    // Phases in radians, as they enter the beat of an up-chirp
    real tx_path[CpcTx];
    real rx_path[CpcRx];
    real lo[CpcChips];

    // Transmitted codes of the current frame and the frame's number
    logic [CpcCodesW-1:0] codes;
    int unsigned frame;

    // Antenna positions along the array in metres
    real tx_x[CpcTx];
    real rx_x[CpcRx];

    // Reference table and target magnitude, per chirp direction
    phase_t ref_table[2][CpcChannels];
    real ref_magnitude[2];
    bit ref_ready[2];

    local longint unsigned phase_state;
    local longint unsigned noise_state;
    local real spare;
    local bit spare_valid;
    local int ref_c[SceneLen];
    local int ref_s[SceneLen];

    function new(int unsigned scene_seed);
      seed = scene_seed;
      phase_state = 64'h5DEE_CE66_D1CE_4E5B ^ {32'd0, scene_seed};
      noise_state = 64'hA076_1D64_78BD_642F ^ {scene_seed, 32'd0};
      down = 1'b0;
      dead_chip = -1;
      dead_rx = -1;
      clip_rx = -1;
      speed = 0.0;
      noise_gain = 1.0;
      codes = '0;
      frame = 0;
      ref_ready = '{1'b0, 1'b0};

      // Place the transmitters two wavelengths apart and the receivers half
      // a wavelength apart, both centred on the origin
      for (int t = 0; t < CpcTx; t++) tx_x[t] = (real'(t) - 7.5) * 2.0 * Lambda;
      for (int r = 0; r < CpcRx; r++) rx_x[r] = (real'(r) - 7.5) * 0.5 * Lambda;

      // Build the reference per set of a measured window
      for (int m = 0; m < SceneLen; m++) begin
        longint unsigned nco;
        longint unsigned win;
        int unsigned p;
        int unsigned i;
        nco = (longint'(m) * longint'(freq_word())) & 64'hFFFF_FFFF;
        win = (longint'(m) * longint'(win_step_word())) & 64'hFFFF_FFFF;
        p = int'(nco >> 22);
        i = int'(win >> 22);
        ref_c[m] = int'((longint'(cos_table(p)) * longint'(hann_table(i))) >>> 16);
        ref_s[m] = int'((longint'(sin_table(p)) * longint'(hann_table(i))) >>> 16);
      end

      draw_phases();
    endfunction

    // Generators
    local function longint unsigned next(ref longint unsigned state);
      longint unsigned z;
      state += 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    local function real uniform(ref longint unsigned state);
      return (real'(next(state) >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    local function real gaussian();
      real radius;
      real theta;
      if (spare_valid) begin
        spare_valid = 1'b0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(uniform(noise_state)));
      theta = TwoPi * uniform(noise_state);
      spare = radius * $sin(theta);
      spare_valid = 1'b1;
      return radius * $cos(theta);
    endfunction

    // Draw new transmitter, receiver and LO phases
    function void draw_phases();
      for (int t = 0; t < CpcTx; t++) tx_path[t] = TwoPi * uniform(phase_state);
      for (int r = 0; r < CpcRx; r++) rx_path[r] = TwoPi * uniform(phase_state);
      for (int k = 0; k < CpcChips; k++) lo[k] = TwoPi * uniform(phase_state);
    endfunction

    // Step the LO phase of one transceiver
    function void step_lo(int unsigned chip, real degrees);
      lo[chip] += degrees * Pi / 180.0;
    endfunction

    function int unsigned code(int unsigned t);
      return int'(codes[t*CpcCodeW+:CpcCodeW]);
    endfunction

    function real sign();
      return down ? -1.0 : 1.0;
    endfunction

    // Transmitter and receiver sides of the beat phase without the geometry
    // The LO of a transceiver adds to its transmitters and subtracts from its
    // receivers, and the code turns the transmitter's phase shifter.
    function real tx_side(int unsigned t, bit with_code);
      real value;
      value = tx_path[t] + lo[t/CpcPerChip];
      if (with_code) value += TwoPi * real'(code(t)) / 256.0;
      return value;
    endfunction

    function real rx_side(int unsigned r);
      return rx_path[r] - lo[r/CpcPerChip];
    endfunction

    // Round-trip delay of channel (t, r) to reflector j at time s of the run
    function real delay(int unsigned t, int unsigned r, int unsigned j, real time_s);
      real range;
      real azimuth;
      real px;
      real py;
      real tx_distance;
      real rx_distance;
      range = ReflectorRange[j] + ((j == 0) ? speed * time_s : 0.0);
      azimuth = ReflectorAzimuthDeg[j] * Pi / 180.0;
      px = range * $sin(azimuth);
      py = range * $cos(azimuth);
      tx_distance = $sqrt((px - tx_x[t]) ** 2 + py ** 2);
      rx_distance = $sqrt((px - rx_x[r]) ** 2 + py ** 2);
      return (tx_distance + rx_distance) / SpeedOfLight;
    endfunction

    // Start time of chirp k of the current frame
    function real chirp_time(int unsigned chirp);
      return real'(frame * ChirpsPerFrame + chirp) * ChirpPeriodS;
    endfunction

    function real amplitude(int unsigned j);
      return BeatRms * $sqrt(2.0) * $pow(10.0, ReflectorLevelDb[j] / 20.0);
    endfunction

    function real noise_rms();
      return noise_gain * BeatRms * $pow(10.0, -SnrDb / 20.0);
    endfunction

    // Samples of one window of transmitter t sent as chirp k of the frame
    // The beat of a down-chirp has a negative frequency, so its real samples
    // carry every phase with the opposite sign.
    function void window(int unsigned t, int unsigned chirp, ref set_t sets[$]);
      real re[CpcRx][NumReflectors];
      real im[CpcRx][NumReflectors];
      real step_re[CpcRx][NumReflectors];
      real step_im[CpcRx][NumReflectors];
      real gain[CpcRx];
      real time_s;
      real value;
      real next_re;
      bit tx_alive;
      set_t data;
      sets.delete();
      spare_valid = 1'b0;
      time_s = chirp_time(chirp);
      tx_alive = (dead_chip < 0) || (int'(t / CpcPerChip) != dead_chip);

      // Start phasor and rotation per receiver and reflector
      for (int r = 0; r < CpcRx; r++) begin
        bit rx_alive;
        rx_alive = ((dead_chip < 0) || (int'(r / CpcPerChip) != dead_chip)) && (dead_rx != r);
        gain[r]  = (clip_rx == r) ? ClipGain : 1.0;
        for (int j = 0; j < NumReflectors; j++) begin
          real tau;
          real omega;
          real start;
          real level;
          tau = delay(t, r, j, time_s);
          omega = TwoPi * SlopeHzPerS * tau / SetRateHz;
          start = TwoPi * SlopeHzPerS * tau * AdcStartS +
              sign() * (TwoPi * CarrierHz * tau + tx_side(t, 1'b1) + rx_side(r));
          level = (tx_alive && rx_alive) ? amplitude(j) : 0.0;
          re[r][j] = level * $cos(start);
          im[r][j] = level * $sin(start);
          step_re[r][j] = $cos(omega);
          step_im[r][j] = $sin(omega);
        end
      end

      // Sum reflectors and noise set by set
      for (int n = 0; n < WindowSets; n++) begin
        for (int r = 0; r < CpcRx; r++) begin
          value = noise_rms() * gaussian();
          for (int j = 0; j < NumReflectors; j++) begin
            value += re[r][j];
            next_re  = re[r][j] * step_re[r][j] - im[r][j] * step_im[r][j];
            im[r][j] = re[r][j] * step_im[r][j] + im[r][j] * step_re[r][j];
            re[r][j] = next_re;
          end
          data[r*CpcSampleW+:CpcSampleW] = CpcSampleW'(quantize(gain[r] * value));
        end
        sets.push_back(data);
      end
    endfunction

    // Reference table: the angle that the engine's correlation gives for the
    // calibration target alone, still and with every other phase zero
    function void build_ref();
      int unsigned d;
      d = down ? 1 : 0;
      ref_magnitude[d] = 0.0;
      for (int t = 0; t < CpcTx; t++) begin
        for (int r = 0; r < CpcRx; r++) begin
          real tau;
          real omega;
          real start;
          real sum_i;
          real sum_q;
          real x;
          tau   = delay(t, r, 0, 0.0);
          omega = TwoPi * SlopeHzPerS * tau / SetRateHz;
          start = TwoPi * SlopeHzPerS * tau * AdcStartS + sign() * TwoPi * CarrierHz * tau;
          sum_i = 0.0;
          sum_q = 0.0;
          for (int m = 0; m < SceneLen; m++) begin
            x = amplitude(0) * $cos(start + omega * real'(SceneSkip + m));
            sum_i += x * real'(ref_c[m]);
            sum_q -= x * real'(ref_s[m]);
          end
          ref_table[d][CpcRx*t+r] = to_phase($atan2(sum_q, sum_i));
          ref_magnitude[d] += $sqrt(sum_i * sum_i + sum_q * sum_q) / real'(CpcChannels);
        end
      end
      ref_ready[d] = 1'b1;
    endfunction

    function phase_t ref_phase(int unsigned t, int unsigned r);
      int unsigned d;
      d = down ? 1 : 0;
      if (!ref_ready[d]) build_ref();
      return ref_table[d][CpcRx*t+r];
    endfunction

    // MAG_MIN for a quarter of the target's magnitude
    function logic [CpcMagMinW-1:0] mag_min();
      int unsigned d;
      d = down ? 1 : 0;
      if (!ref_ready[d]) build_ref();
      return CpcMagMinW'(longint'($floor(ref_magnitude[d] / 4.0 / 65536.0)));
    endfunction

    // Truth of the estimates in the engine's convention
    // Receiver r relative to ref_rx, and transmitter t relative to ref_tx
    // with the codes of the frame; applied codes are then taken off with the
    // run's sign.
    function phase_t truth_rx(int unsigned r, int unsigned ref_rx);
      return to_phase(sign() * (rx_side(r) - rx_side(ref_rx)));
    endfunction

    function phase_t truth_tx(int unsigned t, int unsigned ref_tx, bit tx_applied, bit tx_sign);
      phase_t value;
      value = to_phase(sign() * (tx_side(t, 1'b1) - tx_side(ref_tx, 1'b1)));
      if (tx_applied) begin
        if (tx_sign) value = value + phase_t'(code(t) << CpcCodeLsb);
        else value = value - phase_t'(code(t) << CpcCodeLsb);
      end
      return value;
    endfunction

    // Phase of channel (t, r) after the transmitted codes and the receiver
    // correction, without the geometry, in radians
    function real corrected(int unsigned t, int unsigned r, logic [CpcRxPhasesW-1:0] rx_phase);
      real rx_correction;
      rx_correction = TwoPi * real'(rx_phase[r*CpcPhaseW+:CpcPhaseW]) / PhaseTurn;
      return sign() * (tx_side(t, 1'b1) + rx_side(r)) + rx_correction;
    endfunction

    // RMS phase error over the live virtual channels in degrees, after
    // taking off the common phase (their circular mean)
    function real rms_error(logic [CpcRxPhasesW-1:0] rx_phase);
      real sum_re;
      real sum_im;
      real common;
      real square;
      real error;
      int unsigned count;
      sum_re = 0.0;
      sum_im = 0.0;
      square = 0.0;
      count  = 0;
      for (int t = 0; t < CpcTx; t++) begin
        for (int r = 0; r < CpcRx; r++) begin
          if (!live(t, r)) continue;
          sum_re += $cos(corrected(t, r, rx_phase));
          sum_im += $sin(corrected(t, r, rx_phase));
        end
      end
      common = $atan2(sum_im, sum_re);
      for (int t = 0; t < CpcTx; t++) begin
        for (int r = 0; r < CpcRx; r++) begin
          if (!live(t, r)) continue;
          error = wrap_radians(corrected(t, r, rx_phase) - common) * 180.0 / Pi;
          square += error * error;
          count++;
        end
      end
      return (count == 0) ? 0.0 : $sqrt(square / real'(count));
    endfunction

    function bit live(int unsigned t, int unsigned r);
      if (dead_rx == r) return 1'b0;
      if (dead_chip < 0) return 1'b1;
      return (int'(t / CpcPerChip) != dead_chip) && (int'(r / CpcPerChip) != dead_chip);
    endfunction
  endclass

endpackage
