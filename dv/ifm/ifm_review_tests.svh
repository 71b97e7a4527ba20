// Interference block corner tests

// Edge of the last tick of the head of the drain chain
function automatic longint head_last_tick();
  if (model.waiting.size() == 0) return -1;
  return model.waiting[0].next_tick + SetPeriod * longint'(model.waiting[0].ticks_left - 1);
endfunction

// Set with every stream at one value and chosen streams at another
function automatic logic [SetW-1:0] mixed_set(int base, logic [NumStreams-1:0] hit, int value);
  logic [SetW-1:0] set = flat_set(base);
  for (int s = 0; s < NumStreams; s++) if (hit[s]) set[SampleW*s+:SampleW] = SampleW'(value);
  return set;
endfunction

// Queue collisions at the last tick of the head
// Window A drains while one-set windows B and C wait and D is open. At the
// edge of A's last tick an rx_first closes D by framing, and the new set
// opens E, which may close at once. A variant one tick earlier is refused.
task automatic test_rv_queue_collide();
  reg_write(IfmRegCtrl, 32'h10F);
  for (int variant = 0; variant < 6; variant++) begin
    longint a;
    longint e;
    longint t;
    int refused_before = int'(model.windows_refused);
    $display("rv_queue_collide: variant %0d", variant);
    wait_edge(edge_count + 3);
    a = edge_count + 1;
    for (int n = 0; n < 20; n++) send_set_at(a + 8 * n, quiet_set(n, 8), n == 0, n == 19);
    a = a + 8 * 19;
    send_set_at(a + 8, quiet_set(0, 8), 1'b1, 1'b1);
    send_set_at(a + 16, quiet_set(1, 8), 1'b1, 1'b1);
    e = head_last_tick();
    t = a + 24;
    send_set_at(t, quiet_set(2, 8), 1'b1, variant == 5);
    if (variant != 5) begin
      for (t = t + 8; t < e - 8; t += 8) send_set_at(t, quiet_set(3, 8), 1'b0, 1'b0);
    end
    check(model.waiting.size() == ((variant == 5) ? 4 : 3),
          $sformatf("rv_queue_collide: %0d windows wait before the collision",
                    model.waiting.size()));
    case (variant)
      // Framing close and a one-set window at the last tick
      0: send_set_at(e, burst_set(quiet_set(4, 8), 0, 16'hFFFF, 25000), 1'b1, 1'b1);
      // Framing close and a new open window at the last tick
      1: begin
        send_set_at(e, quiet_set(4, 8), 1'b1, 1'b0);
        send_set_at(e + 8, quiet_set(5, 8), 1'b0, 1'b1);
      end
      // The same one tick earlier, so the new window is refused
      2: begin
        send_set_at(e - 8, quiet_set(4, 8), 1'b1, 1'b0);
        send_set_at(e, quiet_set(5, 8), 1'b0, 1'b0);
        send_set_at(e + 8, quiet_set(6, 8), 1'b0, 1'b1);
        send_set_at(e + 16, quiet_set(7, 8), 1'b0, 1'b0);
      end
      // A set with rx_last in the edge of the last tick closes D normally
      3: send_set_at(e, quiet_set(4, 8), 1'b0, 1'b1);
      // An early rx_first with rx_last is dropped, then one comes at the last tick
      4: begin
        send_set_at(e - 13, quiet_set(4, 8), 1'b1, 1'b1);
        send_set_at(e, quiet_set(5, 8), 1'b1, 1'b1);
      end
      // Four windows wait and a one-set window comes at the last tick
      default: send_set_at(e, quiet_set(4, 8), 1'b1, 1'b1);
    endcase
    wait_drained();
    if (variant == 2)
      check(model.windows_refused == refused_before + 1, "rv_queue_collide: no refusal");
    else
      check(model.windows_refused == refused_before,
            $sformatf("rv_queue_collide: variant %0d refused a window", variant));
    read_all();
  end
  check(model.take_with_tick > 0, "rv_queue_collide: no take met a tick");
endtask

// Guard and taper extremes at the window edges
// Clipped samples on a few streams at set 0, sets 30 to 33, set 63 to 65
// and the last set, for windows of 1 to 97 sets, with both guards at 31
// and then other guard pairs.
task automatic test_rv_guard_edges();
  int lengths[$] = '{1, 2, 3, 31, 32, 33, 63, 64, 65, 66, 96, 97};
  logic [IfmDataW-1:0] masks[$] = '{32'h061F_1F01, 32'h0600_1F01, 32'h061F_0001,
                                    32'h0600_0001, 32'h0101_1F01, 32'h021E_0110};
  reg_write(IfmRegClip, 32'd20000);
  foreach (masks[m]) begin
    reg_write(IfmRegMask, masks[m]);
    reg_write(IfmRegCtrl, (m % 2 == 0) ? 32'h107 : 32'h10B);
    foreach (lengths[i]) begin
      logic [255:0] sets[$];
      int length = lengths[i];
      $display("rv_guard_edges: mask %08h length %0d", masks[m], length);
      for (int n = 0; n < length; n++) begin
        logic [NumStreams-1:0] hit = '0;
        if (n == 0) hit[0] = 1'b1;
        if (n == 30) hit[1] = 1'b1;
        if (n == 31) hit[2] = 1'b1;
        if (n == 32 || n == 33) hit[3] = 1'b1;
        if (n == 63) hit[4] = 1'b1;
        if (n == 64) hit[5] = 1'b1;
        if (n == 65) hit[6] = 1'b1;
        if (n == length - 1) hit[7] = 1'b1;
        if (n == length - 32 || n == length - 31) hit[8] = 1'b1;
        sets.push_back(mixed_set(100 * (n % 2), hit, 30000));
      end
      send_window(sets, 8 + (i % 3));
      if (model.waiting.size() >= 3) wait_drained();
    end
    wait_drained();
    read_all();
  end
endtask

// Full-scale samples under every taper weight
// Stream s of each set holds -32768 except where a jump masks it, so the
// sets at distances 1 to 31 from the mask carry every weight of the table.
task automatic test_rv_weights();
  reg_write(IfmRegThresh, {4'd4, 8'd16, 16'd1000});
  reg_write(IfmRegClip, 32'd65535);
  for (int taper = 0; taper <= 6; taper++) begin
    logic [255:0] sets[$];
    $display("rv_weights: taper code %0d", taper);
    reg_write(IfmRegMask, {5'd0, 3'(taper), 24'h00_0001});
    reg_write(IfmRegCtrl, 32'h107);
    for (int n = 0; n < 100; n++) begin
      logic [NumStreams-1:0] hit = '0;
      for (int s = 0; s < NumStreams; s++) if (n == 40 + s) hit[s] = 1'b1;
      sets.push_back(mixed_set(-32768, hit, 0));
    end
    send_window(sets, 8);
    wait_drained();
  end
  read_all();
endtask

// Reference level at its largest
// Alternate full-scale samples with no flag possible, so every level climbs
// to the top, and then judge steps against it with the largest k.
task automatic test_rv_ref_max();
  logic [255:0] sets[$];
  reg_write(IfmRegClip, 32'd65535);
  for (int shift = 1; shift <= 2; shift++) begin
    $display("rv_ref_max: shift %0d", shift);
    reg_write(IfmRegThresh, {4'(shift), 8'd255, 16'd65535});
    reg_write(IfmRegCtrl, 32'h105);
    sets.delete();
    for (int n = 0; n < 200; n++)
      sets.push_back(flat_set((n % 2 == 0) ? 32767 : -32768));
    send_window(sets, 8);
    wait_drained();
    idle(40);
    read_all();
    check(model.ref_level[0] > (longint'(65534) << 23),
          $sformatf("rv_ref_max: level %0d short of the top", model.ref_level[0] >>> 23));
    reg_write(IfmRegThresh, {4'(shift), 8'd255, 16'd0});
    reg_write(IfmRegCtrl, 32'h005);
    sets.delete();
    for (int n = 0; n < 80; n++) sets.push_back(flat_set((n % 2 == 0) ? 32767 : -32768));
    send_window(sets, 8);
    reg_write(IfmRegThresh, {4'(shift), 8'd1, 16'd0});
    sets.delete();
    for (int n = 0; n < 80; n++) sets.push_back(flat_set((n % 2 == 0) ? 32767 : -32768));
    send_window(sets, 8);
    wait_drained();
    idle(40);
    read_all();
  end
endtask

// Resets at every edge of a take of a long window, then a window at once
task automatic test_rv_reset_edges();
  logic [255:0] sets[$];
  make_window(sets, 80, 66, 3, 16'hFFFF, 25000);
  for (int offset = 0; offset < 10; offset++) begin
    longint t;
    $display("rv_reset_edges: reset %0d edges after the take of set 70", offset);
    reg_write(IfmRegCtrl, 32'h10F);
    wait_edge(edge_count + 2);
    t = edge_count + 1;
    for (int n = 0; n <= 70; n++) send_set_at(t + 8 * n, sets[n], n == 0, 1'b0);
    if (offset > 0) wait_edge(t + 8 * 70 + offset);
    reset_dut(1);
    send_window(sets, 8);
    wait_drained();
  end

  // Reset during the drain, between two ticks and at a tick
  for (int offset = 0; offset < 3; offset++) begin
    longint e;
    reg_write(IfmRegCtrl, 32'h10F);
    send_window(sets, 8);
    e = head_last_tick();
    wait_edge(e - 100 + offset);
    reset_dut(2);
    read_all();
    send_window(sets[0:9], 8);
    wait_drained();
  end
  read_all();
endtask

// Requests at the edge of a set 0 take
// A ref_clear and a settings write complete from two edges before to two
// edges after the take, and CTRL is read with its value taken around it.
task automatic test_rv_open_edges();
  logic [255:0] sets[$];
  logic [31:0] data;
  bit err;
  make_window(sets, 4, 1, 1, 16'hFFFF, 25000);
  reg_write(IfmRegCtrl, 32'h007);

  // Write a ref_clear and new settings at the edges around the take
  for (int offset = -2; offset <= 2; offset++) begin
    longint t = edge_count + 12;
    $display("rv_open_edges: write completes %0d edges from the take", offset);
    fork
      write_at(t + offset, IfmRegCtrl, 32'h10F, err);
      send_set_at(t, sets[0], 1'b1, 1'b0);
    join
    check(!err, "rv_open_edges: write refused");
    for (int n = 1; n < 4; n++) send_set_at(t + 8 * n, sets[n], 1'b0, n == 3);
    wait_drained();
    reg_write(IfmRegCtrl, 32'h007);
    send_window(sets, 8);
    wait_drained();
    apb_read(IfmRegCtrl, data, err);
  end

  // Read CTRL with its value taken around the take of a pending request
  for (int read_at = -2; read_at <= 2; read_at++) begin
    longint t;
    $display("rv_open_edges: CTRL read with its value at %0d edges from the take", read_at);
    reg_write(IfmRegCtrl, 32'h107);
    t = edge_count + 12;
    fork
      begin
        wait_edge(t + read_at - 1);
        apb_read(IfmRegCtrl, data, err);
      end
      send_set_at(t, sets[0], 1'b1, 1'b1);
    join
    check(model.bus_done.setup == t + read_at - 1, "rv_open_edges: read not at its edge");
    wait_drained();
  end
  read_all();
endtask

// Dispatch
task automatic review_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rv_queue_collide": test_rv_queue_collide();
    "rv_guard_edges": test_rv_guard_edges();
    "rv_weights": test_rv_weights();
    "rv_ref_max": test_rv_ref_max();
    "rv_reset_edges": test_rv_reset_edges();
    "rv_open_edges": test_rv_open_edges();
    default: found = 1'b0;
  endcase
endtask
