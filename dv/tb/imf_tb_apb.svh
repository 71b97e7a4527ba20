// APB bus driver

// Address classes for the latency check, table timing for tables and swap requests
function automatic bit is_table_addr(logic [ApbAddrW-1:0] addr, bit write);
  return addr >= WinChirp || (write && {addr[ApbAddrW-1:2], 2'b00} == RegPdSwap);
endfunction

// Access clocks of the latest transfer
int unsigned apb_last_clocks = 2;

// Write data of the next read, one word per clock from its setup clock, the last held
logic [ApbDataW-1:0] apb_read_pwdata[$];

// Run one transfer and compare its response with the model
task automatic apb_transfer(input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [ApbDataW-1:0] wdata, input logic [3:0] strb,
                            output logic [ApbDataW-1:0] rdata, output bit err);
  int unsigned waits;
  logic [ApbDataW-1:0] seen_rdata;
  bit seen_err;
  bit table_access;

  // Drive the setup phase
  if (!apb_setup_now) @(negedge clk);
  apb_setup_now = 1'b0;
  apb_aborted = 1'b0;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  if (!write && apb_read_pwdata.size() != 0) pwdata = apb_read_pwdata.pop_front();
  else pwdata = write ? wdata : rnd();
  pstrb = write ? strb : 4'h0;
  pprot = 3'(rnd());
  table_access = is_table_addr(addr, write);

  // Enter the access phase and wait for PREADY
  @(negedge clk);
  penable = 1'b1;
  if (!write && apb_read_pwdata.size() != 0) pwdata = apb_read_pwdata.pop_front();
  if (rst_n && pready === 1'b1) tb_error($sformatf("apb 0x%0h: no wait state", addr));
  waits = 0;
  while (1) begin
    @(negedge clk);
    waits++;
    if (!rst_n) begin
      apb_aborted = 1'b1;
      break;
    end
    if (pready === 1'b1) break;
    if (waits > ApbTimeout) begin
      tb_error($sformatf("apb 0x%0h: no PREADY after %0d clocks", addr, waits));
      apb_aborted = 1'b1;
      break;
    end
    if (!write && apb_read_pwdata.size() != 0) pwdata = apb_read_pwdata.pop_front();
  end
  apb_read_pwdata.delete();

  if (apb_aborted) begin
    psel = 1'b0;
    penable = 1'b0;
    rdata = '0;
    err = 1'b1;
    return;
  end

  // Check the access latency
  if (!table_access && waits != 1)
    tb_error($sformatf("apb 0x%0h: register access took %0d access clocks", addr, waits + 1));
  if (table_access && waits + 1 > TableLatency)
    tb_error($sformatf("apb 0x%0h: table access took %0d clocks", addr, waits + 1));

  apb_last_clocks = waits + 1;

  // Hand the completing transfer to the model
  seen_rdata = prdata;
  seen_err = pslverr;
  apb_fire_write = write;
  apb_fire_addr = addr;
  apb_fire_wdata = wdata;
  apb_fire_strb = write ? strb : 4'h0;
  apb_fire = 1'b1;

  // Release the bus after the completing edge
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  if (!rst_n || apb_fire) begin
    apb_fire = 1'b0;
    rdata = '0;
    err = 1'b1;
    apb_aborted = 1'b1;
    return;
  end
  rdata = seen_rdata;
  err   = seen_err;

  // Compare the response with the model
  if (seen_err !== apb_pred_err) begin
    apb_errors++;
    tb_error($sformatf(
             "apb %s 0x%0h data 0x%0h strb %b: PSLVERR %b expected %b",
             write ? "write" : "read",
             addr,
             wdata,
             strb,
             seen_err,
             apb_pred_err
             ));
  end else if (!write && !seen_err && ((seen_rdata ^ apb_pred_rdata) & apb_pred_rmask) != 0) begin
    apb_errors++;
    tb_error($sformatf(
             "apb read 0x%0h: data 0x%0h expected 0x%0h (mask 0x%0h)",
             addr,
             seen_rdata,
             apb_pred_rdata,
             apb_pred_rmask
             ));
  end

  // Tell the model what a CTRL read showed where the specification leaves the arm outcome open
  if (!write && !seen_err && {addr[ApbAddrW-1:2], 2'b00} == RegCtrl)
    model.ctrl_seen(longint'(apb_last_clk), seen_rdata);
endtask

// Transfer request queued to the bus driver
class tb_apb_txn;
  bit write;
  logic [ApbAddrW-1:0] addr;
  logic [ApbDataW-1:0] wdata;
  logic [3:0] strb;
  logic [ApbDataW-1:0] rdata;
  bit err;
  bit done;
endclass

mailbox #(tb_apb_txn) apb_requests = new();

// Drive queued transfers one at a time
initial begin
  tb_apb_txn txn;
  forever begin
    apb_requests.get(txn);
    apb_transfer(txn.write, txn.addr, txn.wdata, txn.strb, txn.rdata, txn.err);
    txn.done = 1'b1;
  end
end

task automatic apb_request(input bit write, input logic [ApbAddrW-1:0] addr,
                           input logic [ApbDataW-1:0] wdata, input logic [3:0] strb,
                           output logic [ApbDataW-1:0] rdata, output bit err);
  tb_apb_txn txn;
  txn = new();
  txn.write = write;
  txn.addr = addr;
  txn.wdata = wdata;
  txn.strb = strb;
  txn.done = 1'b0;
  apb_requests.put(txn);
  while (!txn.done) @(negedge clk);
  rdata = txn.rdata;
  err   = txn.err;
endtask

task automatic apb_write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
  logic [ApbDataW-1:0] rdata;
  bit err;
  apb_request(1'b1, addr, data, 4'hF, rdata, err);
  if (err && !apb_aborted) tb_error($sformatf("apb write 0x%0h: PSLVERR", addr));
endtask

task automatic apb_write_err(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                             input logic [3:0] strb, output bit err);
  logic [ApbDataW-1:0] rdata;
  apb_request(1'b1, addr, data, strb, rdata, err);
endtask

task automatic apb_read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
  bit err;
  apb_request(1'b0, addr, '0, 4'h0, data, err);
  if (err && !apb_aborted) tb_error($sformatf("apb read 0x%0h: PSLVERR", addr));
endtask

task automatic apb_read_err(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data,
                            output bit err);
  apb_request(1'b0, addr, '0, 4'h0, data, err);
endtask

// Start a write at once so that it completes on the chosen edge phase
task automatic apb_write_at_phase(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                                  input logic [3:0] strb, input int unsigned edge_in_cycle,
                                  input int unsigned access_clocks, output bit err);
  @(negedge clk);
  while ((stb_phase + access_clocks) % ClocksPerPfd != edge_in_cycle) @(negedge clk);
  apb_setup_now = 1'b1;
  apb_write_err(addr, data, strb, err);
endtask

// Start a register write at once so that it completes on edge edge_in_cycle of lead cycle lead
task automatic apb_write_at_lead(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                                 input longint lead, input int unsigned edge_in_cycle,
                                 output bit err);
  @(negedge clk);
  while (longint'(pfd_count) < lead ||
         (longint'(pfd_count) == lead && (stb_phase + 2) % ClocksPerPfd != edge_in_cycle))
    @(negedge clk);
  if (longint'(pfd_count) != lead)
    tb_error($sformatf("apb 0x%0h: lead cycle %0d already passed", addr, lead));
  apb_setup_now = 1'b1;
  apb_write_err(addr, data, 4'hF, err);
  if (apb_last_cycle != lead || apb_last_edge != edge_in_cycle)
    tb_error($sformatf(
             "apb 0x%0h: completed in lead %0d edge %0d, aimed at lead %0d edge %0d",
             addr,
             apb_last_cycle,
             apb_last_edge,
             lead,
             edge_in_cycle
             ));
endtask
