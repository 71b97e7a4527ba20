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
  localparam int unsigned Depth = 8;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned OutW = $clog2(Depth + 1);
  localparam int unsigned RoundW = CalAccW + 1;
  localparam int unsigned DiffW = RoundW + 1;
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
  logic signed [RoundW-1:0] u2_round_q;
  logic u3_valid_q;
  logic [PdIdxW-1:0] u3_index_q;
  logic signed [PdW-1:0] u3_table_q;
  logic signed [RoundW-1:0] u3_step_q;
  logic signed [DiffW-1:0] new_wide;
  logic signed [PdW-1:0] new_sat;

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
  assign push = u3_valid_q;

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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_valid_q <= 1'b0;
      u1_index_q <= '0;
      u1_table_q <= '0;
      u1_node_q  <= '0;
      u2_valid_q <= 1'b0;
      u2_index_q <= '0;
      u2_table_q <= '0;
      u2_round_q <= '0;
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
      if (mu_i == '0) begin
        u2_round_q <= RoundW'(u1_node_q);
      end else begin
        u2_round_q <= RoundW'(u1_node_q) + (RoundW'(1) << (mu_i - CalMuW'(1)));
      end
      u3_valid_q <= u2_valid_q && !abort_i;
      u3_index_q <= u2_index_q;
      u3_table_q <= u2_table_q;
      u3_step_q  <= u2_round_q >>> mu_i;
    end
  end

  assign new_wide = DiffW'(u3_table_q) - DiffW'(u3_step_q);

  always_comb begin
    new_sat = new_wide[PdW-1:0];
    if (new_wide > DiffW'(TabMax)) begin
      new_sat = TabMax;
    end else if (new_wide < DiffW'(TabMin)) begin
      new_sat = TabMin;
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
        queue_index_q[tail_q] <= u3_index_q;
        queue_data_q[tail_q]  <= new_sat;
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
