// Unknown-state check of a netlist run

// The including module defines check_outputs(), which calls check_known()
// once for each output it watches.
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

// Check the outputs at each rising edge after a release
always @(posedge clk_i) begin
  if (rst_ni === 1'b1 && releases > 0) begin
    clocks++;
    since_release++;
    check_outputs();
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
