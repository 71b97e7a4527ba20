// Interference window statistics

module imf_ifm_stat
  import imf_ifm_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  imf_ifm_dist_t     dist_i,
    input  logic              cnt_clear_i,
    output imf_ifm_summary_t  summary_o,
    output imf_ifm_snapshot_t snapshot_o,
    output imf_ifm_counters_t counters_o,
    output logic              win_done_o,
    output logic              unrepairable_o
);

  `include "imf_assert.svh"

  // Edges after the take or tick of the output
  // The counts change at CountEdge, late enough to stay until the snapshot
  // and early enough for the next set's summary. The snapshot, counters and
  // flags change at SnapshotEdge.
  localparam int unsigned DistEdge = MaskEdge + 1;
  localparam int unsigned CountEdge = Latency - SetPeriod;
  localparam int unsigned SnapshotEdge = Latency - 1;
  localparam int unsigned CountTap = CountEdge - DistEdge - 1;
  localparam int unsigned DoneTap = SnapshotEdge - DistEdge - 2;
  localparam int unsigned PipeDepth = DoneTap + 1;
  localparam int unsigned DoneDelay = SnapshotEdge - DistEdge;
  localparam int unsigned SummaryDelay = SummaryEdge - DistEdge;
  localparam logic [MaskCountW-1:0] CountMax = '1;
  localparam logic [WinCtrW-1:0] CounterMax = '1;

  // Set held from the dist pulse
  logic              [NumStreams-1:0]                 set_masked_q;
  logic                                               set_first_q;
  logic              [   WinLenW-1:0]                 set_length_q;
  logic              [MaskCountW-1:0]                 set_max_q;

  // Set pulses along the timeline
  logic              [ PipeDepth-1:0]                 valid_pipe_q;
  logic              [ PipeDepth-1:0]                 last_pipe_q;

  // Counts and summary
  logic              [NumStreams-1:0][MaskCountW-1:0] count_q;
  logic              [NumStreams-1:0][MaskCountW-1:0] count_next;
  logic              [NumStreams-1:0]                 count_nonzero;
  logic              [NumStreams-1:0]                 count_over;
  logic                                               summary_valid_q;
  logic                                               interfered_q;
  logic                                               unrepairable_q;

  // Window figures and snapshot
  logic              [   WinLenW-1:0]                 win_length_q;
  logic                                               win_interfered_q;
  logic                                               win_unrepairable_q;
  logic                                               win_done_q;
  logic                                               unrepairable_pulse_q;
  imf_ifm_snapshot_t                                  snapshot_q;
  imf_ifm_counters_t                                  counters_q;

  // Hold the set until its counts are written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_masked_q <= '0;
      set_first_q  <= 1'b0;
      set_length_q <= '0;
      set_max_q    <= '0;
    end else if (dist_i.valid) begin
      set_masked_q <= dist_i.masked;
      set_first_q  <= dist_i.first;
      set_length_q <= dist_i.length;
      set_max_q    <= dist_i.cfg.max_masked;
    end
  end

  // Delay the set pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
      last_pipe_q  <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[PipeDepth-2:0], dist_i.valid};
      last_pipe_q  <= {last_pipe_q[PipeDepth-2:0], dist_i.valid && dist_i.last};
    end
  end

  // Count the masked sets with this one
  // count_q still holds the window up to the previous set, because it is
  // written at CountEdge, after the summary and before the next set.
  always_comb begin
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (set_first_q) begin
        count_next[s] = MaskCountW'(set_masked_q[s]);
      end else if (count_q[s] == CountMax) begin
        count_next[s] = CountMax;
      end else begin
        count_next[s] = count_q[s] + MaskCountW'(set_masked_q[s]);
      end
      count_nonzero[s] = count_next[s] != '0;
      count_over[s]    = count_next[s] > set_max_q;
    end
  end

  // Register the summary
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_valid_q <= 1'b0;
      interfered_q    <= 1'b0;
      unrepairable_q  <= 1'b0;
    end else begin
      summary_valid_q <= valid_pipe_q[0];
      if (valid_pipe_q[0]) begin
        interfered_q   <= |count_nonzero;
        unrepairable_q <= |count_over;
      end
    end
  end

  // Write the counts and keep the figures of a last set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q            <= '0;
      win_length_q       <= '0;
      win_interfered_q   <= 1'b0;
      win_unrepairable_q <= 1'b0;
    end else if (valid_pipe_q[CountTap]) begin
      count_q <= count_next;
      if (last_pipe_q[CountTap]) begin
        win_length_q       <= set_length_q;
        win_interfered_q   <= interfered_q;
        win_unrepairable_q <= unrepairable_q;
      end
    end
  end

  // Pulse the flags one edge ahead of the snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_done_q           <= 1'b0;
      unrepairable_pulse_q <= 1'b0;
    end else begin
      win_done_q           <= last_pipe_q[DoneTap];
      unrepairable_pulse_q <= last_pipe_q[DoneTap] && win_unrepairable_q;
    end
  end

  // Take the snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q <= '0;
    end else if (win_done_q) begin
      snapshot_q.seq          <= snapshot_q.seq + SeqW'(1);
      snapshot_q.interfered   <= win_interfered_q;
      snapshot_q.unrepairable <= win_unrepairable_q;
      snapshot_q.length       <= win_length_q;
      snapshot_q.count        <= count_q;
    end
  end

  // Advance the window counters
  // A clear at the snapshot edge wins over the advance.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q <= '0;
    end else if (cnt_clear_i) begin
      counters_q <= '0;
    end else if (win_done_q) begin
      if (counters_q.windows != CounterMax) begin
        counters_q.windows <= counters_q.windows + 1;
      end
      if (win_interfered_q && counters_q.interfered != CounterMax) begin
        counters_q.interfered <= counters_q.interfered + 1;
      end
      if (win_unrepairable_q && counters_q.unrepairable != CounterMax) begin
        counters_q.unrepairable <= counters_q.unrepairable + 1;
      end
    end
  end

  assign summary_o.valid        = summary_valid_q;
  assign summary_o.interfered   = interfered_q;
  assign summary_o.unrepairable = unrepairable_q;
  assign snapshot_o             = snapshot_q;
  assign counters_o             = counters_q;
  assign win_done_o             = win_done_q;
  assign unrepairable_o         = unrepairable_pulse_q;

  // Mark the fields that belong to the repair lanes
  logic unused_dist;
  assign unused_dist = ^{dist_i.distance, dist_i.cfg.repair_en, dist_i.cfg.taper};

  // Check the timeline
`ifndef SYNTHESIS
  logic [DoneDelay-1:0] last_trail_q;
  logic [SummaryDelay-1:0] dist_trail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_trail_q <= '0;
      dist_trail_q <= '0;
    end else begin
      last_trail_q <= {last_trail_q[DoneDelay-2:0], dist_i.valid && dist_i.last};
      dist_trail_q <= {dist_trail_q[SummaryDelay-2:0], dist_i.valid};
    end
  end
`endif

  `IMF_ASSERT(DistSpacing, dist_i.valid |=> !dist_i.valid [* SetPeriod - 1])
  `IMF_ASSERT(SummaryAfterDist, dist_i.valid |-> ##SummaryDelay summary_o.valid)
  `IMF_ASSERT(SummaryOnlyAfterDist, summary_o.valid |-> dist_trail_q[SummaryDelay-1])
  `IMF_ASSERT(DoneAfterLast, win_done_o == last_trail_q[DoneDelay-1])
  `IMF_ASSERT(UnrepairableWithDone, unrepairable_o |-> win_done_o)
  `IMF_ASSERT(SnapshotAtDone, win_done_o |=> snapshot_o.seq == $past(snapshot_o.seq) + SeqW'(1))
  `IMF_ASSERT(SnapshotHeld, !win_done_o |=> $stable(snapshot_o))
  `IMF_ASSERT(CountersCleared, cnt_clear_i |=> counters_o == '0)
  `IMF_ASSERT(CountersHeld, !win_done_o && !cnt_clear_i |=> $stable(counters_o))
  `IMF_ASSERT_KNOWN(SummaryKnown, summary_o)
  `IMF_ASSERT_KNOWN(SnapshotKnown, snapshot_o)
  `IMF_ASSERT_KNOWN(CountersKnown, counters_o)
  `IMF_ASSERT_KNOWN(WinDoneKnown, win_done_o)
  `IMF_ASSERT_KNOWN(UnrepairableKnown, unrepairable_o)

endmodule
