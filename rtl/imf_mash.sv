// MASH 1-1-1 modulator

module imf_mash
  import imf_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     pfd_stb_i,
    input  imf_fcw_t                 fcw_i,
    input  imf_mash_cfg_t            cfg_i,
    input  logic                     seed_load_i,
    output logic          [ModW-1:0] div_mod_o,
    output logic                     flag_range_o
);

  `include "imf_assert.svh"

  // Pipeline depths in PFD edges after lead edge L
  localparam int unsigned InEdge = RampLat + PdLat + 1;
  localparam int unsigned DitherDepth = InEdge + 2;
  localparam int unsigned LimitDepth = InEdge + 4;
  localparam int unsigned CarryDepth = 3;
  localparam int unsigned FillW = $clog2(InEdge + 1);

  // Widths and reset values
  localparam int unsigned LfsrTap = 17;
  localparam int unsigned NoiseW = 4;
  localparam int unsigned RawW = ModW + 1;
  localparam logic [IntW-1:0] IntReset = ParkReset[StartW-1:FracW];
  localparam logic [StartW-1:0] InReset = {IntReset, {FracW{1'b0}}};
  localparam logic [ModW-1:0] ModReset = ModW'(IntReset);

  typedef struct packed {
    logic [ModW-1:0] mod_min;
    logic [ModW-1:0] mod_max;
  } limits_t;

  localparam limits_t LimitsReset = '{mod_min: ModMinReset, mod_max: ModMaxReset};

  // Lead-timeline state
  logic                                    filled;
  logic        [      FillW-1:0]           fill_cnt_d;
  logic        [      FillW-1:0]           fill_cnt_q;
  logic                                    seed_pend_d;
  logic                                    seed_pend_q;
  logic        [      LfsrW-1:0]           lfsr_now;
  logic        [      LfsrW-1:0]           lfsr_d;
  logic        [      LfsrW-1:0]           lfsr_q;
  logic        [DitherDepth-1:0]           dither_d;
  logic        [DitherDepth-1:0]           dither_q;
  limits_t     [ LimitDepth-1:0]           limits_d;
  limits_t     [ LimitDepth-1:0]           limits_q;

  // Accumulator stages
  logic        [     StartW-1:0]           in_d;
  logic        [     StartW-1:0]           in_q;
  logic        [        FracW:0]           add1_d;
  logic        [        FracW:0]           add1_q;
  logic        [        FracW:0]           add2_d;
  logic        [        FracW:0]           add2_q;
  logic        [        FracW:0]           add3_d;
  logic        [        FracW:0]           add3_q;
  logic        [      FracW-1:0]           acc1_d;
  logic        [      FracW-1:0]           acc1_q;
  logic        [      FracW-1:0]           acc2_d;
  logic        [      FracW-1:0]           acc2_q;
  logic        [      FracW-1:0]           acc3_d;
  logic        [      FracW-1:0]           acc3_q;
  logic        [ CarryDepth-1:0]           carry1_d;
  logic        [ CarryDepth-1:0]           carry1_q;
  logic        [ CarryDepth-1:0]           carry2_d;
  logic        [ CarryDepth-1:0]           carry2_q;
  logic        [ CarryDepth-1:0]           carry3_d;
  logic        [ CarryDepth-1:0]           carry3_q;
  logic        [ CarryDepth-1:0][IntW-1:0] int_part_d;
  logic        [ CarryDepth-1:0][IntW-1:0] int_part_q;

  // Combine, clamp and output
  logic signed [     NoiseW-1:0]           noise;
  logic signed [       RawW-1:0]           raw_d;
  logic signed [       RawW-1:0]           raw_q;
  limits_t                                 limits_now;
  logic                                    below;
  logic                                    above;
  logic        [       ModW-1:0]           floored;
  logic        [       ModW-1:0]           mod_d;
  logic        [       ModW-1:0]           mod_q;
  logic                                    clamp_d;
  logic                                    clamp_q;
  logic        [       ModW-1:0]           div_mod_d;
  logic        [       ModW-1:0]           div_mod_q;
  logic                                    flag_d;
  logic                                    flag_q;

  // Sub-fraction bits are below the modulator's resolution
  logic                                    unused_sub;
  assign unused_sub = ^fcw_i[SubW-1:0];

  // Step the LFSR and sample the settings of lead cycle L
  always_comb begin
    lfsr_now    = (seed_load_i || seed_pend_q) ? cfg_i.seed : lfsr_q;
    seed_pend_d = seed_pend_q | seed_load_i;
    lfsr_d      = lfsr_q;
    dither_d    = dither_q;
    limits_d    = limits_q;
    if (pfd_stb_i) begin
      seed_pend_d = 1'b0;
      lfsr_d      = {lfsr_now[LfsrW-2:0], lfsr_now[LfsrW-1] ^ lfsr_now[LfsrTap]};
      dither_d    = {dither_q[DitherDepth-2:0], cfg_i.dither_en & lfsr_now[0]};
      limits_d    = {limits_q[LimitDepth-2:0], limits_t'{cfg_i.mod_min, cfg_i.mod_max}};
    end
  end

  // Register the input from lead cycle 0 on
  // The FCW samples before lead cycle 0 are the predistortion unit's reset
  // state. Hold the input at an integer word instead, so the accumulators
  // stay zero until lead cycle 0 as the recurrence requires.
  always_comb begin
    filled     = (fill_cnt_q == FillW'(InEdge));
    fill_cnt_d = fill_cnt_q;
    in_d       = in_q;
    if (pfd_stb_i) begin
      if (filled) begin
        in_d = fcw_i[FcwW-1:SubW];
      end else begin
        fill_cnt_d = fill_cnt_q + 1'b1;
      end
    end
  end

  // Add one stage per PFD cycle
  // Register each sum every clock and let the strobe only load it. The
  // operands change only at PFD edges, so the sums are ready one clock later,
  // and the late strobe reaches nothing but the enable of each stage.
  always_comb begin
    add1_d     = {1'b0, acc1_q} + {1'b0, in_q[FracW-1:0]};
    add2_d     = {1'b0, acc2_q} + {1'b0, acc1_q} + (FracW + 1)'(dither_q[DitherDepth-1]);
    add3_d     = {1'b0, acc3_q} + {1'b0, acc2_q};
    acc1_d     = acc1_q;
    acc2_d     = acc2_q;
    acc3_d     = acc3_q;
    carry1_d   = carry1_q;
    carry2_d   = carry2_q;
    carry3_d   = carry3_q;
    int_part_d = int_part_q;
    if (pfd_stb_i) begin
      acc1_d     = add1_q[FracW-1:0];
      acc2_d     = add2_q[FracW-1:0];
      acc3_d     = add3_q[FracW-1:0];
      carry1_d   = {carry1_q[CarryDepth-2:0], add1_q[FracW]};
      carry2_d   = {carry2_q[CarryDepth-2:0], add2_q[FracW]};
      carry3_d   = {carry3_q[CarryDepth-2:0], add3_q[FracW]};
      int_part_d = {int_part_q[CarryDepth-2:0], in_q[StartW-1:FracW]};
    end
  end

  // Combine the carries of sample L
  // Once the third stage has taken sample L, carry1_q[2] is c1[L], carry2_q[1]
  // and [2] are c2[L] and c2[L-1], and carry3_q[0] to [2] are c3[L] to c3[L-2].
  always_comb begin
    noise = $signed(NoiseW'(carry1_q[2]) + NoiseW'(carry2_q[1]) - NoiseW'(carry2_q[2])
          + NoiseW'(carry3_q[0]) - NoiseW'({carry3_q[1], 1'b0}) + NoiseW'(carry3_q[2]));
    raw_d = $signed({{(RawW - IntW) {1'b0}}, int_part_q[CarryDepth-1]}) +
        $signed({{(RawW - NoiseW) {noise[NoiseW-1]}}, noise});
  end

  // Clamp to the limits of lead cycle L
  always_comb begin
    limits_now = limits_q[LimitDepth-1];
    below      = raw_q < $signed({1'b0, limits_now.mod_min});
    above      = raw_q > $signed({1'b0, limits_now.mod_max});
    floored    = below ? limits_now.mod_min : raw_q[ModW-1:0];
    mod_d      = (floored > limits_now.mod_max) ? limits_now.mod_max : floored;
    clamp_d    = below | above;
  end

  // Present the modulus at the PFD edge
  assign div_mod_d = pfd_stb_i ? mod_q : div_mod_q;
  assign flag_d    = pfd_stb_i & clamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_cnt_q  <= '0;
      seed_pend_q <= 1'b0;
      lfsr_q      <= SeedReset;
      dither_q    <= '0;
      limits_q    <= {LimitDepth{LimitsReset}};
      in_q        <= InReset;
      add1_q      <= '0;
      add2_q      <= '0;
      add3_q      <= '0;
      acc1_q      <= '0;
      acc2_q      <= '0;
      acc3_q      <= '0;
      carry1_q    <= '0;
      carry2_q    <= '0;
      carry3_q    <= '0;
      int_part_q  <= {CarryDepth{IntReset}};
      raw_q       <= RawW'(IntReset);
      mod_q       <= ModReset;
      clamp_q     <= 1'b0;
      div_mod_q   <= ModReset;
      flag_q      <= 1'b0;
    end else begin
      fill_cnt_q  <= fill_cnt_d;
      seed_pend_q <= seed_pend_d;
      lfsr_q      <= lfsr_d;
      dither_q    <= dither_d;
      limits_q    <= limits_d;
      in_q        <= in_d;
      add1_q      <= add1_d;
      add2_q      <= add2_d;
      add3_q      <= add3_d;
      acc1_q      <= acc1_d;
      acc2_q      <= acc2_d;
      acc3_q      <= acc3_d;
      carry1_q    <= carry1_d;
      carry2_q    <= carry2_d;
      carry3_q    <= carry3_d;
      int_part_q  <= int_part_d;
      raw_q       <= raw_d;
      mod_q       <= mod_d;
      clamp_q     <= clamp_d;
      div_mod_q   <= div_mod_d;
      flag_q      <= flag_d;
    end
  end

  assign div_mod_o    = div_mod_q;
  assign flag_range_o = flag_q;

  // Check the strobe spacing the free-running sums, combine and clamp rely on
  `IMF_ASSERT(StbSpacing, pfd_stb_i |=> !pfd_stb_i ##1 !pfd_stb_i)
  `IMF_ASSERT_STB(SumsReady, {add1_q, add2_q, add3_q} == {add1_d, add2_d, add3_d})
  `IMF_ASSERT(SeedNonzero, seed_load_i |-> cfg_i.seed != '0)
  `IMF_ASSERT(LfsrNonzero, lfsr_q != '0)
  `IMF_ASSERT_KNOWN(CarryKnown, {carry1_q, carry2_q, carry3_q})
  `IMF_ASSERT(NoiseRange, int'(noise) >= -3 && int'(noise) <= 4)
  `IMF_ASSERT_KNOWN(DivModKnown, div_mod_o)
  `IMF_COVER(ClampSeen, pfd_stb_i && clamp_q)
  `IMF_COVER(DitherSeen, pfd_stb_i && dither_q[DitherDepth-1])

`ifndef SYNTHESIS
  // Keep the history of u, d and a3 for the invariant
  logic   [CarryDepth-1:0][StartW-1:0] hist_in_q;
  logic   [CarryDepth-1:0]             hist_dither_q;
  logic   [CarryDepth-1:0][ FracW-1:0] hist_acc3_q;
  longint                              inv_lhs;
  longint                              inv_rhs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_in_q     <= {CarryDepth{InReset}};
      hist_dither_q <= '0;
      hist_acc3_q   <= '0;
    end else if (pfd_stb_i) begin
      hist_in_q     <= {hist_in_q[CarryDepth-2:0], in_q};
      hist_dither_q <= {hist_dither_q[CarryDepth-2:0], dither_q[DitherDepth-1]};
      hist_acc3_q   <= {hist_acc3_q[CarryDepth-2:0], acc3_q};
    end
  end

  // Compare sample L just before its modulus is presented
  always_comb begin
    inv_lhs = longint'(mod_q) <<< FracW;
    inv_rhs = longint'(hist_in_q[2]) + longint'(hist_dither_q[1]) - longint'(hist_dither_q[2])
            - (longint'(acc3_q) - 3 * longint'(hist_acc3_q[0])
               + 3 * longint'(hist_acc3_q[1]) - longint'(hist_acc3_q[2]));
  end

  `IMF_ASSERT_STB(Invariant, clamp_q || inv_lhs == inv_rhs)
`endif

endmodule
