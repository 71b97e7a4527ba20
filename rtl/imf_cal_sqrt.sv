// Sequential square root

module imf_cal_sqrt #(
    parameter int unsigned RadW = 48
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic [  RadW-1:0] rad_i,
    output logic              busy_o,
    output logic              done_o,
    output logic [RadW/2-1:0] root_o
);

  `include "imf_assert.svh"

  localparam int unsigned RootW = RadW / 2;
  localparam int unsigned RemW = RootW + 1;
  localparam int unsigned TrialW = RootW + 3;
  localparam int unsigned StepW = $clog2(RootW + 1);

  logic [RadW-1:0] rad_q;
  logic [RemW-1:0] rem_q;
  logic [RootW-1:0] root_q;
  logic [StepW-1:0] steps_q;
  logic busy_q;
  logic done_q;
  logic [TrialW-1:0] trial;
  logic [TrialW-1:0] divisor;
  logic [TrialW-1:0] diff;
  logic borrow;

  // Bring down two radicand bits and try root*4+1
  assign trial = {rem_q, rad_q[RadW-1-:2]};
  assign divisor = TrialW'({root_q, 2'b01});
  assign {borrow, diff} = {1'b0, trial} - {1'b0, divisor};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rad_q   <= '0;
      rem_q   <= '0;
      root_q  <= '0;
      steps_q <= '0;
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        rad_q   <= rad_i;
        rem_q   <= '0;
        root_q  <= '0;
        steps_q <= StepW'(RootW);
        busy_q  <= 1'b1;
      end else if (busy_q) begin
        rad_q <= {rad_q[RadW-3:0], 2'b00};
        if (borrow) begin
          rem_q  <= trial[RemW-1:0];
          root_q <= {root_q[RootW-2:0], 1'b0};
        end else begin
          rem_q  <= diff[RemW-1:0];
          root_q <= {root_q[RootW-2:0], 1'b1};
        end
        steps_q <= steps_q - StepW'(1);
        if (steps_q == StepW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // The remainder never exceeds twice the root, so its top bits stay clear
  logic unused_top;
  assign unused_top = ^{trial[TrialW-1:RemW], diff[TrialW-1:RemW]};

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign root_o = root_q;

  `IMF_ASSERT(SqrtStartWhenIdle, start_i |-> !busy_q)

endmodule
