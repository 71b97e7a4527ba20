// Known outputs after reset

module imf_gate_xcheck
  import imf_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [    ModW-1:0] div_mod_o,
    input logic                chirp_start_o,
    input logic                frame_start_o,
    input logic [   NumTx-1:0] tx_en_o,
    input logic                adc_valid_o,
    input logic [  PcodeW-1:0] tx_phase_o,
    input logic                irq_o,
    input logic                pready_o,
    input logic                pslverr_o,
    input logic [ApbDataW-1:0] prdata_o
);

  // Check every output of the block
  function automatic void check_outputs();
    check_known("div_mod_o", $isunknown(div_mod_o));
    check_known("chirp_start_o", $isunknown(chirp_start_o));
    check_known("frame_start_o", $isunknown(frame_start_o));
    check_known("tx_en_o", $isunknown(tx_en_o));
    check_known("adc_valid_o", $isunknown(adc_valid_o));
    check_known("tx_phase_o", $isunknown(tx_phase_o));
    check_known("irq_o", $isunknown(irq_o));
    check_known("pready_o", $isunknown(pready_o));
    check_known("pslverr_o", $isunknown(pslverr_o));
    check_known("prdata_o", $isunknown(prdata_o));
  endfunction

  `include "imf_gate_xcheck.svh"

endmodule

bind imf_top imf_gate_xcheck u_gate_xcheck (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .div_mod_o    (div_mod_o),
    .chirp_start_o(chirp_start_o),
    .frame_start_o(frame_start_o),
    .tx_en_o      (tx_en_o),
    .adc_valid_o  (adc_valid_o),
    .tx_phase_o   (tx_phase_o),
    .irq_o        (irq_o),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o),
    .prdata_o     (prdata_o)
);
