// Interference controller proof harness

module imf_ifm_ctrl_fv
  import imf_ifm_pkg::*;
#(
    parameter int unsigned Slots  = 4,
    parameter int unsigned Depth  = 2,
    parameter int unsigned Period = 4
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    rx_valid_i,
    input logic                    rx_first_i,
    input logic                    rx_last_i,
    input logic         [SetW-1:0] rx_data_i,
    input imf_ifm_cfg_t            cfg_i
);

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  StartInReset_M :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The properties come in through the binds of imf_ifm_ctrl
  imf_ifm_ctrl #(
      .DelaySets (Slots),
      .QueueDepth(Depth),
      .SetPeriod (Period)
  ) u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rx_valid_i       (rx_valid_i),
      .rx_first_i       (rx_first_i),
      .rx_last_i        (rx_last_i),
      .rx_data_i        (rx_data_i),
      .cfg_i            (cfg_i),
      .ref_clear_taken_o(),
      .overrun_o        (),
      .framing_o        (),
      .status_o         (),
      .beat_o           (),
      .op_o             (),
      .ram_req_o        (),
      .ram_we_o         (),
      .ram_addr_o       (),
      .ram_wdata_o      ()
  );

endmodule
