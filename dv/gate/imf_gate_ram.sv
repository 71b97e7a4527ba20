// Single-port RAM macro model

module imf_gate_ram #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(Depth)-1:0] addr_in,
    input  logic [        Width-1:0] wd_in,
    output logic [        Width-1:0] rd_out
);

  logic [Width-1:0] mem_q[Depth];
  int unsigned unknown_controls = 0;

  // Access the array
  // The read word is unknown after a write or an idle clock, as the macro
  // leaves it, so that a read of it there shows up as X at the outputs.
  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else if (ce_in !== 1'b1 || $isunknown(we_in) || $isunknown(addr_in)) begin
      // Spoil every word on an unknown control
      foreach (mem_q[i]) mem_q[i] <= 'x;
      rd_out <= 'x;
      unknown_controls++;
      if (unknown_controls == 1)
        $display(
            "%m: unknown control at %0t (ce %b we %b addr %h), contents lost",
            $time,
            ce_in,
            we_in,
            addr_in
        );
    end else if (we_in) begin
      mem_q[addr_in] <= wd_in;
      rd_out <= 'x;
    end else begin
      rd_out <= mem_q[addr_in];
    end
  end

endmodule
