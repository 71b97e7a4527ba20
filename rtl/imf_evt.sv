// Output timeline events

module imf_evt
  import imf_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  pfd_stb_i,
    input  imf_rec_t              rec_i,
    input  logic     [PcodeW-1:0] hold_pcode_i,
    input  logic     [ NumTx-1:0] hold_tx_mask_i,
    input  logic     [PcodeW-1:0] tx_offset_i,
    output imf_rec_t              out_rec_o,
    output logic                  chirp_start_o,
    output logic                  frame_start_o,
    output logic     [ NumTx-1:0] tx_en_o,
    output logic                  adc_valid_o,
    output logic     [PcodeW-1:0] tx_phase_o,
    output logic     [CountW-1:0] frame_ctr_o,
    output logic     [CountW-1:0] chirp_ctr_o
);

  `include "imf_assert.svh"

  // Add correction codes to phase words, each transmitter modulo 256
  function automatic logic [PcodeW-1:0] add_codes(logic [PcodeW-1:0] phase,
                                                  logic [PcodeW-1:0] codes);
    logic [PcodeW-1:0] sum;
    for (int t = 0; t < NumTx; t++) begin
      sum[t*PhaseW+:PhaseW] = phase[t*PhaseW+:PhaseW] + codes[t*PhaseW+:PhaseW];
    end
    return sum;
  endfunction

  // Delay line
  imf_rec_t              delay_q       [LeadD];
  imf_rec_t              due;

  // Outputs
  logic                  chirp_start_q;
  logic     [ NumTx-1:0] tx_mask_q;
  logic     [ NumTx-1:0] tx_en_q;
  logic                  adc_valid_q;
  logic     [PcodeW-1:0] tx_phase_q;
  logic                  frame_start_q;
  logic                  first_due;

  // Phase corrections
  logic     [PcodeW-1:0] offset_q;
  logic     [PcodeW-1:0] phase_live;
  logic     [PcodeW-1:0] phase_held;
  logic     [CountW-1:0] frame_ctr_q;
  logic     [CountW-1:0] chirp_ctr_q;
  logic     [CountW-1:0] frame_inc_q;
  logic     [CountW-1:0] chirp_inc_q;

  // Delay the lead record by LeadD PFD cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < LeadD; i++) begin
        delay_q[i] <= '0;
      end
    end else if (pfd_stb_i) begin
      delay_q[0] <= rec_i;
      for (int i = 1; i < LeadD; i++) begin
        delay_q[i] <= delay_q[i-1];
      end
    end
  end

  // Take the record that enters the output timeline at the next PFD edge
  assign due = delay_q[LeadD-2];

  // Find the edge that starts a frame on the pins
  assign first_due = pfd_stb_i && due.chirp_start && due.frame_start;

  // Sample the corrections at the frame start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
    end else if (first_due) begin
      offset_q <= tx_offset_i;
    end
  end

  // Add both correction sources beside each other
  // The first chirp of a frame needs the codes captured at its own edge, so
  // its sum comes straight from the port and only a select follows the add.
  assign phase_live = add_codes(hold_pcode_i, tx_offset_i);
  assign phase_held = add_codes(hold_pcode_i, offset_q);

  // Pulse the frame start for one clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_start_q <= 1'b0;
    end else begin
      frame_start_q <= first_due;
    end
  end

  // Register the strobes with the record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chirp_start_q <= 1'b0;
      tx_mask_q     <= '0;
      tx_en_q       <= '0;
      adc_valid_q   <= 1'b0;
      tx_phase_q    <= '0;
    end else if (pfd_stb_i) begin
      chirp_start_q <= due.chirp_start;
      adc_valid_q   <= due.adc;
      if (due.chirp_start) begin
        tx_mask_q  <= hold_tx_mask_i;
        tx_phase_q <= due.frame_start ? phase_live : phase_held;
      end
      tx_en_q <= (due.phase == PhaseRamp) ? tx_mask_q : '0;
    end
  end

  // Increment the counters ahead of the strobe
  // The counters change only at PFD edges, so each increment is ready one
  // clock later and the late strobe only selects it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_inc_q <= 1;
      chirp_inc_q <= 1;
    end else begin
      frame_inc_q <= frame_ctr_q + 1;
      chirp_inc_q <= chirp_ctr_q + 1;
    end
  end

  // Count frames and chirps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_ctr_q <= '0;
      chirp_ctr_q <= '0;
    end else if (pfd_stb_i && due.chirp_start) begin
      if (due.frame_start) begin
        frame_ctr_q <= frame_inc_q;
        chirp_ctr_q <= 1;
      end else begin
        chirp_ctr_q <= chirp_inc_q;
      end
    end
  end

  // Mark record fields that only travel on
  logic unused_due;
  assign unused_due    = ^{due.in_frame, due.frame_end, due.profile, due.k, due.chirp};

  assign out_rec_o     = delay_q[LeadD-1];
  assign chirp_start_o = chirp_start_q;
  assign frame_start_o = frame_start_q;
  assign tx_en_o       = tx_en_q;
  assign adc_valid_o   = adc_valid_q;
  assign tx_phase_o    = tx_phase_q;
  assign frame_ctr_o   = frame_ctr_q;
  assign chirp_ctr_o   = chirp_ctr_q;

  // Look for a newer chirp start behind the one being consumed
`ifndef SYNTHESIS
  logic pending_start;

  always_comb begin
    pending_start = rec_i.chirp_start;
    for (int i = 0; i < LeadD - 2; i++) begin
      pending_start = pending_start || delay_q[i].chirp_start;
    end
  end
`endif

  `IMF_ASSERT_STB(FrameIncReady, frame_inc_q == frame_ctr_q + 1)
  `IMF_ASSERT_STB(ChirpIncReady, chirp_inc_q == chirp_ctr_q + 1)
  `IMF_ASSERT_STB(HoldNotOverwritten, due.chirp_start |-> !pending_start)
  `IMF_ASSERT(OutputsMatchRecord,
              chirp_start_o == out_rec_o.chirp_start && adc_valid_o == out_rec_o.adc)
  `IMF_ASSERT(TxOnlyInRamp, out_rec_o.phase != PhaseRamp |-> tx_en_o == '0)
  `IMF_ASSERT_KNOWN(OutRecKnown, out_rec_o)

  // Frame start and corrections
  `IMF_ASSERT(FrameStartWithChirp,
              frame_start_o |-> chirp_start_o && out_rec_o.frame_start && !$past(chirp_start_o))
  `IMF_ASSERT(FrameStartOnFirstChirp, chirp_start_o && !$past(chirp_start_o)
                                      && out_rec_o.frame_start |-> frame_start_o)
  `IMF_ASSERT(FrameStartOneClock, frame_start_o |=> !frame_start_o)
  `IMF_ASSERT(OffsetSampled, frame_start_o |-> offset_q == $past(tx_offset_i))
  `IMF_ASSERT(OffsetHeld, !frame_start_o |-> $stable(offset_q))
  `IMF_ASSERT(PhaseCorrected, chirp_start_o && !$past(chirp_start_o) |-> tx_phase_o == add_codes(
                              hold_pcode_i, offset_q))
  `IMF_ASSERT(TxEnInHeldMask, (tx_en_o & ~tx_mask_q) == '0)
  `IMF_ASSERT_KNOWN(FrameStartKnown, frame_start_o)

endmodule
