// Interference register file unit testbench

`timescale 1ns / 1ps

module imf_ifm_regs_tb;
  import imf_ifm_pkg::*;

  // Register map and reset values as documented
  localparam logic [11:0] AId = 12'h000;
  localparam logic [11:0] ACtrl = 12'h004;
  localparam logic [11:0] AStatus = 12'h008;
  localparam logic [11:0] AFlags = 12'h00C;
  localparam logic [11:0] AIrqEn = 12'h010;
  localparam logic [11:0] AThresh = 12'h014;
  localparam logic [11:0] AClip = 12'h018;
  localparam logic [11:0] AMask = 12'h01C;
  localparam logic [11:0] AMaxMasked = 12'h020;
  localparam logic [11:0] AWinStatus = 12'h030;
  localparam logic [11:0] ACntWindows = 12'h034;
  localparam logic [11:0] ACntInterfered = 12'h038;
  localparam logic [11:0] ACntUnrepairable = 12'h03C;
  localparam logic [11:0] AWinCount = 12'h040;
  localparam logic [11:0] ARefLevel = 12'h080;
  localparam int WinCountWords = 8;
  localparam int RefLevels = 16;

  localparam logic [31:0] IdExpected = 32'h4946_4D01;
  localparam logic [31:0] ThreshInit = 32'h0A10_2000;
  localparam logic [31:0] ClipInit = 32'h0000_7FFF;
  localparam logic [31:0] MaskInit = 32'h0404_0404;
  localparam logic [31:0] MaxMaskedInit = 32'h0000_0040;

  localparam int ReportLimit = 30;
  localparam int RandomTransfers = 4000;
  localparam longint MaxClocks = 200000;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic              [           11:0]   paddr;
  logic              [           31:0]   pwdata;
  logic              [            3:0]   pstrb;
  logic              [            2:0]   pprot;
  logic              [           31:0]   prdata;
  logic                                  pready;
  logic                                  pslverr;
  imf_ifm_cfg_t                          cfg;
  logic                                  ref_clear_taken;
  logic                                  cnt_clear;
  imf_ifm_status_t                       status;
  logic                                  overrun;
  logic                                  framing;
  logic                                  clip_event;
  logic                                  unrepairable;
  logic                                  win_done;
  imf_ifm_snapshot_t                     snapshot;
  imf_ifm_counters_t                     counters;
  logic              [NumStreams-1:0][RefW-1:0] ref_level;
  logic                                  irq;

  imf_ifm_regs u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
      .prdata_o         (prdata),
      .pready_o         (pready),
      .pslverr_o        (pslverr),
      .cfg_o            (cfg),
      .ref_clear_taken_i(ref_clear_taken),
      .cnt_clear_o      (cnt_clear),
      .status_i         (status),
      .overrun_i        (overrun),
      .framing_i        (framing),
      .clip_i           (clip_event),
      .unrepairable_i   (unrepairable),
      .win_done_i       (win_done),
      .snapshot_i       (snapshot),
      .counters_i       (counters),
      .ref_level_i      (ref_level),
      .irq_o            (irq)
  );

  initial clk = 1'b0;
  always #1.042 clk = ~clk;

  int unsigned errors = 0;
  longint      edge_count;
  string       test_name;
  int          seed;
  bit          random_events = 1'b0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ReportLimit) $display("ERROR edge %0d: %s", edge_count, message);
  endfunction

  always @(posedge clk) edge_count <= edge_count + 1;

  // Cycle watchdog
  always @(negedge clk) begin
    if (edge_count > MaxClocks) begin
      fail($sformatf("watchdog: no end after %0d clocks", MaxClocks));
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "register bench watchdog");
    end
  end

  // Register model
  // The model is written field by field from the register map and steps once
  // per edge. It answers an access from its state at s + 1 and writes at s + 2.

  logic [ 3:0] m_mode;
  logic [ 4:0] m_irq_en;
  logic [15:0] m_floor;
  logic [ 7:0] m_k;
  logic [ 3:0] m_shift;
  logic [15:0] m_clip;
  logic [ 4:0] m_vote;
  logic [ 4:0] m_guard_pre;
  logic [ 4:0] m_guard_post;
  logic [ 2:0] m_taper;
  logic [12:0] m_max_masked;
  logic [ 4:0] m_flags;
  logic        m_ref_clear;
  logic        m_irq;
  logic        m_setup;
  logic [11:0] m_addr;
  logic        m_pready;
  logic        m_pslverr;
  logic [31:0] m_prdata;
  logic        m_cnt_clear;
  logic        m_write;
  logic [11:0] m_write_addr;
  logic [31:0] m_write_data;
  logic [ 3:0] m_write_strb;

  // Events the random test must reach
  int unsigned hit_set_wins;
  int unsigned hit_taken_with_set;
  int unsigned hit_range_err;
  int unsigned hit_ro_err;
  int unsigned hit_unmapped;
  int unsigned hit_cnt_clear;
  int unsigned hit_irq;
  int unsigned hit_resets;

  task automatic m_reset();
    m_mode       = '0;
    m_irq_en     = '0;
    m_floor      = 16'd8192;
    m_k          = 8'd16;
    m_shift      = 4'd10;
    m_clip       = 16'd32767;
    m_vote       = 5'd4;
    m_guard_pre  = 5'd4;
    m_guard_post = 5'd4;
    m_taper      = 3'd4;
    m_max_masked = 13'd64;
    m_flags      = '0;
    m_ref_clear  = 1'b0;
    m_irq        = 1'b0;
    m_setup      = 1'b0;
    m_addr       = '0;
    m_pready     = 1'b0;
    m_pslverr    = 1'b0;
    m_prdata     = '0;
    m_cnt_clear  = 1'b0;
    m_write      = 1'b0;
    m_write_addr = '0;
    m_write_data = '0;
    m_write_strb = '0;
  endtask

  // Answer an access from the present state and inputs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void m_decode(input logic [11:0] addr, input bit write,
                                   input logic [31:0] wdata, input logic [3:0] strb,
                                   output bit err, output logic [31:0] data);
    logic [3:0] shift;
    logic [4:0] vote;
    logic [2:0] taper;
    int         index;
    err  = 1'b0;
    data = '0;
    if (int'(addr) >= int'(AWinCount) && int'(addr) < int'(AWinCount) + 4 * WinCountWords) begin
      index = (int'(addr) - int'(AWinCount)) / 4;
      data  = {3'b0, snapshot.count[2*index+1], 3'b0, snapshot.count[2*index]};
      err   = write;
    end else if (int'(addr) >= int'(ARefLevel) && int'(addr) < int'(ARefLevel) + 4 * RefLevels) begin
      index = (int'(addr) - int'(ARefLevel)) / 4;
      data  = ref_level[index][39:8];
      err   = write;
    end else begin
      case (addr)
        AId: begin
          data = IdExpected;
          err  = write;
        end
        ACtrl:            data = {22'b0, 1'b0, m_ref_clear && !ref_clear_taken, 4'b0, m_mode};
        AStatus: begin
          data = {27'b0, status.queue, status.refused, status.open};
          err  = write;
        end
        AFlags:           data = {27'b0, m_flags};
        AIrqEn:           data = {27'b0, m_irq_en};
        AThresh: begin
          data  = {4'b0, m_shift, m_k, m_floor};
          shift = strb[3] ? wdata[27:24] : m_shift;
          err   = write && shift == 0;
        end
        AClip:            data = {16'b0, m_clip};
        AMask: begin
          data  = {5'b0, m_taper, 3'b0, m_guard_post, 3'b0, m_guard_pre, 3'b0, m_vote};
          vote  = strb[0] ? wdata[4:0] : m_vote;
          taper = strb[3] ? wdata[26:24] : m_taper;
          err   = write && (vote == 0 || vote > 16 || taper > 6);
        end
        AMaxMasked:       data = {19'b0, m_max_masked};
        AWinStatus: begin
          data = {
            snapshot.seq, 6'b0, snapshot.unrepairable, snapshot.interfered, snapshot.length
          };
          err = write;
        end
        ACntWindows: begin
          data = counters.windows;
          err  = write;
        end
        ACntInterfered: begin
          data = counters.interfered;
          err  = write;
        end
        ACntUnrepairable: begin
          data = counters.unrepairable;
          err  = write;
        end
        default:          err = 1'b1;
      endcase
    end
    if (err || write) data = '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Apply a successful write at its completion edge
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic m_apply(input logic [11:0] addr, input logic [31:0] wdata, input logic [3:0] strb,
                         output logic [4:0] clear, output bit ref_set);
    clear   = '0;
    ref_set = 1'b0;
    case (addr)
      ACtrl: begin
        if (strb[0]) m_mode = wdata[3:0];
        ref_set = strb[1] && wdata[8];
      end
      AFlags:     if (strb[0]) clear = wdata[4:0];
      AIrqEn:     if (strb[0]) m_irq_en = wdata[4:0];
      AThresh: begin
        if (strb[0]) m_floor[7:0] = wdata[7:0];
        if (strb[1]) m_floor[15:8] = wdata[15:8];
        if (strb[2]) m_k = wdata[23:16];
        if (strb[3]) m_shift = wdata[27:24];
      end
      AClip: begin
        if (strb[0]) m_clip[7:0] = wdata[7:0];
        if (strb[1]) m_clip[15:8] = wdata[15:8];
      end
      AMask: begin
        if (strb[0]) m_vote = wdata[4:0];
        if (strb[1]) m_guard_pre = wdata[12:8];
        if (strb[2]) m_guard_post = wdata[20:16];
        if (strb[3]) m_taper = wdata[26:24];
      end
      AMaxMasked: begin
        if (strb[0]) m_max_masked[7:0] = wdata[7:0];
        if (strb[1]) m_max_masked[12:8] = wdata[12:8];
      end
      default: ;
    endcase
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // Step the model at one edge
  task automatic m_step();
    logic [ 4:0] events;
    logic [ 4:0] clear;
    bit          ref_set;
    bit          first;
    bit          err;
    logic [31:0] data;
    bit          next_write;

    events = {win_done, unrepairable, clip_event, framing, overrun};

    // Bus answer from the state before this edge
    first = m_setup && psel && penable;
    err = 1'b0;
    data = '0;
    if (first) m_decode(m_addr, pwrite, pwdata, pstrb, err, data);
    next_write = first && pwrite && !err;

    // Interrupt from the flags and enables before this edge
    m_irq = |(m_flags & m_irq_en);
    if (m_irq) hit_irq++;

    // Writes completing at this edge, then the flag events
    clear   = '0;
    ref_set = 1'b0;
    if (m_write) m_apply(m_write_addr, m_write_data, m_write_strb, clear, ref_set);
    if ((clear & events) != 0) hit_set_wins++;
    m_flags = (m_flags & ~clear) | events;
    if (ref_set && ref_clear_taken) hit_taken_with_set++;
    m_ref_clear = ref_set || (m_ref_clear && !ref_clear_taken);

    // Register the answer and the write for the completion edge
    m_pready = first;
    m_pslverr = first && err;
    m_prdata = (first && !pwrite) ? data : '0;
    m_cnt_clear = next_write && m_addr == ACtrl && pstrb[1] && pwdata[9];
    if (m_cnt_clear) hit_cnt_clear++;
    m_write = next_write;
    if (next_write) begin
      m_write_addr = m_addr;
      m_write_data = pwdata;
      m_write_strb = pstrb;
    end
    m_setup = psel && !penable;
    if (psel && !penable) m_addr = {paddr[11:2], 2'b00};
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_reset();
    end else begin
      m_step();
    end
  end

  // Compare every output with the model in every clock
  always @(negedge clk) begin
    if (pready !== m_pready) fail($sformatf("pready %b, model %b", pready, m_pready));
    if (pslverr !== m_pslverr) fail($sformatf("pslverr %b, model %b", pslverr, m_pslverr));
    if (prdata !== m_prdata) fail($sformatf("prdata 0x%08h, model 0x%08h", prdata, m_prdata));
    if (cnt_clear !== m_cnt_clear) fail($sformatf("cnt_clear %b, model %b", cnt_clear, m_cnt_clear));
    if (irq !== m_irq) fail($sformatf("irq %b, model %b", irq, m_irq));
    if (cfg.det.detect_en !== m_mode[0]) fail("cfg detect_en differs from CTRL bit 0");
    if (cfg.out.repair_en !== m_mode[1]) fail("cfg repair_en differs from CTRL bit 1");
    if (cfg.mask.per_stream_en !== m_mode[2]) fail("cfg per_stream_en differs from CTRL bit 2");
    if (cfg.mask.joint_en !== m_mode[3]) fail("cfg joint_en differs from CTRL bit 3");
    if (cfg.det.ref_clear !== m_ref_clear)
      fail($sformatf("cfg ref_clear %b, model %b", cfg.det.ref_clear, m_ref_clear));
    if (cfg.det.floor !== m_floor) fail($sformatf("cfg floor %0d, model %0d", cfg.det.floor, m_floor));
    if (cfg.det.k !== m_k) fail($sformatf("cfg k %0d, model %0d", cfg.det.k, m_k));
    if (cfg.det.shift !== m_shift) fail($sformatf("cfg shift %0d, model %0d", cfg.det.shift, m_shift));
    if (cfg.det.clip !== m_clip) fail($sformatf("cfg clip %0d, model %0d", cfg.det.clip, m_clip));
    if (cfg.mask.vote !== m_vote) fail($sformatf("cfg vote %0d, model %0d", cfg.mask.vote, m_vote));
    if (cfg.mask.guard_pre !== m_guard_pre)
      fail($sformatf("cfg guard_pre %0d, model %0d", cfg.mask.guard_pre, m_guard_pre));
    if (cfg.mask.guard_post !== m_guard_post)
      fail($sformatf("cfg guard_post %0d, model %0d", cfg.mask.guard_post, m_guard_post));
    if (cfg.out.taper !== m_taper) fail($sformatf("cfg taper %0d, model %0d", cfg.out.taper, m_taper));
    if (cfg.out.max_masked !== m_max_masked)
      fail($sformatf("cfg max_masked %0d, model %0d", cfg.out.max_masked, m_max_masked));
  end

  // Stimulus

  // Edge numbers seen by the signal driven now: a value set at this negedge
  // is captured at edge next_edge()
  function automatic longint next_edge();
    return edge_count + 1;
  endfunction

  // Change the figures of the other units
  task automatic randomize_views();
    status.open     = 1'($urandom);
    status.refused  = 1'($urandom);
    status.queue    = 3'($urandom_range(4));
    snapshot        = $bits(snapshot)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                        $urandom, $urandom});
    counters        = {$urandom, $urandom, $urandom};
    for (int s = 0; s < NumStreams; s++) begin
      ref_level[s] = {8'($urandom), $urandom};
    end
  endtask

  // Pulse one event input so that edge at_edge captures it
  task automatic pulse(input string name, input longint at_edge);
    while (next_edge() < at_edge) @(negedge clk);
    case (name)
      "overrun":      overrun = 1'b1;
      "framing":      framing = 1'b1;
      "clip":         clip_event = 1'b1;
      "unrepairable": unrepairable = 1'b1;
      "win_done":     win_done = 1'b1;
      "taken":        ref_clear_taken = 1'b1;
      default:        fail($sformatf("no event input %s", name));
    endcase
    @(negedge clk);
    case (name)
      "overrun":      overrun = 1'b0;
      "framing":      framing = 1'b0;
      "clip":         clip_event = 1'b0;
      "unrepairable": unrepairable = 1'b0;
      "win_done":     win_done = 1'b0;
      "taken":        ref_clear_taken = 1'b0;
      default:        ;
    endcase
  endtask

  // Drive random event pulses and figures while random_events is set
  task automatic random_inputs();
    while (random_events) begin
      overrun         = ($urandom_range(99) < 8);
      framing         = ($urandom_range(99) < 8);
      clip_event      = ($urandom_range(99) < 8);
      unrepairable    = ($urandom_range(99) < 8);
      win_done        = ($urandom_range(99) < 8);
      ref_clear_taken = ($urandom_range(99) < 10);
      if ($urandom_range(99) < 5) randomize_views();
      @(negedge clk);
    end
    overrun         = 1'b0;
    framing         = 1'b0;
    clip_event      = 1'b0;
    unrepairable    = 1'b0;
    win_done        = 1'b0;
    ref_clear_taken = 1'b0;
  endtask

  // Hold the reset from a quarter clock after this negedge, clear of the checks
  task automatic reset_on();
    #0.25 rst_n = 1'b0;
    @(negedge clk);
  endtask

  // Release the reset before the next edge and return at once
  task automatic reset_off();
    fork
      #0.25 rst_n = 1'b1;
    join_none
  endtask

  // Drop the bus between transfers
  task automatic bus_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'($urandom);
    paddr   = 12'($urandom);
    pwdata  = $urandom;
    pstrb   = 4'($urandom);
    pprot   = 3'($urandom);
  endtask

  // One transfer, called at a negedge, setup at the next edge s. It returns
  // at the negedge after the completion edge s + 2, so a following call runs
  // back to back. With abort_phase 1 to 3 the reset is asserted in the setup
  // clock, the first or the second access clock, and the transfer ends there.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     input int abort_phase = 0);
    psel       = 1'b1;
    penable    = 1'b0;
    pwrite     = write;
    paddr      = addr;
    pwdata     = write ? wdata : $urandom;
    pstrb      = write ? strb : 4'h0;
    pprot      = 3'($urandom);
    rdata      = '0;
    err        = 1'b1;
    if (abort_phase == 1) begin
      apb_abort();
      return;
    end

    @(negedge clk);
    penable = 1'b1;
    if (pready !== 1'b0) fail($sformatf("apb 0x%03h: pready high at edge s + 1", addr));
    if (abort_phase == 2) begin
      apb_abort();
      return;
    end

    @(negedge clk);
    if (pready !== 1'b1) fail($sformatf("apb 0x%03h: pready low at edge s + 2", addr));
    rdata = prdata;
    err   = pslverr;
    if (abort_phase == 3) begin
      rdata = '0;
      err   = 1'b1;
      apb_abort();
      return;
    end

    @(negedge clk);
    bus_idle();
  endtask

  // Reset in mid-transfer: the bus answers nothing while the reset is held
  task automatic apb_abort();
    hit_resets++;
    reset_on();
    if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0) fail("bus answers in reset");
    @(negedge clk);
    if (pready !== 1'b0) fail("pready high in reset");
    bus_idle();
    @(negedge clk);
    reset_off();
    @(negedge clk);
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit          err;
    apb(1'b1, addr, wdata, strb, rdata, err);
    if (err) fail($sformatf("write 0x%08h strb %b to 0x%03h refused", wdata, strb, addr));
    if (rdata !== '0) fail($sformatf("write to 0x%03h returned data 0x%08h", addr, rdata));
  endtask

  task automatic write_err(input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit          err;
    apb(1'b1, addr, wdata, strb, rdata, err);
    if (!err) fail($sformatf("write 0x%08h strb %b to 0x%03h accepted", wdata, strb, addr));
    if (rdata !== '0) fail($sformatf("failed write to 0x%03h returned data", addr));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    apb(1'b0, addr, '0, '0, rdata, err);
    if (err) fail($sformatf("read of 0x%03h refused", addr));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] rdata;
    read(addr, rdata);
    if (rdata !== expected) fail($sformatf("%s: 0x%03h read 0x%08h, expected 0x%08h", what, addr,
                                           rdata, expected));
  endtask

  task automatic read_err(input logic [11:0] addr);
    logic [31:0] rdata;
    bit          err;
    apb(1'b0, addr, '0, '0, rdata, err);
    if (!err) fail($sformatf("read of unmapped 0x%03h accepted", addr));
    if (rdata !== '0) fail($sformatf("failed read of 0x%03h returned 0x%08h", addr, rdata));
  endtask

  // Every mapped word
  function automatic int mapped_count();
    return 13 + WinCountWords + RefLevels;
  endfunction

  function automatic logic [11:0] mapped_addr(input int i);
    if (i < 9) return 12'(4 * i);
    if (i < 13) return AWinStatus + 12'(4 * (i - 9));
    if (i < 13 + WinCountWords) return AWinCount + 12'(4 * (i - 13));
    return ARefLevel + 12'(4 * (i - 13 - WinCountWords));
  endfunction

  function automatic bit is_mapped(input logic [11:0] addr);
    for (int i = 0; i < mapped_count(); i++) begin
      if (mapped_addr(i) >> 2 == addr >> 2) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Read every mapped word
  task automatic read_all(output logic [31:0] words[64]);
    for (int i = 0; i < mapped_count(); i++) read(mapped_addr(i), words[i]);
  endtask

  task automatic expect_unchanged(input logic [31:0] prior[64], input string what);
    logic [31:0] later[64];
    read_all(later);
    for (int i = 0; i < mapped_count(); i++) begin
      if (later[i] !== prior[i])
        fail($sformatf("%s changed 0x%03h from 0x%08h to 0x%08h", what, mapped_addr(i), prior[i],
                       later[i]));
    end
  endtask

  // Idle clocks
  task automatic idle(input int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  // Check a signal across a few edges: expected[i] is its value at edge first + i
  task automatic expect_edges(input string name, input longint first, input bit expected[]);
    bit seen;
    if (next_edge() > first) fail($sformatf("%s check starts after edge %0d", name, first));
    while (next_edge() < first) @(negedge clk);
    foreach (expected[i]) begin
      case (name)
        "cnt_clear": seen = cnt_clear;
        "ref_clear": seen = cfg.det.ref_clear;
        "irq":       seen = irq;
        default:     seen = 1'bx;
      endcase
      if (seen !== expected[i])
        fail($sformatf("%s at edge %0d is %b, expected %b", name, first + longint'(i), seen,
                       expected[i]));
      @(negedge clk);
    end
  endtask

  // Directed checks

  task automatic check_reset_values();
    logic [31:0] word;
    $display("ifm_regs: reset values");
    read_expect(AId, IdExpected, "ID");
    read_expect(ACtrl, 32'h0, "CTRL reset");
    read_expect(AStatus, {27'b0, status.queue, status.refused, status.open}, "STATUS");
    read_expect(AFlags, 32'h0, "FLAGS reset");
    read_expect(AIrqEn, 32'h0, "IRQ_EN reset");
    read_expect(AThresh, ThreshInit, "THRESH reset");
    read_expect(AClip, ClipInit, "CLIP reset");
    read_expect(AMask, MaskInit, "MASK reset");
    read_expect(AMaxMasked, MaxMaskedInit, "MAX_MASKED reset");
    read_expect(AWinStatus, {
                snapshot.seq, 6'b0, snapshot.unrepairable, snapshot.interfered, snapshot.length},
                "WIN_STATUS");
    read_expect(ACntWindows, counters.windows, "CNT_WINDOWS");
    read_expect(ACntInterfered, counters.interfered, "CNT_INTERFERED");
    read_expect(ACntUnrepairable, counters.unrepairable, "CNT_UNREPAIRABLE");
    for (int i = 0; i < WinCountWords; i++) begin
      word = {3'b0, snapshot.count[2*i+1], 3'b0, snapshot.count[2*i]};
      read_expect(AWinCount + 12'(4 * i), word, $sformatf("WIN_COUNT %0d", i));
    end
    for (int s = 0; s < RefLevels; s++) begin
      read_expect(ARefLevel + 12'(4 * s), ref_level[s][39:8], $sformatf("REF_LEVEL %0d", s));
    end
    if (cfg.det.detect_en !== 1'b0 || cfg.det.ref_clear !== 1'b0 || cfg.det.floor !== 16'd8192
        || cfg.det.k !== 8'd16 || cfg.det.shift !== 4'd10 || cfg.det.clip !== 16'd32767
        || cfg.mask.per_stream_en !== 1'b0 || cfg.mask.joint_en !== 1'b0 || cfg.mask.vote !== 5'd4
        || cfg.mask.guard_pre !== 5'd4 || cfg.mask.guard_post !== 5'd4 || cfg.out.repair_en !== 1'b0
        || cfg.out.taper !== 3'd4 || cfg.out.max_masked !== 13'd64)
      fail("settings after reset differ from the reset values");
    if (irq !== 1'b0 || cnt_clear !== 1'b0) fail("irq or cnt_clear high after reset");
  endtask

  task automatic check_fields();
    logic [31:0] value;
    $display("ifm_regs: writable fields");

    // Every implemented bit set, reserved bits written as ones
    write_ok(ACtrl, 32'hFFFF_FCFF);
    read_expect(ACtrl, 32'h0000_000F, "CTRL all ones");
    write_ok(AIrqEn, 32'hFFFF_FFFF);
    read_expect(AIrqEn, 32'h0000_001F, "IRQ_EN all ones");
    write_ok(AThresh, 32'hFFFF_FFFF);
    read_expect(AThresh, 32'h0FFF_FFFF, "THRESH all ones");
    write_ok(AClip, 32'hFFFF_FFFF);
    read_expect(AClip, 32'h0000_FFFF, "CLIP all ones");
    write_ok(AMask, 32'hFEFF_FFF0);
    read_expect(AMask, 32'h061F_1F10, "MASK largest");
    write_ok(AMaxMasked, 32'hFFFF_FFFF);
    read_expect(AMaxMasked, 32'h0000_1FFF, "MAX_MASKED all ones");
    @(negedge clk);
    if (cfg.det.floor !== 16'hFFFF || cfg.det.k !== 8'hFF || cfg.det.shift !== 4'hF
        || cfg.det.clip !== 16'hFFFF || cfg.mask.vote !== 5'd16 || cfg.mask.guard_pre !== 5'd31
        || cfg.mask.guard_post !== 5'd31 || cfg.out.taper !== 3'd6
        || cfg.out.max_masked !== 13'h1FFF || !cfg.det.detect_en || !cfg.out.repair_en
        || !cfg.mask.per_stream_en || !cfg.mask.joint_en)
      fail("settings do not carry the largest values");

    // Smallest legal values
    write_ok(ACtrl, 32'h0);
    write_ok(AIrqEn, 32'h0);
    write_ok(AThresh, 32'h0100_0000);
    read_expect(AThresh, 32'h0100_0000, "THRESH smallest");
    write_ok(AClip, 32'h0);
    write_ok(AMask, 32'h0000_0001);
    read_expect(AMask, 32'h0000_0001, "MASK smallest");
    write_ok(AMaxMasked, 32'h0);
    @(negedge clk);
    if (cfg.det.floor !== '0 || cfg.det.k !== '0 || cfg.det.shift !== 4'd1 || cfg.det.clip !== '0
        || cfg.mask.vote !== 5'd1 || cfg.mask.guard_pre !== '0 || cfg.mask.guard_post !== '0
        || cfg.out.taper !== '0 || cfg.out.max_masked !== '0 || cfg.det.detect_en
        || cfg.out.repair_en || cfg.mask.per_stream_en || cfg.mask.joint_en)
      fail("settings do not carry the smallest values");

    // One field at a time
    for (int b = 0; b < 4; b++) begin
      write_ok(ACtrl, 32'h1 << b);
      read_expect(ACtrl, 32'h1 << b, $sformatf("CTRL bit %0d", b));
    end
    write_ok(ACtrl, 32'h0);
    write_ok(AThresh, 32'h0A12_3456);
    read_expect(AThresh, 32'h0A12_3456, "THRESH fields");
    @(negedge clk);
    if (cfg.det.floor !== 16'h3456 || cfg.det.k !== 8'h12 || cfg.det.shift !== 4'hA)
      fail("THRESH fields not in the settings");
    write_ok(AMask, 32'h0311_0A0C);
    read_expect(AMask, 32'h0311_0A0C, "MASK fields");
    @(negedge clk);
    if (cfg.mask.vote !== 5'd12 || cfg.mask.guard_pre !== 5'd10 || cfg.mask.guard_post !== 5'd17
        || cfg.out.taper !== 3'd3)
      fail("MASK fields not in the settings");
    for (int i = 0; i < 40; i++) begin
      value = $urandom;
      write_ok(AClip, value);
      read_expect(AClip, value & 32'h0000_FFFF, "CLIP random");
      value = $urandom;
      write_ok(AMaxMasked, value);
      read_expect(AMaxMasked, value & 32'h0000_1FFF, "MAX_MASKED random");
      value = $urandom;
      value[27:24] = 4'($urandom_range(1, 15));
      write_ok(AThresh, value);
      read_expect(AThresh, value & 32'h0FFF_FFFF, "THRESH random");
      value = $urandom;
      value[4:0] = 5'($urandom_range(1, 16));
      value[26:24] = 3'($urandom_range(0, 6));
      write_ok(AMask, value);
      read_expect(AMask, value & 32'h071F_1F1F, "MASK random");
    end

    // Byte address bits are ignored
    write_ok(AThresh | 12'h2, 32'h0B82_4E8D);
    read_expect(AThresh | 12'h3, 32'h0B82_4E8D, "THRESH at a byte address");
  endtask

  task automatic check_strobes();
    logic [31:0] prior[64];
    $display("ifm_regs: byte strobes");
    write_ok(AThresh, 32'h0620_0040);
    write_ok(AThresh, 32'hFFFF_FFFF, 4'b0001);
    read_expect(AThresh, 32'h0620_00FF, "THRESH byte 0");
    write_ok(AThresh, 32'hFFFF_FFFF, 4'b0010);
    read_expect(AThresh, 32'h0620_FFFF, "THRESH byte 1");
    write_ok(AThresh, 32'hFFAB_FFFF, 4'b0100);
    read_expect(AThresh, 32'h06AB_FFFF, "THRESH byte 2");
    write_ok(AThresh, 32'hF300_0000, 4'b1000);
    read_expect(AThresh, 32'h03AB_FFFF, "THRESH byte 3");
    write_ok(AMask, 32'h0404_0404);
    write_ok(AMask, 32'h0000_0010, 4'b0001);
    read_expect(AMask, 32'h0404_0410, "MASK byte 0");
    write_ok(AMask, 32'h0000_1F00, 4'b0010);
    read_expect(AMask, 32'h0404_1F10, "MASK byte 1");
    write_ok(AMask, 32'h0009_0000, 4'b0100);
    read_expect(AMask, 32'h0409_1F10, "MASK byte 2");
    write_ok(AMask, 32'h0600_0000, 4'b1000);
    read_expect(AMask, 32'h0609_1F10, "MASK byte 3");
    write_ok(AClip, 32'h0000_1234);
    write_ok(AClip, 32'hFFFF_56FF, 4'b0010);
    read_expect(AClip, 32'h0000_5634, "CLIP byte 1");
    write_ok(AMaxMasked, 32'h0000_1FFF);
    write_ok(AMaxMasked, 32'h0000_0000, 4'b0001);
    read_expect(AMaxMasked, 32'h0000_1F00, "MAX_MASKED byte 0");
    write_ok(AIrqEn, 32'h0000_001F, 4'b1110);
    read_expect(AIrqEn, 32'h0, "IRQ_EN without byte 0");
    write_ok(ACtrl, 32'h0000_030F, 4'b1101);
    read_expect(ACtrl, 32'h0000_000F, "CTRL without byte 1");

    // A bad value in a byte that is not strobed is no error
    write_ok(AThresh, 32'h0000_0000, 4'b0111);
    read_expect(AThresh, 32'h0300_0000, "THRESH without byte 3");
    write_ok(AMask, 32'h0700_0000, 4'b0110);
    read_expect(AMask, 32'h0600_0000 | 32'h0000_0010, "MASK without bytes 0 and 3");

    // No strobe writes nothing and succeeds
    read_all(prior);
    write_ok(ACtrl, 32'hFFFF_FFF0, 4'b0000);
    write_ok(AFlags, 32'hFFFF_FFFF, 4'b0000);
    write_ok(AIrqEn, 32'hFFFF_FFFF, 4'b0000);
    write_ok(AThresh, 32'h0000_0000, 4'b0000);
    write_ok(AClip, 32'h0000_0000, 4'b0000);
    write_ok(AMask, 32'h0000_0000, 4'b0000);
    write_ok(AMaxMasked, 32'h0000_0000, 4'b0000);
    expect_unchanged(prior, "a write without strobes");
    write_ok(ACtrl, 32'h0);
  endtask

  task automatic check_errors();
    logic [31:0] prior[64];
    logic [11:0] unmapped[$] = '{
        12'h024, 12'h028, 12'h02C, 12'h060, 12'h064, 12'h07C, 12'h0C0, 12'h0FC,
        12'h100, 12'h144, 12'h200, 12'h480, 12'h800, 12'hFFC
    };
    $display("ifm_regs: PSLVERR cases");
    write_ok(AThresh, 32'h0712_0080);
    write_ok(AMask, 32'h0502_0306);
    write_ok(AIrqEn, 32'h0000_0015);
    pulse("framing", next_edge());
    pulse("win_done", next_edge());
    read_all(prior);

    // Unmapped words, read and written
    foreach (unmapped[i]) begin
      read_err(unmapped[i]);
      write_err(unmapped[i], 32'hFFFF_FFFF);
      write_err(unmapped[i], 32'h0, 4'b0000);
    end
    for (int i = 0; i < 40; i++) begin
      logic [11:0] addr;
      do addr = 12'($urandom); while (is_mapped(addr));
      read_err(addr);
      write_err(addr, $urandom, 4'($urandom));
    end
    expect_unchanged(prior, "an unmapped access");

    // Read-only registers, also without strobes
    for (int i = 0; i < mapped_count(); i++) begin
      logic [11:0] addr;
      addr = mapped_addr(i);
      if (addr inside {ACtrl, AFlags, AIrqEn, AThresh, AClip, AMask, AMaxMasked}) continue;
      write_err(addr, 32'hFFFF_FFFF);
      write_err(addr, 32'h0, 4'b0000);
    end
    expect_unchanged(prior, "a read-only write");

    // Values out of range
    write_err(AThresh, 32'h0012_0080);
    write_err(AThresh, 32'hF0FF_FFFF);
    write_err(AThresh, 32'h0000_0000, 4'b1000);
    write_err(AMask, 32'h0502_0300);
    write_err(AMask, 32'h0502_0311);
    write_err(AMask, 32'h0502_031F);
    write_err(AMask, 32'h0000_00E0, 4'b0001);
    write_err(AMask, 32'h0702_0306);
    write_err(AMask, 32'hFF00_0000, 4'b1000);
    write_err(AMask, 32'h0700_0000, 4'b1001);
    expect_unchanged(prior, "a write out of range");
    write_ok(AIrqEn, 32'h0);
    write_ok(AFlags, 32'h1F);
  endtask

  task automatic check_flags();
    longint      s;
    logic [31:0] rdata;
    $display("ifm_regs: sticky flags");
    write_ok(AFlags, 32'h1F);
    read_expect(AFlags, 32'h0, "FLAGS cleared");

    // Each event sets its own bit, edge t readable from t + 1
    pulse("overrun", next_edge() + 1);
    read_expect(AFlags, 32'h01, "overrun flag");
    pulse("framing", next_edge());
    pulse("clip", next_edge());
    pulse("unrepairable", next_edge());
    pulse("win_done", next_edge());
    read_expect(AFlags, 32'h1F, "every flag");

    // Write one clears only the written ones, and only under strobe 0
    write_ok(AFlags, 32'h0000_000A);
    read_expect(AFlags, 32'h15, "FLAGS after clearing bits 1 and 3");
    write_ok(AFlags, 32'hFFFF_FF00, 4'b1110);
    read_expect(AFlags, 32'h15, "FLAGS after a write without byte 0");

    // A read returns the flags at s + 1, with an event at s and without one at s + 1
    write_ok(AFlags, 32'h1F);
    s = next_edge();
    fork
      read(AFlags, rdata);
      pulse("overrun", s);
      pulse("clip", s + 1);
    join
    if (rdata !== 32'h01) fail($sformatf("read at s + 1 saw FLAGS 0x%0h, expected 0x01", rdata));
    read_expect(AFlags, 32'h05, "flags after the read");

    // Set wins over a clear at the same edge
    s = next_edge();
    fork
      write_ok(AFlags, 32'h1F);
      pulse("overrun", s + 2);
      pulse("win_done", s + 2);
    join
    read_expect(AFlags, 32'h11, "set at the clearing edge");

    // An event one edge before the clear is cleared, one edge after stays
    write_ok(AFlags, 32'h1F);
    s = next_edge();
    fork
      write_ok(AFlags, 32'h1F);
      pulse("framing", s + 1);
      pulse("unrepairable", s + 3);
    join
    idle(2);
    read_expect(AFlags, 32'h08, "events around the clearing edge");
    write_ok(AFlags, 32'h1F);
  endtask

  task automatic check_irq();
    longint t;
    longint s;
    $display("ifm_regs: interrupt");
    write_ok(AIrqEn, 32'h04);
    idle(2);
    if (irq !== 1'b0) fail("irq without a flag");

    // A disabled flag gives nothing
    t = next_edge();
    fork
      pulse("overrun", t);
      expect_edges("irq", t, '{0, 0, 0, 0});
    join

    // Flag set at t, irq set at t + 1 and seen from t + 2
    t = next_edge() + 1;
    fork
      pulse("clip", t);
      expect_edges("irq", t, '{0, 0, 1, 1});
    join

    // Clearing the flag at s + 2 drops irq at s + 3
    s = next_edge();
    fork
      write_ok(AFlags, 32'h04);
      expect_edges("irq", s + 2, '{1, 1, 0, 0});
    join

    // Enabling a set flag raises irq one edge after the enable write
    s = next_edge();
    fork
      write_ok(AIrqEn, 32'h05);
      expect_edges("irq", s + 2, '{0, 0, 1, 1});
    join

    // Disabling it drops irq one edge after the write
    s = next_edge();
    fork
      write_ok(AIrqEn, 32'h04);
      expect_edges("irq", s + 2, '{1, 1, 0, 0});
    join

    // Every flag reaches irq through its own enable
    for (int b = 0; b < 5; b++) begin
      write_ok(AFlags, 32'h1F);
      write_ok(AIrqEn, 32'h1 << b);
      idle(2);
      if (irq !== 1'b0) fail($sformatf("irq high with flag %0d clear", b));
      t = next_edge();
      fork
        case (b)
          0: pulse("overrun", t);
          1: pulse("framing", t);
          2: pulse("clip", t);
          3: pulse("unrepairable", t);
          default: pulse("win_done", t);
        endcase
        expect_edges("irq", t, '{0, 0, 1});
      join
    end
    write_ok(AIrqEn, 32'h0);
    write_ok(AFlags, 32'h1F);
    idle(2);
    if (irq !== 1'b0) fail("irq high after clearing everything");
  endtask

  task automatic check_ref_clear();
    longint      s;
    logic [31:0] rdata;
    $display("ifm_regs: ref_clear");

    // Pending from s + 2 and cleared at the take
    s = next_edge();
    fork
      write_ok(ACtrl, 32'h0000_0101);
      expect_edges("ref_clear", s + 1, '{0, 0, 1, 1});
    join
    read_expect(ACtrl, 32'h0000_0101, "CTRL with a pending ref_clear");
    s = next_edge() + 2;
    fork
      pulse("taken", s);
      expect_edges("ref_clear", s, '{1, 0, 0});
    join
    read_expect(ACtrl, 32'h0000_0001, "CTRL after the take");

    // A write completing at the take edge stays pending
    write_ok(ACtrl, 32'h0000_0100);
    s = next_edge();
    fork
      write_ok(ACtrl, 32'h0000_0100);
      pulse("taken", s + 2);
      expect_edges("ref_clear", s + 2, '{1, 1, 1});
    join
    read_expect(ACtrl, 32'h0000_0100, "CTRL with a request written at the take");

    // A take one edge after the completion clears it
    s = next_edge();
    fork
      pulse("taken", s + 1);
      expect_edges("ref_clear", s + 1, '{1, 0, 0, 0});
    join

    // A take at the completion edge with no request pending leaves one pending
    s = next_edge();
    fork
      write_ok(ACtrl, 32'h0000_0100);
      pulse("taken", s + 2);
    join
    read_expect(ACtrl, 32'h0000_0100, "request written at a take");
    pulse("taken", next_edge());

    // The request reads as gone from the edge of the take, set one edge before
    write_ok(ACtrl, 32'h0000_0100);
    s = next_edge();
    fork
      read(ACtrl, rdata);
      pulse("taken", s + 2);
    join
    if (rdata !== 32'h0000_0100) fail($sformatf("CTRL read 0x%0h one edge before the take", rdata));
    write_ok(ACtrl, 32'h0000_0100);
    s = next_edge();
    fork
      read(ACtrl, rdata);
      pulse("taken", s + 1);
    join
    if (rdata !== 32'h0) fail($sformatf("CTRL read 0x%0h at the edge of the take", rdata));
    if (cfg.det.ref_clear !== 1'b0) fail("ref_clear pending after the take");

    // No strobe on byte 1, no request
    write_ok(ACtrl, 32'h0000_0100, 4'b1101);
    read_expect(ACtrl, 32'h0000_0000, "ref_clear without byte 1");
    if (cfg.det.ref_clear !== 1'b0) fail("ref_clear pending without byte 1");

    // Writing zero does not withdraw a request
    write_ok(ACtrl, 32'h0000_0100);
    write_ok(ACtrl, 32'h0000_0000);
    read_expect(ACtrl, 32'h0000_0100, "ref_clear after writing zero");
    pulse("taken", next_edge());
  endtask

  task automatic check_cnt_clear();
    longint s;
    $display("ifm_regs: cnt_clear");
    s = next_edge();
    fork
      write_ok(ACtrl, 32'h0000_0200);
      expect_edges("cnt_clear", s, '{0, 0, 1, 0, 0});
    join
    read_expect(ACtrl, 32'h0, "CTRL after cnt_clear");
    s = next_edge();
    fork
      write_ok(ACtrl, 32'h0000_0200, 4'b1101);
      expect_edges("cnt_clear", s, '{0, 0, 0, 0});
    join
    s = next_edge();
    fork
      write_ok(ACtrl, 32'h0000_030A);
      expect_edges("cnt_clear", s + 2, '{1, 0});
    join
    read_expect(ACtrl, 32'h0000_010A, "CTRL after both commands");
    pulse("taken", next_edge());
    write_ok(ACtrl, 32'h0);
  endtask

  task automatic check_first_clock();
    logic [31:0] rdata;
    bit          err;
    $display("ifm_regs: access in the first clock after reset");

    // The bus is quiet in reset, even for a full transfer
    reset_on();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = AClip;
    pwdata  = 32'h1111;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (pready !== 1'b0 || pslverr !== 1'b0) fail("bus answers in reset");
    end
    bus_idle();
    @(negedge clk);

    // Setup at the first edge after the release, a write and then a read
    reset_off();
    apb(1'b1, AClip, 32'h0000_2222, 4'hF, rdata, err);
    if (err || rdata !== '0) fail("write in the first clock after reset refused");
    read_expect(AClip, 32'h0000_2222, "CLIP written in the first clock after reset");
    reset_on();
    @(negedge clk);
    reset_off();
    apb(1'b0, AMask, '0, '0, rdata, err);
    if (err || rdata !== MaskInit) fail("read in the first clock after reset failed");
  endtask

  task automatic check_reset_in_transfer();
    logic [31:0] rdata;
    bit          err;
    $display("ifm_regs: reset in mid-transfer");
    for (int phase = 1; phase <= 3; phase++) begin
      write_ok(AIrqEn, 32'h1F);
      pulse("clip", next_edge());
      write_ok(ACtrl, 32'h0000_0100);
      apb(1'b1, AThresh, 32'h0F00_0001, 4'hF, rdata, err, phase);
      if (!err || rdata !== '0) fail("aborted transfer reported as done");
      read_expect(AThresh, ThreshInit, $sformatf("THRESH after a reset in phase %0d", phase));
      read_expect(AIrqEn, 32'h0, "IRQ_EN after reset");
      read_expect(ACtrl, 32'h0, "CTRL after reset");
      read_expect(AFlags, 32'h0, "FLAGS after reset");
      if (irq !== 1'b0) fail("irq after reset");
    end
    apb(1'b0, AId, '0, '0, rdata, err, 2);
    if (!err || rdata !== '0) fail("aborted read reported as done");
    read_expect(AId, IdExpected, "ID after a reset in a read");
  endtask

  // Random transfers against the model

  task automatic random_transfers(input int count);
    logic [31:0] rdata;
    bit          err;
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [ 3:0] strb;
    int          pick;
    int          abort_phase;
    logic [11:0] writable[7] = '{ACtrl, AFlags, AIrqEn, AThresh, AClip, AMask, AMaxMasked};
    $display("ifm_regs: %0d random transfers, seed %0d", count, seed);
    random_events = 1'b1;
    fork
      random_inputs();
    join_none
    for (int i = 0; i < count; i++) begin
      pick  = $urandom_range(99);
      write = 1'($urandom_range(1));
      if (pick < 55) addr = writable[$urandom_range(6)];
      else if (pick < 90) addr = mapped_addr($urandom_range(mapped_count() - 1));
      else addr = 12'($urandom);
      addr[1:0] = 2'($urandom);
      wdata = $urandom;
      strb  = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;

      // Lean on the range limits
      case ($urandom_range(3))
        0: wdata[27:24] = 4'($urandom_range(1));
        1: wdata[4:0] = 5'($urandom_range(15, 17));
        2: wdata[26:24] = 3'($urandom_range(5, 7));
        default: ;
      endcase
      if ($urandom_range(99) < 60) begin
        wdata[4:0]   = 5'($urandom_range(1, 16));
        wdata[27:24] = 4'($urandom_range(1, 6));
      end
      abort_phase = ($urandom_range(199) == 0) ? int'($urandom_range(1, 3)) : 0;

      apb(write, addr, wdata, strb, rdata, err, abort_phase);
      if (write && rdata !== '0) fail("a write returned data");
      if (abort_phase == 0) begin
        if (err && !write && !is_mapped(addr)) hit_unmapped++;
        if (err && write && is_mapped(addr)) begin
          if ({addr[11:2], 2'b00} inside {AThresh, AMask}) hit_range_err++;
          else hit_ro_err++;
        end
      end
      repeat ($urandom_range(3) == 0 ? $urandom_range(1, 4) : 0) @(negedge clk);
    end
    random_events = 1'b0;
    idle(4);

    $display("ifm_regs: set-wins %0d, take with request %0d, range errors %0d, read-only %0d,",
             hit_set_wins, hit_taken_with_set, hit_range_err, hit_ro_err);
    $display("ifm_regs: unmapped reads %0d, cnt_clear %0d, irq clocks %0d, resets %0d",
             hit_unmapped, hit_cnt_clear, hit_irq, hit_resets);
    if (hit_set_wins == 0 || hit_taken_with_set == 0 || hit_range_err == 0 || hit_ro_err == 0
        || hit_unmapped == 0 || hit_cnt_clear == 0 || hit_irq == 0 || hit_resets == 0)
      fail("the random transfers missed a case");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ifm_regs_directed";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    edge_count         = 0;
    hit_set_wins       = 0;
    hit_taken_with_set = 0;
    hit_range_err      = 0;
    hit_ro_err         = 0;
    hit_unmapped       = 0;
    hit_cnt_clear      = 0;
    hit_irq            = 0;
    hit_resets         = 0;
    overrun            = 1'b0;
    framing            = 1'b0;
    clip_event         = 1'b0;
    unrepairable       = 1'b0;
    win_done           = 1'b0;
    ref_clear_taken    = 1'b0;
    randomize_views();
    bus_idle();

    // Reset
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    reset_off();
    @(negedge clk);

    case (test_name)
      "ifm_regs_directed": begin
        check_reset_values();
        check_fields();
        check_strobes();
        check_errors();
        check_flags();
        check_irq();
        check_ref_clear();
        check_cnt_clear();
        check_first_clock();
        check_reset_in_transfer();
        randomize_views();
        check_reset_values();
      end
      "ifm_regs_random": random_transfers(RandomTransfers);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    idle(4);

    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "register bench failed");
    end
    $finish;
  end

endmodule
