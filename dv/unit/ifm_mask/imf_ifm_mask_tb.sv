// Mask and distance unit testbench

`timescale 1ns / 1ps

module imf_ifm_mask_tb;
  import imf_ifm_pkg::*;

  localparam int ReportLimit = 20;
  localparam int MaxWaiting = QueueDepth;
  localparam longint unsigned FlagDelay = longint'(BeatStart) + longint'(DetectLat);
  localparam longint unsigned DistDelay = longint'(MaskEdge) + 1;
  localparam longint unsigned TakeGap = longint'(SetPeriod);
  localparam longint unsigned Watchdog = 64'd4_000_000;

  logic          clk;
  logic          rst_n;
  imf_ifm_flag_t flag;
  imf_ifm_op_t   op;
  imf_ifm_dist_t dist_out;

  imf_ifm_mask u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .flag_i(flag),
      .op_i  (op),
      .dist_o(dist_out)
  );

  initial clk = 1'b0;
  always #1.042 clk = ~clk;

  // One window as the schedule sees it
  class window_c;
    int                       target;
    int                       taken;
    int                       out_next;
    bit                       closed;
    longint unsigned          ready;
    logic [NumStreams-1:0]    raw      [$];
    int                       slot     [$];
    imf_ifm_mask_cfg_t        cfg;
    imf_ifm_out_cfg_t         out_cfg;
  endclass

  int unsigned     errors;
  int unsigned     dists_checked;
  int unsigned     masked_seen;
  int unsigned     near_seen;
  int unsigned     ticks;
  int unsigned     take_outputs;
  int unsigned     windows_done;
  int unsigned     sets_taken;
  string           test_name;
  int              seed;
  longint unsigned cycle;

  imf_ifm_flag_t   flag_plan      [longint unsigned];
  imf_ifm_op_t     op_plan        [longint unsigned];
  imf_ifm_dist_t   dist_plan      [longint unsigned];

  // Schedule state
  window_c         open_window;
  window_c         waiting        [$];
  longint unsigned chain_ready;
  longint unsigned next_take;
  int              occupancy;
  int unsigned     slot_count;

  // Stimulus profile
  int              length_kind;
  int              min_gap;
  int              max_gap;
  int              guard_kind;
  int              idle_pct;
  int              framing_rate;
  int unsigned     framings;
  int unsigned     resets;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ReportLimit) $display("ERROR %0t: %s", $time, message);
  endfunction

  // Mask flags of a window's sets, from the vote and the two selects
  function automatic logic [NumStreams-1:0] mask_flag(input window_c w, input int n);
    logic [NumStreams-1:0] result;
    bit                    joint;
    joint  = w.cfg.joint_en && ($countones(w.raw[n]) >= int'(w.cfg.vote));
    result = w.cfg.per_stream_en ? w.raw[n] : '0;
    if (joint) result = '1;
    return result;
  endfunction

  // Widened mask of set n over the sets taken so far
  function automatic logic [NumStreams-1:0] widened(input window_c w, input int n);
    logic [NumStreams-1:0] result;
    result = '0;
    for (int j = n - int'(w.cfg.guard_post); j <= n + int'(w.cfg.guard_pre); j++) begin
      if (j >= 0 && j < w.taken) result |= mask_flag(w, j);
    end
    return result;
  endfunction

  // Expected distance record of set n
  function automatic imf_ifm_dist_t expect_dist(input window_c w, input int n);
    imf_ifm_dist_t         result;
    logic [NumStreams-1:0] masks [int];
    result        = '0;
    result.valid  = 1'b1;
    result.first  = (n == 0);
    result.last   = w.closed && (n == w.taken - 1);
    result.length = WinLenW'(w.taken);
    result.cfg    = w.out_cfg;
    for (int j = n - 31; j <= n + 31; j++) begin
      if (j >= 0 && j < w.taken) masks[j] = widened(w, j);
    end
    result.masked = masks[n];
    for (int s = 0; s < NumStreams; s++) begin
      int nearest;
      nearest = 32;
      if (masks[n][s]) begin
        nearest = 0;
      end else begin
        for (int k = 31; k >= 1; k--) begin
          if ((masks.exists(n - k) && masks[n-k][s]) || (masks.exists(n + k) && masks[n+k][s])) begin
            nearest = k;
          end
        end
      end
      result.distance[s] = DistW'(nearest);
    end
    return result;
  endfunction

  // Plan the output of set n of a window at edge u
  function automatic void plan_output(input window_c w, input int n, input longint unsigned u);
    imf_ifm_op_t request;
    int          after;
    after             = w.taken - 1 - n;
    request           = '0;
    request.valid     = 1'b1;
    request.slot      = SlotW'(w.slot[n]);
    request.first     = (n == 0);
    request.last      = w.closed && (n == w.taken - 1);
    request.ahead     = (after > 31) ? AheadW'(31) : AheadW'(after);
    request.length    = WinLenW'(w.taken);
    request.cfg       = w.out_cfg;
    if (op_plan.exists(u + 1)) fail($sformatf("two outputs planned at edge %0d", u));
    op_plan[u+1]      = request;
    dist_plan[u+DistDelay] = expect_dist(w, n);
    occupancy--;
  endfunction

  // Draw a window's settings with their extremes
  function automatic window_c new_window();
    window_c w;
    w = new();
    case (length_kind)
      0: w.target = ($urandom_range(1) == 0) ? 1 : int'($urandom_range(2, 4));
      1: w.target = int'($urandom_range(60, 140));
      default: begin
        case ($urandom_range(4))
          0: w.target = 1;
          1: w.target = int'($urandom_range(2, 8));
          2: w.target = int'($urandom_range(60, 140));
          default: w.target = int'($urandom_range(9, 50));
        endcase
      end
    endcase
    w.cfg.per_stream_en = ($urandom_range(2) != 0);
    w.cfg.joint_en      = ($urandom_range(2) != 0);
    case ($urandom_range(3))
      0: w.cfg.vote = 5'd1;
      1: w.cfg.vote = 5'd16;
      default: w.cfg.vote = VoteW'($urandom_range(1, 16));
    endcase
    for (int side = 0; side < 2; side++) begin
      logic [GuardW-1:0] guard;
      case (guard_kind == 1 ? int'($urandom_range(1)) : int'($urandom_range(3)))
        0: guard = '0;
        1: guard = '1;
        default: guard = GuardW'($urandom_range(8));
      endcase
      if (side == 0) w.cfg.guard_pre = guard;
      else w.cfg.guard_post = guard;
    end
    w.out_cfg.repair_en  = 1'($urandom);
    w.out_cfg.taper      = TaperW'($urandom_range(TaperMaxCode));
    w.out_cfg.max_masked = MaskCountW'($urandom);
    return w;
  endfunction

  // Draw the raw flags of one set, in rare bursts or scattered
  function automatic logic [NumStreams-1:0] random_raw(input int n);
    int pick;
    pick = int'($urandom_range(99));
    if ((n / 16) % 3 == 2 && pick < 60) return NumStreams'($urandom) | NumStreams'($urandom);
    if (pick < 8) return NumStreams'(1) << $urandom_range(NumStreams - 1);
    if (pick < 12) return NumStreams'($urandom);
    return '0;
  endfunction

  // Take one set at edge e
  function automatic void take_set(input longint unsigned e);
    window_c               w;
    int                    n;
    logic [NumStreams-1:0] raw;
    w   = open_window;
    n   = w.taken;
    raw = random_raw(n);
    w.raw.push_back(raw);
    w.slot.push_back(int'(slot_count % DelaySets));
    w.taken++;
    sets_taken++;
    occupancy++;
    for (int i = 0; i < LaneStreams; i++) begin
      imf_ifm_flag_t beat;
      beat         = '0;
      beat.valid   = 1'b1;
      beat.beat    = BeatW'(i);
      beat.first   = (n == 0);
      beat.index   = (n > 31) ? GuardW'(31) : GuardW'(n);
      beat.slot    = SlotW'(slot_count % DelaySets);
      beat.flag[0] = raw[i];
      beat.flag[1] = raw[i+LaneStreams];
      beat.mask    = w.cfg;
      flag_plan[e+FlagDelay+longint'(i)] = beat;
    end
    slot_count++;

    // Send the set 64 back out, or close the window
    if (n >= DelaySets) begin
      plan_output(w, n - DelaySets, e);
      w.out_next = n - DelaySets + 1;
      take_outputs++;
    end
    if (w.taken == w.target) close_window(e + TakeGap);
  endfunction

  // Close the open window, ready for its first tick at edge ready
  function automatic void close_window(input longint unsigned ready);
    open_window.closed = 1'b1;
    open_window.ready  = ready;
    waiting.push_back(open_window);
    open_window = null;
  endfunction

  // Decide the takes and ticks of edge e
  function automatic void schedule(input longint unsigned e);
    bit framing;

    // Close the open window by framing, with its first tick on this edge
    framing = 1'b0;
    if (e >= next_take && open_window != null && $urandom_range(999) < framing_rate) begin
      close_window(e);
      framing = 1'b1;
      framings++;
    end

    // Drain tick
    if (waiting.size() != 0 && e >= waiting[0].ready && e >= chain_ready) begin
      window_c w;
      w = waiting[0];
      plan_output(w, w.out_next, e);
      w.out_next++;
      ticks++;
      chain_ready = e + TakeGap;
      if (w.out_next == w.taken) begin
        void'(waiting.pop_front());
        windows_done++;
      end
    end

    // Take, unless the delay line or the window queue is full
    if (e >= next_take) begin
      bit may_take;
      if (open_window == null) begin
        may_take = (waiting.size() < MaxWaiting) && (framing || $urandom_range(99) >= idle_pct);
        if (may_take) open_window = new_window();
      end else begin
        may_take = 1'b1;
      end
      if (may_take && occupancy >= DelaySets && open_window.taken < DelaySets) begin
        may_take = 1'b0;
      end
      if (may_take) begin
        take_set(e);
        next_take = e + longint'($urandom_range(min_gap, max_gap));
      end
    end
    if (occupancy > DelaySets) fail($sformatf("%0d sets in the delay line", occupancy));
  endfunction

  // Check every output on every clock
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (dist_plan.exists(cycle + 1)) begin
        imf_ifm_dist_t want;
        want = dist_plan[cycle+1];
        dist_plan.delete(cycle + 1);
        if (dist_out !== want) begin
          fail($sformatf("edge %0d: dist masked %h distance %h, expected masked %h distance %h",
                         cycle + 1, dist_out.masked, dist_out.distance, want.masked, want.distance));
          if (dist_out.valid !== 1'b1 || dist_out.first !== want.first || dist_out.last !== want.last
              || dist_out.length !== want.length || dist_out.cfg !== want.cfg) begin
            fail("distance tags differ from the request");
          end
        end
        dists_checked++;
        masked_seen += $countones(want.masked);
        for (int s = 0; s < NumStreams; s++) begin
          near_seen += (want.distance[s] != '0 && want.distance[s] != DistNone);
        end
      end else if (dist_out !== '0) begin
        fail($sformatf("edge %0d: output %h with no request due", cycle + 1, dist_out));
      end
    end
  end

  // Run the schedule for a number of clocks, then drain unless told to stop
  task automatic run(input longint unsigned clocks, input bit drain = 1'b1);
    longint unsigned stop;
    stop = cycle + clocks;
    while (cycle < stop || (drain && (open_window != null || waiting.size() != 0
                                      || dist_plan.size() != 0))) begin
      longint unsigned e;
      e = cycle + 1;
      if (cycle >= stop) idle_pct = 100;
      schedule(e);
      flag = flag_plan.exists(e) ? flag_plan[e] : '0;
      op   = op_plan.exists(e) ? op_plan[e] : '0;
      flag_plan.delete(e);
      op_plan.delete(e);
      @(negedge clk);
    end
    flag = '0;
    op   = '0;
  endtask

  // Reset in the middle of the traffic, losing every window in flight
  // The history keeps its rows, and the slots start again from 0, so the
  // first sets after the reset land on rows full of old flags.
  task automatic reset_midway();
    $display("%s: reset at clock %0d with %0d windows waiting", test_name, cycle,
             waiting.size());
    rst_n = 1'b0;
    flag_plan.delete();
    op_plan.delete();
    dist_plan.delete();
    waiting.delete();
    open_window = null;
    occupancy   = 0;
    slot_count  = 0;
    chain_ready = 0;
    repeat (3) @(negedge clk);
    rst_n     = 1'b1;
    next_take = cycle + 1 + longint'($urandom_range(0, 20));
    resets++;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "mask_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors        = 0;
    dists_checked = 0;
    masked_seen   = 0;
    near_seen     = 0;
    ticks         = 0;
    take_outputs  = 0;
    windows_done  = 0;
    sets_taken    = 0;
    cycle         = 0;
    open_window   = null;
    chain_ready   = 0;
    next_take     = 0;
    occupancy     = 0;
    slot_count    = 0;
    flag          = '0;
    op            = '0;
    length_kind   = 2;
    guard_kind    = 0;
    min_gap       = 8;
    max_gap       = 14;
    idle_pct      = 10;
    framing_rate  = 0;
    framings      = 0;
    resets        = 0;

    // Reset
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "mask_short": begin
        $display("mask_short: windows of one to four sets at the fastest rate");
        length_kind = 0;
        max_gap     = 8;
        idle_pct    = 0;
        run(20000);
      end
      "mask_long": begin
        $display("mask_long: long windows with guards of 0 and 31");
        length_kind = 1;
        guard_kind  = 1;
        max_gap     = 9;
        run(40000);
      end
      "mask_random": begin
        $display("mask_random: mixed windows and settings, some closed by framing");
        framing_rate = 8;
        run(60000);
      end
      "mask_reset": begin
        $display("mask_reset: resets in the middle of long and short windows");
        framing_rate = 8;
        for (int round = 0; round < 6; round++) begin
          length_kind = round % 3;
          idle_pct    = (round % 3 == 0) ? 0 : 10;
          run(longint'($urandom_range(3000, 9000)), 1'b0);
          reset_midway();
        end
        idle_pct = 10;
        run(20000);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (20) @(negedge clk);

    $display("%s: %0d sets in %0d windows, %0d outputs (%0d by takes, %0d by ticks)", test_name,
             sets_taken, windows_done, dists_checked, take_outputs, ticks);
    $display("%s: %0d windows closed by framing", test_name, framings);
    $display("%s: %0d masked stream outputs, %0d with a distance of 1 to 31", test_name,
             masked_seen, near_seen);
    if (dists_checked == 0 || masked_seen == 0 || near_seen == 0) fail("too little was checked");
    if (test_name == "mask_reset" && resets == 0) fail("no reset was applied");
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "mask bench failed");
    end
    $finish;
  end

  // Stop a run that hangs
  initial begin
    wait (cycle > Watchdog);
    $display("TEST %s FAILED (watchdog at %0d clocks)", test_name, cycle);
    $fatal(1, "watchdog");
  end

endmodule
