// Sequential divider

module imf_cal_div #(
    parameter int unsigned NumW = 48,
    parameter int unsigned DenW = 24
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            start_i,
    input  logic [NumW-1:0] num_i,
    input  logic [DenW-1:0] den_i,
    output logic            busy_o,
    output logic            done_o,
    output logic [NumW-1:0] quot_o,
    output logic            rem_nonzero_o
);

  `include "imf_assert.svh"

  localparam int unsigned StepW = $clog2(NumW + 1);

  logic [NumW-1:0] quot_q;
  logic [DenW-1:0] rem_q;
  logic [DenW-1:0] den_q;
  logic [StepW-1:0] steps_q;
  logic busy_q;
  logic done_q;
  logic [DenW:0] trial;
  logic [DenW:0] diff;

  // Shift in one numerator bit and try the subtraction
  assign trial = {rem_q, quot_q[NumW-1]};
  assign diff  = trial - {1'b0, den_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quot_q  <= '0;
      rem_q   <= '0;
      den_q   <= '0;
      steps_q <= '0;
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        quot_q  <= num_i;
        rem_q   <= '0;
        den_q   <= den_i;
        steps_q <= StepW'(NumW);
        busy_q  <= 1'b1;
      end else if (busy_q) begin
        if (diff[DenW]) begin
          rem_q  <= trial[DenW-1:0];
          quot_q <= {quot_q[NumW-2:0], 1'b0};
        end else begin
          rem_q  <= diff[DenW-1:0];
          quot_q <= {quot_q[NumW-2:0], 1'b1};
        end
        steps_q <= steps_q - StepW'(1);
        if (steps_q == StepW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign quot_o = quot_q;
  assign rem_nonzero_o = |rem_q;

  `IMF_ASSERT(DivStartWhenIdle, start_i |-> !busy_q)
  `IMF_ASSERT(DivDenNonZero, start_i |-> den_i != '0)

endmodule
