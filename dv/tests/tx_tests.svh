// Transmitter select and phase offset tests

task automatic tx_test_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "tx_offset_frames": tx_test_offset_frames();
    "tx_select": tx_test_select();
    "tx_cascade": tx_test_cascade();
    default: found = 1'b0;
  endcase
endtask

localparam int unsigned TxShortChirp = MinIdle + MinRamp + MinReturn;
localparam int unsigned TxOffsetEntries = 3;
localparam int unsigned TxOffsetLoops = 2;
localparam int unsigned TxCascadeEntries = NumTx + 1;

// What the outputs showed, kept apart from the model: per chirp the OR of tx_en_o and the phase
// words at its start, and the clock of every high frame_start_o
bit tx_watch = 1'b0;
bit [NumTx-1:0] tx_seen_mask[$];
bit [PcodeW-1:0] tx_seen_phase[$];
longint unsigned tx_seen_frame_clk[$];

always @(negedge clk) begin
  if (tx_watch && rst_n && current_cycle >= 0) begin
    if (frame_start === 1'b1) tx_seen_frame_clk.push_back(clk_count);
    if (clk_count == pfd_edge_clk) begin
      if (chirp_start === 1'b1) begin
        tx_seen_mask.push_back(tx_en);
        tx_seen_phase.push_back(tx_phase);
      end else if (tx_seen_mask.size() > 0) begin
        tx_seen_mask[$] |= tx_en;
      end
    end
  end
end

function automatic void tx_watch_clear();
  tx_seen_mask.delete();
  tx_seen_phase.delete();
  tx_seen_frame_clk.delete();
endfunction

// Phase words plus offsets per transmitter, modulo 256, computed apart from the model
function automatic bit [PcodeW-1:0] tx_add(bit [PcodeW-1:0] words, bit [PcodeW-1:0] offsets);
  bit [PcodeW-1:0] sum;
  for (int t = 0; t < NumTx; t++) sum[PhaseW*t+:PhaseW] = 8'(words[PhaseW*t+:PhaseW] + offsets[PhaseW*t+:PhaseW]);
  return sum;
endfunction

function automatic bit [PcodeW-1:0] tx_random_offsets();
  bit [PcodeW-1:0] value;
  value = random_pcode();
  if (value == tx_offset) value[0] = !value[0];
  return value;
endfunction

// Clock number of the PFD edge of output cycle n, from a negedge after PFD edge 0
function automatic longint unsigned tx_edge_clk(longint cycle);
  return pfd_edge_clk + longint'(ClocksPerPfd) * (cycle - current_cycle);
endfunction

// Sync on a random edge and return the clock of the PFD edge at which the frame's first chirp
// starts on the outputs
task automatic tx_sync(output longint first_cycle, output longint unsigned first_edge);
  sync_edge(rnd() % ClocksPerPfd);
  first_cycle = last_sync_pfd + SyncToChirp;
  first_edge = tx_edge_clk(first_cycle);
endtask

// Phase words and chirps seen in one frame against the table of the test
task automatic tx_check_frame(string what, int unsigned first_chirp, int unsigned chirps,
                              bit [PcodeW-1:0] codes[$], bit [NumTx-1:0] masks[$],
                              bit [PcodeW-1:0] offsets);
  if (tx_seen_phase.size() != first_chirp + chirps) begin
    tb_error($sformatf("%s: %0d chirp starts seen, expected %0d", what,
                       tx_seen_phase.size() - first_chirp, chirps));
    return;
  end
  for (int n = 0; n < int'(chirps); n++) begin
    bit [PcodeW-1:0] expected;
    expected = tx_add(codes[n%codes.size()], offsets);
    if (tx_seen_phase[first_chirp+n] !== expected)
      tb_error($sformatf("%s chirp %0d: tx_phase_o %h, expected %h", what, n,
                         tx_seen_phase[first_chirp+n], expected));
    if (tx_seen_mask[first_chirp+n] !== masks[n%masks.size()])
      tb_error($sformatf("%s chirp %0d: tx_en_o %h over the chirp, expected %h", what, n,
                         tx_seen_mask[first_chirp+n], masks[n%masks.size()]));
  end
endtask

// Offset schemes, named by where the changes lie around the frame's first PFD edge F
typedef enum int {
  TxBefore,
  TxAt,
  TxAfter,
  TxAround,
  TxMidFrame,
  TxEveryClock
} tx_scheme_e;

// Drive tx_offset_i for one frame and return the value that PFD edge F sees
// Each change is made at the negedge before the edge that sees it first.
task automatic tx_drive_frame(tx_scheme_e scheme, longint unsigned first_edge,
                              longint unsigned end_clk, output bit [PcodeW-1:0] sampled,
                              output int unsigned changes);
  changes = 0;
  while (clk_count < end_clk) begin
    longint unsigned next_edge;
    bit change;
    next_edge = clk_count + 1;
    case (scheme)
      TxBefore: change = (next_edge == first_edge - 1);
      TxAt: change = (next_edge == first_edge);
      TxAfter: change = (next_edge == first_edge + 1);
      TxAround: change = (next_edge + 6 >= first_edge) && (next_edge <= first_edge + 6);
      TxMidFrame:
      change = (next_edge == first_edge - 20) ||
          (next_edge > first_edge && (next_edge - first_edge) % 37 == 0);
      default: change = 1'b1;
    endcase
    if (change) begin
      tx_offset = tx_random_offsets();
      changes++;
    end
    if (next_edge == first_edge) sampled = tx_offset;
    @(negedge clk);
  end
endtask

// Three entries of profile 0 with random phase codes, two loops, frames until disarmed
task automatic tx_offset_config(output bit [PcodeW-1:0] codes[$]);
  tb_profile_t prof;
  prof = short_profile();
  prof.tx_mask = 16'hFFFF;
  write_profile(0, prof);
  codes.delete();
  for (int j = 0; j < TxOffsetEntries; j++) begin
    codes.push_back(random_pcode());
    write_pcode(j, codes[j]);
    write_chirp(j, 16'(j * 64), 8'd0, 8'(j), 3'd0);
  end
  write_frame(0, TxOffsetEntries - 1, TxOffsetLoops, 0);
  apb_write(RegCalAdvance, 32'd0);
  commit();
  arm();
endtask

// Offsets changed at many clocks around each frame's first chirp start and inside the frame
task automatic tx_test_offset_frames();
  bit [PcodeW-1:0] codes[$];
  bit [NumTx-1:0] masks[$];
  int unsigned frames;
  int unsigned chirps;
  longint unsigned frame_clocks;
  set_watchdog(2_000_000);
  frames = 14;
  chirps = TxOffsetEntries * TxOffsetLoops;
  frame_clocks = longint'(chirps * TxShortChirp * ClocksPerPfd);
  masks = '{16'hFFFF};
  $display("tx_offset_frames: %0d frames of %0d chirps, %0d clocks each", frames, chirps,
           frame_clocks);
  tx_offset_config(codes);
  tx_watch_clear();
  tx_watch = 1'b1;

  for (int f = 0; f <= int'(frames); f++) begin
    tx_scheme_e scheme;
    longint first_cycle;
    longint unsigned first_edge;
    bit [PcodeW-1:0] held_before;
    bit [PcodeW-1:0] sampled;
    int unsigned changes;
    int unsigned chirps_before;
    int unsigned strobes_before;

    // Reset once with offsets held, then program again and go on
    if (f == int'(frames)) begin
      $display("  reset with offsets held, then one more frame");
      reset_dut(4);
      if (model.offset_held != '0) tb_error("model offsets not cleared by reset");
      wait_pfd(2);
      tx_offset_config(codes);
      tx_watch_clear();
    end

    scheme = tx_scheme_e'(f % 6);
    held_before = tx_offset;
    chirps_before = tx_seen_phase.size();
    strobes_before = tx_seen_frame_clk.size();
    tx_sync(first_cycle, first_edge);
    tx_drive_frame(scheme, first_edge, first_edge + frame_clocks + 30, sampled, changes);
    wait_frames_done(20_000);
    $display("  frame %0d: %s, %0d changes, first chirp in cycle %0d at clock %0d, offsets %h", f,
             scheme.name(), changes, first_cycle, first_edge, sampled);

    // The test's own view of the sampled value
    if (scheme == TxAfter && sampled !== held_before)
      tb_error($sformatf("frame %0d: a change after F reached the sample", f));
    if ((scheme == TxBefore || scheme == TxAt) && sampled === held_before)
      tb_error($sformatf("frame %0d: the change before F did not reach the sample", f));

    // The frame strobe, once at F
    if (tx_seen_frame_clk.size() != strobes_before + 1)
      tb_error($sformatf("frame %0d: frame_start_o high in %0d clocks, expected 1", f,
                         tx_seen_frame_clk.size() - strobes_before));
    else if (tx_seen_frame_clk[$] != first_edge)
      tb_error($sformatf("frame %0d: frame_start_o at clock %0d, expected %0d", f,
                         tx_seen_frame_clk[$], first_edge));

    // Every phase word of the frame with the sampled offsets, and the model's sample
    tx_check_frame($sformatf("frame %0d", f), chirps_before, chirps, codes, masks, sampled);
    if (model.offset_held != sampled)
      tb_error($sformatf("frame %0d: model holds offsets %h, the test sampled %h", f,
                         model.offset_held, sampled));
    if (tx_phase !== tx_add(codes[(chirps-1)%codes.size()], sampled))
      tb_error($sformatf("frame %0d: tx_phase_o %h after the frame, expected %h", f, tx_phase,
                         tx_add(codes[(chirps-1)%codes.size()], sampled)));
    wait_pfd(rnd_range(0, 40));
  end

  tx_watch = 1'b0;
  expect_equal("offset samples since the reset", model.offsets_taken, 1);
  disarm();
  check_flags("tx_offset_frames end");
endtask

// Select with and without the profile's mask bit, select disabled, and reserved bits of word 1
task automatic tx_test_select();
  tb_profile_t prof;
  bit [NumTx-1:0] prof_mask[4];
  bit [NumTx-1:0] masks[$];
  bit [PcodeW-1:0] codes[$];
  bit [31:0] words[$];
  int unsigned entries;
  int unsigned zero_chirps;
  int unsigned select_chirps;
  set_watchdog(2_000_000);
  prof_mask = '{16'hA5C3, 16'hFFFF, 16'h0000, 16'h5A3C};
  for (int p = 0; p < 4; p++) begin
    prof = short_profile();
    prof.tx_mask = prof_mask[p];
    write_profile(p, prof);
  end

  // Word 1 of every entry: each transmitter on profile 0, then selects that must not act, other
  // profiles, and reserved bits set
  for (int t = 0; t < NumTx; t++) words.push_back(chirp_word1(3'd0, 1'b1, 4'(t)));
  words.push_back(chirp_word1(3'd0, 1'b0, 4'd5));
  words.push_back(chirp_word1(3'd0, 1'b0, 4'd2) | 32'hFFFF_FE08);
  words.push_back(chirp_word1(3'd1, 1'b1, 4'd9));
  words.push_back(chirp_word1(3'd1, 1'b1, 4'd15) | 32'h8000_0200);
  words.push_back(chirp_word1(3'd1, 1'b0, 4'd0));
  words.push_back(chirp_word1(3'd2, 1'b1, 4'd3));
  words.push_back(chirp_word1(3'd2, 1'b0, 4'd0));
  words.push_back(chirp_word1(3'd3, 1'b1, 4'd2));
  words.push_back(chirp_word1(3'd3, 1'b1, 4'd0) | 32'h0000_0008);
  words.push_back(chirp_word1(3'd3, 1'b0, 4'd11));
  entries = words.size();
  codes.push_back(random_pcode());
  write_pcode(0, codes[0]);
  zero_chirps = 0;
  select_chirps = 0;
  for (int j = 0; j < int'(entries); j++) begin
    bit [NumTx-1:0] mask;
    apb_write(WinChirp + ApbAddrW'(j * ChirpStride), {8'd0, 8'd0, 16'(j * 32)});
    apb_write(WinChirp + ApbAddrW'(j * ChirpStride + 4), words[j]);
    mask = prof_mask[words[j][2:0]];
    if (words[j][8]) begin
      mask &= NumTx'(1) << words[j][7:4];
      select_chirps++;
    end
    if (mask == 0) zero_chirps++;
    masks.push_back(mask);
  end
  $display("tx_select: %0d entries, %0d with a select, %0d with no transmitter", entries,
           select_chirps, zero_chirps);

  // Read word 1 back, reserved bits as zero
  for (int j = 0; j < int'(entries); j++) begin
    logic [31:0] value;
    apb_read(WinChirp + ApbAddrW'(j * ChirpStride + 4), value);
    if (value !== (words[j] & 32'h0000_01F7))
      tb_error($sformatf("entry %0d word 1 reads 0x%0h, written 0x%0h", j, value, words[j]));
  end

  write_frame(0, entries - 1, 2, 1);
  apb_write(RegCalAdvance, 32'd0);
  commit();
  tx_offset = random_pcode();
  arm();
  tx_watch_clear();
  tx_watch = 1'b1;
  sync_edge(rnd() % ClocksPerPfd);
  wait_frames_done(100_000);
  tx_watch = 1'b0;
  tx_check_frame("select frame", 0, 2 * entries, codes, masks, tx_offset);
  if (zero_chirps < 8 || select_chirps < NumTx)
    tb_error($sformatf("the table held %0d chirps with no transmitter and %0d selects",
                       zero_chirps, select_chirps));
  check_flags("tx_select end");
endtask

// Sixteen single-transmitter chirps on one profile and the reference again, three loops
task automatic tx_test_cascade();
  tb_profile_t prof;
  bit [NumTx-1:0] masks[$];
  bit [PcodeW-1:0] codes[$];
  int unsigned frames;
  int unsigned loops;
  set_watchdog(3_000_000);
  frames = 3;
  loops = 3;
  prof = short_profile();
  prof.tx_mask = 16'hFFFF;
  prof.ramp = 16'd100;
  prof.adc_start = 16'd10;
  prof.adc_len = 16'd80;
  prof.pd_step = pd_step_for(prof.ramp);
  prof.ret_step = ret_step_for(prof);
  write_profile(0, prof);
  for (int j = 0; j < int'(TxCascadeEntries); j++) begin
    int unsigned t;
    t = (j < NumTx) ? j : 0;
    codes.push_back(random_pcode());
    write_pcode(j, codes[j]);
    write_chirp(j, 16'd0, 8'd0, 8'(j), 3'd0, 1'b1, 4'(t));
    masks.push_back(NumTx'(1) << t);
  end
  write_frame(0, TxCascadeEntries - 1, loops, frames);
  apb_write(RegCalAdvance, 32'd0);
  commit();
  arm();
  $display("tx_cascade: %0d entries, %0d loops, %0d frames", TxCascadeEntries, loops, frames);

  tx_watch_clear();
  tx_watch = 1'b1;
  for (int f = 0; f < int'(frames); f++) begin
    bit [PcodeW-1:0] offsets;
    bit [NumTx-1:0] covered;
    int unsigned first_chirp;
    offsets = (f == 0) ? '0 : tx_random_offsets();
    tx_offset = offsets;
    first_chirp = tx_seen_phase.size();
    sync_edge(rnd() % ClocksPerPfd);
    wait_frames_done(200_000);
    $display("  frame %0d: %0d chirps, offsets %h", f, tx_seen_phase.size() - first_chirp, offsets);
    tx_check_frame($sformatf("cascade frame %0d", f), first_chirp, TxCascadeEntries * loops, codes,
                   masks, offsets);
    covered = '0;
    for (int n = int'(first_chirp); n < tx_seen_mask.size(); n++) covered |= tx_seen_mask[n];
    if (covered != '1) tb_error($sformatf("cascade frame %0d: transmitters %h enabled", f, covered));
  end
  tx_watch = 1'b0;
  expect_equal("frame strobes", tx_seen_frame_clk.size(), frames);
  check_flags("tx_cascade end");
endtask
