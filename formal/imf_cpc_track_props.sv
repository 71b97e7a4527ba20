// Cascade correction timing properties

module imf_cpc_track_props
  import imf_cpc_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    frame_i,
    input logic [   CpcCodesW-1:0] tx_offset_o,
    input logic [CpcRxPhasesW-1:0] rx_phase_o,
    input logic                    corr_update_o
);

  // History of the last three edges
  // The history has no reset, so that the properties also hold while rst_ni
  // is low. The filled bits start at zero and keep the checks off until
  // three edges have been seen.
  logic [                 2:0] filled_q = '0;
  logic [                 2:0] low_q;
  logic                        frame_prev_q;
  logic [   CpcCodesW-1:0]     codes_prev_q;
  logic [CpcRxPhasesW-1:0]     phases_prev_q;
  logic                        settled;
  logic                        frame_acted;
  logic                        cleared;

  // Keep the reset level, the frame start and the corrections
  always_ff @(posedge clk_i) begin
    filled_q      <= {filled_q[1:0], 1'b1};
    low_q         <= {low_q[1:0], !rst_ni};
    frame_prev_q  <= frame_i;
    codes_prev_q  <= tx_offset_o;
    phases_prev_q <= rx_phase_o;
  end

  assign settled = filled_q[2];
  assign frame_acted = frame_prev_q && !low_q[0];
  assign cleared = (tx_offset_o == '0) && (rx_phase_o == '0) && !corr_update_o && low_q[2];

  // Change the corrections only after an acting frame start or by the clear
  TrackCodesAtFrame_A :
  assert property (@(posedge clk_i) !settled || frame_acted || cleared
                   || tx_offset_o == codes_prev_q);
  TrackPhasesAtFrame_A :
  assert property (@(posedge clk_i) !settled || frame_acted || cleared
                   || rx_phase_o == phases_prev_q);
  TrackUpdateAtFrame_A :
  assert property (@(posedge clk_i) !settled || !corr_update_o || frame_acted);

  // Clear the corrections from the third edge after rst_ni is seen low
  TrackClearedAfterReset_A :
  assert property (@(posedge clk_i) !settled || !low_q[2]
                   || (tx_offset_o == '0 && rx_phase_o == '0 && !corr_update_o));

  // Restate the timing as sequences for simulation
`ifndef FORMAL
  TrackCodesChange_S :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !frame_i |=> $stable(
      tx_offset_o
  ) && $stable(
      rx_phase_o
  ) && !corr_update_o);
`endif

endmodule
