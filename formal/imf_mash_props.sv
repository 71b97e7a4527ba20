// Modulator properties

module imf_mash_props
  import imf_pkg::*;
#(
    parameter int unsigned NoiseW = 4,
    parameter int unsigned FillW  = 3
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               pfd_stb_i,
    input imf_fcw_t                           fcw_i,
    input logic        [  ModW-1:0]           div_mod_o,
    input logic                               flag_range_o,
    input logic        [ FillW-1:0]           fill_cnt_q,
    input logic        [StartW-1:0]           in_q,
    input logic        [ FracW-1:0]           acc1_q,
    input logic        [ FracW-1:0]           acc2_q,
    input logic        [ FracW-1:0]           acc3_q,
    input logic        [       2:0]           carry1_q,
    input logic        [       2:0]           carry2_q,
    input logic        [       2:0]           carry3_q,
    input logic        [       2:0][IntW-1:0] int_part_q,
    input logic                               dither,
    input logic signed [NoiseW-1:0]           noise
);

  // Edge of the first lead FCW, and the input before it
  localparam int unsigned InEdge = RampLat + PdLat + 1;
  localparam logic [StartW-1:0] InReset = {ParkReset[StartW-1:FracW], {FracW{1'b0}}};
  localparam int unsigned InvW = 40;
  localparam int unsigned EdgeW = 3;
  localparam int unsigned HistD = 4;
  localparam logic signed [NoiseW-1:0] NoiseMin = -3;
  localparam logic signed [NoiseW-1:0] NoiseMax = 4;

  typedef logic signed [InvW-1:0] inv_t;
  typedef logic [FracW:0] sum_t;

  logic                                 run_q;
  logic                                 run2_q;
  logic                                 stb1_q;
  logic                                 stb2_q;
  logic                                 slot0;
  logic        [ EdgeW-1:0]             edges_q;
  logic        [StartW-1:0]             u_now;
  logic        [  InEdge:0][StartW-1:0] u_q;
  logic        [ HistD-1:0]             d_q;
  logic        [ HistD-1:0][ FracW-1:0] a1_q;
  logic        [ HistD-1:0][ FracW-1:0] a2_q;
  logic        [ HistD-1:0][ FracW-1:0] a3_q;
  logic        [ HistD-2:0]             c1_q;
  logic        [ HistD-2:0]             c2_q;
  logic        [ HistD-2:0]             c3_q;
  logic                                 flag_q;
  logic signed [NoiseW-1:0]             y;
  inv_t                                 carry1_part;
  inv_t                                 carry2_part;
  inv_t                                 carry3_part;
  inv_t                                 frac_l;
  inv_t                                 d_diff;
  inv_t                                 a1d_diff;
  inv_t                                 a2_diff2;
  inv_t                                 a3_diff3;
  inv_t                                 inv_lhs;
  inv_t                                 inv_rhs;

  assign slot0 = stb1_q;

  // Lead edges 0 to 3 keep the reset input
  assign u_now = (edges_q >= EdgeW'(InEdge)) ? fcw_i[FcwW-1:SubW] : InReset;

  // Histories shifted at each PFD edge
  // After edge n, u_q[j] is u[n-4-j], d_q[j] is d[n-6-j], a1_q[j] and c1_q[j]
  // are a1 and c1 of sample n-6-j, a2 and c2 of n-7-j, a3 and c3 of n-8-j.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      run2_q  <= 1'b0;
      stb1_q  <= 1'b0;
      stb2_q  <= 1'b0;
      flag_q  <= 1'b0;
      edges_q <= '0;
      u_q     <= {(InEdge + 1) {InReset}};
      d_q     <= '0;
      a1_q    <= '0;
      a2_q    <= '0;
      a3_q    <= '0;
      c1_q    <= '0;
      c2_q    <= '0;
      c3_q    <= '0;
    end else begin
      run_q  <= 1'b1;
      run2_q <= run_q;
      stb1_q <= pfd_stb_i;
      stb2_q <= stb1_q;
      if (slot0) begin
        flag_q <= flag_range_o;
      end
      if (pfd_stb_i) begin
        if (edges_q != '1) begin
          edges_q <= edges_q + EdgeW'(1);
        end
        u_q  <= {u_q[InEdge-1:0], u_now};
        d_q  <= {d_q[HistD-2:0], dither};
        a1_q <= {a1_q[HistD-2:0], acc1_q};
        a2_q <= {a2_q[HistD-2:0], acc2_q};
        a3_q <= {a3_q[HistD-2:0], acc3_q};
        c1_q <= {c1_q[HistD-3:0], carry1_q[0]};
        c2_q <= {c2_q[HistD-3:0], carry2_q[0]};
        c3_q <= {c3_q[HistD-3:0], carry3_q[0]};
      end
    end
  end

  // Noise of sample L from the carry lines, aligned as after edge L+7
  assign y = NoiseW'(carry1_q[2]) + NoiseW'(carry2_q[1]) - NoiseW'(carry2_q[2]) +
      NoiseW'(carry3_q[0]) - NoiseW'({carry3_q[1], 1'b0}) + NoiseW'(carry3_q[2]);

  // Terms of sample L = n-8 after edge n, from the histories alone
  always_comb begin
    carry1_part = inv_t'(c1_q[2]) <<< FracW;
    carry2_part = (inv_t'(c2_q[1]) - inv_t'(c2_q[2])) <<< FracW;
    carry3_part = (inv_t'(c3_q[0]) - 2 * inv_t'(c3_q[1]) + inv_t'(c3_q[2])) <<< FracW;
    frac_l = inv_t'(u_q[InEdge][FracW-1:0]);
    d_diff = inv_t'(d_q[2]) - inv_t'(d_q[3]);
    a1d_diff = inv_t'(a1_q[2]) + inv_t'(d_q[2]) - inv_t'(a1_q[3]) - inv_t'(d_q[3]);
    a2_diff2 = inv_t'(a2_q[1]) - 2 * inv_t'(a2_q[2]) + inv_t'(a2_q[3]);
    a3_diff3 = inv_t'(a3_q[0]) - 3 * inv_t'(a3_q[1]) + 3 * inv_t'(a3_q[2]) - inv_t'(a3_q[3]);
    inv_lhs = inv_t'(div_mod_o) <<< FracW;
    inv_rhs = inv_t'(u_q[InEdge]) + d_diff - a3_diff3;
  end

  // Strobe one clock in three, from the third clock after reset
  StbSpacing_M :
  assume property (@(posedge clk_i) !rst_ni || !pfd_stb_i || (!stb1_q && !stb2_q));
  StbEveryThird_M :
  assume property (@(posedge clk_i) !rst_ni || !run2_q || pfd_stb_i || stb1_q || stb2_q);

  // The input register takes u from lead cycle 0 on
  InputTaken_A :
  assert property (@(posedge clk_i) !rst_ni || in_q == u_q[0]);
  FillCount_A :
  assert property (@(posedge clk_i)
      !rst_ni || (edges_q >= EdgeW'(InEdge) ? fill_cnt_q == FillW'(InEdge) :
                  fill_cnt_q == FillW'(edges_q)));

  // Each stage adds exactly, with a carry of 0 or 1
  Stage1Exact_A :
  assert property (@(posedge clk_i)
      !rst_ni || {carry1_q[0], acc1_q} == sum_t'(a1_q[0]) + sum_t'(u_q[1][FracW-1:0]));
  Stage2Exact_A :
  assert property (@(posedge clk_i)
      !rst_ni || {carry2_q[0], acc2_q} == sum_t'(a2_q[0]) + sum_t'(a1_q[0]) + sum_t'(d_q[0]));
  Stage3Exact_A :
  assert property (@(posedge clk_i)
      !rst_ni || {carry3_q[0], acc3_q} == sum_t'(a3_q[0]) + sum_t'(a2_q[0]));

  // The same sums held for the earlier samples, and the lines keep them
  for (genvar j = 0; j < HistD - 1; j++) begin : g_hist
    Stage1Held_A :
    assert property (@(posedge clk_i)
        !rst_ni || (inv_t'(c1_q[j]) <<< FracW) + inv_t'(a1_q[j]) ==
                   inv_t'(a1_q[j+1]) + inv_t'(u_q[j+2][FracW-1:0]));
    Stage2Held_A :
    assert property (@(posedge clk_i)
        !rst_ni || (inv_t'(c2_q[j]) <<< FracW) + inv_t'(a2_q[j]) ==
                   inv_t'(a2_q[j+1]) + inv_t'(a1_q[j+1]) + inv_t'(d_q[j+1]));
    Stage3Held_A :
    assert property (@(posedge clk_i)
        !rst_ni || (inv_t'(c3_q[j]) <<< FracW) + inv_t'(a3_q[j]) ==
                   inv_t'(a3_q[j+1]) + inv_t'(a2_q[j+1]));
    IntPartLine_A :
    assert property (@(posedge clk_i) !rst_ni || int_part_q[j] == u_q[j+1][StartW-1:FracW]);
  end

  CarryLines_A :
  assert property (@(posedge clk_i)
      !rst_ni || (carry1_q[2:1] == c1_q[1:0] && carry2_q[2:1] == c2_q[1:0] &&
                  carry3_q[2:1] == c3_q[1:0]));

  // Noise term in range and equal to the carry sum
  NoiseRange_A :
  assert property (@(posedge clk_i) !rst_ni || (noise >= NoiseMin && noise <= NoiseMax));
  NoiseIsCarrySum_A :
  assert property (@(posedge clk_i) !rst_ni || noise == y);

  // The stage sums telescope to the noise term
  // Checked from the second clock after each PFD edge, when the histories
  // have settled, so that each step of the proof uses one stage at a time.
  TelescopeStage1_A :
  assert property (@(posedge clk_i) !rst_ni || slot0 || frac_l + d_diff == carry1_part + a1d_diff);
  TelescopeStage2_A :
  assert property (@(posedge clk_i) !rst_ni || slot0 || a1d_diff == carry2_part + a2_diff2);
  TelescopeStage3_A :
  assert property (@(posedge clk_i) !rst_ni || slot0 || a2_diff2 == carry3_part + a3_diff3);
  Telescope_A :
  assert property (@(posedge clk_i)
      !rst_ni || !pfd_stb_i || frac_l + d_diff - a3_diff3 == carry1_part + carry2_part + carry3_part);

  // Unclamped moduli obey the invariant, checked in the last clock of the PFD cycle
  Invariant_A :
  assert property (@(posedge clk_i)
      !rst_ni || !run_q || !pfd_stb_i || flag_q || inv_lhs == inv_rhs);

endmodule
