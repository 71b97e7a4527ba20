// Interference register file proof harness

module imf_ifm_regs_fv
  import imf_ifm_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         psel_i,
    input logic                                         penable_i,
    input logic                                         pwrite_i,
    input logic              [  IfmAddrW-1:0]           paddr_i,
    input logic              [  IfmDataW-1:0]           pwdata_i,
    input logic              [           3:0]           pstrb_i,
    input logic              [           2:0]           pprot_i,
    input logic                                         ref_clear_taken_i,
    input imf_ifm_status_t                              status_i,
    input logic                                         overrun_i,
    input logic                                         framing_i,
    input logic                                         clip_i,
    input logic                                         unrepairable_i,
    input logic                                         win_done_i,
    input imf_ifm_snapshot_t                            snapshot_i,
    input imf_ifm_counters_t                            counters_i,
    input logic              [NumStreams-1:0][RefW-1:0] ref_level_i
);

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  StartInReset_M :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The properties come in through the bind of imf_ifm_regs
  imf_ifm_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .prdata_o         (),
      .pready_o         (),
      .pslverr_o        (),
      .cfg_o            (),
      .ref_clear_taken_i(ref_clear_taken_i),
      .cnt_clear_o      (),
      .status_i         (status_i),
      .overrun_i        (overrun_i),
      .framing_i        (framing_i),
      .clip_i           (clip_i),
      .unrepairable_i   (unrepairable_i),
      .win_done_i       (win_done_i),
      .snapshot_i       (snapshot_i),
      .counters_i       (counters_i),
      .ref_level_i      (ref_level_i),
      .irq_o            ()
  );

endmodule
