// Imphal-FMCW shared definitions

package imf_pkg;

  // Bus
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;

  // Profiles, chirp table, transmitters
  localparam int unsigned NumProfiles = 8;
  localparam int unsigned ProfileW = $clog2(NumProfiles);
  localparam int unsigned NumChirps = 256;
  localparam int unsigned ChirpIdxW = $clog2(NumChirps);
  localparam int unsigned NumPcodes = 256;
  localparam int unsigned PcodeIdxW = $clog2(NumPcodes);
  localparam int unsigned NumTx = 16;
  localparam int unsigned TxIdxW = $clog2(NumTx);
  localparam int unsigned PhaseW = 8;
  localparam int unsigned PcodeW = NumTx * PhaseW;
  localparam int unsigned LenW = 16;
  localparam int unsigned JitterW = 8;
  localparam int unsigned OffsetW = 16;
  localparam int unsigned LoopW = 16;
  localparam int unsigned CountW = 32;

  // Frequency words: FCW = N * 2^32, 7 integer, 24 fraction, 8 sub-fraction bits
  localparam int unsigned IntW = 7;
  localparam int unsigned FracW = 24;
  localparam int unsigned SubW = 8;
  localparam int unsigned FcwW = IntW + FracW + SubW;
  localparam int unsigned StartW = IntW + FracW;
  localparam int unsigned SlopeW = 32;
  localparam int unsigned RetStepW = 32;
  localparam int unsigned OffsetLsb = 16;
  localparam logic [FcwW-1:0] FcwMax = '1;

  // Modulus
  localparam int unsigned ModW = 8;

  // Predistortion table
  localparam int unsigned PdEntries = 256;
  localparam int unsigned PdIdxW = $clog2(PdEntries);
  localparam int unsigned PdW = 18;
  localparam int unsigned PdLsb = 10;
  localparam int unsigned PdStepW = 32;
  localparam int unsigned PdPosFracW = 24;
  localparam int unsigned PdInterpW = 10;
  localparam int unsigned PdRamDepth = NumProfiles * PdEntries;
  localparam int unsigned PdRamAddrW = $clog2(PdRamDepth);
  localparam int unsigned AdvanceW = 6;

  // Monitor and calibration
  localparam int unsigned SampleW = 16;
  localparam int unsigned BeatPhaseW = 18;
  localparam int unsigned MagW = 18;
  localparam int unsigned SlopeErrFracW = 8;
  localparam int unsigned SlopeErrW = BeatPhaseW + SlopeErrFracW;
  localparam int unsigned BeatNomW = 32;
  localparam int unsigned BeatNomFracW = 16;
  localparam int unsigned MinMagW = 16;
  localparam int unsigned MaxGapW = 8;
  localparam int unsigned MonLatW = 8;
  localparam int unsigned MonLatFracW = 4;
  localparam int unsigned MonCorrShift = 12;
  localparam int unsigned MonCorrW = BeatNomW + MonLatFracW + 1 - MonCorrShift;
  localparam int unsigned CalScaleW = 16;
  localparam int unsigned CalScaleFracW = 8;
  localparam int unsigned CalAccW = 32;
  localparam int unsigned CalRmsW = 18;
  localparam int unsigned CalMeanW = 32;
  localparam int unsigned CalChirpW = 8;
  localparam int unsigned CalMuW = 4;
  localparam int unsigned SamplePeriod = 12;
  localparam int unsigned MonPipeLat = 27;

  // Clocks from the K-th ramp end of a calibration pass to the report of a discarded pass, and of
  // a frozen or diverged one
  localparam int unsigned CalDiscardReport = 55;
  localparam int unsigned CalDecideReport = 130;

  // Ramp-relative cycle index carried by the event record
  localparam int unsigned KW = 18;

  // Minimum durations in PFD cycles, applied by the sequencer
  localparam int unsigned MinIdle = 64;
  localparam int unsigned MinRamp = 64;
  localparam int unsigned MinReturn = 8;

  // Lead timeline and unit latencies in PFD cycles
  localparam int unsigned RampLat = 1;
  localparam int unsigned PdLat = 2;
  localparam int unsigned MashLat = 5;
  localparam int unsigned LeadD = RampLat + PdLat + MashLat + 1;
  localparam int unsigned SyncToChirp = 12;
  localparam int unsigned ClocksPerPfd = 3;

  // Reset values
  localparam logic [StartW-1:0] ParkReset = {7'd118, 24'hC00000};
  localparam logic [ModW-1:0] ModMinReset = 8'd115;
  localparam logic [ModW-1:0] ModMaxReset = 8'd131;
  localparam int unsigned LfsrW = 23;
  localparam logic [LfsrW-1:0] SeedReset = 23'h1ACE5;
  localparam logic [31:0] IdValue = 32'h494D_4601;

  // Register offsets (byte addresses)
  localparam logic [ApbAddrW-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 16'h0004;
  localparam logic [ApbAddrW-1:0] RegStatus = 16'h0008;
  localparam logic [ApbAddrW-1:0] RegFlags = 16'h000C;
  localparam logic [ApbAddrW-1:0] RegIrqEn = 16'h0010;
  localparam logic [ApbAddrW-1:0] RegFrameRange = 16'h0014;
  localparam logic [ApbAddrW-1:0] RegFrameLoops = 16'h0018;
  localparam logic [ApbAddrW-1:0] RegFrameCount = 16'h001C;
  localparam logic [ApbAddrW-1:0] RegFrameCtr = 16'h0020;
  localparam logic [ApbAddrW-1:0] RegChirpCtr = 16'h0024;
  localparam logic [ApbAddrW-1:0] RegPark = 16'h0028;
  localparam logic [ApbAddrW-1:0] RegMashCtrl = 16'h002C;
  localparam logic [ApbAddrW-1:0] RegMashSeed = 16'h0030;
  localparam logic [ApbAddrW-1:0] RegModLimits = 16'h0034;
  localparam logic [ApbAddrW-1:0] RegCalCtrl = 16'h0040;
  localparam logic [ApbAddrW-1:0] RegCalAdvance = 16'h0044;
  localparam logic [ApbAddrW-1:0] RegCalScale = 16'h0048;
  localparam logic [ApbAddrW-1:0] RegCalBeatNom = 16'h004C;
  localparam logic [ApbAddrW-1:0] RegCalConvThr = 16'h0050;
  localparam logic [ApbAddrW-1:0] RegCalMinSamples = 16'h0054;
  localparam logic [ApbAddrW-1:0] RegCalStatus = 16'h0058;
  localparam logic [ApbAddrW-1:0] RegCalRms = 16'h005C;
  localparam logic [ApbAddrW-1:0] RegCalMean = 16'h0060;
  localparam logic [ApbAddrW-1:0] RegCalPasses = 16'h0064;
  localparam logic [ApbAddrW-1:0] RegMonCfg = 16'h0070;
  localparam logic [ApbAddrW-1:0] RegMonLatency = 16'h0074;
  localparam logic [ApbAddrW-1:0] RegPdSwap = 16'h0080;
  localparam logic [ApbAddrW-1:0] RegPdStatus = 16'h0084;

  // Windows
  localparam logic [ApbAddrW-1:0] WinProfShadow = 16'h0100;
  localparam logic [ApbAddrW-1:0] WinProfActive = 16'h0200;
  localparam int unsigned ProfStride = 32;
  localparam logic [ApbAddrW-1:0] WinChirp = 16'h1000;
  localparam int unsigned ChirpStride = 8;
  localparam logic [ApbAddrW-1:0] WinPcode = 16'h2000;
  localparam int unsigned PcodeStride = 16;
  localparam logic [ApbAddrW-1:0] WinPd = 16'h4000;

  // Profile word offsets inside a profile window
  localparam logic [4:0] ProfStart = 5'h00;
  localparam logic [4:0] ProfSlope = 5'h04;
  localparam logic [4:0] ProfTiming = 5'h08;
  localparam logic [4:0] ProfReturn = 5'h0C;
  localparam logic [4:0] ProfRetStep = 5'h10;
  localparam logic [4:0] ProfAdc = 5'h14;
  localparam logic [4:0] ProfTx = 5'h18;
  localparam logic [4:0] ProfPdStep = 5'h1C;

  // Sticky flags, bit positions in FLAGS and IRQ_EN
  typedef enum logic [2:0] {
    FlagModRange  = 3'd0,
    FlagSwapColl  = 3'd1,
    FlagSyncFrame = 3'd2,
    FlagConfig    = 3'd3,
    FlagCalDiv    = 3'd4,
    FlagCalConv   = 3'd5,
    FlagMonitor   = 3'd6,
    FlagCalPass   = 3'd7
  } imf_flag_e;
  localparam int unsigned NumFlags = 8;

  typedef enum logic [1:0] {
    PhaseOff    = 2'd0,
    PhaseIdle   = 2'd1,
    PhaseRamp   = 2'd2,
    PhaseReturn = 2'd3
  } imf_phase_e;

  typedef logic [FcwW-1:0] imf_fcw_t;

  // Profile as programmed
  typedef struct packed {
    logic [StartW-1:0]        start;
    logic signed [SlopeW-1:0] slope;
    logic [LenW-1:0]          idle;
    logic [LenW-1:0]          ramp;
    logic [LenW-1:0]          ret;
    logic [RetStepW-1:0]      ret_step;
    logic [LenW-1:0]          adc_start;
    logic [LenW-1:0]          adc_len;
    logic                     pd_en;
    logic [NumTx-1:0]         tx_mask;
    logic [PdStepW-1:0]       pd_step;
  } imf_profile_t;

  // Chirp table entry
  typedef struct packed {
    logic                      tx_sel_en;
    logic [TxIdxW-1:0]         tx_sel;
    logic [ProfileW-1:0]       profile;
    logic signed [OffsetW-1:0] offset;
    logic [JitterW-1:0]        jitter;
    logic [PcodeIdxW-1:0]      pcode;
  } imf_chirp_t;
  localparam int unsigned ChirpW = $bits(imf_chirp_t);

  // Chirp entry word 1 field positions
  localparam int unsigned ChirpTxSelLsb = 4;
  localparam int unsigned ChirpTxSelEnBit = 8;

  // Frame configuration
  typedef struct packed {
    logic [ChirpIdxW-1:0] first;
    logic [ChirpIdxW-1:0] last;
    logic [LoopW-1:0]     loops;
    logic [LoopW-1:0]     count;
    logic [AdvanceW-1:0]  advance;
  } imf_frame_cfg_t;

  // Per-PFD event record, produced in the lead timeline
  typedef struct packed {
    logic                 in_frame;
    logic                 frame_start;
    logic                 frame_end;
    logic                 chirp_start;
    imf_phase_e           phase;
    logic [ProfileW-1:0]  profile;
    logic signed [KW-1:0] k;
    logic                 adc;
    logic [LoopW-1:0]     chirp;
  } imf_rec_t;

  // Calibration and monitor settings
  typedef struct packed {
    logic                        en;
    logic                        freeze;
    logic [ProfileW-1:0]         profile;
    logic [CalMuW-1:0]           mu_shift;
    logic [CalChirpW-1:0]        chirps;
    logic signed [CalScaleW-1:0] scale;
    logic signed [BeatNomW-1:0]  beat_nom;
    logic [CalRmsW-1:0]          conv_thr;
    logic [LenW-1:0]             min_samples;
  } imf_cal_cfg_t;

  typedef struct packed {
    logic [MinMagW-1:0]     min_mag;
    logic [MaxGapW-1:0]     max_gap;
    logic [MonLatW-1:0]     latency;
    logic [MonLatFracW-1:0] latency_frac;
  } imf_mon_cfg_t;

  // Monitor output toward calibration, one per accepted or rejected sample
  typedef struct packed {
    logic                        accepted;
    logic                        first;
    logic                        ended;
    logic signed [SlopeErrW-1:0] slope_err;
    logic [BeatPhaseW-1:0]       phase;
    logic [MagW-1:0]             mag;
    logic [ProfileW-1:0]         profile;
    logic signed [KW-1:0]        k;
    logic                        adc;
    logic [LoopW-1:0]            chirp;
  } imf_mon_out_t;

  // Calibration result reported to the register file
  typedef struct packed {
    logic                       busy;
    logic                       stopped;
    logic                       prev_valid;
    logic [1:0]                 result;
    logic [15:0]                passes;
    logic [CalRmsW-1:0]         rms;
    logic signed [CalMeanW-1:0] mean;
  } imf_cal_status_t;

  typedef enum logic [1:0] {
    CalResNone      = 2'd0,
    CalResUpdated   = 2'd1,
    CalResDiscarded = 2'd2,
    CalResDiverged  = 2'd3
  } imf_cal_result_e;

  // Sequencer status
  typedef struct packed {
    logic armed;
    logic waiting;
    logic lead_running;
    logic out_running;
  } imf_seq_status_t;

  // Modulator settings
  typedef struct packed {
    logic             dither_en;
    logic [LfsrW-1:0] seed;
    logic [ModW-1:0]  mod_min;
    logic [ModW-1:0]  mod_max;
  } imf_mash_cfg_t;

  // Register file to sequencer: table fetch response
  typedef struct packed {
    logic              ack;
    imf_chirp_t        chirp;
    logic [PcodeW-1:0] pcode;
  } imf_fetch_rsp_t;

  // Register file to predistortion: table access over the bus
  typedef enum logic [1:0] {
    PdOpRead  = 2'd0,
    PdOpWrite = 2'd1,
    PdOpSwap  = 2'd2
  } imf_pd_op_e;

  typedef struct packed {
    logic                   req;
    imf_pd_op_e             op;
    logic                   bank;
    logic [ProfileW-1:0]    profile;
    logic [PdIdxW-1:0]      index;
    logic signed [PdW-1:0]  wdata;
    logic [NumProfiles-1:0] swap_mask;
  } imf_pd_req_t;

  typedef struct packed {
    logic                  ack;
    logic                  err;
    logic signed [PdW-1:0] rdata;
  } imf_pd_rsp_t;

  // Sequencer to ramp, owned by the sequencer and ramp pair
  typedef struct packed {
    imf_fcw_t                 start;
    logic                     start_sat;
    imf_fcw_t                 next_start;
    logic signed [SlopeW-1:0] slope;
    logic [RetStepW-1:0]      ret_step;
  } imf_chirp_ctx_t;

  // Calibration and predistortion exchange, owned by that pair
  typedef struct packed {
    logic                  own;
    logic [ProfileW-1:0]   profile;
    logic                  rd_req;
    logic [PdIdxW-1:0]     rd_index;
    logic                  wr_req;
    logic [PdIdxW-1:0]     wr_index;
    logic signed [PdW-1:0] wr_data;
    logic                  swap_req;
  } imf_cal2pd_t;

  typedef struct packed {
    logic                   rd_gnt;
    logic                   rd_valid;
    logic signed [PdW-1:0]  rd_data;
    logic                   wr_gnt;
    logic [NumProfiles-1:0] sel;
    logic [NumProfiles-1:0] pend;
    logic [NumProfiles-1:0] swap_done;
    logic [NumProfiles-1:0] bus_touch;
  } imf_pd2cal_t;

  // Carry-save reduction of partial products
  localparam int unsigned CsaW = 40;
  localparam int unsigned CsaRows = 19;
  localparam int unsigned CsaDepth = CsaRows + 2 * (CsaRows - 2);

  typedef logic [CsaRows-1:0][CsaW-1:0] imf_csa_rows_t;
  typedef logic [1:0][CsaW-1:0] imf_csa_words_t;

  // Reduce the first count rows to a sum word and a carry word
  // Three-to-two adders take the rows and then their own outputs in turn, so
  // no carry runs along a word. The count must be a constant at every call,
  // which lets synthesis drop the unused steps and fold every index.
  function automatic imf_csa_words_t csa_reduce(input imf_csa_rows_t rows,
                                                input int unsigned count);
    logic [CsaDepth-1:0][CsaW-1:0] queue;
    logic [    CsaW-1:0]           left;
    logic [    CsaW-1:0]           middle;
    logic [    CsaW-1:0]           right;
    queue = '0;
    for (int row = 0; row < CsaRows; row++) begin
      if (row < count) begin
        queue[row] = rows[row];
      end
    end
    for (int step = 0; step < CsaRows - 2; step++) begin
      if (step + 2 < count) begin
        left                  = queue[3*step];
        middle                = queue[3*step+1];
        right                 = queue[3*step+2];
        queue[count+2*step]   = left ^ middle ^ right;
        queue[count+2*step+1] = ((left & middle) | (left & right) | (middle & right)) << 1;
      end
    end
    return {queue[3*count-5], queue[3*count-6]};
  endfunction

endpackage
