// Reset, input driver, output monitor and scoreboard

// Inputs between sets carry junk marks and data, which the block must ignore
function automatic void rx_idle();
  rx_valid = 1'b0;
  rx_first = idle_junk ? 1'(rnd()) : 1'b0;
  rx_last = idle_junk ? 1'(rnd()) : 1'b0;
  rx_data = idle_junk ? rnd_set() : '0;
endfunction

task automatic reset_dut(input int clocks);
  if (clk !== 1'b0) @(negedge clk);
  rst_n = 1'b0;
  bus_idle();
  rx_idle();
  repeat (clocks) @(negedge clk);
  rst_n = 1'b1;
endtask

// Assert the reset at the current negedge, hold it, and release it
task automatic pulse_reset(input int clocks);
  reset_dut(clocks);
endtask

task automatic idle(input int clocks);
  repeat (clocks) @(negedge clk);
endtask

// Present one set to the edge after the current negedge
task automatic send_set(input logic [255:0] data, input bit first, input bit last);
  if (clk !== 1'b0) @(negedge clk);
  rx_valid = 1'b1;
  rx_first = first;
  rx_last = last;
  rx_data = data;
  @(negedge clk);
  rx_idle();
endtask

// Present a window, one set every spacing clocks, and keep that spacing after the last set
task automatic send_window(input logic [255:0] sets[$], input int spacing);
  foreach (sets[i]) begin
    send_set(sets[i], i == 0, i == sets.size() - 1);
    if (spacing > 1) idle(spacing - 1);
  end
endtask

// Wait until every expected output has been seen
task automatic wait_drained();
  int unsigned limit;
  limit = 0;
  while (!model.drained() && limit < DrainLimit) begin
    @(negedge clk);
    limit++;
  end
  if (limit >= DrainLimit)
    tb_error($sformatf("outputs still due after %0d clocks", DrainLimit));
  @(negedge clk);
endtask

// Compare one output edge with the model
task automatic check_outputs(longint e);
  imf_ifm_out_t want;
  while (model.expected.size() != 0 && model.expected[0].edge_no < e) begin
    want = model.expected.pop_front();
    tb_error($sformatf("missing output of window %0d set %0d due at edge %0d", want.window,
                       want.index, want.edge_no));
  end
  if (out_valid !== 1'b1) begin
    if (out_valid !== 1'b0) tb_error("out_valid_o unknown");
    if ({out_first, out_last, out_data, out_mask, out_interfered, out_unrepairable} !== '0)
      tb_error("out_* ports not zero while out_valid_o is low");
    return;
  end
  out_log.push_back('{out_data, out_mask, out_first, out_last, out_interfered,
                      out_unrepairable, e});
  if (model.expected.size() == 0 || model.expected[0].edge_no != e) begin
    tb_error($sformatf("extra output at edge %0d (first %b last %b)", e, out_first, out_last));
    return;
  end
  want = model.expected.pop_front();
  outputs_checked++;
  if (outputs_checked == 1 || e - want.take_edge < delay_min) delay_min = e - want.take_edge;
  if (e - want.take_edge > delay_max) delay_max = e - want.take_edge;
  if (out_first !== want.first || out_last !== want.last)
    tb_error($sformatf("window %0d set %0d: first/last %b%b expected %b%b", want.window,
                       want.index, out_first, out_last, want.first, want.last));
  if (out_mask !== want.mask)
    tb_error($sformatf("window %0d set %0d: mask %04h expected %04h", want.window, want.index,
                       out_mask, want.mask));
  if (out_data !== want.data)
    for (int s = 0; s < NumStreams; s++)
      if (out_data[SampleW*s+:SampleW] !== want.data[SampleW*s+:SampleW])
        tb_error($sformatf("window %0d set %0d stream %0d: sample %0d expected %0d", want.window,
                           want.index, s, $signed(out_data[SampleW*s+:SampleW]),
                           $signed(want.data[SampleW*s+:SampleW])));
  if (out_interfered !== want.interfered || out_unrepairable !== want.unrepairable)
    tb_error($sformatf("window %0d set %0d: summary %b%b expected %b%b", want.window,
                       want.index, out_interfered, out_unrepairable, want.interfered,
                       want.unrepairable));
endtask

// Edge monitor: compare outputs, then hand the sampled pins to the model
bit irq_want = 1'b0;
bit irq_sure = 1'b1;

always @(posedge clk) begin
  imf_ifm_bus_pins_t bus;
  imf_ifm_rx_pins_t  rx;
  edge_count++;
  if (!rst_n) begin
    if ({pready, pslverr, out_valid, out_first, out_last, out_data, out_mask, out_interfered,
         out_unrepairable, irq} !== '0)
      tb_error("outputs not low in reset");
    model.reset();
    bus_in_access = 1'b0;
    irq_want = 1'b0;
    irq_sure = 1'b1;
  end else begin
    edge_checks++;
    check_outputs(edge_count);
    bus_pin_check(edge_count);
    if (check_irq && irq_sure && irq !== irq_want)
      tb_error($sformatf("irq_o %b expected %b", irq, irq_want));
    bus = '{psel, penable, pwrite, paddr, pwdata, pstrb};
    rx = '{rx_valid, rx_first, rx_last, rx_data};
    model.step(edge_count, bus, rx);
    model.irq_next(irq_want, irq_sure);
  end
end
