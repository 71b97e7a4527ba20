// Cascade controller proof harness

module imf_cpc_ctrl_fv
  import imf_cpc_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         rx_valid_i,
    input logic                         rx_first_i,
    input logic                         rx_last_i,
    input logic         [  CpcSetW-1:0] rx_data_i,
    input logic         [    CpcTx-1:0] rx_tx_i,
    input logic                         rx_frame_i,
    input logic                         frame_start_i,
    input imf_cpc_cfg_t                 cfg_i,
    input imf_cpc_cmd_t                 cmd_i,
    input logic         [CpcCodesW-1:0] codes_i,
    input logic                         run_done_i
);

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  StartInReset_M :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The properties come in through the bind of imf_cpc_ctrl
  imf_cpc_ctrl u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rx_valid_i   (rx_valid_i),
      .rx_first_i   (rx_first_i),
      .rx_last_i    (rx_last_i),
      .rx_data_i    (rx_data_i),
      .rx_tx_i      (rx_tx_i),
      .rx_frame_i   (rx_frame_i),
      .frame_start_i(frame_start_i),
      .frame_o      (),
      .cfg_i        (cfg_i),
      .cmd_i        (cmd_i),
      .codes_i      (codes_i),
      .run_o        (),
      .meas_o       (),
      .solve_start_o(),
      .run_done_i   (run_done_i),
      .status_o     (),
      .evt_o        ()
  );

endmodule
