// Cascade matrix flush and solve read properties

module imf_cpc_flush_props
  import imf_cpc_pkg::*;
#(
    parameter int unsigned BeatCtlW = CpcBeatW + 3,
    parameter int unsigned StepW    = 6
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input imf_cpc_meas_t                   meas_i,
    input imf_cpc_mat_req_t                mat_req_i,
    input logic             [BeatCtlW-1:0] beat_q,
    input logic             [BeatCtlW-1:0] mul_ctl_q,
    input logic             [BeatCtlW-1:0] prod_ctl_q,
    input logic             [BeatCtlW-1:0] low_ctl_q,
    input logic                            bank_done_q,
    input logic                            win_closing_q,
    input logic                            flush_busy_q,
    input logic             [   StepW-1:0] step_q,
    input logic                            rd_valid_q,
    input logic                            add_valid_q,
    input logic                            wr_valid_q,
    input logic                            ram_req,
    input logic                            ram_we,
    input logic             [CpcChanW-1:0] ram_addr
);

  // Clocks from a last measured set to the first flush step and past the last
  localparam int unsigned BankClocks = CpcLaneStreams + 4;
  localparam int unsigned FlushStart = BankClocks + 1;
  localparam int unsigned FlushSteps = 2 * CpcRx + 2;
  localparam int unsigned FlushEnd = FlushStart + FlushSteps;

  // Clocks counted after a last measured set, enough to see a flush end
  localparam int unsigned SinceMax = 4 * CpcFlushLat;
  localparam int unsigned SinceW = $clog2(SinceMax + 1);
  localparam int unsigned GapW = $clog2(CpcSetPeriod + 1);

  localparam int unsigned ValidBit = BeatCtlW - 1;
  localparam int unsigned LastBit = CpcBeatW;

  logic [  GapW-1:0] since_meas_q;
  logic [SinceW-1:0] since_last_q;
  logic              last_closing_q;
  logic              flush_use;

  // Count the clocks since the last set and since the last measured set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_meas_q   <= GapW'(CpcSetPeriod);
      since_last_q   <= SinceW'(SinceMax);
      last_closing_q <= 1'b0;
    end else begin
      if (meas_i.valid) begin
        since_meas_q <= GapW'(1);
      end else if (since_meas_q != GapW'(CpcSetPeriod)) begin
        since_meas_q <= since_meas_q + GapW'(1);
      end
      if (meas_i.valid && meas_i.last) begin
        since_last_q   <= SinceW'(1);
        last_closing_q <= meas_i.closing;
      end else if (since_last_q != SinceW'(SinceMax)) begin
        since_last_q <= since_last_q + SinceW'(1);
      end
    end
  end

  assign flush_use = flush_busy_q || rd_valid_q || add_valid_q || wr_valid_q;

  // Take the stream of the controller and the reads of the solve
  // The controller spaces sets by the set period and, with a len of 64 or
  // more, last sets by 512 clocks or more. The solve reads only after its
  // start, which comes CpcFlushLat + 1 clocks after the closing last set.
  FlushMeasSpacing_M :
  assume property (@(posedge clk_i)
      !rst_ni || !meas_i.valid || since_meas_q == GapW'(CpcSetPeriod));
  FlushLastSpacing_M :
  assume property (@(posedge clk_i)
      !rst_ni || !(meas_i.valid && meas_i.last) || since_last_q == SinceW'(SinceMax));
  FlushSolveAfterClosing_M :
  assume property (@(posedge clk_i)
      !rst_ni || !mat_req_i.req || (last_closing_q && since_last_q > SinceW'(CpcFlushLat)));

  // Keep the flush and the solve off the matrix port at the same time
  FlushNoSolveRead_A :
  assert property (@(posedge clk_i) !rst_ni || !(mat_req_i.req && flush_use));

  // Serve every solve read at its address
  FlushSolveServed_A :
  assert property (@(posedge clk_i)
      !rst_ni || !mat_req_i.req || (ram_req && !ram_we && ram_addr == mat_req_i.addr));

  // Flush only after a measured window, within its time
  FlushAfterMeasured_A :
  assert property (@(posedge clk_i)
      !rst_ni || !flush_use || (!last_closing_q && since_last_q <= SinceW'(FlushEnd)));

  // Restate the order as sequences for simulation
`ifndef FORMAL
  FlushQuietAfterMeasured_S :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      meas_i.valid && meas_i.last && !meas_i.closing |=> !mat_req_i.req [* FlushEnd] ##1 !flush_use);
`endif

  // Place the last set in the pipeline, so that the induction closes
  FlushBeatLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || !beat_q[ValidBit] ||
      (since_meas_q == GapW'(beat_q[CpcBeatW-1:0]) + GapW'(1) &&
       (!beat_q[LastBit] || since_last_q == SinceW'(beat_q[CpcBeatW-1:0]) + SinceW'(1))));
  FlushMulLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(mul_ctl_q[ValidBit] && mul_ctl_q[LastBit]) ||
      since_last_q == SinceW'(mul_ctl_q[CpcBeatW-1:0]) + SinceW'(2));
  FlushProdLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(prod_ctl_q[ValidBit] && prod_ctl_q[LastBit]) ||
      since_last_q == SinceW'(prod_ctl_q[CpcBeatW-1:0]) + SinceW'(3));
  FlushLowLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(low_ctl_q[ValidBit] && low_ctl_q[LastBit]) ||
      since_last_q == SinceW'(low_ctl_q[CpcBeatW-1:0]) + SinceW'(4));
  FlushBankLemma_A :
  assert property (@(posedge clk_i) !rst_ni || !bank_done_q || since_last_q == SinceW'(BankClocks));
  FlushStepLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || !flush_busy_q ||
      (since_last_q == SinceW'(step_q) + SinceW'(FlushStart) && step_q < StepW'(FlushSteps)));
  FlushUseLemma_A :
  assert property (@(posedge clk_i) !rst_ni || !flush_use || flush_busy_q);
  FlushClosingLemma_A :
  assert property (@(posedge clk_i) !rst_ni || win_closing_q == last_closing_q);

endmodule
