// CORDIC accuracy check

`timescale 1ns / 1ps

module imf_cordic_check;
  import imf_pkg::*;

  localparam int Iterations = 18;
  localparam int Stages = 2 + Iterations;
  localparam int Latency = Stages + 2;
  localparam int TagW = 17;
  localparam int XyW = 23;
  localparam int ZW = 23;
  localparam real Pi = 3.14159265358979323846;
  localparam real TurnLsb = 262144.0;
  localparam real ZTurn = 8388608.0;
  localparam int NumBands = 5;
  localparam real PhaseLimit = 3.0;

  logic                  clk;
  logic                  rst_n;
  logic                  valid_in;
  logic [   SampleW-1:0] i_in;
  logic [   SampleW-1:0] q_in;
  logic [      TagW-1:0] tag_in;
  logic                  valid_out;
  logic [BeatPhaseW-1:0] phase_out;
  logic [      MagW-1:0] mag_out;
  logic [      TagW-1:0] tag_out;

  imf_cordic #(
      .TagW(TagW)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid_in),
      .i_i    (i_in),
      .q_i    (q_in),
      .tag_i  (tag_in),
      .valid_o(valid_out),
      .phase_o(phase_out),
      .mag_o  (mag_out),
      .tag_o  (tag_out)
  );

  initial clk = 1'b0;
  always #1.042 clk = ~clk;

  // Vectors and the floating-point model of each one in flight
  int          vec_i         [int];
  int          vec_q         [int];
  real         model_x       [int];
  real         model_y       [int];
  real         model_z       [int];
  int          hw_y_sign     [int];
  int unsigned errors;
  int unsigned stage_checks;
  int unsigned outputs_seen;
  int          num_vectors;
  longint      issue_clock   [int];
  longint      clock_count;

  // Accuracy per magnitude band
  real         band_worst    [  NumBands];
  int          band_count    [  NumBands];
  real         band_low      [  NumBands] = '{512.0, 1024.0, 2048.0, 8192.0, 32768.0};
  real         stage_worst_xy[    Stages];
  real         stage_worst_z [    Stages];
  real         worst_mag;

  // Per-stage bounds of the documented model
  real         bound_xy      [    Stages];
  real         bound_z       [    Stages];
  longint      angle_const   [Iterations];

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, msg);
  endfunction

  function automatic real abs_real(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic int band_of(input real mag);
    int band;
    band = 0;
    for (int b = 0; b < NumBands; b++) if (mag >= band_low[b]) band = b;
    return band;
  endfunction

  // Count the redundant sign bits of a 16-bit word
  function automatic int redundant_signs(input int value);
    logic [15:0] word;
    int count;
    word  = 16'(value);
    count = 0;
    for (int b = 14; b >= 0; b--) begin
      if (word[b] != word[15]) break;
      count++;
    end
    return count;
  endfunction

  function automatic longint sext(input longint value, input int width);
    longint v;
    v = value & ((64'd1 << width) - 1);
    if (v >= (64'd1 << (width - 1))) v -= (64'd1 << width);
    return v;
  endfunction

  // Wrap a difference into -half .. half
  function automatic real wrap(input real value, input real turn);
    real v;
    v = value - turn * $floor(value / turn);
    if (v >= turn / 2.0) v -= turn;
    return v;
  endfunction

  // Build the constants and bounds
  initial begin
    real e;
    real z;
    e = 0.0;
    z = 0.0;
    for (int i = 0; i < Iterations; i++) begin
      real exact;
      exact = $atan(2.0 ** (-i)) * ZTurn / (2.0 * Pi);
      angle_const[i] = longint'($floor(exact + 0.5));
      if (i > 0) e = e * (1.0 + 2.0 ** (-i)) + (1.0 - 2.0 ** (-i));
      z += ((angle_const[i] > exact) ? (angle_const[i] - exact) : (exact - angle_const[i]));
      bound_xy[2+i] = e + 1.0e-6;
      bound_z[2+i]  = z + 1.0e-6;
    end
  end

  // Check each stage of every vector in flight
  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < Stages; s++) begin
        if (u_dut.valid_q[s] === 1'b1) check_stage(s);
      end
    end
  end

  task automatic check_stage(input int s);
    int tag;
    longint x;
    longint y;
    longint z;
    int shift;
    tag = int'(u_dut.tag_q[s]);
    x = sext(longint'(u_dut.x_q[s]), XyW);
    y = sext(longint'(u_dut.y_q[s]), XyW);
    z = longint'(u_dut.z_q[s]);
    shift = int'(u_dut.shift_q[s]);
    if (!vec_i.exists(tag)) begin
      fail($sformatf("stage %0d holds unknown tag %0d", s, tag));
      return;
    end
    stage_checks++;
    if (s == 0) begin
      int vi;
      int vq;
      longint ex;
      longint ey;
      longint ez;
      int el;
      vi = vec_i[tag];
      vq = vec_q[tag];
      if (vi >= 0) begin
        ex = vi;
        ey = vq;
        ez = 0;
      end else if (vq >= 0) begin
        ex = vq;
        ey = -vi;
        ez = 64'd1 << 21;
      end else begin
        ex = -vq;
        ey = vi;
        ez = 3 * (64'd1 << 21);
      end
      el = redundant_signs(vi);
      if (redundant_signs(vq) < el) el = redundant_signs(vq);
      if (el > 6) el = 6;
      if (x != 32 * ex || y != 32 * ey || z != ez || shift != el) begin
        fail($sformatf(
             "stage 0 of (%0d, %0d): (%0d, %0d, %0d, L %0d), expected (%0d, %0d, %0d, L %0d)",
             vi,
             vq,
             x,
             y,
             z,
             shift,
             32 * ex,
             32 * ey,
             ez,
             el
             ));
      end
      model_x[tag]   = real'(x);
      model_y[tag]   = real'(y);
      model_z[tag]   = real'(z);
      hw_y_sign[tag] = (y >= 0) ? 1 : -1;
    end else if (s == 1) begin
      longint ex;
      longint ey;
      ex = longint'(model_x[tag]) <<< shift;
      ey = longint'(model_y[tag]) <<< shift;
      if (x != ex || y != ey || z != longint'(model_z[tag])) begin
        fail($sformatf(
             "stage 1 of tag %0d: (%0d, %0d, %0d), expected (%0d, %0d, %0d)",
             tag,
             x,
             y,
             z,
             ex,
             ey,
             longint'(model_z[tag])
             ));
      end
      model_x[tag]   = real'(x);
      model_y[tag]   = real'(y);
      model_z[tag]   = real'(z) / ZTurn;
      hw_y_sign[tag] = (y >= 0) ? 1 : -1;
    end else begin
      int  it;
      real d;
      real nx;
      real ny;
      real dx;
      real dy;
      real dz;
      it = s - 2;
      d = real'(hw_y_sign[tag]);
      nx = model_x[tag] + d * (2.0 ** (-it)) * model_y[tag];
      ny = model_y[tag] - d * (2.0 ** (-it)) * model_x[tag];
      model_z[tag] = model_z[tag] + d * $atan(2.0 ** (-it)) / (2.0 * Pi);
      model_x[tag] = nx;
      model_y[tag] = ny;
      dx = abs_real(real'(x) - nx);
      dy = abs_real(real'(y) - ny);
      dz = abs_real(wrap(real'(z) - ZTurn * model_z[tag], ZTurn));
      if (dx > stage_worst_xy[s]) stage_worst_xy[s] = dx;
      if (dy > stage_worst_xy[s]) stage_worst_xy[s] = dy;
      if (dz > stage_worst_z[s]) stage_worst_z[s] = dz;
      if (dx > bound_xy[s] || dy > bound_xy[s] || dz > bound_z[s]) begin
        fail($sformatf(
             "stage %0d of (%0d, %0d): x err %.3f, y err %.3f, z err %.3f, bounds %.2f and %.2f",
             s,
             vec_i[tag],
             vec_q[tag],
             dx,
             dy,
             dz,
             bound_xy[s],
             bound_z[s]
             ));
      end
      if (x < 0) fail($sformatf("stage %0d: x negative", s));
      hw_y_sign[tag] = (y >= 0) ? 1 : -1;
      if (s == Stages - 1) begin
        model_x[tag]   = real'(x);
        model_z[tag]   = real'(z);
        hw_y_sign[tag] = shift;
      end
    end
  endtask

  // Check every output against atan2 and the magnitude
  always @(negedge clk) begin
    if (rst_n && valid_out === 1'b1) begin
      int tag;
      real exact;
      real err;
      real mag;
      longint z19;
      longint x19;
      longint p;
      int shift;
      longint exp_phase;
      longint exp_mag;
      int band;
      tag = int'(tag_out);
      outputs_seen++;
      if (!vec_i.exists(tag)) begin
        fail($sformatf("output with unknown tag %0d", tag));
      end else begin
        // The output is sampled high Latency edges after the input, so it
        // shows at the negedge one clock earlier in this count.
        if (clock_count - issue_clock[tag] != Latency - 1) begin
          fail($sformatf("tag %0d left after %0d clocks", tag, clock_count - issue_clock[tag]));
        end

        // Compare with atan2
        exact = $atan2(real'(vec_q[tag]), real'(vec_i[tag])) * TurnLsb / (2.0 * Pi);
        err   = wrap(real'(phase_out) - exact, TurnLsb);
        mag   = $sqrt(real'(vec_i[tag]) ** 2 + real'(vec_q[tag]) ** 2);
        band  = band_of(mag);
        band_count[band]++;
        if (abs_real(err) > band_worst[band]) band_worst[band] = abs_real(err);
        if (abs_real(err) > PhaseLimit) begin
          fail($sformatf(
               "(%0d, %0d) magnitude %.1f: phase %0d, atan2 %.3f, error %.3f LSB",
               vec_i[tag],
               vec_q[tag],
               mag,
               phase_out,
               exact,
               err
               ));
        end
        if (abs_real(real'(mag_out) - mag) > worst_mag) worst_mag = abs_real(real'(mag_out) - mag);
        if (abs_real(real'(mag_out) - mag) >= 1.0) begin
          fail($sformatf(
               "(%0d, %0d): magnitude %0d, exact %.3f", vec_i[tag], vec_q[tag], mag_out, mag));
        end

        // Check the output stages against the last iteration
        z19 = longint'(model_z[tag]);
        x19 = longint'(model_x[tag]);
        shift = hw_y_sign[tag];
        exp_phase = ((z19 + 16) >>> 5) & ((64'd1 << 18) - 1);
        p = ((x19 >>> 2) * 159188) >>> 14;
        exp_mag = (p + (64'd1 << (6 + shift))) >>> (7 + shift);
        if (longint'(phase_out) != exp_phase || longint'(mag_out) != exp_mag) begin
          fail($sformatf(
               "tag %0d: output (%0d, %0d), expected (%0d, %0d) from the last stage",
               tag,
               phase_out,
               mag_out,
               exp_phase,
               exp_mag
               ));
        end
        vec_i.delete(tag);
        vec_q.delete(tag);
        model_x.delete(tag);
        model_y.delete(tag);
        model_z.delete(tag);
        hw_y_sign.delete(tag);
        issue_clock.delete(tag);
      end
    end
  end

  always @(posedge clk) clock_count++;

  // Draw a vector of magnitude in [low, high) at a random angle
  task automatic draw_vector(input real low, input real high, output int vi, output int vq);
    real mag;
    real angle;
    real r;
    do begin
      mag = low * ((high / low) ** (real'($urandom) / 4294967296.0));
      angle = 2.0 * Pi * real'($urandom) / 4294967296.0;
      vi = int'($floor(mag * $cos(angle) + 0.5));
      vq = int'($floor(mag * $sin(angle) + 0.5));
      if (vi > 32767) vi = 32767;
      if (vi < -32768) vi = -32768;
      if (vq > 32767) vq = 32767;
      if (vq < -32768) vq = -32768;
      r = $sqrt(real'(vi) ** 2 + real'(vq) ** 2);
    end while (r <= 512.0);
  endtask

  // Pick the special vectors: axes, diagonals, extremes
  function automatic void special_vector(input int index, output int vi, output int vq);
    int sel;
    int a;
    sel = index % 12;
    a   = 513 + int'($urandom_range(0, 32767 - 513));
    case (sel)
      0: begin
        vi = a;
        vq = 0;
      end
      1: begin
        vi = -a;
        vq = 0;
      end
      2: begin
        vi = 0;
        vq = a;
      end
      3: begin
        vi = 0;
        vq = -a;
      end
      4: begin
        vi = a;
        vq = a;
      end
      5: begin
        vi = -a;
        vq = a;
      end
      6: begin
        vi = -a;
        vq = -a;
      end
      7: begin
        vi = a;
        vq = -a;
      end
      8: begin
        vi = -32768;
        vq = int'($urandom_range(0, 65535)) - 32768;
      end
      9: begin
        vi = int'($urandom_range(0, 65535)) - 32768;
        vq = -32768;
      end
      10: begin
        vi = -a;
        vq = -1 + int'($urandom_range(0, 2));
      end
      default: begin
        vi = -1 + int'($urandom_range(0, 2));
        vq = -a;
      end
    endcase
  endfunction

  // Hold the CORDIC in reset unless this check is the selected test
  initial begin
    rst_n = 1'b0;
    valid_in = 1'b0;
    if ($test$plusargs("TEST=cordic")) run_check();
  end

  task automatic run_check();
    int  vi;
    int  vq;
    int  slot;
    real pick;
    errors = 0;
    stage_checks = 0;
    outputs_seen = 0;
    clock_count = 0;
    worst_mag = 0.0;
    foreach (band_worst[b]) begin
      band_worst[b] = 0.0;
      band_count[b] = 0;
    end
    foreach (stage_worst_xy[s]) begin
      stage_worst_xy[s] = 0.0;
      stage_worst_z[s]  = 0.0;
    end
    if (!$value$plusargs("VECTORS=%d", num_vectors)) num_vectors = 100_000;
    rst_n = 1'b0;
    valid_in = 1'b0;
    i_in = '0;
    q_in = '0;
    tag_in = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("cordic: %0d vectors above magnitude 512", num_vectors);

    // Feed one vector per clock, with idle clocks now and then
    for (int n = 0; n < num_vectors; n++) begin
      slot = n % (1 << TagW);
      pick = real'($urandom) / 4294967296.0;
      if (n % 10 == 9) special_vector(n / 10, vi, vq);
      else if (pick < 0.45) draw_vector(512.0, 2048.0, vi, vq);
      else if (pick < 0.65) draw_vector(2048.0, 8192.0, vi, vq);
      else draw_vector(8192.0, 46341.0, vi, vq);
      if (vec_i.exists(slot)) fail("tag reused while in flight");
      vec_i[slot] = vi;
      vec_q[slot] = vq;
      issue_clock[slot] = clock_count + 1;
      valid_in = 1'b1;
      i_in = 16'(vi);
      q_in = 16'(vq);
      tag_in = TagW'(slot);
      @(negedge clk);
      valid_in = 1'b0;
      if ($urandom_range(0, 7) == 0) @(negedge clk);
      if (n % 20000 == 19999)
        $display("cordic: %0d vectors sent, %0d checked", n + 1, outputs_seen);
    end
    valid_in = 1'b0;
    repeat (Latency + 4) @(negedge clk);

    // Report
    if (outputs_seen != num_vectors)
      fail($sformatf("%0d outputs for %0d vectors", outputs_seen, num_vectors));
    for (int b = 0; b < NumBands; b++) begin
      $display("cordic: magnitude %6.0f and up: %6d vectors, worst phase error %.3f LSB",
               band_low[b], band_count[b], band_worst[b]);
    end
    for (int s = 2; s < Stages; s++) begin
      $display("cordic: stage %2d worst x/y error %.3f of %.2f, z error %.3f of %.2f LSB", s,
               stage_worst_xy[s], bound_xy[s], stage_worst_z[s], bound_z[s]);
    end
    $display("cordic: %0d stage checks, worst magnitude error %.3f LSB", stage_checks, worst_mag);
    if (errors == 0) begin
      $display("TEST cordic PASSED");
    end else begin
      $display("TEST cordic FAILED (%0d errors)", errors);
      $fatal(1, "cordic bench failed");
    end
    $finish;
  endtask

endmodule
