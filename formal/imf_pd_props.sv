// Table bank properties

module imf_pd_props
  import imf_pkg::*;
#(
    parameter int unsigned NumBanks = 2
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       pfd_stb_i,
    input logic                                       lead_in_frame_i,
    input logic                                       lead_chirp_start_i,
    input imf_rec_t                                   rec_i,
    input imf_pd_req_t                                bus_req_i,
    input imf_pd_rsp_t                                bus_rsp_o,
    input imf_cal2pd_t                                cal_i,
    input imf_pd2cal_t                                cal_o,
    input logic        [NumBanks-1:0]                 pd_use,
    input logic        [NumBanks-1:0][PdRamAddrW-1:0] pd_addr,
    input logic        [NumBanks-1:0]                 ram_req,
    input logic        [NumBanks-1:0]                 ram_we,
    input logic        [NumBanks-1:0][PdRamAddrW-1:0] ram_addr
);

  // Swap deadlines outside a frame, in clocks after the clock that takes the request
  // A bus swap is decided in the slot 0 after the strobe that follows it and
  // toggles sel at most 3 clocks after it is taken, one after its write
  // completes. A calibration request toggles sel in the next clock.
  localparam int unsigned BusSwapBound = 3;
  localparam int unsigned CalSwapBound = 1;
  // A bus access waits at most two slots for a free RAM clock
  localparam int unsigned BusAckBound = 4;
  localparam int unsigned TimerW = 3;
  // A bus request taken in the PFD cycle before an apply is still undecided
  // then, so it stays pending through that apply
  localparam int unsigned UndecidedClocks = 3;

  typedef logic [NumProfiles-1:0] mask_t;

  logic                                      run_q;
  logic                                      run2_q;
  logic                                      stb1_q;
  logic                                      stb2_q;
  logic                                      slot0;
  logic                                      slot0_q;
  imf_rec_t                                  rec_q;
  logic                                      lead_in_frame_q;
  logic                                      lead_chirp_start_q;
  imf_pd_req_t                               bus_req_q;
  logic                                      ack_q;
  mask_t                                     sel_q;
  mask_t                                     pend_q;
  mask_t                                     cal_swap;
  mask_t                                     cal_swap_q;
  mask_t                                     bus_take;
  mask_t                                     taken;
  mask_t                                     toggled;
  logic        [NumProfiles-1:0][       1:0] chirp_swaps_d;
  logic        [NumProfiles-1:0][       1:0] chirp_swaps_q;
  mask_t                                     armed_d;
  mask_t                                     armed_q;
  logic        [NumProfiles-1:0][TimerW-1:0] left_d;
  logic        [NumProfiles-1:0][TimerW-1:0] left_q;
  mask_t                                     late;
  logic        [     TimerW-1:0]             ack_wait_q;
  logic        [NumProfiles-1:0][TimerW-1:0] take_age_q;

  // Slot 0 is the clock after the strobe
  assign slot0 = stb1_q;

  // Previous clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q              <= 1'b0;
      run2_q             <= 1'b0;
      stb1_q             <= 1'b0;
      stb2_q             <= 1'b0;
      slot0_q            <= 1'b0;
      rec_q              <= '0;
      lead_in_frame_q    <= 1'b0;
      lead_chirp_start_q <= 1'b0;
      bus_req_q          <= '0;
      ack_q              <= 1'b0;
      sel_q              <= '0;
      pend_q             <= '0;
      cal_swap_q         <= '0;
    end else begin
      run_q              <= 1'b1;
      run2_q             <= run_q;
      stb1_q             <= pfd_stb_i;
      stb2_q             <= stb1_q;
      slot0_q            <= slot0;
      rec_q              <= rec_i;
      lead_in_frame_q    <= lead_in_frame_i;
      lead_chirp_start_q <= lead_chirp_start_i;
      bus_req_q          <= bus_req_i;
      ack_q              <= bus_rsp_o.ack;
      sel_q              <= cal_o.sel;
      pend_q             <= cal_o.pend;
      cal_swap_q         <= cal_swap;
    end
  end

  // Swap requests taken in the previous clock
  // A bus swap is taken in the clock before its acknowledge.
  always_comb begin
    cal_swap = '0;
    if (cal_i.swap_req) begin
      cal_swap[cal_i.profile] = 1'b1;
    end
    bus_take = '0;
    if (bus_rsp_o.ack && !bus_rsp_o.err && bus_req_i.op == PdOpSwap) begin
      bus_take = bus_req_i.swap_mask;
    end
    taken   = cal_swap_q | bus_take;
    toggled = cal_o.sel ^ sel_q;
  end

  // Count swaps since the last chirp start inside a lead frame
  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      if (!lead_in_frame_q) begin
        chirp_swaps_d[p] = '0;
      end else if (slot0_q && lead_chirp_start_q) begin
        chirp_swaps_d[p] = {1'b0, toggled[p]};
      end else if (toggled[p] && chirp_swaps_q[p] != '1) begin
        chirp_swaps_d[p] = chirp_swaps_q[p] + 2'd1;
      end else begin
        chirp_swaps_d[p] = chirp_swaps_q[p];
      end
    end
  end

  // Time each request outside a lead frame against its deadline
  // left_q is the number of clocks after the previous one still allowed; a
  // request that merges with a pending one keeps the earlier deadline.
  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      late[p]    = armed_q[p] && !toggled[p] && !lead_in_frame_q && left_q[p] == '0;
      armed_d[p] = armed_q[p] && !toggled[p] && !lead_in_frame_q;
      left_d[p]  = left_q[p] - TimerW'(1);
      if (cal_swap_q[p] && (!armed_d[p] || left_d[p] > TimerW'(CalSwapBound - 1))) begin
        left_d[p] = TimerW'(CalSwapBound - 1);
      end else if (bus_take[p] && (!armed_d[p] || left_d[p] > TimerW'(BusSwapBound - 1))) begin
        left_d[p] = TimerW'(BusSwapBound - 1);
      end
      armed_d[p] = armed_d[p] || taken[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chirp_swaps_q <= '0;
      armed_q       <= '0;
      left_q        <= '0;
      ack_wait_q    <= '0;
      take_age_q    <= '1;
    end else begin
      chirp_swaps_q <= chirp_swaps_d;
      armed_q       <= armed_d;
      left_q        <= left_d;
      ack_wait_q    <= (bus_req_i.req && !bus_rsp_o.ack) ? ack_wait_q + TimerW'(1) : '0;
      for (int p = 0; p < NumProfiles; p++) begin
        if (taken[p]) begin
          take_age_q[p] <= '0;
        end else if (take_age_q[p] != '1) begin
          take_age_q[p] <= take_age_q[p] + TimerW'(1);
        end
      end
    end
  end

  // Strobe one clock in three, from the third clock after reset
  StbSpacing_M :
  assume property (@(posedge clk_i) !rst_ni || !pfd_stb_i || (!stb1_q && !stb2_q));
  StbEveryThird_M :
  assume property (@(posedge clk_i) !rst_ni || !run2_q || pfd_stb_i || stb1_q || stb2_q);

  // Records change at PFD edges and a chirp starts inside a frame
  RecordHeld_M :
  assume property (@(posedge clk_i) !rst_ni || !run_q || slot0 || rec_i == rec_q);
  LeadHeld_M :
  assume property (@(posedge clk_i)
      !rst_ni || !run_q || slot0 ||
      (lead_in_frame_i == lead_in_frame_q && lead_chirp_start_i == lead_chirp_start_q));
  ChirpStartInFrame_M :
  assume property (@(posedge clk_i) !rst_ni || !lead_chirp_start_i || lead_in_frame_i);

  // The ramp's record trails the lead by one PFD cycle, so it is outside the
  // window while the lead starts a chirp or is outside a frame
  WindowClosedAtApply_M :
  assume property (@(posedge clk_i)
      !rst_ni || !slot0 || (lead_in_frame_i && !lead_chirp_start_i) || !(|pd_use));

  // Bus request held until acknowledged, then dropped
  BusReqHeld_M :
  assume property (@(posedge clk_i)
      !rst_ni || !run_q || !bus_req_q.req || ack_q || bus_req_i == bus_req_q);
  BusReqDrops_M :
  assume property (@(posedge clk_i) !rst_ni || !ack_q || !bus_req_i.req);

  // Bus answers
  BusAckWithReq_A :
  assert property (@(posedge clk_i) !rst_ni || !bus_rsp_o.ack || bus_req_i.req);
  BusAckInBound_A :
  assert property (@(posedge clk_i)
      !rst_ni || !bus_req_i.req || bus_rsp_o.ack || ack_wait_q < TimerW'(BusAckBound));

  // Exclusive ownership of the bank RAMs
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    PdReadServed_A :
    assert property (@(posedge clk_i)
        !rst_ni || !pd_use[b] || (ram_req[b] && !ram_we[b] && ram_addr[b] == pd_addr[b]));
    PdReadsActive_A :
    assert property (@(posedge clk_i)
        !rst_ni || !pd_use[b] || cal_o.sel[pd_addr[b][PdRamAddrW-1-:ProfileW]] == b[0]);
    NoWriteToActive_A :
    assert property (@(posedge clk_i)
        !rst_ni || !(ram_req[b] && ram_we[b]) ||
        cal_o.sel[ram_addr[b][PdRamAddrW-1-:ProfileW]] != b[0]);
    NoWriteToPending_A :
    assert property (@(posedge clk_i)
        !rst_ni || !(ram_req[b] && ram_we[b]) || !cal_o.pend[ram_addr[b][PdRamAddrW-1-:ProfileW]]);
  end

  // Bank select and pending swaps
  for (genvar p = 0; p < NumProfiles; p++) begin : g_prof
    SelTogglesFromPending_A :
    assert property (@(posedge clk_i) !rst_ni || !run_q || !toggled[p] || pend_q[p]);
    ApplyClearsPending_A :
    assert property (@(posedge clk_i)
        !rst_ni || !run_q || !toggled[p] || !cal_o.pend[p] || taken[p] ||
        take_age_q[p] < TimerW'(UndecidedClocks));
    PendingNotLost_A :
    assert property (@(posedge clk_i) !rst_ni || !run_q || !pend_q[p] || cal_o.pend[p] || toggled[p]);
    PendingOnRequest_A :
    assert property (@(posedge clk_i) !rst_ni || !run_q || pend_q[p] || !cal_o.pend[p] || taken[p]);
    SwapAtChirpStart_A :
    assert property (@(posedge clk_i)
        !rst_ni || !run_q || !toggled[p] || !lead_in_frame_q || (slot0_q && lead_chirp_start_q));
    OneSwapPerChirp_A :
    assert property (@(posedge clk_i) !rst_ni || chirp_swaps_d[p] <= 2'd1);
    SwapOutsideFrameInBound_A :
    assert property (@(posedge clk_i) !rst_ni || !late[p]);
  end

endmodule
