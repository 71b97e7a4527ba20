// Frequency control word ramp

module imf_ramp
  import imf_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        pfd_stb_i,
    input  imf_rec_t                    rec_i,
    input  imf_chirp_ctx_t              ctx_i,
    input  logic           [StartW-1:0] park_i,
    input  logic                        park_load_i,
    output imf_rec_t                    rec_o,
    output imf_fcw_t                    fcw_o,
    output logic                        flag_range_o
);

  `include "imf_assert.svh"

  localparam int unsigned SumW = FcwW + 2;
  localparam int unsigned DiffLoW = 20;
  localparam int unsigned DiffHiW = SumW - DiffLoW;
  localparam int unsigned WordHiW = FcwW - DiffLoW;

  typedef logic signed [SumW-1:0] sum_t;

  // Parking word
  logic        [  StartW-1:0] park_q;
  logic                       park_pend_q;
  logic                       park_apply_q;
  logic        [  StartW-1:0] park_word_q;

  // Chirp context copy
  logic signed [  SlopeW-1:0] slope_q;
  imf_fcw_t                   next_start_q;
  logic        [RetStepW-1:0] ret_step_q;

  // Upper halves of the operands
  logic        [ WordHiW-1:0] word_hi;
  logic        [ DiffHiW-1:0] slope_hi;
  logic        [ WordHiW-1:0] step_hi;

  // Slot 0 results
  logic        [   DiffLoW:0] s1_sum_lo_q;
  logic        [ DiffHiW-1:0] s1_sum_hi_q;
  logic        [ DiffHiW-1:0] s1_sum_hic_q;
  logic        [   DiffLoW:0] s1_diff_lo_q;
  logic        [ DiffHiW-1:0] s1_diff_hi_q;
  logic        [ DiffHiW-1:0] s1_diff_hib_q;
  logic        [   DiffLoW:0] s1_up_lo_q;
  logic        [ WordHiW-1:0] s1_up_hi_q;
  logic        [ WordHiW-1:0] s1_up_hic_q;
  logic        [   DiffLoW:0] s1_down_lo_q;
  logic        [ WordHiW-1:0] s1_down_hi_q;
  logic        [ WordHiW-1:0] s1_down_hib_q;

  // Slot 1 results
  sum_t                       s1_sum;
  imf_fcw_t                   s1_up;
  imf_fcw_t                   s1_down;
  sum_t                       s1_diff;
  sum_t                       step_term;
  logic        [   DiffLoW:0] tail_lo;
  logic        [ DiffHiW-1:0] tail_hi;
  logic        [ DiffHiW-1:0] tail_hic;
  imf_fcw_t                   s2_ramp_q;
  logic                       s2_sat_q;
  logic                       s2_tail_carry_q;
  logic                       s2_tail_neg_q;
  logic                       s2_tail_negc_q;
  logic                       s2_rise_q;
  imf_fcw_t                   s2_up_q;
  imf_fcw_t                   s2_down_q;

  // Slot 2 result
  logic                       ret_done;
  imf_fcw_t                   fcw_d;
  imf_fcw_t                   fcw_q;
  logic                       ramp_add;
  logic                       range_hit;
  logic                       flag_range_q;
  imf_rec_t                   rec_q;

  // Capture PARK writes for the next PFD edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q       <= ParkReset;
      park_pend_q  <= 1'b0;
      park_apply_q <= 1'b0;
      park_word_q  <= ParkReset;
    end else begin
      if (park_load_i) begin
        park_q <= park_i;
      end
      if (pfd_stb_i) begin
        park_apply_q <= park_pend_q || park_load_i;
        park_word_q  <= park_load_i ? park_i : park_q;
        park_pend_q  <= 1'b0;
      end else if (park_load_i) begin
        park_pend_q <= 1'b1;
      end
    end
  end

  // Copy the chirp context
  // The adders read this copy so that they start from a register. The copy
  // lags by one clock, which is safe because slope, step and target never
  // change in the PFD cycle before a cycle that uses them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_q      <= '0;
      next_start_q <= '0;
      ret_step_q   <= '0;
    end else begin
      slope_q      <= ctx_i.slope;
      next_start_q <= ctx_i.next_start;
      ret_step_q   <= ctx_i.ret_step;
    end
  end

  // Upper halves of the operands
  assign word_hi  = fcw_q[FcwW-1:DiffLoW];
  assign slope_hi = DiffHiW'($signed(slope_q[SlopeW-1:DiffLoW]));
  assign step_hi  = WordHiW'(ret_step_q[RetStepW-1:DiffLoW]);

  // Add the slope, measure the return distance and step toward the target
  // The stages recompute every clock. Their inputs change only at PFD edges,
  // so each stage holds the value of this PFD cycle when the next one takes it.
  // The sums are too long for one clock as single adds. Their lower halves
  // keep the carry or borrow and their upper halves come with and without it,
  // so the next clock only selects.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_sum_lo_q   <= '0;
      s1_sum_hi_q   <= '0;
      s1_sum_hic_q  <= '0;
      s1_diff_lo_q  <= '0;
      s1_diff_hi_q  <= '0;
      s1_diff_hib_q <= '0;
      s1_up_lo_q    <= '0;
      s1_up_hi_q    <= '0;
      s1_up_hic_q   <= '0;
      s1_down_lo_q  <= '0;
      s1_down_hi_q  <= '0;
      s1_down_hib_q <= '0;
    end else begin
      s1_sum_lo_q   <= {1'b0, fcw_q[DiffLoW-1:0]} + {1'b0, slope_q[DiffLoW-1:0]};
      s1_sum_hi_q   <= DiffHiW'(word_hi) + slope_hi;
      s1_sum_hic_q  <= DiffHiW'(word_hi) + slope_hi + DiffHiW'(1);
      s1_diff_lo_q  <= {1'b0, next_start_q[DiffLoW-1:0]} - {1'b0, fcw_q[DiffLoW-1:0]};
      s1_diff_hi_q  <= DiffHiW'(next_start_q[FcwW-1:DiffLoW]) - DiffHiW'(word_hi);
      s1_diff_hib_q <= DiffHiW'(next_start_q[FcwW-1:DiffLoW]) + ~DiffHiW'(word_hi);
      s1_up_lo_q    <= {1'b0, fcw_q[DiffLoW-1:0]} + {1'b0, ret_step_q[DiffLoW-1:0]};
      s1_up_hi_q    <= word_hi + step_hi;
      s1_up_hic_q   <= word_hi + step_hi + WordHiW'(1);
      s1_down_lo_q  <= {1'b0, fcw_q[DiffLoW-1:0]} - {1'b0, ret_step_q[DiffLoW-1:0]};
      s1_down_hi_q  <= word_hi - step_hi;
      s1_down_hib_q <= word_hi + ~step_hi;
    end
  end

  // Join the halves of the sums and of the distance
  assign s1_sum = {s1_sum_lo_q[DiffLoW] ? s1_sum_hic_q : s1_sum_hi_q, s1_sum_lo_q[DiffLoW-1:0]};
  assign s1_up = {s1_up_lo_q[DiffLoW] ? s1_up_hic_q : s1_up_hi_q, s1_up_lo_q[DiffLoW-1:0]};
  assign s1_down = {
    s1_down_lo_q[DiffLoW] ? s1_down_hib_q : s1_down_hi_q, s1_down_lo_q[DiffLoW-1:0]
  };
  assign s1_diff = {
    s1_diff_lo_q[DiffLoW] ? s1_diff_hib_q : s1_diff_hi_q, s1_diff_lo_q[DiffLoW-1:0]
  };

  // Compare the distance with the return step
  // Adding the inverted step tests distance <= step as distance - step - 1 < 0. Only the sign
  // of that sum counts, so its lower half keeps the carry, the sign of its upper half comes
  // with and without it, and slot 2 selects.
  assign step_term = s1_diff[SumW-1] ? sum_t'(ret_step_q) : ~sum_t'(ret_step_q);
  assign tail_lo = {1'b0, s1_diff[DiffLoW-1:0]} + {1'b0, step_term[DiffLoW-1:0]};
  assign tail_hi = s1_diff[SumW-1:DiffLoW] + step_term[SumW-1:DiffLoW];
  assign tail_hic = s1_diff[SumW-1:DiffLoW] + step_term[SumW-1:DiffLoW] + DiffHiW'(1);

  // Saturate the ramp sum and step toward the target
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_ramp_q       <= '0;
      s2_sat_q        <= 1'b0;
      s2_tail_carry_q <= 1'b0;
      s2_tail_neg_q   <= 1'b0;
      s2_tail_negc_q  <= 1'b0;
      s2_rise_q       <= 1'b0;
      s2_up_q         <= '0;
      s2_down_q       <= '0;
    end else begin
      if (s1_sum[SumW-1]) begin
        s2_ramp_q <= '0;
        s2_sat_q  <= 1'b1;
      end else if (s1_sum[SumW-2]) begin
        s2_ramp_q <= FcwMax;
        s2_sat_q  <= 1'b1;
      end else begin
        s2_ramp_q <= s1_sum[FcwW-1:0];
        s2_sat_q  <= 1'b0;
      end
      s2_tail_carry_q <= tail_lo[DiffLoW];
      s2_tail_neg_q   <= tail_hi[DiffHiW-1];
      s2_tail_negc_q  <= tail_hic[DiffHiW-1];
      s2_rise_q       <= !s1_diff[SumW-1];
      s2_up_q         <= s1_up;
      s2_down_q       <= s1_down;
    end
  end

  // The return reaches the target when the distance is at most the step
  assign ret_done = s2_rise_q == (s2_tail_carry_q ? s2_tail_negc_q : s2_tail_neg_q);

  // Select the word of this lead cycle
  always_comb begin
    fcw_d    = fcw_q;
    ramp_add = 1'b0;
    unique case (rec_i.phase)
      PhaseIdle: begin
        fcw_d = ctx_i.start;
      end
      PhaseRamp: begin
        if (rec_q.phase == PhaseIdle) begin
          fcw_d = ctx_i.start;
        end else begin
          fcw_d    = s2_ramp_q;
          ramp_add = 1'b1;
        end
      end
      PhaseReturn: begin
        if (rec_q.phase == PhaseRamp) begin
          fcw_d    = s2_ramp_q;
          ramp_add = 1'b1;
        end else if (ret_done) begin
          fcw_d = ctx_i.next_start;
        end else if (s2_rise_q) begin
          fcw_d = s2_up_q;
        end else begin
          fcw_d = s2_down_q;
        end
      end
      default: begin
        if (park_apply_q) begin
          fcw_d = {park_word_q, SubW'(0)};
        end
      end
    endcase
  end

  assign range_hit = (ramp_add && s2_sat_q) || (rec_i.chirp_start && ctx_i.start_sat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fcw_q        <= {ParkReset, SubW'(0)};
      rec_q        <= '0;
      flag_range_q <= 1'b0;
    end else begin
      flag_range_q <= pfd_stb_i && range_hit;
      if (pfd_stb_i) begin
        fcw_q <= fcw_d;
        rec_q <= rec_i;
      end
    end
  end

  assign fcw_o        = fcw_q;
  assign rec_o        = rec_q;
  assign flag_range_o = flag_range_q;

  // Keep the context of the previous PFD cycle for the checks
`ifndef SYNTHESIS
  logic signed [  SlopeW-1:0] slope_prev_q;
  imf_fcw_t                   target_prev_q;
  logic        [RetStepW-1:0] step_prev_q;
  logic                       return_on;
  logic                       on_target;
  logic                       target_settled;

  always @(posedge clk_i) begin
    if (pfd_stb_i) begin
      slope_prev_q  <= ctx_i.slope;
      target_prev_q <= ctx_i.next_start;
      step_prev_q   <= ctx_i.ret_step;
    end
  end

  assign return_on = rec_i.phase == PhaseReturn && rec_q.phase == PhaseReturn;
  assign on_target = fcw_q == ctx_i.next_start;
  assign target_settled = target_prev_q == ctx_i.next_start && step_prev_q == ctx_i.ret_step;
`endif

  `IMF_ASSERT_STB(IdleHoldsStart_A, rec_i.phase == PhaseIdle |-> fcw_d == ctx_i.start)
  `IMF_ASSERT_STB(StayOnTarget_A, return_on && on_target |-> fcw_d == ctx_i.next_start)
  `IMF_ASSERT_STB(SlopeSettled_A, ramp_add |-> slope_prev_q == ctx_i.slope)
  `IMF_ASSERT_STB(TargetSettled_A, return_on |-> target_settled)
  `IMF_ASSERT_KNOWN(FcwKnown_A, fcw_o)

`ifndef SYNTHESIS
  // Check every ramp word against S + k x slope until a saturation
  logic chirp_sat_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chirp_sat_q <= 1'b0;
    end else if (pfd_stb_i) begin
      logic   chirp_sat;
      longint expected;
      chirp_sat = rec_i.chirp_start ? ctx_i.start_sat : chirp_sat_q;
      expected  = longint'(ctx_i.start) + longint'(rec_i.k) * longint'(ctx_i.slope);
      if (ramp_add) begin
        chirp_sat = chirp_sat || s2_sat_q;
        if (!chirp_sat && longint'(fcw_d) != expected) begin
          $error("%m: FCW %0h at k = %0d differs from S + k x slope = %0h", fcw_d, rec_i.k,
                 expected);
        end
      end
      chirp_sat_q <= chirp_sat;
    end
  end
`endif

endmodule
