// Reset level synchronizer

module imf_sync_reset #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic reset_o
);

  `include "imf_assert.svh"

  logic [Stages-1:0] level_q;

  // Check the chain length
  if (Stages < 1) begin : g_bad_stages
    $fatal(1, "imf_sync_reset: Stages must be at least 1");
  end

  // Shift the reset level through the chain
  // The flops have no reset and sample rst_ni as data, so the output changes
  // only at a clock edge and a single resolved flop decides it.
  always_ff @(posedge clk_i) begin
    level_q <= Stages'({level_q, rst_ni});
  end

  assign reset_o = !level_q[Stages-1];

  `IMF_ASSERT_KNOWN(ResetKnown_A, reset_o)

endmodule
