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

  typedef logic [NumProfiles-1:0] mask_t;

  logic run_q;
  logic run2_q;
  logic stb1_q;
  logic stb2_q;
  logic last_slot0;
  logic last_in_frame;
  logic last_chirp_start;
  logic lead_in_frame_q;
  logic lead_chirp_start_q;
  imf_pd_req_t bus_req_q;
  logic ack_q;
  mask_t sel_q;
  mask_t cal_take_q;
  mask_t cal_take;
  mask_t bus_take;
  mask_t applied;
  mask_t landing;
  mask_t due_owed;
  mask_t due_landing;
  mask_t must_apply;
  mask_t merged;
  mask_t flight_q;
  mask_t flight_d;
  mask_t owed_q;
  mask_t owed_d;

  // Every check looks at the previous clock, whose requests and swaps are now visible
  assign last_slot0       = stb2_q;
  assign last_in_frame    = lead_in_frame_q;
  assign last_chirp_start = lead_chirp_start_q;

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
  // A bus swap is taken in the clock before its answer without error. Its
  // write completes two clocks after the take, in the PFD cycle that follows
  // the clock that took it, so it lands in the first slot 0 after the take.
  always_comb begin
    cal_take = '0;
    if (cal_i.swap_req) begin
      cal_take[cal_i.profile] = 1'b1;
    end
    bus_take = '0;
    if (bus_rsp_o.ack && !bus_rsp_o.err && bus_req_i.op == PdOpSwap) begin
      bus_take = bus_req_i.swap_mask;
    end
    applied = cal_o.sel ^ sel_q;
    landing = last_slot0 ? flight_q : '0;
  end

  // Decide what was due in the previous clock and what stays owed
  // Inside a frame the owed swap is due at a chirp start and a request landing
  // there waits. Outside a frame both are due at once. A calibration request
  // joins the owed swap after the clock that took it.
  always_comb begin
    due_owed = (!last_in_frame || (last_slot0 && last_chirp_start)) ? owed_q : '0;
    due_landing = !last_in_frame ? landing : '0;
    must_apply = due_owed | due_landing;

    owed_d = (owed_q & ~due_owed) | (landing & ~due_landing) | cal_take_q;
    flight_d = (flight_q & ~landing) | bus_take;

    merged = ((owed_q & ~due_owed) & (landing | cal_take_q))
           | (landing & ~due_landing & cal_take_q)
           | (due_owed & due_landing)
           | (flight_q & ~landing & bus_take);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      flight_q <= '0;
    end else begin
      owed_q   <= owed_d;
      flight_q <= flight_d;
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

  // Every accepted request is applied once, at its point, merges are reported
  for (genvar p = 0; p < NumProfiles; p++) begin : g_prof
    SwapOnlyWhenDue_A :
    assert property (@(posedge clk_i) !rst_ni || !run_q || !applied[p] || must_apply[p]);
    SwapDueApplied_A :
    assert property (@(posedge clk_i) !rst_ni || !run_q || !must_apply[p] || applied[p]);
    SwapPendIsOwed_A :
    assert property (@(posedge clk_i)
        !rst_ni || !run_q || cal_o.pend[p] == (owed_d[p] || flight_d[p]));
  end

  SwapMergeFlagged_A :
  assert property (@(posedge clk_i) !rst_ni || !run_q || flag_coll_o == |merged);

  // Tie the aging and ready bits of the unit to the model, so that the induction closes
  for (genvar p = 0; p < NumProfiles; p++) begin : g_lemma
    SwapReadyLemma_A :
    assert property (@(posedge clk_i) !rst_ni || !run_q || ready_q[p] == owed_d[p]);
    SwapFlightLemma_A :
    assert property (@(posedge clk_i)
        !rst_ni || !run_q || (fresh_q[p] || recent_q[p]) == flight_d[p]);
    SwapRecentLemma_A :
    assert property (@(posedge clk_i) !rst_ni || !run_q || !recent_q[p] || stb1_q);
    SwapFreshLemma_A :
    assert property (@(posedge clk_i) !rst_ni || !run_q || !fresh_q[p] || !stb1_q);
  end

endmodule
