// MASH reference model

// Runs the modulator recurrence one lead cycle at a time, with the LFSR
// dither and the modulus clamp, and checks its own invariant.
class imf_mash_ref;

  localparam longint unsigned FracMod = 64'd1 << 24;

  int unsigned acc1;
  int unsigned acc2;
  int unsigned acc3;
  bit          carry2_prev;
  bit          carry3_prev;
  bit          carry3_prev2;
  bit          dither_prev;
  logic [22:0] lfsr;
  longint      acc3_hist[3];
  int unsigned self_errors;

  // Results of the latest lead cycle
  longint unsigned u;
  int              n_int;
  int              y;
  int              modulus;
  bit              clamped;
  bit              dither;

  function new();
    reset();
  endfunction

  function void reset();
    acc1 = 0;
    acc2 = 0;
    acc3 = 0;
    carry2_prev = 0;
    carry3_prev = 0;
    carry3_prev2 = 0;
    dither_prev = 0;
    lfsr = imf_pkg::SeedReset;
    foreach (acc3_hist[i]) acc3_hist[i] = 0;
    self_errors = 0;
  endfunction

  // Step one lead cycle
  function void step(input longint unsigned fcw, input bit dither_en, input bit seed_load,
                     input logic [22:0] seed, input int mod_min, input int mod_max);
    int unsigned frac;
    longint unsigned sum;
    bit carry1;
    bit carry2;
    bit carry3;
    int raw;
    longint lhs;
    longint rhs;

    // Take the LFSR state of this cycle and step it
    if (seed_load) lfsr = seed;
    dither = dither_en & lfsr[0];
    lfsr = {lfsr[21:0], lfsr[22] ^ lfsr[17]};

    // Split the input word
    u = (fcw >> 8) & ((64'd1 << 31) - 1);
    n_int = int'(u >> 24);
    frac = int'(u % FracMod);

    // Run the three accumulators
    sum = longint'(acc1) + frac;
    carry1 = sum >= FracMod;
    acc1 = int'(sum % FracMod);
    sum = longint'(acc2) + acc1 + dither;
    carry2 = sum >= FracMod;
    acc2 = int'(sum % FracMod);
    sum = longint'(acc3) + acc2;
    carry3 = sum >= FracMod;
    acc3 = int'(sum % FracMod);

    // Cancel the noise and clamp
    y = int'(carry1) + int'(carry2) - int'(carry2_prev) + int'(carry3) - 2 * int'(carry3_prev)
        + int'(carry3_prev2);
    raw = n_int + y;
    clamped = (raw < mod_min) || (raw > mod_max);
    modulus = raw;
    if (modulus < mod_min) modulus = mod_min;
    if (modulus > mod_max) modulus = mod_max;

    // Check the invariant and the output range of the model itself
    lhs = longint'(raw) * longint'(FracMod);
    rhs = longint'(u) + dither - dither_prev
        - (longint'(acc3) - 3 * acc3_hist[0] + 3 * acc3_hist[1] - acc3_hist[2]);
    if (lhs != rhs || y < -3 || y > 4) self_errors++;

    // Shift the histories
    carry2_prev = carry2;
    carry3_prev2 = carry3_prev;
    carry3_prev = carry3;
    dither_prev = dither;
    acc3_hist[2] = acc3_hist[1];
    acc3_hist[1] = acc3_hist[0];
    acc3_hist[0] = acc3;
  endfunction

  // Second difference of a3 at the newest cycle, the end term of the sum
  function longint end_term();
    return longint'(acc3_hist[0]) - 2 * acc3_hist[1] + acc3_hist[2];
  endfunction

endclass
