// Radar scene for the interference block

package imf_ifm_scene_pkg;

  import imf_ifm_pkg::*;

  localparam real Pi = 3.14159265358979323846;

  // Beat of the targets, in LSB of the 16-bit samples
  localparam int unsigned NumTargets = 3;
  localparam real BeatRms = 2000.0;
  localparam real TargetLevelDb[NumTargets] = '{0.0, -3.0, -6.0};
  localparam real TargetFreqLow = 0.04;
  localparam real TargetFreqHigh = 0.36;
  localparam real TargetSpacing = 0.04;
  localparam real MaxAngle = 60.0;

  // Receiver noise, 14 dB below the beat. A quieter receiver lets the targets'
  // own leakage through the zeroed gap set the floor, so that no repair could
  // come within 3 dB of the clean window.
  localparam real NoiseRms = 400.0;

  // Interferer
  // The IF low-pass passes a flat band up to IfFlat of its edge IfEdge (both
  // in cycles per set) and rolls off as a raised cosine to the edge. A burst
  // runs while the two chirps are within IfEdge of each other.
  localparam real IfEdge = 0.45;
  localparam real IfFlat = 0.8;
  localparam real BurstPeakDb = 20.0;
  localparam int unsigned BurstMinSets = 24;
  localparam int unsigned BurstMaxSets = 48;

  // Rails
  localparam int SampleMax = 32767;
  localparam int SampleMin = -32768;

  typedef logic [SetW-1:0] set_t;
  typedef int sample_row_t[NumStreams];
  typedef real real_row_t[NumStreams];

  // Sample of stream s in a set
  function automatic int stream_sample(set_t data, int unsigned s);
    return int'($signed(data[s*SampleW+:SampleW]));
  endfunction

  // Round, then clip at the rails
  function automatic int quantize(real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > real'(SampleMax)) return SampleMax;
    if (rounded < real'(SampleMin)) return SampleMin;
    return int'(rounded);
  endfunction

  function automatic set_t pack_row(sample_row_t row);
    set_t data;
    for (int s = 0; s < NumStreams; s++) data[s*SampleW+:SampleW] = SampleW'(row[s]);
    return data;
  endfunction

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Uniform draws from the thread generator, which draw() seeds
  function automatic real uniform();
    return (real'($urandom()) + 0.5) / 4294967296.0;
  endfunction

  function automatic real uniform_range(real low, real high);
    return low + (high - low) * uniform();
  endfunction

  // Mix a seed and an index into one generator seed
  function automatic int unsigned mix_seed(int unsigned seed, int unsigned index);
    int unsigned value;
    value = seed * 32'h9E37_79B9 ^ (index + 32'h7F4A_7C15) * 32'h85EB_CA6B;
    value ^= value >> 15;
    value *= 32'hC2B2_AE35;
    value ^= value >> 13;
    return value;
  endfunction

  class imf_ifm_scene;
    int unsigned seed;
    int unsigned sets;
    real noise_rms;
    real burst_peak;

    // Targets, fixed for the scene
    real target_freq[NumTargets];
    real target_amp[NumTargets];
    real target_step[NumTargets];

    // Window drawn last, in double precision
    int unsigned window;
    real clean[][NumStreams];
    real interference[][NumStreams];
    int unsigned burst_first;
    int unsigned burst_last;
    int unsigned burst_sets;
    real burst_rate;
    real burst_centre;

    // Gaussian pair kept from the last Box-Muller draw
    local real spare;
    local bit spare_valid;

    function new(int unsigned scene_seed, int unsigned window_sets);
      real power;
      real angle;
      bit  placed;
      seed = scene_seed;
      sets = window_sets;
      noise_rms = NoiseRms;
      burst_peak = BeatRms * $pow(10.0, BurstPeakDb / 20.0);
      void'($urandom(mix_seed(seed, 32'hFFFF_FFFF)));

      // Draw the target frequencies apart from each other
      for (int j = 0; j < NumTargets; j++) begin
        placed = 1'b0;
        while (!placed) begin
          target_freq[j] = uniform_range(TargetFreqLow, TargetFreqHigh);
          placed = 1'b1;
          for (int i = 0; i < j; i++) begin
            if (magnitude(target_freq[j] - target_freq[i]) < TargetSpacing) placed = 1'b0;
          end
        end
      end

      // Scale the levels to the beat rms and draw the arrival angles
      power = 0.0;
      for (int j = 0; j < NumTargets; j++) power += $pow(10.0, TargetLevelDb[j] / 10.0) / 2.0;
      for (int j = 0; j < NumTargets; j++) begin
        target_amp[j] = BeatRms * $pow(10.0, TargetLevelDb[j] / 20.0) / $sqrt(power);
        angle = uniform_range(-MaxAngle, MaxAngle) * Pi / 180.0;
        target_step[j] = Pi * $sin(angle);
      end
    endfunction

    function real gaussian();
      real radius;
      real theta;
      if (spare_valid) begin
        spare_valid = 1'b0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(uniform()));
      theta = 2.0 * Pi * uniform();
      spare = radius * $sin(theta);
      spare_valid = 1'b1;
      return radius * $cos(theta);
    endfunction

    // Gain of the IF low-pass at an instantaneous beat frequency
    function real if_gain(real freq);
      real edge_flat;
      real offset;
      offset = magnitude(freq);
      edge_flat = IfFlat * IfEdge;
      if (offset >= IfEdge) return 0.0;
      if (offset <= edge_flat) return 1.0;
      return 0.5 * (1.0 + $cos(Pi * (offset - edge_flat) / (IfEdge - edge_flat)));
    endfunction

    // Draw window index of the scene, clean part and interference part
    function void draw(int unsigned index);
      real phase[NumTargets];
      real burst_phase;
      real burst_step;
      real offset;
      real value;
      bit in_burst;
      window = index;
      spare_valid = 1'b0;
      void'($urandom(mix_seed(seed, index)));
      clean = new[sets];
      interference = new[sets];

      // Draw the target phases of this chirp
      for (int j = 0; j < NumTargets; j++) phase[j] = uniform_range(0.0, 2.0 * Pi);

      // Draw the burst, whole inside the middle half of the window
      burst_sets = BurstMinSets + $urandom_range(BurstMaxSets - BurstMinSets);
      burst_rate = 2.0 * IfEdge / real'(burst_sets);
      if ($urandom_range(1) != 0) burst_rate = -burst_rate;
      burst_centre = uniform_range(real'(sets) / 4.0, 3.0 * real'(sets) / 4.0);
      burst_phase  = uniform_range(0.0, 2.0 * Pi);
      burst_step   = Pi * $sin(uniform_range(-MaxAngle, MaxAngle) * Pi / 180.0);
      burst_first  = sets;
      burst_last   = 0;

      // Sum the targets and the receiver noise
      for (int n = 0; n < sets; n++) begin
        for (int s = 0; s < NumStreams; s++) begin
          value = noise_rms * gaussian();
          for (int j = 0; j < NumTargets; j++) begin
            value += target_amp[j] *
                $cos(2.0 * Pi * target_freq[j] * n + phase[j] + s * target_step[j]);
          end
          clean[n][s] = value;
        end
      end

      // Sweep the interferer's beat through the IF band
      for (int n = 0; n < sets; n++) begin
        offset   = real'(n) - burst_centre;
        in_burst = if_gain(burst_rate * offset) > 0.0;
        for (int s = 0; s < NumStreams; s++) begin
          interference[n][s] = burst_peak * if_gain(burst_rate * offset) *
              $cos(Pi * burst_rate * offset * offset + burst_phase + s * burst_step);
        end
        if (in_burst && n < burst_first) burst_first = n;
        if (in_burst) burst_last = n;
      end
    endfunction

    // Sets of the window drawn last, quantized
    function set_t clean_set(int unsigned n);
      sample_row_t row;
      for (int s = 0; s < NumStreams; s++) begin
        row[s] = quantize(clean[n][s]);
      end
      return pack_row(row);
    endfunction

    function set_t interfered_set(int unsigned n);
      sample_row_t row;
      for (int s = 0; s < NumStreams; s++) begin
        row[s] = quantize(clean[n][s] + interference[n][s]);
      end
      return pack_row(row);
    endfunction

    function void clean_window(ref set_t window_sets[$]);
      window_sets.delete();
      for (int n = 0; n < sets; n++) window_sets.push_back(clean_set(n));
    endfunction

    function void interfered_window(ref set_t window_sets[$]);
      window_sets.delete();
      for (int n = 0; n < sets; n++) window_sets.push_back(interfered_set(n));
    endfunction
  endclass

  // Figures

  // Raised-cosine taper table of the repair
  function automatic int taper_entry(int unsigned i);
    return int'($floor(32768.0 * (1.0 - $cos(Pi * real'(i) / 32.0)) / 2.0 + 0.5));
  endfunction

  // Weights of one window from its widened mask and taper code
  // Two passes give each set the distance to the nearest masked set before
  // and after it, within the window.
  function automatic void repair_weights(input logic [NumStreams-1:0] mask[$],
                                         input int unsigned taper, ref sample_row_t weight[$]);
    int unsigned length;
    int count;
    int last_masked[NumStreams];
    int after[][NumStreams];
    int nearest;
    length = (taper == 0) ? 0 : 1 << (taper - 1);
    count  = mask.size();
    after  = new[count];
    weight.delete();

    // Find the distance to the next masked set
    for (int s = 0; s < NumStreams; s++) last_masked[s] = -1;
    for (int n = count - 1; n >= 0; n--) begin
      for (int s = 0; s < NumStreams; s++) begin
        if (mask[n][s]) last_masked[s] = n;
        after[n][s] = (last_masked[s] < 0) ? -1 : last_masked[s] - n;
      end
    end

    // Take the nearer side and look up the taper
    for (int s = 0; s < NumStreams; s++) last_masked[s] = -1;
    for (int n = 0; n < count; n++) begin
      sample_row_t row;
      for (int s = 0; s < NumStreams; s++) begin
        if (mask[n][s]) last_masked[s] = n;
        nearest = after[n][s];
        if (last_masked[s] >= 0 && (nearest < 0 || n - last_masked[s] < nearest))
          nearest = n - last_masked[s];
        if (nearest == 0) row[s] = 0;
        else if (nearest > 0 && nearest < int'(length)) row[s] = taper_entry(nearest * 32 / length);
        else row[s] = 1 << WeightFracW;
      end
      weight.push_back(row);
    end
  endfunction

  // Apply weights the way the repair does
  function automatic set_t apply_weight(set_t data, sample_row_t weight);
    sample_row_t row;
    longint product;
    for (int s = 0; s < NumStreams; s++) begin
      product = longint'(stream_sample(data, s)) * weight[s] + (longint'(1) << (WeightFracW - 1));
      row[s]  = int'(product >>> WeightFracW);
    end
    return pack_row(row);
  endfunction

  // Energy of a minus b over sets first to last, all streams
  function automatic real energy(set_t a[$], set_t b[$], int unsigned first, int unsigned last);
    real total;
    real delta;
    total = 0.0;
    for (int n = first; n <= last; n++) begin
      for (int s = 0; s < NumStreams; s++) begin
        delta = real'(stream_sample(a[n], s) - stream_sample(b[n], s));
        total += delta * delta;
      end
    end
    return total;
  endfunction

  function automatic real power_db(real value);
    return 10.0 * $log10((value > 1.0e-30) ? value : 1.0e-30);
  endfunction

  // Median range-spectrum floor of a window in dB
  // Each stream is Hann-windowed and transformed over the non-negative range
  // bins, and the median of the magnitudes is taken over bins and streams.
  function automatic real spectrum_floor_db(set_t window_sets[$]);
    int unsigned count;
    real cosine[];
    real sine[];
    real hann[];
    real levels[$];
    real re;
    real im;
    real x;
    count  = window_sets.size();
    cosine = new[count];
    sine   = new[count];
    hann   = new[count];
    for (int n = 0; n < count; n++) begin
      cosine[n] = $cos(2.0 * Pi * n / count);
      sine[n]   = $sin(2.0 * Pi * n / count);
      hann[n]   = 0.5 - 0.5 * $cos(2.0 * Pi * n / count);
    end
    for (int s = 0; s < NumStreams; s++) begin
      for (int k = 0; k <= count / 2; k++) begin
        re = 0.0;
        im = 0.0;
        for (int n = 0; n < count; n++) begin
          x = hann[n] * stream_sample(window_sets[n], s);
          re += x * cosine[(k*n)%count];
          im -= x * sine[(k*n)%count];
        end
        levels.push_back(power_db(re * re + im * im));
      end
    end
    levels.sort();
    if (levels.size() % 2 != 0) return levels[levels.size()/2];
    return (levels[levels.size()/2-1] + levels[levels.size()/2]) / 2.0;
  endfunction

endpackage
