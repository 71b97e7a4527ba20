// Sequential divider unit testbench

`timescale 1ns / 1ps

module imf_cal_div_tb;

  localparam int NumW = 48;
  localparam int DenW = 24;
  localparam int Divisions = 3000;
  localparam int MaxGap = 4;
  localparam int ReportLimit = 20;

  logic            clk;
  logic            rst_n;
  logic            start;
  logic [NumW-1:0] num;
  logic [DenW-1:0] den;
  logic            busy;
  logic            done;
  logic [NumW-1:0] quot;
  logic            rem_nonzero;

  imf_cal_div #(
      .NumW(NumW),
      .DenW(DenW)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .num_i        (num),
      .den_i        (den),
      .busy_o       (busy),
      .done_o       (done),
      .quot_o       (quot),
      .rem_nonzero_o(rem_nonzero)
  );

  initial clk = 1'b0;
  always #1.042 clk = ~clk;

  int unsigned errors;
  int unsigned checked;
  string       test_name;
  int          seed;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ReportLimit) $display("ERROR %0t: %s", $time, message);
  endfunction

  // Draw an operand with a random number of significant bits
  function automatic logic [63:0] operand(input int width);
    logic [63:0] value;
    int          bits;
    value = {$urandom, $urandom};
    bits  = 1 + int'($urandom_range(width - 1));
    return value & ((64'd1 << bits) - 1);
  endfunction

  // Run one division and check every clock until it is done
  task automatic divide(input logic [NumW-1:0] dividend, input logic [DenW-1:0] divisor);
    longint unsigned expected_quot;
    bit              expected_rem;
    expected_quot = longint'(dividend) / longint'(divisor);
    expected_rem  = (longint'(dividend) % longint'(divisor)) != 0;

    start = 1'b1;
    num   = dividend;
    den   = divisor;
    @(negedge clk);
    start = 1'b0;
    num   = '0;
    den   = '0;

    for (int step = 0; step < NumW; step++) begin
      if (done) fail($sformatf("done %0d clocks after the start, expected %0d", step, NumW));
      if (!busy) fail($sformatf("busy low %0d clocks after the start", step));
      @(negedge clk);
    end
    if (!done) fail($sformatf("done low %0d clocks after the start", NumW));
    if (busy) fail("busy still high with done");
    if (quot != NumW'(expected_quot))
      fail($sformatf("%0d / %0d gave %0d, expected %0d", dividend, divisor, quot, expected_quot));
    if (rem_nonzero != expected_rem)
      fail($sformatf("%0d / %0d remainder flag %0d, expected %0d", dividend, divisor, rem_nonzero,
                     expected_rem));
    checked++;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cal_div";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors  = 0;
    checked = 0;
    start   = 1'b0;
    num     = '0;
    den     = '0;

    // Reset
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Edge cases, then random operands with idle gaps
    $display("cal_div: edge cases");
    divide('0, DenW'(1));
    divide('1, DenW'(1));
    divide('1, '1);
    divide(NumW'(5), DenW'(7));
    divide(NumW'(7), DenW'(7));
    $display("cal_div: %0d random divisions, seed %0d", Divisions, seed);
    for (int i = 0; i < Divisions; i++) begin
      logic [DenW-1:0] divisor;
      int              gap;
      divisor = DenW'(operand(DenW));
      if (divisor == '0) divisor = DenW'(1);
      divide(NumW'(operand(NumW)), divisor);
      gap = int'($urandom_range(MaxGap));
      for (int idle = 0; idle < gap; idle++) begin
        @(negedge clk);
        if (done) fail("done while the divider is idle");
        if (busy) fail("busy while the divider is idle");
      end
    end

    $display("cal_div: %0d divisions checked", checked);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "divider bench failed");
    end
    $finish;
  end

endmodule
