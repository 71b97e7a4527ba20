// Linearity monitor

module imf_mon
  import imf_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic         [SampleW-1:0] i_i,
    input  logic         [SampleW-1:0] q_i,
    // Only some fields of the shared records are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  imf_rec_t                   rec_i,
    input  imf_cal_cfg_t               cal_cfg_i,
    input  imf_mon_cfg_t               mon_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       valid_o,
    output imf_mon_out_t               out_o,
    output logic                       flag_o
);

  `include "imf_assert.svh"

  // Pipeline shape
  localparam int unsigned CordicIterations = 18;
  localparam int unsigned CordicLatency = 2 + CordicIterations + 2;
  localparam int unsigned UnwrapStages = 4;
  localparam int unsigned Latency = 1 + CordicLatency + UnwrapStages;

  // Check the latency the calibration engine relies on
  if (Latency != MonPipeLat) begin : g_latency_check
    $error("imf_mon latency %0d differs from MonPipeLat", Latency);
  end

  // Word formats
  localparam int unsigned SpacingW = $clog2(SamplePeriod + 1);
  localparam int unsigned RunW = MaxGapW + 1;
  localparam int unsigned PosW = KW - 1;
  localparam int unsigned DevW = BeatPhaseW + BeatNomFracW;
  localparam int unsigned LowDevW = DevW / 2;
  localparam int unsigned HighDevW = DevW - LowDevW;
  localparam int unsigned Rows = KW + 1;

  // Check that the product fits the shared reduction
  if (DevW > CsaW || Rows > CsaRows) begin : g_csa_check
    $error("imf_mon advance product exceeds the carry-save reduction");
  end

  // Multiply n by the advance, modulo 2^34, into a sum word and a carry word
  // Row KW-1 carries the negative weight of the sign of n as the complement
  // of the advance, and row KW adds the one that completes the negation.
  function automatic logic [1:0][DevW-1:0] advance_product(
      input logic signed [KW-1:0] count, input logic signed [BeatNomW-1:0] advance);
    imf_csa_rows_t rows;
    imf_csa_words_t words;
    logic [DevW-1:0] advance_word;
    logic [DevW-1:0] row_word;
    rows         = '0;
    advance_word = DevW'(advance);
    for (int row = 0; row < KW - 1; row++) begin
      row_word  = (advance_word << row) & {DevW{count[row]}};
      rows[row] = CsaW'(row_word);
    end
    row_word   = (~advance_word << (KW - 1)) & {DevW{count[KW-1]}};
    rows[KW-1] = CsaW'(row_word);
    row_word   = DevW'(count[KW-1]) << (KW - 1);
    rows[KW]   = CsaW'(row_word);
    words      = csa_reduce(rows, Rows);
    return {words[1][DevW-1:0], words[0][DevW-1:0]};
  endfunction

  // Tags that travel with a sample
  typedef struct packed {
    logic                 restart;
    logic [PosW-1:0]      pos;
    logic [ProfileW-1:0]  profile;
    logic signed [KW-1:0] k;
    logic                 adc;
    logic [LoopW-1:0]     chirp;
  } sample_tag_t;

  localparam int unsigned TagW = $bits(sample_tag_t);

  // Check the sample spacing
  logic [SpacingW-1:0] spacing_q;
  logic [SpacingW-1:0] spacing_d;
  logic                too_early;

  assign too_early = valid_i && (spacing_q < SpacingW'(SamplePeriod));

  always_comb begin
    spacing_d = spacing_q;
    if (valid_i) begin
      spacing_d = SpacingW'(1);
    end else if (spacing_q < SpacingW'(SamplePeriod)) begin
      spacing_d = spacing_q + SpacingW'(1);
    end
  end

  // Decide eligibility at arrival
  logic eligible;
  logic take;

  assign eligible = cal_cfg_i.en
                  && (rec_i.profile == cal_cfg_i.profile)
                  && ((rec_i.phase == PhaseIdle) || (rec_i.phase == PhaseRamp));
  assign take = valid_i && !too_early && eligible;

  // Clamp k_m at the ramp start
  // A non-negative k_m is at most the largest k, so the bit below its sign is zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [    KW:0] k_m;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [PosW-1:0] ramp_pos;

  assign k_m = $signed({rec_i.k[KW-1], rec_i.k}) - $signed({1'b0, KW'(mon_cfg_i.latency)});
  assign ramp_pos = k_m[KW] ? '0 : k_m[PosW-1:0];

  // Spot chirp boundaries between samples
  logic             start_seen_q;
  logic             boundary_q;
  logic             boundary_d;
  logic [LoopW-1:0] last_chirp_q;
  logic             chirp_edge;
  logic             restart;

  assign chirp_edge = rec_i.chirp_start && !start_seen_q;
  assign restart = boundary_q || chirp_edge || (rec_i.chirp != last_chirp_q);

  always_comb begin
    boundary_d = boundary_q || chirp_edge;
    if (take) begin
      boundary_d = 1'b0;
    end
  end

  // Register the arriving sample
  logic                      arrive_valid_q;
  logic        [SampleW-1:0] arrive_i_q;
  logic        [SampleW-1:0] arrive_q_q;
  sample_tag_t               arrive_tag_q;
  sample_tag_t               arrive_tag_d;

  always_comb begin
    arrive_tag_d.restart = restart;
    arrive_tag_d.pos     = ramp_pos;
    arrive_tag_d.profile = rec_i.profile;
    arrive_tag_d.k       = rec_i.k;
    arrive_tag_d.adc     = rec_i.adc;
    arrive_tag_d.chirp   = rec_i.chirp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q      <= SpacingW'(SamplePeriod);
      start_seen_q   <= 1'b0;
      boundary_q     <= 1'b1;
      last_chirp_q   <= '0;
      arrive_valid_q <= 1'b0;
    end else begin
      spacing_q      <= spacing_d;
      start_seen_q   <= rec_i.chirp_start;
      boundary_q     <= boundary_d;
      arrive_valid_q <= take;
      if (take) begin
        last_chirp_q <= rec_i.chirp;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      arrive_i_q   <= i_i;
      arrive_q_q   <= q_i;
      arrive_tag_q <= arrive_tag_d;
    end
  end

  // Measure phase and magnitude
  logic                         cordic_valid;
  logic        [BeatPhaseW-1:0] cordic_phase;
  logic        [      MagW-1:0] cordic_mag;
  logic        [      TagW-1:0] cordic_tag_bits;
  sample_tag_t                  cordic_tag;

  imf_cordic #(
      .TagW      (TagW),
      .Iterations(CordicIterations)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(arrive_valid_q),
      .i_i    (arrive_i_q),
      .q_i    (arrive_q_q),
      .tag_i  (arrive_tag_q),
      .valid_o(cordic_valid),
      .phase_o(cordic_phase),
      .mag_o  (cordic_mag),
      .tag_o  (cordic_tag_bits)
  );

  assign cordic_tag = sample_tag_t'(cordic_tag_bits);

  // Apply the chirp state to the measured sample
  logic                  have_last_q;
  logic [BeatPhaseW-1:0] last_q;
  logic [      PosW-1:0] last_pos_q;
  logic [      RunW-1:0] run_q;
  logic                  ended_q;

  logic                  have_last;
  logic [      RunW-1:0] run;
  logic                  ended;
  logic                  reject;
  logic                  accept;
  logic                  first;
  logic [      RunW-1:0] run_next;
  logic                  end_now;
  logic                  measure;

  always_comb begin
    have_last = have_last_q && !cordic_tag.restart;
    run       = cordic_tag.restart ? '0 : run_q;
    ended     = ended_q && !cordic_tag.restart;
    reject    = cordic_mag < MagW'(mon_cfg_i.min_mag);
    accept    = !ended && !reject;
    first     = accept && !have_last;
    measure   = accept && have_last;
    run_next  = run + RunW'(1);
    end_now   = !ended && reject && (run_next > RunW'(mon_cfg_i.max_gap));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_last_q <= 1'b0;
      last_q      <= '0;
      last_pos_q  <= '0;
      run_q       <= '0;
      ended_q     <= 1'b0;
    end else if (cordic_valid) begin
      have_last_q <= have_last || accept;
      ended_q     <= ended || end_now;
      if (accept) begin
        last_q     <= cordic_phase;
        last_pos_q <= cordic_tag.pos;
        run_q      <= '0;
      end else if (ended) begin
        run_q <= run;
      end else begin
        run_q <= run_next;
      end
    end
  end

  // Stage 1: phase difference and ramp cycle count n
  logic                          gap_valid_q;
  imf_mon_out_t                  gap_out_q;
  logic         [BeatPhaseW-1:0] gap_diff_q;
  logic signed  [        KW-1:0] gap_n_q;
  logic signed  [  BeatNomW-1:0] gap_beat_q;
  imf_mon_out_t                  gap_out_d;
  logic signed  [        KW-1:0] cycles;

  assign cycles = $signed({1'b0, cordic_tag.pos}) - $signed({1'b0, last_pos_q});

  always_comb begin
    gap_out_d          = '0;
    gap_out_d.accepted = accept;
    gap_out_d.first    = first;
    gap_out_d.ended    = ended || end_now;
    gap_out_d.phase    = cordic_phase;
    gap_out_d.mag      = cordic_mag;
    gap_out_d.profile  = cordic_tag.profile;
    gap_out_d.k        = cordic_tag.k;
    gap_out_d.adc      = cordic_tag.adc;
    gap_out_d.chirp    = cordic_tag.chirp;
  end

  always_ff @(posedge clk_i) begin
    if (cordic_valid) begin
      gap_out_q  <= gap_out_d;
      gap_diff_q <= measure ? cordic_phase - last_q : '0;
      gap_n_q    <= measure ? cycles : '0;
      gap_beat_q <= cal_cfg_i.beat_nom;
    end
  end

  // Stage 2: multiply n by the nominal advance
  // Multiply the copy of the advance taken in stage 1, because a product that
  // starts at the port misses the clock by the input budget. A whole product
  // misses it too, so stage 2 keeps it as a sum and a carry word and adds only
  // their low half. Only the low 34 bits of the advance count.
  logic                                    prod_valid_q;
  imf_mon_out_t                            prod_out_q;
  logic         [BeatPhaseW-1:0]           prod_diff_q;
  logic         [           1:0][DevW-1:0] prod_words;
  logic         [     LowDevW:0]           prod_low;
  logic         [   LowDevW-1:0]           prod_low_q;
  logic                                    prod_carry_in_q;
  logic         [  HighDevW-1:0]           prod_sum_q;
  logic         [  HighDevW-1:0]           prod_carry_q;

  assign prod_words = advance_product(gap_n_q, gap_beat_q);
  assign prod_low   = {1'b0, prod_words[0][LowDevW-1:0]} + {1'b0, prod_words[1][LowDevW-1:0]};

  always_ff @(posedge clk_i) begin
    if (gap_valid_q) begin
      prod_out_q      <= gap_out_q;
      prod_diff_q     <= gap_diff_q;
      prod_low_q      <= prod_low[LowDevW-1:0];
      prod_carry_in_q <= prod_low[LowDevW];
      prod_sum_q      <= prod_words[0][DevW-1:LowDevW];
      prod_carry_q    <= prod_words[1][DevW-1:LowDevW];
    end
  end

  // Stage 3: add the high half into the expected advance
  logic                          expect_valid_q;
  imf_mon_out_t                  expect_out_q;
  logic         [BeatPhaseW-1:0] expect_diff_q;
  logic         [      DevW-1:0] expect_q;

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      expect_out_q  <= prod_out_q;
      expect_diff_q <= prod_diff_q;
      expect_q      <= {prod_sum_q + prod_carry_q + HighDevW'(prod_carry_in_q), prod_low_q};
    end
  end

  // Stage 4: subtract before the wrap and drop the low fraction bits
  // The floor to 8 fraction bits drops the low bits of the deviation.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [DevW-1:0] deviation;
  /* verilator lint_on UNUSEDSIGNAL */
  imf_mon_out_t            out_d;
  imf_mon_out_t            out_q;
  logic                    valid_q;
  logic                    flag_q;

  assign deviation = {expect_diff_q, BeatNomFracW'(0)} - expect_q;

  always_comb begin
    out_d           = expect_out_q;
    out_d.slope_err = deviation[DevW-1:DevW-SlopeErrW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_valid_q    <= 1'b0;
      prod_valid_q   <= 1'b0;
      expect_valid_q <= 1'b0;
      valid_q        <= 1'b0;
      out_q          <= '0;
      flag_q         <= 1'b0;
    end else begin
      gap_valid_q    <= cordic_valid;
      prod_valid_q   <= gap_valid_q;
      expect_valid_q <= prod_valid_q;
      valid_q        <= expect_valid_q;
      flag_q         <= too_early || (cordic_valid && end_now);
      if (expect_valid_q) begin
        out_q <= out_d;
      end
    end
  end

  assign valid_o = valid_q;
  assign out_o   = out_q;
  assign flag_o  = flag_q;

  // Assertions
`ifndef SYNTHESIS
  logic signed [KW+BeatNomW-1:0] advance_ref;

  assign advance_ref = gap_n_q * gap_beat_q;
`endif

  `IMF_SETTLED(settled, Latency)

  // The end-to-end checks look back Latency clocks, which Verilator flags as costly.
  /* verilator lint_off TICKCOUNT */
  `IMF_ASSERT(TagsFollowSample, valid_o |-> $past(take, Latency) && out_o.profile == $past
                                (rec_i.profile, Latency) && out_o.k == $past(rec_i.k, Latency)
                                && out_o.adc == $past(rec_i.adc, Latency) && out_o.chirp == $past
                                (rec_i.chirp, Latency))
  `IMF_ASSERT(SampleReachesOutput, settled && $past(take, Latency) |-> valid_o)
  /* verilator lint_on TICKCOUNT */
  `IMF_ASSERT(CordicSpacing, arrive_valid_q |=> !arrive_valid_q [* SamplePeriod - 1])
  `IMF_ASSERT(OutputSpacing, valid_o |=> !valid_o [* SamplePeriod - 1])
  `IMF_ASSERT(FirstHasNoError, valid_o && out_o.first |-> out_o.slope_err == '0)
  `IMF_ASSERT(FirstIsAccepted, valid_o && out_o.first |-> out_o.accepted)
  `IMF_ASSERT(AcceptedNotEnded, valid_o && out_o.accepted |-> !out_o.ended)
  `IMF_ASSERT(RejectedHasNoError, valid_o && !out_o.accepted |-> out_o.slope_err == '0)
  `IMF_ASSERT(CyclesNotBackward, gap_valid_q |-> !gap_n_q[KW-1])
  `IMF_ASSERT(ExpectIsProduct, expect_valid_q |-> expect_q == DevW'($past(advance_ref, 2)))
  `IMF_ASSERT_KNOWN(ValidKnown, valid_o)
  `IMF_ASSERT_KNOWN(FlagKnown, flag_o)
  `IMF_ASSERT(OutputKnown, valid_o |-> !$isunknown(out_o))

endmodule
