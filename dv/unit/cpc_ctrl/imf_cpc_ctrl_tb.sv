// Cascade controller unit testbench

`timescale 1ns / 1ps

module imf_cpc_ctrl_tb;
  import imf_cpc_pkg::*;

  localparam int ReportLimit = 30;
  localparam int Never = -1000000;

  typedef enum int {
    WinNone,
    WinMeasured,
    WinClosing
  } role_t;

  logic clk;
  logic rst_n;
  logic rx_valid;
  logic rx_first;
  logic rx_last;
  logic [CpcSetW-1:0] rx_data;
  logic [CpcTx-1:0] rx_tx;
  logic rx_frame;
  logic frame_start;
  logic frame;
  imf_cpc_cfg_t cfg;
  imf_cpc_cmd_t cmd;
  logic [CpcCodesW-1:0] codes;
  imf_cpc_run_t run;
  imf_cpc_meas_t meas;
  logic solve_start;
  logic run_done;
  imf_cpc_status_t status;
  imf_cpc_stream_evt_t evt;

  // Reference state
  int edge_count;
  int last_take;
  bit open;
  role_t role;
  bit dropped;
  bit counted;
  int taken;
  int win_skip;
  int win_end;
  int win_tx;
  bit win_first_win;
  imf_cpc_state_e state;
  bit armed;
  bit frame_acts;
  logic [CpcCodesW-1:0] frame_codes;
  bit record_valid;
  logic [CpcCodesW-1:0] record_codes;
  imf_cpc_run_t snapshot;
  int counts[CpcTx];
  int solve_due;
  int done_due;
  imf_cpc_meas_t exp_meas;
  imf_cpc_stream_evt_t exp_evt;
  int model_drops;
  int dut_drops;

  string test_name;
  int seed;
  int errors;
  int count_meas;
  int count_runs;
  int count_solves;
  int count_incomplete;
  int count_counted;
  int count_ignored;
  int count_overrun;
  int count_framing;
  int count_late_codes;

  imf_cpc_ctrl dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rx_valid_i   (rx_valid),
      .rx_first_i   (rx_first),
      .rx_last_i    (rx_last),
      .rx_data_i    (rx_data),
      .rx_tx_i      (rx_tx),
      .rx_frame_i   (rx_frame),
      .frame_start_i(frame_start),
      .frame_o      (frame),
      .cfg_i        (cfg),
      .cmd_i        (cmd),
      .codes_i      (codes),
      .run_o        (run),
      .meas_o       (meas),
      .solve_start_o(solve_start),
      .run_done_i   (run_done),
      .status_o     (status),
      .evt_o        (evt)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic fail(string text);
    errors++;
    if (errors <= ReportLimit) $display("cpc_ctrl: ERROR at edge %0d: %s", edge_count, text);
  endtask

  function automatic bit window_live();
    return (role != WinNone) && !dropped && !counted;
  endfunction

  // Judge the tags of a set 0 in the run
  function automatic role_t judge(logic [CpcTx-1:0] tags, output int tx);
    tx = 0;
    if ($countones(tags) == 1) begin
      for (int t = 0; t < CpcTx; t++) if (tags[t]) tx = t;
      if (snapshot.cfg.tx_mask[tx] && (counts[tx] < int'(snapshot.cfg.chirps))) return WinMeasured;
      for (int t = 0; t < CpcTx; t++) begin
        if (snapshot.cfg.tx_mask[t] && (counts[t] < int'(snapshot.cfg.chirps))) return WinNone;
      end
      if (tx == int'(snapshot.cfg.ref_tx)) return WinClosing;
    end
    return WinNone;
  endfunction

  // Apply one set of a window to the reference
  task automatic place_set(int n);
    if (window_live() && (n >= win_skip) && (n <= win_end)) begin
      exp_meas.valid = 1'b1;
      exp_meas.first = (n == win_skip);
      exp_meas.last = (n == win_end);
      exp_meas.tx = CpcTxIdxW'(win_tx);
      exp_meas.first_win = win_first_win;
      exp_meas.closing = (role == WinClosing);
      exp_meas.data = rx_data;
      if (n == win_end) begin
        counted = 1'b1;
        exp_evt.win_counted = 1'b1;
        if (role == WinMeasured) counts[win_tx]++;
        if (role == WinClosing) begin
          state = CpcSolve;
          solve_due = edge_count + CpcFlushLat;
          done_due = solve_due + $urandom_range(1, 300);
        end
      end
    end
    if (rx_last) begin
      if (window_live()) model_drops++;
      open = 1'b0;
    end
  endtask

  // Reference of one edge, with the inputs sampled there
  task automatic model_edge();
    bit started;
    imf_cpc_state_e state_before;
    exp_meas = '0;
    exp_evt = '0;
    state_before = state;
    started = 1'b0;

    // End the run by cont first
    if (cmd.cont_off && (state == CpcCollect)) begin
      state = CpcIdle;
      exp_evt.incomplete = 1'b1;
      role = WinNone;
    end

    if (rx_valid) begin
      if (edge_count - last_take < CpcSetPeriod) begin
        exp_evt.overrun = 1'b1;
        if (open && (taken < win_end + 1)) begin
          if (window_live()) model_drops++;
          dropped = 1'b1;
        end
      end else if (rx_first) begin
        last_take = edge_count;
        if (open) begin
          exp_evt.framing = 1'b1;
          if (window_live()) model_drops++;
        end
        if (rx_frame && (state == CpcCollect)) begin
          state = CpcIdle;
          exp_evt.incomplete = 1'b1;
        end
        if (rx_frame && (state == CpcIdle) && (armed || cmd.arm || cmd.cont) && record_valid &&
            (state_before != CpcSolve)) begin
          snapshot = '{cfg: cfg, codes: record_codes};
          armed = 1'b0;
          state = CpcCollect;
          for (int t = 0; t < CpcTx; t++) counts[t] = 0;
          count_runs++;
          started = 1'b1;
        end
        open = 1'b1;
        dropped = 1'b0;
        counted = 1'b0;
        taken = 1;
        win_skip = int'(snapshot.cfg.skip);
        win_end = int'(snapshot.cfg.skip) + int'(snapshot.cfg.len) - 1;
        role = WinNone;
        if (state == CpcCollect) begin
          role = judge(rx_tx, win_tx);
          win_first_win = (counts[win_tx] == 0);
          if (role == WinNone) exp_evt.win_ignored = 1'b1;
        end
        place_set(0);
      end else if (open) begin
        last_take = edge_count;
        taken++;
        place_set(taken - 1);
      end else begin
        exp_evt.framing = 1'b1;
      end
    end

    // Act on the frame start of the edge before
    armed = (armed || cmd.arm) && !started;
    if (frame_acts) begin
      if (codes !== frame_codes) count_late_codes++;
      record_codes = codes;
      record_valid = 1'b1;
    end
    frame_acts  = frame_start;
    frame_codes = codes;
    if (run_done && (state_before == CpcSolve)) state = CpcIdle;
  endtask

  // Compare the outputs after each edge
  task automatic compare();
    if (meas.valid !== exp_meas.valid) begin
      fail($sformatf("meas valid %b, expected %b", meas.valid, exp_meas.valid));
    end else if (exp_meas.valid && (meas !== exp_meas)) begin
      fail($sformatf(
           "meas first %b last %b tx %0d first_win %b closing %b, expected %b %b %0d %b %b",
           meas.first,
           meas.last,
           meas.tx,
           meas.first_win,
           meas.closing,
           exp_meas.first,
           exp_meas.last,
           exp_meas.tx,
           exp_meas.first_win,
           exp_meas.closing
           ));
    end
    if (meas.valid) count_meas++;
    if ({evt.overrun, evt.framing, evt.incomplete, evt.win_counted, evt.win_ignored} !==
        {exp_evt.overrun, exp_evt.framing, exp_evt.incomplete, exp_evt.win_counted,
         exp_evt.win_ignored}) begin
      fail($sformatf(
           "events %b, expected %b",
           {
             evt.overrun, evt.framing, evt.incomplete, evt.win_counted, evt.win_ignored
           },
           {
             exp_evt.overrun,
             exp_evt.framing,
             exp_evt.incomplete,
             exp_evt.win_counted,
             exp_evt.win_ignored
           }
           ));
    end
    if (evt.win_dropped) dut_drops++;
    if ((dut_drops > model_drops) || (model_drops - dut_drops > 1)) begin
      fail($sformatf("%0d drop pulses, expected %0d", dut_drops, model_drops));
    end
    if (status.state !== state) fail($sformatf("state %0d, expected %0d", status.state, state));
    if (status.armed !== armed) fail($sformatf("armed %b, expected %b", status.armed, armed));
    if (status.record_valid !== record_valid) fail("record valid differs");
    if (status.open !== open) fail($sformatf("open %b, expected %b", status.open, open));
    if (status.record !== record_codes) fail("record differs");
    if (frame !== frame_acts) fail($sformatf("frame %b, expected %b", frame, frame_acts));
    if ((state != CpcIdle) && (run !== snapshot)) fail("run snapshot differs");
    if (solve_start !== (edge_count == solve_due)) begin
      fail($sformatf("solve start %b, due at edge %0d", solve_start, solve_due));
    end
    if (solve_start) count_solves++;
    if (exp_evt.incomplete) count_incomplete++;
    if (exp_evt.win_counted) count_counted++;
    if (exp_evt.win_ignored) count_ignored++;
    if (exp_evt.overrun) count_overrun++;
    if (exp_evt.framing) count_framing++;
  endtask

  // Stimulus of one window
  int next_set_edge;
  bit cont_level;

  function automatic logic [CpcTx-1:0] draw_tags();
    int kind;
    kind = $urandom_range(0, 9);
    if (kind < 6) return CpcTx'(1) << $urandom_range(0, 3);
    if (kind < 8) return CpcTx'(1) << cfg.ref_tx;
    if (kind < 9) return CpcTx'($urandom());
    return '0;
  endfunction

  task automatic drive_idle();
    rx_valid = 1'b0;
    rx_first = $urandom();
    rx_last = $urandom();
    rx_frame = $urandom();
    rx_tx = CpcTx'($urandom());
    // Change the codes between a frame start and the edge at which it acts
    if (frame_start && $urandom_range(0, 1)) codes = {4{$urandom()}};
    frame_start = ($urandom_range(0, 199) == 0);
    cmd.arm = ($urandom_range(0, 299) == 0);
    cmd.clear = 1'b0;
    cmd.cnt_clear = 1'b0;
    cmd.cont_off = 1'b0;
    if (test_name == "cpc_ctrl_cont" && ($urandom_range(0, 19999) == 0)) begin
      cmd.cont_off = cont_level;
      cont_level   = !cont_level;
    end
    cmd.cont = cont_level;
    run_done = (edge_count + 1 == done_due);
    if ($urandom_range(0, 499) == 0) codes = {4{$urandom()}};
    if ($urandom_range(0, 399) == 0) begin
      cfg.tx_mask = CpcTx'($urandom_range(1, 15));
      cfg.chirps = CpcChirpsW'($urandom_range(1, 2));
      cfg.ref_tx = CpcTxIdxW'($urandom_range(0, 3));
      cfg.skip = CpcSkipW'($urandom_range(0, 12));
      cfg.len = CpcLenW'($urandom_range(CpcLenMin, CpcLenMin + 8));
    end
  endtask

  // Edge loop: drive at the falling edge, model at the rising edge
  task automatic run_edges(int count);
    int sets_left;
    sets_left = 0;
    @(negedge clk);
    for (int k = 0; k < count; k++) begin
      drive_idle();
      if (sets_left == 0 && (k >= next_set_edge) && ($urandom_range(0, 20) == 0)) begin
        sets_left = int'(cfg.skip) + int'(cfg.len) + $urandom_range(0, 6) - 3;
        if ($urandom_range(0, 9) == 0) sets_left = $urandom_range(1, 30);
        rx_valid = 1'b1;
        rx_first = 1'b1;
        rx_last = (sets_left == 1);
        rx_frame = ($urandom_range(0, 39) == 0);
        rx_tx = draw_tags();
        next_set_edge = k + CpcSetPeriod + (($urandom_range(0, 99) == 0) ? -1 : 0);
        sets_left--;
      end else if (sets_left != 0 && k >= next_set_edge) begin
        rx_valid = 1'b1;
        rx_first = ($urandom_range(0, 3999) == 0);
        rx_last = (sets_left == 1) && ($urandom_range(0, 29) != 0);
        next_set_edge = k + CpcSetPeriod +
            (($urandom_range(0, 1999) == 0) ? -1 : $urandom_range(0, 1));
        sets_left--;
      end else if ($urandom_range(0, 2999) == 0) begin
        rx_valid = 1'b1;
        rx_first = 1'b0;
        rx_last  = $urandom();
      end
      rx_data = {8{$urandom()}};
      @(posedge clk);
      edge_count++;
      model_edge();
      @(negedge clk);
      compare();
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cpc_ctrl_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    edge_count = 0;
    last_take = Never;
    open = 1'b0;
    role = WinNone;
    dropped = 1'b0;
    counted = 1'b0;
    taken = 0;
    state = CpcIdle;
    armed = 1'b0;
    frame_acts = 1'b0;
    frame_codes = '0;
    count_late_codes = 0;
    record_valid = 1'b0;
    record_codes = '0;
    snapshot = '0;
    for (int t = 0; t < CpcTx; t++) counts[t] = 0;
    solve_due = Never;
    done_due = Never;
    model_drops = 0;
    dut_drops = 0;
    count_runs = 0;
    cont_level = (test_name == "cpc_ctrl_cont");
    next_set_edge = 0;
    rst_n = 1'b0;
    rx_valid = 1'b0;
    rx_first = 1'b0;
    rx_last = 1'b0;
    rx_data = '0;
    rx_tx = '0;
    rx_frame = 1'b0;
    frame_start = 1'b0;
    cmd = '0;
    codes = '0;
    run_done = 1'b0;
    cfg = '0;
    cfg.tx_mask = 16'h0003;
    cfg.chirps = 5'd1;
    cfg.ref_tx = '0;
    cfg.skip = 12'd3;
    cfg.len = 13'(CpcLenMin);
    $display("cpc_ctrl: test %s, seed %0d", test_name, seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_edges(400000);

    $display("cpc_ctrl: %0d runs, %0d solve starts, %0d incomplete, %0d measured sets", count_runs,
             count_solves, count_incomplete, count_meas);
    $display("cpc_ctrl: %0d counted, %0d ignored, %0d dropped windows, %0d overruns, %0d framings",
             count_counted, count_ignored, model_drops, count_overrun, count_framing);
    if (dut_drops != model_drops)
      fail($sformatf("%0d drop pulses at the end, expected %0d", dut_drops, model_drops));
    $display("cpc_ctrl: %0d frame starts recorded codes that changed after frame_start_i",
             count_late_codes);
    if (count_solves == 0 || count_meas == 0) fail("no solve or no measured set");
    if (count_late_codes == 0) fail("no frame start met a change of the codes");
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "controller bench failed");
    end
    $finish;
  end

endmodule
