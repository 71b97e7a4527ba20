// Cascade correlator proof harness

module imf_cpc_corr_fv
  import imf_cpc_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input imf_cpc_run_t     run_i,
    input imf_cpc_meas_t    meas_i,
    input imf_cpc_mat_req_t mat_req_i
);

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  StartInReset_M :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The properties come in through the bind of imf_cpc_corr
  imf_cpc_corr u_corr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .run_i      (run_i),
      .meas_i     (meas_i),
      .mat_req_i  (mat_req_i),
      .mat_rdata_o(),
      .close_o    (),
      .clip_o     ()
  );

endmodule
