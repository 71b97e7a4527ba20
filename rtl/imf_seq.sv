// Frame and chirp sequencer

module imf_seq
  import imf_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              pfd_stb_i,
    input  logic                              sync_i,
    input  imf_profile_t    [NumProfiles-1:0] prof_i,
    input  imf_frame_cfg_t                    frame_cfg_i,
    input  logic            [  ChirpIdxW-1:0] shadow_first_i,
    input  logic                              arm_i,
    input  logic                              sync_src_i,
    input  logic                              trigger_i,
    input  logic                              commit_pending_i,
    output logic                              commit_apply_o,
    output logic                              arm_clear_o,
    output logic                              fetch_req_o,
    output logic                              fetch_shadow_o,
    output logic            [  ChirpIdxW-1:0] fetch_idx_o,
    input  imf_fetch_rsp_t                    fetch_rsp_i,
    input  imf_rec_t                          out_rec_i,
    output imf_rec_t                          rec_o,
    output imf_chirp_ctx_t                    ctx_o,
    output logic            [     PcodeW-1:0] hold_pcode_o,
    output logic            [      NumTx-1:0] hold_tx_mask_o,
    output imf_seq_status_t                   status_o,
    output logic                              flag_sync_o,
    output logic                              flag_config_o
);

  `include "imf_assert.svh"

  localparam int unsigned SyncStages = 2;
  localparam int unsigned EventW = SyncToChirp - LeadD;
  localparam int unsigned SettleCycles = RampLat + PdLat + 1;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);
  localparam int unsigned StopW = LenW + 1;

  typedef logic signed [KW-1:0] k_t;

  typedef enum logic [1:0] {
    CommitIdle,
    CommitFetch,
    CommitApply,
    CommitHold
  } commit_state_e;

  // Count the PFD edges between a sampling edge and the edge that sees it
  function automatic logic [1:0] edges_since(logic [1:0] slot, int unsigned latency);
    logic [1:0] count;
    logic [1:0] position;
    count    = '0;
    position = slot;
    for (int unsigned j = 0; j < latency; j++) begin
      if (position == 2'd0) begin
        count = count + 2'd1;
      end
      position = (position == 2'd0) ? 2'd2 : position - 2'd1;
    end
    return count;
  endfunction

  // PFD slot
  logic                           stb_prev_q;
  logic           [          1:0] edge_slot;

  // Sync capture
  logic                           sync_pin;
  logic                           sync_pin_q;
  logic                           pin_rise;
  logic                           event_seen;
  logic                           event_armed;
  logic           [          1:0] event_age;
  logic           [   EventW-1:0] event_d;
  logic           [   EventW-1:0] event_q;
  logic           [   EventW-1:0] armed_d;
  logic           [   EventW-1:0] armed_q;
  logic           [   EventW-1:0] counted_d;
  logic           [   EventW-1:0] counted_q;
  logic                           sync_due;
  logic                           sync_hit;
  logic                           accept;

  // Busy tracking
  logic                           out_busy_q;
  logic                           sync_busy_q;
  logic           [          1:0] out_end_q;
  logic                           out_end_seen;
  logic           [    LoopW-1:0] frames_q;
  logic           [    LoopW-1:0] frames_next;
  logic                           last_of_count_q;
  logic                           apply_q;
  logic                           counted_start_q;
  logic                           count_lowered;
  logic                           arm_clear_q;
  logic                           flag_sync_q;
  logic                           flag_config_q;
  logic           [  SettleW-1:0] settle_q;
  logic                           settle_done;

  // Prefetched entry
  imf_chirp_t                     entry_q;
  logic           [   PcodeW-1:0] entry_pcode_q;
  logic                           entry_valid_q;
  logic           [ChirpIdxW-1:0] next_idx_q;
  logic           [    LoopW-1:0] next_loop_q;
  logic                           prep_ready;

  // Prepared next chirp
  logic                           prep_restart;
  logic                           prep_done;
  logic           [ ProfileW-1:0] prep_profile;
  k_t                             prep_k_first;
  logic                           prep_clamp;
  k_t                             prep_ramp_last;
  k_t                             prep_ret_last;
  k_t                             prep_ret_pen;
  imf_fcw_t                       prep_start;
  logic                           prep_start_sat;
  logic signed    [   SlopeW-1:0] prep_slope;
  logic           [ RetStepW-1:0] prep_ret_step;
  logic           [     LenW-1:0] prep_adc_first;
  logic           [    StopW-1:0] prep_adc_stop;
  logic                           prep_adc_en;
  logic           [    NumTx-1:0] prep_tx_mask;

  // Current chirp
  k_t                             cur_ramp_last_q;
  k_t                             cur_ret_last_q;
  k_t                             cur_ret_pen_q;
  logic           [     LenW-1:0] cur_adc_first_q;
  logic           [    StopW-1:0] cur_adc_stop_q;
  logic                           cur_adc_en_q;
  logic           [ChirpIdxW-1:0] cur_idx_q;
  logic           [    LoopW-1:0] cur_loop_q;
  logic                           cur_last_q;
  logic                           advance_q;
  logic                           next_start_valid_q;

  // Record
  imf_rec_t                       rec_d;
  imf_rec_t                       rec_q;
  k_t                             k_next;
  logic                           chirp_begin;
  logic                           frame_begin;
  logic                           frame_over;
  imf_chirp_ctx_t                 ctx_q;
  logic           [   PcodeW-1:0] hold_pcode_q;
  logic           [    NumTx-1:0] hold_tx_mask_q;

  // Fetch and commit
  logic                           fetch_req_q;
  logic                           fetch_shadow_q;
  logic           [ChirpIdxW-1:0] fetch_idx_q;
  logic                           chirp_fetch_q;
  logic                           fetch_ack;
  logic                           start_chirp_fetch;
  logic                           start_commit_fetch;
  commit_state_e                  commit_state_q;
  logic                           commit_abort_q;
  logic                           commit_window;
  logic                           apply;
  imf_chirp_t                     commit_entry_q;
  logic           [   PcodeW-1:0] commit_pcode_q;
  logic           [ChirpIdxW-1:0] commit_idx_q;

  // Frame range
  logic           [ChirpIdxW-1:0] last_entry;
  logic           [    LoopW-1:0] last_loop;
  logic                           at_last_entry;
  logic                           at_last_loop;

  // Find the slot of this clock edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stb_prev_q <= 1'b0;
    end else begin
      stb_prev_q <= pfd_stb_i;
    end
  end

  assign edge_slot = pfd_stb_i ? 2'd0 : (stb_prev_q ? 2'd1 : 2'd2);

  // Synchronize the sync pin
  imf_sync #(
      .Stages(SyncStages)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sync_i),
      .q_o   (sync_pin)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_pin_q <= 1'b0;
    end else begin
      sync_pin_q <= sync_pin;
    end
  end

  assign pin_rise = sync_pin & ~sync_pin_q;

  // Keep arm as it stood when the pin was sampled
  logic [SyncStages-1:0] arm_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_hist_q <= '0;
    end else begin
      arm_hist_q <= {arm_hist_q[SyncStages-2:0], arm_i};
    end
  end

  // Select the event source and recover its PFD cycle
  // The latency from the sampling edge is a constant, so the slot of the
  // sampling edge follows from the slot of this edge.
  always_comb begin
    if (sync_src_i) begin
      event_seen  = trigger_i;
      event_age   = edges_since(edge_slot, 0);
      event_armed = arm_i;
    end else begin
      event_seen  = pin_rise;
      event_age   = edges_since(edge_slot, SyncStages);
      event_armed = arm_hist_q[SyncStages-1];
    end
  end

  // Age events by PFD cycle
  // Bit j holds an event seen j PFD cycles ago, so the top bit meets the
  // frame-start edge exactly SyncToChirp - LeadD cycles after the event. Each
  // event keeps the arm state of the clock that saw it, so that an arm or
  // disarm write before the frame start does not decide whether the frame
  // runs. A disarm in flight stops the frame from counting against a later arm.
  always_comb begin
    event_d   = event_q;
    armed_d   = armed_q;
    counted_d = counted_q & {EventW{arm_i}};
    if (pfd_stb_i) begin
      event_d   = {event_q[EventW-2:0], 1'b0};
      armed_d   = {armed_q[EventW-2:0], 1'b0};
      counted_d = {counted_q[EventW-2:0], 1'b0} & {EventW{arm_i}};
    end
    for (int unsigned j = 0; j < EventW; j++) begin
      if (event_seen && (event_age == 2'(j)) && !event_d[j]) begin
        event_d[j]   = 1'b1;
        armed_d[j]   = event_armed;
        counted_d[j] = event_armed && arm_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q   <= '0;
      armed_q   <= '0;
      counted_q <= '0;
    end else begin
      event_q   <= event_d;
      armed_q   <= armed_d;
      counted_q <= counted_d;
    end
  end

  assign sync_due = pfd_stb_i && event_q[EventW-1];
  assign accept = pfd_stb_i && armed_q[EventW-1] && !sync_busy_q && !rec_q.in_frame;

  // Track the output-timeline end of the frame
  assign out_end_seen = pfd_stb_i && out_rec_i.frame_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_end_q <= '0;
    end else if (pfd_stb_i) begin
      out_end_q <= {out_end_q[0], out_rec_i.frame_end};
    end
  end

  // Keep the busy windows
  // The sync test looks at busy as it stood in the event's own cycle, so its
  // copy clears two PFD cycles after the output end. The commit hold derives
  // the same test for every event in flight from these registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_busy_q  <= 1'b0;
      sync_busy_q <= 1'b0;
    end else begin
      if (accept) begin
        out_busy_q <= 1'b1;
      end else if (out_end_seen) begin
        out_busy_q <= 1'b0;
      end
      if (accept) begin
        sync_busy_q <= 1'b1;
      end else if (pfd_stb_i && out_end_q[1]) begin
        sync_busy_q <= 1'b0;
      end
    end
  end

  // Count frames per arm
  // A frame whose event was seen before a disarm does not count. The count
  // steps in the clock after the frame start, off the path from the strobe. A
  // commit that lowers the count to the frames already run makes the running
  // frame the last. The clear leaves at the second edge of the last output
  // cycle, so that arm reads clear from the next PFD edge on. A write that
  // completes at that edge sets arm again, so the clear restarts the count.
  assign frames_next = frames_q + LoopW'(1);
  assign count_lowered = apply_q && out_busy_q && (frame_cfg_i.count != '0)
                         && (frames_q >= frame_cfg_i.count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q         <= 1'b0;
      counted_start_q <= 1'b0;
      frames_q        <= '0;
      last_of_count_q <= 1'b0;
      arm_clear_q     <= 1'b0;
    end else begin
      apply_q         <= apply;
      counted_start_q <= accept && counted_q[EventW-1];
      if (!arm_i || arm_clear_q) begin
        frames_q        <= '0;
        last_of_count_q <= 1'b0;
      end else if (counted_start_q) begin
        frames_q        <= frames_next;
        last_of_count_q <= (frame_cfg_i.count != '0) && (frames_next >= frame_cfg_i.count);
      end else if (count_lowered) begin
        last_of_count_q <= 1'b1;
      end
      arm_clear_q <= out_rec_i.frame_end && stb_prev_q && arm_i
                     && (last_of_count_q || count_lowered);
    end
  end

  // Raise the event flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_sync_q   <= 1'b0;
      flag_config_q <= 1'b0;
    end else begin
      flag_sync_q   <= sync_due && sync_busy_q;
      flag_config_q <= pfd_stb_i && chirp_begin && prep_clamp;
    end
  end

  // Let the lead pipeline drain before a commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (rec_q.in_frame) begin
      settle_q <= '0;
    end else if (pfd_stb_i && !settle_done) begin
      settle_q <= settle_q + SettleW'(1);
    end
  end

  assign settle_done  = settle_q == SettleW'(SettleCycles);

  // Prepare the next chirp from the prefetched entry
  assign prep_restart = (fetch_ack && !fetch_shadow_q) || apply;

  imf_seq_prep u_prep (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .entry_i    (entry_q),
      .prof_i     (prof_i),
      .restart_i  (prep_restart),
      .ready_o    (prep_done),
      .profile_o  (prep_profile),
      .k_first_o  (prep_k_first),
      .clamp_o    (prep_clamp),
      .ramp_last_o(prep_ramp_last),
      .ret_last_o (prep_ret_last),
      .ret_pen_o  (prep_ret_pen),
      .start_o    (prep_start),
      .start_sat_o(prep_start_sat),
      .slope_o    (prep_slope),
      .ret_step_o (prep_ret_step),
      .adc_first_o(prep_adc_first),
      .adc_stop_o (prep_adc_stop),
      .adc_en_o   (prep_adc_en),
      .tx_mask_o  (prep_tx_mask)
  );

  assign prep_ready = entry_valid_q && prep_done;

  // Step the record
  always_comb begin
    rec_d             = rec_q;
    k_next            = rec_q.k + k_t'(1);
    chirp_begin       = 1'b0;
    frame_begin       = 1'b0;
    frame_over        = 1'b0;

    rec_d.frame_start = 1'b0;
    rec_d.chirp_start = 1'b0;
    rec_d.frame_end   = 1'b0;

    if (!rec_q.in_frame) begin
      rec_d = '0;
      if (accept) begin
        chirp_begin = 1'b1;
        frame_begin = 1'b1;
      end
    end else begin
      unique case (rec_q.phase)
        PhaseIdle: begin
          rec_d.k = k_next;
          if (rec_q.k == -k_t'(1)) begin
            rec_d.phase = PhaseRamp;
          end
        end
        PhaseRamp: begin
          rec_d.k = k_next;
          if (rec_q.k == cur_ramp_last_q) begin
            rec_d.phase = PhaseReturn;
          end
        end
        PhaseReturn: begin
          rec_d.k = k_next;
          if (rec_q.k == cur_ret_last_q) begin
            if (cur_last_q) begin
              frame_over = 1'b1;
            end else begin
              chirp_begin = 1'b1;
            end
          end
        end
        default: begin
          frame_over = 1'b1;
        end
      endcase
      rec_d.frame_end = cur_last_q && (rec_q.phase == PhaseReturn) && (rec_q.k == cur_ret_pen_q);
    end

    // Open the ADC window on equal indices
    if (rec_d.phase == PhaseRamp) begin
      if (rec_q.adc) begin
        rec_d.adc = k_next != k_t'(cur_adc_stop_q);
      end else begin
        rec_d.adc = cur_adc_en_q && (k_next == k_t'(cur_adc_first_q));
      end
    end else begin
      rec_d.adc = 1'b0;
    end

    if (frame_over) begin
      rec_d = '0;
    end

    // Start a chirp from the prepared entry
    if (chirp_begin) begin
      rec_d.in_frame    = 1'b1;
      rec_d.frame_start = frame_begin;
      rec_d.frame_end   = 1'b0;
      rec_d.chirp_start = 1'b1;
      rec_d.phase       = PhaseIdle;
      rec_d.profile     = prep_profile;
      rec_d.k           = prep_k_first;
      rec_d.adc         = 1'b0;
      rec_d.chirp       = frame_begin ? '0 : rec_q.chirp + LoopW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q <= '0;
    end else if (pfd_stb_i) begin
      rec_q <= rec_d;
    end
  end

  // Load the chirp context at the chirp start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q              <= '0;
      hold_pcode_q       <= '0;
      hold_tx_mask_q     <= '0;
      cur_ramp_last_q    <= '0;
      cur_ret_last_q     <= '0;
      cur_ret_pen_q      <= '0;
      cur_adc_first_q    <= '0;
      cur_adc_stop_q     <= '0;
      cur_adc_en_q       <= 1'b0;
      next_start_valid_q <= 1'b0;
    end else if (pfd_stb_i) begin
      if (chirp_begin) begin
        ctx_q.start        <= prep_start;
        ctx_q.start_sat    <= prep_start_sat;
        ctx_q.slope        <= prep_slope;
        ctx_q.ret_step     <= prep_ret_step;
        hold_pcode_q       <= entry_pcode_q;
        hold_tx_mask_q     <= prep_tx_mask;
        cur_ramp_last_q    <= prep_ramp_last;
        cur_ret_last_q     <= prep_ret_last;
        cur_ret_pen_q      <= prep_ret_pen;
        cur_adc_first_q    <= prep_adc_first;
        cur_adc_stop_q     <= prep_adc_stop;
        cur_adc_en_q       <= prep_adc_en;
        next_start_valid_q <= 1'b0;
      end else if (prep_ready && rec_q.in_frame && rec_q.phase != PhaseReturn) begin
        ctx_q.next_start   <= prep_start;
        next_start_valid_q <= 1'b1;
      end
    end
  end

  // Find the frame range as it will run
  assign last_entry = (frame_cfg_i.last < frame_cfg_i.first) ? frame_cfg_i.first : frame_cfg_i.last;
  assign last_loop = (frame_cfg_i.loops == '0) ? '0 : frame_cfg_i.loops - LoopW'(1);
  assign at_last_entry = cur_idx_q == last_entry;
  assign at_last_loop = cur_loop_q == last_loop;

  // Advance the entry index one clock after each chirp start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_idx_q     <= '0;
      cur_loop_q    <= '0;
      cur_last_q    <= 1'b0;
      advance_q     <= 1'b0;
      chirp_fetch_q <= 1'b0;
      next_idx_q    <= '0;
      next_loop_q   <= '0;
    end else begin
      advance_q <= pfd_stb_i && chirp_begin;
      if (pfd_stb_i && chirp_begin) begin
        cur_idx_q  <= next_idx_q;
        cur_loop_q <= next_loop_q;
      end
      if (advance_q) begin
        cur_last_q    <= at_last_entry && at_last_loop;
        chirp_fetch_q <= 1'b1;
        if (at_last_entry) begin
          next_idx_q  <= frame_cfg_i.first;
          next_loop_q <= at_last_loop ? '0 : cur_loop_q + LoopW'(1);
        end else begin
          next_idx_q  <= cur_idx_q + ChirpIdxW'(1);
          next_loop_q <= cur_loop_q;
        end
      end else if (start_chirp_fetch) begin
        chirp_fetch_q <= 1'b0;
      end
      if (apply) begin
        next_idx_q  <= commit_idx_q;
        next_loop_q <= '0;
      end
    end
  end

  // Choose the next table fetch
  assign fetch_ack = fetch_req_q && fetch_rsp_i.ack;
  assign commit_window = !rec_q.in_frame && settle_done && !sync_hit && !advance_q;
  assign start_chirp_fetch = !fetch_req_q && chirp_fetch_q && !advance_q;
  assign start_commit_fetch = !fetch_req_q && !chirp_fetch_q && (commit_state_q == CommitIdle)
                              && commit_pending_i && commit_window;

  // Hold the request until its acknowledge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_req_q    <= 1'b0;
      fetch_shadow_q <= 1'b0;
      fetch_idx_q    <= '0;
    end else if (fetch_ack) begin
      fetch_req_q <= 1'b0;
    end else if (start_chirp_fetch) begin
      fetch_req_q    <= 1'b1;
      fetch_shadow_q <= 1'b0;
      fetch_idx_q    <= next_idx_q;
    end else if (start_commit_fetch) begin
      fetch_req_q    <= 1'b1;
      fetch_shadow_q <= 1'b1;
      fetch_idx_q    <= shadow_first_i;
    end
  end

  // Predict the PFD edge one clock ahead
  // The strobe is high exactly one clock in three, so two clocks without it
  // announce the next one. The hold below reads this register rather than the
  // late strobe, which keeps the strobe off the apply path.
  logic stb_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stb_next_q <= 1'b0;
    end else begin
      stb_next_q <= !pfd_stb_i && !stb_prev_q;
    end
  end

  // Hold the commit for events that will start a frame
  // An event in bit j belongs to the PFD cycle j before this one, and its due
  // edge refuses it when a frame was busy in that cycle. An event seen in this
  // clock belongs to the previous cycle when the pin was sampled at that
  // cycle's last edge, and to the next cycle when a trigger meets a PFD edge.
  logic [EventW-1:0] event_busy;
  logic              seen_busy;

  assign event_busy = {sync_busy_q, out_busy_q || out_end_q[0], out_busy_q};
  assign seen_busy = sync_src_i ? out_busy_q && !(stb_next_q && out_rec_i.frame_end)
                                : out_busy_q || (stb_prev_q && out_end_q[0]);
  assign sync_hit = (event_seen && event_armed && !seen_busy) || (|(armed_q & ~event_busy))
                    || rec_q.in_frame;

  // Apply the commit unless a sync got in first
  // The apply is withheld in the clock a sync that will start a frame is
  // detected, so that a sync and an apply in one clock start the frame on the
  // old configuration. It also waits out the last output cycle of a frame,
  // where it would come too late for the arm clear of a count it lowers.
  assign apply = (commit_state_q == CommitApply) && !sync_hit && !out_rec_i.frame_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_state_q <= CommitIdle;
      commit_abort_q <= 1'b0;
      commit_entry_q <= '0;
      commit_pcode_q <= '0;
      commit_idx_q   <= '0;
    end else begin
      unique case (commit_state_q)
        CommitIdle: begin
          if (start_commit_fetch) begin
            commit_state_q <= CommitFetch;
            commit_abort_q <= 1'b0;
            commit_idx_q   <= shadow_first_i;
          end
        end
        CommitFetch: begin
          if (sync_hit) begin
            commit_abort_q <= 1'b1;
          end
          if (fetch_ack) begin
            commit_entry_q <= fetch_rsp_i.chirp;
            commit_pcode_q <= fetch_rsp_i.pcode;
            if (commit_abort_q || sync_hit) begin
              commit_state_q <= CommitIdle;
            end else begin
              commit_state_q <= CommitApply;
            end
          end
        end
        CommitApply: begin
          if (apply) begin
            commit_state_q <= CommitHold;
          end else if (sync_hit) begin
            commit_state_q <= CommitIdle;
          end
        end
        CommitHold: begin
          if (!commit_pending_i) begin
            commit_state_q <= CommitIdle;
          end
        end
        default: begin
          commit_state_q <= CommitIdle;
        end
      endcase
    end
  end

  // Store fetched entries
  // The first entry of a frame comes from the commit buffer or from the fetch
  // that follows the last chirp of the previous frame, so the active tables
  // are never read before the first commit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q       <= '0;
      entry_pcode_q <= '0;
      entry_valid_q <= 1'b0;
    end else begin
      if (fetch_ack && !fetch_shadow_q) begin
        entry_q       <= fetch_rsp_i.chirp;
        entry_pcode_q <= fetch_rsp_i.pcode;
        entry_valid_q <= 1'b1;
      end else if (apply) begin
        entry_q       <= commit_entry_q;
        entry_pcode_q <= commit_pcode_q;
        entry_valid_q <= 1'b1;
      end else if (pfd_stb_i && chirp_begin) begin
        entry_valid_q <= 1'b0;
      end
    end
  end

  // Drive the outputs
  assign commit_apply_o        = apply;
  assign arm_clear_o           = arm_clear_q;
  assign fetch_req_o           = fetch_req_q;
  assign fetch_shadow_o        = fetch_shadow_q;
  assign fetch_idx_o           = fetch_idx_q;
  assign rec_o                 = rec_q;
  assign ctx_o                 = ctx_q;
  assign hold_pcode_o          = hold_pcode_q;
  assign hold_tx_mask_o        = hold_tx_mask_q;
  assign flag_sync_o           = flag_sync_q;
  assign flag_config_o         = flag_config_q;

  assign status_o.armed        = arm_i;
  assign status_o.waiting      = arm_i && !rec_q.in_frame && !out_busy_q;
  assign status_o.lead_running = rec_q.in_frame;
  assign status_o.out_running  = out_busy_q;

  // Mark inputs that the sequencer does not use
  logic unused_inputs;
  assign unused_inputs = ^{frame_cfg_i.advance, out_rec_i.in_frame, out_rec_i.frame_start,
                           out_rec_i.chirp_start, out_rec_i.phase, out_rec_i.profile,
                           out_rec_i.k, out_rec_i.adc, out_rec_i.chirp
                           };

  // Check the stages and the handshake
  if (EventW < 2 || SyncStages < 2 || SyncStages > 6) begin : g_bad_sync
    $fatal(1, "imf_seq: sync latency does not fit the lead timeline");
  end

  if (EventW != 3) begin : g_bad_busy
    $fatal(1, "imf_seq: the busy history of events in flight covers three PFD cycles");
  end

  `IMF_ASSERT(FetchHold_A, fetch_req_o && !fetch_rsp_i.ack |=> fetch_req_o && $stable(fetch_idx_o)
                           && $stable(fetch_shadow_o))
  `IMF_ASSERT(FetchAckOnReq_A, fetch_rsp_i.ack |-> fetch_req_o)
  `IMF_ASSERT(ArmedHasEvent_A, !(|(armed_q & ~event_q)))
  `IMF_ASSERT(FrameStartReady_A, accept |-> prep_ready)
  `IMF_ASSERT(ChirpStartReady_A, pfd_stb_i && chirp_begin |-> prep_ready)
  `IMF_ASSERT(NextStartReady_A, rec_o.phase == PhaseReturn |-> next_start_valid_q)
  `IMF_ASSERT(ApplyOutsideFrame_A, commit_apply_o |-> !rec_o.in_frame)
  `IMF_ASSERT(ApplyPending_A, commit_apply_o |-> commit_pending_i)
  `IMF_ASSERT_STB(ChirpStartIdle_A,
                  rec_d.chirp_start |-> rec_d.phase == PhaseIdle && rec_d.k <= -k_t'(MinIdle))
  `IMF_ASSERT_STB(KStep_A,
                  rec_q.in_frame && rec_d.in_frame && !rec_d.chirp_start |-> rec_d.k == k_next)
  `IMF_ASSERT_STB(RampFromIdle_A,
                  rec_q.phase == PhaseIdle && rec_d.phase == PhaseRamp |-> rec_q.k == -k_t'(1))
  `IMF_ASSERT_STB(FrameEndLast_A, rec_q.frame_end |-> !rec_d.in_frame)
  `IMF_ASSERT_KNOWN(RecKnown_A, rec_o)

`ifndef SYNTHESIS
  // Check the hold spacing and the sync latency
  // PFD edges are numbered from 1 after each reset, and a clock before the
  // first of them belongs to the cycle of edge 0, as the slot logic sees it.
  int unsigned     since_chirp;
  longint unsigned clock_count;
  longint unsigned edge_count;
  longint unsigned pfd_edges   [$];
  longint unsigned sync_expect [$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_chirp <= 0;
      clock_count <= 0;
      edge_count  <= 0;
      pfd_edges.delete();
      sync_expect.delete();
    end else begin
      longint unsigned now;
      longint unsigned edge_now;
      now      = clock_count + 1;
      edge_now = edge_count;
      clock_count <= now;
      if (pfd_stb_i) begin
        edge_now = edge_count + 1;
        edge_count <= edge_now;
        pfd_edges.push_back(now);
        if (pfd_edges.size() > 4) begin
          void'(pfd_edges.pop_front());
        end

        // Check chirp start spacing against the event delay
        if (rec_d.chirp_start) begin
          if (since_chirp != 0 && since_chirp <= LeadD) begin
            $error("%m: chirp starts %0d PFD cycles apart overwrite the holding register",
                   since_chirp);
          end
          since_chirp <= 1;
        end else if (since_chirp != 0) begin
          since_chirp <= since_chirp + 1;
        end

        // Check that each event meets the start edge of its own cycle
        if (sync_due != (sync_expect.size() != 0 && sync_expect[0] == edge_now)) begin
          $error("%m: sync event does not reach the frame start edge %0d PFD cycles after it",
                 EventW);
        end
        while (sync_expect.size() != 0 && sync_expect[0] <= edge_now) begin
          void'(sync_expect.pop_front());
        end
      end

      // Number the edge at which the event is due
      if (event_seen) begin
        longint unsigned sample_clock;
        longint unsigned due_edge;
        sample_clock = sync_src_i ? now : now - longint'(SyncStages);
        due_edge     = edge_now + longint'(EventW);
        foreach (pfd_edges[i]) begin
          if (pfd_edges[i] > sample_clock) begin
            due_edge = due_edge - 1;
          end
        end
        if (sync_expect.size() == 0 || sync_expect[$] != due_edge) begin
          sync_expect.push_back(due_edge);
        end
      end
    end
  end

  // Keep the busy judgement of each event in flight
  logic [EventW-1:0] judged_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      judged_q <= '0;
    end else begin
      logic [EventW-1:0] kept;
      logic [EventW-1:0] older;
      kept  = pfd_stb_i ? {judged_q[EventW-2:0], 1'b0} : judged_q;
      older = pfd_stb_i ? {event_q[EventW-2:0], 1'b0} : event_q;
      judged_q <= (kept & older) | ({EventW{seen_busy}} & event_d & ~older);
    end
  end

  // Check that an event holds the commit exactly when it will start a frame
  // The judgement of the clock that saw the event must last to its due edge,
  // where the top bit of event_busy is sync_busy_q. Only a frame started by
  // an earlier event in between may change it.
  `IMF_ASSERT(EventBusyKept_A, |(armed_q & (judged_q ^ event_busy)) |-> rec_q.in_frame)
`endif

endmodule
