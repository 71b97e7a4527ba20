// Imphal-FMCW chirp synthesizer controller

module imf_top
  import imf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic pfd_stb_i,
    input logic sync_i,

    // APB4 slave
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // Monitor ADC
    input logic               mon_valid_i,
    input logic [SampleW-1:0] mon_i_i,
    input logic [SampleW-1:0] mon_q_i,

    // Phase corrections
    input logic [PcodeW-1:0] tx_offset_i,

    // Divider and events
    output logic [  ModW-1:0] div_mod_o,
    output logic              chirp_start_o,
    output logic              frame_start_o,
    output logic [ NumTx-1:0] tx_en_o,
    output logic              adc_valid_o,
    output logic [PcodeW-1:0] tx_phase_o,
    output logic              irq_o
);

  `include "imf_assert.svh"

  // Configuration
  imf_profile_t    [NumProfiles-1:0] prof;
  imf_frame_cfg_t                    frame_cfg;
  logic            [  ChirpIdxW-1:0] shadow_first;
  logic                              arm;
  logic                              sync_src;
  logic                              trigger;
  logic                              commit_pending;
  logic                              commit_apply;
  logic                              arm_clear;
  logic            [     StartW-1:0] park;
  logic                              park_load;
  imf_mash_cfg_t                     mash_cfg;
  logic                              seed_load;
  imf_cal_cfg_t                      cal_cfg;
  imf_mon_cfg_t                      mon_cfg;

  // Table fetch
  logic                              fetch_req;
  logic                              fetch_shadow;
  logic            [  ChirpIdxW-1:0] fetch_idx;
  imf_fetch_rsp_t                    fetch_rsp;

  // Lead timeline
  imf_rec_t                          seq_rec;
  imf_chirp_ctx_t                    chirp_ctx;
  logic            [     PcodeW-1:0] hold_pcode;
  logic            [      NumTx-1:0] hold_tx_mask;
  imf_seq_status_t                   seq_status;
  imf_rec_t                          ramp_rec;
  imf_fcw_t                          ramp_fcw;
  imf_fcw_t                          pd_fcw;

  // Output timeline
  imf_rec_t                          out_rec;
  logic            [     CountW-1:0] frame_ctr;
  logic            [     CountW-1:0] chirp_ctr;

  // Predistortion, monitor and calibration
  imf_pd_req_t                       pd_req;
  imf_pd_rsp_t                       pd_rsp;
  imf_cal2pd_t                       cal2pd;
  imf_pd2cal_t                       pd2cal;
  logic                              mon_valid;
  imf_mon_out_t                      mon_out;
  imf_cal_status_t                   cal_status;

  // Sticky flag sources
  logic                              ramp_range;
  logic                              pd_range;
  logic                              pd_coll;
  logic                              mash_range;
  logic                              seq_sync_frame;
  logic                              seq_config;
  logic                              regs_config;
  logic                              mon_flag;
  logic                              cal_div;
  logic                              cal_conv;
  logic                              cal_pass;
  logic            [   NumFlags-1:0] flag_set;

  // Collect flags
  always_comb begin
    flag_set = '0;
    flag_set[FlagModRange] = ramp_range | pd_range | mash_range;
    flag_set[FlagSwapColl] = pd_coll;
    flag_set[FlagSyncFrame] = seq_sync_frame;
    flag_set[FlagConfig] = seq_config | regs_config;
    flag_set[FlagCalDiv] = cal_div;
    flag_set[FlagCalConv] = cal_conv;
    flag_set[FlagMonitor] = mon_flag;
    flag_set[FlagCalPass] = cal_pass;
  end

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
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .prof_o          (prof),
      .frame_cfg_o     (frame_cfg),
      .shadow_first_o  (shadow_first),
      .arm_o           (arm),
      .sync_src_o      (sync_src),
      .trigger_o       (trigger),
      .commit_pending_o(commit_pending),
      .commit_apply_i  (commit_apply),
      .arm_clear_i     (arm_clear),
      .fetch_req_i     (fetch_req),
      .fetch_shadow_i  (fetch_shadow),
      .fetch_idx_i     (fetch_idx),
      .fetch_rsp_o     (fetch_rsp),
      .park_o          (park),
      .park_load_o     (park_load),
      .mash_cfg_o      (mash_cfg),
      .seed_load_o     (seed_load),
      .cal_cfg_o       (cal_cfg),
      .mon_cfg_o       (mon_cfg),
      .pd_req_o        (pd_req),
      .pd_rsp_i        (pd_rsp),
      .pd_sel_i        (pd2cal.sel),
      .pd_pend_i       (pd2cal.pend),
      .seq_status_i    (seq_status),
      .cal_status_i    (cal_status),
      .frame_ctr_i     (frame_ctr),
      .chirp_ctr_i     (chirp_ctr),
      .flag_set_i      (flag_set),
      .flag_config_o   (regs_config),
      .irq_o           (irq_o)
  );

  imf_seq u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pfd_stb_i       (pfd_stb_i),
      .sync_i          (sync_i),
      .prof_i          (prof),
      .frame_cfg_i     (frame_cfg),
      .shadow_first_i  (shadow_first),
      .arm_i           (arm),
      .sync_src_i      (sync_src),
      .trigger_i       (trigger),
      .commit_pending_i(commit_pending),
      .commit_apply_o  (commit_apply),
      .arm_clear_o     (arm_clear),
      .fetch_req_o     (fetch_req),
      .fetch_shadow_o  (fetch_shadow),
      .fetch_idx_o     (fetch_idx),
      .fetch_rsp_i     (fetch_rsp),
      .out_rec_i       (out_rec),
      .rec_o           (seq_rec),
      .ctx_o           (chirp_ctx),
      .hold_pcode_o    (hold_pcode),
      .hold_tx_mask_o  (hold_tx_mask),
      .status_o        (seq_status),
      .flag_sync_o     (seq_sync_frame),
      .flag_config_o   (seq_config)
  );

  imf_ramp u_ramp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pfd_stb_i   (pfd_stb_i),
      .rec_i       (seq_rec),
      .ctx_i       (chirp_ctx),
      .park_i      (park),
      .park_load_i (park_load),
      .rec_o       (ramp_rec),
      .fcw_o       (ramp_fcw),
      .flag_range_o(ramp_range)
  );

  imf_pd u_pd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pfd_stb_i         (pfd_stb_i),
      .lead_in_frame_i   (seq_rec.in_frame),
      .lead_chirp_start_i(seq_rec.chirp_start),
      .rec_i             (ramp_rec),
      .fcw_i             (ramp_fcw),
      .prof_i            (prof),
      .advance_i         (frame_cfg.advance),
      .bus_req_i         (pd_req),
      .bus_rsp_o         (pd_rsp),
      .cal_i             (cal2pd),
      .cal_o             (pd2cal),
      .fcw_o             (pd_fcw),
      .flag_range_o      (pd_range),
      .flag_coll_o       (pd_coll)
  );

  imf_mash u_mash (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pfd_stb_i   (pfd_stb_i),
      .fcw_i       (pd_fcw),
      .cfg_i       (mash_cfg),
      .seed_load_i (seed_load),
      .div_mod_o   (div_mod_o),
      .flag_range_o(mash_range)
  );

  imf_evt u_evt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pfd_stb_i     (pfd_stb_i),
      .rec_i         (seq_rec),
      .hold_pcode_i  (hold_pcode),
      .hold_tx_mask_i(hold_tx_mask),
      .tx_offset_i   (tx_offset_i),
      .out_rec_o     (out_rec),
      .chirp_start_o (chirp_start_o),
      .frame_start_o (frame_start_o),
      .tx_en_o       (tx_en_o),
      .adc_valid_o   (adc_valid_o),
      .tx_phase_o    (tx_phase_o),
      .frame_ctr_o   (frame_ctr),
      .chirp_ctr_o   (chirp_ctr)
  );

  imf_mon u_mon (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (mon_valid_i),
      .i_i      (mon_i_i),
      .q_i      (mon_q_i),
      .rec_i    (out_rec),
      .cal_cfg_i(cal_cfg),
      .mon_cfg_i(mon_cfg),
      .valid_o  (mon_valid),
      .out_o    (mon_out),
      .flag_o   (mon_flag)
  );

  imf_cal u_cal (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mon_valid_i   (mon_valid),
      .mon_i         (mon_out),
      .rec_i         (out_rec),
      .cal_cfg_i     (cal_cfg),
      .mon_cfg_i     (mon_cfg),
      .advance_i     (frame_cfg.advance),
      .prof_i        (prof),
      .commit_apply_i(commit_apply),
      .pd_i          (pd2cal),
      .pd_o          (cal2pd),
      .status_o      (cal_status),
      .flag_div_o    (cal_div),
      .flag_conv_o   (cal_conv),
      .flag_pass_o   (cal_pass)
  );

  // Enable only transmitters of the running profile's mask
  `IMF_ASSERT(TxEnInProfileMask_A, (tx_en_o & ~prof[out_rec.profile].tx_mask) == '0)

endmodule
