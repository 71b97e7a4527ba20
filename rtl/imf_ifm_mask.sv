// Interference mask and distance

module imf_ifm_mask
  import imf_ifm_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  imf_ifm_flag_t flag_i,
    input  imf_ifm_op_t   op_i,
    output imf_ifm_dist_t dist_o
);

  `include "imf_assert.svh"

  // Counts and timing
  localparam int unsigned CountW = $clog2(NumStreams + 1);
  localparam int unsigned Reach = MaxTaper - 1;
  localparam logic [BeatW-1:0] LastBeat = BeatW'(LaneStreams - 1);

  // The history is read one clock ahead of MaskEdge and encoded in the next.
  // Every write of a set taken at t lands at t + WriteEdge, so a read at
  // ReadEdge already sees the last set of a window whose tick is 8 later.
  localparam int unsigned ReadEdge = MaskEdge - 1;
  localparam int unsigned WriteEdge = BeatStart + DetectLat + LaneStreams + 1;
  localparam int unsigned WaitStages = ReadEdge - 1;

  if (WriteEdge >= ReadEdge + SetPeriod || WriteEdge > HistoryDone) begin : g_timeline_check
    $error("imf_ifm_mask history write at %0d misses the read at %0d", WriteEdge, ReadEdge);
  end

  // Collect the raw flags of a set
  logic              [NumStreams-1:0] raw_q;
  logic              [NumStreams-1:0] raw_d;
  logic                               set_valid_q;
  logic                               set_first_q;
  logic              [    GuardW-1:0] set_index_q;
  logic              [     SlotW-1:0] set_slot_q;
  imf_ifm_mask_cfg_t                  set_cfg_q;
  logic                               set_done;

  assign set_done = flag_i.valid && (flag_i.beat == LastBeat);

  always_comb begin
    raw_d = raw_q;
    if (flag_i.valid) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        raw_d[lane*LaneStreams+int'(flag_i.beat)] = flag_i.flag[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q       <= '0;
      set_valid_q <= 1'b0;
      set_first_q <= 1'b0;
      set_index_q <= '0;
      set_slot_q  <= '0;
      set_cfg_q   <= '0;
    end else begin
      raw_q       <= raw_d;
      set_valid_q <= set_done;
      if (set_done) begin
        set_first_q <= flag_i.first;
        set_index_q <= flag_i.index;
        set_slot_q  <= flag_i.slot;
        set_cfg_q   <= flag_i.mask;
      end
    end
  end

  // Vote and select the mask flag
  logic [    CountW-1:0]            votes;
  logic                             joint;
  logic [NumStreams-1:0]            flag_m;
  logic [NumStreams-1:0][DistW-1:0] since_flag_q;
  logic [NumStreams-1:0][DistW-1:0] since_flag_d;
  logic [NumStreams-1:0]            widened;

  always_comb begin
    votes = '0;
    for (int stream = 0; stream < NumStreams; stream++) begin
      votes = votes + CountW'(raw_q[stream]);
    end
    joint  = set_cfg_q.joint_en && (votes >= set_cfg_q.vote);
    flag_m = (set_cfg_q.per_stream_en ? raw_q : '0) | {NumStreams{joint}};
  end

  // Widen forward from the last flag of the window
  always_comb begin
    since_flag_d = since_flag_q;
    for (int stream = 0; stream < NumStreams; stream++) begin
      logic [DistW-1:0] since;
      since = set_first_q ? DistNone : since_flag_q[stream];
      widened[stream] = flag_m[stream] || (since <= DistW'(set_cfg_q.guard_post));
      if (set_valid_q) begin
        if (flag_m[stream]) begin
          since_flag_d[stream] = DistW'(1);
        end else if (since < DistNone) begin
          since_flag_d[stream] = since + 1'b1;
        end else begin
          since_flag_d[stream] = DistNone;
        end
      end
    end
  end

  // Mark the older slots of the window that the flag widens back to
  logic [GuardW-1:0] back;
  logic [DelaySets-1:0] back_rows;
  logic [DelaySets-1:0] own_row;

  always_comb begin
    back = (set_cfg_q.guard_pre < set_index_q) ? set_cfg_q.guard_pre : set_index_q;
    for (int row = 0; row < DelaySets; row++) begin
      logic [SlotW-1:0] behind;
      behind = set_slot_q - SlotW'(row);
      back_rows[row] = (behind != '0) && (behind <= SlotW'(back));
      own_row[row] = (behind == '0);
    end
  end

  // Write stage
  logic                                  write_valid_q;
  logic [ DelaySets-1:0]                 write_own_q;
  logic [ DelaySets-1:0]                 write_back_q;
  logic [NumStreams-1:0]                 write_flag_q;
  logic [NumStreams-1:0]                 write_mask_q;
  logic [ DelaySets-1:0][NumStreams-1:0] history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_flag_q  <= {NumStreams{DistNone}};
      write_valid_q <= 1'b0;
      write_own_q   <= '0;
      write_back_q  <= '0;
      write_flag_q  <= '0;
      write_mask_q  <= '0;
    end else begin
      since_flag_q  <= since_flag_d;
      write_valid_q <= set_valid_q;
      if (set_valid_q) begin
        write_own_q  <= own_row;
        write_back_q <= back_rows;
        write_flag_q <= flag_m;
        write_mask_q <= widened;
      end
    end
  end

  // Write the history
  // The own row is written whole, so bits of the set that used the slot
  // since_out never survive. Older rows of the window only gain flags.
  always_ff @(posedge clk_i) begin
    if (write_valid_q) begin
      for (int row = 0; row < DelaySets; row++) begin
        if (write_own_q[row]) begin
          history_q[row] <= write_mask_q;
        end else if (write_back_q[row]) begin
          history_q[row] <= history_q[row] | write_flag_q;
        end
      end
    end
  end

  // Hold the output request until the read
  imf_ifm_op_t                  op_q;
  logic        [WaitStages-1:0] wait_q;
  logic                         read_now;

  assign read_now = wait_q[WaitStages-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q   <= '0;
      wait_q <= '0;
    end else begin
      wait_q <= {wait_q[WaitStages-2:0], op_i.valid};
      if (op_i.valid) begin
        op_q <= op_i;
      end
    end
  end

  // Read the output set and the sets after it in the window
  // Bit k - 1 of each candidate word stands for distance k, from a later
  // set within the window or from the count back to the last masked output.
  logic [NumStreams-1:0][DistW-1:0] since_out_q;
  logic [NumStreams-1:0][DistW-1:0] since_out;
  logic [NumStreams-1:0]            own_mask;
  logic [NumStreams-1:0][Reach-1:0] candidate;

  always_comb begin
    for (int stream = 0; stream < NumStreams; stream++) begin
      logic [2*DelaySets-1:0] column;
      logic [2*DelaySets-1:0] rotated;
      for (int row = 0; row < DelaySets; row++) begin
        column[row]           = history_q[row][stream];
        column[row+DelaySets] = history_q[row][stream];
      end
      rotated = column >> op_q.slot;
      since_out[stream] = op_q.first ? DistNone : since_out_q[stream];
      own_mask[stream] = rotated[0];
      for (int k = 1; k <= Reach; k++) begin
        candidate[stream][k-1] = (rotated[k] && (AheadW'(k) <= op_q.ahead))
                               || (since_out[stream] == DistW'(k));
      end
    end
  end

  logic                             read_valid_q;
  logic [NumStreams-1:0]            read_mask_q;
  logic [NumStreams-1:0][Reach-1:0] read_candidate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_now) begin
      read_mask_q      <= own_mask;
      read_candidate_q <= candidate;
    end
  end

  // Encode the nearest distance
  // A prefix OR isolates the lowest candidate, and the distance is read off
  // its position directly so that no adder follows the encoder.
  logic [NumStreams-1:0][DistW-1:0] distance;

  always_comb begin
    for (int stream = 0; stream < NumStreams; stream++) begin
      logic [Reach-1:0] seen;
      logic [Reach-1:0] lowest;
      seen = read_candidate_q[stream] << 1;
      for (int span = 1; span < Reach; span = span * 2) begin
        seen = seen | (seen << span);
      end
      lowest = read_candidate_q[stream] & ~seen;
      distance[stream] = (lowest == '0) ? DistNone : '0;
      for (int k = 1; k <= Reach; k++) begin
        distance[stream] = distance[stream] | (lowest[k-1] ? DistW'(k) : '0);
      end
      if (read_mask_q[stream]) begin
        distance[stream] = '0;
      end
    end
  end

  // Count sets back to the last masked output of the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_out_q <= {NumStreams{DistNone}};
    end else if (read_valid_q) begin
      for (int stream = 0; stream < NumStreams; stream++) begin
        if (read_mask_q[stream]) begin
          since_out_q[stream] <= DistW'(1);
        end else if (since_out[stream] < DistNone) begin
          since_out_q[stream] <= since_out[stream] + 1'b1;
        end else begin
          since_out_q[stream] <= DistNone;
        end
      end
    end
  end

  // Output register
  imf_ifm_dist_t dist_d;
  imf_ifm_dist_t dist_q;

  always_comb begin
    dist_d = '0;
    if (read_valid_q) begin
      dist_d.valid    = 1'b1;
      dist_d.first    = op_q.first;
      dist_d.last     = op_q.last;
      dist_d.length   = op_q.length;
      dist_d.cfg      = op_q.cfg;
      dist_d.masked   = read_mask_q;
      dist_d.distance = distance;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_q <= '0;
    end else begin
      dist_q <= dist_d;
    end
  end

  assign dist_o = dist_q;

  // Assertions
`ifndef SYNTHESIS
  // Track which rows hold a live set and the window it belongs to
  localparam int unsigned WindowTagW = 8;

  logic [ DelaySets-1:0]                 live_q;
  logic [ DelaySets-1:0][WindowTagW-1:0] row_window_q;
  logic [WindowTagW-1:0]                 window_q;
  logic [WindowTagW-1:0]                 write_window;
  logic [     SlotW-1:0]                 write_slot_q;
  logic [     SlotW-1:0]                 read_slot;
  logic                                  read_in_window;
  logic                                  back_in_window;

  assign write_window = window_q;
  assign read_slot = op_q.slot;

  always_comb begin
    read_in_window = live_q[read_slot];
    for (int k = 1; k <= Reach; k++) begin
      if (AheadW'(k) <= op_q.ahead) begin
        read_in_window = read_in_window && live_q[read_slot+SlotW'(k)]
                       && (row_window_q[read_slot+SlotW'(k)] == row_window_q[read_slot]);
      end
    end
  end

  always_comb begin
    back_in_window = 1'b1;
    for (int row = 0; row < DelaySets; row++) begin
      if (write_back_q[row]) begin
        back_in_window = back_in_window && live_q[row] && (row_window_q[row] == write_window);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= '0;
      row_window_q <= '0;
      window_q     <= '0;
      write_slot_q <= '0;
    end else begin
      if (set_valid_q) begin
        write_slot_q <= set_slot_q;
        if (set_first_q) begin
          window_q <= window_q + 1'b1;
        end
      end
      if (read_now) begin
        live_q[read_slot] <= 1'b0;
      end
      if (write_valid_q) begin
        live_q[write_slot_q]       <= 1'b1;
        row_window_q[write_slot_q] <= write_window;
      end
    end
  end
`endif

  // Flag beats in lane order
  `IMF_ASSERT(FlagFollows, flag_i.valid && flag_i.beat != '0 |-> $past(flag_i.valid) && $past
                           (flag_i.beat) == flag_i.beat - 1'b1)
  `IMF_ASSERT(FlagRuns,
              flag_i.valid && flag_i.beat != LastBeat |=> flag_i.valid && flag_i.beat == $past
              (flag_i.beat) + 1'b1)
  `IMF_ASSERT(FlagSetFields, flag_i.valid && flag_i.beat != '0 |-> flag_i.first == $past
                             (flag_i.first) && flag_i.index == $past(flag_i.index)
                             && flag_i.slot == $past(flag_i.slot) && flag_i.mask == $past
                             (flag_i.mask))
  `IMF_ASSERT(FirstIndexZero, flag_i.valid && flag_i.first |-> flag_i.index == '0)

  // History writes stay inside the window
  `IMF_ASSERT(BackWithinIndex, set_valid_q |-> back <= set_index_q)
  `IMF_ASSERT(BackRowsInWindow, write_valid_q |-> back_in_window)
  `IMF_ASSERT(OwnRowFree, write_valid_q |-> !live_q[write_slot_q])
  `IMF_ASSERT(NoReadOnWrite, write_valid_q && read_now |-> read_slot != write_slot_q)

  // Output requests and the read of live rows only
  `IMF_ASSERT(OpSpacing, op_i.valid |=> !op_i.valid [* SetPeriod - 1])
  `IMF_ASSERT(ReadHeld, read_now |-> op_q.valid)
  `IMF_ASSERT(ReadLiveRows, read_now |-> read_in_window)
  `IMF_ASSERT(DistPerOp, op_i.valid |-> ##MaskEdge dist_o.valid)
  `IMF_ASSERT(OpPerDist, dist_o.valid |-> $past(op_i.valid, MaskEdge))
  `IMF_ASSERT(DistIdle, !dist_o.valid |-> dist_o == '0)
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_dist_check
    `IMF_ASSERT(MaskedAtZero,
                dist_o.valid |-> dist_o.masked[stream] == (dist_o.distance[stream] == '0))
    `IMF_ASSERT(DistInRange, dist_o.distance[stream] <= DistNone)
  end

  `IMF_ASSERT_KNOWN(DistKnown, dist_o)

endmodule
