// Calibration error binning

module imf_cal_acc
  import imf_pkg::*;
#(
    parameter int unsigned ErrW = 20,
    parameter int unsigned SqSumW = 48,
    parameter int unsigned CntW = 24,
    parameter int unsigned SlopeSumW = 48
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         sample_i,
    input  imf_mon_out_t                 mon_i,
    input  logic                         counted_i,
    input  logic         [ AdvanceW-1:0] advance_i,
    input  logic         [  MonLatW-1:0] latency_i,
    input  logic signed  [ MonCorrW-1:0] corr_i,
    input  logic signed  [CalScaleW-1:0] scale_i,
    input  logic         [  PdStepW-1:0] step_i,
    input  logic                         clear_i,
    output logic                         busy_o,
    output logic         [   SqSumW-1:0] sq_sum_o,
    output logic         [     CntW-1:0] count_o,
    output logic signed  [SlopeSumW-1:0] slope_sum_o,
    output logic         [     CntW-1:0] slope_count_o,
    input  logic                         node_req_i,
    input  logic         [   PdIdxW-1:0] node_index_i,
    output logic signed  [  CalAccW-1:0] node_data_o
);

  `include "imf_assert.svh"

  localparam int unsigned KmW = KW + 1;
  localparam int unsigned PosW = KmW + PdStepW;
  localparam int unsigned SlopeCorrW = (SlopeErrW > MonCorrW ? SlopeErrW : MonCorrW) + 1;
  localparam int unsigned HalfW = 16;
  localparam int unsigned RefShift = 5;
  localparam int unsigned RefCountW = RefShift + 1;
  localparam int unsigned RefSpan = 128;
  localparam logic [RefCountW-1:0] RefFull = RefCountW'(1) << RefShift;
  localparam int unsigned RefSumW = CalAccW + RefShift;
  localparam int unsigned ScaleProdW = CalAccW + CalScaleW;
  localparam int unsigned WideW = ErrW + PdStepW + 1;
  localparam int unsigned MagW2 = ErrW - 1;
  localparam int unsigned SqW = 2 * MagW2;
  localparam int unsigned WeightShift = 21;
  localparam int unsigned FracOneW = PdInterpW + 1;
  localparam int unsigned BotW = HalfW + FracOneW;
  localparam int unsigned TopW = HalfW + FracOneW + 1;
  localparam int unsigned NodeWideW = TopW + HalfW;
  localparam logic [FracOneW-1:0] FracOne = FracOneW'(1) << PdInterpW;
  localparam logic [PosW-1:0] PosLimit = PosW'(PdEntries - 1) << PdPosFracW;
  localparam logic signed [ErrW-1:0] ErrMax = {1'b0, {(ErrW - 1) {1'b1}}};
  localparam logic signed [ErrW-1:0] ErrMin = -ErrMax;
  localparam logic signed [CalAccW-1:0] AccMax = {1'b0, {(CalAccW - 1) {1'b1}}};
  localparam logic signed [CalAccW-1:0] AccMin = {1'b1, {(CalAccW - 1) {1'b0}}};

  typedef enum logic [2:0] {
    RmwIdle,
    RmwReadLow,
    RmwReadHigh,
    RmwWriteLow,
    RmwWriteHigh
  } rmw_e;

  // Stage 0, capture
  logic signed [            KmW-1:0] km;
  logic                              s0_valid_q;
  logic                              s0_first_q;
  logic                              s0_adc_q;
  logic                              s0_counted_q;
  logic signed [      SlopeErrW-1:0] s0_slope_q;
  logic signed [     SlopeCorrW-1:0] s0_slope_corr_q;
  logic signed [            KmW-1:0] s0_km_q;

  // Stage 1, running error, its offset from the reference and position partials
  logic signed [        CalAccW-1:0] phase_err_q;
  logic signed [        CalAccW-1:0] phase_err_d;
  logic signed [        CalAccW-1:0] dev_d;
  logic                              s0_before;
  logic                              s0_in_ref;
  logic                              s1_valid_q;
  logic                              s1_first_q;
  logic                              s1_before_q;
  logic                              s1_in_ref_q;
  logic signed [        CalAccW-1:0] s1_dev_q;
  logic                              s1_adc_q;
  logic                              s1_counted_q;
  logic                              s1_binned_q;
  logic signed [      SlopeErrW-1:0] s1_slope_q;
  logic        [      KmW+HalfW-1:0] s1_pos_low_q;
  logic        [      KmW+HalfW-1:0] s1_pos_high_q;

  // Reference from the interval before the window
  logic        [      RefCountW-1:0] ref_count_q;
  logic        [      RefCountW-1:0] ref_count_d;
  logic signed [        RefSumW-1:0] ref_sum_q;
  logic signed [        RefSumW-1:0] ref_sum_d;
  logic signed [        CalAccW-1:0] ref_q;

  // Stage 2, scale partials and position sum
  logic                              s2_valid_q;
  logic                              s2_adc_q;
  logic                              s2_counted_q;
  logic                              s2_binned_q;
  logic signed [      SlopeErrW-1:0] s2_slope_q;
  logic signed [HalfW+CalScaleW-1:0] s2_err_low_q;
  logic signed [HalfW+CalScaleW-1:0] s2_err_high_q;
  logic        [           PosW-1:0] s2_pos_q;

  // Stage 3, error before saturation and bin
  logic signed [     ScaleProdW-1:0] err_wide;
  logic                              s3_valid_q;
  logic                              s3_adc_q;
  logic                              s3_counted_q;
  logic                              s3_binned_q;
  logic                              s3_nonneg_q;
  logic signed [      SlopeErrW-1:0] s3_slope_q;
  logic signed [        CalAccW-1:0] s3_err_q;
  logic        [         PdIdxW-1:0] s3_index_q;
  logic        [      PdInterpW-1:0] s3_frac_q;

  // Stage 4, saturated error
  logic                              s4_valid_q;
  logic                              s4_adc_q;
  logic                              s4_counted_q;
  logic                              s4_binned_q;
  logic                              s4_nonneg_q;
  logic signed [      SlopeErrW-1:0] s4_slope_q;
  logic signed [           ErrW-1:0] s4_err_q;
  logic        [         PdIdxW-1:0] s4_index_q;
  logic        [      PdInterpW-1:0] s4_frac_q;

  // Stage 5, weight and square partials
  logic        [          MagW2-1:0] err_mag;
  logic                              s5_valid_q;
  logic                              s5_adc_q;
  logic                              s5_counted_q;
  logic                              s5_binned_q;
  logic                              s5_nonneg_q;
  logic signed [      SlopeErrW-1:0] s5_slope_q;
  logic        [         PdIdxW-1:0] s5_index_q;
  logic        [      PdInterpW-1:0] s5_frac_q;
  logic signed [       ErrW+HalfW:0] s5_weight_low_q;
  logic signed [       ErrW+HalfW:0] s5_weight_high_q;
  logic        [        2*HalfW-1:0] s5_sq_low_q;
  logic        [            SqW-1:0] s5_sq_mid_q;
  logic        [            SqW-1:0] s5_sq_high_q;

  // Stage 6, weight and square
  logic signed [          WideW-1:0] weight_wide;
  logic                              s6_valid_q;
  logic                              s6_adc_q;
  logic                              s6_counted_q;
  logic                              s6_binned_q;
  logic                              s6_nonneg_q;
  logic signed [      SlopeErrW-1:0] s6_slope_q;
  logic        [         PdIdxW-1:0] s6_index_q;
  logic        [       FracOneW-1:0] s6_frac_low_q;
  logic        [       FracOneW-1:0] s6_frac_high_q;
  logic signed [        CalAccW-1:0] s6_weight_q;
  logic        [            SqW-1:0] s6_sq_q;

  // Stage 7, node weight partials
  logic                              s7_bin_q;
  logic        [         PdIdxW-1:0] s7_index_q;
  logic        [           BotW-1:0] s7_low_bot_q;
  logic signed [           TopW-1:0] s7_low_top_q;
  logic        [           BotW-1:0] s7_high_bot_q;
  logic signed [           TopW-1:0] s7_high_top_q;
  logic signed [      NodeWideW-1:0] low_wide;
  logic signed [      NodeWideW-1:0] high_wide;
  logic signed [        CalAccW-1:0] weight_low;
  logic signed [        CalAccW-1:0] weight_high;

  // Sums
  logic        [           SqSumW:0] sq_sum_next;
  logic        [         SqSumW-1:0] sq_sum_q;
  logic        [           CntW-1:0] count_q;
  logic signed [      SlopeSumW-1:0] slope_sum_q;
  logic        [           CntW-1:0] slope_count_q;

  // Accumulator RAM and read-modify-write
  rmw_e                              rmw_q;
  logic        [         PdIdxW-1:0] rmw_index_q;
  logic signed [        CalAccW-1:0] rmw_weight_q;
  logic signed [        CalAccW-1:0] rmw_weight_high_q;
  logic signed [        CalAccW-1:0] rmw_sum_q;
  logic        [      PdEntries-1:0] node_valid_q;
  logic                              read_valid_q;
  logic                              ram_req;
  logic                              ram_we;
  logic        [         PdIdxW-1:0] ram_addr;
  logic signed [        CalAccW-1:0] ram_wdata;
  logic signed [        CalAccW-1:0] ram_rdata;
  logic signed [        CalAccW-1:0] node_value;
  logic signed [          CalAccW:0] node_sum;
  logic signed [        CalAccW-1:0] node_sum_sat;

  // Keep the fields and product bits that binning does not use
  logic                              unused_bits;
  assign unused_bits = ^{mon_i.ended, mon_i.phase, mon_i.mag, mon_i.profile, mon_i.chirp,
                         err_wide[CalScaleW-1:0], ref_sum_d[RefShift-1:0], weight_wide[WeightShift-1:0],
                         low_wide[NodeWideW-1:CalAccW+PdInterpW], low_wide[PdInterpW-1:0],
                         high_wide[NodeWideW-1:CalAccW+PdInterpW], high_wide[PdInterpW-1:0]};

  // Capture accepted samples with their measured index
  // A ramp sample also carries e_s - c, so that stage 1 forms P - R - c with
  // the same three-input add as P - R.
  assign km = KmW'(mon_i.k) - KmW'(latency_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q      <= 1'b0;
      s0_first_q      <= 1'b0;
      s0_adc_q        <= 1'b0;
      s0_counted_q    <= 1'b0;
      s0_slope_q      <= '0;
      s0_slope_corr_q <= '0;
      s0_km_q         <= '0;
    end else begin
      s0_valid_q <= sample_i && mon_i.accepted;
      if (sample_i) begin
        s0_first_q      <= mon_i.first;
        s0_adc_q        <= mon_i.adc;
        s0_counted_q    <= counted_i;
        s0_slope_q      <= mon_i.slope_err;
        s0_slope_corr_q <= SlopeCorrW'(mon_i.slope_err);
        if (!km[KmW-1]) begin
          s0_slope_corr_q <= SlopeCorrW'(mon_i.slope_err) - SlopeCorrW'(corr_i);
        end
        s0_km_q <= km;
      end
    end
  end

  // Running error from the chirp's first accepted sample, and its offset from the reference
  assign s0_before = s0_km_q < -$signed(KmW'(advance_i));
  assign s0_in_ref = s0_km_q >= -$signed(KmW'(advance_i)) - $signed(KmW'(RefSpan));

  // P and R are zero at the first sample, and so is its e_s
  always_comb begin
    phase_err_d = phase_err_q + CalAccW'(s0_slope_q);
    dev_d       = phase_err_q + CalAccW'(s0_slope_corr_q) - ref_q;
    if (s0_first_q) begin
      phase_err_d = '0;
      dev_d       = CalAccW'(s0_slope_corr_q);
    end
    if (s0_before) begin
      dev_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_err_q   <= '0;
      s1_valid_q    <= 1'b0;
      s1_first_q    <= 1'b0;
      s1_before_q   <= 1'b0;
      s1_in_ref_q   <= 1'b0;
      s1_dev_q      <= '0;
      s1_adc_q      <= 1'b0;
      s1_counted_q  <= 1'b0;
      s1_binned_q   <= 1'b0;
      s1_slope_q    <= '0;
      s1_pos_low_q  <= '0;
      s1_pos_high_q <= '0;
    end else begin
      s1_valid_q <= s0_valid_q;
      if (s0_valid_q) begin
        phase_err_q   <= phase_err_d;
        s1_first_q    <= s0_first_q;
        s1_before_q   <= s0_before;
        s1_in_ref_q   <= s0_before && s0_in_ref;
        s1_dev_q      <= dev_d;
        s1_adc_q      <= s0_adc_q;
        s1_counted_q  <= s0_counted_q;
        s1_binned_q   <= !s0_km_q[KmW-1];
        s1_slope_q    <= s0_slope_q;
        s1_pos_low_q  <= s0_km_q[KmW-2:0] * step_i[HalfW-1:0];
        s1_pos_high_q <= s0_km_q[KmW-2:0] * step_i[PdStepW-1:HalfW];
      end
    end
  end

  // Sum P over the interval's samples, the mean once all 32 are in, else the last P
  // The interval ends at the window and holds at most 32 samples, so its 32nd is the
  // last sample before the window. The reference settles one clock after P, before
  // the next sample reaches stage 1.
  always_comb begin
    ref_count_d = s1_first_q ? '0 : ref_count_q;
    ref_sum_d   = s1_first_q ? '0 : ref_sum_q;
    if (s1_in_ref_q) begin
      ref_count_d = ref_count_d + RefCountW'(1);
      ref_sum_d   = ref_sum_d + RefSumW'(phase_err_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
      ref_sum_q   <= '0;
      ref_q       <= '0;
    end else if (s1_valid_q) begin
      ref_count_q <= ref_count_d;
      ref_sum_q   <= ref_sum_d;
      if (s1_first_q) begin
        ref_q <= '0;
      end
      if (s1_before_q) begin
        if (s1_in_ref_q && (ref_count_d == RefFull)) begin
          ref_q <= ref_sum_d[RefSumW-1:RefShift];
        end else begin
          ref_q <= phase_err_q;
        end
      end
    end
  end

  // Split the error scaling and sum the position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q    <= 1'b0;
      s2_adc_q      <= 1'b0;
      s2_counted_q  <= 1'b0;
      s2_binned_q   <= 1'b0;
      s2_slope_q    <= '0;
      s2_err_low_q  <= '0;
      s2_err_high_q <= '0;
      s2_pos_q      <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_adc_q      <= s1_adc_q;
        s2_counted_q  <= s1_counted_q;
        s2_binned_q   <= s1_binned_q;
        s2_slope_q    <= s1_slope_q;
        s2_err_low_q  <= $signed({1'b0, s1_dev_q[HalfW-1:0]}) * scale_i;
        s2_err_high_q <= $signed(s1_dev_q[CalAccW-1:HalfW]) * scale_i;
        s2_pos_q      <= PosW'(s1_pos_low_q) + (PosW'(s1_pos_high_q) << HalfW);
      end
    end
  end

  // Combine the scaled error and find the node
  assign err_wide = (ScaleProdW'(s2_err_high_q) <<< HalfW) + ScaleProdW'(s2_err_low_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q   <= 1'b0;
      s3_adc_q     <= 1'b0;
      s3_counted_q <= 1'b0;
      s3_binned_q  <= 1'b0;
      s3_nonneg_q  <= 1'b0;
      s3_slope_q   <= '0;
      s3_err_q     <= '0;
      s3_index_q   <= '0;
      s3_frac_q    <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_adc_q     <= s2_adc_q;
        s3_counted_q <= s2_counted_q;
        s3_binned_q  <= s2_binned_q;
        s3_nonneg_q  <= s2_binned_q;
        s3_slope_q   <= s2_slope_q;
        s3_err_q     <= err_wide[ScaleProdW-1:CalScaleW];
        s3_index_q   <= s2_pos_q[PdPosFracW+:PdIdxW];
        s3_frac_q    <= s2_pos_q[PdPosFracW-1-:PdInterpW];
        if (s2_pos_q >= PosLimit) begin
          s3_binned_q <= 1'b0;
        end
      end
    end
  end

  // Saturate the error to the datapath width
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q   <= 1'b0;
      s4_adc_q     <= 1'b0;
      s4_counted_q <= 1'b0;
      s4_binned_q  <= 1'b0;
      s4_nonneg_q  <= 1'b0;
      s4_slope_q   <= '0;
      s4_err_q     <= '0;
      s4_index_q   <= '0;
      s4_frac_q    <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      if (s3_valid_q) begin
        s4_adc_q     <= s3_adc_q;
        s4_counted_q <= s3_counted_q;
        s4_binned_q  <= s3_binned_q;
        s4_nonneg_q  <= s3_nonneg_q;
        s4_slope_q   <= s3_slope_q;
        s4_index_q   <= s3_index_q;
        s4_frac_q    <= s3_frac_q;
        if (s3_err_q > CalAccW'(ErrMax)) begin
          s4_err_q <= ErrMax;
        end else if (s3_err_q < CalAccW'(ErrMin)) begin
          s4_err_q <= ErrMin;
        end else begin
          s4_err_q <= s3_err_q[ErrW-1:0];
        end
      end
    end
  end

  // Form the weight and square partial products
  assign err_mag = s4_err_q[ErrW-1] ? MagW2'(-s4_err_q) : s4_err_q[MagW2-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q       <= 1'b0;
      s5_adc_q         <= 1'b0;
      s5_counted_q     <= 1'b0;
      s5_binned_q      <= 1'b0;
      s5_nonneg_q      <= 1'b0;
      s5_slope_q       <= '0;
      s5_index_q       <= '0;
      s5_frac_q        <= '0;
      s5_weight_low_q  <= '0;
      s5_weight_high_q <= '0;
      s5_sq_low_q      <= '0;
      s5_sq_mid_q      <= '0;
      s5_sq_high_q     <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
      if (s4_valid_q) begin
        s5_adc_q <= s4_adc_q;
        s5_counted_q <= s4_counted_q;
        s5_binned_q <= s4_binned_q;
        s5_nonneg_q <= s4_nonneg_q;
        s5_slope_q <= s4_slope_q;
        s5_index_q <= s4_index_q;
        s5_frac_q <= s4_frac_q;
        s5_weight_low_q <= s4_err_q * $signed({1'b0, step_i[HalfW-1:0]});
        s5_weight_high_q <= s4_err_q * $signed({1'b0, step_i[PdStepW-1:HalfW]});
        s5_sq_low_q <= err_mag[HalfW-1:0] * err_mag[HalfW-1:0];
        s5_sq_mid_q <= (SqW'(err_mag[MagW2-1:HalfW]) * SqW'(err_mag[HalfW-1:0])) << (HalfW + 1);
        s5_sq_high_q     <= (SqW'(err_mag[MagW2-1:HalfW]) * SqW'(err_mag[MagW2-1:HalfW])) << (2 * HalfW);
      end
    end
  end

  // Sum the partials, w = floor(e * step / 2^21)
  assign weight_wide = WideW'(s5_weight_low_q) + (WideW'(s5_weight_high_q) <<< HalfW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q     <= 1'b0;
      s6_adc_q       <= 1'b0;
      s6_counted_q   <= 1'b0;
      s6_binned_q    <= 1'b0;
      s6_nonneg_q    <= 1'b0;
      s6_slope_q     <= '0;
      s6_index_q     <= '0;
      s6_frac_low_q  <= '0;
      s6_frac_high_q <= '0;
      s6_weight_q    <= '0;
      s6_sq_q        <= '0;
    end else begin
      s6_valid_q <= s5_valid_q;
      if (s5_valid_q) begin
        s6_adc_q       <= s5_adc_q;
        s6_counted_q   <= s5_counted_q;
        s6_binned_q    <= s5_binned_q;
        s6_nonneg_q    <= s5_nonneg_q;
        s6_slope_q     <= s5_slope_q;
        s6_index_q     <= s5_index_q;
        s6_frac_low_q  <= FracOne - FracOneW'(s5_frac_q);
        s6_frac_high_q <= FracOneW'(s5_frac_q);
        s6_weight_q    <= weight_wide[WeightShift+:CalAccW];
        s6_sq_q        <= SqW'(s5_sq_low_q) + s5_sq_mid_q + s5_sq_high_q;
      end
    end
  end

  // Split w x (2^10 - f) and w x f at bit 16 of w
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_bin_q      <= 1'b0;
      s7_index_q    <= '0;
      s7_low_bot_q  <= '0;
      s7_low_top_q  <= '0;
      s7_high_bot_q <= '0;
      s7_high_top_q <= '0;
    end else begin
      s7_bin_q <= s6_valid_q && s6_counted_q && s6_binned_q;
      if (s6_valid_q && s6_counted_q && s6_binned_q) begin
        s7_index_q    <= s6_index_q;
        s7_low_bot_q  <= s6_weight_q[HalfW-1:0] * s6_frac_low_q;
        s7_low_top_q  <= $signed(s6_weight_q[CalAccW-1:HalfW]) * $signed({1'b0, s6_frac_low_q});
        s7_high_bot_q <= s6_weight_q[HalfW-1:0] * s6_frac_high_q;
        s7_high_top_q <= $signed(s6_weight_q[CalAccW-1:HalfW]) * $signed({1'b0, s6_frac_high_q});
      end
    end
  end

  // Sum the partials of both node weights
  // The bottom partials are unsigned, so they extend with zeros.
  assign low_wide = (NodeWideW'(s7_low_top_q) <<< HalfW) + $signed(NodeWideW'(s7_low_bot_q));
  assign high_wide = (NodeWideW'(s7_high_top_q) <<< HalfW) + $signed(NodeWideW'(s7_high_bot_q));

  // Drop the 10 fraction bits, which rounds down
  assign weight_low = low_wide[PdInterpW+:CalAccW];
  assign weight_high = high_wide[PdInterpW+:CalAccW];

  // Add to the pass sums, saturating the square sum
  assign sq_sum_next = {1'b0, sq_sum_q} + (SqSumW + 1)'(s6_sq_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_sum_q      <= '0;
      count_q       <= '0;
      slope_sum_q   <= '0;
      slope_count_q <= '0;
    end else if (clear_i) begin
      sq_sum_q      <= '0;
      count_q       <= '0;
      slope_sum_q   <= '0;
      slope_count_q <= '0;
    end else if (s6_valid_q && s6_counted_q) begin
      if (s6_adc_q) begin
        sq_sum_q <= sq_sum_next[SqSumW] ? '1 : sq_sum_next[SqSumW-1:0];
        if (count_q != '1) begin
          count_q <= count_q + CntW'(1);
        end
      end
      if (s6_nonneg_q) begin
        slope_sum_q <= slope_sum_q + SlopeSumW'(s6_slope_q);
        if (slope_count_q != '1) begin
          slope_count_q <= slope_count_q + CntW'(1);
        end
      end
    end
  end

  assign sq_sum_o = sq_sum_q;
  assign count_o = count_q;
  assign slope_sum_o = slope_sum_q;
  assign slope_count_o = slope_count_q;

  // Read, add and write back G[i] and G[i+1]
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_q             <= RmwIdle;
      rmw_index_q       <= '0;
      rmw_weight_q      <= '0;
      rmw_weight_high_q <= '0;
      rmw_sum_q         <= '0;
      node_valid_q      <= '0;
      read_valid_q      <= 1'b0;
    end else begin
      read_valid_q <= ram_req && !ram_we && node_valid_q[ram_addr];
      if (ram_req && ram_we) begin
        node_valid_q[ram_addr] <= 1'b1;
      end
      if (clear_i) begin
        node_valid_q <= '0;
      end
      unique case (rmw_q)
        RmwIdle: begin
          if (s7_bin_q) begin
            rmw_q             <= RmwReadLow;
            rmw_index_q       <= s7_index_q;
            rmw_weight_q      <= weight_low;
            rmw_weight_high_q <= weight_high;
          end
        end
        RmwReadLow:   rmw_q <= RmwReadHigh;
        RmwReadHigh: begin
          rmw_q        <= RmwWriteLow;
          rmw_sum_q    <= node_sum_sat;
          rmw_weight_q <= rmw_weight_high_q;
        end
        RmwWriteLow: begin
          rmw_q     <= RmwWriteHigh;
          rmw_sum_q <= node_sum_sat;
        end
        RmwWriteHigh: rmw_q <= RmwIdle;
        default:      rmw_q <= RmwIdle;
      endcase
    end
  end

  // Treat nodes not written in this pass as zero
  assign node_value = read_valid_q ? ram_rdata : '0;
  assign node_sum   = {node_value[CalAccW-1], node_value} + {rmw_weight_q[CalAccW-1], rmw_weight_q};

  always_comb begin
    node_sum_sat = node_sum[CalAccW-1:0];
    if (node_sum[CalAccW] != node_sum[CalAccW-1]) begin
      node_sum_sat = node_sum[CalAccW] ? AccMin : AccMax;
    end
  end

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = rmw_index_q;
    ram_wdata = rmw_sum_q;
    unique case (rmw_q)
      RmwReadLow: begin
        ram_req = 1'b1;
      end
      RmwReadHigh: begin
        ram_req  = 1'b1;
        ram_addr = rmw_index_q + PdIdxW'(1);
      end
      RmwWriteLow: begin
        ram_req = 1'b1;
        ram_we  = 1'b1;
      end
      RmwWriteHigh: begin
        ram_req  = 1'b1;
        ram_we   = 1'b1;
        ram_addr = rmw_index_q + PdIdxW'(1);
      end
      default: begin
        ram_req  = node_req_i;
        ram_addr = node_index_i;
      end
    endcase
  end

  imf_ram_sp #(
      .Depth(PdEntries),
      .Width(CalAccW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign node_data_o = node_value;

  assign busy_o = s0_valid_q | s1_valid_q | s2_valid_q | s3_valid_q | s4_valid_q | s5_valid_q
      | s6_valid_q | s7_bin_q | (rmw_q != RmwIdle);

  `IMF_ASSERT(RmwFreeForSample, s7_bin_q |-> rmw_q == RmwIdle)
  `IMF_ASSERT(NodeReadWhileIdle, node_req_i |-> rmw_q == RmwIdle)
  `IMF_ASSERT(SampleSpacing, sample_i |-> !s0_valid_q)
  `IMF_ASSERT(FirstHasNoError, sample_i && mon_i.accepted && mon_i.first |-> mon_i.slope_err == '0)
  `IMF_ASSERT(RefSettledForSample, s0_valid_q |-> !s1_valid_q)
  `IMF_ASSERT(RefIntervalAtMostFull, s1_valid_q && s1_in_ref_q |-> ref_count_d <= RefFull)
  `IMF_ASSERT(RefHeldAfterWindow, s1_valid_q && !s1_first_q && !s1_before_q |=> $stable(ref_q))
  `IMF_ASSERT(BinnedNodeInRange, rmw_q != RmwIdle |-> rmw_index_q != PdIdxW'(PdEntries - 1))

endmodule
