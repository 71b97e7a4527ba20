// Linearity monitor unit testbench

`timescale 1ns / 1ps

module imf_mon_tb;
  import imf_pkg::*;

  localparam int Latency = 26;
  localparam int EndFlagDelay = 23;
  localparam real Pi = 3.14159265358979323846;
  localparam real TurnLsb = 262144.0;
  localparam real PhaseTolerance = 3.0;
  localparam real SlopeTolerance = 2.0 * PhaseTolerance * 256.0 + 1.0;
  localparam int CalProfile = 2;

  logic                clk;
  logic                rst_n;
  logic                valid_in;
  logic         [15:0] i_in;
  logic         [15:0] q_in;
  imf_rec_t            rec;
  imf_cal_cfg_t        cal_cfg;
  imf_mon_cfg_t        mon_cfg;
  logic                valid_out;
  imf_mon_out_t        out;
  logic                flag_out;

  imf_mon u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (valid_in),
      .i_i      (i_in),
      .q_i      (q_in),
      .rec_i    (rec),
      .cal_cfg_i(cal_cfg),
      .mon_cfg_i(mon_cfg),
      .valid_o  (valid_out),
      .out_o    (out),
      .flag_o   (flag_out)
  );

  // CORDIC accuracy check, which runs alone under the test name cordic
  imf_cordic_check u_cordic_check ();

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Expected output of one eligible sample
  typedef struct {
    longint due;
    bit     accepted;
    bit     first;
    bit     ended;
    real    slope;
    real    phase;
    real    mag;
    int     profile;
    int     k;
    bit     adc;
    int     chirp;
    string  what;
  } expect_t;

  expect_t     expected                   [$];
  bit          flag_due                   [longint];
  longint      edge_count = 0;
  int unsigned errors = 0;
  int unsigned outputs_checked = 0;
  int unsigned flags_seen = 0;
  int unsigned accepted_seen = 0;
  int unsigned rejected_seen = 0;
  int unsigned ended_seen = 0;
  real         worst_slope = 0.0;
  string       test_name;

  // Reference state of the monitor, written from the interface rules
  longint      last_valid_edge = -1000;
  bit          start_seen = 1'b0;
  bit          start_prev = 1'b0;
  bit          any_taken = 1'b0;
  int          last_chirp_no = 0;
  bit          has_last = 1'b0;
  real         last_phase = 0.0;
  longint      last_pos = 0;
  int          run = 0;
  bit          chirp_ended = 1'b0;

  // Timeline of the output record
  int          idle_len = 64;
  int          ramp_len = 256;
  int          ret_len = 16;
  int          adc_start = 16;
  int          adc_len = 200;
  int          cycle_clock = 0;
  int          chirp_pos = 0;
  int          chirp_no = 0;
  int          chirp_profile = CalProfile;

  // Beat of the current case
  real         beat_phase0 = 1000.0;
  real         beat_adv = 245.76;
  real         beat_dev = 20.0;
  real         beat_mag = 16384.0;
  int          dip_first = -1;
  int          dip_len = 0;
  real         dip_mag = 100.0;
  int          reject_every = 0;
  int          sample_in_chirp = 0;
  int          spacing = 12;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR edge %0d: %s", edge_count, msg);
  endfunction

  always @(posedge clk) edge_count++;

  // Wrap a real value into [-range/2, range/2)
  // Magnitude of a real
  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real wrap(real v, real range);
    return v - range * $floor(v / range + 0.5);
  endfunction

  // Drive the record of the current PFD cycle and advance it every three clocks
  task automatic step_timeline();
    int chirp_len;
    int k;
    chirp_len = idle_len + ramp_len + ret_len;
    k = chirp_pos - idle_len;
    rec = '0;
    rec.in_frame = 1'b1;
    rec.chirp_start = (chirp_pos == 0);
    rec.phase = (k < 0) ? PhaseIdle : (k < ramp_len) ? PhaseRamp : PhaseReturn;
    rec.profile = ProfileW'(chirp_profile);
    rec.k = KW'(k);
    rec.adc = (k >= adc_start) && (k < adc_start + adc_len) && (k < ramp_len);
    rec.chirp = LoopW'(chirp_no);
    if (rec.chirp_start && !start_prev) start_seen = 1'b1;
    start_prev = rec.chirp_start;
    cycle_clock++;
    if (cycle_clock == ClocksPerPfd) begin
      cycle_clock = 0;
      chirp_pos++;
      if (chirp_pos == chirp_len) begin
        chirp_pos = 0;
        chirp_no++;
        sample_in_chirp = 0;
      end
    end
  endtask

  // Form the beat vector of a sample at ramp position k_m
  task automatic beat_vector(input int k_m, output int vi, output int vq, output real mag_true);
    real phase;
    real mag;
    phase = beat_phase0 + beat_adv * real'((k_m > 0) ? k_m : 0);
    phase += beat_dev * (2.0 * real'($urandom) / 4294967296.0 - 1.0);
    mag = beat_mag;
    if (dip_first >= 0 && sample_in_chirp >= dip_first && sample_in_chirp < dip_first + dip_len)
      mag = dip_mag;
    if (reject_every > 0 && sample_in_chirp % reject_every == reject_every - 1) mag = dip_mag;
    vi = int'($floor(mag * $cos(2.0 * Pi * phase / TurnLsb) + 0.5));
    vq = int'($floor(mag * $sin(2.0 * Pi * phase / TurnLsb) + 0.5));
    mag_true = $sqrt(real'(vi) * real'(vi) + real'(vq) * real'(vq));

    // Keep clear of the one-LSB band at the threshold, where either outcome is allowed
    if (mag_true >= real'(mon_cfg.min_mag) - 1.0 && mag_true < real'(mon_cfg.min_mag) + 0.5) begin
      vi = vi + ((vi >= 0) ? 3 : -3);
      mag_true = $sqrt(real'(vi) * real'(vi) + real'(vq) * real'(vq));
    end
  endtask

  // Apply one sample to the reference and queue its expected output
  task automatic model_sample(int vi, int vq, real mag_true, longint sample_edge);
    expect_t e;
    int k_m;
    longint pos;
    bit eligible;
    bit new_chirp;

    // Check the spacing
    // The flag register loads at the edge that samples the early strobe
    if (sample_edge - last_valid_edge < SamplePeriod) begin
      flag_due[sample_edge] = 1'b1;
      last_valid_edge = sample_edge;
      return;
    end
    last_valid_edge = sample_edge;

    // Check eligibility and the chirp boundary
    eligible = cal_cfg.en && rec.profile == cal_cfg.profile &&
        (rec.phase == PhaseIdle || rec.phase == PhaseRamp);
    if (!eligible) return;
    new_chirp = start_seen || int'(rec.chirp) != last_chirp_no || !any_taken;
    start_seen = 1'b0;
    any_taken = 1'b1;
    last_chirp_no = int'(rec.chirp);
    if (new_chirp) begin
      has_last = 1'b0;
      run = 0;
      chirp_ended = 1'b0;
    end
    k_m = int'($signed(rec.k)) - int'(mon_cfg.latency);
    pos = (k_m > 0) ? k_m : 0;

    e.due = sample_edge + Latency;
    e.phase = $atan2(real'(vq), real'(vi)) / (2.0 * Pi) * TurnLsb;
    if (e.phase < 0.0) e.phase += TurnLsb;
    e.mag = mag_true;
    e.profile = int'(rec.profile);
    e.k = int'($signed(rec.k));
    e.adc = rec.adc;
    e.chirp = int'(rec.chirp);
    e.slope = 0.0;
    e.first = 1'b0;
    e.accepted = 1'b0;
    e.ended = 1'b0;

    // Unwrap against the last accepted phase
    if (chirp_ended) begin
      e.ended = 1'b1;
      e.what  = "ended";
    end else if (mag_true < real'(mon_cfg.min_mag)) begin
      run++;
      e.what = "rejected";
      if (run > int'(mon_cfg.max_gap)) begin
        chirp_ended = 1'b1;
        e.ended = 1'b1;
        flag_due[sample_edge+EndFlagDelay] = 1'b1;
        e.what = "rejected, ends the chirp";
      end
    end else begin
      e.accepted = 1'b1;
      e.first = !has_last;
      e.what = e.first ? "first" : "accepted";
      if (!e.first) begin
        real v;
        v = (e.phase - last_phase) * 65536.0 -
            real'(pos - last_pos) * real'($signed(cal_cfg.beat_nom));
        v = wrap(v, 17179869184.0);
        e.slope = v / 256.0;
      end
      has_last = 1'b1;
      last_phase = e.phase;
      last_pos = pos;
      run = 0;
    end
    expected.push_back(e);
  endtask

  // Compare outputs and flags after each edge
  always @(negedge clk) begin
    if (rst_n) begin
      bit flag_expected;
      flag_expected = flag_due.exists(edge_count);
      if (flag_expected) flag_due.delete(edge_count);
      if (flag_out !== flag_expected)
        fail($sformatf("flag_o %b, expected %b", flag_out, flag_expected));
      if (flag_out === 1'b1) flags_seen++;
      if (expected.size() > 0 && expected[0].due < edge_count) begin
        fail($sformatf(
             "no output for a %s sample due at edge %0d", expected[0].what, expected[0].due));
        void'(expected.pop_front());
      end
      if (valid_out === 1'b1) begin
        if (expected.size() == 0 || expected[0].due != edge_count) begin
          fail("valid_o without an expected sample");
        end else begin
          check_output(expected.pop_front());
        end
      end else if (valid_out !== 1'b0) begin
        fail("valid_o unknown");
      end
    end
  end

  task automatic check_output(expect_t e);
    real phase_error;
    real slope_error;
    outputs_checked++;
    if (out.accepted !== e.accepted || out.first !== e.first || out.ended !== e.ended)
      fail($sformatf(
           "%s sample: accepted %b first %b ended %b, expected %b %b %b",
           e.what,
           out.accepted,
           out.first,
           out.ended,
           e.accepted,
           e.first,
           e.ended
           ));
    if (int'(out.profile) != e.profile || int'($signed(
            out.k
        )) != e.k || out.adc !== e.adc || int'(out.chirp) != e.chirp)
      fail($sformatf(
           "%s sample: tags profile %0d k %0d adc %b chirp %0d, expected %0d %0d %b %0d",
           e.what,
           out.profile,
           $signed(
               out.k
           ),
           out.adc,
           out.chirp,
           e.profile,
           e.k,
           e.adc,
           e.chirp
           ));
    if (abs_real(real'(out.mag) - e.mag) >= 1.0)
      fail($sformatf("%s sample: magnitude %0d, exact %.2f", e.what, out.mag, e.mag));
    if (e.mag > 512.0) begin
      phase_error = abs_real(wrap(real'(out.phase) - e.phase, TurnLsb));
      if (phase_error > PhaseTolerance)
        fail($sformatf("%s sample: phase %0d, atan2 %.2f", e.what, out.phase, e.phase));
    end
    if (e.accepted && !e.first) begin
      slope_error = abs_real(real'($signed(out.slope_err)) - e.slope);
      if (slope_error > worst_slope) worst_slope = slope_error;
      if (slope_error > SlopeTolerance)
        fail($sformatf(
             "%s sample k %0d: slope error %0d, expected %.1f (tolerance %.0f)",
             e.what,
             e.k,
             $signed(
                 out.slope_err
             ),
             e.slope,
             SlopeTolerance
             ));
      accepted_seen++;
    end else begin
      if (out.slope_err !== '0)
        fail($sformatf("%s sample: slope error %0d, expected 0", e.what, $signed(out.slope_err)));
      if (e.ended) ended_seen++;
      else if (!e.accepted) rejected_seen++;
    end
  endtask

  // Run chirps with samples every spacing clocks, with optional early samples
  task automatic run_chirps(int chirps, int early_every = 0);
    int target;
    int since;
    int count;
    target = chirp_no + chirps;
    since  = spacing;
    count  = 0;
    while (chirp_no < target) begin
      @(negedge clk);
      step_timeline();
      valid_in = 1'b0;
      since++;
      if (since >= spacing || (early_every > 0 && since == SamplePeriod - 1 && count % early_every == 0)) begin
        int  vi;
        int  vq;
        real mag_true;
        int  k_m;
        k_m = int'($signed(rec.k)) - int'(mon_cfg.latency);
        beat_vector(k_m, vi, vq, mag_true);
        valid_in = 1'b1;
        i_in = 16'(vi);
        q_in = 16'(vq);
        model_sample(vi, vq, mag_true, edge_count + 1);
        if (since >= spacing) sample_in_chirp++;
        since = 0;
        count++;
      end
    end
    @(negedge clk);
    valid_in = 1'b0;
  endtask

  // Let the pipeline drain
  task automatic drain();
    repeat (Latency + 4) begin
      @(negedge clk);
      step_timeline();
      valid_in = 1'b0;
    end
    if (expected.size() != 0)
      fail($sformatf("%0d outputs missing after the drain", expected.size()));
  endtask

  task automatic set_case(string name, real adv, longint nominal, real dev);
    beat_adv = adv;
    cal_cfg.beat_nom = 32'(nominal);
    beat_dev = dev;
    dip_first = -1;
    dip_len = 0;
    reject_every = 0;
    $display("mon: %s, advance %.2f LSB per cycle, CAL_BEAT_NOM %0d", name, adv,
             $signed(cal_cfg.beat_nom));
  endtask

  function automatic longint nom_of(real adv);
    return longint'($floor(adv * 65536.0 + 0.5));
  endfunction

  // Directed cases
  task automatic run_cases();
    // Nominal recipe beat with a slope error
    set_case("recipe beat with slope error", 246.06, nom_of(245.76), 20.0);
    run_chirps(3);

    // Rejections below min_mag, the gap spanned by n
    set_case("every fifth vector below min_mag", 246.06, nom_of(245.76), 20.0);
    reject_every = 5;
    dip_mag = 300.0;
    run_chirps(2);
    set_case("vectors 1.5 LSB on each side of min_mag", 246.06, nom_of(245.76), 20.0);
    reject_every = 2;
    dip_mag = real'(mon_cfg.min_mag) - 1.5;
    beat_mag = real'(mon_cfg.min_mag) + 1.5;
    run_chirps(2);
    beat_mag = 16384.0;

    // A beat through the origin at a large CAL_BEAT_NOM
    set_case("origin pass, four rejections in a row", 8194.0, nom_of(8192.0), 10.0);
    dip_first = 30;
    dip_len   = 4;
    dip_mag   = 40.0;
    run_chirps(2);
    set_case("origin pass, eight rejections in a row at max_gap 8", -8190.0, nom_of(-8192.0), 10.0);
    dip_first = 25;
    dip_len   = 8;
    dip_mag   = 40.0;
    run_chirps(2);

    // Gaps beyond max_gap end the chirp's measurement
    mon_cfg.max_gap = 8'd3;
    set_case("six rejections at max_gap 3", 245.76, nom_of(245.76), 20.0);
    dip_first = 20;
    dip_len   = 6;
    dip_mag   = 100.0;
    run_chirps(2);
    mon_cfg.max_gap = 8'd8;

    // Wraps in both directions and zero and negative advance
    set_case("fast upward wrap", 30000.0, nom_of(30000.0), 50.0);
    run_chirps(2);
    set_case("fast downward wrap", -30000.0, nom_of(-30000.0), 50.0);
    run_chirps(2);
    beat_phase0 = 0.0;
    set_case("zero advance around phase 0", 0.0, 0, 200.0);
    run_chirps(2);
    beat_phase0 = 1000.0;
    set_case("negative advance", -245.76, nom_of(-245.76), 20.0);
    run_chirps(2);
    set_case("beat_nom mismatch, true advance 1 LSB per cycle above", 246.76, nom_of(245.76), 0.0);
    run_chirps(2);

    // Spacing violations are flagged and dropped
    set_case("samples 11 clocks apart now and then", 245.76, nom_of(245.76), 20.0);
    run_chirps(2, 5);

    // Ineligible samples give no output
    set_case("other profile", 245.76, nom_of(245.76), 20.0);
    chirp_profile = CalProfile + 1;
    run_chirps(1);
    chirp_profile = CalProfile;
    cal_cfg.en = 1'b0;
    set_case("calibration disabled", 245.76, nom_of(245.76), 20.0);
    run_chirps(1);
    cal_cfg.en = 1'b1;
    set_case("latency 0 and 7", 245.76, nom_of(245.76), 20.0);
    mon_cfg.latency = 8'd0;
    run_chirps(1);
    mon_cfg.latency = 8'd7;
    run_chirps(1);
    mon_cfg.latency = 8'd3;
    drain();
  endtask

  // Random cases
  task automatic run_random(int chirps);
    for (int c = 0; c < chirps; c++) begin
      real nominal;
      nominal = real'($urandom_range(0, 16000)) - 8000.0;
      mon_cfg.max_gap = 8'($urandom_range(1, 10));
      mon_cfg.latency = 8'($urandom_range(0, 8));
      idle_len = $urandom_range(64, 120);
      ramp_len = $urandom_range(64, 400);
      spacing = $urandom_range(12, 16);
      set_case($sformatf(
               "random chirp %0d, max_gap %0d, latency %0d, spacing %0d",
               c,
               mon_cfg.max_gap,
               mon_cfg.latency,
               spacing
               ), nominal + real'($urandom_range(0, 20)) - 10.0, nom_of(nominal),
               real'($urandom_range(0, 300)));
      beat_phase0 = real'($urandom_range(0, 262143));
      if ($urandom_range(0, 1) == 1) begin
        dip_first = $urandom_range(0, 30);
        dip_len   = $urandom_range(1, 12);
        dip_mag   = real'($urandom_range(0, 500));
      end
      if ($urandom_range(0, 3) == 0) reject_every = $urandom_range(2, 6);
      if ($urandom_range(0, 3) == 0) dip_mag = real'(mon_cfg.min_mag) - 1.5;
      chirp_profile = ($urandom_range(0, 7) == 0) ? CalProfile + 1 : CalProfile;
      run_chirps(1, ($urandom_range(0, 3) == 0) ? 7 : 0);
    end
    drain();
  endtask

  initial begin
    int seed;
    rst_n = 1'b0;
    valid_in = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "mon_cases";
    if (test_name == "cordic") wait (0);
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    i_in = '0;
    q_in = '0;
    rec = '0;
    cal_cfg = '0;
    cal_cfg.en = 1'b1;
    cal_cfg.profile = ProfileW'(CalProfile);
    mon_cfg.min_mag = 16'd512;
    mon_cfg.max_gap = 8'd8;
    mon_cfg.latency = 8'd3;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("mon: test %s, seed %0d", test_name, seed);
    if (test_name == "mon_cases") run_cases();
    else if (test_name == "mon_random") run_random(60);
    else fail($sformatf("unknown test %s", test_name));

    // Report
    $display(
        "mon: %0d outputs checked, %0d accepted with a slope error, %0d rejected, %0d ended, %0d flags",
        outputs_checked, accepted_seen, rejected_seen, ended_seen, flags_seen);
    $display("mon: worst slope error against the model %.1f of %.0f (2^-8 phase LSB)", worst_slope,
             SlopeTolerance);
    if (outputs_checked == 0) fail("no output checked");
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "monitor bench failed");
    end
    $finish;
  end

endmodule
