// Interference block reference model

package imf_ifm_model_pkg;
  import imf_ifm_pkg::*;

  // Signed copies of the timing words, so that sums with Never stay signed
  localparam int RefLevelWords = NumStreams;
  localparam longint TakeGap = SetPeriod;
  localparam longint OutDelay = Latency;
  localparam int WindowDelay = DelaySets;
  localparam int Queue = QueueDepth;
  localparam longint InputFlagDelay = 1;
  localparam longint ClipFlagFirst = 1;
  localparam longint ClipFlagLast = 17;
  localparam longint SnapshotLead = 1;
  localparam longint RefSettle = 32;
  localparam int CountMax = (1 << MaskCountW) - 1;
  localparam int LengthMax = (1 << WinLenW) - 1;
  localparam longint unsigned CounterMax = 64'hFFFF_FFFF;
  localparam longint Never = -(64'sd1 << 40);

  // Pins of one rising edge, as the block samples them
  typedef struct packed {
    logic                sel;
    logic                enable;
    logic                write;
    logic [IfmAddrW-1:0] addr;
    logic [IfmDataW-1:0] wdata;
    logic [3:0]          strb;
  } imf_ifm_bus_pins_t;

  typedef struct packed {
    logic            valid;
    logic            first;
    logic            last;
    logic [SetW-1:0] data;
  } imf_ifm_rx_pins_t;

  // Expected output set
  typedef struct {
    longint                edge_no;
    longint                take_edge;
    logic [SetW-1:0]       data;
    logic [NumStreams-1:0] mask;
    bit                    first;
    bit                    last;
    bit                    interfered;
    bit                    unrepairable;
    int                    window;
    int                    index;
  } imf_ifm_out_t;

  // Expected response of one bus access
  typedef struct {
    bit                  write;
    longint              setup;
    logic [IfmAddrW-1:0] addr;
    logic [IfmDataW-1:0] wdata;
    logic [3:0]          strb;
    logic [IfmDataW-1:0] rdata;
    logic [IfmDataW-1:0] care;
    bit                  err;
  } imf_ifm_bus_pred_t;

  // Window snapshot waiting for its copy edge
  typedef struct {
    longint                  edge_no;
    imf_ifm_snapshot_t       snapshot;
  } imf_ifm_copy_t;

  // Raised-cosine weight table entry i, rounded half up
  function automatic int unsigned taper_weight(int unsigned i);
    real value;
    value = 32768.0 * (1.0 - $cos(3.14159265358979323846 * real'(i) / 32.0)) / 2.0;
    return int'($floor(value + 0.5));
  endfunction

  // Repaired sample
  function automatic logic [SampleW-1:0] repair_sample(logic [SampleW-1:0] x, int unsigned w);
    longint product;
    product = longint'($signed(x)) * longint'(w) + 64'sd16384;
    return SampleW'(product >>> 15);
  endfunction

  // One sticky flag whose set edge may be known only within a range
  class imf_ifm_flag_model;
    bit     set_sure;
    bit     maybe;
    longint last_clear;
    longint pend_early[$];
    longint pend_late[$];

    function new();
      clear_all();
    endfunction

    function void clear_all();
      set_sure = 0;
      maybe = 0;
      last_clear = Never;
      pend_early.delete();
      pend_late.delete();
    endfunction

    function void raise(longint early, longint late);
      pend_early.push_back(early);
      pend_late.push_back(late);
    endfunction

    function void clear_at(longint at);
      set_sure = 0;
      maybe = 0;
      last_clear = at;
    endfunction

    // Settle every event that can no longer move past edge at
    function void settle(longint at);
      for (int i = pend_early.size() - 1; i >= 0; i--) begin
        if (pend_late[i] < last_clear) begin
          pend_early.delete(i);
          pend_late.delete(i);
        end else if (pend_late[i] <= at) begin
          if (pend_early[i] >= last_clear) set_sure = 1;
          else maybe = 1;
          pend_early.delete(i);
          pend_late.delete(i);
        end
      end
    endfunction

    // Value after edge at: 1, 0, or unknown when known is clear
    function void value(longint at, output bit flag, output bit known);
      bit could;
      could = maybe;
      foreach (pend_early[i]) if (pend_early[i] <= at) could = 1;
      flag  = set_sure;
      known = set_sure || !could;
    endfunction
  endclass

  // One ADC window as the model keeps it
  class imf_ifm_window;
    int                    id;
    imf_ifm_cfg_t          cfg;
    int                    length;
    bit                    closed;
    longint                close_edge;
    longint                next_tick;
    int                    ticks_left;
    int                    sent;
    logic [SetW-1:0]       stored     [$];
    longint                take_edge  [$];
    logic [NumStreams-1:0] raw        [$];
    logic [NumStreams-1:0] flagged    [$];
    logic [NumStreams-1:0] widened    [$];
    logic [SetW-1:0]       previous;
    int unsigned           count      [NumStreams];

    function new(int id_in, imf_ifm_cfg_t cfg_in);
      id = id_in;
      cfg = cfg_in;
      length = 0;
      closed = 0;
      sent = 0;
      ticks_left = 0;
      foreach (count[s]) count[s] = 0;
    endfunction

    // Widened mask of set j, once the flags of its guard span are known
    function logic [NumStreams-1:0] mask_of(int j);
      while (widened.size() <= j) begin
        int n = widened.size();
        int low = n - int'(cfg.mask.guard_post);
        int high = n + int'(cfg.mask.guard_pre);
        logic [NumStreams-1:0] acc = '0;
        if (low < 0) low = 0;
        if (high > length - 1) high = length - 1;
        if (!closed && n + int'(cfg.mask.guard_pre) > length - 1)
          $fatal(1, "model: mask of set %0d needed before its guard span was taken", n);
        for (int i = low; i <= high; i++) acc |= flagged[i];
        widened.push_back(acc);
      end
      return widened[j];
    endfunction
  endclass

  class imf_ifm_model;
    // Registers
    logic [3:0]            ctrl;
    bit                    ref_clear_pending;
    logic [FloorW-1:0]     floor_q;
    logic [KW-1:0]         k_q;
    logic [ShiftW-1:0]     shift_q;
    logic [ClipW-1:0]      clip_q;
    logic [VoteW-1:0]      vote_q;
    logic [GuardW-1:0]     guard_pre_q;
    logic [GuardW-1:0]     guard_post_q;
    logic [TaperW-1:0]     taper_q;
    logic [MaskCountW-1:0] max_masked_q;
    logic [IfmNumFlags-1:0] irq_en;
    imf_ifm_snapshot_t     snapshot;
    longint unsigned       cnt_windows;
    longint unsigned       cnt_interfered;
    longint unsigned       cnt_unrepairable;
    imf_ifm_flag_model     flags[IfmNumFlags];

    // Window state
    longint                ref_level[NumStreams];
    bit                    open;
    bit                    dropping;
    longint                last_take;
    longint                last_ref_touch;
    longint                chain_end;
    imf_ifm_window         current;
    imf_ifm_window         waiting[$];
    int                    next_id;
    imf_ifm_copy_t         copies[$];
    int unsigned           weight[TaperEntries];

    // Expected outputs and bus responses
    imf_ifm_out_t          expected[$];
    imf_ifm_bus_pred_t     bus_active;
    bit                    bus_busy;
    imf_ifm_bus_pred_t     bus_done;
    bit                    bus_done_valid;
    bit                    irq_expect[2];
    bit                    irq_known[2];
    longint                now;

    // Statistics
    longint                sets_taken;
    longint                sets_sent;
    longint                windows_opened;
    longint                windows_done;
    longint                windows_refused;
    longint                overruns;
    longint                framings;
    bit                    trace;

    function new();
      foreach (flags[i]) flags[i] = new();
      foreach (weight[i]) weight[i] = taper_weight(i);
      trace = 0;
      sets_taken = 0;
      sets_sent = 0;
      windows_opened = 0;
      windows_done = 0;
      windows_refused = 0;
      overruns = 0;
      framings = 0;
      next_id = 0;
      reset();
    endfunction

    // Reset: registers to their reset values, windows and pending outputs lost
    function void reset();
      ctrl = '0;
      ref_clear_pending = 0;
      floor_q = FloorReset;
      k_q = KReset;
      shift_q = ShiftReset;
      clip_q = ClipReset;
      vote_q = VoteReset;
      guard_pre_q = GuardPreReset;
      guard_post_q = GuardPostReset;
      taper_q = TaperReset;
      max_masked_q = MaxMaskedReset;
      irq_en = '0;
      snapshot = '0;
      cnt_windows = 0;
      cnt_interfered = 0;
      cnt_unrepairable = 0;
      foreach (flags[i]) flags[i].clear_all();
      foreach (ref_level[s]) ref_level[s] = 0;
      open = 0;
      dropping = 0;
      last_take = Never;
      last_ref_touch = Never;
      chain_end = Never;
      current = null;
      waiting.delete();
      copies.delete();
      expected.delete();
      bus_busy = 0;
      bus_done_valid = 0;
      irq_expect = '{0, 0};
      irq_known = '{1, 1};
    endfunction

    // Settings of a window as sampled at its set 0
    function imf_ifm_cfg_t settings();
      imf_ifm_cfg_t cfg;
      cfg.det.detect_en = ctrl[0];
      cfg.out.repair_en = ctrl[1];
      cfg.mask.per_stream_en = ctrl[2];
      cfg.mask.joint_en = ctrl[3];
      cfg.det.ref_clear = ref_clear_pending;
      cfg.det.floor = floor_q;
      cfg.det.k = k_q;
      cfg.det.shift = shift_q;
      cfg.det.clip = clip_q;
      cfg.mask.vote = vote_q;
      cfg.mask.guard_pre = guard_pre_q;
      cfg.mask.guard_post = guard_post_q;
      cfg.out.taper = taper_q;
      cfg.out.max_masked = max_masked_q;
      return cfg;
    endfunction

    function int waiting_count();
      return waiting.size();
    endfunction

    function bit drained();
      return waiting.size() == 0 && expected.size() == 0 && copies.size() == 0;
    endfunction

    // Register map
    function bit mapped(logic [IfmAddrW-1:0] addr);
      logic [IfmAddrW-1:0] word = {addr[IfmAddrW-1:2], 2'b00};
      if (word <= IfmRegMaxMasked) return 1;
      if (word >= IfmRegWinStatus && word <= IfmRegCntUnrepairable) return 1;
      if (int'(word) >= int'(IfmWinCount) && int'(word) < int'(IfmWinCount) + 4 * IfmWinCountWords)
        return 1;
      if (int'(word) >= int'(IfmWinRefLevel) && int'(word) < int'(IfmWinRefLevel) + 4 * RefLevelWords)
        return 1;
      return 0;
    endfunction

    function bit writable(logic [IfmAddrW-1:0] addr);
      logic [IfmAddrW-1:0] word = {addr[IfmAddrW-1:2], 2'b00};
      return word inside {IfmRegCtrl, IfmRegFlags, IfmRegIrqEn, IfmRegThresh, IfmRegClip,
                          IfmRegMask, IfmRegMaxMasked};
    endfunction

    // Register value after the current edge, with the bits that must match
    function void read_reg(logic [IfmAddrW-1:0] addr, output logic [IfmDataW-1:0] data,
                           output logic [IfmDataW-1:0] care);
      logic [IfmAddrW-1:0] word = {addr[IfmAddrW-1:2], 2'b00};
      data = '0;
      care = '1;
      if (word == IfmRegId) data = IfmIdValue;
      else if (word == IfmRegCtrl) data = {22'd0, 1'b0, ref_clear_pending, 4'd0, ctrl};
      else if (word == IfmRegStatus) data = {27'd0, 3'(waiting.size()), dropping, open};
      else if (word == IfmRegFlags) begin
        for (int i = 0; i < IfmNumFlags; i++) begin
          bit flag, known;
          flags[i].value(now, flag, known);
          data[i] = flag;
          if (!known) care[i] = 1'b0;
        end
      end else if (word == IfmRegIrqEn) data = {27'd0, irq_en};
      else if (word == IfmRegThresh) data = {4'd0, shift_q, k_q, floor_q};
      else if (word == IfmRegClip) data = {16'd0, clip_q};
      else if (word == IfmRegMask)
        data = {5'd0, taper_q, 3'd0, guard_post_q, 3'd0, guard_pre_q, 3'd0, vote_q};
      else if (word == IfmRegMaxMasked) data = {19'd0, max_masked_q};
      else if (word == IfmRegWinStatus)
        data = {snapshot.seq, 6'd0, snapshot.unrepairable, snapshot.interfered, snapshot.length};
      else if (word == IfmRegCntWindows) data = cnt_windows[31:0];
      else if (word == IfmRegCntInterfered) data = cnt_interfered[31:0];
      else if (word == IfmRegCntUnrepairable) data = cnt_unrepairable[31:0];
      else if (word >= IfmWinCount && word < IfmWinCount + 4 * IfmWinCountWords) begin
        int i = int'(word - IfmWinCount) / 4;
        data = {3'd0, snapshot.count[2*i+1], 3'd0, snapshot.count[2*i]};
      end else if (int'(word) >= int'(IfmWinRefLevel) &&
                   int'(word) < int'(IfmWinRefLevel) + 4 * RefLevelWords) begin
        int s = (int'(word) - int'(IfmWinRefLevel)) / 4;
        data = IfmDataW'(ref_level[s] >> RefReadLsb);
        if (now - last_ref_touch < RefSettle) care = '0;
      end
    endfunction

    // Register value a write would leave, merged byte by byte
    function logic [IfmDataW-1:0] merge(logic [IfmAddrW-1:0] addr, logic [IfmDataW-1:0] wdata,
                                        logic [3:0] strb);
      logic [IfmDataW-1:0] old, merged, care;
      read_reg(addr, old, care);
      for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
      return merged;
    endfunction

    // Write refused by the register map or the range checks
    function bit write_refused(logic [IfmAddrW-1:0] addr, logic [IfmDataW-1:0] wdata,
                               logic [3:0] strb);
      logic [IfmAddrW-1:0] word = {addr[IfmAddrW-1:2], 2'b00};
      logic [IfmDataW-1:0] merged;
      if (!mapped(addr) || !writable(addr)) return 1;
      merged = merge(addr, wdata, strb);
      if (word == IfmRegThresh && merged[27:24] == 0) return 1;
      if (word == IfmRegMask && (merged[4:0] == 0 || merged[4:0] > 16 || merged[26:24] > 6))
        return 1;
      return 0;
    endfunction

    // Completing write at edge now; returns the error bit
    function bit write_reg(logic [IfmAddrW-1:0] addr, logic [IfmDataW-1:0] wdata,
                           logic [3:0] strb, output bit cnt_clear);
      logic [IfmAddrW-1:0] word = {addr[IfmAddrW-1:2], 2'b00};
      logic [IfmDataW-1:0] merged;
      cnt_clear = 0;
      if (write_refused(addr, wdata, strb)) return 1;
      merged = merge(addr, wdata, strb);
      case (word)
        IfmRegCtrl: begin
          if (strb[0]) ctrl = wdata[3:0];
          if (strb[1] && wdata[8]) ref_clear_pending = 1;
          if (strb[1] && wdata[9]) cnt_clear = 1;
        end
        IfmRegFlags: begin
          if (strb[0])
            for (int i = 0; i < IfmNumFlags; i++) if (wdata[i]) flags[i].clear_at(now);
        end
        IfmRegIrqEn: irq_en = merged[IfmNumFlags-1:0];
        IfmRegThresh: begin
          floor_q = merged[15:0];
          k_q = merged[23:16];
          shift_q = merged[27:24];
        end
        IfmRegClip: clip_q = merged[15:0];
        IfmRegMask: begin
          vote_q = merged[4:0];
          guard_pre_q = merged[12:8];
          guard_post_q = merged[20:16];
          taper_q = merged[26:24];
        end
        IfmRegMaxMasked: max_masked_q = merged[12:0];
        default: ;
      endcase
      return 0;
    endfunction

    // Output of set n of window w, sent at edge u
    function void send(imf_ifm_window w, longint u);
      imf_ifm_out_t out;
      int n = w.sent;
      logic [NumStreams-1:0] mask;
      int unsigned length_l;
      length_l = 0;
      if (w.cfg.out.taper != 0) length_l = 1 << (w.cfg.out.taper - 1);
      mask = w.mask_of(n);
      out.edge_no = u + OutDelay;
      out.take_edge = w.take_edge.pop_front();
      out.mask = mask;
      out.first = (n == 0);
      out.last = w.closed && (n == w.length - 1);
      out.window = w.id;
      out.index = n;
      out.data = w.stored.pop_front();
      for (int s = 0; s < NumStreams; s++) begin
        int unsigned wt = 32768;
        if (mask[s]) wt = 0;
        else begin
          for (int d = 1; d < int'(length_l); d++) begin
            bit near = 0;
            if (n - d >= 0) near |= w.mask_of(n - d)[s];
            if (n + d <= w.length - 1 && (w.closed || n + d + int'(w.cfg.mask.guard_pre) < w.length))
              near |= w.mask_of(n + d)[s];
            if (near) begin
              wt = weight[d * 32 / int'(length_l)];
              break;
            end
          end
        end
        if (w.cfg.out.repair_en) out.data[SampleW*s+:SampleW] = repair_sample(out.data[SampleW*s+:SampleW], wt);
        if (mask[s] && w.count[s] < CountMax) w.count[s]++;
      end
      out.interfered = 0;
      out.unrepairable = 0;
      if (out.last) begin
        imf_ifm_copy_t copy;
        foreach (w.count[s]) begin
          if (w.count[s] != 0) out.interfered = 1;
          if (w.count[s] > w.cfg.out.max_masked) out.unrepairable = 1;
        end
        copy.edge_no = out.edge_no - SnapshotLead;
        copy.snapshot.interfered = out.interfered;
        copy.snapshot.unrepairable = out.unrepairable;
        copy.snapshot.length = WinLenW'((w.length > LengthMax) ? LengthMax : w.length);
        foreach (w.count[s]) copy.snapshot.count[s] = MaskCountW'(w.count[s]);
        copy.snapshot.seq = '0;
        copies.push_back(copy);
      end
      w.sent++;
      sets_sent++;
      if (expected.size() != 0 && expected[$].edge_no >= out.edge_no)
        $error("model: two outputs due at edge %0d", out.edge_no);
      expected.push_back(out);
      if (trace)
        $display("MODEL edge %0d: send window %0d set %0d due %0d%s", u, w.id, n, out.edge_no,
                 out.last ? " last" : "");
    endfunction

    // Raw flags, mask flags and reference update of a taken set
    function void detect(imf_ifm_window w, logic [SetW-1:0] data, longint t);
      int n = w.length;
      logic [NumStreams-1:0] raw = '0;
      logic [NumStreams-1:0] flagged;
      bit clip_hit = 0;
      int votes = 0;
      imf_ifm_det_cfg_t det = w.cfg.det;
      // A window without detection leaves R alone, also when it carries a ref_clear
      if (n == 0 && det.ref_clear && det.detect_en) begin
        foreach (ref_level[s]) ref_level[s] = 0;
        last_ref_touch = t;
      end
      if (det.detect_en) begin
        last_ref_touch = t;
        for (int s = 0; s < NumStreams; s++) begin
          int x = int'($signed(data[SampleW*s+:SampleW]));
          int magnitude = (x < 0) ? -x : x;
          bit hit = (magnitude >= int'(det.clip));
          bit r = hit;
          longint a = 0;
          if (n >= 1) begin
            int p = int'($signed(w.previous[SampleW*s+:SampleW]));
            a = (x < p) ? longint'(p - x) : longint'(x - p);
            if (a > longint'(det.floor) && (a << 10) > longint'(det.k) * (ref_level[s] >>> 15))
              r = 1;
          end
          if (hit) clip_hit = 1;
          raw[s] = r;
          if (n >= 1 && !r)
            ref_level[s] = ref_level[s] + (((a << 23) - ref_level[s]) >>> det.shift);
        end
      end
      votes = $countones(raw);
      for (int s = 0; s < NumStreams; s++)
        flagged[s] = (w.cfg.mask.per_stream_en && raw[s]) ||
                     (w.cfg.mask.joint_en && votes >= int'(w.cfg.mask.vote));
      if (clip_hit) flags[IfmFlagClip].raise(t + ClipFlagFirst, t + ClipFlagLast);
      w.raw.push_back(raw);
      w.flagged.push_back(flagged);
      w.previous = data;
    endfunction

    // Close the open window and hang it on the drain chain
    function void close(longint t, bit by_framing);
      imf_ifm_window w = current;
      longint start = by_framing ? t : t + TakeGap;
      if (chain_end + TakeGap > start) start = chain_end + TakeGap;
      w.closed = 1;
      w.close_edge = t;
      w.ticks_left = (w.length > WindowDelay) ? WindowDelay : w.length;
      w.next_tick = start;
      chain_end = start + TakeGap * longint'(w.ticks_left - 1);
      waiting.push_back(w);
      open = 0;
      current = null;
      if (trace)
        $display("MODEL edge %0d: window %0d closed%s, %0d sets, ticks %0d to %0d", t, w.id,
                 by_framing ? " by framing" : "", w.length, start, chain_end);
    endfunction

    // Drain tick of the oldest waiting window, when due at t
    function void tick(longint t);
      imf_ifm_window w;
      if (waiting.size() == 0) return;
      w = waiting[0];
      if (w.next_tick != t) begin
        if (w.next_tick < t) $error("model: tick of window %0d missed at %0d", w.id, w.next_tick);
        return;
      end
      send(w, t);
      w.ticks_left--;
      w.next_tick += TakeGap;
      if (w.ticks_left == 0) begin
        void'(waiting.pop_front());
        windows_done++;
      end
    endfunction

    function void flag_input(imf_ifm_flag_e bit_no, longint t);
      flags[bit_no].raise(t + InputFlagDelay, t + InputFlagDelay);
      if (bit_no == IfmFlagOverrun) overruns++;
      else framings++;
    endfunction

    // Take rules for a set present at edge t
    function void input_set(longint t, imf_ifm_rx_pins_t rx);
      if (!rx.valid) return;
      if (t < last_take + TakeGap) begin
        flag_input(IfmFlagOverrun, t);
        if (trace) $display("MODEL edge %0d: set dropped by spacing", t);
        return;
      end
      if (rx.first) begin
        dropping = 0;
        if (open) begin
          flag_input(IfmFlagFraming, t);
          close(t, 1);
          tick(t);
        end
        if (waiting.size() >= Queue) begin
          flag_input(IfmFlagOverrun, t);
          windows_refused++;
          dropping = !rx.last;
          if (trace) $display("MODEL edge %0d: window refused", t);
          return;
        end
        current = new(next_id++, settings());
        ref_clear_pending = 0;
        windows_opened++;
        open = 1;
        if (trace) $display("MODEL edge %0d: window %0d opened", t, current.id);
      end else if (!open) begin
        if (dropping) begin
          if (rx.last) dropping = 0;
        end else flag_input(IfmFlagFraming, t);
        return;
      end
      detect(current, rx.data, t);
      current.stored.push_back(rx.data);
      current.take_edge.push_back(t);
      current.length++;
      sets_taken++;
      last_take = t;
      if (current.length > WindowDelay) begin
        if (waiting.size() != 0)
          $error("model: window %0d sends set %0d while window %0d drains", current.id,
                 current.sent, waiting[0].id);
        send(current, t);
      end
      if (rx.last) close(t, 0);
    endfunction

    // Snapshot copies due at edge t
    function void copy_due(longint t);
      while (copies.size() != 0 && copies[0].edge_no == t) begin
        imf_ifm_snapshot_t next = copies[0].snapshot;
        next.seq = snapshot.seq + 1'b1;
        snapshot = next;
        if (cnt_windows < CounterMax) cnt_windows++;
        if (next.interfered && cnt_interfered < CounterMax) cnt_interfered++;
        if (next.unrepairable && cnt_unrepairable < CounterMax) cnt_unrepairable++;
        flags[IfmFlagWindowDone].raise(t, t);
        if (next.unrepairable) flags[IfmFlagUnrepairable].raise(t, t);
        void'(copies.pop_front());
      end
      if (copies.size() != 0 && copies[0].edge_no < t) $error("model: snapshot copy missed");
    endfunction

    // One rising edge outside reset
    function void step(longint t, imf_ifm_bus_pins_t bus, imf_ifm_rx_pins_t rx);
      bit cnt_clear = 0;
      bit any_irq, irq_unknown;
      now = t;

      // Complete the bus access of the setup two edges back
      if (bus_busy && t == bus_active.setup + 2) begin
        if (bus_active.write)
          bus_active.err = write_reg(bus_active.addr, bus_active.wdata, bus_active.strb, cnt_clear);
        bus_done = bus_active;
        bus_done_valid = 1;
        bus_busy = 0;
      end

      // Copy snapshots and raise the flags due now
      copy_due(t);
      if (cnt_clear) begin
        cnt_windows = 0;
        cnt_interfered = 0;
        cnt_unrepairable = 0;
      end

      // Take and tick
      tick(t);
      input_set(t, rx);
      foreach (flags[i]) flags[i].settle(t);

      // Sample a new access; a read sees the registers after this edge
      if (bus.sel && !bus.enable) begin
        if (bus_busy) $error("model: bus setup at %0d during an access", t);
        bus_active.write = bus.write;
        bus_active.setup = t;
        bus_active.addr = bus.addr;
        bus_active.wdata = bus.wdata;
        bus_active.strb = bus.strb;
        bus_active.rdata = '0;
        bus_active.care = '0;
        bus_active.err = !mapped(bus.addr);
        if (!bus.write && !bus_active.err) read_reg(bus.addr, bus_active.rdata, bus_active.care);
        bus_busy = 1;
      end

      // Interrupt two edges on
      any_irq = 0;
      irq_unknown = 0;
      for (int i = 0; i < IfmNumFlags; i++) begin
        bit flag, known;
        flags[i].value(t, flag, known);
        if (irq_en[i] && known && flag) any_irq = 1;
        if (irq_en[i] && !known) irq_unknown = 1;
      end
      irq_expect[0] = irq_expect[1];
      irq_known[0] = irq_known[1];
      irq_expect[1] = any_irq;
      irq_known[1] = any_irq || !irq_unknown;
    endfunction

    // Expected irq_o at the edge after the one just stepped
    function void irq_next(output bit value, output bit known);
      value = irq_expect[0];
      known = irq_known[0];
    endfunction
  endclass

endpackage
