# Imphal-FMCW

Imphal-FMCW is a chirp synthesizer controller for a 76 to 81 GHz imaging
radar. It turns eight chirp profiles and a 256-entry chirp table into a
modulus stream for the multi-modulus divider of a 19.0 to 20.25 GHz PLL
through a pipelined MASH 1-1-1 modulator with a 24-bit fraction. It places
every transmit and receive event on its PFD cycle, drives phase codes for 16
transmitters, and learns a 256-point predistortion table per profile in
closed loop from a delay-line beat signal. The RTL is SystemVerilog for
ASAP7 at 480 MHz, with a 32-bit APB4 register port.

## Block diagram

```
            APB4                                   sync_i
              |                                       |
       +------v------+   profiles, tables      +------v------+
       |  imf_regs   |------------------------>|   imf_seq   |
       | (registers, |<----- table fetch ------|  (frames,   |
       |  tables)    |                         |   chirps)   |
       +------+------+                         +--+-------+--+
              |                   event record    |       |
              |                 +-----------------+       |
              |                 |                         v
              |          +------v------+           +------+------+
              |          |   imf_evt   |           |  imf_ramp   |
              |          | (D-cycle    |           |  (39-bit    |
              |          |  delay)     |           |   FCW)      |
              |          +------+------+           +------+------+
              |                 |                         |
              |   chirp_start_o, tx_en_o,          +------v------+
              |   adc_valid_o, tx_phase_o          |   imf_pd    |<----+
              |                 |                  | (predistort,|     |
              |                 |                  |  banks)     |     |
              |                 |                  +------+------+     |
              |                 |                         |            |
              |                 |                  +------v------+     |
              |                 |                  |  imf_mash   |     |
              |                 |                  | (MASH 1-1-1)|     |
              |                 |                  +------+------+     |
              |                 |                         |            |
              |                 |                     div_mod_o        |
              |                 v                                      |
  mon_i/q --> +-----------------+------+       +-------------+         |
              |  imf_mon (CORDIC,      |------>|   imf_cal   |---------+
              |  slope error)          |       |  (learning) |
              +------------------------+       +-------------+
```

## Features

- Eight chirp profiles with start, slope, idle, ramp and return lengths,
  ADC window, TX mask and predistortion step, double-buffered with a commit
  between frames
- A 256-entry chirp table with per-chirp start offset, idle jitter and
  phase-code index, looped up to 65,535 times per frame
- Up-chirps, down-chirps and CW, with an exact end value and no drift
- Sync from a pin or a register write with a fixed latency of 12 PFD cycles
- MASH 1-1-1 with LFSR dither and modulus limits
- Two banks of a 256-point predistortion table per profile, with linear
  interpolation and a loop-delay advance
- Closed-loop calibration from a CORDIC linearity monitor, with rms,
  convergence and divergence reporting
- Phase codes for 16 transmitters, changed at each chirp start

## Build and test

You need the simulator, the synthesis tool, Verilator 5.052, slang, Verible
and SymbiYosys on `PATH`. `tools/README.rst` names the tools and versions
and gives the command behind each target. Run the CI checks with:

```
make ci
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and ASAP7 builds, and the format check |
| `make elab` | reads the whole design and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | unit and top-level tests on fixed seeds, and the register header check |
| `make coverage` | line and branch coverage of `rtl/` from the tests, against 90% |
| `make formal` | bounded proofs of the properties in `formal/` |
| `make mutants` | the mutant table in `dv/mutants/`, each fault run against its test |
| `make synth` | synthesis of the full design |
| `make pnr` | place and route |

Builds go to `build/`. Set `BUILD` to use another folder and `JOBS` to
limit parallel simulations.

The C register header `sw/imf_regs.h` is generated from `rtl/imf_pkg.sv`
by `make regs-h`, and `make test` checks that it is current.

## Measured results

| Figure | Target | Result | Target of make |
|---|---|---|---|
| Line coverage of `rtl/` | 90% | not yet measured | `coverage` |
| Branch coverage of `rtl/` | 90% | not yet measured | `coverage` |
| Mutants killed | 30 of 30, at most 2 waived | not yet measured | `mutants` |
| CORDIC phase error | at most 3 LSB | not yet measured | `test` |
| MASH noise slope | 60 dB/decade within 3 dB | not yet measured | `test` |
| Sync to first chirp | 12 PFD cycles, zero variance over 1,000 frames | not yet measured | `test` |
| rms RF error after 32 chirps | below 100 kHz | not yet measured | `test` |
| Clock at the slow corner | 480 MHz | not yet measured | `synth` |
| Cell area | | not yet measured | `synth` |

## Tools

Everything that names a particular tool, its commands and options, is in
`tools/`.
