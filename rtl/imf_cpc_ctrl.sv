// Cascade stream and run controller

module imf_cpc_ctrl
  import imf_cpc_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                rx_valid_i,
    input  logic                                rx_first_i,
    input  logic                                rx_last_i,
    input  logic                [  CpcSetW-1:0] rx_data_i,
    input  logic                [    CpcTx-1:0] rx_tx_i,
    input  logic                                rx_frame_i,
    input  logic                                frame_start_i,
    output logic                                frame_o,
    input  imf_cpc_cfg_t                        cfg_i,
    input  imf_cpc_cmd_t                        cmd_i,
    input  logic                [CpcCodesW-1:0] codes_i,
    output imf_cpc_run_t                        run_o,
    output imf_cpc_meas_t                       meas_o,
    output logic                                solve_start_o,
    input  logic                                run_done_i,
    output imf_cpc_status_t                     status_o,
    output imf_cpc_stream_evt_t                 evt_o
);

  `include "imf_assert.svh"

  localparam int unsigned GapW = $clog2(CpcSetPeriod);
  localparam int unsigned WaitW = $clog2(CpcFlushLat + 1);
  localparam logic [GapW-1:0] GapLoad = GapW'(CpcSetPeriod - 1);
  localparam logic [WaitW-1:0] WaitLast = WaitW'(CpcFlushLat);
  localparam logic [CpcSetIdxW-1:0] TakenMax = '1;

  typedef enum logic [1:0] {
    RoleNone     = 2'd0,
    RoleMeasured = 2'd1,
    RoleClosing  = 2'd2
  } role_e;

  // Run state
  imf_cpc_state_e state_q;
  imf_cpc_state_e state_d;
  imf_cpc_run_t run_q;
  logic armed_q;
  logic record_valid_q;
  logic [CpcCodesW-1:0] record_q;
  logic [CpcTx-1:0][CpcWinCountW-1:0] win_count_q;
  logic [WaitW-1:0] solve_wait_q;
  logic solve_start_q;

  // Window state
  logic [GapW-1:0] gap_q;
  logic open_q;
  role_e role_q;
  logic dropped_q;
  logic counted_q;
  logic [CpcSetIdxW-1:0] taken_q;
  logic [CpcSetIdxW-1:0] skip_q;
  logic [CpcSetIdxW-1:0] end_q;
  logic [CpcTxIdxW-1:0] tx_q;
  logic first_win_q;

  // Take judgement
  logic arrive;
  logic early;
  logic take_first;
  logic take_next;
  logic take;
  logic stray;
  logic cont_end;
  logic frame_end;
  logic run_end;
  logic due;
  logic start;
  logic judge;
  logic old_live;

  // Set 0 judgement, for a starting run and for the running one
  logic [CpcTx-1:0] start_open;
  logic [CpcTx-1:0] run_open;
  logic [CpcTx-1:0] start_ref_hot;
  logic [CpcTx-1:0] run_ref_hot;
  logic [CpcTx-1:0] run_fresh;
  logic [CpcSetIdxW-1:0] start_end;
  logic [CpcSetIdxW-1:0] run_end_index;
  logic start_measured;
  logic run_measured;
  logic start_closing;
  logic run_closing;
  logic [CpcTxIdxW-1:0] tag_tx;
  logic tag_one;
  logic is_measured;
  logic is_closing;
  role_e new_role;
  logic new_skip_zero;
  logic new_len_one;
  logic [CpcSetIdxW-1:0] new_skip;
  logic [CpcSetIdxW-1:0] new_end;

  // Set in its window
  role_e set_role;
  logic [CpcTxIdxW-1:0] set_tx;
  logic set_first_win;
  logic first_meas;
  logic first_count;
  logic next_in_range;
  logic next_meas;
  logic next_count;
  logic set_meas;
  logic set_first;
  logic set_count;
  logic measured_count;
  logic closing_count;
  logic [CpcTx-1:0] tx_hot;
  logic [CpcTx-1:0] count_step;
  logic short_drop;
  logic framed_drop;
  logic overrun_drop;
  logic [1:0] drops;
  logic drop_carry_q;

  imf_cpc_meas_t meas_q;
  logic [CpcSetW-1:0] meas_data_q;
  imf_cpc_stream_evt_t evt_q;

  // Judge the input set
  assign arrive = rx_valid_i && (gap_q == '0);
  assign early = rx_valid_i && (gap_q != '0);
  assign take_first = arrive && rx_first_i;
  assign take_next = arrive && !rx_first_i && open_q;
  assign stray = arrive && !rx_first_i && !open_q;
  assign take = take_first || take_next;

  // End and start runs
  // A run ended by cont or by a frame's set 0 ends before the set is judged,
  // so the same set may start the next run.
  assign cont_end = cmd_i.cont_off && (state_q == CpcCollect);
  assign frame_end = take_first && rx_frame_i && (state_q == CpcCollect);
  assign run_end = cont_end || frame_end;
  assign due = armed_q || cmd_i.arm || cmd_i.cont;
  assign start      = take_first && rx_frame_i && due && record_valid_q &&
      ((state_q == CpcIdle) || run_end);
  assign judge = take_first && (start || ((state_q == CpcCollect) && !run_end));

  // Judge a window by its tags
  // Both judgements come from registers and settings alone, and the take
  // only picks one, so that the late valid does not run through the compares.
  always_comb begin
    tag_tx = '0;
    for (int t = 0; t < CpcTx; t++) begin
      if (rx_tx_i[t]) begin
        tag_tx = CpcTxIdxW'(t);
      end
      start_open[t] = cfg_i.tx_mask[t] && (cfg_i.chirps != '0);
      run_open[t]   = run_q.cfg.tx_mask[t] && (win_count_q[t] < run_q.cfg.chirps);
      run_fresh[t]  = (win_count_q[t] == '0);
    end
  end

  assign start_ref_hot = CpcTx'(1) << cfg_i.ref_tx;
  assign run_ref_hot = CpcTx'(1) << run_q.cfg.ref_tx;
  // Test for a single tag bit without $onehot, which the proof front end lacks
  assign tag_one = (rx_tx_i != '0) && ((rx_tx_i & (rx_tx_i - 1'b1)) == '0);
  assign start_measured = tag_one && |(rx_tx_i & start_open);
  assign run_measured = tag_one && |(rx_tx_i & run_open);
  assign start_closing = !start_measured && (start_open == '0) && (rx_tx_i == start_ref_hot);
  assign run_closing = !run_measured && (run_open == '0) && (rx_tx_i == run_ref_hot);
  assign is_measured = start ? start_measured : run_measured;
  assign is_closing = start ? start_closing : run_closing;
  assign new_role = !judge ? RoleNone : is_measured ? RoleMeasured :
      is_closing ? RoleClosing : RoleNone;

  // Find the measured sets of a new window
  // Set 0 is the last measured set only for a skip of 0 and a len of 1.
  assign start_end = CpcSetIdxW'(cfg_i.skip) + CpcSetIdxW'(cfg_i.len) - 1'b1;
  assign run_end_index = CpcSetIdxW'(run_q.cfg.skip) + CpcSetIdxW'(run_q.cfg.len) - 1'b1;
  assign new_skip = start ? CpcSetIdxW'(cfg_i.skip) : CpcSetIdxW'(run_q.cfg.skip);
  assign new_end = start ? start_end : run_end_index;
  assign new_skip_zero = start ? (cfg_i.skip == '0) : (run_q.cfg.skip == '0);
  assign new_len_one = start ? (cfg_i.len == CpcLenW'(1)) : (run_q.cfg.len == CpcLenW'(1));

  // Place the set in its window
  // The window of an earlier set stops counting when cont ends its run.
  assign old_live = (role_q != RoleNone) && !dropped_q && !counted_q && !cont_end;
  assign set_role = take_first ? new_role : role_q;
  assign set_tx = take_first ? tag_tx : tx_q;
  assign set_first_win = take_first ? (start || run_fresh[tag_tx]) : first_win_q;

  assign first_meas = take_first && (new_role != RoleNone) && new_skip_zero;
  assign first_count = first_meas && new_len_one;
  assign next_in_range = (taken_q >= skip_q) && (taken_q <= end_q);
  assign next_meas = take_next && old_live && next_in_range;
  assign next_count = next_meas && (taken_q == end_q);
  assign set_meas = first_meas || next_meas;
  assign set_first = first_meas || (next_meas && (taken_q == skip_q));
  assign set_count = first_count || next_count;

  // Count by the role of the window
  // A measured set 0 has a single tag bit, which names its transmitter.
  assign tx_hot = CpcTx'(1) << tx_q;
  assign measured_count = (first_count && (new_role == RoleMeasured)) ||
      (next_count && (role_q == RoleMeasured));
  assign closing_count = (first_count && (new_role == RoleClosing)) ||
      (next_count && (role_q == RoleClosing));
  assign count_step = ({CpcTx{first_count && (new_role == RoleMeasured)}} & rx_tx_i) |
      ({CpcTx{next_count && (role_q == RoleMeasured)}} & tx_hot);

  // Drop windows that cannot count
  assign short_drop = rx_last_i &&
      ((take_first && (new_role != RoleNone) && (new_end != '0)) ||
       (take_next && old_live && (taken_q < end_q)));
  assign framed_drop = take_first && open_q && (role_q != RoleNone) && !dropped_q &&
      !counted_q && !cont_end;
  assign overrun_drop = early && open_q && old_live && (taken_q <= end_q);
  assign drops = 2'(short_drop) + 2'(framed_drop) + 2'(overrun_drop) + 2'(drop_carry_q);

  // Next run state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CpcIdle: begin
        if (start) state_d = CpcCollect;
      end
      CpcCollect: begin
        if (start) begin
          state_d = CpcCollect;
        end else if (run_end) begin
          state_d = CpcIdle;
        end else if (closing_count) begin
          state_d = CpcSolve;
        end
      end
      CpcSolve: begin
        if (run_done_i) state_d = CpcIdle;
      end
      default: state_d = CpcIdle;
    endcase
  end

  // Register the frame start once
  // The record here and the apply in the tracking unit both follow this flop,
  // so a frame_start_i cut short by the chirp controller's reset acts on both
  // or on neither.
  logic frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= 1'b0;
    end else begin
      frame_q <= frame_start_i;
    end
  end

  // Hold the run, the record and the window counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= CpcIdle;
      run_q          <= '0;
      armed_q        <= 1'b0;
      record_valid_q <= 1'b0;
      record_q       <= '0;
      win_count_q    <= '0;
      solve_wait_q   <= '0;
      solve_start_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      armed_q <= (armed_q || cmd_i.arm) && !start;
      if (start) begin
        run_q <= '{cfg: cfg_i, codes: record_q};
      end
      if (frame_q) begin
        record_q       <= codes_i;
        record_valid_q <= 1'b1;
      end
      for (int t = 0; t < CpcTx; t++) begin
        if (start) begin
          win_count_q[t] <= '0;
        end else if (count_step[t]) begin
          win_count_q[t] <= win_count_q[t] + 1'b1;
        end
      end

      // Start the solve when the closing sums are in the flush bank
      solve_start_q <= 1'b0;
      if (closing_count && !start) begin
        solve_wait_q <= WaitW'(1);
      end else if (solve_wait_q == WaitLast) begin
        solve_wait_q  <= '0;
        solve_start_q <= 1'b1;
      end else if (solve_wait_q != '0) begin
        solve_wait_q <= solve_wait_q + 1'b1;
      end
    end
  end

  // Track the open window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q       <= '0;
      open_q      <= 1'b0;
      role_q      <= RoleNone;
      dropped_q   <= 1'b0;
      counted_q   <= 1'b0;
      taken_q     <= '0;
      skip_q      <= '0;
      end_q       <= '0;
      tx_q        <= '0;
      first_win_q <= 1'b0;
    end else begin
      if (take) begin
        gap_q <= GapLoad;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end

      if (take_first) begin
        open_q      <= !rx_last_i;
        role_q      <= new_role;
        dropped_q   <= 1'b0;
        counted_q   <= set_count;
        taken_q     <= CpcSetIdxW'(1);
        skip_q      <= new_skip;
        end_q       <= new_end;
        tx_q        <= tag_tx;
        first_win_q <= set_first_win;
      end else begin
        if (take_next) begin
          open_q  <= !rx_last_i;
          taken_q <= (taken_q == TakenMax) ? taken_q : taken_q + 1'b1;
          if (set_count) counted_q <= 1'b1;
        end
        if (overrun_drop) dropped_q <= 1'b1;
        if (cont_end) role_q <= RoleNone;
      end
    end
  end

  // Send measured sets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_q <= '0;
    end else begin
      meas_q.valid     <= set_meas;
      meas_q.first     <= set_first;
      meas_q.last      <= set_count;
      meas_q.tx        <= set_tx;
      meas_q.first_win <= set_first_win;
      meas_q.closing   <= (set_role == RoleClosing);
      meas_q.data      <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_meas) begin
      meas_data_q <= rx_data_i;
    end
  end

  // Report stream events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q        <= '0;
      drop_carry_q <= 1'b0;
    end else begin
      evt_q.overrun     <= early;
      evt_q.framing     <= (take_first && open_q) || stray;
      evt_q.incomplete  <= run_end;
      evt_q.win_counted <= set_count;
      evt_q.win_ignored <= judge && (new_role == RoleNone);
      evt_q.win_dropped <= (drops != '0);
      drop_carry_q      <= (drops > 2'd1);
    end
  end

  assign frame_o = frame_q;
  assign run_o   = run_q;
  always_comb begin
    meas_o      = meas_q;
    meas_o.data = meas_data_q;
  end
  assign solve_start_o         = solve_start_q;
  assign evt_o                 = evt_q;

  assign status_o.state        = state_q;
  assign status_o.armed        = armed_q;
  assign status_o.record_valid = record_valid_q;
  assign status_o.open         = open_q;
  assign status_o.record       = record_q;

  // Leave the commands of the register and tracking units
  // verilator lint_off UNUSEDSIGNAL
  logic unused_cmd;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_cmd = cmd_i.clear ^ cmd_i.cnt_clear;

  // Check the stream, the runs and the solve start
`ifndef SYNTHESIS
  logic [GapW:0] meas_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_gap_q <= (GapW + 1)'(CpcSetPeriod);
    end else if (meas_q.valid) begin
      meas_gap_q <= (GapW + 1)'(1);
    end else if (meas_gap_q < (GapW + 1)'(CpcSetPeriod)) begin
      meas_gap_q <= meas_gap_q + 1'b1;
    end
  end
`endif

  `IMF_ASSERT(MeasSpacing_A, meas_q.valid |-> meas_gap_q >= (GapW + 1)'(CpcSetPeriod))
  `IMF_ASSERT(TakeSpacing_A, take |-> gap_q == '0)
  `IMF_ASSERT(StartRecord_A, start |-> record_valid_q)
  `IMF_ASSERT(RecordAtFrame_A, $stable(record_q) || $past(frame_q))
  `IMF_ASSERT(StartTake_A, start |-> take_first && rx_frame_i)
  `IMF_ASSERT(RunStable_A, (state_q != CpcIdle) && !start |=> $stable(run_q))
  `IMF_ASSERT(MeasInRun_A, set_meas |-> (state_q == CpcCollect) || start)
  `IMF_ASSERT(MeasTagsKnown_A, meas_q.valid |-> !$isunknown({meas_q.first, meas_q.last, meas_q.tx}))
  `IMF_ASSERT(SolveAfterFlush_A, closing_count |-> ##(CpcFlushLat+1) solve_start_q)
  `IMF_ASSERT(SolveStartState_A, solve_start_q |-> state_q == CpcSolve)
  `IMF_ASSERT(DoneInSolve_A, run_done_i |-> state_q == CpcSolve)
  `IMF_ASSERT(CountRange_A, measured_count |-> win_count_q[set_tx] < run_q.cfg.chirps)
  `IMF_ASSERT(CountOneTx_A, $onehot0(count_step))
  `IMF_ASSERT(CountTx_A, measured_count |-> count_step == (CpcTx'(1) << set_tx))
  `IMF_ASSERT(OneDropCarry_A, drops <= 2'd2)

endmodule
