// APB read tests

localparam logic [31:0] BusIdValue = 32'h4946_4D01;
localparam logic [31:0] BusClipMask = 32'h0000_FFFF;
localparam logic [31:0] BusMaxMaskedMask = 32'h0000_1FFF;
localparam int unsigned BusRounds = 8;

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
  if (every_clock) apb_read_pwdata.push_back(~access_data);

  apb_read(addr, value, err);
  check(!err, $sformatf("read 0x%03h refused", addr));
  if (value !== expected)
    tb_error($sformatf("read 0x%03h with PWDATA 0x%08h then 0x%08h: 0x%08h expected 0x%08h",
                       addr, setup_data, access_data, value, expected));
endtask

// Reads of ID and two written registers whose PWDATA changes in the access phase, held from
// its first clock and changed again in its second
task automatic test_read_pwdata();
  logic [31:0] clip;
  logic [31:0] max_masked;
  set_watchdog(20_000);

  $display("read pwdata: ID with 0x12345678 then 0x9ABCDEF0");
  bus_read_changing(IfmRegId, BusIdValue, 32'h1234_5678, 32'h9ABC_DEF0, 1'b0);
  bus_read_changing(IfmRegId, BusIdValue, 32'h1234_5678, 32'h9ABC_DEF0, 1'b1);

  for (int round = 0; round < BusRounds; round++) begin
    $display("read pwdata: round %0d of %0d", round + 1, BusRounds);
    bus_read_changing(IfmRegId, BusIdValue, rnd(), rnd(), round % 2 == 1);

    // Write CLIP and MAX_MASKED with reserved bits set, then read them back
    clip = rnd() & BusClipMask;
    max_masked = rnd() & BusMaxMaskedMask;
    reg_write(IfmRegClip, clip | (rnd() & ~BusClipMask));
    reg_write(IfmRegMaxMasked, max_masked | (rnd() & ~BusMaxMaskedMask));
    bus_read_changing(IfmRegClip, clip, rnd(), rnd(), round % 2 == 0);
    bus_read_changing(IfmRegMaxMasked, max_masked, rnd(), rnd(), round % 2 == 1);
  end
endtask

// Dispatch
task automatic bus_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "read_pwdata": test_read_pwdata();
    default: found = 1'b0;
  endcase
endtask
