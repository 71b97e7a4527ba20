// Predistortion and table banks

module imf_pd
  import imf_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           pfd_stb_i,
    input  logic                           lead_in_frame_i,
    input  logic                           lead_chirp_start_i,
    input  imf_rec_t                       rec_i,
    input  imf_fcw_t                       fcw_i,
    input  imf_profile_t [NumProfiles-1:0] prof_i,
    input  logic         [   AdvanceW-1:0] advance_i,
    input  imf_pd_req_t                    bus_req_i,
    output imf_pd_rsp_t                    bus_rsp_o,
    input  imf_cal2pd_t                    cal_i,
    output imf_pd2cal_t                    cal_o,
    output imf_fcw_t                       fcw_o,
    output logic                           flag_range_o,
    output logic                           flag_coll_o
);

  `include "imf_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned DiffW = PdW + 1;
  localparam int unsigned ProdW = DiffW + PdInterpW;
  localparam int unsigned UpperLsb = PdLsb + PdW;
  localparam int unsigned UpperW = FcwW - UpperLsb;
  localparam logic [PdIdxW-1:0] LastIdx = PdIdxW'(PdEntries - 1);

  typedef logic [PdRamAddrW-1:0] ram_addr_t;
  typedef logic signed [KW-1:0] k_t;

  // Check that the product fits the shared reduction
  if (ProdW > CsaW || PdInterpW > CsaRows) begin : g_csa_check
    $error("imf_pd interpolation product exceeds the carry-save reduction");
  end

  // Multiply the table step by the fraction into a sum word and a carry word
  function automatic logic [1:0][ProdW-1:0] interp_product(input logic signed [DiffW-1:0] step,
                                                           input logic [PdInterpW-1:0] fraction);
    imf_csa_rows_t rows;
    imf_csa_words_t words;
    logic [ProdW-1:0] row_word;
    rows = '0;
    for (int row = 0; row < PdInterpW; row++) begin
      row_word  = (ProdW'(step) << row) & {ProdW{fraction[row]}};
      rows[row] = CsaW'(row_word);
    end
    words = csa_reduce(rows, PdInterpW);
    return {words[1][ProdW-1:0], words[0][ProdW-1:0]};
  endfunction

  // Slot phase
  logic                                     slot0_q;
  logic                                     slot1_q;
  logic                                     slot2;

  // Window limits per profile
  k_t          [NumProfiles-1:0]            win_end_q;
  k_t                                       win_start_q;
  logic        [NumProfiles-1:0]            win_open;

  // Bank state
  logic        [NumProfiles-1:0]            sel_q;
  logic        [NumProfiles-1:0]            sel_d;
  logic        [NumProfiles-1:0]            pend;
  logic        [NumProfiles-1:0]            bus_swap;
  logic        [NumProfiles-1:0]            cal_swap;
  logic        [NumProfiles-1:0]            swap_apply;
  logic                                     chirp_apply;
  logic        [NumProfiles-1:0]            fresh_q;
  logic        [NumProfiles-1:0]            fresh_d;
  logic        [NumProfiles-1:0]            recent_q;
  logic        [NumProfiles-1:0]            recent_d;
  logic        [NumProfiles-1:0]            decided;
  logic        [NumProfiles-1:0]            ready_q;
  logic        [NumProfiles-1:0]            ready_d;
  logic        [NumProfiles-1:0]            merged;
  logic        [NumProfiles-1:0]            swap_done_q;
  logic        [NumProfiles-1:0]            bus_touch_q;
  logic        [NumProfiles-1:0]            bus_touch_d;
  logic                                     coll_q;

  // Position and table read pipeline
  logic        [    PdStepW-1:0]            pos_q;
  logic                                     win0;
  logic                                     bank0;
  logic        [     PdIdxW-1:0]            index0;
  logic                                     a_win_q;
  logic                                     a_bank_q;
  logic        [   ProfileW-1:0]            a_prof_q;
  logic        [     PdIdxW-1:0]            a_next_q;
  logic        [  PdInterpW-1:0]            a_frac_q;
  logic        [    PdStepW-1:0]            a_step_q;
  logic                                     b_win_q;
  logic                                     b_bank_q;
  logic        [  PdInterpW-1:0]            b_frac_q;
  logic signed [        PdW-1:0]            b_low_q;
  logic                                     c_win_q;
  logic        [  PdInterpW-1:0]            c_frac_q;
  logic signed [        PdW-1:0]            c_low_q;
  logic signed [      DiffW-1:0]            c_diff_q;
  logic                                     d_win_q;
  logic signed [        PdW-1:0]            d_low_q;
  logic        [      DiffW-1:0]            d_sum_q;
  logic        [      DiffW-1:0]            d_carry_q;
  logic                                     d_carry_in_q;
  logic signed [        PdW-1:0]            e_corr_q;
  imf_fcw_t                                 fcw_hold_q;
  imf_fcw_t                                 fcw_q;
  logic                                     range_q;

  // Interpolation arithmetic
  logic signed [        PdW-1:0]            high_word;
  logic signed [      DiffW-1:0]            diff;
  logic        [            1:0][ProdW-1:0] prod_words;
  logic        [    PdInterpW:0]            prod_low;
  logic signed [      DiffW-1:0]            corr_wide;
  logic signed [        PdW-1:0]            corr;

  // Correction add
  logic        [          PdW:0]            span_sum;
  logic        [     UpperW-1:0]            upper;
  logic        [     UpperW-1:0]            upper_up_q;
  logic        [     UpperW-1:0]            upper_down_q;
  logic        [     UpperW-1:0]            upper_next;
  logic                                     overflow;
  logic                                     underflow;
  imf_fcw_t                                 fcw_sat;
  logic                                     range_hit;

  // RAM ports
  logic        [   NumBanks-1:0]            ram_req;
  logic        [   NumBanks-1:0]            ram_we;
  ram_addr_t   [   NumBanks-1:0]            ram_addr;
  logic signed [   NumBanks-1:0][  PdW-1:0] ram_wdata;
  logic signed [   NumBanks-1:0][  PdW-1:0] ram_rdata;
  logic        [   NumBanks-1:0]            pd_use;
  ram_addr_t   [   NumBanks-1:0]            pd_addr;

  // Bus access
  logic                                     bus_idle;
  logic                                     bus_valid;
  logic        [NumProfiles-1:0]            owned;
  logic                                     write_err;
  logic                                     swap_err;
  logic                                     bus_needs_ram;
  logic        [   NumBanks-1:0]            bus_use;
  logic                                     bus_done;
  logic                                     bus_err;
  logic                                     bus_read_q;
  logic                                     bus_read_bank_q;
  imf_pd_rsp_t                              rsp_q;

  // Calibration access
  logic                                     cal_active;
  logic                                     cal_write_ok;
  logic        [   NumBanks-1:0]            cal_read_use;
  logic        [   NumBanks-1:0]            cal_write_use;
  logic                                     cal_read_q;
  logic                                     cal_read_bank_q;

  // Track the clock slots of each PFD cycle
  assign slot2 = pfd_stb_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot0_q <= 1'b0;
      slot1_q <= 1'b0;
    end else begin
      slot0_q <= pfd_stb_i;
      slot1_q <= slot0_q;
    end
  end

  // Precompute window bounds so the slot 0 request needs two compares only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_end_q   <= '0;
      win_start_q <= '0;
    end else begin
      win_start_q <= -k_t'(advance_i);
      for (int p = 0; p < NumProfiles; p++) begin
        if (prof_i[p].ramp < LenW'(MinRamp)) begin
          win_end_q[p] <= k_t'(MinRamp) - k_t'(advance_i);
        end else begin
          win_end_q[p] <= k_t'(prof_i[p].ramp) - k_t'(advance_i);
        end
      end
    end
  end

  // Keep the record fields the window does not need
  logic unused_rec;
  assign unused_rec = ^{
    rec_i.frame_start, rec_i.frame_end, rec_i.chirp_start, rec_i.phase, rec_i.adc, rec_i.chirp
  };

  // Decide the window for the record on the inputs
  // Compare k with the end of every profile's window and select the result,
  // so the profile decode runs beside the compares.
  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      win_open[p] = prof_i[p].pd_en && (rec_i.k < win_end_q[p]);
    end
    win0   = rec_i.in_frame && (rec_i.k >= win_start_q) && win_open[rec_i.profile];
    bank0  = sel_q[rec_i.profile];
    index0 = pos_q[PdStepW-1-:PdIdxW];
  end

  // Stage a, end of slot 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_win_q  <= 1'b0;
      a_bank_q <= 1'b0;
      a_prof_q <= '0;
      a_next_q <= '0;
      a_frac_q <= '0;
      a_step_q <= '0;
    end else if (slot0_q) begin
      a_win_q  <= win0;
      a_bank_q <= bank0;
      a_prof_q <= rec_i.profile;
      a_next_q <= (index0 == LastIdx) ? LastIdx : index0 + PdIdxW'(1);
      a_frac_q <= pos_q[PdPosFracW-1-:PdInterpW];
      a_step_q <= prof_i[rec_i.profile].pd_step;
    end
  end

  // Stage b, end of slot 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q    <= '0;
      b_win_q  <= 1'b0;
      b_bank_q <= 1'b0;
      b_frac_q <= '0;
      b_low_q  <= '0;
    end else if (slot1_q) begin
      pos_q    <= a_win_q ? pos_q + a_step_q : '0;
      b_win_q  <= a_win_q;
      b_bank_q <= a_bank_q;
      b_frac_q <= a_frac_q;
      b_low_q  <= ram_rdata[a_bank_q];
    end
  end

  // Stage c, end of slot 2
  assign high_word = ram_rdata[b_bank_q];
  assign diff = DiffW'(high_word) - DiffW'(b_low_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_win_q    <= 1'b0;
      c_frac_q   <= '0;
      c_low_q    <= '0;
      c_diff_q   <= '0;
      fcw_hold_q   <= '0;
      upper_up_q   <= UpperW'(1);
      upper_down_q <= '1;
    end else if (slot2) begin
      c_win_q    <= b_win_q;
      c_frac_q   <= b_frac_q;
      c_low_q    <= b_low_q;
      c_diff_q   <= diff;
      fcw_hold_q   <= fcw_i;
      upper_up_q   <= fcw_i[FcwW-1:UpperLsb] + UpperW'(1);
      upper_down_q <= fcw_i[FcwW-1:UpperLsb] - UpperW'(1);
    end
  end

  // Stage d, multiply
  // A carry through the whole product misses the clock at the slow corner.
  // Keep the product as two words and add only the bits below the floor, for
  // their carry.
  assign prod_words = interp_product(c_diff_q, c_frac_q);
  assign prod_low   = {1'b0, prod_words[0][PdInterpW-1:0]} + {1'b0, prod_words[1][PdInterpW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_win_q      <= 1'b0;
      d_low_q      <= '0;
      d_sum_q      <= '0;
      d_carry_q    <= '0;
      d_carry_in_q <= 1'b0;
    end else if (slot0_q) begin
      d_win_q      <= c_win_q;
      d_low_q      <= c_low_q;
      d_sum_q      <= prod_words[0][ProdW-1:PdInterpW];
      d_carry_q    <= prod_words[1][ProdW-1:PdInterpW];
      d_carry_in_q <= prod_low[PdInterpW];
    end
  end

  // Keep the fit check bit
  logic unused_bits;
  assign unused_bits = corr_wide[DiffW-1];

  // Stage e, interpolated correction
  assign corr_wide = DiffW'(d_low_q) + d_sum_q + d_carry_q + DiffW'(d_carry_in_q);
  assign corr = d_win_q ? corr_wide[PdW-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_corr_q <= '0;
    end else if (slot1_q) begin
      e_corr_q <= corr;
    end
  end

  // Add the correction and saturate
  // Only the bits under the correction take a full add. The bits above it
  // move by the carry less the sign, one at most, so they are selected from
  // copies stepped up and down when the FCW was taken.
  assign span_sum = {1'b0, fcw_hold_q[UpperLsb-1:PdLsb]} + {1'b0, e_corr_q};
  assign upper = fcw_hold_q[FcwW-1:UpperLsb];

  always_comb begin
    upper_next = upper;
    overflow   = 1'b0;
    underflow  = 1'b0;
    if (span_sum[PdW] && !e_corr_q[PdW-1]) begin
      upper_next = upper_up_q;
      overflow   = &upper;
    end else if (!span_sum[PdW] && e_corr_q[PdW-1]) begin
      upper_next = upper_down_q;
      underflow  = ~|upper;
    end
  end

  always_comb begin
    fcw_sat   = {upper_next, span_sum[PdW-1:0], fcw_hold_q[PdLsb-1:0]};
    range_hit = 1'b0;
    if (underflow) begin
      fcw_sat   = '0;
      range_hit = 1'b1;
    end else if (overflow) begin
      fcw_sat   = FcwMax;
      range_hit = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fcw_q   <= '0;
      range_q <= 1'b0;
    end else begin
      range_q <= slot2 & range_hit;
      if (slot2) begin
        fcw_q <= fcw_sat;
      end
    end
  end

  assign fcw_o = fcw_q;
  assign flag_range_o = range_q;

  // Predistortion reads, T[i] in slot 0 and T[min(i+1,255)] in slot 1
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      pd_use[b]  = 1'b0;
      pd_addr[b] = {rec_i.profile, index0};
      if (slot0_q && win0 && (bank0 == b[0])) begin
        pd_use[b] = 1'b1;
      end
      if (slot1_q && a_win_q && (a_bank_q == b[0])) begin
        pd_use[b]  = 1'b1;
        pd_addr[b] = {a_prof_q, a_next_q};
      end
    end
  end

  // Decode the bus request
  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      owned[p] = cal_i.own && (cal_i.profile == p[ProfileW-1:0]);
    end
    bus_idle = !bus_read_q && !rsp_q.ack;
    bus_valid = bus_req_i.req && bus_idle;
    write_err = (bus_req_i.bank == sel_q[bus_req_i.profile])
             || pend[bus_req_i.profile]
             || owned[bus_req_i.profile];
    swap_err = |(bus_req_i.swap_mask & owned);
    bus_needs_ram = (bus_req_i.op == PdOpRead) || ((bus_req_i.op == PdOpWrite) && !write_err);
    for (int b = 0; b < NumBanks; b++) begin
      bus_use[b] = bus_valid && bus_needs_ram && (bus_req_i.bank == b[0]) && !pd_use[b];
    end
    bus_err  = 1'b0;
    bus_done = 1'b0;
    unique case (bus_req_i.op)
      PdOpWrite: begin
        bus_err  = write_err;
        bus_done = bus_valid && (write_err || (|bus_use));
      end
      PdOpSwap: begin
        bus_err  = swap_err;
        bus_done = bus_valid;
      end
      PdOpRead: begin
        bus_done = 1'b0;
      end
      default: begin
        bus_err  = 1'b1;
        bus_done = bus_valid;
      end
    endcase
  end

  // Answer the bus, reads one clock after the RAM access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_read_q      <= 1'b0;
      bus_read_bank_q <= 1'b0;
      rsp_q           <= '0;
    end else begin
      bus_read_q <= bus_valid && (bus_req_i.op == PdOpRead) && (|bus_use);
      if (|bus_use) begin
        bus_read_bank_q <= bus_req_i.bank;
      end
      rsp_q <= '0;
      if (bus_read_q) begin
        rsp_q.ack   <= 1'b1;
        rsp_q.rdata <= ram_rdata[bus_read_bank_q];
      end else if (bus_done) begin
        rsp_q.ack <= 1'b1;
        rsp_q.err <= bus_err;
      end
    end
  end

  assign bus_rsp_o = rsp_q;

  // Grant calibration what predistortion and the bus leave
  always_comb begin
    cal_active   = sel_q[cal_i.profile];
    cal_write_ok = cal_i.wr_req && cal_i.own && !pend[cal_i.profile];
    for (int b = 0; b < NumBanks; b++) begin
      cal_read_use[b]  = cal_i.rd_req && (cal_active == b[0]) && !pd_use[b] && !bus_use[b];
      cal_write_use[b] = cal_write_ok && (cal_active != b[0]) && !pd_use[b] && !bus_use[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_read_q      <= 1'b0;
      cal_read_bank_q <= 1'b0;
    end else begin
      cal_read_q      <= |cal_read_use;
      cal_read_bank_q <= cal_active;
    end
  end

  // Drive the bank RAMs
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      ram_req[b]   = pd_use[b] | bus_use[b] | cal_read_use[b] | cal_write_use[b];
      ram_we[b]    = 1'b0;
      ram_addr[b]  = pd_addr[b];
      ram_wdata[b] = bus_req_i.wdata;
      if (bus_use[b]) begin
        ram_we[b]   = (bus_req_i.op == PdOpWrite);
        ram_addr[b] = {bus_req_i.profile, bus_req_i.index};
      end else if (cal_read_use[b]) begin
        ram_addr[b] = {cal_i.profile, cal_i.rd_index};
      end else if (cal_write_use[b]) begin
        ram_we[b]    = 1'b1;
        ram_addr[b]  = {cal_i.profile, cal_i.wr_index};
        ram_wdata[b] = cal_i.wr_data;
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    imf_ram_sp #(
        .Depth(PdRamDepth),
        .Width(PdW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[b]),
        .we_i   (ram_we[b]),
        .addr_i (ram_addr[b]),
        .wdata_i(ram_wdata[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  // Collect swap requests and apply them at a chirp start or outside a frame
  //
  // Swaps follow the sequencer's record of lead cycle L, one PFD cycle ahead of the ramp's, and
  // apply in its slot 0, so sel toggles at the second clock edge of L. A bus swap taken in cycle
  // L-1 completes in L, so it is decided in slot 0 of L: against a chirp start it waits for the
  // next chirp, outside a frame it applies. A chirp-start apply takes only the decided swap.
  always_comb begin
    bus_swap = '0;
    if (bus_valid && (bus_req_i.op == PdOpSwap) && !swap_err) begin
      bus_swap = bus_req_i.swap_mask;
    end
    cal_swap = '0;
    if (cal_i.swap_req) begin
      cal_swap[cal_i.profile] = 1'b1;
    end
    decided     = slot0_q ? recent_q : '0;
    chirp_apply = slot0_q && lead_in_frame_i && lead_chirp_start_i;
    swap_apply  = '0;
    if (!lead_in_frame_i) begin
      swap_apply = pend & (ready_q | decided);
    end else if (chirp_apply) begin
      swap_apply = pend & ready_q;
    end
    sel_d = sel_q ^ swap_apply;
  end

  // Age bus requests by PFD cycle until the cycle they complete in
  logic [NumProfiles-1:0] held;
  logic [NumProfiles-1:0] to_ready;

  always_comb begin
    fresh_d  = fresh_q | bus_swap;
    recent_d = slot0_q ? '0 : recent_q;
    if (slot2) begin
      fresh_d  = '0;
      recent_d = fresh_q | bus_swap;
    end
    held     = ready_q & ~swap_apply;
    to_ready = lead_in_frame_i ? decided : '0;
    ready_d  = held | to_ready | cal_swap;
  end

  assign pend = ready_q | fresh_q | recent_q;

  // Flag requests that merge into one swap
  always_comb begin
    merged = (held & to_ready) | (held & cal_swap) | (to_ready & cal_swap) | (bus_swap & fresh_q);
    if (!lead_in_frame_i) begin
      merged = merged | (ready_q & decided);
    end
  end

  // Note bus writes and swaps that touch a profile
  always_comb begin
    bus_touch_d = bus_swap;
    if ((bus_req_i.op == PdOpWrite) && (|bus_use)) begin
      bus_touch_d[bus_req_i.profile] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q       <= '0;
      fresh_q     <= '0;
      recent_q    <= '0;
      ready_q     <= '0;
      swap_done_q <= '0;
      bus_touch_q <= '0;
      coll_q      <= 1'b0;
    end else begin
      sel_q       <= sel_d;
      fresh_q     <= fresh_d;
      recent_q    <= recent_d;
      ready_q     <= ready_d;
      swap_done_q <= swap_apply;
      bus_touch_q <= bus_touch_d;
      coll_q      <= |merged;
    end
  end

  assign flag_coll_o = coll_q;

  // Report to calibration
  always_comb begin
    cal_o           = '0;
    cal_o.rd_gnt    = |cal_read_use;
    cal_o.rd_valid  = cal_read_q;
    cal_o.rd_data   = ram_rdata[cal_read_bank_q];
    cal_o.wr_gnt    = |cal_write_use;
    cal_o.sel       = sel_q;
    cal_o.pend      = pend;
    cal_o.swap_done = swap_done_q;
    cal_o.bus_touch = bus_touch_q;
  end

  // Invariants
`ifndef SYNTHESIS
  logic [ProdW-1:0] prod_ref;

  assign prod_ref = ProdW'(c_diff_q * $signed({1'b0, c_frac_q}));
`endif

`ifndef SYNTHESIS
  logic [NumProfiles-1:0] swapped_in_chirp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swapped_in_chirp_q <= '0;
    end else if (!lead_in_frame_i) begin
      swapped_in_chirp_q <= '0;
    end else if (chirp_apply) begin
      swapped_in_chirp_q <= swap_apply;
    end else begin
      swapped_in_chirp_q <= swapped_in_chirp_q | swap_apply;
    end
  end
`endif

  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    `IMF_ASSERT(OneOwnerPerRam, $onehot0({pd_use[b], bus_use[b], cal_read_use[b], cal_write_use[b]}
                ))
    `IMF_ASSERT(NoWriteToActiveBank,
                ram_req[b] && ram_we[b] |-> sel_q[ram_addr[b][PdRamAddrW-1-:ProfileW]] != b[0])
    `IMF_ASSERT(PdReadsActiveBank, pd_use[b] && slot1_q |-> sel_q[a_prof_q] == b[0])
  end

  // A swap left pending by the last chirp applies once the frame has ended, so only swaps inside
  // the frame count against that chirp
  `IMF_ASSERT(OneSwapPerChirp,
              lead_in_frame_i && !chirp_apply |-> !(|(swap_apply & swapped_in_chirp_q)))
  `IMF_ASSERT(ChirpStartSkipsUndecided, chirp_apply |-> !(|(swap_apply & ~ready_q)))
  `IMF_ASSERT(ReadyOnlyWhenPending, !(|(ready_q & ~pend)))
  `IMF_ASSERT(SwapOnlyAtChirpStart, |swap_apply && lead_in_frame_i |-> chirp_apply)
  `IMF_ASSERT(NoSwapInsideWindow, |swap_apply && slot0_q |-> !win0)
  `IMF_ASSERT(CorrFitsTable, d_win_q |-> corr_wide[DiffW-1] == corr_wide[PdW-1])
  `IMF_ASSERT(ProductWordsAddUp, !$isunknown({c_diff_q, c_frac_q})
                                 |-> prod_words[0] + prod_words[1] == prod_ref)
  `IMF_ASSERT(BusAckOneClock, rsp_q.ack |=> !rsp_q.ack)
  `IMF_ASSERT(CalWriteShadowOnly, cal_o.wr_gnt |-> !pend[cal_i.profile])
  `IMF_ASSERT_STB(SlotPhase, !slot0_q && !slot1_q)
  `IMF_ASSERT_KNOWN(FcwKnown, fcw_o)
  `IMF_ASSERT_KNOWN(RspKnown, bus_rsp_o.ack)

endmodule
