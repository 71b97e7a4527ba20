// Cascade register file unit testbench

`timescale 1ns / 1ps

module imf_cpc_regs_tb;
  import imf_cpc_pkg::*;

  localparam int ReportLimit = 30;
  localparam int CountMax = 65535;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     psel;
  logic                                     penable;
  logic                                     pwrite;
  logic                  [  CpcAddrW-1:0]   paddr;
  logic                  [  CpcDataW-1:0]   pwdata;
  logic                  [           3:0]   pstrb;
  logic                  [  CpcDataW-1:0]   prdata;
  logic                                     pready;
  logic                                     pslverr;
  imf_cpc_cfg_t                             cfg;
  imf_cpc_cmd_t                             cmd;
  imf_cpc_status_t                          status;
  imf_cpc_stream_evt_t                      stream_evt;
  logic                                     clip_evt;
  imf_cpc_result_t                          result;
  imf_cpc_track_status_t                    track;
  imf_cpc_track_evt_t                       track_evt;
  logic                                     run_done;
  imf_cpc_tab_req_t                         tab_req;
  logic                  [CpcPhaseRamW-1:0] tab_rdata;
  logic                                     irq;

  // Reference state
  logic                  [  CpcDataW-1:0]   m_rw           [int];
  logic                  [  CpcDataW-1:0]   m_bits         [int];
  logic                  [CpcNumFlags-1:0]  m_flags;
  int                                       m_count        [8];
  logic                                     m_irq;
  logic                  [CpcPhaseRamW-1:0] ram            [CpcChannels];
  logic                  [  CpcDataW-1:0]   m_fault;
  logic                  [  CpcDataW-1:0]   m_chip;
  logic                  [  CpcDataW-1:0]   m_resid;
  logic                  [  CpcDataW-1:0]   m_motion;

  int                                       errors;
  int                                       accesses;
  string                                    test_name;
  int                                       seed;
  bit                                       events_on;
  int                                       event_percent;

  imf_cpc_regs dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (3'b000),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .cfg_o       (cfg),
      .cmd_o       (cmd),
      .status_i    (status),
      .stream_evt_i(stream_evt),
      .clip_evt_i  (clip_evt),
      .result_i    (result),
      .track_i     (track),
      .track_evt_i (track_evt),
      .run_done_i  (run_done),
      .tab_req_o   (tab_req),
      .tab_rdata_i (tab_rdata),
      .irq_o       (irq)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  function automatic void fail(string text);
    errors++;
    if (errors <= ReportLimit) begin
      $error("%0t: %s", $time, text);
    end
  endfunction

  // Phase RAM as the solve presents it: read in the request clock, data and
  // merged write in the next
  logic                     req_q;
  imf_cpc_tab_req_t         req_hold_q;
  always @(posedge clk) begin
    req_q <= tab_req.req;
    req_hold_q <= tab_req;
    if (req_q && req_hold_q.we) begin
      logic [CpcPhaseRamW-1:0] word;
      word = ram[req_hold_q.chan];
      if (req_hold_q.strb[0]) word[7:0] = req_hold_q.wdata[7:0];
      if (req_hold_q.strb[1]) word[15:8] = req_hold_q.wdata[15:8];
      if (req_hold_q.strb[2]) word[17:16] = req_hold_q.wdata[17:16];
      ram[req_hold_q.chan] <= word;
    end
  end
  assign tab_rdata = req_q ? ram[req_hold_q.chan] : 'x;

  // Register map of the specification, built from its field list
  function automatic void map_reset();
    m_rw.delete();
    m_bits.delete();
    m_bits[12'h004] = 32'h0000_0006;
    m_rw[12'h004]   = 32'h0;
    m_bits[12'h010] = 32'h0000_07FF;
    m_rw[12'h010]   = 32'h0;
    m_bits[12'h014] = 32'hFFFF_FFFF;
    m_rw[12'h014]   = 32'hFFFF_FFFF;
    m_bits[12'h018] = 32'h0037_1FFF;
    m_rw[12'h018]   = (1 << 8) | (1 << 16) | (1 << 21);
    m_bits[12'h01C] = 32'h1FFF_0FFF;
    m_rw[12'h01C]   = 1024 << 16;
    m_bits[12'h020] = 32'hFFFF_FFFF;
    m_rw[12'h020]   = 32'h0;
    m_bits[12'h024] = 32'hFFFF_FFFF;
    m_rw[12'h024]   = 32'h0040_0000;
    m_bits[12'h028] = 32'h0000_FFFF;
    m_rw[12'h028]   = 32767;
    m_bits[12'h02C] = 32'hFFFF_FFFF;
    m_rw[12'h02C]   = 32'h0;
    m_bits[12'h030] = 32'h0001_FFFF;
    m_rw[12'h030]   = 2185;
    m_bits[12'h034] = 32'h0001_FFFF;
    m_rw[12'h034]   = 1456;
    m_bits[12'h038] = 32'h0F01_FFFF;
    m_rw[12'h038]   = 21845 | (3 << 24);
    m_flags         = '0;
    m_irq           = 1'b0;
    foreach (m_count[i]) m_count[i] = 0;
    m_fault  = '0;
    m_chip   = '0;
    m_resid  = '0;
    m_motion = '0;
  endfunction

  function automatic logic [CpcDataW-1:0] merged(logic [CpcDataW-1:0] old,
                                                 logic [CpcDataW-1:0] data, logic [3:0] strb,
                                                 logic [CpcDataW-1:0] bits);
    logic [CpcDataW-1:0] lanes;
    for (int b = 0; b < 4; b++) lanes[8*b+:8] = strb[b] ? 8'hFF : 8'h00;
    lanes &= bits;
    return (old & ~lanes) | (data & lanes);
  endfunction

  // Expected answer of one access: table or register, error, read data
  function automatic void expect_access(bit write, logic [CpcAddrW-1:0] addr,
                                        logic [CpcDataW-1:0] data, logic [3:0] strb,
                                        output bit is_table, output bit err,
                                        output logic [CpcDataW-1:0] rdata);
    int a;
    a = int'({addr[CpcAddrW-1:2], 2'b00});
    is_table = a >= 12'h400;
    err = 0;
    rdata = '0;
    if (is_table) begin
      int chan;
      err = status.state != CpcIdle || (write && a >= 12'h800);
      chan = a < 12'h800 ? (a - 12'h400) / 4 : (a - 12'h800) / 8;
      if (!err && !write) begin
        if (a < 12'h800) begin
          rdata[17:0] = ram[chan][17:0];
        end else if (a % 8 == 0) begin
          rdata[17:0] = ram[chan][35:18];
          rdata[30]   = ram[chan][60];
          rdata[31]   = ram[chan][59];
        end else begin
          rdata[16:0]  = ram[chan][52:36];
          rdata[29:24] = ram[chan][58:53];
        end
      end
      return;
    end
    if (m_rw.exists(a)) begin
      if (write) begin
        logic [CpcDataW-1:0] next;
        next = merged(m_rw[a], data, strb, m_bits[a]);
        if (a == 12'h018 && (next[12:8] == 0 || next[12:8] > 16)) err = 1;
        if (a == 12'h01C && (next[28:16] < 64 || next[28:16] > 4096)) err = 1;
      end else begin
        rdata = m_rw[a];
        if (a == 12'h004) rdata[0] = status.armed;
      end
      return;
    end
    if (a == 12'h00C) begin
      rdata = 32'(m_flags);
      return;
    end
    err = write;
    if (a == 12'h000) rdata = 32'h4350_4301;
    else if (a == 12'h008) begin
      rdata[1:0]  = status.state;
      rdata[2]    = status.armed;
      rdata[3]    = status.record_valid;
      rdata[4]    = track.pending;
      rdata[5]    = status.open;
      rdata[11:8] = track.rejects;
    end else if (a == 12'h040) rdata = m_fault;
    else if (a == 12'h044) rdata = m_chip;
    else if (a == 12'h048) rdata = {track.rx_acq, track.tx_acq};
    else if (a == 12'h04C) rdata = m_resid;
    else if (a == 12'h050) rdata = m_motion;
    else if (a >= 12'h060 && a <= 12'h06C) begin
      int i;
      i = (a - 12'h060) / 4;
      rdata = {16'(m_count[2*i+1]), 16'(m_count[2*i])};
    end else if (a >= 12'h070 && a <= 12'h07C) rdata = track.codes[32*((a-12'h070)/4)+:32];
    else if (a >= 12'h080 && a <= 12'h08C) rdata = status.record[32*((a-12'h080)/4)+:32];
    else if (a >= 12'h100 && a < 12'h140) rdata = 32'(track.tx_filt[(a-12'h100)/4]);
    else if (a >= 12'h140 && a < 12'h180) rdata = 32'(track.rx_filt[(a-12'h140)/4]);
    else if (a >= 12'h180 && a < 12'h1C0) begin
      rdata[17:0] = track.tx_est[(a-12'h180)/4];
      rdata[31]   = track.tx_est_has[(a-12'h180)/4];
    end else if (a >= 12'h1C0 && a < 12'h200) begin
      rdata[17:0] = track.rx_est[(a-12'h1C0)/4];
      rdata[31]   = track.rx_est_has[(a-12'h1C0)/4];
    end else begin
      err = 1;
    end
    if (err) rdata = '0;
  endfunction

  // Settings as the map says they unpack
  task automatic check_cfg();
    if (cfg.tx_mask !== m_rw[12'h014][15:0] || cfg.rx_mask !== m_rw[12'h014][31:16]
        || cfg.ref_tx !== m_rw[12'h018][3:0] || cfg.ref_rx !== m_rw[12'h018][7:4]
        || cfg.chirps !== m_rw[12'h018][12:8] || cfg.mu !== m_rw[12'h018][18:16]
        || cfg.tx_sign !== m_rw[12'h018][20] || cfg.win_en !== m_rw[12'h018][21]
        || cfg.skip !== m_rw[12'h01C][11:0] || cfg.len !== m_rw[12'h01C][28:16]
        || cfg.freq !== m_rw[12'h020] || cfg.win_step !== m_rw[12'h024]
        || cfg.clip !== m_rw[12'h028][15:0] || cfg.mag_min !== m_rw[12'h02C]
        || cfg.resid_max !== m_rw[12'h030][16:0] || cfg.motion_max !== m_rw[12'h034][16:0]
        || cfg.max_step !== m_rw[12'h038][16:0] || cfg.max_rejects !== m_rw[12'h038][27:24]
        || cfg.tx_applied !== m_rw[12'h004][2] || cmd.cont !== m_rw[12'h004][1]) begin
      fail("cfg_o differs from the programmed registers");
    end
  endtask

  // Events and flags: driven at random, followed at every edge
  int edge_count;
  int last_completion;
  bit expect_cnt_clear;
  bit flag_write_pending;
  logic [CpcNumFlags-1:0] flag_write_mask;

  always @(posedge clk) begin
    if (rst_n) begin
      logic [CpcNumFlags-1:0] set;
      logic [7:0] evt;
      edge_count++;
      set = '0;
      set[0] = stream_evt.overrun;
      set[1] = stream_evt.framing;
      set[2] = clip_evt;
      set[3] = stream_evt.incomplete;
      set[4] = result.valid && result.ref_fault;
      set[5] = result.valid && (|result.tx_fault || |result.rx_fault || |result.chip_fault);
      set[6] = result.valid && result.resid_fault;
      set[7] = result.valid && result.motion_fault;
      set[8] = track_evt.rejected || track_evt.reloaded;
      set[9] = run_done;
      set[10] = track_evt.applied;
      if (irq !== m_irq) begin
        fail("irq_o differs");
      end
      m_irq = |(m_flags & m_rw[12'h010][10:0]);
      if (flag_write_pending) begin
        m_flags = m_flags & ~flag_write_mask;
        flag_write_pending = 0;
      end
      m_flags = m_flags | set;
      if (result.valid) begin
        m_fault = {result.rx_fault, result.tx_fault};
        m_chip = 32'(result.chip_fault);
        m_resid = 32'(result.max_resid);
        m_motion = {result.motion_has, 13'b0, result.motion};
      end
      evt[0] = track_evt.accepted || track_evt.reloaded;
      evt[1] = track_evt.rejected;
      evt[2] = result.valid && (result.ref_fault || result.resid_fault || result.motion_fault);
      evt[3] = stream_evt.incomplete;
      evt[4] = stream_evt.win_counted;
      evt[5] = stream_evt.win_ignored;
      evt[6] = stream_evt.win_dropped;
      evt[7] = stream_evt.overrun;
      for (int i = 0; i < 8; i++) begin
        if (cmd.cnt_clear) m_count[i] = 0;
        else if (evt[i] && m_count[i] < CountMax) m_count[i]++;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && events_on) begin
      stream_evt <= '0;
      clip_evt <= 1'b0;
      result.valid <= 1'b0;
      track_evt <= '0;
      run_done <= 1'b0;
      if ($urandom_range(99) < event_percent) begin
        stream_evt <= imf_cpc_stream_evt_t'($urandom);
        clip_evt <= $urandom_range(1);
        track_evt <= imf_cpc_track_evt_t'($urandom);
        run_done <= $urandom_range(1);
        if ($urandom_range(3) == 0) begin
          result <= imf_cpc_result_t'({$urandom, $urandom, $urandom, $urandom, $urandom,
                                       $urandom, $urandom, $urandom, $urandom, $urandom,
                                       $urandom, $urandom, $urandom, $urandom, $urandom,
                                       $urandom, $urandom, $urandom, $urandom, $urandom,
                                       $urandom, $urandom, $urandom, $urandom, $urandom});
        end
      end
    end
  end

  // One APB access with the edge count of its completion checked
  // The bench acts at falling edges only, so the reference sees each rising
  // edge with the values of the clock before it, as the flops do.
  task automatic apb(bit write, logic [CpcAddrW-1:0] addr, logic [CpcDataW-1:0] data,
                     logic [3:0] strb);
    bit is_table;
    bit err;
    bit ctrl;
    int a;
    logic [CpcDataW-1:0] rdata;
    int waits;
    logic [CpcDataW-1:0] old_ctrl;
    if (!write) strb = 4'h0;
    a = int'({addr[CpcAddrW-1:2], 2'b00});
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= strb;
    @(negedge clk);
    penable <= 1'b1;
    // The decode edge s + 1 comes next: answer from the values before it
    expect_access(write, addr, data, strb, is_table, err, rdata);
    waits = 0;
    do begin
      @(negedge clk);
      waits++;
      // Clear flags at the completion edge, the one after this falling edge
      if (waits == 1 && write && !err && !is_table && a == 12'h00C && strb[0]) begin
        flag_write_pending = 1;
        flag_write_mask = data[CpcNumFlags-1:0];
      end
    end while (!pready && waits < 6);
    accesses++;
    if (waits != (is_table ? 3 : 1)) begin
      fail($sformatf("access to %03h took %0d wait states", addr, waits));
    end
    if (pslverr !== err) begin
      fail($sformatf("%s %03h: pslverr %0b, expected %0b", write ? "write" : "read", addr,
                     pslverr, err));
    end
    if (!write && !err && prdata !== rdata) begin
      fail($sformatf("read %03h: %08h, expected %08h", addr, prdata, rdata));
    end
    if ((err || write) && prdata !== '0) begin
      fail("read data outside a good read");
    end
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    // Follow the write after its completion edge
    old_ctrl = m_rw[12'h004];
    if (write && !err && !is_table && m_rw.exists(a)) begin
      m_rw[a] = merged(m_rw[a], data, strb, m_bits[a]);
    end
    check_cfg();
    // Command pulses of a CTRL write, high in the clock after completion
    ctrl = write && !err && !is_table && a == 12'h004;
    if (cmd.arm !== (ctrl && strb[0] && data[0]) || cmd.clear !== (ctrl && strb[1] && data[8])
        || cmd.cnt_clear !== (ctrl && strb[1] && data[9])
        || cmd.cont_off !== (ctrl && old_ctrl[1] && !m_rw[12'h004][1])) begin
      fail($sformatf("command pulses %b after %s %03h", cmd, write ? "write" : "read", addr));
    end
  endtask

  function automatic logic [CpcAddrW-1:0] random_addr();
    unique case ($urandom_range(9))
      0, 1: return CpcAddrW'($urandom_range(16'h3F) * 4 + $urandom_range(3));
      2: return CpcAddrW'(12'h004);
      3: return CpcAddrW'(12'h018 + 4 * $urandom_range(1));
      4: return CpcAddrW'(12'h00C);
      5: return CpcAddrW'(12'h100 + 4 * $urandom_range(8'h7F));
      6: return CpcAddrW'(12'h400 + 4 * $urandom_range(255));
      7: return CpcAddrW'(12'h800 + 4 * $urandom_range(511));
      8: return CpcAddrW'(4 * $urandom_range(1023));
      default: return CpcAddrW'(12'h060 + 4 * $urandom_range(3));
    endcase
  endfunction

  function automatic logic [CpcDataW-1:0] random_data(logic [CpcAddrW-1:0] addr);
    logic [CpcDataW-1:0] data;
    data = $urandom;
    // Keep CTRL from clearing on every write, and RUN and MEAS often legal
    if (addr[11:2] == 10'h001 && $urandom_range(3) != 0) data[9:8] = 2'b00;
    if (addr[11:2] == 10'h006 && $urandom_range(1)) data[12:8] = 5'($urandom_range(1, 16));
    if (addr[11:2] == 10'h007 && $urandom_range(1)) data[28:16] = 13'($urandom_range(64, 4096));
    return data;
  endfunction

  task automatic randomize_inputs();
    status.state <= imf_cpc_state_e'($urandom_range(9) < 6 ? 0 : $urandom_range(1, 2));
    status.armed <= $urandom_range(1);
    status.record_valid <= $urandom_range(1);
    status.open <= $urandom_range(1);
    for (int w = 0; w < CpcCodesW / 32; w++) begin
      status.record[32*w+:32] <= $urandom;
      track.codes[32*w+:32] <= $urandom;
    end
    for (int k = 0; k < CpcTx; k++) begin
      track.tx_filt[k] <= CpcFiltW'($urandom);
      track.rx_filt[k] <= CpcFiltW'($urandom);
      track.tx_est[k] <= CpcPhaseW'($urandom);
      track.rx_est[k] <= CpcPhaseW'($urandom);
    end
    track.tx_est_has <= CpcTx'($urandom);
    track.rx_est_has <= CpcRx'($urandom);
    track.tx_acq <= CpcTx'($urandom);
    track.rx_acq <= CpcRx'($urandom);
    track.rejects <= CpcRejectsW'($urandom);
    track.pending <= $urandom_range(1);
  endtask

  initial begin
    int count;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cpc_regs_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    accesses = 0;
    edge_count = 0;
    events_on = 0;
    event_percent = 20;
    flag_write_pending = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    status = '0;
    stream_evt = '0;
    clip_evt = 0;
    result = '0;
    track = '0;
    track_evt = '0;
    run_done = 0;
    foreach (ram[c]) ram[c] = {$urandom, $urandom};
    map_reset();
    rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    $display("TEST %s: seed %0d", test_name, seed);

    // Reset values of every register word below the tables
    for (int a = 0; a < 12'h200; a += 4) begin
      apb(0, CpcAddrW'(a), '0, '0);
    end
    $display("  reset values read, %0d errors", errors);

    unique case (test_name)
      "cpc_regs_tables": begin
        count = 1500;
        for (int i = 0; i < count; i++) begin
          logic [CpcAddrW-1:0] addr;
          if ($urandom_range(9) == 0) randomize_inputs();
          @(negedge clk);
          addr = $urandom_range(3) == 0 ? CpcAddrW'(12'h800 + 4 * $urandom_range(511)) :
              CpcAddrW'(12'h400 + 4 * $urandom_range(255));
          apb($urandom_range(1), addr, $urandom, 4'($urandom));
        end
      end
      "cpc_regs_counters": begin
        // Saturate every counter, then clear them with a CTRL write
        events_on = 1;
        event_percent = 100;
        repeat (3 * CountMax) @(negedge clk);
        for (int a = 12'h060; a <= 12'h06C; a += 4) apb(0, CpcAddrW'(a), '0, '0);
        apb(1, CpcAddrW'(12'h004), 32'h200, 4'h2);
        for (int a = 12'h060; a <= 12'h06C; a += 4) apb(0, CpcAddrW'(a), '0, '0);
        event_percent = 30;
        for (int i = 0; i < 800; i++) begin
          logic [CpcAddrW-1:0] addr;
          addr = $urandom_range(1) ? CpcAddrW'(12'h00C) : CpcAddrW'(12'h060 + 4 * $urandom_range(3));
          if ($urandom_range(5) == 0) addr = CpcAddrW'(12'h004);
          if ($urandom_range(5) == 0) addr = CpcAddrW'(12'h010);
          apb($urandom_range(1), addr, random_data(addr), 4'($urandom));
        end
      end
      default: begin
        events_on = 1;
        count = 4000;
        for (int i = 0; i < count; i++) begin
          logic [CpcAddrW-1:0] addr;
          if ($urandom_range(9) == 0) randomize_inputs();
          addr = random_addr();
          apb($urandom_range(1), addr, random_data(addr), 4'($urandom));
          if (i % 1000 == 999) $display("  %0d accesses, %0d errors", i + 1, errors);
        end
      end
    endcase
    repeat (10) @(negedge clk);

    $display("  %0d accesses", accesses);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
