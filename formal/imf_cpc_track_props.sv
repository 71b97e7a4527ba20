// Cascade correction timing properties

module imf_cpc_track_props
  import imf_cpc_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    frame_start_i,
    input logic [   CpcCodesW-1:0] tx_offset_o,
    input logic [CpcRxPhasesW-1:0] rx_phase_o,
    input logic                    corr_update_o
);

  logic                    frame_prev_q;
  logic [   CpcCodesW-1:0] codes_prev_q;
  logic [CpcRxPhasesW-1:0] phases_prev_q;

  // Keep the frame start and the corrections of the previous clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_prev_q  <= 1'b0;
      codes_prev_q  <= '0;
      phases_prev_q <= '0;
    end else begin
      frame_prev_q  <= frame_start_i;
      codes_prev_q  <= tx_offset_o;
      phases_prev_q <= rx_phase_o;
    end
  end

  // Change the corrections only after an edge with frame_start_i high
  TrackCodesAtFrame_A :
  assert property (@(posedge clk_i) !rst_ni || frame_prev_q || tx_offset_o == codes_prev_q);
  TrackPhasesAtFrame_A :
  assert property (@(posedge clk_i) !rst_ni || frame_prev_q || rx_phase_o == phases_prev_q);
  TrackUpdateAtFrame_A :
  assert property (@(posedge clk_i) !rst_ni || !corr_update_o || frame_prev_q);

  // Restate the timing as sequences for simulation
`ifndef FORMAL
  TrackCodesChange_S :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !frame_start_i |=> $stable(
      tx_offset_o
  ) && $stable(
      rx_phase_o
  ) && !corr_update_o);
`endif

endmodule
