// Commit proof harness

module imf_commit_fv
  import imf_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              psel_i,
    input logic                              penable_i,
    input logic                              pwrite_i,
    input logic            [   ApbAddrW-1:0] paddr_i,
    input logic            [   ApbDataW-1:0] pwdata_i,
    input logic            [            3:0] pstrb_i,
    input logic            [            2:0] pprot_i,
    input logic                              commit_apply_i,
    input logic                              arm_clear_i,
    input logic                              fetch_req_i,
    input logic                              fetch_shadow_i,
    input logic            [  ChirpIdxW-1:0] fetch_idx_i,
    input imf_pd_rsp_t                       pd_rsp_i,
    input logic            [NumProfiles-1:0] pd_sel_i,
    input logic            [NumProfiles-1:0] pd_pend_i,
    input imf_seq_status_t                   seq_status_i,
    input imf_cal_status_t                   cal_status_i,
    input logic            [     CountW-1:0] frame_ctr_i,
    input logic            [     CountW-1:0] chirp_ctr_i,
    input logic            [   NumFlags-1:0] flag_set_i
);

  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  imf_pd_req_t pd_req;

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  StartInReset_M :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The properties come in through the bind of imf_regs
  imf_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .prof_o          (),
      .frame_cfg_o     (),
      .shadow_first_o  (),
      .arm_o           (),
      .sync_src_o      (),
      .trigger_o       (),
      .commit_pending_o(),
      .commit_apply_i  (commit_apply_i),
      .arm_clear_i     (arm_clear_i),
      .fetch_req_i     (fetch_req_i),
      .fetch_shadow_i  (fetch_shadow_i),
      .fetch_idx_i     (fetch_idx_i),
      .fetch_rsp_o     (),
      .park_o          (),
      .park_load_o     (),
      .mash_cfg_o      (),
      .seed_load_o     (),
      .cal_cfg_o       (),
      .mon_cfg_o       (),
      .pd_req_o        (pd_req),
      .pd_rsp_i        (pd_rsp_i),
      .pd_sel_i        (pd_sel_i),
      .pd_pend_i       (pd_pend_i),
      .seq_status_i    (seq_status_i),
      .cal_status_i    (cal_status_i),
      .frame_ctr_i     (frame_ctr_i),
      .chirp_ctr_i     (chirp_ctr_i),
      .flag_set_i      (flag_set_i),
      .flag_config_o   (),
      .irq_o           ()
  );

endmodule
