// Top-level testbench

// Bench API for test files included below
//   clk_count, pfd_count         rising edges and PFD edges since reset release;
//                                the latest PFD edge is lead cycle pfd_count - 1
//   wait_clk(n), wait_pfd(n)     wait n rising edges or n PFD edges, return at a negedge
//   sync_edge(edge_in_cycle)     raise sync_i so it is first seen at edge 0, 1 or 2 of a PFD
//                                cycle, hold it 4 clocks; last_sync_pfd holds that cycle
//   reset_dut(clocks)            assert rst_ni, release it at a negedge, reset the model
//   apb_write(addr, data)        full strobe, error on PSLVERR
//   apb_write_err(addr, data, strb, err)
//   apb_read(addr, data)         error on PSLVERR
//   apb_read_err(addr, data, err)
//   program_recipe(loops, count) recipe profile 0, entry 0, commit applied on return
//   arm(sync_src), wait_frames_done(max_pfd)
//   tb_errors, tb_error(msg)     error count and report
//   model                        imf_model_pkg::imf_model, mirrors every completed transfer
//   check_mod_en, check_evt_en   scoreboard enables for div_mod_o and the event outputs
//   set_watchdog(clocks)         cycle bound of the test
//   beat_enable                  enables the beat model feeding mon_*
//   tx_offset                    drives tx_offset_i, zero unless a test changes it at a negedge
//   pfd_edge_clk                 clk_count of the latest PFD edge
//   f_rf, phi_rf                 plant outputs

module imf_tb;

  import imf_pkg::*;
  import imf_model_pkg::*;
  import imf_mon_model_pkg::*;

  localparam int unsigned ClkHalf = 3;
  localparam int unsigned ApbTimeout = 64;
  localparam int unsigned TableLatency = 12;
  localparam int unsigned ReportLimit = 8;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pfd_stb = 1'b0;
  logic sync_pin = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic [ApbDataW-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic mon_valid;
  logic [SampleW-1:0] mon_i;
  logic [SampleW-1:0] mon_q;
  logic [PcodeW-1:0] tx_offset = '0;
  logic [ModW-1:0] div_mod;
  logic chirp_start;
  logic frame_start;
  logic [NumTx-1:0] tx_en;
  logic adc_valid;
  logic [PcodeW-1:0] tx_phase;
  logic irq;

  // Bench state
  imf_model model;
  int unsigned tb_errors = 0;
  string test_name = "";
  int unsigned seed = 1;
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;
  longint unsigned clk_count = 0;
  longint unsigned clk_total = 0;
  longint unsigned pfd_count = 0;
  longint unsigned pfd_edge_clk = 0;
  longint current_cycle = -1;
  longint last_sync_pfd = -1;
  longint unsigned apb_last_clk = 0;
  int unsigned apb_last_edge = 0;
  longint apb_last_cycle = -1;
  longint unsigned watchdog_limit = 2_000_000;
  bit check_mod_en = 1'b1;
  bit check_evt_en = 1'b1;
  bit beat_enable = 1'b0;
  bit sync_prev = 1'b0;
  bit pfd_edge_seen = 1'b0;
  int unsigned stb_phase = 0;
  real f_rf;
  real phi_rf;

  // Scoreboard counters
  longint unsigned checked_cycles = 0;
  longint unsigned mod_checks = 0;
  int unsigned mod_errors = 0;
  int unsigned start_errors = 0;
  int unsigned tx_errors = 0;
  int unsigned adc_errors = 0;
  int unsigned phase_errors = 0;
  int unsigned frame_errors = 0;
  int unsigned stable_errors = 0;
  int unsigned reset_errors = 0;
  int unsigned apb_errors = 0;
  logic [ModW-1:0] held_mod;
  logic held_start;
  logic [NumTx-1:0] held_tx;
  logic held_adc;
  logic [PcodeW-1:0] held_phase;
  longint start_cycles[$];

  // Transfer handed from the bus driver to the model at its completing edge
  bit apb_fire = 1'b0;
  bit apb_fire_write;
  logic [ApbAddrW-1:0] apb_fire_addr;
  logic [ApbDataW-1:0] apb_fire_wdata;
  logic [3:0] apb_fire_strb;
  bit apb_pred_err;
  bit [31:0] apb_pred_rdata;
  bit [31:0] apb_pred_rmask;
  bit apb_setup_now = 1'b0;
  bit apb_aborted = 1'b0;
  bit apb_trace = 1'b0;

  imf_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pfd_stb_i    (pfd_stb),
      .sync_i       (sync_pin),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .mon_valid_i  (mon_valid),
      .mon_i_i      (mon_i),
      .mon_q_i      (mon_q),
      .tx_offset_i  (tx_offset),
      .div_mod_o    (div_mod),
      .chirp_start_o(chirp_start),
      .frame_start_o(frame_start),
      .tx_en_o      (tx_en),
      .adc_valid_o  (adc_valid),
      .tx_phase_o   (tx_phase),
      .irq_o        (irq)
  );

`ifdef IMF_TB_NO_PLANT
  assign mon_valid = 1'b0;
  assign mon_i = '0;
  assign mon_q = '0;
  assign f_rf = 0.0;
  assign phi_rf = 0.0;
`else
  imf_pll_model u_pll (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .pfd_stb_i(pfd_stb),
      .div_mod_i(div_mod),
      .f_rf_o   (f_rf),
      .phi_rf_o (phi_rf)
  );

  imf_beat_model u_beat (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .f_rf_i  (f_rf),
      .phi_rf_i(phi_rf),
      .enable_i(beat_enable),
      .valid_o (mon_valid),
      .i_o     (mon_i),
      .q_o     (mon_q)
  );
`endif

  // Clock
  always #(ClkHalf) clk = ~clk;

  // Strobe one clock in three, updated after each edge like a register
  always @(posedge clk) begin
    stb_phase <= (stb_phase + 1) % ClocksPerPfd;
    pfd_stb   <= ((stb_phase + 1) % ClocksPerPfd) == 0;
  end

  // Errors
  function automatic void tb_error(string msg);
    tb_errors++;
    $display("ERROR @%0t clk %0d pfd %0d: %s", $time, clk_count, current_cycle, msg);
  endfunction

  function automatic void set_watchdog(longint unsigned clocks);
    watchdog_limit = clk_total + clocks;
  endfunction

  // Random numbers from the test seed
  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  // Lead timeline, sync, monitor samples and transfer completion at each rising edge
  always @(posedge clk) begin
    longint arrival_cycle;
    clk_total++;
    if (clk_total > watchdog_limit) begin
      tb_error($sformatf("watchdog: test ran past %0d clocks", watchdog_limit));
      finish_test();
    end
    if (rst_n) begin
      arrival_cycle = current_cycle;
      clk_count++;
      model.now_clk = longint'(clk_count);
      if (pfd_stb) begin
        current_cycle = longint'(pfd_count);
        pfd_count++;
        pfd_edge_clk = clk_count;
      end
      // A timed register written on a PFD edge already acts in that lead cycle
      if (apb_fire && pfd_stb && model.is_timed_reg(apb_fire_addr)) apb_complete();
      if (pfd_stb) begin
        model.step(current_cycle);
        model.output_cycle(current_cycle);
        model.offset_edge(current_cycle, tx_offset);
        pfd_edge_seen = 1'b1;
      end
      if (sync_pin && !sync_prev && current_cycle >= 0) begin
        if (apb_fire && apb_fire_write)
          model.arm_write_first(apb_fire_addr, apb_fire_wdata, apb_fire_strb);
        model.sync_event(current_cycle);
      end
      cal_chain_clock(arrival_cycle);
      if (apb_fire) apb_complete();
      while (model.notes.size() > 0) tb_error(model.notes.pop_front());
    end
    sync_prev = sync_pin;
  end

  // Hand the completing transfer to the model
  function automatic void apb_complete();
    cov_before_transfer();
    model.apb_access(apb_fire_write, apb_fire_addr, apb_fire_wdata, apb_fire_strb,
                     longint'(clk_count), current_cycle, apb_pred_err, apb_pred_rdata,
                     apb_pred_rmask);
    apb_fire = 1'b0;
    apb_last_clk = clk_count;
    apb_last_cycle = current_cycle;
    apb_last_edge = stb_phase;
    if (apb_trace)
      $display(
          "APB clk %0d pfd %0d stb %b: %s 0x%0h data 0x%0h strb %b",
          clk_count,
          current_cycle,
          pfd_stb,
          apb_fire_write ? "write" : "read",
          apb_fire_addr,
          apb_fire_wdata,
          apb_fire_strb
      );
  endfunction

  // Compare outputs once they have settled after each edge
  always @(negedge clk) begin
    if (!rst_n) begin
      check_reset_outputs();
      pfd_edge_seen = 1'b0;
    end else begin
      if (pfd_edge_seen) begin
        pfd_edge_seen = 1'b0;
        check_cycle(current_cycle);
      end else if (current_cycle >= 0) begin
        check_stable();
      end else begin
        check_reset_modulus(current_cycle);
        check_frame_start_low("before PFD edge 0");
      end
      check_bus_idle();
    end
  end

  // Outputs during reset
  function automatic void check_reset_outputs();
    if (div_mod !== ModW'(ParkReset >> FracW) || chirp_start !== 1'b0 || frame_start !== 1'b0 ||
        tx_en !== '0 || adc_valid !== 1'b0 || tx_phase !== '0 || irq !== 1'b0 || pready !== 1'b0 ||
        pslverr !== 1'b0) begin
      reset_errors++;
      if (reset_errors <= ReportLimit)
        tb_error($sformatf(
                 "reset outputs: div_mod %0d chirp_start %b frame_start %b tx_en %h adc %b irq %b pready %b pslverr %b",
                 div_mod,
                 chirp_start,
                 frame_start,
                 tx_en,
                 adc_valid,
                 irq,
                 pready,
                 pslverr
                 ));
    end
  endfunction

  // The reset modulus until m[0] is presented in PFD cycle 8
  function automatic void check_reset_modulus(longint cycle);
    mod_checks++;
    if (div_mod !== ModW'(ParkReset >> FracW)) begin
      mod_errors++;
      if (mod_errors <= ReportLimit)
        tb_error($sformatf(
                 "div_mod_o cycle %0d after reset: seen %0d expected %0d",
                 cycle,
                 div_mod,
                 ParkReset >> FracW
                 ));
    end
  endfunction

  // Scoreboards for the PFD-rate outputs of cycle n
  function automatic void check_cycle(longint cycle);
    imf_expect_t e;
    int unsigned expected_mod;
    checked_cycles++;

    if (cycle < LeadD - 1) check_reset_modulus(cycle);
    if (check_mod_en && cycle >= LeadD - 1) begin
      mod_checks++;
      if (!model.fork_expect(cycle - (LeadD - 1), int'(div_mod), expected_mod) ||
          div_mod !== ModW'(expected_mod)) begin
        mod_errors++;
        if (mod_errors <= ReportLimit)
          tb_error($sformatf(
                   "div_mod_o cycle %0d (lead %0d): seen %0d expected %0d fcw 0x%0h",
                   cycle,
                   cycle - (LeadD - 1),
                   div_mod,
                   expected_mod,
                   model.lead_expect(
                       cycle - (LeadD - 1)
                   ).corrected
                   ));
      end
    end

    if (check_evt_en) begin
      e = model.out_expect(cycle);
      if (chirp_start !== e.chirp_start) begin
        start_errors++;
        if (start_errors <= ReportLimit)
          tb_error($sformatf(
                   "chirp_start_o cycle %0d: seen %b expected %b", cycle, chirp_start, e.chirp_start
                   ));
      end
      if (frame_start !== e.frame_start) begin
        frame_errors++;
        if (frame_errors <= ReportLimit)
          tb_error($sformatf(
                   "frame_start_o cycle %0d after its PFD edge: seen %b expected %b",
                   cycle,
                   frame_start,
                   e.frame_start
                   ));
      end
      if (tx_en !== e.tx_en) begin
        tx_errors++;
        if (tx_errors <= ReportLimit)
          tb_error($sformatf("tx_en_o cycle %0d: seen %h expected %h", cycle, tx_en, e.tx_en));
      end
      if (adc_valid !== e.adc_valid) begin
        adc_errors++;
        if (adc_errors <= ReportLimit)
          tb_error($sformatf(
                   "adc_valid_o cycle %0d: seen %b expected %b", cycle, adc_valid, e.adc_valid));
      end
      if (tx_phase !== e.tx_phase) begin
        phase_errors++;
        if (phase_errors <= ReportLimit)
          tb_error($sformatf(
                   "tx_phase_o cycle %0d: seen %h expected %h", cycle, tx_phase, e.tx_phase));
      end
    end

    if (chirp_start === 1'b1) begin
      start_cycles.push_back(cycle);
      if (start_cycles.size() > 4096) void'(start_cycles.pop_front());
    end

    held_mod = div_mod;
    held_start = chirp_start;
    held_tx = tx_en;
    held_adc = adc_valid;
    held_phase = tx_phase;
  endfunction

  // PFD-rate outputs change only at PFD edges
  function automatic void check_stable();
    if (div_mod !== held_mod || chirp_start !== held_start || tx_en !== held_tx ||
        adc_valid !== held_adc || tx_phase !== held_phase) begin
      stable_errors++;
      if (stable_errors <= ReportLimit)
        tb_error($sformatf("outputs changed between PFD edges in cycle %0d", current_cycle));
    end
    check_frame_start_low($sformatf("clock %0d of cycle %0d", stb_phase, current_cycle));
  endfunction

  // The frame strobe lasts one clock, so it is low in the other two clocks of a PFD cycle
  function automatic void check_frame_start_low(string where);
    if (frame_start !== 1'b0) begin
      frame_errors++;
      if (frame_errors <= ReportLimit)
        tb_error($sformatf("frame_start_o high at %s, seen %b", where, frame_start));
    end
  endfunction

  // Read data is zero outside a completing read, and PSLVERR only with PREADY
  function automatic void check_bus_idle();
    if (!(psel && penable && pready && !pwrite) && prdata !== '0) begin
      apb_errors++;
      if (apb_errors <= ReportLimit)
        tb_error($sformatf("prdata_o 0x%0h outside a completing read", prdata));
    end
    if (pslverr === 1'b1 && !(psel && penable && pready)) begin
      apb_errors++;
      if (apb_errors <= ReportLimit) tb_error("pslverr_o high outside a completing access");
    end
  endfunction

  `include "imf_tb_apb.svh"
  `include "imf_tb_util.svh"
  `include "imf_tb_cal.svh"
  `include "imf_tb_cov.svh"
  `include "main_tests.svh"
  `include "bus_tests.svh"
`ifndef IMF_TB_NO_CAL
  `include "cal_tests.svh"
  `include "plant_tests.svh"
  `include "rand_tests.svh"
`endif
  `include "cov_tests.svh"
  `include "mut_tests.svh"
  `include "tx_tests.svh"
  `include "sync_tests.svh"
  `include "commit_tests.svh"
  `include "arm_end_tests.svh"

  // Summary and verdict
  task automatic finish_test();
    $display(
        "SCOREBOARD cycles %0d modulus checks %0d errors: modulus %0d chirp_start %0d tx_en %0d",
        checked_cycles, mod_checks, mod_errors, start_errors, tx_errors);
    $display("SCOREBOARD errors: adc_valid %0d tx_phase %0d stability %0d reset %0d bus %0d",
             adc_errors, phase_errors, stable_errors, reset_errors, apb_errors);
    $display("SCOREBOARD errors: frame_start %0d, offset samples taken %0d", frame_errors,
             model.offsets_taken);
    $display("MODEL chirps %0d frames %0d range events %0d clamps %0d", model.chirp_starts,
             model.frame_starts, model.range_events, model.clamp_events);
    $display("MONITOR samples %0d accepted %0d rejected %0d chirp ends %0d spacing flags %0d",
             model.mon.taken, model.mon.accepted, model.mon.rejected, model.mon.ends,
             model.mon.spacing_flags);
    $display("ENGINE passes %0d updates %0d, swap boundaries told apart %0d early %0d late, %0d undecided",
             model.cal_passes_seen, model.cal_updates_seen, model.fork_primary,
             model.fork_alternate, model.fork_undecided);
    $display("ENGINE status reads compared %0d, within a pass-end window %0d",
             model.cal_reads_checked, model.cal_reads_unsettled);
    if (tb_errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, tb_errors);
      $error("test %s failed", test_name);
      $finish;
    end
  endtask

  // Test selection
  initial begin
    bit found;
    model = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "recipe";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    apb_trace = $test$plusargs("APB_TRACE");
    if ($value$plusargs("MAX_CLK=%d", watchdog_limit))
      $display("watchdog at %0d clocks", watchdog_limit);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'hD134_2543_DE82_EF95);
    if (rng_state == 0) rng_state = 1;
    $display("TEST %s starts with seed %0d", test_name, seed);

    reset_dut(8);
    main_test_dispatch(test_name, found);
    if (!found) bus_test_dispatch(test_name, found);
`ifndef IMF_TB_NO_CAL
    if (!found) cal_test_dispatch(test_name, found);
    if (!found) plant_test_dispatch(test_name, found);
    if (!found) rand_test_dispatch(test_name, found);
`endif
    if (!found) cov_test_dispatch(test_name, found);
    if (!found) mut_test_dispatch(test_name, found);
    if (!found) tx_test_dispatch(test_name, found);
    if (!found) sync_test_dispatch(test_name, found);
    if (!found) commit_test_dispatch(test_name, found);
    if (!found) arm_end_test_dispatch(test_name, found);
    if (!found) tb_error($sformatf("unknown test %s", test_name));
    finish_test();
  end

endmodule
