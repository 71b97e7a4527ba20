// Directed tests for the coverage plan

// Guard spans at both ends and inside the range, each with a burst, then
// clean windows at every taper code with MAX_MASKED at 0 and 8,191
task automatic cov_test_corners();
  int guards[3] = '{0, 9, 31};
  longint opened;
  int clean;
  ifm_cfg_t cfg;
  opened = model.windows_opened;

  // Guard spans
  cfg = default_cfg();
  cfg.modes = 4'b0111;
  foreach (guards[i]) begin
    foreach (guards[j]) begin
      scene_t scene = quiet_scene(48);
      cfg.guard_pre = 5'(guards[i]);
      cfg.guard_post = 5'(guards[j]);
      add_burst(scene, 20, 2, 16'hFFFF, 20000);
      write_cfg(cfg);
      send_scene(scene, 8);
    end
  end

  // Clean windows
  cfg = default_cfg();
  for (int code = 0; code <= int'(TaperMaxCode); code++) begin
    cfg.taper = 3'(code);
    cfg.max_masked = (code % 2 == 0) ? 13'd8191 : 13'd0;
    write_cfg(cfg);
    send_scene(quiet_scene(20), 8);
  end
  wait_drained();
  read_all();

  // Check that the stimulus reached its windows
  clean = 0;
  foreach (out_log[i]) if (out_log[i].last && !out_log[i].interfered) clean++;
  check(model.windows_opened - opened == 16 && model.windows_refused == 0,
        $sformatf("corners: %0d windows opened, %0d refused", model.windows_opened - opened,
                  model.windows_refused));
  check(clean >= 7, $sformatf("corners: %0d clean windows, expected 7", clean));
endtask

// A 64-set and a one-set window closed by framing, a one-set window closed
// by its last set, and a 64-set window closed by its last set
task automatic cov_test_framing();
  logic [255:0] sets[$];
  longint framings;
  reg_write(IfmRegCtrl, 32'h10F);
  framings = model.framings;

  // Framed windows
  make_window(sets, 64, 58, 6, 16'hFFFF, 20000);
  foreach (sets[n]) begin
    send_set(sets[n], n == 0, 1'b0);
    idle(7);
  end
  send_set(quiet_set(0, 8), 1'b1, 1'b0);
  idle(7);
  send_set(quiet_set(1, 8), 1'b1, 1'b1);
  idle(7);

  // Window closed by its last set
  make_window(sets, 64, 0, 3, 16'h0FF0, 20000);
  send_window(sets, 8);
  wait_drained();
  read_all();
  check(model.framings - framings == 2,
        $sformatf("framing: %0d framing events, expected 2", model.framings - framings));
  check(model.windows_refused == 0, "framing: a window was refused");
endtask

// Resets in idle, in mid-window, in mid-drain and in mid-transfer, each
// followed by a window that the model checks
task automatic cov_test_reset_phases();
  logic [255:0] sets[$];
  logic [255:0] after[$];
  bit err;
  make_window(sets, 80, 30, 4, 16'hFFFF, 20000);
  make_window(after, 20, 5, 3, 16'hFFFF, 20000);
  for (int phase = 0; phase < 4; phase++) begin
    reg_write(IfmRegCtrl, 32'h10F);

    // Bring the block to the phase
    case (phase)
      0: idle(10);
      1: begin
        for (int n = 0; n < 40; n++) begin
          send_set(sets[n], n == 0, 1'b0);
          idle(7);
        end
      end
      2: begin
        send_window(sets, 8);
        idle(100);
      end
      default: ;
    endcase

    // Reset, in the middle of a write for the last phase
    if (phase == 3) begin
      fork
        begin
          apb_write(IfmRegMask, 32'h0004_0408, err);
          check(err, "reset phases: write cut by the reset completed");
        end
        begin
          idle(1);
          check(model.bus_busy, "reset phases: no transfer in progress at the reset");
          reset_dut(2);
        end
      join
    end else begin
      check(!model.bus_busy, "reset phases: transfer in progress at the reset");
      check(model.open == (phase == 1), $sformatf("reset phases: window open %0b in phase %0d",
                                                  model.open, phase));
      check((model.waiting.size() != 0) == (phase == 2),
            $sformatf("reset phases: %0d windows waiting in phase %0d", model.waiting.size(),
                      phase));
      reset_dut(2);
    end

    // Window after the reset
    reg_write(IfmRegCtrl, 32'h10F);
    send_window(after, 8);
    wait_drained();
  end
  read_all();
endtask

// Dispatch
task automatic cov_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cov_corners": cov_test_corners();
    "cov_framing": cov_test_framing();
    "cov_reset_phases": cov_test_reset_phases();
    default: found = 1'b0;
  endcase
endtask
