// Calibration solve unit testbench

`timescale 1ns / 1ps

module imf_cpc_solve_tb;
  import imf_cpc_pkg::*;
  import imf_mon_model_pkg::cordic;

  localparam int ReportLimit = 30;
  localparam int LatencyLimit = 3900;
  localparam int Turn = 1 << CpcPhaseW;
  localparam int HalfTurn = 1 << (CpcPhaseW - 1);

  // Expected outcome of one channel after pass 1
  typedef struct {
    int unsigned angle;
    int unsigned phi;
    int unsigned mag;
    int          exp;
    bit          clip;
    bit          valid;
  } chan_exp_t;

  // Knobs of one scene
  typedef struct {
    int  dead_tx;
    int  dead_rx;
    int  dead_chip;
    int  clipped;
    int  noise;
    int  motion;
    bit  close_clip_all;
    bit  wild;
    bit  zero_words;
    real mask_density;
  } knobs_t;

  logic                                clk;
  logic                                rst_n;
  imf_cpc_run_t                        run;
  logic                                start;
  imf_cpc_mat_req_t                    mat_req;
  logic             [  CpcMatrixW-1:0] mat_rdata;
  imf_cpc_close_t                      close_sums;
  imf_cpc_tab_req_t                    tab_req;
  logic             [CpcPhaseRamW-1:0] tab_rdata;
  imf_cpc_result_t                     result;

  logic             [  CpcMatrixW-1:0] matrix              [CpcChannels];
  int unsigned                         ref_table           [CpcChannels];
  chan_exp_t                           chan_exp            [CpcChannels];
  chan_exp_t                           close_exp           [      CpcRx];
  imf_cpc_result_t                     exp_result;

  string                               test_name;
  int                                  seed;
  int                                  errors;
  bit                                  solving;
  longint                              clock_count;
  int                                  max_latency;
  int                                  min_latency;
  int                                  count_solves;
  int                                  count_valid;
  int                                  count_ref_faults;
  int                                  count_resid_faults;
  int                                  count_motion_faults;
  int                                  count_bus;

  imf_cpc_solve u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .run_i      (run),
      .start_i    (start),
      .mat_req_o  (mat_req),
      .mat_rdata_i(mat_rdata),
      .close_i    (close_sums),
      .tab_req_i  (tab_req),
      .tab_rdata_o(tab_rdata),
      .result_o   (result)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) clock_count <= clock_count + 1;

  // Play the matrix RAM's read port
  always @(posedge clk) begin
    if (mat_req.req) begin
      mat_rdata <= matrix[mat_req.addr];
      if (!solving) fail($sformatf("matrix read of channel %0d outside a solve", mat_req.addr));
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= ReportLimit) $display("ERROR %0t: %s", $time, message);
  endfunction

  // Spec arithmetic
  function automatic int unsigned turn_mod(longint value);
    longint m;
    m = value % Turn;
    if (m < 0) m += Turn;
    return int'(m);
  endfunction

  function automatic int wrap(longint value);
    int unsigned m;
    m = turn_mod(value);
    return (m >= HalfTurn) ? int'(m) - Turn : int'(m);
  endfunction

  function automatic int unsigned pivot_mean(int unsigned values[$]);
    longint sum;
    longint recip;
    longint k;
    k   = values.size();
    sum = 0;
    foreach (values[j]) sum += wrap(longint'(values[j]) - longint'(values[0]));
    recip = longint'($floor(16777216.0 / real'(k) + 0.5));
    return turn_mod(longint'(values[0]) + ((sum * recip + (longint'(1) << 23)) >>> 24));
  endfunction

  function automatic longint sext48(logic [CpcSumW-1:0] word);
    return longint'(signed'(word));
  endfunction

  // Normalize, CORDIC and judge one complex sum
  function automatic chan_exp_t judge(logic [CpcSumW-1:0] i_word, logic [CpcSumW-1:0] q_word,
                                      bit clip, bit enabled, int unsigned ref_phase);
    chan_exp_t c;
    longint i_value;
    longint q_value;
    longint i_norm;
    longint q_norm;
    int unsigned angle;
    int unsigned mag;
    longint unsigned big_mag;
    i_value = sext48(i_word);
    q_value = sext48(q_word);
    for (c.exp = 0; c.exp <= 32; c.exp++) begin
      i_norm = i_value >>> c.exp;
      q_norm = q_value >>> c.exp;
      if (i_norm >= -32768 && i_norm <= 32767 && q_norm >= -32768 && q_norm <= 32767) break;
    end
    cordic(16'(i_norm), 16'(q_norm), angle, mag);
    big_mag = longint'(mag) << c.exp;
    c.angle = angle;
    c.phi   = turn_mod(longint'(angle) - longint'(ref_phase));
    c.mag   = mag;
    c.clip  = clip;
    c.valid = enabled && !clip && big_mag >= (longint'(run.cfg.mag_min) << CpcMagMinLsb);
    return c;
  endfunction

  // Expected result of the solve from the matrix, the closing sums and the table
  task automatic predict();
    int unsigned  list      [    $];
    bit           rx_has    [CpcRx];
    int unsigned  rx_mean   [CpcRx];
    bit           tx_has    [CpcTx];
    int unsigned  tx_mean   [CpcTx];
    int unsigned  max_resid;
    int           motion;
    bit           any_valid;
    int           r_ref;
    int           t_ref;
    imf_cpc_cfg_t cfg;
    cfg   = run.cfg;
    r_ref = cfg.ref_rx;
    t_ref = cfg.ref_tx;

    // Pass 1
    for (int c = 0; c < CpcChannels; c++) begin
      int t;
      int r;
      t = c / CpcRx;
      r = c % CpcRx;
      chan_exp[c] = judge(
          matrix[c][CpcSumW-1:0],
          matrix[c][CpcMatIqW-1:CpcSumW],
          matrix[c][CpcMatIqW],
          cfg.tx_mask[t] && cfg.rx_mask[r],
          ref_table[c]
      );
      if (!cfg.tx_mask[t]) begin
        chan_exp[c].phi   = 0;
        chan_exp[c].mag   = 0;
        chan_exp[c].exp   = 0;
        chan_exp[c].clip  = 0;
        chan_exp[c].valid = 0;
      end
    end
    for (int r = 0; r < CpcRx; r++) begin
      close_exp[r] =
          judge(close_sums.sum_i[r], close_sums.sum_q[r], close_sums.clip[r], cfg.rx_mask[r], 0);
    end

    // Pass 2
    for (int r = 0; r < CpcRx; r++) begin
      list.delete();
      for (int t = 0; t < CpcTx; t++) begin
        if (chan_exp[16*t+r].valid && chan_exp[16*t+r_ref].valid)
          list.push_back(turn_mod(
                         longint'(chan_exp[16*t+r].phi) - longint'(chan_exp[16*t+r_ref].phi)));
      end
      rx_has[r]  = list.size() > 0;
      rx_mean[r] = rx_has[r] ? pivot_mean(list) : 0;
    end

    // Pass 3
    max_resid = 0;
    for (int t = 0; t < CpcTx; t++) begin
      tx_has[t]  = 0;
      tx_mean[t] = 0;
      if (!cfg.tx_mask[t]) continue;
      list.delete();
      for (int r = 0; r < CpcRx; r++) begin
        if (chan_exp[16*t+r].valid && rx_has[r])
          list.push_back(turn_mod(longint'(chan_exp[16*t+r].phi) - longint'(rx_mean[r])));
      end
      if (list.size() == 0) continue;
      tx_has[t]  = 1;
      tx_mean[t] = pivot_mean(list);
      foreach (list[j]) begin
        int residual;
        residual = wrap(longint'(list[j]) - longint'(tx_mean[t]));
        if (residual < 0) residual = -residual;
        if (residual > int'(max_resid)) max_resid = residual;
      end
    end

    // Motion
    list.delete();
    for (int r = 0; r < CpcRx; r++) begin
      if (close_exp[r].valid && chan_exp[16*t_ref+r].valid)
        list.push_back(turn_mod(longint'(close_exp[r].angle) - longint'(chan_exp[16*t_ref+r].angle)
                       ));
    end
    exp_result = '0;
    exp_result.motion_has = list.size() > 0;
    motion = exp_result.motion_has ? wrap(pivot_mean(list)) : 0;
    exp_result.motion = CpcPhaseW'(motion);

    // Outcome
    exp_result.ref_fault = !rx_has[r_ref] || !tx_has[t_ref];
    if (!exp_result.ref_fault) begin
      exp_result.resid_fault = max_resid > cfg.resid_max;
      exp_result.motion_fault = !exp_result.motion_has ||
          ((motion < 0) ? -motion : motion) > int'(cfg.motion_max);
    end
    exp_result.max_resid = CpcPhaseW'(max_resid);
    for (int t = 0; t < CpcTx; t++) begin
      exp_result.tx_has[t] = tx_has[t] && tx_has[t_ref];
      if (exp_result.tx_has[t])
        exp_result.tx_phase[t] = CpcPhaseW'(turn_mod(longint'(tx_mean[t]) - tx_mean[t_ref]));
      exp_result.tx_fault[t] = cfg.tx_mask[t] && !exp_result.tx_has[t];
    end
    for (int r = 0; r < CpcRx; r++) begin
      exp_result.rx_has[r] = rx_has[r];
      if (rx_has[r]) exp_result.rx_phase[r] = CpcPhaseW'(rx_mean[r]);
      exp_result.rx_fault[r] = cfg.rx_mask[r] && !rx_has[r];
    end
    for (int k = 0; k < CpcChips; k++) begin
      bit rx_on;
      bit tx_on;
      bit rx_live;
      bit tx_live;
      rx_on   = 0;
      tx_on   = 0;
      rx_live = 0;
      tx_live = 0;
      for (int j = 4 * k; j < 4 * k + 4; j++) begin
        rx_on |= cfg.rx_mask[j];
        tx_on |= cfg.tx_mask[j];
        for (int o = 0; o < CpcTx; o++) begin
          rx_live |= chan_exp[16*o+j].valid;
          tx_live |= chan_exp[16*j+o].valid;
        end
      end
      exp_result.chip_fault[k] = (rx_on && !rx_live) || (tx_on && !tx_live);
    end
  endtask

  // Bus access to the phase RAM while idle
  task automatic bus_read(int chan, output logic [CpcPhaseRamW-1:0] word);
    @(posedge clk);
    tab_req.req    <= 1'b1;
    tab_req.we     <= 1'b0;
    tab_req.result <= $urandom_range(0, 1);
    tab_req.high   <= $urandom_range(0, 1);
    tab_req.chan   <= CpcChanW'(chan);
    @(posedge clk);
    tab_req.req <= 1'b0;
    #0.1;
    word = tab_rdata;
    repeat ($urandom_range(1, 3)) @(posedge clk);
    count_bus++;
  endtask

  task automatic bus_write(int chan, int unsigned value, logic [2:0] strb);
    @(posedge clk);
    tab_req.req    <= 1'b1;
    tab_req.we     <= 1'b1;
    tab_req.result <= 1'b0;
    tab_req.high   <= 1'b0;
    tab_req.chan   <= CpcChanW'(chan);
    tab_req.wdata  <= CpcPhaseW'(value);
    tab_req.strb   <= strb;
    @(posedge clk);
    tab_req.req <= 1'b0;
    repeat ($urandom_range(2, 4)) @(posedge clk);
    for (int b = 0; b < CpcPhaseW; b++) begin
      if (strb[b<8?0 : (b<16?1 : 2)]) ref_table[chan][b] = value[b];
    end
    count_bus++;
  endtask

  // Write the whole table, with some words in several strobed parts
  task automatic write_table();
    for (int c = 0; c < CpcChannels; c++) begin
      int unsigned value;
      value = $urandom_range(0, Turn - 1);
      if ($urandom_range(0, 7) == 0) begin
        bus_write(c, $urandom, 3'b001);
        bus_write(c, $urandom, 3'b010);
        bus_write(c, $urandom, 3'b100);
        bus_write(c, value, 3'($urandom_range(0, 7)));
      end else begin
        bus_write(c, value, 3'b111);
      end
    end
  endtask

  // Check every word against the expected result and reference
  task automatic check_table(bit after_solve);
    logic [CpcPhaseRamW-1:0] word;
    logic [CpcPhaseRamW-1:0] expected;
    for (int c = 0; c < CpcChannels; c++) begin
      bus_read(c, word);
      if (word[CpcPrRefLsb+:CpcPhaseW] !== CpcPhaseW'(ref_table[c]))
        fail(
            $sformatf(
            "channel %0d reference %0h, expected %0h", c, word[CpcPrRefLsb+:CpcPhaseW], ref_table[c]
            ));
      if (!after_solve) continue;
      expected = '0;
      expected[CpcPrRefLsb+:CpcPhaseW] = CpcPhaseW'(ref_table[c]);
      expected[CpcPrPhaseLsb+:CpcPhaseW] = CpcPhaseW'(chan_exp[c].phi);
      expected[CpcPrMagLsb+:CpcMagW] = CpcMagW'(chan_exp[c].mag);
      expected[CpcPrExpLsb+:CpcExpW] = CpcExpW'(chan_exp[c].exp);
      expected[CpcPrValidBit] = chan_exp[c].valid;
      expected[CpcPrClipBit] = chan_exp[c].clip;
      if (word !== expected)
        fail($sformatf("channel %0d result word %016h, expected %016h", c, word, expected));
    end
  endtask

  // Complex sum of a magnitude and an angle in turns
  function automatic logic [CpcSumW-1:0] sum_word(real amplitude, real turns, bit quadrature);
    real value;
    value = quadrature ? amplitude * $sin(2.0 * 3.14159265358979 * turns) :
        amplitude * $cos(2.0 * 3.14159265358979 * turns);
    return CpcSumW'(longint'($floor(value + 0.5)));
  endfunction

  function automatic real random_amplitude(int low_log2, int high_log2);
    return 2.0 **
        (real'(low_log2) + real'($urandom_range(0, 1000)) / 1000.0 * real'(high_log2 - low_log2));
  endfunction

  function automatic int unsigned random_mask(real density);
    int unsigned mask;
    mask = 0;
    for (int b = 0; b < 16; b++) begin
      if (real'($urandom_range(0, 999)) < density * 1000.0) mask[b] = 1'b1;
    end
    return mask;
  endfunction

  function automatic real noise_turns(int spread);
    return real'($urandom_range(0, 2 * spread) - spread) / real'(Turn);
  endfunction

  // Draw the settings, the matrix and the closing sums of one solve
  task automatic make_scene(knobs_t k);
    real tx_angle[CpcTx];
    real rx_angle[CpcRx];
    real amplitude;
    real motion_turns;
    int dead_chip;
    imf_cpc_cfg_t cfg;
    cfg = '0;
    cfg.tx_mask = CpcTx'(random_mask(k.mask_density));
    cfg.rx_mask = CpcRx'(random_mask(k.mask_density));
    if ($urandom_range(0, 3) != 0) begin
      cfg.tx_mask |= CpcTx'(1) << $urandom_range(0, 15);
      cfg.rx_mask |= CpcRx'(1) << $urandom_range(0, 15);
    end
    cfg.ref_tx = CpcTxIdxW'($urandom_range(0, 15));
    cfg.ref_rx = CpcRxIdxW'($urandom_range(0, 15));
    if ($urandom_range(0, 4) != 0) begin
      cfg.tx_mask[cfg.ref_tx] = 1'b1;
      cfg.rx_mask[cfg.ref_rx] = 1'b1;
    end
    cfg.mag_min = ($urandom_range(0, 4) == 0) ? '0 : CpcMagMinW'($urandom_range(1, 4096));
    cfg.resid_max = CpcLimitW'($urandom_range(0, 3) == 0 ? $urandom_range(0, 4000) : 2185);
    cfg.motion_max = CpcLimitW'($urandom_range(0, 3) == 0 ? $urandom_range(0, 4000) : 1456);
    cfg.chirps = CpcChirpsW'($urandom_range(1, 16));
    cfg.len = CpcLenW'($urandom_range(64, 4096));
    cfg.freq = $urandom;
    cfg.win_step = $urandom;
    cfg.clip = CpcClipW'($urandom);
    run.cfg = cfg;
    run.codes = {$urandom, $urandom, $urandom, $urandom};

    foreach (tx_angle[t]) tx_angle[t] = real'($urandom_range(0, Turn - 1)) / real'(Turn);
    foreach (rx_angle[r]) rx_angle[r] = real'($urandom_range(0, Turn - 1)) / real'(Turn);
    dead_chip = (k.dead_chip > 0) ? $urandom_range(0, CpcChips - 1) : -1;

    for (int c = 0; c < CpcChannels; c++) begin
      int  t;
      int  r;
      real turns;
      t = c / CpcRx;
      r = c % CpcRx;
      amplitude = random_amplitude(32, 45);
      turns = tx_angle[t] + rx_angle[r] + real'(ref_table[c]) / real'(Turn) + noise_turns(k.noise);
      matrix[c] = '0;
      if (k.wild) begin
        matrix[c][CpcMatIqW-1:0] = {$urandom, $urandom, $urandom};
        matrix[c][CpcSumW-1:0] = CpcSumW'(sext48(matrix[c][CpcSumW-1:0]) >>> $urandom_range(0, 40));
        matrix[c][CpcMatIqW-1:CpcSumW] =
            CpcSumW'(sext48(matrix[c][CpcMatIqW-1:CpcSumW]) >>> $urandom_range(0, 40));
      end else begin
        matrix[c][CpcSumW-1:0] = sum_word(amplitude, turns, 1'b0);
        matrix[c][CpcMatIqW-1:CpcSumW] = sum_word(amplitude, turns, 1'b1);
      end
      if (k.zero_words && $urandom_range(0, 7) == 0) matrix[c][CpcMatIqW-1:0] = '0;
      if ($urandom_range(0, 255) < k.clipped) matrix[c][CpcMatIqW] = 1'b1;
      if (!cfg.tx_mask[t] && $urandom_range(0, 1) == 0)
        matrix[c] = {$urandom, $urandom, $urandom, $urandom};
    end

    // Kill transmitters, receivers and a transceiver
    for (int n = 0; n < k.dead_tx; n++) begin
      int t;
      t = $urandom_range(0, 15);
      for (int r = 0; r < CpcRx; r++) begin
        matrix[16*t+r][CpcMatIqW-1:0] = {
          sum_word(random_amplitude(0, 20), 0.3, 1'b1), sum_word(random_amplitude(0, 20), 0.3, 1'b0)
        };
      end
    end
    for (int n = 0; n < k.dead_rx; n++) begin
      int r;
      r = $urandom_range(0, 15);
      for (int t = 0; t < CpcTx; t++) begin
        matrix[16*t+r][CpcMatIqW-1:0] = {
          sum_word(random_amplitude(0, 20), 0.7, 1'b1), sum_word(random_amplitude(0, 20), 0.7, 1'b0)
        };
      end
    end
    if (dead_chip >= 0) begin
      for (int c = 0; c < CpcChannels; c++) begin
        if (c / CpcRx / CpcPerChip == dead_chip || c % CpcRx / CpcPerChip == dead_chip)
          matrix[c][CpcMatIqW-1:0] = '0;
      end
    end

    // Closing window: the reference transmitter's row turned by the motion
    motion_turns = real'($urandom_range(0, 2 * k.motion) - k.motion) / real'(Turn);
    for (int r = 0; r < CpcRx; r++) begin
      real turns;
      turns = tx_angle[cfg.ref_tx] + rx_angle[r] + real'(ref_table[16*cfg.ref_tx+r]) /
          real'(Turn) + motion_turns + noise_turns(k.noise);
      amplitude = random_amplitude(32, 45);
      close_sums.sum_i[r] = sum_word(amplitude, turns, 1'b0);
      close_sums.sum_q[r] = sum_word(amplitude, turns, 1'b1);
      close_sums.clip[r] = k.close_clip_all || $urandom_range(0, 255) < k.clipped;
      if (k.wild) {close_sums.sum_q[r], close_sums.sum_i[r]} = {$urandom, $urandom, $urandom};
    end
  endtask

  // Run one solve and compare the result
  task automatic solve_once(int number);
    int started;
    int latency;
    predict();
    @(posedge clk);
    start   <= 1'b1;
    solving <= 1'b1;
    started = int'(clock_count);
    @(posedge clk);
    start <= 1'b0;
    latency = 0;
    #0.1;
    while (!result.valid && latency <= LatencyLimit + 10) begin
      @(posedge clk);
      #0.1;
      latency = int'(clock_count) - started;
    end
    if (!result.valid) begin
      fail($sformatf("solve %0d: no result within %0d clocks", number, LatencyLimit));
      return;
    end
    if (latency > LatencyLimit)
      fail($sformatf("solve %0d: result after %0d clocks", number, latency));
    if (latency > max_latency) max_latency = latency;
    if (latency < min_latency) min_latency = latency;
    count_solves++;
    compare_result(number);
    @(posedge clk);
    solving <= 1'b0;
    #0.1;
    if (result.valid) fail($sformatf("solve %0d: result valid longer than one clock", number));
    $display(
        "cpc_solve: solve %0d, %0d clocks, faults ref %0b resid %0b motion %0b, tx %04h rx %04h chip %0h, resid %0d",
        number, latency, result.ref_fault, result.resid_fault, result.motion_fault,
        result.tx_fault, result.rx_fault, result.chip_fault, result.max_resid);
    check_table(1'b1);
  endtask

  function automatic void compare_result(int number);
    string where;
    where = $sformatf("solve %0d", number);
    if (result.ref_fault !== exp_result.ref_fault)
      fail($sformatf(
           "%s: ref_fault %0b, expected %0b", where, result.ref_fault, exp_result.ref_fault));
    if (result.resid_fault !== exp_result.resid_fault)
      fail($sformatf(
           "%s: resid_fault %0b, expected %0b", where, result.resid_fault, exp_result.resid_fault));
    if (result.motion_fault !== exp_result.motion_fault)
      fail($sformatf(
           "%s: motion_fault %0b, expected %0b", where, result.motion_fault, exp_result.motion_fault
           ));
    if (result.tx_has !== exp_result.tx_has)
      fail($sformatf("%s: tx_has %04h, expected %04h", where, result.tx_has, exp_result.tx_has));
    if (result.rx_has !== exp_result.rx_has)
      fail($sformatf("%s: rx_has %04h, expected %04h", where, result.rx_has, exp_result.rx_has));
    for (int t = 0; t < CpcTx; t++) begin
      if (exp_result.tx_has[t] && result.tx_phase[t] !== exp_result.tx_phase[t])
        fail($sformatf(
             "%s: tx %0d phase %0d, expected %0d",
             where,
             t,
             result.tx_phase[t],
             exp_result.tx_phase[t]
             ));
    end
    for (int r = 0; r < CpcRx; r++) begin
      if (exp_result.rx_has[r] && result.rx_phase[r] !== exp_result.rx_phase[r])
        fail($sformatf(
             "%s: rx %0d phase %0d, expected %0d",
             where,
             r,
             result.rx_phase[r],
             exp_result.rx_phase[r]
             ));
    end
    if (result.tx_fault !== exp_result.tx_fault)
      fail($sformatf("%s: tx_fault %04h, expected %04h", where, result.tx_fault, exp_result.tx_fault
           ));
    if (result.rx_fault !== exp_result.rx_fault)
      fail($sformatf("%s: rx_fault %04h, expected %04h", where, result.rx_fault, exp_result.rx_fault
           ));
    if (result.chip_fault !== exp_result.chip_fault)
      fail($sformatf(
           "%s: chip_fault %0h, expected %0h", where, result.chip_fault, exp_result.chip_fault));
    if (result.max_resid !== exp_result.max_resid)
      fail($sformatf(
           "%s: max_resid %0d, expected %0d", where, result.max_resid, exp_result.max_resid));
    if (result.motion_has !== exp_result.motion_has)
      fail($sformatf(
           "%s: motion_has %0b, expected %0b", where, result.motion_has, exp_result.motion_has));
    if (exp_result.motion_has && result.motion !== exp_result.motion)
      fail($sformatf(
           "%s: motion %0d, expected %0d", where, $signed(result.motion), $signed(exp_result.motion)
           ));
    if (result.ref_fault) count_ref_faults++;
    if (result.resid_fault) count_resid_faults++;
    if (result.motion_fault) count_motion_faults++;
  endfunction

  // Count result pulses
  always @(posedge clk) begin
    if (rst_n && result.valid) count_valid++;
  end

  // Knobs of each test
  function automatic knobs_t knobs_for(string name);
    knobs_t k;
    k.dead_tx = 0;
    k.dead_rx = 0;
    k.dead_chip = 0;
    k.clipped = 0;
    k.noise = 200;
    k.motion = 500;
    k.close_clip_all = 0;
    k.wild = 0;
    k.zero_words = 0;
    k.mask_density = ($urandom_range(0, 2) == 0) ? 0.7 : 1.0;
    case (name)
      "cpc_solve_dead": begin
        k.dead_tx   = $urandom_range(0, 3);
        k.dead_rx   = $urandom_range(0, 3);
        k.dead_chip = $urandom_range(0, 1);
      end
      "cpc_solve_clip": begin
        k.clipped = $urandom_range(10, 120);
        k.close_clip_all = $urandom_range(0, 4) == 0;
      end
      "cpc_solve_faults": begin
        k.noise = $urandom_range(0, 1) ? 3000 : 400;
        k.motion = $urandom_range(0, 1) ? 4000 : 1000;
        k.close_clip_all = $urandom_range(0, 5) == 0;
        k.dead_tx = $urandom_range(0, 1);
      end
      "cpc_solve_extreme": begin
        k.wild = $urandom_range(0, 2) != 0;
        k.zero_words = 1;
        k.noise = 60000;
      end
      "cpc_solve_random": begin
        k.dead_tx = $urandom_range(0, 1);
        k.dead_rx = $urandom_range(0, 1);
        k.clipped = $urandom_range(0, 1) ? $urandom_range(0, 20) : 0;
        k.noise = $urandom_range(0, 1500);
        k.motion = $urandom_range(0, 2500);
        k.wild = $urandom_range(0, 7) == 0;
      end
      default: ;
    endcase
    return k;
  endfunction

  initial begin
    int solves;
    logic [CpcPhaseRamW-1:0] word;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cpc_solve_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    solving = 0;
    clock_count = 0;
    max_latency = 0;
    min_latency = 1 << 30;
    count_solves = 0;
    count_valid = 0;
    count_ref_faults = 0;
    count_resid_faults = 0;
    count_motion_faults = 0;
    count_bus = 0;
    rst_n = 1'b0;
    start = 1'b0;
    tab_req = '0;
    run = '0;
    close_sums = '0;
    mat_rdata = '0;
    $display("cpc_solve: test %s, seed %0d", test_name, seed);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "cpc_solve_random", "cpc_solve_dead", "cpc_solve_clip", "cpc_solve_faults",
          "cpc_solve_extreme":
      solves = 6;
      "cpc_solve_bus": solves = 2;
      default: begin
        fail($sformatf("unknown test %s", test_name));
        solves = 0;
      end
    endcase

    if (solves > 0) begin
      $display("cpc_solve: writing the reference table");
      write_table();
      check_table(1'b0);
    end
    for (int n = 0; n < solves; n++) begin
      if (test_name == "cpc_solve_bus" || $urandom_range(0, 2) == 0) begin
        // Rewrite part of the table between solves
        for (int j = 0; j < 40; j++) begin
          bus_write($urandom_range(0, CpcChannels - 1), $urandom, 3'($urandom_range(0, 7)));
        end
        for (int j = 0; j < 20; j++) bus_read($urandom_range(0, CpcChannels - 1), word);
      end
      make_scene(knobs_for(test_name));
      repeat ($urandom_range(1, 20)) @(posedge clk);
      solve_once(n);
    end

    repeat (10) @(posedge clk);
    if (count_valid != count_solves)
      fail($sformatf("%0d result pulses for %0d solves", count_valid, count_solves));
    $display("cpc_solve: %0d solves, latency %0d to %0d clocks (limit %0d), %0d bus accesses",
             count_solves, min_latency, max_latency, LatencyLimit, count_bus);
    $display("cpc_solve: %0d reference, %0d residual and %0d motion faults", count_ref_faults,
             count_resid_faults, count_motion_faults);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "solve bench failed");
    end
    $finish;
  end

endmodule
