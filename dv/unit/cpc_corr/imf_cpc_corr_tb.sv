// Cascade correlator unit testbench

`timescale 1ns / 1ps

module imf_cpc_corr_tb;
  import imf_cpc_pkg::*;

  localparam int ReportLimit = 30;
  localparam longint SumMask = (64'd1 << CpcSumW) - 1;
  localparam longint PhaseMask = (64'd1 << CpcNcoW) - 1;
  localparam real TwoPi = 6.283185307179586;
  localparam int FlushDone = 50;
  localparam int ClipWithin = 22;

  // Expected matrix word of one channel
  typedef struct {
    bit     written;
    longint sum_i;
    longint sum_q;
    bit     clip;
  } word_t;

  // Window settings the reference reads
  typedef struct {
    int unsigned freq;
    int unsigned win_step;
    bit          win_en;
    int          clip;
  } set_cfg_t;

  logic clk;
  logic rst_n;
  imf_cpc_run_t run;
  imf_cpc_meas_t meas;
  imf_cpc_mat_req_t mat_req;
  logic [CpcMatrixW-1:0] mat_rdata;
  imf_cpc_close_t close_sums;
  logic clip_evt;

  string test_name;
  int seed;
  int errors;
  longint cyc;
  word_t matrix[CpcChannels];
  longint clip_due[$];
  int count_windows;
  int count_sets;
  int count_words;
  int count_closing;
  int count_clips;
  int count_dropped;
  int count_windowed;
  int count_bank_checks;
  int lasts_sent;
  bit reading;

  imf_cpc_corr dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .run_i      (run),
      .meas_i     (meas),
      .mat_req_i  (mat_req),
      .mat_rdata_o(mat_rdata),
      .close_o    (close_sums),
      .clip_o     (clip_evt)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(string text);
    errors++;
    if (errors <= ReportLimit) $display("cpc_corr: ERROR at clock %0d: %s", cyc, text);
  endtask

  // Reference tables from the formulas
  function automatic longint round_half_up(real value);
    return longint'($floor(value + 0.5));
  endfunction

  function automatic longint cos_ref(int unsigned p);
    return round_half_up(32767.0 * $cos(TwoPi * real'(p) / 1024.0));
  endfunction

  function automatic longint sin_ref(int unsigned p);
    return round_half_up(32767.0 * $sin(TwoPi * real'(p) / 1024.0));
  endfunction

  function automatic longint hann_ref(int unsigned i);
    longint value;
    value = round_half_up(32768.0 * (1.0 - $cos(TwoPi * real'(i) / 1024.0)));
    return (value > 65535) ? 65535 : value;
  endfunction

  function automatic longint floor_div16(longint value);
    return value >>> 16;
  endfunction

  // Reference of measured set m
  function automatic void reference(set_cfg_t cfg, int m, output longint c, output longint s);
    longint unsigned phase;
    longint unsigned window;
    int unsigned p;
    int unsigned i;
    phase = (longint'(m) * longint'(cfg.freq)) & PhaseMask;
    p = int'(phase >> 22);
    c = cos_ref(p);
    s = sin_ref(p);
    if (cfg.win_en) begin
      window = (longint'(m) * longint'(cfg.win_step)) & PhaseMask;
      i = int'(window >> 22);
      c = floor_div16(c * hann_ref(i));
      s = floor_div16(s * hann_ref(i));
    end
  endfunction

  function automatic longint sample_of(logic [CpcSetW-1:0] data, int r);
    return longint'($signed(data[r*CpcSampleW+:CpcSampleW]));
  endfunction

  function automatic logic [CpcSampleW-1:0] draw_sample(int scale);
    int kind;
    kind = $urandom_range(0, 99);
    if (kind < 3) return 16'h8000;
    if (kind < 6) return 16'h7FFF;
    if (kind < 9) return 16'h8001;
    return CpcSampleW'($signed($urandom_range(0, 2 * scale) - scale));
  endfunction

  function automatic set_cfg_t draw_cfg(int len);
    set_cfg_t cfg;
    cfg.freq = $urandom();
    cfg.win_en = $urandom_range(0, 2) != 0;
    cfg.win_step = ($urandom_range(0, 3) != 0) ?
        int'(((64'd1 << 32) + longint'(len / 2)) / longint'(len)) : $urandom();
    case ($urandom_range(
        0, 3
    ))
      0: cfg.clip = 32767;
      1: cfg.clip = 65535;
      2: cfg.clip = $urandom_range(1000, 32768);
      default: cfg.clip = $urandom_range(0, 65535);
    endcase
    return cfg;
  endfunction

  task automatic apply_cfg(set_cfg_t cfg);
    imf_cpc_run_t next;
    next = run;
    next.cfg.freq = cfg.freq;
    next.cfg.win_step = cfg.win_step;
    next.cfg.win_en = cfg.win_en;
    next.cfg.clip = CpcClipW'(cfg.clip);
    next.cfg.len = CpcLenW'($urandom());
    next.cfg.skip = CpcSkipW'($urandom());
    next.codes = {4{$urandom()}};
    run = next;
  endtask

  task automatic wait_clocks(int count);
    repeat (count) @(negedge clk);
  endtask

  // Read one matrix word through the solve port
  task automatic read_word(int chan, output logic [CpcMatrixW-1:0] word);
    @(negedge clk);
    mat_req.req  = 1'b1;
    mat_req.addr = CpcChanW'(chan);
    @(negedge clk);
    mat_req.req = 1'b0;
    mat_req.addr = '0;
    word = mat_rdata;
  endtask

  task automatic check_word(int chan, word_t expected, string where);
    logic [CpcMatrixW-1:0] word;
    logic [CpcMatrixW-1:0] want;
    read_word(chan, word);
    want = '0;
    want[CpcSumW-1:0] = expected.sum_i[CpcSumW-1:0];
    want[2*CpcSumW-1:CpcSumW] = expected.sum_q[CpcSumW-1:0];
    want[CpcMatIqW] = expected.clip;
    count_words++;
    if (word !== want) begin
      fail($sformatf(
           "%s: channel %0d reads I %h Q %h clip %b pad %h, expected I %h Q %h clip %b",
           where,
           chan,
           word[CpcSumW-1:0],
           word[2*CpcSumW-1:CpcSumW],
           word[CpcMatIqW],
           word[CpcMatrixW-1:CpcMatIqW+1],
           want[CpcSumW-1:0],
           want[2*CpcSumW-1:CpcSumW],
           want[CpcMatIqW]
           ));
    end
  endtask

  // Read back the words of one transmitter after its flush
  task automatic read_back(int tx, word_t expected[CpcRx]);
    reading = 1'b1;
    wait_clocks(FlushDone);
    for (int r = 0; r < CpcRx; r++) begin
      check_word(CpcRx * tx + r, expected[r], "flush");
    end
    reading = 1'b0;
  endtask

  // Check the closing window in the flush bank until the next last
  task automatic check_close(longint sum_i[CpcRx], longint sum_q[CpcRx], bit clip[CpcRx]);
    longint ready;
    int lasts;
    ready = cyc + CpcFlushLat - 2;
    lasts = lasts_sent;
    wait (cyc == ready);
    @(negedge clk);
    while (lasts_sent == lasts) begin
      compare_close(sum_i, sum_q, clip);
      @(negedge clk);
    end
  endtask

  // Compare the flush bank with the closing window
  task automatic compare_close(longint sum_i[CpcRx], longint sum_q[CpcRx], bit clip[CpcRx]);
    count_bank_checks++;
    for (int r = 0; r < CpcRx; r++) begin
      if ((close_sums.sum_i[r] !== sum_i[r][CpcSumW-1:0]) ||
          (close_sums.sum_q[r] !== sum_q[r][CpcSumW-1:0]) || (close_sums.clip[r] !== clip[r])) begin
        fail($sformatf(
             "closing receiver %0d: I %h Q %h clip %b, expected I %h Q %h clip %b",
             r,
             close_sums.sum_i[r],
             close_sums.sum_q[r],
             close_sums.clip[r],
             sum_i[r][CpcSumW-1:0],
             sum_q[r][CpcSumW-1:0],
             clip[r]
             ));
      end
    end
  endtask

  // Drive one window of measured sets
  task automatic send_window(int tx, bit first_win, bit closing, int sets, bit with_last,
                             int gap_max);
    set_cfg_t cfg;
    longint sum_i[CpcRx];
    longint sum_q[CpcRx];
    bit clip[CpcRx];
    int scale;
    longint c;
    longint s;
    logic [CpcSetW-1:0] data;

    // Change the settings while the lanes rest
    cfg = draw_cfg(sets);
    apply_cfg(cfg);
    if (cfg.win_en) count_windowed++;
    scale = (1 << $urandom_range(4, 15)) - 1;
    for (int r = 0; r < CpcRx; r++) begin
      sum_i[r] = 0;
      sum_q[r] = 0;
      clip[r]  = 1'b0;
    end

    for (int m = 0; m < sets; m++) begin
      for (int r = 0; r < CpcRx; r++) begin
        data[r*CpcSampleW+:CpcSampleW] = draw_sample(scale);
      end
      reference(cfg, m, c, s);
      for (int r = 0; r < CpcRx; r++) begin
        longint x;
        longint magnitude;
        x = sample_of(data, r);
        magnitude = (x < 0) ? -x : x;
        sum_i[r] = (sum_i[r] + x * c) & SumMask;
        sum_q[r] = (sum_q[r] - x * s) & SumMask;
        if (magnitude >= cfg.clip) clip[r] = 1'b1;
      end
      @(negedge clk);
      meas.valid = 1'b1;
      meas.first = (m == 0);
      meas.last  = with_last && (m == sets - 1);
      if (meas.last) lasts_sent++;
      meas.tx = CpcTxIdxW'(tx);
      meas.first_win = first_win;
      meas.closing = closing;
      meas.data = data;
      count_sets++;
      @(negedge clk);
      meas.valid = 1'b0;
      meas.first = $urandom();
      meas.last  = $urandom();
      meas.data  = {8{$urandom()}};
      if (with_last && (m == sets - 1)) begin
        predict(tx, first_win, closing, sum_i, sum_q, clip);
      end
      wait_clocks(CpcSetPeriod - 2 + $urandom_range(0, gap_max));
    end
    if (!with_last) count_dropped++;
  endtask

  // Predict the flush, the bank and the clip event of a counted window
  task automatic predict(int tx, bit first_win, bit closing, longint sum_i[CpcRx],
                         longint sum_q[CpcRx], bit clip[CpcRx]);
    bit any_clip;
    word_t expected[CpcRx];

    count_windows++;
    any_clip = 1'b0;
    for (int r = 0; r < CpcRx; r++) any_clip |= clip[r];
    if (any_clip) clip_due.push_back(cyc);
    if (closing) begin
      count_closing++;
      fork
        check_close(sum_i, sum_q, clip);
      join_none
      return;
    end
    for (int r = 0; r < CpcRx; r++) begin
      int chan;
      chan = CpcRx * tx + r;
      if (first_win || !matrix[chan].written) begin
        matrix[chan].sum_i = sum_i[r];
        matrix[chan].sum_q = sum_q[r];
        matrix[chan].clip  = clip[r];
      end else begin
        matrix[chan].sum_i = (matrix[chan].sum_i + sum_i[r]) & SumMask;
        matrix[chan].sum_q = (matrix[chan].sum_q + sum_q[r]) & SumMask;
        matrix[chan].clip  = matrix[chan].clip | clip[r];
      end
      matrix[chan].written = 1'b1;
      expected[r] = matrix[chan];
    end
    fork
      read_back(tx, expected);
    join_none
  endtask

  // Check every clip pulse against a counted window with a clip bit
  always @(negedge clk) begin
    if (rst_n && clip_evt) begin
      count_clips++;
      if (clip_due.size() == 0) begin
        fail("clip pulse without a clipped window");
      end else begin
        if (cyc - clip_due[0] > ClipWithin) begin
          fail($sformatf("clip pulse %0d clocks after the last set", cyc - clip_due[0]));
        end
        void'(clip_due.pop_front());
      end
    end
    if (rst_n && (clip_due.size() != 0) && (cyc - clip_due[0] > ClipWithin)) begin
      fail("clipped window without a clip pulse");
      void'(clip_due.pop_front());
    end
  end

  // Windows of several transmitters, each written first and then added
  task automatic run_windows(int count, int gap_max, int sets_min, int sets_max, bit drops);
    bit seen[CpcTx];
    int tx;
    int sets;
    bit closing;
    bit with_last;
    for (int t = 0; t < CpcTx; t++) seen[t] = 1'b0;
    for (int w = 0; w < count; w++) begin
      tx = $urandom_range(0, 5);
      sets = $urandom_range(sets_min, sets_max);
      closing = ($urandom_range(0, 5) == 0);
      with_last = !drops || ($urandom_range(0, 2) != 0);
      send_window(tx, !seen[tx] || ($urandom_range(0, 9) == 0), closing, sets, with_last, gap_max);
      if (with_last && !closing) seen[tx] = 1'b1;
      if (gap_max != 0) wait_clocks($urandom_range(0, 40));
    end
  endtask

  // Read every written word at the end
  task automatic final_check();
    wait_clocks(FlushDone + 2 * CpcRx);
    wait (!reading);
    for (int chan = 0; chan < CpcChannels; chan++) begin
      if (matrix[chan].written) check_word(chan, matrix[chan], "final");
    end
    if (clip_due.size() != 0) fail("clip pulses missing at the end");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cpc_corr_windows";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cyc = 0;
    count_windows = 0;
    count_sets = 0;
    count_words = 0;
    count_closing = 0;
    count_clips = 0;
    count_dropped = 0;
    count_windowed = 0;
    count_bank_checks = 0;
    lasts_sent = 0;
    reading = 1'b0;
    for (int chan = 0; chan < CpcChannels; chan++) matrix[chan] = '{default: 0};
    rst_n = 1'b0;
    run = '0;
    meas = '0;
    mat_req = '0;
    $display("cpc_corr: test %s, seed %0d", test_name, seed);
    wait_clocks(4);
    rst_n = 1'b1;
    wait_clocks(4);

    case (test_name)
      "cpc_corr_windows": run_windows(30, 4, 64, 160, 1'b0);
      "cpc_corr_backtoback": run_windows(30, 0, 64, 130, 1'b0);
      "cpc_corr_dropped": run_windows(40, 3, 64, 120, 1'b1);
      "cpc_corr_long": run_windows(6, 0, 4000, 4096, 1'b0);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    final_check();
    lasts_sent++;

    $display("cpc_corr: %0d counted windows (%0d closing, %0d with the window), %0d dropped",
             count_windows, count_closing, count_windowed, count_dropped);
    $display("cpc_corr: %0d sets, %0d matrix words, %0d bank states and %0d clip pulses checked",
             count_sets, count_words, count_bank_checks, count_clips);
    if (count_windows == 0 || count_words == 0) fail("nothing was checked");
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "correlator bench failed");
    end
    $finish;
  end

endmodule
