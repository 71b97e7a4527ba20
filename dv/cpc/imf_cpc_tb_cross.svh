// Crossing outputs at edges and in reset
//
// The including bench names the engine's outputs tx_offset, rx_phase and
// corr_update, and provides clk, tb_error and edge_count. It calls
// cross_reset_fall() when the engine's reset falls and cross_reset_edge() at
// every rising edge in that reset.

localparam int unsigned CrossBound = 5;

realtime                 cross_rise = -1.0;
logic [   CpcCodesW-1:0] cross_tx_q;
logic [CpcRxPhasesW-1:0] cross_rx_q;
logic                    cross_update_q;
logic [   CpcCodesW-1:0] cross_old_tx;
logic [CpcRxPhasesW-1:0] cross_old_rx;
logic                    cross_old_update;
int unsigned             cross_reset_edges = 0;
longint                  cross_changes = 0;
longint                  cross_reset_checks = 0;

always @(posedge clk) cross_rise = $realtime;

// Fail a change between rising edges
// Changes at time 0 and from unknown values are the power-up settling of the
// outputs and are not judged.
always @(tx_offset or rx_phase or corr_update) begin
  if ($realtime > 0.0 && !$isunknown({cross_tx_q, cross_rx_q, cross_update_q})) begin
    cross_changes++;
    if ($realtime != cross_rise)
      tb_error($sformatf(
               "crossing outputs changed at %0.3f ns, between rising edges (last edge at %0.3f ns)",
               $realtime, cross_rise));
  end
  cross_tx_q = tx_offset;
  cross_rx_q = rx_phase;
  cross_update_q = corr_update;
end

// Keep the values shown when the engine's reset falls
function automatic void cross_reset_fall();
  cross_old_tx = tx_offset;
  cross_old_rx = rx_phase;
  cross_old_update = corr_update;
  cross_reset_edges = 0;
endfunction

// Old or zero before the bound, zero from the bound on
function automatic void cross_reset_edge();
  cross_reset_edges++;
  cross_reset_checks++;
  if (cross_reset_edges < CrossBound) begin
    if (tx_offset !== '0 && tx_offset !== cross_old_tx)
      tb_error($sformatf("reset edge %0d: tx_offset_o %032h, neither %032h from before the reset nor zero",
                         cross_reset_edges, tx_offset, cross_old_tx));
    if (rx_phase !== '0 && rx_phase !== cross_old_rx)
      tb_error($sformatf("reset edge %0d: rx_phase_o neither its value from before the reset nor zero",
                         cross_reset_edges));
    if (corr_update !== 1'b0 && corr_update !== cross_old_update)
      tb_error($sformatf("reset edge %0d: corr_update_o %b, neither %b from before the reset nor low",
                         cross_reset_edges, corr_update, cross_old_update));
  end else begin
    if (tx_offset !== '0)
      tb_error($sformatf("reset edge %0d: tx_offset_o %032h, not zero by edge %0d", cross_reset_edges,
                         tx_offset, CrossBound));
    if (rx_phase !== '0)
      tb_error($sformatf("reset edge %0d: rx_phase_o not zero by edge %0d", cross_reset_edges,
                         CrossBound));
    if (corr_update !== 1'b0)
      tb_error($sformatf("reset edge %0d: corr_update_o %b, not low by edge %0d", cross_reset_edges,
                         corr_update, CrossBound));
  end
endfunction
