// Register file

module imf_regs
  import imf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // Configuration
    output imf_profile_t   [NumProfiles-1:0] prof_o,
    output imf_frame_cfg_t                   frame_cfg_o,
    output logic           [  ChirpIdxW-1:0] shadow_first_o,
    output logic                             arm_o,
    output logic                             sync_src_o,
    output logic                             trigger_o,
    output logic                             commit_pending_o,
    input  logic                             commit_apply_i,
    input  logic                             arm_clear_i,

    // Table fetch
    input  logic                           fetch_req_i,
    input  logic                           fetch_shadow_i,
    input  logic           [ChirpIdxW-1:0] fetch_idx_i,
    output imf_fetch_rsp_t                 fetch_rsp_o,

    // Ramp, modulator, calibration and monitor settings
    output logic          [StartW-1:0] park_o,
    output logic                       park_load_o,
    output imf_mash_cfg_t              mash_cfg_o,
    output logic                       seed_load_o,
    output imf_cal_cfg_t               cal_cfg_o,
    output imf_mon_cfg_t               mon_cfg_o,

    // Predistortion table
    output imf_pd_req_t                   pd_req_o,
    input  imf_pd_rsp_t                   pd_rsp_i,
    input  logic        [NumProfiles-1:0] pd_sel_i,
    input  logic        [NumProfiles-1:0] pd_pend_i,

    // Status
    input  imf_seq_status_t                seq_status_i,
    input  imf_cal_status_t                cal_status_i,
    input  logic            [  CountW-1:0] frame_ctr_i,
    input  logic            [  CountW-1:0] chirp_ctr_i,
    input  logic            [NumFlags-1:0] flag_set_i,
    output logic                           flag_config_o,
    output logic                           irq_o
);

  `include "imf_assert.svh"

  localparam int unsigned ProfWords = ProfStride / 4;
  localparam int unsigned ProfWordW = $clog2(ProfWords);
  localparam logic [ApbDataW-1:0] AllOnes = '1;

  // Plain read-write registers
  typedef enum logic [3:0] {
    RwIrqEn,
    RwFrameRange,
    RwFrameLoops,
    RwFrameCount,
    RwPark,
    RwMashCtrl,
    RwMashSeed,
    RwModLimits,
    RwCalCtrl,
    RwCalAdvance,
    RwCalScale,
    RwCalBeatNom,
    RwCalConvThr,
    RwCalMinSamples,
    RwMonCfg,
    RwMonLatency
  } rw_e;
  localparam int unsigned NumRw = 16;

  typedef enum logic [2:0] {
    AccNone,
    AccReg,
    AccProf,
    AccTab,
    AccPd,
    AccSwap
  } acc_e;

  typedef enum logic [1:0] {
    ApbIdle,
    ApbTab,
    ApbPd,
    ApbDone
  } apb_state_e;

  function automatic logic [ApbDataW-1:0] ones(int unsigned n);
    return AllOnes >> (ApbDataW - n);
  endfunction

  function automatic logic [ApbAddrW-1:0] rw_addr(rw_e r);
    unique case (r)
      RwIrqEn:         return RegIrqEn;
      RwFrameRange:    return RegFrameRange;
      RwFrameLoops:    return RegFrameLoops;
      RwFrameCount:    return RegFrameCount;
      RwPark:          return RegPark;
      RwMashCtrl:      return RegMashCtrl;
      RwMashSeed:      return RegMashSeed;
      RwModLimits:     return RegModLimits;
      RwCalCtrl:       return RegCalCtrl;
      RwCalAdvance:    return RegCalAdvance;
      RwCalScale:      return RegCalScale;
      RwCalBeatNom:    return RegCalBeatNom;
      RwCalConvThr:    return RegCalConvThr;
      RwCalMinSamples: return RegCalMinSamples;
      RwMonCfg:        return RegMonCfg;
      RwMonLatency:    return RegMonLatency;
      default:         return RegId;
    endcase
  endfunction

  function automatic logic [ApbDataW-1:0] rw_mask(rw_e r);
    unique case (r)
      RwIrqEn:         return ones(NumFlags);
      RwFrameRange:    return ones(2 * ChirpIdxW);
      RwFrameLoops:    return ones(LoopW);
      RwFrameCount:    return ones(LoopW);
      RwPark:          return ones(StartW);
      RwMashCtrl:      return ones(1);
      RwMashSeed:      return ones(LfsrW);
      RwModLimits:     return ones(2 * ModW);
      RwCalCtrl:       return 32'h00FF_0F73;
      RwCalAdvance:    return ones(AdvanceW);
      RwCalScale:      return ones(CalScaleW);
      RwCalBeatNom:    return ones(BeatNomW);
      RwCalConvThr:    return ones(CalRmsW);
      RwCalMinSamples: return ones(LenW);
      RwMonCfg:        return ones(MinMagW + MaxGapW);
      RwMonLatency:    return ones(MonLatW + MonLatFracW);
      default:         return '0;
    endcase
  endfunction

  function automatic logic [ApbDataW-1:0] rw_reset(rw_e r);
    unique case (r)
      RwFrameLoops:    return 32'd1;
      RwFrameCount:    return 32'd1;
      RwPark:          return ApbDataW'(ParkReset);
      RwMashSeed:      return ApbDataW'(SeedReset);
      RwModLimits:     return {16'h0, ModMaxReset, ModMinReset};
      RwCalCtrl:       return 32'h0008_0400;
      RwCalMinSamples: return 32'd64;
      RwMonCfg:        return 32'h0008_0200;
      default:         return '0;
    endcase
  endfunction

  function automatic logic rw_shadow(rw_e r);
    return r inside {RwFrameRange, RwFrameLoops, RwFrameCount, RwCalAdvance};
  endfunction

  function automatic logic [ApbDataW-1:0] prof_mask(logic [ProfWordW-1:0] w);
    unique case ({
      w, 2'b00
    })
      ProfStart:  return ones(StartW);
      ProfReturn: return ones(LenW);
      ProfTx:     return ones(NumTx + 1);
      default:    return AllOnes;
    endcase
  endfunction

  // Merge a write under its byte strobes and the implemented bits
  function automatic logic [ApbDataW-1:0] merge(logic [ApbDataW-1:0] old,
                                                logic [ApbDataW-1:0] wdata, logic [3:0] strb,
                                                logic [ApbDataW-1:0] mask);
    logic [ApbDataW-1:0] bits;
    bits = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}} & mask;
    return (old & ~bits) | (wdata & bits);
  endfunction

  // APB
  apb_state_e                                                    apb_state_q;
  apb_state_e                                                    apb_state_d;
  logic                                                          access;
  logic                                                          start;
  logic           [   ApbDataW-1:0]                              prdata_q;
  logic           [   ApbDataW-1:0]                              prdata_d;
  logic                                                          pready_q;
  logic                                                          pready_d;
  logic                                                          pslverr_q;
  logic                                                          pslverr_d;

  // Decode
  logic           [   ApbAddrW-1:0]                              setup_addr_q;
  logic           [   ApbAddrW-1:0]                              addr;
  acc_e                                                          dec_kind;
  logic                                                          dec_ro;
  logic                                                          dec_shadow;
  logic           [   ApbDataW-1:0]                              dec_rdata;
  logic                                                          dec_err;
  logic                                                          reg_write;
  logic           [      NumRw-1:0]                              rw_write;
  logic                                                          prof_write;
  logic                                                          tab_start;
  logic                                                          pd_start;
  logic                                                          swap_start;
  logic                                                          swap_mask_set;
  logic           [   ProfileW-1:0]                              dec_prof;
  logic           [  ProfWordW-1:0]                              dec_prof_word;
  logic                                                          full_strb;

  // Registers
  logic           [      NumRw-1:0][ ApbDataW-1:0]               rw_q;
  logic           [      NumRw-1:0][ ApbDataW-1:0]               rw_d;
  logic           [NumProfiles-1:0][ProfWords-1:0][ApbDataW-1:0] prof_shadow_q;
  logic           [NumProfiles-1:0][ProfWords-1:0][ApbDataW-1:0] prof_shadow_d;
  logic           [   ApbDataW-1:0]                              prof_word;
  logic           [NumProfiles-1:0][ProfWords-1:0][ApbDataW-1:0] prof_active_q;
  imf_frame_cfg_t                                                frame_cfg_shadow;
  logic                                                          park_load_q;
  logic                                                          park_load_d;
  logic                                                          seed_load_q;
  logic                                                          seed_load_d;

  // Control
  logic                                                          ctrl_write;
  logic                                                          arm;
  logic                                                          sync_src;
  logic                                                          pending;
  logic                                                          config_valid;
  logic           [   NumFlags-1:0]                              flags;
  logic           [   NumFlags-1:0]                              flags_clear;

  // Forwarded accesses
  logic                                                          tab_req_q;
  logic                                                          tab_req_d;
  logic                                                          tab_done;
  logic           [   ApbDataW-1:0]                              tab_rdata;
  logic                                                          tab_pcode;
  logic           [  ChirpIdxW-1:0]                              tab_entry;
  logic           [            1:0]                              tab_word;
  imf_pd_req_t                                                   pd_req_q;
  imf_pd_req_t                                                   pd_req_d;

  assign access = psel_i && penable_i;
  assign start = access && (apb_state_q == ApbIdle);
  assign addr = setup_addr_q;
  assign full_strb = &pstrb_i;

  assign dec_prof = addr[5+:ProfileW];
  assign dec_prof_word = addr[2+:ProfWordW];

  // Hold the setup address
  // Every access follows its setup clock with the same address, so the decode
  // runs from a register and the input delay of paddr_i stays out of the
  // read data mux.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_addr_q <= '0;
    end else if (psel_i && !penable_i) begin
      setup_addr_q <= {paddr_i[ApbAddrW-1:2], 2'b00};
    end
  end

  // Decode the address
  always_comb begin
    dec_kind   = AccNone;
    dec_ro     = 1'b0;
    dec_shadow = 1'b0;
    dec_rdata  = '0;
    if (addr < WinProfShadow) begin
      dec_kind = AccReg;
      dec_ro   = 1'b1;
      unique case (addr)
        RegId:        dec_rdata = IdValue;
        RegCtrl: begin
          dec_ro       = 1'b0;
          dec_rdata[0] = arm;
          dec_rdata[1] = sync_src;
          dec_rdata[2] = pending;
        end
        RegStatus: begin
          dec_rdata[0] = seq_status_i.armed;
          dec_rdata[1] = seq_status_i.waiting;
          dec_rdata[2] = seq_status_i.lead_running;
          dec_rdata[3] = seq_status_i.out_running;
          dec_rdata[4] = pending;
          dec_rdata[5] = config_valid;
          dec_rdata[6] = cal_status_i.busy;
        end
        RegFlags: begin
          dec_ro                  = 1'b0;
          dec_rdata[NumFlags-1:0] = flags;
        end
        RegFrameCtr:  dec_rdata = frame_ctr_i;
        RegChirpCtr:  dec_rdata = chirp_ctr_i;
        RegCalStatus: begin
          dec_rdata[0]   = cal_status_i.busy;
          dec_rdata[1]   = cal_status_i.prev_valid;
          dec_rdata[2]   = cal_status_i.stopped;
          dec_rdata[5:4] = cal_status_i.result;
        end
        RegCalRms:    dec_rdata[CalRmsW-1:0] = cal_status_i.rms;
        RegCalMean:   dec_rdata = cal_status_i.mean;
        RegCalPasses: dec_rdata[15:0] = cal_status_i.passes;
        RegPdSwap: begin
          dec_kind = AccSwap;
          dec_ro   = 1'b0;
        end
        RegPdStatus:  dec_rdata = {16'h0, pd_pend_i, pd_sel_i};
        default: begin
          dec_kind = AccNone;
          for (int r = 0; r < NumRw; r++) begin
            if (addr == rw_addr(rw_e'(r))) begin
              dec_kind   = AccReg;
              dec_ro     = 1'b0;
              dec_shadow = rw_shadow(rw_e'(r));
              dec_rdata  = rw_q[r];
            end
          end
        end
      endcase
    end else if (addr[ApbAddrW-1:8] == WinProfShadow[ApbAddrW-1:8]) begin
      dec_kind   = AccProf;
      dec_shadow = 1'b1;
      dec_rdata  = prof_shadow_q[dec_prof][dec_prof_word];
    end else if (addr[ApbAddrW-1:8] == WinProfActive[ApbAddrW-1:8]) begin
      dec_kind  = AccProf;
      dec_ro    = 1'b1;
      dec_rdata = prof_active_q[dec_prof][dec_prof_word];
    end else if (addr[ApbAddrW-1:11] == WinChirp[ApbAddrW-1:11]) begin
      dec_kind   = AccTab;
      dec_shadow = 1'b1;
    end else if (addr[ApbAddrW-1:12] == WinPcode[ApbAddrW-1:12]) begin
      dec_kind   = AccTab;
      dec_shadow = 1'b1;
    end else if (addr[ApbAddrW-1:14] == WinPd[ApbAddrW-1:14]) begin
      dec_kind = AccPd;
    end
  end

  // Refuse the access before it changes anything
  always_comb begin
    dec_err = 1'b0;
    if (dec_kind == AccNone) begin
      dec_err = 1'b1;
    end else if (pwrite_i) begin
      if (dec_ro) begin
        dec_err = 1'b1;
      end else if (dec_shadow && pending) begin
        dec_err = 1'b1;
      end else if ((dec_kind == AccTab || dec_kind == AccPd) && !full_strb) begin
        dec_err = 1'b1;
      end
    end
  end

  assign reg_write = start && pwrite_i && !dec_err;

  // Decode the writes and the forwarded accesses
  always_comb begin
    for (int r = 0; r < NumRw; r++) begin
      rw_write[r] = reg_write && (dec_kind == AccReg) && (addr == rw_addr(rw_e'(r)));
    end
  end

  assign prof_write = reg_write && (dec_kind == AccProf);
  assign tab_start = start && !dec_err && (dec_kind == AccTab);
  assign pd_start = start && !dec_err && (dec_kind == AccPd);
  assign swap_mask_set = pwrite_i && pstrb_i[0] && (pwdata_i[NumProfiles-1:0] != '0);
  assign swap_start = start && !dec_err && (dec_kind == AccSwap) && swap_mask_set;

  // Write the plain registers
  always_comb begin
    rw_d = rw_q;
    for (int r = 0; r < NumRw; r++) begin
      if (rw_write[r]) begin
        rw_d[r] = merge(rw_q[r], pwdata_i, pstrb_i, rw_mask(rw_e'(r)));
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

  // Write the shadow profiles
  // Each word passes through the constant mask of its defined fields in every
  // clock, so the reserved bits are zero at the flop input and synthesis can
  // remove them. A mask picked by the decoded word would hide that.
  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      for (int w = 0; w < ProfWords; w++) begin
        prof_word = prof_shadow_q[p][w];
        if (prof_write && (dec_prof == ProfileW'(p)) && (dec_prof_word == ProfWordW'(w))) begin
          prof_word = merge(prof_word, pwdata_i, pstrb_i, AllOnes);
        end
        prof_shadow_d[p][w] = prof_word & prof_mask(ProfWordW'(w));
      end
    end
  end

  // Hold the shadow profiles and copy them at commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prof_shadow_q <= '0;
      prof_active_q <= '0;
    end else begin
      prof_shadow_q <= prof_shadow_d;
      if (commit_apply_i) begin
        prof_active_q <= prof_shadow_q;
      end
    end
  end

  // Unpack the active profiles
  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      prof_o[p].start     = prof_active_q[p][ProfStart[4:2]][StartW-1:0];
      prof_o[p].slope     = prof_active_q[p][ProfSlope[4:2]];
      prof_o[p].idle      = prof_active_q[p][ProfTiming[4:2]][15:0];
      prof_o[p].ramp      = prof_active_q[p][ProfTiming[4:2]][31:16];
      prof_o[p].ret       = prof_active_q[p][ProfReturn[4:2]][LenW-1:0];
      prof_o[p].ret_step  = prof_active_q[p][ProfRetStep[4:2]];
      prof_o[p].adc_start = prof_active_q[p][ProfAdc[4:2]][15:0];
      prof_o[p].adc_len   = prof_active_q[p][ProfAdc[4:2]][31:16];
      prof_o[p].tx_mask   = prof_active_q[p][ProfTx[4:2]][NumTx-1:0];
      prof_o[p].pd_en     = prof_active_q[p][ProfTx[4:2]][NumTx];
      prof_o[p].pd_step   = prof_active_q[p][ProfPdStep[4:2]];
    end
  end

  // Gather the shadow frame settings
  always_comb begin
    frame_cfg_shadow.first   = rw_q[RwFrameRange][ChirpIdxW-1:0];
    frame_cfg_shadow.last    = rw_q[RwFrameRange][2*ChirpIdxW-1:ChirpIdxW];
    frame_cfg_shadow.loops   = rw_q[RwFrameLoops][LoopW-1:0];
    frame_cfg_shadow.count   = rw_q[RwFrameCount][LoopW-1:0];
    frame_cfg_shadow.advance = rw_q[RwCalAdvance][AdvanceW-1:0];
  end

  // Pulse the loads on a write to PARK or MASH_SEED
  assign park_load_d = reg_write && addr == RegPark && |pstrb_i;
  assign seed_load_d = reg_write && addr == RegMashSeed && |pstrb_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_load_q <= 1'b0;
      seed_load_q <= 1'b0;
    end else begin
      park_load_q <= park_load_d;
      seed_load_q <= seed_load_d;
    end
  end

  // Commit, arm and flags
  assign ctrl_write = reg_write && addr == RegCtrl && pstrb_i[0];
  assign flags_clear = (reg_write && addr == RegFlags)
                       ? (pwdata_i[NumFlags-1:0] & {NumFlags{pstrb_i[0]}})
                       : '0;

  imf_regs_ctrl u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_write_i   (ctrl_write),
      .ctrl_arm_i     (pwdata_i[0]),
      .ctrl_sync_src_i(pwdata_i[1]),
      .ctrl_commit_i  (pwdata_i[2]),
      .ctrl_trigger_i (pwdata_i[3]),
      .frame_shadow_i (frame_cfg_shadow),
      .commit_apply_i (commit_apply_i),
      .arm_clear_i    (arm_clear_i),
      .frame_cfg_o    (frame_cfg_o),
      .pending_o      (pending),
      .config_valid_o (config_valid),
      .arm_o          (arm),
      .sync_src_o     (sync_src),
      .trigger_o      (trigger_o),
      .flag_set_i     (flag_set_i),
      .flags_clear_i  (flags_clear),
      .irq_en_i       (rw_q[RwIrqEn][NumFlags-1:0]),
      .flags_o        (flags),
      .flag_config_o  (flag_config_o),
      .irq_o          (irq_o)
  );

  // Step the bus transfer
  always_comb begin
    apb_state_d = apb_state_q;
    pready_d    = 1'b0;
    pslverr_d   = 1'b0;
    prdata_d    = '0;
    tab_req_d   = tab_req_q;
    pd_req_d    = pd_req_q;
    unique case (apb_state_q)
      ApbIdle: begin
        if (tab_start) begin
          tab_req_d   = 1'b1;
          apb_state_d = ApbTab;
        end else if (pd_start) begin
          pd_req_d.req       = 1'b1;
          pd_req_d.op        = pwrite_i ? PdOpWrite : PdOpRead;
          pd_req_d.bank      = addr[13];
          pd_req_d.profile   = addr[12:10];
          pd_req_d.index     = addr[9:2];
          pd_req_d.wdata     = pwdata_i[PdW-1:0];
          pd_req_d.swap_mask = '0;
          apb_state_d        = ApbPd;
        end else if (swap_start) begin
          pd_req_d.req       = 1'b1;
          pd_req_d.op        = PdOpSwap;
          pd_req_d.swap_mask = pwdata_i[NumProfiles-1:0];
          apb_state_d        = ApbPd;
        end else if (access && dec_err) begin
          pready_d    = 1'b1;
          pslverr_d   = 1'b1;
          apb_state_d = ApbDone;
        end else if (access) begin
          pready_d    = 1'b1;
          prdata_d    = pwrite_i ? '0 : dec_rdata;
          apb_state_d = ApbDone;
        end
      end
      ApbTab: begin
        if (tab_done) begin
          tab_req_d   = 1'b0;
          pready_d    = 1'b1;
          prdata_d    = pwrite_i ? '0 : tab_rdata;
          apb_state_d = ApbDone;
        end
      end
      ApbPd: begin
        if (pd_rsp_i.ack) begin
          pd_req_d.req = 1'b0;
          pready_d     = 1'b1;
          pslverr_d    = pd_rsp_i.err;
          if (!pwrite_i && !pd_rsp_i.err) begin
            prdata_d = ApbDataW'(pd_rsp_i.rdata);
          end
          apb_state_d = ApbDone;
        end
      end
      ApbDone: apb_state_d = ApbIdle;
      default: apb_state_d = ApbIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q <= ApbIdle;
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= '0;
      tab_req_q   <= 1'b0;
      pd_req_q    <= '0;
    end else begin
      apb_state_q <= apb_state_d;
      pready_q    <= pready_d;
      pslverr_q   <= pslverr_d;
      prdata_q    <= prdata_d;
      tab_req_q   <= tab_req_d;
      pd_req_q    <= pd_req_d;
    end
  end

  // Split a table address into entry and word
  assign tab_pcode = addr[ApbAddrW-3];
  assign tab_entry = tab_pcode ? addr[4+:PcodeIdxW] : addr[3+:ChirpIdxW];
  assign tab_word  = tab_pcode ? addr[3:2] : {1'b0, addr[2]};

  // Chirp and phase-code tables
  imf_regs_tab u_tab (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .commit_apply_i(commit_apply_i),
      .fetch_req_i   (fetch_req_i),
      .fetch_shadow_i(fetch_shadow_i),
      .fetch_idx_i   (fetch_idx_i),
      .fetch_rsp_o   (fetch_rsp_o),
      .bus_req_i     (tab_req_q),
      .bus_write_i   (pwrite_i),
      .bus_pcode_i   (tab_pcode),
      .bus_entry_i   (tab_entry),
      .bus_word_i    (tab_word),
      .bus_wdata_i   (pwdata_i),
      .bus_done_o    (tab_done),
      .bus_rdata_o   (tab_rdata)
  );

  // Outputs
  assign prdata_o         = prdata_q;
  assign pready_o         = pready_q;
  assign pslverr_o        = pslverr_q;
  assign shadow_first_o   = frame_cfg_shadow.first;
  assign arm_o            = arm;
  assign sync_src_o       = sync_src;
  assign commit_pending_o = pending;
  assign park_o           = rw_q[RwPark][StartW-1:0];
  assign park_load_o      = park_load_q;
  assign seed_load_o      = seed_load_q;
  assign pd_req_o         = pd_req_q;

  // Modulator settings, a zero seed taken as one
  always_comb begin
    mash_cfg_o.dither_en = rw_q[RwMashCtrl][0];
    mash_cfg_o.seed      = rw_q[RwMashSeed][LfsrW-1:0];
    if (mash_cfg_o.seed == '0) begin
      mash_cfg_o.seed = LfsrW'(1);
    end
    mash_cfg_o.mod_min = rw_q[RwModLimits][ModW-1:0];
    mash_cfg_o.mod_max = rw_q[RwModLimits][2*ModW-1:ModW];
  end

  // Calibration settings, zero chirps taken as one
  always_comb begin
    cal_cfg_o.en       = rw_q[RwCalCtrl][0];
    cal_cfg_o.freeze   = rw_q[RwCalCtrl][1];
    cal_cfg_o.profile  = rw_q[RwCalCtrl][4+:ProfileW];
    cal_cfg_o.mu_shift = rw_q[RwCalCtrl][8+:CalMuW];
    cal_cfg_o.chirps   = rw_q[RwCalCtrl][16+:CalChirpW];
    if (cal_cfg_o.chirps == '0) begin
      cal_cfg_o.chirps = CalChirpW'(1);
    end
    cal_cfg_o.scale       = rw_q[RwCalScale][CalScaleW-1:0];
    cal_cfg_o.beat_nom    = rw_q[RwCalBeatNom][BeatNomW-1:0];
    cal_cfg_o.conv_thr    = rw_q[RwCalConvThr][CalRmsW-1:0];
    cal_cfg_o.min_samples = rw_q[RwCalMinSamples][LenW-1:0];
  end

  // Monitor settings
  always_comb begin
    mon_cfg_o.min_mag      = rw_q[RwMonCfg][MinMagW-1:0];
    mon_cfg_o.max_gap      = rw_q[RwMonCfg][MinMagW+:MaxGapW];
    mon_cfg_o.latency      = rw_q[RwMonLatency][MonLatW-1:0];
    mon_cfg_o.latency_frac = rw_q[RwMonLatency][MonLatW+:MonLatFracW];
  end

  // Take PPROT and the byte lane bits without decoding them
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_inputs = ^{pprot_i, paddr_i[1:0]};

  // APB protocol
  `IMF_ASSERT(ApbEnableWithSel_A, penable_i |-> psel_i)
  `IMF_ASSERT(ApbReadyInAccess_A, pready_o |-> access)
  `IMF_ASSERT(ApbWaitState_A, psel_i && !penable_i |=> !pready_o)
  `IMF_ASSERT(ApbErrWithReady_A, pslverr_o |-> pready_o)
  `IMF_ASSERT(ApbStable_A, access && !pready_o |=> access && $stable(paddr_i) && $stable(pwrite_i)
                           && (!pwrite_i || $stable(pwdata_i)) && $stable(pstrb_i))
  `IMF_ASSERT(ApbSetupFirst_A, access |-> $past(psel_i) && addr == {paddr_i[ApbAddrW-1:2], 2'b00})
  `IMF_ASSERT(ApbReadDataZero_A, !(pready_o && !pwrite_i) |-> prdata_o == '0)
  `IMF_ASSERT_KNOWN(ApbReadyKnown_A, pready_o)

  // Predistortion handshake
  `IMF_ASSERT(PdReqHeld_A, pd_req_o.req && !pd_rsp_i.ack |=> pd_req_o.req && $stable(pd_req_o))
  `IMF_ASSERT(PdAckWithReq_A, pd_rsp_i.ack |-> pd_req_o.req)

  // Commit
  `IMF_ASSERT(NoShadowWriteWhilePending_A,
              pending |-> !(reg_write && dec_shadow) && !(tab_req_q && pwrite_i))

endmodule
