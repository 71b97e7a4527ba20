// Commit properties

module imf_commit_props
  import imf_pkg::*;
#(
    parameter int unsigned ProfWords = 8,
    parameter int unsigned NumRams   = 2
) (
    input logic                                                          clk_i,
    input logic                                                          rst_ni,
    input logic                                                          psel_i,
    input logic                                                          penable_i,
    input logic                                                          pwrite_i,
    input logic           [   ApbAddrW-1:0]                              paddr_i,
    input logic           [   ApbDataW-1:0]                              pwdata_i,
    input logic           [            3:0]                              pstrb_i,
    input logic                                                          pready_o,
    input logic                                                          commit_apply_i,
    input logic                                                          commit_pending_o,
    input logic           [NumProfiles-1:0][ProfWords-1:0][ApbDataW-1:0] prof_shadow_q,
    input logic           [NumProfiles-1:0][ProfWords-1:0][ApbDataW-1:0] prof_active_q,
    input imf_frame_cfg_t                                                frame_cfg_shadow,
    input imf_frame_cfg_t                                                frame_cfg_o,
    input logic                                                          tab_req_q,
    input logic                                                          tab_open,
    input logic                                                          done_open,
    input logic                                                          table_role,
    input logic           [    NumRams-1:0]                              chirp_we,
    input logic           [    NumRams-1:0]                              pcode_we
);

  logic                                                          run_q;
  logic                                                          apply_q;
  logic                                                          pending_q;
  logic                                                          role_q;
  logic           [NumProfiles-1:0][ProfWords-1:0][ApbDataW-1:0] shadow_q;
  logic           [NumProfiles-1:0][ProfWords-1:0][ApbDataW-1:0] active_q;
  imf_frame_cfg_t                                                frame_shadow_q;
  imf_frame_cfg_t                                                frame_q;
  imf_frame_cfg_t                                                frame_run;
  logic                                                          active_held;
  logic                                                          all_copied;
  logic                                                          setup_q;
  logic                                                          hold_q;
  logic                                                          done_q;
  logic                                                          pwrite_q;
  logic           [   ApbAddrW-1:0]                              paddr_q;
  logic           [   ApbDataW-1:0]                              pwdata_q;
  logic           [            3:0]                              pstrb_q;

  // Keep the previous clock's configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q          <= 1'b0;
      apply_q        <= 1'b0;
      pending_q      <= 1'b0;
      role_q         <= 1'b0;
      shadow_q       <= '0;
      active_q       <= '0;
      frame_shadow_q <= '0;
      frame_q        <= '0;
    end else begin
      run_q          <= 1'b1;
      apply_q        <= commit_apply_i;
      pending_q      <= commit_pending_o;
      role_q         <= table_role;
      shadow_q       <= prof_shadow_q;
      active_q       <= prof_active_q;
      frame_shadow_q <= frame_cfg_shadow;
      frame_q        <= frame_cfg_o;
    end
  end

  // Track the transfer phases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q  <= 1'b0;
      hold_q   <= 1'b0;
      done_q   <= 1'b0;
      pwrite_q <= 1'b0;
      paddr_q  <= '0;
      pwdata_q <= '0;
      pstrb_q  <= '0;
    end else begin
      setup_q  <= psel_i && !penable_i;
      hold_q   <= psel_i && penable_i && !pready_o;
      done_q   <= pready_o;
      pwrite_q <= pwrite_i;
      paddr_q  <= paddr_i;
      pwdata_q <= pwdata_i;
      pstrb_q  <= pstrb_i;
    end
  end

  // Frame settings as they run, from the shadow copy of the previous clock
  always_comb begin
    frame_run = frame_shadow_q;
    if (frame_shadow_q.last < frame_shadow_q.first) begin
      frame_run.last = frame_shadow_q.first;
    end
    if (frame_shadow_q.loops == '0) begin
      frame_run.loops = LoopW'(1);
    end
  end

  assign active_held = prof_active_q == active_q && frame_cfg_o == frame_q && table_role == role_q;
  assign all_copied = prof_active_q == shadow_q && frame_cfg_o == frame_run && table_role != role_q;

  // Keep the APB requester rules and apply only a pending commit
  CommitEnableWithSelect_M :
  assume property (@(posedge clk_i) !rst_ni || !penable_i || psel_i);
  // Compare the write data of writes only, as a read carries none. A read
  // drives its strobes low, and they stay compared.
  CommitStableIntoAccess_M :
  assume property (@(posedge clk_i)
      !rst_ni || !(setup_q || hold_q) || (psel_i && penable_i && pwrite_i == pwrite_q &&
                  paddr_i == paddr_q && (!pwrite_q || pwdata_i == pwdata_q) && pstrb_i == pstrb_q));
  CommitEnableDrops_M :
  assume property (@(posedge clk_i) !rst_ni || !done_q || !penable_i);
  CommitApplyPending_M :
  assume property (@(posedge clk_i) !rst_ni || !commit_apply_i || commit_pending_o);

  // Active copies change only at the apply edge, and there all of them together
  CommitActiveHeld_A :
  assert property (@(posedge clk_i) !rst_ni || !run_q || apply_q || active_held);
  CommitAllCopied_A :
  assert property (@(posedge clk_i) !rst_ni || !run_q || !apply_q || all_copied);

  // The shadow copy stays as committed until the apply
  CommitShadowFrozen_A :
  assert property (@(posedge clk_i)
      !rst_ni || !run_q || !pending_q || (prof_shadow_q == shadow_q && frame_cfg_shadow == frame_shadow_q));
  CommitTablesFrozen_A :
  assert property (@(posedge clk_i) !rst_ni || !commit_pending_o || (chirp_we == '0 && pcode_we == '0));

  // Tie the forwarded table request to the bus state, so that the induction closes
  CommitTabReqLemma_A :
  assert property (@(posedge clk_i) !rst_ni || tab_req_q == tab_open);
  CommitReadyLemma_A :
  assert property (@(posedge clk_i) !rst_ni || pready_o == done_open);
  CommitHoldLemma_A :
  assert property (@(posedge clk_i) !rst_ni || !tab_open || hold_q);
  CommitTabWriteLemma_A :
  assert property (@(posedge clk_i) !rst_ni || !(commit_pending_o && tab_req_q && pwrite_i));

  // No active table is ever written
  for (genvar r = 0; r < NumRams; r++) begin : g_ram
    CommitActiveTableKept_A :
    assert property (@(posedge clk_i)
        !rst_ni || !(chirp_we[r] || pcode_we[r]) || table_role != r[0]);
  end

endmodule
