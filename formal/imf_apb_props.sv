// APB slave properties

module imf_apb_props
  import imf_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       psel_i,
    input logic                       penable_i,
    input logic                       pwrite_i,
    input logic        [ApbAddrW-1:0] paddr_i,
    input logic        [ApbDataW-1:0] pwdata_i,
    input logic        [         3:0] pstrb_i,
    input logic        [ApbDataW-1:0] prdata_o,
    input logic                       pready_o,
    input logic                       pslverr_o,
    input imf_pd_req_t                pd_req_o,
    input imf_pd_rsp_t                pd_rsp_i
);

  // Registers below this address answer in the second access clock
  localparam logic [ApbAddrW-1:0] FastLimit = RegPdSwap;

  logic                held_q;
  logic                setup_q;
  logic                hold_q;
  logic                done_q;
  logic                fast_q;
  logic                pwrite_q;
  logic [ApbAddrW-1:0] paddr_q;
  logic [ApbDataW-1:0] pwdata_q;
  logic [         3:0] pstrb_q;

  // Mark the second and later clocks of a reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b1;
    end else begin
      held_q <= 1'b0;
    end
  end

  // Track the transfer phases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q  <= 1'b0;
      hold_q   <= 1'b0;
      done_q   <= 1'b0;
      fast_q   <= 1'b0;
      pwrite_q <= 1'b0;
      paddr_q  <= '0;
      pwdata_q <= '0;
      pstrb_q  <= '0;
    end else begin
      setup_q  <= psel_i && !penable_i;
      hold_q   <= psel_i && penable_i && !pready_o;
      done_q   <= pready_o;
      fast_q   <= setup_q && paddr_i < FastLimit;
      pwrite_q <= pwrite_i;
      paddr_q  <= paddr_i;
      pwdata_q <= pwdata_i;
      pstrb_q  <= pstrb_i;
    end
  end

  // Constrain the requester
  EnableWithSelect_M :
  assume property (@(posedge clk_i) !rst_ni || !penable_i || psel_i);
  // Compare the write data of writes only, as a read carries none. A read
  // drives its strobes low, and they stay compared.
  StableIntoAccess_M :
  assume property (@(posedge clk_i)
      !rst_ni || !(setup_q || hold_q) || (psel_i && penable_i && pwrite_i == pwrite_q && paddr_i == paddr_q &&
                  (!pwrite_q || pwdata_i == pwdata_q) && pstrb_i == pstrb_q));
  AccessAfterSetup_M :
  assume property (@(posedge clk_i) !rst_ni || !(psel_i && penable_i) || setup_q || hold_q);
  EnableDropsAfterReady_M :
  assume property (@(posedge clk_i) !rst_ni || !done_q || !penable_i);
  TableAckOnRequest_M :
  assume property (@(posedge clk_i) !rst_ni || !pd_rsp_i.ack || pd_req_o.req);

  // Check the completer
  ReadyInAccess_A :
  assert property (@(posedge clk_i) !rst_ni || !pready_o || (psel_i && penable_i));
  FirstClockWaits_A :
  assert property (@(posedge clk_i) !rst_ni || !setup_q || !pready_o);
  ErrorWithReady_A :
  assert property (@(posedge clk_i) !rst_ni || !pslverr_o || pready_o);
  DataOnRead_A :
  assert property (@(posedge clk_i) !rst_ni || (pready_o && !pwrite_i) || prdata_o == '0);
  RegisterInTwo_A :
  assert property (@(posedge clk_i) !rst_ni || !fast_q || pready_o);
  QuietInReset_A :
  assert property (@(posedge clk_i) held_q !== 1'b1 || rst_ni || (!pready_o && !pslverr_o));

endmodule
