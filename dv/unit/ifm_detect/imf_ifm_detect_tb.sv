// Detection lane unit testbench

`timescale 1ns / 1ps

module imf_ifm_detect_tb;
  import imf_ifm_pkg::*;

  localparam int ReportLimit = 20;
  localparam longint unsigned ClipWindow = 14;
  localparam longint unsigned TakeToBeat = longint'(BeatStart);
  localparam longint unsigned FlagDelay = longint'(DetectLat);
  // A level is written back within 4 clocks of the beat and is checked
  // on the clock after that.
  localparam longint unsigned LevelDelay = 5;
  localparam longint unsigned Watchdog = 64'd2_000_000;

  logic                                  clk;
  logic                                  rst_n;
  imf_ifm_beat_t                         beat;
  imf_ifm_flag_t                         flag;
  logic                                  clip;
  logic          [NumStreams-1:0][RefW-1:0] ref_level;

  imf_ifm_detect u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .beat_i     (beat),
      .flag_o     (flag),
      .clip_o     (clip),
      .ref_level_o(ref_level)
  );

  initial clk = 1'b0;
  always #1.042 clk = ~clk;

  // Expected flag record of one beat
  typedef struct {
    imf_ifm_flag_t                  flag;
    logic [1:0][RefW-1:0]           ref_after;
  } expect_t;

  // Set that may raise the clip flag
  typedef struct {
    longint unsigned take;
    bit              clip;
    bit              seen;
  } clip_set_t;

  int unsigned       errors;
  int unsigned       flags_checked;
  int unsigned       refs_checked;
  int unsigned       raw_seen;
  int unsigned       clip_sets;
  string             test_name;
  int                seed;
  longint unsigned   cycle;
  expect_t           expected       [longint unsigned];
  expect_t           level_due      [longint unsigned];
  clip_set_t         clip_queue     [$];
  longint unsigned   clip_pulses    [$];

  // Reference state of every stream
  logic [SampleW-1:0] model_prev    [NumStreams];
  longint            model_ref      [NumStreams];
  int unsigned       slot_count;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ReportLimit) $display("ERROR %0t: %s", $time, message);
  endfunction

  // Divide by a power of two, rounding toward minus infinity
  function automatic longint floor_div(input longint value, input int shift);
    longint divisor;
    divisor = longint'(1) << shift;
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  function automatic longint magnitude(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  // Judge one sample of one stream and update its reference level
  function automatic bit judge(input int unsigned stream, input logic [SampleW-1:0] sample,
                               input bit first, input imf_ifm_det_cfg_t det, output bit clipped);
    longint x;
    longint a;
    longint level8;
    bit     raw;
    x       = longint'($signed(sample));
    a       = magnitude(x - longint'($signed(model_prev[stream])));
    clipped = det.detect_en && (magnitude(x) >= longint'(det.clip));
    level8  = model_ref[stream] / (longint'(1) << 15);
    raw     = clipped || (det.detect_en && !first && a > longint'(det.floor)
                          && a * 1024 > longint'(det.k) * level8);
    // A ref_clear empties the level even in a window with detect_en clear
    if (first) begin
      if (det.ref_clear) model_ref[stream] = 0;
    end else if (det.detect_en && !raw) begin
      model_ref[stream] = model_ref[stream]
                        + floor_div(a * (longint'(1) << 23) - model_ref[stream], int'(det.shift));
    end
    model_prev[stream] = sample;
    return raw;
  endfunction

  // Drive one set over its eight beats and record what must come out
  task automatic drive_set(input logic [NumStreams-1:0][SampleW-1:0] samples, input bit first,
                           input int n, input imf_ifm_det_cfg_t det,
                           input imf_ifm_mask_cfg_t mask, input int gap);
    expect_t         entries [LaneStreams];
    bit              set_clip;
    longint unsigned take;

    // Judge the set in lane order
    set_clip = 1'b0;
    for (int i = 0; i < LaneStreams; i++) begin
      bit clipped;
      entries[i]            = '{default: '0};
      entries[i].flag.valid = 1'b1;
      entries[i].flag.beat  = BeatW'(i);
      entries[i].flag.first = first;
      entries[i].flag.index = (n > 31) ? GuardW'(31) : GuardW'(n);
      entries[i].flag.slot  = SlotW'(slot_count);
      entries[i].flag.mask  = mask;
      for (int lane = 0; lane < NumLanes; lane++) begin
        int stream;
        stream = lane * LaneStreams + i;
        entries[i].flag.flag[lane] = judge(stream, samples[stream], first, det, clipped);
        entries[i].ref_after[lane] = RefW'(model_ref[stream]);
        set_clip |= clipped;
      end
    end
    take = cycle + 1 - TakeToBeat;
    clip_queue.push_back('{take: take, clip: set_clip, seen: 1'b0});
    clip_sets += set_clip;

    // Drive the beats
    for (int i = 0; i < LaneStreams; i++) begin
      beat           = '0;
      beat.valid     = 1'b1;
      beat.beat      = BeatW'(i);
      beat.first     = first;
      beat.index     = entries[i].flag.index;
      beat.slot      = entries[i].flag.slot;
      beat.det       = det;
      beat.mask      = mask;
      beat.sample[0] = samples[i];
      beat.sample[1] = samples[i+LaneStreams];
      expected[cycle+1+FlagDelay] = entries[i];
      level_due[cycle+1+LevelDelay] = entries[i];
      @(negedge clk);
    end
    beat = '0;
    slot_count++;
    repeat (gap - LaneStreams) @(negedge clk);
  endtask

  // Check every output on every clock
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (expected.exists(cycle + 1)) begin
        expect_t entry;
        entry = expected[cycle+1];
        expected.delete(cycle + 1);
        if (flag !== entry.flag) begin
          fail($sformatf("flag beat %0d slot %0d: got valid %b flags %b tags %h, expected flags %b tags %h",
                         entry.flag.beat, entry.flag.slot, flag.valid, flag.flag, flag,
                         entry.flag.flag, entry.flag));
        end
        flags_checked++;
        raw_seen += $countones(entry.flag.flag);
      end else if (flag !== '0) begin
        fail($sformatf("flag output %h with no beat due", flag));
      end

      // Levels of the two streams of a beat, once written back
      if (level_due.exists(cycle + 1)) begin
        expect_t entry;
        entry = level_due[cycle+1];
        level_due.delete(cycle + 1);
        for (int lane = 0; lane < NumLanes; lane++) begin
          int stream;
          stream = lane * LaneStreams + int'(entry.flag.beat);
          if (ref_level[stream] !== entry.ref_after[lane]) begin
            fail($sformatf("stream %0d level %h, expected %h", stream, ref_level[stream],
                           entry.ref_after[lane]));
          end
          refs_checked++;
        end
      end

      // Clip pulses must fall within the clip window of a clipping set
      if (clip === 1'b1) begin
        bit matched;
        matched = 1'b0;
        foreach (clip_queue[i]) begin
          if (clip_queue[i].clip && cycle + 1 > clip_queue[i].take
              && cycle + 1 <= clip_queue[i].take + ClipWindow) begin
            clip_queue[i].seen = 1'b1;
            matched = 1'b1;
          end
        end
        if (!matched) fail("clip pulse with no clipping set within its window");
      end else if (clip !== 1'b0) begin
        fail("clip output unknown");
      end
      while (clip_queue.size() != 0 && clip_queue[0].take + ClipWindow < cycle + 1) begin
        if (clip_queue[0].clip && !clip_queue[0].seen) begin
          fail($sformatf("set taken at %0d clips and no clip pulse came", clip_queue[0].take));
        end
        void'(clip_queue.pop_front());
      end
    end
  end

  // Draw settings with their extremes
  function automatic imf_ifm_det_cfg_t random_det(input int detect_pct);
    imf_ifm_det_cfg_t det;
    det.detect_en = ($urandom_range(99) < detect_pct);
    det.ref_clear = ($urandom_range(4) == 0);
    case ($urandom_range(5))
      0: det.floor = '0;
      1: det.floor = '1;
      2: det.floor = FloorReset;
      default: det.floor = FloorW'($urandom_range(400));
    endcase
    case ($urandom_range(5))
      0: det.k = '0;
      1: det.k = '1;
      2: det.k = KReset;
      default: det.k = KW'($urandom_range(1, 255));
    endcase
    case ($urandom_range(5))
      0: det.shift = 4'd1;
      1: det.shift = 4'd12;
      2: det.shift = 4'd15;
      default: det.shift = ShiftW'($urandom_range(1, 15));
    endcase
    case ($urandom_range(19))
      0: det.clip = '0;
      1: det.clip = '1;
      2, 3: det.clip = 16'd32768;
      4, 5: det.clip = 16'($urandom_range(100, 5000));
      default: det.clip = ClipReset;
    endcase
    return det;
  endfunction

  function automatic imf_ifm_mask_cfg_t random_mask();
    imf_ifm_mask_cfg_t mask;
    mask.per_stream_en = 1'($urandom);
    mask.joint_en      = 1'($urandom);
    mask.vote          = VoteW'($urandom_range(1, 16));
    mask.guard_pre     = GuardW'($urandom);
    mask.guard_post    = GuardW'($urandom);
    return mask;
  endfunction

  // Draw one sample of a window's noise, with bursts and full-scale values
  function automatic logic [SampleW-1:0] random_sample(input int amplitude, input int burst_pct);
    int pick;
    pick = int'($urandom_range(999));
    if (pick < 15) return 16'h8000;
    if (pick < 30) return 16'h7FFF;
    if (pick < 30 + 10 * burst_pct) return SampleW'($urandom);
    return SampleW'(int'($urandom_range(2 * amplitude)) - amplitude);
  endfunction

  // Run one window of random sets
  task automatic run_window(input int length, input imf_ifm_det_cfg_t det, input int amplitude,
                            input int burst_pct, input int min_gap, input int max_gap);
    imf_ifm_mask_cfg_t mask;
    mask = random_mask();
    for (int n = 0; n < length; n++) begin
      logic [NumStreams-1:0][SampleW-1:0] samples;
      int                                 gap;
      for (int s = 0; s < NumStreams; s++) samples[s] = random_sample(amplitude, burst_pct);
      gap = int'($urandom_range(min_gap, max_gap));
      drive_set(samples, n == 0, n, det, mask, gap);
    end
  endtask

  // Grow the level from zero on steady noise at one shift
  task automatic bootstrap(input logic [ShiftW-1:0] shift, input int amplitude);
    imf_ifm_det_cfg_t det;
    longint           level_sum;
    det           = '0;
    det.detect_en = 1'b1;
    det.ref_clear = 1'b1;
    det.floor     = FloorReset;
    det.k         = KReset;
    det.shift     = shift;
    det.clip      = ClipReset;
    run_window(600, det, amplitude, 0, 8, 8);
    level_sum = 0;
    for (int s = 0; s < NumStreams; s++) level_sum += model_ref[s];
    $display("detect_bootstrap: shift %0d, amplitude %0d, mean level %0d/256 after 600 sets",
             shift, amplitude, level_sum / longint'(NumStreams) / (longint'(1) << 15));
    if (level_sum == 0) fail($sformatf("every level still zero at shift %0d", shift));
  endtask

  // Directed cases
  task automatic run_cases();
    imf_ifm_det_cfg_t                   det;
    logic [NumStreams-1:0][SampleW-1:0] samples;
    imf_ifm_mask_cfg_t                  mask;
    mask = random_mask();

    $display("detect_cases: clip at -32768 with clip 32768, and clip 0");
    det           = '0;
    det.detect_en = 1'b1;
    det.floor     = FloorReset;
    det.k         = KReset;
    det.shift     = 4'd6;
    det.clip      = 16'd32768;
    for (int s = 0; s < NumStreams; s++) samples[s] = (s % 2 == 0) ? 16'h8000 : 16'h7FFF;
    drive_set(samples, 1'b1, 0, det, mask, 8);
    drive_set(samples, 1'b0, 1, det, mask, 8);
    det.clip = '0;
    for (int s = 0; s < NumStreams; s++) samples[s] = '0;
    drive_set(samples, 1'b1, 0, det, mask, 8);

    $display("detect_cases: full-scale steps, k of 0, floor of 65535");
    det.clip  = ClipReset;
    det.k     = '0;
    det.floor = '1;
    det.shift = 4'd1;
    for (int n = 0; n < 6; n++) begin
      for (int s = 0; s < NumStreams; s++) samples[s] = (n % 2 == 0) ? 16'h8001 : 16'h7FFF;
      drive_set(samples, n == 0, n, det, mask, 8);
    end
    det.floor = '0;
    for (int n = 0; n < 6; n++) begin
      for (int s = 0; s < NumStreams; s++) samples[s] = (n % 2 == 0) ? 16'h8001 : 16'h7FFF;
      drive_set(samples, n == 0, n, det, mask, 8);
    end

    $display("detect_cases: detect_en off, with and without ref_clear");
    det.detect_en = 1'b1;
    det.ref_clear = 1'b0;
    run_window(10, det, 300, 0, 8, 9);
    det.detect_en = 1'b0;
    det.clip      = '0;
    run_window(10, det, 3000, 5, 8, 9);
    det.ref_clear = 1'b1;
    run_window(10, det, 3000, 5, 8, 9);

    $display("detect_cases: ref_clear with detection on, windows of one set");
    det.detect_en = 1'b1;
    det.clip      = ClipReset;
    det.k         = KReset;
    det.floor     = FloorReset;
    for (int w = 0; w < 6; w++) run_window(1, det, 500, 0, 8, 12);
    run_window(30, det, 200, 1, 8, 8);

    $display("detect_cases: reset in the middle of a window, then a window without ref_clear");
    det.ref_clear = 1'b0;
    run_window(20, det, 200, 1, 8, 8);
    for (int s = 0; s < NumStreams; s++) samples[s] = SampleW'($urandom);
    drive_set(samples, 1'b0, 20, det, mask, 11);
    rst_n = 1'b0;
    expected.delete();
    level_due.delete();
    clip_queue.delete();
    for (int s = 0; s < NumStreams; s++) model_ref[s] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    run_window(30, det, 200, 1, 8, 8);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "detect_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors        = 0;
    flags_checked = 0;
    refs_checked  = 0;
    raw_seen      = 0;
    clip_sets     = 0;
    slot_count    = 0;
    cycle         = 0;
    beat          = '0;
    for (int s = 0; s < NumStreams; s++) begin
      model_prev[s] = '0;
      model_ref[s]  = 0;
    end

    // Reset
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "detect_bootstrap": begin
        bootstrap(4'd1, 40);
        bootstrap(4'd12, 40);
        bootstrap(4'd15, 40);
        bootstrap(4'd12, 2);
      end
      "detect_cases": run_cases();
      "detect_random": begin
        for (int w = 0; w < 120; w++) begin
          int length;
          int amplitude;
          length    = ($urandom_range(3) == 0) ? 1 : int'($urandom_range(2, 60));
          amplitude = int'($urandom_range(1, 3000));
          run_window(length, random_det(85), amplitude, int'($urandom_range(3)), 8,
                     ($urandom_range(1) == 0) ? 8 : 20);
        end
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (20) @(negedge clk);

    // Every level at rest
    for (int s = 0; s < NumStreams; s++) begin
      if (ref_level[s] !== RefW'(model_ref[s])) begin
        fail($sformatf("stream %0d level %h at rest, expected %h", s, ref_level[s],
                       RefW'(model_ref[s])));
      end
    end
    if (expected.size() != 0) fail($sformatf("%0d beats never checked", expected.size()));

    $display("%s: %0d beats, %0d raw flags, %0d levels checked, %0d clipping sets", test_name,
             flags_checked, raw_seen, refs_checked, clip_sets);
    if (flags_checked == 0) fail("no beat was checked");
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "detection bench failed");
    end
    $finish;
  end

  // Stop a run that hangs
  initial begin
    wait (cycle > Watchdog);
    $display("TEST %s FAILED (watchdog at %0d clocks)", test_name, cycle);
    $fatal(1, "watchdog");
  end

endmodule
