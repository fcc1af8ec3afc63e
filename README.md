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
- Per-channel AGC over blocks of 128 to 1,024 samples with a log2 table,
  second-order loop, fast attack on saturation and gain words that carry
  their apply index.
- APB4 registers, a level interrupt and 128-bit measurement records.

The interface, registers and record formats are specified in
`doc/interface.rst`.

## Builds

| Build | Parameters | Content |
|---|---|---|
| Default | `ACQ_EN=1 FLL_EN=1` | Every unit, FLL closed into the NCO |
| Tracking only | `ACQ_EN=0 FLL_EN=0` | No acquisition, NCO at its programmed frequency, regression reported |

## Running

The test command is `make ci`. It runs `make lint` (Verilator `-Wall` and
slang on both shipped builds), `make test` (unit and top-level tests on fixed
seeds with assertions on and random initial state), `make elab` (Yosys checks
for latches, loops, undriven and multiply driven nets) and `make mutants`
(planted one-line faults, dv/mutants/mutants.tsv). `bash .ci/run` installs what
is missing and calls it. Tests listed in `dv/known_failures.txt` are reported
as known issues and do not fail the run.

`make ci` also runs `make formal` (SymbiYosys proofs of the FIFO, the head,
the jump arbiter and the record path, doc/formal.rst) and `make xstart` (glj_top
from unknown state through reset in Icarus).

Software sees the block through the C header `sw/glj_regs.h`
(doc/software.rst). The `regs` test compiles it and compares every offset,
field and reset value with the register package and the tables of
doc/interface.rst.

Longer runs are separate targets: `make uc1`, `make uc1_open`, `make uc2`,
`make uc4`, `make corners` and `make check_model` (accuracy, doc/results.rst),
and `make synth` (synthesis and floorplan in the OpenROAD flow for ASAP7).

## Results

Each figure names the make target that measured it.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Use case 1, frequency RMS, default build | ≤ 1.15 × CRB | 1.386 Hz = 1.043 × CRB, 1.000 × model, all records within the model's tolerance | `make uc1` |
| Use case 1, frequency RMS, ACQ_EN=0 FLL_EN=0 (before the DLL integrator change) | ≤ 1.15 × CRB | 1.433 Hz = 1.069 × CRB, 1.001 × model | `make uc1_open` |
| Use case 2, code-phase RMS | ≤ 1/64 chip | 0.01216 chip | `make uc2` |
| Use case 2, two-ray, distance from the model | ≤ 1/128 chip | 0.00003 chip | `make uc2` |
| Use case 4, settling after 30 dB, L = 128 (before the DLL integrator change) | 500 µs | 499 µs | `make uc4` |
| Use case 4, mean steady error, L = 128 to 1,024 (before the DLL integrator change) | ≤ 0.05 dB | −0.022 to +0.007 dB | `make uc4` |
| NCO SFDR, 22 frequency words | ≥ 90 dBc | 109.1 dBc worst | `make test-nco_sfdr` |
| CORDIC angle, 493,272 vectors | ≤ 2 LSB of 16-bit turn | 0.82 LSB | `make test-freq_cordic` |
| Jump latency, degree 2 and 25 | < 64 cycles | 30 and 53 cycles | `make test-jump` |
| Segment table write, 32 segments back to back | ≤ 256 clocks | 111 clocks | `make test-freq_noise` |
| Interval finalisation, 32 channels together | ≤ 76,800 clocks | 5,674 clocks | `make test-freq_noise` |
| Clock at the slow corner, default build, after floorplan | 2.604 ns, no negative slack | +91 ps worst slack (in glj_ctrl) | `make synth-default` |
| Cells, default build | | 828,802 cells, 53 macros | `make synth-default` |

The synthesis of the default build is split by unit below (slow corner,
after floorplan, data pins only, slack in ps of paths into and out of each
unit). The ACQ_EN=0 FLL_EN=0 build has not been synthesized in full yet.

| Unit | Cells | Macros | Slack to | Slack from |
|---|---|---|---|---|
| glj_acq | 194,007 | 3 | 1,386 | 1,206 |
| glj_agc | 47,409 | 0 | 1,319 | 1,319 |
| glj_ctrl | 141,453 | 3 | 91 | 91 |
| glj_freq | 134,580 | 30 | 1,268 | 1,250 |
| glj_head | 15,980 | 0 | 1,633 | 1,130 |
| glj_interp | 158,123 | 12 | 1,215 | 1,215 |
| glj_jump | 27,445 | 0 | 1,954 | 1,973 |
| glj_nco | 50,796 | 0 | 1,287 | 1,287 |
| glj_track | 58,681 | 5 | 1,605 | 1,605 |

The use-case figures are from seed 1. Use case 3 (acquisition) has not been
measured at the top level.

## Known issues

Each line names the issue and its reason. Failing tests stay in the suite and
are listed in `dv/known_failures.txt`.

- Use case 3 (blind acquisition) has no top-level test yet. `glj_acq` passes
  its own testbench against an independent correlator model (`make
  test-acq_search` and three more), and START_ACQ, the queue and the handoff
  pass the control unit's tests with a model of `glj_acq`, but no committed
  top-level run acquires a channel, so the 95-of-100 and false-alarm figures
  are not measured.
- `make uc1_open`, `make uc4` and `make corners` were last run before the
  DLL integrator was changed to keep the fraction of its increments (the old
  integrator floored every increment and walked the code phase one way at low
  SNR). `make uc1` and `make uc2` were repeated after the change.
- `make uc4`: after a 30 dB step the AGC settles to 0.25 dB in 499 µs with
  128-sample blocks but takes 657, 891 and 1,957 µs with 256, 512 and
  1,024-sample blocks. The gain word applies 256 samples after its block, so a
  full correction per block rings. The loop gains need a tuned setting per
  block length.
- `make corners`: on truncated periods with ±10 ppm code Doppler the DLL lags
  by up to 0.41 chip for tens of milliseconds at the reset gains, and the
  design reads up to 0.015 chip below the model at −10 ppm.
- `interp_bias_narrow`: the early-late bias reaches 0.004 chip at half-spacing
  4/64. Spacings from 8/64 (the default) stay within 0.0013 chip.
- Records of one channel waiting in two of the record builder's source queues
  can leave out of event order (for example lock lost followed at once by
  STOP), which the specification forbids. No test shows it yet.
- Size: the default build synthesizes to 828,802 cells. The pipeline and
  control copies of the configuration are flops in every unit (glj_ctrl alone
  is 141,453 cells), and the acquisition correlator bank is about 159,000.
  `make pnr` has not been run, and layout of the full block would have to go
  unit by unit. glj_ctrl has only 91 ps of slack before placement.
- Coverage (line, branch and cover points) is not collected yet.
- Eight of the 30 mutants of `dv/mutants/mutants.tsv` are not killed. Seven
  were judged equivalent by reading and one (m21) touches a saturation flag
  that no test can set. None has been proved with eqy. They are listed with
  their reasons in `dv/mutants/known.tsv` and do not fail `make mutants`.
- Icarus cannot parse the RTL (named assignment patterns, unpacked array
  parameters, `inside`), so `make xstart` runs the Yosys netlist of the RTL
  in Icarus from unknown state.
- The record order of one channel across record sources is not covered by the
  formal proof of the record path, only its per-source order.
