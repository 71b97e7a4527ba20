// Cascade tracking proof harness

module imf_cpc_track_fv
  import imf_cpc_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input imf_cpc_run_t    run_i,
    input imf_cpc_result_t result_i,
    input imf_cpc_cmd_t    cmd_i,
    input imf_cpc_state_e  state_i,
    input logic            frame_i
);

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  StartInReset_M :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The properties come in through the bind of imf_cpc_track
  imf_cpc_track u_track (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run_i),
      .result_i     (result_i),
      .cmd_i        (cmd_i),
      .state_i      (state_i),
      .frame_i      (frame_i),
      .tx_offset_o  (),
      .rx_phase_o   (),
      .corr_update_o(),
      .done_o       (),
      .status_o     (),
      .evt_o        ()
  );

endmodule
