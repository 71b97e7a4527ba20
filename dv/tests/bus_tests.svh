// APB read tests

task automatic bus_test_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "read_pwdata": test_read_pwdata(1'b0);
    "read_pwdata_waits": test_read_pwdata(1'b1);
    default: found = 1'b0;
  endcase
endtask

localparam logic [31:0] BusIdValue = 32'h494D_4601;
localparam logic [31:0] BusConvThrMask = 32'h0003_FFFF;
localparam int unsigned BusRounds = 8;

// Read one word with write data that changes after the setup clock, and compare it
task automatic bus_read_changing(input logic [ApbAddrW-1:0] addr, input logic [31:0] expected,
                                 input logic [31:0] setup_data,
                                 input logic [31:0] access_data, input bit every_clock);
  logic [31:0] value;

  // Queue one word per clock, or one for the whole access phase
  apb_read_pwdata.delete();
  apb_read_pwdata.push_back(setup_data);
  apb_read_pwdata.push_back(access_data);
  if (every_clock)
    for (int c = 0; c < TableLatency; c++) apb_read_pwdata.push_back(access_data ^ rnd());

  apb_read(addr, value);
  if (value !== expected)
    tb_error($sformatf("read 0x%04h with PWDATA 0x%08h then 0x%08h: 0x%08h expected 0x%08h",
                       addr, setup_data, access_data, value, expected));
endtask

// Reads of a register, a configuration word and table words whose PWDATA changes in the
// access phase, held from its first clock or changed on every clock
task automatic test_read_pwdata(bit every_clock);
  logic [31:0] conv_thr;
  logic [31:0] chirp_word;
  logic [31:0] pd_word;
  logic [ApbAddrW-1:0] pd_addr;
  int unsigned entry;
  set_watchdog(200_000);

  $display("read pwdata: ID with 0x12345678 then 0x9ABCDEF0");
  bus_read_changing(RegId, BusIdValue, 32'h1234_5678, 32'h9ABC_DEF0, every_clock);

  for (int round = 0; round < BusRounds; round++) begin
    $display("read pwdata: round %0d of %0d", round + 1, BusRounds);

    // Read ID and a written configuration register
    bus_read_changing(RegId, BusIdValue, rnd(), rnd(), every_clock);
    conv_thr = rnd() & BusConvThrMask;
    apb_write(RegCalConvThr, conv_thr | (rnd() & ~BusConvThrMask));
    bus_read_changing(RegCalConvThr, conv_thr, rnd(), rnd(), every_clock);

    // Read word 0 of a chirp entry after writing the whole entry
    entry = rnd() % NumChirps;
    chirp_word = rnd();
    write_chirp(entry, chirp_word[15:0], chirp_word[23:16], chirp_word[31:24], 3'(rnd()));
    bus_read_changing(WinChirp + ApbAddrW'(entry * ChirpStride), chirp_word, rnd(), rnd(),
                      every_clock);

    // Read a word of bank 1, the shadow bank after reset, sign-extended from bit 17
    pd_addr = WinPd + ApbAddrW'(4 * (2048 + 256 * (rnd() % 2) + rnd() % PdEntries));
    pd_word = 32'($signed(18'(rnd())));
    apb_write(pd_addr, pd_word);
    bus_read_changing(pd_addr, pd_word, rnd(), rnd(), every_clock);
  end

  check_flags("read pwdata");
endtask
