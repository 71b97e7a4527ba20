// Calibration engine

module imf_cal
  import imf_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              mon_valid_i,
    input  imf_mon_out_t                      mon_i,
    input  imf_rec_t                          rec_i,
    input  imf_cal_cfg_t                      cal_cfg_i,
    input  imf_mon_cfg_t                      mon_cfg_i,
    input  logic            [   AdvanceW-1:0] advance_i,
    input  imf_profile_t    [NumProfiles-1:0] prof_i,
    input  logic                              commit_apply_i,
    input  imf_pd2cal_t                       pd_i,
    output imf_cal2pd_t                       pd_o,
    output imf_cal_status_t                   status_o,
    output logic                              flag_div_o,
    output logic                              flag_conv_o,
    output logic                              flag_pass_o
);

  `include "imf_assert.svh"

  localparam int unsigned SqSumW = 48;
  localparam int unsigned CntW = 24;
  localparam int unsigned SlopeSumW = 48;
  localparam int unsigned RootW = SqSumW / 2;
  localparam int unsigned PassW = 16;
  localparam int unsigned HalfW = 16;
  localparam int unsigned ByteW = 8;
  localparam int unsigned BeatBytes = BeatNomW / ByteW;
  localparam int unsigned CorrPpW = ByteW + MonLatFracW + 1;
  localparam int unsigned CorrHalfW = HalfW + MonLatFracW + 1;
  localparam int unsigned CorrProdW = BeatNomW + MonLatFracW + 1;
  // The monitor hands each sample over exactly MonPipeLat clocks after it
  // arrives, so chirp events delayed by the same amount meet the samples of
  // their own clock.
  localparam int unsigned EventDelay = MonPipeLat;
  localparam logic [CalRmsW-1:0] RmsMax = '1;
  // Clocks after the K-th ramp end at which a discarded, frozen or diverged pass is reported, so
  // that a CAL_CTRL write or a commit ends it or not at a fixed clock. A report shows in the
  // clock after its decision.
  localparam int unsigned ReportTimerW = 8;
  localparam logic [ReportTimerW-1:0] DiscardReport = ReportTimerW'(CalDiscardReport - 1);
  localparam logic [ReportTimerW-1:0] DecideReport = ReportTimerW'(CalDecideReport - 1);

  typedef enum logic [3:0] {
    StOff,
    StCollect,
    StWaitEnd,
    StDrain,
    StDivide,
    StRoot,
    StDecide,
    StUpdate,
    StWaitSwap,
    StStopped
  } state_e;

  typedef struct packed {
    logic start;
    logic counted;
    logic last_end;
  } event_t;

  state_e state_q;
  state_e state_d;

  // Configuration seen by the engine
  logic [ProfileW-1:0] profile;
  logic [CalChirpW-1:0] chirps;
  logic en_q;
  logic [ProfileW-1:0] profile_q;
  logic [PdStepW-1:0] step_q;
  logic signed [CalScaleW-1:0] scale_q;
  logic [MonLatFracW-1:0] frac_q;
  logic signed [BeatNomW-1:0] beat_nom_q;
  logic signed [ByteW:0] beat_byte[BeatBytes];
  logic signed [CorrPpW-1:0] corr_pp_q[BeatBytes];
  logic signed [CorrHalfW-1:0] corr_lo_q;
  logic signed [CorrHalfW-1:0] corr_hi_q;
  logic signed [CorrProdW-1:0] corr_prod;
  logic signed [MonCorrW-1:0] corr_q;
  logic [CalMuW-1:0] mu_q;
  logic restart;

  // Chirp events in the output timeline
  logic start_seen_q;
  logic ramp_seen_q;
  logic chirp_start;
  logic ramp_end;
  logic armed_q;
  logic last_q;
  logic [CalChirpW-1:0] count_q;
  logic freeze_q;
  logic [ReportTimerW-1:0] report_timer_q;
  logic discard_due;
  logic decide_due;
  logic hold_report;
  logic [1:0] hold_result;
  logic report_q;
  logic [1:0] report_result_q;
  logic report_pending;
  logic [1:0] report_result;
  logic report_due;
  event_t [EventDelay-1:0] events_q;
  event_t event_in;
  event_t event_out;
  logic counted_q;

  // Binning datapath
  logic acc_clear;
  logic count_restart;
  logic count_stop;
  logic collecting;
  logic acc_busy;
  logic [SqSumW-1:0] sq_sum;
  logic [CntW-1:0] count;
  logic signed [SlopeSumW-1:0] slope_sum;
  logic [CntW-1:0] slope_count;
  logic node_req;
  logic [PdIdxW-1:0] node_index;
  logic signed [CalAccW-1:0] node_data;

  // End of pass arithmetic
  logic div_start;
  logic square_start;
  logic square_busy;
  logic square_done;
  logic [SqSumW-1:0] square_quot;
  logic square_rem_nonzero;
  logic mean_start;
  logic mean_busy;
  logic mean_done;
  logic [SlopeSumW-1:0] mean_quot;
  logic mean_rem_nonzero;
  logic mean_zero_q;
  logic too_few_q;
  logic signed [CalMeanW-1:0] mean_round_q;
  logic root_start;
  logic root_busy;
  logic root_done;
  logic [RootW-1:0] root;
  logic mean_negative_q;
  logic [SlopeSumW-1:0] slope_mag;
  logic [CalMeanW-1:0] mean_round;

  // Update
  logic upd_start;
  logic upd_abort;
  logic upd_busy;
  logic upd_done;
  logic upd_rd_req;
  logic [PdIdxW-1:0] upd_rd_index;
  logic upd_wr_req;
  logic [PdIdxW-1:0] upd_wr_index;
  logic signed [PdW-1:0] upd_wr_data;
  logic pend;
  logic pend_q;
  logic swap_req_d;

  // Results of the pass, reported together when it ends
  logic [CalRmsW-1:0] pass_rms_q;
  logic [CalRmsW-1:0] pass_rms_d;
  logic signed [CalMeanW-1:0] pass_mean_q;
  logic signed [CalMeanW-1:0] pass_mean_d;
  logic pass_conv_q;
  logic pass_conv_d;
  logic publish;
  logic [1:0] publish_result;

  // Reported results
  logic [CalRmsW-1:0] rms_q;
  logic [CalRmsW-1:0] rms_d;
  logic [CalRmsW-1:0] prev_rms_q;
  logic prev_valid_q;
  logic prev_valid_d;
  logic signed [CalMeanW-1:0] mean_q;
  logic signed [CalMeanW-1:0] mean_d;
  logic [1:0] result_q;
  logic [1:0] result_d;
  logic [PassW-1:0] passes_q;
  logic [PassW-1:0] passes_d;
  logic div_flag_d;
  logic conv_flag_d;
  logic pass_flag_d;
  logic div_flag_q;
  logic conv_flag_q;
  logic pass_flag_q;

  assign profile = cal_cfg_i.profile;
  assign chirps = (cal_cfg_i.chirps == '0) ? CalChirpW'(1) : cal_cfg_i.chirps;
  assign pend = pd_i.pend[profile];

  // Restart on a new target or a commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q      <= 1'b0;
      profile_q <= '0;
      pend_q    <= 1'b0;
    end else begin
      en_q      <= cal_cfg_i.en;
      profile_q <= profile;
      pend_q    <= pend;
    end
  end

  // Register the datapath settings, which change only between passes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q     <= '0;
      scale_q    <= '0;
      frac_q     <= '0;
      beat_nom_q <= '0;
      mu_q       <= '0;
    end else begin
      step_q     <= prof_i[profile].pd_step;
      scale_q    <= cal_cfg_i.scale;
      frac_q     <= mon_cfg_i.latency_frac;
      beat_nom_q <= cal_cfg_i.beat_nom;
      mu_q       <= cal_cfg_i.mu_shift;
    end
  end

  // Latency correction, c = floor(fraction x beat_nom / 2^12)
  // The fraction multiplies each byte of beat_nom, the top one signed, and the products are
  // summed per half and then whole in the next two clocks, so c follows a write in four.
  assign corr_prod = CorrProdW'(corr_lo_q) + (CorrProdW'(corr_hi_q) <<< HalfW);

  always_comb begin
    for (int b = 0; b < BeatBytes; b++) begin
      beat_byte[b] = {
        b == BeatBytes - 1 && beat_nom_q[b*ByteW+ByteW-1], beat_nom_q[b*ByteW+:ByteW]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_pp_q <= '{default: '0};
      corr_lo_q <= '0;
      corr_hi_q <= '0;
      corr_q    <= '0;
    end else begin
      for (int b = 0; b < BeatBytes; b++) begin
        corr_pp_q[b] <= beat_byte[b] * $signed({1'b0, frac_q});
      end
      corr_lo_q <= CorrHalfW'(corr_pp_q[0]) + (CorrHalfW'(corr_pp_q[1]) <<< ByteW);
      corr_hi_q <= CorrHalfW'(corr_pp_q[2]) + (CorrHalfW'(corr_pp_q[3]) <<< ByteW);
      corr_q    <= corr_prod[CorrProdW-1:MonCorrShift];
    end
  end

  assign restart = cal_cfg_i.en && (!en_q || (profile != profile_q) || commit_apply_i);

  // Find chirp starts and ramp ends of the calibrated profile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_seen_q <= 1'b0;
      ramp_seen_q  <= 1'b0;
    end else begin
      start_seen_q <= rec_i.chirp_start;
      ramp_seen_q  <= rec_i.in_frame && (rec_i.phase == PhaseRamp);
    end
  end

  assign chirp_start = rec_i.in_frame && rec_i.chirp_start && !start_seen_q
      && (rec_i.profile == profile);
  assign ramp_end = ramp_seen_q && !(rec_i.in_frame && (rec_i.phase == PhaseRamp))
      && (rec_i.profile == profile);

  // Count the pass's chirps and mark the end of the last ramp
  // Chirps that start after the last ramp end count for the next pass while this one finishes.
  // Their samples reach the sums and nodes only from their ramp, after an idle of at least 64
  // cycles, which is later than a discarded, frozen or diverged pass reports. An update drops
  // them again, since its next pass counts from the swap.
  always_comb begin
    event_in = '0;
    event_in.start = chirp_start;
    event_in.counted = chirp_start && armed_q;
    event_in.last_end = ramp_end && last_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      last_q    <= 1'b0;
      count_q   <= '0;
      events_q  <= '0;
      counted_q <= 1'b0;
    end else if (!cal_cfg_i.en || restart || count_restart || count_stop) begin
      armed_q   <= cal_cfg_i.en && !count_stop && (state_d != StStopped);
      last_q    <= 1'b0;
      count_q   <= '0;
      events_q  <= '0;
      counted_q <= 1'b0;
    end else begin
      events_q <= {events_q[EventDelay-2:0], event_in};
      if (event_in.counted) begin
        count_q <= count_q + CalChirpW'(1);
        // Compare with the K in effect, which a CAL_CTRL write can lower below the count
        if (count_q >= chirps - CalChirpW'(1)) begin
          armed_q <= 1'b0;
          last_q  <= 1'b1;
        end
      end
      if (event_in.last_end) begin
        armed_q <= 1'b1;
        last_q  <= 1'b0;
        count_q <= '0;
      end
      if (event_out.start) begin
        counted_q <= event_out.counted;
      end
    end
  end

  assign event_out = events_q[EventDelay-1];

  // Take freeze at the K-th ramp end and time the report from there
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freeze_q       <= 1'b0;
      report_timer_q <= '0;
    end else if (event_in.last_end) begin
      freeze_q       <= cal_cfg_i.freeze;
      report_timer_q <= ReportTimerW'(1);
    end else if (report_timer_q != '1) begin
      report_timer_q <= report_timer_q + ReportTimerW'(1);
    end
  end

  assign discard_due = report_timer_q >= DiscardReport;
  assign decide_due  = report_timer_q >= DecideReport;

  // Count samples only while the pass collects, so the next pass's idle samples hold no drain
  assign collecting  = (state_q == StCollect) || (state_q == StWaitEnd);

  imf_cal_acc #(
      .SqSumW   (SqSumW),
      .CntW     (CntW),
      .SlopeSumW(SlopeSumW)
  ) u_acc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sample_i     (mon_valid_i),
      .mon_i        (mon_i),
      .counted_i    (counted_q && !event_out.start && collecting),
      .advance_i    (advance_i),
      .latency_i    (mon_cfg_i.latency),
      .corr_i       (corr_q),
      .scale_i      (scale_q),
      .step_i       (step_q),
      .clear_i      (acc_clear),
      .busy_o       (acc_busy),
      .sq_sum_o     (sq_sum),
      .count_o      (count),
      .slope_sum_o  (slope_sum),
      .slope_count_o(slope_count),
      .node_req_i   (node_req),
      .node_index_i (node_index),
      .node_data_o  (node_data)
  );

  // Divide both sums at once, then take the root of the mean square
  assign slope_mag = slope_sum[SlopeSumW-1] ? -slope_sum : slope_sum;
  assign square_start = div_start;
  assign mean_start = div_start && (slope_count != '0);

  imf_cal_div #(
      .NumW(SqSumW),
      .DenW(CntW)
  ) u_square_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (square_start),
      .num_i        (sq_sum),
      .den_i        (count),
      .busy_o       (square_busy),
      .done_o       (square_done),
      .quot_o       (square_quot),
      .rem_nonzero_o(square_rem_nonzero)
  );

  imf_cal_div #(
      .NumW(SlopeSumW),
      .DenW(CntW)
  ) u_mean_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (mean_start),
      .num_i        (slope_mag),
      .den_i        (slope_count),
      .busy_o       (mean_busy),
      .done_o       (mean_done),
      .quot_o       (mean_quot),
      .rem_nonzero_o(mean_rem_nonzero)
  );

  imf_cal_sqrt #(
      .RadW(SqSumW)
  ) u_sqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(root_start),
      .rad_i  (square_quot),
      .busy_o (root_busy),
      .done_o (root_done),
      .root_o (root)
  );

  // Round the mean toward minus infinity, -q - r as ~q + 1 - r
  // A slope error stays within 2^25 and a pass holds fewer than 2^22 samples, so neither
  // the slope sum nor the mean leaves its width, and the mean's lower 32 bits are its value.
  assign mean_round = mean_negative_q ? ~mean_quot[CalMeanW-1:0] + CalMeanW'(!mean_rem_nonzero) :
      mean_quot[CalMeanW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_round_q <= '0;
    end else begin
      mean_round_q <= mean_round;
    end
  end

  imf_cal_upd u_upd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (upd_start),
      .abort_i     (upd_abort),
      .mu_i        (mu_q),
      .pend_i      (pend),
      .rd_req_o    (upd_rd_req),
      .rd_index_o  (upd_rd_index),
      .rd_gnt_i    (pd_i.rd_gnt),
      .rd_valid_i  (pd_i.rd_valid),
      .rd_data_i   (pd_i.rd_data),
      .node_req_o  (node_req),
      .node_index_o(node_index),
      .node_data_i (node_data),
      .wr_req_o    (upd_wr_req),
      .wr_index_o  (upd_wr_index),
      .wr_data_o   (upd_wr_data),
      .wr_gnt_i    (pd_i.wr_gnt),
      .busy_o      (upd_busy),
      .done_o      (upd_done)
  );

  // Run the pass
  always_comb begin
    state_d        = state_q;
    acc_clear      = 1'b0;
    count_restart  = 1'b0;
    count_stop     = 1'b0;
    div_start      = 1'b0;
    root_start     = 1'b0;
    upd_start      = 1'b0;
    upd_abort      = 1'b0;
    swap_req_d     = 1'b0;
    pass_rms_d     = pass_rms_q;
    pass_mean_d    = pass_mean_q;
    pass_conv_d    = pass_conv_q;
    publish        = 1'b0;
    publish_result = CalResNone;
    hold_report    = 1'b0;
    hold_result    = CalResNone;
    rms_d          = rms_q;
    mean_d         = mean_q;
    result_d       = result_q;
    passes_d       = passes_q;
    prev_valid_d   = prev_valid_q;
    div_flag_d     = 1'b0;
    conv_flag_d    = 1'b0;
    pass_flag_d    = 1'b0;

    unique case (state_q)
      StOff: begin
        if (cal_cfg_i.en) begin
          state_d       = StCollect;
          acc_clear     = 1'b1;
          count_restart = 1'b1;
        end
      end
      StCollect: begin
        if (pd_i.swap_done[profile]) begin
          acc_clear     = 1'b1;
          count_restart = 1'b1;
        end else if (event_in.last_end) begin
          state_d = StWaitEnd;
        end
      end
      StWaitEnd: begin
        if (pd_i.swap_done[profile]) begin
          state_d       = StCollect;
          acc_clear     = 1'b1;
          count_restart = 1'b1;
        end else if (event_out.last_end) begin
          state_d = StDrain;
        end
      end
      StDrain: begin
        if (!acc_busy) begin
          if (too_few_q) begin
            hold_report = 1'b1;
            hold_result = CalResDiscarded;
            state_d     = StCollect;
            acc_clear   = 1'b1;
          end else begin
            div_start = 1'b1;
            state_d   = StDivide;
          end
        end
      end
      StDivide: begin
        if (!square_busy && !mean_busy) begin
          root_start = 1'b1;
          state_d    = StRoot;
        end
      end
      StRoot: begin
        if (root_done) begin
          pass_rms_d = (root > RootW'(RmsMax)) ? RmsMax : root[CalRmsW-1:0];
          state_d    = StDecide;
        end
      end
      StDecide: begin
        pass_mean_d = mean_zero_q ? '0 : mean_round_q;
        pass_conv_d = pass_rms_q < cal_cfg_i.conv_thr;
        if (prev_valid_q && ({1'b0, pass_rms_q} > {prev_rms_q, 1'b0})) begin
          hold_report = 1'b1;
          hold_result = CalResDiverged;
          count_stop  = 1'b1;
          state_d     = StStopped;
        end else if (freeze_q) begin
          hold_report = 1'b1;
          hold_result = CalResNone;
          state_d     = StCollect;
          acc_clear   = 1'b1;
        end else begin
          upd_start  = 1'b1;
          count_stop = 1'b1;
          state_d    = StUpdate;
        end
      end
      StUpdate: begin
        if (pend && !pend_q) begin
          publish        = 1'b1;
          publish_result = CalResNone;
          upd_abort      = 1'b1;
          prev_valid_d   = 1'b0;
          state_d        = StCollect;
          acc_clear      = 1'b1;
          count_restart  = 1'b1;
        end else if (upd_done) begin
          publish        = 1'b1;
          publish_result = CalResUpdated;
          swap_req_d     = 1'b1;
          prev_valid_d   = 1'b1;
          state_d        = StWaitSwap;
        end
      end
      StWaitSwap: begin
        if (pd_i.swap_done[profile]) begin
          state_d       = StCollect;
          acc_clear     = 1'b1;
          count_restart = 1'b1;
        end
      end
      StStopped: begin
        state_d = StStopped;
      end
      default: begin
        state_d = StOff;
      end
    endcase

    // Report a discarded, frozen or diverged pass at its fixed clock
    report_pending = report_q || hold_report;
    report_result  = report_q ? report_result_q : hold_result;
    report_due     = (report_result == CalResDiscarded) ? discard_due : decide_due;
    if (report_pending && report_due) begin
      publish        = 1'b1;
      publish_result = report_result;
      if (report_result != CalResDiscarded) begin
        prev_valid_d = 1'b0;
      end
      if (report_result == CalResDiverged) begin
        div_flag_d = 1'b1;
        swap_req_d = 1'b1;
      end
    end

    // Leave the pass on disable, retarget or commit
    // A start decided in the same clock is dropped too, because nothing would
    // watch the update that it begins. A stopped engine stays stopped until disabled, unless
    // its divergence is not yet reported.
    if (!cal_cfg_i.en) begin
      state_d    = StOff;
      div_start  = 1'b0;
      root_start = 1'b0;
      upd_start  = 1'b0;
      upd_abort  = upd_busy;
      swap_req_d = 1'b0;
      publish    = 1'b0;
      div_flag_d = 1'b0;
      hold_report = 1'b0;
    end else if (restart && ((state_q != StStopped) || report_q)) begin
      state_d      = StCollect;
      acc_clear    = 1'b1;
      count_stop   = 1'b0;
      div_start    = 1'b0;
      root_start   = 1'b0;
      upd_start    = 1'b0;
      upd_abort    = upd_busy;
      swap_req_d   = 1'b0;
      prev_valid_d = 1'b0;
      publish      = 1'b0;
      div_flag_d   = 1'b0;
      hold_report  = 1'b0;
    end

    // Report the ended pass in one clock, counts and flags with its results
    if (publish) begin
      result_d    = publish_result;
      passes_d    = passes_q + PassW'(1);
      pass_flag_d = 1'b1;
      if (publish_result != CalResDiscarded) begin
        rms_d       = pass_rms_d;
        mean_d      = pass_mean_d;
        conv_flag_d = pass_conv_d;
      end
    end
    if (restart && !en_q) begin
      passes_d = '0;
    end
    if (pd_i.bus_touch[profile] || (profile != profile_q) || commit_apply_i) begin
      prev_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StOff;
      pass_rms_q      <= '0;
      pass_mean_q     <= '0;
      pass_conv_q     <= 1'b0;
      rms_q           <= '0;
      prev_rms_q      <= '0;
      prev_valid_q    <= 1'b0;
      mean_q          <= '0;
      mean_negative_q <= 1'b0;
      mean_zero_q     <= 1'b0;
      too_few_q       <= 1'b0;
      report_q        <= 1'b0;
      report_result_q <= CalResNone;
      result_q        <= CalResNone;
      passes_q        <= '0;
      div_flag_q      <= 1'b0;
      conv_flag_q     <= 1'b0;
      pass_flag_q     <= 1'b0;
    end else begin
      state_q      <= state_d;
      pass_rms_q   <= pass_rms_d;
      pass_mean_q  <= pass_mean_d;
      pass_conv_q  <= pass_conv_d;
      rms_q        <= rms_d;
      prev_valid_q <= prev_valid_d;
      mean_q       <= mean_d;
      result_q     <= result_d;
      passes_q     <= passes_d;
      div_flag_q   <= div_flag_d;
      conv_flag_q  <= conv_flag_d;
      pass_flag_q  <= pass_flag_d;
      too_few_q    <= (count == '0) || (count < CntW'(cal_cfg_i.min_samples));
      if (!cal_cfg_i.en || (restart && ((state_q != StStopped) || report_q)) || publish) begin
        report_q <= 1'b0;
      end else if (hold_report) begin
        report_q        <= 1'b1;
        report_result_q <= hold_result;
      end
      if (div_start) begin
        mean_negative_q <= slope_sum[SlopeSumW-1];
        mean_zero_q     <= slope_count == '0;
      end
      if (state_q == StDecide) begin
        prev_rms_q <= pass_rms_q;
      end
    end
  end

  // Drive predistortion
  always_comb begin
    pd_o          = '0;
    pd_o.own      = cal_cfg_i.en;
    pd_o.profile  = profile;
    pd_o.rd_req   = upd_rd_req && !upd_abort;
    pd_o.rd_index = upd_rd_index;
    pd_o.wr_req   = upd_wr_req && !upd_abort;
    pd_o.wr_index = upd_wr_index;
    pd_o.wr_data  = upd_wr_data;

    // Request the swap in the clock that decides the report, so that a CAL_CTRL write or a commit
    // drops both or neither
    pd_o.swap_req = swap_req_d;
  end

  // Report
  always_comb begin
    status_o            = '0;
    status_o.busy       = cal_cfg_i.en && ((state_q != StStopped) || report_q);
    status_o.stopped    = (state_q == StStopped) && !report_q;
    status_o.prev_valid = prev_valid_q;
    status_o.result     = result_q;
    status_o.passes     = passes_q;
    status_o.rms        = rms_q;
    status_o.mean       = mean_q;
  end

  assign flag_div_o  = div_flag_q;
  assign flag_conv_o = conv_flag_q;
  assign flag_pass_o = pass_flag_q;

  // Keep the fields other units use and the bits that c and the mean drop
  logic unused_cfg;
  assign unused_cfg = ^{corr_prod[MonCorrShift-1:0], mon_cfg_i.min_mag, mon_cfg_i.max_gap, root_busy, pd_i.sel,
                        square_done, square_rem_nonzero, mean_done, mean_quot[SlopeSumW-1:CalMeanW],
                        rec_i.frame_start, rec_i.frame_end, rec_i.k, rec_i.adc, rec_i.chirp};

  `IMF_ASSERT(LastEndWhileCollecting,
              event_in.last_end && cal_cfg_i.en && !restart |-> state_q == StCollect)
  `IMF_ASSERT(DividersIdleAtStart, div_start |-> !square_busy && !mean_busy)
  `IMF_ASSERT(DivideWithSamples, div_start |-> count != '0)
  `IMF_ASSERT(RootAfterDivide, root_start |-> !square_busy && !mean_busy)
  `IMF_ASSERT(NoBinDuringUpdate, upd_busy |-> !acc_busy || !counted_q)
  `IMF_ASSERT(NoWriteWhilePending, pd_o.wr_req |-> !pend)
  `IMF_ASSERT(UpdateStartsWatched, upd_start |-> state_d == StUpdate)
  `IMF_ASSERT(UpdateOwnsProfile, upd_busy && !upd_abort |-> pd_o.own)
  `IMF_ASSERT(SwapOnlyWhenOwned, swap_req_d |-> cal_cfg_i.en)
  `IMF_ASSERT(SwapOfDecidedProfile, pd_o.swap_req |-> pd_o.own && (pd_o.profile == profile_q))
  `IMF_ASSERT(SwapWithReport, pd_o.swap_req |-> publish)
  `IMF_ASSERT(DiscardOnTime,
              hold_report && (hold_result == CalResDiscarded) |-> report_timer_q <= DiscardReport)
  `IMF_ASSERT(DecisionOnTime,
              hold_report && (hold_result != CalResDiscarded) |-> report_timer_q <= DecideReport)
  `IMF_ASSERT(OneReportHeld, hold_report |-> !report_q)
  `IMF_ASSERT(
      ReportTogether,
      ((rms_d != rms_q) || (mean_d != mean_q) || (result_d != result_q) || (div_flag_d || conv_flag_d)) |-> pass_flag_d)
  `IMF_ASSERT(PassCountsWithFlag, (passes_d != passes_q) |-> pass_flag_d || (restart && !en_q))
  `IMF_ASSERT(FlagCountsPass, pass_flag_d |-> passes_d == passes_q + PassW'(1))
  `IMF_ASSERT_KNOWN(StateKnown, state_q)

endmodule
