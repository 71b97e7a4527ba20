// Cascade register file proof harness

module imf_cpc_regs_fv
  import imf_cpc_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     psel_i,
    input logic                                     penable_i,
    input logic                                     pwrite_i,
    input logic                  [    CpcAddrW-1:0] paddr_i,
    input logic                  [    CpcDataW-1:0] pwdata_i,
    input logic                  [             3:0] pstrb_i,
    input logic                  [             2:0] pprot_i,
    input imf_cpc_status_t                          status_i,
    input imf_cpc_stream_evt_t                      stream_evt_i,
    input logic                                     clip_evt_i,
    input imf_cpc_result_t                          result_i,
    input imf_cpc_track_status_t                    track_i,
    input imf_cpc_track_evt_t                       track_evt_i,
    input logic                                     run_done_i,
    input logic                  [CpcPhaseRamW-1:0] tab_rdata_i
);

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  StartInReset_M :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The properties come in through the bind of imf_cpc_regs
  imf_cpc_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .prdata_o    (),
      .pready_o    (),
      .pslverr_o   (),
      .cfg_o       (),
      .cmd_o       (),
      .status_i    (status_i),
      .stream_evt_i(stream_evt_i),
      .clip_evt_i  (clip_evt_i),
      .result_i    (result_i),
      .track_i     (track_i),
      .track_evt_i (track_evt_i),
      .run_done_i  (run_done_i),
      .tab_req_o   (),
      .tab_rdata_i (tab_rdata_i),
      .irq_o       ()
  );

endmodule
