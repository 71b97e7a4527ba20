// Cascade phase tracking and corrections

module imf_cpc_track
  import imf_cpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Run snapshot, solve outcome and commands
    input imf_cpc_run_t    run_i,
    input imf_cpc_result_t result_i,
    input imf_cpc_cmd_t    cmd_i,
    input imf_cpc_state_e  state_i,

    // Frame start, acting at this edge
    input logic frame_i,

    // Corrections
    output logic [   CpcCodesW-1:0] tx_offset_o,
    output logic [CpcRxPhasesW-1:0] rx_phase_o,
    output logic                    corr_update_o,

    // Result edge, state and events
    output logic                  done_o,
    output imf_cpc_track_status_t status_o,
    output imf_cpc_track_evt_t    evt_o
);

  `include "imf_assert.svh"

  localparam int unsigned Items = CpcTx + CpcRx;
  localparam int unsigned ItemW = $clog2(Items);
  localparam int unsigned CountW = $clog2(Items + 1);
  localparam int unsigned RoundW = CpcFiltW + 1;
  localparam int unsigned CompareW = CpcFiltW + 1;
  localparam int unsigned StepW = CpcLimitW + CpcFiltFracW;
  localparam int unsigned CodeRoundBit = CpcFiltW - CpcCodeW - 1;
  localparam int unsigned PhaseRoundBit = CpcFiltFracW - 1;

  // Clocks from an issue to the last pipeline register of each pass
  localparam int unsigned GuardDrain = 3;
  localparam int unsigned UpdateDrain = 5;
  localparam int unsigned DoneLimit = 100;

  localparam logic [CpcFiltW-1:0] CodeHalf = CpcFiltW'(1) << CodeRoundBit;
  localparam logic [CpcFiltW-1:0] PhaseHalf = CpcFiltW'(1) << PhaseRoundBit;

  typedef enum logic [2:0] {
    TrackIdle,
    TrackGuard,
    TrackUpdate,
    TrackCommit
  } track_state_e;

  typedef enum logic [1:0] {
    OutcomeFailed,
    OutcomeAccept,
    OutcomeReject,
    OutcomeReload
  } outcome_e;

  // Control
  track_state_e state_q;
  track_state_e state_d;
  outcome_e outcome_q;
  outcome_e outcome_d;
  logic [CountW-1:0] issue_q;
  logic [CountW-1:0] issue_d;
  logic [CountW-1:0] drain_q;
  logic [CountW-1:0] drain_d;
  logic failed;
  logic busy;
  logic issue;
  logic commit;
  logic update_pass;
  logic trip_q;
  logic trip_d;
  logic clear_wait_q;
  logic clear_wait_d;
  logic clear_now;
  logic clear_act;
  logic clear_at_commit;

  // Estimates of the run
  logic [CpcTx-1:0][CpcPhaseW-1:0] tx_est;
  logic [Items-1:0][CpcPhaseW-1:0] est;
  logic [Items-1:0] est_has;
  logic [StepW-1:0] step_limit;
  logic [CompareW-1:0] step_high;
  logic [CompareW-1:0] step_low_q;
  logic [RoundW-1:0] round_half;
  logic [RoundW-1:0] round_half_q;
  logic [CpcMuW-1:0] mu_q;
  logic tx_sign_q;

  // Committed state
  logic [Items-1:0][CpcFiltW-1:0] filt_q;
  logic [Items-1:0] acq_q;
  logic [Items-1:0][CpcPhaseW-1:0] est_q;
  logic [Items-1:0] est_has_q;
  logic [CpcRejectsW-1:0] rejects_q;
  logic [CpcRejectsW-1:0] rejects_d;

  // Update shadow
  logic [Items-1:0][CpcFiltW-1:0] filt_new_q;
  logic [Items-1:0] acq_new_q;
  logic [CpcTx-1:0][CpcCodeW-1:0] code_new_q;
  logic [CpcRx-1:0][CpcPhaseW-1:0] phase_new_q;

  // Pending and active corrections
  logic pending_q;
  logic pending_d;
  logic [CpcTx-1:0][CpcCodeW-1:0] code_pend_q;
  logic [CpcRx-1:0][CpcPhaseW-1:0] phase_pend_q;
  logic bank_write;
  logic apply;
  logic [CpcTx-1:0][CpcCodeW-1:0] code_act_q;
  logic [CpcRx-1:0][CpcPhaseW-1:0] phase_act_q;
  logic corr_update_q;

  // Pipeline stage 1: estimate and filter value
  logic s1_valid_q;
  logic s1_pass_q;
  logic [ItemW-1:0] s1_item_q;
  logic s1_has_q;
  logic s1_acq_q;
  logic [CpcPhaseW-1:0] s1_est_q;
  logic [CpcFiltW-1:0] s1_filt_q;

  // Pipeline stage 2: difference
  logic s2_valid_q;
  logic s2_pass_q;
  logic [ItemW-1:0] s2_item_q;
  logic s2_has_q;
  logic s2_acq_q;
  logic [CpcFiltW-1:0] s2_load_q;
  logic [CpcFiltW-1:0] s2_filt_q;
  logic [CpcFiltW-1:0] s2_diff_q;
  logic [CpcFiltW-1:0] s2_diff_d;

  // Pipeline stage 3: guard or rounded step
  logic [CompareW-1:0] diff_wide;
  logic over_high;
  logic under_low;
  logic item_trip;
  logic [RoundW-1:0] diff_half;
  logic [RoundW-1:0] diff_shift;
  logic s3_valid_q;
  logic [ItemW-1:0] s3_item_q;
  logic s3_load_q;
  logic s3_move_q;
  logic [CpcFiltW-1:0] s3_base_q;
  logic [CpcFiltW-1:0] s3_step_q;

  // Pipeline stage 4: new filter value
  logic s4_valid_q;
  logic [ItemW-1:0] s4_item_q;
  logic s4_acq_q;
  logic [CpcFiltW-1:0] s4_filt_q;
  logic [CpcFiltW-1:0] s4_filt_d;

  // Correction of the new value
  logic corr_negate;
  logic [CpcFiltW-1:0] corr_operand;
  logic [CpcFiltW-1:0] corr_addend;
  logic [CpcFiltW-1:0] corr_sum;

  // Estimates: transmitters take out the codes they ran with
  always_comb begin
    for (int t = 0; t < CpcTx; t++) begin
      logic [CpcCodeW-1:0] code;
      logic [CpcCodeW-1:0] high;
      code = run_i.codes[CpcCodeW*t+:CpcCodeW];
      high = result_i.tx_phase[t][CpcCodeLsb+:CpcCodeW];
      if (run_i.cfg.tx_applied) begin
        high = run_i.cfg.tx_sign ? high + code : high - code;
      end
      tx_est[t] = {high, result_i.tx_phase[t][CpcCodeLsb-1:0]};
    end
    for (int t = 0; t < CpcTx; t++) begin
      est[t] = tx_est[t];
    end
    for (int r = 0; r < CpcRx; r++) begin
      est[CpcTx+r] = result_i.rx_phase[r];
    end
    est_has = {result_i.rx_has, result_i.tx_has};
  end

  // Guard limits and rounding of the run
  assign step_limit = {run_i.cfg.max_step, CpcFiltFracW'(0)};
  assign step_high  = CompareW'(step_limit);
  assign round_half = (RoundW'(1) << run_i.cfg.mu) >> 1;

  // Keep the negative guard limit, mu, its rounding half and the sign
  // The snapshot comes through the top's wiring, so the rounding stage starts
  // from local flops rather than from the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_low_q   <= '0;
      mu_q         <= '0;
      round_half_q <= '0;
      tx_sign_q    <= 1'b0;
    end else if (result_i.valid && !busy) begin
      step_low_q   <= '0 - step_high;
      mu_q         <= run_i.cfg.mu;
      round_half_q <= round_half;
      tx_sign_q    <= run_i.cfg.tx_sign;
    end
  end

  assign failed = result_i.ref_fault || result_i.resid_fault || result_i.motion_fault;
  assign busy = state_q != TrackIdle;
  assign commit = state_q == TrackCommit;
  assign update_pass = state_q == TrackUpdate;
  assign issue = (state_q == TrackGuard || state_q == TrackUpdate) && issue_q < CountW'(Items);

  // Sequence the guard pass, the update pass and the commit
  always_comb begin
    state_d   = state_q;
    outcome_d = outcome_q;
    issue_d   = issue_q;
    drain_d   = drain_q;
    unique case (state_q)
      TrackIdle: begin
        if (result_i.valid) begin
          issue_d   = '0;
          drain_d   = '0;
          outcome_d = OutcomeFailed;
          state_d   = failed ? TrackCommit : TrackGuard;
        end
      end
      TrackGuard, TrackUpdate: begin
        if (issue) begin
          issue_d = issue_q + 1'b1;
        end else if (drain_q == CountW'(update_pass ? UpdateDrain : GuardDrain)) begin
          issue_d = '0;
          drain_d = '0;
          if (update_pass) begin
            state_d = TrackCommit;
          end else if (trip_q && rejects_q < run_i.cfg.max_rejects) begin
            outcome_d = OutcomeReject;
            state_d   = TrackCommit;
          end else begin
            outcome_d = trip_q ? OutcomeReload : OutcomeAccept;
            state_d   = TrackUpdate;
          end
        end else begin
          drain_d = drain_q + 1'b1;
        end
      end
      TrackCommit: begin
        state_d = TrackIdle;
      end
      default: begin
        state_d = TrackIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= TrackIdle;
      outcome_q <= OutcomeFailed;
      issue_q   <= '0;
      drain_q   <= '0;
    end else begin
      state_q   <= state_d;
      outcome_q <= outcome_d;
      issue_q   <= issue_d;
      drain_q   <= drain_d;
    end
  end

  // Stage 1: pick the estimate and the filter value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_pass_q  <= 1'b0;
      s1_item_q  <= '0;
      s1_has_q   <= 1'b0;
      s1_acq_q   <= 1'b0;
      s1_est_q   <= '0;
      s1_filt_q  <= '0;
    end else begin
      s1_valid_q <= issue;
      if (issue) begin
        s1_pass_q <= update_pass;
        s1_item_q <= issue_q[ItemW-1:0];
        s1_has_q  <= est_has[issue_q[ItemW-1:0]];
        s1_acq_q  <= acq_q[issue_q[ItemW-1:0]];
        s1_est_q  <= est[issue_q[ItemW-1:0]];
        s1_filt_q <= filt_q[issue_q[ItemW-1:0]];
      end
    end
  end

  // Stage 2: take the difference modulo the filter width
  assign s2_diff_d = {s1_est_q, CpcFiltFracW'(0)} - s1_filt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_pass_q  <= 1'b0;
      s2_item_q  <= '0;
      s2_has_q   <= 1'b0;
      s2_acq_q   <= 1'b0;
      s2_load_q  <= '0;
      s2_filt_q  <= '0;
      s2_diff_q  <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_pass_q <= s1_pass_q;
        s2_item_q <= s1_item_q;
        s2_has_q  <= s1_has_q;
        s2_acq_q  <= s1_acq_q;
        s2_load_q <= {s1_est_q, CpcFiltFracW'(0)};
        s2_filt_q <= s1_filt_q;
        s2_diff_q <= s2_diff_d;
      end
    end
  end

  // Stage 3, guard pass: compare the signed difference with both limits
  assign diff_wide = {s2_diff_q[CpcFiltW-1], s2_diff_q};
  assign over_high = $signed(diff_wide) > $signed(step_high);
  assign under_low = $signed(diff_wide) < $signed(step_low_q);
  assign item_trip = s2_valid_q && !s2_pass_q && s2_has_q && s2_acq_q && (over_high || under_low);

  always_comb begin
    trip_d = trip_q;
    if (result_i.valid && !busy) begin
      trip_d = 1'b0;
    end else if (item_trip) begin
      trip_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_q <= 1'b0;
    end else begin
      trip_q <= trip_d;
    end
  end

  // Stage 3, update pass: round the difference by mu
  assign diff_half  = diff_wide + round_half_q;
  assign diff_shift = $signed(diff_half) >>> mu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_item_q  <= '0;
      s3_load_q  <= 1'b0;
      s3_move_q  <= 1'b0;
      s3_base_q  <= '0;
      s3_step_q  <= '0;
    end else begin
      s3_valid_q <= s2_valid_q && s2_pass_q;
      if (s2_valid_q && s2_pass_q) begin
        s3_item_q <= s2_item_q;
        s3_load_q <= s2_has_q && (!s2_acq_q || outcome_q == OutcomeReload);
        s3_move_q <= s2_has_q && s2_acq_q && outcome_q == OutcomeAccept;
        s3_base_q <= s2_has_q && (!s2_acq_q || outcome_q == OutcomeReload) ? s2_load_q : s2_filt_q;
        s3_step_q <= diff_shift[CpcFiltW-1:0];
      end
    end
  end

  // Stage 4: move or load the filter value
  assign s4_filt_d = s3_move_q ? s3_base_q + s3_step_q : s3_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_item_q  <= '0;
      s4_acq_q   <= 1'b0;
      s4_filt_q  <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      if (s3_valid_q) begin
        s4_item_q <= s3_item_q;
        s4_acq_q  <= s3_load_q || acq_q[s3_item_q];
        s4_filt_q <= s4_filt_d;
      end
    end
  end

  // Stage 5: round the new value to its correction
  // A transmitter code takes -X with tx_sign clear and X with it set, a
  // receiver phase always -X, so one adder with an optional inversion serves.
  assign corr_negate = s4_item_q < ItemW'(CpcTx) ? !tx_sign_q : 1'b1;
  assign corr_operand = corr_negate ? ~s4_filt_q : s4_filt_q;
  assign corr_addend = (s4_item_q < ItemW'(CpcTx) ? CodeHalf : PhaseHalf) + CpcFiltW'(corr_negate);
  assign corr_sum = corr_operand + corr_addend;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filt_new_q  <= '0;
      acq_new_q   <= '0;
      code_new_q  <= '0;
      phase_new_q <= '0;
    end else if (s4_valid_q) begin
      filt_new_q[s4_item_q] <= s4_filt_q;
      acq_new_q[s4_item_q]  <= s4_acq_q;
      if (s4_item_q < ItemW'(CpcTx)) begin
        code_new_q[s4_item_q[CpcTxIdxW-1:0]] <= corr_sum[CpcFiltW-1-:CpcCodeW];
      end else begin
        phase_new_q[s4_item_q[CpcRxIdxW-1:0]] <= corr_sum[CpcFiltW-1-:CpcPhaseW];
      end
    end
  end

  // Clear at once, or after the result edge of a run in flight
  assign clear_now = cmd_i.clear || clear_wait_q;
  assign clear_at_commit = commit && clear_now;
  assign clear_act = clear_at_commit || (clear_now && !busy && !result_i.valid
                                         && state_i != CpcSolve);
  assign clear_wait_d = clear_now && !clear_act;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_wait_q <= 1'b0;
    end else begin
      clear_wait_q <= clear_wait_d;
    end
  end

  // Commit the run at its result edge
  always_comb begin
    rejects_d = rejects_q;
    if (clear_act) begin
      rejects_d = '0;
    end else if (commit) begin
      unique case (outcome_q)
        OutcomeReject: rejects_d = rejects_q + 1'b1;
        OutcomeAccept, OutcomeReload: rejects_d = '0;
        default: rejects_d = rejects_q;
      endcase
    end
  end

  assign bank_write = clear_act
                      || (commit && (outcome_q == OutcomeAccept || outcome_q == OutcomeReload));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filt_q    <= '0;
      acq_q     <= '0;
      rejects_q <= '0;
      est_q     <= '0;
      est_has_q <= '0;
    end else begin
      rejects_q <= rejects_d;
      if (clear_act) begin
        filt_q <= '0;
        acq_q  <= '0;
      end else if (bank_write) begin
        filt_q <= filt_new_q;
        acq_q  <= acq_new_q;
      end
      if (commit) begin
        for (int i = 0; i < Items; i++) begin
          est_q[i] <= est_has[i] ? est[i] : '0;
        end
        est_has_q <= est_has;
      end
    end
  end

  // Hold the pending bank until a frame start applies it
  assign apply = frame_i && pending_q;
  assign pending_d = bank_write || (pending_q && !apply);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= 1'b0;
      code_pend_q  <= '0;
      phase_pend_q <= '0;
    end else begin
      pending_q <= pending_d;
      if (clear_act) begin
        code_pend_q  <= '0;
        phase_pend_q <= '0;
      end else if (bank_write) begin
        code_pend_q  <= code_new_q;
        phase_pend_q <= phase_new_q;
      end
    end
  end

  // Synchronize the reset for the output clear
  logic reset_seen;

  imf_sync_reset u_sync_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .reset_o(reset_seen)
  );

  // Apply the corrections that were pending before the frame start
  // The outputs cross to the chirp controller, whose reset is its own. They
  // have no asynchronous reset and are cleared at an edge from the
  // synchronized reset, so a falling rst_ni never changes them between edges.
  always_ff @(posedge clk_i) begin
    if (reset_seen) begin
      code_act_q    <= '0;
      phase_act_q   <= '0;
      corr_update_q <= 1'b0;
    end else begin
      corr_update_q <= apply;
      if (apply) begin
        code_act_q  <= code_pend_q;
        phase_act_q <= phase_pend_q;
      end
    end
  end

  // Outputs
  assign tx_offset_o   = code_act_q;
  assign rx_phase_o    = phase_act_q;
  assign corr_update_o = corr_update_q;
  assign done_o        = commit;

  always_comb begin
    status_o.tx_filt    = filt_q[CpcTx-1:0];
    status_o.rx_filt    = filt_q[Items-1:CpcTx];
    status_o.tx_acq     = acq_q[CpcTx-1:0];
    status_o.rx_acq     = acq_q[Items-1:CpcTx];
    status_o.tx_est     = est_q[CpcTx-1:0];
    status_o.tx_est_has = est_has_q[CpcTx-1:0];
    status_o.rx_est     = est_q[Items-1:CpcTx];
    status_o.rx_est_has = est_has_q[Items-1:CpcTx];
    status_o.rejects    = rejects_q;
    status_o.pending    = pending_q;
    status_o.codes      = code_act_q;
  end

  assign evt_o.accepted = commit && outcome_q == OutcomeAccept;
  assign evt_o.rejected = commit && outcome_q == OutcomeReject;
  assign evt_o.reloaded = commit && outcome_q == OutcomeReload;
  assign evt_o.applied  = apply;

  // Take the unused parts of the snapshot and the result, the step's sign
  // copy and the low sum bits below a receiver phase
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_inputs = ^{
    run_i.cfg.tx_mask,
    run_i.cfg.rx_mask,
    run_i.cfg.ref_tx,
    run_i.cfg.ref_rx,
    run_i.cfg.chirps,
    run_i.cfg.win_en,
    run_i.cfg.skip,
    run_i.cfg.len,
    run_i.cfg.freq,
    run_i.cfg.win_step,
    run_i.cfg.clip,
    run_i.cfg.mag_min,
    run_i.cfg.resid_max,
    run_i.cfg.motion_max,
    result_i.tx_fault,
    result_i.rx_fault,
    result_i.chip_fault,
    result_i.max_resid,
    result_i.motion_has,
    result_i.motion,
    cmd_i.arm,
    cmd_i.cont,
    cmd_i.cont_off,
    cmd_i.cnt_clear,
    diff_shift[RoundW-1],
    corr_sum[CpcCodeLsb-1:0]
  };

  // Checks
`ifndef SYNTHESIS
  int unsigned since_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_result_q <= 0;
    end else if (result_i.valid && !busy) begin
      since_result_q <= 1;
    end else if (busy) begin
      since_result_q <= since_result_q + 1;
    end
  end
`endif

  // Outputs change only at a frame start edge
  `IMF_ASSERT(CodesAtFrame_A, $stable(tx_offset_o) || $past(frame_i))
  `IMF_ASSERT(PhasesAtFrame_A, $stable(rx_phase_o) || $past(frame_i))
  `IMF_ASSERT(UpdateAfterFrame_A, !corr_update_o || $past(frame_i))

  // Outputs cleared while the synchronized reset is seen
  `IMF_ASSERT(ClearedAfterReset_A, !$past(reset_seen)
              || ({tx_offset_o, rx_phase_o, corr_update_o} == '0))
  `IMF_ASSERT(NoApplyInClear_A, !reset_seen || !apply)

  // Pending bank stable from its write to its application
  `IMF_ASSERT(PendingBankStable_A, $stable({code_pend_q, phase_pend_q}) || $past(bank_write))
  `IMF_ASSERT(PendingSetByWrite_A, !pending_q || $past(pending_q) || $past(bank_write))

  // A clear acts now or waits, and a waiting clear acts at the next commit
  `IMF_ASSERT(ClearNotLost_A, !clear_now || clear_act || clear_wait_d)
  `IMF_ASSERT(ClearWaitsForRun_A, !clear_wait_q || busy || state_i == CpcSolve || result_i.valid)

  // One result at a time, done within the budget, inputs held meanwhile
  `IMF_ASSERT(ResultWhenIdle_A, !result_i.valid || !busy)
  `IMF_ASSERT(DoneInTime_A, !busy || since_result_q < DoneLimit)
  `IMF_ASSERT(ResultHeld_A, !busy || $stable(result_i[$bits(result_i)-2:0]))
  `IMF_ASSERT(RunHeld_A, !busy || $stable(run_i))
  `IMF_ASSERT(DoneIsPulse_A, !done_o || !$past(done_o))

  // Known outputs
  `IMF_ASSERT_KNOWN(CorrKnown_A, {tx_offset_o, rx_phase_o, corr_update_o})
  `IMF_ASSERT_KNOWN(DoneKnown_A, {done_o, evt_o})
  `IMF_ASSERT_KNOWN(StatusKnown_A, status_o)

endmodule
