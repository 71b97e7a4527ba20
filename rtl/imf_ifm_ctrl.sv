// Interference block controller

module imf_ifm_ctrl
  import imf_ifm_pkg::*;
#(
    // Take the package sizes by their own names, so that a proof can shrink
    // the controller with its body unchanged. They hide the imported ones.
    // verilator lint_off VARHIDDEN
    parameter int unsigned DelaySets = imf_ifm_pkg::DelaySets,
    parameter int unsigned QueueDepth = imf_ifm_pkg::QueueDepth,
    parameter int unsigned SetPeriod = imf_ifm_pkg::SetPeriod,
    localparam int unsigned SlotW = $clog2(DelaySets),
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1),
    localparam int unsigned DrainW = $clog2(DelaySets + 1)
    // verilator lint_on VARHIDDEN
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        rx_valid_i,
    input  logic                        rx_first_i,
    input  logic                        rx_last_i,
    input  logic            [ SetW-1:0] rx_data_i,
    input  imf_ifm_cfg_t                cfg_i,
    output logic                        ref_clear_taken_o,
    output logic                        overrun_o,
    output logic                        framing_o,
    output imf_ifm_status_t             status_o,
    output imf_ifm_beat_t               beat_o,
    output imf_ifm_op_t                 op_o,
    output logic                        ram_req_o,
    output logic                        ram_we_o,
    output logic            [SlotW-1:0] ram_addr_o,
    output logic            [ SetW-1:0] ram_wdata_o
);

  `include "imf_assert.svh"

  localparam int unsigned GapW = $clog2(SetPeriod);
  localparam logic [GapW-1:0] GapLoad = GapW'(SetPeriod - 1);
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam logic [WinLenW-1:0] LenMax = '1;
  localparam logic [GuardW-1:0] IndexMax = '1;
  localparam logic [AheadW-1:0] AheadMax = '1;
  localparam logic [BeatW-1:0] LastBeat = BeatW'(LaneStreams - 1);

  // Window and take state
  logic open_q;
  logic open_d;
  logic refused_q;
  logic refused_d;
  logic last_closed_q;
  logic [GapW-1:0] take_gap_q;
  logic [GapW-1:0] tick_gap_q;
  logic [WinLenW-1:0] win_len_q;
  logic [WinLenW-1:0] win_len_d;
  imf_ifm_cfg_t win_cfg_q;
  logic [SlotW-1:0] wr_ptr_q;
  logic [SlotW-1:0] rd_ptr_q;

  // Window queue
  imf_ifm_out_cfg_t [QueueDepth-1:0] queue_cfg_q;
  logic [QueueDepth-1:0][WinLenW-1:0] queue_len_q;
  logic [QueueDepth-1:0][DrainW-1:0] queue_ticks_q;
  logic [QueuePtrW-1:0] head_q;
  logic [QueuePtrW-1:0] tail_q;
  logic [QueuePtrW-1:0] close_ptr;
  logic [QueueCountW-1:0] count_q;
  logic patch_q;
  logic [QueuePtrW-1:0] patch_ptr_q;

  // Input judgement
  logic arrived;
  logic early;
  logic framing_close;
  logic refuse;
  logic take;
  logic take_first;
  logic take_close;
  logic take_out;
  logic framing_event;
  logic overrun_event;
  logic [QueueCountW-1:0] waiting;
  logic [DrainW-1:0] frame_ticks;
  logic [DrainW-1:0] close_ticks;
  logic [WinLenW-1:0] close_len;
  logic [WinLenW-1:0] len_next;
  logic [DrainW-1:0] ticks_next;

  // Drain chain
  logic head_pushed;
  logic [DrainW-1:0] head_ticks;
  logic [WinLenW-1:0] head_len;
  imf_ifm_out_cfg_t head_cfg;
  logic close_wait;
  logic tick;
  logic tick_last;

  // Output request and RAM port
  imf_ifm_op_t op_q;
  imf_ifm_op_t op_d;
  logic take_q;
  logic wr_pend_q;
  logic rd_now;
  logic wr_now;
  logic overrun_q;
  logic framing_q;

  // Input register and lane beats
  logic [SetW-1:0] data_q;
  logic set_first_q;
  logic [GuardW-1:0] set_index_q;
  logic [SlotW-1:0] set_slot_q;
  imf_ifm_beat_t beat_q;
  imf_ifm_beat_t beat_d;
  imf_ifm_det_cfg_t beat_det;

  function automatic logic [DrainW-1:0] drain_ticks(logic [WinLenW-1:0] length);
    return (length >= WinLenW'(DelaySets)) ? DrainW'(DelaySets) : DrainW'(length);
  endfunction

  function automatic logic [NumLanes-1:0][SampleW-1:0] lane_samples(logic [SetW-1:0] data,
                                                                    logic [BeatW-1:0] beat);
    logic [NumLanes-1:0][SampleW-1:0] samples;
    for (int lane = 0; lane < NumLanes; lane++) begin
      samples[lane] = data[(lane*LaneStreams+int'(beat))*SampleW+:SampleW];
    end
    return samples;
  endfunction

  // Judge the input set
  assign arrived       = rx_valid_i && (take_gap_q == '0);
  assign early         = rx_valid_i && (take_gap_q != '0);
  assign framing_close = arrived && rx_first_i && open_q;
  assign frame_ticks   = drain_ticks(win_len_q);

  // Pick the head of the drain chain
  // A window closed by framing drains from its rx_first edge, so with no
  // window waiting the entry pushed at this edge is already the head.
  assign head_pushed   = (count_q == '0);
  assign head_ticks    = head_pushed ? frame_ticks : queue_ticks_q[head_q];
  assign head_len      = head_pushed ? win_len_q : queue_len_q[head_q];
  assign head_cfg      = head_pushed ? win_cfg_q.out : queue_cfg_q[head_q];

  // Issue a drain tick
  // A window closed by rx_last is ready 8 edges after its close take, which
  // is when the take spacing runs out. Only the youngest waiting window can be
  // in that state, so it holds the chain only while it is the head.
  assign close_wait    = last_closed_q && (take_gap_q != '0) && (count_q == QueueCountW'(1));
  assign tick          = ((count_q != '0) || framing_close) && (tick_gap_q == '0) && !close_wait;
  assign tick_last     = tick && (head_ticks == DrainW'(1));

  // Refuse a window while four closed windows wait
  assign waiting       = count_q + QueueCountW'(framing_close) - QueueCountW'(tick_last);
  assign refuse        = arrived && rx_first_i && (waiting >= QueueCountW'(QueueDepth));

  // Take the set
  assign take          = arrived && (rx_first_i ? !refuse : open_q);
  assign take_first    = take && rx_first_i;
  assign take_close    = take && rx_last_i;
  assign take_out      = take && !rx_first_i && (win_len_q >= WinLenW'(DelaySets));

  assign framing_event = framing_close || (arrived && !rx_first_i && !open_q && !refused_q);
  assign overrun_event = early || refuse;

  // Count the sets of the open window
  // The length after one more take is formed from the registers alone, so
  // that the late take decision only selects it.
  assign len_next      = (win_len_q == LenMax) ? LenMax : win_len_q + WinLenW'(1);
  assign ticks_next    = drain_ticks(len_next);

  always_comb begin
    win_len_d = win_len_q;
    if (take_first) begin
      win_len_d = WinLenW'(1);
    end else if (take) begin
      win_len_d = len_next;
    end
  end

  assign close_len   = rx_first_i ? WinLenW'(1) : len_next;
  assign close_ticks = rx_first_i ? DrainW'(1) : ticks_next;
  assign close_ptr   = tail_q + QueuePtrW'(framing_close);

  // Track the window
  // A refused set that also carries rx_last is a refused window of one set,
  // so nothing is left to drop after it.
  always_comb begin
    open_d    = open_q;
    refused_d = refused_q;
    if (refuse) begin
      open_d    = 1'b0;
      refused_d = !rx_last_i;
    end else if (take_first) begin
      open_d    = !rx_last_i;
      refused_d = 1'b0;
    end else if (take_close) begin
      open_d = 1'b0;
    end else if (arrived && rx_last_i && refused_q) begin
      refused_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      refused_q     <= 1'b0;
      last_closed_q <= 1'b0;
      take_gap_q    <= '0;
      tick_gap_q    <= '0;
      win_len_q     <= '0;
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      overrun_q     <= 1'b0;
      framing_q     <= 1'b0;
    end else begin
      open_q     <= open_d;
      refused_q  <= refused_d;
      win_len_q  <= win_len_d;
      overrun_q  <= overrun_event;
      framing_q  <= framing_event;
      take_gap_q <= take ? GapLoad : take_gap_q - GapW'(take_gap_q != '0);
      tick_gap_q <= tick ? GapLoad : tick_gap_q - GapW'(tick_gap_q != '0);
      if (take) begin
        last_closed_q <= rx_last_i;
        wr_ptr_q      <= wr_ptr_q + SlotW'(1);
      end
      if (tick || take_out) begin
        rd_ptr_q <= rd_ptr_q + SlotW'(1);
      end
    end
  end

  // Update the window queue
  // A window of one set closes at the take of its set 0, before its settings
  // are sampled, so its entry takes them from cfg_i one edge later. Its first
  // tick is 8 edges away.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_cfg_q   <= '0;
      queue_len_q   <= '0;
      queue_ticks_q <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      patch_q       <= 1'b0;
      patch_ptr_q   <= '0;
    end else begin
      if (tick && !head_pushed) begin
        queue_ticks_q[head_q] <= head_ticks - DrainW'(1);
      end
      if (framing_close) begin
        queue_cfg_q[tail_q]   <= win_cfg_q.out;
        queue_len_q[tail_q]   <= win_len_q;
        queue_ticks_q[tail_q] <= frame_ticks - DrainW'(tick && head_pushed);
      end
      if (take_close) begin
        queue_cfg_q[close_ptr]   <= win_cfg_q.out;
        queue_len_q[close_ptr]   <= close_len;
        queue_ticks_q[close_ptr] <= close_ticks;
      end
      if (patch_q) begin
        queue_cfg_q[patch_ptr_q] <= cfg_i.out;
      end
      patch_q <= take_close && take_first;
      patch_ptr_q <= close_ptr;
      head_q <= head_q + QueuePtrW'(tick_last);
      tail_q <= close_ptr + QueuePtrW'(take_close);
      count_q     <= count_q + QueueCountW'(framing_close) + QueueCountW'(take_close)
                     - QueueCountW'(tick_last);
    end
  end

  // Build the output request
  always_comb begin
    op_d = '0;
    if (tick) begin
      op_d.valid  = 1'b1;
      op_d.slot   = rd_ptr_q;
      op_d.first  = (head_len == WinLenW'(head_ticks));
      op_d.last   = tick_last;
      op_d.ahead  = (head_ticks > DrainW'(AheadMax)) ? AheadMax : AheadW'(head_ticks - DrainW'(1));
      op_d.length = tick_last ? head_len : '0;
      op_d.cfg    = head_cfg;
    end else if (take_out) begin
      op_d.valid = 1'b1;
      op_d.slot  = rd_ptr_q;
      op_d.first = (win_len_q == WinLenW'(DelaySets));
      op_d.ahead = AheadMax;
      op_d.cfg   = win_cfg_q.out;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
    end else begin
      op_q <= op_d;
    end
  end

  // Capture the set
  always_ff @(posedge clk_i) begin
    if (take) begin
      data_q <= rx_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q      <= 1'b0;
      set_first_q <= 1'b0;
      set_index_q <= '0;
      set_slot_q  <= '0;
    end else begin
      take_q <= take;
      if (take) begin
        set_first_q <= take_first;
        if (take_first) begin
          set_index_q <= '0;
        end else if (win_len_q > WinLenW'(IndexMax)) begin
          set_index_q <= IndexMax;
        end else begin
          set_index_q <= GuardW'(win_len_q);
        end
        set_slot_q <= wr_ptr_q;
      end
    end
  end

  // Sample the window settings
  // The settings of a set 0 taken at t are read at t + 1, so that a bus write
  // completing at t applies to its window.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_cfg_q <= '0;
    end else if (take_q && set_first_q) begin
      win_cfg_q <= cfg_i;
    end
  end

  // Write the set one clock after the take, or two behind a read
  assign rd_now = op_q.valid;
  assign wr_now = wr_pend_q && !rd_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pend_q <= 1'b0;
    end else begin
      wr_pend_q <= take_q || (wr_pend_q && rd_now);
    end
  end

  assign ram_req_o   = rd_now || wr_pend_q;
  assign ram_we_o    = wr_now;
  assign ram_addr_o  = rd_now ? op_q.slot : set_slot_q;
  assign ram_wdata_o = data_q;

  // Step the lane beats
  always_comb begin
    beat_det = win_cfg_q.det;
    beat_det.ref_clear = 1'b0;
    beat_d = '0;
    if (take_q) begin
      beat_d.valid  = 1'b1;
      beat_d.first  = set_first_q;
      beat_d.index  = set_index_q;
      beat_d.slot   = set_slot_q;
      beat_d.sample = lane_samples(data_q, '0);
      beat_d.det    = set_first_q ? cfg_i.det : beat_det;
      beat_d.mask   = set_first_q ? cfg_i.mask : win_cfg_q.mask;
    end else if (beat_q.valid && (beat_q.beat != LastBeat)) begin
      beat_d        = beat_q;
      beat_d.beat   = beat_q.beat + BeatW'(1);
      beat_d.sample = lane_samples(data_q, beat_q.beat + BeatW'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= beat_d;
    end
  end

  assign ref_clear_taken_o = take_q && set_first_q;
  assign overrun_o         = overrun_q;
  assign framing_o         = framing_q;
  assign status_o.open     = open_q;
  assign status_o.refused  = refused_q;
  assign status_o.queue    = count_q;
  assign beat_o            = beat_q;
  assign op_o              = op_q;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned OccupancyW = SlotW + 2;

  logic [OccupancyW-1:0] occupancy_q;
  logic [DelaySets-1:0] unread_q;
  logic [DelaySets-1:0][31:0] written_seq_q;
  logic [31:0] writes_q;
  logic [31:0] reads_q;

  // Follow the delay line apart from the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q   <= '0;
      unread_q      <= '0;
      written_seq_q <= '0;
      writes_q      <= '0;
      reads_q       <= '0;
    end else begin
      occupancy_q <= occupancy_q + OccupancyW'(take) - OccupancyW'(op_d.valid);
      if (ram_req_o && ram_we_o) begin
        unread_q[ram_addr_o]      <= 1'b1;
        written_seq_q[ram_addr_o] <= writes_q;
        writes_q                  <= writes_q + 32'd1;
      end else if (ram_req_o) begin
        unread_q[ram_addr_o] <= 1'b0;
        reads_q              <= reads_q + 32'd1;
      end
    end
  end
`endif

  `IMF_ASSERT(
      ReadOldestSet,
      ram_req_o && !ram_we_o |-> unread_q[ram_addr_o] && (written_seq_q[ram_addr_o] == reads_q))
  `IMF_ASSERT(WriteAfterRead, ram_req_o && ram_we_o |-> !unread_q[ram_addr_o])
  `IMF_ASSERT(LineAtMostFull, occupancy_q <= OccupancyW'(DelaySets))
  `IMF_ASSERT(OutputOnNonEmptyLine, op_d.valid |-> occupancy_q != '0)
  `IMF_ASSERT(OneOutputPerEdge, !(tick && take_out))
  `IMF_ASSERT(OutputSpacing, op_o.valid |=> !op_o.valid [* SetPeriod - 1])
  `IMF_ASSERT(WriteBeforeNextTake, take_q |-> !wr_pend_q || wr_now)
  `IMF_ASSERT(QueueCountInRange, count_q <= QueueCountW'(QueueDepth))
  `IMF_ASSERT(QueueNoUnderflow, tick |-> (count_q != '0) || framing_close)
  `IMF_ASSERT(
      QueueNoOverflow,
      framing_close || take_close |-> (count_q + QueueCountW'(framing_close) + QueueCountW'(take_close) - QueueCountW'(tick_last)) <= QueueCountW'(QueueDepth))
  `IMF_ASSERT(BeatZeroAfterTake, beat_o.valid && (beat_o.beat == '0) |-> $past(take_q))
  `IMF_ASSERT(BeatsInOrder,
              beat_o.valid && (beat_o.beat != LastBeat) |=> beat_o.valid && (beat_o.beat == $past
              (beat_o.beat) + BeatW'(1)))
  `IMF_ASSERT(BeatsEndAtLast,
              beat_o.valid && (beat_o.beat == LastBeat) |=> !beat_o.valid || (beat_o.beat == '0))

  for (genvar i = 0; i < LaneStreams; i++) begin : g_beat_check
    `IMF_ASSERT(BeatFollowsTake, take_q |-> ##(i+1) beat_o.valid && (beat_o.beat == BeatW'(i)))
  end

  `IMF_ASSERT_KNOWN(OpKnown, op_o)
  `IMF_ASSERT_KNOWN(BeatKnown, beat_o)
  `IMF_ASSERT_KNOWN(StatusKnown, status_o)
  `IMF_ASSERT_KNOWN(EventsKnown, {ref_clear_taken_o, overrun_o, framing_o})
  `IMF_ASSERT_KNOWN(RamControlKnown, {ram_req_o, ram_we_o, ram_addr_o})
  `IMF_ASSERT(RamWdataKnown, ram_req_o && ram_we_o |-> !$isunknown(ram_wdata_o))

endmodule
