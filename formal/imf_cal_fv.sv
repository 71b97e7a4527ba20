// Calibration proof harness

module imf_cal_fv
  import imf_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           mon_valid_i,
    input imf_mon_out_t                   mon_i,
    input imf_rec_t                       rec_i,
    input imf_cal_cfg_t                   cal_cfg_i,
    input imf_mon_cfg_t                   mon_cfg_i,
    input logic         [   AdvanceW-1:0] advance_i,
    input imf_profile_t [NumProfiles-1:0] prof_i,
    input logic                           commit_apply_i,
    input imf_pd2cal_t                    pd_i
);

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  StartInReset_M :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The properties come in through the bind of imf_cal
  imf_cal u_cal (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mon_valid_i   (mon_valid_i),
      .mon_i         (mon_i),
      .rec_i         (rec_i),
      .cal_cfg_i     (cal_cfg_i),
      .mon_cfg_i     (mon_cfg_i),
      .advance_i     (advance_i),
      .prof_i        (prof_i),
      .commit_apply_i(commit_apply_i),
      .pd_i          (pd_i),
      .pd_o          (),
      .status_o      (),
      .flag_div_o    (),
      .flag_conv_o   (),
      .flag_pass_o   ()
  );

endmodule
