// Calibration table update

module imf_cal_upd
  import imf_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      abort_i,
    input  logic        [ CalMuW-1:0] mu_i,
    input  logic                      pend_i,
    output logic                      rd_req_o,
    output logic        [ PdIdxW-1:0] rd_index_o,
    input  logic                      rd_gnt_i,
    input  logic                      rd_valid_i,
    input  logic signed [    PdW-1:0] rd_data_i,
    output logic                      node_req_o,
    output logic        [ PdIdxW-1:0] node_index_o,
    input  logic signed [CalAccW-1:0] node_data_i,
    output logic                      wr_req_o,
    output logic        [ PdIdxW-1:0] wr_index_o,
    output logic signed [    PdW-1:0] wr_data_o,
    input  logic                      wr_gnt_i,
    output logic                      busy_o,
    output logic                      done_o
);

  `include "imf_assert.svh"

  localparam int unsigned TallyW = PdIdxW + 1;
  localparam int unsigned Depth = 16;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned OutW = $clog2(Depth + 1);
  localparam int unsigned RoundW = CalAccW + 1;
  localparam int unsigned BitIdxW = $clog2(CalAccW);
  localparam int unsigned DiffW = RoundW + 1;
  localparam int unsigned Taps = 5;
  localparam int unsigned WinIdxW = PdIdxW + 1;
  localparam int unsigned SumW = PdW + 3;
  localparam logic [WinIdxW-1:0] LastIndex = WinIdxW'(PdEntries - 1);
  localparam logic signed [PdW-1:0] TabMax = {1'b0, {(PdW - 1) {1'b1}}};
  localparam logic signed [PdW-1:0] TabMin = {1'b1, {(PdW - 1) {1'b0}}};

  logic busy_q;
  logic done_q;
  logic [TallyW-1:0] read_count_q;
  logic [TallyW-1:0] write_count_q;
  logic [OutW-1:0] outstanding_q;
  logic issue;

  // Read alignment
  logic grant_q;
  logic [PdIdxW-1:0] grant_index_q;
  logic [PdIdxW-1:0] node_index_q;
  logic node_valid_q;
  logic signed [PdW-1:0] table_q;

  // Arithmetic stages
  logic u1_valid_q;
  logic [PdIdxW-1:0] u1_index_q;
  logic signed [PdW-1:0] u1_table_q;
  logic signed [CalAccW-1:0] u1_node_q;
  logic u2_valid_q;
  logic [PdIdxW-1:0] u2_index_q;
  logic signed [PdW-1:0] u2_table_q;
  logic signed [CalAccW-1:0] u2_shift_q;
  logic u2_half_q;
  logic u3_valid_q;
  logic [PdIdxW-1:0] u3_index_q;
  logic signed [PdW-1:0] u3_table_q;
  logic signed [RoundW-1:0] u3_step_q;
  logic signed [DiffW-1:0] diff;
  logic signed [PdW-1:0] diff_sat;

  // Smoothing window, newest first
  logic signed [Taps-1:0][PdW-1:0] win_q;
  logic [WinIdxW-1:0] win_index_q;
  logic [WinIdxW-1:0] win_index_d;
  logic first_q;
  logic second_q;
  logic penult_q;
  logic last_q;
  logic win_shift_q;
  logic win_shift;
  logic flush;
  logic [PdIdxW-1:0] centre;
  logic signed [PdW-1:0] tap_l2;
  logic signed [PdW-1:0] tap_l1;
  logic signed [PdW-1:0] tap_r1;
  logic signed [PdW-1:0] tap_r2;

  // Filter stages
  logic s1_valid_q;
  logic [PdIdxW-1:0] s1_index_q;
  logic signed [PdW:0] s1_outer_q;
  logic signed [PdW:0] s1_inner_q;
  logic signed [PdW:0] s1_centre_q;
  logic s2_valid_q;
  logic [PdIdxW-1:0] s2_index_q;
  logic signed [PdW:0] s2_outer_q;
  logic signed [PdW+1:0] s2_inner_q;
  logic s3_valid_q;
  logic [PdIdxW-1:0] s3_index_q;
  logic signed [SumW-1:0] sum;
  logic signed [PdW-1:0] s3_node_q;
  logic unused_round;

  // Write queue
  logic [Depth-1:0][PdIdxW-1:0] queue_index_q;
  logic [Depth-1:0][PdW-1:0] queue_data_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [OutW-1:0] fill_q;
  logic push;
  logic pop;

  // Issue reads while the queue has room for every result in flight
  assign issue = busy_q && !read_count_q[PdIdxW] && (outstanding_q < OutW'(Depth));
  assign rd_req_o = issue;
  assign rd_index_o = read_count_q[PdIdxW-1:0];
  assign pop = wr_req_o && wr_gnt_i;
  assign push = s3_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      done_q        <= 1'b0;
      read_count_q  <= '0;
      write_count_q <= '0;
      outstanding_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        busy_q <= 1'b0;
      end else if (start_i) begin
        busy_q        <= 1'b1;
        read_count_q  <= '0;
        write_count_q <= '0;
        outstanding_q <= '0;
      end else if (busy_q) begin
        if (issue && rd_gnt_i) begin
          read_count_q <= read_count_q + TallyW'(1);
        end
        if (pop) begin
          write_count_q <= write_count_q + TallyW'(1);
        end
        outstanding_q <= outstanding_q + OutW'(issue && rd_gnt_i) - OutW'(pop);
        if (pop && (write_count_q == TallyW'(PdEntries - 1))) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // Read G one clock after the table grant so the grant does not reach the RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q       <= 1'b0;
      grant_index_q <= '0;
      node_valid_q  <= 1'b0;
      node_index_q  <= '0;
      table_q       <= '0;
    end else begin
      grant_q       <= issue && rd_gnt_i && !abort_i;
      grant_index_q <= rd_index_o;
      node_valid_q  <= grant_q && !abort_i;
      node_index_q  <= grant_index_q;
      if (rd_valid_i) begin
        table_q <= rd_data_i;
      end
    end
  end

  assign node_req_o   = grant_q;
  assign node_index_o = grant_index_q;

  // Round G by 2^mu, then subtract and saturate
  // floor((G + 2^(mu-1)) / 2^mu) is floor(G / 2^mu) plus bit mu-1 of G, so the rounding
  // half needs no add of its own.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_valid_q <= 1'b0;
      u1_index_q <= '0;
      u1_table_q <= '0;
      u1_node_q  <= '0;
      u2_valid_q <= 1'b0;
      u2_index_q <= '0;
      u2_table_q <= '0;
      u2_shift_q <= '0;
      u2_half_q  <= 1'b0;
      u3_valid_q <= 1'b0;
      u3_index_q <= '0;
      u3_table_q <= '0;
      u3_step_q  <= '0;
    end else begin
      u1_valid_q <= node_valid_q && !abort_i;
      u1_index_q <= node_index_q;
      u1_table_q <= table_q;
      u1_node_q  <= node_data_i;
      u2_valid_q <= u1_valid_q && !abort_i;
      u2_index_q <= u1_index_q;
      u2_table_q <= u1_table_q;
      u2_shift_q <= u1_node_q >>> mu_i;
      u2_half_q  <= (mu_i != '0) && u1_node_q[BitIdxW'(mu_i-CalMuW'(1))];
      u3_valid_q <= u2_valid_q && !abort_i;
      u3_index_q <= u2_index_q;
      u3_table_q <= u2_table_q;
      u3_step_q  <= RoundW'(u2_shift_q) + RoundW'(u2_half_q);
    end
  end

  assign diff = DiffW'(u3_table_q) - DiffW'(u3_step_q);

  always_comb begin
    diff_sat = diff[PdW-1:0];
    if (diff > DiffW'(TabMax)) begin
      diff_sat = TabMax;
    end else if (diff < DiffW'(TabMin)) begin
      diff_sat = TabMin;
    end
  end

  // Shift each difference into the window, then shift twice more after node 255
  assign flush = win_shift_q && (win_index_q >= LastIndex) && (win_index_q <= LastIndex + WinIdxW'(1));
  assign win_shift = u3_valid_q || flush;

  always_comb begin
    win_index_d = win_index_q;
    if (u3_valid_q) begin
      win_index_d = WinIdxW'(u3_index_q);
    end else if (flush) begin
      win_index_d = win_index_q + WinIdxW'(1);
    end
  end

  // Edge flags of the centre node, registered with the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q       <= '0;
      win_index_q <= '0;
      win_shift_q <= 1'b0;
      first_q     <= 1'b0;
      second_q    <= 1'b0;
      penult_q    <= 1'b0;
      last_q      <= 1'b0;
    end else begin
      win_shift_q <= win_shift && !abort_i && !start_i;
      win_index_q <= win_index_d;
      first_q     <= win_index_d == WinIdxW'(2);
      second_q    <= win_index_d == WinIdxW'(3);
      penult_q    <= win_index_d == LastIndex + WinIdxW'(1);
      last_q      <= win_index_d == LastIndex + WinIdxW'(2);
      if (win_shift) begin
        win_q <= {win_q[Taps-2:0], diff_sat};
      end
    end
  end

  // Mirror the differences about nodes 0 and 255
  assign centre = PdIdxW'(win_index_q - WinIdxW'(2));

  always_comb begin
    tap_l2 = win_q[4];
    tap_l1 = win_q[3];
    tap_r1 = win_q[1];
    tap_r2 = win_q[0];
    if (first_q) begin
      tap_l2 = win_q[0];
      tap_l1 = win_q[1];
    end else if (second_q) begin
      tap_l2 = win_q[2];
    end
    if (last_q) begin
      tap_r1 = win_q[3];
      tap_r2 = win_q[4];
    end else if (penult_q) begin
      tap_r2 = win_q[2];
    end
  end

  // A mean of nodes in range stays in range, so the sum needs no saturation
  assign sum = SumW'(s2_outer_q) + (SumW'(s2_inner_q) <<< 1);
  assign unused_round = ^sum[2:0];

  // Sum with weights 1 2 2 2 1, the rounding half folded into the centre
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_index_q  <= '0;
      s1_outer_q  <= '0;
      s1_inner_q  <= '0;
      s1_centre_q <= '0;
      s2_valid_q  <= 1'b0;
      s2_index_q  <= '0;
      s2_outer_q  <= '0;
      s2_inner_q  <= '0;
      s3_valid_q  <= 1'b0;
      s3_index_q  <= '0;
      s3_node_q   <= '0;
    end else begin
      s1_valid_q  <= win_shift_q && (win_index_q >= WinIdxW'(2)) && !abort_i;
      s1_index_q  <= centre;
      s1_outer_q  <= (PdW + 1)'(tap_l2) + (PdW + 1)'(tap_r2);
      s1_inner_q  <= (PdW + 1)'(tap_l1) + (PdW + 1)'(tap_r1);
      s1_centre_q <= (PdW + 1)'($signed(win_q[2])) + (PdW + 1)'(2);
      s2_valid_q  <= s1_valid_q && !abort_i;
      s2_index_q  <= s1_index_q;
      s2_outer_q  <= s1_outer_q;
      s2_inner_q  <= (PdW + 2)'(s1_inner_q) + (PdW + 2)'(s1_centre_q);
      s3_valid_q  <= s2_valid_q && !abort_i;
      s3_index_q  <= s2_index_q;
      s3_node_q   <= sum[SumW-1:3];
    end
  end

  // Queue the new nodes for the shadow bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_index_q <= '0;
      queue_data_q  <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      fill_q        <= '0;
    end else if (abort_i || start_i) begin
      head_q <= '0;
      tail_q <= '0;
      fill_q <= '0;
    end else begin
      if (push) begin
        queue_index_q[tail_q] <= s3_index_q;
        queue_data_q[tail_q]  <= s3_node_q;
        tail_q                <= tail_q + PtrW'(1);
      end
      if (pop) begin
        head_q <= head_q + PtrW'(1);
      end
      fill_q <= fill_q + OutW'(push) - OutW'(pop);
    end
  end

  // Hold the writes while a swap of the profile is pending
  assign wr_req_o = busy_q && (fill_q != '0) && !pend_i;
  assign wr_index_o = queue_index_q[head_q];
  assign wr_data_o = queue_data_q[head_q];

  assign busy_o = busy_q;
  assign done_o = done_q;

  `IMF_ASSERT(QueueNoOverflow, push |-> fill_q < OutW'(Depth) || pop)
  `IMF_ASSERT(QueueNoUnderflow, pop |-> fill_q != '0)
  `IMF_ASSERT(ReadDataInTime, grant_q |-> rd_valid_i)
  `IMF_ASSERT(WritesInOrder, pop |-> wr_index_o == write_count_q[PdIdxW-1:0])

endmodule
