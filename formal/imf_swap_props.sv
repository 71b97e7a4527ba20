// Bank swap properties

module imf_swap_props
  import imf_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          pfd_stb_i,
    input logic                          lead_in_frame_i,
    input logic                          lead_chirp_start_i,
    input imf_pd_req_t                   bus_req_i,
    input imf_pd_rsp_t                   bus_rsp_o,
    input imf_cal2pd_t                   cal_i,
    input imf_pd2cal_t                   cal_o,
    input logic                          flag_coll_o,
    input logic        [NumProfiles-1:0] fresh_q,
    input logic        [NumProfiles-1:0] recent_q,
    input logic        [NumProfiles-1:0] ready_q
);

  // Age of a bus request in slot 0 clocks after the clock that took it
  // The first slot 0 from the clock after the take decides it, against the
  // lead record there, and from then on it counts as decided.
  localparam int unsigned AgeW = 2;
  localparam logic [AgeW-1:0] AgeNone = 2'd0;
  localparam logic [AgeW-1:0] AgeDecide = 2'd1;
  localparam logic [AgeW-1:0] AgeDecided = 2'd2;

  typedef logic [NumProfiles-1:0] mask_t;

  logic                                    run_q;
  logic                                    run2_q;
  logic                                    stb1_q;
  logic                                    stb2_q;
  logic                                    last_slot0;
  logic                                    lead_in_frame_q;
  logic                                    lead_chirp_start_q;
  imf_pd_req_t                             bus_req_q;
  logic                                    ack_q;
  mask_t                                   sel_q;
  mask_t                                   cal_take_q;
  mask_t                                   cal_take;
  mask_t                                   bus_take;
  mask_t                                   taken;
  mask_t                                   applied;
  mask_t                                   owed_q;
  mask_t                                   owed_d;
  mask_t                                   cal_due_q;
  mask_t                                   cal_due_d;
  logic        [NumProfiles-1:0][AgeW-1:0] age_q;
  logic        [NumProfiles-1:0][AgeW-1:0] age_d;
  mask_t                                   must_apply;

  // Every check looks at the previous clock, whose requests and swaps are now visible
  assign last_slot0 = stb2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q              <= 1'b0;
      run2_q             <= 1'b0;
      stb1_q             <= 1'b0;
      stb2_q             <= 1'b0;
      lead_in_frame_q    <= 1'b0;
      lead_chirp_start_q <= 1'b0;
      bus_req_q          <= '0;
      ack_q              <= 1'b0;
      sel_q              <= '0;
      cal_take_q         <= '0;
    end else begin
      run_q              <= 1'b1;
      run2_q             <= run_q;
      stb1_q             <= pfd_stb_i;
      stb2_q             <= stb1_q;
      lead_in_frame_q    <= lead_in_frame_i;
      lead_chirp_start_q <= lead_chirp_start_i;
      bus_req_q          <= bus_req_i;
      ack_q              <= bus_rsp_o.ack;
      sel_q              <= cal_o.sel;
      cal_take_q         <= cal_take;
    end
  end

  // Requests taken and swaps applied in the previous clock
  // A bus swap is taken in the clock before its answer without error.
  always_comb begin
    cal_take = '0;
    if (cal_i.swap_req) begin
      cal_take[cal_i.profile] = 1'b1;
    end
    bus_take = '0;
    if (bus_rsp_o.ack && !bus_rsp_o.err && bus_req_i.op == PdOpSwap) begin
      bus_take = bus_req_i.swap_mask;
    end
    taken   = cal_take_q | bus_take;
    applied = cal_o.sel ^ sel_q;
  end

  // Count the swaps owed and the point from which each one is due
  always_comb begin
    owed_d    = (owed_q & ~applied) | taken;
    cal_due_d = (cal_due_q & ~applied) | cal_take_q;
    for (int p = 0; p < NumProfiles; p++) begin
      age_d[p] = applied[p] ? AgeNone : age_q[p];
      if (last_slot0 && age_d[p] != AgeNone && age_d[p] != AgeDecided) begin
        age_d[p] = age_d[p] + AgeW'(1);
      end
      if (bus_take[p] && age_d[p] == AgeNone) begin
        age_d[p] = AgeW'(1);
      end

      must_apply[p] = owed_q[p] && (lead_in_frame_q ?
          (last_slot0 && lead_chirp_start_q && (cal_due_q[p] || age_q[p] == AgeDecided)) :
          (cal_due_q[p] || age_q[p] == AgeDecided ||
           (last_slot0 && age_q[p] == AgeDecide)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q    <= '0;
      cal_due_q <= '0;
      age_q     <= '0;
    end else begin
      owed_q    <= owed_d;
      cal_due_q <= cal_due_d;
      age_q     <= age_d;
    end
  end

  // Strobe one clock in three, from the third clock after reset
  SwapStbSpacing_M :
  assume property (@(posedge clk_i) !rst_ni || !pfd_stb_i || (!stb1_q && !stb2_q));
  SwapStbEveryThird_M :
  assume property (@(posedge clk_i) !rst_ni || !run2_q || pfd_stb_i || stb1_q || stb2_q);

  // Bus request held until acknowledged, then dropped
  SwapBusReqHeld_M :
  assume property (@(posedge clk_i)
      !rst_ni || !run_q || !bus_req_q.req || ack_q || bus_req_i == bus_req_q);
  SwapBusReqDrops_M :
  assume property (@(posedge clk_i) !rst_ni || !ack_q || !bus_req_i.req);

  // Every accepted request is applied once, merged requests are reported
  for (genvar p = 0; p < NumProfiles; p++) begin : g_prof
    SwapOnlyWhenOwed_A :
    assert property (@(posedge clk_i) !rst_ni || !run_q || !applied[p] || owed_q[p]);
    SwapDueApplied_A :
    assert property (@(posedge clk_i) !rst_ni || !run_q || !must_apply[p] || applied[p]);
    SwapPendIsOwed_A :
    assert property (@(posedge clk_i) !rst_ni || !run_q || cal_o.pend[p] == owed_d[p]);
  end

  // Tie the aging and ready bits of the unit to the model, so that the induction closes
  // A request may be ready earlier than the model says, so readiness is bounded from one side.
  for (genvar p = 0; p < NumProfiles; p++) begin : g_lemma
    SwapReadyLemma_A :
    assert property (@(posedge clk_i)
        !rst_ni || !run_q || !(cal_due_d[p] || age_d[p] == AgeDecided) || ready_q[p]);
    SwapAgingLemma_A :
    assert property (@(posedge clk_i)
        !rst_ni || !run_q || !(fresh_q[p] || recent_q[p]) || age_d[p] != AgeNone);
    SwapRecentLemma_A :
    assert property (@(posedge clk_i) !rst_ni || !run_q || !recent_q[p] || stb1_q);
    SwapYoungLemma_A :
    assert property (@(posedge clk_i)
        !rst_ni || !run_q || age_d[p] != AgeDecide || fresh_q[p] || recent_q[p]);
    SwapDecideLemma_A :
    assert property (@(posedge clk_i)
        !rst_ni || !run_q || age_d[p] != AgeDecide || !stb1_q || recent_q[p]);
    SwapModelLemma_A :
    assert property (@(posedge clk_i)
        !rst_ni || !(cal_due_q[p] || age_q[p] != AgeNone) || owed_q[p]);
  end

  SwapMergeFlagged_A :
  assert property (@(posedge clk_i)
      !rst_ni || !run_q || flag_coll_o == |(taken & owed_q & ~applied));

endmodule
