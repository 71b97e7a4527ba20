// Interference block shared definitions

package imf_ifm_pkg;

  // Bus
  localparam int unsigned IfmAddrW = 12;
  localparam int unsigned IfmDataW = 32;

  // Streams and lanes
  localparam int unsigned NumStreams = 16;
  localparam int unsigned StreamW = $clog2(NumStreams);
  localparam int unsigned NumLanes = 2;
  localparam int unsigned LaneStreams = NumStreams / NumLanes;
  localparam int unsigned BeatW = $clog2(LaneStreams);
  localparam int unsigned SampleW = 16;
  localparam int unsigned SetW = NumStreams * SampleW;
  localparam int unsigned MagW = SampleW + 1;

  // Rates, delay line and latency, in clocks and sets
  localparam int unsigned SetPeriod = 8;
  localparam int unsigned DelaySets = 64;
  localparam int unsigned SlotW = $clog2(DelaySets);
  localparam int unsigned Latency = 24;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned DrainW = $clog2(DelaySets + 1);

  // Detection
  localparam int unsigned FloorW = 16;
  localparam int unsigned KW = 8;
  localparam int unsigned KFracW = 2;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned ClipW = 16;
  localparam int unsigned RefIntW = 17;
  localparam int unsigned RefFracW = 23;
  localparam int unsigned RefW = RefIntW + RefFracW;
  localparam int unsigned RefCmpFracW = 8;
  localparam int unsigned RefCmpW = RefIntW + RefCmpFracW;
  localparam int unsigned RefReadLsb = 8;

  // Mask, distance and weight
  localparam int unsigned VoteW = 5;
  localparam int unsigned GuardW = 5;
  localparam int unsigned TaperW = 3;
  localparam int unsigned TaperMaxCode = 6;
  localparam int unsigned MaxTaper = 32;
  localparam int unsigned DistW = 6;
  localparam logic [DistW-1:0] DistNone = DistW'(MaxTaper);
  localparam int unsigned AheadW = 5;
  localparam int unsigned WeightFracW = 15;
  localparam int unsigned WeightW = WeightFracW + 1;
  localparam int unsigned TaperEntries = MaxTaper + 1;

  // Statistics
  localparam int unsigned MaskCountW = 13;
  localparam int unsigned WinLenW = 16;
  localparam int unsigned WinCtrW = 32;
  localparam int unsigned SeqW = 8;

  // Internal timeline, in clocks after the take or tick edge u of a set
  // Lane beat i of a taken set reaches the detection lanes at u + BeatStart + i,
  // its raw flags leave them DetectLat clocks later, and the widened mask of
  // the set is complete in the flag history by u + HistoryDone. The mask
  // samples its history for an output at u + MaskEdge, which is never before
  // the last set of the window has its history complete, so HistoryDone must
  // stay below MaskEdge + SetPeriod. The delay-line word of an output is on
  // the RAM port from u + WordFirst to u + WordLast. The summary of a set
  // reaches the output register at u + SummaryEdge.
  localparam int unsigned BeatStart = 2;
  localparam int unsigned DetectLat = 4;
  localparam int unsigned HistoryDone = 16;
  localparam int unsigned MaskEdge = 9;
  localparam int unsigned WordFirst = 2;
  localparam int unsigned WordLast = 9;
  localparam int unsigned SummaryEdge = 12;

  // Reset values
  localparam logic [IfmDataW-1:0] IfmIdValue = 32'h4946_4D01;
  localparam logic [FloorW-1:0] FloorReset = 16'd8192;
  localparam logic [KW-1:0] KReset = 8'd16;
  localparam logic [ShiftW-1:0] ShiftReset = 4'd10;
  localparam logic [ClipW-1:0] ClipReset = 16'd32767;
  localparam logic [VoteW-1:0] VoteReset = 5'd4;
  localparam logic [GuardW-1:0] GuardPreReset = 5'd4;
  localparam logic [GuardW-1:0] GuardPostReset = 5'd4;
  localparam logic [TaperW-1:0] TaperReset = 3'd4;
  localparam logic [MaskCountW-1:0] MaxMaskedReset = 13'd64;

  // Register offsets (byte addresses)
  localparam logic [IfmAddrW-1:0] IfmRegId = 12'h000;
  localparam logic [IfmAddrW-1:0] IfmRegCtrl = 12'h004;
  localparam logic [IfmAddrW-1:0] IfmRegStatus = 12'h008;
  localparam logic [IfmAddrW-1:0] IfmRegFlags = 12'h00C;
  localparam logic [IfmAddrW-1:0] IfmRegIrqEn = 12'h010;
  localparam logic [IfmAddrW-1:0] IfmRegThresh = 12'h014;
  localparam logic [IfmAddrW-1:0] IfmRegClip = 12'h018;
  localparam logic [IfmAddrW-1:0] IfmRegMask = 12'h01C;
  localparam logic [IfmAddrW-1:0] IfmRegMaxMasked = 12'h020;
  localparam logic [IfmAddrW-1:0] IfmRegWinStatus = 12'h030;
  localparam logic [IfmAddrW-1:0] IfmRegCntWindows = 12'h034;
  localparam logic [IfmAddrW-1:0] IfmRegCntInterfered = 12'h038;
  localparam logic [IfmAddrW-1:0] IfmRegCntUnrepairable = 12'h03C;
  localparam logic [IfmAddrW-1:0] IfmWinCount = 12'h040;
  localparam int unsigned IfmWinCountWords = NumStreams / 2;
  localparam logic [IfmAddrW-1:0] IfmWinRefLevel = 12'h080;

  // Sticky flags, bit positions in FLAGS and IRQ_EN
  typedef enum logic [2:0] {
    IfmFlagOverrun      = 3'd0,
    IfmFlagFraming      = 3'd1,
    IfmFlagClip         = 3'd2,
    IfmFlagUnrepairable = 3'd3,
    IfmFlagWindowDone   = 3'd4
  } imf_ifm_flag_e;
  localparam int unsigned IfmNumFlags = 5;

  // Settings of the detection lanes
  typedef struct packed {
    logic              detect_en;
    logic              ref_clear;
    logic [FloorW-1:0] floor;
    logic [KW-1:0]     k;
    logic [ShiftW-1:0] shift;
    logic [ClipW-1:0]  clip;
  } imf_ifm_det_cfg_t;

  // Settings of the vote and guard widening
  typedef struct packed {
    logic              per_stream_en;
    logic              joint_en;
    logic [VoteW-1:0]  vote;
    logic [GuardW-1:0] guard_pre;
    logic [GuardW-1:0] guard_post;
  } imf_ifm_mask_cfg_t;

  // Settings of the output side
  typedef struct packed {
    logic                  repair_en;
    logic [TaperW-1:0]     taper;
    logic [MaskCountW-1:0] max_masked;
  } imf_ifm_out_cfg_t;

  // Settings of one window, as programmed
  typedef struct packed {
    imf_ifm_det_cfg_t  det;
    imf_ifm_mask_cfg_t mask;
    imf_ifm_out_cfg_t  out;
  } imf_ifm_cfg_t;

  // Lane beat from the controller to the detection lanes
  // Beat i carries stream i on lane 0 and stream i + 8 on lane 1. The set
  // fields are the same on every beat of a set.
  typedef struct packed {
    logic                                     valid;
    logic [BeatW-1:0]                         beat;
    logic                                     first;
    logic [GuardW-1:0]                        index;
    logic [SlotW-1:0]                         slot;
    logic [NumLanes-1:0][SampleW-1:0] sample;
    imf_ifm_det_cfg_t                         det;
    imf_ifm_mask_cfg_t                        mask;
  } imf_ifm_beat_t;

  // Raw flags from the detection lanes to the mask, DetectLat after the beat
  typedef struct packed {
    logic                valid;
    logic [BeatW-1:0]    beat;
    logic                first;
    logic [GuardW-1:0]   index;
    logic [SlotW-1:0]    slot;
    logic [NumLanes-1:0] flag;
    imf_ifm_mask_cfg_t   mask;
  } imf_ifm_flag_t;

  // Output request from the controller, one per take or tick edge u
  typedef struct packed {
    logic               valid;
    logic [SlotW-1:0]   slot;
    logic               first;
    logic               last;
    logic [AheadW-1:0]  ahead;
    logic [WinLenW-1:0] length;
    imf_ifm_out_cfg_t   cfg;
  } imf_ifm_op_t;

  // Mask and distance of every stream for one output set
  typedef struct packed {
    logic                             valid;
    logic                             first;
    logic                             last;
    logic [WinLenW-1:0]               length;
    imf_ifm_out_cfg_t                 cfg;
    logic [NumStreams-1:0]            masked;
    logic [NumStreams-1:0][DistW-1:0] distance;
  } imf_ifm_dist_t;

  // Window summary for the output register
  typedef struct packed {
    logic valid;
    logic interfered;
    logic unrepairable;
  } imf_ifm_summary_t;

  // Live state for STATUS
  typedef struct packed {
    logic                   open;
    logic                   refused;
    logic [QueueCountW-1:0] queue;
  } imf_ifm_status_t;

  // Window snapshot for the status registers
  typedef struct packed {
    logic [SeqW-1:0]                       seq;
    logic                                  interfered;
    logic                                  unrepairable;
    logic [WinLenW-1:0]                    length;
    logic [NumStreams-1:0][MaskCountW-1:0] count;
  } imf_ifm_snapshot_t;

  // Window counters
  typedef struct packed {
    logic [WinCtrW-1:0] windows;
    logic [WinCtrW-1:0] interfered;
    logic [WinCtrW-1:0] unrepairable;
  } imf_ifm_counters_t;

  // Taper length from its code
  function automatic logic [DistW-1:0] taper_length(logic [TaperW-1:0] code);
    return (code == '0) ? '0 : DistW'(1) << (code - 1'b1);
  endfunction

endpackage
