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

  // Pipeline
  // Samples come at least 12 clocks apart, so stages cost no throughput. Products are formed
  // from digits of at most 10 bits and summed over the following stages, and a sum wider than
  // about 26 bits takes two stages, the slope sum three, each part keeping its carry for the
  // next. The error front end holds stages 0 to 9, and these are stages 10 to 19.
  localparam int unsigned Stages = 10;
  localparam int unsigned BinStage = Stages - 1;
  localparam int unsigned HalfW = 16;
  localparam int unsigned ByteW = 8;
  localparam int unsigned StepBytes = PdStepW / ByteW;

  // Running error
  localparam int unsigned SlopeTopW = SlopeErrW - HalfW;

  // e^2, from two digits of |e|
  localparam int unsigned MagW2 = ErrW - 1;
  localparam int unsigned MagLoW = MagW2 - MagW2 / 2;
  localparam int unsigned MagHiW = MagW2 / 2;
  localparam int unsigned SqW = 2 * MagW2;
  localparam int unsigned SqLoW = SqSumW / 2;
  localparam int unsigned SqHiW = SqSumW - SqLoW;

  // e x step, from two digits of e and the bytes of the step
  localparam int unsigned ErrDigitW = ErrW / 2;
  localparam int unsigned WeightPpW = ErrDigitW + ByteW + 1;
  localparam int unsigned WeightByteW = ErrW + ByteW;
  localparam int unsigned WeightPairW = ErrW + HalfW;
  localparam int unsigned WeightShift = 21;
  localparam int unsigned WeightMidW = WeightPairW - HalfW;
  localparam int unsigned WeightLowW = WeightPairW - WeightShift;
  localparam int unsigned WeightTopW = CalAccW - WeightLowW;
  localparam int unsigned WeightHiTopW = WeightPairW - WeightMidW;

  // w x f, from the bytes of w
  localparam int unsigned WBytes = CalAccW / ByteW;
  localparam int unsigned NodePpW = ByteW + PdInterpW + 1;
  localparam int unsigned NodeHalfW = HalfW + PdInterpW + 1;
  localparam int unsigned NodeTopW = CalAccW + PdInterpW - 2 * HalfW;
  localparam int unsigned NodeLowW = HalfW - PdInterpW;

  // Accumulator
  localparam int unsigned SlopeHiW = SlopeSumW - 2 * HalfW;
  localparam int unsigned AccTopW = CalAccW - HalfW;
  localparam logic signed [CalAccW-1:0] AccMax = {1'b0, {(CalAccW - 1) {1'b1}}};
  localparam logic signed [CalAccW-1:0] AccMin = {1'b1, {(CalAccW - 1) {1'b0}}};

  typedef enum logic [2:0] {
    RmwIdle,
    RmwReadLow,
    RmwReadHigh,
    RmwSumLow,
    RmwSumHigh,
    RmwWriteLow,
    RmwWriteHigh
  } rmw_e;

  // A stage holds a sample, and the sample counts for the pass
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] counted_q;

  // Stage 9, from the error front end
  logic front_busy;
  logic count_add;
  logic slope_add;
  logic signed [SlopeErrW-1:0] slope_err;
  logic s9_valid;
  logic s9_counted;
  logic s9_adc_q;
  logic s9_binned_q;
  logic [PdIdxW-1:0] s9_index_q;
  logic [PdInterpW-1:0] s9_frac_q;
  logic signed [ErrW-1:0] s9_err_q;
  logic [MagW2-1:0] s9_mag_q;
  logic [PdStepW-1:0] s9_step_q;

  // Stage 10, products of the digits of |e|, and of the digits of e and the bytes of the step
  logic signed [ErrDigitW:0] err_digit[2];
  logic signed [ByteW:0] step_byte[StepBytes];
  logic s10_adc_q;
  logic s10_binned_q;
  logic [PdIdxW-1:0] s10_index_q;
  logic [PdInterpW-1:0] s10_frac_q;
  logic [2*MagLoW-1:0] s10_sq_ll_q;
  logic [MagLoW+MagHiW-1:0] s10_sq_hl_q;
  logic [2*MagHiW-1:0] s10_sq_hh_q;
  logic signed [WeightPpW-1:0] s10_weight_pp_q[2][StepBytes];

  // Stage 11, e x step per byte of the step
  logic [SqW-1:0] sq_parts;
  logic [SqW-1:0] sq_cross;
  logic s11_binned_q;
  logic [PdIdxW-1:0] s11_index_q;
  logic [PdInterpW-1:0] s11_frac_q;
  logic signed [WeightByteW-1:0] s11_weight_byte_q[StepBytes];

  // Stage 12, e x step per half of the step
  logic s12_binned_q;
  logic [PdIdxW-1:0] s12_index_q;
  logic [PdInterpW-1:0] s12_frac_q;
  logic signed [WeightPairW-1:0] s12_weight_lo_q;
  logic signed [WeightPairW-1:0] s12_weight_hi_q;

  // Stage 13, lower part of w
  logic [WeightMidW:0] weight_mid;
  logic s13_binned_q;
  logic [PdIdxW-1:0] s13_index_q;
  logic [PdInterpW-1:0] s13_frac_q;
  logic [WeightLowW-1:0] s13_weight_lo_q;
  logic s13_weight_carry_q;
  logic s13_weight_lo_neg_q;
  logic signed [WeightHiTopW-1:0] s13_weight_top_q;

  // Stage 14, w = floor(e x step / 2^21)
  logic signed [WeightTopW-1:0] weight_top;
  logic s14_binned_q;
  logic [PdIdxW-1:0] s14_index_q;
  logic [PdInterpW-1:0] s14_frac_q;
  logic signed [CalAccW-1:0] s14_weight_q;

  // Stage 15, products of the bytes of w and f
  logic signed [ByteW:0] weight_byte[WBytes];
  logic s15_binned_q;
  logic [PdIdxW-1:0] s15_index_q;
  logic signed [CalAccW-1:0] s15_weight_q;
  logic signed [NodePpW-1:0] s15_node_pp_q[WBytes];

  // Stage 16, w x f per half of w
  logic s16_binned_q;
  logic [PdIdxW-1:0] s16_index_q;
  logic signed [CalAccW-1:0] s16_weight_q;
  logic [NodeHalfW-1:0] s16_bot_q;
  logic signed [NodeHalfW-1:0] s16_top_q;

  // Stage 17, lower part of v = w x f
  logic [HalfW:0] node_mid;
  logic s17_binned_q;
  logic [PdIdxW-1:0] s17_index_q;
  logic signed [CalAccW-1:0] s17_weight_q;
  logic [HalfW-1:0] s17_mid_q;
  logic [NodeLowW-1:0] s17_low_q;
  logic s17_rem_q;
  logic s17_carry_q;
  logic [NodeTopW-1:0] s17_top_q;

  // Stage 18, floor(v / 2^10) and the lower half of the other node's weight
  logic signed [CalAccW-1:0] node_high;
  logic [HalfW-1:0] node_high_inv;
  logic [HalfW:0] node_low_lo;
  logic s18_binned_q;
  logic [PdIdxW-1:0] s18_index_q;
  logic signed [CalAccW-1:0] s18_high_q;
  logic [HalfW-1:0] s18_low_lo_q;
  logic s18_low_carry_q;
  logic [AccTopW-1:0] s18_weight_top_q;

  // Stage 19, both node weights
  logic signed [CalAccW-1:0] node_low;
  logic s19_binned_q;
  logic [PdIdxW-1:0] s19_index_q;
  logic signed [CalAccW-1:0] s19_low_q;
  logic signed [CalAccW-1:0] s19_high_q;

  // Sums, cleared one clock after clear_i, when no sample that counts is left in flight
  logic clear_q;
  logic [SqLoW+1:0] sq_lo_d;
  logic [SqHiW+1:0] sq_hi_d;
  logic [HalfW:0] slope_lo_d;
  logic [HalfW:0] slope_mid_d;
  logic [CntW-1:0] count_q;
  logic [CntW-1:0] slope_count_q;
  logic signed [SlopeErrW-1:0] slope_add_q;
  logic [HalfW-1:0] slope_lo_q;
  logic slope_lo_carry_q;
  logic signed [SlopeTopW-1:0] slope_mid_add_q;
  logic [HalfW-1:0] slope_mid_q;
  logic slope_mid_carry_q;
  logic slope_neg_q;
  logic [SlopeHiW-1:0] slope_hi_q;
  logic [SqW-1:0] sq_parts_q;
  logic [SqW-1:0] sq_cross_q;
  logic [SqLoW-1:0] sq_lo_q;
  logic [1:0] sq_carry_q;
  logic [SqHiW-1:0] sq_hi_add_q;
  logic [SqHiW-1:0] sq_hi_q;

  // Accumulator RAM and read-modify-write
  rmw_e rmw_q;
  logic [PdIdxW-1:0] rmw_index_q;
  logic signed [CalAccW-1:0] rmw_weight_q;
  logic signed [CalAccW-1:0] rmw_weight_high_q;
  logic signed [CalAccW-1:0] rmw_node_q;
  logic [HalfW:0] rmw_lo;
  logic [HalfW-1:0] rmw_lo_q;
  logic rmw_carry_q;
  logic signed [AccTopW-1:0] rmw_node_top_q;
  logic signed [AccTopW-1:0] rmw_weight_top_q;
  logic signed [AccTopW:0] rmw_top;
  logic signed [CalAccW-1:0] rmw_sum_q;
  logic [PdEntries-1:0] node_valid_q;
  logic read_valid_q;
  logic ram_req;
  logic ram_we;
  logic [PdIdxW-1:0] ram_addr;
  logic signed [CalAccW-1:0] ram_wdata;
  logic signed [CalAccW-1:0] ram_rdata;
  logic signed [CalAccW-1:0] node_value;

  // Keep the product bits that binning does not use
  logic unused_bits;
  assign unused_bits = ^{s12_weight_lo_q[HalfW-1:0], weight_mid[WeightShift-HalfW-1:0],
                         s16_top_q[NodeHalfW-1]};

  // Form P - R - c and e
  imf_cal_err #(
      .ErrW(ErrW)
  ) u_err (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sample_i   (sample_i),
      .mon_i      (mon_i),
      .counted_i  (counted_i),
      .advance_i  (advance_i),
      .latency_i  (latency_i),
      .corr_i     (corr_i),
      .scale_i    (scale_i),
      .step_i     (step_i),
      .clear_i    (clear_i),
      .busy_o     (front_busy),
      .count_add_o(count_add),
      .slope_add_o(slope_add),
      .slope_err_o(slope_err),
      .valid_o    (s9_valid),
      .counted_o  (s9_counted),
      .adc_o      (s9_adc_q),
      .binned_o   (s9_binned_q),
      .index_o    (s9_index_q),
      .frac_o     (s9_frac_q),
      .err_o      (s9_err_q),
      .mag_o      (s9_mag_q),
      .step_o     (s9_step_q)
  );

  // Move the flags along, and drop the samples in flight from the pass on a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      counted_q <= '0;
      clear_q   <= 1'b0;
    end else begin
      valid_q   <= {valid_q[Stages-2:0], s9_valid};
      counted_q <= {counted_q[Stages-2:0], s9_counted} & {Stages{!clear_i}};
      clear_q   <= clear_i;
    end
  end

  // Square the digits of |e|, and multiply the digits of e, the upper one signed, by the bytes
  // of the step
  always_comb begin
    err_digit[0] = {1'b0, s9_err_q[ErrDigitW-1:0]};
    err_digit[1] = {s9_err_q[ErrW-1], s9_err_q[ErrW-1:ErrDigitW]};
    for (int b = 0; b < StepBytes; b++) begin
      step_byte[b] = {1'b0, s9_step_q[b*ByteW+:ByteW]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s10_adc_q       <= 1'b0;
      s10_binned_q    <= 1'b0;
      s10_index_q     <= '0;
      s10_frac_q      <= '0;
      s10_sq_ll_q     <= '0;
      s10_sq_hl_q     <= '0;
      s10_sq_hh_q     <= '0;
      s10_weight_pp_q <= '{default: '0};
    end else if (s9_valid) begin
      s10_adc_q    <= s9_adc_q;
      s10_binned_q <= s9_binned_q;
      s10_index_q  <= s9_index_q;
      s10_frac_q   <= s9_frac_q;
      s10_sq_ll_q  <= s9_mag_q[MagLoW-1:0] * s9_mag_q[MagLoW-1:0];
      s10_sq_hl_q  <= s9_mag_q[MagW2-1:MagLoW] * s9_mag_q[MagLoW-1:0];
      s10_sq_hh_q  <= s9_mag_q[MagW2-1:MagLoW] * s9_mag_q[MagW2-1:MagLoW];
      for (int d = 0; d < 2; d++) begin
        for (int b = 0; b < StepBytes; b++) begin
          s10_weight_pp_q[d][b] <= err_digit[d] * step_byte[b];
        end
      end
    end
  end

  // e^2 = hh x 2^20 + hl x 2^11 + ll, with the squares hh and ll side by side
  assign sq_parts = {s10_sq_hh_q, s10_sq_ll_q};
  assign sq_cross = SqW'(s10_sq_hl_q) << (MagLoW + 1);

  // Add the step products of each byte of the step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s11_binned_q      <= 1'b0;
      s11_index_q       <= '0;
      s11_frac_q        <= '0;
      s11_weight_byte_q <= '{default: '0};
    end else if (valid_q[0]) begin
      s11_binned_q <= s10_binned_q;
      s11_index_q  <= s10_index_q;
      s11_frac_q   <= s10_frac_q;
      for (int b = 0; b < StepBytes; b++) begin
        s11_weight_byte_q[b] <= WeightByteW'(s10_weight_pp_q[0][b])
            + (WeightByteW'(s10_weight_pp_q[1][b]) <<< ErrDigitW);
      end
    end
  end

  // Pair the bytes into e x step_lo and e x step_hi
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s12_binned_q    <= 1'b0;
      s12_index_q     <= '0;
      s12_frac_q      <= '0;
      s12_weight_lo_q <= '0;
      s12_weight_hi_q <= '0;
    end else if (valid_q[1]) begin
      s12_binned_q <= s11_binned_q;
      s12_index_q <= s11_index_q;
      s12_frac_q <= s11_frac_q;
      s12_weight_lo_q <= WeightPairW'(s11_weight_byte_q[0])
          + (WeightPairW'(s11_weight_byte_q[1]) <<< ByteW);
      s12_weight_hi_q <= WeightPairW'(s11_weight_byte_q[2])
          + (WeightPairW'(s11_weight_byte_q[3]) <<< ByteW);
    end
  end

  // Add e x step_lo and e x step_hi x 2^16, lower part
  assign weight_mid = (WeightMidW + 1)'(s12_weight_lo_q[WeightPairW-1:HalfW])
      + (WeightMidW + 1)'(s12_weight_hi_q[WeightMidW-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s13_binned_q        <= 1'b0;
      s13_index_q         <= '0;
      s13_frac_q          <= '0;
      s13_weight_lo_q     <= '0;
      s13_weight_carry_q  <= 1'b0;
      s13_weight_lo_neg_q <= 1'b0;
      s13_weight_top_q    <= '0;
    end else if (valid_q[2]) begin
      s13_binned_q        <= s12_binned_q;
      s13_index_q         <= s12_index_q;
      s13_frac_q          <= s12_frac_q;
      s13_weight_lo_q     <= weight_mid[WeightMidW-1:WeightShift-HalfW];
      s13_weight_carry_q  <= weight_mid[WeightMidW];
      s13_weight_lo_neg_q <= s12_weight_lo_q[WeightPairW-1];
      s13_weight_top_q    <= s12_weight_hi_q[WeightPairW-1:WeightMidW];
    end
  end

  // Upper part of e x step, bits 52:21 being w
  assign weight_top = WeightTopW'(s13_weight_top_q) + {WeightTopW{s13_weight_lo_neg_q}}
      + WeightTopW'(s13_weight_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s14_binned_q <= 1'b0;
      s14_index_q  <= '0;
      s14_frac_q   <= '0;
      s14_weight_q <= '0;
    end else if (valid_q[3]) begin
      s14_binned_q <= s13_binned_q;
      s14_index_q  <= s13_index_q;
      s14_frac_q   <= s13_frac_q;
      s14_weight_q <= {weight_top, s13_weight_lo_q};
    end
  end

  // Multiply the bytes of w by f, the top byte signed
  always_comb begin
    for (int b = 0; b < WBytes; b++) begin
      weight_byte[b] = {
        b == WBytes - 1 && s14_weight_q[b*ByteW+ByteW-1], s14_weight_q[b*ByteW+:ByteW]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s15_binned_q  <= 1'b0;
      s15_index_q   <= '0;
      s15_weight_q  <= '0;
      s15_node_pp_q <= '{default: '0};
    end else if (valid_q[4]) begin
      s15_binned_q <= s14_binned_q;
      s15_index_q  <= s14_index_q;
      s15_weight_q <= s14_weight_q;
      for (int b = 0; b < WBytes; b++) begin
        s15_node_pp_q[b] <= weight_byte[b] * $signed({1'b0, s14_frac_q});
      end
    end
  end

  // Pair the bytes into w x f per half of w
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s16_binned_q <= 1'b0;
      s16_index_q  <= '0;
      s16_weight_q <= '0;
      s16_bot_q    <= '0;
      s16_top_q    <= '0;
    end else if (valid_q[5]) begin
      s16_binned_q <= s15_binned_q;
      s16_index_q  <= s15_index_q;
      s16_weight_q <= s15_weight_q;
      s16_bot_q    <= NodeHalfW'(s15_node_pp_q[0]) + (NodeHalfW'(s15_node_pp_q[1]) <<< ByteW);
      s16_top_q    <= NodeHalfW'(s15_node_pp_q[2]) + (NodeHalfW'(s15_node_pp_q[3]) <<< ByteW);
    end
  end

  // Sum the halves, lower part: v = bot + top x 2^16
  assign node_mid = (HalfW + 1)'(s16_bot_q[NodeHalfW-1:HalfW]) + (HalfW + 1)'(s16_top_q[HalfW-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s17_binned_q <= 1'b0;
      s17_index_q  <= '0;
      s17_weight_q <= '0;
      s17_mid_q    <= '0;
      s17_low_q    <= '0;
      s17_rem_q    <= 1'b0;
      s17_carry_q  <= 1'b0;
      s17_top_q    <= '0;
    end else if (valid_q[6]) begin
      s17_binned_q <= s16_binned_q;
      s17_index_q  <= s16_index_q;
      s17_weight_q <= s16_weight_q;
      s17_mid_q    <= node_mid[HalfW-1:0];
      s17_low_q    <= s16_bot_q[HalfW-1:PdInterpW];
      s17_rem_q    <= |s16_bot_q[PdInterpW-1:0];
      s17_carry_q  <= node_mid[HalfW];
      s17_top_q    <= s16_top_q[HalfW+:NodeTopW];
    end
  end

  // The weight of G[i+1] is floor(v / 2^10), and that of G[i] is
  // floor(w x (2^10 - f) / 2^10) = w - ceil(v / 2^10) = w + ~floor(v / 2^10) + (v mod 2^10 == 0)
  assign node_high = {s17_top_q + NodeTopW'(s17_carry_q), s17_mid_q, s17_low_q};
  assign node_high_inv = ~node_high[HalfW-1:0];
  assign node_low_lo = (HalfW + 1)'(s17_weight_q[HalfW-1:0]) + (HalfW + 1)'(node_high_inv)
      + (HalfW + 1)'(!s17_rem_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s18_binned_q     <= 1'b0;
      s18_index_q      <= '0;
      s18_high_q       <= '0;
      s18_low_lo_q     <= '0;
      s18_low_carry_q  <= 1'b0;
      s18_weight_top_q <= '0;
    end else if (valid_q[7]) begin
      s18_binned_q     <= s17_binned_q;
      s18_index_q      <= s17_index_q;
      s18_high_q       <= node_high;
      s18_low_lo_q     <= node_low_lo[HalfW-1:0];
      s18_low_carry_q  <= node_low_lo[HalfW];
      s18_weight_top_q <= s17_weight_q[CalAccW-1:HalfW];
    end
  end

  // Finish the weight of G[i]
  assign node_low = {
    s18_weight_top_q + ~s18_high_q[CalAccW-1:HalfW] + AccTopW'(s18_low_carry_q), s18_low_lo_q
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s19_binned_q <= 1'b0;
      s19_index_q  <= '0;
      s19_low_q    <= '0;
      s19_high_q   <= '0;
    end else if (valid_q[8]) begin
      s19_binned_q <= s18_binned_q;
      s19_index_q  <= s18_index_q;
      s19_low_q    <= node_low;
      s19_high_q   <= s18_high_q;
    end
  end

  // Add to the pass sums, the slope sum in three parts and the square sum in two, saturating
  // Each sum adds a registered addend, which is zero in the clocks without a sample, so no
  // enable reaches its adders. A sample counts for the slope sums with k_m >= 0, and for the
  // square sum and the count with its adc bit set.
  assign slope_lo_d = {1'b0, slope_lo_q} + {1'b0, slope_add_q[HalfW-1:0]};
  assign slope_mid_d = {1'b0, slope_mid_q} + {1'b0, HalfW'(slope_mid_add_q)}
      + (HalfW + 1)'(slope_lo_carry_q);
  assign sq_lo_d = (SqLoW + 2)'(sq_lo_q) + (SqLoW + 2)'(sq_parts_q[SqLoW-1:0])
      + (SqLoW + 2)'(sq_cross_q[SqLoW-1:0]);
  assign sq_hi_d = (SqHiW + 2)'(sq_hi_q) + (SqHiW + 2)'(sq_hi_add_q) + (SqHiW + 2)'(sq_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q           <= '0;
      slope_count_q     <= '0;
      slope_add_q       <= '0;
      slope_lo_q        <= '0;
      slope_lo_carry_q  <= 1'b0;
      slope_mid_add_q   <= '0;
      slope_mid_q       <= '0;
      slope_mid_carry_q <= 1'b0;
      slope_neg_q       <= 1'b0;
      slope_hi_q        <= '0;
      sq_parts_q        <= '0;
      sq_cross_q        <= '0;
      sq_lo_q           <= '0;
      sq_carry_q        <= '0;
      sq_hi_add_q       <= '0;
      sq_hi_q           <= '0;
    end else if (clear_q) begin
      count_q           <= '0;
      slope_count_q     <= '0;
      slope_add_q       <= '0;
      slope_lo_q        <= '0;
      slope_lo_carry_q  <= 1'b0;
      slope_mid_add_q   <= '0;
      slope_mid_q       <= '0;
      slope_mid_carry_q <= 1'b0;
      slope_neg_q       <= 1'b0;
      slope_hi_q        <= '0;
      sq_parts_q        <= '0;
      sq_cross_q        <= '0;
      sq_lo_q           <= '0;
      sq_carry_q        <= '0;
      sq_hi_add_q       <= '0;
      sq_hi_q           <= '0;
    end else begin
      if (count_add) begin
        if (count_q != '1) begin
          count_q <= count_q + CntW'(1);
        end
      end
      if (slope_add) begin
        if (slope_count_q != '1) begin
          slope_count_q <= slope_count_q + CntW'(1);
        end
      end
      slope_add_q       <= slope_add ? slope_err : '0;
      slope_lo_q        <= slope_lo_d[HalfW-1:0];
      slope_lo_carry_q  <= slope_lo_d[HalfW];
      slope_mid_add_q   <= slope_add_q[SlopeErrW-1:HalfW];
      slope_mid_q       <= slope_mid_d[HalfW-1:0];
      slope_mid_carry_q <= slope_mid_d[HalfW];
      slope_neg_q       <= slope_mid_add_q[SlopeTopW-1];
      slope_hi_q        <= slope_hi_q + {SlopeHiW{slope_neg_q}} + SlopeHiW'(slope_mid_carry_q);
      sq_parts_q        <= (counted_q[0] && s10_adc_q) ? sq_parts : '0;
      sq_cross_q        <= (counted_q[0] && s10_adc_q) ? sq_cross : '0;
      sq_lo_q           <= sq_lo_d[SqLoW-1:0];
      sq_carry_q        <= sq_lo_d[SqLoW+1:SqLoW];
      sq_hi_add_q       <= SqHiW'(sq_parts_q[SqW-1:SqLoW]) + SqHiW'(sq_cross_q[SqW-1:SqLoW]);
      if (sq_hi_d[SqHiW+1:SqHiW] != '0) begin
        sq_lo_q <= '1;
        sq_hi_q <= '1;
      end else begin
        sq_hi_q <= sq_hi_d[SqHiW-1:0];
      end
    end
  end

  assign sq_sum_o = {sq_hi_q, sq_lo_q};
  assign count_o = count_q;
  assign slope_sum_o = {slope_hi_q, slope_mid_q, slope_lo_q};
  assign slope_count_o = slope_count_q;

  // Read G[i] and G[i+1], add in two halves with saturation, and write both back
  // The node read one clock ago is registered, then its sum with the weight takes a clock
  // per half, so G[i] is written four clocks after its read and G[i+1] right after it.
  assign rmw_lo = (HalfW + 1)'(rmw_node_q[HalfW-1:0]) + (HalfW + 1)'(rmw_weight_q[HalfW-1:0]);
  assign rmw_top = (AccTopW + 1)'(rmw_node_top_q) + (AccTopW + 1)'(rmw_weight_top_q)
      + (AccTopW + 1)'(rmw_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_q             <= RmwIdle;
      rmw_index_q       <= '0;
      rmw_weight_q      <= '0;
      rmw_weight_high_q <= '0;
      rmw_node_q        <= '0;
      rmw_lo_q          <= '0;
      rmw_carry_q       <= 1'b0;
      rmw_node_top_q    <= '0;
      rmw_weight_top_q  <= '0;
      rmw_sum_q         <= '0;
      node_valid_q      <= '0;
      read_valid_q      <= 1'b0;
    end else begin
      read_valid_q <= ram_req && !ram_we && node_valid_q[ram_addr];
      if (ram_req && ram_we) begin
        node_valid_q[ram_addr] <= 1'b1;
      end
      if (clear_q) begin
        node_valid_q <= '0;
      end
      rmw_node_q       <= node_value;
      rmw_lo_q         <= rmw_lo[HalfW-1:0];
      rmw_carry_q      <= rmw_lo[HalfW];
      rmw_node_top_q   <= rmw_node_q[CalAccW-1:HalfW];
      rmw_weight_top_q <= rmw_weight_q[CalAccW-1:HalfW];
      rmw_sum_q        <= {rmw_top[AccTopW-1:0], rmw_lo_q};
      if (rmw_top[AccTopW] != rmw_top[AccTopW-1]) begin
        rmw_sum_q <= rmw_top[AccTopW] ? AccMin : AccMax;
      end
      unique case (rmw_q)
        RmwIdle: begin
          if (counted_q[BinStage] && s19_binned_q) begin
            rmw_q             <= RmwReadLow;
            rmw_index_q       <= s19_index_q;
            rmw_weight_q      <= s19_low_q;
            rmw_weight_high_q <= s19_high_q;
          end
        end
        RmwReadLow:   rmw_q <= RmwReadHigh;
        RmwReadHigh:  rmw_q <= RmwSumLow;
        RmwSumLow: begin
          rmw_q        <= RmwSumHigh;
          rmw_weight_q <= rmw_weight_high_q;
        end
        RmwSumHigh:   rmw_q <= RmwWriteLow;
        RmwWriteLow:  rmw_q <= RmwWriteHigh;
        RmwWriteHigh: rmw_q <= RmwIdle;
        default:      rmw_q <= RmwIdle;
      endcase
      if (clear_q) begin
        rmw_q <= RmwIdle;
      end
    end
  end

  // Treat nodes not written in this pass as zero
  assign node_value = read_valid_q ? ram_rdata : '0;

  // The sums take no RAM access, and in idle the update reads the nodes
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
      RmwSumLow, RmwSumHigh: begin
        ram_req = 1'b0;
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

  // Only samples that count for the pass keep it busy
  assign busy_o = front_busy || (|counted_q) || (rmw_q != RmwIdle);

  `IMF_ASSERT(CountedIsValid, (counted_q & ~valid_q) == '0)
  `IMF_ASSERT(RmwFreeForSample, counted_q[BinStage] && s19_binned_q |-> rmw_q == RmwIdle)
  `IMF_ASSERT(NodeReadWhileIdle, node_req_i |-> rmw_q == RmwIdle)
  `IMF_ASSERT(BinnedNodeInRange, rmw_q != RmwIdle |-> rmw_index_q != PdIdxW'(PdEntries - 1))

endmodule
