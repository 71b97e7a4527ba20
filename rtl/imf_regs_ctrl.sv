// Commit, arm and flag control

module imf_regs_ctrl
  import imf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CTRL write, byte 0
    input logic ctrl_write_i,
    input logic ctrl_arm_i,
    input logic ctrl_sync_src_i,
    input logic ctrl_commit_i,
    input logic ctrl_trigger_i,

    // Commit
    input  imf_frame_cfg_t frame_shadow_i,
    input  logic           commit_apply_i,
    input  logic           arm_clear_i,
    output imf_frame_cfg_t frame_cfg_o,
    output logic           pending_o,
    output logic           config_valid_o,
    output logic           arm_o,
    output logic           sync_src_o,
    output logic           trigger_o,

    // Flags and interrupt
    input  logic [NumFlags-1:0] flag_set_i,
    input  logic [NumFlags-1:0] flags_clear_i,
    input  logic [NumFlags-1:0] irq_en_i,
    output logic [NumFlags-1:0] flags_o,
    output logic                flag_config_o,
    output logic                irq_o
);

  `include "imf_assert.svh"

  imf_frame_cfg_t                frame_cfg_q;
  logic                          frame_bad;
  logic                          arm_q;
  logic                          arm_d;
  logic                          arm_defer_q;
  logic                          arm_defer_d;
  logic                          sync_src_q;
  logic                          sync_src_d;
  logic                          pending_q;
  logic                          pending_d;
  logic                          config_valid_q;
  logic                          trigger_q;
  logic                          trigger_d;
  logic                          arm_refused;
  logic                          flag_config_q;
  logic           [NumFlags-1:0] flags_q;
  logic                          irq_q;

  assign frame_bad = (frame_shadow_i.last < frame_shadow_i.first) || (frame_shadow_i.loops == '0);

  // Copy the frame settings at commit as they will run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_cfg_q       <= '0;
      frame_cfg_q.loops <= LoopW'(1);
      frame_cfg_q.count <= LoopW'(1);
    end else if (commit_apply_i) begin
      frame_cfg_q <= frame_shadow_i;
      if (frame_shadow_i.last < frame_shadow_i.first) begin
        frame_cfg_q.last <= frame_shadow_i.first;
      end
      if (frame_shadow_i.loops == '0) begin
        frame_cfg_q.loops <= LoopW'(1);
      end
    end
  end

  // Control register and commit
  always_comb begin
    arm_d       = arm_q;
    arm_defer_d = arm_defer_q;
    sync_src_d  = sync_src_q;
    pending_d   = pending_q;
    trigger_d   = 1'b0;
    arm_refused = 1'b0;

    // Clear arm at the end of the last frame
    if (arm_clear_i) begin
      arm_d = 1'b0;
    end

    // Apply the commit and a deferred arm
    if (commit_apply_i) begin
      pending_d   = 1'b0;
      arm_defer_d = 1'b0;
      if (arm_defer_q) begin
        arm_d = 1'b1;
      end
    end

    // Take a CTRL write
    // A commit written while one is pending merges with it, so that a second
    // apply cannot swap the table RAMs back.
    if (ctrl_write_i) begin
      sync_src_d = ctrl_sync_src_i;
      trigger_d  = ctrl_trigger_i;
      if (ctrl_commit_i && !pending_q) begin
        pending_d = 1'b1;
      end
      if (!ctrl_arm_i) begin
        arm_d       = 1'b0;
        arm_defer_d = 1'b0;
      end else if (ctrl_commit_i && commit_apply_i) begin
        arm_d = 1'b1;
      end else if (ctrl_commit_i) begin
        arm_defer_d = 1'b1;
      end else if (config_valid_q) begin
        arm_d = 1'b1;
      end else begin
        arm_refused = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q          <= 1'b0;
      arm_defer_q    <= 1'b0;
      sync_src_q     <= 1'b0;
      pending_q      <= 1'b0;
      config_valid_q <= 1'b0;
      trigger_q      <= 1'b0;
      flag_config_q  <= 1'b0;
    end else begin
      arm_q         <= arm_d;
      arm_defer_q   <= arm_defer_d;
      sync_src_q    <= sync_src_d;
      pending_q     <= pending_d;
      trigger_q     <= trigger_d;
      flag_config_q <= arm_refused || (commit_apply_i && frame_bad);
      if (commit_apply_i) begin
        config_valid_q <= 1'b1;
      end
    end
  end

  // Keep the sticky flags
  // A flag set in the clock of a clearing write stays set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      flags_q <= (flags_q & ~flags_clear_i) | flag_set_i;
      irq_q   <= |(flags_q & irq_en_i);
    end
  end

  // Drive the outputs
  assign frame_cfg_o    = frame_cfg_q;
  assign pending_o      = pending_q;
  assign config_valid_o = config_valid_q;
  assign arm_o          = arm_q;
  assign sync_src_o     = sync_src_q;
  assign trigger_o      = trigger_q;
  assign flags_o        = flags_q;
  assign flag_config_o  = flag_config_q;
  assign irq_o          = irq_q;

  // Commit and arm
  `IMF_ASSERT(ApplyWhilePending_A, commit_apply_i |-> pending_q)
  `IMF_ASSERT(ArmOnlyWhenValid_A, arm_o |-> config_valid_q)
  `IMF_ASSERT(TriggerPulse_A, trigger_o |=> !trigger_o)
  `IMF_ASSERT(ArmDeferPending_A, arm_defer_q |-> pending_q)

endmodule
