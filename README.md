# Imphal-FMCW

Version 1.2.2

Imphal-FMCW holds three blocks for a 76 to 81 GHz imaging radar, in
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

The cascade phase-calibration engine (`imf_cpc_top`) measures the phase of
each of the 256 virtual channels of a cascade of four transceivers on a known
reflection, splits it into one phase per transmitter and one per receiver,
filters these over runs and puts out an 8-bit code per transmitter, which the
chirp controller adds to its phase words from the next frame on, and an
18-bit phase per receiver for the range processing.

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
- Phase codes for 16 transmitters, changed at each chirp start, with a
  correction code per transmitter sampled at each frame's first chirp and a
  frame strobe for the cascade engine
- A per-chirp transmitter select, so that one profile gives 16
  single-transmitter chirps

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

## Cascade phase calibration

### Block diagram

```
  rx_valid_i, rx_first_i, rx_last_i, rx_data_i (16 receivers x 16 bits),
  rx_tx_i, rx_frame_i                              frame_start_i
             |                                           |
      +------v-------+  measured sets   +-------------+  |
      | imf_cpc_ctrl |----------------->| imf_cpc_corr|  |
      | (takes, tags,|                  | (NCO, Hann, |  |
      |  runs, frame |                  |  2 lanes of |  |
      |  record)     |                  |  complex MAC|  |
      +--+-------+---+                  |  flush)     |  |
         |       | solve start          +------+------+  |
         |       |                       matrix| RAM     |
         |       |                      256 x 128        |
         |  +----v----------------+            |         |
         |  |   imf_cpc_solve     |<-----------+         |
         |  | (normalize, CORDIC, |  closing sums        |
         |  |  means, residuals,  |                      |
         |  |  motion, faults)    |  phase RAM 256 x 64  |
         |  +----------+----------+                      |
         |             | result                          |
         |  +----------v----------+                      |
         |  |   imf_cpc_track     |<---------------------+
         |  | (acquire, guard,    |--> tx_offset_o, rx_phase_o,
         |  |  filter, banks)     |    corr_update_o
         |  +----------+----------+
  +------v-------------v-+
  |    imf_cpc_regs      |<-- APB4
  | (settings, results,  |--> irq_o
  |  flags, tables)      |
  +----------------------+
```

### Features

- 16 receive streams of 16-bit samples tagged with the window's transmitter
  enables and a frame mark, one set every 8 clocks at most, with no
  backpressure
- Runs of one frame, single or continuous, with every setting and the
  frame's transmitter codes taken at the run's start
- An NCO with a quarter-wave cosine table and an optional Hann window, two
  lanes of complex multiply-accumulate into 48-bit sums, and a 256-channel
  matrix in RAM
- Windows dropped whole on an overrun before their last measured set
- Phase and magnitude of every channel through the chirp controller's
  CORDIC, a reference table per channel, receiver and transmitter phases by
  pivot means, residual and motion checks, and faults per transmitter,
  receiver and transceiver
- Acquisition, a step guard with a reload after repeated rejections, and a
  filter per transmitter and receiver
- Corrections that change only on the clock after a frame start: an 8-bit
  code per transmitter for the chirp controller and an 18-bit phase per
  receiver for the range processing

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
| `make lint` | Verilator `-Wall` and slang on the simulation and ASAP7 builds of the three tops, and the format check |
| `make elab` | reads the three tops and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | unit benches, the top-level tests of the three blocks and the two joint benches on fixed seeds in the simulator, and the checks of the three register headers and the generated tables |
| `make coverage` | line and branch coverage of each block's RTL from its top-level tests in Verilator, against 90%, every cover point and every covergroup bin |
| `make formal` | proofs of the properties in `formal/`, each also run as an assertion in every simulation |
| `make mutants` | the mutant table in `dv/mutants/`, each fault run against its test |
| `make synth` | synthesis of a whole block at the slow corner |
| `make equiv` | proves the synthesized netlist equal to the RTL |
| `make gatesim` | runs a top-level test on the synthesized netlist and checks that every control output is known after reset |
| `make pnr` | synthesis, then layout of a whole block at both corners, its figures, and the proof that the routed netlist equals the RTL |
| `make gatesim-routed` | the `gatesim` runs on the routed netlist |

`make ci` runs the stages coverage of each block, mutants, formal, test, lint
and elab side by side in one make with as many job slots as `nproc` gives,
which counts only the cores the process may use (so `taskset -c 0,1 make ci`
runs on two). Every simulation, proof and C++ compile of every stage takes a
slot, so the stages share the cores without overloading them, and the
longest tests and proofs start first. Each stage prints its lines with its
name in front and keeps its log and times in `build/ci-stages/`. At the end
`make ci` lists each stage with its wall and CPU minutes and prints the
counts of all stages as `ci: N passed, N failed`. Set `CI_JOBS` to change the
number of slots. Builds go to `build/`. Set `BUILD` to use another folder and
`JOBS` to limit parallel simulations of a single target.

The top-level tests of each block run twice in CI, once in the simulator
for `test` and once in the Verilator coverage build for `coverage`. Both runs
judge the test, but only the simulator runs four-state, where an unknown
value on an output fails the bench's checks, and only Verilator counts
coverage, so neither run can stand in for the other. The coverage run of
`loops_max` is shortened to 1,000 loops, which reach the same coverage points
as the 65,535 loops that `test` runs, and the coverage build runs only the
first seed of `random_regress` and none of the engine's scene tests, whose
other runs add no point that the coverage check counts
(`doc/verification.rst`, "How CI runs").

| CI figure | Target | Result | Make target |
|---|---|---|---|
| `.ci/run` on a clean clone, empty `HOME`, 8 cores | 30 minutes | met: 18 minutes 48 s on all 8 cores, 624 passed, 0 failed; the longest stages were `test` (18.8 minutes) and `coverage-cpc` (18.3) | `ci` |
| `.ci/run` held to 2 cores (`taskset -c 0,1`) | 90 minutes, CI's limit is 120 | met on release 1.2: 47 minutes 7 s, 582 passed, 0 failed, sharing the machine with a 6-core run for its first 19 minutes; not measured again on releases 1.2.1 and 1.2.2 | `ci` |

`synth`, `equiv`, `gatesim`, `pnr` and `gatesim-routed` build the chirp
controller, the interference block with `TOP=imf_ifm_top`, or the cascade
engine with `TOP=imf_cpc_top`. Each block is
laid out whole rather than unit by unit, because the router completes the
chirp controller (about 67,000 cells after synthesis, 7 RAM macros), the
interference block (about 33,000 cells, one RAM macro) and the cascade
engine (about 72,000 cells, two RAM macros) in under 10 minutes each on an
idle machine. `make pnr PNR_TOP=<unit>` lays out a single unit from the same
`syn/config.mk` and `syn/imf.sdc`.

The C register headers `sw/imf_regs.h`, `sw/imf_ifm_regs.h` and
`sw/imf_cpc_regs.h` are generated from `rtl/imf_pkg.sv`, `rtl/imf_ifm_pkg.sv`
and `rtl/imf_cpc_pkg.sv` by `make regs-h`, and `make test` checks that they
are current. The cosine and Hann tables of `imf_cpc_corr` are generated by
`scripts/gen_cpc_tables.py`, which `make test` runs as a check too.

## Measured results

Each figure names the make target that measured it on this design. Targets
of synthesis, layout and sign-off build the chirp controller by default, the
interference block with `TOP=imf_ifm_top` and the cascade engine with
`TOP=imf_cpc_top`.

### Chirp synthesizer controller

The synthesis, layout and sign-off rows were measured on the release 1.2.1 RTL,
which release 1.2.2 keeps unchanged. Of the units alone, `imf_seq` was synthesized again on it, and the figures of
the other units, whose RTL has not changed, come from release 1.2.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Sync to first chirp | 12 PFD cycles, zero variance over 1,000 frames | 12 cycles on all 1,000 frames, variance 0, sync on each of the three clocks of a PFD cycle | `test` (`sync_latency`) |
| rms RF error over the ADC window, recipe plant | below 100 kHz within 32 chirps, from over 2 MHz | 7,956.6 kHz uncorrected, 53.5 kHz at chirp 31, blocks of 8 chirps stay at 52.6 to 53.9 kHz over 8 updates | `test` (`cal_linearity`, `cal_linearity_hold`) |
| rms RF error, plant with an integrating loop filter | below 100 kHz within 32 chirps, from over 2 MHz | missed: 1,957.9 kHz uncorrected, 1,946.1 kHz at chirp 31 (see `doc/known_issues.rst`) | `test` (`cal_linearity_type2`) |
| CORDIC phase error | at most 3 LSB over 100,000 vectors above 1/64 of full scale | worst 1.05 LSB | `test` (`unit/mon/cordic`) |
| MASH noise slope | 60 dB/decade within 3 dB, f_pfd/2000 to f_pfd/20 | 60.17 dB/decade, worst deviation 0.86 dB | `test` (`unit/mash/mash`) |
| Modulus and FCW against the model | bit-exact on every PFD cycle | bit-exact in every top-level test, calibration runs included, and in 11 seeds of 128 random frames each | `test` |
| Line coverage of its RTL | 90% | 99.0% (1,294 of 1,307) | `coverage` |
| Branch coverage of its RTL | 90% | 99.8% (659 of 660) | `coverage` |
| Cover points | every cover point of its RTL and every covergroup bin of the test plan | 2 of 2 in its RTL, 142 of 142 covergroup bins | `coverage` |
| Mutants | 30, at most 2 not killed | 29 killed, 1 proved equivalent | `mutants` |
| Proofs | the properties in `formal/` | 7 of 7 proved: 6 by k-induction, the APB handshake to a bound of 16 clocks | `formal` |
| Worst slack before buffering, slow corner | no negative slack at 2,083 ps | +57.9 ps (`u_cal.u_acc.slope_lo_q[1]` to `u_cal.u_mean_div.quot_q[46]`, the mean divider of `imf_cal`) | `synth` |
| Worst slack of each unit alone, slow corner, before buffering | | `imf_pd` +123.8 ps, `imf_seq` +162.8 ps, `imf_ramp` +160.9 ps, `imf_regs` +168.7 ps, `imf_mon` +277.4 ps, `imf_evt` +313.5 ps, `imf_mash` +367.8 ps, and `imf_cal` -158.2 ps on a path from its configuration port with the unit's port budget (see `doc/known_issues.rst`) | `synth-unit UNIT=<unit>` for each of the eight units |
| Cells after synthesis | | 67,240 cells, 16,018 registers, 7 RAM macros | `synth` |
| Netlist equal to RTL | proved | proved from reset, 54 s | `equiv` |
| Netlist runs a test, leaves reset known | pass | `recipe` passes, and `reset_midframe` leaves every output known after each of 3 reset releases (0 unknowns in 9,228 clocks) | `gatesim` |
| Layout, whole design | every net routed, no DRC violation | 91,445 cells with buffers, 24,175 um2, utilization 43.2%, every net routed, 0 router DRC violations | `pnr` |
| Setup and hold after layout, 480 MHz | no negative slack at either corner | slow corner: setup +265.8 ps, hold +50.2 ps; fast corner: setup +916.6 ps, hold +18.7 ps | `pnr` |
| Routed netlist equal to RTL | proved | proved from reset, 63 s | `pnr` |
| Routed netlist runs a test, leaves reset known | pass | `recipe` passes, and `reset_midframe` leaves every output known after each of 3 reset releases (0 unknowns in 9,228 clocks) | `gatesim-routed` |

### Interference detection and repair

| Figure | Target | Result | Make target |
|---|---|---|---|
| Throughput | 16 streams at one set every 8 clocks, sustained, none lost | 1,000 windows, 26,200 sets taken and 26,200 output, none refused or dropped | `test` (`ifm/throughput`) |
| Latency | 64 sets plus P clocks, equal in every mode and setting | every output set at its take or drain tick plus 24 clocks in every test; 32 clocks from the take of a one-set window | `test` (`ifm/latency`) |
| Repair | median range-spectrum floor after repair within 3 dB of the clean window, where without repair it is 15 dB or more above | worst window 1.88 dB (seed 1) and 1.81 dB (seed 2) above; without repair 19.4 dB and 19.1 dB above | `test` (`ifm/scene_repair`) |
| Burst removal | at least 20 dB of each burst's energy | worst burst 32.4 dB (seed 1) and 41.7 dB (seed 2) | `test` (`ifm/scene_removal`) |
| False alarms | no masked sample over 1,000 interference-free windows at the recommended settings | 0 masked samples in 1,000 windows of 256 sets | `test` (`ifm/scene_false_alarms`) |
| Outputs against the model | every sample, mask bit, mark, summary, count and register | equal in every run of `dv/ifm`, `dv/ifm_joint` (behind the chirp controller's ADC window) and the unit benches | `test` |
| Line coverage of its RTL | 90% | 100.0% (429 of 429), with the constant functions of `imf_ifm_regs` and one unreachable saturation excluded | `coverage` |
| Branch coverage of its RTL | 90% | 100.0% (244 of 244) | `coverage` |
| Cover points | every covergroup bin of the test plan | 182 of 182 covergroup bins, 3 bins that the specification rules out excluded with their reasons | `coverage` |
| Mutants | 30, at most 2 not killed in all | 29 killed, 1 waived with its reason | `mutants` |
| Proofs | in order exactly once, no write before read, lane schedule, APB handshake | 4 of 4 proved by k-induction, the first two at a line of 4 and of 8 slots (see `doc/formal.rst`) | `formal` |
| Worst slack before buffering, slow corner | no negative slack at 2,083 ps | +134.5 ps (`imf_ifm_repair` multiply) | `synth TOP=imf_ifm_top` |
| Worst slack of each unit alone, slow corner, before buffering | | `imf_ifm_repair` +32.4 ps, `imf_ifm_ctrl` +147.9 ps, `imf_ifm_mask` +265.8 ps, `imf_ifm_detect` +407.6 ps, `imf_ifm_stat` +542.9 ps, `imf_ifm_regs` +655.4 ps | `synth-units` |
| Cells after synthesis | | 32,868 cells, 7,012 registers, 1 RAM macro (64 x 256) | `synth TOP=imf_ifm_top` |
| Netlist equal to RTL | proved | proved from reset, 22 s | `equiv TOP=imf_ifm_top` |
| Netlist runs a test, leaves reset known | pass | `i3_sustained_8` passes, and `reset` from X leaves every output known (0 unknowns in 4,949 clocks) | `gatesim TOP=imf_ifm_top` |
| Layout, whole block | every net routed, no DRC violation | 39,534 cells with buffers, 6,897 um2, utilization 43.0%, every net routed, 0 router DRC violations | `pnr TOP=imf_ifm_top` |
| Setup and hold after layout, 480 MHz | no negative slack at either corner | slow corner: setup +536.8 ps, hold +55.4 ps; fast corner: setup +1,048.0 ps, hold +16.3 ps | `pnr TOP=imf_ifm_top` |
| Routed netlist equal to RTL | proved | proved from reset | `pnr TOP=imf_ifm_top` |
| Routed netlist runs a test, leaves reset known | pass | `i3_sustained_8` passes, and `reset` from X leaves every output known | `gatesim-routed TOP=imf_ifm_top` |

### Cascade phase calibration

The scene is the testbench's cascade of four transceivers: random phases per
transmitter, receiver and transceiver LO, a reflector at 5 m with a 2,000 LSB
rms beat at 20 dB SNR per sample, a second reflector 10 dB weaker at 12 m,
Hann windows of 1,024 measured sets and one chirp per transmitter, at the
recommended settings (the reset values).

| Figure | Target | Result | Make target |
|---|---|---|---|
| Throughput | 16 streams at one set every 8 clocks, sustained, none lost | a whole run of 17 windows of 1,024 sets at one set every 8 clocks, 17,408 sets taken, none refused | `test` (`cpc/fastest_rate`) |
| Estimation | every transmitter and receiver estimate within 0.5 degrees of the truth in each of 100 runs with new phases | worst 0.335 degrees over 100 runs on an up-chirp, 0.293 degrees on a down-chirp | `test` (`cpc/scene_estimation`, `cpc/scene_estimation_down`) |
| Acquisition | rms error over the 256 virtual channels below 1.0 degree once two accepted runs have been applied | 0.270 degrees (up-chirp) and 0.408 degrees (down-chirp); in closed loop with the chirp controller 0.272 and 0.271 degrees after 3 frames | `test` (`cpc/scene_acquisition`, `cpc/scene_acquisition_down`, `cpc_joint/c1_joint_up`, `cpc_joint/c3_joint_down`) |
| Tracking | after a 20 degree step of one transceiver's LO, below 1.0 degree rms within 8 runs | 4 runs (12.27, 6.19, 2.95, 1.45, then 0.785 degrees rms) | `test` (`cpc/scene_tracking`) |
| Faults | a dead transceiver, a clipping stream and a reflector moving radially at 5 cm/s flagged in the run where they occur, no correction changed on a faulted channel or in a failed or rejected run | each flagged in its run (transceiver 2 faulted, receiver 5 clipped and faulted, motion 6.9 degrees failing the run), corrections checked on every clock against the model | `test` (`cpc/scene_faults`, `cpc/c2_motion`, `cpc/c6_dead_recovered`, `cpc/c7_dead_reference`) |
| Solve latency | at most 4,096 clocks | 1,659 clocks from the closing window's last measured set to the result edge, every transmitter enabled | `test` |
| Outputs and registers against the model | every matrix word (through the channel results), channel phase, estimate, fault, filter, output code and register | equal in every run of `dv/cpc`, `dv/cpc_joint` and the unit benches | `test` |
| Line coverage of its RTL | 90% | 99.7% (628 of 630), with elaboration-only functions and one unreachable state arm excluded; 92.8% without exclusions | `coverage` |
| Branch coverage of its RTL | 90% | 100.0% (418 of 418) | `coverage` |
| Cover points | every covergroup bin of the test plan | 70 of 70 covergroup bins: run outcomes, fault kinds per transceiver, window fates, `tx_sign` and `tx_applied`, bus errors, and every meeting of requests that the specification orders | `coverage` |
| Mutants | 30, at most 2 waived in all | 28 killed, 1 proved equivalent, 1 waived with its reason (see `dv/mutants/README.rst`) | `mutants` |
| Proofs | windows counted exactly `chirps` times and one closing window per run, flush and solve never on the matrix at once, corrections changing only after a frame start, APB handshake | 4 of 4 proved by k-induction at full size, the second under stated assumptions on its inputs (see `doc/formal.rst`) | `formal` |
| Worst slack before buffering, slow corner | no negative slack at 2,083 ps | +79.0 ps (`u_solve.u_list.wrap_bank_q[0]` to `u_solve.u_list.sum_q[350]`, the list sums of `imf_cpc_solve`) | `synth TOP=imf_cpc_top` |
| Worst slack of each unit alone, slow corner, before buffering | | `imf_cpc_solve` +34.2 ps, `imf_cpc_track` +78.1 ps (from its `run_i` port, with the unit's port budget), `imf_cpc_corr` +92.6 ps, `imf_cpc_ctrl` +204.8 ps, `imf_cpc_regs` +623.4 ps | `synth-unit UNIT=<unit>` for each of the five units |
| Cells after synthesis | | 71,676 cells, 16,954 registers, 2 RAM macros (256 x 128, 256 x 64) | `synth TOP=imf_cpc_top` |
| Netlist equal to RTL | proved | missed: no answer within the budget of 3,600 s (exit 2, the search for a register relation ended at 3,129 s), 708 registers of the reference without a partner | `equiv TOP=imf_cpc_top` |
| Netlist runs a test, leaves reset known | pass | `smoke` passes, and `reset_midrun` leaves every output known after each of 3 reset releases (0 unknowns in 25,361 clocks) | `gatesim TOP=imf_cpc_top` |
| Layout, whole block | every net routed, no DRC violation | 83,702 cells with buffers, 13,943 um2, utilization 42.7%, every net routed, 0 router DRC violations | `pnr TOP=imf_cpc_top` |
| Setup and hold after layout, 480 MHz | no negative slack at either corner | slow corner: setup +310.9 ps, hold +60.3 ps; fast corner: setup +931.8 ps, hold +9.9 ps | `pnr TOP=imf_cpc_top` |
| Routed netlist equal to RTL | proved | missed: no answer within the budget of 3,600 s (exit 2, 3,144 s), as for the synthesized netlist | `pnr TOP=imf_cpc_top` |
| Routed netlist runs a test, leaves reset known | pass | `smoke` passes, and `reset_midrun` leaves every output known after each of 3 reset releases (0 unknowns in 25,361 clocks) | `gatesim-routed TOP=imf_cpc_top` |

The engine's synthesis, layout and sign-off rows were measured on the release
1.2.1 RTL, which release 1.2.2 keeps unchanged. Of its units alone, `imf_cpc_ctrl` and `imf_cpc_track` were
synthesized again on it, and the figures of the other three, whose RTL has not
changed, come from release 1.2.

`doc/known_issues.rst` lists the missed target and the checks that hold in
part. `doc/design_review.rst` names the test or run for every review finding.

## Tools

Everything that names a particular tool, its commands and options, is in
`tools/`.
