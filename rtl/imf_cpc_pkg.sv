// Cascade phase calibration shared definitions

package imf_cpc_pkg;

  // Bus
  localparam int unsigned CpcAddrW = 12;
  localparam int unsigned CpcDataW = 32;

  // Array: four transceivers of four transmitters and four receivers
  localparam int unsigned CpcChips = 4;
  localparam int unsigned CpcPerChip = 4;
  localparam int unsigned CpcTx = CpcChips * CpcPerChip;
  localparam int unsigned CpcRx = CpcChips * CpcPerChip;
  localparam int unsigned CpcTxIdxW = $clog2(CpcTx);
  localparam int unsigned CpcRxIdxW = $clog2(CpcRx);
  localparam int unsigned CpcChannels = CpcTx * CpcRx;
  localparam int unsigned CpcChanW = $clog2(CpcChannels);

  // Input stream and lanes
  localparam int unsigned CpcSampleW = 16;
  localparam int unsigned CpcSetW = CpcRx * CpcSampleW;
  localparam int unsigned CpcSetPeriod = 8;
  localparam int unsigned CpcLanes = 2;
  localparam int unsigned CpcLaneStreams = CpcRx / CpcLanes;
  localparam int unsigned CpcBeatW = $clog2(CpcLaneStreams);

  // Window length, skip and chirps per transmitter
  localparam int unsigned CpcLenW = 13;
  localparam int unsigned CpcLenMin = 64;
  localparam int unsigned CpcLenMax = 4096;
  localparam int unsigned CpcSkipW = 12;
  localparam int unsigned CpcSetIdxW = 14;
  localparam int unsigned CpcChirpsW = 5;
  localparam int unsigned CpcChirpsMax = 16;
  localparam int unsigned CpcWinCountW = 5;

  // NCO, cosine and window tables
  localparam int unsigned CpcNcoW = 32;
  localparam int unsigned CpcTabAddrW = 10;
  localparam int unsigned CpcQuarterW = CpcTabAddrW - 2;
  localparam int unsigned CpcCosW = 16;
  localparam int unsigned CpcWinW = 16;
  localparam int unsigned CpcRefW = 16;

  // Products and complex sums
  localparam int unsigned CpcProdW = CpcSampleW + CpcRefW;
  localparam int unsigned CpcSumW = 48;
  localparam int unsigned CpcClipW = 16;

  // Matrix RAM word: I, Q and the clip bit of one channel
  localparam int unsigned CpcMatrixW = 128;
  localparam int unsigned CpcMatIqW = 2 * CpcSumW;

  // Phases, magnitudes and codes
  localparam int unsigned CpcPhaseW = 18;
  localparam int unsigned CpcCodeW = 8;
  localparam int unsigned CpcCodesW = CpcTx * CpcCodeW;
  localparam int unsigned CpcRxPhasesW = CpcRx * CpcPhaseW;
  localparam int unsigned CpcCodeLsb = CpcPhaseW - CpcCodeW;
  localparam int unsigned CpcNormW = 16;
  localparam int unsigned CpcExpW = 6;
  localparam int unsigned CpcExpMax = CpcSumW - CpcNormW;
  localparam int unsigned CpcMagW = 17;
  localparam int unsigned CpcMagMinW = 32;
  localparam int unsigned CpcMagMinLsb = 16;

  // Phase RAM word: reference phase written by the bus and the solved result
  localparam int unsigned CpcPhaseRamW = 64;
  localparam int unsigned CpcPrRefLsb = 0;
  localparam int unsigned CpcPrPhaseLsb = 18;
  localparam int unsigned CpcPrMagLsb = 36;
  localparam int unsigned CpcPrExpLsb = 53;
  localparam int unsigned CpcPrValidBit = 59;
  localparam int unsigned CpcPrClipBit = 60;

  // Means: sum of up to 16 wrapped phases and the reciprocal table
  localparam int unsigned CpcMeanCountW = 5;
  localparam int unsigned CpcPhaseSumW = CpcPhaseW + 4;
  localparam int unsigned CpcRecipFracW = 24;
  localparam int unsigned CpcRecipW = CpcRecipFracW + 1;

  // Tracking filter: 18 integer and 8 fraction bits
  localparam int unsigned CpcFiltFracW = 8;
  localparam int unsigned CpcFiltW = CpcPhaseW + CpcFiltFracW;
  localparam int unsigned CpcMuW = 3;
  localparam int unsigned CpcRejectsW = 4;
  localparam int unsigned CpcLimitW = 17;

  // Latency budget from the closing window's last measured set to the result
  localparam int unsigned CpcSolveBudget = 4096;

  // Clocks from a last measured set on the measurement port to its sums in
  // the flush bank
  localparam int unsigned CpcFlushLat = 16;

  // Counters
  localparam int unsigned CpcCountW = 16;

  // Reset values, the recommended settings
  localparam logic [CpcDataW-1:0] CpcIdValue = 32'h4350_4301;
  localparam logic [CpcTx-1:0] CpcTxMaskReset = '1;
  localparam logic [CpcRx-1:0] CpcRxMaskReset = '1;
  localparam logic [CpcChirpsW-1:0] CpcChirpsReset = 5'd1;
  localparam logic [CpcMuW-1:0] CpcMuReset = 3'd1;
  localparam logic [CpcSkipW-1:0] CpcSkipReset = 12'd0;
  localparam logic [CpcLenW-1:0] CpcLenReset = 13'd1024;
  localparam logic [CpcNcoW-1:0] CpcWinStepReset = 32'h0040_0000;
  localparam logic [CpcClipW-1:0] CpcClipReset = 16'd32767;
  localparam logic [CpcMagMinW-1:0] CpcMagMinReset = 32'd0;
  localparam logic [CpcLimitW-1:0] CpcResidMaxReset = 17'd2185;
  localparam logic [CpcLimitW-1:0] CpcMotionMaxReset = 17'd1456;
  localparam logic [CpcLimitW-1:0] CpcMaxStepReset = 17'd21845;
  localparam logic [CpcRejectsW-1:0] CpcMaxRejectsReset = 4'd3;

  // Register offsets (byte addresses)
  localparam logic [CpcAddrW-1:0] CpcRegId = 12'h000;
  localparam logic [CpcAddrW-1:0] CpcRegCtrl = 12'h004;
  localparam logic [CpcAddrW-1:0] CpcRegStatus = 12'h008;
  localparam logic [CpcAddrW-1:0] CpcRegFlags = 12'h00C;
  localparam logic [CpcAddrW-1:0] CpcRegIrqEn = 12'h010;
  localparam logic [CpcAddrW-1:0] CpcRegMask = 12'h014;
  localparam logic [CpcAddrW-1:0] CpcRegRun = 12'h018;
  localparam logic [CpcAddrW-1:0] CpcRegMeas = 12'h01C;
  localparam logic [CpcAddrW-1:0] CpcRegFreq = 12'h020;
  localparam logic [CpcAddrW-1:0] CpcRegWinStep = 12'h024;
  localparam logic [CpcAddrW-1:0] CpcRegClip = 12'h028;
  localparam logic [CpcAddrW-1:0] CpcRegMagMin = 12'h02C;
  localparam logic [CpcAddrW-1:0] CpcRegResidMax = 12'h030;
  localparam logic [CpcAddrW-1:0] CpcRegMotionMax = 12'h034;
  localparam logic [CpcAddrW-1:0] CpcRegStep = 12'h038;
  localparam logic [CpcAddrW-1:0] CpcRegFault = 12'h040;
  localparam logic [CpcAddrW-1:0] CpcRegChipFault = 12'h044;
  localparam logic [CpcAddrW-1:0] CpcRegAcquired = 12'h048;
  localparam logic [CpcAddrW-1:0] CpcRegResid = 12'h04C;
  localparam logic [CpcAddrW-1:0] CpcRegMotion = 12'h050;
  localparam logic [CpcAddrW-1:0] CpcRegCntRuns = 12'h060;
  localparam logic [CpcAddrW-1:0] CpcRegCntFails = 12'h064;
  localparam logic [CpcAddrW-1:0] CpcRegCntWindows = 12'h068;
  localparam logic [CpcAddrW-1:0] CpcRegCntDrops = 12'h06C;
  localparam logic [CpcAddrW-1:0] CpcRegCodes = 12'h070;
  localparam logic [CpcAddrW-1:0] CpcRegRecord = 12'h080;
  localparam logic [CpcAddrW-1:0] CpcWinFiltTx = 12'h100;
  localparam logic [CpcAddrW-1:0] CpcWinFiltRx = 12'h140;
  localparam logic [CpcAddrW-1:0] CpcWinEstTx = 12'h180;
  localparam logic [CpcAddrW-1:0] CpcWinEstRx = 12'h1C0;
  localparam logic [CpcAddrW-1:0] CpcWinRef = 12'h400;
  localparam logic [CpcAddrW-1:0] CpcWinResult = 12'h800;
  localparam int unsigned CpcCodeWords = CpcCodesW / CpcDataW;

  // Sticky flags, bit positions in FLAGS and IRQ_EN
  typedef enum logic [3:0] {
    CpcFlagOverrun    = 4'd0,
    CpcFlagFraming    = 4'd1,
    CpcFlagClip       = 4'd2,
    CpcFlagIncomplete = 4'd3,
    CpcFlagRefFault   = 4'd4,
    CpcFlagChanFault  = 4'd5,
    CpcFlagResidual   = 4'd6,
    CpcFlagMotion     = 4'd7,
    CpcFlagStep       = 4'd8,
    CpcFlagRunDone    = 4'd9,
    CpcFlagApplied    = 4'd10
  } imf_cpc_flag_e;
  localparam int unsigned CpcNumFlags = 11;

  // Run state
  typedef enum logic [1:0] {
    CpcIdle    = 2'd0,
    CpcCollect = 2'd1,
    CpcSolve   = 2'd2
  } imf_cpc_state_e;

  // Settings as programmed
  typedef struct packed {
    logic [CpcTx-1:0]       tx_mask;
    logic [CpcRx-1:0]       rx_mask;
    logic [CpcTxIdxW-1:0]   ref_tx;
    logic [CpcRxIdxW-1:0]   ref_rx;
    logic [CpcChirpsW-1:0]  chirps;
    logic [CpcMuW-1:0]      mu;
    logic                   tx_sign;
    logic                   win_en;
    logic [CpcSkipW-1:0]    skip;
    logic [CpcLenW-1:0]     len;
    logic [CpcNcoW-1:0]     freq;
    logic [CpcNcoW-1:0]     win_step;
    logic [CpcClipW-1:0]    clip;
    logic [CpcMagMinW-1:0]  mag_min;
    logic [CpcLimitW-1:0]   resid_max;
    logic [CpcLimitW-1:0]   motion_max;
    logic [CpcLimitW-1:0]   max_step;
    logic [CpcRejectsW-1:0] max_rejects;
    logic                   tx_applied;
  } imf_cpc_cfg_t;

  // Settings and recorded codes of one run, taken at its start
  typedef struct packed {
    imf_cpc_cfg_t         cfg;
    logic [CpcCodesW-1:0] codes;
  } imf_cpc_run_t;

  // Commands from the bus, one-clock pulses
  typedef struct packed {
    logic arm;
    logic cont;
    logic cont_off;
    logic clear;
    logic cnt_clear;
  } imf_cpc_cmd_t;

  // Measured set from the controller to the correlator
  // first marks measured set 0 of a window and last its last measured set.
  // With last, tx names the window's transmitter, first_win asks for a write
  // instead of an add into the matrix, and closing keeps the sums in the
  // flush bank for the solve.
  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic                 last;
    logic [CpcTxIdxW-1:0] tx;
    logic                 first_win;
    logic                 closing;
    logic [CpcSetW-1:0]   data;
  } imf_cpc_meas_t;

  // Matrix read port from the solve to the correlator's RAM
  typedef struct packed {
    logic                req;
    logic [CpcChanW-1:0] addr;
  } imf_cpc_mat_req_t;

  // Closing window sums held in the flush bank
  typedef struct packed {
    logic [CpcRx-1:0]              clip;
    logic [CpcRx-1:0][CpcSumW-1:0] sum_i;
    logic [CpcRx-1:0][CpcSumW-1:0] sum_q;
  } imf_cpc_close_t;

  // Table access from the bus to the phase RAM, one request per access
  typedef struct packed {
    logic                 req;
    logic                 we;
    logic                 result;
    logic                 high;
    logic [CpcChanW-1:0]  chan;
    logic [CpcPhaseW-1:0] wdata;
    logic [2:0]           strb;
  } imf_cpc_tab_req_t;

  // Outcome of one solve
  typedef struct packed {
    logic                            valid;
    logic                            ref_fault;
    logic                            resid_fault;
    logic                            motion_fault;
    logic [CpcTx-1:0]                tx_has;
    logic [CpcRx-1:0]                rx_has;
    logic [CpcTx-1:0][CpcPhaseW-1:0] tx_phase;
    logic [CpcRx-1:0][CpcPhaseW-1:0] rx_phase;
    logic [CpcTx-1:0]                tx_fault;
    logic [CpcRx-1:0]                rx_fault;
    logic [CpcChips-1:0]             chip_fault;
    logic [CpcPhaseW-1:0]            max_resid;
    logic                            motion_has;
    logic [CpcPhaseW-1:0]            motion;
  } imf_cpc_result_t;

  // Tracking state for the register file
  typedef struct packed {
    logic [CpcTx-1:0][CpcFiltW-1:0]  tx_filt;
    logic [CpcRx-1:0][CpcFiltW-1:0]  rx_filt;
    logic [CpcTx-1:0]                tx_acq;
    logic [CpcRx-1:0]                rx_acq;
    logic [CpcTx-1:0][CpcPhaseW-1:0] tx_est;
    logic [CpcTx-1:0]                tx_est_has;
    logic [CpcRx-1:0][CpcPhaseW-1:0] rx_est;
    logic [CpcRx-1:0]                rx_est_has;
    logic [CpcRejectsW-1:0]          rejects;
    logic                            pending;
    logic [CpcCodesW-1:0]            codes;
  } imf_cpc_track_status_t;

  // Run and stream state for STATUS
  typedef struct packed {
    imf_cpc_state_e       state;
    logic                 armed;
    logic                 record_valid;
    logic                 open;
    logic [CpcCodesW-1:0] record;
  } imf_cpc_status_t;

  // Events that set flags or count, one-clock pulses
  typedef struct packed {
    logic overrun;
    logic framing;
    logic incomplete;
    logic win_counted;
    logic win_ignored;
    logic win_dropped;
  } imf_cpc_stream_evt_t;

  typedef struct packed {
    logic accepted;
    logic rejected;
    logic reloaded;
    logic applied;
  } imf_cpc_track_evt_t;

endpackage
