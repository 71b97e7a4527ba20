// Known interference block outputs after reset

module imf_ifm_gate_xcheck
  import imf_ifm_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  out_valid_o,
    input logic                  out_first_o,
    input logic                  out_last_o,
    input logic [      SetW-1:0] out_data_o,
    input logic [NumStreams-1:0] out_mask_o,
    input logic                  out_interfered_o,
    input logic                  out_unrepairable_o,
    input logic                  irq_o,
    input logic                  pready_o,
    input logic                  pslverr_o,
    input logic [  IfmDataW-1:0] prdata_o
);

  // Check every output of the block
  function automatic void check_outputs();
    check_known("out_valid_o", $isunknown(out_valid_o));
    check_known("out_first_o", $isunknown(out_first_o));
    check_known("out_last_o", $isunknown(out_last_o));
    check_known("out_mask_o", $isunknown(out_mask_o));
    check_known("out_interfered_o", $isunknown(out_interfered_o));
    check_known("out_unrepairable_o", $isunknown(out_unrepairable_o));
    check_known("irq_o", $isunknown(irq_o));
    check_known("pready_o", $isunknown(pready_o));
    check_known("pslverr_o", $isunknown(pslverr_o));
    check_known("prdata_o", $isunknown(prdata_o));
    check_known("out_data_o", $isunknown(out_data_o));
  endfunction

  `include "imf_gate_xcheck.svh"

endmodule

bind imf_ifm_top imf_ifm_gate_xcheck u_gate_xcheck (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .out_valid_o       (out_valid_o),
    .out_first_o       (out_first_o),
    .out_last_o        (out_last_o),
    .out_data_o        (out_data_o),
    .out_mask_o        (out_mask_o),
    .out_interfered_o  (out_interfered_o),
    .out_unrepairable_o(out_unrepairable_o),
    .irq_o             (irq_o),
    .pready_o          (pready_o),
    .pslverr_o         (pslverr_o),
    .prdata_o          (prdata_o)
);
