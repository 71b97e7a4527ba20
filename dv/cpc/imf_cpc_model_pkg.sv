// Cascade calibration engine model

package imf_cpc_model_pkg;

  import imf_cpc_pkg::*;

  localparam int unsigned TableSize = 1024;
  localparam longint Turn = longint'(1) << CpcPhaseW;
  localparam longint FiltTurn = longint'(1) << CpcFiltW;
  localparam longint SumTurn = longint'(1) << CpcSumW;
  localparam longint Far = longint'(1) << 60;
  localparam int unsigned StreamSlack = 24;
  localparam int unsigned AccessFreedom = 2;
  localparam int unsigned NumCounters = 8;

  // Counter fields
  localparam int CntAccepted = 0;
  localparam int CntRejected = 1;
  localparam int CntFailed = 2;
  localparam int CntIncomplete = 3;
  localparam int CntCounted = 4;
  localparam int CntIgnored = 5;
  localparam int CntDropWindows = 6;
  localparam int CntOverrun = 7;

  // Window classes while collecting
  typedef enum int {
    WinNone,
    WinMeasured,
    WinClosing,
    WinIgnored
  } win_class_e;

  // Pins sampled at one edge
  typedef struct packed {
    logic                psel;
    logic                penable;
    logic                pwrite;
    logic [CpcAddrW-1:0] paddr;
    logic [CpcDataW-1:0] pwdata;
    logic [3:0]          pstrb;
  } cpc_bus_pins_t;

  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic [CpcSetW-1:0] data;
    logic [CpcTx-1:0]   tx;
    logic               frame;
  } cpc_rx_pins_t;

  // Prediction of one bus access
  typedef struct {
    bit                  active;
    longint              setup;
    longint              due;
    bit                  write;
    bit                  table_access;
    logic [CpcAddrW-1:0] addr;
    logic [CpcDataW-1:0] wdata;
    logic [3:0]          strb;
    bit                  err;
    bit                  err_either;
    logic [CpcDataW-1:0] rdata;
    logic [CpcDataW-1:0] care;
  } cpc_bus_pred_t;

  // Two's complement helpers
  function automatic longint wrap_phase(longint v);
    longint m;
    m = v & (Turn - 1);
    if (m >= Turn / 2) m -= Turn;
    return m;
  endfunction

  function automatic longint mod_phase(longint v);
    return v & (Turn - 1);
  endfunction

  function automatic longint wrap_filt(longint v);
    longint m;
    m = v & (FiltTurn - 1);
    if (m >= FiltTurn / 2) m -= FiltTurn;
    return m;
  endfunction

  function automatic longint round_real(real x);
    if (x >= 0.0) return longint'($floor(x + 0.5));
    return -longint'($floor(-x + 0.5));
  endfunction

  // Pivot mean of up to 16 phases without a divider
  function automatic longint pivot_mean(longint values[$]);
    longint pivot;
    longint sum;
    longint recip;
    int k;
    k = values.size();
    pivot = values[0];
    sum = 0;
    foreach (values[j]) sum += wrap_phase(values[j] - pivot);
    recip = round_real(real'(longint'(1) << 24) / real'(k));
    return mod_phase(pivot + ((sum * recip + (longint'(1) << 23)) >>> 24));
  endfunction

  // Normalize a complex sum to 16 bits and run the CORDIC
  function automatic void sum_phase(input longint sum_i, input longint sum_q,
                                    output int unsigned angle, output int unsigned mag,
                                    output int unsigned exponent);
    longint ni;
    longint nq;
    int e;
    e = 0;
    for (e = 0; e < 32; e++) begin
      ni = sum_i >>> e;
      nq = sum_q >>> e;
      if (ni >= -32768 && ni <= 32767 && nq >= -32768 && nq <= 32767) break;
    end
    ni = sum_i >>> e;
    nq = sum_q >>> e;
    imf_mon_model_pkg::cordic(16'(ni), 16'(nq), angle, mag);
    exponent = e;
  endfunction

  class imf_cpc_model;

    // Tables from their formulas
    longint cos_tab[TableSize];
    longint sin_tab[TableSize];
    longint hann_tab[TableSize];

    bit trace;

    // Programmed registers
    imf_cpc_cfg_t cfg;
    bit cont;
    bit [CpcNumFlags-1:0] irq_en;

    // Flags with their settle edge
    bit flag_val[CpcNumFlags];
    bit flag_unk[CpcNumFlags];
    longint flag_until[CpcNumFlags];

    // Counters with their settle edge
    int cnt_val[NumCounters];
    bit cnt_unk[NumCounters];
    longint cnt_until[NumCounters];

    // Commands in flight from a completed write to the edge they act at
    bit arm_pulse;
    bit cont_off_pulse;
    bit clear_pulse;
    bit cnt_clear_pulse;
    bit clear_waiting;

    // Run state
    imf_cpc_state_e state;
    bit armed;
    bit record_valid;
    logic [CpcCodesW-1:0] record_codes;
    bit frame_start_q;
    bit frame_acted;
    imf_cpc_run_t snap;
    int tx_count[CpcTx];
    longint last_take;
    bit take_seen;
    longint state_change[$];
    longint count_edge;
    longint result_edge;
    longint latency_worst;
    int runs_solved;
    int runs_started;

    // Window
    bit open;
    int win_taken;
    win_class_e win_class;
    int win_tx;
    bit win_dropped;
    bit win_counted;
    bit win_first;
    longint win_i[CpcRx];
    longint win_q[CpcRx];
    bit win_clip[CpcRx];

    // Matrix and closing window
    longint mat_i[CpcChannels];
    longint mat_q[CpcChannels];
    bit mat_clip[CpcChannels];
    longint close_i[CpcRx];
    longint close_q[CpcRx];
    bit close_clip[CpcRx];

    // Reference table and channel results (known bits)
    logic [CpcPhaseW-1:0] ref_val[CpcChannels];
    logic [CpcPhaseW-1:0] ref_known[CpcChannels];
    bit results_known;
    int unsigned res_phase[CpcChannels];
    int unsigned res_mag[CpcChannels];
    int unsigned res_exp[CpcChannels];
    bit res_clip[CpcChannels];
    bit res_valid[CpcChannels];
    int unsigned res_angle[CpcChannels];

    // Solve outcome
    bit sol_ref_fault;
    bit sol_resid_fault;
    bit sol_motion_fault;
    bit [CpcTx-1:0] sol_tx_has;
    bit [CpcRx-1:0] sol_rx_has;
    longint sol_tx_phase[CpcTx];
    longint sol_rx_phase[CpcRx];
    bit [CpcTx-1:0] sol_tx_fault;
    bit [CpcRx-1:0] sol_rx_fault;
    bit [CpcChips-1:0] sol_chip_fault;
    longint sol_max_resid;
    bit sol_motion_has;
    longint sol_motion;
    imf_cpc_run_t sol_run;

    // Outcome registers of the last solve
    bit [CpcTx-1:0] reg_tx_fault;
    bit [CpcRx-1:0] reg_rx_fault;
    bit [CpcChips-1:0] reg_chip_fault;
    longint reg_resid;
    longint reg_motion;
    bit reg_motion_has;

    // Tracking
    longint tx_filt[CpcTx];
    longint rx_filt[CpcRx];
    bit [CpcTx-1:0] tx_acq;
    bit [CpcRx-1:0] rx_acq;
    longint tx_est[CpcTx];
    longint rx_est[CpcRx];
    bit [CpcTx-1:0] tx_est_has;
    bit [CpcRx-1:0] rx_est_has;
    int rejects;
    bit pending;
    bit pend_written;
    imf_cpc_cfg_t cfg_before;
    logic [CpcCodesW-1:0] pend_codes;
    logic [CpcRxPhasesW-1:0] pend_rx;
    logic [CpcCodesW-1:0] active_codes;
    logic [CpcRxPhasesW-1:0] active_rx;
    bit corr_update;
    int accepted_runs;
    int rejected_runs;
    int reloaded_runs;
    int failed_runs;
    int applied_count;

    // Bus
    cpc_bus_pred_t acc;
    cpc_bus_pred_t bus_done;
    bit bus_done_valid;

    // Interrupt pipeline
    bit irq_want_q[2];
    bit irq_sure_q[2];

    // Event tallies for the test summary
    int sets_taken;
    int sets_refused;
    int windows_counted;
    int windows_dropped;
    int windows_ignored;
    int framing_events;

    function new();
      for (int p = 0; p < TableSize; p++) begin
        real angle = 2.0 * 3.141592653589793 * real'(p) / real'(TableSize);
        longint h;
        cos_tab[p] = round_real(32767.0 * $cos(angle));
        sin_tab[p] = round_real(32767.0 * $sin(angle));
        h = round_real(32768.0 * (1.0 - $cos(angle)));
        hann_tab[p] = (h > 65535) ? 65535 : h;
      end
      for (int c = 0; c < CpcChannels; c++) begin
        ref_val[c] = '0;
        ref_known[c] = '0;
      end
      results_known = 1'b0;
      latency_worst = 0;
      reset();
    endfunction

    function void reset_settings();
      cfg = '0;
      cfg.tx_mask = CpcTxMaskReset;
      cfg.rx_mask = CpcRxMaskReset;
      cfg.chirps = CpcChirpsReset;
      cfg.mu = CpcMuReset;
      cfg.win_en = 1'b1;
      cfg.skip = CpcSkipReset;
      cfg.len = CpcLenReset;
      cfg.win_step = CpcWinStepReset;
      cfg.clip = CpcClipReset;
      cfg.mag_min = CpcMagMinReset;
      cfg.resid_max = CpcResidMaxReset;
      cfg.motion_max = CpcMotionMaxReset;
      cfg.max_step = CpcMaxStepReset;
      cfg.max_rejects = CpcMaxRejectsReset;
    endfunction

    // Reset: every register to its reset value, RAMs kept
    function void reset();
      if (state == CpcSolve) results_known = 1'b0;
      reset_settings();
      cont = 1'b0;
      irq_en = '0;
      for (int f = 0; f < CpcNumFlags; f++) begin
        flag_val[f] = 1'b0;
        flag_unk[f] = 1'b0;
        flag_until[f] = -1;
      end
      for (int n = 0; n < NumCounters; n++) begin
        cnt_val[n] = 0;
        cnt_unk[n] = 1'b0;
        cnt_until[n] = -1;
      end
      arm_pulse = 1'b0;
      cont_off_pulse = 1'b0;
      clear_pulse = 1'b0;
      cnt_clear_pulse = 1'b0;
      clear_waiting = 1'b0;
      state = CpcIdle;
      armed = 1'b0;
      record_valid = 1'b0;
      record_codes = '0;
      frame_start_q = 1'b0;
      frame_acted = 1'b0;
      snap = '0;
      take_seen = 1'b0;
      last_take = 0;
      state_change.delete();
      open = 1'b0;
      win_class = WinNone;
      win_dropped = 1'b0;
      win_counted = 1'b0;
      for (int t = 0; t < CpcTx; t++) begin
        tx_filt[t] = 0;
        tx_est[t] = 0;
        tx_count[t] = 0;
      end
      for (int r = 0; r < CpcRx; r++) begin
        rx_filt[r] = 0;
        rx_est[r] = 0;
      end
      tx_acq = '0;
      rx_acq = '0;
      tx_est_has = '0;
      rx_est_has = '0;
      reg_tx_fault = '0;
      reg_rx_fault = '0;
      reg_chip_fault = '0;
      reg_resid = 0;
      reg_motion = 0;
      reg_motion_has = 1'b0;
      rejects = 0;
      pending = 1'b0;
      pend_codes = '0;
      pend_rx = '0;
      active_codes = '0;
      active_rx = '0;
      corr_update = 1'b0;
      acc = '{default: '0};
      bus_done = '{default: '0};
      bus_done_valid = 1'b0;
      irq_want_q = '{1'b0, 1'b0};
      irq_sure_q = '{1'b1, 1'b1};
    endfunction

    // Flag and counter events with the edges by which they must show
    function void flag_event(int bit_no, longint deadline);
      flag_val[bit_no] = 1'b1;
      flag_unk[bit_no] = 1'b0;
      if (deadline > flag_until[bit_no]) flag_until[bit_no] = deadline;
    endfunction

    function void count_event(int field, longint deadline);
      if (cnt_val[field] < 65535) cnt_val[field]++;
      if (deadline > cnt_until[field]) cnt_until[field] = deadline;
    endfunction

    // Settle the solve's flags and counters at its result edge
    function void settle_solve(longint edge_no);
      for (int f = 0; f < CpcNumFlags; f++) if (flag_until[f] == Far) flag_until[f] = edge_no;
      for (int n = 0; n < NumCounters; n++) if (cnt_until[n] == Far) cnt_until[n] = edge_no;
    endfunction

    function bit flag_settled(int f, longint edge_no);
      return !flag_unk[f] && flag_until[f] < edge_no;
    endfunction

    function bit cnt_settled(int n, longint edge_no);
      return !cnt_unk[n] && cnt_until[n] < edge_no;
    endfunction

    //--------------------------------------------------------------------------
    // Measurement

    function void reference(int m, output longint c, output longint s);
      longint p;
      longint w;
      longint h;
      p = ((longint'(m) * longint'(snap.cfg.freq)) & 64'hFFFF_FFFF) >> 22;
      c = cos_tab[p];
      s = sin_tab[p];
      if (snap.cfg.win_en) begin
        w = ((longint'(m) * longint'(snap.cfg.win_step)) & 64'hFFFF_FFFF) >> 22;
        h = hann_tab[w];
        c = (c * h) >>> 16;
        s = (s * h) >>> 16;
      end
    endfunction

    function void measure_set(int m, logic [CpcSetW-1:0] data);
      longint c;
      longint s;
      longint x;
      longint magnitude;
      reference(m, c, s);
      for (int r = 0; r < CpcRx; r++) begin
        x = longint'($signed(data[CpcSampleW*r+:CpcSampleW]));
        if (m == 0) begin
          win_i[r] = 0;
          win_q[r] = 0;
          win_clip[r] = 1'b0;
        end
        win_i[r] += x * c;
        win_q[r] -= x * s;
        magnitude = (x < 0) ? -x : x;
        if (magnitude >= longint'(snap.cfg.clip)) win_clip[r] = 1'b1;
      end
    endfunction

    //--------------------------------------------------------------------------
    // Solve

    function bit mag_pass(int unsigned mag, int unsigned e);
      return (longint'(mag) << e) >= (longint'(snap.cfg.mag_min) << CpcMagMinLsb);
    endfunction

    function void solve_run(longint edge_no);
      longint phi[CpcChannels];
      longint a_t[CpcTx];
      bit a_has[CpcTx];
      longint list[$];
      longint resid;
      int unsigned angle;
      int unsigned mag;
      int unsigned e;
      bit close_valid[CpcRx];
      int unsigned close_angle[CpcRx];
      int tx_ref;
      int rx_ref;
      imf_cpc_cfg_t c;
      c = snap.cfg;
      sol_run = snap;
      tx_ref = int'(c.ref_tx);
      rx_ref = int'(c.ref_rx);

      // Pass 1: phase, magnitude and validity of every channel
      for (int t = 0; t < CpcTx; t++)
        for (int r = 0; r < CpcRx; r++) begin
          int ch = CpcRx * t + r;
          if (c.tx_mask[t]) begin
            sum_phase(mat_i[ch], mat_q[ch], angle, mag, e);
            res_angle[ch] = angle;
            phi[ch] = mod_phase(longint'(angle) - longint'(ref_val[ch]));
            res_phase[ch] = int'(phi[ch]);
            res_mag[ch] = mag;
            res_exp[ch] = e;
            res_clip[ch] = mat_clip[ch];
            res_valid[ch] = c.rx_mask[r] && !mat_clip[ch] && mag_pass(mag, e);
          end else begin
            res_angle[ch] = 0;
            phi[ch] = 0;
            res_phase[ch] = 0;
            res_mag[ch] = 0;
            res_exp[ch] = 0;
            res_clip[ch] = 1'b0;
            res_valid[ch] = 1'b0;
          end
        end
      results_known = (ref_known_all(c.tx_mask));

      // Pass 2: receiver phases against ref_rx
      sol_rx_has = '0;
      for (int r = 0; r < CpcRx; r++) begin
        list.delete();
        for (int t = 0; t < CpcTx; t++)
          if (res_valid[CpcRx*t+r] && res_valid[CpcRx*t+rx_ref])
            list.push_back(mod_phase(phi[CpcRx*t+r] - phi[CpcRx*t+rx_ref]));
        sol_rx_phase[r] = 0;
        if (list.size() != 0) begin
          sol_rx_has[r] = 1'b1;
          sol_rx_phase[r] = (r == rx_ref) ? 0 : pivot_mean(list);
        end
      end

      // Pass 3: transmitter phases and residuals
      sol_max_resid = 0;
      for (int t = 0; t < CpcTx; t++) begin
        a_has[t] = 1'b0;
        a_t[t] = 0;
        if (!c.tx_mask[t]) continue;
        list.delete();
        for (int r = 0; r < CpcRx; r++)
          if (res_valid[CpcRx*t+r] && sol_rx_has[r])
            list.push_back(mod_phase(phi[CpcRx*t+r] - sol_rx_phase[r]));
        if (list.size() == 0) continue;
        a_has[t] = 1'b1;
        a_t[t] = pivot_mean(list);
        foreach (list[j]) begin
          resid = wrap_phase(list[j] - a_t[t]);
          if (resid < 0) resid = -resid;
          if (resid > sol_max_resid) sol_max_resid = resid;
        end
      end
      sol_tx_has = '0;
      for (int t = 0; t < CpcTx; t++) begin
        sol_tx_phase[t] = 0;
        if (a_has[tx_ref] && a_has[t]) begin
          sol_tx_has[t] = 1'b1;
          sol_tx_phase[t] = mod_phase(a_t[t] - a_t[tx_ref]);
        end
      end

      // Motion from the closing window
      for (int r = 0; r < CpcRx; r++) begin
        sum_phase(close_i[r], close_q[r], angle, mag, e);
        close_angle[r] = angle;
        close_valid[r] = c.rx_mask[r] && !close_clip[r] && mag_pass(mag, e);
      end
      list.delete();
      for (int r = 0; r < CpcRx; r++)
        if (close_valid[r] && res_valid[CpcRx*tx_ref+r])
          list.push_back(mod_phase(longint'(close_angle[r]) - longint'(res_angle[CpcRx*tx_ref+r])));
      sol_motion_has = list.size() != 0;
      sol_motion = sol_motion_has ? wrap_phase(pivot_mean(list)) : 0;

      // Outcome
      sol_ref_fault = !sol_rx_has[rx_ref] || !a_has[tx_ref];
      sol_resid_fault = 1'b0;
      sol_motion_fault = 1'b0;
      if (!sol_ref_fault) begin
        sol_resid_fault = sol_max_resid > longint'(c.resid_max);
        sol_motion_fault = !sol_motion_has ||
            ((sol_motion < 0 ? -sol_motion : sol_motion) > longint'(c.motion_max));
      end

      // Fault bits
      sol_tx_fault = c.tx_mask & ~sol_tx_has;
      sol_rx_fault = c.rx_mask & ~sol_rx_has;
      sol_chip_fault = '0;
      for (int k = 0; k < CpcChips; k++) begin
        bit rx_any;
        bit tx_any;
        bit rx_enabled;
        bit tx_enabled;
        rx_any = 1'b0;
        tx_any = 1'b0;
        rx_enabled = 1'b0;
        tx_enabled = 1'b0;
        for (int j = 0; j < CpcPerChip; j++) begin
          int r = CpcPerChip * k + j;
          int t = CpcPerChip * k + j;
          if (c.rx_mask[r]) rx_enabled = 1'b1;
          if (c.tx_mask[t]) tx_enabled = 1'b1;
          for (int o = 0; o < CpcTx; o++) begin
            if (res_valid[CpcRx*o+r]) rx_any = 1'b1;
            if (res_valid[CpcRx*t+o]) tx_any = 1'b1;
          end
        end
        sol_chip_fault[k] = (rx_enabled && !rx_any) || (tx_enabled && !tx_any);
      end

      // Flags and counters of the solved run, settled at the result edge
      if (sol_ref_fault) flag_event(CpcFlagRefFault, Far);
      if (sol_tx_fault != 0 || sol_rx_fault != 0 || sol_chip_fault != 0)
        flag_event(CpcFlagChanFault, Far);
      if (sol_resid_fault) flag_event(CpcFlagResidual, Far);
      if (sol_motion_fault) flag_event(CpcFlagMotion, Far);
      flag_event(CpcFlagRunDone, Far);
      if (sol_ref_fault || sol_resid_fault || sol_motion_fault) count_event(CntFailed, Far);
      if (trace)
        $display("MODEL edge %0d solve: ref %b resid %b motion %b max_resid %0d motion %0d",
                 edge_no, sol_ref_fault, sol_resid_fault, sol_motion_fault, sol_max_resid,
                 sol_motion);
    endfunction

    function bit ref_known_all(bit [CpcTx-1:0] mask);
      for (int t = 0; t < CpcTx; t++)
        if (mask[t])
          for (int r = 0; r < CpcRx; r++) if (ref_known[CpcRx*t+r] !== '1) return 1'b0;
      return 1'b1;
    endfunction

    //--------------------------------------------------------------------------
    // Tracking at the result edge

    function longint code_of(longint x, bit sign);
      longint v;
      v = sign ? x : ((FiltTurn - x) & (FiltTurn - 1));
      return ((v + (longint'(1) << 17)) >> 18) & 255;
    endfunction

    function longint rx_code_of(longint x);
      longint v;
      v = (FiltTurn - x) & (FiltTurn - 1);
      return ((v + (longint'(1) << 7)) >> 8) & (Turn - 1);
    endfunction

    function void write_pending(bit sign);
      for (int t = 0; t < CpcTx; t++) pend_codes[CpcCodeW*t+:CpcCodeW] = 8'(code_of(tx_filt[t], sign));
      for (int r = 0; r < CpcRx; r++) pend_rx[CpcPhaseW*r+:CpcPhaseW] = 18'(rx_code_of(rx_filt[r]));
      pending = 1'b1;
      pend_written = 1'b1;
    endfunction

    function void clear_tracking();
      for (int t = 0; t < CpcTx; t++) tx_filt[t] = 0;
      for (int r = 0; r < CpcRx; r++) rx_filt[r] = 0;
      tx_acq = '0;
      rx_acq = '0;
      rejects = 0;
      pend_codes = '0;
      pend_rx = '0;
      pending = 1'b1;
      pend_written = 1'b1;
    endfunction

    function longint round_shift(longint v, int k);
      if (k == 0) return v;
      return (v + (longint'(1) << (k - 1))) >>> k;
    endfunction

    function void track(longint edge_no);
      imf_cpc_cfg_t c;
      bit sign;
      bit trip;
      longint d;
      longint limit;
      c = sol_run.cfg;
      sign = c.tx_sign;

      // Estimates of every solved run
      for (int t = 0; t < CpcTx; t++) begin
        tx_est_has[t] = sol_tx_has[t];
        tx_est[t] = sol_tx_has[t] ? sol_tx_phase[t] : 0;
        if (sol_tx_has[t] && c.tx_applied) begin
          longint code = longint'(sol_run.codes[CpcCodeW*t+:CpcCodeW]);
          tx_est[t] = sign ? mod_phase(sol_tx_phase[t] + (code << 10))
                           : mod_phase(sol_tx_phase[t] - (code << 10));
        end
      end
      for (int r = 0; r < CpcRx; r++) begin
        rx_est_has[r] = sol_rx_has[r];
        rx_est[r] = sol_rx_has[r] ? sol_rx_phase[r] : 0;
      end
      reg_tx_fault = sol_tx_fault;
      reg_rx_fault = sol_rx_fault;
      reg_chip_fault = sol_chip_fault;
      reg_resid = sol_max_resid;
      reg_motion = sol_motion;
      reg_motion_has = sol_motion_has;

      if (sol_ref_fault || sol_resid_fault || sol_motion_fault) begin
        failed_runs++;
        return;
      end

      // Step guard over acquired estimates
      trip = 1'b0;
      limit = longint'(c.max_step) << 8;
      for (int t = 0; t < CpcTx; t++)
        if (tx_est_has[t] && tx_acq[t]) begin
          d = wrap_filt((tx_est[t] << 8) - tx_filt[t]);
          if ((d < 0 ? -d : d) > limit) trip = 1'b1;
        end
      for (int r = 0; r < CpcRx; r++)
        if (rx_est_has[r] && rx_acq[r]) begin
          d = wrap_filt((rx_est[r] << 8) - rx_filt[r]);
          if ((d < 0 ? -d : d) > limit) trip = 1'b1;
        end

      if (trip && rejects < int'(c.max_rejects)) begin
        rejects++;
        flag_event(CpcFlagStep, edge_no);
        count_event(CntRejected, edge_no);
        rejected_runs++;
        if (trace) $display("MODEL edge %0d run rejected, %0d in a row", edge_no, rejects);
        return;
      end

      if (trip) begin
        for (int t = 0; t < CpcTx; t++)
          if (tx_est_has[t]) begin
            tx_filt[t] = tx_est[t] << 8;
            tx_acq[t] = 1'b1;
          end
        for (int r = 0; r < CpcRx; r++)
          if (rx_est_has[r]) begin
            rx_filt[r] = rx_est[r] << 8;
            rx_acq[r] = 1'b1;
          end
        flag_event(CpcFlagStep, edge_no);
        reloaded_runs++;
      end else begin
        for (int t = 0; t < CpcTx; t++)
          if (tx_est_has[t]) begin
            if (!tx_acq[t]) tx_filt[t] = tx_est[t] << 8;
            else
              tx_filt[t] = (tx_filt[t] + round_shift(wrap_filt((tx_est[t] << 8) - tx_filt[t]),
                                                     int'(c.mu))) & (FiltTurn - 1);
            tx_acq[t] = 1'b1;
          end
        for (int r = 0; r < CpcRx; r++)
          if (rx_est_has[r]) begin
            if (!rx_acq[r]) rx_filt[r] = rx_est[r] << 8;
            else
              rx_filt[r] = (rx_filt[r] + round_shift(wrap_filt((rx_est[r] << 8) - rx_filt[r]),
                                                     int'(c.mu))) & (FiltTurn - 1);
            rx_acq[r] = 1'b1;
          end
      end
      rejects = 0;
      accepted_runs++;
      count_event(CntAccepted, edge_no);
      write_pending(sign);
      if (trace) $display("MODEL edge %0d run accepted (reload %b)", edge_no, trip);
    endfunction

    //--------------------------------------------------------------------------
    // Stream

    function void set_state(imf_cpc_state_e next, longint edge_no);
      if (next != state) state_change.push_back(edge_no);
      while (state_change.size() > 8) void'(state_change.pop_front());
      state = next;
    endfunction

    function void end_incomplete(longint edge_no);
      flag_event(CpcFlagIncomplete, edge_no + StreamSlack);
      count_event(CntIncomplete, edge_no + StreamSlack);
      set_state(CpcIdle, edge_no);
      win_class = WinNone;
      if (trace) $display("MODEL edge %0d run incomplete", edge_no);
    endfunction

    function void drop_window(longint edge_no);
      if ((win_class == WinMeasured || win_class == WinClosing) && !win_counted && !win_dropped) begin
        count_event(CntDropWindows, edge_no + StreamSlack);
        windows_dropped++;
      end
      win_dropped = 1'b1;
    endfunction

    function void start_run(longint edge_no, logic [CpcCodesW-1:0] record_before);
      snap.cfg = cfg_before;
      snap.codes = record_before;
      armed = 1'b0;
      set_state(CpcCollect, edge_no);
      for (int t = 0; t < CpcTx; t++) tx_count[t] = 0;
      runs_started++;
      if (trace) $display("MODEL edge %0d run starts", edge_no);
    endfunction

    function void classify(logic [CpcTx-1:0] tags);
      bit all_done;
      int t;
      win_class = WinIgnored;
      if ($countones(tags) == 1) begin
        t = 0;
        while (!tags[t]) t++;
        if (snap.cfg.tx_mask[t] && tx_count[t] < int'(snap.cfg.chirps)) begin
          win_class = WinMeasured;
          win_tx = t;
          win_first = tx_count[t] == 0;
          return;
        end
      end
      all_done = 1'b1;
      for (int o = 0; o < CpcTx; o++)
        if (snap.cfg.tx_mask[o] && tx_count[o] < int'(snap.cfg.chirps)) all_done = 1'b0;
      if (all_done && tags == (CpcTx'(1) << snap.cfg.ref_tx)) begin
        win_class = WinClosing;
        win_tx = int'(snap.cfg.ref_tx);
      end
    endfunction

    // One taken set of a judged window
    function void window_set(int n, logic [CpcSetW-1:0] data, longint edge_no);
      int m;
      bit any_clip;
      if (!(win_class == WinMeasured || win_class == WinClosing) || win_dropped || win_counted)
        return;
      m = n - int'(snap.cfg.skip);
      if (m < 0 || m >= int'(snap.cfg.len)) return;
      measure_set(m, data);
      if (m != int'(snap.cfg.len) - 1) return;

      // The window counts
      win_counted = 1'b1;
      windows_counted++;
      count_event(CntCounted, edge_no + StreamSlack);
      any_clip = 1'b0;
      for (int r = 0; r < CpcRx; r++) if (win_clip[r]) any_clip = 1'b1;
      if (any_clip) flag_event(CpcFlagClip, edge_no + StreamSlack + 8);
      if (win_class == WinMeasured) begin
        for (int r = 0; r < CpcRx; r++) begin
          int ch = CpcRx * win_tx + r;
          if (win_first) begin
            mat_i[ch] = win_i[r];
            mat_q[ch] = win_q[r];
            mat_clip[ch] = win_clip[r];
          end else begin
            mat_i[ch] += win_i[r];
            mat_q[ch] += win_q[r];
            mat_clip[ch] |= win_clip[r];
          end
        end
        tx_count[win_tx]++;
        if (trace) $display("MODEL edge %0d window of tx %0d counts (%0d)", edge_no, win_tx,
                            tx_count[win_tx]);
      end else begin
        for (int r = 0; r < CpcRx; r++) begin
          close_i[r] = win_i[r];
          close_q[r] = win_q[r];
          close_clip[r] = win_clip[r];
        end
        set_state(CpcSolve, edge_no);
        count_edge = edge_no;
        if (trace) $display("MODEL edge %0d closing window counts, solve", edge_no);
        solve_run(edge_no);
      end
    endfunction

    function void stream(longint edge_no, cpc_rx_pins_t rx, logic [CpcCodesW-1:0] record_before,
                         bit record_valid_before, bit armed_now);
      bit short_close;
      if (!rx.valid) return;

      // Overrun
      if (take_seen && edge_no < last_take + CpcSetPeriod) begin
        flag_event(CpcFlagOverrun, edge_no + StreamSlack);
        count_event(CntOverrun, edge_no + StreamSlack);
        sets_refused++;
        if (open && win_taken < int'(snap.cfg.skip) + int'(snap.cfg.len))
          drop_window(edge_no);
        if (trace) $display("MODEL edge %0d set refused for overrun", edge_no);
        return;
      end

      if (rx.first) begin
        // Framing close of an open window
        if (open) begin
          flag_event(CpcFlagFraming, edge_no + StreamSlack);
          framing_events++;
          drop_window(edge_no);
        end

        // Run end and start
        if (rx.frame && state == CpcCollect) end_incomplete(edge_no);
        if (rx.frame && state == CpcIdle && (armed_now || cfg_cont_seen) && record_valid_before)
          start_run(edge_no, record_before);

        open = 1'b1;
        win_taken = 1;
        win_dropped = 1'b0;
        win_counted = 1'b0;
        win_class = WinNone;
        if (state == CpcCollect) begin
          classify(rx.tx);
          if (win_class == WinIgnored) begin
            count_event(CntIgnored, edge_no + StreamSlack);
            windows_ignored++;
          end
        end
        window_set(0, rx.data, edge_no);
      end else if (open) begin
        win_taken++;
        window_set(win_taken - 1, rx.data, edge_no);
      end else begin
        flag_event(CpcFlagFraming, edge_no + StreamSlack);
        framing_events++;
        return;
      end

      take_seen = 1'b1;
      last_take = edge_no;
      sets_taken++;
      if (rx.last) begin
        short_close = (win_class == WinMeasured || win_class == WinClosing) && !win_counted &&
            !win_dropped;
        if (short_close) drop_window(edge_no);
        open = 1'b0;
        win_class = WinNone;
      end
    endfunction

    // cont as the units see it at this edge
    bit cfg_cont_seen;

    //--------------------------------------------------------------------------
    // Registers

    function bit access_is_table(logic [CpcAddrW-1:0] addr);
      return addr >= CpcWinRef;
    endfunction

    function bit reg_mapped(logic [CpcAddrW-1:0] a);
      if (a <= CpcRegStep) return 1'b1;
      if (a >= CpcRegFault && a <= CpcRegMotion) return 1'b1;
      if (a >= CpcRegCntRuns && a < CpcRegRecord + 16) return 1'b1;
      if (a >= CpcWinFiltTx && a < 12'h200) return 1'b1;
      return 1'b0;
    endfunction

    function bit reg_writable(logic [CpcAddrW-1:0] a);
      return a == CpcRegCtrl || a == CpcRegFlags || a == CpcRegIrqEn ||
          (a >= CpcRegMask && a <= CpcRegStep) || (a >= CpcWinRef && a < CpcWinResult);
    endfunction

    function logic [31:0] counter_word(int low, int high, longint edge_no,
                                       output logic [31:0] care);
      care = {{16{cnt_settled(high, edge_no)}}, {16{cnt_settled(low, edge_no)}}};
      return {16'(cnt_val[high]), 16'(cnt_val[low])};
    endfunction

    // Register value as a read sampled at edge_no returns it, with the bits that are sure
    function logic [31:0] reg_value(logic [CpcAddrW-1:0] a, longint edge_no,
                                    output logic [31:0] care);
      logic [31:0] v;
      bit solving;
      v = '0;
      care = '1;
      solving = state == CpcSolve;
      case (a)
        CpcRegId: v = CpcIdValue;
        CpcRegCtrl: v = {29'b0, cfg.tx_applied, cont, armed};
        CpcRegStatus: begin
          v = {20'b0, 4'(rejects), 2'b0, open, pending, record_valid, armed, state};
          if (solving) care[11:8] = '0;
          if (solving) care[4] = 1'b0;
        end
        CpcRegFlags:
        for (int f = 0; f < CpcNumFlags; f++) begin
          v[f] = flag_val[f];
          care[f] = flag_settled(f, edge_no);
        end
        CpcRegIrqEn: v = {21'b0, irq_en};
        CpcRegMask: v = {cfg.rx_mask, cfg.tx_mask};
        CpcRegRun:
        v = {10'b0, cfg.win_en, cfg.tx_sign, 1'b0, cfg.mu, 3'b0, cfg.chirps, cfg.ref_rx, cfg.ref_tx};
        CpcRegMeas: v = {3'b0, cfg.len, 4'b0, cfg.skip};
        CpcRegFreq: v = cfg.freq;
        CpcRegWinStep: v = cfg.win_step;
        CpcRegClip: v = {16'b0, cfg.clip};
        CpcRegMagMin: v = cfg.mag_min;
        CpcRegResidMax: v = {15'b0, cfg.resid_max};
        CpcRegMotionMax: v = {15'b0, cfg.motion_max};
        CpcRegStep: v = {4'b0, cfg.max_rejects, 7'b0, cfg.max_step};
        CpcRegFault: begin
          v = {reg_rx_fault, reg_tx_fault};
          if (solving) care = '0;
        end
        CpcRegChipFault: begin
          v = {28'b0, reg_chip_fault};
          if (solving) care = '0;
        end
        CpcRegAcquired: begin
          v = {rx_acq, tx_acq};
          if (solving) care = '0;
        end
        CpcRegResid: begin
          v = {14'b0, 18'(reg_resid)};
          if (solving) care = '0;
        end
        CpcRegMotion: begin
          v = {reg_motion_has, 13'b0, 18'(reg_motion)};
          if (solving) care = '0;
        end
        CpcRegCntRuns: v = counter_word(CntAccepted, CntRejected, edge_no, care);
        CpcRegCntFails: v = counter_word(CntFailed, CntIncomplete, edge_no, care);
        CpcRegCntWindows: v = counter_word(CntCounted, CntIgnored, edge_no, care);
        CpcRegCntDrops: v = counter_word(CntDropWindows, CntOverrun, edge_no, care);
        default: begin
          if (a >= CpcRegCodes && a < CpcRegCodes + 16)
            v = active_codes[32*((a-CpcRegCodes)>>2)+:32];
          else if (a >= CpcRegRecord && a < CpcRegRecord + 16)
            v = record_codes[32*((a-CpcRegRecord)>>2)+:32];
          else if (a >= CpcWinFiltTx && a < CpcWinFiltRx) begin
            v = {6'b0, 26'(tx_filt[(a-CpcWinFiltTx)>>2])};
            if (solving) care = '0;
          end else if (a >= CpcWinFiltRx && a < CpcWinEstTx) begin
            v = {6'b0, 26'(rx_filt[(a-CpcWinFiltRx)>>2])};
            if (solving) care = '0;
          end else if (a >= CpcWinEstTx && a < CpcWinEstRx) begin
            int t = (a - CpcWinEstTx) >> 2;
            v = {tx_est_has[t], 13'b0, 18'(tx_est[t])};
            if (solving) care = '0;
          end else if (a >= CpcWinEstRx && a < 12'h200) begin
            int r = (a - CpcWinEstRx) >> 2;
            v = {rx_est_has[r], 13'b0, 18'(rx_est[r])};
            if (solving) care = '0;
          end else if (a >= CpcWinRef && a < CpcWinResult) begin
            int ch = (a - CpcWinRef) >> 2;
            v = {14'b0, ref_val[ch]};
            care = {14'h3FFF, ref_known[ch]};
          end else if (a >= CpcWinResult) begin
            int ch = (a - CpcWinResult) >> 3;
            if (a[2] == 1'b0)
              v = {res_valid[ch], res_clip[ch], 12'b0, 18'(res_phase[ch])};
            else v = {2'b0, 6'(res_exp[ch]), 7'b0, 17'(res_mag[ch])};
            if (!results_known) care = '0;
          end
        end
      endcase
      return v;
    endfunction

    // Value that a write would leave in a register, byte by byte
    function logic [31:0] merge(logic [31:0] old, logic [31:0] wdata, logic [3:0] strb);
      logic [31:0] v;
      v = old;
      for (int b = 0; b < 4; b++) if (strb[b]) v[8*b+:8] = wdata[8*b+:8];
      return v;
    endfunction

    // Refusal of a register write by its range
    function bit write_refused(logic [CpcAddrW-1:0] a, logic [31:0] wdata, logic [3:0] strb);
      logic [31:0] old;
      logic [31:0] care;
      logic [31:0] v;
      if (!reg_writable(a)) return 1'b1;
      if (a == CpcRegRun) begin
        old = reg_value(a, 0, care);
        v = merge(old, wdata, strb);
        return v[12:8] == 0 || v[12:8] > CpcChirpsMax;
      end
      if (a == CpcRegMeas) begin
        old = reg_value(a, 0, care);
        v = merge(old, wdata, strb);
        return v[28:16] < CpcLenMin || v[28:16] > CpcLenMax;
      end
      return 1'b0;
    endfunction

    function void apply_write(logic [CpcAddrW-1:0] a, logic [31:0] wdata, logic [3:0] strb,
                              longint edge_no);
      logic [31:0] care;
      logic [31:0] v;
      v = merge(reg_value(a, 0, care), wdata, strb);
      case (a)
        CpcRegCtrl: begin
          if (strb[0]) begin
            if (wdata[0]) arm_pulse = 1'b1;
            if (cont && !wdata[1]) cont_off_pulse = 1'b1;
            cont = wdata[1];
            cfg.tx_applied = wdata[2];
          end
          if (strb[1]) begin
            if (wdata[8]) clear_pulse = 1'b1;
            if (wdata[9]) cnt_clear_pulse = 1'b1;
          end
        end
        CpcRegFlags:
        for (int f = 0; f < CpcNumFlags; f++)
          if (strb[f/8] && wdata[f]) begin
            if (flag_until[f] >= edge_no) flag_unk[f] = 1'b1;
            else flag_val[f] = 1'b0;
          end
        CpcRegIrqEn: irq_en = v[10:0];
        CpcRegMask: begin
          cfg.tx_mask = v[15:0];
          cfg.rx_mask = v[31:16];
        end
        CpcRegRun: begin
          cfg.ref_tx = v[3:0];
          cfg.ref_rx = v[7:4];
          cfg.chirps = v[12:8];
          cfg.mu = v[18:16];
          cfg.tx_sign = v[20];
          cfg.win_en = v[21];
        end
        CpcRegMeas: begin
          cfg.skip = v[11:0];
          cfg.len = v[28:16];
        end
        CpcRegFreq: cfg.freq = v;
        CpcRegWinStep: cfg.win_step = v;
        CpcRegClip: cfg.clip = v[15:0];
        CpcRegMagMin: cfg.mag_min = v;
        CpcRegResidMax: cfg.resid_max = v[16:0];
        CpcRegMotionMax: cfg.motion_max = v[16:0];
        CpcRegStep: begin
          cfg.max_step = v[16:0];
          cfg.max_rejects = v[27:24];
        end
        default: begin
          if (a >= CpcWinRef && a < CpcWinResult) begin
            int ch = (a - CpcWinRef) >> 2;
            if (strb[0]) begin
              ref_val[ch][7:0] = wdata[7:0];
              ref_known[ch][7:0] = '1;
            end
            if (strb[1]) begin
              ref_val[ch][15:8] = wdata[15:8];
              ref_known[ch][15:8] = '1;
            end
            if (strb[2]) begin
              ref_val[ch][17:16] = wdata[17:16];
              ref_known[ch][17:16] = '1;
            end
          end
        end
      endcase
    endfunction

    // Table access refusal: the state at edge setup + 1, with freedom near a change
    function void table_refusal(output bit err, output bit either);
      longint s1;
      s1 = acc.setup + 1;
      either = 1'b0;
      foreach (state_change[i])
        if (state_change[i] >= s1 - AccessFreedom && state_change[i] <= s1 + AccessFreedom)
          either = 1'b1;
      err = acc_state_at_s1 != CpcIdle;
    endfunction

    imf_cpc_state_e acc_state_at_s1;

    //--------------------------------------------------------------------------
    // Bus, one edge

    function void bus_edge(longint edge_no, cpc_bus_pins_t bus, bit pready_seen,
                           bit pslverr_seen);
      logic [31:0] care;
      bit err;
      bit either;
      bus_done_valid = 1'b0;

      // Completion
      if (acc.active && edge_no == acc.due) begin
        bus_done = acc;
        bus_done_valid = 1'b1;
        acc.active = 1'b0;
        if (acc.write && acc.table_access && !acc.err_either && !acc.err)
          apply_write(acc.addr, acc.wdata, acc.strb, edge_no);
        if (acc.write && acc.table_access && acc.err_either && pready_seen && !pslverr_seen)
          apply_write(acc.addr, acc.wdata, acc.strb, edge_no);
        if (acc.write && !acc.table_access && !acc.err)
          apply_write(acc.addr, acc.wdata, acc.strb, edge_no);
      end

      // Setup phase
      if (bus.psel && !bus.penable && !acc.active) begin
        acc = '{default: '0};
        acc.active = 1'b1;
        acc.setup = edge_no;
        acc.write = bus.pwrite;
        acc.addr = {bus.paddr[CpcAddrW-1:2], 2'b00};
        acc.wdata = bus.pwdata;
        acc.strb = bus.pstrb;
        acc.table_access = access_is_table(acc.addr);
        acc.due = edge_no + (acc.table_access ? 4 : 2);
      end

      // First access edge: read value and register refusals
      if (acc.active && edge_no == acc.setup + 1) begin
        acc_state_at_s1 = state;
        if (acc.table_access) begin
          acc.rdata = reg_value(acc.addr, edge_no, care);
          acc.care = care;
          acc.err = acc.write && acc.addr >= CpcWinResult;
        end else if (!reg_mapped(acc.addr)) begin
          acc.err = 1'b1;
        end else if (acc.write) begin
          acc.err = write_refused(acc.addr, acc.wdata, acc.strb);
        end else begin
          acc.rdata = reg_value(acc.addr, edge_no, care);
          acc.care = care;
        end
      end
    endfunction

    // Finish a table access prediction once the edges around setup + 1 are known
    function void bus_late(longint edge_no);
      bit err;
      bit either;
      if (acc.active && acc.table_access && edge_no == acc.setup + 3 && !acc.err) begin
        table_refusal(err, either);
        acc.err = err;
        acc.err_either = either;
      end
      if (acc.active && acc.err) acc.care = '0;
    endfunction

    //--------------------------------------------------------------------------
    // One clock edge with the pins sampled at it

    function void step(longint edge_no, cpc_bus_pins_t bus, cpc_rx_pins_t rx, bit frame_start,
                       bit run_done, bit pready_seen, bit pslverr_seen);
      logic [CpcCodesW-1:0] active_before;
      logic [CpcCodesW-1:0] record_before;
      bit record_valid_before;
      bit pending_before;
      logic [CpcCodesW-1:0] pend_codes_before;
      logic [CpcRxPhasesW-1:0] pend_rx_before;
      imf_cpc_state_e state_before;
      bit armed_now;
      bit do_arm;
      bit do_clear;
      bit do_cnt_clear;
      bit do_cont_off;
      bit irq_now;
      bit irq_sure;

      active_before = active_codes;
      record_before = record_codes;
      record_valid_before = record_valid;
      pending_before = pending;
      pend_codes_before = pend_codes;
      pend_rx_before = pend_rx;
      state_before = state;
      cfg_cont_seen = cont;

      pend_written = 1'b0;
      cfg_before = cfg;
      corr_update = 1'b0;

      // Register the frame strobe; the one taken at the last edge acts now
      frame_acted = frame_start_q;
      frame_start_q = frame_start;

      // Commands of a write completed at the last edge act now
      do_arm = arm_pulse;
      do_clear = clear_pulse;
      do_cnt_clear = cnt_clear_pulse;
      do_cont_off = cont_off_pulse;
      arm_pulse = 1'b0;
      clear_pulse = 1'b0;
      cnt_clear_pulse = 1'b0;
      cont_off_pulse = 1'b0;

      // Bus: reads sample the state of the last edge, writes complete here
      bus_edge(edge_no, bus, pready_seen, pslverr_seen);
      armed_now = armed || do_arm;
      if (do_arm) armed = 1'b1;

      // A cleared cont ends a collecting run first
      if (do_cont_off && state == CpcCollect) end_incomplete(edge_no);

      // Stream
      stream(edge_no, rx, record_before, record_valid_before, armed_now);

      // Clear, at once or at the result edge
      if (do_clear) begin
        if (state_before == CpcSolve) clear_waiting = 1'b1;
        else clear_tracking();
      end

      // Result edge
      if (run_done) begin
        if (state_before != CpcSolve) begin
          $display("MODEL edge %0d: result edge outside a solve", edge_no);
        end else begin
          result_edge = edge_no;
          if (edge_no - count_edge > latency_worst) latency_worst = edge_no - count_edge;
          runs_solved++;
          track(edge_no);
          settle_solve(edge_no);
          if (clear_waiting) clear_tracking();
          clear_waiting = 1'b0;
          set_state(CpcIdle, edge_no);
        end
      end

      // Frame start: record and apply
      if (frame_acted) begin
        record_codes = active_before;
        record_valid = 1'b1;
        if (pending_before) begin
          active_codes = pend_codes_before;
          active_rx = pend_rx_before;
          corr_update = 1'b1;
          applied_count++;
          flag_event(CpcFlagApplied, edge_no + StreamSlack);
          if (!pend_written) pending = 1'b0;
        end
      end

      // Counter clear loses the events of its edge
      if (do_cnt_clear)
        for (int n = 0; n < NumCounters; n++) begin
          if (cnt_until[n] > edge_no) cnt_unk[n] = 1'b1;
          cnt_val[n] = 0;
        end

      bus_late(edge_no);

      // Interrupt two edges on
      irq_now = 1'b0;
      irq_sure = 1'b1;
      for (int f = 0; f < CpcNumFlags; f++)
        if (irq_en[f]) begin
          if (flag_val[f] && !flag_unk[f]) irq_now = 1'b1;
          if (!flag_settled(f, edge_no + 1)) irq_sure = 1'b0;
        end
      irq_want_q[1] = irq_want_q[0];
      irq_sure_q[1] = irq_sure_q[0];
      irq_want_q[0] = irq_now;
      irq_sure_q[0] = irq_sure;
    endfunction

    function void irq_next(output bit want, output bit sure);
      want = irq_want_q[1];
      sure = irq_sure_q[1];
    endfunction

  endclass

endpackage
