<!--
============================================================================
README.md
Gilleleje-PSK overview, builds, results and known issues
============================================================================
-->

# Gilleleje-PSK

Gilleleje-PSK is a 32-channel QPSK pilot measurement receiver for the
monitoring path of an off-air repeater. For every channel it measures the
code phase of the pilot, its carrier frequency by phase-slope regression over
up to 150 segments of 256 chips, and its level, and it closes an AGC loop in
1/64 dB steps through the channelizer that feeds it. All 32 channels share one
input stream at up to one sample per clock at 384 MHz. The block is written in
SystemVerilog for the ASAP7 flow. Both shipped builds meet the 384 MHz clock
at the slow corner after synthesis and floorplan (`make synth`). No release
version is named yet, because the layout of every unit is still open and
the synthesized netlist has not yet passed its simulations (see Known
issues).

## Block diagram

The units and connections of `glj_top` are drawn below. `glj_acq` is present
in the default build only.

```
                                ┌───────────── mode table writes ──────────────────┐
                                │ ┌───── DLL discriminator, FLL table ┐            │
                                ▼ ▼                                   │            │
 s_axis_sample ─► glj_head ─► glj_interp ─► glj_nco ─► glj_track ─► glj_freq       │
                   ▲   │                       │       (glj_pngen)       │         │
                   │   │                       │                         │         │
                   │   │                       │          lock reports,  │         │
                   │   │                       │              intervals  │         │
                   │   │                       │                         ▼         │
                   │   │                       └─► glj_acq ◄────────► glj_ctrl ────┘
                   │   │                             ▲ │ commands,    │ ▲ │ │
                   │   │                             │ ▼ results      │ │ │ ├─► m_axis_rec, o_irq
                   │   │                           glj_jump_arb ◄─────┘ │ │ └◄─► APB4
                   │   │                             ▲ │  start jumps   │ │
                   │   │                             │ ▼                │ │
                   │   │                            glj_jump            │ │
                   │   └─► glj_agc ─► m_axis_gain                       │ │
                   │         └─── gain words, counts, events ───────────┘ │
                   └───────────── arm, stop, AGC enable ──────────────────┘
```

Besides the drawn paths, `glj_ctrl` writes the per-channel configuration into
the tables of `glj_interp`, `glj_nco`, `glj_track` and `glj_freq`, and drives
the global loop and AGC settings and the channel generations. `glj_head`
sends every channel's sample index to `glj_agc` and `glj_ctrl`, and its start
events to `glj_ctrl`. `glj_jump_arb` returns each jump response to its requester,
the replica lane of `glj_acq` or the start loader of `glj_ctrl`. `glj_agc`
tells `glj_acq` which gain words the channelizer has taken, and `glj_interp`
reports missing loop table entries to `glj_ctrl`.

Per-channel state lives in RAM tables next to the logic that reads it, one
writer per table, so flip-flops hold only the state that reset must clear.
With `GLJ_MACROS` each table maps to ASAP7 register-file tiles. The macros of
each unit in the default build are listed below.

| Unit | Tables | Macros |
|---|---|---|
| glj_head | Arm table | 1 `fakeregfile_32x46` |
| glj_interp | Context, configuration, DLL, FLL and mode tables, DLL integrator | 19 `fakeregfile_32x46` |
| glj_nco | Phase and frequency | 2 `fakeregfile_32x46` |
| glj_track | Correlator context, code bank context and configuration | 12 `fakeregfile_32x46` |
| glj_agc | Power context, apply index, loop state, gain word | 6 `fakeregfile_32x46` |
| glj_freq | Segment FIFO, context, segment state, FLL state and correction, snapshot queue, configuration | 37 `fakeregfile_32x46` |
| glj_ctrl | Configuration copies, gain, acquisition configuration and state, check table; record FIFO | 22 `fakeregfile_32x46`, 3 `fakeregfile_128x64` |
| glj_acq | Capture buffer; noncoherent sums | 1 `fakeram7_2048x39`, 2 `fakeregfile_128x64` |
| glj_jump, glj_jump_arb | None | – |

## Features

- 32 channels, one sample per clock in any channel order, with forwarding for
  samples of one channel on consecutive clocks.
- Codes defined by software as Galois LFSR polynomial and seed pairs of degree
  2 to 25, truncated to any period from 2 to 2^25 − 1, with a GF(2) jump engine
  for starts at any code phase.
- Half-band upsampling by two ahead of the cubic Farrow interpolator, early,
  prompt and late at a programmable half-spacing (default 1/8 chip), a
  second-order DLL on the normalised early-minus-late discriminator.
- 32-bit NCO per channel with a quarter-wave sine table and first-order
  correction.
- 16-iteration pipelined vectoring CORDIC, unwrap against a second-order
  phase prediction, 48-bit regression sums, separate interval finalisation,
  second-order FLL.
- Blind acquisition (default build): capture of 8,192 derotated samples at
  4 bits, 256 half-chip correlators against a replica lane of the code,
  256-chip coherent and 16-fold noncoherent cell and straddle energies,
  a four-entry peak list and a threshold on the noise floor, windows of up
  to 4,096 chips, a queue in start order, retries and handoff to pull-in at a
  fixed distance from the capture. `glj_jump_arb` shares the jump engine
  between the replica lane and the start loader, the replica lane first.
- Per-channel AGC over blocks of 128 to 1,024 samples with a log2 table,
  a PI loop with gains per block length, a step update above 2 dB, fast
  attack on saturation with a clip term, block realignment after a large
  correction, and gain words that carry their apply index.
- APB4 registers with at most one wait state, a level interrupt and 128-bit
  measurement records (track, event and acquisition records).
- Synchronous active-low reset, after which every channel is idle and every
  register holds its reset value.

The interface, registers and record formats are specified in the interface
specification (`doc/interface.rst`), and each unit is described in its design
document (`doc/design_*.rst`).

## Builds

The two shipped builds are listed below. Both report the same VERSION
value, and the BUILD register tells them apart.

| Build | Parameters | BUILD | RAM macros | Content |
|---|---|---|---|---|
| Default | `ACQ_EN=1 FLL_EN=1` | 0x00000320 | 99 `fakeregfile_32x46`, 5 `fakeregfile_128x64`, 1 `fakeram7_2048x39` | Every unit, FLL closed into the NCO |
| Tracking only | `ACQ_EN=0 FLL_EN=0` | 0x00000020 | 84 `fakeregfile_32x46`, 3 `fakeregfile_128x64` | No acquisition, NCO at its programmed frequency, regression reported |

`NUM_CHANNELS` (default 32) is lowered only for formal proofs and unit tests.

## Running

The test command is `make ci`. `bash .ci/run` installs what is missing and
calls its targets in the order of the first table.

| Target | Content |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds and the common cells, with and without macro mapping |
| `make test` | Unit and top-level tests on fixed seeds, assertions on, random initial state, with line and cover-property coverage |
| `make coverage` | Merge of the coverage of `make test`, lines and branches per unit and the test plan's cover points |
| `make elab` | Yosys checks for latches, loops, undriven and multiply driven nets, both builds with and without macros |
| `make chan-state` | Flip-flop state per channel in both builds, against the reset state table of the interface specification, section 1 |
| `make chan-state-check` | The channel state check against the design and each kind of broken case |
| `make pnr-report-check` | The layout report reader against a good report and each kind of broken one |
| `make formal` | SymbiYosys proofs of the FIFO, the head, the jump arbiter and the record path, channel order at the record port included (formal verification document) |
| `make xstart` | glj_top from unknown state through reset, the Yosys netlist in Icarus |
| `make mutants` | Planted one-line faults of dv/mutants/mutants.tsv, each run against its test or proved equivalent by eqy |

The other targets are listed below. They are not part of `make ci`.

| Target | Content |
|---|---|
| `make help` | Summary of the main targets |
| `make test-NAME` | One test, for example `make test-regs` |
| `make elab-default`, `make elab-acq0_fll0` | Elaboration checks of one build |
| `make formal-channel-order` | Channel order proof of the record path alone |
| `make mutants-eqy` | Every eqy proof of formal/eqy, one line per fault (`make eqy-m06` for one) |
| `make synth` | Synthesis and floorplan of both builds in the OpenROAD flow for ASAP7, with a per-unit report |
| `make synth-default`, `make synth-acq0_fll0` | Synthesis and floorplan of one build |
| `make gls`, `make gls-default`, `make gls-acq0_fll0` | The top-level test `full_load` on the synthesized netlist in Verilator, against the reference model |
| `make xstart-netlist`, `make xstart-netlist-default`, `make xstart-netlist-acq0_fll0` | The X-start bench on the synthesized netlist in Icarus |
| `make pnr` | Layout of each unit of the default build through detailed route in the OpenROAD flow, then the per-unit table of `make pnr-report` |
| `make pnr-UNIT` | Layout of one unit, for example `make pnr-nco` (units in syn/pnr.mk) |
| `make pnr-report` | Per-unit table of area, utilisation, macros, setup and hold slack, DRC count and power from the layout reports |
| `make uc1`, `make uc1_open` | Use case 1, frequency accuracy, default and ACQ_EN=0 FLL_EN=0 build |
| `make uc2` | Use case 2, code-phase accuracy, single path and two-ray |
| `make uc4` | Use case 4, AGC settling after 30 dB steps and steady error per block length |
| `make corners` | Unwrap, truncated periods and code Doppler corners |
| `make check_model` | The model's own records of the accuracy runs against the Cramér-Rao bounds |
| `make accuracy` | `uc1`, `uc1_open`, `uc2`, `uc4`, `corners` and `check_model` in one run |
| `make uc3` | Use case 3, 100 acquisition trials and 100 noise-only searches through glj_top |
| `make uc3_long` | Use case 3 over 1,000 trials and searches on seed 2 |
| `make acq_theory` | Threshold, losses and detection probability of the specified acquisition |
| `make acq_mc` | NumPy Monte Carlo of the specified acquisition, compared with the uc3 runs on disk |
| `make clean` | Removes the outputs of lint, test, coverage, elaboration, the channel state check, synthesis, formal and mutant runs |

The accuracy and acquisition runs are described in the measured accuracy
document.
Tests listed in `dv/known_failures.txt` are reported as known issues and do
not fail the run. Tests with the same top and options share one simulator.

Software sees the block through the C header `sw/glj_regs.h`
(register header document). The `regs` test compiles it and compares every
offset, field and reset value with the register package and the tables of
the interface specification.

## Results

The use-case figures are from seed 1 on the reset loop gains (DLL_KP 2,048,
DLL_KI 32,768). `make uc3` was run again on them and gave the same figures.
The `uc3_long` figures were measured before the registered acquisition
start of glj_ctrl, the new reset DLL gains, the model's chip rounding and
the reset of the glj_jump counters, and have not been rerun since. The other
accuracy figures and the coverage figures predate the glj_jump counter
reset.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Use case 1, frequency RMS, default build | ≤ 1.15 × CRB | 1.383 Hz = 1.041 × CRB, 1.000 × model | `make uc1` |
| Use case 1, frequency RMS, ACQ_EN=0 FLL_EN=0 | ≤ 1.15 × CRB | 1.421 Hz = 1.059 × CRB, 1.000 × model | `make uc1_open` |
| Use case 2, code-phase RMS | ≤ 1/64 chip | 0.01326 chip | `make uc2` |
| Use case 2, two-ray, distance from the model | ≤ 1/128 chip | 0.00002 chip | `make uc2` |
| Use case 3, acquired in one dwell at −20 dB, 1,024-chip window, carrier within ±2 kHz | ≥ 95 of 100 | 97 of 100 | `make uc3` |
| Use case 3, false alarms in noise-only searches | ≤ 1 of 100 | 0 of 100 | `make uc3` |
| Use case 3, position of peak 0 less the true code phase | within ½ chip | +0.0209 chip mean, 0.256 chip worst | `make uc3` |
| Use case 3, acquisition probability over 1,000 trials (seed 2) | 0.95 | 0.959 (0.945 to 0.970, 95 % Clopper-Pearson) | `make uc3_long` |
| Use case 3, false-alarm probability over 1,000 searches (seed 2) | 0.01 | 0.0040 (0.0011 to 0.0102) | `make uc3_long` |
| Use case 3, NumPy Monte Carlo of the specified design, acquisition and false alarm | | 0.951 and 0.007 over 1,000 searches | `make acq_mc ACQ_MC_SEARCHES=1000` |
| Use case 4, settling after 30 dB, L = 128, 256 | ≤ 500 µs | 340 and 357 µs | `make uc4` |
| Use case 4, settling after 30 dB, L = 512, 1,024 | ≤ 500 µs | 523 and 723 µs (miss) | `make uc4` |
| Use case 4, mean steady error, L = 128 to 1,024 | ≤ 0.05 dB | +0.002, −0.010, −0.008, −0.006 dB, no lock lost, all 896 records agree with the model | `make uc4` |
| Corner, unwrap with a residual near half a turn per segment | ≤ 5 × CRB, no slip | 2.20 × CRB, largest residual 0.4997 turn, no slip | `make corners` |
| Corner, truncated periods with ±10 ppm code Doppler | ≤ 1/64 chip | 0.0104 chip worst (period of 3 chips) | `make corners` |
| Corner, ±10 ppm code Doppler over 900 segments | ≤ 1/64 chip | 0.0054 chip | `make corners` |
| NCO SFDR, 22 frequency words | ≥ 90 dBc | 109.1 dBc worst | `make test-nco_sfdr` |
| CORDIC angle and magnitude, 997,319 vectors | Bit for bit the recurrence of the interface specification, section 7.1 | 0 mismatches, angle within 0.825 LSB of the exact one | `make test-freq_cordic` |
| Jump latency, degree 2 and 25 | < 64 cycles | 30 and 53 cycles | `make test-jump` |
| DLL discriminator table write, last of 32 segments ending on consecutive clocks | ≤ 256 clocks | 111 clocks | `make test-freq_noise` |
| Interval finalisation, 32 channels together | ≤ 76,800 clocks | 5,674 clocks | `make test-freq_noise` |
| Coverage of the RTL, lines and branches | ≥ 90 % | 99.2 % of lines, 98.0 % of branches, every cover point of the test plan hit | `make coverage` |
| Clock at the slow corner, default build, after floorplan | 2.604 ns, no negative slack | +254 ps worst setup slack, no negative slack | `make synth-default` |
| Hold at the fast corner, default build, after floorplan, ideal clock | | −2 ps before any hold repair | `make synth-default` |
| Cells, default build | | 604,102 cells, 73,144 flops, 105 macros (previous design 828,802 cells, 53 macros) | `make synth-default` |
| Clock at the slow corner, ACQ_EN=0 FLL_EN=0, after floorplan | 2.604 ns, no negative slack | +338 ps worst setup slack, no negative slack (previous design +718 ps) | `make synth-acq0_fll0` |
| Hold at the fast corner, ACQ_EN=0 FLL_EN=0, after floorplan, ideal clock | | −2 ps before any hold repair | `make synth-acq0_fll0` |
| Cells, ACQ_EN=0 FLL_EN=0 | | 387,939 cells, 51,250 flops, 87 macros (previous design 570,929 cells, 50 macros) | `make synth-acq0_fll0` |

### Synthesis

Both builds were synthesized with their per-channel state in register-file
tables. The default build maps to 99 `fakeregfile_32x46`, 5
`fakeregfile_128x64` and one `fakeram7_2048x39` macro, the ACQ_EN=0
FLL_EN=0 build to 84 and 3 `fakeregfile` macros. The figures are from the
report of `make synth-default` and `make synth-acq0_fll0` after floorplan
(scripts/synth_report.tcl), with wire-load models and no placement. The
floorplan's timing repair found no setup violation in either build. Both
runs predate two small RTL changes, the reset of three sequencing counters
of glj_jump (one flop more in a synthesis of the unit) and the new reset
values of DLL_KP and DLL_KI. Hold is
reported at the fast corner with an ideal clock, before the clock tree and
any hold repair.

The table below splits both builds of this design by unit (slow corner,
data pins only, slack in ps of paths into and out of each unit) and gives
the cells of the previous design, in which the per-channel configuration and
loop state were flip-flop arrays. A dash marks a unit that the build leaves
out. The previous design's flops per unit were not reported.

| Unit | Default: cells, flops, macros | Default: slack to / from | ACQ_EN=0 FLL_EN=0: cells, flops, macros | ACQ_EN=0 FLL_EN=0: slack to / from | Previous default: cells | Previous ACQ_EN=0 FLL_EN=0: cells |
|---|---|---|---|---|---|---|
| glj_acq | 197,204, 19,615, 3 | 1,386 / 1,386 | – | – | 194,007 | – |
| glj_agc | 26,800, 2,693, 6 | 1,180 / 1,180 | 26,965, 2,687, 6 | 1,199 / 1,199 | 47,409 | 47,257 |
| glj_ctrl | 62,130, 9,033, 25 | 254 / 254 | 53,737, 7,743, 16 | 338 / 338 | 141,453 | 111,304 |
| glj_freq | 104,673, 18,068, 37 | 957 / 1,268 | 95,711, 17,183, 33 | 957 / 1,268 | 134,580 | 107,231 |
| glj_head | 8,873, 1,487, 1 | 1,554 / 1,389 | 8,873, 1,487, 1 | 1,554 / 1,508 | 15,980 | 15,980 |
| glj_interp | 126,214, 13,508, 19 | 1,215 / 1,215 | 124,492, 13,421, 17 | 1,215 / 1,215 | 158,123 | 152,591 |
| glj_jump | 27,064, 2,960, 0 | 1,980 / 1,980 | 27,442, 2,960, 0 | 1,975 / 1,975 | 27,445 | 27,040 |
| glj_nco | 40,536, 3,608, 2 | 1,287 / 1,287 | 40,336, 3,598, 2 | 1,287 / 1,287 | 50,796 | 51,094 |
| glj_track | 10,280, 2,170, 12 | 1,616 / 1,616 | 10,375, 2,170, 12 | 1,616 / 1,616 | 58,681 | 58,424 |

In both builds the worst path runs from the channel register of an APB
access in glj_ctrl to the write mask of its configuration table (+254 ps in
the default build, +338 ps without acquisition and FLL). The paths that
missed the clock in the earlier run of this design, from the APB write
strobe and from glj_head's start event to the acquisition queue, no longer
exist: commands act from registers on their completing clock and the start
event is registered before the queue (glj_head, glj_ctrl and glj_top design,
sections 2.2 and 2.5). Elsewhere the worst paths run into glj_freq from glj_ctrl's
configuration write to a table's write enable, into glj_agc to the loop
table's write mask, and into glj_interp and glj_nco from a multiplier's
input register to its product register.

Each unit below 60,000 cells can be laid out alone. Four units are larger,
so `make pnr` lays them out as their submodules, each below 60,000 cells,
or as a slice. The submodule counts below are taken after synthesis. In the
default build glj_acq has 197,204 cells, about 159,300 of them in its bank of 256 correlator cells, which is laid out as a slice of
32 cells. glj_interp (126,214) splits into the half-band filter (31,320
cells), three Farrow points (77,651 together) and the DLL (6,305). glj_freq
(104,673) splits into its input stage with the CORDIC (44,478), the segment
unit (26,203), the finaliser (24,510) and the FLL (8,413). glj_ctrl
(62,130) is just above the limit. Its largest submodule is the record path
(29,128), followed by the register block (10,781), its own logic (9,223),
the acquisition control (6,912) and the start loader (4,881).

### Layout

`make pnr` lays out each layout unit of the default build alone in the
OpenROAD flow on ASAP7 through detailed route, at 2.604 ns with input and
output delays of 30 % of the period (5 % for hold) on every port of the
unit, parasitics extracted from the routing and power at the slow corner
with the tool's default switching activity. The port delays are now taken
from the clock at a register's clock pin, and hold is repaired once more
after detailed route on extracted parasitics (build flow, sections 6.1 and
6.2). The units in the table other than interp_dll were laid out before
one or both of these changes, as its last two columns say, and have not
been rerun. The figures
are printed by `make pnr-report`. A unit of 21,000 to 26,000 cells takes
about one and a half hours on the shared machine with another layout beside
it, 40 to 60 minutes of it in detailed route (build flow, section 6.3), so
only the units below have been laid out so far. Every unit laid out meets
setup with margin and ends without DRC violations. Two units with register
files, laid out before the hold repair after detailed route, end a few ps
short of hold at the fast corner (see Known issues).

| Layout unit | Area µm² | Core µm² | Utilisation | Macros | Worst / total setup slack at WC, ps | Worst hold slack at BC, ps | DRC | Power, mW | Port delays from | Hold repair after route | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| head (glj_head) | 1,430 | 3,252 | 44.0 % | 1 | +928 / 0 | +27 | 0 | 3.43 | ideal clock | no | `make pnr-head` |
| track (glj_track with glj_pngen) | 3,022 | 6,925 | 43.6 % | 12 | +1,014 / 0 | −1 (miss) | 0 | 28.50 | ideal clock | no | `make pnr-track` |
| agc (glj_agc) | 4,329 | 10,268 | 42.2 % | 6 | +765 / 0 | +8 | 0 | 34.60 | ideal clock | no | `make pnr-agc` |
| jump (glj_jump) | 3,729 | 9,053 | 41.2 % | 0 | +1,161 / 0 | +46 | 0 | 3.58 | ideal clock | no | `make pnr-jump` |
| acq_peaks (glj_acq_peaks) | 491 | 1,150 | 42.7 % | 0 | +1,331 / 0 | +32 | 0 | 0.42 | ideal clock | no | `make pnr-acq_peaks` |
| acq_decide (glj_acq_decide) | 1,691 | 4,081 | 41.4 % | 0 | +727 / 0 | +30 | 0 | 3.94 | ideal clock | no | `make pnr-acq_decide` |
| acq_energy (glj_acq_energy) | 2,029 | 4,981 | 40.7 % | 2 | +1,206 / 0 | −6 (miss) | 0 | 12.80 | ideal clock | no | `make pnr-acq_energy` |
| interp_dll (glj_dll) | 1,063 | 2,615 | 40.7 % | 2 | +941 / 0 | +2 | 0 | 6.67 | register clock | yes, one pass | `make pnr-interp_dll` |
| freq_fll (glj_fll) | 1,630 | 3,866 | 42.2 % | 4 | +848 / 0 | +5 | 0 | 13.10 | ideal clock | no | `make pnr-freq_fll` |
| acq_corr (glj_acq_corr, 32 of 256 cells) | 2,576 | 6,452 | 39.9 % | 0 | +1,026 / 0 | +49 | 0 | 4.17 | ideal clock | no | `make pnr-acq_corr` |
| interp_farrow (glj_interp_farrow, early point) | 3,417 | 8,358 | 40.9 % | 0 | +1,070 / 0 | +27 | 0 | 57.30 | ideal clock | yes, none needed | `make pnr-interp_farrow` |

## Known issues

Each line names the issue and its reason. Failing tests stay in the suite and
are listed in `dv/known_failures.txt`.

- `make uc4`: with 512 and 1,024-sample blocks the AGC takes longer than
  500 µs to settle within 0.25 dB after a 30 dB step (523 and 723 µs). Only
  three corrections of a 1,024-sample block fit in 500 µs, and the level of
  one block spreads by about 0.19 dB. Two attempts were made: a step update
  with block realignment and gains per block length, then a clip term in the
  attack.
- Codes truncated to a few chips can have a much smaller correlation slope
  than a long code (0.34 of it for six of the nine degree-2 I and Q pairs at
  a period of 3 chips, down to 0.23 at a period of 5), so the DLL and the
  coherent residual of the record work at that share of their gain. With
  the reset gains `make corners` passes at a period of 3 chips with
  ±10 ppm code Doppler (0.0104 chip on seed 1, 0.0095 and 0.0043 on seeds 2
  and 3), but a NumPy loop simulation of the weakest such codes passes
  1/64 chip in only 91 to 97 % of noise draws at a period of 3 and 62 to
  78 % at a period of 5. The simulation is not a make target.
- The interpolated and the derotated chips are rounded to the input LSB
  (interface section 6), which adds about 0.29 LSB RMS per component. At
  the AGC setpoint this is far below the noise, but after a level step down
  of 30 dB, before the AGC has corrected, the chips of a channel carry only
  a few LSB and the rounding becomes a visible part of their error. The
  Horner floors of the Farrow stage also leave a constant bias of about
  0.017 LSB. Both figures come from a calculation of the specified fixed
  point against the ideal values, not from a make target.
- An accuracy trial run alone does not always give the records it gives in
  its run of 32 trials (measured accuracy, section 2.1). The cause has not been
  traced.
- `make uc3` meets both targets on seed 1 with carrier offsets within
  ±2 kHz (97 acquisitions, no false alarm), but the design as specified
  acquires with a probability of about 0.95 there (`make uc3_long`, `make
  acq_mc`, `make acq_theory` agree). A run of 100 trials therefore falls
  below 95 acquisitions about 37 % of the time and has more than one false
  alarm about 16 % of the time (seed 2 gave 93 in its first 100). The
  design loses nothing measurable against the Monte Carlo of the
  specification. Margin needs a change of the specification (threshold,
  dwells or frequency bins).
- `interp_bias_narrow`: the early-late bias reaches 0.004 chip at half-spacing
  4/64. Spacings from 8/64 (the default) stay within 0.0013 chip.
- The specification leaves open the order in which cells and straddles enter
  the acquisition peak list, the rounding of the straddle weight and of the
  derotation, so the model compares those with tolerances
  (verification, section 2).
- The record path is proven with source queues of one record for framing,
  order and channel order at the port, because the solver does not decide
  queues of two since the order queue was added.
- `top_cmd_report_race` checks the switch of start events and track
  decisions against their CH_STATUS change only from below. A STOP one clock
  after either report is accepted in the new state and drops the report's
  record by generation, as interface sections 5.4 and 12 allow, and the
  specification gives no record latency that would bound it from above.
- A STOP that completes on the clock right after a START_ACQ's started
  event drops the started record together with the rest of the run, so
  software sees a stopped record without a started one. Interface section
  5.4 allows this, and from two clocks on the started record is kept.
- Hold at the fast corner after floorplan is −2 ps in both builds, with an
  ideal clock and before any hold repair. The layout runs repair hold after
  the clock tree.
- Layout: eleven of the seventeen layout units have been laid out (the table
  in the Layout section). nco, ctrl, interp_halfband, freq_input,
  freq_segment and freq_finalise have no finished layout,
  because a unit of about 25,000 cells takes about one and a half hours on
  the shared machine and at most two layouts run at once. Their synthesis figures are
  in the synthesis section. freq_finalise stopped in the clock tree step
  with the port delays of the ideal clock (1,462 hold endpoints, the
  resizer's limit of 4,936 buffers reached, −165 ps left at the write data
  of its snapshot FIFO, which comes straight from an input), which led to
  the port delays at a register's clock pin (build flow, section 6.1).
  With them its clock tree step inserted 7 hold buffers and global route 1,
  and the run was stopped in its first detailed route iteration (70 % done
  after 22 minutes) to free the machine at the end of the working session.
- Layout hold at the fast corner: track and acq_energy in the table above
  were laid out before the hold repair after detailed route (build flow,
  section 6.2). They and interp_dll ended short of hold at a register file's input, where the data comes from
  a register without logic and the register file asks for 50 ps of hold,
  because the skew between the register file's clock pin and the launching
  flop moves by several ps from the global-route estimate to the extracted
  wires.
  - track: −0.55 ps (shown as −1). A second attempt with a hold margin of
    20 ps stopped in the clock tree step at the resizer's buffer limit
    (2,315 hold buffers).
  - interp_dll: −1.6 ps at the default margin, −1.5 ps with a clock-tree
    margin of 5 ps (183 hold buffers). Laid out again with the repair after
    detailed route and the new port delays, it was −1.24 ps after the route
    and +2.02 ps after one repair pass, which closes it.
  - acq_energy: −6.3 ps at the write data of its peak-order register file.
    The repair on a copy of its global-route result, run by hand, gave
    +0.06 ps (build flow, section 6.2), but `make pnr-acq_energy` has not
    been run again.
  track has not been laid out again with the repair.
- One mutant (m01) is waived: the mutated half-band declares zero-length
  arrays, which slang refuses, so eqy cannot read it.
- The units nco, track, the top level and the common cells drew no row of
  the 30 mutants.
- Icarus cannot parse the RTL (named assignment patterns, unpacked array
  parameters, `inside`), so `make xstart` runs the Yosys netlist of the RTL
  in Icarus from unknown state.
- `make xstart-netlist` fails in both builds. The control outputs are known in
  reset and for the first 140 clocks after it, but from the first START_AT
  on `m_axis_rec_tvalid`, `m_axis_rec_tlast` and `o_irq` are unknown. The
  row counter `row_pos_r` of glj_jump had no reset, and synthesis folded its
  hold path into its load, so its next value depends on its own output even
  on the clock that loads the code degree. The logic gives the same value for
  either output, but the simulation keeps it unknown, and the end-of-table
  compare carries the unknown into `state_r` and on to the start, its event
  record and the interrupt. This was traced in the `acq0_fll0` netlist, and
  the default netlist fails on the same clock with the same outputs. The same
  bench passes on the RTL with the macros mapped. The row and bit counters
  of glj_jump are now reset, and the unit's netlist passes
  `make xstart-netlist-jump`, but `make xstart-netlist` has not been repeated
  on new netlists of glj_top. `make gls` has not yet
  completed a run: the C++ build of the `acq0_fll0` model was stopped to free
  memory on the shared machine.
