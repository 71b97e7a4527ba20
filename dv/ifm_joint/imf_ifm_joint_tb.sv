// Chirp controller and interference block testbench

module imf_ifm_joint_tb;
  import imf_ifm_pkg::*;
  import imf_ifm_model_pkg::*;
  import imf_ifm_scene_pkg::*;

  localparam int unsigned ClocksPerPfd = imf_pkg::ClocksPerPfd;
  localparam int unsigned ChirpAddrW = imf_pkg::ApbAddrW;
  localparam int unsigned ApbTimeout = 64;
  localparam int unsigned ErrorsShown = 30;
  localparam int unsigned DrainLimit = 20_000;
  localparam longint unsigned WatchdogClocks = 400_000;

  // Frame of the chirp controller, in PFD cycles
  // One set every 12 clocks is one set every 4 PFD cycles, so an ADC window
  // of AdcLen cycles carries AdcLen / 4 sets.
  localparam int unsigned AdcClocks = 12;
  localparam int unsigned PfdPerSet = AdcClocks / ClocksPerPfd;
  localparam int unsigned Chirps = 4;
  localparam int unsigned IdleLen = 64;
  localparam int unsigned RampLen = 1100;
  localparam int unsigned ReturnLen = 16;
  localparam int unsigned AdcStart = 40;
  localparam int unsigned AdcLen = 1024;
  localparam int unsigned WindowSets = AdcLen / PfdPerSet;
  localparam logic [30:0] StartWord = {7'd118, 24'hC00000};
  localparam logic [31:0] Slope = 32'h0026_6666;

  // Recommended interference settings with a reference clear
  localparam logic [IfmDataW-1:0] IfmCtrlRecommended = 32'h0000_010B;

  // Pins
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pfd_stb = 1'b0;
  int unsigned stb_phase = 0;

  logic chirp_psel = 1'b0;
  logic chirp_penable = 1'b0;
  logic chirp_pwrite = 1'b0;
  logic [ChirpAddrW-1:0] chirp_paddr = '0;
  logic [31:0] chirp_pwdata = '0;
  logic [3:0] chirp_pstrb = '0;
  logic [31:0] chirp_prdata;
  logic chirp_pready;
  logic chirp_pslverr;
  logic [imf_pkg::ModW-1:0] div_mod;
  logic chirp_start;
  logic frame_start;
  logic [imf_pkg::NumTx-1:0] tx_en;
  logic adc_valid;
  logic [imf_pkg::PcodeW-1:0] tx_phase;
  logic chirp_irq;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [IfmAddrW-1:0] paddr = '0;
  logic [IfmDataW-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [IfmDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic rx_valid = 1'b0;
  logic rx_first = 1'b0;
  logic rx_last = 1'b0;
  logic [SetW-1:0] rx_data = '0;
  logic out_valid;
  logic out_first;
  logic out_last;
  logic [SetW-1:0] out_data;
  logic [NumStreams-1:0] out_mask;
  logic out_interfered;
  logic out_unrepairable;
  logic irq;

  // Bench state
  imf_ifm_model model;
  imf_ifm_scene scene;
  string test_name;
  int unsigned seed;
  longint edge_count = 0;
  longint unsigned watchdog_limit = WatchdogClocks;
  int unsigned tb_errors = 0;
  int unsigned chirp_starts = 0;
  int unsigned frame_starts = 0;
  int unsigned windows_sent = 0;
  int unsigned windows_out = 0;
  int unsigned window_outputs = 0;
  int unsigned window_masked = 0;
  longint outputs_checked = 0;
  longint masked_sets = 0;
  bit adc_enable = 1'b0;

  imf_top u_chirp (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pfd_stb_i    (pfd_stb),
      .sync_i       (1'b0),
      .psel_i       (chirp_psel),
      .penable_i    (chirp_penable),
      .pwrite_i     (chirp_pwrite),
      .paddr_i      (chirp_paddr),
      .pwdata_i     (chirp_pwdata),
      .pstrb_i      (chirp_pstrb),
      .pprot_i      (3'd0),
      .prdata_o     (chirp_prdata),
      .pready_o     (chirp_pready),
      .pslverr_o    (chirp_pslverr),
      .mon_valid_i  (1'b0),
      .mon_i_i      ('0),
      .mon_q_i      ('0),
      .tx_offset_i  ('0),
      .div_mod_o    (div_mod),
      .chirp_start_o(chirp_start),
      .frame_start_o(frame_start),
      .tx_en_o      (tx_en),
      .adc_valid_o  (adc_valid),
      .tx_phase_o   (tx_phase),
      .irq_o        (chirp_irq)
  );

  imf_ifm_top u_ifm (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (3'd0),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .rx_valid_i        (rx_valid),
      .rx_first_i        (rx_first),
      .rx_last_i         (rx_last),
      .rx_data_i         (rx_data),
      .out_valid_o       (out_valid),
      .out_first_o       (out_first),
      .out_last_o        (out_last),
      .out_data_o        (out_data),
      .out_mask_o        (out_mask),
      .out_interfered_o  (out_interfered),
      .out_unrepairable_o(out_unrepairable),
      .irq_o             (irq)
  );

  // Clock and PFD strobe, one clock in three
  always #1 clk = ~clk;

  always @(posedge clk) begin
    stb_phase <= (stb_phase + 1) % ClocksPerPfd;
    pfd_stb   <= ((stb_phase + 1) % ClocksPerPfd) == 0;
  end

  // Errors
  function automatic void tb_error(string msg);
    tb_errors++;
    if (tb_errors <= ErrorsShown) $display("ERROR edge %0d: %s", edge_count, msg);
  endfunction

  function automatic void check(input bit ok, input string what);
    if (!ok) tb_error(what);
  endfunction

  // Chirp controller bus, one transfer at a time
  task automatic chirp_access(input bit write, input logic [ChirpAddrW-1:0] addr,
                              input logic [31:0] data, output logic [31:0] rdata);
    int unsigned waits;
    @(negedge clk);
    chirp_psel = 1'b1;
    chirp_penable = 1'b0;
    chirp_pwrite = write;
    chirp_paddr = addr;
    chirp_pwdata = data;
    chirp_pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    chirp_penable = 1'b1;
    waits = 0;
    do begin
      @(negedge clk);
      waits++;
    end while (chirp_pready !== 1'b1 && waits < ApbTimeout);
    check(chirp_pready === 1'b1, $sformatf("chirp apb 0x%04h: no PREADY", addr));
    check(chirp_pslverr === 1'b0, $sformatf("chirp apb 0x%04h: PSLVERR", addr));
    rdata = chirp_prdata;
    @(negedge clk);
    chirp_psel = 1'b0;
    chirp_penable = 1'b0;
  endtask

  task automatic chirp_write(input logic [ChirpAddrW-1:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    chirp_access(1'b1, addr, data, unused);
  endtask

  // Interference block bus, compared with the model
  task automatic ifm_access(input bit write, input logic [IfmAddrW-1:0] addr,
                            input logic [IfmDataW-1:0] data, output logic [IfmDataW-1:0] rdata);
    int unsigned waits;
    longint setup;
    imf_ifm_bus_pred_t pred;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    setup = edge_count + 1;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    do begin
      @(negedge clk);
      waits++;
    end while (pready !== 1'b1 && waits < ApbTimeout);
    check(pready === 1'b1 && waits == 1, $sformatf(
          "ifm apb 0x%03h: %0d access clocks", addr, waits + 1));
    rdata = prdata;
    check(pslverr === 1'b0, $sformatf("ifm apb 0x%03h: PSLVERR", addr));

    // Release the bus after the completing edge and compare with the model
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pred = model.bus_done;
    check(model.bus_done_valid && pred.setup == setup, $sformatf(
          "ifm apb 0x%03h: model has no prediction", addr));
    check(pred.err == 1'b0, $sformatf("ifm apb 0x%03h: model predicts PSLVERR", addr));
    if (!write)
      check(((rdata ^ pred.rdata) & pred.care) == 0, $sformatf(
            "ifm apb read 0x%03h: 0x%08h expected 0x%08h", addr, rdata, pred.rdata));
  endtask

  task automatic ifm_write(input logic [IfmAddrW-1:0] addr, input logic [IfmDataW-1:0] data);
    logic [IfmDataW-1:0] unused;
    ifm_access(1'b1, addr, data, unused);
  endtask

  // Program a frame of Chirps chirps of profile 0 and commit it
  task automatic program_frame();
    logic [ChirpAddrW-1:0] base;
    logic [31:0] value;
    longint span;
    int unsigned polls;
    base = imf_pkg::WinProfShadow;
    span = longint'(Slope) * RampLen;
    chirp_write(base + imf_pkg::ProfStart, {1'b0, StartWord});
    chirp_write(base + imf_pkg::ProfSlope, Slope);
    chirp_write(base + imf_pkg::ProfTiming, {16'(RampLen), 16'(IdleLen)});
    chirp_write(base + imf_pkg::ProfReturn, ReturnLen);
    chirp_write(base + imf_pkg::ProfRetStep, 32'(span / (ReturnLen - 1) + 1));
    chirp_write(base + imf_pkg::ProfAdc, {16'(AdcLen), 16'(AdcStart)});
    chirp_write(base + imf_pkg::ProfTx, 32'h0000_0001);
    chirp_write(base + imf_pkg::ProfPdStep, 32'((longint'(255) << 24) / RampLen));
    chirp_write(imf_pkg::WinChirp, 32'd0);
    chirp_write(imf_pkg::WinChirp + 4, 32'd0);
    for (int w = 0; w < 4; w++) chirp_write(imf_pkg::WinPcode + ChirpAddrW'(4 * w), 32'd0);
    chirp_write(imf_pkg::RegFrameRange, 32'd0);
    chirp_write(imf_pkg::RegFrameLoops, Chirps);
    chirp_write(imf_pkg::RegFrameCount, 32'd1);
    chirp_write(imf_pkg::RegCalAdvance, 32'd0);

    // Commit and wait until it is applied
    chirp_write(imf_pkg::RegCtrl, 32'h0000_0004);
    polls = 0;
    do begin
      chirp_access(1'b0, imf_pkg::RegCtrl, '0, value);
      polls++;
    end while (value[2] && polls < 1000);
    check(!value[2], "chirp controller: commit still pending");
  endtask

  // ADC sampler
  // The ADC window follows adc_valid_o. A set is sampled every 12 clocks
  // while it is high and handed on one slot later, when the next slot shows
  // whether the window has ended, so that the last set carries rx_last.
  int unsigned slot_phase = 0;
  bit window_open = 1'b0;
  bit held_valid = 1'b0;
  bit held_first = 1'b0;
  set_t held_data;
  int unsigned set_index = 0;
  int unsigned chirp_index = 0;

  always @(negedge clk) begin
    rx_valid = 1'b0;
    rx_first = 1'b0;
    rx_last  = 1'b0;
    rx_data  = '0;
    if (rst_n && adc_enable) begin
      if (!window_open && adc_valid) begin
        window_open = 1'b1;
        slot_phase  = 0;
        set_index   = 0;
        scene.draw(chirp_index);
      end
      if (window_open && slot_phase == 0) begin
        if (held_valid) begin
          rx_valid = 1'b1;
          rx_first = held_first;
          rx_last = !adc_valid;
          rx_data = held_data;
          held_valid = 1'b0;
        end
        if (adc_valid) begin
          check(set_index < WindowSets, $sformatf(
                "chirp %0d: ADC window longer than %0d sets", chirp_index, WindowSets));
          held_valid = 1'b1;
          held_first = set_index == 0;
          held_data  = scene.interfered_set(set_index % WindowSets);
          set_index++;
        end else begin
          check(
              set_index == WindowSets, $sformatf(
              "chirp %0d: ADC window of %0d sets, expected %0d", chirp_index, set_index, WindowSets
              ));
          window_open = 1'b0;
          windows_sent++;
          chirp_index++;
        end
      end
      slot_phase = (slot_phase + 1) % AdcClocks;
    end
  end

  // Output monitor and model
  always @(posedge clk) begin
    imf_ifm_out_t want;
    imf_ifm_bus_pins_t bus;
    imf_ifm_rx_pins_t rx;
    edge_count++;
    if (edge_count > longint'(watchdog_limit)) begin
      tb_error($sformatf("watchdog: test ran past %0d clocks", watchdog_limit));
      $display("TEST %s FAILED (%0d errors)", test_name, tb_errors);
      $error("test %s hung", test_name);
      $finish;
    end
    if (!rst_n) begin
      model.reset();
    end else begin
      if (chirp_start === 1'b1 && pfd_stb === 1'b1) chirp_starts++;
      if (frame_start === 1'b1) frame_starts++;

      // Compare the output with the model
      while (model.expected.size() != 0 && model.expected[0].edge_no < edge_count) begin
        want = model.expected.pop_front();
        tb_error($sformatf("missing output of window %0d set %0d", want.window, want.index));
      end
      if (out_valid === 1'b1) begin
        if (model.expected.size() == 0 || model.expected[0].edge_no != edge_count) begin
          tb_error("output the model does not expect");
        end else begin
          want = model.expected.pop_front();
          outputs_checked++;
          check(out_data === want.data && out_mask === want.mask, $sformatf(
                "window %0d set %0d: data or mask differs from the model", want.window, want.index
                ));
          check(
              out_first === want.first && out_last === want.last &&
                out_interfered === want.interfered && out_unrepairable === want.unrepairable,
              $sformatf(
              "window %0d set %0d: marks or summary differ from the model", want.window, want.index
              ));
        end

        // Check that each window comes out whole with its marks
        check(out_first === (window_outputs == 0), $sformatf(
              "output window %0d set %0d: first mark %b", windows_out, window_outputs, out_first));
        check(out_last === (window_outputs == WindowSets - 1), $sformatf(
              "output window %0d set %0d: last mark %b", windows_out, window_outputs, out_last));
        if (out_mask != '0) begin
          masked_sets++;
          window_masked++;
        end
        window_outputs++;
        if (out_last === 1'b1) begin
          $display("joint: window %0d out, %0d sets, %0d with a mask, interfered %b", windows_out,
                   window_outputs, window_masked, out_interfered);
          windows_out++;
          window_outputs = 0;
          window_masked  = 0;
        end
      end else begin
        check(out_valid === 1'b0, "out_valid_o unknown");
      end
      bus = '{psel, penable, pwrite, paddr, pwdata, pstrb};
      rx  = '{rx_valid, rx_first, rx_last, rx_data};
      model.step(edge_count, bus, rx);
    end
  end

  task automatic run_frame();
    int unsigned waited;
    $display("joint: programming the chirp controller, %0d chirps of %0d ADC cycles", Chirps,
             AdcLen);
    program_frame();
    $display("joint: recommended interference settings");
    ifm_write(IfmRegCtrl, IfmCtrlRecommended);
    adc_enable = 1'b1;

    // Arm with a trigger write and wait for the frame
    chirp_write(imf_pkg::RegCtrl, 32'h0000_000B);
    waited = 0;
    while (windows_sent < Chirps && waited < Chirps * (IdleLen + RampLen + ReturnLen + 64) * ClocksPerPfd) begin
      @(negedge clk);
      waited++;
    end
    check(windows_sent == Chirps, $sformatf(
          "%0d ADC windows seen, expected %0d", windows_sent, Chirps));
    waited = 0;
    while (!model.drained() && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    repeat (Latency + 2 * SetPeriod) @(negedge clk);
    check(model.expected.size() == 0, $sformatf(
          "%0d expected outputs never came", model.expected.size()));
    check(windows_out == Chirps, $sformatf("%0d windows out, expected %0d", windows_out, Chirps));
    check(chirp_starts == Chirps, $sformatf("%0d chirp starts, expected %0d", chirp_starts, Chirps
          ));
    check(frame_starts == 1, $sformatf("frame_start_o high in %0d clocks, expected 1", frame_starts));
  endtask

  // Test selection
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "joint_frame";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("TEST %s starts with seed %0d", test_name, seed);
    model = new();
    scene = new(seed, WindowSets);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    case (test_name)
      "joint_frame": run_frame();
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    $display("SCOREBOARD outputs checked %0d, windows out %0d, sets with a mask %0d, edges %0d",
             outputs_checked, windows_out, masked_sets, edge_count);
    if (tb_errors == 0) $display("TEST %s PASSED", test_name);
    else begin
      $display("TEST %s FAILED (%0d errors)", test_name, tb_errors);
      $error("test %s failed", test_name);
    end
    $finish;
  end

endmodule
