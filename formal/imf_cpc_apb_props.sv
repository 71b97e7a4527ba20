// Cascade register file APB properties

module imf_cpc_apb_props
  import imf_cpc_pkg::*;
#(
    parameter int unsigned NumRw = 12
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             psel_i,
    input logic                                             penable_i,
    input logic                                             pwrite_i,
    input logic             [   CpcAddrW-1:0]               paddr_i,
    input logic             [   CpcDataW-1:0]               pwdata_i,
    input logic             [            3:0]               pstrb_i,
    input logic             [   CpcDataW-1:0]               prdata_o,
    input logic                                             pready_o,
    input logic                                             pslverr_o,
    input imf_cpc_cfg_t                                     cfg_o,
    input imf_cpc_cmd_t                                     cmd_o,
    input imf_cpc_tab_req_t                                 tab_req_o,
    input logic             [      NumRw-1:0][CpcDataW-1:0] rw_q,
    input logic             [CpcNumFlags-1:0]               flags_q
);

  localparam int unsigned TableLsb = CpcAddrW - 2;
  localparam int unsigned WaitW = 2;
  localparam logic [WaitW-1:0] RegWaits = WaitW'(1);
  localparam logic [WaitW-1:0] TableWaits = WaitW'(3);

  logic                                 held_q;
  logic                                 setup_q;
  logic                                 hold_q;
  logic                                 done_q;
  logic                                 failed_q;
  logic                                 table_q;
  logic [      WaitW-1:0]               waited_q;
  logic                                 pwrite_q;
  logic [   CpcAddrW-1:0]               paddr_q;
  logic [   CpcDataW-1:0]               pwdata_q;
  logic [            3:0]               pstrb_q;
  logic [      NumRw-1:0][CpcDataW-1:0] rw_prev_q;
  logic [CpcNumFlags-1:0]               flags_prev_q;
  logic                                 access;
  logic [      WaitW-1:0]               waits;

  assign access = psel_i && penable_i;
  assign waits  = table_q ? TableWaits : RegWaits;

  // Mark the second and later clocks of a reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b1;
    end else begin
      held_q <= 1'b0;
    end
  end

  // Track the transfer phases, the wait states and the previous registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q      <= 1'b0;
      hold_q       <= 1'b0;
      done_q       <= 1'b0;
      failed_q     <= 1'b0;
      table_q      <= 1'b0;
      waited_q     <= '0;
      pwrite_q     <= 1'b0;
      paddr_q      <= '0;
      pwdata_q     <= '0;
      pstrb_q      <= '0;
      rw_prev_q    <= '0;
      flags_prev_q <= '0;
    end else begin
      setup_q      <= psel_i && !penable_i;
      hold_q       <= access && !pready_o;
      done_q       <= pready_o;
      failed_q     <= pready_o && pslverr_o;
      pwrite_q     <= pwrite_i;
      paddr_q      <= paddr_i;
      pwdata_q     <= pwdata_i;
      pstrb_q      <= pstrb_i;
      rw_prev_q    <= rw_q;
      flags_prev_q <= flags_q;
      if (psel_i && !penable_i) begin
        table_q  <= (paddr_i[CpcAddrW-1:TableLsb] != '0);
        waited_q <= '0;
      end else if (access && !pready_o && waited_q != TableWaits) begin
        waited_q <= waited_q + WaitW'(1);
      end
    end
  end

  // Constrain the requester
  CpcEnableWithSelect_M :
  assume property (@(posedge clk_i) !rst_ni || !penable_i || psel_i);
  // Compare the write data of writes only, as a read carries none. A read
  // drives its strobes low, and they stay compared.
  CpcStableIntoAccess_M :
  assume property (@(posedge clk_i)
      !rst_ni || !(setup_q || hold_q) || (psel_i && penable_i && pwrite_i == pwrite_q &&
                                          paddr_i == paddr_q && (!pwrite_q || pwdata_i == pwdata_q) &&
                                          pstrb_i == pstrb_q));
  CpcAccessAfterSetup_M :
  assume property (@(posedge clk_i) !rst_ni || !access || setup_q || hold_q);
  CpcEnableDropsAfterReady_M :
  assume property (@(posedge clk_i) !rst_ni || !done_q || !penable_i);

  // Answer a register after one wait state and a table after three
  CpcFirstClockWaits_A :
  assert property (@(posedge clk_i) !rst_ni || !setup_q || !pready_o);
  CpcReadyAtLastWait_A :
  assert property (@(posedge clk_i)
      !rst_ni || pready_o == ((setup_q || hold_q) && access && waited_q == waits));
  CpcReadyInAccess_A :
  assert property (@(posedge clk_i) !rst_ni || !pready_o || access);
  CpcWaitBound_A :
  assert property (@(posedge clk_i) !rst_ni || !(setup_q || hold_q) || waited_q <= waits);

  // Raise an error only with ready, and drive read data only on a read completion
  CpcErrorWithReady_A :
  assert property (@(posedge clk_i) !rst_ni || !pslverr_o || pready_o);
  CpcDataOnRead_A :
  assert property (@(posedge clk_i)
      !rst_ni || (pready_o && !pwrite_i && !pslverr_o) || prdata_o == '0);

  // Change nothing on a failed access
  CpcErrorKeepsRegisters_A :
  assert property (@(posedge clk_i) !rst_ni || !failed_q || rw_q == rw_prev_q);
  CpcErrorKeepsFlags_A :
  assert property (@(posedge clk_i)
      !rst_ni || !failed_q || (flags_q & flags_prev_q) == flags_prev_q);
  CpcErrorNoCommand_A :
  assert property (@(posedge clk_i)
      !rst_ni || !failed_q || !(cmd_o.arm || cmd_o.cont_off || cmd_o.clear || cmd_o.cnt_clear));

  // Send a table request only in the second clock of a table access
  CpcTableRequestInAccess_A :
  assert property (@(posedge clk_i)
      !rst_ni || !tab_req_o.req || (table_q && hold_q && waited_q == WaitW'(1)));

  // Keep the settings that the run takes inside their ranges
  CpcChirpsInRange_A :
  assert property (@(posedge clk_i)
      !rst_ni || (cfg_o.chirps != '0 && cfg_o.chirps <= CpcChirpsW'(CpcChirpsMax)));
  CpcLenInRange_A :
  assert property (@(posedge clk_i)
      !rst_ni || (cfg_o.len >= CpcLenW'(CpcLenMin) && cfg_o.len <= CpcLenW'(CpcLenMax)));

  // Restate the wait states and the failed access as sequences for simulation
`ifndef FORMAL
  CpcRegisterWaits_S :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i && paddr_i[CpcAddrW-1:TableLsb] == '0 |=> !pready_o ##1 pready_o);
  CpcTableWaits_S :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i && paddr_i[CpcAddrW-1:TableLsb] != '0 |=>
      !pready_o ##1 !pready_o ##1 !pready_o ##1 pready_o);
  CpcErrorChangesNothing_S :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && pslverr_o |=> rw_q == $past(
      rw_q
  ) && !cmd_o.arm && !cmd_o.clear);
`endif

  // Stay quiet in reset
  CpcQuietInReset_A :
  assert property (@(posedge clk_i) held_q !== 1'b1 || rst_ni || (!pready_o && !pslverr_o));

endmodule
