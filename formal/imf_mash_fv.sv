// Modulator proof harness

module imf_mash_fv
  import imf_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          pfd_stb_i,
    input imf_fcw_t      fcw_i,
    input imf_mash_cfg_t cfg_i,
    input logic          seed_load_i
);

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  StartInReset_M :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The properties come in through the bind of imf_mash
  imf_mash u_mash (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pfd_stb_i   (pfd_stb_i),
      .fcw_i       (fcw_i),
      .cfg_i       (cfg_i),
      .seed_load_i (seed_load_i),
      .div_mod_o   (),
      .flag_range_o()
  );

endmodule
