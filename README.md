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
SystemVerilog for the ASAP7 flow. After synthesis and floorplan
(`make synth`) both shipped builds meet the 384 MHz clock at the slow corner.
These figures carry no wire delay, because the ASAP7 libraries have no
wire-load models and the timing after floorplan uses pin capacitance alone,
and they leave out every path from `i_rst_n`. Every layout unit is laid out
with the current RTL and port delays and passes `make pnr-report`.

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
With `GLJ_MACROS` each table maps to ASAP7 register-file tiles, listed per
unit in the build flow, section 7.2.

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
  phase prediction, 48-bit regression sums, exact timing-residual sums, an
  interval finalisation that takes one interval every 8 clocks, second-order
  FLL.
- Blind acquisition (default build): capture of 8,192 derotated samples at
  4 bits, 256 half-chip correlators against a replica lane of the code,
  256-chip coherent and 16-fold noncoherent cell and straddle energies,
  a four-entry peak list and a threshold on the noise floor, windows of up
  to 4,096 chips, a queue in start order, retries and handoff to pull-in at a
  fixed distance from the capture.
- Per-channel AGC over blocks of 128 to 1,024 samples with a log2 table,
  a PI loop with gains per block length, a step update above 2 dB, fast
  attack on saturation with a clip term, block realignment after a large
  correction, and gain words that carry their apply index.
- Clamps of the DLL and FLL loop terms and of the interval's FLL error and
  timing residual set the saturation bit of the track record, a clamp of a
  loop term also sets the run-clamp bit of the lock-lost or stopped event
  that ends its run, and a clamp of the AGC integrator sets a per-channel
  flag in CH_AGC_GAIN and raises the saturation interrupt.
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
| Default | `ACQ_EN=1 FLL_EN=1` | 0x00000320 | 101 `fakeregfile_32x46`, 5 `fakeregfile_128x64`, 1 `fakeram7_2048x39` | Every unit, FLL closed into the NCO |
| Tracking only | `ACQ_EN=0 FLL_EN=0` | 0x00000020 | 86 `fakeregfile_32x46`, 3 `fakeregfile_128x64` | No acquisition, NCO at its programmed frequency, regression reported |

`NUM_CHANNELS` (default 32) is lowered only for formal proofs and unit tests.

## Running

The test command is `make ci`. `bash .ci/run` installs what is missing and
calls its targets in the order of the first table. The make targets are
listed in the following tables.

| Target | Content |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds and the common cells, with and without macro mapping |
| `make test` | Unit and top-level tests on fixed seeds, assertions on, random initial state, with line and cover-property coverage (but for the two macro-model top-level tests) |
| `make coverage` | Merge of the coverage of `make test`, lines and branches per unit and the test plan's cover points |
| `make elab` | Yosys checks for latches, loops, undriven and multiply driven nets, both builds with and without macros |
| `make chan-state` | Flip-flop state per channel in both builds, against the reset state table of the interface specification, section 1 |
| `make chan-state-check` | The channel state check against the design and each kind of broken case |
| `make pnr-report-check` | The layout report reader against a good report and each kind of broken one, and the clock period that the flow gives ABC |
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
document. Software sees the block through the C header `sw/glj_regs.h`
(software header document). The `regs` test checks every offset, field and
reset value in it against the register package and the interface tables.

## Results

The use-case figures are from seed 1 on the reset DLL gains (DLL_KP 2,048,
DLL_KI 32,768), and those of `make uc3_long` from seed 2. Use cases 1 to 4,
the corners and the coverage were run on the RTL as it stands. `make
uc3_long` and `make acq_mc` were run on an earlier revision whose sample,
loop and acquisition paths are those of the current RTL, and its records
differ only in the run-clamp bit of the lock-lost and stopped events. The figures are given in the
following table.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Use case 1, frequency RMS, default build | ≤ 1.15 × CRB | 1.383 Hz = 1.041 × CRB, 1.000 × model | `make uc1` |
| Use case 1, frequency RMS, ACQ_EN=0 FLL_EN=0 | ≤ 1.15 × CRB | 1.421 Hz = 1.059 × CRB, 1.000 × model | `make uc1_open` |
| Use case 2, code-phase RMS | ≤ 1/64 chip | 0.01326 chip | `make uc2` |
| Use case 2, two-ray, distance from the model | ≤ 1/128 chip | 0.00001 chip | `make uc2` |
| Use case 3, acquired in one dwell at −20 dB, 1,024-chip window, carrier within ±2 kHz | ≥ 95 of 100 | 97 of 100 | `make uc3` |
| Use case 3, false alarms in noise-only searches | ≤ 1 of 100 | 0 of 100 | `make uc3` |
| Use case 3, position of peak 0 less the true code phase | within ½ chip | +0.0209 chip mean, 0.256 chip worst | `make uc3` |
| Use case 3, acquisition probability over 1,000 trials (seed 2) | 0.95 | 0.959 (0.945 to 0.970, 95 % Clopper-Pearson) | `make uc3_long` |
| Use case 3, false-alarm probability over 1,000 searches (seed 2) | 0.01 | 0.0040 (0.0011 to 0.0102) | `make uc3_long` |
| Use case 3, NumPy Monte Carlo of the specified design, acquisition and false alarm | | 0.951 and 0.007 over 1,000 searches | `make acq_mc ACQ_MC_SEARCHES=1000` |
| Use case 4, settling after 30 dB, L = 128, 256 | ≤ 500 µs | 340 and 357 µs | `make uc4` |
| Use case 4, settling after 30 dB, L = 512, 1,024 | ≤ 500 µs | 523 and 723 µs (miss) | `make uc4` |
| Use case 4, mean steady error, L = 128 to 1,024 | ≤ 0.05 dB | +0.002, −0.010, −0.008, −0.006 dB, no lock lost, every record agrees with the model | `make uc4` |
| Corner, unwrap with a residual near half a turn per segment | ≤ 5 × CRB, no slip | 2.20 × CRB, largest residual 0.4997 turn, no slip | `make corners` |
| Corner, truncated periods with ±10 ppm code Doppler | ≤ 1/64 chip | 0.0104 chip worst (period of 3 chips) | `make corners` |
| Corner, ±10 ppm code Doppler over 900 segments | ≤ 1/64 chip | 0.0054 chip | `make corners` |
| NCO SFDR, 22 frequency words | ≥ 90 dBc | 109.1 dBc worst | `make test-nco_sfdr` |
| CORDIC angle and magnitude, 997,319 vectors | Bit for bit the recurrence of the interface specification, section 7.1 | 0 mismatches, angle within 0.825 LSB of the exact one | `make test-freq_cordic` |
| Jump latency, degree 2 and 25 | < 64 cycles | 30 and 53 cycles | `make test-jump` |
| DLL discriminator table write, last of 32 segments ending on consecutive clocks | ≤ 256 clocks | 111 clocks | `make test-freq_noise` |
| Track FLL table write, last of 32 intervals ending on consecutive clocks | ≤ 256 clocks | 122 clocks | `make test-freq_noise` |
| Interval result at glj_ctrl, last of 32 intervals ending on consecutive clocks | ≤ 448 clocks | 328 clocks, results 8 clocks apart | `make test-freq_noise` |
| Coverage of the RTL, lines and branches | ≥ 90 % | 99.4 % of lines, 98.8 % of branches, every cover point of the test plan hit | `make coverage` |
| Clock at the slow corner, default build, after floorplan | 2.604 ns, no negative slack | +327 ps worst setup slack at WC, +967 ps at BC | `make synth-default` |
| Hold after floorplan, default build, ideal clock, before hold repair | Reported only, hold is signed off on the layout | −18 ps at WC and BC | `make synth-default` |
| Cells, default build | | 628,075 cells, 76,154 flops, 107 macros | `make synth-default` |
| Clock at the slow corner, ACQ_EN=0 FLL_EN=0, after floorplan | 2.604 ns, no negative slack | +374 ps worst setup slack at WC, +990 ps at BC | `make synth-acq0_fll0` |
| Hold after floorplan, ACQ_EN=0 FLL_EN=0, ideal clock, before hold repair | Reported only, hold is signed off on the layout | −18 ps at WC and BC | `make synth-acq0_fll0` |
| Cells, ACQ_EN=0 FLL_EN=0 | | 409,016 cells, 53,812 flops, 89 macros | `make synth-acq0_fll0` |
| Top-level test `full_load` on the synthesized netlist in Verilator, ACQ_EN=0 FLL_EN=0 | Passes against the model | Passes, 267,879 clocks, 64 track records, 64 event records and 443 gain words against the model (blocks built in 648 s, testbench build 101 s, run 91 s) | `make gls-acq0_fll0` |
| Top-level test `full_load` on the synthesized netlist in Verilator, default build | Passes against the model | Passes, 317,561 clocks, one acquisition, 76 track records, 66 event records and 513 gain words against the model (blocks built in 995 s, testbench build 99 s, run 159 s) | `make gls-default` |
| Synthesized netlist from unknown state through reset in Icarus, default build | Every control output known | Passes (compile 62 s at 6.5 GB, run 95 s at 2.4 GB) | `make xstart-netlist-default` |
| Synthesized netlist from unknown state through reset in Icarus, ACQ_EN=0 FLL_EN=0 | Every control output known | Passes (compile 38 s at 4.3 GB, run 65 s at 1.6 GB) | `make xstart-netlist-acq0_fll0` |

### Synthesis

The table below splits both builds by unit, from the report of
`make synth-default` and `make synth-acq0_fll0` after floorplan (slow corner,
data pins only, slack in ps of paths into and out of each unit, – for a unit
left out). Conditions and worst paths are in the build flow, section 5.3.

| Unit | Default: cells, flops, macros | Default: slack to / from | ACQ_EN=0 FLL_EN=0: cells, flops, macros | ACQ_EN=0 FLL_EN=0: slack to / from |
|---|---|---|---|---|
| glj_acq | 197,418, 19,620, 3 | 1,386 / 1,332 | – | – |
| glj_agc | 27,420, 2,697, 6 | 1,183 / 1,183 | 27,461, 2,691, 6 | 1,178 / 1,178 |
| glj_ctrl | 63,756, 9,127, 25 | 327 / 327 | 54,652, 7,841, 16 | 374 / 374 |
| glj_freq | 125,351, 20,942, 39 | 955 / 978 | 114,880, 19,611, 35 | 1,010 / 1,010 |
| glj_head | 8,873, 1,487, 1 | 1,554 / 1,467 | 8,873, 1,487, 1 | 1,554 / 1,552 |
| glj_interp | 126,256, 13,540, 19 | 1,215 / 1,215 | 124,446, 13,452, 17 | 1,215 / 1,215 |
| glj_jump | 27,888, 2,961, 0 | 1,918 / 1,976 | 27,919, 2,961, 0 | 1,975 / 1,975 |
| glj_nco | 40,351, 3,608, 2 | 1,287 / 1,287 | 40,336, 3,598, 2 | 1,287 / 1,287 |
| glj_track | 10,433, 2,170, 12 | 1,616 / 1,616 | 10,440, 2,170, 12 | 1,616 / 1,616 |

The rows leave out the jump arbiter `glj_jump_arb` and the logic of
`glj_top` itself, 329 cells and 2 flops in the default build and 9 cells and
1 flop in the other.

### Layout

`make pnr` lays out each unit of the default build alone through detailed
route, and `make pnr-report` prints its table and fails on negative setup or
hold slack at either corner, on a DRC violation and on an unrouted net.
glj_acq, glj_interp, glj_freq and glj_ctrl exceed 60,000 cells and are laid
out as submodules, the correlator bank as a slice of 32 of 256 cells. The
logic of glj_acq, glj_interp and glj_ctrl outside their submodules is not
laid out alone (build flow, section 6). The twenty units below are laid out
with the current RTL and the port delays of the build flow, section 6.1,
and pass every check of `make pnr-report`.

| Layout unit | Area µm² | Core µm² | Utilisation | Macros | Setup slack at WC / BC, ps | Hold slack at WC / BC, ps | DRC | Unrouted nets | Power, mW | Make target |
|---|---|---|---|---|---|---|---|---|---|---|
| head (glj_head) | 1,411 | 3,252 | 43.4 % | 1 | +944 / +1,006 | +9.12 / +1.78 | 0 | 0 | 3.42 | `make pnr-head` |
| interp_halfband (glj_interp_halfband) | 4,277 | 10,604 | 40.3 % | 0 | +906 / +1,388 | +26.72 / +1.25 | 0 | 0 | 22.10 | `make pnr-interp_halfband` |
| acq_peaks (glj_acq_peaks) | 479 | 1,150 | 41.7 % | 0 | +1,173 / +1,523 | +12.92 / +9.77 | 0 | 0 | 0.42 | `make pnr-acq_peaks` |
| track (glj_track with glj_pngen) | 2,937 | 6,925 | 42.4 % | 12 | +872 / +1,358 | +13.26 / +2.06 | 0 | 0 | 28.50 | `make pnr-track` |
| acq_energy (glj_acq_energy) | 2,024 | 4,981 | 40.6 % | 2 | +1,098 / +1,488 | +30.54 / +2.16 | 0 | 0 | 12.80 | `make pnr-acq_energy` |
| ctrl_load (glj_ctrl_load) | 1,478 | 3,354 | 44.1 % | 6 | +514 / +797 | +36.22 / +2.19 | 0 | 0 | 14.50 | `make pnr-ctrl_load` |
| ctrl_rec (glj_ctrl_rec) | 5,084 | 12,459 | 40.8 % | 3 | +744 / +984 | +46.66 / +4.37 | 0 | 0 | 13.70 | `make pnr-ctrl_rec` |
| ctrl_regs (glj_ctrl_regs) | 2,153 | 7,582 | 28.4 % | 7 | +254 / +682 | +48.68 / +2.73 | 0 | 0 | 16.40 | `make pnr-ctrl_regs` |
| ctrl_acq (glj_ctrl_acq) | 1,604 | 3,570 | 44.9 % | 5 | +212 / +653 | +22.11 / +2.25 | 0 | 0 | 12.30 | `make pnr-ctrl_acq` |
| agc (glj_agc) | 4,340 | 10,444 | 41.6 % | 6 | +643 / +927 | +16.72 / +3.66 | 0 | 0 | 34.90 | `make pnr-agc` |
| interp_dll (glj_dll) | 1,052 | 2,585 | 40.7 % | 2 | +935 / +1,718 | +18.61 / +2.09 | 0 | 0 | 6.62 | `make pnr-interp_dll` |
| freq_segment (glj_freq_segment) | 7,245 | 17,176 | 42.2 % | 15 | +707 / +1,275 | +11.97 / +0.61 | 0 | 0 | 46.60 | `make pnr-freq_segment` |
| freq_fll (glj_fll) | 1,591 | 3,833 | 41.5 % | 4 | +890 / +973 | +48.99 / +2.13 | 0 | 0 | 12.90 | `make pnr-freq_fll` |
| acq_decide (glj_acq_decide) | 1,672 | 4,081 | 41.0 % | 0 | +573 / +1,222 | +23.40 / +2.55 | 0 | 0 | 3.93 | `make pnr-acq_decide` |
| jump (glj_jump) | 3,706 | 9,063 | 40.9 % | 0 | +1,109 / +1,500 | +51.71 / +4.86 | 0 | 0 | 4.52 | `make pnr-jump` |
| acq_corr (glj_acq_corr, 32 of 256 cells) | 2,576 | 6,452 | 39.9 % | 0 | +858 / +1,378 | +72.39 / +8.80 | 0 | 0 | 4.17 | `make pnr-acq_corr` |
| interp_farrow (glj_interp_farrow, early point) | 3,363 | 8,358 | 40.2 % | 0 | +1,066 / +1,564 | +19.16 / +9.08 | 0 | 0 | 57.30 | `make pnr-interp_farrow` |
| freq_finalise (glj_finalise) | 7,188 | 17,460 | 41.2 % | 12 | +1,027 / +1,425 | +23.86 / +2.33 | 0 | 0 | 37.70 | `make pnr-freq_finalise` |
| freq_input (glj_freq_input) | 6,762 | 16,601 | 40.7 % | 8 | +845 / +1,321 | +23.85 / +0.65 | 0 | 0 | 36.30 | `make pnr-freq_input` |
| nco (glj_nco) | 5,770 | 14,197 | 40.6 % | 2 | +1,161 / +1,581 | +2.35 / +2.83 | 0 | 0 | 9.83 | `make pnr-nco` |

## Known issues

Each entry gives the issue, its figure and its reason. Failing tests stay in
the suite and are listed in `dv/known_failures.txt`.

- AGC settling after 30 dB takes 523 and 723 µs with 512- and 1,024-sample
  blocks (`make uc4`), because only three corrections of a 1,024-sample block
  fit in 500 µs (measured accuracy, section 7.1).
- Codes truncated to 3 or 5 chips can have 0.34 or 0.23 of a long code's
  correlation slope, which weakens the DLL. `make corners` passes at 3 chips
  (0.0104 chip), but a NumPy loop simulation (no make target) passes 1/64
  chip in only 62 to 97 % of noise draws (measured accuracy, section 7.2).
- Rounding the chips to the input LSB adds about 0.29 LSB RMS, which shows
  after a 30 dB step down until the AGC corrects, and the Farrow floors add a
  0.017 LSB bias. Both are calculated (measured accuracy, section 7.3).
- `make uc3` acquires 97 of 100, but the specified design acquires with a
  probability of about 0.95 (`make uc3_long`, `make acq_mc`), so a run of 100
  misses its count about 37 % of the time (measured accuracy, section 6).
- `make test-interp_bias_narrow` fails with an early-late bias of 0.004 chip
  at half-spacing 4/64. The default 8/64 stays within 0.0013 chip
  (`make test-interp_bias`, glj_interp design, section 8).
- The framing, order, grant order and channel order of the record path are
  proven with source queues of one record (`make formal`), because with the
  order queue in the path the solver does not decide queues of two (formal
  verification, section 6).
- `top_cmd_report_race` bounds the switch of a report against CH_STATUS from
  below only. The record latency is bounded separately by the check that
  every top-level test makes (verification, section 3.4).
- A STOP on the clock after a START_ACQ's started event drops the started
  record, as the interface specification, section 5.4 allows (glj_head,
  glj_ctrl and glj_top design, section 2.5).
- The glj_top netlist is not timed after a clock tree. Each unit is timed
  alone against port budgets, so the clock skew between units is not
  modelled (build flow, section 6.1).
- The synthesis report, which fails on negative setup slack and reports
  hold without failing, runs inside OpenROAD and has no case of its own in
  `make ci`. It acts only in `make synth-<build>` (build flow, section 5).
- The 2,604 ps target reaches ABC, but the flow's ABC script has no place
  for it, so the mapping is the same with and without it (build flow,
  section 5).
- Detailed route holds 0.3 GB to 0.6 GB per 1,000 cells (`make pnr`), so
  a layout of one of the largest units can run beside one small unit at most
  on the 24 GB machine (build flow, section 6.3).
- In the build without FLL the model does not compare the saturation bit of
  a record whose F_N lies near or beyond its limit (verification, section
  2.2).
- The run-clamp bit of the lock-lost and stopped events is checked at the
  top level on DLL clamps only (`top_loop_clamp_lost`, `_stop`, `_track`).
  Reports of clamped FLL entries are checked in the glj_interp unit tests,
  and a clamp report on the clock of a lock loss or a STOP only in the
  glj_ctrl unit tests (verification, section 3.1).
- The FLL lock flag of a track record is compared exactly with the
  record's own F_N only while the FLL correction is zero, that is in the
  build without FLL or with every FLL gain zero. With the FLL running, the
  flag is compared only away from the threshold and the track FLL error
  only through the record frequency's tolerance, so F_N and its rounding
  are checked exactly in the unit tests `freq_finalise` and
  `freq_finalise_fll_off` (verification, section 3.1).
- The interface specification gives no bound on the time from a capture
  abort to its acquisition record, so `top_acq_timeout_max` bounds the
  record from below only. The abort clock itself is checked in the unit
  test `acq_timeout_range`. A capture queued behind another and aborted
  before its first sample is tested at the top level with `ACQ_TIMEOUT` 13
  only.
- Mutant m01 of `make mutants` is waived, because slang refuses the
  zero-length arrays of the mutated half-band, so eqy cannot read it
  (verification, section 7).
- The draw of the 30 random mutants gave no row to nco, track, the top level or the
  common cells (verification, section 7).
- Icarus cannot parse the RTL, so `make xstart` runs the Yosys netlist of the
  RTL in Icarus (formal verification, section 7.1).
- Verilator has two states, so in `make gls` an unknown value shows as a
  random one and the check for unknown outputs cannot fire. Unknown
  outputs after reset are checked on the same netlists by
  `make xstart-netlist` in Icarus (build flow, section 5.1).
