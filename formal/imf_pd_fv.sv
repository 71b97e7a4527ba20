// Table bank proof harness

module imf_pd_fv
  import imf_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           pfd_stb_i,
    input logic                           lead_in_frame_i,
    input logic                           lead_chirp_start_i,
    input imf_rec_t                       rec_i,
    input imf_fcw_t                       fcw_i,
    input imf_profile_t [NumProfiles-1:0] prof_i,
    input logic         [   AdvanceW-1:0] advance_i,
    input imf_pd_req_t                    bus_req_i,
    input imf_cal2pd_t                    cal_i
);

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  StartInReset_M :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The properties come in through the bind of imf_pd
  imf_pd u_pd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pfd_stb_i         (pfd_stb_i),
      .lead_in_frame_i   (lead_in_frame_i),
      .lead_chirp_start_i(lead_chirp_start_i),
      .rec_i             (rec_i),
      .fcw_i             (fcw_i),
      .prof_i            (prof_i),
      .advance_i         (advance_i),
      .bus_req_i         (bus_req_i),
      .bus_rsp_o         (),
      .cal_i             (cal_i),
      .cal_o             (),
      .fcw_o             (),
      .flag_range_o      (),
      .flag_coll_o       ()
  );

endmodule
