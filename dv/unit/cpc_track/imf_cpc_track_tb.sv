// Cascade tracking unit testbench

`timescale 1ns / 1ps

module imf_cpc_track_tb;
  import imf_cpc_pkg::*;

  localparam int ReportLimit = 30;
  localparam int Items = CpcTx + CpcRx;
  localparam int DoneLimit = 100;
  localparam longint Turn = 64'd1 << 18;
  localparam longint FiltMod = 64'd1 << 26;

  // Scenario counters, printed at the end
  typedef enum int {
    SeenAccept,
    SeenReject,
    SeenReload,
    SeenFailed,
    SeenAcquire,
    SeenRejectLimit,
    SeenClearIdle,
    SeenClearWait,
    SeenClearAtDone,
    SeenFrameApply,
    SeenFrameEmpty,
    SeenFrameAtDone,
    SeenFrameAtClear,
    SeenPendingTwice,
    SeenSignApplied,
    SeenResetAtApply,
    SeenResetClear,
    NumSeen
  } seen_e;

  logic                                       clk;
  logic                                       rst_n;
  imf_cpc_run_t                               run;
  imf_cpc_result_t                            result;
  imf_cpc_cmd_t                               cmd;
  imf_cpc_state_e                             state;
  logic                                       frame;
  logic                  [   CpcCodesW-1:0]   tx_offset;
  logic                  [CpcRxPhasesW-1:0]   rx_phase;
  logic                                       corr_update;
  logic                                       done;
  imf_cpc_track_status_t                      status;
  imf_cpc_track_evt_t                         evt;

  // Reference state
  longint                                     m_filt         [Items];
  bit                                         m_acq          [Items];
  longint                                     m_est          [Items];
  bit                                         m_est_has      [Items];
  int                                         m_rejects;
  bit                                         m_pending;
  longint                                     m_pend         [Items];
  longint                                     m_act          [Items];
  bit                                         m_update;
  bit                                         m_clear_wait;
  bit                                         m_in_flight;
  int                                         m_since_result;
  int                                         m_writes_since_frame;

  int                                         errors;
  int                                         seen           [NumSeen];
  string                                      test_name;
  int                                         seed;

  // Options of the running test
  int                                         frame_percent;
  int                                         clear_percent;
  int                                         fail_percent;
  int                                         big_percent;
  int                                         fresh_percent;
  int                                         edge_percent;
  bit                                         frame_at_done;
  bit                                         clear_at_done;
  int                                         clear_solve_percent;
  bit                                         frame_with_clear;
  bit                                         clear_req;
  int                                         seen_mu        [8];
  int                                         reset_every;
  bit                                         drive_off;

  // Reset crossing state
  logic                  [   CpcCodesW-1:0]   held_codes;
  logic                  [CpcRxPhasesW-1:0]   held_phases;
  logic                                       held_update;
  int                                         edges_in_reset;
  int                                         edges_out_of_reset;
  bit                                         released;
  realtime                                    last_rise;

  imf_cpc_track dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .run_i        (run),
      .result_i     (result),
      .cmd_i        (cmd),
      .state_i      (state),
      .frame_i      (frame),
      .tx_offset_o  (tx_offset),
      .rx_phase_o   (rx_phase),
      .corr_update_o(corr_update),
      .done_o       (done),
      .status_o     (status),
      .evt_o        (evt)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  function automatic void fail(string text);
    errors++;
    if (errors <= ReportLimit) begin
      $error("%0t: %s", $time, text);
    end
  endfunction

  // Arithmetic of the specification, on wide integers
  function automatic longint modulo(longint value, longint base);
    longint rest;
    rest = value % base;
    return rest < 0 ? rest + base : rest;
  endfunction

  function automatic longint floor_div(longint value, longint divisor);
    longint quotient;
    quotient = value / divisor;
    if (value % divisor != 0 && value < 0) begin
      quotient--;
    end
    return quotient;
  endfunction

  function automatic longint wrap26(longint value);
    longint rest;
    rest = modulo(value, FiltMod);
    return rest >= FiltMod / 2 ? rest - FiltMod : rest;
  endfunction

  function automatic longint round_shift(longint value, int k);
    if (k == 0) begin
      return value;
    end
    return floor_div(value + (64'd1 << (k - 1)), 64'd1 << k);
  endfunction

  function automatic int sign_of(imf_cpc_run_t r);
    return r.cfg.tx_sign ? -1 : 1;
  endfunction

  function automatic longint estimate(int item);
    if (item < CpcTx) begin
      longint a;
      longint code;
      a = longint'(result.tx_phase[item]);
      code = longint'(run.codes[CpcCodeW*item+:CpcCodeW]);
      if (run.cfg.tx_applied) begin
        return modulo(a - sign_of(run) * 1024 * code, Turn);
      end
      return a;
    end
    return longint'(result.rx_phase[item-CpcTx]);
  endfunction

  function automatic bit has_estimate(int item);
    return item < CpcTx ? result.tx_has[item] : result.rx_has[item-CpcTx];
  endfunction

  function automatic longint correction(int item, longint filt);
    longint v;
    if (item < CpcTx) begin
      v = sign_of(run) > 0 ? modulo(-filt, FiltMod) : filt;
      return modulo(floor_div(v + (64'd1 << 17), 64'd1 << 18), 256);
    end
    v = modulo(-filt, FiltMod);
    return modulo(floor_div(v + 128, 256), Turn);
  endfunction

  function automatic void clear_state();
    for (int k = 0; k < Items; k++) begin
      m_filt[k] = 0;
      m_acq[k]  = 0;
      m_pend[k] = 0;
    end
    m_rejects = 0;
    m_pending = 1;
  endfunction

  function automatic void write_pending();
    for (int k = 0; k < Items; k++) begin
      m_pend[k] = correction(k, m_filt[k]);
    end
    m_pending = 1;
  endfunction

  // Outcome of the held result: 0 failed, 1 accept, 2 reject, 3 reload
  function automatic int outcome();
    bit trip;
    if (result.ref_fault || result.resid_fault || result.motion_fault) begin
      return 0;
    end
    trip = 0;
    for (int k = 0; k < Items; k++) begin
      if (has_estimate(k) && m_acq[k]) begin
        longint d;
        d = wrap26(256 * estimate(k) - m_filt[k]);
        if ((d < 0 ? -d : d) > 256 * longint'(run.cfg.max_step)) begin
          trip = 1;
        end
      end
    end
    if (!trip) begin
      return 1;
    end
    return m_rejects < int'(run.cfg.max_rejects) ? 2 : 3;
  endfunction

  function automatic void apply_outcome(int kind, bit clear_instead);
    for (int k = 0; k < Items; k++) begin
      m_est_has[k] = has_estimate(k);
      m_est[k] = estimate(k);
    end
    if (clear_instead) begin
      clear_state();
      return;
    end
    if (kind == 2) begin
      m_rejects++;
    end else if (kind == 1 || kind == 3) begin
      for (int k = 0; k < Items; k++) begin
        if (has_estimate(k)) begin
          if (kind == 3 || !m_acq[k]) begin
            if (!m_acq[k]) seen[SeenAcquire]++;
            m_filt[k] = 256 * estimate(k);
            m_acq[k]  = 1;
          end else begin
            longint d;
            d = wrap26(256 * estimate(k) - m_filt[k]);
            m_filt[k] = modulo(m_filt[k] + round_shift(d, int'(run.cfg.mu)), FiltMod);
          end
        end
      end
      m_rejects = 0;
      write_pending();
    end
  endfunction

  // Step the reference at every edge, from the values before it
  always @(posedge clk) begin
    if (!rst_n) begin
      m_in_flight  = 0;
      m_clear_wait = 0;
      m_update     = 0;
    end else begin
      bit fs;
      bit clr;
      bit apply_now;
      int kind;
      fs = frame;
      clr = cmd.clear;
      apply_now = fs && m_pending;

      // Events of this edge
      if (evt.applied !== apply_now) begin
        fail($sformatf("evt applied %0b, expected %0b", evt.applied, apply_now));
      end
      if (apply_now) seen[SeenFrameApply]++;
      if (fs && !m_pending) seen[SeenFrameEmpty]++;
      if (done && !m_in_flight) begin
        fail("done without a result in flight");
      end
      if (m_in_flight && !done && m_since_result >= DoneLimit) begin
        fail($sformatf("no done %0d clocks after the result", m_since_result));
        m_in_flight = 0;
      end

      // Apply what was pending before this edge
      m_update = apply_now;
      if (apply_now) begin
        for (int k = 0; k < Items; k++) begin
          m_act[k] = m_pend[k];
        end
        m_pending = 0;
        if (m_writes_since_frame > 1) seen[SeenPendingTwice]++;
        m_writes_since_frame = 0;
      end

      // Result edge, with a clear that waited or arrives now
      if (done && m_in_flight) begin
        kind = outcome();
        if (evt.accepted !== (kind == 1) || evt.rejected !== (kind == 2)
            || evt.reloaded !== (kind == 3)) begin
          fail($sformatf("outcome events %0b%0b%0b, expected kind %0d", evt.accepted,
                         evt.rejected, evt.reloaded, kind));
        end
        seen[kind == 0 ? SeenFailed : kind == 1 ? SeenAccept : kind == 2 ? SeenReject :
             SeenReload]++;
        if (kind == 3 && run.cfg.max_rejects != 0) seen[SeenRejectLimit]++;
        if (clr) seen[SeenClearAtDone]++;
        if (fs) seen[SeenFrameAtDone]++;
        if (run.cfg.tx_applied && run.cfg.tx_sign && kind != 0) seen[SeenSignApplied]++;
        if (kind == 1) seen_mu[run.cfg.mu]++;
        apply_outcome(kind, m_clear_wait || clr);
        if (m_clear_wait || clr || kind == 1 || kind == 3) m_writes_since_frame++;
        m_clear_wait = 0;
        m_in_flight  = 0;
      end else begin
        if (evt.accepted || evt.rejected || evt.reloaded) begin
          fail("outcome event away from done");
        end
        if (clr || m_clear_wait) begin
          if (state == CpcSolve || m_in_flight || result.valid) begin
            if (clr && !m_clear_wait) seen[SeenClearWait]++;
            m_clear_wait = 1;
          end else begin
            seen[SeenClearIdle]++;
            if (fs) seen[SeenFrameAtClear]++;
            clear_state();
            m_clear_wait = 0;
            m_writes_since_frame++;
          end
        end
      end

      if (result.valid) begin
        if (m_in_flight) fail("result while another is processed");
        m_in_flight = 1;
        m_since_result = 0;
      end else if (m_in_flight) begin
        m_since_result++;
      end
    end
  end

  // Compare the outputs and the state after every edge
  always @(negedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < Items; k++) begin
        logic [CpcFiltW-1:0] filt;
        logic acq;
        logic [CpcPhaseW-1:0] est;
        logic est_has;
        if (k < CpcTx) begin
          filt = status.tx_filt[k];
          acq = status.tx_acq[k];
          est = status.tx_est[k];
          est_has = status.tx_est_has[k];
          if (longint'(tx_offset[CpcCodeW*k+:CpcCodeW]) != m_act[k]) begin
            fail($sformatf("tx_offset %0d is %0d, expected %0d", k,
                           tx_offset[CpcCodeW*k+:CpcCodeW], m_act[k]));
          end
          if (longint'(status.codes[CpcCodeW*k+:CpcCodeW]) != m_act[k]) begin
            fail($sformatf("status codes %0d differ", k));
          end
        end else begin
          filt = status.rx_filt[k-CpcTx];
          acq = status.rx_acq[k-CpcTx];
          est = status.rx_est[k-CpcTx];
          est_has = status.rx_est_has[k-CpcTx];
          if (longint'(rx_phase[CpcPhaseW*(k-CpcTx)+:CpcPhaseW]) != m_act[k]) begin
            fail($sformatf("rx_phase %0d is %0d, expected %0d", k - CpcTx,
                           rx_phase[CpcPhaseW*(k-CpcTx)+:CpcPhaseW], m_act[k]));
          end
        end
        if (longint'(filt) != m_filt[k] || acq !== m_acq[k]) begin
          fail($sformatf("item %0d X %0d acq %0b, expected %0d %0b", k, filt, acq, m_filt[k],
                         m_acq[k]));
        end
        if (est_has !== m_est_has[k] || (est_has && longint'(est) != m_est[k])) begin
          fail($sformatf("item %0d E %0d has %0b, expected %0d %0b", k, est, est_has, m_est[k],
                         m_est_has[k]));
        end
      end
      if (int'(status.rejects) != m_rejects) begin
        fail($sformatf("rejections %0d, expected %0d", status.rejects, m_rejects));
      end
      if (status.pending !== m_pending) begin
        fail($sformatf("pending %0b, expected %0b", status.pending, m_pending));
      end
      if (corr_update !== m_update) begin
        fail($sformatf("corr_update %0b, expected %0b", corr_update, m_update));
      end
    end
  end

  // Random frame starts and clears between runs
  // In the engine a clear or a result needs several edges after reset, so
  // the bench sends neither in the first three edges after a release.
  always @(negedge clk) begin
    if (rst_n && !drive_off && edges_out_of_reset >= 3) begin
      bit clear_now;
      clear_now = ($urandom_range(999) < clear_percent) || clear_req;
      clear_req = 1'b0;
      cmd.clear <= clear_now;
      frame     <= ($urandom_range(99) < frame_percent)
          || (clear_now && frame_with_clear && $urandom_range(2) == 0);
      if (done && frame_at_done && $urandom_range(1)) begin
        frame <= 1'b1;
      end
      if (done && clear_at_done && $urandom_range(5) == 0) begin
        cmd.clear <= 1'b1;
      end
    end else if (!rst_n || edges_out_of_reset < 3) begin
      cmd.clear <= 1'b0;
      frame     <= 1'b0;
    end
  end

  // Count the edges in and out of reset
  always @(posedge clk) begin
    last_rise = $realtime;
    if (!rst_n) begin
      edges_in_reset++;
      edges_out_of_reset = 0;
      if (edges_in_reset == 1 && frame && m_pending) seen[SeenResetAtApply]++;
    end else begin
      edges_out_of_reset++;
      released = 1'b1;
    end
  end

  // Keep the corrections shown when reset falls
  always @(negedge rst_n) begin
    held_codes = tx_offset;
    held_phases = rx_phase;
    held_update = corr_update;
    edges_in_reset = 0;
    if ({held_codes, held_phases, held_update} != '0) seen[SeenResetClear]++;
  end

  // Let the corrections change only at a rising edge
  always @(tx_offset or rx_phase or corr_update) begin
    if ($realtime > 0 && $realtime != last_rise) begin
      fail("corrections changed between rising edges");
    end
  end

  // Check the corrections in reset: held or zero, zero from the third edge
  // The first reset starts from unknown outputs and is checked from its
  // third edge only.
  always @(negedge clk) begin
    if (!rst_n) begin
      bit bank_zero;
      bit bank_held;
      bank_zero = {tx_offset, rx_phase} === '0;
      bank_held = tx_offset === held_codes && rx_phase === held_phases;
      if (edges_in_reset >= 3 && (!bank_zero || corr_update !== 1'b0)) begin
        fail($sformatf("corrections not zero %0d edges into reset", edges_in_reset));
      end else if (edges_in_reset < 3 && released) begin
        if (!bank_zero && !bank_held) begin
          fail($sformatf("corrections neither held nor zero %0d edges into reset",
                         edges_in_reset));
        end
        if (corr_update !== 1'b0 && corr_update !== held_update) begin
          fail($sformatf("corr_update neither held nor low %0d edges into reset",
                         edges_in_reset));
        end
      end
    end
  end

  // Settings of one run
  task automatic draw_run();
    run = '0;
    run.cfg.mu = CpcMuW'($urandom_range(7));
    run.cfg.tx_sign = $urandom_range(1);
    run.cfg.tx_applied = $urandom_range(1);
    run.cfg.max_step = CpcLimitW'($urandom_range(200, 30000));
    run.cfg.max_rejects = CpcRejectsW'($urandom_range(9) < 7 ? $urandom_range(4) :
                                       $urandom_range(15));
    for (int t = 0; t < CpcTx; t++) begin
      run.codes[CpcCodeW*t+:CpcCodeW] = CpcCodeW'($urandom);
    end
  endtask

  // Result of one run: estimates near the filters, some far, some fresh
  task automatic draw_result();
    bit big;
    longint limit;
    result = '0;
    big = $urandom_range(99) < big_percent;
    limit = longint'(run.cfg.max_step);
    if (!$urandom_range(3)) begin
      result.tx_has = '1;
      result.rx_has = '1;
    end else begin
      result.tx_has = CpcTx'($urandom);
      result.rx_has = CpcRx'($urandom);
    end
    for (int k = 0; k < Items; k++) begin
      longint e;
      if ($urandom_range(99) < fresh_percent) begin
        e = longint'($urandom_range(Turn - 1));
      end else begin
        longint delta;
        delta = longint'($urandom_range(2 * limit)) - limit;
        if (big && $urandom_range(7) == 0) begin
          delta = $urandom_range(1) ? limit + 1 + longint'($urandom_range(3000)) :
              -limit - 1 - longint'($urandom_range(3000));
        end
        e = modulo(floor_div(m_filt[k], 256) + delta, Turn);
        // Put some steps on the guard limit, just inside or just outside
        if ($urandom_range(99) < edge_percent) begin
          e = modulo(floor_div(m_filt[k], 256) + ($urandom_range(1) ? limit : -limit)
                     + longint'($urandom_range(2)) - 1, Turn);
        end
      end
      if (k < CpcTx) begin
        longint code;
        code = longint'(run.codes[CpcCodeW*k+:CpcCodeW]);
        result.tx_phase[k] = CpcPhaseW'(run.cfg.tx_applied ?
                                        modulo(e + sign_of(run) * 1024 * code, Turn) : e);
      end else begin
        result.rx_phase[k-CpcTx] = CpcPhaseW'(e);
      end
    end
    if ($urandom_range(99) < fail_percent) begin
      unique case ($urandom_range(2))
        0: result.ref_fault = 1'b1;
        1: result.resid_fault = 1'b1;
        default: result.motion_fault = 1'b1;
      endcase
    end
    result.tx_fault = CpcTx'($urandom);
    result.max_resid = CpcPhaseW'($urandom);
  endtask

  // One run: collect, solve, result, wait for the result edge
  task automatic one_run();
    draw_run();
    @(negedge clk);
    state = CpcCollect;
    repeat ($urandom_range(1, 6)) @(negedge clk);
    state = CpcSolve;
    repeat ($urandom_range(1, 10)) @(negedge clk);
    if ($urandom_range(99) < clear_solve_percent) begin
      clear_req = 1'b1;
      @(negedge clk);
    end
    draw_result();
    result.valid = 1'b1;
    @(negedge clk);
    result.valid = 1'b0;
    while (!done) begin
      @(negedge clk);
      if ($urandom_range(99) < clear_solve_percent && $urandom_range(30) == 0) begin
        clear_req = 1'b1;
      end
    end
    @(negedge clk);
    state = CpcIdle;
    repeat ($urandom_range(0, 12)) @(negedge clk);
  endtask

  // Reset for five edges, falling at a random point of the clock
  // With at_frame set the bench raises the frame start for the first edge in
  // reset, which the reset must cut.
  task automatic do_reset(bit at_frame);
    int tenths;
    drive_off = 1'b1;
    #0.05;
    if (at_frame) begin
      frame = 1'b1;
    end
    tenths = $urandom_range(1, 18);
    if (tenths >= 10) tenths++;
    #(0.1 * tenths - 0.05);
    rst_n = 1'b0;
    if (clk) @(negedge clk);
    @(negedge clk);
    frame = 1'b0;
    repeat (4) @(negedge clk);
    for (int k = 0; k < Items; k++) begin
      m_filt[k]    = 0;
      m_acq[k]     = 0;
      m_est[k]     = 0;
      m_est_has[k] = 0;
      m_pend[k]    = 0;
      m_act[k]     = 0;
    end
    m_rejects = 0;
    m_pending = 0;
    m_writes_since_frame = 0;
    rst_n = 1'b1;
    drive_off = 1'b0;
    @(negedge clk);
  endtask

  // Require the scenarios that a test is about
  task automatic require(seen_e which);
    if (seen[which] == 0) begin
      fail($sformatf("scenario %s never happened", which.name()));
    end
  endtask

  initial begin
    int runs;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cpc_track_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    foreach (seen[i]) seen[i] = 0;
    foreach (seen_mu[i]) seen_mu[i] = 0;
    clear_req = 1'b0;
    drive_off = 1'b0;
    edges_in_reset = 0;
    edges_out_of_reset = 0;
    released = 1'b0;
    last_rise = 0;
    rst_n = 1'b0;
    run = '0;
    result = '0;
    cmd = '0;
    state = CpcIdle;
    frame = 1'b0;
    frame_percent = 3;
    clear_percent = 0;
    fail_percent = 10;
    big_percent = 20;
    fresh_percent = 5;
    edge_percent = 2;
    frame_at_done = 0;
    clear_at_done = 0;
    clear_solve_percent = 0;
    frame_with_clear = 0;
    runs = 120;
    reset_every = 80;

    unique case (test_name)
      "cpc_track_acquire": begin
        big_percent = 0;
        fresh_percent = 0;
        fail_percent = 0;
        runs = 60;
      end
      "cpc_track_guard": begin
        big_percent = 70;
        edge_percent = 6;
        fail_percent = 5;
        runs = 200;
      end
      "cpc_track_clear": begin
        clear_percent = 3;
        clear_at_done = 1;
        clear_solve_percent = 30;
        frame_with_clear = 1;
        runs = 150;
      end
      "cpc_track_frame": begin
        frame_percent = 2;
        frame_at_done = 1;
        clear_percent = 8;
        runs = 150;
      end
      "cpc_track_reset": begin
        frame_percent = 20;
        frame_at_done = 1;
        clear_percent = 4;
        runs = 120;
        reset_every = 3;
      end
      default: begin
        clear_percent = 1;
        clear_at_done = 1;
        clear_solve_percent = 10;
        frame_with_clear = 1;
        frame_at_done = 1;
        runs = 250;
      end
    endcase

    $display("TEST %s: %0d runs, seed %0d", test_name, runs, seed);
    @(negedge clk);
    do_reset(1'b0);
    for (int r = 0; r < runs; r++) begin
      one_run();
      if (r % 50 == 49) begin
        $display("  %0d runs, %0d errors", r + 1, errors);
      end
      if ((test_name == "cpc_track_random" || test_name == "cpc_track_reset")
          && r % reset_every == reset_every - 1) begin
        // Wait for a frame start to be able to apply, then cut it half the time
        if (test_name == "cpc_track_reset" && $urandom_range(1)) begin
          repeat (40) begin
            if (m_pending) break;
            @(negedge clk);
          end
          do_reset(m_pending);
        end else begin
          do_reset(1'b0);
        end
      end
    end
    repeat (200) @(negedge clk);

    foreach (seen[i]) begin
      $display("  %s %0d", seen_e'(i).name(), seen[i]);
    end
    foreach (seen_mu[i]) begin
      $display("  accepted at mu %0d  %0d", i, seen_mu[i]);
      if (test_name != "cpc_track_guard" && seen_mu[i] == 0) begin
        fail($sformatf("no accepted run at mu %0d", i));
      end
    end
    unique case (test_name)
      "cpc_track_acquire": begin
        require(SeenAcquire);
        require(SeenAccept);
      end
      "cpc_track_guard": begin
        require(SeenReject);
        require(SeenReload);
        require(SeenRejectLimit);
        require(SeenSignApplied);
      end
      "cpc_track_clear": begin
        require(SeenClearIdle);
        require(SeenClearWait);
        require(SeenClearAtDone);
        require(SeenFrameAtClear);
        require(SeenAcquire);
      end
      "cpc_track_frame": begin
        require(SeenFrameApply);
        require(SeenFrameEmpty);
        require(SeenFrameAtDone);
        require(SeenPendingTwice);
      end
      "cpc_track_reset": begin
        require(SeenResetAtApply);
        require(SeenResetClear);
        require(SeenFrameApply);
      end
      default: begin
        require(SeenAccept);
        require(SeenReject);
        require(SeenReload);
        require(SeenFailed);
      end
    endcase

    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
