// Window statistics unit testbench

`timescale 1ns / 1ps

module imf_ifm_stat_tb;
  import imf_ifm_pkg::*;

  localparam int DistEdge = MaskEdge + 1;
  localparam int SummaryDelay = SummaryEdge - DistEdge;
  localparam int SnapshotDelay = Latency - 1 - DistEdge;
  localparam int Windows = 400;
  localparam int LongSets = 8300;
  localparam int CountMax = (1 << MaskCountW) - 1;
  localparam int ReportLimit = 20;

  logic              clk;
  logic              rst_n;
  imf_ifm_dist_t     dist_in;
  logic              cnt_clear;
  imf_ifm_summary_t  summary;
  imf_ifm_snapshot_t snapshot;
  imf_ifm_counters_t counters;
  logic              win_done;
  logic              unrepairable;

  imf_ifm_stat u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .dist_i        (dist_in),
      .cnt_clear_i   (cnt_clear),
      .summary_o     (summary),
      .snapshot_o    (snapshot),
      .counters_o    (counters),
      .win_done_o    (win_done),
      .unrepairable_o(unrepairable)
  );

  initial clk = 1'b0;
  always #1.042 clk = ~clk;

  // One set and the window figures expected after it
  typedef struct {
    int                                    at;
    bit                                    lost;
    imf_ifm_dist_t                         fields;
    bit                                    interfered;
    bit                                    unrepairable;
    logic [NumStreams-1:0][MaskCountW-1:0] count;
  } set_t;

  set_t              sets                     [         $];
  int                dist_at                  [int];
  bit                clear_at                 [int];
  int                reset_edge;
  int                next_at;
  int                reset_window;

  // Reference state
  int                count_ref                [NumStreams];
  imf_ifm_snapshot_t snapshot_ref;
  imf_ifm_counters_t counters_ref;

  // Tallies
  int unsigned       errors = 0;
  int unsigned       windows_done = 0;
  int unsigned       interfered_windows = 0;
  int unsigned       unrepairable_windows = 0;
  int unsigned       saturated_windows = 0;
  int unsigned       clears_at_snapshot = 0;
  int unsigned       max_zero_both            [         2];
  int unsigned       max_full_both            [         2];
  string             test_name;
  int                seed;
  bit                dense;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ReportLimit) $display("ERROR %0t: %s", $time, message);
  endfunction

  // Space the sets eight clocks or more apart
  function automatic int spacing();
    if (dense || $urandom_range(2) != 0) return SetPeriod;
    return SetPeriod + int'($urandom_range(20));
  endfunction

  // Add one window of sets with a mask pattern
  // Pattern 0 is clean, 1 to 4 random at rising density, 5 masks only the
  // first and last sets, 6 masks streams 0 to 3 on every set.
  function automatic void add_window(input int length, input int pattern,
                                     input logic [MaskCountW-1:0] max_masked);
    for (int n = 0; n < length; n++) begin
      set_t set;
      set.at                    = next_at;
      set.lost                  = 1'b0;
      set.fields                = '0;
      set.fields.valid          = 1'b1;
      set.fields.first          = n == 0;
      set.fields.last           = n == length - 1;
      set.fields.length         = (n + 1 > 65535) ? 16'hFFFF : WinLenW'(n + 1);
      set.fields.cfg.max_masked = max_masked;
      set.fields.cfg.repair_en  = 1'($urandom_range(1));
      set.fields.cfg.taper      = TaperW'($urandom_range(TaperMaxCode));
      for (int s = 0; s < NumStreams; s++) begin
        set.fields.distance[s] = DistW'($urandom_range(MaxTaper));
        case (pattern)
          1: set.fields.masked[s] = $urandom_range(63) == 0;
          2: set.fields.masked[s] = $urandom_range(7) == 0;
          3: set.fields.masked[s] = $urandom_range(1) == 0;
          4: set.fields.masked[s] = 1'b1;
          5: set.fields.masked[s] = (n == 0 && s == 2) || (n == length - 1 && s == 13);
          6: set.fields.masked[s] = s < 4 || $urandom_range(1) == 0;
          default: set.fields.masked[s] = 1'b0;
        endcase
      end
      dist_at[next_at] = sets.size();
      sets.push_back(set);
      next_at += spacing();
    end
  endfunction

  // Draw a limit, with 0 and 8191 often
  function automatic logic [MaskCountW-1:0] limit();
    case ($urandom_range(
        4
    ))
      0: return '0;
      1: return '1;
      2: return MaskCountW'($urandom_range(20));
      3: return MaxMaskedReset;
      default: return MaskCountW'($urandom);
    endcase
  endfunction

  // Apply the reference at one edge
  task automatic model_edge(input int at);
    int source;

    // Count a set and keep its window figures
    if (dist_at.exists(at) && !sets[dist_at[at]].lost) begin
      int n;
      n = dist_at[at];
      sets[n].interfered = 1'b0;
      sets[n].unrepairable = 1'b0;
      for (int s = 0; s < NumStreams; s++) begin
        if (sets[n].fields.first) count_ref[s] = 0;
        if (sets[n].fields.masked[s] && count_ref[s] < CountMax) count_ref[s]++;
        sets[n].count[s] = MaskCountW'(count_ref[s]);
        if (count_ref[s] != 0) sets[n].interfered = 1'b1;
        if (count_ref[s] > int'(sets[n].fields.cfg.max_masked)) sets[n].unrepairable = 1'b1;
      end
    end

    // Copy the figures of a last set
    source = at - SnapshotDelay;
    if (dist_at.exists(
            source
        ) && !sets[dist_at[source]].lost && sets[dist_at[source]].fields.last) begin
      set_t set;
      set                       = sets[dist_at[source]];
      snapshot_ref.seq          = snapshot_ref.seq + 1'b1;
      snapshot_ref.interfered   = set.interfered;
      snapshot_ref.unrepairable = set.unrepairable;
      snapshot_ref.length       = set.fields.length;
      snapshot_ref.count        = set.count;
      windows_done++;
      if (set.interfered) interfered_windows++;
      if (set.unrepairable) unrepairable_windows++;
      for (int s = 0; s < NumStreams; s++) begin
        if (set.count[s] == MaskCountW'(CountMax)) begin
          saturated_windows++;
          break;
        end
      end
      if (set.fields.cfg.max_masked == '0) max_zero_both[set.unrepairable]++;
      if (set.fields.cfg.max_masked == '1) max_full_both[set.unrepairable]++;
      if (clear_at.exists(at)) begin
        clears_at_snapshot++;
      end else begin
        if (counters_ref.windows != '1) counters_ref.windows++;
        if (set.interfered && counters_ref.interfered != '1) counters_ref.interfered++;
        if (set.unrepairable && counters_ref.unrepairable != '1) counters_ref.unrepairable++;
      end
    end
    if (clear_at.exists(at)) counters_ref = '0;
  endtask

  // Check the outputs that the next edge will see
  task automatic check_outputs(input int at);
    int source;
    bit done_due;
    bit unrepairable_due;

    source = at - SummaryDelay;
    if (dist_at.exists(source) && !sets[dist_at[source]].lost) begin
      set_t set;
      set = sets[dist_at[source]];
      if (summary.valid !== 1'b1) fail($sformatf("no summary for the set at %0d", source));
      if (set.fields.last && (summary.interfered !== set.interfered ||
                              summary.unrepairable !== set.unrepairable))
        fail($sformatf(
             "summary of the set at %0d is %b%b, expected %b%b",
             source,
             summary.interfered,
             summary.unrepairable,
             set.interfered,
             set.unrepairable
             ));
    end else if (summary.valid !== 1'b0) begin
      fail($sformatf("summary without a set before edge %0d", at));
    end

    source = at - SnapshotDelay;
    done_due = dist_at.exists(source) && !sets[dist_at[source]].lost &&
        sets[dist_at[source]].fields.last;
    unrepairable_due = done_due && sets[dist_at[source]].unrepairable;
    if (win_done !== done_due) fail($sformatf("win_done %b before edge %0d", win_done, at));
    if (unrepairable !== unrepairable_due)
      fail($sformatf("unrepairable %b before edge %0d", unrepairable, at));
    if (snapshot !== snapshot_ref)
      fail($sformatf(
           "snapshot seq %0d length %0d before edge %0d, expected seq %0d length %0d",
           snapshot.seq,
           snapshot.length,
           at,
           snapshot_ref.seq,
           snapshot_ref.length
           ));
    if (counters !== counters_ref)
      fail($sformatf(
           "counters %0d %0d %0d before edge %0d, expected %0d %0d %0d",
           counters.windows,
           counters.interfered,
           counters.unrepairable,
           at,
           counters_ref.windows,
           counters_ref.interfered,
           counters_ref.unrepairable
           ));
  endtask

  initial begin
    int edge_count;
    int end_edge;
    int long_window;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "stat_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    dense        = test_name == "stat_dense";

    // Plan the windows, two long ones among them, and a reset that cuts one
    // window after its fourth set
    next_at      = 20;
    long_window  = int'($urandom_range(Windows / 4, Windows / 2));
    reset_window = int'($urandom_range(Windows / 2 + 10, Windows - 10));
    reset_edge   = -1;
    for (int w = 0; w < Windows; w++) begin
      int length;
      case ($urandom_range(
          5
      ))
        0: length = 1;
        1: length = 2;
        2: length = int'($urandom_range(60, 70));
        default: length = int'($urandom_range(1, 40));
      endcase
      if (w == long_window) begin
        add_window(LongSets, 6, '1);
        add_window(LongSets, 6, MaskCountW'(CountMax - 1));
      end
      if (w == reset_window) begin
        add_window(8, 3, limit());
        reset_edge = sets[sets.size()-5].at + 3;
        for (int n = sets.size() - 4; n < sets.size(); n++) begin
          sets[n].lost = 1'b1;
          dist_at.delete(sets[n].at);
        end
        next_at += 40;
        continue;
      end
      add_window(length, int'($urandom_range(6)), limit());
    end
    end_edge = next_at + Latency + 4;

    // Clear the counters at snapshot edges, next to them and at random
    foreach (sets[n]) begin
      if (sets[n].fields.last) begin
        case ($urandom_range(
            7
        ))
          0: clear_at[sets[n].at+SnapshotDelay] = 1'b1;
          1: clear_at[sets[n].at+SnapshotDelay-1] = 1'b1;
          2: clear_at[sets[n].at+SnapshotDelay+1] = 1'b1;
          default: ;
        endcase
      end
    end
    for (int i = 0; i < 200; i++) clear_at[$urandom_range(end_edge)] = 1'b1;
    $display("%s: %0d sets in %0d windows to edge %0d, reset at edge %0d, seed %0d", test_name,
             sets.size(), Windows + 2, end_edge, reset_edge, seed);

    // Reset
    dist_in      = '0;
    cnt_clear    = 1'b0;
    snapshot_ref = '0;
    counters_ref = '0;
    foreach (count_ref[s]) count_ref[s] = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Drive each edge and follow it with the reference
    edge_count = 0;
    while (edge_count < end_edge) begin
      int next_edge;
      next_edge = edge_count + 1;
      check_outputs(next_edge);
      rst_n = !(next_edge >= reset_edge && next_edge < reset_edge + 3);
      if (dist_at.exists(next_edge)) begin
        dist_in = sets[dist_at[next_edge]].fields;
      end else begin
        // Fill the idle clocks with fields that must be ignored
        dist_in       = $bits(imf_ifm_dist_t)'({$urandom, $urandom, $urandom, $urandom, $urandom});
        dist_in.valid = 1'b0;
      end
      cnt_clear = clear_at.exists(next_edge);
      @(posedge clk);
      edge_count = next_edge;
      if (rst_n) begin
        model_edge(next_edge);
      end else begin
        snapshot_ref = '0;
        counters_ref = '0;
        foreach (count_ref[s]) count_ref[s] = 0;
      end
      @(negedge clk);
    end

    // Require the cases the test is meant to reach
    if (saturated_windows == 0) fail("no window saturated a count");
    if (clears_at_snapshot == 0) fail("no clear fell on a snapshot edge");
    if (max_zero_both[0] == 0 || max_zero_both[1] == 0) fail("max_masked 0 lacks an outcome");
    if (max_full_both[0] == 0) fail("no window with max_masked 8191");
    if (max_full_both[1] != 0) fail("a window with max_masked 8191 was unrepairable");
    if (windows_done < 256) fail("the sequence number did not wrap");
    $display("%s: %0d windows, %0d interfered, %0d unrepairable, %0d saturated", test_name,
             windows_done, interfered_windows, unrepairable_windows, saturated_windows);
    $display(
        "%s: %0d clears at a snapshot edge, max_masked 0 clean/unrepairable %0d/%0d, 8191 %0d/%0d",
        test_name, clears_at_snapshot, max_zero_both[0], max_zero_both[1], max_full_both[0],
        max_full_both[1]);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "statistics bench failed");
    end
    $finish;
  end

endmodule
