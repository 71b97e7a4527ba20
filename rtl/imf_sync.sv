// Synchronizer

module imf_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  `include "imf_assert.svh"

  logic [Stages-1:0] sync_q;

  // Check the chain length
  if (Stages < 1) begin : g_bad_stages
    $fatal(1, "imf_sync: Stages must be at least 1");
  end

  // Shift the input through the chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= Stages'({sync_q, d_i});
    end
  end

  assign q_o = sync_q[Stages-1];

  `IMF_ASSERT_KNOWN(SyncOutKnown_A, q_o)

endmodule
