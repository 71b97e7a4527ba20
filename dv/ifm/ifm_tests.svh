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
  check(!p.err && p.rdata == 32'h0620_0040, $sformatf("regs: THRESH reset 0x%08h", p.rdata));
  p = probe_bus(m, t, 0, IfmRegMask, 0);
  check(!p.err && p.rdata == 32'h0404_0404, $sformatf("regs: MASK reset 0x%08h", p.rdata));
  p = probe_bus(m, t, 1, IfmRegThresh, 32'h0000_0000, 4'h8);
  check(p.err, "regs: THRESH shift 0 accepted");
  p = probe_bus(m, t, 1, IfmRegThresh, 32'h0000_0000, 4'h3);
  check(!p.err, "regs: THRESH floor write refused");
  p = probe_bus(m, t, 0, IfmRegThresh, 0);
  check(p.rdata == 32'h0620_0000, $sformatf("regs: THRESH after floor write 0x%08h", p.rdata));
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
  reg_read(IfmRegCntWindows, data);
  reg_read(IfmRegFlags, data);
  for (int i = 0; i < IfmWinCountWords; i++) reg_read(IfmWinCount + 12'(4 * i), data);
  check(outputs_checked == 100, $sformatf("smoke: %0d outputs checked", outputs_checked));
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
    "smoke": test_smoke();
    default: found = 1'b0;
  endcase
endtask
