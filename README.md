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
SystemVerilog for the ASAP7 flow.

## Block diagram

```
 s_axis_sample ─► glj_head ─► glj_interp ─► glj_nco ─► glj_track ─► glj_freq ─► glj_ctrl ─► m_axis_rec
 (I, Q, channel)  index,      half-band,    phase,     E/P/L        CORDIC,     states,
                  run mode,   cubic E/P/L,  derotate   correlators  unwrap,     records,
                  starts      DLL filter               glj_pngen    regression, APB, irq
                     │             ▲                   code bank    FLL             │
                     │             └── DLL, FLL and mode tables ◄───────────────────┘
                     └─► glj_agc ─► m_axis_gain                    glj_jump (LFSR jumps)
                                                       └─► glj_acq (capture, 256 correlators,
                                                           peak list, decision) ─► glj_ctrl handoff
```

## Features

- 32 channels, one sample per clock in any channel order, context RAMs with
  forwarding for same-channel samples.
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
  4 bits, 256 half-chip correlators against a replica lane of glj_pngen,
  256-chip coherent and 16-fold noncoherent cell and straddle energies,
  a four-entry peak list and a threshold on the noise floor, windows of up
  to 4,096 chips, a queue in start order, retries and handoff to pull-in at a
  fixed distance from the capture.
- Per-channel AGC over blocks of 128 to 1,024 samples with a log2 table,
  a PI loop with gains per block length, a step update above 2 dB, fast
  attack on saturation with a clip term, block realignment after a large
  correction, and gain words that carry their apply index.
- APB4 registers, a level interrupt and 128-bit measurement records.

The interface, registers and record formats are specified in
`doc/interface.rst`.

## Builds

| Build | Parameters | Content |
|---|---|---|
| Default | `ACQ_EN=1 FLL_EN=1` | Every unit, FLL closed into the NCO |
| Tracking only | `ACQ_EN=0 FLL_EN=0` | No acquisition, NCO at its programmed frequency, regression reported |

## Running

The test command is `make ci`. `bash .ci/run` installs what is missing and
calls its targets in this order.

| Target | Content |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds, with and without macro mapping |
| `make test` | Unit and top-level tests on fixed seeds, assertions on, random initial state, with line and cover-property coverage |
| `make coverage` | Merge of the coverage of `make test`, lines and branches per unit and the test plan's cover points |
| `make elab` | Yosys checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of the FIFO, the head, the jump arbiter and the record path (doc/formal.rst) |
| `make xstart` | glj_top from unknown state through reset in Icarus |
| `make mutants` | Planted one-line faults of dv/mutants/mutants.tsv, each run against its test or proved equivalent by eqy |

Tests listed in `dv/known_failures.txt` are reported as known issues and do
not fail the run. Tests with the same top and options share one simulator.

Software sees the block through the C header `sw/glj_regs.h`
(doc/software.rst). The `regs` test compiles it and compares every offset,
field and reset value with the register package and the tables of
doc/interface.rst.

Longer runs are separate targets: `make uc1`, `make uc1_open`, `make uc2`,
`make uc4`, `make corners`, `make check_model` (accuracy, doc/results.rst),
`make uc3` and `make acq_theory` (acquisition, doc/results.rst section 6),
and `make synth` (synthesis and floorplan in the OpenROAD flow for ASAP7).

## Results

Each figure names the make target that measured it. The use-case figures are
from seed 1 on the reset loop gains of this release.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Use case 1, frequency RMS, default build | ≤ 1.15 × CRB | 1.377 Hz = 1.037 × CRB, 1.000 × model | `make uc1` |
| Use case 1, frequency RMS, ACQ_EN=0 FLL_EN=0 | ≤ 1.15 × CRB | 1.424 Hz = 1.062 × CRB, 1.000 × model | `make uc1_open` |
| Use case 2, code-phase RMS | ≤ 1/64 chip | 0.01291 chip | `make uc2` |
| Use case 2, two-ray, distance from the model | ≤ 1/128 chip | 0.00007 chip | `make uc2` |
| Use case 3, acquired in one dwell at −20 dB, 1,024-chip window | ≥ 95 of 100 | 95 of 100 | `make uc3` |
| Use case 3, false alarms in noise-only searches | ≤ 1 of 100 | 1 of 100 | `make uc3` |
| Use case 3, position of peak 0 less the true code phase | within ½ chip | +0.0004 chip mean, −0.225 to +0.229 chip | `make uc3` |
| Use case 4, settling after 30 dB, L = 128, 256 | ≤ 500 µs | 340 and 357 µs | `make uc4` |
| Use case 4, settling after 30 dB, L = 512, 1,024 | ≤ 500 µs | 523 and 723 µs (miss) | `make uc4` |
| Use case 4, mean steady error, L = 128 to 1,024 | ≤ 0.05 dB | +0.002, −0.010, −0.008, −0.006 dB, no lock lost | `make uc4` |
| Corner, unwrap near half a turn per segment | no slip | 2.13 × CRB, no slip | `make corners` |
| Corner, truncated periods with ±10 ppm code Doppler | ≤ 1/64 chip | 0.0925 chip at a period of 3 chips (miss), 0.0052 chip at the other periods | `make corners` |
| Corner, ±10 ppm code Doppler over 900 segments | ≤ 1/64 chip | 0.0055 chip | `make corners` |
| NCO SFDR, 22 frequency words | ≥ 90 dBc | 109.1 dBc worst | `make test-nco_sfdr` |
| CORDIC angle, 493,272 vectors | ≤ 2 LSB of 16-bit turn | 0.82 LSB | `make test-freq_cordic` |
| Jump latency, degree 2 and 25 | < 64 cycles | 30 and 53 cycles | `make test-jump` |
| Segment table write, 32 segments back to back | ≤ 256 clocks | 111 clocks | `make test-freq_noise` |
| Interval finalisation, 32 channels together | ≤ 76,800 clocks | 5,674 clocks | `make test-freq_noise` |
| Coverage of the RTL, lines and branches | ≥ 90 % | 99.2 % of lines, 97.9 % of branches | `make coverage` |
| Clock at the slow corner, default build, after floorplan | 2.604 ns, no negative slack | +91 ps worst slack (in glj_ctrl, before the record-order and handoff changes) | `make synth-default` |
| Cells, default build | | 828,802 cells, 53 macros | `make synth-default` |
| Clock at the slow corner, ACQ_EN=0 FLL_EN=0, after floorplan | 2.604 ns, no negative slack | +718 ps worst slack (in glj_ctrl) | `make synth-acq0_fll0` |
| Cells, ACQ_EN=0 FLL_EN=0 | | 570,929 cells, 50 macros | `make synth-acq0_fll0` |

The default build was synthesized before the record builder took its order
queue and before the handoff and start paths of glj_ctrl were shortened.
A run of the same flow on glj_ctrl alone after those changes, by hand and
with no make target of its own, gave +672 ps on its worst
register-to-register path and +521 ps on its worst path to a port. The ACQ_EN=0 FLL_EN=0 build was synthesized before
those changes as well, and before the AGC step and realignment logic (about
750 flops) was added.

Both shipped builds are split by unit below (slow corner, after floorplan,
data pins only, slack in ps of paths into and out of each unit). A dash marks
a unit that the build leaves out.

| Unit | Cells, default | Cells, ACQ_EN=0 FLL_EN=0 | Slack to / from, default | Slack to / from, ACQ_EN=0 FLL_EN=0 |
|---|---|---|---|---|
| glj_acq | 194,007 | – | 1,386 / 1,206 | – |
| glj_agc | 47,409 | 47,257 | 1,319 / 1,319 | 1,319 / 1,319 |
| glj_ctrl | 141,453 | 111,304 | 91 / 91 | 718 / 732 |
| glj_freq | 134,580 | 107,231 | 1,268 / 1,250 | 1,268 / 1,268 |
| glj_head | 15,980 | 15,980 | 1,633 / 1,130 | 1,633 / 1,454 |
| glj_interp | 158,123 | 152,591 | 1,215 / 1,215 | 1,198 / 1,198 |
| glj_jump | 27,445 | 27,040 | 1,954 / 1,973 | 1,978 / 1,978 |
| glj_nco | 50,796 | 51,094 | 1,287 / 1,287 | 1,287 / 1,287 |
| glj_track | 58,681 | 58,424 | 1,605 / 1,605 | 1,605 / 1,605 |

The worst path into each unit of the ACQ_EN=0 FLL_EN=0 build, as `make
synth-acq0_fll0` reports it, runs from a multiplier's input register to its
product register in glj_agc, glj_freq and glj_nco, through the DLL integrator
in glj_interp and from the register file of glj_track to its segment
register. In glj_ctrl it runs from the APB write strobe to the record drop
counter.

## Known issues

Each line names the issue and its reason. Failing tests stay in the suite and
are listed in `dv/known_failures.txt`.

- `make uc4`: with 512 and 1,024-sample blocks the AGC takes longer than
  500 µs to settle within 0.25 dB after a 30 dB step (523 and 723 µs). Only
  three corrections of a 1,024-sample block fit in 500 µs, and the level of
  one block spreads by about 0.19 dB. Two attempts were made: a step update
  with block realignment and gains per block length, then a clip term in the
  attack.
- `make uc4`: two of its four runs (128 and 1,024-sample blocks) report
  track records that differ from the model's beyond the verification plan's
  tolerance since the DLL reset gains were raised to 1,024 and 4,096. An
  analysis from the ports and the model found two causes on the verification
  side. The model runs the FLL in floating point where the specification
  fixes its rounding, which flips one frequency-lock flag (block length
  1,024, channel 13, interval 1). The frequency tolerance does not allow for
  the one-LSB magnitude difference that the specification permits, which the
  faster DLL turns into different chip times right after a −30 dB step
  (36 and 39 NCO units against a tolerance of 33.5 on channel 21 and 14).
  Neither the model nor the tolerance has been changed yet.
- `make corners`: with a truncated period of 3 chips and −10 ppm code
  Doppler the first track interval reads 0.0925 chip from the true code phase
  (0.0285 chip in the second). The DLL lags by about 0.03 chip over the first
  interval at the reset gains, and on so short a period the coherent residual
  of the record cannot remove it. Higher gains reduce it to 0.025 chip but
  break the two-ray agreement with the model of use case 2.
- `make uc3` meets both targets with no margin on seed 1 (95 acquisitions,
  one false alarm). At the predicted detection probability of 0.96 to 0.97 a
  correct design falls below 95 in one run of 100 trials out of 6 to 11.
- `interp_bias_narrow`: the early-late bias reaches 0.004 chip at half-spacing
  4/64. Spacings from 8/64 (the default) stay within 0.0013 chip.
- The specification leaves open the order in which cells and straddles enter
  the acquisition peak list, the rounding of the straddle weight and of the
  derotation, so the model compares those with tolerances
  (doc/verification.rst section 2).
- Six cover points of the test plan have no cover property in the RTL yet and
  are accepted misses of `make coverage` (dv/coverage/known_misses.tsv).
- The record path is proven with source queues of one record for framing
  and order, because the solver does not decide queues of two since the
  order queue was added. The proof of channel order at the output port
  (`make formal-channel-order`) is not decided in 20 minutes even with
  queues of one, so it is left out of `make formal`, and the channel order
  rests on the grant-order proof, the FIFO proof and the Verilator runs.
- Size: the default build synthesizes to 828,802 cells. The pipeline and
  control copies of the configuration are flops in every unit (glj_ctrl alone
  is 141,453 cells), and the acquisition correlator bank is about 159,000.
  `make pnr` has not been run, and layout of the full block would have to go
  unit by unit. Neither build has been synthesized again after the changes of
  glj_ctrl and glj_agc described under Results.
- One mutant (m01) is waived: the mutated half-band declares zero-length
  arrays, which slang refuses, so eqy cannot read it.
- The units nco, track, the top level and the common cells drew no row of
  the 30 mutants.
- Icarus cannot parse the RTL (named assignment patterns, unpacked array
  parameters, `inside`), so `make xstart` runs the Yosys netlist of the RTL
  in Icarus from unknown state.
