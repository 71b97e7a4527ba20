// Cascade window count properties

module imf_cpc_count_props
  import imf_cpc_pkg::*;
(
    input logic                                                         clk_i,
    input logic                                                         rst_ni,
    input imf_cpc_cfg_t                                                 cfg_i,
    input logic                                                         run_done_i,
    input imf_cpc_run_t                                                 run_o,
    input imf_cpc_meas_t                                                meas_o,
    input logic                                                         solve_start_o,
    input logic                                                         start,
    input imf_cpc_state_e                                               state_q,
    input logic           [                CpcTx-1:0][CpcWinCountW-1:0] win_count_q,
    input logic           [                      1:0]                   role_q,
    input logic                                                         counted_q,
    input logic                                                         dropped_q,
    input logic           [            CpcTxIdxW-1:0]                   tx_q,
    input logic           [$clog2(CpcFlushLat+1)-1:0]                   solve_wait_q,
    input logic           [                CpcTx-1:0]                   count_step,
    input logic                                                         closing_count
);

  localparam logic [1:0] RoleNone = 2'd0;
  localparam logic [1:0] RoleMeasured = 2'd1;
  localparam logic [1:0] RoleClosing = 2'd2;
  localparam int unsigned ClosesW = 2;

  // Windows of the run seen on the measurement port
  logic                                      start_q;
  logic [       CpcTx-1:0][CpcWinCountW-1:0] seen_q;
  logic [     ClosesW-1:0]                   closes_q;
  logic                                      solved_q;
  logic [       CpcTx-1:0]                   step_q;
  logic                                      close_q;

  // The run's tallies as of this clock, before and after this clock's set
  logic [       CpcTx-1:0][CpcWinCountW-1:0] seen_now;
  logic [       CpcTx-1:0][CpcWinCountW-1:0] seen_next;
  logic [     ClosesW-1:0]                   closes_now;
  logic [     ClosesW-1:0]                   closes_next;
  logic                                      solved_now;
  logic                                      meas_counted;
  logic                                      meas_closing;

  // Per transmitter checks
  logic [       CpcTx-1:0]                   seen_over;
  logic [       CpcTx-1:0]                   seen_exact;
  logic [       CpcTx-1:0]                   count_exact;
  logic [       CpcTx-1:0]                   count_over;
  logic [CpcWinCountW-1:0]                   tx_owed;
  logic                                      live;

  assign meas_counted = meas_o.valid && meas_o.last && !meas_o.closing;
  assign meas_closing = meas_o.valid && meas_o.last && meas_o.closing;

  // Start the tallies again when a run starts
  // A set taken at a run start leaves on meas_o one edge later, in the new run.
  assign closes_now   = start_q ? '0 : closes_q;
  assign solved_now   = !start_q && solved_q;
  assign closes_next  = (closes_now == '1) ? closes_now : closes_now + ClosesW'(meas_closing);

  always_comb begin
    for (int t = 0; t < CpcTx; t++) begin
      seen_now[t]    = start_q ? '0 : seen_q[t];
      seen_next[t]   = seen_now[t] + CpcWinCountW'(meas_counted && meas_o.tx == CpcTxIdxW'(t));
      tx_owed        = run_o.cfg.tx_mask[t] ? CpcWinCountW'(run_o.cfg.chirps) : '0;
      seen_over[t]   = seen_next[t] > tx_owed;
      seen_exact[t]  = seen_now[t] == tx_owed;
      count_exact[t] = win_count_q[t] == tx_owed;
      count_over[t]  = win_count_q[t] > tx_owed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q  <= 1'b0;
      seen_q   <= '0;
      closes_q <= '0;
      solved_q <= 1'b0;
      step_q   <= '0;
      close_q  <= 1'b0;
    end else begin
      step_q   <= count_step;
      close_q  <= closing_count;
      start_q  <= start;
      seen_q   <= seen_next;
      closes_q <= closes_next;
      solved_q <= solved_now || solve_start_o;
    end
  end

  // Take the settings in their ranges, which the register file keeps
  CountChirpsRange_M :
  assume property (@(posedge clk_i)
      !rst_ni || (cfg_i.chirps != '0 && cfg_i.chirps <= CpcChirpsW'(CpcChirpsMax)));
  CountLenRange_M :
  assume property (@(posedge clk_i)
      !rst_ni || (cfg_i.len >= CpcLenW'(CpcLenMin) && cfg_i.len <= CpcLenW'(CpcLenMax)));

  // End a run only after its solve has started
  CountDoneAfterSolve_M :
  assume property (@(posedge clk_i) !rst_ni || !run_done_i || (state_q == CpcSolve && solved_now));

  // Count no transmitter past its chirps, and a masked one never
  CountBound_A :
  assert property (@(posedge clk_i) !rst_ni || seen_over == '0);

  // Close a run only with every enabled transmitter counted chirps times
  CountExactAtClose_A :
  assert property (@(posedge clk_i) !rst_ni || !meas_closing || seen_exact == '1);
  CountExactAtSolve_A :
  assert property (@(posedge clk_i) !rst_ni || !solve_start_o || seen_exact == '1);

  // Send one closing window and one solve start per run that reaches the solve
  CountOneClosing_A :
  assert property (@(posedge clk_i) !rst_ni || closes_next <= ClosesW'(1));
  CountClosingAtSolve_A :
  assert property (@(posedge clk_i) !rst_ni || !solve_start_o || closes_now == ClosesW'(1));
  CountOneSolve_A :
  assert property (@(posedge clk_i) !rst_ni || !solve_start_o || !solved_now);

  // Restate the solve start as sequences for simulation
`ifndef FORMAL
  CountSolveAfterClosing_S :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      meas_closing && state_q == CpcSolve |-> ##(CpcFlushLat) solve_start_o);
  CountNoMeasInSolve_S :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      meas_closing && state_q == CpcSolve |=> !meas_o.valid [* CpcFlushLat]);
`endif

  // Tie the controller to the tallies, so that the induction closes
  assign live = (role_q != RoleNone) && !counted_q && !dropped_q;

  CountTallyLemma_A :
  assert property (@(posedge clk_i) !rst_ni || seen_next == win_count_q);
  CountEncodingLemma_A :
  assert property (@(posedge clk_i) !rst_ni || (role_q != 2'd3 && state_q != imf_cpc_state_e'(2'd3)));
  CountStepLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || step_q == (meas_counted ? (CpcTx'(1) << meas_o.tx) : '0));
  CountCloseLemma_A :
  assert property (@(posedge clk_i) !rst_ni || close_q == meas_closing);
  CountRangeLemma_A :
  assert property (@(posedge clk_i) !rst_ni || count_over == '0);
  CountSettingsLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || state_q == CpcIdle || (run_o.cfg.chirps != '0 &&
                                        run_o.cfg.chirps <= CpcChirpsW'(CpcChirpsMax) &&
                                        run_o.cfg.len >= CpcLenW'(CpcLenMin)));
  CountLiveLemma_A :
  assert property (@(posedge clk_i) !rst_ni || !live || state_q == CpcCollect);
  CountMeasuredLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || !live || role_q != RoleMeasured ||
      (run_o.cfg.tx_mask[tx_q] && win_count_q[tx_q] < CpcWinCountW'(run_o.cfg.chirps)));
  CountClosingLemma_A :
  assert property (@(posedge clk_i) !rst_ni || !live || role_q != RoleClosing || count_exact == '1);
  CountCollectLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || state_q != CpcCollect || (closes_next == '0 && solve_wait_q == '0 && !solved_now &&
                                           !solve_start_o));
  CountSolveLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || state_q != CpcSolve || (closes_next == ClosesW'(1) && count_exact == '1 &&
                                         ((solve_wait_q != '0) != (solve_start_o || solved_now))));
  CountWaitLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || solve_wait_q == '0 || (state_q == CpcSolve && solve_wait_q <= CpcFlushLat));

endmodule
