// Bench helpers

typedef struct {
  bit [30:0] start;
  bit [31:0] slope;
  bit [15:0] idle;
  bit [15:0] ramp;
  bit [15:0] ret;
  bit [31:0] ret_step;
  bit [15:0] adc_start;
  bit [15:0] adc_len;
  bit [15:0] tx_mask;
  bit pd_en;
  bit [31:0] pd_step;
} tb_profile_t;

localparam bit [30:0] RecipeStart = {7'd118, 24'hC00000};
localparam bit [31:0] RecipeSlope = 32'h0026_6666;

// Waiting
task automatic wait_clk(int unsigned n);
  repeat (n) @(negedge clk);
endtask

task automatic wait_pfd(int unsigned n);
  longint unsigned target;
  target = pfd_count + n;
  while (pfd_count < target) @(negedge clk);
endtask

// Wait until the model sees no frame busy in the output timeline
task automatic wait_frames_done(longint unsigned max_pfd);
  longint unsigned limit;
  limit = pfd_count + max_pfd;
  while ((model.out_busy(current_cycle) || model.frame_pending) && pfd_count < limit) wait_pfd(1);
  if (pfd_count >= limit) tb_error($sformatf("frame still busy after %0d PFD cycles", max_pfd));
  wait_pfd(2);
endtask

// Raise sync_i so the DUT first sees it at the chosen edge of a PFD cycle
task automatic sync_edge(int unsigned edge_in_cycle);
  if (sync_pin) begin
    sync_pin = 1'b0;
    @(negedge clk);
  end
  @(negedge clk);
  while (stb_phase != edge_in_cycle % ClocksPerPfd) @(negedge clk);
  sync_pin = 1'b1;
  last_sync_pfd = (edge_in_cycle % ClocksPerPfd == 0) ? longint'(pfd_count) :
      longint'(pfd_count) - 1;
  repeat (4) @(negedge clk);
  sync_pin = 1'b0;
endtask

// Reset the DUT and the bench timeline
task automatic reset_assert();
  rst_n = 1'b0;
endtask

task automatic reset_release();
  model.reset();
  apb_fire = 1'b0;
  clk_count = 0;
  pfd_count = 0;
  current_cycle = -1;
  rst_n = 1'b1;
endtask

task automatic reset_dut(int unsigned clocks);
  @(negedge clk);
  #1;
  reset_assert();
  psel = 1'b0;
  penable = 1'b0;
  repeat (clocks) @(negedge clk);
  reset_release();
endtask

// Profile and table programming
task automatic write_profile(int unsigned p, tb_profile_t prof);
  logic [ApbAddrW-1:0] base;
  base = WinProfShadow + ApbAddrW'(p * ProfStride);
  apb_write(base + ProfStart, {1'b0, prof.start});
  apb_write(base + ProfSlope, prof.slope);
  apb_write(base + ProfTiming, {prof.ramp, prof.idle});
  apb_write(base + ProfReturn, {16'd0, prof.ret});
  apb_write(base + ProfRetStep, prof.ret_step);
  apb_write(base + ProfAdc, {prof.adc_len, prof.adc_start});
  apb_write(base + ProfTx, {15'd0, prof.pd_en, prof.tx_mask});
  apb_write(base + ProfPdStep, prof.pd_step);
endtask

// Word 1 of a chirp entry with its transmitter select
function automatic bit [31:0] chirp_word1(bit [ProfileW-1:0] profile, bit sel_en = 1'b0,
                                          bit [TxIdxW-1:0] sel = '0);
  return 32'(profile) | 32'(sel) << ChirpTxSelLsb | 32'(sel_en) << ChirpTxSelEnBit;
endfunction

task automatic write_chirp(int unsigned j, bit [15:0] offset, bit [7:0] jitter, bit [7:0] pcode,
                           bit [2:0] profile, bit sel_en = 1'b0, bit [TxIdxW-1:0] sel = '0);
  logic [ApbAddrW-1:0] base;
  base = WinChirp + ApbAddrW'(j * ChirpStride);
  apb_write(base, {pcode, jitter, offset});
  apb_write(base + 4, chirp_word1(profile, sel_en, sel));
endtask

task automatic write_pcode(int unsigned j, bit [PcodeW-1:0] words);
  logic [ApbAddrW-1:0] base;
  base = WinPcode + ApbAddrW'(j * PcodeStride);
  for (int w = 0; w < 4; w++) apb_write(base + ApbAddrW'(4 * w), words[32*w+:32]);
endtask

task automatic write_frame(int unsigned first, int unsigned last, int unsigned loops,
                           int unsigned count);
  apb_write(RegFrameRange, {16'd0, 8'(last), 8'(first)});
  apb_write(RegFrameLoops, {16'd0, 16'(loops)});
  apb_write(RegFrameCount, {16'd0, 16'(count)});
endtask

// Rewrite the entries in use into the shadow tables, which a commit has swapped
task automatic rewrite_tables();
  bit active;
  active = model.table_active;
  for (int j = 0; j < NumChirps; j++)
    if (model.chirp_known[active][j] &&
        (!model.chirp_known[!active][j] || model.chirp_ram[!active][j] != model.chirp_ram[active][j])) begin
      apb_write(WinChirp + ApbAddrW'(j * ChirpStride), model.chirp_ram[active][j][31:0]);
      apb_write(WinChirp + ApbAddrW'(j * ChirpStride + 4), model.chirp_ram[active][j][63:32]);
    end
  for (int j = 0; j < NumPcodes; j++)
    if (model.pcode_known[active][j] &&
        (!model.pcode_known[!active][j] || model.pcode_ram[!active][j] != model.pcode_ram[active][j]))
      write_pcode(j, model.pcode_ram[active][j]);
endtask

// Commit and wait for it to apply
task automatic commit(bit with_arm = 1'b0);
  logic [31:0] ctrl;
  int unsigned polls;
  apb_write(RegCtrl, {29'd0, 1'b1, model.sync_src, with_arm | model.arm});
  polls = 0;
  do begin
    apb_read(RegCtrl, ctrl);
    polls++;
  end while (ctrl[2] && polls < 20000);
  if (ctrl[2]) tb_error("commit still pending after 20,000 polls");
endtask

task automatic arm(bit sync_src = 1'b0);
  apb_write(RegCtrl, {30'd0, sync_src, 1'b1});
endtask

task automatic disarm();
  apb_write(RegCtrl, {30'd0, model.sync_src, 1'b0});
endtask

// Recipe values
function automatic tb_profile_t recipe_profile();
  tb_profile_t prof;
  prof.start = RecipeStart;
  prof.slope = RecipeSlope;
  prof.idle = 16'd800;
  prof.ramp = 16'd6400;
  prof.ret = 16'd160;
  prof.ret_step = 32'd0;
  prof.adc_start = 16'd320;
  prof.adc_len = 16'd5760;
  prof.tx_mask = 16'h0001;
  prof.pd_en = 1'b0;
  prof.pd_step = pd_step_for(16'd6400);
  return prof;
endfunction

function automatic bit [31:0] pd_step_for(bit [15:0] ramp);
  longint unsigned len;
  len = (ramp < MinRamp) ? MinRamp : ramp;
  return 32'((longint'(255) << 24) / len);
endfunction

// Return step that reaches the next start within the return
function automatic bit [31:0] ret_step_for(tb_profile_t prof);
  longint span;
  longint len;
  len  = (prof.ret < MinReturn) ? MinReturn : prof.ret;
  span = longint'($signed(prof.slope)) * ((prof.ramp < MinRamp) ? MinRamp : prof.ramp);
  if (span < 0) span = -span;
  return 32'(span / (len - 1) + 1);
endfunction

task automatic program_recipe(int unsigned loops = 1, int unsigned count = 1);
  tb_profile_t prof;
  prof = recipe_profile();
  prof.ret_step = ret_step_for(prof);
  write_profile(0, prof);
  write_chirp(0, 16'd0, 8'd0, 8'd0, 3'd0);
  write_pcode(0, '0);
  write_frame(0, 0, loops, count);
  apb_write(RegCalAdvance, 32'd0);
  commit();
endtask

// Short profile for long runs
function automatic tb_profile_t short_profile();
  tb_profile_t prof;
  prof = recipe_profile();
  prof.idle = 16'(MinIdle);
  prof.ramp = 16'(MinRamp);
  prof.ret = 16'(MinReturn);
  prof.slope = 32'h0100_0000;
  prof.adc_start = 16'd8;
  prof.adc_len = 16'd40;
  prof.pd_step = pd_step_for(prof.ramp);
  prof.ret_step = ret_step_for(prof);
  return prof;
endfunction

// Compare flags with the model when nothing runs
task automatic check_flags(string where);
  logic [31:0] value;
  logic [ 7:0] mask;
  mask = 8'hFF;
  if (!model.cal_settled()) mask[7:4] = 4'b0100;
  if (model.mon.flag_near(model.now_clk, MonFlagSlack)) mask[6] = 1'b0;
  apb_read(RegFlags, value);
  $display("  flags at %s: 0x%0h, model 0x%0h", where, value[7:0], model.flags);
  if (((value[7:0] ^ model.flags) & mask) != 0)
    tb_error($sformatf("FLAGS at %s: seen 0x%0h expected 0x%0h", where, value[7:0], model.flags));
endtask

task automatic clear_flags();
  apb_write(RegFlags, 32'hFF);
endtask
