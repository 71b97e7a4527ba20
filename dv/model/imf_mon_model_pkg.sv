// Linearity monitor model

package imf_mon_model_pkg;

  import imf_pkg::*;

  localparam int CordicIterations = 18;
  localparam int CordicGuard = 5;
  localparam int AngleW = BeatPhaseW + CordicGuard;
  localparam longint AngleTurn = longint'(1) << AngleW;
  localparam longint InverseGain = 159_188;
  localparam int InverseGainShift = 14;
  localparam int MagFracW = 7;
  localparam int MaxShift = 6;
  localparam int SlopeModW = 34;
  localparam int UnwrapDelay = 23;
  localparam int EndFlagDelay = 24;
  localparam int OutputDelay = MonPipeLat;

  // Angle constants round(atan(2^-i) x 2^23 / (2 pi))
  localparam longint AngleStep[CordicIterations] = '{
      1048576,
      619011,
      327068,
      166025,
      83335,
      41708,
      20859,
      10430,
      5215,
      2608,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10
  };

  // Output-timeline record of one PFD cycle, as the monitor sees it
  typedef struct {
    bit in_frame;
    bit chirp_start;
    imf_phase_e phase;
    int unsigned profile;
    longint k;
    bit adc;
    longint unsigned serial;
  } imf_mon_rec_t;

  // One monitor result, with the clocks of its arrival and of its hand-over
  typedef struct {
    longint arrive_clk;
    longint out_clk;
    longint arrive_cycle;
    bit accepted;
    bit first;
    bit ended;
    longint slope_err;
    int unsigned phase;
    int unsigned mag;
    int unsigned profile;
    longint k;
    longint k_m;
    bit adc;
    longint unsigned serial;
  } imf_mon_result_t;

  // Sample between arrival and unwrap
  typedef struct {
    longint arrive_clk;
    longint arrive_cycle;
    bit new_chirp;
    int unsigned phase;
    int unsigned mag;
    int unsigned profile;
    longint k;
    longint k_m;
    bit adc;
    longint unsigned serial;
  } imf_mon_taken_t;

  // Sign-extend the low bits of a value
  function automatic longint sign_extend(longint value, int width);
    longint masked;
    masked = value & ((longint'(1) << width) - 1);
    if (masked >= (longint'(1) << (width - 1))) masked -= longint'(1) << width;
    return masked;
  endfunction

  // Leading bits equal to bit 15, less one
  function automatic int redundant_signs(bit [SampleW-1:0] word);
    int count;
    count = 0;
    for (int b = SampleW - 2; b >= 0; b--) begin
      if (word[b] != word[SampleW-1]) break;
      count++;
    end
    return count;
  endfunction

  // Fixed-point CORDIC, stage by stage as the monitor note defines it
  function automatic void cordic(input bit [SampleW-1:0] i_word, input bit [SampleW-1:0] q_word,
                                 output int unsigned phase, output int unsigned mag);
    longint i_value;
    longint q_value;
    longint x;
    longint y;
    longint z;
    longint x_next;
    longint y_next;
    longint scaled;
    int shift;
    i_value = longint'($signed(i_word));
    q_value = longint'($signed(q_word));

    // Fold into the right half-plane
    if (i_value >= 0) begin
      x = i_value;
      y = q_value;
      z = 0;
    end else if (q_value >= 0) begin
      x = q_value;
      y = -i_value;
      z = longint'(1) << 21;
    end else begin
      x = -q_value;
      y = i_value;
      z = 3 * (longint'(1) << 21);
    end
    shift = redundant_signs(i_word);
    if (redundant_signs(q_word) < shift) shift = redundant_signs(q_word);
    if (shift > MaxShift) shift = MaxShift;

    // Normalize
    x = (x <<< CordicGuard) <<< shift;
    y = (y <<< CordicGuard) <<< shift;

    // Rotate toward the x axis
    for (int it = 0; it < CordicIterations; it++) begin
      if (y >= 0) begin
        x_next = x + (y >>> it);
        y_next = y - (x >>> it);
        z = z + AngleStep[it];
      end else begin
        x_next = x - (y >>> it);
        y_next = y + (x >>> it);
        z = z - AngleStep[it];
      end
      x = x_next;
      y = y_next;
      z = z & (AngleTurn - 1);
    end

    // Round the angle, remove the gain and undo the normalization
    phase = int'(((z + (longint'(1) << (CordicGuard - 1))) >>> CordicGuard) &
                  ((longint'(1) << BeatPhaseW) - 1));
    scaled = ((x >>> 2) * InverseGain) >>> InverseGainShift;
    mag = int'((scaled + (longint'(1) << (MagFracW - 1 + shift))) >>> (MagFracW + shift));
  endfunction

  class imf_mon_model;

    // Settings, updated by the bench as register writes complete
    bit cal_en;
    int unsigned cal_profile;
    longint beat_nom;
    int unsigned min_mag;
    int unsigned max_gap;
    int unsigned latency;

    // Arrival state
    longint last_valid_clk;
    bit any_valid;
    bit any_taken;
    longint unsigned taken_serial;

    // Unwrap state of the current chirp
    bit has_last;
    int unsigned last_phase;
    longint last_pos;
    int unsigned run;
    bit chirp_ended;

    // Samples in flight and results ready for the engine
    imf_mon_taken_t pipe[$];
    imf_mon_result_t results[$];
    longint flag_clks[$];
    longint flag_clk;

    // Counts
    longint unsigned spacing_flags;
    longint unsigned taken;
    longint unsigned accepted;
    longint unsigned rejected;
    longint unsigned ends;

    // Last closed run of rejections, ended by an accepted sample or by the chirp end
    longint unsigned runs_closed;
    int unsigned last_run;
    bit last_run_ended;
    longint unsigned run_lengths[int unsigned];

    function new();
      reset();
    endfunction

    function void reset();
      cal_en = 0;
      cal_profile = 0;
      beat_nom = 0;
      min_mag = 512;
      max_gap = 8;
      latency = 0;
      last_valid_clk = 0;
      any_valid = 0;
      any_taken = 0;
      taken_serial = 0;
      has_last = 0;
      last_phase = 0;
      last_pos = 0;
      run = 0;
      chirp_ended = 0;
      pipe.delete();
      results.delete();
      flag_clks.delete();
      flag_clk = -1000;
      spacing_flags = 0;
      taken = 0;
      accepted = 0;
      rejected = 0;
      ends = 0;
      runs_closed = 0;
      last_run = 0;
      last_run_ended = 0;
      run_lengths.delete();
    endfunction

    // Strobe sampled at clock clk, arriving in the output cycle of record rec
    function void strobe(longint clk, longint cycle, imf_mon_rec_t rec, bit [SampleW-1:0] i_word,
                         bit [SampleW-1:0] q_word);
      imf_mon_taken_t s;
      bit spaced;

      // Check the spacing against every earlier strobe
      spaced = !any_valid || (clk - last_valid_clk >= SamplePeriod);
      any_valid = 1;
      last_valid_clk = clk;
      if (!spaced) begin
        spacing_flags++;
        flag_clks.push_back(clk + 1);
        return;
      end

      // Take an eligible sample with its tags
      if (!cal_en || !rec.in_frame || rec.profile != cal_profile ||
          !(rec.phase inside {PhaseIdle, PhaseRamp}))
        return;
      s.arrive_clk = clk;
      s.arrive_cycle = cycle;
      s.new_chirp = !any_taken || rec.serial != taken_serial;
      any_taken = 1;
      taken_serial = rec.serial;
      s.profile = rec.profile;
      s.k = rec.k;
      s.k_m = rec.k - longint'(latency);
      s.adc = rec.adc;
      s.serial = rec.serial;
      cordic(i_word, q_word, s.phase, s.mag);
      pipe.push_back(s);
      taken++;
    endfunction

    // Unwrap the samples due at this clock, with the settings that hold before it
    function void clock(longint clk);
      while (pipe.size() > 0 && pipe[0].arrive_clk + UnwrapDelay <= clk)
        unwrap(pipe.pop_front());
    endfunction

    function void unwrap(imf_mon_taken_t s);
      imf_mon_result_t r;
      longint pos;
      longint n;
      longint v;
      r.arrive_clk = s.arrive_clk;
      r.out_clk = s.arrive_clk + OutputDelay;
      r.arrive_cycle = s.arrive_cycle;
      r.phase = s.phase;
      r.mag = s.mag;
      r.profile = s.profile;
      r.k = s.k;
      r.k_m = s.k_m;
      r.adc = s.adc;
      r.serial = s.serial;
      r.accepted = 0;
      r.first = 0;
      r.ended = 0;
      r.slope_err = 0;

      // Clear the chirp state at a new chirp
      if (s.new_chirp) begin
        has_last = 0;
        run = 0;
        chirp_ended = 0;
      end
      pos = (s.k_m > 0) ? s.k_m : 0;

      // Reject, end or accept
      if (chirp_ended) begin
        r.ended = 1;
      end else if (s.mag < min_mag) begin
        run++;
        rejected++;
        if (run > max_gap) begin
          close_run(1'b1);
          chirp_ended = 1;
          r.ended = 1;
          ends++;
          flag_clks.push_back(s.arrive_clk + EndFlagDelay);
        end
      end else begin
        r.accepted = 1;
        r.first = !has_last;
        accepted++;
        if (has_last) begin
          n = pos - last_pos;
          v = ((longint'(s.phase) - longint'(last_phase)) <<< 16) - n * beat_nom;
          v = sign_extend(v, SlopeModW);
          r.slope_err = v >>> SlopeErrFracW;
        end
        has_last = 1;
        last_phase = s.phase;
        last_pos = pos;
        if (run > 0) close_run(1'b0);
        run = 0;
      end
      results.push_back(r);
    endfunction

    function void close_run(bit ended);
      runs_closed++;
      last_run = run;
      last_run_ended = ended;
      if (!ended) run_lengths[run] = run_lengths.exists(run) ? run_lengths[run] + 1 : 1;
    endfunction

    // A monitor flag pulse close to this clock, either side
    function bit flag_near(longint clk, int slack);
      if (clk <= flag_clk + slack) return 1;
      foreach (flag_clks[n]) if (flag_clks[n] <= clk + slack) return 1;
      return 0;
    endfunction

    // Monitor flag pulses due by this clock
    function int unsigned flags_due(longint clk);
      int unsigned count;
      count = 0;
      for (int n = flag_clks.size() - 1; n >= 0; n--) begin
        if (flag_clks[n] <= clk) begin
          flag_clks.delete(n);
          flag_clk = clk;
          count++;
        end
      end
      return count;
    endfunction

  endclass

endpackage
