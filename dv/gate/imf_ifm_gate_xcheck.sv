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

  localparam int unsigned ReportLimit = 8;

  int unsigned releases = 0;
  longint unsigned clocks = 0;
  longint unsigned since_release = 0;
  int unsigned unknowns = 0;

  // Count the reset releases
  always @(posedge rst_ni) begin
    releases++;
    since_release = 0;
  end

  // Check every output at each rising edge after a release
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && releases > 0) begin
      clocks++;
      since_release++;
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
    end
  end

  function automatic void check_known(string name, logic unknown);
    if (unknown !== 1'b0) begin
      unknowns++;
      if (unknowns <= ReportLimit)
        $error(
            "XCHECK %s unknown at %0t, clock %0d after release %0d",
            name,
            $time,
            since_release,
            releases
        );
    end
  endfunction

  final $display("XCHECK releases %0d clocks %0d unknown %0d", releases, clocks, unknowns);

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
