// Interference block register file

module imf_ifm_regs
  import imf_ifm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [IfmAddrW-1:0] paddr_i,
    input  logic [IfmDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [IfmDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // Settings
    output imf_ifm_cfg_t cfg_o,
    input  logic         ref_clear_taken_i,
    output logic         cnt_clear_o,

    // Status, flags and figures
    input  imf_ifm_status_t                              status_i,
    input  logic                                         overrun_i,
    input  logic                                         framing_i,
    input  logic                                         clip_i,
    input  logic                                         unrepairable_i,
    input  logic                                         win_done_i,
    input  imf_ifm_snapshot_t                            snapshot_i,
    input  imf_ifm_counters_t                            counters_i,
    input  logic              [NumStreams-1:0][RefW-1:0] ref_level_i,
    output logic                                         irq_o
);

  `include "imf_assert.svh"

  localparam int unsigned StrbW = IfmDataW / 8;
  localparam int unsigned WordLsb = 2;
  localparam int unsigned WinCountLsb = $clog2(IfmWinCountWords * 4);
  localparam int unsigned RefLevelLsb = $clog2(NumStreams * 4);
  localparam int unsigned CountWordW = $clog2(IfmWinCountWords);
  localparam logic [IfmDataW-1:0] AllOnes = '1;

  // Field positions
  localparam int unsigned CtrlDetectEn = 0;
  localparam int unsigned CtrlRepairEn = 1;
  localparam int unsigned CtrlPerStreamEn = 2;
  localparam int unsigned CtrlJointEn = 3;
  localparam int unsigned CtrlModeW = 4;
  localparam int unsigned CtrlRefClear = 8;
  localparam int unsigned CtrlCntClear = 9;
  localparam int unsigned StatusOpen = 0;
  localparam int unsigned StatusRefused = 1;
  localparam int unsigned StatusQueueLsb = 2;
  localparam int unsigned ThreshKLsb = 16;
  localparam int unsigned ThreshShiftLsb = 24;
  localparam int unsigned MaskGuardPreLsb = 8;
  localparam int unsigned MaskGuardPostLsb = 16;
  localparam int unsigned MaskTaperLsb = 24;
  localparam int unsigned WinInterfered = 16;
  localparam int unsigned WinUnrepairable = 17;
  localparam int unsigned WinSeqLsb = 24;
  localparam int unsigned CountOddLsb = 16;
  localparam int unsigned RefReadW = IfmDataW;

  // Largest vote, one per stream
  localparam logic [VoteW-1:0] VoteMax = VoteW'(NumStreams);

  // Plain read-write registers
  typedef enum logic [2:0] {
    RwCtrl,
    RwIrqEn,
    RwThresh,
    RwClip,
    RwMask,
    RwMaxMasked
  } rw_e;
  localparam int unsigned NumRw = 6;

  function automatic logic [IfmDataW-1:0] ones(int unsigned n);
    return AllOnes >> (IfmDataW - n);
  endfunction

  // Implemented bits and reset values of the packed settings
  localparam logic [IfmDataW-1:0] ThreshBits = {
    {(IfmDataW - ThreshShiftLsb - ShiftW) {1'b0}},
    {ShiftW{1'b1}},
    {(ThreshShiftLsb - ThreshKLsb - KW) {1'b0}},
    {KW{1'b1}},
    {(ThreshKLsb - FloorW) {1'b0}},
    {FloorW{1'b1}}
  };
  localparam logic [IfmDataW-1:0] ThreshInit = {
    {(IfmDataW - ThreshShiftLsb - ShiftW) {1'b0}},
    ShiftReset,
    {(ThreshShiftLsb - ThreshKLsb - KW) {1'b0}},
    KReset,
    {(ThreshKLsb - FloorW) {1'b0}},
    FloorReset
  };
  localparam logic [IfmDataW-1:0] MaskBits = {
    {(IfmDataW - MaskTaperLsb - TaperW) {1'b0}},
    {TaperW{1'b1}},
    {(MaskTaperLsb - MaskGuardPostLsb - GuardW) {1'b0}},
    {GuardW{1'b1}},
    {(MaskGuardPostLsb - MaskGuardPreLsb - GuardW) {1'b0}},
    {GuardW{1'b1}},
    {(MaskGuardPreLsb - VoteW) {1'b0}},
    {VoteW{1'b1}}
  };
  localparam logic [IfmDataW-1:0] MaskInit = {
    {(IfmDataW - MaskTaperLsb - TaperW) {1'b0}},
    TaperReset,
    {(MaskTaperLsb - MaskGuardPostLsb - GuardW) {1'b0}},
    GuardPostReset,
    {(MaskGuardPostLsb - MaskGuardPreLsb - GuardW) {1'b0}},
    GuardPreReset,
    {(MaskGuardPreLsb - VoteW) {1'b0}},
    VoteReset
  };

  function automatic logic [IfmAddrW-1:0] rw_addr(rw_e r);
    unique case (r)
      RwCtrl:      return IfmRegCtrl;
      RwIrqEn:     return IfmRegIrqEn;
      RwThresh:    return IfmRegThresh;
      RwClip:      return IfmRegClip;
      RwMask:      return IfmRegMask;
      RwMaxMasked: return IfmRegMaxMasked;
      default:     return IfmRegId;
    endcase
  endfunction

  function automatic logic [IfmDataW-1:0] rw_mask(rw_e r);
    unique case (r)
      RwCtrl: return ones(CtrlModeW);
      RwIrqEn: return ones(IfmNumFlags);
      RwThresh: return ThreshBits;
      RwClip: return ones(ClipW);
      RwMask: return MaskBits;
      RwMaxMasked: return ones(MaskCountW);
      default: return '0;
    endcase
  endfunction

  function automatic logic [IfmDataW-1:0] rw_reset(rw_e r);
    unique case (r)
      RwThresh: return ThreshInit;
      RwClip: return IfmDataW'(ClipReset);
      RwMask: return MaskInit;
      RwMaxMasked: return IfmDataW'(MaxMaskedReset);
      default: return '0;
    endcase
  endfunction

  // Merge a write under its byte strobes and the implemented bits
  function automatic logic [IfmDataW-1:0] merge(logic [IfmDataW-1:0] old,
                                                logic [IfmDataW-1:0] wdata, logic [StrbW-1:0] strb,
                                                logic [IfmDataW-1:0] mask);
    logic [IfmDataW-1:0] bits;
    for (int b = 0; b < StrbW; b++) begin
      bits[8*b+:8] = {8{strb[b]}};
    end
    bits &= mask;
    return (old & ~bits) | (wdata & bits);
  endfunction

  // Bus
  logic                                 setup_q;
  logic                                 start;
  logic [   IfmAddrW-1:0]               addr_q;
  logic [   IfmDataW-1:0]               prdata_q;
  logic [   IfmDataW-1:0]               prdata_d;
  logic                                 pready_q;
  logic                                 pslverr_q;
  logic                                 pslverr_d;

  // Decode
  logic                                 dec_hit;
  logic                                 dec_ro;
  logic [      NumRw-1:0]               dec_rw;
  logic                                 dec_flags;
  logic [   IfmDataW-1:0]               dec_rdata;
  logic [     ShiftW-1:0]               shift_next;
  logic [      VoteW-1:0]               vote_next;
  logic [     TaperW-1:0]               taper_next;
  logic                                 range_err;
  logic                                 dec_err;
  logic                                 write_ok;
  logic [ CountWordW-1:0]               count_word;
  logic [    StreamW-1:0]               ref_stream;

  // Writes, applied one clock after the decode
  logic [      NumRw-1:0]               rw_write_q;
  logic [      NumRw-1:0]               rw_write_d;
  logic                                 flags_write_q;
  logic                                 flags_write_d;
  logic [   IfmDataW-1:0]               wdata_q;
  logic [      StrbW-1:0]               wstrb_q;

  // Registers
  logic [      NumRw-1:0][IfmDataW-1:0] rw_q;
  logic [      NumRw-1:0][IfmDataW-1:0] rw_d;
  logic                                 ref_clear_q;
  logic                                 ref_clear_d;
  logic                                 ref_clear_set;
  logic                                 cnt_clear_q;
  logic                                 cnt_clear_d;
  logic [IfmNumFlags-1:0]               flags_q;
  logic [IfmNumFlags-1:0]               flags_set;
  logic [IfmNumFlags-1:0]               flags_clear;
  logic                                 irq_q;

  assign start = setup_q && psel_i && penable_i;

  // Hold the setup address
  // The decode runs from this register, so the input delay of paddr_i stays
  // out of the read mux, the error check and the write enables.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= 1'b0;
      addr_q  <= '0;
    end else begin
      setup_q <= psel_i && !penable_i;
      if (psel_i && !penable_i) begin
        addr_q <= {paddr_i[IfmAddrW-1:WordLsb], WordLsb'(0)};
      end
    end
  end

  assign count_word = addr_q[WordLsb+:CountWordW];
  assign ref_stream = addr_q[WordLsb+:StreamW];

  // Decode the address
  always_comb begin
    dec_hit   = 1'b1;
    dec_ro    = 1'b1;
    dec_rw    = '0;
    dec_flags = 1'b0;
    dec_rdata = '0;
    if (addr_q[IfmAddrW-1:WinCountLsb] == IfmWinCount[IfmAddrW-1:WinCountLsb]) begin
      dec_rdata[0+:MaskCountW] = snapshot_i.count[{count_word, 1'b0}];
      dec_rdata[CountOddLsb+:MaskCountW] = snapshot_i.count[{count_word, 1'b1}];
    end else if (addr_q[IfmAddrW-1:RefLevelLsb] == IfmWinRefLevel[IfmAddrW-1:RefLevelLsb]) begin
      dec_rdata = ref_level_i[ref_stream][RefReadLsb+:RefReadW];
    end else begin
      unique case (addr_q)
        IfmRegId:              dec_rdata = IfmIdValue;
        IfmRegStatus: begin
          dec_rdata[StatusOpen] = status_i.open;
          dec_rdata[StatusRefused] = status_i.refused;
          dec_rdata[StatusQueueLsb+:QueueCountW] = status_i.queue;
        end
        IfmRegFlags: begin
          dec_ro                     = 1'b0;
          dec_flags                  = 1'b1;
          dec_rdata[IfmNumFlags-1:0] = flags_q;
        end
        IfmRegWinStatus: begin
          dec_rdata[WinLenW-1:0] = snapshot_i.length;
          dec_rdata[WinInterfered] = snapshot_i.interfered;
          dec_rdata[WinUnrepairable] = snapshot_i.unrepairable;
          dec_rdata[WinSeqLsb+:SeqW] = snapshot_i.seq;
        end
        IfmRegCntWindows:      dec_rdata = counters_i.windows;
        IfmRegCntInterfered:   dec_rdata = counters_i.interfered;
        IfmRegCntUnrepairable: dec_rdata = counters_i.unrepairable;
        default: begin
          dec_hit = 1'b0;
          for (int r = 0; r < NumRw; r++) begin
            if (addr_q == rw_addr(rw_e'(r))) begin
              dec_hit   = 1'b1;
              dec_ro    = 1'b0;
              dec_rw[r] = 1'b1;
              dec_rdata = rw_q[r];
            end
          end
          // Read the request as taken from the edge after its window opens
          // The controller samples ref_clear_q one edge after the set 0 take
          // and pulses ref_clear_taken_i at that same edge, so the bit itself
          // stays set one edge longer than the request is pending.
          if (dec_rw[RwCtrl]) begin
            dec_rdata[CtrlRefClear] = ref_clear_q && !ref_clear_taken_i;
          end
        end
      endcase
    end
  end

  // Check the ranges on the value that the write would leave
  // Each checked field sits in one byte, so its strobe picks old or new.
  assign shift_next = pstrb_i[ThreshShiftLsb/8] ? pwdata_i[ThreshShiftLsb+:ShiftW] : cfg_o.det.shift;
  assign vote_next = pstrb_i[0] ? pwdata_i[VoteW-1:0] : cfg_o.mask.vote;
  assign taper_next = pstrb_i[MaskTaperLsb/8] ? pwdata_i[MaskTaperLsb+:TaperW] : cfg_o.out.taper;

  assign range_err = (dec_rw[RwThresh] && shift_next == '0)
                     || (dec_rw[RwMask] && (vote_next == '0 || vote_next > VoteMax
                                            || taper_next > TaperW'(TaperMaxCode)));

  assign dec_err = !dec_hit || (pwrite_i && (dec_ro || range_err));
  assign write_ok = start && pwrite_i && !dec_err;

  // Answer in the second access clock
  assign pslverr_d = start && dec_err;
  assign prdata_d = (start && !pwrite_i && !dec_err) ? dec_rdata : '0;
  assign rw_write_d = write_ok ? dec_rw : '0;
  assign flags_write_d = write_ok && dec_flags;
  assign cnt_clear_d = write_ok && dec_rw[RwCtrl] && pstrb_i[CtrlCntClear/8]
                       && pwdata_i[CtrlCntClear];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q      <= 1'b0;
      pslverr_q     <= 1'b0;
      prdata_q      <= '0;
      rw_write_q    <= '0;
      flags_write_q <= 1'b0;
      cnt_clear_q   <= 1'b0;
    end else begin
      pready_q      <= start;
      pslverr_q     <= pslverr_d;
      prdata_q      <= prdata_d;
      rw_write_q    <= rw_write_d;
      flags_write_q <= flags_write_d;
      cnt_clear_q   <= cnt_clear_d;
    end
  end

  // Keep the write data for the completion edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_q <= '0;
      wstrb_q <= '0;
    end else if (write_ok) begin
      wdata_q <= pwdata_i;
      wstrb_q <= pstrb_i;
    end
  end

  // Write the plain registers
  always_comb begin
    rw_d = rw_q;
    for (int r = 0; r < NumRw; r++) begin
      if (rw_write_q[r]) begin
        rw_d[r] = merge(rw_q[r], wdata_q, wstrb_q, rw_mask(rw_e'(r)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NumRw; r++) begin
        rw_q[r] <= rw_reset(rw_e'(r));
      end
    end else begin
      rw_q <= rw_d;
    end
  end

  // Hold a reference clear until the controller takes it
  // A request written at the edge of the take stays pending for the next
  // window, because the take has already sampled the old value.
  assign ref_clear_set = rw_write_q[RwCtrl] && wstrb_q[CtrlRefClear/8] && wdata_q[CtrlRefClear];
  assign ref_clear_d   = ref_clear_set || (ref_clear_q && !ref_clear_taken_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_clear_q <= 1'b0;
    end else begin
      ref_clear_q <= ref_clear_d;
    end
  end

  // Gather the flag events
  always_comb begin
    flags_set                      = '0;
    flags_set[IfmFlagOverrun]      = overrun_i;
    flags_set[IfmFlagFraming]      = framing_i;
    flags_set[IfmFlagClip]         = clip_i;
    flags_set[IfmFlagUnrepairable] = unrepairable_i;
    flags_set[IfmFlagWindowDone]   = win_done_i;
  end

  assign flags_clear = (flags_write_q && wstrb_q[0]) ? wdata_q[IfmNumFlags-1:0] : '0;

  // Keep the sticky flags and the interrupt
  // A flag set at the edge of a clearing write stays set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      flags_q <= (flags_q & ~flags_clear) | flags_set;
      irq_q   <= |(flags_q & rw_q[RwIrqEn][IfmNumFlags-1:0]);
    end
  end

  // Unpack the settings
  always_comb begin
    cfg_o.det.detect_en      = rw_q[RwCtrl][CtrlDetectEn];
    cfg_o.det.ref_clear      = ref_clear_q;
    cfg_o.det.floor          = rw_q[RwThresh][FloorW-1:0];
    cfg_o.det.k              = rw_q[RwThresh][ThreshKLsb+:KW];
    cfg_o.det.shift          = rw_q[RwThresh][ThreshShiftLsb+:ShiftW];
    cfg_o.det.clip           = rw_q[RwClip][ClipW-1:0];
    cfg_o.mask.per_stream_en = rw_q[RwCtrl][CtrlPerStreamEn];
    cfg_o.mask.joint_en      = rw_q[RwCtrl][CtrlJointEn];
    cfg_o.mask.vote          = rw_q[RwMask][VoteW-1:0];
    cfg_o.mask.guard_pre     = rw_q[RwMask][MaskGuardPreLsb+:GuardW];
    cfg_o.mask.guard_post    = rw_q[RwMask][MaskGuardPostLsb+:GuardW];
    cfg_o.out.repair_en      = rw_q[RwCtrl][CtrlRepairEn];
    cfg_o.out.taper          = rw_q[RwMask][MaskTaperLsb+:TaperW];
    cfg_o.out.max_masked     = rw_q[RwMaxMasked][MaskCountW-1:0];
  end

  // Outputs
  assign prdata_o    = prdata_q;
  assign pready_o    = pready_q;
  assign pslverr_o   = pslverr_q;
  assign cnt_clear_o = cnt_clear_q;
  assign irq_o       = irq_q;

  // Take PPROT, the byte lane bits and the hidden fraction bits unread
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  // verilator lint_on UNUSEDSIGNAL
  always_comb begin
    unused_inputs = ^{pprot_i, paddr_i[WordLsb-1:0]};
    for (int s = 0; s < NumStreams; s++) begin
      unused_inputs ^= ^ref_level_i[s][RefReadLsb-1:0];
    end
  end

  // Handshake checks
  // Each check is one expression, so that a clocked assertion of a proof
  // harness can carry it unchanged.
`ifndef SYNTHESIS
  logic first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
    end else begin
      first_q <= start;
    end
  end
`endif

  `IMF_ASSERT(ApbEnableWithSel_A, !penable_i || psel_i)
  `IMF_ASSERT(ApbAddrHeld_A, !start || paddr_i[IfmAddrW-1:WordLsb] == addr_q[IfmAddrW-1:WordLsb])
  `IMF_ASSERT(ApbFirstClockWaits_A, !start || !pready_o)
  `IMF_ASSERT(ApbReadyAtSecond_A, pready_o == (first_q && psel_i && penable_i))
  `IMF_ASSERT(ApbErrWithReady_A, !pslverr_o || pready_o)
  `IMF_ASSERT(ApbReadDataZero_A, (pready_o && !pwrite_i) || prdata_o == '0)
  `IMF_ASSERT(ApbErrDataZero_A, !pslverr_o || prdata_o == '0)

  // Writes and pulses only at a successful write completion
  `IMF_ASSERT(WriteAtCompletion_A,
              !(|rw_write_q || flags_write_q) || (pready_o && pwrite_i && !pslverr_o))
  `IMF_ASSERT(CntClearAtCompletion_A, !cnt_clear_o || (pready_o && pwrite_i && !pslverr_o))

  // Setting ranges
  `IMF_ASSERT(ShiftNonZero_A, cfg_o.det.shift != '0)
  `IMF_ASSERT(VoteInRange_A, cfg_o.mask.vote != '0 && cfg_o.mask.vote <= VoteMax)
  `IMF_ASSERT(TaperInRange_A, cfg_o.out.taper <= TaperW'(TaperMaxCode))
  for (genvar r = 0; r < NumRw; r++) begin : g_reserved
    `IMF_ASSERT(ReservedZero_A, (rw_q[r] & ~rw_mask(rw_e'(r))) == '0)
  end

  // Known outputs
  `IMF_ASSERT_KNOWN(ReadyKnown_A, {pready_o, pslverr_o})
  `IMF_ASSERT_KNOWN(ReadDataKnown_A, prdata_o)
  `IMF_ASSERT_KNOWN(CfgKnown_A, cfg_o)
  `IMF_ASSERT_KNOWN(PulseKnown_A, {cnt_clear_o, irq_o})

endmodule
