// Chirp controller and cascade calibration engine testbench

`timescale 1ns / 1ps

module imf_cpc_joint_tb;
  import imf_cpc_pkg::*;
  import imf_cpc_model_pkg::*;
  import imf_cpc_scene_pkg::*;

  localparam int unsigned ClocksPerPfd = imf_pkg::ClocksPerPfd;
  localparam int unsigned ChirpAddrW = imf_pkg::ApbAddrW;
  localparam int unsigned ApbTimeout = 64;
  localparam int unsigned ErrorsShown = 30;

  // Frame of the chirp controller, in PFD cycles
  // One set every 12 clocks is one set every 4 PFD cycles, so the ADC window
  // carries the scene's WindowSets sets.
  localparam int unsigned PfdPerSet = ClocksPerSet / ClocksPerPfd;
  localparam int unsigned IdleLen = 64;
  localparam int unsigned AdcStart = 40;
  localparam int unsigned AdcLen = WindowSets * PfdPerSet;
  localparam int unsigned RampLen = AdcStart + AdcLen + 8;
  localparam int unsigned ReturnLen = 16;
  localparam logic [30:0] LowWord = {7'd118, 24'hC00000};
  localparam longint Slope = 64'sh0004_0000;
  localparam longint SpanWord = (Slope * RampLen) >>> 8;
  localparam int unsigned FrameClocks = ChirpsPerFrame * (IdleLen + RampLen + ReturnLen) *
      ClocksPerPfd;

  // Engine settings and targets
  localparam int unsigned RefTx = 0;
  localparam int unsigned RefRx = 0;
  localparam int unsigned MaxFrames = 8;
  localparam int unsigned AcceptedRuns = 2;
  localparam real RmsLimitDeg = 1.0;
  localparam int unsigned ResultWait = 8192;
  localparam int unsigned FrameStartWait = 4096;
  localparam int unsigned ResetEdges = 6;

  // Pins
  logic clk = 1'b0;
  logic chirp_rst_n = 1'b1;
  logic cpc_rst_n = 1'b1;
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
  logic [CpcAddrW-1:0] paddr = '0;
  logic [CpcDataW-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [CpcDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic rx_valid = 1'b0;
  logic rx_first = 1'b0;
  logic rx_last = 1'b0;
  logic [CpcSetW-1:0] rx_data = '0;
  logic [CpcTx-1:0] rx_tx = '0;
  logic rx_frame = 1'b0;
  logic [CpcCodesW-1:0] tx_offset;
  logic [CpcRxPhasesW-1:0] rx_phase;
  logic corr_update;
  logic irq;

  // Bench state
  imf_cpc_model model;
  imf_cpc_scene scene;
  string test_name;
  int unsigned seed;
  longint edge_count = 0;
  longint unsigned watchdog_limit = 0;
  int unsigned tb_errors = 0;
  int unsigned frame_starts = 0;
  int unsigned windows_sent = 0;
  longint reads_checked = 0;
  longint output_checks = 0;
  bit adc_enable = 1'b0;
  longint trigger_edge = 0;
  longint frame_edge = 0;
  logic [CpcCodesW-1:0] offset_at_edge;
  logic [CpcCodesW-1:0] frame_codes;
  int unsigned chirps_checked = 0;
  int unsigned update_pulses = 0;

  imf_top u_chirp (
      .clk_i        (clk),
      .rst_ni       (chirp_rst_n),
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
      .tx_offset_i  (tx_offset),
      .div_mod_o    (div_mod),
      .chirp_start_o(chirp_start),
      .frame_start_o(frame_start),
      .tx_en_o      (tx_en),
      .adc_valid_o  (adc_valid),
      .tx_phase_o   (tx_phase),
      .irq_o        (chirp_irq)
  );

  imf_cpc_top u_cpc (
      .clk_i        (clk),
      .rst_ni       (cpc_rst_n),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (3'd0),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .rx_valid_i   (rx_valid),
      .rx_first_i   (rx_first),
      .rx_last_i    (rx_last),
      .rx_data_i    (rx_data),
      .rx_tx_i      (rx_tx),
      .rx_frame_i   (rx_frame),
      .frame_start_i(frame_start),
      .tx_offset_o  (tx_offset),
      .rx_phase_o   (rx_phase),
      .corr_update_o(corr_update),
      .irq_o        (irq)
  );

  // Result edge as the engine marks it between its units
  logic run_done_probe;
  assign run_done_probe = u_cpc.run_done;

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

  `include "imf_cpc_tb_cross.svh"

  always @(negedge cpc_rst_n) cross_reset_fall();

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

  // Engine bus, compared with the model
  task automatic cpc_access(input bit write, input logic [CpcAddrW-1:0] addr,
                            input logic [CpcDataW-1:0] data, output logic [CpcDataW-1:0] rdata);
    int unsigned waits;
    longint setup;
    cpc_bus_pred_t pred;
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
    rdata = prdata;
    check(pready === 1'b1, $sformatf("cpc apb 0x%03h: no PREADY", addr));
    check(pslverr === 1'b0, $sformatf("cpc apb 0x%03h: PSLVERR", addr));

    // Release the bus after the completing edge and compare with the model
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pred = model.bus_done;
    check(model.bus_done_valid && pred.setup == setup, $sformatf(
          "cpc apb 0x%03h: model has no prediction", addr));
    check(waits == (pred.table_access ? 3 : 1), $sformatf(
          "cpc apb 0x%03h: %0d access clocks", addr, waits + 1));
    check(!pred.err, $sformatf("cpc apb 0x%03h: model predicts PSLVERR", addr));
    if (!write) begin
      check(((rdata ^ pred.rdata) & pred.care) == 0, $sformatf(
            "cpc apb read 0x%03h: 0x%08h expected 0x%08h", addr, rdata, pred.rdata));
      reads_checked++;
    end
  endtask

  task automatic cpc_write(input logic [CpcAddrW-1:0] addr, input logic [CpcDataW-1:0] data);
    logic [CpcDataW-1:0] unused;
    cpc_access(1'b1, addr, data, unused);
  endtask

  task automatic cpc_read(input logic [CpcAddrW-1:0] addr, output logic [CpcDataW-1:0] data);
    cpc_access(1'b0, addr, '0, data);
  endtask

  // Program a frame of 17 single-transmitter chirps of profile 0: the 16
  // transmitters in order, then the reference transmitter again
  task automatic program_frame(input bit down);
    logic [ChirpAddrW-1:0] base;
    logic [31:0] value;
    longint span;
    int unsigned polls;
    int unsigned tx;
    base = imf_pkg::WinProfShadow;
    span = Slope * RampLen;
    if (down) begin
      chirp_write(base + imf_pkg::ProfStart, {1'b0, LowWord + 31'(SpanWord)});
      chirp_write(base + imf_pkg::ProfSlope, 32'(-Slope));
    end else begin
      chirp_write(base + imf_pkg::ProfStart, {1'b0, LowWord});
      chirp_write(base + imf_pkg::ProfSlope, 32'(Slope));
    end
    chirp_write(base + imf_pkg::ProfTiming, {16'(RampLen), 16'(IdleLen)});
    chirp_write(base + imf_pkg::ProfReturn, ReturnLen);
    chirp_write(base + imf_pkg::ProfRetStep, 32'(span / (ReturnLen - 1) + 1));
    chirp_write(base + imf_pkg::ProfAdc, {16'(AdcLen), 16'(AdcStart)});
    chirp_write(base + imf_pkg::ProfTx, 32'h0000_FFFF);
    chirp_write(base + imf_pkg::ProfPdStep, 32'((longint'(255) << 24) / RampLen));
    for (int k = 0; k < ChirpsPerFrame; k++) begin
      tx = (k < CpcTx) ? k : RefTx;
      value = '0;
      value[imf_pkg::ChirpTxSelLsb+:4] = 4'(tx);
      value[imf_pkg::ChirpTxSelEnBit] = 1'b1;
      chirp_write(imf_pkg::WinChirp + ChirpAddrW'(imf_pkg::ChirpStride * k), 32'd0);
      chirp_write(imf_pkg::WinChirp + ChirpAddrW'(imf_pkg::ChirpStride * k + 4), value);
    end
    for (int w = 0; w < 4; w++) chirp_write(imf_pkg::WinPcode + ChirpAddrW'(4 * w), 32'd0);
    chirp_write(imf_pkg::RegFrameRange, {16'd0, 8'(ChirpsPerFrame - 1), 8'd0});
    chirp_write(imf_pkg::RegFrameLoops, 32'd1);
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

  // Program the engine for the scene with the codes applied
  task automatic program_engine();
    logic [CpcDataW-1:0] run;
    run = '0;
    run[3:0] = 4'(RefTx);
    run[7:4] = 4'(RefRx);
    run[12:8] = CpcChirpsReset;
    run[18:16] = CpcMuReset;
    run[20] = scene.down;
    run[21] = 1'b1;
    cpc_write(CpcRegRun, run);
    cpc_write(CpcRegMeas, {3'd0, 13'(SceneLen), 4'd0, 12'(SceneSkip)});
    cpc_write(CpcRegFreq, freq_word());
    cpc_write(CpcRegWinStep, win_step_word());
    cpc_write(CpcRegMagMin, scene.mag_min());
    for (int t = 0; t < CpcTx; t++) begin
      for (int r = 0; r < CpcRx; r++) begin
        cpc_write(CpcWinRef + CpcAddrW'(4 * (CpcRx * t + r)), 32'(scene.ref_phase(t, r)));
      end
    end
    cpc_write(CpcRegFlags, 32'h0000_07FF);
    cpc_write(CpcRegCtrl, 32'h0000_0006);
  endtask

  // ADC sampler
  // The ADC window follows adc_valid_o. A set is sampled every 12 clocks
  // while it is high and handed on one slot later, when the next slot shows
  // whether the window has ended, so that the last set carries rx_last. The
  // window's transmitter comes from tx_en_o and its phase words from
  // tx_phase_o, which hold through the chirp.
  int unsigned slot_phase = 0;
  bit window_open = 1'b0;
  bit held_valid = 1'b0;
  bit held_first = 1'b0;
  logic [CpcSetW-1:0] held_data;
  logic [CpcTx-1:0] window_tx;
  bit window_frame;
  int unsigned set_index = 0;
  int unsigned frame_chirp = 0;
  int unsigned frame_index = 0;
  logic [CpcSetW-1:0] window_sets[$];

  always @(negedge clk) begin
    int unsigned tx;
    rx_valid = 1'b0;
    rx_first = 1'b0;
    rx_last  = 1'b0;
    rx_tx    = '0;
    rx_frame = 1'b0;
    rx_data  = '0;
    if (chirp_rst_n && frame_start === 1'b1) begin
      frame_chirp = 0;
      scene.frame = frame_index;
      frame_index++;
    end
    if (chirp_rst_n && adc_enable) begin
      if (!window_open && adc_valid) begin
        window_open = 1'b1;
        slot_phase = 0;
        set_index = 0;
        window_tx = tx_en;
        window_frame = frame_chirp == 0;
        tx = (frame_chirp < CpcTx) ? frame_chirp : RefTx;
        check(tx_en == CpcTx'(1) << tx, $sformatf(
              "chirp %0d of the frame: tx_en_o 0x%04h, expected transmitter %0d",
              frame_chirp,
              tx_en,
              tx
              ));
        scene.codes = tx_phase;
        scene.window(tx, frame_chirp, window_sets);
      end
      if (window_open && slot_phase == 0) begin
        if (held_valid) begin
          rx_valid = 1'b1;
          rx_first = held_first;
          rx_last = !adc_valid;
          rx_data = held_data;
          rx_tx = window_tx;
          rx_frame = window_frame;
          held_valid = 1'b0;
        end
        if (adc_valid) begin
          check(set_index < WindowSets, $sformatf("ADC window longer than %0d sets", WindowSets));
          held_valid = 1'b1;
          held_first = set_index == 0;
          held_data  = window_sets[set_index%WindowSets];
          set_index++;
        end else begin
          check(set_index == WindowSets, $sformatf(
                "ADC window of %0d sets, expected %0d", set_index, WindowSets));
          window_open = 1'b0;
          windows_sent++;
          frame_chirp++;
        end
      end
      slot_phase = (slot_phase + 1) % ClocksPerSet;
    end
  end

  // Phase words of the controller's frames
  // The phase-code entries are zero, so the chirp controller sends
  // tx_phase_o = (0 + C[t]) mod 256 = C[t] with the codes C that it sampled
  // from tx_offset_o at its frame start, on every chirp of the frame.
  always @(negedge clk) begin
    if (chirp_rst_n && frame_start === 1'b1) begin
      frame_edge = edge_count;
      frame_codes = tx_phase;
      check(tx_phase === offset_at_edge, $sformatf(
            "frame start: tx_phase_o 0x%032h, expected the sampled tx_offset_o 0x%032h", tx_phase,
            offset_at_edge));
    end
    if (chirp_rst_n && chirp_start === 1'b1 && frame_edge != 0) begin
      chirps_checked++;
      check(tx_phase === frame_codes, $sformatf(
            "chirp start: tx_phase_o 0x%032h, the frame started with 0x%032h", tx_phase, frame_codes));
    end
  end

  // Output monitor and model
  always @(posedge clk) begin
    cpc_bus_pins_t bus;
    cpc_rx_pins_t  rx;
    edge_count++;
    if (watchdog_limit != 0 && edge_count > longint'(watchdog_limit)) begin
      tb_error($sformatf("watchdog: test ran past %0d clocks", watchdog_limit));
      $display("TEST %s FAILED (%0d errors)", test_name, tb_errors);
      $error("test %s hung", test_name);
      $finish;
    end
    offset_at_edge = tx_offset;
    if (!cpc_rst_n) begin
      cross_reset_edge();
      model.reset();
    end else begin
      if (frame_start === 1'b1) frame_starts++;
      if (corr_update === 1'b1) update_pulses++;
      check(tx_offset === model.active_codes && rx_phase === model.active_rx, $sformatf(
            "corrections differ from the model: tx_offset_o 0x%032h expected 0x%032h",
            tx_offset,
            model.active_codes
            ));
      check(corr_update === model.corr_update, $sformatf(
            "corr_update_o %b, expected %b", corr_update, model.corr_update));
      output_checks++;
      bus = '{psel, penable, pwrite, paddr, pwdata, pstrb};
      rx  = '{rx_valid, rx_first, rx_last, rx_data, rx_tx, rx_frame};
      model.step(edge_count, bus, rx, frame_start === 1'b1, run_done_probe === 1'b1,
                 pready === 1'b1, pslverr === 1'b1);
    end
  end

  // Trigger a frame at one phase of the PFD strobe, so that its frame start
  // comes a fixed number of edges after the write
  task automatic trigger_frame();
    do @(negedge clk); while (stb_phase != 0);
    chirp_write(imf_pkg::RegCtrl, 32'h0000_000B);
    trigger_edge = edge_count;
  endtask

  // One frame started by a trigger write, and the engine's result
  task automatic run_frame(output logic [CpcDataW-1:0] flags);
    int unsigned waited;
    int unsigned sent;
    sent = windows_sent;
    cpc_write(CpcRegFlags, 32'h0000_07FF);
    trigger_frame();
    waited = 0;
    while (windows_sent < sent + ChirpsPerFrame && waited < 2 * FrameClocks) begin
      @(negedge clk);
      waited++;
    end
    check(windows_sent == sent + ChirpsPerFrame, $sformatf(
          "%0d ADC windows seen, expected %0d", windows_sent - sent, ChirpsPerFrame));
    waited = 0;
    do begin
      cpc_read(CpcRegFlags, flags);
      waited += 8;
    end while (!flags[9] && waited < ResultWait);
    check(flags[9], "engine: no result after the frame");
    $display("joint: frame start %0d edges after the trigger write", frame_edge - trigger_edge);
  endtask

  // Closed-loop acquisition: the engine's codes go back into the chirp
  // controller, and the rms error over the 256 channels falls below 1 degree
  // once two accepted runs are active
  task automatic joint_acquire(input bit down);
    logic [CpcDataW-1:0] flags;
    logic [CpcCodesW-1:0] seen_codes;
    int unsigned accepted;
    int unsigned frames;
    real rms;
    scene.down = down;
    $display("joint: %s-chirp frames of %0d chirps with %0d ADC cycles, seed %0d",
             down ? "down" : "up", ChirpsPerFrame, AdcLen, seed);
    program_frame(down);
    program_engine();
    adc_enable = 1'b1;
    accepted = 0;
    frames = 0;
    rms = 360.0;
    while (frames < MaxFrames && !(accepted >= AcceptedRuns && rms < RmsLimitDeg)) begin
      run_frame(flags);
      frames++;
      if (flags[4] || flags[6] || flags[7] || flags[8]) begin
        $display("joint: frame %0d, run not accepted, flags 0x%03h", frames, flags);
      end else begin
        accepted++;
      end

      // The codes in force are those the next frame samples
      seen_codes = scene.codes;
      scene.codes = tx_offset;
      rms = (accepted > AcceptedRuns) ? scene.rms_error(rx_phase) : 360.0;
      $display("joint: frame %0d, flags 0x%03h, %0d runs accepted, rms error %.3f degrees", frames,
               flags, accepted, scene.rms_error(rx_phase));
      scene.codes = seen_codes;
    end
    $display("FIGURE joint %s-chirp rms error %.3f degrees after %0d frames (target below %.1f)",
             down ? "down" : "up", rms, frames, RmsLimitDeg);
    check(
        rms < RmsLimitDeg, $sformatf(
        "joint %s-chirp: rms error %.3f degrees after %0d frames", down ? "down" : "up", rms, frames
        ));
    check(frame_starts == frames, $sformatf(
          "frame_start_o high in %0d clocks for %0d frames", frame_starts, frames));
  endtask

  //----------------------------------------------------------------------------
  // Reset of one block while the other runs

  // Registers of the engine that show a frame start's record and apply
  typedef struct {
    logic [CpcCodesW-1:0] record;
    logic [CpcCodesW-1:0] codes;
    logic [CpcDataW-1:0]  status;
    logic [CpcDataW-1:0]  flags;
  } engine_view_t;

  task automatic read_engine_view(output engine_view_t view);
    logic [CpcDataW-1:0] word;
    for (int w = 0; w < CpcCodeWords; w++) begin
      cpc_read(CpcRegRecord + CpcAddrW'(4 * w), word);
      view.record[CpcDataW*w+:CpcDataW] = word;
      cpc_read(CpcRegCodes + CpcAddrW'(4 * w), word);
      view.codes[CpcDataW*w+:CpcDataW] = word;
    end
    cpc_read(CpcRegStatus, view.status);
    cpc_read(CpcRegFlags, view.flags);
  endtask

  // Run frames until codes are active and a later result is pending
  task automatic frames_until_pending(input string what);
    logic [CpcDataW-1:0] flags;
    int unsigned frames;
    frames = 0;
    while (frames < MaxFrames && !(model.pending && model.active_codes != '0)) begin
      run_frame(flags);
      frames++;
    end
    $display("%s: corrections pending after %0d more frames, codes shown 0x%032h", what, frames,
             tx_offset);
    check(model.pending && model.active_codes != '0, $sformatf(
          "%s: no pending corrections with codes shown", what));
  endtask

  // Clear the tracking and run one frame. Its frame start applies the zero
  // corrections of the clear and records the codes shown before, and its run
  // loads new codes, so that the next frame start would change both the
  // record and the codes shown.
  task automatic frame_after_clear(input string what);
    logic [CpcDataW-1:0] flags;
    cpc_write(CpcRegCtrl, 32'h0000_0106);
    run_frame(flags);
    check(model.pending && model.active_codes == '0 && model.record_codes != '0 &&
              model.pend_codes != '0, $sformatf(
          "%s: after the clear, pending %b, codes shown 0x%032h, record 0x%032h, pending codes 0x%032h",
          what, model.pending, model.active_codes, model.record_codes, model.pend_codes));
  endtask

  // The chirp controller's reset cuts frame_start_o offset ns after the edge
  // that raised it, while the engine runs on
  task automatic joint_cut_strobe();
    realtime offsets[3] = '{0.3, 1.1, 1.7};
    engine_view_t view_before;
    engine_view_t view_after;
    logic [CpcDataW-1:0] flags;
    logic [CpcCodesW-1:0] shown;
    bit recorded;
    bit applied;
    int unsigned pulses;
    int unsigned waited;
    scene.down = 1'b0;
    watchdog_limit = 40 * FrameClocks;
    program_frame(1'b0);
    program_engine();
    adc_enable = 1'b1;
    foreach (offsets[k]) begin
      frames_until_pending("joint_cut_strobe");
      frame_after_clear("joint_cut_strobe");
      cpc_write(CpcRegFlags, 32'h0000_07FF);
      read_engine_view(view_before);
      shown = tx_offset;
      pulses = update_pulses;

      // Trigger, then reset the controller while frame_start_o is high
      trigger_frame();
      waited = 0;
      do begin
        @(posedge clk);
        #(offsets[k]);
        waited++;
      end while (frame_start !== 1'b1 && waited < FrameStartWait);
      check(frame_start === 1'b1, "joint_cut_strobe: no frame start after the trigger");
      check(tx_phase === shown, $sformatf(
            "joint_cut_strobe: first phase words 0x%032h, codes shown 0x%032h", tx_phase, shown));
      chirp_rst_n = 1'b0;
      $display("joint_cut_strobe: controller reset at %0.3f ns, %0.1f ns after edge %0d that raised frame_start_o",
               $realtime, offsets[k], edge_count);
      repeat (ResetEdges) @(negedge clk);
      chirp_rst_n = 1'b1;
      repeat (8) @(negedge clk);

      // Record and apply for that frame start together or not at all
      read_engine_view(view_after);
      recorded = view_after.record != view_before.record;
      applied = view_after.codes != view_before.codes;
      $display("joint_cut_strobe: record %s, codes %s, applied flag %b, pending %b, corr_update_o pulses %0d",
               recorded ? "taken" : "kept", applied ? "applied" : "kept",
               view_after.flags[CpcFlagApplied], view_after.status[4], update_pulses - pulses);
      check(recorded == applied, $sformatf(
            "joint_cut_strobe: record changed %b but codes changed %b", recorded, applied));
      check(view_after.flags[CpcFlagApplied] == applied, $sformatf(
            "joint_cut_strobe: applied flag %b with codes changed %b", view_after.flags[CpcFlagApplied],
            applied));
      check(view_after.status[4] == !applied, $sformatf(
            "joint_cut_strobe: pending bit %b with codes changed %b", view_after.status[4], applied));
      check(update_pulses - pulses == (applied ? 1 : 0), $sformatf(
            "joint_cut_strobe: %0d corr_update_o pulses with codes changed %b",
            update_pulses - pulses, applied));
      check(view_after.status[3], "joint_cut_strobe: record not valid");

      // The controller starts over, and its next frame runs
      program_frame(1'b0);
      run_frame(flags);
      check(flags[9], "joint_cut_strobe: no result in the frame after the cut");
    end
  endtask

  // The engine's reset falls offset ns before the edge at which the chirp
  // controller raises frame_start_o and samples tx_offset_i
  task automatic joint_engine_reset();
    realtime offsets[2] = '{0.3, 1.1};
    logic [CpcDataW-1:0] status;
    logic [CpcCodesW-1:0] shown;
    longint latency;
    longint predicted;
    int started;
    int unsigned sent;
    int unsigned polls;
    scene.down = 1'b0;
    watchdog_limit = 40 * FrameClocks;
    program_frame(1'b0);
    adc_enable = 1'b1;
    foreach (offsets[k]) begin
      program_engine();
      frames_until_pending("joint_engine_reset");
      latency = frame_edge - trigger_edge;
      shown = tx_offset;
      check(shown != '0, "joint_engine_reset: no codes shown before the reset");

      // Reset the engine offset ns before the frame start edge that the
      // last frame's latency predicts
      sent = windows_sent;
      trigger_frame();
      predicted = trigger_edge + latency;
      while (edge_count < predicted - 2) @(negedge clk);
      #(3.0 - offsets[k]);
      cpc_rst_n = 1'b0;
      $display("joint_engine_reset: engine reset at %0.3f ns, %0.1f ns before predicted edge %0d",
               $realtime, offsets[k], predicted);
      @(negedge clk);
      while (cross_reset_edges < ResetEdges) @(negedge clk);
      cpc_rst_n = 1'b1;
      check(frame_edge == predicted, $sformatf(
            "joint_engine_reset: frame start at edge %0d, predicted %0d", frame_edge, predicted));

      // The frame's codes are those shown before the reset or zero
      $display("joint_engine_reset: the frame sends 0x%032h, shown before the reset 0x%032h",
               frame_codes, shown);
      check(frame_codes === shown || frame_codes === '0, $sformatf(
            "joint_engine_reset: frame codes 0x%032h, neither 0x%032h nor zero", frame_codes,
            shown));

      // No record, no apply and no run in the rest of the frame
      cpc_write(CpcRegCtrl, 32'h0000_0006);
      started = model.runs_started;
      polls = 0;
      while (windows_sent < sent + ChirpsPerFrame && polls < 2 * FrameClocks / 64) begin
        cpc_read(CpcRegStatus, status);
        check(status[1:0] == 2'd0 && !status[3] && !status[4], $sformatf(
              "joint_engine_reset: STATUS 0x%08h in the frame after the reset", status));
        repeat (60) @(negedge clk);
        polls++;
      end
      check(windows_sent == sent + ChirpsPerFrame, "joint_engine_reset: the frame's windows missing");
      check(model.runs_started == started && tx_offset === '0, $sformatf(
            "joint_engine_reset: run started %b, tx_offset_o 0x%032h after the frame",
            model.runs_started != started, tx_offset));
    end

    // Runs start again after the next frame start
    program_engine();
    frames_until_pending("joint_engine_reset, after the last reset");
  endtask

  // Test selection
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "c1_joint_up";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("TEST %s starts with seed %0d", test_name, seed);
    model = new();
    scene = new(seed);
    watchdog_limit = (MaxFrames + 2) * 2 * FrameClocks;

    // Both resets fall before the first edge and hold for six edges
    #0.5;
    chirp_rst_n = 1'b0;
    cpc_rst_n = 1'b0;
    repeat (ResetEdges) @(negedge clk);
    chirp_rst_n = 1'b1;
    cpc_rst_n = 1'b1;
    repeat (4) @(negedge clk);
    case (test_name)
      "c1_joint_up": joint_acquire(1'b0);
      "c3_joint_down": joint_acquire(1'b1);
      "joint_cut_strobe": joint_cut_strobe();
      "joint_engine_reset": joint_engine_reset();
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    $display(
        "SCOREBOARD engine reads checked %0d, output edges checked %0d, windows %0d, chirps checked %0d, edges %0d",
        reads_checked, output_checks, windows_sent, chirps_checked, edge_count);
    $display("CROSSING output changes checked at edges %0d, reset edges checked %0d",
             cross_changes, cross_reset_checks);
    if (tb_errors == 0) $display("TEST %s PASSED", test_name);
    else begin
      $display("TEST %s FAILED (%0d errors)", test_name, tb_errors);
      $error("test %s failed", test_name);
    end
    $finish;
  end

endmodule
