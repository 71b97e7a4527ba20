// Reset, stream driver, frame strobe and the edge monitor
//
// Tasks for tests:
//   reset_dut(clocks)                      reset at the next falling edge for clocks clocks
//   reset_after(delay, clocks)             reset delay ns from now, for clocks edges
//   idle(clocks)                           wait
//   send_set(data, first, last, tx, frame) rx_valid_i for one clock at the next edge
//   send_window(sets, tx, frame, spacing)  a window, one set every spacing clocks (>= 1)
//   send_window_gaps(sets, tx, frame, gaps) the same with a gap per set
//   frame_strobe()                         frame_start_i for one clock, returns after it acts
//   wait_idle()                            wait for the result edge of a solving run
// The monitor checks tx_offset_o, rx_phase_o, corr_update_o, irq_o and the
// bus on every edge against the model, then steps the model.

// Marks, tags and data between sets are junk, which the engine must ignore
function automatic void rx_idle();
  rx_valid = 1'b0;
  rx_first = idle_junk ? 1'(rnd()) : 1'b0;
  rx_last = idle_junk ? 1'(rnd()) : 1'b0;
  rx_tx = idle_junk ? 16'(rnd()) : '0;
  rx_frame = idle_junk ? 1'(rnd()) : 1'b0;
  for (int i = 0; i < CpcSetW / 32; i++) rx_data[32*i+:32] = idle_junk ? rnd() : '0;
endfunction

task automatic reset_dut(input int clocks);
  if (clk !== 1'b0) @(negedge clk);
  rst_n = 1'b0;
  bus_idle();
  rx_idle();
  frame_start = 1'b0;
  repeat (clocks) @(negedge clk);
  rst_n = 1'b1;
endtask

task automatic idle(input int clocks);
  repeat (clocks) @(negedge clk);
endtask

// One set at the next rising edge; tags ride on every set, valid with first
task automatic send_set(input logic [CpcSetW-1:0] data, input bit first, input bit last,
                        input logic [CpcTx-1:0] tx, input bit frame);
  if (clk !== 1'b0) @(negedge clk);
  rx_valid = 1'b1;
  rx_first = first;
  rx_last = last;
  rx_data = data;
  rx_tx = first ? tx : 16'(rnd());
  rx_frame = first ? frame : 1'(rnd());
  @(negedge clk);
  rx_idle();
endtask

task automatic send_window(input logic [CpcSetW-1:0] sets[$], input logic [CpcTx-1:0] tx,
                           input bit frame, input int spacing);
  foreach (sets[i]) begin
    send_set(sets[i], i == 0, i == sets.size() - 1, tx, frame);
    if (spacing > 1) idle(spacing - 1);
  end
endtask

// gaps[i] is the number of clocks from set i to set i + 1
task automatic send_window_gaps(input logic [CpcSetW-1:0] sets[$], input logic [CpcTx-1:0] tx,
                                input bit frame, input int gaps[$]);
  foreach (sets[i]) begin
    send_set(sets[i], i == 0, i == sets.size() - 1, tx, frame);
    if (gaps[i] > 1) idle(gaps[i] - 1);
  end
endtask

// Return after the edge at which the frame start acts, one edge after the
// strobe, so that a set sent next meets the new frame record
task automatic frame_strobe();
  if (clk !== 1'b0) @(negedge clk);
  frame_start = 1'b1;
  @(negedge clk);
  frame_start = 1'b0;
  @(negedge clk);
endtask

// Reset that falls delay ns after the call, held for clocks edges in reset
// and released at a falling edge. The other inputs go quiet at the first
// falling edge in reset.
task automatic reset_after(input realtime delay, input int clocks);
  #(delay);
  rst_n = 1'b0;
  $display("reset: falls at %0.3f ns, %0.3f ns after edge %0d", $realtime,
           $realtime - cross_rise, edge_count);
  @(negedge clk);
  bus_idle();
  rx_idle();
  frame_start = 1'b0;
  while (cross_reset_edges < clocks) @(negedge clk);
  rst_n = 1'b1;
endtask

// Wait until the model is idle, after a run's result edge
task automatic wait_idle();
  int unsigned limit;
  limit = 0;
  while (model.state != CpcIdle && limit < IdleLimit && rst_n) begin
    @(negedge clk);
    limit++;
  end
  if (limit >= IdleLimit) tb_error("engine did not become idle");
  idle(2);
endtask

// Result edge as the engine marks it between its units
logic run_done_probe;
assign run_done_probe = u_dut.run_done;

// Edge monitor: compare outputs, then step the model with the sampled pins
always @(posedge clk) begin
  cpc_bus_pins_t bus;
  cpc_rx_pins_t rx;
  bit irq_want;
  bit irq_sure;
  edge_count++;
  if (!rst_n) begin
    if ({pready, pslverr, prdata, irq} !== '0) tb_error("bus outputs or irq_o not low in reset");
    cross_reset_edge();
    model.reset();
  end else begin
    edge_checks++;

    // Corrections, which change only where a frame start acts
    if (tx_offset !== model.active_codes)
      tb_error($sformatf("tx_offset_o %032h expected %032h", tx_offset, model.active_codes));
    if (rx_phase !== model.active_rx)
      tb_error($sformatf("rx_phase_o %072h expected %072h", rx_phase, model.active_rx));
    if (corr_update !== model.corr_update)
      tb_error($sformatf("corr_update_o %b expected %b", corr_update, model.corr_update));
    output_checks++;

    // Interrupt
    model.irq_next(irq_want, irq_sure);
    if (check_irq && irq_sure && irq !== irq_want)
      tb_error($sformatf("irq_o %b expected %b", irq, irq_want));

    // Bus
    bus_pin_check(edge_count);

    // Result edge inside the budget
    if (run_done_probe === 1'b1 && model.state == CpcSolve &&
        edge_count - model.count_edge > CpcSolveBudget)
      tb_error($sformatf("result edge %0d edges after the closing window counted",
                         edge_count - model.count_edge));
    if (run_done_probe === 1'b1 && model.state != CpcSolve)
      tb_error("result edge while the model is not solving");
    if (model.state == CpcSolve && edge_count - model.count_edge == CpcSolveBudget + 1)
      tb_error($sformatf("no result edge %0d edges after the closing window counted",
                         edge_count - model.count_edge));

    bus = '{psel, penable, pwrite, paddr, pwdata, pstrb};
    rx = '{rx_valid, rx_first, rx_last, rx_data, rx_tx, rx_frame};
    model.step(edge_count, bus, rx, frame_start, run_done_probe === 1'b1, pready, pslverr);
  end
end
