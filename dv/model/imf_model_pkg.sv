// Transaction-level model

package imf_model_pkg;

  import imf_pkg::*;
  import imf_mon_model_pkg::*;
  import imf_cal_model_pkg::*;

  localparam longint FcwLimit = (longint'(1) << FcwW) - 1;
  localparam int unsigned RingSize = 64;
  localparam int CommitGap = 4;
  localparam int CommitSlack = 8;
  localparam int CalOutsideApply = 4;
  localparam int MonFlagSlack = 4;
  localparam int RegAccessClocks = 2;

  // Word 1 bits of a chirp entry that are not reserved, and the select fields in the 64-bit entry
  localparam bit [31:0] ChirpWord1Mask = (32'(1) << ProfileW) - 1 |
      ((32'(1) << TxIdxW) - 1) << ChirpTxSelLsb | 32'(1) << ChirpTxSelEnBit;
  localparam int unsigned ChirpSelLsb = 32 + ChirpTxSelLsb;
  localparam int unsigned ChirpSelEnBit = 32 + ChirpTxSelEnBit;

  // Latest engine swap request of an update after the ramp end of its pass, in clocks: the
  // monitor and event delay (27), drain (2), division (49), root (25), decision (1), the update
  // bound of the specification (900) and the report register (1), inside the specification's
  // report bound of 1,030. Each bus access to a bank RAM adds one.
  localparam int CalRequestLatest = MonPipeLat + 2 + 49 + 25 + 1 + 900 + 1;

  // Clocks by which the engine model's ramp end and chirp start lie before the clock in which the
  // design's engine sees them
  localparam int CalEventSkew = 1;

  // Clocks around a report clock in which a commit, whose apply clock the model knows only to its
  // PFD cycle, may come before or after the report
  localparam int CalCommitSpread = 12;

  // Expected values of one lead cycle
  typedef struct {
    longint fcw;
    longint corrected;
    int unsigned modulus;
    bit chirp_start;
    bit frame_start;
    bit [NumTx-1:0] tx_en;
    bit adc_valid;
    bit [PcodeW-1:0] tx_phase;
    bit in_frame;
    imf_phase_e phase;
    int unsigned profile;
    longint k;
    longint unsigned serial;
    bit has_alt;
    int unsigned alt_modulus;
    int unsigned fork_id;
  } imf_expect_t;

  // Modulator registers
  typedef struct {
    longint acc1;
    longint acc2;
    longint acc3;
    int carry2_d1;
    int carry3_d1;
    int carry3_d2;
  } imf_mash_state_t;

  // Swap request of the calibration engine, made at a clock between early and late. A request
  // of an update that a CAL_CTRL write or a commit may have cut short is optional until the
  // design shows whether it came, and keeps the status from before the report.
  typedef struct {
    int unsigned profile;
    longint early;
    longint late;
    longint access_base;
    bit optional;
    bit update;
    bit came;
    longint boundary;
    imf_cal_model_status_t prior;
    bit [NumFlags-1:0] flags_before;
    int unsigned passes_after;
  } imf_cal_swap_t;

  // Engine input, handed over in clock order
  typedef enum int {
    CalEvSettings,
    CalEvCommit,
    CalEvTouch,
    CalEvSwap,
    CalEvChirpStart,
    CalEvSample,
    CalEvRampEnd
  } imf_cal_event_e;

  typedef struct {
    imf_cal_event_e kind;
    longint clk;
    longint unsigned order;
    int unsigned profile;
    longint unsigned serial;
    longint ramp_end_clk;
    imf_cal_model_cfg_t cfg;
    imf_cal_sample_t sample;
  } imf_cal_event_t;

  // One chirp as the sequencer runs it
  class imf_chirp_txn;
    longint unsigned number;
    int unsigned entry;
    int unsigned profile;
    longint idle_len;
    longint ramp_len;
    longint ret_len;
    longint start_word;
    longint next_start;
    longint slope;
    longint ret_step;
    longint adc_start;
    longint adc_len;
    bit [NumTx-1:0] tx_mask;
    bit tx_sel_en;
    int unsigned tx_sel;
    bit pd_en;
    bit pd_bank;
    longint pd_step;
    bit [PcodeW-1:0] pcode;
    bit clamped;
    bit last;
    longint lead_start;

    function longint length();
      return idle_len + ramp_len + ret_len;
    endfunction

    function string describe();
      return $sformatf(
          "chirp %0d entry %0d profile %0d select %0d/%0d lead %0d idle %0d ramp %0d return %0d S 0x%0h next 0x%0h",
          number,
          entry,
          profile,
          tx_sel_en,
          tx_sel,
          lead_start,
          idle_len,
          ramp_len,
          ret_len,
          start_word,
          next_start
      );
    endfunction
  endclass

  // Frame parameters captured at its sync event
  class imf_frame_txn;
    int unsigned first;
    int unsigned entries;
    longint unsigned loops;
    longint unsigned total;
    int unsigned advance;
    longint sync_cycle;
    longint lead_start;
  endclass

  class imf_model;

    // Register mirror
    bit [31:0] shadow_prof[NumProfiles][8];
    bit [31:0] active_prof[NumProfiles][8];
    bit [31:0] shadow_range;
    bit [31:0] shadow_loops;
    bit [31:0] shadow_count;
    bit [31:0] shadow_advance;
    bit [31:0] active_range;
    bit [31:0] active_loops;
    bit [31:0] active_count;
    bit [31:0] active_advance;
    bit [31:0] irq_en;
    bit [31:0] park;
    bit [31:0] mash_ctrl;
    bit [31:0] mash_seed;
    bit [31:0] mod_limits;
    bit [31:0] cal_ctrl;
    bit [31:0] cal_scale;
    bit [31:0] cal_beat_nom;
    bit [31:0] cal_conv_thr;
    bit [31:0] cal_min_samples;
    bit [31:0] mon_cfg;
    bit [31:0] mon_latency;
    bit [NumFlags-1:0] flags;

    // Control state
    bit arm;
    bit sync_src;
    longint last_event_cycle;
    bit commit_pending;
    bit arm_after_commit;
    longint arm_commit_clk;
    bit config_valid;
    bit cal_touched;
    longint last_commit_clk;
    longint current_clk;
    longint unsigned frames_this_arm;
    longint arm_clear_cycle;
    longint arm_end_clk;
    longint pfd_clk;
    longint idle_apply_delay;
    longint idle_apply_clk;
    longint lead_end;
    longint commit_apply_lead;
    longint commit_end_lead;

    // An arm and commit write whose apply may come before or after the arm clear at edge
    // arm_open_end_clk, with the latest apply clock
    bit arm_open;
    bit arm_open_late;
    longint arm_open_end_clk;
    longint arm_open_last;

    // Tables: two RAMs each, one active and one shadow
    bit [63:0] chirp_ram[2][NumChirps];
    bit chirp_known[2][NumChirps];
    bit [PcodeW-1:0] pcode_ram[2][NumPcodes];
    bit pcode_known[2][NumPcodes];
    bit table_active;
    bit [31:0] chirp_stage;
    bit [31:0] pcode_stage[3];
    int pd_table[2][NumProfiles][PdEntries];
    bit pd_known[2][NumProfiles][PdEntries];
    bit [NumProfiles-1:0] pd_sel;
    bit [NumProfiles-1:0] pd_pend;
    longint swap_end_lead;
    bit [NumProfiles-1:0] roles_sel;
    bit [NumProfiles-1:0] roles_pend;
    longint roles_clk;

    // Sequencer
    imf_frame_txn frame;
    bit frame_pending;
    bit lead_running;
    longint out_busy_end;
    imf_chirp_txn chirp;
    imf_chirp_txn next_chirp;
    longint chirp_pos;
    longint unsigned chirp_number;
    imf_chirp_txn chirp_log[$];

    // Ramp
    longint fcw_hold;
    longint fcw_prev;
    longint ret_value;

    // Modulator
    imf_mash_state_t mash;
    bit [LfsrW-1:0] lfsr;
    bit seed_load;
    bit [LfsrW-1:0] seed_value;

    // Events and output timeline
    bit [PcodeW-1:0] phase_hold;
    bit [PcodeW-1:0] offset_held;
    longint unsigned offsets_taken;
    imf_expect_t ring[RingSize];
    longint last_lead;
    longint unsigned frame_ctr;
    longint unsigned chirp_ctr;
    longint unsigned chirp_starts;
    longint unsigned frame_starts;
    longint unsigned range_events;
    longint unsigned clamp_events;
    longint unsigned pd_unknown_reads;
    longint last_activity;
    string notes[$];

    // Calibration chain: monitor, engine swap requests and the open fork between two swap
    // boundaries
    imf_mon_model mon;
    longint now_clk;
    longint unsigned chirp_serial;
    imf_cal_model cal;
    imf_cal_event_t cal_events[$];
    longint unsigned cal_event_order;
    longint cal_window_end;
    bit cal_swap_guessed;
    longint unsigned pd_bus_accesses;
    imf_phase_e out_phase_prev;
    longint unsigned cal_passes_seen;
    imf_cal_pass_t last_pass;
    bit cal_trace;
    longint unsigned cal_reads_checked;
    longint unsigned cal_reads_unsettled;
    longint unsigned cal_updates_seen;
    imf_cal_swap_t cal_swaps[$];
    imf_cal_swap_t fork_req;

    // The last pass whose report a CAL_CTRL write or a commit may still cut, and the clock from
    // which chirps count for a pass
    bit cal_open;
    imf_cal_pass_e cal_open_result;
    int unsigned cal_open_profile;
    longint cal_open_ramp_end;
    imf_cal_model_status_t cal_open_before;
    bit [NumFlags-1:0] cal_open_flags;
    longint cal_count_from;
    bit cal_status_open;
    imf_cal_model_status_t cal_status_prior;
    bit [NumFlags-1:0] cal_status_flags;
    int unsigned cal_status_after;
    longint unsigned cal_cuts;
    longint unsigned cal_cuts_open;
    longint unsigned cal_cuts_resolved;
    bit fork_open;
    int unsigned fork_count;
    int unsigned fork_profile;
    longint fork_lead;
    longint fork_clk;
    bit fork_alt_bank;
    imf_mash_state_t fork_mash;
    bit fork_choice[int unsigned];
    longint unsigned fork_primary;
    longint unsigned fork_alternate;
    longint unsigned fork_undecided;

    function new();
      cal_trace = $test$plusargs("CAL_TRACE");
      reset();
    endfunction

    // Return every register to its reset value
    function void reset();
      foreach (shadow_prof[p, w]) begin
        shadow_prof[p][w] = '0;
        active_prof[p][w] = '0;
      end
      shadow_range = '0;
      shadow_loops = 32'd1;
      shadow_count = 32'd1;
      shadow_advance = '0;
      active_range = '0;
      active_loops = 32'd1;
      active_count = 32'd1;
      active_advance = '0;
      irq_en = '0;
      park = 32'(ParkReset);
      mash_ctrl = '0;
      mash_seed = 32'(SeedReset);
      mod_limits = {16'd0, ModMaxReset, ModMinReset};
      cal_ctrl = 32'h0008_0400;
      cal_scale = '0;
      cal_beat_nom = '0;
      cal_conv_thr = '0;
      cal_min_samples = 32'd64;
      mon_cfg = 32'h0008_0200;
      mon_latency = '0;
      flags = '0;
      arm = 0;
      sync_src = 0;
      last_event_cycle = -1;
      commit_pending = 0;
      arm_after_commit = 0;
      arm_commit_clk = -1000;
      config_valid = 0;
      cal_touched = 0;
      last_commit_clk = -1000;
      frames_this_arm = 0;
      arm_clear_cycle = -1;
      arm_end_clk = -1000;
      pfd_clk = -1000;
      idle_apply_delay = -1;
      idle_apply_clk = -1;
      lead_end = -1000;
      commit_apply_lead = -1;
      commit_end_lead = -1000;
      arm_open = 0;
      arm_open_late = 0;
      arm_open_end_clk = -1000;
      arm_open_last = -1000;

      // Mark tables undefined
      foreach (chirp_known[t, j]) chirp_known[t][j] = 0;
      foreach (pcode_known[t, j]) pcode_known[t][j] = 0;
      foreach (pd_known[b, p, i]) pd_known[b][p][i] = 0;
      table_active = 0;
      chirp_stage  = '0;
      foreach (pcode_stage[w]) pcode_stage[w] = '0;
      pd_sel = '0;
      pd_pend = '0;
      swap_end_lead = -1;
      roles_sel = '0;
      roles_pend = '0;
      roles_clk = -1000;

      frame = null;
      frame_pending = 0;
      lead_running = 0;
      out_busy_end = -1;
      chirp = null;
      next_chirp = null;
      chirp_pos = 0;
      chirp_number = 0;
      chirp_log.delete();

      fcw_hold = longint'(ParkReset) << SubW;
      fcw_prev = fcw_hold;
      ret_value = fcw_hold;

      mash = '{default: 0};
      lfsr = SeedReset;
      seed_load = 0;
      seed_value = '0;

      phase_hold = '0;
      offset_held = '0;
      offsets_taken = 0;
      foreach (ring[i]) ring[i] = '{phase: PhaseOff, default: 0};
      last_lead = -1;
      frame_ctr = 0;
      chirp_ctr = 0;
      chirp_starts = 0;
      frame_starts = 0;
      range_events = 0;
      clamp_events = 0;
      pd_unknown_reads = 0;
      last_activity = 0;

      if (mon == null) mon = new();
      mon.reset();
      if (cal == null) cal = new();
      cal.reset();
      cal_events.delete();
      cal_event_order = 0;
      cal_window_end = -1;
      cal_swap_guessed = 0;
      pd_bus_accesses = 0;
      out_phase_prev = PhaseOff;
      cal_passes_seen = 0;
      cal_reads_checked = 0;
      cal_reads_unsettled = 0;
      cal_updates_seen = 0;
      now_clk = 0;
      chirp_serial = 0;
      cal_swaps.delete();
      cal_open = 0;
      cal_status_open = 0;
      cal_count_from = -1;
      cal_cuts = 0;
      cal_cuts_open = 0;
      cal_cuts_resolved = 0;
      fork_open = 0;
      fork_count = 0;
      fork_primary = 0;
      fork_alternate = 0;
      fork_undecided = 0;
      fork_choice.delete();
    endfunction

    // Clamp to the FCW range and flag
    function longint sat(longint value);
      if (value < 0) begin
        flags[FlagModRange] = 1;
        range_events++;
        return 0;
      end
      if (value > FcwLimit) begin
        flags[FlagModRange] = 1;
        range_events++;
        return FcwLimit;
      end
      return value;
    endfunction

    function bit lead_busy();
      return frame_pending || lead_running;
    endfunction

    function bit out_busy(longint cycle);
      return frame_pending || lead_running || cycle <= out_busy_end;
    endfunction

    function bit cal_owns(int unsigned p);
      return cal_ctrl[0] && (cal_ctrl[6:4] == p[2:0]);
    endfunction

    // Profile fields
    function longint prof_start(int unsigned p);
      return longint'(active_prof[p][0][30:0]);
    endfunction

    function longint start_word(int unsigned entry_index);
      bit [63:0] entry;
      int unsigned p;
      longint offset;
      entry = chirp_ram[table_active][entry_index];
      p = entry[34:32];
      offset = longint'($signed(entry[15:0]));
      return sat((prof_start(p) << SubW) + (offset << OffsetLsb));
    endfunction

    // Build chirp number n of the running frame
    function imf_chirp_txn build_chirp(longint unsigned n, longint lead);
      imf_chirp_txn c;
      bit [63:0] entry;
      int unsigned p;
      longint idle;
      longint unsigned next_n;
      int unsigned next_entry;
      c = new();
      c.number = n;
      c.entry = (frame.first + int'(n % frame.entries)) % NumChirps;
      c.lead_start = lead;
      if (!chirp_known[table_active][c.entry])
        notes.push_back($sformatf("model: chirp entry %0d used before it was written", c.entry));
      entry = chirp_ram[table_active][c.entry];
      p = entry[34:32];
      c.profile = p;
      idle = longint'(active_prof[p][2][15:0]) + longint'(entry[23:16]);
      c.idle_len = (idle < MinIdle) ? MinIdle : idle;
      c.ramp_len = (active_prof[p][2][31:16] < MinRamp) ? MinRamp : active_prof[p][2][31:16];
      c.ret_len = (active_prof[p][3][15:0] < MinReturn) ? MinReturn : active_prof[p][3][15:0];
      c.clamped = (idle < MinIdle) || (active_prof[p][2][31:16] < MinRamp) ||
          (active_prof[p][3][15:0] < MinReturn);
      c.start_word = start_word(c.entry);
      c.last = (n + 1 == frame.total);
      next_n = c.last ? 0 : n + 1;
      next_entry = (frame.first + int'(next_n % frame.entries)) % NumChirps;
      c.next_start = start_word(next_entry);
      c.slope = longint'($signed(active_prof[p][1]));
      c.ret_step = longint'(active_prof[p][4]);
      c.adc_start = longint'(active_prof[p][5][15:0]);
      c.adc_len = longint'(active_prof[p][5][31:16]);
      c.tx_sel_en = entry[ChirpSelEnBit];
      c.tx_sel = entry[ChirpSelLsb+:TxIdxW];
      c.tx_mask = active_prof[p][6][15:0];
      if (c.tx_sel_en) c.tx_mask &= NumTx'(1) << c.tx_sel;
      c.pd_en = active_prof[p][6][16];
      c.pd_step = longint'(active_prof[p][7]);
      if (!pcode_known[table_active][entry[31:24]])
        notes.push_back($sformatf("model: phase code %0d used before it was written", entry[31:24]
                        ));
      c.pcode = pcode_ram[table_active][entry[31:24]];
      return c;
    endfunction

    // Apply pending bank swaps, at a lead cycle start with the roles of the previous cycle kept
    function void apply_swaps(bit at_cycle = 1);
      if (at_cycle) note_roles();
      for (int p = 0; p < NumProfiles; p++)
        if (pd_pend[p]) cal_post(CalEvSwap, now_clk, p);
      pd_sel ^= pd_pend;
      pd_pend = '0;
    endfunction

    // Keep the roles that bus accesses see until the toggle has reached them. A swap applied at
    // the start of a lead cycle toggles at its second edge, which a PD_STATUS read sees from the
    // next PFD edge on and a bank write one clock later.
    function void note_roles();
      roles_sel = pd_sel;
      roles_pend = pd_pend;
      roles_clk = now_clk;
    endfunction

    function bit [NumProfiles-1:0] seen_sel(longint clk, int unsigned lag);
      return (clk < roles_clk + longint'(ClocksPerPfd + lag)) ? roles_sel : pd_sel;
    endfunction

    function bit [NumProfiles-1:0] seen_pend(longint clk, int unsigned lag);
      return (clk < roles_clk + longint'(ClocksPerPfd + lag)) ? (roles_pend | pd_pend) : pd_pend;
    endfunction

    // Copy shadow to active and swap tables
    function void apply_commit();
      foreach (shadow_prof[p, w]) active_prof[p][w] = shadow_prof[p][w];
      active_range   = shadow_range;
      active_loops   = shadow_loops;
      active_count   = shadow_count;
      active_advance = shadow_advance;
      if (shadow_range[15:8] < shadow_range[7:0]) flags[FlagConfig] = 1;
      if (shadow_loops[15:0] == 0) flags[FlagConfig] = 1;
      table_active   = !table_active;
      commit_pending = 0;
      config_valid   = 1;
      cal_post(CalEvCommit, now_clk);
      if (arm_after_commit) begin
        arm_after_commit = 0;
        set_arm();
      end
      // A count lowered below the frames run ends arming with the frame that just ran
      if (arm && last_lead <= out_busy_end && active_count[15:0] != 0 &&
          frames_this_arm >= active_count[15:0])
        arm_clear_cycle = out_busy_end + 1;
    endfunction

    // A write that sets arm starts the frame count, one that finds it set changes nothing
    function void set_arm();
      if (!arm) begin
        frames_this_arm = 0;
        arm_clear_cycle = -1;
        arm_open = 0;
      end
      arm = 1;
    endfunction

    // A write that clears arm also drops an arm waiting for a commit
    function void disarm();
      arm = 0;
      arm_after_commit = 0;
      arm_clear_cycle = -1;
      arm_open = 0;
    endfunction

    // Arm as a CTRL write that completes at this edge leaves it, taken before a sync_i event
    // at the same edge. The commit of that write still waits, so the event's frame runs on the
    // old configuration.
    function void arm_write_first(bit [15:0] paddr, bit [31:0] wdata, bit [3:0] strb);
      if ({paddr[15:2], 2'b00} != RegCtrl || !strb[0]) return;
      if (!wdata[0]) begin
        disarm();
      end else if (!wdata[2] && config_valid) begin
        set_arm();
      end
    endfunction

    // Arm and output busy as a register read sees them, after its setup edge. The last counted
    // frame clears arm one clock before the edge at which the model steps past it.
    function bit arm_at_setup(longint clk);
      return arm || clk == arm_end_clk;
    endfunction

    function longint setup_cycle(longint clk, longint cycle);
      return (clk - RegAccessClocks >= pfd_clk) ? cycle : cycle - 1;
    endfunction

    // Apply an arm and commit write that was seen to wait past the clear, once its latest
    // apply clock has passed
    function void arm_open_settle();
      if (arm_open && arm_open_late && now_clk > arm_open_last) set_arm();
    endfunction

    // A CTRL read tells which outcome an open arm and commit write took. A read set up before
    // the clear edge E - 1 shows arm set either way, and commit clear only after an apply
    // before the clear.
    function void ctrl_seen(longint clk, bit [31:0] value);
      if (!arm_open) return;
      if (clk - RegAccessClocks < arm_open_end_clk - 1) begin
        if (!value[2]) arm_open = 0;
        return;
      end
      if (value[0] && value[2]) begin
        notes.push_back($sformatf("model: CTRL 0x%0h after the arm clear, with a commit pending",
                                  value));
      end else if (value[0]) begin
        set_arm();
      end else if (value[2]) begin
        arm_open_late = 1;
      end else if (arm_open_late) begin
        notes.push_back("model: CTRL shows an arm and commit write applied before the arm clear after it waited past it");
        arm_open = 0;
      end else begin
        arm_open = 0;
      end
    endfunction

    // Sync event seen in PFD cycle P
    // A second event in the same PFD cycle is the same event.
    function void sync_event(longint cycle);
      if (cycle == last_event_cycle) return;
      last_event_cycle = cycle;

      // Take arm as modelled when no read has told the outcome of an open arm and commit write
      arm_open_settle();
      if (arm_open && !arm_open_late && now_clk > arm_open_end_clk) begin
        $display("model: arm and commit write applied before or after the arm clear not told apart at a sync event, the earlier taken");
        arm_open = 0;
      end
      if (out_busy(cycle)) begin
        flags[FlagSyncFrame] = 1;
        return;
      end
      if (!arm) return;
      frame = new();
      frame.first = active_range[7:0];
      frame.entries = (active_range[15:8] < active_range[7:0]) ? 1 :
          active_range[15:8] - active_range[7:0] + 1;
      frame.loops = (active_loops[15:0] == 0) ? 1 : active_loops[15:0];
      frame.total = frame.loops * frame.entries;
      frame.advance = active_advance[5:0];
      frame.sync_cycle = cycle;
      frame.lead_start = cycle + SyncToChirp - LeadD;
      frame_pending = 1;
      frames_this_arm++;
    endfunction

    // Advance the lead timeline by one PFD cycle
    function void step(longint lead);
      imf_expect_t e;
      longint fcw;
      longint corr;
      longint corr_alt;
      longint k;
      int dither;
      e = '{phase: PhaseOff, default: 0};
      e.phase = PhaseOff;
      last_lead = lead;
      pfd_clk = now_clk;
      arm_open_settle();

      // A commit waits CommitGap cycles after the end of the last lead frame
      if (commit_pending && commit_apply_lead >= 0 && lead >= commit_apply_lead) begin
        commit_apply_lead = -1;
        apply_commit();
      end

      // Apply the swaps of the last chirp in the first cycle after the frame
      if (swap_end_lead >= 0 && lead == swap_end_lead) apply_swaps();
      if (swap_end_lead >= 0 && lead > swap_end_lead) swap_end_lead = -1;

      // The last counted frame has ended in the output timeline
      if (arm_clear_cycle >= 0 && lead >= arm_clear_cycle) begin
        arm = 0;
        arm_clear_cycle = -1;
        arm_end_clk = now_clk;
      end

      // Start the frame
      if (frame_pending && lead == frame.lead_start) begin
        frame_pending = 0;
        lead_running = 1;
        chirp_number = 0;
        chirp_pos = 0;
        chirp = null;
      end

      if (lead_running) begin
        // Open the next chirp
        if (chirp == null) begin
          apply_swaps();
          chirp = build_chirp(chirp_number, lead);
          cal_boundary(chirp.profile, lead);
          chirp.pd_bank = pd_sel[chirp.profile];
          chirp_serial++;
          chirp_log.push_back(chirp);
          if (chirp_log.size() > 64) void'(chirp_log.pop_front());
          if (chirp.clamped) flags[FlagConfig] = 1;
          chirp_pos = 0;
          phase_hold = chirp.pcode;
          e.chirp_start = 1;
          e.frame_start = (chirp_number == 0);
        end
        k = chirp_pos - chirp.idle_len;

        // Ramp word
        if (k <= 0) begin
          fcw = chirp.start_word;
          fcw_prev = fcw;
        end else if (k < chirp.ramp_len) begin
          fcw = sat(fcw_prev + chirp.slope);
          fcw_prev = fcw;
        end else if (k == chirp.ramp_len) begin
          fcw = sat(fcw_prev + chirp.slope);
          ret_value = fcw;
        end else begin
          if (chirp.next_start >= ret_value) begin
            if (chirp.next_start - ret_value <= chirp.ret_step) ret_value = chirp.next_start;
            else ret_value = ret_value + chirp.ret_step;
          end else begin
            if (ret_value - chirp.next_start <= chirp.ret_step) ret_value = chirp.next_start;
            else ret_value = ret_value - chirp.ret_step;
          end
          fcw = ret_value;
        end

        // Predistortion, and with a fork open the other bank's stream too
        corr = fcw;
        corr_alt = fcw;
        if (chirp.pd_en && k >= -longint'(frame.advance) &&
            k < chirp.ramp_len - longint'(frame.advance)) begin
          corr = sat(fcw + (correction(chirp, chirp.pd_bank, k + frame.advance) << PdLsb));
          if (fork_open && chirp.profile == fork_profile)
            corr_alt = clamp_fcw(fcw + (correction(chirp, fork_alt_bank, k + frame.advance) << PdLsb));
        end
        e.phase = (k < 0) ? PhaseIdle : (k < chirp.ramp_len) ? PhaseRamp : PhaseReturn;
        e.profile = chirp.profile;
        e.k = k;
        e.serial = chirp_serial;

        // Events
        e.in_frame = 1;
        if (k >= 0 && k < chirp.ramp_len) begin
          e.tx_en = chirp.tx_mask;
          e.adc_valid = (k >= chirp.adc_start) && (k < chirp.adc_start + chirp.adc_len);
        end
        fcw_hold = fcw;

        // Close the chirp and the frame
        chirp_pos++;
        if (chirp_pos == chirp.length()) begin
          if (chirp.last) begin
            lead_running = 0;
            out_busy_end = lead + LeadD;
            lead_end = lead;
            if (commit_pending) begin
              commit_apply_lead = lead + CommitGap + 1;
              commit_end_lead   = lead;
            end
            swap_end_lead = lead + 1;
            if (active_count[15:0] != 0 && frames_this_arm >= active_count[15:0])
              arm_clear_cycle = out_busy_end + 1;
          end
          chirp = null;
          chirp_number++;
        end
        last_activity = lead;
      end else begin
        fcw  = fcw_hold;
        corr = fcw;
        corr_alt = fcw;
      end

      // Modulate both streams with one dither bit
      dither = next_dither();
      if (fork_open) begin
        e.has_alt = 1;
        e.fork_id = fork_count;
        e.alt_modulus = mash_step(fork_mash, corr_alt, dither, 1'b0);
      end
      e.fcw = fcw;
      e.corrected = corr;
      e.tx_phase = phase_hold;
      e.modulus = mash_step(mash, corr, dither, 1'b1);
      ring[lead%RingSize] = e;

      // Outside a frame an engine swap has applied once its latest request clock has passed
      if (!lead_running && lead > lead_end) cal_swaps_outside();
    endfunction

    // Engine swap request for profile p, made at a clock from early to late
    function void cal_request(int unsigned p, longint early, longint late);
      imf_cal_swap_t req;
      req = '{default: 0};
      req.profile = p;
      req.early = early;
      req.late = late;
      req.access_base = longint'(pd_bus_accesses);
      req.boundary = -1;
      cal_swaps.push_back(req);
    endfunction

    function longint request_late(imf_cal_swap_t req);
      return req.late + longint'(pd_bus_accesses) - req.access_base;
    endfunction

    // Engine settings from the registers and the active configuration
    function imf_cal_model_cfg_t cal_settings();
      imf_cal_model_cfg_t c;
      int unsigned p;
      p = cal_ctrl[6:4];
      c = '{default: 0};
      c.en = cal_ctrl[0];
      c.freeze = cal_ctrl[1];
      c.profile = p;
      c.mu = cal_ctrl[11:8];
      c.chirps = cal_ctrl[23:16];
      c.scale = int'($signed(cal_scale[15:0]));
      c.beat_nom = int'($signed(cal_beat_nom));
      c.conv_thr = cal_conv_thr[17:0];
      c.min_samples = cal_min_samples[15:0];
      c.advance = active_advance[5:0];
      c.latency = mon_latency[7:0];
      c.latency_frac = mon_latency[11:8];
      c.pd_step = longint'(active_prof[p][7]);
      return c;
    endfunction

    // Queue an engine event in clock order
    function void cal_post(imf_cal_event_e kind, longint clk, int unsigned p = 0,
                           longint unsigned serial = 0, longint ramp_end_clk = 0);
      imf_cal_event_t ev;
      int at;
      ev = '{kind: CalEvSettings, default: 0};
      ev.kind = kind;
      ev.clk = clk;
      ev.order = cal_event_order++;
      ev.profile = p;
      ev.serial = serial;
      ev.ramp_end_clk = ramp_end_clk;
      ev.cfg = cal_settings();
      at = cal_events.size();
      while (at > 0 && cal_events[at-1].clk > clk) at--;
      cal_events.insert(at, ev);
    endfunction

    // Monitor results become engine samples at their hand-over clock
    function void cal_take_results();
      while (mon.results.size() > 0) begin
        imf_mon_result_t r;
        imf_cal_event_t ev;
        int at;
        r = mon.results.pop_front();
        ev = '{kind: CalEvSettings, default: 0};
        ev.kind = CalEvSample;
        ev.clk = r.out_clk;
        ev.order = cal_event_order++;
        ev.profile = r.profile;
        ev.serial = r.serial;
        ev.sample.chirp = int'(r.serial);
        ev.sample.k = int'(r.k);
        ev.sample.adc = r.adc;
        ev.sample.accepted = r.accepted;
        ev.sample.first = r.first;
        ev.sample.slope_err = r.slope_err;

        // Place the sample ahead of the chirp start and ramp end events of its clock. A strobe
        // sampled at a PFD edge belongs to the cycle before that edge, so the last ramp sample
        // of a pass is binned before the ramp end that evaluates the pass.
        at = cal_events.size();
        while (at > 0 && (cal_events[at-1].clk > ev.clk ||
                          (cal_events[at-1].clk == ev.clk &&
                           cal_events[at-1].kind inside {CalEvChirpStart, CalEvRampEnd})))
          at--;
        cal_events.insert(at, ev);
      end
    endfunction

    // Hand the due events to the engine and act on the passes that end
    function void cal_deliver();
      longint hold;
      cal_take_results();
      hold = cal_hold_clk();
      while (cal_events.size() > 0 && cal_events[0].clk <= now_clk && cal_events[0].clk < hold)
        cal_apply_event(cal_events.pop_front());
    endfunction

    function void cal_apply_event(imf_cal_event_t ev);
      imf_cal_pass_t pass;
      int active_words[PdEntries];
      int unsigned p;
      bit ends_pass;
      if (cal_trace && ev.kind != CalEvSample)
        $display("CAL_TRACE clk %0d: %s profile %0d chirp %0d at %0d, engine passes %0d",
                 ev.clk, ev.kind.name(), ev.profile, ev.serial, ev.ramp_end_clk,
                 cal.status.passes);
      case (ev.kind)
        CalEvSettings: begin
          ends_pass = (cal.cfg.en && !ev.cfg.en) || (ev.cfg.en && ev.cfg.profile != cal.cfg.profile);
          if (ends_pass) cal_cut(ev.clk, 1'b0);
          if ((ev.cfg.en && !cal.cfg.en) || (ev.cfg.en && ev.cfg.profile != cal.cfg.profile))
            cal_count_from = ev.clk;
          if ((ev.cfg.en && !cal.cfg.en) || ev.cfg.profile != cal.cfg.profile)
            cal_swap_guessed = 0;
          cal.set_cfg(ev.cfg);
        end
        CalEvCommit: begin
          if (cal.cfg.en) begin
            cal_cut(ev.clk, 1'b1);
            cal_count_from = ev.clk;
          end
          cal_swap_guessed = 0;
          cal.set_cfg(ev.cfg);
          cal.commit();
        end
        CalEvTouch: cal.bus_touch();
        CalEvSwap:
        if (ev.profile == cal.cfg.profile) begin
          cal_count_from = ev.clk;
          cal.pass_end();
          cal.swap_applied();
        end
        CalEvChirpStart:
        // Count with the K of the output-timeline start, which the event carries. A chirp that
        // started before an enable, retarget, commit or swap that the engine took since does not
        // count, although its event arrives later.
        if (ev.profile == cal.cfg.profile && ev.ramp_end_clk + CalEventSkew > cal_count_from)
          void'(cal.chirp_start(int'(ev.serial), int'(ev.cfg.chirps)));
        CalEvSample: cal.sample(ev.sample);
        CalEvRampEnd: begin
          imf_cal_model_status_t prior;
          bit [NumFlags-1:0] flags_before;
          if (ev.profile != cal.cfg.profile) return;
          p = ev.profile;
          prior = cal.status;
          flags_before = flags;
          foreach (active_words[i]) active_words[i] = pd_table[pd_sel[p]][p][i];

          // Take freeze as it stood at the ramp end
          if (!cal.chirp_end(int'(ev.serial), active_words, pass, int'(ev.cfg.freeze))) return;
          cal_passes_seen++;
          last_pass = pass;
          flags[FlagCalPass] = 1;
          if (pass.converged) flags[FlagCalConv] = 1;
          if (pass.diverged) flags[FlagCalDiv] = 1;
          cal_window_end = ev.ramp_end_clk + CalRequestLatest + longint'(pd_bus_accesses);
          cal_open = 1;
          cal_open_result = pass.result;
          cal_open_profile = p;
          cal_open_ramp_end = ev.ramp_end_clk + CalEventSkew;
          cal_open_before = prior;
          cal_open_flags = flags_before;

          // End a pass without an update at its ramp end, so every later chirp start counts
          if (pass.result != CalPassUpdated) cal.pass_end();
          if (pass.result == CalPassUpdated) begin
            cal_updates_seen++;
            foreach (pass.words[i]) begin
              pd_table[!pd_sel[p]][p][i] = pass.words[i];
              pd_known[!pd_sel[p]][p][i] = 1;
            end
            cal_request(p, cal_open_ramp_end + CalUpdateEarliest - 1,
                        cal_open_ramp_end + CalRequestLatest);
            cal_swaps[$].prior = prior;
            cal_swaps[$].flags_before = flags_before;
            cal_swaps[$].passes_after = cal.status.passes;
            cal_swaps[$].update = 1;
          end else if (pass.swap) begin
            cal_request(p, cal_open_ramp_end + CalDecideReport - 2,
                        cal_open_ramp_end + CalDecideReport + 1);
            cal_swaps[$].prior = prior;
            cal_swaps[$].flags_before = flags_before;
            cal_swaps[$].passes_after = cal.status.passes;
          end
        end
        default: ;
      endcase
    endfunction

    // A CAL_CTRL write or a commit at clock t ends the engine's pass. A report that the engine
    // shows at a fixed clock after the ramp end is cut when t comes before it, and so is every
    // update reported after t. The report of an update comes at a clock that the specification
    // leaves open, so inside its bounds both outcomes stay open until the design shows one.
    function void cal_cut(longint t, bit commit);
      longint due;
      int n;
      if (!cal_open) return;
      cal_open = 0;
      case (cal_open_result)
        CalPassDiscarded: due = cal_open_ramp_end + CalDiscardReport;
        CalPassUpdated:   due = cal_open_ramp_end + CalUpdateEarliest;
        default:          due = cal_open_ramp_end + CalDecideReport;
      endcase

      // Find the request of the pass, if it still waits
      n = -1;
      foreach (cal_swaps[i]) if (cal_swaps[i].profile == cal_open_profile) n = i;

      // A commit near a fixed report clock may come on either side of it
      if (commit && cal_open_result != CalPassUpdated && t >= due - CalCommitSpread &&
          t < due + CalCommitSpread) begin
        cal_cuts_open++;
        if (n >= 0) begin
          cal_swaps[n].optional = 1;
          cal_swaps[n].late = t - longint'(pd_bus_accesses) + cal_swaps[n].access_base;
        end else begin
          cal_status_open = 1;
          cal_status_prior = cal_open_before;
          cal_status_flags = cal_open_flags;
          cal_status_after = cal.status.passes;
        end
        return;
      end
      if (t < due) begin
        cal_cuts++;
        if (cal_trace)
          $display("CAL_TRACE clk %0d: %s pass cut before its report", t, cal_open_result.name());
        cal_unreport(cal_open_before, cal_open_flags);
        if (n >= 0) cal_swaps.delete(n);
        if (cal_open_result == CalPassUpdated) cal_forget_shadow(cal_open_profile);
        return;
      end
      if (cal_open_result != CalPassUpdated || n < 0) return;
      if (request_late(cal_swaps[n]) < t || cal_swaps[n].came) return;
      if (cal_swaps[n].early >= t) begin
        cal_cuts++;
        cal_unreport(cal_open_before, cal_open_flags);
        cal_swaps.delete(n);
        cal_forget_shadow(cal_open_profile);
        return;
      end

      // Leave both outcomes open until a read or the modulus tells them apart
      cal_cuts_open++;
      cal_swaps[n].optional = 1;
      cal_swaps[n].late = t - longint'(pd_bus_accesses) + cal_swaps[n].access_base;
      if (cal_trace)
        $display("CAL_TRACE clk %0d: update may have reported before the cut, %0d or %0d passes",
                 t, cal_swaps[n].prior.passes, cal_swaps[n].passes_after);
    endfunction

    // Undo a report that the design never showed
    function void cal_unreport(imf_cal_model_status_t prior, bit [NumFlags-1:0] flags_before);
      cal.status.passes = prior.passes;
      cal.status.result = prior.result;
      cal.status.rms = prior.rms;
      cal.status.mean = prior.mean;
      cal.status.prev_valid = prior.prev_valid;
      cal.status.stopped = 0;
      if (cal.state == imf_cal_model::StateStopped || cal.state == imf_cal_model::StateWaitSwap)
        cal.state = imf_cal_model::StateCount;
      cal.set_busy();
      flags[FlagCalPass] = flags[FlagCalPass] && flags_before[FlagCalPass];
      flags[FlagCalConv] = flags[FlagCalConv] && flags_before[FlagCalConv];
      flags[FlagCalDiv] = flags[FlagCalDiv] && flags_before[FlagCalDiv];
    endfunction

    // A cut update has written part of the shadow bank
    function void cal_forget_shadow(int unsigned p);
      for (int i = 0; i < PdEntries; i++) pd_known[!pd_sel[p]][p][i] = 0;
    endfunction

    // An optional engine request did not come
    function void cal_drop_optional(imf_cal_swap_t req);
      cal_cuts_resolved++;
      if (cal_trace) $display("CAL_TRACE clk %0d: cut update had not reported", now_clk);
      cal_unreport(req.prior, req.flags_before);
      if (req.update) cal_forget_shadow(req.profile);
    endfunction

    // CAL_PASSES as read from the design tells whether an optional request came. Passes reported
    // after the cut count in both outcomes, so only the report of the cut update is undone.
    function void cal_passes_seen_at(int unsigned seen);
      imf_cal_swap_t kept[$];

      // A report without a swap that a commit may have met
      if (cal_status_open) begin
        cal_status_open = 0;
        cal_cuts_resolved++;
        if (seen == ((cal.status.passes - 1) & 16'hFFFF)) begin
          if (cal.status.passes == cal_status_after)
            cal_unreport(cal_status_prior, cal_status_flags);
          else cal.status.passes = (cal.status.passes - 1) & 16'hFFFF;
        end else if (seen != (cal.status.passes & 16'hFFFF)) begin
          notes.push_back($sformatf("model: CAL_PASSES %0d after a commit at a report, expected %0d or %0d",
                                    seen, (cal.status.passes - 1) & 16'hFFFF, cal.status.passes));
        end
      end
      foreach (cal_swaps[n]) begin
        imf_cal_swap_t req;
        req = cal_swaps[n];
        if (fork_open && fork_req.profile == req.profile) begin
          kept.push_back(req);
          continue;
        end

        // Before any cut a read narrows the window of an update's report
        if (!req.optional) begin
          if (req.update && req.early < now_clk && !req.came) begin
            if (seen == (cal.status.passes & 16'hFFFF)) req.came = 1;
            else if (seen == ((cal.status.passes - 1) & 16'hFFFF)) req.early = now_clk;
          end
          kept.push_back(req);
          continue;
        end
        if (seen == ((cal.status.passes - 1) & 16'hFFFF)) begin
          if (cal.status.passes == req.passes_after) begin
            cal_drop_optional(req);
          end else begin
            cal_cuts_resolved++;
            cal.status.passes = (cal.status.passes - 1) & 16'hFFFF;
            if (req.update) cal_forget_shadow(req.profile);
          end
        end else if (seen == (cal.status.passes & 16'hFFFF)) begin
          cal_cuts_resolved++;
          if (cal_trace) $display("CAL_TRACE clk %0d: cut update had reported", now_clk);
          req.optional = 0;
          if (req.boundary >= 0) begin
            pd_sel[req.profile] = !pd_sel[req.profile];
            cal_post(CalEvSwap, req.boundary, req.profile);
          end else begin
            kept.push_back(req);
          end
        end else begin
          notes.push_back($sformatf("model: CAL_PASSES %0d after a cut update, expected %0d or %0d",
                                    seen, (cal.status.passes - 1) & 16'hFFFF, cal.status.passes));
          kept.push_back(req);
        end
      end
      cal_swaps = kept;
    endfunction

    // An optional request is still open
    function bit cal_cut_open();
      if (cal_status_open) return 1;
      foreach (cal_swaps[n]) if (cal_swaps[n].optional) return 1;
      return 0;
    endfunction

    // Reported fields are not settled from a ramp end of the calibrated profile until the latest
    // clock its pass result can show, nor while events wait for a fork
    function bit cal_settled();
      if (fork_open || cal_swap_guessed || now_clk <= cal_window_end || cal_cut_open()) return 0;
      foreach (cal_events[n])
        if (cal_events[n].kind == CalEvRampEnd && cal_events[n].ramp_end_clk <= now_clk &&
            cal_events[n].profile == cal.cfg.profile)
          return 0;
      return 1;
    endfunction

    // Bank selection of a profile is known when no swap of it is outstanding
    function bit sel_settled(int unsigned p);
      if (fork_open && fork_profile == p) return 0;
      foreach (cal_swaps[n]) if (cal_swaps[n].profile == p) return 0;
      return 1;
    endfunction

    // Engine state is not settled while a pass result or a swap may still be on its way
    function bit cal_quiet();
      return !fork_open && cal_swaps.size() == 0 && now_clk > cal_window_end &&
          cal_events.size() == 0 && mon.pipe.size() == 0;
    endfunction

    // Engine swaps at a lead chirp boundary. A request made before this PFD edge applies here,
    // one made at or after it waits. When the request window holds the edge and the chirp is of
    // the requesting profile, both outcomes run on until the modulus tells them apart.
    function void cal_boundary(int unsigned p_chirp, longint lead);
      imf_cal_swap_t kept[$];
      if (fork_open && p_chirp == fork_profile) begin
        fork_undecided++;
        cal_swap_guessed = 1;
        $display("model: swap of profile %0d at lead %0d or at lead %0d not told apart by the modulus, the earlier taken",
                 fork_profile, fork_lead, lead);
        resolve_fork(1'b1);
      end
      foreach (cal_swaps[n]) begin
        imf_cal_swap_t req;
        req = cal_swaps[n];
        if (req.optional && request_late(req) < now_clk && req.profile != p_chirp) begin
          // An optional request that came applied at the first chirp start after it
          if (req.boundary < 0) req.boundary = now_clk;
          kept.push_back(req);
        end else if (req.optional && request_late(req) < now_clk && fork_open) begin
          kept.push_back(req);
        end else if (request_late(req) < now_clk && !req.optional) begin
          pd_sel[req.profile] = !pd_sel[req.profile];
          cal_post(CalEvSwap, now_clk, req.profile);
        end else if ((req.early < now_clk || req.optional) && req.profile == p_chirp && !fork_open) begin
          fork_open = 1;
          fork_count++;
          fork_profile = req.profile;
          fork_lead = lead;
          fork_clk = now_clk;
          fork_req = req;
          fork_alt_bank = pd_sel[req.profile];
          fork_mash = mash;
          pd_sel[req.profile] = !pd_sel[req.profile];
        end else begin
          kept.push_back(req);
        end
      end
      cal_swaps = kept;
    endfunction

    // Keep the stream that matched. The other outcome leaves the request pending.
    function void resolve_fork(bit primary);
      fork_choice[fork_count] = primary;
      fork_open = 0;
      if (primary) begin
        fork_primary++;
        if (fork_req.optional) cal_cuts_resolved++;
        cal_post(CalEvSwap, (fork_req.boundary >= 0) ? fork_req.boundary : fork_clk, fork_profile);
        return;
      end
      fork_alternate++;
      mash = fork_mash;
      pd_sel[fork_profile] = fork_alt_bank;
      if (chirp != null && chirp.profile == fork_profile && chirp.lead_start == fork_lead)
        chirp.pd_bank = fork_alt_bank;

      // An optional request whose last clock has passed never came
      if (fork_req.optional && request_late(fork_req) < fork_clk) begin
        cal_drop_optional(fork_req);
        return;
      end
      if (fork_req.early < fork_clk) fork_req.early = fork_clk;
      cal_swaps.push_front(fork_req);
    endfunction

    // Expected modulus of a lead cycle once a fork has been decided, and the decision when the
    // seen modulus matches exactly one stream
    function bit fork_expect(longint lead, int unsigned seen, output int unsigned expected);
      imf_expect_t e;
      bit match_primary;
      bit match_alternate;
      e = ring[lead%RingSize];
      expected = e.modulus;
      if (!e.has_alt) return 1;
      if (fork_choice.exists(e.fork_id)) begin
        if (!fork_choice[e.fork_id]) expected = e.alt_modulus;
        return 1;
      end
      match_primary = (seen == e.modulus);
      match_alternate = (seen == e.alt_modulus);
      if (match_primary && !match_alternate) resolve_fork(1'b1);
      else if (match_alternate && !match_primary) begin
        resolve_fork(1'b0);
        expected = e.alt_modulus;
      end
      return match_primary || match_alternate;
    endfunction

    // Outside a frame a pending engine swap applies within 4 clocks of its request
    function void cal_swaps_outside();
      imf_cal_swap_t kept[$];
      foreach (cal_swaps[n]) begin
        if (!cal_swaps[n].optional && request_late(cal_swaps[n]) + CalOutsideApply <= now_clk) begin
          pd_sel[cal_swaps[n].profile] = !pd_sel[cal_swaps[n].profile];
          cal_post(CalEvSwap, now_clk, cal_swaps[n].profile);
        end else begin
          kept.push_back(cal_swaps[n]);
        end
      end
      cal_swaps = kept;
    endfunction

    // Hand-over point of the engine events: events at or after an open fork wait for it
    function longint cal_hold_clk();
      return fork_open ? fork_clk : now_clk + 1;
    endfunction

    // Interpolated table correction at window cycle w
    function longint correction(imf_chirp_txn c, bit bank, longint w);
      bit [31:0] x;
      int unsigned i;
      int unsigned i1;
      longint f;
      longint t0;
      longint t1;
      longint d;
      x  = 32'(w * c.pd_step);
      i  = x[31:24];
      f  = longint'(x[23:14]);
      i1 = (i == PdEntries - 1) ? i : i + 1;
      if (!pd_known[bank][c.profile][i] || !pd_known[bank][c.profile][i1]) begin
        pd_unknown_reads++;
        if (pd_unknown_reads <= 4)
          notes.push_back(
              $sformatf(
              "model: unwritten table entry bank %0d profile %0d index %0d", bank, c.profile, i
              ));
      end
      t0 = longint'(pd_table[bank][c.profile][i]);
      t1 = longint'(pd_table[bank][c.profile][i1]);
      d  = t1 - t0;
      return t0 + ((d * f) >>> PdInterpW);
    endfunction

    // Dither bit of this lead cycle, and the LFSR step
    function int next_dither();
      int dither;
      if (seed_load) begin
        lfsr = seed_value;
        seed_load = 0;
      end
      dither = mash_ctrl[0] ? int'(lfsr[0]) : 0;
      lfsr = {lfsr[21:0], lfsr[22] ^ lfsr[17]};
      return dither;
    endfunction

    // FCW clamp without the range flag, for the stream of the other bank
    function longint clamp_fcw(longint value);
      if (value < 0) return 0;
      if (value > FcwLimit) return FcwLimit;
      return value;
    endfunction

    // One MASH 1-1-1 step
    function int unsigned mash_step(inout imf_mash_state_t st, input longint corrected,
                                    input int dither, input bit count_flags);
      longint u;
      longint n;
      longint frac;
      int carry1;
      int carry2;
      int carry3;
      int y;
      longint m;
      longint sum;
      u = corrected >>> SubW;
      n = u >>> FracW;
      frac = u & ((longint'(1) << FracW) - 1);

      sum = st.acc1 + frac;
      carry1 = int'(sum >>> FracW);
      st.acc1 = sum & ((longint'(1) << FracW) - 1);
      sum = st.acc2 + st.acc1 + dither;
      carry2 = int'(sum >>> FracW);
      st.acc2 = sum & ((longint'(1) << FracW) - 1);
      sum = st.acc3 + st.acc2;
      carry3 = int'(sum >>> FracW);
      st.acc3 = sum & ((longint'(1) << FracW) - 1);

      y = carry1 + carry2 - st.carry2_d1 + carry3 - 2 * st.carry3_d1 + st.carry3_d2;
      st.carry2_d1 = carry2;
      st.carry3_d2 = st.carry3_d1;
      st.carry3_d1 = carry3;

      m = n + y;
      if (m < longint'(mod_limits[7:0])) m = longint'(mod_limits[7:0]);
      if (m > longint'(mod_limits[15:8])) m = longint'(mod_limits[15:8]);
      if (m != n + y && count_flags) begin
        flags[FlagModRange] = 1;
        clamp_events++;
      end
      return int'(m);
    endfunction

    // Expected values of lead cycle L
    function imf_expect_t lead_expect(longint lead);
      return ring[lead%RingSize];
    endfunction

    // Add the codes per transmitter, modulo 256
    function bit [PcodeW-1:0] add_offsets(bit [PcodeW-1:0] words, bit [PcodeW-1:0] offsets);
      bit [PcodeW-1:0] sum;
      for (int t = 0; t < NumTx; t++) sum[PhaseW*t+:PhaseW] = words[PhaseW*t+:PhaseW] + offsets[PhaseW*t+:PhaseW];
      return sum;
    endfunction

    // Take the offset codes at the PFD edge of output cycle n when a frame's first chirp starts
    // there. The bench hands over the value that tx_offset_i has just before that edge.
    function void offset_edge(longint cycle, bit [PcodeW-1:0] offsets);
      imf_expect_t e;
      if (cycle < LeadD) return;
      e = ring[(cycle-LeadD)%RingSize];
      if (e.chirp_start && e.frame_start) begin
        offset_held = offsets;
        offsets_taken++;
      end
    endfunction

    // Expected event outputs of output cycle n, with the held offsets added to the phase words
    function imf_expect_t out_expect(longint cycle);
      imf_expect_t e;
      if (cycle >= LeadD) e = ring[(cycle-LeadD)%RingSize];
      else e = '{phase: PhaseOff, default: 0};
      e.frame_start = e.chirp_start && e.frame_start;
      e.tx_phase = add_offsets(e.tx_phase, offset_held);
      return e;
    endfunction

    // Count output-timeline events of output cycle n
    function void output_cycle(longint cycle);
      imf_expect_t e;
      if (cycle < LeadD) return;
      e = ring[(cycle-LeadD)%RingSize];
      if (e.chirp_start)
        cal_post(CalEvChirpStart, now_clk + MonPipeLat, e.profile, e.serial, now_clk);
      if (e.phase == PhaseReturn && out_phase_prev == PhaseRamp)
        cal_post(CalEvRampEnd, now_clk + MonPipeLat, e.profile, e.serial, now_clk);
      out_phase_prev = e.phase;
      if (e.chirp_start) begin
        chirp_starts++;
        if (e.frame_start) begin
          frame_starts++;
          frame_ctr++;
          chirp_ctr = 0;
        end
        chirp_ctr++;
      end
    endfunction

    // Next lead cycle at which a chirp of the running frame opens
    function longint next_chirp_lead();
      if (frame_pending) return frame.lead_start;
      if (!lead_running) return -1;
      if (chirp == null) return last_lead + 1;
      if (chirp.last) return -1;
      return chirp.lead_start + chirp.length();
    endfunction

    // Apply a completed bus transfer and predict its response
    function void apb_access(input bit write, input bit [15:0] paddr, input bit [31:0] wdata,
                             input bit [3:0] strb, input longint clk, input longint cycle,
                             output bit err, output bit [31:0] rdata, output bit [31:0] rmask);
      bit [15:0] addr;
      bit [31:0] bytes;
      bit quiet;
      bit armed;
      bit out_end_seen;
      addr = {paddr[15:2], 2'b00};
      bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      err = 0;
      rdata = '0;
      rmask = '1;
      quiet = !out_busy(cycle) && (cycle > out_busy_end + 16);
      current_clk = clk;

      // An idle commit with a known delay applies after its clock
      if (commit_pending && idle_apply_clk >= 0 && clk > idle_apply_clk) begin
        idle_apply_clk = -1;
        apply_commit();
      end
      arm_open_settle();
      armed = arm_at_setup(clk);
      out_end_seen = out_busy(setup_cycle(clk, cycle));

      if (addr < 16'h0100) begin
        case (addr)
          RegId: begin
            err   = write;
            rdata = IdValue;
          end
          RegCtrl: begin
            if (write) write_ctrl(wdata, bytes, clk, cycle);
            rdata = {28'd0, 1'b0, commit_pending, sync_src, armed};
            if (clk_near_commit()) rmask[2] = 0;
            if (arm_open && clk > arm_open_end_clk) rmask[0] = 0;
          end
          RegStatus: begin
            err = write;
            rdata = {
              25'd0,
              cal.status.busy,
              config_valid,
              commit_pending,
              out_end_seen,
              lead_busy(),
              armed && !out_end_seen,
              armed
            };
            rmask = quiet ? 32'h0000_0033 : 32'h0000_0001;

            // Compare output busy after a frame, whose output end the model knows exactly
            if (!lead_busy() && out_busy_end >= 0) rmask[3] = 1;
            if (arm_open && clk > arm_open_end_clk) rmask = rmask & ~32'h3;
            if (clk_near_commit()) rmask = rmask & ~32'h30;

            // Leave arm open until a commit that sets it has surely applied
            if (clk_near_commit() && clk - arm_commit_clk < 40) rmask = rmask & ~32'h3;
            rmask[6] = cal_settled();
          end
          RegFlags: begin
            if (write) flags = flags & ~(wdata[7:0] & bytes[7:0]);
            rdata = {24'd0, flags};
            rmask = quiet ? 32'h0000_00FF : 32'hFFFF_FF00;
            if (!cal_settled()) rmask[7] = 0;
            if (!cal_settled()) rmask[5:4] = 0;
            if (mon.flag_near(now_clk, MonFlagSlack)) rmask[6] = 0;
          end
          RegIrqEn: begin
            if (write) irq_en = merge(irq_en, wdata, bytes, 32'hFF);
            rdata = irq_en;
          end
          RegFrameRange: begin
            err = write && commit_pending;
            if (write && !err) shadow_range = merge(shadow_range, wdata, bytes, 32'hFFFF);
            rdata = shadow_range;
          end
          RegFrameLoops: begin
            err = write && commit_pending;
            if (write && !err) shadow_loops = merge(shadow_loops, wdata, bytes, 32'hFFFF);
            rdata = shadow_loops;
          end
          RegFrameCount: begin
            err = write && commit_pending;
            if (write && !err) shadow_count = merge(shadow_count, wdata, bytes, 32'hFFFF);
            rdata = shadow_count;
          end
          RegFrameCtr: begin
            err   = write;
            rdata = 32'(frame_ctr);
            if (!quiet) rmask = '0;
          end
          RegChirpCtr: begin
            err   = write;
            rdata = 32'(chirp_ctr);
            if (!quiet) rmask = '0;
          end
          RegPark: begin
            begin
              if (write) park = merge(park, wdata, bytes, 32'h7FFF_FFFF);
              rdata = park;
            end
            if (write && !lead_running) fcw_hold = longint'(park[30:0]) << SubW;
          end
          RegMashCtrl: begin
            if (write) mash_ctrl = merge(mash_ctrl, wdata, bytes, 32'h1);
            rdata = mash_ctrl;
          end
          RegMashSeed: begin
            begin
              if (write) mash_seed = merge(mash_seed, wdata, bytes, 32'h007F_FFFF);
              rdata = mash_seed;
            end
            if (write) begin
              seed_load  = 1;
              seed_value = (mash_seed[22:0] == 0) ? 23'd1 : mash_seed[22:0];
            end
          end
          RegModLimits: begin
            if (write) mod_limits = merge(mod_limits, wdata, bytes, 32'hFFFF);
            rdata = mod_limits;
          end
          RegCalCtrl: begin
            begin
              if (write) cal_ctrl = merge(cal_ctrl, wdata, bytes, 32'h00FF_0F73);
              rdata = cal_ctrl;
            end
            if (cal_ctrl[0]) cal_touched = 1;
          end
          RegCalAdvance: begin
            err = write && commit_pending;
            if (write && !err) shadow_advance = merge(shadow_advance, wdata, bytes, 32'h3F);
            rdata = shadow_advance;
          end
          RegCalScale: begin
            if (write) cal_scale = merge(cal_scale, wdata, bytes, 32'hFFFF);
            rdata = cal_scale;
          end
          RegCalBeatNom: begin
            if (write) cal_beat_nom = merge(cal_beat_nom, wdata, bytes, 32'hFFFF_FFFF);
            rdata = cal_beat_nom;
          end
          RegCalConvThr: begin
            if (write) cal_conv_thr = merge(cal_conv_thr, wdata, bytes, 32'h3_FFFF);
            rdata = cal_conv_thr;
          end
          RegCalMinSamples: begin
            if (write) cal_min_samples = merge(cal_min_samples, wdata, bytes, 32'hFFFF);
            rdata = cal_min_samples;
          end
          RegCalStatus: begin
            err = write;
            rdata = {26'd0, cal.status.result[1:0], 1'b0, cal.status.stopped,
                     cal.status.prev_valid, cal.status.busy};
            if (!cal_settled()) rmask = '0;
          end
          RegCalRms: begin
            err = write;
            rdata = 32'(cal.status.rms);
            if (!cal_settled()) rmask = '0;
          end
          RegCalMean: begin
            err = write;
            rdata = 32'(cal.status.mean);
            if (!cal_settled()) rmask = '0;
          end
          RegCalPasses: begin
            err = write;
            rdata = 32'(cal.status.passes);
            if (!cal_settled()) rmask = '0;
          end
          RegMonCfg: begin
            if (write) mon_cfg = merge(mon_cfg, wdata, bytes, 32'hFF_FFFF);
            rdata = mon_cfg;
          end
          RegMonLatency: begin
            if (write) mon_latency = merge(mon_latency, wdata, bytes, 32'hFFF);
            rdata = mon_latency;
          end
          RegPdSwap: begin
            if (write) swap_request(wdata[7:0] & bytes[7:0], cycle, err);
          end
          RegPdStatus: begin
            err   = write;
            rdata = {16'd0, seen_pend(clk, 0), seen_sel(clk, 0)};
            if (!cal_quiet() || lead_running) rmask = '0;
          end
          default: err = 1;
        endcase
      end else if (addr < 16'h0200) begin
        // Shadow profiles
        int unsigned p;
        int unsigned w;
        p = (addr - WinProfShadow) / ProfStride;
        w = ((addr - WinProfShadow) % ProfStride) / 4;
        begin
          err = write && commit_pending;
          if (write && !err)
            shadow_prof[p][w] = merge(shadow_prof[p][w], wdata, bytes, prof_mask(w));
          rdata = shadow_prof[p][w];
        end
      end else if (addr < 16'h0300) begin
        int unsigned p;
        int unsigned w;
        p = (addr - WinProfActive) / ProfStride;
        w = ((addr - WinProfActive) % ProfStride) / 4;
        err = write;
        rdata = active_prof[p][w];
        if (clk_near_commit()) rmask = '0;
      end else if (addr >= WinChirp && addr < WinChirp + NumChirps * ChirpStride) begin
        chirp_access(write, addr, wdata, strb, err, rdata, rmask);
      end else if (addr >= WinPcode && addr < WinPcode + NumPcodes * PcodeStride) begin
        pcode_access(write, addr, wdata, strb, err, rdata, rmask);
      end else if (addr >= WinPd && addr < WinPd + 2 * PdRamDepth * 4) begin
        pd_access(write, addr, wdata, strb, err, rdata, rmask);
      end else begin
        err = 1;
      end

      if (!write && addr inside {RegCalStatus, RegCalRms, RegCalMean, RegCalPasses}) begin
        if (cal_settled()) cal_reads_checked++;
        else cal_reads_unsettled++;
      end

      if (write && !err && addr inside {RegCalCtrl, RegCalScale, RegCalBeatNom, RegCalConvThr,
                                        RegCalMinSamples, RegMonLatency})
        cal_post(CalEvSettings, now_clk);

      if (err || write) begin
        rdata = '0;
        rmask = '1;
      end
    endfunction

    function bit [31:0] prof_mask(int unsigned w);
      case (w)
        0: return 32'h7FFF_FFFF;
        3: return 32'h0000_FFFF;
        6: return 32'h0001_FFFF;
        default: return 32'hFFFF_FFFF;
      endcase
    endfunction

    // Merge a write under byte strobes
    function bit [31:0] merge(bit [31:0] old, bit [31:0] wdata, bit [31:0] bytes, bit [31:0] mask);
      return ((old & ~bytes) | (wdata & bytes)) & mask;
    endfunction

    function void write_ctrl(bit [31:0] wdata, bit [31:0] bytes, longint clk, longint cycle);
      bit new_arm;
      longint end_clk;
      if (!bytes[0]) return;
      sync_src = wdata[1];
      new_arm  = wdata[0];

      // An apply allowed up to 6 PFD cycles after the write may fall after the arm clear that
      // the last counted frame has scheduled, and then arms a new count
      end_clk = pfd_clk + (arm_clear_cycle - last_lead) * longint'(ClocksPerPfd);
      if (wdata[2] && new_arm && arm && arm_clear_cycle >= 0 &&
          end_clk - clk < 6 * longint'(ClocksPerPfd)) begin
        arm_open = 1;
        arm_open_late = 0;
        arm_open_end_clk = end_clk;
        arm_open_last = clk + 6 * longint'(ClocksPerPfd);
      end

      if (wdata[2]) begin
        if (!commit_pending) last_commit_clk = clk;
        commit_pending = 1;
        if (new_arm) arm_after_commit = 1;
        if (new_arm && !arm) arm_commit_clk = clk;
        if (!lead_busy() && idle_apply_delay >= 0) begin
          if (idle_apply_clk < 0) idle_apply_clk = clk + idle_apply_delay;
        end else if (!lead_busy() && last_lead < lead_end + CommitGap) begin
          commit_apply_lead = lead_end + CommitGap + 1;
          commit_end_lead   = lead_end;
        end else if (!lead_busy()) begin
          apply_commit();
        end
      end else if (new_arm && !config_valid) begin
        flags[FlagConfig] = 1;
      end else if (new_arm) begin
        set_arm();
      end
      if (!new_arm) disarm();
      if (wdata[3] && sync_src) sync_event(cycle);
    endfunction

    function void swap_request(bit [7:0] mask, longint cycle, output bit err);
      bit joins;
      err = 0;
      for (int p = 0; p < NumProfiles; p++) if (mask[p] && cal_owns(p)) err = 1;
      if (err) return;

      // Join the swap applied in the first cycle after a frame
      joins = !lead_running && cycle == swap_end_lead;
      for (int p = 0; p < NumProfiles; p++) begin
        if (!mask[p]) continue;
        if (pd_pend[p] || (joins && roles_pend[p])) flags[FlagSwapColl] = 1;
        if (joins && !roles_pend[p]) begin
          pd_sel[p] = !pd_sel[p];
          roles_pend[p] = 1;
          cal_post(CalEvSwap, now_clk, p);
        end else if (!joins) begin
          pd_pend[p] = 1;
        end
        if (p == cal_ctrl[6:4]) cal_post(CalEvTouch, now_clk);
      end
      if (!lead_running && swap_end_lead < 0) apply_swaps(1'b0);
    endfunction

    function void chirp_access(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                               input bit [3:0] strb, output bit err, output bit [31:0] rdata,
                               output bit [31:0] rmask);
      int unsigned j;
      int unsigned w;
      bit shadow;
      j = (addr - WinChirp) / ChirpStride;
      w = ((addr - WinChirp) % ChirpStride) / 4;
      shadow = !table_active;
      err = 0;
      rmask = '1;
      if (write) begin
        if (strb != 4'hF || commit_pending) begin
          err = 1;
          return;
        end
        if (w == 0) chirp_stage = wdata;
        else begin
          chirp_ram[shadow][j]   = {wdata & ChirpWord1Mask, chirp_stage};
          chirp_known[shadow][j] = 1;
        end
        rdata = '0;
        return;
      end
      rdata = (w == 0) ? chirp_ram[shadow][j][31:0] : chirp_ram[shadow][j][63:32];
      if (!chirp_known[shadow][j] || clk_near_commit()) rmask = '0;
    endfunction

    function void pcode_access(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                               input bit [3:0] strb, output bit err, output bit [31:0] rdata,
                               output bit [31:0] rmask);
      int unsigned j;
      int unsigned w;
      bit shadow;
      j = (addr - WinPcode) / PcodeStride;
      w = ((addr - WinPcode) % PcodeStride) / 4;
      shadow = !table_active;
      err = 0;
      rmask = '1;
      if (write) begin
        if (strb != 4'hF || commit_pending) begin
          err = 1;
          return;
        end
        if (w < 3) pcode_stage[w] = wdata;
        else begin
          pcode_ram[shadow][j]   = {wdata, pcode_stage[2], pcode_stage[1], pcode_stage[0]};
          pcode_known[shadow][j] = 1;
        end
        rdata = '0;
        return;
      end
      rdata = pcode_ram[shadow][j][32*w+:32];
      if (!pcode_known[shadow][j] || clk_near_commit()) rmask = '0;
    endfunction

    function void pd_access(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                            input bit [3:0] strb, output bit err, output bit [31:0] rdata,
                            output bit [31:0] rmask);
      int unsigned index;
      bit bank;
      int unsigned p;
      int unsigned i;
      bit [NumProfiles-1:0] active;
      bit [NumProfiles-1:0] pending;
      index = (addr - WinPd) / 4;
      bank = index[11];
      p = index[10:8];
      i = index[7:0];
      err = 0;
      rmask = '1;
      if (write) begin
        active = seen_sel(now_clk, 1);
        pending = seen_pend(now_clk, 1);
        if (strb != 4'hF || active[p] == bank || pending[p] || cal_owns(p)) begin
          err = 1;
          return;
        end
        pd_table[bank][p][i] = int'($signed(wdata[PdW-1:0]));
        pd_known[bank][p][i] = 1;
        pd_bus_accesses++;
        if (p == cal_ctrl[6:4]) cal_post(CalEvTouch, now_clk);
        rdata = '0;
        return;
      end
      pd_bus_accesses++;
      rdata = 32'(pd_table[bank][p][i]);
      if (!pd_known[bank][p][i] || (!cal_quiet() && p == cal.cfg.profile)) rmask = '0;
    endfunction

    // The apply clock of an idle commit is known only when a test has measured it
    function bit clk_near_commit();
      return idle_apply_delay < 0 && ((current_clk - last_commit_clk) < 40 ||
          (last_lead >= commit_end_lead && last_lead <= commit_end_lead + CommitSlack));
    endfunction

    // Registers that act from the lead cycle of the PFD edge at or after the completing edge
    function bit is_timed_reg(bit [15:0] paddr);
      return {paddr[15:2], 2'b00} inside {RegPark, RegMashCtrl, RegMashSeed, RegModLimits};
    endfunction

  endclass

endpackage
