// Complex sum normalizer

module imf_cpc_norm
  import imf_cpc_pkg::*;
#(
    parameter int unsigned TagW = 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                valid_i,
    input  logic [ CpcSumW-1:0] i_i,
    input  logic [ CpcSumW-1:0] q_i,
    input  logic [    TagW-1:0] tag_i,
    output logic                valid_o,
    output logic [CpcNormW-1:0] i_o,
    output logic [CpcNormW-1:0] q_o,
    output logic [ CpcExpW-1:0] exp_o,
    output logic [    TagW-1:0] tag_o
);

  `include "imf_assert.svh"

  localparam int unsigned Changes = CpcExpMax;

  // Leading sign detect
  logic [Changes-1:0] sign_changes;
  logic [CpcExpW-1:0] exp_d;

  always_comb begin
    for (int j = 0; j < Changes; j++) begin
      sign_changes[j] = (i_i[CpcNormW+j] ^ i_i[CpcNormW-1+j])
                      | (q_i[CpcNormW+j] ^ q_i[CpcNormW-1+j]);
    end
  end

  always_comb begin
    exp_d = '0;
    for (int j = 0; j < Changes; j++) begin
      if (sign_changes[j]) begin
        exp_d = CpcExpW'(j + 1);
      end
    end
  end

  // Stage registers
  logic                       detect_valid_q;
  logic signed [ CpcSumW-1:0] detect_i_q;
  logic signed [ CpcSumW-1:0] detect_q_q;
  logic        [ CpcExpW-1:0] detect_exp_q;
  logic        [    TagW-1:0] detect_tag_q;

  logic                       shift_valid_q;
  logic        [CpcNormW-1:0] shift_i_q;
  logic        [CpcNormW-1:0] shift_q_q;
  logic        [ CpcExpW-1:0] shift_exp_q;
  logic        [    TagW-1:0] shift_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_valid_q <= 1'b0;
      shift_valid_q  <= 1'b0;
    end else begin
      detect_valid_q <= valid_i;
      shift_valid_q  <= detect_valid_q;
    end
  end

  // Capture the words and their exponent
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      detect_i_q   <= signed'(i_i);
      detect_q_q   <= signed'(q_i);
      detect_exp_q <= exp_d;
      detect_tag_q <= tag_i;
    end
  end

  // Shift both words right by the exponent
  logic signed [CpcSumW-1:0] shifted_i;
  logic signed [CpcSumW-1:0] shifted_q;

  assign shifted_i = detect_i_q >>> detect_exp_q;
  assign shifted_q = detect_q_q >>> detect_exp_q;

  always_ff @(posedge clk_i) begin
    if (detect_valid_q) begin
      shift_i_q   <= shifted_i[CpcNormW-1:0];
      shift_q_q   <= shifted_q[CpcNormW-1:0];
      shift_exp_q <= detect_exp_q;
      shift_tag_q <= detect_tag_q;
    end
  end

  assign valid_o = shift_valid_q;
  assign i_o     = shift_i_q;
  assign q_o     = shift_q_q;
  assign exp_o   = shift_exp_q;
  assign tag_o   = shift_tag_q;

  // Assertions
  // The dropped bits must all repeat the sign of the kept word.
  `IMF_ASSERT(ExpInRange, detect_valid_q |-> detect_exp_q <= CpcExpW'(CpcExpMax))
  `IMF_ASSERT(
      IFits,
      detect_valid_q |-> &shifted_i[CpcSumW-1:CpcNormW-1] || !(|shifted_i[CpcSumW-1:CpcNormW-1]))
  `IMF_ASSERT(
      QFits,
      detect_valid_q |-> &shifted_q[CpcSumW-1:CpcNormW-1] || !(|shifted_q[CpcSumW-1:CpcNormW-1]))
  `IMF_ASSERT_KNOWN(ValidKnown, valid_o)

endmodule
