// Interference register file APB properties

module imf_ifm_apb_props
  import imf_ifm_pkg::*;
#(
    parameter int unsigned NumRw = 6
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         psel_i,
    input logic                                         penable_i,
    input logic                                         pwrite_i,
    input logic         [   IfmAddrW-1:0]               paddr_i,
    input logic         [   IfmDataW-1:0]               pwdata_i,
    input logic         [            3:0]               pstrb_i,
    input logic         [   IfmDataW-1:0]               prdata_o,
    input logic                                         pready_o,
    input logic                                         pslverr_o,
    input imf_ifm_cfg_t                                 cfg_o,
    input logic                                         ref_clear_taken_i,
    input logic                                         cnt_clear_o,
    input logic         [      NumRw-1:0][IfmDataW-1:0] rw_q,
    input logic         [IfmNumFlags-1:0]               flags_q
);

  logic                                 held_q;
  logic                                 setup_q;
  logic                                 hold_q;
  logic                                 done_q;
  logic                                 failed_q;
  logic                                 pwrite_q;
  logic [   IfmAddrW-1:0]               paddr_q;
  logic [   IfmDataW-1:0]               pwdata_q;
  logic [            3:0]               pstrb_q;
  logic [      NumRw-1:0][IfmDataW-1:0] rw_prev_q;
  logic                                 taken_prev_q;
  logic [IfmNumFlags-1:0]               flags_prev_q;
  logic                                 ref_clear_prev_q;

  // Mark the second and later clocks of a reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b1;
    end else begin
      held_q <= 1'b0;
    end
  end

  // Track the transfer phases and the registers of the previous clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q          <= 1'b0;
      hold_q           <= 1'b0;
      done_q           <= 1'b0;
      failed_q         <= 1'b0;
      pwrite_q         <= 1'b0;
      paddr_q          <= '0;
      pwdata_q         <= '0;
      pstrb_q          <= '0;
      rw_prev_q        <= '0;
      flags_prev_q     <= '0;
      ref_clear_prev_q <= 1'b0;
      taken_prev_q     <= 1'b0;
    end else begin
      setup_q          <= psel_i && !penable_i;
      hold_q           <= psel_i && penable_i && !pready_o;
      done_q           <= pready_o;
      failed_q         <= pready_o && pslverr_o;
      pwrite_q         <= pwrite_i;
      paddr_q          <= paddr_i;
      pwdata_q         <= pwdata_i;
      pstrb_q          <= pstrb_i;
      rw_prev_q        <= rw_q;
      flags_prev_q     <= flags_q;
      ref_clear_prev_q <= cfg_o.det.ref_clear;
      taken_prev_q     <= ref_clear_taken_i;
    end
  end

  // Constrain the requester
  IfmEnableWithSelect_M :
  assume property (@(posedge clk_i) !rst_ni || !penable_i || psel_i);
  // Compare the write data of writes only, as a read carries none. A read
  // drives its strobes low, and they stay compared.
  IfmStableIntoAccess_M :
  assume property (@(posedge clk_i)
      !rst_ni || !(setup_q || hold_q) || (psel_i && penable_i && pwrite_i == pwrite_q &&
                                          paddr_i == paddr_q && (!pwrite_q || pwdata_i == pwdata_q) &&
                                          pstrb_i == pstrb_q));
  IfmAccessAfterSetup_M :
  assume property (@(posedge clk_i) !rst_ni || !(psel_i && penable_i) || setup_q || hold_q);
  IfmEnableDropsAfterReady_M :
  assume property (@(posedge clk_i) !rst_ni || !done_q || !penable_i);

  // Answer every access after exactly one wait state
  IfmFirstClockWaits_A :
  assert property (@(posedge clk_i) !rst_ni || !setup_q || !pready_o);
  IfmReadyAtSecond_A :
  assert property (@(posedge clk_i) !rst_ni || pready_o == (hold_q && psel_i && penable_i));
  IfmReadyInAccess_A :
  assert property (@(posedge clk_i) !rst_ni || !pready_o || (psel_i && penable_i));

  // Raise an error only with ready, and drive read data only on a read completion
  IfmErrorWithReady_A :
  assert property (@(posedge clk_i) !rst_ni || !pslverr_o || pready_o);
  IfmDataOnRead_A :
  assert property (@(posedge clk_i)
      !rst_ni || (pready_o && !pwrite_i && !pslverr_o) || prdata_o == '0);

  // Change nothing on a failed access
  IfmErrorKeepsRegisters_A :
  assert property (@(posedge clk_i) !rst_ni || !failed_q || rw_q == rw_prev_q);
  IfmErrorKeepsFlags_A :
  assert property (@(posedge clk_i) !rst_ni || !failed_q || (flags_q & flags_prev_q) == flags_prev_q);
  IfmErrorKeepsRefClear_A :
  assert property (@(posedge clk_i)
      !rst_ni || !failed_q || cfg_o.det.ref_clear == ref_clear_prev_q ||
      (taken_prev_q && !cfg_o.det.ref_clear));
  IfmErrorNoCountClear_A :
  assert property (@(posedge clk_i) !rst_ni || !pslverr_o || !cnt_clear_o);

  // Restate the wait state as a sequence for simulation
`ifndef FORMAL
  IfmOneWaitState_S :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i |=> !pready_o ##1 pready_o);
  IfmErrorChangesNothing_S :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pready_o && pslverr_o |-> !cnt_clear_o ##1 rw_q == $past(
      rw_q
  ));
`endif

  // Stay quiet in reset
  IfmQuietInReset_A :
  assert property (@(posedge clk_i) held_q !== 1'b1 || rst_ni || (!pready_o && !pslverr_o));

endmodule
