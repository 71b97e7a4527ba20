// Cascade calibration solve

module imf_cpc_solve
  import imf_cpc_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  imf_cpc_run_t                        run_i,
    input  logic                                start_i,
    output imf_cpc_mat_req_t                    mat_req_o,
    input  logic             [  CpcMatrixW-1:0] mat_rdata_i,
    input  imf_cpc_close_t                      close_i,
    input  imf_cpc_tab_req_t                    tab_req_i,
    output logic             [CpcPhaseRamW-1:0] tab_rdata_o,
    output imf_cpc_result_t                     result_o
);

  `include "imf_assert.svh"

  // Schedule
  localparam int unsigned CntW = 10;
  localparam int unsigned Pass1Slots = 2 * CpcChannels;
  localparam int unsigned Pass2Reads = CpcChannels;
  localparam int unsigned RowReads = CpcRx;
  localparam int unsigned CordicLatency = 22;
  localparam int unsigned NormLatency = 2;
  localparam int unsigned ReadToWrite = 1 + NormLatency + CordicLatency + 2;
  localparam int unsigned InflightW = 6;

  // Pass 1 writes fall between its reads, one read every second clock
  if (ReadToWrite % 2 != 1) begin : g_schedule_check
    $error("imf_cpc_solve: pass 1 writes meet its reads");
  end

  // Word formats
  localparam int unsigned MagShiftW = CpcMagW + 1 + CpcExpMax;

  typedef struct packed {
    logic                 closing;
    logic [CpcChanW-1:0]  chan;
    logic [CpcPhaseW-1:0] ref_phase;
    logic                 clip;
    logic                 tx_on;
  } chan_tag_t;

  typedef struct packed {
    chan_tag_t          chan;
    logic [CpcExpW-1:0] exp;
  } cordic_tag_t;

  localparam int unsigned ChanTagW = $bits(chan_tag_t);
  localparam int unsigned CordicTagW = $bits(cordic_tag_t);

  typedef enum logic [3:0] {
    StIdle,
    StPass1,
    StPass2,
    StRxMeans,
    StMotion,
    StMotionMean,
    StRowRead,
    StRowMean,
    StRowResid,
    StFinish
  } state_e;

  state_e state_q;
  logic [CntW-1:0] cnt_q;
  logic [CpcTxIdxW-1:0] row_q;
  logic busy;

  imf_cpc_cfg_t cfg;
  assign cfg  = run_i.cfg;
  assign busy = state_q != StIdle;

  // Phase RAM
  logic ram_req;
  logic ram_we;
  logic [CpcChanW-1:0] ram_addr;
  logic [CpcPhaseRamW-1:0] ram_wdata;
  logic [CpcPhaseRamW-1:0] ram_rdata;

  imf_ram_sp #(
      .Depth(CpcChannels),
      .Width(CpcPhaseRamW)
  ) u_phase_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign tab_rdata_o = ram_rdata;

  // Issue slots of each pass
  logic pass1_issue;
  logic pass1_read;
  logic close_feed;
  logic pass2_read;
  logic row_read;
  logic motion_feed;
  logic mean_issue;
  logic resid_feed;
  logic [CpcChanW-1:0] pass1_chan;
  logic [CpcTxIdxW-1:0] pass1_tx;
  logic [CpcRxIdxW-1:0] slot_rx;

  assign pass1_issue = state_q == StPass1 && cnt_q < CntW'(Pass1Slots) && !cnt_q[0];
  assign pass1_chan = cnt_q[CpcChanW:1];
  assign pass1_tx = pass1_chan[CpcChanW-1-:CpcTxIdxW];
  assign pass1_read = pass1_issue;
  assign close_feed = pass1_issue && cnt_q < CntW'(2 * CpcRx);
  assign pass2_read = state_q == StPass2 && cnt_q < CntW'(Pass2Reads);
  assign row_read = state_q == StRowRead && cnt_q < CntW'(RowReads) && cfg.tx_mask[row_q];
  assign motion_feed = state_q == StMotion && cnt_q < CntW'(CpcRx);
  assign resid_feed = state_q == StRowResid && cnt_q < CntW'(CpcRx);
  assign slot_rx = cnt_q[CpcRxIdxW-1:0];

  // Matrix read of enabled transmitters
  assign mat_req_o.req = pass1_read && cfg.tx_mask[pass1_tx];
  assign mat_req_o.addr = pass1_chan;

  // Reads in flight
  logic p1_read_q;
  logic list_read_q;
  logic [CpcChanW-1:0] read_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_read_q   <= 1'b0;
      list_read_q <= 1'b0;
    end else begin
      p1_read_q   <= pass1_read;
      list_read_q <= pass2_read || row_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass1_read) begin
      read_chan_q <= pass1_chan;
    end else if (pass2_read) begin
      read_chan_q <= cnt_q[CpcChanW-1:0];
    end else if (row_read) begin
      read_chan_q <= {row_q, slot_rx};
    end
  end

  // Normalize the matrix word, or a closing sum between the reads
  logic norm_valid;
  logic [CpcSumW-1:0] norm_i;
  logic [CpcSumW-1:0] norm_q;
  chan_tag_t norm_tag;
  logic cordic_in_valid;
  logic [CpcNormW-1:0] cordic_in_i;
  logic [CpcNormW-1:0] cordic_in_q;
  logic [CpcExpW-1:0] cordic_in_exp;
  chan_tag_t cordic_in_chan;

  always_comb begin
    norm_valid = 1'b0;
    norm_i = mat_rdata_i[CpcSumW-1:0];
    norm_q = mat_rdata_i[CpcMatIqW-1:CpcSumW];
    norm_tag.closing = 1'b0;
    norm_tag.chan = read_chan_q;
    norm_tag.ref_phase = ram_rdata[CpcPrRefLsb+:CpcPhaseW];
    norm_tag.clip = mat_rdata_i[CpcMatIqW];
    norm_tag.tx_on = cfg.tx_mask[read_chan_q[CpcChanW-1-:CpcTxIdxW]];
    if (p1_read_q) begin
      norm_valid = 1'b1;
    end else if (close_feed) begin
      norm_valid = 1'b1;
      norm_i = close_i.sum_i[pass1_chan[CpcRxIdxW-1:0]];
      norm_q = close_i.sum_q[pass1_chan[CpcRxIdxW-1:0]];
      norm_tag.closing = 1'b1;
      norm_tag.chan = CpcChanW'(pass1_chan[CpcRxIdxW-1:0]);
      norm_tag.ref_phase = '0;
      norm_tag.clip = close_i.clip[pass1_chan[CpcRxIdxW-1:0]];
      norm_tag.tx_on = 1'b1;
    end
  end

  imf_cpc_norm #(
      .TagW(ChanTagW)
  ) u_norm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(norm_valid),
      .i_i    (norm_i),
      .q_i    (norm_q),
      .tag_i  (norm_tag),
      .valid_o(cordic_in_valid),
      .i_o    (cordic_in_i),
      .q_o    (cordic_in_q),
      .exp_o  (cordic_in_exp),
      .tag_o  (cordic_in_chan)
  );

  // Angle and magnitude
  cordic_tag_t cordic_in_tag;
  cordic_tag_t cordic_out_tag;
  logic cordic_out_valid;
  logic [CpcPhaseW-1:0] cordic_angle;
  logic [CpcMagW:0] cordic_mag;

  assign cordic_in_tag.chan = cordic_in_chan;
  assign cordic_in_tag.exp  = cordic_in_exp;

  imf_cordic #(
      .TagW(CordicTagW)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cordic_in_valid),
      .i_i    (cordic_in_i),
      .q_i    (cordic_in_q),
      .tag_i  (cordic_in_tag),
      .valid_o(cordic_out_valid),
      .phase_o(cordic_angle),
      .mag_o  (cordic_mag),
      .tag_o  (cordic_out_tag)
  );

  // Count the words inside the normalizer and the CORDIC
  logic [InflightW-1:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (norm_valid != cordic_out_valid) begin
      inflight_q <= norm_valid ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  // Subtract the reference and scale the magnitude
  logic                        phase_valid_q;
  cordic_tag_t                 phase_tag_q;
  logic        [CpcPhaseW-1:0] phase_angle_q;
  logic        [CpcPhaseW-1:0] phase_phi_q;
  logic        [    CpcMagW:0] phase_mag_q;
  logic        [MagShiftW-1:0] phase_mag_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_valid_q <= 1'b0;
    end else begin
      phase_valid_q <= cordic_out_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cordic_out_valid) begin
      phase_tag_q       <= cordic_out_tag;
      phase_angle_q     <= cordic_angle;
      phase_phi_q       <= cordic_angle - cordic_out_tag.chan.ref_phase;
      phase_mag_q       <= cordic_mag;
      phase_mag_shift_q <= MagShiftW'(cordic_mag) << cordic_out_tag.exp;
    end
  end

  // Judge the channel and form its result word
  logic                 judge_pass;
  logic [CpcRxIdxW-1:0] phase_rx;
  logic                 channel_valid;

  assign phase_rx = phase_tag_q.chan.chan[CpcRxIdxW-1:0];
  assign judge_pass = phase_mag_shift_q >= MagShiftW'({cfg.mag_min, {CpcMagMinLsb{1'b0}}});
  assign channel_valid = judge_pass && cfg.rx_mask[phase_rx] && !phase_tag_q.chan.clip
      && phase_tag_q.chan.tx_on;

  logic                    write_valid_q;
  logic                    write_closing_q;
  logic [    CpcChanW-1:0] write_chan_q;
  logic [   CpcPhaseW-1:0] write_angle_q;
  logic [CpcPhaseRamW-1:0] write_word_q;
  logic                    write_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= phase_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_valid_q) begin
      write_closing_q                      <= phase_tag_q.chan.closing;
      write_chan_q                         <= phase_tag_q.chan.chan;
      write_angle_q                        <= phase_angle_q;
      write_ok_q                           <= channel_valid;
      write_word_q                         <= '0;
      write_word_q[CpcPrRefLsb+:CpcPhaseW] <= phase_tag_q.chan.ref_phase;
      if (phase_tag_q.chan.tx_on) begin
        write_word_q[CpcPrPhaseLsb+:CpcPhaseW] <= phase_phi_q;
        write_word_q[CpcPrMagLsb+:CpcMagW]     <= phase_mag_q[CpcMagW-1:0];
        write_word_q[CpcPrExpLsb+:CpcExpW]     <= phase_tag_q.exp;
        write_word_q[CpcPrValidBit]            <= channel_valid;
        write_word_q[CpcPrClipBit]             <= phase_tag_q.chan.clip;
      end
    end
  end

  logic pass1_write;
  logic [CpcTxIdxW-1:0] write_tx;
  logic [CpcRxIdxW-1:0] write_rx;

  assign pass1_write = write_valid_q && !write_closing_q;
  assign write_tx = write_chan_q[CpcChanW-1-:CpcTxIdxW];
  assign write_rx = write_chan_q[CpcRxIdxW-1:0];

  // Keep what the later passes need of pass 1
  logic [CpcTx-1:0][CpcPhaseW-1:0] ref_rx_phi_q;
  logic [CpcTx-1:0]                ref_rx_ok_q;
  logic [CpcRx-1:0][CpcPhaseW-1:0] ref_tx_angle_q;
  logic [CpcRx-1:0]                ref_tx_ok_q;
  logic [CpcRx-1:0][CpcPhaseW-1:0] close_angle_q;
  logic [CpcRx-1:0]                close_ok_q;
  logic [CpcTx-1:0]                tx_any_q;
  logic [CpcRx-1:0]                rx_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_rx_ok_q <= '0;
      ref_tx_ok_q <= '0;
      close_ok_q  <= '0;
      tx_any_q    <= '0;
      rx_any_q    <= '0;
    end else if (start_i) begin
      ref_rx_ok_q <= '0;
      ref_tx_ok_q <= '0;
      close_ok_q  <= '0;
      tx_any_q    <= '0;
      rx_any_q    <= '0;
    end else if (write_valid_q) begin
      if (write_closing_q) begin
        close_ok_q[write_rx] <= write_ok_q;
      end else begin
        if (write_rx == cfg.ref_rx) begin
          ref_rx_ok_q[write_tx] <= write_ok_q;
        end
        if (write_tx == cfg.ref_tx) begin
          ref_tx_ok_q[write_rx] <= write_ok_q;
        end
        if (write_ok_q) begin
          tx_any_q[write_tx] <= 1'b1;
          rx_any_q[write_rx] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_q) begin
      if (write_closing_q) begin
        close_angle_q[write_rx] <= write_angle_q;
      end else begin
        if (write_rx == cfg.ref_rx) begin
          ref_rx_phi_q[write_tx] <= write_word_q[CpcPrPhaseLsb+:CpcPhaseW];
        end
        if (write_tx == cfg.ref_tx) begin
          ref_tx_angle_q[write_rx] <= write_angle_q;
        end
      end
    end
  end

  // Element of a list: difference of two phases and its membership
  logic                 elem_valid;
  logic                 elem_in;
  logic [CpcPhaseW-1:0] elem_x;
  logic [CpcPhaseW-1:0] elem_y;
  logic [CpcRxIdxW-1:0] elem_bank;
  logic [CpcRxIdxW-1:0] elem_rx;
  logic [CpcTxIdxW-1:0] read_tx;
  logic [CpcRxIdxW-1:0] read_rx;
  logic                 read_ok;

  assign read_tx = read_chan_q[CpcChanW-1-:CpcTxIdxW];
  assign read_rx = read_chan_q[CpcRxIdxW-1:0];
  assign read_ok = ram_rdata[CpcPrValidBit];

  logic [CpcRx-1:0][CpcPhaseW-1:0] rx_mean_q;
  logic [CpcRx-1:0]                rx_has_q;

  always_comb begin
    elem_valid = 1'b0;
    elem_in    = 1'b0;
    elem_x     = ram_rdata[CpcPrPhaseLsb+:CpcPhaseW];
    elem_y     = ref_rx_phi_q[read_tx];
    elem_bank  = read_rx;
    elem_rx    = read_rx;
    if (list_read_q && state_q == StPass2) begin
      elem_valid = 1'b1;
      elem_in    = read_ok && ref_rx_ok_q[read_tx];
    end else if (list_read_q) begin
      elem_valid = 1'b1;
      elem_in    = read_ok && rx_has_q[read_rx];
      elem_y     = rx_mean_q[read_rx];
      elem_bank  = read_tx;
    end else if (motion_feed) begin
      elem_valid = 1'b1;
      elem_in    = close_ok_q[slot_rx] && ref_tx_ok_q[slot_rx];
      elem_x     = close_angle_q[slot_rx];
      elem_y     = ref_tx_angle_q[slot_rx];
      elem_bank  = '0;
      elem_rx    = slot_rx;
    end
  end

  // List sums and row residuals
  logic [    CpcPhaseW-1:0] row_mean_q;
  logic [    CpcPhaseW-1:0] list_pivot;
  logic [ CpcPhaseSumW-1:0] list_sum;
  logic [CpcMeanCountW-1:0] list_count;
  logic                     clear_counts;
  logic                     list_busy;
  logic                     resid_busy;
  logic [    CpcPhaseW-1:0] max_resid;
  logic [    CpcRxIdxW-1:0] mean_bank;

  imf_cpc_list u_list (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_counts),
      .valid_i      (elem_valid),
      .in_i         (elem_in),
      .x_i          (elem_x),
      .y_i          (elem_y),
      .bank_i       (elem_bank),
      .rx_i         (elem_rx),
      .busy_o       (list_busy),
      .mean_bank_i  (mean_bank),
      .pivot_o      (list_pivot),
      .sum_o        (list_sum),
      .count_o      (list_count),
      .resid_start_i(start_i),
      .resid_feed_i (resid_feed),
      .resid_rx_i   (slot_rx),
      .resid_mean_i (row_mean_q),
      .resid_busy_o (resid_busy),
      .max_resid_o  (max_resid)
  );

  // Means
  logic                 mean_out_valid;
  logic [CpcPhaseW-1:0] mean_out;
  logic                 mean_out_has;
  logic [CpcRxIdxW-1:0] mean_out_bank;
  logic [          2:0] mean_inflight_q;

  always_comb begin
    mean_issue = 1'b0;
    mean_bank  = slot_rx;
    unique case (state_q)
      StRxMeans: mean_issue = cnt_q < CntW'(CpcRx);
      StMotionMean: begin
        mean_issue = cnt_q == '0;
        mean_bank  = '0;
      end
      StRowMean: begin
        mean_issue = cnt_q == '0;
        mean_bank  = row_q;
      end
      default:   mean_issue = 1'b0;
    endcase
  end

  imf_cpc_mean #(
      .TagW(CpcRxIdxW)
  ) u_mean (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mean_issue),
      .pivot_i(list_pivot),
      .sum_i  (list_sum),
      .count_i(list_count),
      .tag_i  (mean_bank),
      .valid_o(mean_out_valid),
      .mean_o (mean_out),
      .has_o  (mean_out_has),
      .tag_o  (mean_out_bank)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_inflight_q <= '0;
    end else if (mean_issue != mean_out_valid) begin
      mean_inflight_q <= mean_issue ? mean_inflight_q + 1'b1 : mean_inflight_q - 1'b1;
    end
  end

  // Store the means of each pass
  logic [    CpcTx-1:0][CpcPhaseW-1:0] tx_mean_q;
  logic [    CpcTx-1:0]                tx_has_q;
  logic [CpcPhaseW-1:0]                motion_q;
  logic                                motion_has_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_has_q     <= '0;
      tx_has_q     <= '0;
      motion_has_q <= 1'b0;
    end else if (start_i) begin
      rx_has_q     <= '0;
      tx_has_q     <= '0;
      motion_has_q <= 1'b0;
    end else if (mean_out_valid) begin
      unique case (state_q)
        StRxMeans:    rx_has_q[mean_out_bank] <= mean_out_has;
        StMotionMean: motion_has_q <= mean_out_has;
        default:      tx_has_q[mean_out_bank] <= mean_out_has;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (mean_out_valid) begin
      unique case (state_q)
        StRxMeans:    rx_mean_q[mean_out_bank] <= mean_out;
        StMotionMean: motion_q <= mean_out;
        default: begin
          tx_mean_q[mean_out_bank] <= mean_out;
          row_mean_q <= mean_out;
        end
      endcase
    end
  end

  // Pipelines empty
  logic pass1_idle;
  logic list_idle;
  logic means_idle;
  logic resid_idle;

  assign pass1_idle = !p1_read_q && inflight_q == '0 && !phase_valid_q && !write_valid_q;
  assign list_idle  = !list_read_q && !list_busy;
  assign means_idle = mean_inflight_q == '0 && !mean_issue;
  assign resid_idle = !resid_busy;

  // Sequence the passes
  state_e state_d;
  logic [CntW-1:0] cnt_d;
  logic [CpcTxIdxW-1:0] row_d;
  logic finish;

  always_comb begin
    state_d = state_q;
    cnt_d = cnt_q;
    row_d = row_q;
    clear_counts = 1'b0;
    finish = 1'b0;
    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StPass1;
          cnt_d   = '0;
        end
      end
      StPass1: begin
        if (cnt_q < CntW'(Pass1Slots)) begin
          cnt_d = cnt_q + 1'b1;
        end else if (pass1_idle) begin
          state_d = StPass2;
          cnt_d = '0;
          clear_counts = 1'b1;
        end
      end
      StPass2: begin
        if (cnt_q < CntW'(Pass2Reads)) begin
          cnt_d = cnt_q + 1'b1;
        end else if (list_idle) begin
          state_d = StRxMeans;
          cnt_d   = '0;
        end
      end
      StRxMeans: begin
        if (cnt_q < CntW'(CpcRx)) begin
          cnt_d = cnt_q + 1'b1;
        end else if (means_idle) begin
          state_d = StMotion;
          cnt_d = '0;
          clear_counts = 1'b1;
        end
      end
      StMotion: begin
        if (cnt_q < CntW'(CpcRx)) begin
          cnt_d = cnt_q + 1'b1;
        end else if (list_idle) begin
          state_d = StMotionMean;
          cnt_d   = '0;
        end
      end
      StMotionMean: begin
        if (cnt_q == '0) begin
          cnt_d = cnt_q + 1'b1;
        end else if (means_idle) begin
          state_d = StRowRead;
          cnt_d = '0;
          row_d = '0;
          clear_counts = 1'b1;
        end
      end
      StRowRead: begin
        if (!cfg.tx_mask[row_q]) begin
          if (row_q == CpcTxIdxW'(CpcTx - 1)) begin
            state_d = StFinish;
          end else begin
            row_d = row_q + 1'b1;
          end
        end else if (cnt_q < CntW'(RowReads)) begin
          cnt_d = cnt_q + 1'b1;
        end else if (list_idle) begin
          state_d = StRowMean;
          cnt_d   = '0;
        end
      end
      StRowMean: begin
        if (cnt_q == '0) begin
          cnt_d = cnt_q + 1'b1;
        end else if (means_idle) begin
          state_d = StRowResid;
          cnt_d   = '0;
        end
      end
      StRowResid: begin
        if (cnt_q < CntW'(CpcRx)) begin
          cnt_d = cnt_q + 1'b1;
        end else if (resid_idle) begin
          cnt_d = '0;
          if (row_q == CpcTxIdxW'(CpcTx - 1)) begin
            state_d = StFinish;
          end else begin
            state_d = StRowRead;
            row_d   = row_q + 1'b1;
          end
        end
      end
      StFinish: begin
        state_d = StIdle;
        finish  = 1'b1;
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      cnt_q   <= '0;
      row_q   <= '0;
    end else begin
      state_q <= state_d;
      cnt_q   <= cnt_d;
      row_q   <= row_d;
    end
  end

  // Phase RAM port: the solve while busy, the bus otherwise
  logic bus_write_q;
  logic [CpcChanW-1:0] bus_chan_q;
  logic [CpcPhaseW-1:0] bus_wdata_q;
  logic [2:0] bus_strb_q;
  logic bus_req;
  logic [CpcPhaseW-1:0] merged_ref;

  assign bus_req = tab_req_i.req && !busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_write_q <= 1'b0;
    end else begin
      bus_write_q <= bus_req && tab_req_i.we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bus_req) begin
      bus_chan_q  <= tab_req_i.chan;
      bus_wdata_q <= tab_req_i.wdata;
      bus_strb_q  <= tab_req_i.strb;
    end
  end

  // Merge the written reference bytes into the word read
  always_comb begin
    merged_ref = ram_rdata[CpcPrRefLsb+:CpcPhaseW];
    if (bus_strb_q[0]) merged_ref[7:0] = bus_wdata_q[7:0];
    if (bus_strb_q[1]) merged_ref[15:8] = bus_wdata_q[15:8];
    if (bus_strb_q[2]) merged_ref[17:16] = bus_wdata_q[17:16];
  end

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = tab_req_i.chan;
    ram_wdata = write_word_q;
    if (pass1_write) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = write_chan_q;
    end else if (pass1_read) begin
      ram_req  = 1'b1;
      ram_addr = pass1_chan;
    end else if (pass2_read) begin
      ram_req  = 1'b1;
      ram_addr = cnt_q[CpcChanW-1:0];
    end else if (row_read) begin
      ram_req  = 1'b1;
      ram_addr = {row_q, slot_rx};
    end else if (bus_write_q) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = bus_chan_q;
      ram_wdata = ram_rdata;
      ram_wdata[CpcPrRefLsb+:CpcPhaseW] = merged_ref;
    end else if (bus_req) begin
      ram_req = 1'b1;
    end
  end

  // Outcome of the run
  imf_cpc_result_t result_d;
  imf_cpc_result_t result_q;
  logic [CpcPhaseW-1:0] ref_tx_mean_q;
  logic ref_tx_has_q;
  logic ref_rx_has_q;
  logic [CpcPhaseW-1:0] motion_abs_q;

  // Pick the reference means a clock ahead
  // The means are final long before the outcome clock, and the register
  // takes the select by the run's reference off the subtract's path.
  always_ff @(posedge clk_i) begin
    ref_tx_mean_q <= tx_mean_q[cfg.ref_tx];
    ref_tx_has_q  <= tx_has_q[cfg.ref_tx];
    ref_rx_has_q  <= rx_has_q[cfg.ref_rx];
    motion_abs_q  <= motion_q[CpcPhaseW-1] ? -motion_q : motion_q;
  end

  always_comb begin
    result_d = result_q;
    result_d.valid = finish;
    if (finish) begin
      result_d.ref_fault = !ref_rx_has_q || !ref_tx_has_q;
      result_d.resid_fault = ref_rx_has_q && ref_tx_has_q && max_resid > CpcPhaseW'(cfg.resid_max);
      result_d.motion_fault = ref_rx_has_q && ref_tx_has_q
          && (!motion_has_q || motion_abs_q > CpcPhaseW'(cfg.motion_max));
      for (int t = 0; t < CpcTx; t++) begin
        result_d.tx_has[t]   = tx_has_q[t] && ref_tx_has_q;
        result_d.tx_phase[t] = result_d.tx_has[t] ? tx_mean_q[t] - ref_tx_mean_q : '0;
      end
      for (int r = 0; r < CpcRx; r++) begin
        result_d.rx_has[r]   = rx_has_q[r];
        result_d.rx_phase[r] = rx_has_q[r] ? rx_mean_q[r] : '0;
      end
      result_d.tx_fault = cfg.tx_mask & ~result_d.tx_has;
      result_d.rx_fault = cfg.rx_mask & ~rx_has_q;
      for (int k = 0; k < CpcChips; k++) begin
        result_d.chip_fault[k] =
            (|cfg.rx_mask[k*CpcPerChip+:CpcPerChip] && !(|rx_any_q[k*CpcPerChip+:CpcPerChip]))
            || (|cfg.tx_mask[k*CpcPerChip+:CpcPerChip]
                && !(|tx_any_q[k*CpcPerChip+:CpcPerChip]));
      end
      result_d.max_resid = max_resid;
      result_d.motion_has = motion_has_q;
      result_d.motion = motion_has_q ? motion_q : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      result_q <= result_d;
    end
  end

  assign result_o = result_q;

  // Fields that other units use
  logic unused_inputs;
  assign unused_inputs = ^{tab_req_i.high, tab_req_i.result, run_i.codes, cfg.chirps, cfg.mu,
                           cfg.tx_sign, cfg.win_en, cfg.skip, cfg.len, cfg.freq, cfg.win_step,
                           cfg.clip, cfg.max_step, cfg.max_rejects, cfg.tx_applied,
                           mat_rdata_i[CpcMatrixW-1:CpcMatIqW+1], phase_mag_q[CpcMagW]};

  // Assertions
  logic [$bits(imf_cpc_result_t)-2:0] result_fields;
  assign result_fields = result_o[$bits(imf_cpc_result_t)-2:0];

`ifndef SYNTHESIS
  int unsigned solve_clocks_q;
  logic [CpcChanW:0] next_mat_chan_q;
  logic [CpcRxIdxW:0] next_close_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solve_clocks_q  <= 0;
      next_mat_chan_q <= '0;
      next_close_q    <= '0;
    end else begin
      solve_clocks_q <= start_i ? 1 : (busy ? solve_clocks_q + 1 : 0);
      if (start_i) begin
        next_mat_chan_q <= '0;
        next_close_q    <= '0;
      end else if (cordic_out_valid) begin
        if (cordic_out_tag.chan.closing) begin
          next_close_q <= next_close_q + 1'b1;
        end else begin
          next_mat_chan_q <= next_mat_chan_q + 1'b1;
        end
      end
    end
  end

  `IMF_ASSERT(MatReadInSolve, mat_req_o.req |-> state_q == StPass1)
  `IMF_ASSERT(NoBusInSolve, tab_req_i.req |-> !busy && !start_i)
  `IMF_ASSERT(BusWritesRef, tab_req_i.req && tab_req_i.we |-> !tab_req_i.result)
  `IMF_ASSERT(NoStartInSolve, start_i |-> !busy)
  `IMF_ASSERT(ResultHeld, $changed(result_fields) |-> result_o.valid)
  `IMF_ASSERT(ResultInTime, busy |-> solve_clocks_q < 3900)
  `IMF_ASSERT(
      CordicMatrixInOrder,
      cordic_out_valid && !cordic_out_tag.chan.closing |-> {1'b0, cordic_out_tag.chan.chan} == next_mat_chan_q)
  `IMF_ASSERT(
      CordicCloseInOrder,
      cordic_out_valid && cordic_out_tag.chan.closing |-> CpcChanW'(next_close_q) == cordic_out_tag.chan.chan)
  `IMF_ASSERT(CordicOnlyPass1, cordic_out_valid |-> state_q == StPass1)
  `IMF_ASSERT(WriteBetweenReads, pass1_write |-> !pass1_read && !pass2_read && !row_read)
  `IMF_ASSERT(BusWriteAlone, bus_write_q |-> !busy)
  `IMF_ASSERT_KNOWN(ResultValidKnown, result_o.valid)
  `IMF_ASSERT(ResultKnown, result_o.valid |-> !$isunknown(result_o))
`endif

endmodule
