# Imphal-FMCW

Version 1.1

Imphal-FMCW holds two blocks for a 76 to 81 GHz imaging radar, in
SystemVerilog for ASAP7 at 480 MHz, each with its own 32-bit APB4 register
port.

The chirp synthesizer controller (`imf_top`) turns eight chirp profiles and a
256-entry chirp table into a modulus stream for the multi-modulus divider of a
19.0 to 20.25 GHz PLL through a pipelined MASH 1-1-1 modulator with a 24-bit
fraction. It places every transmit and receive event on its PFD cycle, drives
phase codes for 16 transmitters, and learns a 256-point predistortion table
per profile in closed loop from a delay-line beat signal.

The interference detection and repair block (`imf_ifm_top`) takes the 16
receive ADC streams, finds the samples that another radar's chirp has
corrupted, and zeroes them behind a raised-cosine taper before the range FFT
sees them, with a fixed latency of 64 sets plus 24 clocks.

## Chirp synthesizer controller

### Block diagram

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

### Features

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

## Interference detection and repair

### Block diagram

```
  rx_valid_i, rx_first_i, rx_last_i, rx_data_i (16 streams x 16 bits)
             |
      +------v-------+   write, read    +----------------+
      | imf_ifm_ctrl |----------------->|   delay line   |
      | (windows,    |                  |  64 x 256 RAM  |
      |  drain chain,|                  +-------+--------+
      |  queue)      |                          |
      +--+--------+--+                          | word
   beats |        | output requests             |
  +------v-------+ |                            |
  |imf_ifm_detect| |                            |
  | (2 lanes,    | |                            |
  |  levels)     | |                            |
  +------+-------+ |                            |
   flags |         |                            |
  +------v---------v-+    mask, distance        |
  |  imf_ifm_mask    |-----------------------+  |
  | (vote, guard,    |                       |  |
  |  distance)       |                       |  |
  +------+-----------+                       |  |
         | mask                              |  |
  +------v-------+                    +------v--v-----------+
  | imf_ifm_stat |------------------->|   imf_ifm_repair    |--> out_valid_o,
  | (counts,     |      summary       | (taper, multiply,   |    out_first_o,
  |  snapshot)   |                    |  output register)   |    out_last_o,
  +------+-------+                    +---------------------+    out_data_o,
         | snapshot, counters                                    out_mask_o,
  +------v-------+                                               summary bits
  | imf_ifm_regs |<-- APB4
  | (settings,   |--> irq_o
  |  flags)      |
  +--------------+
```

### Features

- 16 receive streams of 16-bit samples, one set every 8 clocks at most
  (60 Msps at 480 MHz) and one every 12 in normal use, with no backpressure
- Detection per stream from the first difference against an adaptive
  reference level, a floor and a clip level
- Per-stream and joint masks (a vote of J of the 16 streams), widened by 0
  to 31 sets before and after
- Zeroing inside the mask and a raised-cosine taper of 0 to 32 sets beside
  it, or the samples passed unchanged, always with the same latency
- A fixed delay of 64 sets plus 24 clocks, one drain chain for every window
  and a queue of 4 closed windows, so back-to-back windows keep their order
- Per-window masked counts, an interfered and an unrepairable summary with
  the last set, a status snapshot with a sequence number, saturating window
  counters, sticky flags and an interrupt
- Every setting taken per window at its first set

## Build and test

You need the simulator, the synthesis tool, the router, the equivalence
checker, Verilator 5.052, slang, Verible and SymbiYosys on `PATH`, and the
OpenROAD flow scripts with the ASAP7 platform in `$FLOW_HOME` for layout.
`tools/README.rst` names the tools and versions and gives the command behind
each target. Run the CI checks with:

```
make ci
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and ASAP7 builds, and the format check |
| `make elab` | reads the whole design and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | unit and top-level tests on fixed seeds, and the register header check |
| `make coverage` | line and branch coverage of `rtl/` from the top-level tests, against 90%, every cover point and every covergroup bin |
| `make formal` | proofs of the properties in `formal/`, each also run as an assertion in every simulation |
| `make mutants` | the mutant table in `dv/mutants/`, each fault run against its test |
| `make synth` | synthesis of the full design at the slow corner |
| `make equiv` | proves the synthesized netlist equal to the RTL |
| `make gatesim` | runs `recipe` on the synthesized netlist and checks that every control output is known after reset |
| `make pnr` | synthesis, then layout of the whole design at both corners, its figures, and the proof that the routed netlist equals the RTL |
| `make gatesim-routed` | the `gatesim` runs on the routed netlist |

`make ci` runs lint, elab, formal, mutants, coverage and test. Builds go to
`build/`. Set `BUILD` to use another folder and `JOBS` to limit parallel
simulations.

The design is laid out whole rather than unit by unit, because the router
completes all of it (about 61,000 cells after synthesis, 7 RAM macros) in
about 9 minutes. `make pnr PNR_TOP=<unit>` lays out a single unit from the
same `syn/config.mk` and `syn/imf.sdc`.

The C register header `sw/imf_regs.h` is generated from `rtl/imf_pkg.sv`
by `make regs-h`, and `make test` checks that it is current.

## Measured results

Each figure names the make target that measured it on this design.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Sync to first chirp | 12 PFD cycles, zero variance over 1,000 frames | 12 cycles on all 1,000 frames, variance 0, sync on each of the three clocks of a PFD cycle | `test` (`sync_latency`) |
| rms RF error over the ADC window, recipe plant | below 100 kHz within 32 chirps, from over 2 MHz | 7,956.6 kHz uncorrected, 53.5 kHz at chirp 31, blocks of 8 chirps stay at 52.6 to 53.9 kHz over 8 updates | `test` (`cal_linearity`, `cal_linearity_hold`) |
| rms RF error, plant with an integrating loop filter | below 100 kHz within 32 chirps, from over 2 MHz | missed: 1,957.9 kHz uncorrected, 1,946.1 kHz at chirp 31 (see `doc/known_issues.rst`) | `test` (`cal_linearity_type2`) |
| CORDIC phase error | at most 3 LSB over 100,000 vectors above 1/64 of full scale | worst 1.05 LSB | `test` (`unit/mon/cordic`) |
| MASH noise slope | 60 dB/decade within 3 dB, f_pfd/2000 to f_pfd/20 | 60.17 dB/decade, worst deviation 0.86 dB | `test` (`unit/mash/mash`) |
| Modulus and FCW against the model | bit-exact on every PFD cycle | bit-exact in every top-level test, calibration runs included, and in 11 seeds of 128 random frames each | `test` |
| Line coverage of `rtl/` | 90% | 99.0% (1,270 of 1,283) | `coverage` |
| Branch coverage of `rtl/` | 90% | 99.8% (629 of 630) | `coverage` |
| Cover points | every cover point of `rtl/` and every covergroup bin of the test plan | 2 of 2 in `rtl/`, 142 of 142 covergroup bins | `coverage` |
| Mutants | 30, at most 2 not killed | 29 killed, 1 proved equivalent | `mutants` |
| Proofs | the properties in `formal/` | 7 of 7 proved: 6 by k-induction, the APB handshake to a bound of 16 clocks | `formal` |
| Worst slack before buffering, slow corner | no negative slack at 2,083 ps | +69.1 ps (`imf_cal` mean divider), +16.9 ps with `SYNTH_EFFORT=high` (the same divider), the CORDIC stages +223.4 ps and +255.8 ps | `synth` |
| Worst slack of each unit, slow corner, before buffering | | `imf_cal` +61.6 ps, `imf_ramp` +172.6 ps, `imf_regs` +193.4 ps, `imf_pd`, `imf_seq`, `imf_mash` and `imf_evt` above +247.6 ps, `imf_mon` +277.4 ps | `synth-units` |
| Cells after synthesis | | 64,110 cells, 16,157 registers, 7 RAM macros | `synth` |
| Netlist equal to RTL | proved | proved from reset, 54 s | `equiv` |
| Netlist runs a test, leaves reset known | pass | `recipe` passes, every control output known after reset | `gatesim` |
| Layout, whole design | every net routed, no DRC violation | 75,907 cells with buffers, 22,675 um2, utilization 41.6%, every net routed, 0 router DRC violations | `pnr` |
| Setup and hold after layout, 480 MHz | no negative slack at either corner | slow corner: setup +293.4 ps, hold +53.4 ps; fast corner: setup +936.4 ps, hold +14.6 ps | `pnr` |
| Routed netlist equal to RTL | proved | proved from reset, 77 s | `pnr` |

`doc/known_issues.rst` lists the missed target and the checks that hold in
part. `doc/design_review.rst` names the test or run for every review finding.

## Tools

Everything that names a particular tool, its commands and options, is in
`tools/`.
