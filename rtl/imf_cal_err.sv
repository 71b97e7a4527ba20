// Calibration error front end

module imf_cal_err
  import imf_pkg::*;
#(
    parameter int unsigned ErrW = 20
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
    output logic                         count_add_o,
    output logic                         slope_add_o,
    output logic signed  [SlopeErrW-1:0] slope_err_o,
    output logic                         valid_o,
    output logic                         counted_o,
    output logic                         adc_o,
    output logic                         binned_o,
    output logic         [   PdIdxW-1:0] index_o,
    output logic         [PdInterpW-1:0] frac_o,
    output logic signed  [     ErrW-1:0] err_o,
    output logic         [     ErrW-2:0] mag_o,
    output logic         [  PdStepW-1:0] step_o
);

  `include "imf_assert.svh"

  // Pipeline
  localparam int unsigned Stages = 10;
  localparam int unsigned RefStage = 5;
  localparam int unsigned HalfW = 16;
  localparam int unsigned ByteW = 8;
  localparam int unsigned StepBytes = PdStepW / ByteW;

  // Index and position
  localparam int unsigned KmW = KW + 1;
  localparam int unsigned KmDigitW = KW / 2;
  localparam int unsigned PosPpW = KmDigitW + ByteW;
  localparam int unsigned PosByteW = KW + ByteW;
  localparam int unsigned PosPairW = KW + 2 * ByteW;
  localparam int unsigned PosMidW = PosPairW - HalfW;
  localparam int unsigned PosW = KW + PdStepW;
  localparam int unsigned PosTopW = PosW - PosPairW;
  localparam int unsigned PosKeepW = PosPairW - PdPosFracW + PdInterpW;
  localparam logic [PosW-1:0] PosLimit = PosW'(PdEntries - 1) << PdPosFracW;

  // Running error and reference
  localparam int unsigned SlopeTopW = SlopeErrW - HalfW;
  localparam int unsigned CorrTopW = MonCorrW - HalfW;
  localparam int unsigned RefShift = 5;
  localparam int unsigned RefCountW = RefShift + 1;
  localparam int unsigned RefSpan = 128;
  localparam logic [RefCountW-1:0] RefFull = RefCountW'(1) << RefShift;
  localparam int unsigned RefSumW = CalAccW + RefShift;
  localparam int unsigned RefLoW = RefSumW / 2;
  localparam int unsigned RefHiW = RefSumW - RefLoW;

  // (P - R - c) x scale, from the bytes of both
  localparam int unsigned DevBytes = CalAccW / ByteW;
  localparam int unsigned ScalePpW = 2 * ByteW + 1;
  localparam int unsigned ScaleByteW = ByteW + 1 + CalScaleW;
  localparam int unsigned ScalePairW = ScaleByteW + ByteW;
  localparam logic signed [ErrW-1:0] ErrMax = {1'b0, {(ErrW - 1) {1'b1}}};
  localparam logic signed [ErrW-1:0] ErrMin = -ErrMax;

  // |e|
  localparam int unsigned MagW2 = ErrW - 1;

  // A stage holds a sample, and the sample counts for the pass
  logic taken;
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] counted_q;

  // Stage 0, capture
  logic signed [KmW-1:0] km;
  logic s0_first_q;
  logic s0_adc_q;
  logic signed [SlopeErrW-1:0] s0_slope_q;
  logic [PdStepW-1:0] s0_step_q;
  logic signed [KmW-1:0] s0_km_q;
  logic s0_nonneg;
  logic s0_before;
  logic s0_in_ref;

  // Stage 1, lower half of P, products of the digits of k_m and the bytes of the step
  logic [HalfW-1:0] phase_lo_q;
  logic [HalfW:0] phase_lo_d;
  logic s1_first_q;
  logic s1_before_q;
  logic s1_in_ref_q;
  logic s1_nonneg_q;
  logic s1_adc_q;
  logic s1_phase_carry_q;
  logic signed [SlopeTopW-1:0] s1_slope_top_q;
  logic signed [MonCorrW-1:0] s1_corr_q;
  logic [1:0][StepBytes-1:0][PosPpW-1:0] s1_pos_pp_q;

  // Stage 2, upper half of P, lower half of P - R - c, k_m x step per byte of the step
  logic [HalfW-1:0] phase_hi_q;
  logic [HalfW-1:0] phase_hi_d;
  logic signed [CalAccW-1:0] phase_err;
  logic [HalfW-1:0] ref_inv;
  logic [HalfW-1:0] corr_inv;
  logic [HalfW+1:0] dev_lo;
  logic s2_first_q;
  logic s2_before_q;
  logic s2_in_ref_q;
  logic s2_nonneg_q;
  logic s2_adc_q;
  logic [HalfW-1:0] s2_dev_lo_q;
  logic [1:0] s2_dev_carry_q;
  logic signed [CorrTopW-1:0] s2_corr_top_q;
  logic [StepBytes-1:0][PosByteW-1:0] s2_pos_byte_q;

  // Stage 3, P - R - c, lower half of the interval sum, k_m x step per half of the step
  logic [HalfW-1:0] ref_hi_inv;
  logic [HalfW-1:0] corr_hi_inv;
  logic [HalfW-1:0] dev_hi;
  logic [RefSumW-1:0] phase_wide;
  logic [RefLoW-1:0] ref_lo_q;
  logic [RefLoW:0] ref_lo_d;
  logic [RefCountW-1:0] ref_count_q;
  logic s3_first_q;
  logic s3_before_q;
  logic s3_in_ref_q;
  logic s3_nonneg_q;
  logic s3_adc_q;
  logic s3_ref_carry_q;
  logic signed [CalAccW-1:0] s3_dev_q;
  logic [PosPairW-1:0] s3_pos_lo_q;
  logic [PosPairW-1:0] s3_pos_hi_q;

  // Stage 4, products of the bytes of P - R - c and of the scale, upper half of the
  // interval sum, lower half of the position
  logic [RefHiW-1:0] ref_hi_q;
  logic [RefHiW-1:0] ref_hi_d;
  logic [PosMidW:0] pos_mid;
  logic s4_first_q;
  logic s4_before_q;
  logic s4_in_ref_q;
  logic s4_nonneg_q;
  logic s4_adc_q;
  logic signed [ScalePpW-1:0] s4_scale_pp_q[DevBytes][2];
  logic [PosKeepW-1:0] s4_pos_q;
  logic s4_pos_carry_q;
  logic [PosTopW-1:0] s4_pos_top_q;
  logic signed [ByteW:0] dev_byte[DevBytes];
  logic signed [ByteW:0] scale_byte[2];

  // Reference from the interval before the window
  logic [RefSumW-1:0] ref_sum;
  logic signed [CalAccW-1:0] ref_q;

  // Stage 5, (P - R - c) x scale per byte of P - R - c, node and fraction
  logic [PosW-1:0] pos;
  logic s5_adc_q;
  logic s5_binned_q;
  logic [PdIdxW-1:0] s5_index_q;
  logic [PdInterpW-1:0] s5_frac_q;
  logic signed [ScaleByteW-1:0] s5_scale_byte_q[DevBytes];

  // Stage 6, (P - R - c) x scale per half of P - R - c
  logic s6_adc_q;
  logic s6_binned_q;
  logic [PdIdxW-1:0] s6_index_q;
  logic [PdInterpW-1:0] s6_frac_q;
  logic signed [ScalePairW-1:0] s6_scale_lo_q;
  logic signed [ScalePairW-1:0] s6_scale_hi_q;

  // Stage 7, lower half of e before saturation
  logic [HalfW:0] err_lo;
  logic s7_adc_q;
  logic s7_binned_q;
  logic [PdIdxW-1:0] s7_index_q;
  logic [PdInterpW-1:0] s7_frac_q;
  logic [HalfW-1:0] s7_err_lo_q;
  logic s7_err_carry_q;
  logic s7_scale_lo_neg_q;
  logic [HalfW-1:0] s7_scale_hi_q;

  // Stage 8, e before saturation
  logic s8_adc_q;
  logic s8_binned_q;
  logic [PdIdxW-1:0] s8_index_q;
  logic [PdInterpW-1:0] s8_frac_q;
  logic signed [CalAccW-1:0] s8_err_q;

  // Stage 9, saturated e and |e|
  logic err_high;
  logic err_low;
  logic [MagW2-1:0] err_abs;
  logic s9_adc_q;
  logic s9_binned_q;
  logic [PdIdxW-1:0] s9_index_q;
  logic [PdInterpW-1:0] s9_frac_q;
  logic signed [ErrW-1:0] s9_err_q;
  logic [MagW2-1:0] s9_mag_q;
  logic [PdStepW-1:0] s9_step_q;

  // Keep the fields and the product bits that the error does not use
  logic unused_bits;
  assign unused_bits = ^{mon_i.ended, mon_i.phase, mon_i.mag, mon_i.profile, mon_i.chirp,
                         s3_pos_lo_q[PdPosFracW-PdInterpW-1:0], ref_sum[RefShift-1:0],
                         s6_scale_lo_q[HalfW-1:0], s6_scale_hi_q[ScalePairW-1]};

  // Move the flags along, and drop the samples in flight from the pass on a clear
  assign taken = sample_i && mon_i.accepted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      counted_q <= '0;
    end else begin
      valid_q   <= {valid_q[Stages-2:0], taken};
      counted_q <= {counted_q[Stages-2:0], taken && counted_i} & {Stages{!clear_i}};
    end
  end

  // Capture accepted samples with their measured index
  // The position's products take the step from a copy of their own, so that no register
  // drives all the products of the step.
  assign km = KmW'(mon_i.k) - KmW'(latency_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_first_q <= 1'b0;
      s0_adc_q   <= 1'b0;
      s0_slope_q <= '0;
      s0_step_q  <= '0;
      s0_km_q    <= '0;
    end else if (sample_i) begin
      s0_first_q <= mon_i.first;
      s0_adc_q   <= mon_i.adc;
      s0_slope_q <= mon_i.slope_err;
      s0_step_q  <= step_i;
      s0_km_q    <= km;
    end
  end

  // Place the sample against the window and the reference interval
  assign s0_nonneg  = !s0_km_q[KmW-1];
  assign s0_before  = s0_km_q < -$signed(KmW'(advance_i));
  assign s0_in_ref  = s0_km_q >= -$signed(KmW'(advance_i)) - $signed(KmW'(RefSpan));

  // Running error from the chirp's first accepted sample, lower half
  // P is zero at the first sample, and so is its e_s.
  assign phase_lo_d = s0_first_q ? '0 : {1'b0, phase_lo_q} + {1'b0, s0_slope_q[HalfW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_lo_q       <= '0;
      s1_first_q       <= 1'b0;
      s1_before_q      <= 1'b0;
      s1_in_ref_q      <= 1'b0;
      s1_nonneg_q      <= 1'b0;
      s1_adc_q         <= 1'b0;
      s1_phase_carry_q <= 1'b0;
      s1_slope_top_q   <= '0;
      s1_corr_q        <= '0;
      s1_pos_pp_q      <= '0;
    end else if (valid_q[0]) begin
      phase_lo_q       <= phase_lo_d[HalfW-1:0];
      s1_first_q       <= s0_first_q;
      s1_before_q      <= s0_before;
      s1_in_ref_q      <= s0_before && s0_in_ref;
      s1_nonneg_q      <= s0_nonneg;
      s1_adc_q         <= s0_adc_q;
      s1_phase_carry_q <= phase_lo_d[HalfW];
      s1_slope_top_q   <= s0_slope_q[SlopeErrW-1:HalfW];
      s1_corr_q        <= s0_nonneg ? corr_i : '0;
      for (int d = 0; d < 2; d++) begin
        for (int b = 0; b < StepBytes; b++) begin
          s1_pos_pp_q[d][b] <= s0_km_q[d*KmDigitW+:KmDigitW] * s0_step_q[b*ByteW+:ByteW];
        end
      end
    end
  end

  // Upper half of P
  assign phase_hi_d = s1_first_q ? '0 :
      phase_hi_q + HalfW'(s1_slope_top_q) + HalfW'(s1_phase_carry_q);

  // Form P - R - c from the new P, as P + ~R + ~c + 2, lower half first
  // At the first sample R still holds the last chirp's value, which counts as zero.
  assign phase_err = {phase_hi_q, phase_lo_q};
  assign ref_inv = ~(s1_first_q ? '0 : ref_q[HalfW-1:0]);
  assign corr_inv = ~s1_corr_q[HalfW-1:0];
  assign dev_lo = (HalfW + 2)'(phase_lo_q) + (HalfW + 2)'(ref_inv) + (HalfW + 2)'(corr_inv)
      + (HalfW + 2)'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_hi_q     <= '0;
      s2_first_q     <= 1'b0;
      s2_before_q    <= 1'b0;
      s2_in_ref_q    <= 1'b0;
      s2_nonneg_q    <= 1'b0;
      s2_adc_q       <= 1'b0;
      s2_dev_lo_q    <= '0;
      s2_dev_carry_q <= '0;
      s2_corr_top_q  <= '0;
      s2_pos_byte_q  <= '0;
    end else if (valid_q[1]) begin
      phase_hi_q     <= phase_hi_d;
      s2_first_q     <= s1_first_q;
      s2_before_q    <= s1_before_q;
      s2_in_ref_q    <= s1_in_ref_q;
      s2_nonneg_q    <= s1_nonneg_q;
      s2_adc_q       <= s1_adc_q;
      s2_dev_lo_q    <= dev_lo[HalfW-1:0];
      s2_dev_carry_q <= dev_lo[HalfW+1:HalfW];
      s2_corr_top_q  <= s1_corr_q[MonCorrW-1:HalfW];
      for (int b = 0; b < StepBytes; b++) begin
        s2_pos_byte_q[b] <= PosByteW'(s1_pos_pp_q[0][b]) + (PosByteW'(s1_pos_pp_q[1][b]) << KmDigitW);
      end
    end
  end

  // Finish P - R - c, zero before the window
  assign ref_hi_inv = ~(s2_first_q ? '0 : ref_q[CalAccW-1:HalfW]);
  assign corr_hi_inv = ~HalfW'(s2_corr_top_q);
  assign dev_hi = phase_hi_q + ref_hi_inv + corr_hi_inv + HalfW'(s2_dev_carry_q);

  // Sum P over the interval's samples, lower half, and count them
  assign phase_wide = RefSumW'(phase_err);
  assign ref_lo_d = (s2_first_q ? '0 : {1'b0, ref_lo_q})
      + (s2_in_ref_q ? {1'b0, phase_wide[RefLoW-1:0]} : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_lo_q       <= '0;
      ref_count_q    <= '0;
      s3_first_q     <= 1'b0;
      s3_before_q    <= 1'b0;
      s3_in_ref_q    <= 1'b0;
      s3_nonneg_q    <= 1'b0;
      s3_adc_q       <= 1'b0;
      s3_ref_carry_q <= 1'b0;
      s3_dev_q       <= '0;
      s3_pos_lo_q    <= '0;
      s3_pos_hi_q    <= '0;
    end else if (valid_q[2]) begin
      ref_lo_q       <= ref_lo_d[RefLoW-1:0];
      ref_count_q    <= (s2_first_q ? '0 : ref_count_q) + RefCountW'(s2_in_ref_q);
      s3_first_q     <= s2_first_q;
      s3_before_q    <= s2_before_q;
      s3_in_ref_q    <= s2_in_ref_q;
      s3_nonneg_q    <= s2_nonneg_q;
      s3_adc_q       <= s2_adc_q;
      s3_ref_carry_q <= ref_lo_d[RefLoW];
      s3_dev_q       <= s2_before_q ? '0 : {dev_hi, s2_dev_lo_q};
      s3_pos_lo_q    <= PosPairW'(s2_pos_byte_q[0]) + (PosPairW'(s2_pos_byte_q[1]) << ByteW);
      s3_pos_hi_q    <= PosPairW'(s2_pos_byte_q[2]) + (PosPairW'(s2_pos_byte_q[3]) << ByteW);
    end
  end

  // Upper half of the interval sum
  assign ref_hi_d = (s3_first_q ? '0 : ref_hi_q) + (s3_in_ref_q ? phase_wide[RefSumW-1:RefLoW] : '0)
      + RefHiW'(s3_ref_carry_q);

  // Add the halves of the position, lower part
  assign pos_mid = (PosMidW + 1)'(s3_pos_lo_q[PosPairW-1:HalfW])
      + (PosMidW + 1)'(s3_pos_hi_q[PosMidW-1:0]);

  // Multiply the bytes of P - R - c by the bytes of the scale, the top bytes signed
  always_comb begin
    for (int d = 0; d < DevBytes; d++) begin
      dev_byte[d] = {d == DevBytes - 1 && s3_dev_q[d*ByteW+ByteW-1], s3_dev_q[d*ByteW+:ByteW]};
    end
    scale_byte[0] = {1'b0, scale_i[ByteW-1:0]};
    scale_byte[1] = {scale_i[CalScaleW-1], scale_i[CalScaleW-1:ByteW]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_hi_q       <= '0;
      s4_first_q     <= 1'b0;
      s4_before_q    <= 1'b0;
      s4_in_ref_q    <= 1'b0;
      s4_nonneg_q    <= 1'b0;
      s4_adc_q       <= 1'b0;
      s4_scale_pp_q  <= '{default: '0};
      s4_pos_q       <= '0;
      s4_pos_carry_q <= 1'b0;
      s4_pos_top_q   <= '0;
    end else if (valid_q[3]) begin
      ref_hi_q    <= ref_hi_d;
      s4_first_q  <= s3_first_q;
      s4_before_q <= s3_before_q;
      s4_in_ref_q <= s3_in_ref_q;
      s4_nonneg_q <= s3_nonneg_q;
      s4_adc_q    <= s3_adc_q;
      for (int d = 0; d < DevBytes; d++) begin
        for (int h = 0; h < 2; h++) begin
          s4_scale_pp_q[d][h] <= dev_byte[d] * scale_byte[h];
        end
      end
      s4_pos_q       <= {pos_mid[PosMidW-1:0], s3_pos_lo_q[HalfW-1:PdPosFracW-PdInterpW]};
      s4_pos_carry_q <= pos_mid[PosMidW];
      s4_pos_top_q   <= s3_pos_hi_q[PosPairW-1:PosMidW];
    end
  end

  // The mean of the interval once all 32 samples are in, else the last P before the window
  // The interval ends at the window and holds at most 32 samples, so its 32nd is the last
  // sample before the window. The reference is loaded RefStage clocks after the sample's
  // capture, long before the next sample forms P - R - c.
  assign ref_sum = {ref_hi_q, ref_lo_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q <= '0;
    end else if (valid_q[4]) begin
      if (s4_first_q) begin
        ref_q <= '0;
      end
      if (s4_before_q) begin
        if (s4_in_ref_q && (ref_count_q == RefFull)) begin
          ref_q <= ref_sum[RefSumW-1:RefShift];
        end else begin
          ref_q <= phase_err;
        end
      end
    end
  end

  // Finish the position and find the node
  assign pos = {s4_pos_top_q + PosTopW'(s4_pos_carry_q), s4_pos_q, (PdPosFracW - PdInterpW)'(0)};

  // Add the scale products of each byte of P - R - c
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_adc_q        <= 1'b0;
      s5_binned_q     <= 1'b0;
      s5_index_q      <= '0;
      s5_frac_q       <= '0;
      s5_scale_byte_q <= '{default: '0};
    end else if (valid_q[4]) begin
      s5_adc_q    <= s4_adc_q;
      s5_binned_q <= s4_nonneg_q && (pos < PosLimit);
      s5_index_q  <= pos[PdPosFracW+:PdIdxW];
      s5_frac_q   <= pos[PdPosFracW-1-:PdInterpW];
      for (int d = 0; d < DevBytes; d++) begin
        s5_scale_byte_q[d] <= ScaleByteW'(s4_scale_pp_q[d][0])
            + (ScaleByteW'(s4_scale_pp_q[d][1]) <<< ByteW);
      end
    end
  end

  // Pair the bytes into the halves of P - R - c times the scale
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_adc_q      <= 1'b0;
      s6_binned_q   <= 1'b0;
      s6_index_q    <= '0;
      s6_frac_q     <= '0;
      s6_scale_lo_q <= '0;
      s6_scale_hi_q <= '0;
    end else if (valid_q[5]) begin
      s6_adc_q <= s5_adc_q;
      s6_binned_q <= s5_binned_q;
      s6_index_q <= s5_index_q;
      s6_frac_q <= s5_frac_q;
      s6_scale_lo_q <= ScalePairW'(s5_scale_byte_q[0])
          + (ScalePairW'(s5_scale_byte_q[1]) <<< ByteW);
      s6_scale_hi_q <= ScalePairW'(s5_scale_byte_q[2])
          + (ScalePairW'(s5_scale_byte_q[3]) <<< ByteW);
    end
  end

  // e = floor(lo / 2^16) + hi, the bits 47:16 of the product, lower half first
  assign err_lo = (HalfW + 1)'(s6_scale_lo_q[2*HalfW-1:HalfW])
      + (HalfW + 1)'(s6_scale_hi_q[HalfW-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_adc_q          <= 1'b0;
      s7_binned_q       <= 1'b0;
      s7_index_q        <= '0;
      s7_frac_q         <= '0;
      s7_err_lo_q       <= '0;
      s7_err_carry_q    <= 1'b0;
      s7_scale_lo_neg_q <= 1'b0;
      s7_scale_hi_q     <= '0;
    end else if (valid_q[6]) begin
      s7_adc_q          <= s6_adc_q;
      s7_binned_q       <= s6_binned_q;
      s7_index_q        <= s6_index_q;
      s7_frac_q         <= s6_frac_q;
      s7_err_lo_q       <= err_lo[HalfW-1:0];
      s7_err_carry_q    <= err_lo[HalfW];
      s7_scale_lo_neg_q <= s6_scale_lo_q[ScalePairW-1];
      s7_scale_hi_q     <= s6_scale_hi_q[2*HalfW-1:HalfW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_adc_q    <= 1'b0;
      s8_binned_q <= 1'b0;
      s8_index_q  <= '0;
      s8_frac_q   <= '0;
      s8_err_q    <= '0;
    end else if (valid_q[7]) begin
      s8_adc_q <= s7_adc_q;
      s8_binned_q <= s7_binned_q;
      s8_index_q <= s7_index_q;
      s8_frac_q <= s7_frac_q;
      s8_err_q <= {
        s7_scale_hi_q + {HalfW{s7_scale_lo_neg_q}} + HalfW'(s7_err_carry_q), s7_err_lo_q
      };
    end
  end

  // Saturate e to the datapath width, and take |e| beside it
  // The weight's products take the step from a copy of their own, loaded with the sample.
  assign err_high = s8_err_q > CalAccW'(ErrMax);
  assign err_low  = s8_err_q < CalAccW'(ErrMin);
  assign err_abs  = s8_err_q[ErrW-1] ? MagW2'(-s8_err_q[ErrW-1:0]) : s8_err_q[MagW2-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s9_adc_q    <= 1'b0;
      s9_binned_q <= 1'b0;
      s9_index_q  <= '0;
      s9_frac_q   <= '0;
      s9_err_q    <= '0;
      s9_mag_q    <= '0;
      s9_step_q   <= '0;
    end else if (valid_q[8]) begin
      s9_adc_q    <= s8_adc_q;
      s9_binned_q <= s8_binned_q;
      s9_index_q  <= s8_index_q;
      s9_frac_q   <= s8_frac_q;
      s9_step_q   <= step_i;
      if (err_high) begin
        s9_err_q <= ErrMax;
        s9_mag_q <= ErrMax[MagW2-1:0];
      end else if (err_low) begin
        s9_err_q <= ErrMin;
        s9_mag_q <= ErrMax[MagW2-1:0];
      end else begin
        s9_err_q <= s8_err_q[ErrW-1:0];
        s9_mag_q <= err_abs;
      end
    end
  end

  // Hand over the sums' addends and the stage 9 sample
  assign count_add_o = counted_q[0] && s0_adc_q;
  assign slope_add_o = counted_q[0] && s0_nonneg;
  assign slope_err_o = s0_slope_q;
  assign valid_o = valid_q[Stages-1];
  assign counted_o = counted_q[Stages-1];
  assign adc_o = s9_adc_q;
  assign binned_o = s9_binned_q;
  assign index_o = s9_index_q;
  assign frac_o = s9_frac_q;
  assign err_o = s9_err_q;
  assign mag_o = s9_mag_q;
  assign step_o = s9_step_q;
  assign busy_o = |counted_q;

  `IMF_ASSERT(CountedIsValid, (counted_q & ~valid_q) == '0)
  `IMF_ASSERT(SampleSpacing, sample_i |-> valid_q == '0 && !$past(valid_q[Stages-1]))
  `IMF_ASSERT(FirstHasNoError, sample_i && mon_i.accepted && mon_i.first |-> mon_i.slope_err == '0)
  `IMF_ASSERT(RefSettledForSample, valid_q[0] |-> valid_q[RefStage:1] == '0)
  `IMF_ASSERT(RefIntervalAtMostFull, ref_count_q <= RefFull)
  `IMF_ASSERT(RefHeldAfterWindow, valid_q[4] && !s4_first_q && !s4_before_q |=> $stable(ref_q))

endmodule
