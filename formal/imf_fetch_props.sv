// Table fetch properties

module imf_fetch_props
  import imf_pkg::*;
#(
    parameter int unsigned NumRams = 2
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          commit_apply_i,
    input logic                                          fetch_req_i,
    input logic                                          fetch_shadow_i,
    input logic           [ChirpIdxW-1:0]                fetch_idx_i,
    input imf_fetch_rsp_t                                fetch_rsp_o,
    input logic                                          active_q,
    input logic           [  NumRams-1:0]                chirp_req,
    input logic           [  NumRams-1:0]                chirp_we,
    input logic           [  NumRams-1:0][ChirpIdxW-1:0] chirp_addr,
    input logic           [  NumRams-1:0][   ChirpW-1:0] chirp_rdata,
    input logic           [  NumRams-1:0]                pcode_req,
    input logic           [  NumRams-1:0]                pcode_we,
    input logic           [  NumRams-1:0][PcodeIdxW-1:0] pcode_addr,
    input logic           [  NumRams-1:0][   PcodeW-1:0] pcode_rdata
);

  // The answer comes four clocks after the clock that first sees the request
  localparam int unsigned AckDelay = 4;
  localparam int unsigned AgeW = 3;

  logic                       role_q;
  logic                       open_q;
  logic       [     AgeW-1:0] age_q;
  logic                       side_q;
  logic       [ChirpIdxW-1:0] idx_q;
  logic                       shadow_q;
  logic                       ack_q;
  imf_chirp_t                 entry_q;
  logic       [   PcodeW-1:0] pcode_q;
  logic                       first_seen;
  logic                       side;

  // Take a request that no fetch is answering
  assign first_seen = fetch_req_i && !open_q;
  assign side = fetch_shadow_i ? !role_q : role_q;

  // Follow the table roles, the open request and the words the RAMs returned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_q   <= 1'b0;
      open_q   <= 1'b0;
      age_q    <= '0;
      side_q   <= 1'b0;
      idx_q    <= '0;
      shadow_q <= 1'b0;
      ack_q    <= 1'b0;
      entry_q  <= '0;
      pcode_q  <= '0;
    end else begin
      ack_q <= fetch_rsp_o.ack;
      if (commit_apply_i) begin
        role_q <= !role_q;
      end
      if (first_seen) begin
        open_q   <= 1'b1;
        age_q    <= AgeW'(1);
        side_q   <= side;
        idx_q    <= fetch_idx_i;
        shadow_q <= fetch_shadow_i;
      end else if (open_q && age_q == AgeW'(AckDelay)) begin
        open_q <= 1'b0;
        age_q  <= '0;
      end else if (open_q) begin
        age_q <= age_q + AgeW'(1);
      end
      if (open_q && age_q == AgeW'(1)) begin
        entry_q <= imf_chirp_t'(chirp_rdata[side_q]);
      end
      if (open_q && age_q == AgeW'(3)) begin
        pcode_q <= pcode_rdata[side_q];
      end
    end
  end

  // Request held and stable until its answer, dropped in the clock after it
  FetchReqHeld_M :
  assume property (@(posedge clk_i) !rst_ni || !open_q || fetch_req_i);
  FetchReqStable_M :
  assume property (@(posedge clk_i)
      !rst_ni || !open_q || (fetch_idx_i == idx_q && fetch_shadow_i == shadow_q));
  FetchReqDrops_M :
  assume property (@(posedge clk_i) !rst_ni || !ack_q || !fetch_req_i);

  // The design keeps the table roles that the commits give
  FetchRoleTracked_A :
  assert property (@(posedge clk_i) !rst_ni || active_q == role_q);

  // One answer per request, exactly four clocks after it is first seen
  FetchAckOnce_A :
  assert property (@(posedge clk_i)
      !rst_ni || fetch_rsp_o.ack == (open_q && age_q == AgeW'(AckDelay)));
  FetchAgeInRange_A :
  assert property (@(posedge clk_i) !rst_ni || age_q <= AgeW'(AckDelay));

  // The entry is read from the RAM of the side asked for, and its phase code from the same pair
  FetchEntryRead_A :
  assert property (@(posedge clk_i)
      !rst_ni || !first_seen ||
      (chirp_req[side] && !chirp_we[side] && chirp_addr[side] == fetch_idx_i));
  FetchPcodeRead_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(open_q && age_q == AgeW'(2)) ||
      (pcode_req[side_q] && !pcode_we[side_q] && pcode_addr[side_q] == entry_q.pcode));

  // The answer carries the words that the two reads returned
  FetchAnswerData_A :
  assert property (@(posedge clk_i)
      !rst_ni || !fetch_rsp_o.ack || (fetch_rsp_o.chirp == entry_q && fetch_rsp_o.pcode == pcode_q));

endmodule
