// Cascade phase calibration top level

module imf_cpc_top
  import imf_cpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [CpcAddrW-1:0] paddr_i,
    input  logic [CpcDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [CpcDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // Receive sets and window tags
    input logic               rx_valid_i,
    input logic               rx_first_i,
    input logic               rx_last_i,
    input logic [CpcSetW-1:0] rx_data_i,
    input logic [  CpcTx-1:0] rx_tx_i,
    input logic               rx_frame_i,

    // Frame boundary from the chirp controller
    input logic frame_start_i,

    // Corrections
    output logic [   CpcCodesW-1:0] tx_offset_o,
    output logic [CpcRxPhasesW-1:0] rx_phase_o,
    output logic                    corr_update_o,

    output logic irq_o
);

  imf_cpc_cfg_t cfg;
  imf_cpc_cmd_t cmd;
  imf_cpc_run_t run;
  imf_cpc_status_t status;
  imf_cpc_stream_evt_t stream_evt;
  imf_cpc_meas_t meas;
  imf_cpc_mat_req_t mat_req;
  imf_cpc_close_t close_sums;
  imf_cpc_tab_req_t tab_req;
  imf_cpc_result_t result;
  imf_cpc_track_status_t track_status;
  imf_cpc_track_evt_t track_evt;

  logic [CpcMatrixW-1:0] mat_rdata;
  logic [CpcPhaseRamW-1:0] tab_rdata;
  logic clip_evt;
  logic solve_start;
  logic run_done;
  logic frame;

  // Registers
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
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .cfg_o       (cfg),
      .cmd_o       (cmd),
      .status_i    (status),
      .stream_evt_i(stream_evt),
      .clip_evt_i  (clip_evt),
      .result_i    (result),
      .track_i     (track_status),
      .track_evt_i (track_evt),
      .run_done_i  (run_done),
      .tab_req_o   (tab_req),
      .tab_rdata_i (tab_rdata),
      .irq_o       (irq_o)
  );

  // Stream judgement, windows and runs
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
      .frame_o      (frame),
      .cfg_i        (cfg),
      .cmd_i        (cmd),
      .codes_i      (tx_offset_o),
      .run_o        (run),
      .meas_o       (meas),
      .solve_start_o(solve_start),
      .run_done_i   (run_done),
      .status_o     (status),
      .evt_o        (stream_evt)
  );

  // Correlation, flush and matrix RAM
  imf_cpc_corr u_corr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .run_i      (run),
      .meas_i     (meas),
      .mat_req_i  (mat_req),
      .mat_rdata_o(mat_rdata),
      .close_o    (close_sums),
      .clip_o     (clip_evt)
  );

  // Phases, means, residuals and faults
  imf_cpc_solve u_solve (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .run_i      (run),
      .start_i    (solve_start),
      .mat_req_o  (mat_req),
      .mat_rdata_i(mat_rdata),
      .close_i    (close_sums),
      .tab_req_i  (tab_req),
      .tab_rdata_o(tab_rdata),
      .result_o   (result)
  );

  // Acquisition, filtering and outputs
  imf_cpc_track u_track (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run),
      .result_i     (result),
      .cmd_i        (cmd),
      .state_i      (status.state),
      .frame_i      (frame),
      .tx_offset_o  (tx_offset_o),
      .rx_phase_o   (rx_phase_o),
      .corr_update_o(corr_update_o),
      .done_o       (run_done),
      .status_o     (track_status),
      .evt_o        (track_evt)
  );

endmodule
