// Wrapped phase lists and row residuals

module imf_cpc_list
  import imf_cpc_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     valid_i,
    input  logic                     in_i,
    input  logic [    CpcPhaseW-1:0] x_i,
    input  logic [    CpcPhaseW-1:0] y_i,
    input  logic [    CpcRxIdxW-1:0] bank_i,
    input  logic [    CpcRxIdxW-1:0] rx_i,
    output logic                     busy_o,
    input  logic [    CpcRxIdxW-1:0] mean_bank_i,
    output logic [    CpcPhaseW-1:0] pivot_o,
    output logic [ CpcPhaseSumW-1:0] sum_o,
    output logic [CpcMeanCountW-1:0] count_o,
    input  logic                     resid_start_i,
    input  logic                     resid_feed_i,
    input  logic [    CpcRxIdxW-1:0] resid_rx_i,
    input  logic [    CpcPhaseW-1:0] resid_mean_i,
    output logic                     resid_busy_o,
    output logic [    CpcPhaseW-1:0] max_resid_o
);

  `include "imf_assert.svh"

  // Form the difference
  logic                 diff_valid_q;
  logic                 diff_in_q;
  logic [CpcPhaseW-1:0] diff_value_q;
  logic [CpcRxIdxW-1:0] diff_bank_q;
  logic [CpcRxIdxW-1:0] diff_rx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
    end else begin
      diff_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      diff_in_q    <= in_i;
      diff_value_q <= x_i - y_i;
      diff_bank_q  <= bank_i;
      diff_rx_q    <= rx_i;
    end
  end

  // Take the first member as pivot, wrap the others around it
  logic [    CpcRx-1:0][    CpcPhaseW-1:0] pivot_q;
  logic [    CpcRx-1:0][ CpcPhaseSumW-1:0] sum_q;
  logic [    CpcRx-1:0][CpcMeanCountW-1:0] count_q;
  logic                                    diff_first;
  logic                                    wrap_valid_q;
  logic [CpcPhaseW-1:0]                    wrap_value_q;
  logic [CpcRxIdxW-1:0]                    wrap_bank_q;

  assign diff_first = count_q[diff_bank_q] == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      wrap_valid_q <= 1'b0;
    end else begin
      wrap_valid_q <= diff_valid_q && diff_in_q;
      if (clear_i) begin
        count_q <= '0;
      end else if (diff_valid_q && diff_in_q) begin
        count_q[diff_bank_q] <= count_q[diff_bank_q] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (diff_valid_q && diff_in_q) begin
      if (diff_first) begin
        pivot_q[diff_bank_q] <= diff_value_q;
        wrap_value_q <= '0;
      end else begin
        wrap_value_q <= diff_value_q - pivot_q[diff_bank_q];
      end
      wrap_bank_q <= diff_bank_q;
    end
  end

  // Add the wrapped difference to its sum
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      sum_q <= '0;
    end else if (wrap_valid_q) begin
      sum_q[wrap_bank_q] <= sum_q[wrap_bank_q] + CpcPhaseSumW'(signed'(wrap_value_q));
    end
  end

  // Keep the row for its residuals
  logic [CpcRx-1:0][CpcPhaseW-1:0] row_value_q;
  logic [CpcRx-1:0]                row_in_q;

  always_ff @(posedge clk_i) begin
    if (diff_valid_q) begin
      row_value_q[diff_rx_q] <= diff_value_q;
      row_in_q[diff_rx_q]    <= diff_in_q;
    end
  end

  // Residuals of the row against its mean
  logic                 resid_diff_valid_q;
  logic [CpcPhaseW-1:0] resid_diff_q;
  logic                 resid_abs_valid_q;
  logic [CpcPhaseW-1:0] resid_abs_q;
  logic [CpcPhaseW-1:0] max_resid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resid_diff_valid_q <= 1'b0;
      resid_abs_valid_q  <= 1'b0;
      max_resid_q        <= '0;
    end else begin
      resid_diff_valid_q <= resid_feed_i && row_in_q[resid_rx_i];
      resid_abs_valid_q  <= resid_diff_valid_q;
      if (resid_start_i) begin
        max_resid_q <= '0;
      end else if (resid_abs_valid_q && resid_abs_q > max_resid_q) begin
        max_resid_q <= resid_abs_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (resid_feed_i) begin
      resid_diff_q <= row_value_q[resid_rx_i] - resid_mean_i;
    end
    if (resid_diff_valid_q) begin
      resid_abs_q <= resid_diff_q[CpcPhaseW-1] ? -resid_diff_q : resid_diff_q;
    end
  end

  assign busy_o       = diff_valid_q || wrap_valid_q;
  assign pivot_o      = pivot_q[mean_bank_i];
  assign sum_o        = sum_q[mean_bank_i];
  assign count_o      = count_q[mean_bank_i];
  assign resid_busy_o = resid_diff_valid_q || resid_abs_valid_q;
  assign max_resid_o  = max_resid_q;

  // Assertions
  `IMF_ASSERT(CountFits, wrap_valid_q |-> count_q[wrap_bank_q] <= CpcMeanCountW'(CpcRx))
  `IMF_ASSERT(NoClearInFlight, clear_i |-> !diff_valid_q && !wrap_valid_q)
  `IMF_ASSERT_KNOWN(BusyKnown, busy_o)

endmodule
