// Calibration progress properties

module imf_cal_props
  import imf_pkg::*;
#(
    parameter int unsigned EventDelay = MonPipeLat,
    parameter int unsigned DivSteps   = 48,
    parameter int unsigned RootSteps  = 24
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    in_collect,
    input logic                    in_wait_end,
    input logic                    in_drain,
    input logic                    in_divide,
    input logic                    in_root,
    input logic                    in_decide,
    input logic                    in_update,
    input logic [3*EventDelay-1:0] event_line,
    input logic                    square_busy,
    input logic [             5:0] square_steps,
    input logic                    mean_busy,
    input logic [             5:0] mean_steps,
    input logic                    root_busy,
    input logic                    root_done,
    input logic [             4:0] root_steps,
    input logic                    flag_pass_o
);

  // Clocks spent in a state of the pass end, 0 in its first clock
  localparam int unsigned DwellW = 10;

  typedef logic [DwellW-1:0] dwell_t;

  logic   wait_end_q;
  logic   divide_q;
  logic   root_q;
  logic   decide_q;
  logic   same_state;
  dwell_t dwell;
  dwell_t dwell_q;

  assign same_state = (in_wait_end && wait_end_q) || (in_divide && divide_q) || (in_root && root_q);
  assign dwell = same_state ? dwell_q + DwellW'(1) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_end_q <= 1'b0;
      divide_q   <= 1'b0;
      root_q     <= 1'b0;
      decide_q   <= 1'b0;
      dwell_q    <= '0;
    end else begin
      wait_end_q <= in_wait_end;
      divide_q   <= in_divide;
      root_q     <= in_root;
      decide_q   <= in_decide;
      dwell_q    <= dwell;
    end
  end

  // The end of the last ramp leaves the event line after EventDelay clocks
  // Each entry of the line holds start, counted and last end, the last end in its lowest bit.
  CalWaitEndBound_A :
  assert property (@(posedge clk_i) !rst_ni || !in_wait_end || dwell < DwellW'(EventDelay));
  CalWaitEndLine_A :
  assert property (@(posedge clk_i)
      !rst_ni || !in_wait_end || dwell >= DwellW'(EventDelay) || event_line[3*dwell]);

  // Both divisions end after DivSteps clocks
  CalDivideBound_A :
  assert property (@(posedge clk_i) !rst_ni || !in_divide || dwell <= DwellW'(DivSteps));
  // A division left running by an ended pass only finishes sooner
  CalDivideSteps_A :
  assert property (@(posedge clk_i)
      !rst_ni || !in_divide ||
      ((!square_busy || DwellW'(square_steps) + dwell <= DwellW'(DivSteps)) &&
       (!mean_busy || DwellW'(mean_steps) + dwell <= DwellW'(DivSteps))));
  CalDivideRange_A :
  assert property (@(posedge clk_i)
      !rst_ni || ((!square_busy || square_steps <= 6'(DivSteps)) &&
                  (!mean_busy || mean_steps <= 6'(DivSteps))));

  // The root ends after RootSteps clocks
  CalRootBound_A :
  assert property (@(posedge clk_i) !rst_ni || !in_root || dwell <= DwellW'(RootSteps));
  CalRootSteps_A :
  assert property (@(posedge clk_i)
      !rst_ni || !in_root || (dwell == DwellW'(RootSteps) ? root_done :
      (root_busy && DwellW'(root_steps) + dwell == DwellW'(RootSteps))));

  // The decision takes one clock
  CalDecideOnce_A :
  assert property (@(posedge clk_i) !rst_ni || !(in_decide && decide_q));

endmodule
