// Table fetch proof harness

module imf_fetch_fv
  import imf_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 commit_apply_i,
    input logic                 fetch_req_i,
    input logic                 fetch_shadow_i,
    input logic [ChirpIdxW-1:0] fetch_idx_i,
    input logic                 bus_req_i,
    input logic                 bus_write_i,
    input logic                 bus_pcode_i,
    input logic [ChirpIdxW-1:0] bus_entry_i,
    input logic [          1:0] bus_word_i,
    input logic [ ApbDataW-1:0] bus_wdata_i
);

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  StartInReset_M :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The properties come in through the bind of imf_regs_tab
  imf_regs_tab u_tab (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .commit_apply_i(commit_apply_i),
      .fetch_req_i   (fetch_req_i),
      .fetch_shadow_i(fetch_shadow_i),
      .fetch_idx_i   (fetch_idx_i),
      .fetch_rsp_o   (),
      .bus_req_i     (bus_req_i),
      .bus_write_i   (bus_write_i),
      .bus_pcode_i   (bus_pcode_i),
      .bus_entry_i   (bus_entry_i),
      .bus_word_i    (bus_word_i),
      .bus_wdata_i   (bus_wdata_i),
      .bus_done_o    (),
      .bus_rdata_o   ()
  );

endmodule
