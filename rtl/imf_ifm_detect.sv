// Interference detection lanes

module imf_ifm_detect
  import imf_ifm_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  imf_ifm_beat_t                            beat_i,
    output imf_ifm_flag_t                            flag_o,
    output logic                                     clip_o,
    output logic          [NumStreams-1:0][RefW-1:0] ref_level_o
);

  `include "imf_assert.svh"

  // Word formats
  localparam int unsigned ProductW = KW + RefCmpW;
  localparam int unsigned HalfW = RefW / 2;
  localparam int unsigned Reductions = KW - 2;
  localparam int unsigned RowQueue = KW + 2 * Reductions;
  localparam int unsigned CmpShift = RefW - RefCmpW;
  localparam logic [BeatW-1:0] LastBeat = BeatW'(LaneStreams - 1);
  localparam int unsigned PipeStages = DetectLat - 1;

  // Largest level, a full-scale step on every set
  localparam logic [RefW-1:0] RefMax = RefW'((2 ** SampleW) - 1) << RefFracW;

  // Set fields that travel with a beat
  typedef struct packed {
    logic [BeatW-1:0]  beat;
    logic              first;
    logic [GuardW-1:0] index;
    logic [SlotW-1:0]  slot;
    imf_ifm_det_cfg_t  det;
    imf_ifm_mask_cfg_t mask;
  } beat_tag_t;

  // Multiply the level by k into a sum word and a carry word
  function automatic logic [1:0][ProductW-1:0] level_product(input logic [KW-1:0] k,
                                                             input logic [RefCmpW-1:0] level);
    logic [RowQueue-1:0][ProductW-1:0] queue;
    logic [ProductW-1:0]               left;
    logic [ProductW-1:0]               middle;
    logic [ProductW-1:0]               right;
    queue = '0;
    for (int row = 0; row < KW; row++) begin
      queue[row] = (ProductW'(level) << row) & {ProductW{k[row]}};
    end
    for (int step = 0; step < Reductions; step++) begin
      left               = queue[3*step];
      middle             = queue[3*step+1];
      right              = queue[3*step+2];
      queue[KW+2*step]   = left ^ middle ^ right;
      queue[KW+2*step+1] = ((left & middle) | (left & right) | (middle & right)) << 1;
    end
    return {queue[RowQueue-1], queue[RowQueue-2]};
  endfunction

  // Stream state
  logic      [NumStreams-1:0][SampleW-1:0] prev_q;
  logic      [NumStreams-1:0][   RefW-1:0] ref_q;

  // Read the state of both lanes at the beat
  beat_tag_t                               beat_tag;
  logic      [  NumLanes-1:0][SampleW-1:0] beat_prev;
  logic      [  NumLanes-1:0][   RefW-1:0] beat_ref;

  always_comb begin
    beat_tag.beat  = beat_i.beat;
    beat_tag.first = beat_i.first;
    beat_tag.index = beat_i.index;
    beat_tag.slot  = beat_i.slot;
    beat_tag.det   = beat_i.det;
    beat_tag.mask  = beat_i.mask;
    for (int lane = 0; lane < NumLanes; lane++) begin
      beat_prev[lane] = prev_q[lane*LaneStreams+int'(beat_i.beat)];
      beat_ref[lane]  = ref_q[lane*LaneStreams+int'(beat_i.beat)];
    end
  end

  // Stage 1: beat register
  logic                                  valid1_q;
  beat_tag_t                             tag1_q;
  logic      [NumLanes-1:0][SampleW-1:0] sample1_q;
  logic      [NumLanes-1:0][SampleW-1:0] prev1_q;
  logic      [NumLanes-1:0][   RefW-1:0] ref1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      tag1_q   <= '0;
    end else begin
      valid1_q <= beat_i.valid;
      if (beat_i.valid) begin
        tag1_q <= beat_tag;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_i.valid) begin
      sample1_q <= beat_i.sample;
      prev1_q   <= beat_prev;
      ref1_q    <= beat_ref;
    end
  end

  // Stage 2: difference, magnitude, clip test, product rows and level shift
  // The threshold product leaves this stage as a sum word and a carry word.
  logic      [NumLanes-1:0][MagW-1:0]               mag;
  logic      [NumLanes-1:0]                         clip_hit;
  logic      [NumLanes-1:0][     1:0][ProductW-1:0] product_rows;
  logic      [NumLanes-1:0]                         exact;
  logic                                             valid2_q;
  beat_tag_t                                        tag2_q;
  logic      [NumLanes-1:0][MagW-1:0]               mag2_q;
  logic      [NumLanes-1:0]                         clip2_q;
  logic      [NumLanes-1:0][     1:0][ProductW-1:0] product_rows2_q;
  logic      [NumLanes-1:0][RefW-1:0]               ref2_q;
  logic      [NumLanes-1:0][RefW-1:0]               shifted2_q;
  logic      [NumLanes-1:0]                         exact2_q;
  logic                                             clip_q;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic signed [MagW-1:0] difference;
      logic signed [MagW-1:0] sample;
      logic        [MagW-1:0] sample_abs;
      sample = MagW'($signed(sample1_q[lane]));
      difference = sample - MagW'($signed(prev1_q[lane]));
      mag[lane] = difference[MagW-1] ? $unsigned(-difference) : $unsigned(difference);
      sample_abs = sample[MagW-1] ? $unsigned(-sample) : $unsigned(sample);
      clip_hit[lane] = sample_abs >= MagW'(tag1_q.det.clip);
      product_rows[lane] = level_product(tag1_q.det.k, ref1_q[lane][RefW-1:CmpShift]);
      exact[lane] = (ref1_q[lane] & ~({RefW{1'b1}} << tag1_q.det.shift)) == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
      tag2_q   <= '0;
      clip_q   <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
      clip_q   <= valid1_q && tag1_q.det.detect_en && (|clip_hit);
      if (valid1_q) begin
        tag2_q <= tag1_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      mag2_q          <= mag;
      clip2_q         <= clip_hit;
      product_rows2_q <= product_rows;
      ref2_q          <= ref1_q;
      for (int lane = 0; lane < NumLanes; lane++) begin
        shifted2_q[lane] <= ref1_q[lane] >> tag1_q.det.shift;
      end
      exact2_q <= exact;
    end
  end

  // Stage 3: threshold product and the new level in carry-save form
  // The new level is R + floor(-R / 2^shift) + a x 2^(23 - shift), because
  // a x 2^23 is a multiple of 2^shift. The middle term is the complement of
  // R >> shift, plus one when no bit of R is shifted out, and that one is
  // kept apart as the carry into the final add.
  logic      [NumLanes-1:0][ProductW-1:0] product;
  logic      [NumLanes-1:0][    RefW-1:0] level_sum;
  logic      [NumLanes-1:0][    RefW-1:0] level_carry;
  logic      [NumLanes-1:0]               above_floor;
  logic                                   valid3_q;
  beat_tag_t                              tag3_q;
  logic      [NumLanes-1:0][    MagW-1:0] mag3_q;
  logic      [NumLanes-1:0]               clip3_q;
  logic      [NumLanes-1:0]               above_floor3_q;
  logic      [NumLanes-1:0][ProductW-1:0] product3_q;
  logic      [NumLanes-1:0][    RefW-1:0] level_sum3_q;
  logic      [NumLanes-1:0][    RefW-1:0] level_carry3_q;
  logic      [NumLanes-1:0]               exact3_q;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [ShiftW:0] up;
      logic [RefW-1:0] gain;
      logic [RefW-1:0] drop;
      up = (ShiftW + 1)'(RefFracW) - (ShiftW + 1)'(tag2_q.det.shift);
      gain = RefW'(mag2_q[lane]) << up;
      drop = ~shifted2_q[lane];
      product[lane] = product_rows2_q[lane][0] + product_rows2_q[lane][1];
      level_sum[lane] = ref2_q[lane] ^ drop ^ gain;
      level_carry[lane] = ((ref2_q[lane] & drop) | (ref2_q[lane] & gain) | (drop & gain)) << 1;
      above_floor[lane] = mag2_q[lane] > MagW'(tag2_q.det.floor);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
      tag3_q   <= '0;
    end else begin
      valid3_q <= valid2_q;
      if (valid2_q) begin
        tag3_q <= tag2_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      mag3_q         <= mag2_q;
      clip3_q        <= clip2_q;
      above_floor3_q <= above_floor;
      product3_q     <= product;
      level_sum3_q   <= level_sum;
      level_carry3_q <= level_carry;
      exact3_q       <= exact2_q;
    end
  end

  // Stage 4: compare, raw flag and low half of the new level
  // The high half is added on the way into the level register, to keep a
  // single 40-bit carry chain out of any one clock.
  logic          [NumLanes-1:0]            raw;
  logic          [NumLanes-1:0]            ref_we;
  logic          [NumLanes-1:0][HalfW-1:0] ref_low;
  logic          [NumLanes-1:0]            ref_low_carry;
  imf_ifm_flag_t                           flag_d;
  imf_ifm_flag_t                           flag_q;
  logic          [NumLanes-1:0]            ref_we4_q;
  logic          [   BeatW-1:0]            ref_beat4_q;
  logic          [NumLanes-1:0][HalfW-1:0] ref_low4_q;
  logic          [NumLanes-1:0]            ref_low_carry4_q;
  logic          [NumLanes-1:0][HalfW-1:0] ref_high_sum4_q;
  logic          [NumLanes-1:0][HalfW-1:0] ref_high_carry4_q;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic above_level;
      above_level = ProductW'({mag3_q[lane], {(KFracW + RefCmpFracW) {1'b0}}}) > product3_q[lane];
      raw[lane] = tag3_q.det.detect_en
                && (clip3_q[lane] || (!tag3_q.first && above_floor3_q[lane] && above_level));
      ref_we[lane] = valid3_q
                   && (tag3_q.first ? tag3_q.det.ref_clear : tag3_q.det.detect_en && !raw[lane]);
      {ref_low_carry[lane], ref_low[lane]} = (HalfW + 1)'(level_sum3_q[lane][HalfW-1:0])
                                           + (HalfW + 1)'(level_carry3_q[lane][HalfW-1:0])
                                           + (HalfW + 1)'(exact3_q[lane]);
    end
  end

  always_comb begin
    flag_d = '0;
    if (valid3_q) begin
      flag_d.valid = 1'b1;
      flag_d.beat  = tag3_q.beat;
      flag_d.first = tag3_q.first;
      flag_d.index = tag3_q.index;
      flag_d.slot  = tag3_q.slot;
      flag_d.flag  = raw;
      flag_d.mask  = tag3_q.mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q      <= '0;
      ref_we4_q   <= '0;
      ref_beat4_q <= '0;
    end else begin
      flag_q    <= flag_d;
      ref_we4_q <= ref_we;
      if (valid3_q) begin
        ref_beat4_q <= tag3_q.beat;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (tag3_q.first) begin
          ref_low4_q[lane]        <= '0;
          ref_low_carry4_q[lane]  <= 1'b0;
          ref_high_sum4_q[lane]   <= '0;
          ref_high_carry4_q[lane] <= '0;
        end else begin
          ref_low4_q[lane]        <= ref_low[lane];
          ref_low_carry4_q[lane]  <= ref_low_carry[lane];
          ref_high_sum4_q[lane]   <= level_sum3_q[lane][RefW-1:HalfW];
          ref_high_carry4_q[lane] <= level_carry3_q[lane][RefW-1:HalfW];
        end
      end
    end
  end

  // Update the stream state
  // The previous sample is replaced at the beat itself and the level four
  // clocks later, so both are back before the stream's next beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (ref_we4_q[lane]) begin
          ref_q[lane*LaneStreams+int'(ref_beat4_q)] <= {
            ref_high_sum4_q[lane] + ref_high_carry4_q[lane] + HalfW'(ref_low_carry4_q[lane]),
            ref_low4_q[lane]
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_i.valid) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        prev_q[lane*LaneStreams+int'(beat_i.beat)] <= beat_i.sample[lane];
      end
    end
  end

  assign flag_o      = flag_q;
  assign clip_o      = clip_q;
  assign ref_level_o = ref_q;

  // Assertions
`ifndef SYNTHESIS
  logic stream_busy;

  assign stream_busy = (valid1_q && tag1_q.beat == beat_i.beat)
                     || (valid2_q && tag2_q.beat == beat_i.beat)
                     || (valid3_q && tag3_q.beat == beat_i.beat)
                     || ((|ref_we4_q) && ref_beat4_q == beat_i.beat);
`endif

  `IMF_SETTLED(settled, DetectLat)

  // Lane schedule
  `IMF_ASSERT(BeatFollows, beat_i.valid && beat_i.beat != '0 |-> $past(beat_i.valid) && $past
                           (beat_i.beat) == beat_i.beat - 1'b1)
  `IMF_ASSERT(BeatRuns,
              beat_i.valid && beat_i.beat != LastBeat |=> beat_i.valid && beat_i.beat == $past
              (beat_i.beat) + 1'b1)
  `IMF_ASSERT(BeatSetFields, beat_i.valid && beat_i.beat != '0 |-> beat_i.first == $past
                             (beat_i.first) && beat_i.index == $past(beat_i.index)
                             && beat_i.slot == $past(beat_i.slot) && beat_i.det == $past
                             (beat_i.det) && beat_i.mask == $past(beat_i.mask))

  // State written back before the stream's next read
  `IMF_ASSERT(StateReturned, beat_i.valid |-> !stream_busy)
  `IMF_ASSERT(StagesInOrder, valid3_q |-> $past(valid1_q, PipeStages - 1))

  // Output timing and tags
  `IMF_ASSERT(FlagLatency, settled |-> flag_o.valid == $past(beat_i.valid, DetectLat))
  `IMF_ASSERT(FlagTags, flag_o.valid |-> flag_o.beat == $past(beat_i.beat, DetectLat)
                        && flag_o.first == $past(beat_i.first, DetectLat) && flag_o.index == $past
                        (beat_i.index, DetectLat) && flag_o.slot == $past(beat_i.slot, DetectLat)
                        && flag_o.mask == $past(beat_i.mask, DetectLat))
  `IMF_ASSERT(FlagIdle, !flag_o.valid |-> flag_o == '0)
  `IMF_ASSERT(NoFlagDisabled, flag_o.valid && !$past(beat_i.det.detect_en, DetectLat)
                              |-> flag_o.flag == '0)
  `IMF_ASSERT(ClipEnabled, clip_o |-> $past(valid1_q) && $past(tag1_q.det.detect_en))

  // Reference range
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_ref_check
    `IMF_ASSERT(RefInRange, ref_q[stream] <= RefMax)
  end

  `IMF_ASSERT_KNOWN(FlagKnown, flag_o)
  `IMF_ASSERT_KNOWN(ClipKnown, clip_o)
  `IMF_ASSERT_KNOWN(RefKnown, ref_level_o)

endmodule
