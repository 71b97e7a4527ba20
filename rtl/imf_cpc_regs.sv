// Cascade phase calibration register file

module imf_cpc_regs
  import imf_cpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [CpcAddrW-1:0] paddr_i,
    input  logic [CpcDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [CpcDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // Settings and commands
    output imf_cpc_cfg_t cfg_o,
    output imf_cpc_cmd_t cmd_o,

    // Status, events and results
    input imf_cpc_status_t       status_i,
    input imf_cpc_stream_evt_t   stream_evt_i,
    input logic                  clip_evt_i,
    input imf_cpc_result_t       result_i,
    input imf_cpc_track_status_t track_i,
    input imf_cpc_track_evt_t    track_evt_i,
    input logic                  run_done_i,

    // Reference table and channel results
    output imf_cpc_tab_req_t                    tab_req_o,
    input  logic             [CpcPhaseRamW-1:0] tab_rdata_i,

    output logic irq_o
);

  `include "imf_assert.svh"

  localparam int unsigned StrbW = CpcDataW / 8;
  localparam int unsigned WordLsb = 2;
  localparam logic [CpcDataW-1:0] AllOnes = '1;

  // Windows: sixteen words of tracking state, four words of codes
  localparam int unsigned TrackWinLsb = $clog2(CpcTx * 4);
  localparam int unsigned CodeWinLsb = $clog2(CpcCodeWords * 4);
  localparam int unsigned TrackIdxW = TrackWinLsb - WordLsb;
  localparam int unsigned CodeIdxW = CodeWinLsb - WordLsb;

  // Tables: REF from 0x400, RESULT from 0x800, two words a channel
  localparam int unsigned TableLsb = CpcAddrW - 2;
  localparam int unsigned ResultBit = CpcAddrW - 1;
  localparam int unsigned ResultHighBit = WordLsb;

  // Field positions
  localparam int unsigned CtrlStart = 0;
  localparam int unsigned CtrlCont = 1;
  localparam int unsigned CtrlTxApplied = 2;
  localparam int unsigned CtrlClear = 8;
  localparam int unsigned CtrlCntClear = 9;
  localparam int unsigned StatusStateLsb = 0;
  localparam int unsigned StatusArmed = 2;
  localparam int unsigned StatusRecordValid = 3;
  localparam int unsigned StatusPending = 4;
  localparam int unsigned StatusOpen = 5;
  localparam int unsigned StatusRejectsLsb = 8;
  localparam int unsigned MaskRxLsb = 16;
  localparam int unsigned RunRefTxLsb = 0;
  localparam int unsigned RunRefRxLsb = 4;
  localparam int unsigned RunChirpsLsb = 8;
  localparam int unsigned RunMuLsb = 16;
  localparam int unsigned RunTxSign = 20;
  localparam int unsigned RunWinEn = 21;
  localparam int unsigned MeasSkipLsb = 0;
  localparam int unsigned MeasLenLsb = 16;
  localparam int unsigned StepMaxLsb = 0;
  localparam int unsigned StepRejectsLsb = 24;
  localparam int unsigned FaultRxLsb = 16;
  localparam int unsigned MotionHas = 31;
  localparam int unsigned CountHighLsb = 16;
  localparam int unsigned EstHas = 31;
  localparam int unsigned ResultClip = 30;
  localparam int unsigned ResultValid = 31;
  localparam int unsigned ResultExpLsb = 24;

  // Counters: runs, fails, windows and drops, two halves each
  localparam int unsigned NumCounts = 8;

  typedef enum logic [2:0] {
    CountAccepted,
    CountRejected,
    CountFailed,
    CountIncomplete,
    CountCounted,
    CountIgnored,
    CountDropped,
    CountOverrun
  } count_e;

  // Plain read-write registers
  typedef enum logic [3:0] {
    RwCtrl,
    RwIrqEn,
    RwMask,
    RwRun,
    RwMeas,
    RwFreq,
    RwWinStep,
    RwClip,
    RwMagMin,
    RwResidMax,
    RwMotionMax,
    RwStep
  } rw_e;
  localparam int unsigned NumRw = 12;

  function automatic logic [CpcDataW-1:0] ones(int unsigned n);
    return AllOnes >> (CpcDataW - n);
  endfunction

  function automatic logic [CpcDataW-1:0] field(int unsigned lsb, int unsigned width);
    return ones(width) << lsb;
  endfunction

  // Implemented bits and reset values of the packed settings
  localparam logic [CpcDataW-1:0] CtrlBits = field(CtrlCont, 1) | field(CtrlTxApplied, 1);
  localparam logic [CpcDataW-1:0] RunBits = field(
      RunRefTxLsb, CpcTxIdxW
  ) | field(
      RunRefRxLsb, CpcRxIdxW
  ) | field(
      RunChirpsLsb, CpcChirpsW
  ) | field(
      RunMuLsb, CpcMuW
  ) | field(
      RunTxSign, 1
  ) | field(
      RunWinEn, 1
  );
  localparam logic [CpcDataW-1:0] RunInit = (CpcDataW'(CpcChirpsReset) << RunChirpsLsb)
      | (CpcDataW'(CpcMuReset) << RunMuLsb) | field(
      RunWinEn, 1
  );
  localparam logic [CpcDataW-1:0] MeasBits = field(
      MeasSkipLsb, CpcSkipW
  ) | field(
      MeasLenLsb, CpcLenW
  );
  localparam logic [CpcDataW-1:0] MeasInit = (CpcDataW'(CpcSkipReset) << MeasSkipLsb)
      | (CpcDataW'(CpcLenReset) << MeasLenLsb);
  localparam logic [CpcDataW-1:0] MaskInit = (CpcDataW'(CpcRxMaskReset) << MaskRxLsb)
      | CpcDataW'(CpcTxMaskReset);
  localparam logic [CpcDataW-1:0] StepBits = field(
      StepMaxLsb, CpcLimitW
  ) | field(
      StepRejectsLsb, CpcRejectsW
  );
  localparam logic [CpcDataW-1:0] StepInit = (CpcDataW'(CpcMaxStepReset) << StepMaxLsb)
      | (CpcDataW'(CpcMaxRejectsReset) << StepRejectsLsb);

  function automatic logic [CpcAddrW-1:0] rw_addr(rw_e r);
    unique case (r)
      RwCtrl:      return CpcRegCtrl;
      RwIrqEn:     return CpcRegIrqEn;
      RwMask:      return CpcRegMask;
      RwRun:       return CpcRegRun;
      RwMeas:      return CpcRegMeas;
      RwFreq:      return CpcRegFreq;
      RwWinStep:   return CpcRegWinStep;
      RwClip:      return CpcRegClip;
      RwMagMin:    return CpcRegMagMin;
      RwResidMax:  return CpcRegResidMax;
      RwMotionMax: return CpcRegMotionMax;
      RwStep:      return CpcRegStep;
      default:     return CpcRegId;
    endcase
  endfunction

  function automatic logic [CpcDataW-1:0] rw_mask(rw_e r);
    unique case (r)
      RwCtrl: return CtrlBits;
      RwIrqEn: return ones(CpcNumFlags);
      RwMask: return ones(CpcTx + CpcRx);
      RwRun: return RunBits;
      RwMeas: return MeasBits;
      RwFreq, RwWinStep: return ones(CpcNcoW);
      RwClip: return ones(CpcClipW);
      RwMagMin: return ones(CpcMagMinW);
      RwResidMax, RwMotionMax: return ones(CpcLimitW);
      RwStep: return StepBits;
      default: return '0;
    endcase
  endfunction

  function automatic logic [CpcDataW-1:0] rw_reset(rw_e r);
    unique case (r)
      RwMask: return MaskInit;
      RwRun: return RunInit;
      RwMeas: return MeasInit;
      RwWinStep: return CpcWinStepReset;
      RwClip: return CpcDataW'(CpcClipReset);
      RwMagMin: return CpcMagMinReset;
      RwResidMax: return CpcDataW'(CpcResidMaxReset);
      RwMotionMax: return CpcDataW'(CpcMotionMaxReset);
      RwStep: return StepInit;
      default: return '0;
    endcase
  endfunction

  // Merge a write under its byte strobes and the implemented bits
  function automatic logic [CpcDataW-1:0] merge(logic [CpcDataW-1:0] old,
                                                logic [CpcDataW-1:0] wdata, logic [StrbW-1:0] strb,
                                                logic [CpcDataW-1:0] mask);
    logic [CpcDataW-1:0] bits;
    for (int b = 0; b < StrbW; b++) begin
      bits[8*b+:8] = {8{strb[b]}};
    end
    bits &= mask;
    return (old & ~bits) | (wdata & bits);
  endfunction

  // Bus
  logic                                              setup_q;
  logic                                              start;
  logic             [   CpcAddrW-1:0]                addr_q;
  logic             [   CpcDataW-1:0]                prdata_q;
  logic             [   CpcDataW-1:0]                prdata_d;
  logic                                              pready_q;
  logic                                              pready_d;
  logic                                              pslverr_q;
  logic                                              pslverr_d;

  // Decode
  logic                                              dec_hit;
  logic                                              dec_ro;
  logic                                              dec_table;
  logic                                              dec_result;
  logic             [      NumRw-1:0]                dec_rw;
  logic                                              dec_flags;
  logic             [   CpcDataW-1:0]                dec_rdata;
  logic             [ CpcChirpsW-1:0]                chirps_next;
  logic             [    CpcLenW-1:0]                len_next;
  logic                                              range_err;
  logic                                              busy_err;
  logic                                              dec_err;
  logic                                              write_ok;
  logic             [  TrackIdxW-1:0]                track_idx;
  logic             [   CodeIdxW-1:0]                code_idx;
  logic             [   CpcChanW-1:0]                ref_chan;
  logic             [   CpcChanW-1:0]                result_chan;

  // Table access, three wait states
  logic                                              tab1_q;
  logic                                              tab2_q;
  logic                                              tab1_err_q;
  logic                                              tab2_err_q;
  logic                                              tab1_read_q;
  logic                                              tab2_read_q;
  logic                                              tab1_result_q;
  logic                                              tab2_result_q;
  logic                                              tab1_high_q;
  logic                                              tab2_high_q;
  logic             [   CpcDataW-1:0]                tab_rdata;
  imf_cpc_tab_req_t                                  tab_req_q;

  // Writes, applied one clock after the decode
  logic             [      NumRw-1:0]                rw_write_q;
  logic             [      NumRw-1:0]                rw_write_d;
  logic                                              flags_write_q;
  logic                                              flags_write_d;
  logic             [   CpcDataW-1:0]                wdata_q;
  logic             [      StrbW-1:0]                wstrb_q;

  // Registers and commands
  logic             [      NumRw-1:0][ CpcDataW-1:0] rw_q;
  logic             [      NumRw-1:0][ CpcDataW-1:0] rw_d;
  logic                                              ctrl_write;
  imf_cpc_cmd_t                                      cmd_q;
  imf_cpc_cmd_t                                      cmd_d;
  logic             [CpcNumFlags-1:0]                flags_q;
  logic             [CpcNumFlags-1:0]                flags_set;
  logic             [CpcNumFlags-1:0]                flags_clear;
  logic                                              irq_q;

  // Results of the last solve
  logic             [      CpcTx-1:0]                tx_fault_q;
  logic             [      CpcRx-1:0]                rx_fault_q;
  logic             [   CpcChips-1:0]                chip_fault_q;
  logic             [  CpcPhaseW-1:0]                resid_q;
  logic             [  CpcPhaseW-1:0]                motion_q;
  logic                                              motion_has_q;
  logic                                              chan_fault;
  logic                                              run_failed;

  // Counters
  logic             [  NumCounts-1:0]                count_evt;
  logic             [  NumCounts-1:0][CpcCountW-1:0] count_q;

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
        addr_q <= {paddr_i[CpcAddrW-1:WordLsb], WordLsb'(0)};
      end
    end
  end

  assign track_idx   = addr_q[WordLsb+:TrackIdxW];
  assign code_idx    = addr_q[WordLsb+:CodeIdxW];
  assign ref_chan    = addr_q[WordLsb+:CpcChanW];
  assign result_chan = addr_q[WordLsb+1+:CpcChanW];

  // Decode the address
  always_comb begin
    dec_hit    = 1'b1;
    dec_ro     = 1'b1;
    dec_table  = 1'b0;
    dec_result = 1'b0;
    dec_rw     = '0;
    dec_flags  = 1'b0;
    dec_rdata  = '0;
    if (addr_q[CpcAddrW-1:TableLsb] != '0) begin
      dec_table  = 1'b1;
      dec_result = addr_q[ResultBit];
      dec_ro     = addr_q[ResultBit];
    end else if (addr_q[CpcAddrW-1:TrackWinLsb] == CpcWinFiltTx[CpcAddrW-1:TrackWinLsb]) begin
      dec_rdata[CpcFiltW-1:0] = track_i.tx_filt[track_idx];
    end else if (addr_q[CpcAddrW-1:TrackWinLsb] == CpcWinFiltRx[CpcAddrW-1:TrackWinLsb]) begin
      dec_rdata[CpcFiltW-1:0] = track_i.rx_filt[track_idx];
    end else if (addr_q[CpcAddrW-1:TrackWinLsb] == CpcWinEstTx[CpcAddrW-1:TrackWinLsb]) begin
      dec_rdata[CpcPhaseW-1:0] = track_i.tx_est[track_idx];
      dec_rdata[EstHas] = track_i.tx_est_has[track_idx];
    end else if (addr_q[CpcAddrW-1:TrackWinLsb] == CpcWinEstRx[CpcAddrW-1:TrackWinLsb]) begin
      dec_rdata[CpcPhaseW-1:0] = track_i.rx_est[track_idx];
      dec_rdata[EstHas] = track_i.rx_est_has[track_idx];
    end else if (addr_q[CpcAddrW-1:CodeWinLsb] == CpcRegCodes[CpcAddrW-1:CodeWinLsb]) begin
      dec_rdata = track_i.codes[CpcDataW*code_idx+:CpcDataW];
    end else if (addr_q[CpcAddrW-1:CodeWinLsb] == CpcRegRecord[CpcAddrW-1:CodeWinLsb]) begin
      dec_rdata = status_i.record[CpcDataW*code_idx+:CpcDataW];
    end else begin
      unique case (addr_q)
        CpcRegId:        dec_rdata = CpcIdValue;
        CpcRegStatus: begin
          dec_rdata[StatusStateLsb+:2] = status_i.state;
          dec_rdata[StatusArmed] = status_i.armed;
          dec_rdata[StatusRecordValid] = status_i.record_valid;
          dec_rdata[StatusPending] = track_i.pending;
          dec_rdata[StatusOpen] = status_i.open;
          dec_rdata[StatusRejectsLsb+:CpcRejectsW] = track_i.rejects;
        end
        CpcRegFlags: begin
          dec_ro                     = 1'b0;
          dec_flags                  = 1'b1;
          dec_rdata[CpcNumFlags-1:0] = flags_q;
        end
        CpcRegFault: begin
          dec_rdata[CpcTx-1:0] = tx_fault_q;
          dec_rdata[FaultRxLsb+:CpcRx] = rx_fault_q;
        end
        CpcRegChipFault: dec_rdata[CpcChips-1:0] = chip_fault_q;
        CpcRegAcquired:  dec_rdata = {track_i.rx_acq, track_i.tx_acq};
        CpcRegResid:     dec_rdata[CpcPhaseW-1:0] = resid_q;
        CpcRegMotion: begin
          dec_rdata[CpcPhaseW-1:0] = motion_q;
          dec_rdata[MotionHas] = motion_has_q;
        end
        CpcRegCntRuns: begin
          dec_rdata[CpcCountW-1:0] = count_q[CountAccepted];
          dec_rdata[CountHighLsb+:CpcCountW] = count_q[CountRejected];
        end
        CpcRegCntFails: begin
          dec_rdata[CpcCountW-1:0] = count_q[CountFailed];
          dec_rdata[CountHighLsb+:CpcCountW] = count_q[CountIncomplete];
        end
        CpcRegCntWindows: begin
          dec_rdata[CpcCountW-1:0] = count_q[CountCounted];
          dec_rdata[CountHighLsb+:CpcCountW] = count_q[CountIgnored];
        end
        CpcRegCntDrops: begin
          dec_rdata[CpcCountW-1:0] = count_q[CountDropped];
          dec_rdata[CountHighLsb+:CpcCountW] = count_q[CountOverrun];
        end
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
          // Read the start bit as the armed state of the controller
          if (dec_rw[RwCtrl]) begin
            dec_rdata[CtrlStart] = status_i.armed;
          end
        end
      endcase
    end
  end

  // Check the ranges on the value that the write would leave
  assign chirps_next = CpcChirpsW'(merge(rw_q[RwRun], pwdata_i, pstrb_i, RunBits) >> RunChirpsLsb);
  assign len_next = CpcLenW'(merge(rw_q[RwMeas], pwdata_i, pstrb_i, MeasBits) >> MeasLenLsb);

  assign range_err = (dec_rw[RwRun] && (chirps_next == '0
                                        || chirps_next > CpcChirpsW'(CpcChirpsMax)))
                     || (dec_rw[RwMeas] && (len_next < CpcLenW'(CpcLenMin)
                                            || len_next > CpcLenW'(CpcLenMax)));

  // Refuse the tables unless the engine is idle
  assign busy_err = dec_table && status_i.state != CpcIdle;

  assign dec_err = !dec_hit || busy_err || (pwrite_i && (dec_ro || range_err));
  assign write_ok = start && pwrite_i && !dec_err && !dec_table;

  // Answer a register in the second access clock, a table in the fourth
  assign pready_d = (start && !dec_table) || tab2_q;
  assign pslverr_d = (start && !dec_table && dec_err) || (tab2_q && tab2_err_q);
  always_comb begin
    prdata_d = '0;
    if (start && !dec_table && !pwrite_i && !dec_err) begin
      prdata_d = dec_rdata;
    end else if (tab2_q && tab2_read_q && !tab2_err_q) begin
      prdata_d = tab_rdata;
    end
  end

  assign rw_write_d = write_ok ? dec_rw : '0;
  assign flags_write_d = write_ok && dec_flags;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q      <= 1'b0;
      pslverr_q     <= 1'b0;
      prdata_q      <= '0;
      rw_write_q    <= '0;
      flags_write_q <= 1'b0;
    end else begin
      pready_q      <= pready_d;
      pslverr_q     <= pslverr_d;
      prdata_q      <= prdata_d;
      rw_write_q    <= rw_write_d;
      flags_write_q <= flags_write_d;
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

  // Request the phase RAM at the first access edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tab_req_q <= '0;
    end else begin
      tab_req_q.req <= start && dec_table && !dec_err;
      if (start && dec_table && !dec_err) begin
        tab_req_q.we     <= pwrite_i;
        tab_req_q.result <= dec_result;
        tab_req_q.high   <= addr_q[ResultHighBit];
        tab_req_q.chan   <= dec_result ? result_chan : ref_chan;
        tab_req_q.wdata  <= pwdata_i[CpcPhaseW-1:0];
        tab_req_q.strb   <= pstrb_i[2:0];
      end
    end
  end

  // Carry the table access to its completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tab1_q        <= 1'b0;
      tab2_q        <= 1'b0;
      tab1_err_q    <= 1'b0;
      tab2_err_q    <= 1'b0;
      tab1_read_q   <= 1'b0;
      tab2_read_q   <= 1'b0;
      tab1_result_q <= 1'b0;
      tab2_result_q <= 1'b0;
      tab1_high_q   <= 1'b0;
      tab2_high_q   <= 1'b0;
    end else begin
      tab1_q <= start && dec_table;
      tab2_q <= tab1_q;
      if (start && dec_table) begin
        tab1_err_q    <= dec_err;
        tab1_read_q   <= !pwrite_i;
        tab1_result_q <= dec_result;
        tab1_high_q   <= addr_q[ResultHighBit];
      end
      if (tab1_q) begin
        tab2_err_q    <= tab1_err_q;
        tab2_read_q   <= tab1_read_q;
        tab2_result_q <= tab1_result_q;
        tab2_high_q   <= tab1_high_q;
      end
    end
  end

  // Pick the fields of the phase RAM word
  always_comb begin
    tab_rdata = '0;
    if (!tab2_result_q) begin
      tab_rdata[CpcPhaseW-1:0] = tab_rdata_i[CpcPrRefLsb+:CpcPhaseW];
    end else if (!tab2_high_q) begin
      tab_rdata[CpcPhaseW-1:0] = tab_rdata_i[CpcPrPhaseLsb+:CpcPhaseW];
      tab_rdata[ResultClip] = tab_rdata_i[CpcPrClipBit];
      tab_rdata[ResultValid] = tab_rdata_i[CpcPrValidBit];
    end else begin
      tab_rdata[CpcMagW-1:0] = tab_rdata_i[CpcPrMagLsb+:CpcMagW];
      tab_rdata[ResultExpLsb+:CpcExpW] = tab_rdata_i[CpcPrExpLsb+:CpcExpW];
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

  // Register the command pulses at the completion edge
  assign ctrl_write = rw_write_q[RwCtrl];

  always_comb begin
    cmd_d.arm = ctrl_write && wstrb_q[CtrlStart/8] && wdata_q[CtrlStart];
    cmd_d.cont = rw_d[RwCtrl][CtrlCont];
    cmd_d.cont_off = ctrl_write && rw_q[RwCtrl][CtrlCont] && !rw_d[RwCtrl][CtrlCont];
    cmd_d.clear = ctrl_write && wstrb_q[CtrlClear/8] && wdata_q[CtrlClear];
    cmd_d.cnt_clear = ctrl_write && wstrb_q[CtrlCntClear/8] && wdata_q[CtrlCntClear];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd_d;
    end
  end

  // Latch the results of each solve
  assign chan_fault = |{result_i.tx_fault, result_i.rx_fault, result_i.chip_fault};
  assign run_failed = result_i.ref_fault || result_i.resid_fault || result_i.motion_fault;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_fault_q   <= '0;
      rx_fault_q   <= '0;
      chip_fault_q <= '0;
      resid_q      <= '0;
      motion_q     <= '0;
      motion_has_q <= 1'b0;
    end else if (result_i.valid) begin
      tx_fault_q   <= result_i.tx_fault;
      rx_fault_q   <= result_i.rx_fault;
      chip_fault_q <= result_i.chip_fault;
      resid_q      <= result_i.max_resid;
      motion_q     <= result_i.motion;
      motion_has_q <= result_i.motion_has;
    end
  end

  // Gather the flag events
  always_comb begin
    flags_set                    = '0;
    flags_set[CpcFlagOverrun]    = stream_evt_i.overrun;
    flags_set[CpcFlagFraming]    = stream_evt_i.framing;
    flags_set[CpcFlagClip]       = clip_evt_i;
    flags_set[CpcFlagIncomplete] = stream_evt_i.incomplete;
    flags_set[CpcFlagRefFault]   = result_i.valid && result_i.ref_fault;
    flags_set[CpcFlagChanFault]  = result_i.valid && chan_fault;
    flags_set[CpcFlagResidual]   = result_i.valid && result_i.resid_fault;
    flags_set[CpcFlagMotion]     = result_i.valid && result_i.motion_fault;
    flags_set[CpcFlagStep]       = track_evt_i.rejected || track_evt_i.reloaded;
    flags_set[CpcFlagRunDone]    = run_done_i;
    flags_set[CpcFlagApplied]    = track_evt_i.applied;
  end

  assign flags_clear = (flags_write_q && wstrb_q[0]) ? wdata_q[CpcNumFlags-1:0] : '0;

  // Keep the sticky flags and the interrupt
  // A flag set at the edge of a clearing write stays set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      flags_q <= (flags_q & ~flags_clear) | flags_set;
      irq_q   <= |(flags_q & rw_q[RwIrqEn][CpcNumFlags-1:0]);
    end
  end

  // Gather the counted events
  always_comb begin
    count_evt                  = '0;
    count_evt[CountAccepted]   = track_evt_i.accepted || track_evt_i.reloaded;
    count_evt[CountRejected]   = track_evt_i.rejected;
    count_evt[CountFailed]     = result_i.valid && run_failed;
    count_evt[CountIncomplete] = stream_evt_i.incomplete;
    count_evt[CountCounted]    = stream_evt_i.win_counted;
    count_evt[CountIgnored]    = stream_evt_i.win_ignored;
    count_evt[CountDropped]    = stream_evt_i.win_dropped;
    count_evt[CountOverrun]    = stream_evt_i.overrun;
  end

  // Count and saturate, a clear wins over an event at its edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int c = 0; c < NumCounts; c++) begin
        if (cmd_q.cnt_clear) begin
          count_q[c] <= '0;
        end else if (count_evt[c] && count_q[c] != '1) begin
          count_q[c] <= count_q[c] + 1'b1;
        end
      end
    end
  end

  // Unpack the settings
  always_comb begin
    cfg_o.tx_mask     = rw_q[RwMask][CpcTx-1:0];
    cfg_o.rx_mask     = rw_q[RwMask][MaskRxLsb+:CpcRx];
    cfg_o.ref_tx      = rw_q[RwRun][RunRefTxLsb+:CpcTxIdxW];
    cfg_o.ref_rx      = rw_q[RwRun][RunRefRxLsb+:CpcRxIdxW];
    cfg_o.chirps      = rw_q[RwRun][RunChirpsLsb+:CpcChirpsW];
    cfg_o.mu          = rw_q[RwRun][RunMuLsb+:CpcMuW];
    cfg_o.tx_sign     = rw_q[RwRun][RunTxSign];
    cfg_o.win_en      = rw_q[RwRun][RunWinEn];
    cfg_o.skip        = rw_q[RwMeas][MeasSkipLsb+:CpcSkipW];
    cfg_o.len         = rw_q[RwMeas][MeasLenLsb+:CpcLenW];
    cfg_o.freq        = rw_q[RwFreq];
    cfg_o.win_step    = rw_q[RwWinStep];
    cfg_o.clip        = rw_q[RwClip][CpcClipW-1:0];
    cfg_o.mag_min     = rw_q[RwMagMin];
    cfg_o.resid_max   = rw_q[RwResidMax][CpcLimitW-1:0];
    cfg_o.motion_max  = rw_q[RwMotionMax][CpcLimitW-1:0];
    cfg_o.max_step    = rw_q[RwStep][StepMaxLsb+:CpcLimitW];
    cfg_o.max_rejects = rw_q[RwStep][StepRejectsLsb+:CpcRejectsW];
    cfg_o.tx_applied  = rw_q[RwCtrl][CtrlTxApplied];
  end

  // Outputs
  assign prdata_o  = prdata_q;
  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign cmd_o     = cmd_q;
  assign tab_req_o = tab_req_q;
  assign irq_o     = irq_q;

  // Take PPROT, the byte lane bits, the solve's phases and the spare RAM bits
  // unread
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_inputs = ^{
    pprot_i,
    paddr_i[WordLsb-1:0],
    result_i.tx_has,
    result_i.rx_has,
    result_i.tx_phase,
    result_i.rx_phase,
    tab_rdata_i[CpcPhaseRamW-1:CpcPrClipBit+1]
  };

  // Handshake checks
  // Each check is one expression, so that a clocked assertion of a proof
  // harness can carry it unchanged.
`ifndef SYNTHESIS
  logic reg_first_q;
  logic tab3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_first_q <= 1'b0;
      tab3_q      <= 1'b0;
    end else begin
      reg_first_q <= start && !dec_table;
      tab3_q      <= tab2_q;
    end
  end
`endif

  `IMF_ASSERT(ApbEnableWithSel_A, !penable_i || psel_i)
  `IMF_ASSERT(ApbAddrHeld_A, !start || paddr_i[CpcAddrW-1:WordLsb] == addr_q[CpcAddrW-1:WordLsb])
  `IMF_ASSERT(ApbFirstClockWaits_A, !start || !pready_o)
  `IMF_ASSERT(ApbReadyOneClock_A, !pready_o || (psel_i && penable_i && !$past(pready_o)))
  `IMF_ASSERT(ApbReadyTiming_A, pready_o == (reg_first_q || tab3_q))
  `IMF_ASSERT(ApbErrWithReady_A, !pslverr_o || pready_o)
  `IMF_ASSERT(ApbReadDataZero_A, (pready_o && !pwrite_i) || prdata_o == '0)
  `IMF_ASSERT(ApbErrDataZero_A, !pslverr_o || prdata_o == '0)
  `IMF_ASSERT(TableOneAtATime_A, !(start && (tab1_q || tab2_q)))

  // Writes and pulses only at a successful write completion
  `IMF_ASSERT(WriteAtCompletion_A,
              !(|rw_write_q || flags_write_q) || (pready_o && pwrite_i && !pslverr_o))
  `IMF_ASSERT(CmdAfterCompletion_A,
              !(cmd_o.arm || cmd_o.clear || cmd_o.cnt_clear || cmd_o.cont_off) || $past
              (pready_o && pwrite_i && !pslverr_o))

  // Table requests never write a result
  `IMF_ASSERT(TableReqPulse_A, !tab_req_o.req || !$past(tab_req_o.req))
  `IMF_ASSERT(TableNoResultWrite_A, !tab_req_o.req || !(tab_req_o.we && tab_req_o.result))

  // Setting ranges
  `IMF_ASSERT(ChirpsInRange_A, cfg_o.chirps != '0 && cfg_o.chirps <= CpcChirpsW'(CpcChirpsMax))
  `IMF_ASSERT(LenInRange_A, cfg_o.len >= CpcLenW'(CpcLenMin) && cfg_o.len <= CpcLenW'(CpcLenMax))
  for (genvar r = 0; r < NumRw; r++) begin : g_reserved
    `IMF_ASSERT(ReservedZero_A, (rw_q[r] & ~rw_mask(rw_e'(r))) == '0)
  end

  // Known outputs
  `IMF_ASSERT_KNOWN(ReadyKnown_A, {pready_o, pslverr_o})
  `IMF_ASSERT_KNOWN(ReadDataKnown_A, prdata_o)
  `IMF_ASSERT_KNOWN(CfgKnown_A, cfg_o)
  `IMF_ASSERT_KNOWN(CmdKnown_A, {cmd_o, tab_req_o.req, irq_o})

endmodule
