// APB read tests

localparam logic [31:0] BusIdValue = 32'h4350_4301;
localparam logic [31:0] BusRefMask = 32'h0003_FFFF;
localparam int unsigned BusRounds = 8;
localparam int unsigned BusTableWaits = 3;

// Read one word with write data that changes after the setup clock, and compare it
task automatic bus_read_changing(input logic [11:0] addr, input logic [31:0] expected,
                                 input logic [31:0] setup_data, input logic [31:0] access_data,
                                 input bit every_clock);
  logic [31:0] value;
  bit err;

  // Queue one word per clock, or one for the whole access phase
  apb_read_pwdata.delete();
  apb_read_pwdata.push_back(setup_data);
  apb_read_pwdata.push_back(access_data);
  if (every_clock)
    for (int c = 0; c < BusTableWaits; c++) apb_read_pwdata.push_back(access_data ^ rnd());

  apb_read(addr, value, err);
  check(!err, $sformatf("read 0x%03h refused", addr));
  if (value !== expected)
    tb_error($sformatf("read 0x%03h with PWDATA 0x%08h then 0x%08h: 0x%08h expected 0x%08h",
                       addr, setup_data, access_data, value, expected));
endtask

// Reads of ID, FREQ and REF words whose PWDATA changes in the access phase, held from its
// first clock or changed on every clock of the wait states
task automatic t_read_pwdata();
  logic [31:0] freq;
  logic [31:0] ref_word;
  logic [11:0] ref_addr;
  set_watchdog(20_000);

  $display("read pwdata: ID with 0x12345678 then 0x9ABCDEF0");
  bus_read_changing(CpcRegId, BusIdValue, 32'h1234_5678, 32'h9ABC_DEF0, 1'b0);
  bus_read_changing(CpcRegId, BusIdValue, 32'h1234_5678, 32'h9ABC_DEF0, 1'b1);

  for (int round = 0; round < BusRounds; round++) begin
    $display("read pwdata: round %0d of %0d", round + 1, BusRounds);
    bus_read_changing(CpcRegId, BusIdValue, rnd(), rnd(), round % 2 == 1);

    // Write FREQ, then read it back
    freq = rnd();
    reg_write(CpcRegFreq, freq);
    bus_read_changing(CpcRegFreq, freq, rnd(), rnd(), round % 2 == 0);

    // Write a REF word with reserved bits set, then read it back with three wait states
    ref_addr = CpcWinRef + 12'(4 * (rnd() % 256));
    ref_word = rnd();
    reg_write(ref_addr, ref_word);
    bus_read_changing(ref_addr, ref_word & BusRefMask, rnd(), rnd(), 1'b0);
    bus_read_changing(ref_addr, ref_word & BusRefMask, rnd(), rnd(), 1'b1);
  end
  check_registers();
endtask

// Dispatch
task automatic bus_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "read_pwdata": t_read_pwdata();
    default: found = 1'b0;
  endcase
endtask
