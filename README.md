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
| `make formal` | proofs of the properties in `formal/`, bounded or by induction |
| `make mutants` | the mutant table in `dv/mutants/`, each fault run against its test |
| `make synth` | synthesis of the full design |
| `make equiv` | proves the synthesized netlist equal to the RTL |
| `make gatesim` | runs `recipe` on the synthesized netlist and checks that every control output is known after reset |
| `make pnr` | place and route |

Builds go to `build/`. Set `BUILD` to use another folder and `JOBS` to
limit parallel simulations.

The C register header `sw/imf_regs.h` is generated from `rtl/imf_pkg.sv`
by `make regs-h`, and `make test` checks that it is current.

## Measured results

Each figure names the make target that measured it on this design.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Sync to first chirp | 12 PFD cycles, zero variance over 1,000 frames | 12 cycles on all 1,000 frames, variance 0, sync on each of the three clocks of a PFD cycle | `test` (`sync_latency`) |
| rms RF error over the ADC window, recipe | below 100 kHz within 32 chirps, from over 2 MHz | 7,956.6 kHz uncorrected, 53.5 kHz at chirp 31, blocks of 8 chirps stay at 52.8 to 53.9 kHz over 9 updates | `test` (`cal_linearity`, `cal_linearity_hold`) |
| CORDIC phase error | at most 3 LSB over 100,000 vectors above 1/64 of full scale | worst 1.05 LSB | `test` (`unit/mon/cordic`) |
| MASH noise slope | 60 dB/decade within 3 dB, f_pfd/2000 to f_pfd/20 | 60.17 dB/decade, worst deviation 0.86 dB | `test` (`unit/mash/mash`) |
| Line coverage of `rtl/` | 90% | 98.5%, every cover point of `rtl/` hit | `coverage` |
| Branch coverage of `rtl/` | 90% | 98.3% | `coverage` |
| Mutants | 30 killed, at most 2 waived | 28 killed, 2 proved equivalent | `mutants` |
| Clock at the slow corner | 480 MHz (2,083 ps) | met by the layout estimate with 24 ps to spare, -108 ps before buffering | `synth` |
| Cells | | 57,419 cells, 14,437 registers, 7 RAM macros | `synth` |
| Netlist equal to RTL | proved | proved from reset | `equiv` |
| Netlist runs a test, leaves reset known | pass | `recipe` passes, every control output known after reset | `gatesim` |

The full design has not been placed and routed yet. `doc/known_issues.rst`
lists what is open.

## Tools

Everything that names a particular tool, its commands and options, is in
`tools/`.
