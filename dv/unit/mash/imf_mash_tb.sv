// MASH unit testbench

`timescale 1ns / 1ps

module imf_mash_tb;
  import imf_pkg::*;

  `include "imf_mash_ref.svh"

  localparam int OutLatency = 8;
  localparam int InLatency = 3;
  localparam longint unsigned FracOne = 64'd1 << 24;
  localparam int unsigned SpectrumLength = 1 << 20;

  typedef enum int {
    ModeConst,
    ModeRamp,
    ModeRandom,
    ModeZeroFrac,
    ModeReview
  } mode_e;

  typedef struct {
    longint unsigned fcw;
    bit              dither_en;
    bit              seed_load;
    logic [22:0]     seed;
    int              mod_min;
    int              mod_max;
  } lead_t;

  typedef struct {
    int     modulus;
    bit     clamped;
    longint u;
  } expect_t;

  // Clock, strobe and DUT
  logic            clk;
  logic            rst_n;
  logic            pfd_stb;
  imf_fcw_t        fcw;
  imf_mash_cfg_t   cfg;
  logic            seed_load;
  logic [ModW-1:0] div_mod;
  logic            flag_range;

  imf_mash u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .pfd_stb_i   (pfd_stb),
    .fcw_i       (fcw),
    .cfg_i       (cfg),
    .seed_load_i (seed_load),
    .div_mod_o   (div_mod),
    .flag_range_o(flag_range)
  );

  initial clk = 1'b0;
  always #1.042 clk = ~clk;

  // Bench state
  imf_mash_ref     model;
  int unsigned     errors;
  string           test_name;
  bit              running;
  longint          pfd_count;
  int unsigned     strobe_phase;
  int unsigned     seed_pulse_count;
  longint unsigned fcw_pipe[$];
  expect_t         expect_q[$];
  longint          lead_index;
  longint          lead_limit;
  int unsigned     clock_in_cycle;
  int              dump_fd;
  int unsigned     reset_clocks;
  string           dump_path;

  // Stimulus settings of the running phase
  mode_e           mode;
  int              seg_left;
  longint unsigned cur_u;
  longint          cur_slope;
  bit              cur_dither;
  int              cur_min;
  int              cur_max;
  bit              allow_limits;
  bit              allow_seed;
  longint unsigned first_frac;
  longint unsigned review_fracs[3] = '{24'hFFFFFF, 24'hFFFFFE, 24'hFFFFF0};

  // Phase statistics
  longint          sum_mod;
  longint          sum_u;
  longint          checked;
  longint          clamps_seen;
  longint          flags_seen;
  int              max_y;
  int              min_y;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, msg);
  endfunction

  // Draw the settings of a new stimulus segment
  function automatic void new_segment();
    seg_left = 16 + $urandom_range(0, 1999);
    cur_dither = $urandom_range(0, 1);
    case (mode)
      ModeConst, ModeRamp, ModeRandom: begin
        cur_u = (longint'($urandom_range(118, 126)) << 24) | $urandom_range(0, (1 << 24) - 1);
        cur_slope = longint'($urandom_range(0, 1 << 20)) - (1 << 19);
        if ($urandom_range(0, 3) == 0) cur_slope = cur_slope * 64;
      end
      default: ;
    endcase
    if (allow_limits && $urandom_range(0, 4) == 0) begin
      cur_min = $urandom_range(110, 126);
      cur_max = $urandom_range(118, 134);
    end else if (allow_limits) begin
      cur_min = ModMinReset;
      cur_max = ModMaxReset;
    end
  endfunction

  // Build the stimulus of lead cycle L
  function automatic lead_t next_lead(input longint index);
    lead_t st;
    if (mode inside {ModeConst, ModeRamp, ModeRandom} && seg_left == 0) begin
      new_segment();
      if (mode == ModeRandom) mode = mode_e'($urandom_range(0, 2));
    end
    if (seg_left > 0) seg_left--;
    case (mode)
      ModeRamp: begin
        cur_u = longint'(cur_u) + cur_slope;
        if (cur_u < (longint'(118) << 24) || cur_u > (longint'(126) << 24)) cur_slope = -cur_slope;
      end
      ModeRandom: cur_u = (longint'($urandom_range(118, 126)) << 24) | $urandom_range(0, (1 << 24) - 1);
      ModeReview: cur_u = (index == 0) ? ((longint'(119) << 24) | first_frac) : (longint'(119) << 24);
      default: ;
    endcase
    st.fcw = (cur_u << 8) | $urandom_range(0, 255);
    st.dither_en = cur_dither;
    st.seed_load = allow_seed && index > 0 && ($urandom_range(0, 999) == 0);
    st.seed = 23'($urandom_range(1, (1 << 23) - 1));
    st.mod_min = cur_min;
    st.mod_max = cur_max;
    return st;
  endfunction

  // Feed one lead cycle to the DUT and to the model
  task automatic issue_lead();
    lead_t st;
    expect_t ex;
    st = next_lead(lead_index);
    cfg.dither_en <= st.dither_en;
    cfg.mod_min <= ModW'(st.mod_min);
    cfg.mod_max <= ModW'(st.mod_max);
    if (st.seed_load) begin
      cfg.seed <= st.seed;
      seed_pulse_count = $urandom_range(0, 2);
      if (seed_pulse_count == 0) seed_load <= 1'b1;
    end
    model.step(st.fcw, st.dither_en, st.seed_load, st.seed, st.mod_min, st.mod_max);
    ex.modulus = model.modulus;
    ex.clamped = model.clamped;
    ex.u = longint'(model.u);
    expect_q.push_back(ex);
    fcw_pipe.push_back(st.fcw);
    if (!model.clamped) begin
      if (model.y > max_y) max_y = model.y;
      if (model.y < min_y) min_y = model.y;
    end
    lead_index++;
  endtask

  // Strobe, stimulus and seed pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfd_stb <= 1'b0;
      strobe_phase = 0;
      seed_load <= 1'b0;
    end else begin
      if (seed_pulse_count > 0) begin
        seed_pulse_count--;
        seed_load <= (seed_pulse_count == 0);
      end else begin
        seed_load <= 1'b0;
      end
      if (pfd_stb) begin
        pfd_count++;
        clock_in_cycle = 0;
        if (running && lead_index < lead_limit && lead_index == pfd_count + 1) issue_lead();
        if (pfd_count >= InLatency) begin
          if (fcw_pipe.size() > 0) fcw <= fcw_pipe.pop_front();
        end else begin
          fcw <= {$urandom, $urandom};
        end
      end else begin
        clock_in_cycle++;
      end
      pfd_stb <= (strobe_phase == 2);
      strobe_phase = (strobe_phase + 1) % 3;
    end
  end

  // Check the modulus and the range flag on every clock
  always @(negedge clk) begin
    if (!rst_n) begin
      reset_clocks++;
    end else begin
      reset_clocks = 0;
    end
    if (!rst_n && reset_clocks > 1) begin
      if (div_mod !== 8'd118) fail($sformatf("div_mod_o %0d in reset", div_mod));
      if (flag_range !== 1'b0) fail("flag_range_o high in reset");
    end else if (rst_n) begin
      if (pfd_count < OutLatency) begin
        if (div_mod !== 8'd118) fail($sformatf("div_mod_o %0d before lead 0, edge %0d", div_mod, pfd_count));
        if (flag_range !== 1'b0) fail("flag_range_o before lead 0");
      end else if (expect_q.size() > 0) begin
        expect_t ex;
        ex = expect_q[0];
        if (div_mod !== ModW'(ex.modulus)) begin
          fail($sformatf("lead %0d: div_mod_o %0d, expected %0d (u 0x%0h)", pfd_count - OutLatency,
                         div_mod, ex.modulus, ex.u));
        end
        if (flag_range !== (clock_in_cycle == 0 && ex.clamped)) begin
          fail($sformatf("lead %0d: flag_range_o %b in clock %0d, clamped %b",
                         pfd_count - OutLatency, flag_range, clock_in_cycle, ex.clamped));
        end
        if (flag_range === 1'b1) flags_seen++;
        if (clock_in_cycle == 2) begin
          sum_mod += longint'(div_mod) * longint'(FracOne);
          sum_u += ex.u;
          clamps_seen += ex.clamped;
          checked++;
          if (dump_fd != 0) $fdisplay(dump_fd, "%0d", div_mod);
          void'(expect_q.pop_front());
        end
      end
    end
  end

  // Reset the DUT and the model, then start a phase with the settings given
  task automatic start_phase(input string name, input longint leads);
    running = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    model.reset();
    expect_q.delete();
    fcw_pipe.delete();
    cfg.dither_en = 1'b0;
    cfg.seed = SeedReset;
    cfg.mod_min = ModMinReset;
    cfg.mod_max = ModMaxReset;
    fcw = '0;
    lead_index = 0;
    lead_limit = leads;
    pfd_count = -1;
    sum_mod = 0;
    sum_u = 0;
    checked = 0;
    clamps_seen = 0;
    flags_seen = 0;
    max_y = -100;
    min_y = 100;
    seed_pulse_count = 0;
    test_name = name;
    $display("phase %s: %0d lead cycles", name, leads);
    issue_lead();
    running = 1'b1;
    rst_n = 1'b1;
  endtask

  // Set the stimulus of a phase
  task automatic set_stimulus(input mode_e start_mode, input longint unsigned u, input bit dither,
                              input int mod_min, input int mod_max, input int segment);
    mode = start_mode;
    cur_u = u;
    cur_slope = 0;
    cur_dither = dither;
    cur_min = mod_min;
    cur_max = mod_max;
    seg_left = segment;
  endtask

  // Wait until every expected modulus was seen
  task automatic finish_phase();
    longint guard;
    guard = 0;
    while ((lead_index < lead_limit || expect_q.size() > 0) && guard < 64'd100_000_000) begin
      @(negedge clk);
      guard++;
    end
    if (expect_q.size() > 0) fail($sformatf("phase %s: %0d moduli never checked", test_name, expect_q.size()));
    if (model.self_errors != 0) fail($sformatf("phase %s: reference invariant failed %0d times",
                                                test_name, model.self_errors));
    $display("phase %s: %0d moduli checked, %0d clamped, %0d flag pulses, y %0d..%0d", test_name,
             checked, clamps_seen, flags_seen, min_y, max_y);
    if (flags_seen != clamps_seen) fail("flag pulses differ from clamped moduli");
  endtask

  // Compare the modulus sum with the input sum and the end terms
  task automatic check_mean();
    longint diff;
    longint exact;
    real mean_err;
    diff = sum_mod - sum_u;
    exact = diff - longint'(model.dither) + model.end_term();
    mean_err = real'(diff) / real'(FracOne) / real'(checked);
    $display("phase %s: sum(2^24 m) - sum(u) = %0d, end terms %0d, mean error %.3e", test_name, diff,
             diff - exact, mean_err);
    if (clamps_seen != 0) fail("mean check needs a run without clamping");
    if (exact != 0) fail($sformatf("phase %s: modulus sum off by %0d beyond the end terms", test_name, exact));
    if (diff > 2 * longint'(FracOne) + 1 || diff < -2 * longint'(FracOne) - 1) begin
      fail($sformatf("phase %s: end terms %0d out of bound", test_name, diff));
    end
  endtask

  initial begin
    errors = 0;
    running = 1'b0;
    dump_fd = 0;
    pfd_count = -1;
    rst_n = 1'b0;
    pfd_stb = 1'b0;
    seed_load = 1'b0;
    model = new();
    if (!$value$plusargs("MASH_DUMP=%s", dump_path)) dump_path = "mash_modulus.txt";

    // Check random traffic bit-exactly
    allow_limits = 1'b1;
    allow_seed = 1'b1;
    set_stimulus(ModeRandom, 0, 1'b0, ModMinReset, ModMaxReset, 0);
    start_phase("random", 300_000);
    finish_phase();

    // Check the clamp with narrow and with inverted limits
    allow_limits = 1'b0;
    allow_seed = 1'b0;
    set_stimulus(ModeConst, (longint'(119) << 24) | 24'h7A5A5A, 1'b1, 118, 121, 1 << 30);
    start_phase("clamp", 20_000);
    finish_phase();
    if (clamps_seen == 0) fail("clamp phase clamped nothing");
    set_stimulus(ModeConst, (longint'(122) << 24) | 24'h123456, 1'b1, 125, 120, 1 << 30);
    start_phase("clamp_inverted", 2_000);
    finish_phase();

    // Check a zero fraction without dither
    for (int n = ModMinReset; n < 128; n++) begin
      set_stimulus(ModeZeroFrac, longint'(n) << 24, 1'b0, ModMinReset, ModMaxReset, 0);
      start_phase($sformatf("zero_frac_%0d", n), 2_000);
      finish_phase();
      if (min_y != 0 || max_y != 0) fail($sformatf("zero fraction at N %0d gave y %0d..%0d", n, min_y, max_y));
    end

    // Check the mean without and with dither, and dump the dithered stream
    set_stimulus(ModeConst, (longint'(119) << 24) | 24'h4CCCCD, 1'b0, ModMinReset, ModMaxReset, 1 << 30);
    start_phase("mean_no_dither", SpectrumLength);
    finish_phase();
    check_mean();

    set_stimulus(ModeConst, (longint'(119) << 24) | 24'h4CCCCD, 1'b1, ModMinReset, ModMaxReset, 1 << 30);
    dump_fd = $fopen(dump_path, "w");
    if (dump_fd == 0) fail($sformatf("cannot open %s", dump_path));
    else $fdisplay(dump_fd, "# u %0d", cur_u);
    start_phase("mean_dither", SpectrumLength);
    finish_phase();
    check_mean();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
    $display("phase mean_dither: modulus stream written to %s", dump_path);

    allow_seed = 1'b1;
    set_stimulus(ModeRandom, 0, 1'b1, ModMinReset, ModMaxReset, 0);
    start_phase("mean_random", 1 << 19);
    finish_phase();
    check_mean();
    allow_seed = 1'b0;

    // Check the review case: CW at N 119 with the first accumulator near full
    foreach (review_fracs[i]) begin
      first_frac = review_fracs[i];
      set_stimulus(ModeReview, longint'(119) << 24, 1'b1, ModMinReset, ModMaxReset, 0);
      start_phase($sformatf("review_cw119_%06h", first_frac), SpectrumLength);
      finish_phase();
      check_mean();
      if (min_y < -3 || max_y > 4) fail("review case: y out of -3..4");
    end

    running = 1'b0;
    if (errors == 0) begin
      $display("TEST mash PASSED");
    end else begin
      $display("TEST mash FAILED (%0d errors)", errors);
      $fatal(1, "mash bench failed");
    end
    $finish;
  end

endmodule
