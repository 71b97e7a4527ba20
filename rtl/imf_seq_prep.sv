// Chirp preparation pipeline

module imf_seq_prep
  import imf_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  imf_chirp_t                     entry_i,
    input  imf_profile_t [NumProfiles-1:0] prof_i,
    input  logic                           restart_i,
    output logic                           ready_o,
    output logic         [   ProfileW-1:0] profile_o,
    output logic signed  [         KW-1:0] k_first_o,
    output logic                           clamp_o,
    output logic signed  [         KW-1:0] ramp_last_o,
    output logic signed  [         KW-1:0] ret_last_o,
    output logic signed  [         KW-1:0] ret_pen_o,
    output imf_fcw_t                       start_o,
    output logic                           start_sat_o,
    output logic signed  [     SlopeW-1:0] slope_o,
    output logic         [   RetStepW-1:0] ret_step_o,
    output logic         [       LenW-1:0] adc_first_o,
    output logic         [         LenW:0] adc_stop_o,
    output logic                           adc_en_o,
    output logic         [      NumTx-1:0] tx_mask_o
);

  `include "imf_assert.svh"

  localparam int unsigned PrepDepth = 4;
  localparam int unsigned PrepCntW = $clog2(PrepDepth + 1);
  localparam int unsigned StartSumW = FcwW + 2;
  localparam int unsigned StopW = LenW + 1;

  typedef logic signed [KW-1:0] k_t;

  logic         [ PrepCntW-1:0] prep_cnt_q;
  imf_profile_t                 prof_sel;
  logic         [ ProfileW-1:0] p1_profile_q;
  logic signed  [  OffsetW-1:0] p1_offset_q;
  logic         [  JitterW-1:0] p1_jitter_q;
  logic                         p1_tx_sel_en_q;
  logic         [   TxIdxW-1:0] p1_tx_sel_q;
  logic         [    NumTx-1:0] p1_tx_keep;
  imf_profile_t                 p1_prof_q;
  logic         [ ProfileW-1:0] p2_profile_q;
  logic         [       LenW:0] p2_idle_sum_q;
  logic         [     LenW-1:0] p2_ramp_q;
  logic         [     LenW-1:0] p2_ramp_last_q;
  logic         [     LenW-1:0] p2_ret_less1_q;
  logic         [     LenW-1:0] p2_ret_less2_q;
  logic                         p2_clamp_q;
  logic signed  [StartSumW-1:0] p2_start_sum_q;
  logic signed  [   SlopeW-1:0] p2_slope_q;
  logic         [ RetStepW-1:0] p2_ret_step_q;
  logic         [     LenW-1:0] p2_adc_start_q;
  logic         [    StopW-1:0] p2_adc_end_q;
  logic                         p2_adc_len_zero_q;
  logic         [    NumTx-1:0] p2_tx_mask_q;
  logic         [ ProfileW-1:0] p3_profile_q;
  logic         [       LenW:0] p3_idle_q;
  logic                         p3_clamp_q;
  logic         [     LenW-1:0] p3_ramp_last_q;
  logic         [    StopW-1:0] p3_ret_last_q;
  logic         [    StopW-1:0] p3_ret_pen_q;
  imf_fcw_t                     p3_start_q;
  logic                         p3_start_sat_q;
  logic signed  [   SlopeW-1:0] p3_slope_q;
  logic         [ RetStepW-1:0] p3_ret_step_q;
  logic         [     LenW-1:0] p3_adc_first_q;
  logic         [    StopW-1:0] p3_adc_stop_q;
  logic                         p3_adc_en_q;
  logic         [    NumTx-1:0] p3_tx_mask_q;
  logic         [ ProfileW-1:0] prep_profile_q;
  k_t                           prep_k_first_q;
  logic                         prep_clamp_q;
  k_t                           prep_ramp_last_q;
  k_t                           prep_ret_last_q;
  k_t                           prep_ret_pen_q;
  imf_fcw_t                     prep_start_q;
  logic                         prep_start_sat_q;
  logic signed  [   SlopeW-1:0] prep_slope_q;
  logic         [ RetStepW-1:0] prep_ret_step_q;
  logic         [     LenW-1:0] prep_adc_first_q;
  logic         [    StopW-1:0] prep_adc_stop_q;
  logic                         prep_adc_en_q;
  logic         [    NumTx-1:0] prep_tx_mask_q;

  // Select the profile of the prefetched entry
  assign prof_sel = prof_i[entry_i.profile];

  // Register the entry and its profile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_profile_q   <= '0;
      p1_offset_q    <= '0;
      p1_jitter_q    <= '0;
      p1_tx_sel_en_q <= 1'b0;
      p1_tx_sel_q    <= '0;
      p1_prof_q      <= '0;
    end else begin
      p1_profile_q   <= entry_i.profile;
      p1_offset_q    <= entry_i.offset;
      p1_jitter_q    <= entry_i.jitter;
      p1_tx_sel_en_q <= entry_i.tx_sel_en;
      p1_tx_sel_q    <= entry_i.tx_sel;
      p1_prof_q      <= prof_sel;
    end
  end

  // Keep one transmitter when the entry selects it
  always_comb begin
    p1_tx_keep = '1;
    if (p1_tx_sel_en_q) begin
      p1_tx_keep = '0;
      p1_tx_keep[p1_tx_sel_q] = 1'b1;
    end
  end

  // Add the jitter and offset, clamp ramp and return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_profile_q      <= '0;
      p2_idle_sum_q     <= '0;
      p2_ramp_q         <= '0;
      p2_ramp_last_q    <= '0;
      p2_ret_less1_q    <= '0;
      p2_ret_less2_q    <= '0;
      p2_clamp_q        <= 1'b0;
      p2_start_sum_q    <= '0;
      p2_slope_q        <= '0;
      p2_ret_step_q     <= '0;
      p2_adc_start_q    <= '0;
      p2_adc_end_q      <= '0;
      p2_adc_len_zero_q <= 1'b0;
      p2_tx_mask_q      <= '0;
    end else begin
      p2_profile_q  <= p1_profile_q;
      p2_idle_sum_q <= {1'b0, p1_prof_q.idle} + (LenW + 1)'(p1_jitter_q);
      if (p1_prof_q.ramp < LenW'(MinRamp)) begin
        p2_ramp_q      <= LenW'(MinRamp);
        p2_ramp_last_q <= LenW'(MinRamp - 1);
      end else begin
        p2_ramp_q      <= p1_prof_q.ramp;
        p2_ramp_last_q <= p1_prof_q.ramp - LenW'(1);
      end
      if (p1_prof_q.ret < LenW'(MinReturn)) begin
        p2_ret_less1_q <= LenW'(MinReturn - 1);
        p2_ret_less2_q <= LenW'(MinReturn - 2);
      end else begin
        p2_ret_less1_q <= p1_prof_q.ret - LenW'(1);
        p2_ret_less2_q <= p1_prof_q.ret - LenW'(2);
      end
      p2_clamp_q <= (p1_prof_q.ramp < LenW'(MinRamp)) || (p1_prof_q.ret < LenW'(MinReturn));
      p2_start_sum_q <= $signed(
          {2'b00, p1_prof_q.start, SubW'(0)}
      ) + ($signed(
          StartSumW'(p1_offset_q)
      ) <<< OffsetLsb);
      p2_slope_q <= p1_prof_q.slope;
      p2_ret_step_q <= p1_prof_q.ret_step;
      p2_adc_start_q <= p1_prof_q.adc_start;
      p2_adc_end_q <= {1'b0, p1_prof_q.adc_start} + StopW'(p1_prof_q.adc_len);
      p2_adc_len_zero_q <= p1_prof_q.adc_len == '0;
      p2_tx_mask_q <= p1_prof_q.tx_mask & p1_tx_keep;
    end
  end

  // Clamp the idle, saturate the start word, place the phase ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_profile_q   <= '0;
      p3_idle_q      <= '0;
      p3_clamp_q     <= 1'b0;
      p3_ramp_last_q <= '0;
      p3_ret_last_q  <= '0;
      p3_ret_pen_q   <= '0;
      p3_start_q     <= '0;
      p3_start_sat_q <= 1'b0;
      p3_slope_q     <= '0;
      p3_ret_step_q  <= '0;
      p3_adc_first_q <= '0;
      p3_adc_stop_q  <= '0;
      p3_adc_en_q    <= 1'b0;
      p3_tx_mask_q   <= '0;
    end else begin
      p3_profile_q <= p2_profile_q;
      if (p2_idle_sum_q < (LenW + 1)'(MinIdle)) begin
        p3_idle_q  <= (LenW + 1)'(MinIdle);
        p3_clamp_q <= 1'b1;
      end else begin
        p3_idle_q  <= p2_idle_sum_q;
        p3_clamp_q <= p2_clamp_q;
      end
      p3_ramp_last_q <= p2_ramp_last_q;
      p3_ret_last_q  <= StopW'(p2_ramp_q) + StopW'(p2_ret_less1_q);
      p3_ret_pen_q   <= StopW'(p2_ramp_q) + StopW'(p2_ret_less2_q);
      if (p2_start_sum_q < 0) begin
        p3_start_q     <= '0;
        p3_start_sat_q <= 1'b1;
      end else if (p2_start_sum_q[StartSumW-2]) begin
        p3_start_q     <= FcwMax;
        p3_start_sat_q <= 1'b1;
      end else begin
        p3_start_q     <= p2_start_sum_q[FcwW-1:0];
        p3_start_sat_q <= 1'b0;
      end
      p3_slope_q     <= p2_slope_q;
      p3_ret_step_q  <= p2_ret_step_q;
      p3_adc_first_q <= p2_adc_start_q;
      if (p2_adc_end_q < StopW'(p2_ramp_q)) begin
        p3_adc_stop_q <= p2_adc_end_q;
      end else begin
        p3_adc_stop_q <= StopW'(p2_ramp_q);
      end
      p3_adc_en_q  <= !p2_adc_len_zero_q && (p2_adc_start_q < p2_ramp_q);
      p3_tx_mask_q <= p2_tx_mask_q;
    end
  end

  // Convert the lengths to record indices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_profile_q   <= '0;
      prep_k_first_q   <= '0;
      prep_clamp_q     <= 1'b0;
      prep_ramp_last_q <= '0;
      prep_ret_last_q  <= '0;
      prep_ret_pen_q   <= '0;
      prep_start_q     <= '0;
      prep_start_sat_q <= 1'b0;
      prep_slope_q     <= '0;
      prep_ret_step_q  <= '0;
      prep_adc_first_q <= '0;
      prep_adc_stop_q  <= '0;
      prep_adc_en_q    <= 1'b0;
      prep_tx_mask_q   <= '0;
    end else begin
      prep_profile_q   <= p3_profile_q;
      prep_k_first_q   <= -k_t'(p3_idle_q);
      prep_clamp_q     <= p3_clamp_q;
      prep_ramp_last_q <= k_t'(p3_ramp_last_q);
      prep_ret_last_q  <= k_t'(p3_ret_last_q);
      prep_ret_pen_q   <= k_t'(p3_ret_pen_q);
      prep_start_q     <= p3_start_q;
      prep_start_sat_q <= p3_start_sat_q;
      prep_slope_q     <= p3_slope_q;
      prep_ret_step_q  <= p3_ret_step_q;
      prep_adc_first_q <= p3_adc_first_q;
      prep_adc_stop_q  <= p3_adc_stop_q;
      prep_adc_en_q    <= p3_adc_en_q;
      prep_tx_mask_q   <= p3_tx_mask_q;
    end
  end

  // Wait for the pipeline to reflect a new entry or profile set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_cnt_q <= '0;
    end else if (restart_i) begin
      prep_cnt_q <= '0;
    end else if (prep_cnt_q != PrepCntW'(PrepDepth)) begin
      prep_cnt_q <= prep_cnt_q + PrepCntW'(1);
    end
  end

  // Drive the outputs
  assign ready_o = prep_cnt_q == PrepCntW'(PrepDepth);
  assign profile_o = prep_profile_q;
  assign k_first_o = prep_k_first_q;
  assign clamp_o = prep_clamp_q;
  assign ramp_last_o = prep_ramp_last_q;
  assign ret_last_o = prep_ret_last_q;
  assign ret_pen_o = prep_ret_pen_q;
  assign start_o = prep_start_q;
  assign start_sat_o = prep_start_sat_q;
  assign slope_o = prep_slope_q;
  assign ret_step_o = prep_ret_step_q;
  assign adc_first_o = prep_adc_first_q;
  assign adc_stop_o = prep_adc_stop_q;
  assign adc_en_o = prep_adc_en_q;
  assign tx_mask_o = prep_tx_mask_q;

  // Mark fields that the preparation does not use
  logic unused_fields;
  assign unused_fields = ^{entry_i.pcode, p1_prof_q.pd_en, p1_prof_q.pd_step};

  `IMF_ASSERT_KNOWN(PrepKnown_A, ready_o)
  `IMF_ASSERT(TxMaskNarrowed_A, (p2_tx_mask_q & ~$past(p1_prof_q.tx_mask)) == '0)
  `IMF_ASSERT(TxSelOne_A, $past(p1_tx_sel_en_q) |-> $onehot0(p2_tx_mask_q))

endmodule
