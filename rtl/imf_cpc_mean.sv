// Pivot mean of wrapped phases

module imf_cpc_mean
  import imf_cpc_pkg::*;
#(
    parameter int unsigned TagW = 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic [    CpcPhaseW-1:0] pivot_i,
    input  logic [ CpcPhaseSumW-1:0] sum_i,
    input  logic [CpcMeanCountW-1:0] count_i,
    input  logic [         TagW-1:0] tag_i,
    output logic                     valid_o,
    output logic [    CpcPhaseW-1:0] mean_o,
    output logic                     has_o,
    output logic [         TagW-1:0] tag_o
);

  `include "imf_assert.svh"

  localparam int unsigned MaxCount = CpcRx;
  localparam int unsigned TableSize = 2 ** CpcMeanCountW;
  localparam int unsigned Rows = CpcRecipW;
  localparam int unsigned Levels = 8;
  localparam int unsigned TotalW = CpcRecipFracW + CpcPhaseW;
  localparam logic [TotalW-1:0] Half = TotalW'(1) << (CpcRecipFracW - 1);

  // Reciprocal round(2^24 / k) for k = 1 to 16, zero elsewhere
  function automatic logic [TableSize-1:0][CpcRecipW-1:0] recip_table();
    logic [TableSize-1:0][CpcRecipW-1:0] table_words;
    longint unsigned scale;
    scale = longint'(1) << (CpcRecipFracW + 1);
    table_words = '0;
    for (int k = 1; k <= MaxCount; k++) begin
      table_words[k] = CpcRecipW'((scale + longint'(k)) / (2 * longint'(k)));
    end
    return table_words;
  endfunction

  localparam logic [TableSize-1:0][CpcRecipW-1:0] RecipTable = recip_table();

  typedef logic [Rows-1:0][TotalW-1:0] rows_t;
  typedef logic [1:0][TotalW-1:0] words_t;

  // Reduce the partial products to a sum and a carry word
  // A tree of full adders keeps the depth at a few adder levels. The
  // product is formed modulo 2^TotalW, which holds every bit the mean uses.
  function automatic words_t carry_save(input rows_t rows);
    rows_t current;
    rows_t next;
    int unsigned count;
    int unsigned kept;
    current = rows;
    count   = Rows;
    for (int level = 0; level < Levels; level++) begin
      next = '0;
      kept = 0;
      for (int i = 0; i + 2 < Rows; i += 3) begin
        if (i + 2 < count) begin
          next[kept] = current[i] ^ current[i+1] ^ current[i+2];
          next[kept+1] = ((current[i] & current[i+1]) | (current[i] & current[i+2])
                         | (current[i+1] & current[i+2])) << 1;
          kept += 2;
        end
      end
      for (int i = 0; i < Rows; i++) begin
        if (i >= count - count % 3 && i < count) begin
          next[kept] = current[i];
          kept += 1;
        end
      end
      if (count > 2) begin
        current = next;
        count   = kept;
      end
    end
    return {current[1], current[0]};
  endfunction

  // Check that the tree ends in two words
  function automatic int unsigned tree_rows();
    int unsigned count;
    count = Rows;
    for (int level = 0; level < Levels; level++) begin
      if (count > 2) count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  if (tree_rows() > 2) begin : g_tree_check
    $error("imf_cpc_mean: the carry-save tree needs more levels");
  end

  // Stage registers
  logic                           look_valid_q;
  logic        [   CpcPhaseW-1:0] look_pivot_q;
  logic signed [CpcPhaseSumW-1:0] look_sum_q;
  logic        [   CpcRecipW-1:0] look_recip_q;
  logic                           look_has_q;
  logic        [        TagW-1:0] look_tag_q;

  logic                           prod_valid_q;
  logic        [   CpcPhaseW-1:0] prod_pivot_q;
  words_t                         prod_words_q;
  logic                           prod_has_q;
  logic        [        TagW-1:0] prod_tag_q;

  logic                           scale_valid_q;
  logic        [   CpcPhaseW-1:0] scale_pivot_q;
  logic        [   CpcPhaseW-1:0] scale_offset_q;
  logic                           scale_has_q;
  logic        [        TagW-1:0] scale_tag_q;

  logic                           out_valid_q;
  logic        [   CpcPhaseW-1:0] out_mean_q;
  logic                           out_has_q;
  logic        [        TagW-1:0] out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q  <= 1'b0;
      prod_valid_q  <= 1'b0;
      scale_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      look_valid_q  <= valid_i;
      prod_valid_q  <= look_valid_q;
      scale_valid_q <= prod_valid_q;
      out_valid_q   <= scale_valid_q;
    end
  end

  // Look up the reciprocal of the count
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      look_pivot_q <= pivot_i;
      look_sum_q   <= signed'(sum_i);
      look_recip_q <= RecipTable[count_i];
      look_has_q   <= count_i != '0;
      look_tag_q   <= tag_i;
    end
  end

  // Multiply the sum by the reciprocal into a sum and a carry word
  rows_t partial;

  always_comb begin
    for (int b = 0; b < Rows; b++) begin
      partial[b] = (TotalW'(look_sum_q) << b) & {TotalW{look_recip_q[b]}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (look_valid_q) begin
      prod_pivot_q <= look_pivot_q;
      prod_words_q <= carry_save(partial);
      prod_has_q   <= look_has_q;
      prod_tag_q   <= look_tag_q;
    end
  end

  // Add the words and round to the phase LSB
  // Only the bits up to the top of the phase are formed, because the mean is
  // kept modulo one turn.
  logic [TotalW-1:0] scaled;

  assign scaled = prod_words_q[0] + prod_words_q[1] + Half;

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      scale_pivot_q  <= prod_pivot_q;
      scale_offset_q <= scaled[TotalW-1:CpcRecipFracW];
      scale_has_q    <= prod_has_q;
      scale_tag_q    <= prod_tag_q;
    end
  end

  // Add the pivot
  always_ff @(posedge clk_i) begin
    if (scale_valid_q) begin
      out_mean_q <= scale_has_q ? scale_pivot_q + scale_offset_q : '0;
      out_has_q  <= scale_has_q;
      out_tag_q  <= scale_tag_q;
    end
  end

  logic unused_fraction;
  assign unused_fraction = ^scaled[CpcRecipFracW-1:0];

  assign valid_o = out_valid_q;
  assign mean_o = out_mean_q;
  assign has_o = out_has_q;
  assign tag_o = out_tag_q;

  // Assertions
  `IMF_ASSERT(CountInRange, valid_i |-> count_i <= CpcMeanCountW'(MaxCount))
  `IMF_ASSERT_KNOWN(ValidKnown, valid_o)
  `IMF_ASSERT(OutputKnown, valid_o |-> !$isunknown({mean_o, has_o}))

endmodule
