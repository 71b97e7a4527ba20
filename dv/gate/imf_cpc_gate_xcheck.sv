// Known cascade engine outputs after reset

module imf_cpc_gate_xcheck
  import imf_cpc_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    pready_o,
    input logic                    pslverr_o,
    input logic                    corr_update_o,
    input logic                    irq_o,
    input logic [   CpcCodesW-1:0] tx_offset_o,
    input logic [CpcRxPhasesW-1:0] rx_phase_o,
    input logic [    CpcDataW-1:0] prdata_o
);

  // Check every output of the block
  function automatic void check_outputs();
    check_known("pready_o", $isunknown(pready_o));
    check_known("pslverr_o", $isunknown(pslverr_o));
    check_known("corr_update_o", $isunknown(corr_update_o));
    check_known("irq_o", $isunknown(irq_o));
    check_known("tx_offset_o", $isunknown(tx_offset_o));
    check_known("rx_phase_o", $isunknown(rx_phase_o));
    check_known("prdata_o", $isunknown(prdata_o));
  endfunction

  `include "imf_gate_xcheck.svh"

endmodule

bind imf_cpc_top imf_cpc_gate_xcheck u_gate_xcheck (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o),
    .corr_update_o(corr_update_o),
    .irq_o        (irq_o),
    .tx_offset_o  (tx_offset_o),
    .rx_phase_o   (rx_phase_o),
    .prdata_o     (prdata_o)
);
