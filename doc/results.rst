..
   ==========================================================================
   results.rst
   Measured accuracy of glj_top against the requirements
   ==========================================================================

#################################
Gilleleje-PSK measured accuracy
#################################

The accuracy figures of the use cases are measured on ``glj_top`` in
Verilator. The channelizer model of the testbench feeds every channel with a
pilot of known carrier offset and code phase, the reference model sees the
same samples, and each track record of the design is compared with the truth
and with the model's record of the same interval. The runs are long, so they
are kept out of ``make test`` and started by the make targets named in the
tables. Each target prints its figures with PASS or FAIL and writes them to
``build/accuracy/results.txt``.

1. Results
==========

The DLL integrator was changed after the runs below to keep the fraction of
its increments. ``make uc1`` and ``make uc2`` were repeated on the changed
design (seed 1): frequency RMS 1.386 Hz = 1.043 x CRB with every run clean
against the model and a design-to-model ratio of 1.0000, code-phase RMS
0.01216 chip, and the two-ray records within 0.00003 chip of the model. The
table below holds the figures of the earlier design, which still stand for
``uc1_open``, ``uc4`` and ``corners``.

The figures of the last run (seed 1) are listed below against the
requirements. Every run also checks each record against the model with the
tolerances of the verification plan, and no run was clean (section 4).

.. list-table:: Measured figures
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Frequency RMS error, default build
     - 1.15 x CRB
     - 1.387 Hz = 1.044 x CRB (1.329 Hz)
     - ``uc1``
   * - Frequency RMS, design over model, default build
     - 1 ± 0.05
     - 1.0010
     - ``uc1``
   * - Frequency RMS error, ACQ_EN = 0, FLL_EN = 0
     - 1.15 x CRB
     - 1.433 Hz = 1.069 x CRB (1.341 Hz)
     - ``uc1_open``
   * - Frequency RMS, design over model, ACQ_EN = 0, FLL_EN = 0
     - 1 ± 0.05
     - 1.0008
     - ``uc1_open``
   * - Code phase RMS error, fractional delays swept
     - 1/64 chip
     - 0.01256 chip (1/79.6)
     - ``uc2``
   * - Two-ray code phase, largest distance from the model
     - 1/128 chip
     - 0.0311 chip (FAIL)
     - ``uc2``
   * - Settling after a 30 dB step, worst, L = 128
     - 500 µs
     - 499 µs
     - ``uc4``
   * - Settling after a 30 dB step, worst, L = 256, 512, 1,024
     - 500 µs
     - 657, 891, 1,957 µs (FAIL)
     - ``uc4``
   * - Mean steady error, L = 128, 256, 512, 1,024
     - 0.05 dB
     - +0.007, -0.010, -0.018, -0.022 dB
     - ``uc4``
   * - Lock lost or lock flag falling after the steps
     - none
     - none in 896 records
     - ``uc4``
   * - Unwrap at 0.30 to 0.36 turn per segment, worst error
     - 5 x CRB, no slip
     - 2.21 x CRB, largest residual 0.4997 turn
     - ``corners``
   * - Truncated periods with ±10 ppm code Doppler, worst code phase error
     - 1/64 chip
     - 0.410 chip, model 0.368 chip (FAIL)
     - ``corners``
   * - ±10 ppm code Doppler over 900 segments, worst code phase error
     - 1/64 chip
     - 0.0168 chip, model 0.0084 chip (FAIL)
     - ``corners``

Use case 3 (acquisition) is not measured, because acquisition is not built in
this release. Use case 5 belongs to the top-level tests.

2. Conditions
=============

2.1 Trials
----------

A trial is one channel from START_AT to its first track records. The start
is a known start at the true code phase, 1,000 samples ahead. Trials run as
32 concurrent channels in random runs of 1 to 64 samples at one sample per
clock, and 200 trials take seven runs. A channel that has delivered its
records is stopped and leaves the stream. The draw of a trial depends only on
the seed and the trial number, so any run can be repeated alone.

The trial conditions of use cases 1 and 2 are listed below.

.. list-table:: Trial conditions
   :header-rows: 1

   * - Item
     - Value
   * - Ec/N0
     - -17 dB, AWGN shaped by the channelizer's RRC filter
   * - Carrier offset
     - Uniform within ±2 kHz, random phase, ``CH_NCO_FREQ`` = 0 in both builds
   * - Code
     - Full-period LFSR pair of degree 10 to 18, no code Doppler
   * - Delay
     - Uniform over 0 to 1,023 chips (use case 1), or an integer plus
       k/64 chip with k = trial mod 64 (use case 2)
   * - Two-ray channel
     - 32 channels, second ray 0.75 chip later at -10 to -3 dB and random
       phase, two intervals each
   * - Level
     - -15 dBFS (the AGC setpoint level), AGC off
   * - Registers
     - Reset values, except ``LOCK_THRESHOLD`` = 1 and ``LOCK_CFG`` with
       ``LOCK_MAX`` = 64, ``LOCK_TRACK`` = 32, ``PULLIN_LIMIT`` = 256
   * - Measurement
     - Track interval 0, N = 150 (10 ms)

The lock threshold of 1 makes every segment good, so the track decision falls
on segment 31 in every trial. A decision taken on a magnitude at the
threshold would otherwise start the design's interval on another segment than
the model's.

2.2 Figures and bounds
----------------------

The frequency error is the record frequency (2^-40 cycle per sample at
7.68 Msps) less the true carrier offset. The bound is the tone-frequency CRB
for N segment phases,

   var(omega) = 6 / (SNR N (N^2 - 1)),   omega in radians per segment,

at the SNR of a segment's prompt sum,

   SNR = 256 p(0)^2 Ec/N0 sinc^2(f_r T) / (1 + S Ec/N0),

where p(0) = 1.0601 is the peak of the unit-energy RRC pulse, S = 0.0162 is
the power of the neighbouring chips' tails at a chip centre, T is the segment
(66.7 µs) and f_r is the rotation left over the interval (the record
frequency less the NCO frequency in force). The bound of a run is the RMS of
the trials' bounds. At -17 dB the segment SNR is 7.59 dB and the bound is
1.329 Hz. The open build measures the full offset, so its sinc loss raises
the bound to 1.341 Hz.

The code phase error is the record's code phase less the true code phase at
its ``S_ref``, on the circle of the period, plus the code Doppler times half
the mean offset of the middle chips from ``S_ref``. It is taken at each
record's own ``S_ref``, so a design and a model that differ by one sample are
both judged against the truth.

2.3 Level steps
---------------

Use case 4 runs 32 channels per block length at -17 dB with the AGC at its
reset settings (``AGC_KP`` = 256, ``AGC_KI`` = 0, 3 dB attack above 16
full-scale values) and ``INTERVAL_N`` = 32. Each channel starts 5 dB either
side of the setpoint level, steps up by 30 dB 60,000 samples after its
start and back down 40,000 samples later. The output power is the
channelizer's mean power (signal plus noise) times the gain in force, sample
by sample, against ``AGC_SETPOINT``. The settling time is the time from the
step to the first sample within 0.25 dB. The mean steady error is the mean of
the output power error over the second half of each hold.

2.4 Corners
-----------

The corner runs are listed below.

.. list-table:: Corner runs
   :header-rows: 1

   * - Corner
     - Build
     - Channels
   * - Unwrap
     - ACQ_EN = 0, FLL_EN = 0
     - 32 at Ec/N0 0 dB, carrier ±0.30 to ±0.36 turn per segment (4.5 to
       5.4 kHz), NCO at 0, two intervals of 150
   * - Period wrap
     - Default
     - 32 at Ec/N0 0 dB, periods 3 to 2,047, code Doppler ±10 ppm, half of
       them started on the last chip of the period, two intervals of 150
   * - Code Doppler
     - Default
     - 16 at Ec/N0 -3 dB, code Doppler ±10 ppm, six intervals of 150

The second-order unwrap tracker pulls in from a cold start up to about
0.365 turn per segment, so the unwrap corner stays below that. Its residual
then reaches nearly half a turn in the first segments.

3. Reference model against theory
=================================

``make check_model`` reads the trial logs and judges the model's own records
against the bounds of section 2.2. The results are listed below.

.. list-table:: Model against theory
   :header-rows: 1

   * - Figure
     - Expected
     - Measured
   * - Frequency RMS over CRB, default build
     - 0.85 to 1.15
     - 1.043
   * - Frequency RMS over CRB, open build
     - 0.85 to 1.15
     - 1.068
   * - Mean prompt magnitude over the Rician mean of the segment SNR
     - 1 ± 0.03
     - 0.998
   * - Code phase RMS over the coherent-residual Monte Carlo (0.01254 chip)
     - 1 ± 0.15
     - 0.970
   * - Code phase RMS over the CRB of the samples (0.01045 chip)
     - at least 0.85
     - 1.163

The prompt magnitudes confirm the segment SNR that the frequency bound
assumes.

4. Design against the model
===========================

The design meets the frequency figures and matches the model's RMS to 0.1%,
but its records differ from the model's beyond the tolerances of the
verification plan. The cases below are all taken with seed 1.

.. list-table:: Suspected design failures
   :header-rows: 1

   * - Case
     - Expected (model)
     - Seen (design)
   * - Single ray at +10 dB, delay 837.010 chip (channel 10 of a
       ``uc2 +ecn0=10 +delay_step=0.001`` run), interval 0
     - ``S_ref`` 56624, middle chip 0.019 sample after it
     - ``S_ref`` 56623. Every delay fraction up to 0.010 chip gives one
       sample less, so the design's chips sit about 0.02 sample earlier.
   * - -17 dB, ``uc1`` trial 128, channel 0, ``S_ref`` 56564
     - Frequency -69401076 (2^-40 cycle per sample)
     - -69431619, 119 NCO units away (tolerance 8.7). Over 200 trials the
       RMS difference is 38 NCO units and the code phase is 0.0027 chip
       later than the model's in every trial.
   * - -17 dB, ``uc1`` run 0, channel 26, track event
     - Index 17389, segment 31
     - 17388. Nine of 200 trials also report ``S_ref`` one sample earlier.
   * - Two-ray at +10 dB, channel 5 of a ``tworay +ecn0=10 +intervals=5``
       run
     - Code phase of intervals 0 to 4
     - -0.006, -0.016, -0.020, -0.024, -0.026 chip away, so the design's
       DLL settles on another point
   * - ``corners`` code Doppler, channel 13 at -10 ppm, interval 2,
       ``S_ref`` 210170
     - 6777.6181 chip (truth 6777.6197)
     - 6777.6030 chip. Every channel at -10 ppm reads 0.005 to 0.015 chip
       low, and the +10 ppm channels agree within 0.005 chip.
   * - ``corners`` code Doppler, channel 8, interval 0
     - Mean prompt magnitude 602.1
     - 612, with the DLL lagging about 0.17 chip
   * - Every START_AT and STOP (for example 0x00000001 to 0x800)
     - PSLVERR 0
     - PSLVERR 1, although the command takes effect

The cases share one explanation that the ports cannot confirm: the design's
DLL converges on a timing about 0.01 chip earlier than the model's, and it
responds differently while lagging. The coherent residual hides the offset
at high SNR on a single ray, and shows it at -17 dB, on two rays and under
code Doppler.

Two results are properties of the specified loops rather than of the design.
With the reset DLL gains, ±10 ppm of code Doppler leaves the DLL lagging by
up to 0.22 chip for about 60 ms, and with a period of 3 chips the coherent
residual cannot correct that lag (the model misses by 0.37 chip). With
``AGC_KP`` = 256 the AGC corrects the whole error in one block, but the gain
applies 256 samples after the block, so the next blocks still see the old
gain. At 128 and 256 samples the loop rings, and 54% and 25% of the steady
samples lie outside 0.25 dB. At 1,024 samples the 3 dB attack and the mixed
blocks stretch the settling to 2 ms.

5. Runs
=======

The runs behind this document were made with the commands below, on a shared
8-core machine. With 4 parallel simulations a use-case target takes 5 to
8 minutes including the build.

.. list-table:: Commands
   :header-rows: 1

   * - Command
     - Content
   * - ``make uc1``, ``make uc1_open``
     - Seven runs of 32 trials each build
   * - ``make uc2``
     - Seven runs of 32 trials and one two-ray run
   * - ``make uc4``
     - One run per block length
   * - ``make corners``
     - Three runs
   * - ``make check_model``
     - The model against theory, from the logs above
   * - ``make accuracy``
     - All of the above in turn

The variables ``ACC_JOBS`` (parallel simulations, 4) and ``ACC_SEED`` (1) can
be set on the command line. Only seed 1 has been run.
