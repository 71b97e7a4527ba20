// Calibration engine model

package imf_cal_model_pkg;

  import imf_pkg::*;

  localparam longint TableMax = (longint'(1) << (PdW - 1)) - 1;
  localparam longint TableMin = -(longint'(1) << (PdW - 1));
  localparam longint ErrorMax = (longint'(1) << 19) - 1;
  localparam longint NodeMax = (longint'(1) << (CalAccW - 1)) - 1;
  localparam longint NodeMin = -(longint'(1) << (CalAccW - 1));
  localparam longint SquareMax = (longint'(1) << 48) - 1;
  localparam longint CountMax = (longint'(1) << 24) - 1;
  localparam longint RmsMax = (longint'(1) << CalRmsW) - 1;
  localparam longint MeanMax = (longint'(1) << (CalMeanW - 1)) - 1;
  localparam longint MeanMin = -(longint'(1) << (CalMeanW - 1));
  localparam longint PositionEnd = longint'(PdEntries - 1) << PdPosFracW;
  localparam int IntervalLen = 128;

  // Earliest report of an update after the K-th ramp end, in clocks
  localparam int CalUpdateEarliest = 355;
  localparam int IntervalFull = 32;

  // Outcome of a pass
  typedef enum int {
    CalPassDiscarded,
    CalPassUpdated,
    CalPassDiverged,
    CalPassFrozen
  } imf_cal_pass_e;

  // Settings of the engine, register values as written
  typedef struct {
    bit          en;
    bit          freeze;
    int unsigned profile;
    int unsigned mu;
    int unsigned chirps;
    int          scale;
    int          beat_nom;
    int unsigned conv_thr;
    int unsigned min_samples;
    int unsigned advance;
    int unsigned latency;
    int unsigned latency_frac;
    longint      pd_step;
  } imf_cal_model_cfg_t;

  // One monitor result with the tags of its arrival cycle
  typedef struct {
    int     chirp;
    int     k;
    bit     adc;
    bit     accepted;
    bit     first;
    longint slope_err;
  } imf_cal_sample_t;

  // Reported fields, as CAL_STATUS, CAL_RMS, CAL_MEAN and CAL_PASSES show them
  typedef struct {
    bit          busy;
    bit          stopped;
    bit          prev_valid;
    int unsigned result;
    int unsigned passes;
    longint      rms;
    longint      mean;
  } imf_cal_model_status_t;

  // One finished pass
  typedef struct {
    imf_cal_pass_e result;
    int unsigned   profile;
    longint        rms;
    longint        mean;
    bit            converged;
    bit            diverged;
    bit            prev_valid;
    bit            swap;
    int unsigned   passes;
    longint        count;
    longint        square_sum;
    longint        slope_count;
    longint        slope_sum;
    longint        accepted;
    int            words[PdEntries];
  } imf_cal_pass_t;

  // Floor of a / b for b > 0
  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if (a % b != 0 && a < 0) q--;
    return q;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Sign-extend the low bits of a value
  function automatic longint wrap(longint value, int unsigned bits);
    longint mask;
    longint low;
    mask = (longint'(1) << bits) - 1;
    low  = value & mask;
    if (low[bits-1]) low = low - (longint'(1) << bits);
    return low;
  endfunction

  function automatic longint isqrt(longint value);
    longint root;
    root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  class imf_cal_model;

    typedef enum int {
      StateOff,
      StateCount,
      StateEnding,
      StateWaitSwap,
      StateStopped
    } state_e;

    imf_cal_model_cfg_t    cfg;
    imf_cal_model_status_t status;
    state_e                state;
    longint                prev_rms;

    // Pass accumulators
    int                    started                [$];
    bit                    pass_full;
    int                    sample_chirp;
    longint                node_sum               [PdEntries];
    longint                count;
    longint                square_sum;
    longint                slope_count;
    longint                slope_sum;
    longint                accepted;

    // Chirp measurement
    longint                running;
    longint                reference;
    longint                interval_sum;
    int                    interval_count;

    // Statistics for the bench
    longint                samples_binned;
    longint                errors_saturated;
    longint                nodes_saturated;
    longint                updates_saturated;

    function new();
      cfg = '{default: 0};
      cfg.mu = 4;
      cfg.chirps = 8;
      cfg.min_samples = 64;
      reset();
    endfunction

    // Return to the reset state
    function void reset();
      imf_cal_model_cfg_t keep;
      keep = cfg;
      cfg = '{default: 0};
      cfg.mu = 4;
      cfg.chirps = 8;
      cfg.min_samples = 64;
      cfg.pd_step = keep.pd_step;
      cfg.advance = keep.advance;
      status = '{default: 0};
      state = StateOff;
      prev_rms = 0;
      clear_pass();
    endfunction

    function imf_cal_model clone();
      imf_cal_model copy;
      copy = new();
      copy.cfg = cfg;
      copy.status = status;
      copy.state = state;
      copy.prev_rms = prev_rms;
      copy.started = started;
      copy.pass_full = pass_full;
      copy.sample_chirp = sample_chirp;
      copy.node_sum = node_sum;
      copy.count = count;
      copy.square_sum = square_sum;
      copy.slope_count = slope_count;
      copy.slope_sum = slope_sum;
      copy.accepted = accepted;
      copy.running = running;
      copy.reference = reference;
      copy.interval_sum = interval_sum;
      copy.interval_count = interval_count;
      copy.samples_binned = samples_binned;
      copy.errors_saturated = errors_saturated;
      copy.nodes_saturated = nodes_saturated;
      copy.updates_saturated = updates_saturated;
      return copy;
    endfunction

    // Chirps of a pass for a CAL_CTRL.chirps value, where zero counts as one
    function int unsigned chirps_per_pass(int unsigned chirps);
      return (chirps == 0) ? 1 : chirps;
    endfunction

    // Start counting chirps for a new pass
    function void clear_pass();
      started.delete();
      pass_full = 0;
      sample_chirp = -1;
      foreach (node_sum[i]) node_sum[i] = 0;
      count = 0;
      square_sum = 0;
      slope_count = 0;
      slope_sum = 0;
      accepted = 0;
    endfunction

    function void set_busy();
      status.busy = cfg.en && state != StateStopped;
    endfunction

    // Take new settings, with enable, disable and retarget
    function void set_cfg(imf_cal_model_cfg_t next);
      bit enabling;
      bit disabling;
      bit retarget;
      enabling = next.en && !cfg.en;
      disabling = !next.en && cfg.en;
      retarget = next.profile != cfg.profile;
      cfg = next;

      // Clear the reference to the previous table
      if (enabling || retarget) status.prev_valid = 0;

      // End a pass in progress
      if (disabling) begin
        state = StateOff;
        status.stopped = 0;
        clear_pass();
      end else if (enabling) begin
        state = StateCount;
        status.passes = 0;
        status.stopped = 0;
        clear_pass();
      end else if (retarget && cfg.en && state != StateStopped) begin
        state = StateCount;
        clear_pass();
      end
      set_busy();
    endfunction

    // Commit applied
    function void commit();
      status.prev_valid = 0;
      if (state == StateCount || state == StateWaitSwap) begin
        state = StateCount;
        clear_pass();
      end
    endfunction

    // Accepted bus write or bus swap request of the calibrated profile
    function void bus_touch();
      status.prev_valid = 0;
    endfunction

    // Swap of the calibrated profile applied
    function void swap_applied();
      if (state == StateCount || state == StateWaitSwap) begin
        state = StateCount;
        clear_pass();
      end
    endfunction

    // Chirp of the calibrated profile starts in the output timeline, 1 when it counts
    function bit chirp_start(int chirp, int chirps_at_start = -1);
      int unsigned k;
      if (state != StateCount || pass_full) return 0;
      started.push_back(chirp);

      // Compare with K as the chirp is counted, or with the K of its start
      k = chirps_per_pass((chirps_at_start < 0) ? cfg.chirps : unsigned'(chirps_at_start));
      if (started.size() >= k) pass_full = 1;
      return 1;
    endfunction

    // Position of a counted chirp in its pass, from one
    function int position_in_pass(int chirp);
      foreach (started[i]) if (started[i] == chirp) return i + 1;
      return 0;
    endfunction

    function bit in_pass(int chirp);
      foreach (started[i]) if (started[i] == chirp) return 1;
      return 0;
    endfunction

    // Offset of ramp samples for the fractional monitor latency
    function longint latency_offset();
      return (longint'(cfg.latency_frac) * longint'(cfg.beat_nom)) >>> MonCorrShift;
    endfunction

    // One monitor result of the calibrated profile
    function void sample(imf_cal_sample_t s);
      longint k_m;
      longint window;
      longint offset;
      longint error;
      longint position;
      longint weight;
      int     node;
      longint fraction;
      if (!s.accepted || !in_pass(s.chirp)) return;
      k_m = longint'(s.k) - longint'(cfg.latency);
      window = -longint'(cfg.advance);
      accepted++;

      // Running error and reference
      if (s.first || s.chirp != sample_chirp) begin
        sample_chirp = s.chirp;
        running = 0;
        reference = 0;
        interval_sum = 0;
        interval_count = 0;
      end else begin
        running = wrap(running + s.slope_err, 32);
      end
      if (k_m < window) begin
        reference = running;
        if (k_m >= window - IntervalLen) begin
          interval_sum += running;
          interval_count++;
          if (interval_count == IntervalFull) reference = interval_sum >>> 5;
        end
      end

      // Error in table LSB
      error = 0;
      if (k_m >= window) begin
        offset = wrap(running - reference - ((k_m >= 0) ? latency_offset() : 0), 32);
        error  = (offset * longint'(cfg.scale)) >>> 16;
        if (error > ErrorMax || error < -ErrorMax) errors_saturated++;
        error = clamp(error, -ErrorMax, ErrorMax);
      end

      // Square sum and slope sum
      if (s.adc) begin
        square_sum = clamp(square_sum + error * error, 0, SquareMax);
        count = clamp(count + 1, 0, CountMax);
      end
      if (k_m >= 0) begin
        slope_sum   = wrap(slope_sum + s.slope_err, 48);
        slope_count = clamp(slope_count + 1, 0, CountMax);
      end

      // Binning over the two nodes
      if (k_m < 0) return;
      position = k_m * cfg.pd_step;
      if (position >= PositionEnd) return;
      node = int'(position >>> PdPosFracW);
      fraction = (position >>> (PdPosFracW - PdInterpW)) & ((1 << PdInterpW) - 1);
      weight = (error * cfg.pd_step) >>> 21;
      add_node(node, (weight * ((1 << PdInterpW) - fraction)) >>> PdInterpW);
      add_node(node + 1, (weight * fraction) >>> PdInterpW);
      samples_binned++;
    endfunction

    function void add_node(int node, longint value);
      longint sum;
      sum = node_sum[node] + value;
      if (sum > NodeMax || sum < NodeMin) nodes_saturated++;
      node_sum[node] = clamp(sum, NodeMin, NodeMax);
    endfunction

    // New table from the active one
    function void update_table(int active[PdEntries], output int next[PdEntries]);
      longint u[PdEntries];
      longint step;
      longint sum;
      for (int i = 0; i < PdEntries; i++) begin
        step = (cfg.mu == 0) ? node_sum[i] :
            (node_sum[i] + (longint'(1) << (cfg.mu - 1))) >>> cfg.mu;
        u[i] = longint'(active[i]) - step;
        if (u[i] > TableMax || u[i] < TableMin) updates_saturated++;
        u[i] = clamp(u[i], TableMin, TableMax);
      end
      for (int i = 0; i < PdEntries; i++) begin
        sum = mirrored(u, i - 2) + 2 * mirrored(u, i - 1) + 2 * u[i] + 2 * mirrored(u, i + 1) +
            mirrored(u, i + 2) + 4;
        next[i] = int'(sum >>> 3);
      end
    endfunction

    function longint mirrored(longint u[PdEntries], int i);
      if (i < 0) return u[-i];
      if (i >= PdEntries) return u[2 * (PdEntries - 1) - i];
      return u[i];
    endfunction

    // Ramp of a chirp of the calibrated profile ended, 1 when it ends a pass. The pass takes
    // freeze as it stands at this ramp end, which a caller that sees the ramp end late gives.
    function bit chirp_end(int chirp, int active[PdEntries], output imf_cal_pass_t pass,
                           input int freeze_at_end = -1);
      int position;
      pass = '{result: CalPassDiscarded, default: 0};
      if (state != StateCount) return 0;
      position = position_in_pass(chirp);

      // End with the ramp of the chirp that filled the pass
      if (!pass_full || position == 0 || position != started.size()) return 0;
      evaluate(active, pass, (freeze_at_end < 0) ? cfg.freeze : freeze_at_end[0]);
      return 1;
    endfunction

    // Pass end
    function void evaluate(int active[PdEntries], output imf_cal_pass_t pass, input bit freeze);
      pass = '{result: CalPassDiscarded, default: 0};
      pass.profile = cfg.profile;
      pass.count = count;
      pass.square_sum = square_sum;
      pass.slope_count = slope_count;
      pass.slope_sum = slope_sum;
      pass.accepted = accepted;
      foreach (pass.words[i]) pass.words[i] = active[i];

      // No ADC sample, or fewer than the minimum
      if (count == 0 || count < longint'(cfg.min_samples)) begin
        pass.result = CalPassDiscarded;
        status.passes = (status.passes + 1) & 16'hFFFF;
        status.result = CalResDiscarded;
        finish_pass(pass, StateCount);
        return;
      end

      // Rms and mean
      pass.rms = (count == 0) ? 0 : clamp(isqrt(square_sum / count), 0, RmsMax);
      pass.mean = (slope_count == 0) ? 0 : clamp(floor_div(slope_sum, slope_count), MeanMin,
                                                 MeanMax);
      pass.converged = pass.rms < longint'(cfg.conv_thr);
      status.rms = pass.rms;
      status.mean = pass.mean;
      status.passes = (status.passes + 1) & 16'hFFFF;

      // Divergence, freeze or update
      if (status.prev_valid && pass.rms > 2 * prev_rms) begin
        pass.result = CalPassDiverged;
        pass.diverged = 1;
        pass.swap = 1;
        status.result = CalResDiverged;
        status.stopped = 1;
      end else if (freeze) begin
        pass.result = CalPassFrozen;
        status.result = CalResNone;
      end else begin
        pass.result = CalPassUpdated;
        pass.swap = 1;
        status.result = CalResUpdated;
        update_table(active, pass.words);
      end
      prev_rms = pass.rms;
      status.prev_valid = pass.result == CalPassUpdated;
      case (pass.result)
        CalPassDiverged: finish_pass(pass, StateStopped);
        CalPassUpdated:  finish_pass(pass, StateWaitSwap);
        default:         finish_pass(pass, StateCount);
      endcase
    endfunction

    // End the pass at its last ramp end
    function void finish_pass(ref imf_cal_pass_t pass, input state_e next);
      pass.prev_valid = status.prev_valid;
      pass.passes = status.passes;
      state = next;
      clear_pass();
    endfunction

    // Result of the pass reported, which only shows the stopped engine as not busy
    function void pass_end();
      set_busy();
    endfunction

  endclass

endpackage
