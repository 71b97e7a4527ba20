// Single-port RAM

module imf_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  `include "imf_assert.svh"

`ifdef IMF_ASAP7_MACROS

  logic rd_valid_q;
  logic [Width-1:0] macro_rdata;
  logic [Width-1:0] hold_q;

  // Map the shape to a macro
  // Pad narrower words into the 64-bit macro
  if (Depth == 256 && Width > 32 && Width < 64) begin : g_256x64
    localparam int unsigned MacroW = 64;
    logic [MacroW-1:0] macro_wdata;
    logic [MacroW-1:0] macro_rd;

    assign macro_wdata = {{(MacroW - Width) {1'b0}}, wdata_i};

    fakeram_256x64 u_macro (
        .rd_out (macro_rd),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (macro_wdata),
        .clk    (clk_i),
        .ce_in  (req_i)
    );

    // verilator lint_off UNUSEDSIGNAL
    logic [MacroW-Width-1:0] unused_rd;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_rd   = macro_rd[MacroW-1:Width];
    assign macro_rdata = macro_rd[Width-1:0];
  end else if (Depth == 256 && Width == 64) begin : g_256x64_full
    fakeram_256x64 u_macro (
        .rd_out (macro_rdata),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (req_i)
    );
  end else if (Depth == 256 && Width == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .rd_out (macro_rdata),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (req_i)
    );
  end else if (Depth == 2048 && Width == 18) begin : g_2048x39
    localparam int unsigned MacroW = 39;
    logic [MacroW-1:0] macro_wdata;
    logic [MacroW-1:0] macro_rd;

    assign macro_wdata = {{(MacroW - Width) {1'b0}}, wdata_i};

    fakeram7_2048x39 u_macro (
        .rd_out (macro_rd),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (macro_wdata),
        .clk    (clk_i),
        .ce_in  (req_i)
    );

    // verilator lint_off UNUSEDSIGNAL
    logic [MacroW-Width-1:0] unused_rd;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_rd   = macro_rd[MacroW-1:Width];
    assign macro_rdata = macro_rd[Width-1:0];
  end else if (Depth == 256 && Width == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .rd_out (macro_rdata),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (req_i)
    );
  end else if (Depth == 64 && Width == 256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .rd_out (macro_rdata),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (req_i)
    );
  end else begin : g_no_macro
    $fatal(1, "imf_ram_sp: no ASAP7 macro for %0d x %0d", Depth, Width);
  end

  // Hold the last read word
  // The macro output is not defined after a write or an idle clock, so a
  // flag selects a copy of the last read word there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= req_i && !we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    hold_q <= rdata_o;
  end

  assign rdata_o = rd_valid_q ? macro_rdata : hold_q;

`else

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  // Access the array
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

`endif

  // Check the request
  `IMF_ASSERT(AddrKnown_A, req_i |-> !$isunknown(addr_i))
  `IMF_ASSERT(WeKnown_A, req_i |-> !$isunknown(we_i))
  `IMF_ASSERT(AddrInRange_A, req_i |-> (32'(addr_i) < Depth))

endmodule
