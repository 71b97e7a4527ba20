// Interference block tests

// Set of sixteen equal samples
function automatic logic [SetW-1:0] flat_set(int value);
  logic [SetW-1:0] set;
  for (int s = 0; s < NumStreams; s++) set[SampleW*s+:SampleW] = SampleW'(value);
  return set;
endfunction

// Quiet set: small noise around a slow beat on every stream
function automatic logic [SetW-1:0] quiet_set(int n, int noise);
  logic [SetW-1:0] set;
  for (int s = 0; s < NumStreams; s++) begin
    int value = int'(2000.0 * $sin(0.05 * real'(n) + 0.3 * real'(s)));
    if (noise > 0) value += int'(rnd() % (2 * noise + 1)) - noise;
    set[SampleW*s+:SampleW] = SampleW'(value);
  end
  return set;
endfunction

// Interferer burst: large alternating samples on the streams in hit
function automatic logic [SetW-1:0] burst_set(logic [SetW-1:0] set, int n,
                                              logic [NumStreams-1:0] hit, int level);
  for (int s = 0; s < NumStreams; s++)
    if (hit[s]) set[SampleW*s+:SampleW] = SampleW'((n % 2 == 0) ? level : -level);
  return set;
endfunction

// Window of quiet sets with an optional burst of the given sets
function automatic void make_window(ref logic [255:0] sets[$], input int length,
                                    input int burst_at, input int burst_len,
                                    input logic [NumStreams-1:0] hit, input int level);
  sets.delete();
  for (int n = 0; n < length; n++) begin
    logic [SetW-1:0] set = quiet_set(n, 8);
    if (n >= burst_at && n < burst_at + burst_len) set = burst_set(set, n, hit, level);
    sets.push_back(set);
  end
endfunction

//------------------------------------------------------------------------------
// Standalone model checks, against values worked out from the rules

typedef struct {
  longint          at;
  bit              first;
  bit              last;
  logic [SetW-1:0] data;
} probe_in_t;

// Step a standalone model over edges 1 to until with the given sets
function automatic void probe_run(imf_ifm_model m, probe_in_t ins[$], longint last_edge,
                                  ref imf_ifm_out_t outs[$]);
  imf_ifm_bus_pins_t bus = '0;
  int i = 0;
  for (longint t = 1; t <= last_edge; t++) begin
    imf_ifm_rx_pins_t rx = '0;
    if (i < ins.size() && ins[i].at == t) begin
      rx = '{1'b1, ins[i].first, ins[i].last, ins[i].data};
      i++;
    end
    m.step(t, bus, rx);
    while (m.expected.size() != 0) outs.push_back(m.expected.pop_front());
  end
endfunction

// One bus access on a standalone model, setup at edge t, three edges long
function automatic imf_ifm_bus_pred_t probe_bus(imf_ifm_model m, ref longint t, input bit write,
                                                input logic [11:0] addr,
                                                input logic [31:0] data,
                                                input logic [3:0] strb = 4'hF);
  imf_ifm_rx_pins_t rx = '0;
  imf_ifm_bus_pins_t bus;
  bus = '{1'b1, 1'b0, write, addr, data, strb};
  m.step(t++, bus, rx);
  bus.enable = 1'b1;
  m.step(t++, bus, rx);
  m.step(t++, bus, rx);
  return m.bus_done;
endfunction

function automatic void probe_window(ref probe_in_t ins[$], input longint start, input int length,
                                     input int spacing);
  for (int n = 0; n < length; n++)
    ins.push_back('{start + spacing * n, n == 0, n == length - 1, flat_set(n)});
endfunction

function automatic void expect_out(imf_ifm_out_t outs[$], int i, longint edge_no, int window,
                                   int index, bit first, bit last, string what);
  if (i >= outs.size()) begin
    tb_error($sformatf("%s: output %0d missing", what, i));
    return;
  end
  check(outs[i].edge_no == edge_no && outs[i].window == window && outs[i].index == index &&
            outs[i].first == first && outs[i].last == last,
        $sformatf("%s: output %0d is window %0d set %0d at %0d (%b%b), expected %0d set %0d at %0d (%b%b)",
                  what, i, outs[i].window, outs[i].index, outs[i].edge_no, outs[i].first,
                  outs[i].last, window, index, edge_no, first, last));
endfunction

// Output clocks of short, framed and long windows
task automatic test_model_timing();
  imf_ifm_model m = new();
  probe_in_t ins[$];
  imf_ifm_out_t outs[$];
  probe_window(ins, 10, 3, 8);
  probe_window(ins, 100, 1, 8);
  ins.push_back('{200, 1'b1, 1'b0, flat_set(1)});
  ins.push_back('{208, 1'b0, 1'b0, flat_set(2)});
  ins.push_back('{216, 1'b1, 1'b1, flat_set(3)});
  ins.push_back('{220, 1'b1, 1'b0, flat_set(4)});
  probe_window(ins, 300, 70, 8);
  probe_run(m, ins, 2000, outs);
  check(outs.size() == 3 + 1 + 3 + 70, $sformatf("timing: %0d outputs", outs.size()));
  expect_out(outs, 0, 58, 0, 0, 1, 0, "3-set window");
  expect_out(outs, 1, 66, 0, 1, 0, 0, "3-set window");
  expect_out(outs, 2, 74, 0, 2, 0, 1, "3-set window");
  expect_out(outs, 3, 132, 1, 0, 1, 1, "1-set window");
  expect_out(outs, 4, 240, 2, 0, 1, 0, "framed window");
  expect_out(outs, 5, 248, 2, 1, 0, 1, "framed window");
  expect_out(outs, 6, 256, 3, 0, 1, 1, "window after framing");
  for (int n = 0; n < 6; n++) expect_out(outs, 7 + n, 836 + 8 * n, 4, n, n == 0, 0, "long window");
  for (int n = 6; n < 70; n++)
    expect_out(outs, 7 + n, 884 + 8 * (n - 6), 4, n, 0, n == 69, "long window drain");
  check(m.framings == 1 && m.overruns == 1,
        $sformatf("timing: %0d framing and %0d overrun events", m.framings, m.overruns));
endtask

// Review case I1 worked by hand: a long window, then one-set windows past the refusal
task automatic test_model_refusal();
  imf_ifm_model m = new();
  probe_in_t ins[$];
  imf_ifm_out_t outs[$];
  longint t;
  probe_window(ins, 8, 100, 8);
  for (t = 808; t <= 1328; t += 8) ins.push_back('{t, 1'b1, 1'b1, flat_set(int'(t))});
  probe_run(m, ins, 1500, outs);
  check(m.windows_refused == 60, $sformatf("refusal: %0d refused", m.windows_refused));
  check(m.overruns == 60, $sformatf("refusal: %0d overrun events", m.overruns));
  check(outs.size() == 106, $sformatf("refusal: %0d outputs", outs.size()));
  for (int n = 0; n < 36; n++) expect_out(outs, n, 544 + 8 * n, 0, n, n == 0, 0, "long window");
  for (int n = 36; n < 100; n++)
    expect_out(outs, n, 832 + 8 * (n - 36), 0, n, 0, n == 99, "long window drain");
  expect_out(outs, 100, 1344, 1, 0, 1, 1, "first one-set window");
  expect_out(outs, 101, 1352, 2, 0, 1, 1, "second one-set window");
  expect_out(outs, 102, 1360, 3, 0, 1, 1, "third one-set window");
  expect_out(outs, 103, 1368, 4, 0, 1, 1, "window at the last drain tick");
  expect_out(outs, 104, 1376, 5, 0, 1, 1, "next window");
  expect_out(outs, 105, 1384, 6, 0, 1, 1, "next window");
endtask

// Reference level and raw flags of one stream worked by hand
task automatic test_model_detect();
  imf_ifm_model m = new();
  probe_in_t ins[$];
  imf_ifm_out_t outs[$];
  int xs[6] = '{0, 10, 20, 39, 59, 259};
  int want_y[6] = '{38, 0, 0, 0, 0, 0};
  m.ctrl = 4'b0111;
  m.floor_q = 10;
  m.k_q = 255;
  m.shift_q = 6;
  foreach (xs[n]) begin
    logic [SetW-1:0] set = '0;
    set[15:0] = 16'(1000 + xs[n]);
    ins.push_back('{longint'(10 + 8 * n), n == 0, n == 5, set});
  end
  probe_run(m, ins, 200, outs);
  check(m.ref_level[0] == 64'd7593211, $sformatf("detect: R %0d expected 7593211", m.ref_level[0]));
  check(m.ref_level[1] == 0, "detect: R of a flat stream moved");
  check(outs.size() == 6, "detect: six outputs");
  foreach (want_y[n]) begin
    if (n >= outs.size()) break;
    check(outs[n].mask == ((n >= 1) ? 16'h0001 : 16'h0000),
          $sformatf("detect: mask %04h at set %0d", outs[n].mask, n));
    check($signed(outs[n].data[15:0]) == want_y[n],
          $sformatf("detect: y %0d at set %0d, expected %0d", $signed(outs[n].data[15:0]), n,
                    want_y[n]));
  end
  check(outs[5].interfered && !outs[5].unrepairable, "detect: summary");
  begin
    logic [31:0] data, care;
    m.now = 1000;
    m.read_reg(IfmWinRefLevel, data, care);
    check(data == 32'd29660, $sformatf("detect: REF_LEVEL 0 reads %0d", data));
  end

  // A ref_clear carried by a window without detection still clears R
  begin
    imf_ifm_model c = new();
    probe_in_t cin[$];
    imf_ifm_out_t cout[$];
    c.ctrl = 4'b0000;
    c.ref_clear_pending = 1'b1;
    foreach (c.ref_level[s]) c.ref_level[s] = 64'd12345678;
    cin.push_back('{10, 1'b1, 1'b1, flat_set(5)});
    probe_run(c, cin, 100, cout);
    check(c.ref_level[3] == 0 && !c.ref_clear_pending,
          "detect: ref_clear in a window with detection off left R");
  end

  // Joint vote: four streams clip together, J of 4 masks all, J of 5 none
  for (int vote = 4; vote <= 5; vote++) begin
    imf_ifm_model j = new();
    probe_in_t jin[$];
    imf_ifm_out_t jout[$];
    j.ctrl = 4'b1001;
    j.floor_q = 16'hFFFF;
    j.clip_q = 20000;
    j.vote_q = 5'(vote);
    j.guard_pre_q = 0;
    j.guard_post_q = 0;
    j.taper_q = 0;
    for (int n = 0; n < 5; n++) begin
      logic [SetW-1:0] set = '0;
      if (n == 2) set[63:0] = {16'd20000, 16'h8000, 16'd25000, 16'd20000};
      jin.push_back('{longint'(10 + 8 * n), n == 0, n == 4, set});
    end
    probe_run(j, jin, 200, jout);
    check(jout.size() == 5 && jout[2].mask == ((vote == 4) ? 16'hFFFF : 16'h0000) &&
              jout[1].mask == 0 && jout[3].mask == 0,
          $sformatf("vote %0d: mask of the clipped set %04h", vote, jout[2].mask));
  end
endtask

// Guard widening, taper weights and counts worked by hand
task automatic test_model_mask();
  int want_w[int];
  for (int max_masked = 3; max_masked <= 4; max_masked++) begin
    imf_ifm_model m = new();
    probe_in_t ins[$];
    imf_ifm_out_t outs[$];
    m.ctrl = 4'b0111;
    m.floor_q = 16'hFFFF;
    m.clip_q = 30000;
    m.guard_pre_q = 1;
    m.guard_post_q = 2;
    m.taper_q = 3;
    m.max_masked_q = 13'(max_masked);
    for (int n = 0; n < 30; n++) begin
      logic [SetW-1:0] set = flat_set(1000);
      if (n == 10) set[15:0] = 16'd30000;
      ins.push_back('{longint'(10 + 8 * n), n == 0, n == 29, set});
    end
    probe_run(m, ins, 700, outs);
    check(outs.size() == 30, "mask: thirty outputs");
    if (outs.size() != 30) return;
    for (int n = 0; n < 30; n++) begin
      int y = $signed(outs[n].data[15:0]);
      int want = 1000;
      if (n >= 9 && n <= 12) want = 0;
      if (n == 8 || n == 13) want = 146;
      if (n == 7 || n == 14) want = 500;
      if (n == 6 || n == 15) want = 854;
      check(y == want, $sformatf("mask: y %0d at set %0d, expected %0d", y, n, want));
      check(outs[n].mask == ((n >= 9 && n <= 12) ? 16'h0001 : 16'h0000),
            $sformatf("mask: mask %04h at set %0d", outs[n].mask, n));
      check($signed(outs[n].data[31:16]) == 1000, "mask: unmasked stream changed");
    end
    check(outs[29].interfered && outs[29].unrepairable == (max_masked == 3),
          $sformatf("mask: summary %b%b with MAX_MASKED %0d", outs[29].interfered,
                    outs[29].unrepairable, max_masked));
  end
  check(taper_weight(0) == 0 && taper_weight(1) == 79 && taper_weight(8) == 4799 &&
            taper_weight(16) == 16384 && taper_weight(24) == 27969 && taper_weight(31) == 32689 &&
            taper_weight(32) == 32768,
        "taper: table values");
endtask

// Register semantics on a standalone model
task automatic test_model_regs();
  imf_ifm_model m = new();
  imf_ifm_bus_pred_t p;
  longint t = 1;
  p = probe_bus(m, t, 0, IfmRegThresh, 0);
  check(!p.err && p.rdata == 32'h0A10_2000, $sformatf("regs: THRESH reset 0x%08h", p.rdata));
  p = probe_bus(m, t, 0, IfmRegMask, 0);
  check(!p.err && p.rdata == 32'h0404_0404, $sformatf("regs: MASK reset 0x%08h", p.rdata));
  p = probe_bus(m, t, 1, IfmRegThresh, 32'h0000_0000, 4'h8);
  check(p.err, "regs: THRESH shift 0 accepted");
  p = probe_bus(m, t, 1, IfmRegThresh, 32'h0000_0000, 4'h3);
  check(!p.err, "regs: THRESH floor write refused");
  p = probe_bus(m, t, 0, IfmRegThresh, 0);
  check(p.rdata == 32'h0A10_0000, $sformatf("regs: THRESH after floor write 0x%08h", p.rdata));
  p = probe_bus(m, t, 1, IfmRegMask, 32'h0000_0011, 4'h1);
  check(p.err, "regs: vote 17 accepted");
  p = probe_bus(m, t, 1, IfmRegMask, 32'h0700_0010, 4'hF);
  check(p.err, "regs: taper 7 accepted");
  p = probe_bus(m, t, 1, IfmRegStatus, 0, 4'h0);
  check(p.err, "regs: STATUS write with no strobe accepted");
  p = probe_bus(m, t, 0, 12'h024, 0);
  check(p.err, "regs: read of 0x024 accepted");
  p = probe_bus(m, t, 0, 12'h0BC, 0);
  check(!p.err, "regs: read of REF_LEVEL 15 refused");
  p = probe_bus(m, t, 0, 12'h0C0, 0);
  check(p.err, "regs: read of 0x0C0 accepted");
  p = probe_bus(m, t, 1, IfmRegCtrl, 32'h0000_0100, 4'h1);
  p = probe_bus(m, t, 0, IfmRegCtrl, 0);
  check(p.rdata == 32'h0, "regs: ref_clear without its strobe");
  p = probe_bus(m, t, 1, IfmRegCtrl, 32'h0000_030B, 4'h3);
  p = probe_bus(m, t, 0, IfmRegCtrl, 0);
  check(p.rdata == 32'h0000_010B, $sformatf("regs: CTRL 0x%08h", p.rdata));
  p = probe_bus(m, t, 0, IfmRegId, 0);
  check(p.rdata == 32'h4946_4D01, "regs: ID");
endtask

// Scripted run of a standalone model: sets and accesses by edge
typedef struct {
  bit                  write;
  logic [IfmAddrW-1:0] addr;
  logic [IfmDataW-1:0] data;
} probe_access_t;

function automatic void probe_script(imf_ifm_model m, probe_in_t ins[$],
                                     probe_access_t access[longint], longint last_edge,
                                     ref imf_ifm_bus_pred_t done[longint]);
  int i = 0;
  for (longint t = 1; t <= last_edge; t++) begin
    imf_ifm_rx_pins_t rx = '0;
    imf_ifm_bus_pins_t bus = '0;
    if (i < ins.size() && ins[i].at == t) begin
      rx = '{1'b1, ins[i].first, ins[i].last, ins[i].data};
      i++;
    end
    for (longint back = 0; back <= 2; back++)
      if (access.exists(t - back))
        bus = '{1'b1, back != 0, access[t-back].write, access[t-back].addr, access[t-back].data,
                4'hF};
    m.step(t, bus, rx);
    if (access.exists(t - 2)) done[t-2] = m.bus_done;
  end
endfunction

function automatic probe_access_t rd(logic [IfmAddrW-1:0] addr);
  return '{1'b0, addr, 32'd0};
endfunction

function automatic probe_access_t wr(logic [IfmAddrW-1:0] addr, logic [IfmDataW-1:0] data);
  return '{1'b1, addr, data};
endfunction

// Flag, ref_clear, counter and status timing worked by hand
task automatic test_model_flags();
  for (int early = 0; early <= 1; early++) begin
    imf_ifm_model m = new();
    probe_in_t ins[$];
    probe_access_t access[longint];
    imf_ifm_bus_pred_t done[longint];
    longint read_at = (early != 0) ? 15 : 16;

    // Takes at 10 and 20; the overrun at 15 reads 1 from edge 17, so from a setup at 16
    ins.push_back('{10, 1'b1, 1'b0, flat_set(0)});
    ins.push_back('{15, 1'b0, 1'b0, flat_set(0)});
    ins.push_back('{20, 1'b0, 1'b0, flat_set(0)});
    access[12] = rd(IfmRegStatus);
    access[read_at] = rd(IfmRegFlags);

    // The overrun at 25 sets the flag at 26, where a clear completes and loses
    ins.push_back('{25, 1'b0, 1'b0, flat_set(0)});
    access[21] = wr(IfmRegFlags, 32'h1);
    access[24] = wr(IfmRegFlags, 32'h1);
    access[27] = rd(IfmRegFlags);
    access[30] = wr(IfmRegFlags, 32'h1);
    access[33] = rd(IfmRegFlags);

    // ref_clear written at edge 43 is pending until the set 0 take at 60
    ins.push_back('{30, 1'b0, 1'b0, flat_set(0)});
    ins.push_back('{40, 1'b0, 1'b1, flat_set(0)});
    access[41] = wr(IfmRegCtrl, 32'h100);
    access[44] = rd(IfmRegCtrl);
    access[56] = rd(IfmRegCtrl);
    access[59] = rd(IfmRegCtrl);
    ins.push_back('{60, 1'b1, 1'b0, flat_set(0)});
    access[62] = rd(IfmRegCtrl);

    // Window 0 (4 sets) ticks at 48 to 72; framing at 70 closes window 1, and
    // the one-set window 2 closes at once
    ins.push_back('{70, 1'b1, 1'b1, flat_set(0)});
    access[66] = rd(IfmRegStatus);
    access[70] = rd(IfmRegStatus);
    access[73] = rd(IfmRegStatus);
    probe_script(m, ins, access, 200, done);

    check(done[12].rdata == 32'h1, $sformatf("flags: STATUS 0x%0h with a window open",
                                           done[12].rdata));
    check(done[read_at].rdata == ((early != 0) ? 32'h0 : 32'h1),
          $sformatf("flags: FLAGS 0x%0h from the setup at %0d", done[read_at].rdata, read_at));
    check(done[27].rdata == 32'h1, "flags: clear at the set edge cleared the flag");
    check(done[33].rdata == 32'h0, "flags: clear after the set left the flag");
    check(done[44].rdata == 32'h100, $sformatf("flags: CTRL 0x%0h with ref_clear pending",
                                             done[44].rdata));
    check(done[56].rdata == 32'h100 && done[59].rdata == 32'h100,
          "flags: ref_clear taken before the set 0 edge");
    check(done[62].rdata == 32'h0, "flags: ref_clear still pending after the set 0 take");
    check(done[66].rdata == 32'h5, $sformatf("flags: STATUS 0x%0h, expected 0x5",
                                           done[66].rdata));
    check(done[70].rdata == 32'hC, $sformatf("flags: STATUS 0x%0h at the framing edge, expected 0xC",
                                           done[70].rdata));
    check(done[73].rdata == 32'h8, $sformatf("flags: STATUS 0x%0h after the last tick of window 0",
                                           done[73].rdata));
    check(m.framings == 1 && m.overruns == 2, "flags: framing and overrun events");
  end
endtask

// Clip flag within 18 edges, snapshot and counters at the output of the last set
task automatic test_model_snapshot();
  imf_ifm_model m = new();
  probe_in_t ins[$];
  probe_access_t access[longint];
  imf_ifm_bus_pred_t done[longint];
  logic [SetW-1:0] clipped = flat_set(0);
  m.ctrl = 4'b0101;
  m.clip_q = 100;
  clipped[15:0] = 16'd100;

  // One-set window at 10: tick 18, output 42, snapshot copied at 41
  ins.push_back('{10, 1'b1, 1'b1, clipped});
  access[11] = rd(IfmRegFlags);
  access[26] = rd(IfmRegFlags);
  access[29] = rd(IfmRegFlags);
  access[37] = rd(IfmRegWinStatus);
  access[40] = rd(IfmRegWinStatus);
  access[52] = rd(IfmRegWinStatus);
  access[43] = rd(IfmRegCntWindows);
  access[46] = rd(IfmWinCount);

  // Second window copied at 141, with cnt_clear completing at that edge
  ins.push_back('{110, 1'b1, 1'b1, clipped});
  access[139] = wr(IfmRegCtrl, 32'h205);
  access[142] = rd(IfmRegCntWindows);
  access[145] = rd(IfmRegWinStatus);
  probe_script(m, ins, access, 300, done);

  check(done[11].care[2] == 0, "snapshot: clip flag known at edge 12");
  check(done[26].care[2] == 0, "snapshot: clip flag known at edge 27");
  check(done[29].care[2] == 1 && done[29].rdata[2] == 1, "snapshot: clip flag not set by edge 28");
  check(done[37].rdata == 32'h0 && done[40].rdata == 32'h0,
        $sformatf("snapshot: WIN_STATUS 0x%0h before the copy", done[40].rdata));
  check(done[52].rdata == 32'h0101_0001,
        $sformatf("snapshot: WIN_STATUS 0x%08h after the copy", done[52].rdata));
  check(done[43].rdata == 32'd1, "snapshot: CNT_WINDOWS");
  check(done[46].rdata == 32'h1, $sformatf("snapshot: WIN_COUNT 0 0x%0h", done[46].rdata));
  check(done[142].rdata == 32'd0, "snapshot: cnt_clear at the copy edge left a count");
  check(done[145].rdata == 32'h0201_0001,
        $sformatf("snapshot: WIN_STATUS 0x%08h after the second copy", done[145].rdata));
endtask

//------------------------------------------------------------------------------
// Block test helpers

// Settings of the register file, as written by a test
typedef struct {
  logic [3:0]  modes;
  logic [15:0] floor_value;
  logic [7:0]  k;
  logic [3:0]  shift;
  logic [15:0] clip;
  logic [4:0]  vote;
  logic [4:0]  guard_pre;
  logic [4:0]  guard_post;
  logic [2:0]  taper;
  logic [12:0] max_masked;
} ifm_cfg_t;

function automatic ifm_cfg_t default_cfg();
  return '{4'hB, 16'd8192, 8'd16, 4'd10, 16'd32767, 5'd4, 5'd4, 5'd4, 3'd4, 13'd64};
endfunction

function automatic ifm_cfg_t random_cfg();
  ifm_cfg_t cfg;
  cfg.modes = 4'(rnd());
  if (rnd_range(0, 3) != 0) cfg.modes[0] = 1'b1;
  cfg.floor_value = (rnd_range(0, 7) == 0) ? 16'(rnd()) : 16'(rnd_range(0, 200));
  cfg.k = (rnd_range(0, 3) == 0) ? 8'(rnd()) : 8'(rnd_range(8, 64));
  cfg.shift = 4'(rnd_range(1, 15));
  cfg.clip = (rnd_range(0, 3) == 0) ? 16'(rnd()) : 16'(rnd_range(15000, 32768));
  cfg.vote = 5'(rnd_range(1, 16));
  cfg.guard_pre = 5'(rnd_range(0, 31));
  cfg.guard_post = 5'(rnd_range(0, 31));
  cfg.taper = 3'(rnd_range(0, 6));
  cfg.max_masked = (rnd_range(0, 3) == 0) ? 13'(rnd()) : 13'(rnd_range(0, 40));
  return cfg;
endfunction

task automatic write_cfg(input ifm_cfg_t cfg);
  reg_write(IfmRegThresh, {4'd0, cfg.shift, cfg.k, cfg.floor_value});
  reg_write(IfmRegClip, {16'd0, cfg.clip});
  reg_write(IfmRegMask, {5'd0, cfg.taper, 3'd0, cfg.guard_post, 3'd0, cfg.guard_pre, 3'd0,
                         cfg.vote});
  reg_write(IfmRegMaxMasked, {19'd0, cfg.max_masked});
  reg_write(IfmRegCtrl, {28'd0, cfg.modes});
endtask

// Scene of one window: a beat per stream, noise, and interference bursts
typedef struct {
  int                    length;
  int                    amplitude;
  int                    noise;
  int                    burst_at[$];
  int                    burst_len[$];
  logic [NumStreams-1:0] burst_hit[$];
  int                    burst_level[$];
} scene_t;

function automatic scene_t quiet_scene(int length);
  scene_t scene;
  scene.length = length;
  scene.amplitude = 3000;
  scene.noise = 20;
  return scene;
endfunction

function automatic void add_burst(ref scene_t scene, input int at, input int length,
                                  input logic [NumStreams-1:0] hit, input int level);
  scene.burst_at.push_back(at);
  scene.burst_len.push_back(length);
  scene.burst_hit.push_back(hit);
  scene.burst_level.push_back(level);
endfunction

function automatic void random_bursts(ref scene_t scene);
  int bursts = rnd_range(0, 3);
  for (int b = 0; b < bursts; b++) begin
    int length = (rnd_range(0, 7) == 0) ? rnd_range(20, 100) : rnd_range(1, 12);
    logic [NumStreams-1:0] hit = (rnd_range(0, 1) == 0) ? 16'hFFFF : 16'(rnd());
    add_burst(scene, rnd_range(0, scene.length - 1), length, hit, rnd_range(500, 32767));
  end
endfunction

function automatic void render(input scene_t scene, ref logic [255:0] sets[$]);
  real phase[NumStreams];
  real step[NumStreams];
  for (int s = 0; s < NumStreams; s++) begin
    phase[s] = real'(rnd() % 1000) / 100.0;
    step[s] = 0.01 + real'(rnd() % 100) / 1000.0;
  end
  sets.delete();
  for (int n = 0; n < scene.length; n++) begin
    logic [SetW-1:0] set;
    for (int s = 0; s < NumStreams; s++) begin
      int value = int'(real'(scene.amplitude) * $sin(phase[s] + step[s] * real'(n)));
      if (scene.noise > 0) value += int'(rnd() % (2 * scene.noise + 1)) - scene.noise;
      foreach (scene.burst_at[b])
        if (n >= scene.burst_at[b] && n < scene.burst_at[b] + scene.burst_len[b] &&
            scene.burst_hit[b][s]) begin
          int level = scene.burst_level[b];
          value = ((n + s) % 2 == 0) ? level : -level;
          if (rnd_range(0, 15) == 0) value = (rnd_range(0, 1) == 0) ? 32767 : -32768;
        end
      if (value > 32767) value = 32767;
      if (value < -32768) value = -32768;
      set[SampleW*s+:SampleW] = SampleW'(value);
    end
    sets.push_back(set);
  end
endfunction

task automatic send_scene(input scene_t scene, input int spacing);
  logic [255:0] sets[$];
  render(scene, sets);
  send_window(sets, spacing);
endtask

// Wait at the negedge just before edge target
task automatic wait_edge(input longint target);
  if (clk !== 1'b0) @(negedge clk);
  if (edge_count >= target) tb_error($sformatf("wait_edge: edge %0d already passed", target));
  while (edge_count < target - 1) @(negedge clk);
endtask

// Present a set at edge target
task automatic send_set_at(input longint target, input logic [255:0] data, input bit first,
                           input bit last);
  wait_edge(target);
  send_set(data, first, last);
endtask

// Write that completes at edge target
task automatic write_at(input longint target, input logic [11:0] addr, input logic [31:0] data,
                        output bit err);
  wait_edge(target - 2);
  apb_write(addr, data, err);
endtask

// Read every register; the model compares each one
task automatic read_all();
  logic [31:0] data;
  bit err;
  for (int a = 0; a < 12'h0C0; a += 4) apb_read(12'(a), data, err);
endtask

// Read the registers with a stable value, also while windows pass
task automatic read_some(input int count);
  logic [31:0] data;
  bit err;
  for (int i = 0; i < count; i++) begin
    int a = 4 * rnd_range(0, 47);
    apb_read(12'(a), data, err);
  end
endtask

// Edge of the expected output of a window's last set, once it is known
function automatic longint last_output_edge();
  foreach (model.expected[i]) if (model.expected[i].last) return model.expected[i].edge_no;
  return -1;
endfunction

//------------------------------------------------------------------------------
// Block tests

// One window with a burst, then the snapshot registers
task automatic test_smoke();
  logic [255:0] sets[$];
  logic [31:0] data;
  reg_write(IfmRegCtrl, 32'h10B);
  make_window(sets, 100, 40, 6, 16'hFFFF, 20000);
  send_window(sets, 8);
  wait_drained();
  reg_read(IfmRegWinStatus, data);
  check(data[15:0] == 100, $sformatf("smoke: window length %0d", data[15:0]));
  read_all();
  check(outputs_checked == 100, $sformatf("smoke: %0d outputs checked", outputs_checked));
endtask

// Register reset values, strobes, and every refused access with nothing changed
task automatic test_registers();
  logic [31:0] data;
  bit err;
  read_all();

  // Strobes byte by byte
  for (int b = 0; b < 4; b++) begin
    apb_write_strb(IfmRegThresh, 32'h0A5A_5A5A, 4'(1 << b), err);
    apb_write_strb(IfmRegMask, 32'h0312_0A05, 4'(1 << b), err);
    apb_write_strb(IfmRegClip, 32'hFFFF_1234, 4'(1 << b), err);
    apb_write_strb(IfmRegMaxMasked, 32'hFFFF_FFFF, 4'(1 << b), err);
    apb_write_strb(IfmRegIrqEn, 32'hFFFF_FFFF, 4'(1 << b), err);
    read_all();
  end
  apb_write_strb(IfmRegThresh, 32'h0, 4'h0, err);
  check(!err, "write with no strobe refused");

  // Unmapped words and read-only registers
  for (int i = 0; i < 8; i++) begin
    logic [11:0] addr;
    case (i)
      0: addr = 12'h024;
      1: addr = 12'h028;
      2: addr = 12'h02C;
      3: addr = 12'h060;
      4: addr = 12'h07C;
      5: addr = 12'h0C0;
      6: addr = 12'h100;
      default: addr = 12'hFFC;
    endcase
    apb_read(addr, data, err);
    check(err, $sformatf("read of unmapped 0x%03h accepted", addr));
    apb_write(addr, 32'hFFFF_FFFF, err);
    check(err, $sformatf("write of unmapped 0x%03h accepted", addr));
  end
  for (int a = 0; a < 12'h0C0; a += 4) begin
    if (model.mapped(12'(a)) && !model.writable(12'(a))) begin
      apb_write(12'(a), 32'hFFFF_FFFF, err);
      check(err, $sformatf("write of read-only 0x%03h accepted", a));
      apb_write_strb(12'(a), 32'h0, 4'h0, err);
      check(err, $sformatf("write with no strobe of read-only 0x%03h accepted", a));
    end
  end

  // Range checks on the value a write would leave
  apb_write(IfmRegThresh, 32'h0012_3456, err);
  check(err, "THRESH with shift 0 accepted");
  apb_write_strb(IfmRegThresh, 32'h0000_0000, 4'h8, err);
  check(err, "THRESH byte 3 with shift 0 accepted");
  apb_write(IfmRegThresh, 32'hF000_0000 | 32'h0F00_0001, err);
  check(!err, "THRESH with reserved bits refused");
  apb_write(IfmRegMask, 32'h0004_0400, err);
  check(err, "MASK with vote 0 accepted");
  apb_write(IfmRegMask, 32'h0004_0411, err);
  check(err, "MASK with vote 17 accepted");
  apb_write(IfmRegMask, 32'h0004_041F, err);
  check(err, "MASK with vote 31 accepted");
  apb_write(IfmRegMask, 32'h0704_0404, err);
  check(err, "MASK with taper 7 accepted");
  apb_write_strb(IfmRegMask, 32'h0000_0000, 4'h1, err);
  check(err, "MASK byte 0 with vote 0 accepted");
  apb_write(IfmRegMask, 32'hF8E0_E010, err);
  check(!err, "MASK with vote 16 and reserved bits refused");
  apb_write(IfmRegMask, 32'h0600_0001, err);
  check(!err, "MASK with vote 1 and taper 6 refused");
  apb_write(IfmRegCtrl, 32'hFFFF_FCF0, err);
  check(!err, "CTRL with reserved bits refused");
  apb_write(IfmRegFlags, 32'hFFFF_FFFF, err);
  check(!err, "FLAGS clear refused");
  read_all();
endtask

// Every setting at its extremes, each for a window with bursts
task automatic run_cfg_windows(input ifm_cfg_t cfgs[$], input int length, input int spacing);
  foreach (cfgs[i]) begin
    scene_t scene = quiet_scene(length);
    add_burst(scene, length / 3, 5, 16'hFFFF, 12000);
    add_burst(scene, 2 * length / 3, 2, 16'h00F3, 30000);
    random_bursts(scene);
    write_cfg(cfgs[i]);
    send_scene(scene, spacing);
  end
  wait_drained();
  read_all();
endtask

task automatic test_set_detect();
  ifm_cfg_t cfgs[$];
  ifm_cfg_t cfg = default_cfg();
  cfg.modes = 4'b0111;
  cfg.floor_value = 0;
  cfgs.push_back(cfg);
  cfg.floor_value = 16'hFFFF;
  cfgs.push_back(cfg);
  cfg = default_cfg();
  cfg.modes = 4'b1111;
  cfg.k = 0;
  cfgs.push_back(cfg);
  cfg.k = 255;
  cfgs.push_back(cfg);
  cfg = default_cfg();
  cfg.modes = 4'b0111;
  cfg.shift = 1;
  cfgs.push_back(cfg);
  cfg.shift = 15;
  cfgs.push_back(cfg);
  cfg.shift = 6;
  cfg.clip = 0;
  cfgs.push_back(cfg);
  cfg.clip = 1;
  cfgs.push_back(cfg);
  cfg.clip = 32767;
  cfgs.push_back(cfg);
  cfg.clip = 16'd32768;
  cfgs.push_back(cfg);
  cfg.clip = 16'hFFFF;
  cfgs.push_back(cfg);
  run_cfg_windows(cfgs, 90, 8);
endtask

task automatic test_set_mask();
  ifm_cfg_t cfgs[$];
  ifm_cfg_t cfg = default_cfg();
  cfg.modes = 4'b1011;
  cfg.vote = 1;
  cfgs.push_back(cfg);
  cfg.vote = 16;
  cfgs.push_back(cfg);
  cfg.modes = 4'b0111;
  for (int g = 0; g < 4; g++) begin
    cfg.guard_pre = g[0] ? 5'd31 : 5'd0;
    cfg.guard_post = g[1] ? 5'd31 : 5'd0;
    cfgs.push_back(cfg);
  end
  cfg.guard_pre = 4;
  cfg.guard_post = 4;
  cfg.max_masked = 0;
  cfgs.push_back(cfg);
  cfg.max_masked = 13'd8191;
  cfgs.push_back(cfg);
  run_cfg_windows(cfgs, 120, 8);
endtask

task automatic test_set_taper();
  ifm_cfg_t cfgs[$];
  ifm_cfg_t cfg = default_cfg();
  cfg.modes = 4'b0111;
  cfg.guard_pre = 1;
  cfg.guard_post = 0;
  for (int code = 0; code <= 6; code++) begin
    cfg.taper = 3'(code);
    cfgs.push_back(cfg);
  end
  run_cfg_windows(cfgs, 110, 8);
endtask

task automatic test_set_modes();
  ifm_cfg_t cfgs[$];
  ifm_cfg_t cfg = default_cfg();
  for (int modes = 0; modes < 16; modes++) begin
    cfg.modes = 4'(modes);
    cfgs.push_back(cfg);
  end
  run_cfg_windows(cfgs, 70, 8);
endtask

// Bursts at a window's first and last sets, and one longer than the delay line
task automatic test_bursts();
  scene_t scene;
  reg_write(IfmRegCtrl, 32'h10F);
  scene = quiet_scene(80);
  add_burst(scene, 0, 3, 16'hFFFF, 20000);
  send_scene(scene, 8);
  scene = quiet_scene(80);
  add_burst(scene, 77, 3, 16'hFFFF, 20000);
  send_scene(scene, 8);
  scene = quiet_scene(40);
  add_burst(scene, 0, 1, 16'h0F0F, 25000);
  add_burst(scene, 39, 1, 16'hF0F0, 25000);
  send_scene(scene, 8);
  scene = quiet_scene(300);
  add_burst(scene, 50, 100, 16'hFFFF, 15000);
  add_burst(scene, 200, 70, 16'h00FF, 15000);
  send_scene(scene, 8);
  wait_drained();
  read_all();
endtask

// Windows of 1, 2 and up to 65 sets
task automatic test_short_windows();
  int lengths[$] = '{1, 1, 2, 3, 7, 31, 32, 33, 62, 63, 64, 65, 1, 64, 1};
  reg_write(IfmRegCtrl, 32'h10F);
  foreach (lengths[i]) begin
    scene_t scene = quiet_scene(lengths[i]);
    if (i % 2 == 0) add_burst(scene, lengths[i] / 2, 2, 16'hFFFF, 20000);
    send_scene(scene, 8 + (i % 3));
    idle(rnd_range(0, 40));
  end
  wait_drained();
  read_all();
endtask

// I1: a 100-set window, then one-set windows every 8 clocks past the refusal
task automatic test_i1_refusal();
  logic [255:0] sets[$];
  logic [31:0] data;
  longint t0;
  int refused = 0;
  reg_write(IfmRegCtrl, 32'h10B);
  reg_write(IfmRegIrqEn, 32'h1F);
  make_window(sets, 100, 30, 4, 16'hFFFF, 20000);
  wait_edge(edge_count + 2);
  t0 = edge_count + 1;
  send_window(sets, 8);
  fork
    begin
      for (int i = 0; i < 70; i++) send_set_at(t0 + 800 + 8 * i, quiet_set(i, 8), 1'b1, 1'b1);
    end
    begin
      for (int i = 0; i < 40; i++) apb_read(IfmRegStatus, data, refused[0]);
    end
  join
  wait_drained();
  check(model.windows_refused == 60,
        $sformatf("I1: %0d windows refused, expected 60", model.windows_refused));
  check(out_log.size() == 100 + 10, $sformatf("I1: %0d outputs", out_log.size()));
  for (int n = 0; n < out_log.size(); n++) begin
    longint want;
    if (n < 36) want = t0 + 536 + 8 * n;
    else if (n < 100) want = t0 + 824 + 8 * (n - 36);
    else want = t0 + 1336 + 8 * (n - 100);
    check(out_log[n].edge_no == want,
          $sformatf("I1: output %0d at edge %0d, expected %0d", n, out_log[n].edge_no - t0,
                    want - t0));
  end
  read_all();
endtask

// I2: framing close with a full delay line, and rx_first 8 clocks after a last set
task automatic test_i2_framing();
  logic [255:0] sets[$];
  reg_write(IfmRegCtrl, 32'h10F);

  // Window of 90 sets without rx_last, closed by the next rx_first 8 clocks on
  make_window(sets, 90, 85, 3, 16'hFFFF, 20000);
  foreach (sets[n]) begin
    send_set(sets[n], n == 0, 1'b0);
    idle(7);
  end
  make_window(sets, 70, 0, 2, 16'hFFFF, 20000);
  send_window(sets, 8);

  // Window closed by rx_last, next rx_first 8 clocks after
  make_window(sets, 64, 60, 4, 16'h00FF, 20000);
  send_window(sets, 8);
  make_window(sets, 64, 0, 4, 16'hFF00, 20000);
  send_window(sets, 8);

  // Short window closed by framing at once
  make_window(sets, 5, 1, 1, 16'hFFFF, 20000);
  foreach (sets[n]) begin
    send_set(sets[n], n == 0, 1'b0);
    idle(7);
  end
  make_window(sets, 3, 9, 0, 16'h0, 0);
  send_window(sets, 8);
  wait_drained();
  check(model.framings == 2, $sformatf("I2: %0d framing events", model.framings));
  check(model.long_framed == 1, "I2: no window of more than 64 sets closed by framing");
  check(model.take_with_tick > 0, "I2: no take met a drain tick");
  read_all();
endtask

// I3: sustained windows at one set every 8 and every 12 clocks
task automatic test_i3_sustained(input int spacing);
  int windows = 60;
  reg_write(IfmRegCtrl, 32'h10B);
  fork
    for (int w = 0; w < windows; w++) begin
      scene_t scene = quiet_scene(rnd_range(1, 150));
      random_bursts(scene);
      send_scene(scene, spacing);
    end
    for (int i = 0; i < 30; i++) begin
      idle(rnd_range(50, 400));
      read_some(2);
    end
  join
  wait_drained();
  check(model.windows_refused == 0, "I3: a window was refused at a sustainable rate");
  check(model.sets_sent == model.sets_taken,
        $sformatf("I3: %0d sets taken, %0d sent", model.sets_taken, model.sets_sent));
  read_all();
endtask

// I4: reference bootstrap from reset at shifts 1, 12 and 15
task automatic test_i4_bootstrap();
  logic [31:0] data;
  int shifts[3] = '{1, 12, 15};
  foreach (shifts[i]) begin
    reset_dut(3);
    reg_write(IfmRegThresh, {4'(shifts[i]), 8'd32, 16'd64});
    reg_write(IfmRegCtrl, 32'h10F);
    for (int w = 0; w < 4; w++) begin
      scene_t scene = quiet_scene(100);
      scene.noise = 40 + 200 * w;
      if (w == 2) add_burst(scene, 50, 5, 16'hFFFF, 20000);
      send_scene(scene, 8);
      idle(int'(RefSettle));
      for (int s = 0; s < NumStreams; s++) reg_read(IfmWinRefLevel + 12'(4 * s), data);
    end
    wait_drained();
  end
endtask

// Settings written during a window act at the next one; each register in
// turn gets a write completing from 2 edges before to 2 edges after set 0
task automatic test_settings_timing();
  scene_t scene;
  logic [255:0] sets[$];
  bit err;
  longint t0;
  reg_write(IfmRegCtrl, 32'h10F);
  for (int target = 0; target < 5; target++) begin
    for (int offset = -2; offset <= 2; offset++) begin
      ifm_cfg_t cfg = random_cfg();
      logic [11:0] addr;
      logic [31:0] value;
      cfg.modes[0] = 1'b1;
      case (target)
        0: begin
          addr = IfmRegMask;
          value = {5'd0, cfg.taper, 3'd0, cfg.guard_post, 3'd0, cfg.guard_pre, 3'd0, cfg.vote};
        end
        1: begin
          addr = IfmRegThresh;
          value = {4'd0, cfg.shift, cfg.k, cfg.floor_value};
        end
        2: begin
          addr = IfmRegClip;
          value = {16'd0, 16'(rnd_range(1500, 4000))};
        end
        3: begin
          addr = IfmRegMaxMasked;
          value = {19'd0, 13'(rnd_range(0, 12))};
        end
        default: begin
          addr = IfmRegCtrl;
          value = {28'd0, cfg.modes};
        end
      endcase
      scene = quiet_scene(40);
      add_burst(scene, 20, 3, 16'hFFFF, 20000);
      random_bursts(scene);
      render(scene, sets);
      t0 = edge_count + 40;
      fork
        begin
          wait_edge(t0);
          send_window(sets, 8);
        end
        begin
          write_at(t0 + offset, addr, value, err);
          check(!err, "settings: write refused");
        end
      join
    end
  end
  wait_drained();
  read_all();
  check(model.write_at_open >= 5, $sformatf("settings: %0d writes completed at a set 0 take",
                                            model.write_at_open));
endtask

// ref_clear completing from 2 edges before to 2 edges after a set 0 take; a
// request after the take is carried by the next window
task automatic test_ref_clear();
  logic [255:0] sets[$];
  logic [31:0] data;
  bit err;
  longint t0;
  reg_write(IfmRegCtrl, 32'h00D);
  for (int offset = -2; offset <= 3; offset++) begin
    scene_t scene = quiet_scene(40);
    scene.noise = 100;
    render(scene, sets);
    t0 = edge_count + 30;
    fork
      begin
        wait_edge(t0);
        send_window(sets, 8);
      end
      if (offset <= 2) begin
        write_at(t0 + offset, IfmRegCtrl, 32'h10D, err);
        apb_read(IfmRegCtrl, data, err);
        idle(20);
        apb_read(IfmRegCtrl, data, err);
      end
    join
    idle(int'(RefSettle));
    for (int s = 0; s < NumStreams; s++) reg_read(IfmWinRefLevel + 12'(4 * s), data);
  end

  // Two requests before one window, then a write of 0 to the bit
  reg_write(IfmRegCtrl, 32'h107);
  reg_write(IfmRegCtrl, 32'h107);
  reg_write(IfmRegCtrl, 32'h007);
  reg_read(IfmRegCtrl, data);
  send_scene(quiet_scene(10), 8);
  wait_drained();
  read_all();
endtask

// Windows longer than 8,191 sets with one stream masked on every set, so its
// count saturates; MAX_MASKED of 8,191 keeps the window repairable, 8,190 not
task automatic test_long_window();
  ifm_cfg_t cfg = default_cfg();
  cfg.modes = 4'b0111;
  cfg.clip = 16'd2000;
  set_watchdog(300_000);
  for (int i = 0; i < 2; i++) begin
    scene_t scene = quiet_scene(8300 - 100 * i);
    cfg.max_masked = 13'(8191 - i);
    write_cfg(cfg);
    add_burst(scene, 0, 8300, 16'h0001, 3000);
    add_burst(scene, 5000, 100, 16'hFF00, 3000);
    send_scene(scene, 8);
  end
  wait_drained();
  read_all();
endtask

// Input errors: spacing, framing outside and inside a window, refusal
task automatic test_input_errors();
  logic [255:0] sets[$];
  logic [31:0] data;
  reg_write(IfmRegCtrl, 32'h10B);
  reg_write(IfmRegIrqEn, 32'h03);

  // Sets closer than 8 clocks, with and without marks
  for (int gap = 1; gap < 8; gap++) begin
    send_set(quiet_set(0, 0), 1'b1, 1'b0);
    idle(gap - 1);
    send_set(quiet_set(1, 0), gap % 2 == 0, gap % 3 == 0);
    idle(8 - gap - 1);
    send_set(quiet_set(2, 0), 1'b0, 1'b0);
    idle(gap - 1);
    send_set(quiet_set(3, 0), 1'b0, 1'b1);
    idle(7);
    send_set(quiet_set(4, 0), 1'b0, 1'b1);
    idle(7);
    reg_read(IfmRegFlags, data);
    reg_write(IfmRegFlags, 32'h1F);
  end

  // Sets outside a window
  idle(20);
  send_set(quiet_set(5, 0), 1'b0, 1'b0);
  idle(7);
  send_set(quiet_set(6, 0), 1'b0, 1'b1);
  idle(3);
  reg_read(IfmRegFlags, data);
  reg_write(IfmRegFlags, 32'h02);

  // rx_first inside a window, also with rx_last
  make_window(sets, 20, 5, 2, 16'hFFFF, 20000);
  foreach (sets[n]) begin
    send_set(sets[n], n == 0 || n == 10, n == 15 ? 1'b0 : 1'b0);
    idle(7);
  end
  send_set(quiet_set(7, 0), 1'b1, 1'b1);
  idle(7);
  send_set(quiet_set(8, 0), 1'b1, 1'b1);
  idle(7);
  wait_drained();
  read_all();

  // Framing close of an open window as the fourth waiting one, then refusal
  make_window(sets, 64, 10, 2, 16'hFFFF, 20000);
  send_window(sets, 8);
  for (int i = 0; i < 2; i++) send_window('{quiet_set(i, 0)}, 8);
  send_set(quiet_set(3, 0), 1'b1, 1'b0);
  idle(7);
  send_set(quiet_set(4, 0), 1'b0, 1'b0);
  idle(7);
  send_set(quiet_set(5, 0), 1'b1, 1'b0);
  idle(7);
  reg_read(IfmRegStatus, data);
  reg_read(IfmRegFlags, data);
  send_set(quiet_set(6, 0), 1'b0, 1'b1);
  idle(7);
  wait_drained();
  reg_write(IfmRegFlags, 32'h1F);

  // Refusal while windows wait, a first inside a dropped window, then recovery
  make_window(sets, 64, 10, 2, 16'hFFFF, 20000);
  send_window(sets, 8);
  for (int i = 0; i < 3; i++) send_window('{quiet_set(i, 0)}, 8);
  send_set(quiet_set(1, 0), 1'b1, 1'b0);
  idle(7);
  send_set(quiet_set(2, 0), 1'b0, 1'b0);
  idle(7);
  reg_read(IfmRegStatus, data);
  send_set(quiet_set(3, 0), 1'b1, 1'b0);
  idle(7);
  send_set(quiet_set(4, 0), 1'b0, 1'b1);
  idle(7);
  send_set(quiet_set(5, 0), 1'b0, 1'b0);
  idle(7);
  wait_drained();
  send_window('{quiet_set(6, 0), quiet_set(7, 0)}, 8);
  wait_drained();
  check(model.windows_refused >= 1, "input errors: no window refused");
  read_all();
endtask

// cnt_clear writes around the snapshot clock of a window
task automatic test_cnt_clear();
  logic [255:0] sets[$];
  bit err;
  reg_write(IfmRegCtrl, 32'h10F);
  for (int offset = -2; offset <= 2; offset++) begin
    longint at;
    make_window(sets, 20, 5, 3, 16'hFFFF, 25000);
    send_window(sets, 8);
    at = last_output_edge();
    while (at < 0) begin
      @(negedge clk);
      at = last_output_edge();
    end
    write_at(at - 1 + offset, IfmRegCtrl, 32'h20F, err);
    read_all();
  end
  wait_drained();
  check(model.cnt_clear_at_copy == 1, "cnt_clear: no clear completed at a snapshot copy");
endtask

// Random windows, lengths, gaps, rates, settings and bursts
task automatic test_random(input int windows);
  reg_write(IfmRegCtrl, 32'h10B);
  reg_write(IfmRegIrqEn, rnd_range(0, 31));
  fork
    for (int w = 0; w < windows; w++) begin
      int choice = rnd_range(0, 15);
      int length = (choice < 4) ? rnd_range(1, 8) : (choice < 12) ? rnd_range(9, 140) :
          rnd_range(140, 400);
      int spacing = (rnd_range(0, 2) == 0) ? rnd_range(8, 20) : 8;
      scene_t scene = quiet_scene(length);
      logic [255:0] sets[$];
      scene.noise = rnd_range(0, 300);
      random_bursts(scene);
      render(scene, sets);
      foreach (sets[n]) begin
        bit first = (n == 0);
        bit last = (n == sets.size() - 1) && (rnd_range(0, 9) != 0);
        if (rnd_range(0, 199) == 0) idle(rnd_range(1, 7));
        send_set(sets[n], first, last);
        if (rnd_range(0, 99) == 0) begin
          send_set(rnd_set(), 1'(rnd()), 1'(rnd()));
          idle(spacing - 2);
        end else idle(spacing - 1);
      end
      if (rnd_range(0, 3) == 0) idle(rnd_range(0, 800));
    end
    for (int i = 0; i < windows; i++) begin
      ifm_cfg_t cfg = random_cfg();
      bit err;
      idle(rnd_range(100, 1200));
      case (rnd_range(0, 7))
        0: write_cfg(cfg);
        1: apb_write(IfmRegCtrl, {22'd0, rnd_range(0, 5) == 0, rnd_range(0, 3) == 0,
                                  4'd0, cfg.modes}, err);
        2: apb_write(IfmRegFlags, rnd(), err);
        3: apb_write_strb(12'(4 * rnd_range(0, 9)), rnd(), 4'(rnd()), err);
        default: read_some(3);
      endcase
    end
  join
  wait_drained();
  read_all();
  $display("RANDOM sets taken %0d sent %0d, windows %0d, refused %0d, overruns %0d, framings %0d",
           model.sets_taken, model.sets_sent, model.windows_opened, model.windows_refused,
           model.overruns, model.framings);
endtask

// Reset alone in mid-window and in mid-drain, then use at the first clock
task automatic test_reset();
  logic [255:0] sets[$];
  logic [31:0] data;
  bit err;
  reg_write(IfmRegCtrl, 32'h10F);
  make_window(sets, 150, 20, 4, 16'hFFFF, 20000);
  sets = sets[0:99];
  foreach (sets[n]) begin
    send_set(sets[n], n == 0, 1'b0);
    idle(7);
  end
  reset_dut(1);
  idle(5);
  read_all();
  reg_write(IfmRegCtrl, 32'h10F);
  make_window(sets, 90, 20, 4, 16'hFFFF, 20000);
  send_window(sets, 8);
  idle(200);
  reset_dut(2);
  idle(3);
  read_all();
  reg_write(IfmRegCtrl, 32'h10F);
  make_window(sets, 70, 0, 4, 16'hFFFF, 20000);
  send_window(sets, 8);
  wait_drained();

  // Input set and bus access in the first clock after the reset
  reset_dut(3);
  fork
    send_window(sets, 8);
    apb_write(IfmRegCtrl, 32'h10F, err);
  join
  reset_dut(2);
  fork
    send_window(sets, 8);
    apb_read(IfmRegMask, data, err);
  join
  wait_drained();
  read_all();
endtask

// Sustained rate over at least 1,000 windows, in runs of one window length
task automatic test_throughput();
  int lengths[20] = '{1, 2, 3, 5, 8, 13, 21, 34, 55, 64, 65, 90, 1, 4, 16, 40, 63, 2, 7, 30};
  int per_length = 50;
  longint first_edge;
  logic [255:0] sets[$];
  set_watchdog(2_000_000);
  reg_write(IfmRegCtrl, 32'h10B);
  first_edge = edge_count;
  foreach (lengths[i]) begin
    // Let the queue empty before a run of shorter windows, which could not keep up
    if (i > 0 && lengths[i] < lengths[i-1]) idle(SetPeriod * DelaySets);
    for (int w = 0; w < per_length; w++) begin
      scene_t scene = quiet_scene(lengths[i]);
      if (w % 3 == 0) add_burst(scene, 0, 3, 16'hFFFF, 20000);
      render(scene, sets);
      send_window(sets, 8);
    end
  end
  wait_drained();
  read_all();
  check(model.sets_taken == model.sets_sent && model.windows_refused == 0 &&
            model.overruns == 0 && outputs_checked == model.sets_taken,
        "throughput: a set was lost or refused");
  $display("THROUGHPUT windows %0d sets taken %0d sets out %0d in %0d clocks, refused %0d",
           model.windows_opened, model.sets_taken, outputs_checked, edge_count - first_edge,
           model.windows_refused);
endtask

// Take-to-output delay of every set, printed
task automatic test_latency();
  scene_t scene;
  reg_write(IfmRegCtrl, 32'h10B);
  scene = quiet_scene(1);
  send_scene(scene, 8);
  wait_drained();
  $display("LATENCY one-set window: take to output %0d clocks", delay_max);
  scene = quiet_scene(200);
  send_scene(scene, 8);
  wait_drained();
  $display("LATENCY take to output: %0d to %0d clocks over %0d sets", delay_min, delay_max,
           outputs_checked);
  check(delay_min == Latency + SetPeriod && delay_max == DelaySets * SetPeriod + Latency,
        "latency: delays differ from the timing rules");
endtask

// Sticky flags, the clear at the set edge, and the interrupt
task automatic test_flags();
  logic [255:0] sets[$];
  logic [31:0] data;
  bit err;
  reg_write(IfmRegIrqEn, 32'h1F);
  reg_write(IfmRegCtrl, 32'h10F);
  reg_write(IfmRegMaxMasked, 0);
  for (int offset = -1; offset <= 2; offset++) begin
    longint at;
    make_window(sets, 10, 3, 2, 16'hFFFF, 25000);
    send_window(sets, 8);
    at = last_output_edge();
    while (at < 0) begin
      @(negedge clk);
      at = last_output_edge();
    end
    write_at(at - 1 + offset, IfmRegFlags, 32'h18, err);
    reg_read(IfmRegFlags, data);
    send_set(quiet_set(0, 0), 1'b0, 1'b0);
    write_at(edge_count + 3, IfmRegFlags, 32'h02, err);
    reg_read(IfmRegFlags, data);
    reg_write(IfmRegFlags, 32'h1F);
    idle(20);
    for (int b = 0; b < 5; b++) reg_write(IfmRegIrqEn, 1 << b);
    reg_write(IfmRegIrqEn, 32'h1F);
  end
  wait_drained();
  read_all();
  check(model.clears_met() >= 2, $sformatf("flags: %0d clears met a set at their edge",
                                           model.clears_met()));
endtask

// Window past 65,535 sets, so its length saturates
task automatic test_huge_window();
  scene_t scene;
  ifm_cfg_t cfg = default_cfg();
  cfg.modes = 4'b0111;
  cfg.clip = 16'd2000;
  write_cfg(cfg);
  scene = quiet_scene(65600);
  scene.amplitude = 500;
  add_burst(scene, 0, 65600, 16'h8000, 3000);
  add_burst(scene, 30000, 9000, 16'h0001, 3000);
  set_watchdog(800_000);
  send_scene(scene, 8);
  wait_drained();
  read_all();
endtask

// Dense traffic: short windows at the full rate, so the queue fills and
// windows are refused, with framing, spacing errors and setting changes
task automatic test_random_dense(input int windows);
  reg_write(IfmRegCtrl, 32'h10F);
  reg_write(IfmRegIrqEn, 32'h1F);
  fork
    for (int w = 0; w < windows; w++) begin
      int length = (rnd_range(0, 4) == 0) ? rnd_range(60, 90) : rnd_range(1, 6);
      scene_t scene = quiet_scene(length);
      logic [255:0] sets[$];
      random_bursts(scene);
      render(scene, sets);
      foreach (sets[n]) begin
        bit last = (n == sets.size() - 1) && (rnd_range(0, 5) != 0);
        int gap = (rnd_range(0, 30) == 0) ? rnd_range(1, 7) : 8;
        send_set(sets[n], n == 0, last);
        idle(gap - 1);
      end
    end
    for (int i = 0; i < windows / 2; i++) begin
      bit err;
      idle(rnd_range(0, 60));
      case (rnd_range(0, 5))
        0: write_cfg(random_cfg());
        1: apb_write(IfmRegFlags, rnd(), err);
        2: apb_write(IfmRegCtrl, {22'd0, rnd_range(0, 3) == 0, rnd_range(0, 3) == 0, 4'd0,
                                  4'(rnd())}, err);
        default: read_some(4);
      endcase
    end
  join
  wait_drained();
  read_all();
  $display("DENSE sets taken %0d sent %0d, windows %0d, refused %0d, overruns %0d, framings %0d",
           model.sets_taken, model.sets_sent, model.windows_opened, model.windows_refused,
           model.overruns, model.framings);
  check(model.windows_refused > 0, "dense: no window was refused");
endtask

// STATUS and FLAGS read at every clock offset around closes, ticks and refusals
task automatic test_status_walk();
  reg_write(IfmRegCtrl, 32'h10B);
  reg_write(IfmRegClip, 32'd2900);
  reg_write(IfmRegIrqEn, 32'h1F);
  for (int phase = 0; phase < 8; phase++) begin
    fork
      begin
        send_scene(quiet_scene(70), 8);
        for (int i = 0; i < 8; i++) send_scene(quiet_scene(1 + i % 2), 8);
      end
      begin
        logic [31:0] data;
        bit err;
        idle(phase);
        for (int i = 0; i < 250; i++) begin
          apb_read((i % 2 == 0) ? IfmRegStatus : IfmRegFlags, data, err);
          if (i % 40 == 39) apb_write(IfmRegFlags, 32'h1F, err);
        end
      end
    join
    wait_drained();
  end
  read_all();
endtask

// Differences placed on the floor, on k times R8 and one above, and samples on
// the clip level, each built from the model's R of the stream before the set,
// after 30 sets on the floor that raise R from zero
task automatic test_thresholds();
  int floors[3] = '{20, 40, 300};
  int ks[3] = '{128, 32, 255};
  int equal = 0;
  reg_write(IfmRegMask, 32'h0301_0210);
  foreach (floors[i]) begin
    logic [SetW-1:0] set;
    int x[NumStreams];
    int clip_level = 1000 + 500 * i;
    reg_write(IfmRegThresh, {4'(3 + 4 * i), 8'(ks[i]), 16'(floors[i])});
    reg_write(IfmRegClip, clip_level);
    reg_write(IfmRegCtrl, 32'h105);
    foreach (x[s]) x[s] = 0;
    for (int n = 0; n < 120; n++) begin
      for (int s = 0; s < NumStreams; s++) begin
        longint r8 = model.ref_level[s] >>> 15;
        longint level = longint'(ks[i]) * r8;
        int a;
        case (s % 6)
          0: a = int'(level / 1024);
          1: a = int'(level / 1024) + 1;
          2: a = floors[i];
          3: a = floors[i] + 1;
          4: a = (n % 3 == 0) ? floors[i] + 5 : rnd_range(0, floors[i] + 2);
          default: a = int'(level / 1024) + ((n % 2 == 0) ? 0 : 1);
        endcase
        if (n < 30) a = floors[i];
        if (a > 20000) a = 20000;
        if (n > 0 && s % 6 == 0 && longint'(a) * 1024 == level && a > floors[i]) equal++;
        if (n == 0) x[s] = 0;
        else x[s] = (x[s] > 0) ? x[s] - a : x[s] + a;
        if (s == 15 && n % 10 == 5) x[s] = (n % 20 == 5) ? clip_level : -clip_level + 1;
        if (s == 14 && n % 10 == 5) x[s] = (n % 20 == 5) ? clip_level - 1 : -clip_level;
        set[SampleW*s+:SampleW] = SampleW'(x[s]);
      end
      send_set(set, n == 0, n == 119);
      idle(7);
    end
  end
  wait_drained();
  read_all();
  $display("THRESHOLDS %0d differences exactly on k times R8 above the floor", equal);
  check(equal > 0, "thresholds: no difference fell exactly on k times R8");
endtask

// Snapshot registers read with the setup two edges and one edge before the
// clock of out_last_o, so the read sees the old and then the new figures
task automatic test_snapshot_edge();
  logic [255:0] sets[$];
  logic [31:0] data;
  bit err;
  reg_write(IfmRegCtrl, 32'h10F);
  reg_write(IfmRegMaxMasked, 32'd2);
  for (int i = 0; i < 24; i++) begin
    longint at;
    logic [11:0] addr;
    case (i / 2 % 4)
      0: addr = IfmRegWinStatus;
      1: addr = IfmRegCntWindows;
      2: addr = IfmRegFlags;
      default: addr = IfmWinCount;
    endcase
    make_window(sets, 1 + i % 5, 0, 3, 16'hFFFF, 25000);
    send_window(sets, 8);
    at = last_output_edge();
    while (at < 0) begin
      @(negedge clk);
      at = last_output_edge();
    end
    wait_edge(at - 2 + (i % 2));
    apb_read(addr, data, err);
    check(model.bus_done.setup == at - 2 + (i % 2), "snapshot edge: read not at its edge");
    wait_drained();
    reg_write(IfmRegFlags, 32'h18);
  end
  read_all();
endtask

// Dispatch
task automatic ifm_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "model_timing": test_model_timing();
    "model_refusal": test_model_refusal();
    "model_detect": test_model_detect();
    "model_mask": test_model_mask();
    "model_regs": test_model_regs();
    "model_flags": test_model_flags();
    "model_snapshot": test_model_snapshot();
    "smoke": test_smoke();
    "registers": test_registers();
    "set_detect": test_set_detect();
    "set_mask": test_set_mask();
    "set_taper": test_set_taper();
    "set_modes": test_set_modes();
    "bursts": test_bursts();
    "short_windows": test_short_windows();
    "i1_refusal": test_i1_refusal();
    "i2_framing": test_i2_framing();
    "i3_sustained_8": test_i3_sustained(8);
    "i3_sustained_12": test_i3_sustained(12);
    "i4_bootstrap": test_i4_bootstrap();
    "settings_timing": test_settings_timing();
    "ref_clear": test_ref_clear();
    "long_window": test_long_window();
    "input_errors": test_input_errors();
    "cnt_clear": test_cnt_clear();
    "random": test_random(40);
    "reset": test_reset();
    "throughput": test_throughput();
    "latency": test_latency();
    "huge_window": test_huge_window();
    "random_dense": test_random_dense(300);
    "status_walk": test_status_walk();
    "thresholds": test_thresholds();
    "snapshot_edge": test_snapshot_edge();
    "flags": test_flags();
    default: found = 1'b0;
  endcase
endtask
