// APB driver and bus checks
//
// Tasks for tests:
//   apb_write(addr, data, err)              one write with all strobes
//   apb_write_strb(addr, data, strb, err)   one write with the given strobes
//   apb_read(addr, data, err)               one read
//   reg_write(addr, data)                   a write that must succeed
//   reg_read(addr, data)                    a read that must succeed
//   expect_error(write, addr, data)         an access that must fail
// The monitor compares every response with the model: wait states, PSLVERR
// and the read data, so a test needs no compare of its own.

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
logic [CpcDataW-1:0] apb_read_pwdata[$];

// Run one transfer; the monitor checks it against the model
task automatic apb_access(input bit write, input logic [CpcAddrW-1:0] addr,
                          input logic [CpcDataW-1:0] wdata, input logic [3:0] strb,
                          output logic [CpcDataW-1:0] rdata, output bit err);
  int unsigned waits;

  // Setup phase
  if (clk !== 1'b0) @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  if (!write && apb_read_pwdata.size() != 0) pwdata = apb_read_pwdata.pop_front();
  else pwdata = write ? wdata : rnd();
  pstrb = write ? strb : 4'h0;
  pprot = 3'(rnd());

  // Access phase until PREADY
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
  rdata = prdata;
  err = pslverr;
  if (!rst_n || waits > ApbTimeout) begin
    if (rst_n) tb_error($sformatf("apb 0x%03h: no PREADY after %0d clocks", addr, waits));
    bus_idle();
    rdata = '0;
    err = 1'b1;
    return;
  end
  @(negedge clk);
  bus_idle();
  if (trace)
    $display("APB edge %0d %s 0x%03h 0x%08h err %b", edge_count, write ? "write" : "read", addr,
             write ? wdata : rdata, err);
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

task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
  bit err;
  apb_write(addr, data, err);
  check(!err, $sformatf("write 0x%03h = 0x%08h refused", addr, data));
endtask

task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  bit err;
  apb_read(addr, data, err);
  check(!err, $sformatf("read 0x%03h refused", addr));
endtask

task automatic expect_error(input bit write, input logic [11:0] addr, input logic [31:0] data);
  bit err;
  logic [31:0] unused;
  apb_access(write, addr, data, 4'hF, unused, err);
  check(err, $sformatf("%s 0x%03h = 0x%08h not refused", write ? "write" : "read", addr, data));
endtask

// Bus pins at one edge against the model's access, before the model steps
task automatic bus_pin_check(longint e);
  cpc_bus_pred_t a;
  bit completing;
  a = model.acc;
  completing = psel && penable && pready && !pwrite;
  if (!completing && prdata !== '0)
    tb_error($sformatf("apb: PRDATA 0x%08h outside a completing read", prdata));
  if (!a.active || e <= a.setup) begin
    if (pready !== 1'b0) tb_error("apb: PREADY high outside an access");
    return;
  end
  if (e < a.due) begin
    if (pready !== 1'b0)
      tb_error($sformatf("apb 0x%03h: PREADY at edge %0d, expected at %0d", a.addr, e, a.due));
    return;
  end
  if (pready !== 1'b1) begin
    tb_error($sformatf("apb 0x%03h: PREADY low at edge %0d where the access completes", a.addr,
                       e));
    return;
  end
  if (a.write) writes_checked++;
  else reads_checked++;
  if (!a.err_either && pslverr !== a.err)
    tb_error($sformatf("apb %s 0x%03h data 0x%08h strb %b: PSLVERR %b expected %b",
                       a.write ? "write" : "read", a.addr, a.wdata, a.strb, pslverr, a.err));
  if (!a.write && pslverr === 1'b0 && !a.err && ((prdata ^ a.rdata) & a.care) !== '0)
    tb_error($sformatf("apb read 0x%03h at setup edge %0d: 0x%08h expected 0x%08h (care 0x%08h)",
                       a.addr, a.setup, prdata, a.rdata, a.care));
endtask
