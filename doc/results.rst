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

The figures of the last runs (seed 1) are listed below against the
requirements. The DLL figures were measured with the reset gains (DLL_KP
2,048, DLL_KI 32,768) and the AGC figures with the gains of
section 8.1 of the specification. Every run also checks each record against
the model with the tolerances of the verification document, and every run
below was clean against the model, whose chips follow the fixed point of the
specification (section 1.1 below). Every run was made on the RTL as it
stands.

.. list-table:: Measured figures
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Frequency RMS error, default build
     - 1.15 x CRB
     - 1.383 Hz = 1.041 x CRB (1.329 Hz)
     - ``uc1``
   * - Frequency RMS, design over model, default build
     - 1 ± 0.05
     - 1.0000
     - ``uc1``
   * - Frequency RMS error, ACQ_EN = 0, FLL_EN = 0
     - 1.15 x CRB
     - 1.421 Hz = 1.059 x CRB (1.341 Hz)
     - ``uc1_open``
   * - Frequency RMS, design over model, ACQ_EN = 0, FLL_EN = 0
     - 1 ± 0.05
     - 1.0000
     - ``uc1_open``
   * - Code phase RMS error, fractional delays swept
     - 1/64 chip
     - 0.01326 chip (1/75.4)
     - ``uc2``
   * - Two-ray code phase, largest distance from the model
     - 1/128 chip
     - 0.00001 chip
     - ``uc2``
   * - Settling after a 30 dB step, worst, L = 128, 256
     - 500 µs
     - 340, 357 µs
     - ``uc4``
   * - Settling after a 30 dB step, worst, L = 512, 1,024
     - 500 µs
     - 523, 723 µs (FAIL)
     - ``uc4``
   * - Mean steady error, L = 128, 256, 512, 1,024
     - 0.05 dB
     - +0.002, -0.010, -0.008, -0.006 dB
     - ``uc4``
   * - Lock lost or lock flag falling after the steps
     - none
     - none in 896 records
     - ``uc4``
   * - Unwrap at 0.30 to 0.36 turn per segment, worst error
     - 5 x CRB, no slip
     - 2.20 x CRB, largest residual 0.4997 turn
     - ``corners``
   * - Truncated periods with ±10 ppm code Doppler, worst code phase error
     - 1/64 chip
     - 0.0104 chip (period of 3 chips), model within 0.00001 chip
     - ``corners``
   * - ±10 ppm code Doppler over 900 segments, worst code phase error
     - 1/64 chip
     - 0.0054 chip, model within 0.00001 chip
     - ``corners``

Use case 3 (acquisition) is measured by its own runs (section 6). Use case 5
belongs to the top-level tests.

1.1 Use case 4 against the model
--------------------------------

The model forms the chips in the fixed point of sections 6.1 to 6.3 of the
specification, so its segment sums are those of a design that follows it.
All four ``uc4`` runs agree with the model. Every one of the 896 track
records has the model's frequency to within 0.005 NCO units, about one LSB
of the record field, and its code phase lies within 3.4e-5 chip of the
model's.

Before the chip rounding was specified, two records differed by more than
T_N (33.5 NCO units at N = 32). They are listed below as they were seen then
(seed 1, frequencies in 2^-40 cycle per sample). Both agree with the model in
the present runs.

.. list-table:: Use case 4 records that differed before the chip rounding was specified
   :header-rows: 1

   * - Run, channel, interval
     - Earlier model
     - Design
   * - Block length 128, channel 14, interval 6, ``S_ref`` 124,648
     - -268,384,520.3
     - -268,374,270
   * - Block length 1,024, channel 21, interval 5, ``S_ref`` 109,304
     - -29,245,011.3
     - -29,234,982

The first came from a late magnitude whose sum lay within a few thousandths
of an LSB of its rounding point, and the second from prompt sums of 5.2 and
2.2 LSB just after the 30 dB step. Neither needs a tolerance that depends on
the magnitude of a segment.

2. Conditions
=============

2.1 Trials
----------

A trial is one channel from START_AT to its first track records. The start
is a known start at the true code phase, 1,000 samples after the channel's
next sample when the start is written. Trials run as 32 concurrent channels
in random runs of 1 to 64 samples at one sample per clock, and 200 trials
take seven runs. A channel that has delivered its records is stopped and
leaves the stream. The draw of a trial depends only on the seed and the trial
number, so any run of 32 trials can be repeated alone.

A single trial can be run alone with the plusargs ``+first`` and ``+count``
of the accuracy simulator, but it is then given other samples than in its
run, for two reasons. The channelizer keys the noise of a channel by the
trial's noise seed and by the channel number, and a trial run alone is placed
on channel 0. START_AT also moves, because the number of samples a channel
has received when its start is written depends on the other channels of the
run. The records then differ, while the design and the model agree in both
runs. Trial 17 of ``uc2_0`` (seed 1, reset DLL gains) runs on channel 17,
which had received no sample before its start, and starts at 1,000. Alone,
its channel receives one sample per clock until the start, which puts
START_AT at 1,199. Segments are made of whole chips from the first chip after
START_AT, and every segment ends 200 samples later than in the run. The
``S_ref`` of 56,616 quoted for this trial in section 4 belongs to the run at
DLL gains of 4,096 and 16,384. The order of the stream is seeded from the
clock count at which it starts, and the two extra register writes of that run
delay it, which moves START_AT to 1,063.

The records of trial 17 in its run and alone are listed below, together with
alone runs that take the channel, START_AT or both from the run. Frequencies
are in 2^-40 cycle per sample, and the track decision falls on segment 31 in
every run.

.. list-table:: Trial 17 of ``uc2_0`` in its run and alone
   :header-rows: 1

   * - Run
     - Channel
     - START_AT
     - End of segment 31
     - ``S_ref``
     - Design frequency
     - Model frequency
   * - In ``uc2_0``
     - 17
     - 1,000
     - 17,388
     - 56,552
     - 17,382,976
     - 17,382,976.3
   * - Alone
     - 0
     - 1,199
     - 17,588
     - 56,752
     - 17,841,400
     - 17,841,399.6
   * - Alone, START_AT of the run
     - 0
     - 1,000
     - 17,388
     - 56,552
     - 17,772,026
     - 17,772,025.7
   * - Alone, channel of the run
     - 17
     - 1,199
     - 17,588
     - 56,752
     - 17,414,811
     - 17,414,811.4
   * - Alone, channel and START_AT of the run
     - 17
     - 1,000
     - 17,388
     - 56,552
     - 17,382,976
     - 17,382,976.3

The last three runs were made from a probe build of the testbench that is not
kept in the repository, which places a trial on a given channel and writes a
given START_AT. Run on its own channel from its START_AT in ``uc2_0``, each
of the 32 trials of that run gives the design and model records of the run
bit for bit, and the model's magnitudes, angles and DLL rates of all 5,859
segments of the run are the same as well. The same holds for trial 17 at DLL
gains of 4,096 and 16,384. A trial's records therefore do not depend on the
traffic of the other channels.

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

Use case 4 runs 32 channels per block length at -17 dB with ``AGC_KP`` set
to the recommended gain of the block length (64, 96, 192 and 256 for 128 to
1,024 samples), ``AGC_KI`` = 0, the reset attack settings (3 dB attack above
16 full-scale values) and ``INTERVAL_N`` = 32. Each channel starts 5 dB either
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

The corner runs use the reset DLL gains (DLL_KP = 2,048, DLL_KI = 32,768).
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
     - 1.041
   * - Frequency RMS over CRB, open build
     - 0.85 to 1.15
     - 1.059
   * - Mean prompt magnitude over the Rician mean of the segment SNR
     - 1 ± 0.03
     - 0.992 and 0.991
   * - Code phase RMS over the coherent-residual Monte Carlo (0.01254 chip)
     - 1 ± 0.15
     - 1.057
   * - Code phase RMS over the CRB of the samples (0.01045 chip)
     - at least 0.85
     - 1.268

The prompt magnitudes confirm the segment SNR that the frequency bound
assumes.

4. Design against the model
===========================

The cases below were found with seed 1 on the design before its DLL
integrator kept the fraction of its increments. That design met the
frequency figures and matched the model's RMS to 0.1%, but its records
differed from the model's beyond the tolerances of the verification
document.
Every run of use cases 1 and 2 and of the corners on the current design is
clean against the model. The cases are kept because the ports alone do not
show which of them the integrator change removed.

.. list-table:: Design against the model before the integrator change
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
   * - Every START_AT and STOP (for example 0x00000001 to 0x800)
     - PSLVERR 0
     - PSLVERR 1, although the command takes effect

The cases share one explanation that the ports cannot confirm: the design's
DLL converges on a timing about 0.01 chip earlier than the model's, and it
responds differently while lagging. The coherent residual hides the offset
at high SNR on a single ray, and shows it at -17 dB, on two rays and under
code Doppler.

The code Doppler cases of the earlier corner runs came from the integrator
that floored its increments, and the changed design follows the model there.

Two results are properties of the specified loops rather than of the design.
With DLL gains of 256 and 200, ±10 ppm of code Doppler left the DLL lagging
by up to 0.23 chip for tens of milliseconds. The coherent residual removes
such a lag on long codes but not on a truncated period of a few chips, whose
correlation differs from the one DISC_GAIN assumes, and at a period of
3 chips the model missed by 0.37 chip. At 1,024 and 4,096 the first interval
of that channel (-10 ppm) still missed by 0.092 chip and the second by
0.028 chip, and gains of 4,096 and 16,384 left 0.025 chip. That code's
correlation slope is 0.34 of a long code's (section 7.3 of the
specification), so the loop and the residual work at a third of their gain.
The studies at gains of 256 and 200 and of 1,024 and 4,096 were run on an
earlier RTL and have not been repeated on the RTL as it stands. The reset gains of 2,048 and 32,768 bring the channel to 0.0104 chip
(``make corners``). The worst period-wrap record of seed 2 lies at
0.0095 chip on a period of 3 chips and that of seed 3 at 0.0042 chip on a
period of 511 (``make corners ACC_SEED=2`` and ``ACC_SEED=3``). With blocks of
512 and 1,024 samples the AGC settles a 30 dB step in two corrections and a
finishing one. Each correction lands a block plus 256
samples after the last, so at 1,024 samples only three fit in 500 µs. The
level of a 1,024-sample block of filtered noise spreads by about 0.19 dB,
so the finishing correction falls outside 0.25 dB about once in five, and the
channels that need a fourth settle in 723 µs. Every channel of a run steps at
the same point of its block, so a run measures a single step phase per block
length.

At DLL gains of 4,096 and 16,384, ``make uc2 ACC_PLUSARGS="+dll_kp=4096
+dll_ki=16384"`` found two records whose frequency differed from the model's
by more than T_N (8.7 NCO units at N = 150), while the model's chips were
unrounded. With the chip rounding of sections 6.1 to 6.3 in the model the
same run is clean, every record within 0.005 NCO units of the model's. The
design gives the same values for the two records as before, and the model now
expects them (seed 1, -17 dB, frequencies in 2^-40 cycle per sample).

.. list-table:: Records at DLL gains of 4,096 and 16,384
   :header-rows: 1

   * - Run, trial, channel, interval
     - Earlier model
     - Design
     - Model now
   * - ``uc2_0``, single ray, trial 17, channel 17, interval 0, ``S_ref``
       56,616
     - 17,432,928.3
     - 17,430,260
     - 17,430,260.0
   * - ``uc2_tworay``, trial 20, channel 20, interval 1, ``S_ref`` 133,411
     - 117,724,868.1
     - 117,727,307
     - 117,727,306.6

The test ``top_dll_gains`` of ``make test`` keeps these gains under the
comparison with the model, on four channels at -3 to +3 dB.

Before the model took the chip rounding, both records were traced from the
design's side. The design's sums at the input
of ``glj_freq`` and its angles, magnitudes, discriminators, DLL rates and FLL
corrections were logged per segment next to the model's, from a probe build
of the testbench that is not kept in the repository. Each difference starts
from one early or late magnitude in interval 0 that rounds the other way. Up
to that segment the chip times and DLL rates of the design and the model are
equal, and their early and late magnitudes before the rounding differ by
0.0046 LSB RMS (0.015 LSB at most), as expected from the rounding of the
design's chips. The two crossings are listed below, with the
discriminator in units of 2^-15 and the rate, which takes effect two
segments later, in units of 2^-24 sample per chip.

.. list-table:: First magnitude rounding the other way
   :header-rows: 1

   * - Channel, segment
     - Magnitude
     - Design before rounding
     - Model before rounding
     - Discriminator, design and model
     - Rate, design and model
   * - 17, segment 165
     - Early
     - 180.49914 (180)
     - 180.50152 (181)
     - -183, -274
     - -117, -209
   * - 20, segment 106
     - Late
     - 113.49898 (113)
     - 113.50313 (114)
     - -984, -840
     - -849, -703

A rate step of about 90 units moves the chips of the next segment by
1.4e-3 sample at DLL_KP = 4,096, four times as far as at the reset gains.

* Channel 17. From segment 167 the design's chips lie up to 0.0037 sample
  later than the model's, magnitudes in segments 169 and 172 to 181 then
  round the other way as well, and by segment 180 the chips lie 0.013
  sample earlier. Segment 176 (j = 143 in the interval) is a fade, with a
  prompt magnitude of 8 LSB and early and late magnitudes of 28 and 24, and
  its angle moves by 311 LSB. This segment alone moves F by -9.7 NCO units,
  and segments 179 and 180 (64 and 41 LSB) by a further -3.4 units. The segments from 165 on move F by -10.5 units in all. The FLL
  corrections in force differ by 8 units from the pull-in floors, which F
  offsets to within 0.1 unit as section 3.2 of the verification document
  expects.
* Channel 20 (two rays). The crossing lies in interval 0, whose record
  agrees within 0.9 NCO units. The loops stay apart, and further crossings
  in segments 190, 227, 292, 298, 302, 304 and 313 leave the design's chips
  0.0012 to 0.0018 sample later over segments 198 to 228 and 0.0013 to
  0.0050 sample earlier over segments 294 to 310. On two rays the prompt
  angle follows the timing, so the angles of these segments move by up to
  37 and 34 LSB against the offset of 6 LSB that the other segments share,
  with opposite signs at the two ends of the interval. Both groups move F
  the same way, by 9.5 units in all, with no segment contributing more than
  0.7 unit. The FLL corrections differ by 3 units, which F
  offsets.

With the model made to round just these two magnitudes as the design does
(a local change, not kept), no later early or late magnitude rounds
differently. The
record of channel 17 then differs from the model's by 0.01 NCO units and
that of channel 20 by 0.13 units, and both runs are clean.

Both records therefore followed from the rounding of the interpolated and
derotated chips, which the specification left open at the time. The higher
gains carry a one-LSB difference of an early or late magnitude four times as
far into the chip times, and a faded or two-ray prompt sum turns that timing
into angle. Sections 6.1 to 6.4 of the specification now fix that rounding,
the model follows it, and the sums of design and model are equal.

5. Runs
=======

The runs behind this document were made with the commands below, on a shared
8-core machine. With 3 parallel simulations each target took 5 to 7 minutes
including the build.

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
   * - ``make corners`` and ``make uc2`` with ``ACC_PLUSARGS="+dll_kp=4096
       +dll_ki=16384"``, ``make uc2`` with ``ACC_PLUSARGS="+dll_kp=2048"``
     - The DLL gain studies of section 4, each with its own ``ACC_ROOT``

The variables ``ACC_JOBS`` (parallel simulations, 4), ``ACC_SEED`` (1) and
``ACC_PLUSARGS`` (plusargs for every run, none) can be set on the command
line. ``+dll_kp`` and ``+dll_ki`` write the DLL gains before the channels
start. Every target has been run on seed 1, and ``make corners`` also on
seeds 2 and 3.

6. Blind acquisition
====================

Use case 3 is measured on ``glj_top`` in Verilator. Each trial programs one
channel, writes START_ACQ and judges the channel's first acquisition record.
A trial is acquired when the record is detected and the position of peak 0
lies within half a chip of the true code phase at S0, on the circle of the
period. Every noise-only search that is detected counts as a false alarm.
Every trial draws its carrier offset uniformly within ±2 kHz, the residual
that use case 1 leaves after a donor change, and the NCO stays at 0 Hz, so
the whole offset reaches the capture.

``make uc3`` runs 100 trials and 100 noise-only searches on seed 1 and
judges the two counts against the targets. ``make uc3_long`` runs 1,000 of
each on seed 2, so its draws are independent of those of ``make uc3``, and
gives both probabilities with 95 % Clopper-Pearson intervals. It runs
outside CI. Both print their figures with PASS or FAIL and append them to
``results.txt`` in their build directories (``build/vuc3`` and
``build/vuc3_long``). A simulation of 50 trials takes about 40 s of CPU time
with or without the pilot, and one of 25 trials about 24 s, so ``make uc3``
needs under 3 CPU-minutes and ``make uc3_long`` about 32. With 2 parallel
simulations they took 2.5 minutes including the build and 16 minutes.
The figures are listed below with the Monte Carlo of
section 6.3 and the theory of section 6.2.

.. list-table:: Acquisition figures
   :header-rows: 1

   * - Figure
     - Target
     - Measured or predicted
     - Make target
   * - Trials acquired in one dwell, of 100
     - at least 95
     - 97 (PASS)
     - ``make uc3``
   * - False alarms in 100 noise-only searches
     - at most 1
     - 0 (PASS)
     - ``make uc3``
   * - Position of peak 0 less the true code phase, detected trials
     - within half a chip
     - +0.0209 chip mean, 0.256 chip worst
     - ``make uc3``
   * - Probability of acquisition in one dwell
     - 0.95
     - 959 of 1,000 = 0.959 (0.945 to 0.970)
     - ``make uc3_long``
   * - False-alarm probability per search
     - 0.01
     - 4 of 1,000 = 0.0040 (0.0011 to 0.0102)
     - ``make uc3_long``
   * - Probability of acquisition, sample-level Monte Carlo of the
       specified design, 1,000 searches
     -
     - 0.951 (0.936 to 0.963)
     - ``make acq_mc ACQ_MC_SEARCHES=1000``
   * - False-alarm probability, the same Monte Carlo
     -
     - 0.007 (0.003 to 0.014)
     - ``make acq_mc ACQ_MC_SEARCHES=1000``
   * - Probability of acquisition, theory of the best cell
     -
     - 0.955
     - ``make acq_theory``
   * - False-alarm probability, theory of independent cells
     -
     - 0.0099
     - ``make acq_theory``

The Monte Carlo intervals are Wilson score intervals at 95 %. The figures of
``make uc3_long`` come from a complete run with 25 trials per simulation, the
default of ``UC3_LONG_CHUNK``. Its acquisition and false-alarm probabilities lie
inside the intervals of the Monte Carlo, and the theory lies inside the
interval of the run. The position error of its 959 detections was +0.0033 chip
on average and 0.337 chip at worst.

With offsets up to ±2 kHz the design as specified acquires with a
probability close to 0.95, so the count target of 100 trials has no margin.
At a probability of 0.951 a run of 100 trials falls below 95 acquisitions
with probability 0.37, and at a false-alarm probability of 0.007 a run
raises more than one false alarm with probability 0.16. The pass of
``make uc3`` on seed 1 (97 acquired) is therefore not evidence of margin.
Each of the three misses of that run (trials 73, 82 and 97 at 1,400, 813
and 748 Hz) had its peak 0 within a quarter chip of the true phase, with
E0 · cells / noise sum at 2.103, 2.260 and 2.503, below the threshold of
2.578. No noise-only search exceeded 2.493. The first 100 trials of the
``make uc3_long`` run on seed 2 acquired 93. Margin needs a change of the
specification (threshold, dwells or frequency bins).

6.1 Conditions
--------------

The trial conditions are listed below.

.. list-table:: Acquisition trial conditions
   :header-rows: 1

   * - Item
     - Value
   * - Ec/N0
     - -20 dB, AWGN shaped by the channelizer's RRC filter
   * - Carrier offset
     - Uniform within ±2 kHz (``UC3_CARRIER``, default 2000) with a random
       phase, ``CH_NCO_FREQ`` = 0
   * - Code
     - Full-period LFSR pair of degree 12 to 18 (4,095 to 262,143 chips), no
       code Doppler
   * - Window
     - 1,024 chips from a random offset W0. The true code phase at S_A is
       uniform over W0 to W0 + 1,023.5 chips.
   * - Level
     - -15 dBFS, AGC off, so the reset ``AGC_SETPOINT`` gives shift 11 and a
       noise deviation of 2.01 steps
   * - Registers
     - Reset values, except ``ACQ_CFG`` = 0 (no retry, no re-acquisition).
       ``ACQ_THRESHOLD`` keeps its reset value 0x2940.
   * - Noise-only searches
     - Draws of their own with the pilot switched off, as many as the
       trials

Every draw of a trial, the carrier included, comes from the trial's own
seed, so a trial is the same in every run of the same seed, and the offset
range does not change the other draws. Up to 32 channels are started in one
batch with the input held. After 4,096 clocks every channel takes one sample
in channel order, so the channels join the queue in that order, and the batch
then shares the stream in random runs for 4,096 clocks, which makes S0 differ
from S_A. The channel at the head of the queue is then fed alone until 9,216
of its samples have passed since the search ahead of it ended, and the input
rests during the search. A detected channel is stopped after its record, so
the handoff is not part of these runs. Each record is also checked for its
attempt number, for h0 against S0 and S_A, and for the index of the started
event.

The make variables are listed below.

.. list-table:: Make variables of the acquisition runs
   :header-rows: 1

   * - Variable
     - Default
     - Content
   * - ``UC3_SEED``, ``UC3_JOBS``
     - 1, 2
     - Seed and parallel simulations of ``make uc3``
   * - ``UC3_CARRIER``
     - 2000
     - Carrier offset bound in Hz of every run and of the Monte Carlo
   * - ``UC3_LONG_SEED``, ``UC3_LONG_JOBS``
     - 2, 4
     - Seed and parallel simulations of ``make uc3_long``
   * - ``UC3_LONG_TRIALS``, ``UC3_LONG_CHUNK``
     - 1,000, 25
     - Trials of each kind and trials per simulation of ``make uc3_long``
   * - ``ACQ_MC_SEARCHES``, ``ACQ_MC_JOBS``
     - 2,000, 4
     - Searches of each kind and processes of ``make acq_mc``

A run that had to be stopped is judged from the trial logs it left with
``dv/acquisition/acquisition.py --from-logs`` and the arguments of the run.
Only whole log lines count, and the run then fails as incomplete.

6.2 Theory
----------

``make acq_theory`` runs ``dv/theory/acq_theory.py``, which checks the
threshold against its formula and predicts the counts. The gamma(16, 1/16)
upper quantile at 0.01 / 4,088 is 2.57803, which rounds to 0x2940 in Q4.12,
so the reset value agrees with the specification. With independent cells the
false-alarm probability of a 1,024-chip search is 0.0099.

The losses are referred to 256 Ec/N0 per dump, and they are listed below.
That reference is not a bound here, because the noise is shaped by the same
RRC as the pilot and a whitening filter would reach 1.22 times it.

.. list-table:: Loss budget at -20 dB Ec/N0
   :header-rows: 1

   * - Item
     - dB
   * - Ordinary cell at its best alignment, a quarter chip before its
       hypothesis phase
     - +0.34
   * - Ordinary cells alone, mean and worst over the true offset
     - +0.05, -0.60
   * - Ordinary and straddle cells, mean and worst over the true offset
     - +0.18, +0.01
   * - 4-bit capture with shift 11
     - -0.05
   * - Carrier of 2 kHz over a 256-chip dump
     - -0.26
   * - Carrier uniform within ±2 kHz, mean over the offset
     - -0.08

With 16 dumps a cell energy over its noise mean follows a noncentral
chi-square distribution of 32 degrees of freedom. Averaged over the true
offset, the best cell within half a chip crosses the threshold and stays
above every noise cell with probability 0.962 at 0 Hz, 0.938
at 2 kHz and 0.955 averaged over a carrier uniform within ±2 kHz
(Simpson's rule on five offsets). A Monte Carlo of 2,000 whole searches at
the correlator level at 0 Hz, which keeps the correlation of neighbouring
cells and the window's own noise floor, detects with probability 0.973 and
raises a false alarm with probability 0.009 per search.

6.3 Sample-level Monte Carlo
----------------------------

``make acq_mc`` runs ``dv/theory/acq_theory.py --monte-carlo``, a NumPy
model of whole searches that shares no code with the RTL or with the
reference model. It draws a random chip sequence for I and Q, places the
pilot with the unit-energy RRC of the channelizer, adds RRC-shaped noise at
the level and Ec/N0 of section 6.1 and applies the carrier offset. The
fixed-point steps of the design follow, each one switchable:

* input: rounding and saturation to the 16-bit input samples,
* derotation: an NCO at a random frequency within ±1 MHz, with sine and
  cosine rounded to 2^-17 and the products rounded half up as in section 6.3
  of the specification (the runs have ``CH_NCO_FREQ`` = 0, where the
  derotation is exact),
* capture: the 4-bit quantiser of section 11.2 of the specification with
  shift 11,
* straddle weight: 19/64 in place of 0.29531, the weight that gives a
  straddle cell the noise mean of an ordinary cell,
* straddle floor: the straddle energy of each dwell rounded down,
* threshold: 0x2940 in Q4.12 in place of the exact quantile 2.578033.

With every step off, the correlators are exact and the cells, batches, noise
sum, threshold rule and peak 0 are those of section 11.3 of the
specification. The correlators of all 2,048 hypotheses and 16 dwells are
formed by FFT. Peak 0 is the first cell of largest energy in hypothesis
order, which is the cell the specified peak list ranks first. The
configurations of a run see the same codes, noise and offsets, so their
differences are paired.

The loss of each effect is listed below from a run of 1,000 signal and
1,000 noise-only searches (``make acq_mc ACQ_MC_SEARCHES=1000``). The
ideal configuration has every fixed-point step off and the carrier on. A
change in acquisitions counts the searches gained less the searches lost
against the ideal configuration. The SNR is the mean energy of the best cell
within half a chip over the mean cell, less one, against the ideal
configuration.

.. list-table:: Losses of the specified design, 1,000 searches
   :header-rows: 1

   * - Configuration
     - Acquired
     - False alarms
     - Change in acquisitions
     - SNR (dB)
   * - Ideal
     - 957
     - 5
     - 0
     - 0.000
   * - Design, every step on
     - 951
     - 7
     - -6
     - -0.054
   * - Ideal with the 4-bit capture only
     - 951
     - 7
     - -6
     - -0.050
   * - Ideal with the straddle weight only
     - 957
     - 5
     - 0
     - -0.004
   * - Ideal with input rounding, derotation, straddle floor or threshold
       rounding only
     - 957
     - 5
     - 0
     - 0.000
   * - Design without the 4-bit capture
     - 957
     - 5
     - 0
     - -0.004
   * - Design without the carrier offset
     - 968
     - 7
     - +11
     - +0.030
   * - Design with shift 10 (noise deviation 4.02 steps)
     - 945
     - 6
     - -12
     - -0.059
   * - Design with shift 12 (noise deviation 1.00 step)
     - 937
     - 7
     - -20
     - -0.203
   * - Design with a step of 2/3 of 2^11 (noise deviation 3.01 steps)
     - 953
     - 6
     - -4
     - -0.029

The 4-bit capture is the only fixed-point step with a measurable loss, 0.05
dB and 6 of 1,000 acquisitions. It changes 2 of the 1,000 noise-only
searches as well. The carrier offset costs 0.08 dB on average and 17 of
1,000 acquisitions against the design at 0 Hz. Every other step is within
0.004 dB and changes no decision. Shift 11 is the best power-of-two step for
this level, so the capture loss is a property of the specified quantiser and
not of the design. A step of 2/3 of 2^11, which would need a change of
section 11.2 of the specification and a multiply by 3 in the capture, would
recover 0.025 dB and 2 of 1,000 acquisitions.

6.4 Design against the specification
------------------------------------

The RTL trials are compared with the design configuration of the Monte
Carlo through the statistic E0 · cells / noise sum, which carries more
information than the decisions. ``make acq_mc`` reads the trial logs of
``build/vuc3`` and ``build/vuc3_long`` for this. The comparison below is
from its default run of 2,000 searches of each kind (``ACQ_MC_JOBS=2``, 139 s)
on the logs of the ``make uc3`` and ``make uc3_long`` runs of section 6.

.. list-table:: RTL trials against the sample-level Monte Carlo
   :header-rows: 1

   * - Statistic
     - RTL
     - Monte Carlo
     - Difference (95 %)
     - Kolmogorov-Smirnov p
   * - E0 · cells / noise sum, signal trials, mean
     - 3.571 over 1,100
     - 3.596 over 2,000
     - -0.025 ± 0.045
     - 0.64
   * - E0 · cells / noise sum, noise-only searches, mean
     - 2.123 over 1,100
     - 2.120 over 2,000
     - +0.003 ± 0.010
     - 0.80

The RTL and the Monte Carlo agree within the statistical error, so the
design loses nothing against the specification beyond the specified
fixed-point steps. A design that matched the specification bit for bit was
already shown by the unit tests of section 5 of the glj_acq design document,
and these runs add that the specified arithmetic costs 0.05 dB in all.

The first runs found the positions of every peak a quarter chip above the
true code phase (mean +0.250 chip, trial 49 on channel 17 at 15255.00 chip
against 15254.52). The design reported the half-chip of each hypothesis,
while a cell matches best a pilot a quarter chip earlier because the replica
holds each chip for two samples. Section 11.3 of the specification now gives
the positions as 2H - 1 quarter-chips for a cell and 2H - 2 for a straddle,
and the figures above are from the corrected design.

The same runs found S_A one or two samples after the channel's next sample
when samples followed START_ACQ within a few clocks. The start is loaded in
15 clocks, which section 5.6 of the specification now states, and the runs
wait 4,096 clocks after the last START_ACQ, so every start index is known.

7. Limits
=========

7.1 AGC settling with long blocks
---------------------------------

With blocks of 512 and 1,024 samples the AGC takes 523 and 723 µs to settle
within 0.25 dB after a 30 dB step (``make uc4``), against 500 µs. Section 4
gives the cause. Two changes were made against it, first a step update with
block realignment and loop gains per block length, then a clip term in the
attack. Both are part of the design, and the two block lengths still miss.

7.2 Truncated codes
-------------------

A code truncated to a few chips can have a much smaller correlation slope
than a long code. For six of the nine degree-2 I and Q pairs it is 0.34 of a
long code's at a period of 3 chips, and it falls to 0.23 at a period of 5
(section 7.3 of the specification). The DLL and the coherent residual of the
record then work at that share of their gain. With the reset gains
``make corners`` passes at a period of 3 chips with ±10 ppm of code Doppler
(0.0104 chip on seed 1, section 4). A NumPy simulation of the loop on the weakest such codes passes
1/64 chip in only 91 to 97 % of noise draws at a period of 3 chips and in 62
to 78 % at a period of 5. The simulation is not a make target.

7.3 Chip rounding
-----------------

The interpolated and the derotated chips are rounded to the input LSB
(section 6 of the specification), which adds about 0.29 LSB RMS per
component. At the AGC setpoint this is far below the noise. After a level
step down of 30 dB, before the AGC has corrected it, the chips of a channel
carry only a few LSB, and the rounding becomes a visible part of their
error. The Horner floors of the Farrow stage also leave a constant bias of
about 0.017 LSB. Both figures come from a calculation of the specified fixed
point against the ideal values, not from a make target.
