// Pipelined vectoring CORDIC

module imf_cordic
  import imf_pkg::*;
#(
    parameter int unsigned TagW = 1,
    parameter int unsigned Iterations = 18,
    parameter int unsigned Guard = 5,
    parameter int unsigned AngleGuard = 5
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic [   SampleW-1:0] i_i,
    input  logic [   SampleW-1:0] q_i,
    input  logic [      TagW-1:0] tag_i,
    output logic                  valid_o,
    output logic [BeatPhaseW-1:0] phase_o,
    output logic [      MagW-1:0] mag_o,
    output logic [      TagW-1:0] tag_o
);

  `include "imf_assert.svh"

  // Pipeline shape
  localparam int unsigned PreStages = 2;
  localparam int unsigned Stages = PreStages + Iterations;
  localparam int unsigned Latency = Stages + 2;
  localparam int unsigned Last = Stages - 1;

  // Word formats
  localparam int unsigned XyW = SampleW + 2 + Guard;
  localparam int unsigned ZW = BeatPhaseW + AngleGuard;
  localparam int unsigned MaxShift = 6;
  localparam int unsigned ShiftW = $clog2(MaxShift + 1);
  localparam logic [ZW-1:0] QuarterTurn = ZW'(1) << (ZW - 2);

  // Magnitude scaling
  localparam int unsigned MagDrop = 2;
  localparam int unsigned MagInW = XyW - 1 - MagDrop;
  localparam int unsigned InvGainW = 18;
  localparam int unsigned MagFrac = 7;
  localparam int unsigned ProdDrop = Guard - MagDrop + InvGainW - MagFrac;
  localparam int unsigned MagProdW = MagInW + InvGainW;
  localparam int unsigned RoundLsb = ProdDrop + MagFrac - 1;
  localparam int unsigned RoundW = MagProdW - RoundLsb;

  // Turn fraction of atan(2^-i), rounded to the angle LSB
  function automatic logic [ZW-1:0] atan_step(input int unsigned i);
    real turns;
    turns = $atan(2.0 ** (-1.0 * i)) / (8.0 * $atan(1.0));
    return ZW'($rtoi(turns * (2.0 ** ZW) + 0.5));
  endfunction

  // Reciprocal of the CORDIC gain, rounded to InvGainW fraction bits
  function automatic logic [InvGainW-1:0] inverse_gain();
    real gain;
    gain = 1.0;
    for (int i = 0; i < Iterations; i++) begin
      gain = gain * $sqrt(1.0 + 2.0 ** (-2.0 * i));
    end
    return InvGainW'($rtoi((2.0 ** InvGainW) / gain + 0.5));
  endfunction

  localparam logic [InvGainW-1:0] InvGain = inverse_gain();

  // Check that the product fits the shared reduction
  if (MagProdW > CsaW || InvGainW > CsaRows) begin : g_csa_check
    $error("imf_cordic gain product exceeds the carry-save reduction");
  end

  // Multiply by the inverse gain into a sum word and a carry word
  function automatic logic [1:0][MagProdW-1:0] gain_product(input logic [MagInW-1:0] value);
    imf_csa_rows_t rows;
    imf_csa_words_t words;
    logic [MagProdW-1:0] row_word;
    rows = '0;
    for (int b = 0; b < InvGainW; b++) begin
      row_word = (MagProdW'(value) << b) & {MagProdW{InvGain[b]}};
      rows[b]  = CsaW'(row_word);
    end
    words = csa_reduce(rows, InvGainW);
    return {words[1][MagProdW-1:0], words[0][MagProdW-1:0]};
  endfunction

  // Count leading zeros of a sign-change mask, capped at its width
  function automatic logic [ShiftW-1:0] count_shift(input logic [MaxShift-1:0] changes);
    logic [ShiftW-1:0] count;
    count = ShiftW'(MaxShift);
    for (int b = 0; b < MaxShift; b++) begin
      if (changes[b]) begin
        count = ShiftW'(MaxShift - 1 - b);
      end
    end
    return count;
  endfunction

  // Stage registers
  logic                         valid_q          [    Stages];
  logic signed [       XyW-1:0] x_q              [    Stages];
  logic signed [       XyW-1:0] y_q              [    Stages];
  logic        [        ZW-1:0] z_q              [    Stages];
  logic        [    ShiftW-1:0] shift_q          [    Stages];
  logic        [      TagW-1:0] tag_q            [    Stages];

  // Sign of y entering each iteration, one copy for the select of each word.
  // The copies are kept because synthesis otherwise joins equal registers, and
  // one flop then drives every select of the iteration.
  (* keep *)
  logic                         y_negative_q     [Iterations];
  (* keep *)
  logic                         y_positive_q     [Iterations];
  (* keep *)
  logic                         angle_negative_q [Iterations];

  logic        [        ZW-1:0] atan_table       [Iterations];

  logic                         round_valid_q;
  logic        [BeatPhaseW-1:0] round_phase_q;
  logic        [    RoundW-1:0] round_sum_q;
  logic        [    RoundW-1:0] round_carry_q;
  logic                         round_carry_in_q;
  logic        [    ShiftW-1:0] round_shift_q;
  logic        [      TagW-1:0] round_tag_q;

  logic                         out_valid_q;
  logic        [BeatPhaseW-1:0] out_phase_q;
  logic        [      MagW-1:0] out_mag_q;
  logic        [      TagW-1:0] out_tag_q;

  for (genvar i = 0; i < Iterations; i++) begin : g_atan
    localparam logic [ZW-1:0] Step = atan_step(i);
    assign atan_table[i] = Step;
  end

  // Find the common redundant sign bits of I and Q
  logic signed [ SampleW-1:0] in_i;
  logic signed [ SampleW-1:0] in_q;
  logic        [MaxShift-1:0] sign_changes;
  logic        [  ShiftW-1:0] shift_d;

  assign in_i = signed'(i_i);
  assign in_q = signed'(q_i);

  always_comb begin
    for (int b = 0; b < MaxShift; b++) begin
      sign_changes[b] = (in_i[SampleW-MaxShift+b] ^ in_i[SampleW-MaxShift+b-1])
                      | (in_q[SampleW-MaxShift+b] ^ in_q[SampleW-MaxShift+b-1]);
    end
    shift_d = count_shift(sign_changes);
  end

  // Fold into the right half plane
  logic signed [SampleW:0] wide_i;
  logic signed [SampleW:0] wide_q;
  logic signed [SampleW:0] fold_x;
  logic signed [SampleW:0] fold_y;
  logic        [   ZW-1:0] fold_z;

  assign wide_i = (SampleW + 1)'(in_i);
  assign wide_q = (SampleW + 1)'(in_q);

  always_comb begin
    if (!in_i[SampleW-1]) begin
      fold_x = wide_i;
      fold_y = wide_q;
      fold_z = '0;
    end else if (!in_q[SampleW-1]) begin
      fold_x = wide_q;
      fold_y = -wide_i;
      fold_z = QuarterTurn;
    end else begin
      fold_x = -wide_q;
      fold_y = wide_i;
      fold_z = -QuarterTurn;
    end
  end

  // Normalize
  logic signed [XyW-1:0] x_shifted;
  logic signed [XyW-1:0] y_shifted;

  assign x_shifted = x_q[0] <<< shift_q[0];
  assign y_shifted = y_q[0] <<< shift_q[0];

  // Form the next x, y and z of every iteration
  // Each word is both added and subtracted, and the sign copy chooses between
  // the two sums after their carry chains. The sums are kept because synthesis
  // otherwise folds each pair back into one add whose operand the sign chooses,
  // which puts the select tree in front of the carry chain.
  (* keep *)
  logic signed [XyW-1:0] x_plus [Iterations];
  (* keep *)
  logic signed [XyW-1:0] x_minus[Iterations];
  (* keep *)
  logic signed [XyW-1:0] y_plus [Iterations];
  (* keep *)
  logic signed [XyW-1:0] y_minus[Iterations];
  (* keep *)
  logic        [ ZW-1:0] z_plus [Iterations];
  (* keep *)
  logic        [ ZW-1:0] z_minus[Iterations];
  logic signed [XyW-1:0] x_next [Iterations];
  logic signed [XyW-1:0] y_next [Iterations];
  logic        [ ZW-1:0] z_next [Iterations];

  for (genvar i = 0; i < Iterations; i++) begin : g_iteration
    assign x_plus[i]  = x_q[PreStages+i-1] + (y_q[PreStages+i-1] >>> i);
    assign x_minus[i] = x_q[PreStages+i-1] - (y_q[PreStages+i-1] >>> i);
    assign y_plus[i]  = y_q[PreStages+i-1] + (x_q[PreStages+i-1] >>> i);
    assign y_minus[i] = y_q[PreStages+i-1] - (x_q[PreStages+i-1] >>> i);
    assign z_plus[i]  = z_q[PreStages+i-1] + atan_table[i];
    assign z_minus[i] = z_q[PreStages+i-1] - atan_table[i];

    assign x_next[i]  = y_positive_q[i] ? x_plus[i] : x_minus[i];
    assign y_next[i]  = y_negative_q[i] ? y_plus[i] : y_minus[i];
    assign z_next[i]  = angle_negative_q[i] ? z_minus[i] : z_plus[i];
  end

  // Advance the valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Stages; s++) begin
        valid_q[s] <= 1'b0;
      end
      round_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      valid_q[0] <= valid_i;
      for (int s = 1; s < Stages; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
      round_valid_q <= valid_q[Last];
      out_valid_q   <= round_valid_q;
    end
  end

  // Fold, normalize, then rotate toward the x axis one iteration per stage
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      x_q[0]     <= XyW'(fold_x) <<< Guard;
      y_q[0]     <= XyW'(fold_y) <<< Guard;
      z_q[0]     <= fold_z;
      shift_q[0] <= shift_d;
      tag_q[0]   <= tag_i;
    end

    if (valid_q[0]) begin
      x_q[1]              <= x_shifted;
      y_q[1]              <= y_shifted;
      z_q[1]              <= z_q[0];
      y_negative_q[0]     <= y_shifted[XyW-1];
      y_positive_q[0]     <= !y_q[0][XyW-1];
      angle_negative_q[0] <= y_q[0][XyW-1];
      shift_q[1]          <= shift_q[0];
      tag_q[1]            <= tag_q[0];
    end

    for (int i = 0; i < Iterations; i++) begin
      if (valid_q[PreStages+i-1]) begin
        x_q[PreStages+i]     <= x_next[i];
        y_q[PreStages+i]     <= y_next[i];
        z_q[PreStages+i]     <= z_next[i];
        shift_q[PreStages+i] <= shift_q[PreStages+i-1];
        tag_q[PreStages+i]   <= tag_q[PreStages+i-1];
        if (i + 1 < Iterations) begin
          y_negative_q[i+1]     <= y_next[i][XyW-1];
          y_positive_q[i+1]     <= !y_next[i][XyW-1];
          angle_negative_q[i+1] <= y_next[i][XyW-1];
        end
      end
    end
  end

  // Round the angle and scale the magnitude by the inverse gain
  // The product stays a sum and a carry word. Only the bits below the
  // rounding position are added here, and only their carry is kept.
  logic [MagInW-1:0]               mag_in;
  logic [       1:0][MagProdW-1:0] mag_words;
  logic [RoundLsb:0]               mag_low;

  assign mag_in    = x_q[Last][XyW-2:MagDrop];
  assign mag_words = gain_product(mag_in);
  assign mag_low   = {1'b0, mag_words[0][RoundLsb-1:0]} + {1'b0, mag_words[1][RoundLsb-1:0]};

  always_ff @(posedge clk_i) begin
    if (valid_q[Last]) begin
      round_phase_q    <= BeatPhaseW'((z_q[Last] + (ZW'(1) << (AngleGuard - 1))) >> AngleGuard);
      round_sum_q      <= mag_words[0][MagProdW-1:RoundLsb];
      round_carry_q    <= mag_words[1][MagProdW-1:RoundLsb];
      round_carry_in_q <= mag_low[RoundLsb];
      round_shift_q    <= shift_q[Last];
      round_tag_q      <= tag_q[Last];
    end
  end

  // Undo the normalization shift with rounding
  logic [RoundW:0] mag_rounded;

  assign mag_rounded = {1'b0, round_sum_q} + {1'b0, round_carry_q} + (RoundW + 1)'(round_carry_in_q)
      + ((RoundW + 1)'(1) << round_shift_q);

  always_ff @(posedge clk_i) begin
    if (round_valid_q) begin
      out_phase_q <= round_phase_q;
      out_mag_q   <= MagW'(mag_rounded >> ((ShiftW + 1)'(1) + (ShiftW + 1)'(round_shift_q)));
      out_tag_q   <= round_tag_q;
    end
  end

  assign valid_o = out_valid_q;
  assign phase_o = out_phase_q;
  assign mag_o   = out_mag_q;
  assign tag_o   = out_tag_q;

  // Assertions
`ifndef SYNTHESIS
  logic [MagProdW-1:0] mag_product_ref;

  assign mag_product_ref = mag_in * InvGain;
`endif

  `IMF_SETTLED(settled, Latency)

  // The end-to-end checks look back Latency clocks, which Verilator flags as costly.
  /* verilator lint_off TICKCOUNT */
  `IMF_ASSERT(TagFollowsSample, valid_o |-> $past(valid_i, Latency) && tag_o == $past
                                (tag_i, Latency))
  `IMF_ASSERT(SampleReachesOutput, settled && $past(valid_i, Latency) |-> valid_o)
  /* verilator lint_on TICKCOUNT */
  `IMF_ASSERT(GainWordsAddUp, valid_q[Last] |-> mag_words[0] + mag_words[1] == mag_product_ref)
  `IMF_ASSERT_KNOWN(ValidKnown, valid_o)
  `IMF_ASSERT(OutputKnown, valid_o |-> !$isunknown({phase_o, mag_o, tag_o}))

  for (genvar s = PreStages; s < Stages; s++) begin : g_check
    `IMF_ASSERT(XStaysPositive, valid_q[s] |-> !x_q[s][XyW-1])
  end

endmodule
