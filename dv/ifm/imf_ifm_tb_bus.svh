// APB driver and access timing check

function automatic void bus_idle();
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = '0;
  pwdata = '0;
  pstrb = '0;
  pprot = '0;
endfunction

// Write data of the next read, one word per clock from its setup clock, the last held
logic [IfmDataW-1:0] apb_read_pwdata[$];

// Run one transfer and compare the response with the model
task automatic apb_access(input bit write, input logic [IfmAddrW-1:0] addr,
                          input logic [IfmDataW-1:0] wdata, input logic [3:0] strb,
                          output logic [IfmDataW-1:0] rdata, output bit err);
  int unsigned waits;
  longint setup;
  logic [IfmDataW-1:0] seen_rdata;
  bit seen_err;
  imf_ifm_bus_pred_t pred;

  // Drive the setup phase
  if (clk !== 1'b0) @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  if (!write && apb_read_pwdata.size() != 0) pwdata = apb_read_pwdata.pop_front();
  else pwdata = write ? wdata : rnd();
  pstrb = write ? strb : 4'h0;
  pprot = 3'(rnd());
  setup = edge_count + 1;

  // Enter the access phase and wait for PREADY
  @(negedge clk);
  penable = 1'b1;
  if (!write && apb_read_pwdata.size() != 0) pwdata = apb_read_pwdata.pop_front();
  waits = 0;
  while (rst_n) begin
    @(negedge clk);
    waits++;
    if (pready === 1'b1 || waits > ApbTimeout) break;
    if (!write && apb_read_pwdata.size() != 0) pwdata = apb_read_pwdata.pop_front();
  end
  apb_read_pwdata.delete();
  seen_rdata = prdata;
  seen_err = pslverr;
  if (!rst_n || waits > ApbTimeout) begin
    if (rst_n) tb_error($sformatf("apb 0x%03h: no PREADY after %0d clocks", addr, waits));
    bus_idle();
    rdata = '0;
    err = 1'b1;
    return;
  end

  // Release the bus after the completing edge
  @(negedge clk);
  bus_idle();
  rdata = seen_rdata;
  err = seen_err;
  accesses_seen++;
  if (!rst_n) return;

  // Compare with the model
  pred = model.bus_done;
  if (!model.bus_done_valid || pred.setup != setup) begin
    tb_error($sformatf("apb 0x%03h: model has no prediction for the setup at edge %0d", addr,
                       setup));
    return;
  end
  if (write) writes_checked++;
  else if (pred.care == '0 && !pred.err) reads_unchecked++;
  else reads_checked++;
  if (seen_err !== pred.err)
    tb_error($sformatf("apb %s 0x%03h data 0x%08h strb %b: PSLVERR %b expected %b",
                       write ? "write" : "read", addr, wdata, strb, seen_err, pred.err));
  else if (!write && !seen_err && ((seen_rdata ^ pred.rdata) & pred.care) != 0)
    tb_error($sformatf("apb read 0x%03h at setup edge %0d: 0x%08h expected 0x%08h (care 0x%08h)",
                       addr, setup, seen_rdata, pred.rdata, pred.care));
  if (trace)
    $display("APB edge %0d %s 0x%03h 0x%08h err %b", setup, write ? "write" : "read", addr,
             write ? wdata : seen_rdata, seen_err);
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, output bit err);
  logic [31:0] unused;
  apb_access(1'b1, addr, data, 4'hF, unused, err);
endtask

task automatic apb_write_strb(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output bit err);
  logic [31:0] unused;
  apb_access(1'b1, addr, data, strb, unused, err);
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
  apb_access(1'b0, addr, '0, 4'h0, data, err);
endtask

// Write that must succeed
task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
  bit err;
  apb_write(addr, data, err);
  check(!err, $sformatf("write 0x%03h = 0x%08h refused", addr, data));
endtask

// Read that must succeed; the model has already compared it
task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  bit err;
  apb_read(addr, data, err);
  check(!err, $sformatf("read 0x%03h refused", addr));
endtask

// Access timing on every transfer: one wait state, read data zero elsewhere
longint bus_setup_edge = -10;
bit     bus_in_access = 1'b0;

task automatic bus_pin_check(longint e);
  bit completing;
  completing = psel && penable && pready;
  if (psel && !penable) begin
    if (bus_in_access) tb_error("apb: setup phase during an access");
    bus_setup_edge = e;
    bus_in_access = 1'b1;
  end else if (bus_in_access && e == bus_setup_edge + 1) begin
    if (pready !== 1'b0) tb_error("apb: PREADY high in the first access clock");
  end else if (bus_in_access && e == bus_setup_edge + 2) begin
    if (pready !== 1'b1) tb_error("apb: PREADY low at the second access clock");
    bus_in_access = 1'b0;
  end
  if (!(completing && !pwrite) && prdata !== '0)
    tb_error($sformatf("apb: PRDATA 0x%08h outside a completing read", prdata));
endtask
