// Interference controller unit testbench

`timescale 1ns / 1ps

module imf_ifm_ctrl_tb;
  import imf_ifm_pkg::*;

  localparam int ReportLimit = 30;
  localparam int Never = -1000000;
  localparam int Period = int'(SetPeriod);
  localparam int Line = int'(DelaySets);
  localparam int DrainEdges = 4000;

  // Stimulus of one edge
  typedef struct {
    bit valid;
    bit first;
    bit last;
    bit reset;
  } stim_t;

  // Set in the delay line
  typedef struct {
    int              window;
    int              number;
    int              slot;
    logic [SetW-1:0] data;
  } set_t;

  // Window as the model sees it
  typedef struct {
    int           length;
    bit           closed;
    int           ticks;
    int           first_tick;
    int           last_tick;
    imf_ifm_cfg_t cfg;
  } window_t;

  // Expected output request, beat, read and write
  typedef struct {
    int set_window;
    int number;
    int slot;
    bit last;
    int ahead;
    int length;
  } exp_op_t;

  typedef struct {
    int              window;
    int              number;
    int              slot;
    int              beat;
    logic [SetW-1:0] data;
  } exp_beat_t;

  typedef struct {
    int              slot;
    logic [SetW-1:0] data;
  } exp_access_t;

  typedef struct {
    int              take_edge;
    int              slot;
    logic [SetW-1:0] data;
  } pending_write_t;

  logic                        clk;
  logic                        rst_n;
  logic                        rx_valid;
  logic                        rx_first;
  logic                        rx_last;
  logic            [ SetW-1:0] rx_data;
  imf_ifm_cfg_t                cfg;
  logic                        ref_clear_taken;
  logic                        overrun;
  logic                        framing;
  imf_ifm_status_t             status;
  imf_ifm_beat_t               beat;
  imf_ifm_op_t                 op;
  logic                        ram_req;
  logic                        ram_we;
  logic            [SlotW-1:0] ram_addr;
  logic            [ SetW-1:0] ram_wdata;

  imf_ifm_ctrl u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .rx_valid_i       (rx_valid),
      .rx_first_i       (rx_first),
      .rx_last_i        (rx_last),
      .rx_data_i        (rx_data),
      .cfg_i            (cfg),
      .ref_clear_taken_o(ref_clear_taken),
      .overrun_o        (overrun),
      .framing_o        (framing),
      .status_o         (status),
      .beat_o           (beat),
      .op_o             (op),
      .ram_req_o        (ram_req),
      .ram_we_o         (ram_we),
      .ram_addr_o       (ram_addr),
      .ram_wdata_o      (ram_wdata)
  );

  initial clk = 1'b0;
  always #1.042 clk = ~clk;

  string                     test_name;
  int                        seed;
  int                        errors;

  stim_t                     stim           [   $];

  // Model state
  window_t                   windows        [int];
  int                        waiting        [   $];
  set_t                      line           [   $];
  bit                        open_window;
  bit                        refused;
  int                        current;
  int                        next_window;
  int                        last_take;
  int                        prev_last_tick;
  int                        taken_count;
  int                        cfg_due;
  bit                        exp_overrun;
  bit                        exp_framing;
  bit                        exp_ref_taken;
  exp_op_t                   exp_op         [int];
  exp_beat_t                 exp_beat       [int];
  exp_access_t               exp_read       [int];
  exp_access_t               exp_write      [int];
  logic           [SetW-1:0] exp_word       [int];
  pending_write_t            pending_writes [   $];

  // Plain RAM of the bench
  logic           [SetW-1:0] ram_q          [Line];
  logic           [SetW-1:0] ram_rdata;
  bit                        unread         [Line];

  // Counts for the summary
  int                        count_takes;
  int                        count_outputs;
  int                        count_ticks;
  int                        count_refusals;
  int                        count_overruns;
  int                        count_framings;
  int                        count_resets;
  int                        count_beats;
  int                        count_writes;
  int                        count_reads;
  int                        max_queue;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ReportLimit) $display("ERROR %0t: %s", $time, message);
  endfunction

  // Draw random settings
  function automatic imf_ifm_cfg_t random_cfg();
    logic [127:0] bits;
    bits = {$urandom, $urandom, $urandom, $urandom};
    return bits[$bits(imf_ifm_cfg_t)-1:0];
  endfunction

  function automatic int min_int(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max_int(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // Stimulus builders
  function automatic void put_set(input int at, input bit first, input bit last);
    while (stim.size() <= at) stim.push_back('{default: 0});
    stim[at].valid = 1'b1;
    stim[at].first = first;
    stim[at].last  = last;
  endfunction

  function automatic void put_reset(input int at, input int edges);
    while (stim.size() <= at + edges) stim.push_back('{default: 0});
    for (int i = 0; i < edges; i++) stim[at+i].reset = 1'b1;
  endfunction

  // Put a window of sets at a fixed spacing and return the edge after it
  function automatic int put_window(input int at, input int length, input int spacing,
                                    input bit close);
    for (int n = 0; n < length; n++) begin
      put_set(at + n * spacing, n == 0, close && (n == length - 1));
    end
    return at + (length - 1) * spacing;
  endfunction

  // Model
  function automatic void model_reset();
    windows.delete();
    waiting.delete();
    line.delete();
    open_window = 1'b0;
    refused = 1'b0;
    current = -1;
    last_take = Never;
    prev_last_tick = Never;
    taken_count = 0;
    cfg_due = -1;
    exp_overrun = 1'b0;
    exp_framing = 1'b0;
    exp_ref_taken = 1'b0;
    exp_op.delete();
    exp_beat.delete();
    exp_read.delete();
    exp_write.delete();
    exp_word.delete();
    pending_writes.delete();
    foreach (unread[i]) unread[i] = 1'b0;
  endfunction

  // Close a window and place its drain ticks on the chain
  function automatic void close_window(input int id, input int at, input bit by_last);
    int ready;
    ready = by_last ? at + Period : at;
    windows[id].closed = 1'b1;
    windows[id].ticks = min_int(windows[id].length, Line);
    windows[id].first_tick = max_int(ready, prev_last_tick + Period);
    windows[id].last_tick = windows[id].first_tick + Period * (windows[id].ticks - 1);
    prev_last_tick = windows[id].last_tick;
    waiting.push_back(id);
  endfunction

  // Send the oldest set out at edge u
  function automatic void send_out(input int u, input int id, input bit last, input int ahead);
    set_t out;
    if (line.size() == 0) begin
      fail($sformatf("model: output at edge %0d with an empty delay line", u));
      return;
    end
    out = line.pop_front();
    if (out.window != id) begin
      fail($sformatf(
           "model: output at edge %0d of window %0d finds window %0d oldest", u, id, out.window));
    end
    if (exp_op.exists(u + 1)) fail($sformatf("model: two outputs at edge %0d", u));
    exp_op[u+1] = '{
        set_window: out.window,
        number: out.number,
        slot: out.slot,
        last: last,
        ahead: ahead,
        length: min_int(windows[out.window].length, 65535)
    };
    exp_read[u+1] = '{slot: out.slot, data: out.data};
    for (int e = u + 2; e <= u + 9; e++) exp_word[e] = out.data;
    count_outputs++;
  endfunction

  // Apply the take rules and the drain chain at edge e
  function automatic void model_edge(input int e, input stim_t in, input logic [SetW-1:0] data,
                                     input imf_ifm_cfg_t cfg_now);
    bit take;
    bit tick_seen;
    int number;
    int count;

    if (cfg_due >= 0) begin
      windows[cfg_due].cfg = cfg_now;
      cfg_due = -1;
    end
    exp_overrun = 1'b0;
    exp_framing = 1'b0;
    exp_ref_taken = 1'b0;
    take = 1'b0;
    number = 0;

    if (in.valid) begin
      if (e < last_take + Period) begin
        exp_overrun = 1'b1;
      end else if (in.first) begin
        if (open_window) begin
          close_window(current, e, 1'b0);
          open_window = 1'b0;
          exp_framing = 1'b1;
        end
        count = 0;
        foreach (waiting[i]) if (windows[waiting[i]].last_tick > e) count++;
        if (count >= int'(QueueDepth)) begin
          exp_overrun = 1'b1;
          refused = !in.last;
          count_refusals++;
        end else begin
          current = next_window++;
          windows[current] = '{default: 0};
          open_window = 1'b1;
          refused = 1'b0;
          take = 1'b1;
          cfg_due = current;
          exp_ref_taken = 1'b1;
        end
      end else if (open_window) begin
        take   = 1'b1;
        number = windows[current].length;
      end else if (refused) begin
        if (in.last) refused = 1'b0;
      end else begin
        exp_framing = 1'b1;
      end
    end

    // Drain tick
    tick_seen = 1'b0;
    foreach (waiting[i]) begin
      window_t w;
      w = windows[waiting[i]];
      if (e >= w.first_tick && e <= w.last_tick && ((e - w.first_tick) % Period) == 0) begin
        if (tick_seen) fail($sformatf("model: two ticks at edge %0d", e));
        tick_seen = 1'b1;
        send_out(e, waiting[i], e == w.last_tick, min_int(31, (w.last_tick - e) / Period));
        count_ticks++;
      end
    end

    // Take, and the output of set n - 64
    if (take) begin
      set_t in_set;
      in_set = '{window: current, number: number, slot: taken_count % Line, data: data};
      taken_count++;
      last_take = e;
      windows[current].length++;
      line.push_back(in_set);
      count_takes++;
      if (number >= Line) begin
        if (tick_seen) fail($sformatf("model: take output and tick at edge %0d", e));
        send_out(e, current, 1'b0, 31);
        if (exp_op[e+1].number != number - Line) begin
          fail($sformatf("model: take of set %0d sends set %0d", number, exp_op[e+1].number));
        end
      end
      for (int i = 0; i < LaneStreams; i++) begin
        exp_beat[e+2+i] = '{
            window: current,
            number: number,
            slot: in_set.slot,
            beat: i,
            data: data
        };
      end
      pending_writes.push_back('{take_edge: e, slot: in_set.slot, data: data});
      if (in.last) begin
        close_window(current, e, 1'b1);
        open_window = 1'b0;
      end
    end
    if (line.size() > Line) fail($sformatf("model: %0d sets in the delay line", line.size()));

    // Place the write of the set taken one edge ago
    while (pending_writes.size() > 0 && pending_writes[0].take_edge <= e - 1) begin
      pending_write_t w;
      int at;
      w  = pending_writes.pop_front();
      at = exp_read.exists(w.take_edge + 2) ? w.take_edge + 3 : w.take_edge + 2;
      if (exp_read.exists(at))
        fail($sformatf("model: write of edge %0d meets a read", w.take_edge));
      exp_write[at] = '{slot: w.slot, data: w.data};
    end

    // Retire drained windows
    for (int i = waiting.size() - 1; i >= 0; i--) begin
      if (windows[waiting[i]].last_tick <= e) waiting.delete(i);
    end
    if (waiting.size() > max_queue) max_queue = waiting.size();
    if (exp_overrun) count_overruns++;
    if (exp_framing) count_framings++;
  endfunction

  // Checks of the outputs at edge e
  function automatic void check_outputs(input int e);
    imf_ifm_cfg_t wcfg;
    imf_ifm_beat_t want_beat;
    logic [SetW-1:0] data;

    if ($isunknown(
            {op, beat, status, ref_clear_taken, overrun, framing, ram_req, ram_we, ram_addr}
        ))
      fail($sformatf("unknown output at edge %0d", e));

    // Events and status
    if (overrun !== exp_overrun)
      fail($sformatf("overrun %b at edge %0d, expected %b", overrun, e, exp_overrun));
    if (framing !== exp_framing)
      fail($sformatf("framing %b at edge %0d, expected %b", framing, e, exp_framing));
    if (ref_clear_taken !== exp_ref_taken)
      fail($sformatf(
           "ref_clear_taken %b at edge %0d, expected %b", ref_clear_taken, e, exp_ref_taken));
    if (status.open !== open_window || status.refused !== refused ||
        int'(status.queue) != waiting.size())
      fail($sformatf(
           "status open %b refused %b queue %0d at edge %0d, expected %b %b %0d",
           status.open,
           status.refused,
           status.queue,
           e,
           open_window,
           refused,
           waiting.size()
           ));

    // Output request
    if (exp_op.exists(e)) begin
      exp_op_t x;
      x = exp_op[e];
      wcfg = windows[x.set_window].cfg;
      if (!op.valid || int'(op.slot) != x.slot || op.first !== (x.number == 0) ||
          op.last !== x.last || int'(op.ahead) != x.ahead || op.cfg !== wcfg.out ||
          (x.last && int'(op.length) != x.length))
        fail($sformatf(
             "op at edge %0d: valid %b slot %0d first %b last %b ahead %0d length %0d, expected window %0d set %0d slot %0d last %b ahead %0d length %0d",
             e,
             op.valid,
             op.slot,
             op.first,
             op.last,
             op.ahead,
             op.length,
             x.set_window,
             x.number,
             x.slot,
             x.last,
             x.ahead,
             x.length
             ));
      exp_op.delete(e);
    end else if (op.valid) begin
      fail($sformatf("op at edge %0d, none expected", e));
    end

    // Lane beat
    if (exp_beat.exists(e)) begin
      exp_beat_t x;
      x = exp_beat[e];
      wcfg = windows[x.window].cfg;
      want_beat = '0;
      want_beat.valid = 1'b1;
      want_beat.beat = BeatW'(x.beat);
      want_beat.first = (x.number == 0);
      want_beat.index = GuardW'(min_int(x.number, 31));
      want_beat.slot = SlotW'(x.slot);
      want_beat.sample[0] = x.data[x.beat*SampleW+:SampleW];
      want_beat.sample[1] = x.data[(LaneStreams+x.beat)*SampleW+:SampleW];
      want_beat.det = wcfg.det;
      want_beat.det.ref_clear = (x.number == 0) && wcfg.det.ref_clear;
      want_beat.mask = wcfg.mask;
      if (beat !== want_beat)
        fail($sformatf(
             "beat at edge %0d: %h, expected %h (window %0d set %0d beat %0d)",
             e,
             beat,
             want_beat,
             x.window,
             x.number,
             x.beat
             ));
      exp_beat.delete(e);
      count_beats++;
    end else if (beat.valid) begin
      fail($sformatf("beat at edge %0d, none expected", e));
    end

    // Word on the RAM output
    if (exp_word.exists(e)) begin
      if (ram_rdata !== exp_word[e])
        fail($sformatf("RAM word at edge %0d is not the set sent out", e));
      exp_word.delete(e);
    end

    // RAM access sampled at edge e
    if (ram_req && ram_we) begin
      if (unread[ram_addr])
        fail($sformatf("write of slot %0d at edge %0d before its read", ram_addr, e));
      if (!exp_write.exists(
              e
          ) || int'(ram_addr) != exp_write[e].slot || ram_wdata !== exp_write[e].data)
        fail($sformatf("write of slot %0d at edge %0d not expected here", ram_addr, e));
      ram_q[ram_addr]  = ram_wdata;
      unread[ram_addr] = 1'b1;
      count_writes++;
    end else if (ram_req) begin
      if (!unread[ram_addr])
        fail($sformatf("read of slot %0d at edge %0d holds no unread set", ram_addr, e));
      if (!exp_read.exists(e) || int'(ram_addr) != exp_read[e].slot)
        fail($sformatf("read of slot %0d at edge %0d not expected here", ram_addr, e));
      else if (ram_q[ram_addr] !== exp_read[e].data)
        fail($sformatf(
             "read of slot %0d at edge %0d finds a word other than the set sent out", ram_addr, e));
      ram_rdata = ram_q[ram_addr];
      unread[ram_addr] = 1'b0;
      count_reads++;
    end
    if (exp_write.exists(e) && !(ram_req && ram_we))
      fail($sformatf("no write at edge %0d, expected slot %0d", e, exp_write[e].slot));
    if (exp_read.exists(e) && !(ram_req && !ram_we))
      fail($sformatf("no read at edge %0d, expected slot %0d", e, exp_read[e].slot));
    exp_write.delete(e);
    exp_read.delete(e);
  endfunction

  // Scenarios
  task automatic build_spacing(input int spacing);
    int at;
    int lengths[] = '{1, 2, 63, 64, 65, 100, 200, 64, 1, 130, 3, 70, 1, 1, 66};
    at = 4;
    foreach (lengths[i]) at = put_window(at, lengths[i], spacing, 1'b1) + spacing;
  endtask

  // One-set windows behind a long window, up to the refusal and past it
  task automatic build_queue(input int long_length);
    int at;
    at = put_window(4, long_length, Period, 1'b1) + Period;
    for (int i = 0; i < 24; i++) begin
      put_set(at, 1'b1, 1'b1);
      at += Period;
    end
    // A refused window of several sets, with a stray set after it
    at = put_window(at + 600, 80, Period, 1'b1) + Period;
    for (int i = 0; i < 4; i++) begin
      put_set(at, 1'b1, 1'b1);
      at += Period;
    end
    at = put_window(at, 5, Period, 1'b1) + Period;
    put_set(at, 1'b0, 1'b0);
    at += 3 * Period;
    // A refused window cut short by rx_first
    at = put_window(at + 600, 90, Period, 1'b1) + Period;
    for (int i = 0; i < 4; i++) begin
      put_set(at, 1'b1, 1'b1);
      at += Period;
    end
    put_set(at, 1'b1, 1'b0);
    put_set(at + Period, 1'b0, 1'b0);
    at = put_window(at + 2 * Period, 6, Period, 1'b1) + Period;
    at = put_window(at + 2000, 3, Period, 1'b1) + Period;
  endtask

  // Windows closed by framing
  task automatic build_framing();
    int at;
    // Full delay line at the fastest rate, rx_first 8 clocks after the last set
    at = put_window(4, 150, Period, 1'b0) + Period;
    at = put_window(at, 80, Period, 1'b1) + Period;
    // rx_first 40 clocks after the last set of a full line
    at = put_window(at + 5 * Period, 100, Period, 1'b0) + 5 * Period;
    at = put_window(at, 70, Period, 1'b0) + Period;
    // A one-set window on the framing close
    put_set(at, 1'b1, 1'b1);
    at += Period;
    // Short windows closed by framing while earlier ones drain
    at = put_window(at, 3, Period, 1'b0) + Period;
    at = put_window(at, 1, Period, 1'b0) + Period;
    at = put_window(at, 2, 12, 1'b0) + 12;
    at = put_window(at, 64, Period, 1'b0) + Period;
    at = put_window(at, 65, Period, 1'b1) + Period;
    // Stray sets outside a window
    put_set(at + 20, 1'b0, 1'b0);
    put_set(at + 40, 1'b0, 1'b1);
    at = put_window(at + 60, 4, 9, 1'b1);
  endtask

  // Random windows, spacing, marks and early sets
  function automatic int build_random(input int windows_wanted, input bit with_resets);
    int at;
    at = stim.size() + Period;
    for (int w = 0; w < windows_wanted; w++) begin
      int length;
      int spacing_mode;
      int pick;
      bit close;
      pick = $urandom_range(99);
      if (pick < 30) length = $urandom_range(1, 3);
      else if (pick < 70) length = $urandom_range(4, 70);
      else length = $urandom_range(60, 200);
      spacing_mode = $urandom_range(2);
      close = ($urandom_range(9) != 0);
      for (int n = 0; n < length; n++) begin
        int spacing;
        put_set(at, n == 0, close && (n == length - 1));
        case (spacing_mode)
          0: spacing = Period;
          1: spacing = 12;
          default: spacing = $urandom_range(Period, 2 * Period);
        endcase
        // Early set with random marks
        if ($urandom_range(39) == 0) begin
          put_set(at + $urandom_range(1, Period - 1), $urandom_range(3) == 0, $urandom_range(3
                  ) == 0);
        end
        at += spacing;
      end
      // Stray sets and the gap to the next window
      if ($urandom_range(9) == 0) begin
        put_set(at + $urandom_range(0, 4), 1'b0, 1'($urandom_range(1)));
        at += Period;
      end
      pick = $urandom_range(9);
      if (pick < 5) at += 0;
      else if (pick < 8) at += $urandom_range(1, 100);
      else at += $urandom_range(100, 900);
      if (with_resets && $urandom_range(7) == 0) begin
        put_reset(max_int(4, at - int'($urandom_range(0, 300))), $urandom_range(1, 4));
      end
    end
    return at;
  endfunction

  // Resets in mid-window and in mid-drain
  task automatic build_reset();
    int at;
    at = put_window(4, 100, Period, 1'b1);
    put_reset(4 + 50 * Period + 3, 2);
    at = put_window(at + 40, 120, Period, 1'b1) + Period;
    put_reset(at + 100, 3);
    at = put_window(at + 300, 90, 12, 1'b1) + Period;
    for (int i = 0; i < 6; i++) begin
      put_set(at, 1'b1, 1'b1);
      at += Period;
    end
    put_reset(at + 5, 1);
    at = put_window(at + 40, 70, Period, 1'b0) + Period;
    put_reset(at + 1, 1);
    void'(put_window(at + 2, 10, Period, 1'b1));
  endtask

  // Close whatever is open, then one long and one single-set window
  function automatic void build_tail(input int at);
    at = put_window(at + 200, 66, Period, 1'b1) + Period;
    put_set(at, 1'b1, 1'b1);
  endfunction

  // Run the stimulus and check every edge
  task automatic run();
    int total;
    bit ref_pending;
    bit clear_pending;
    logic [SetW-1:0] data;

    total = stim.size() + DrainEdges;
    while (stim.size() < total) stim.push_back('{default: 0});
    for (int i = 0; i < 4; i++) stim[i].reset = 1'b1;

    ref_pending = 1'b0;
    clear_pending = 1'b0;
    cfg = random_cfg();
    model_reset();
    foreach (ram_q[i]) begin
      for (int w = 0; w < SetW / 32; w++) ram_q[i][w*32+:32] = $urandom;
    end
    ram_rdata = '0;

    for (int e = 0; e < total; e++) begin
      @(negedge clk);
      if (rst_n) check_outputs(e);

      // Settings and the pending ref_clear of the register block
      if (clear_pending) ref_pending = 1'b0;
      clear_pending = rst_n && ref_clear_taken;
      // Change the settings often at the edge after a set 0, as a write that
      // completes with the take does
      if ($urandom_range(19) == 0) cfg = random_cfg();
      if (e > 0 && stim[e-1].first && $urandom_range(1) == 1) cfg = random_cfg();
      if ($urandom_range(29) == 0) ref_pending = 1'b1;
      cfg.det.ref_clear = ref_pending;

      // Inputs of edge e
      if (stim[e].reset) begin
        if (rst_n) count_resets++;
        rst_n = 1'b0;
        ref_pending = 1'b0;
        clear_pending = 1'b0;
        model_reset();
      end else begin
        rst_n = 1'b1;
      end
      for (int w = 0; w < SetW / 32; w++) data[w*32+:32] = $urandom;
      rx_valid = stim[e].valid;
      rx_first = stim[e].valid ? stim[e].first : 1'($urandom_range(1));
      rx_last  = stim[e].valid ? stim[e].last : 1'($urandom_range(1));
      rx_data  = data;
      if (rst_n) model_edge(e, stim[e], data, cfg);
    end
    @(negedge clk);

    foreach (line[i]) begin
      if (!open_window || line[i].window != current)
        fail($sformatf(
             "set %0d of window %0d never left the delay line", line[i].number, line[i].window));
    end
    if (waiting.size() != 0) fail($sformatf("%0d windows still wait at the end", waiting.size()));
    if (exp_op.size() + exp_beat.size() + exp_read.size() + exp_write.size() != 0)
      fail("expected events left at the end");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ifm_ctrl_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    count_takes = 0;
    count_outputs = 0;
    count_ticks = 0;
    count_refusals = 0;
    count_overruns = 0;
    count_framings = 0;
    count_resets = 0;
    count_beats = 0;
    count_writes = 0;
    count_reads = 0;
    max_queue = 0;
    next_window = 0;
    rst_n = 1'b0;
    rx_valid = 1'b0;
    rx_first = 1'b0;
    rx_last = 1'b0;
    rx_data = '0;
    cfg = '0;

    $display("ifm_ctrl: test %s, seed %0d", test_name, seed);
    case (test_name)
      "ifm_ctrl_spacing8": build_spacing(Period);
      "ifm_ctrl_spacing12": build_spacing(12);
      "ifm_ctrl_queue": build_queue(100);
      "ifm_ctrl_framing": build_framing();
      "ifm_ctrl_random": build_tail(build_random(150, 1'b0));
      "ifm_ctrl_reset": begin
        build_reset();
        build_tail(build_random(60, 1'b1));
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("ifm_ctrl: %0d edges of stimulus", stim.size());

    run();

    $display(
        "ifm_ctrl: %0d takes, %0d outputs (%0d ticks), %0d beats, %0d writes, %0d reads checked",
        count_takes, count_outputs, count_ticks, count_beats, count_writes, count_reads);
    $display(
        "ifm_ctrl: %0d refusals, %0d overrun and %0d framing events, %0d resets, queue up to %0d",
        count_refusals, count_overruns, count_framings, count_resets, max_queue);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "controller bench failed");
    end
    $finish;
  end

endmodule
