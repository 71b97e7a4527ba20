// Interference detection and repair top level

module imf_ifm_top
  import imf_ifm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [IfmAddrW-1:0] paddr_i,
    input  logic [IfmDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [IfmDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // Input sets
    input logic            rx_valid_i,
    input logic            rx_first_i,
    input logic            rx_last_i,
    input logic [SetW-1:0] rx_data_i,

    // Output sets
    output logic                  out_valid_o,
    output logic                  out_first_o,
    output logic                  out_last_o,
    output logic [      SetW-1:0] out_data_o,
    output logic [NumStreams-1:0] out_mask_o,
    output logic                  out_interfered_o,
    output logic                  out_unrepairable_o,

    output logic irq_o
);

  imf_ifm_cfg_t cfg;
  imf_ifm_status_t status;
  imf_ifm_beat_t beat;
  imf_ifm_flag_t flag;
  imf_ifm_op_t op;
  imf_ifm_dist_t distance;
  imf_ifm_summary_t summary;
  imf_ifm_snapshot_t snapshot;
  imf_ifm_counters_t counters;
  logic [NumStreams-1:0][RefW-1:0] ref_level;

  logic ref_clear_taken;
  logic cnt_clear;
  logic overrun;
  logic framing;
  logic clip;
  logic win_done;
  logic unrepairable;

  logic ram_req;
  logic ram_we;
  logic [SlotW-1:0] ram_addr;
  logic [SetW-1:0] ram_wdata;
  logic [SetW-1:0] ram_rdata;

  // Registers
  imf_ifm_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .prdata_o         (prdata_o),
      .pready_o         (pready_o),
      .pslverr_o        (pslverr_o),
      .cfg_o            (cfg),
      .ref_clear_taken_i(ref_clear_taken),
      .cnt_clear_o      (cnt_clear),
      .status_i         (status),
      .overrun_i        (overrun),
      .framing_i        (framing),
      .clip_i           (clip),
      .unrepairable_i   (unrepairable),
      .win_done_i       (win_done),
      .snapshot_i       (snapshot),
      .counters_i       (counters),
      .ref_level_i      (ref_level),
      .irq_o            (irq_o)
  );

  // Windows, drain chain and lane schedule
  imf_ifm_ctrl u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rx_valid_i       (rx_valid_i),
      .rx_first_i       (rx_first_i),
      .rx_last_i        (rx_last_i),
      .rx_data_i        (rx_data_i),
      .cfg_i            (cfg),
      .ref_clear_taken_o(ref_clear_taken),
      .overrun_o        (overrun),
      .framing_o        (framing),
      .status_o         (status),
      .beat_o           (beat),
      .op_o             (op),
      .ram_req_o        (ram_req),
      .ram_we_o         (ram_we),
      .ram_addr_o       (ram_addr),
      .ram_wdata_o      (ram_wdata)
  );

  // Delay line
  imf_ram_sp #(
      .Depth(DelaySets),
      .Width(SetW)
  ) u_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Detection lanes
  imf_ifm_detect u_detect (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .beat_i     (beat),
      .flag_o     (flag),
      .clip_o     (clip),
      .ref_level_o(ref_level)
  );

  // Vote, widening and distance
  imf_ifm_mask u_mask (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .flag_i(flag),
      .op_i  (op),
      .dist_o(distance)
  );

  // Window counts and status
  imf_ifm_stat u_stat (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dist_i        (distance),
      .cnt_clear_i   (cnt_clear),
      .summary_o     (summary),
      .snapshot_o    (snapshot),
      .counters_o    (counters),
      .win_done_o    (win_done),
      .unrepairable_o(unrepairable)
  );

  // Weights and output register
  imf_ifm_repair u_repair (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dist_i            (distance),
      .word_i            (ram_rdata),
      .summary_i         (summary),
      .out_valid_o       (out_valid_o),
      .out_first_o       (out_first_o),
      .out_last_o        (out_last_o),
      .out_data_o        (out_data_o),
      .out_mask_o        (out_mask_o),
      .out_interfered_o  (out_interfered_o),
      .out_unrepairable_o(out_unrepairable_o)
  );

endmodule
