// Chirp and phase-code tables

module imf_regs_tab
  import imf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commit
    input logic commit_apply_i,

    // Sequencer fetch
    input  logic                           fetch_req_i,
    input  logic                           fetch_shadow_i,
    input  logic           [ChirpIdxW-1:0] fetch_idx_i,
    output imf_fetch_rsp_t                 fetch_rsp_o,

    // Bus access to the shadow tables
    input  logic                 bus_req_i,
    input  logic                 bus_write_i,
    input  logic                 bus_pcode_i,
    input  logic [ChirpIdxW-1:0] bus_entry_i,
    input  logic [          1:0] bus_word_i,
    input  logic [ ApbDataW-1:0] bus_wdata_i,
    output logic                 bus_done_o,
    output logic [ ApbDataW-1:0] bus_rdata_o
);

  `include "imf_assert.svh"

  localparam int unsigned NumRams = 2;
  localparam int unsigned PcodeWords = PcodeW / ApbDataW;
  localparam logic [1:0] ChirpLastWord = 2'd1;
  localparam logic [1:0] PcodeLastWord = 2'(PcodeWords - 1);

  typedef enum logic [2:0] {
    FetchIdle,
    FetchChirp,
    FetchPcode,
    FetchData,
    FetchAck
  } fetch_state_e;

  typedef enum logic [0:0] {
    BusIdle,
    BusRead
  } bus_state_e;

  // Role of the RAMs, index of the active one in each pair
  logic                                         active_q;

  // Fetch
  fetch_state_e                                 fetch_state_q;
  fetch_state_e                                 fetch_state_d;
  logic                                         fetch_ram_q;
  logic                                         fetch_ram;
  logic                                         fetch_chirp_rd;
  logic                                         fetch_pcode_rd;
  imf_chirp_t                                   fetch_chirp_q;
  logic                                         fetch_ack_q;
  imf_chirp_t                                   fetch_rsp_chirp_q;
  logic         [    PcodeW-1:0]                fetch_rsp_pcode_q;

  // Bus
  bus_state_e                                   bus_state_q;
  logic                                         bus_ram_q;
  logic                                         bus_last;
  logic                                         bus_stage;
  logic                                         bus_ram_op;
  logic                                         bus_grant;
  logic         [  ApbDataW-1:0]                stage_chirp_q;
  logic         [PcodeWords-2:0][ ApbDataW-1:0] stage_pcode_q;
  imf_chirp_t                                   bus_chirp_wdata;
  logic         [    PcodeW-1:0]                bus_pcode_wdata;
  imf_chirp_t                                   bus_chirp_rdata;
  logic         [    PcodeW-1:0]                bus_pcode_rdata;

  // RAM ports
  logic         [   NumRams-1:0]                chirp_req;
  logic         [   NumRams-1:0]                chirp_we;
  logic         [   NumRams-1:0][ChirpIdxW-1:0] chirp_addr;
  logic         [   NumRams-1:0][   ChirpW-1:0] chirp_rdata;
  logic         [   NumRams-1:0]                pcode_req;
  logic         [   NumRams-1:0]                pcode_we;
  logic         [   NumRams-1:0][PcodeIdxW-1:0] pcode_addr;
  logic         [   NumRams-1:0][   PcodeW-1:0] pcode_rdata;

  // Swap the RAM roles at commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (commit_apply_i) begin
      active_q <= !active_q;
    end
  end

  // Step the fetch
  always_comb begin
    fetch_state_d  = fetch_state_q;
    fetch_chirp_rd = 1'b0;
    fetch_pcode_rd = 1'b0;
    unique case (fetch_state_q)
      FetchIdle: begin
        if (fetch_req_i) begin
          fetch_chirp_rd = 1'b1;
          fetch_state_d  = FetchChirp;
        end
      end
      FetchChirp: fetch_state_d = FetchPcode;
      FetchPcode: begin
        fetch_pcode_rd = 1'b1;
        fetch_state_d  = FetchData;
      end
      FetchData: fetch_state_d = FetchAck;
      FetchAck: fetch_state_d = FetchIdle;
      default: fetch_state_d = FetchIdle;
    endcase
  end

  // Pick the RAM of the requested side
  // The side is taken once per fetch, so a commit applied during a fetch
  // cannot split the chirp and phase-code reads across the two pairs.
  assign fetch_ram = (fetch_state_q == FetchIdle) ? (fetch_shadow_i ? !active_q : active_q)
                                                  : fetch_ram_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_state_q <= FetchIdle;
      fetch_ram_q   <= 1'b0;
      fetch_ack_q   <= 1'b0;
    end else begin
      fetch_state_q <= fetch_state_d;
      fetch_ram_q   <= fetch_ram;
      fetch_ack_q   <= (fetch_state_q == FetchData);
    end
  end

  // Capture the entry and its phase code
  always_ff @(posedge clk_i) begin
    if (fetch_state_q == FetchChirp) begin
      fetch_chirp_q <= imf_chirp_t'(chirp_rdata[fetch_ram_q]);
    end
    if (fetch_state_q == FetchData) begin
      fetch_rsp_chirp_q <= fetch_chirp_q;
      fetch_rsp_pcode_q <= pcode_rdata[fetch_ram_q];
    end
  end

  assign fetch_rsp_o.ack = fetch_ack_q;
  assign fetch_rsp_o.chirp = fetch_rsp_chirp_q;
  assign fetch_rsp_o.pcode = fetch_rsp_pcode_q;

  // Classify the bus access
  assign bus_last = bus_word_i == (bus_pcode_i ? PcodeLastWord : ChirpLastWord);
  assign bus_stage = bus_req_i && (bus_state_q == BusIdle) && bus_write_i && !bus_last;
  assign bus_ram_op = bus_req_i && (bus_state_q == BusIdle) && (!bus_write_i || bus_last);

  // Hold the bus off while a fetch runs or starts
  assign bus_grant = bus_ram_op && (fetch_state_q == FetchIdle) && !fetch_req_i;

  // Stage the leading words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_chirp_q <= '0;
      stage_pcode_q <= '0;
    end else if (bus_stage) begin
      if (bus_pcode_i) begin
        stage_pcode_q[bus_word_i] <= bus_wdata_i;
      end else begin
        stage_chirp_q <= bus_wdata_i;
      end
    end
  end

  // Assemble the entries
  always_comb begin
    bus_chirp_wdata.tx_sel_en = bus_wdata_i[ChirpTxSelEnBit];
    bus_chirp_wdata.tx_sel    = bus_wdata_i[ChirpTxSelLsb+:TxIdxW];
    bus_chirp_wdata.profile   = bus_wdata_i[ProfileW-1:0];
    bus_chirp_wdata.offset  = stage_chirp_q[15:0];
    bus_chirp_wdata.jitter  = stage_chirp_q[23:16];
    bus_chirp_wdata.pcode   = stage_chirp_q[31:24];
  end

  assign bus_pcode_wdata = {bus_wdata_i, stage_pcode_q};

  // Track the bus read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_state_q <= BusIdle;
      bus_ram_q   <= 1'b0;
    end else begin
      bus_state_q <= (bus_grant && !bus_write_i) ? BusRead : BusIdle;
      if (bus_grant) begin
        bus_ram_q <= !active_q;
      end
    end
  end

  // Select the read word
  assign bus_chirp_rdata = imf_chirp_t'(chirp_rdata[bus_ram_q]);
  assign bus_pcode_rdata = pcode_rdata[bus_ram_q];

  always_comb begin
    bus_rdata_o = '0;
    if (bus_state_q == BusRead) begin
      if (bus_pcode_i) begin
        bus_rdata_o = bus_pcode_rdata[bus_word_i*ApbDataW+:ApbDataW];
      end else if (bus_word_i[0]) begin
        bus_rdata_o[ProfileW-1:0]          = bus_chirp_rdata.profile;
        bus_rdata_o[ChirpTxSelLsb+:TxIdxW] = bus_chirp_rdata.tx_sel;
        bus_rdata_o[ChirpTxSelEnBit]       = bus_chirp_rdata.tx_sel_en;
      end else begin
        bus_rdata_o = {bus_chirp_rdata.pcode, bus_chirp_rdata.jitter, bus_chirp_rdata.offset};
      end
    end
  end

  assign bus_done_o = bus_stage || (bus_grant && bus_write_i) || (bus_state_q == BusRead);

  // Drive the RAM ports
  always_comb begin
    for (int r = 0; r < NumRams; r++) begin
      chirp_req[r]  = 1'b0;
      chirp_we[r]   = 1'b0;
      chirp_addr[r] = bus_entry_i;
      pcode_req[r]  = 1'b0;
      pcode_we[r]   = 1'b0;
      pcode_addr[r] = bus_entry_i;
      if (fetch_chirp_rd && (fetch_ram == r[0])) begin
        chirp_req[r]  = 1'b1;
        chirp_addr[r] = fetch_idx_i;
      end else if (bus_grant && !bus_pcode_i && (active_q != r[0])) begin
        chirp_req[r] = 1'b1;
        chirp_we[r]  = bus_write_i;
      end
      if (fetch_pcode_rd && (fetch_ram == r[0])) begin
        pcode_req[r]  = 1'b1;
        pcode_addr[r] = fetch_chirp_q.pcode;
      end else if (bus_grant && bus_pcode_i && (active_q != r[0])) begin
        pcode_req[r] = 1'b1;
        pcode_we[r]  = bus_write_i;
      end
    end
  end

  // Table RAMs
  for (genvar r = 0; r < NumRams; r++) begin : g_ram
    imf_ram_sp #(
        .Depth(NumChirps),
        .Width(ChirpW)
    ) u_chirp (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (chirp_req[r]),
        .we_i   (chirp_we[r]),
        .addr_i (chirp_addr[r]),
        .wdata_i(bus_chirp_wdata),
        .rdata_o(chirp_rdata[r])
    );

    imf_ram_sp #(
        .Depth(NumPcodes),
        .Width(PcodeW)
    ) u_pcode (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (pcode_req[r]),
        .we_i   (pcode_we[r]),
        .addr_i (pcode_addr[r]),
        .wdata_i(bus_pcode_wdata),
        .rdata_o(pcode_rdata[r])
    );
  end

  // Fetch handshake
  `IMF_ASSERT(FetchReqHeld_A, fetch_req_i && !fetch_rsp_o.ack |=> fetch_req_i)
  `IMF_ASSERT(FetchReqStable_A, fetch_req_i && !fetch_rsp_o.ack |=> $stable({fetch_idx_i,
                                                                             fetch_shadow_i}))
  `IMF_ASSERT(FetchAckWithReq_A, fetch_rsp_o.ack |-> fetch_req_i)
  `IMF_ASSERT(FetchLatency_A, fetch_chirp_rd |-> ##4 fetch_rsp_o.ack)
  `IMF_ASSERT(FetchAckPulse_A, fetch_rsp_o.ack |=> !fetch_rsp_o.ack)

  // No bus RAM access while a fetch reads either pair
  `IMF_ASSERT(FetchOwnsRams_A, (fetch_state_q != FetchIdle || fetch_req_i) |-> !bus_grant)
  for (genvar r = 0; r < NumRams; r++) begin : g_ram_check
    `IMF_ASSERT(ChirpNoWriteOnFetch_A, fetch_chirp_rd && fetch_ram == r[0] |-> !chirp_we[r])
    `IMF_ASSERT(PcodeNoWriteOnFetch_A, fetch_pcode_rd && fetch_ram == r[0] |-> !pcode_we[r])
    `IMF_ASSERT(ActiveNeverWritten_A, !(chirp_we[r] || pcode_we[r]) || (active_q != r[0]))
  end

  // Bus handshake
  `IMF_ASSERT(BusReqHeld_A, bus_req_i && !bus_done_o |=> bus_req_i)
  `IMF_ASSERT(BusDoneWithReq_A, bus_done_o |-> bus_req_i)
  `IMF_ASSERT(BusReqStable_A, bus_req_i && !bus_done_o |=> $stable({bus_write_i, bus_pcode_i,
                                                                    bus_entry_i, bus_word_i}))
  `IMF_ASSERT_KNOWN(FetchAckKnown_A, fetch_rsp_o.ack)

endmodule
