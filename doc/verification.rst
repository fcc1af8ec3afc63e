..
   ==========================================================================
   verification.rst
   Reference model, scoreboard and top-level tests
   ==========================================================================

#################################
Gilleleje-PSK verification
#################################

The top level is verified against one transaction-level reference model, the
class ``glj_model``. It is written from the interface specification alone. It
forms the chips in the fixed point of sections 6.1 to 6.3 of the
specification and the acquisition search in the integers of section 11.3,
and computes in double precision elsewhere. Every sample that
``glj_top`` accepts is also given to the model, together with its channel, and every APB access is applied
to the model on the clock that completes it. The model predicts the records,
the gain words, PSLVERR and the readable registers, and a scoreboard compares
them with the ports. ``glj_top`` is known to the testbench by its ports only.

1. Testbench
============

The three testbenches of ``glj_top`` (``tb_top``, ``tb_accuracy`` and
``tb_acquisition``) are built on one interface bundle and one environment
class. A top holds only its parameters, its instance of the design, the choice
of test and its summary lines. Everything that drives or checks a port is
shared, so a change to it reaches every test.

The testbench is built from the following parts.

.. list-table:: Testbench parts
   :header-rows: 1

   * - Part
     - Files
     - Function
   * - Interface bundle
     - ``dv/top/glj_top_if.sv``, ``dv/tb/glj_axis_if.sv``
     - Clock, reset, APB4, interrupt, the sample, gain and record streams and
       the port assertions
   * - Design hook-up
     - ``dv/top/glj_top_dut.sv``
     - ``glj_top`` with every port connected to the bundle
   * - Environment
     - ``dv/top/glj_top_env.svh``
     - Plusargs, reference model, channelizer, sample driver, gain and record
       acceptors, APB agent, reset, watchdog and the result line. One clocked
       loop counts samples before gain words and feeds the model.
   * - Reference model
     - ``dv/model/glj_model*.svh``, ``glj_model_pkg.sv``
     - Registers, channel states, interpolation, correlation, loops,
       interval measurement, records, the AGC of every channel and the
       gain word queue
   * - Channelizer and streams
     - ``dv/tb/glj_channelizer*.sv``, ``glj_stim*.sv``
     - Pilot signal, noise, level steps, gain application, channel order,
       sample driver and the gain and record acceptors
   * - Scoreboard
     - ``dv/top/glj_top_scoreboard.svh``
     - Record and gain word comparison with the tolerances of section 3
   * - Top-level tests
     - ``dv/top/tb_top.sv``, ``glj_top_tests.svh``, ``glj_top_ctrl_tests.svh``,
       ``glj_top_acq_tests.svh``, ``glj_top_pullin_tests.svh``,
       ``glj_top_cmd_tests.svh``, ``glj_top_load_tests.svh``,
       ``glj_top_freq_tests.svh``, ``glj_top_bus_tests.svh``,
       ``glj_top_sat_tests.svh``, ``glj_top_clamp_tests.svh``
     - Test cases selected by ``+test=NAME``
   * - Accuracy runs
     - ``dv/accuracy/tb_accuracy.sv``, ``glj_accuracy_tests.svh``,
       ``glj_accuracy_capture.svh``
     - Use cases 1, 2 and 4 and the corners, with the records of design and
       model gathered per trial
   * - Acquisition trials
     - ``dv/acquisition/tb_acquisition.sv``, ``glj_acquisition_trials.svh``
     - Use case 3 trials. The model has no acquisition, so only the port
       assertions and the APB agent can fail a run besides the trials.

On every clock the environment first takes the sample accepted at the edge,
then the gain word, then the record word, and only then draws the next sample.
A gain word therefore always sees the channel's next sample index as the
channelizer sees it.

The APB agent holds an access in its access phase until PREADY is sampled
high and applies it to the model on that clock. Up to 16 wait states are
accepted. An access still waiting after 16 is ended and counted as an APB
error, so a missing PREADY fails the test instead of stopping it. An access
can also be held through a reset, as by a master that is not reset, and the
agent can start that reset on the access clock. Such an access must end on
the first clock after the reset, and it is checked against the model as
section 2.1 describes. The port assertions check that nothing is transferred
in reset, that ``s_axis_sample_tready`` is high outside reset, that both
output streams hold a presented word until it is accepted, that no access has
more than 16 wait states and that handshakes are never unknown.

A watchdog ends a run with FAIL after ``+cycles`` clocks (3,000,000 by default
in ``tb_top``, 20,000,000 in the accuracy and acquisition runs). Each run
prints one ``PASS`` or ``FAIL`` line, and a failure gives the seed, the
channel, the channel's sample index and the expected and seen values.

2. Reference model
==================

2.1 Normal operation
--------------------

The model keeps, per channel, the sample index, the state, the generation and
the lock count, and from the start sample on the last 16 input samples. A chip
is evaluated on the sample ``floor(t_c) + 6`` with the half-band upsampler and
the cubic interpolation of the specification, derotated with the NCO phase of
that sample and correlated with its code chip. The chip time is kept as an
integer count of 2^-24 sample from the start sample and the NCO phase as a
32-bit integer, because a double of an absolute index with 24 fraction bits
would lose bits. Every rounding of sections 6.1 to 6.3 is applied where the
specification places it, in ``glj_model_chip``, so the three segment sums are
exact integers. At the end of a segment the model forms the angle and
magnitudes with the CORDIC recurrence of section 7.1 of the specification,
then runs the unwrap tracker, the lock count, the DLL and, in pull-in, the
FLL. Updates are kept in tables by the unit that they take effect from. In
track the model forms the regression slope, the coherent residual, the record
frequency and the code phase of every interval and applies the track FLL
update. The AGC model forms the block power, the exact level and the loop of
section 8 of the specification.

Each START_AT and START_ACQ loads the loop configuration written before the
command (``INTERVAL_N``, the loop gains, ``DISC_GAIN``, the thresholds and
``LOCK_CFG``), and the run keeps it through its retries and its handoff. An
automatic re-acquisition checks and loads the configuration as written when
the loss is decided. A later write of a global register, 0 included, is
stored and reaches only the runs started after it.

The gain word queue of section 8.2 of the specification is modelled clock by
clock with no latency. Each block end makes the channel's pending word, a
newer word replaces a pending one and is counted, one word is presented at a
time in round-robin order, and a word whose index has arrived when it is
presented is re-stamped and counted as late. The counts and the sequence of
words it predicts hold for the design whenever TREADY changes away from block
ends and index arrivals, which the ``gain_backpressure`` test ensures. The
model also keeps the order in which words of all channels are presented. In
``gain_rr``, and in any run with ``+gain_order``, the scoreboard compares the
channel of every accepted word with that order.

An APB access whose setup fell in a reset and that the master held through
it is not applied to the model. The model answers it with PSLVERR and PRDATA
zero, and the access must end on the first clock after the reset.

2.2 Readings of the specification
---------------------------------

Where the specification leaves a detail open the model takes the reading
below. A design that differs in one of these points fails the named check, and
the point is then settled in the specification.

.. list-table:: Readings taken by the model
   :header-rows: 1

   * - Point
     - Reading
   * - Reset value of ``CH_CODE``
     - 0x00000800, because the field description gives a spacing of 8
   * - ``CH_SAMPLE_INDEX``
     - The count of accepted samples, which is the index of the next sample
   * - Generation of the lock-lost and stopped events
     - The generation of the run that ends, before the increment
   * - Index of a refused start
     - The start index
   * - Index and segment fields of started, refused and stopped events
     - Not compared, except the start index of started and refused events
   * - Change of the FLL correction
     - The new correction advances the phase from the sample that evaluates
       the last chip of unit k + 1. The other choice only adds a constant phase
       to later segments and leaves every slope unchanged.
   * - FLL lock flag of a track record
     - Taken from the interval's own residual F
   * - Pull-in limit
     - Lost on the report of segment ``PULLIN_LIMIT``, counted from 0, unless
       that report reaches ``LOCK_TRACK``, which makes it a track decision.
       ``LOCK_CFG`` is taken at the start. ``top_pullin_limit`` changes it
       only while no channel runs, because the specification does not say
       when a running channel sees a new value.
   * - ``CH_SAMPLE_INDEX`` read in traffic
     - May miss the samples of the channel accepted in the last 8 clocks
       before the read completes
   * - ``CH_STATUS`` after a sample
     - A change made by a sample (start, refusal, lock count, track, lost)
       may show up to 1,024 samples of the channel late, so the value before
       it is also accepted. A change made by a command shows on the next
       access. The lock count is compared in pull-in and track only. After a
       decision near a threshold only the generation of a running channel is
       compared.
   * - Re-stamping of a gain word
     - Decided on the channel's next index when the word is first presented,
       known to within the same 8 clocks
   * - Saturation cause
     - Raised by full-scale input, which is both an AGC block with more than
       ``AGC_SAT_LIMIT`` full-scale values and a track interval with clipped
       input. The test drives both and expects the cause. A loop block whose
       J is clamped also raises it, which ``top_agc_integrator_sat`` checks.
   * - Clamp of a loop term, of J, of F_N or of the residual quotient
     - An update whose value before the limit lies outside the range. A value
       that lands exactly on the limit is not a clamp.
   * - Run clamp of a lock-lost event
     - Covers every update that takes effect up to segment d + 1, where d is
       the deciding segment, because those are applied on or before the last
       chip of segment d
   * - Run clamp of a stopped event
     - Covers the updates that the model applied on samples transferred up
       to the clock of the STOP
   * - F_N limit with FLL_EN = 0
     - The specification limits F_N and reports the limit in either build.
       The model does not yet follow this, so in a build with FLL_EN = 0 the
       saturation flag of an interval whose F_N lies near or beyond the limit
       is not compared.
   * - ``IRQ_RAW``, ``IRQ_STATUS``
     - Start refused and lock lost are predicted, with ``IRQ_STATUS`` masked
       by ``IRQ_ENABLE``. The other causes are checked by the ``irq`` and
       ``rec_overflow`` tests.
   * - ``REC_DROPPED`` and reads of unmapped addresses
     - Not predicted by the model. ``REC_DROPPED`` is compared with the
       records that the scoreboard found missing.

A START_AT is predicted to start the channel when the start index is at least
96 of the channel's samples ahead of the index at the command, and a start
index that has already passed is predicted as refused on the channel's next
sample. In between, the outcome depends on the jump latency. The model then
holds the channel's samples from the start index on until the design's
started or refused event arrives, and either replays them into a run that
starts at the start index or writes the refused event. Blocks of the AGC start
on the channel's next sample after the ``AGC_ENABLE`` write, so the tests
write it while no sample of the channel is in flight.

In builds with ACQ_EN = 1 the model accepts START_ACQ by the rule of
section 5.6 of the specification and takes S_A from the design's started
event, which the tests check against the 15-clock load time. It captures the
same derotated samples as the design from S0 on, which it takes from the
acquisition record. The derotation of section 6.3 and the quantiser of
section 11.2 are followed bit for bit, so the 4-bit capture equals the
design's. The correlations, cell and straddle energies, noise sum, peak list
and decision of section 11.3 are then formed by its rules in 64-bit
integers, with the threshold products in 128 bits. The handoff is taken from
peak 0 of the design's record.

The model keeps the clock of every transfer of the channel. From S0 on, the
capture is aborted after the first captured sample that is followed by more
than ``ACQ_TIMEOUT`` clocks without a transfer of the channel, and a value of
zero never aborts. An aborted record keeps S0 and h0 = (S0 - S_A) mod 2P. The
clock on which a capture begins depends on the searches of other channels and
is not predicted. A record aborted before its first sample must therefore
show S0 and h0 zero, and it is accepted only if the channel went more than
``ACQ_TIMEOUT`` clocks without a transfer after the attempt began. The model
reads ``ACQ_TIMEOUT`` when the record arrives, so the tests write it only
while no acquisition runs.

A record that is not aborted must equal the model's in cells, noise_sum and
the detected flag, and in the energy and position of every peak entry in
rank order, with unused entries zero. The gain-change flag is the one field
compared with a margin, given in the table below. The testbench places a
gain word at the channel's next index on the clock the gain port accepts
it, and the capture can see the word a few samples from there.

.. list-table:: Tolerances of the acquisition comparison
   :header-rows: 1

   * - Point
     - Comparison
   * - Gain-change flag
     - Not compared when a gain word lands within 16 samples of either end
       of the capture

In builds with ACQ_EN = 0 the model predicts PSLVERR for START_ACQ.

3. Comparison rules
===================

3.1 Records
-----------

Records of one channel are compared in order, one for one, in type, channel,
generation, interval number, N, code lock flag and, for events, the event code.
The other fields are compared with the tolerances below. The design and the
model see the same samples, so the tolerances only cover the design's
arithmetic.

.. list-table:: Record tolerances
   :header-rows: 1

   * - Field
     - Tolerance
   * - Frequency
     - T_N of section 3.2 (270 NCO units or 0.48 Hz for N = 4, 33.5 for
       N = 32, 8.7 for N = 150). While C is zero, also the rounding band of
       the regression, as given below.
   * - Code phase
     - 1/512 chip on the circle of the period
   * - Mean prompt magnitude
     - 2 LSB plus 1/1024 of the value
   * - S_ref and event sample index
     - Exact. One sample either way is accepted only when the model's time is
       within 1e-3 sample of an integer, and the code phase is then compared
       half a chip away.
   * - Frequency lock flag
     - Exact, unless the residual lies within T_N + B_k of
       ``FREQ_LOCK_THRESHOLD`` (section 3.2). Exact in every case against
       the record's own frequency while C is zero, as given below.
   * - Saturation flag
     - Exact, checked while every input component of the interval stays
       below 16,384, and not compared when a loop term, F_N or the residual
       quotient of the interval lies within the bound given below of its
       limit
   * - Run clamp of an event
     - Exact, except for a clamp near its limit or applied within 32 clocks
       before a STOP, as given below
   * - Reserved bits
     - Zero

The coherent residual absorbs a difference of the DLL timing to first
order, so the code phase tolerance is the 1/1024 chip resolution of the
coherent residual plus the same again for the remaining timing difference.
With the DLL gains at zero the chip timing of design and model is the same,
so ``top_rho_precision`` also holds every code phase within 2^-10 + 2^-16
chip of the model's, the resolution of rho plus the rounding of the field.

A decision taken within the magnitude tolerance of ``LOCK_THRESHOLD``, an
unwrap residual within 1e-4 turn of half a turn and a pull-in frequency error
at half a turn are reported by the model after the test, because the design
may decide them the other way.

The model sets the saturation flag of a record when a clamp of the DLL
integrator or rate or of the FLL drift or correction marks one of the
interval's segments, and when the interval's own F_N or residual quotient is
limited. A clamp marks the segment from which its update takes effect, and
the marks of pull-in are carried to the first track segment. The flag is left
open when the model's value lies close to its limit: within 64 segments'
worth of the discriminator tolerance times ``DLL_KI`` for the DLL integrator
(with ``DLL_KP`` times that tolerance added for the rate), within the FLL
bound B_k of section 3.2 for the drift and the correction, within T_N + 1 for
F_N and within 1/64 for the quotient. The discriminator tolerance follows
from the magnitude tolerance of the early and late sums.

Bit [96] of every event record is compared. The model sets it in a lock-lost
or stopped event when an applied update of the run clamped I, r, R or C,
whether or not a track record carried the mark, and expects it clear in
started, start-refused and track events. An update is applied on the last
chip before the segment it marks. A mark that the model leaves open leaves
the bit open, unless a certain mark has been applied as well. The model
applies an update on the transfer of the sample that evaluates the chip, and
the design does so after the head and the interpolator update stage. A
stopped event whose first certain clamp was applied less than 32 clocks
before the STOP is therefore not compared. The scoreboard prints a line for
every event whose bit it does not compare, and ``tb_top`` prints the count.
The top-level tests of the bit clamp the DLL rate only. Reports of clamped
FLL entries are checked in the glj_interp unit tests. A clamp report on the
clock of a lock loss or a STOP, and a clamped run that is lost and
re-acquired automatically, are checked in the glj_ctrl unit tests.

While the correction C of a run is zero, the record's frequency field gives
F_rec exactly, as the field minus ``CH_NCO_FREQ`` · 2^8 modulo 2^40. The
scoreboard then forms F_N = floor((F_rec + 2^7) / 2^8) and compares the
frequency lock flag with \|F_N\| < ``FREQ_LOCK_THRESHOLD`` in every track
record, without a tolerance. C is taken as zero in the build with
FLL_EN = 0 and in a run that started with all four FLL gains at zero. A run
that sees a non-zero FLL gain or a new ``FREQ_LOCK_THRESHOLD`` written while
it runs, and a record of a run that has already ended, are left out.
With C zero the phases of design and model are the same, so the record's
F_rec must also lie within the band of section 7.5 of the specification
around the model's F · 2^8, -1 - e < F_rec - F · 2^8 <= 1/2 + e with
e = 2^-32 \|F · 2^8\|, widened by 0.001 for the double rounding of a
40-bit value. ``tb_top`` prints the number of records compared, how many had
the flag set, how many had \|F_N\| one below the threshold and at it, and
the range of F_rec - F · 2^8. With the FLL running, C is known only to
within B_k, so the track FLL error is compared exactly only in the unit test
``freq_finalise``.

The interval that ends on the segment that takes the channel to lost writes
no record. No test makes a track record from an all-zero input, because the
angle of a zero correlation is not defined, and no test of a build with
FLL_EN = 1 uses ``INTERVAL_N`` = 1, because the record frequency then carries
the difference of the FLL correction that the regression residual absorbs
for N > 1.

After a STOP the records of the stopped run that the design had not yet
written are dropped, as the specification allows, if the model made them
within (N + 2) x 512 samples of the stop. An older record that is missing is
an error. Under backpressure a record that the record FIFO dropped is skipped
and counted, and ``REC_DROPPED`` must equal the count. After the drain every
predicted record must have been seen.

3.2 Frequency
-------------

The model follows every rounding that the specification fixes. These are the
half-band output, the interpolation, the NCO table and the derotation of
sections 6.1 to 6.3, the CORDIC angle and magnitudes of section 7.1, the
discriminator and the DLL of section 7.3, the FLL updates, the track error
and the record frequency of sections 7.4 and 7.5, the mean prompt magnitude,
and the floors of the AGC loop in section 8.1. The segment sums are then
exact integers, and a design that follows the specification forms the same
sums, angles and magnitudes. A record can differ from the model's only by
the rounding of the regression and of F and by the coherent residual and
mean chip time, which the model forms in double precision.

The frequency tolerance T_N allows the angles of design and model to differ
by 4.0e-5 turn per segment, as derived below for sums 1e-5 turn apart. It is
a margin now that the sums are equal, and it is kept. A sum that differs from
the model's departs from the specification at any magnitude, including the
sums of a few LSB after a level step, so no tolerance depends on the
magnitude of a segment.

Before its final rounding, the angle of the recurrence lies within 0.34 LSB
of a 16-bit turn (5.1e-6 turn) of the exact angle of its input, which is the
remainder of its last step and of the rounded constants. The model
self-test finds at most 0.83 LSB after the rounding. The recurrence angles
of the two sums therefore differ by at most 2.0e-5 turn (1.33 LSB) before
the rounding, and the rounded angles by at most 2 LSB (3.05e-5 turn). Each
segment phase of the design is compared within 4.0e-5 turn of the model's.
The slope is a sum of the phases with weights
w_j = 12 (j - (N-1)/2) / (N (N^2 - 1)), so the residual F differs by at most

   T_N = 4.0e-5 · 2^23 · sum_j \|w_j\| + 2   NCO units,

where the 2 units cover the rounding of F and of the regression sums.

The FLL correction C in force also differs, because every pull-in error
carries the angle difference and a floor can then fall the other way. F
measures that difference exactly, so the record frequency f_base + C + F does
not carry it. The frequency lock flag does, because it compares F alone with
``FREQ_LOCK_THRESHOLD``. The model therefore runs the FLL of section 7.4 of
the specification a second time on the differences, with these terms:

* Each pull-in error differs by at most twice the phase tolerance,
  8.0e-5 turn or 671 NCO units.
* Each track error differs by the difference of the correction in force,
  with its sign, plus at most T_N + 1 (the 1 for the rounding of F).
* Each floor differs by at most one unit more than its argument, and the
  saturation never widens a difference.

The difference of C is kept as a linear sum of these independent terms, and
the sum of the magnitudes of its coefficients is the bound B_k for interval
k. With the reset gains, a pull-in of 32 segments and N = 32, B_k is
1,908 NCO units over the first two intervals and stays below 1,010 from the
third on. With FLL_EN = 0 it is zero.

Equal sums give equal magnitudes, so the DLL of design and model cannot part
on a magnitude that rounds the other way. A record beyond T_N fails its run.
It is traced through the sums of the segments before it, which show where the
design departs from sections 6 and 7 of the specification. A prompt magnitude
close to ``LOCK_THRESHOLD`` is reported by the model after the test, as in
section 3.1.

3.3 Gain words
--------------

Every gain word is matched to a block of its channel. A word whose index is
the block's last index plus 256 is on time, and its index must not have
arrived when the word was first presented. Any other word must carry a
re-stamped index, the channel's next index at its presentation plus 256, and
belongs to the newest block ended by then (or the one before, when the newest
ended within 64 samples). It is counted as late. Blocks passed over are
counted as replaced. ``CH_AGC_COUNTS`` must show the late count, and at least
the replaced count.

The gain of a word is predicted from the design's previous word of the
channel and the model's level errors of the blocks since. The tolerance for k
blocks is

   2 + k (1 + AGC_KP / 256 + AGC_KI k / 65536)   LSB of 1/64 dB,

which covers 1/64 dB of level error per block and the rounding of the gain.
With ``AGC_KI`` zero the integrator stays zero, so each word shows its
block's level error. Otherwise the integrator is taken from two consecutive
words, because the specification leaves its precision open. The channelizer's
apply index of every word is checked against the rule of section 8.2 of the
specification.

3.4 Record latency
------------------

Every top-level test checks the record latency bounds of the interface
specification (section 10), and a record presented later than its bound is
an error. The environment keeps the clock of each channel's last 16,384
accepted samples and of every accepted STOP. A record is timed on the clock
its first word is first presented. A track record is timed from its
interval's last sample, taken from the model record of the same channel,
generation and interval. Started, track and lock-lost events are timed from
the sample their index names, and a stopped event from the STOP whose
CH_SAMPLE_INDEX it carries, to within 8 samples. A record that saw TREADY low
or a reset on any clock from that start to its presentation is counted as
skipped and not timed. An index outside the history with TREADY high since,
a track record without a model record or a stopped event without a STOP is
an error. Start-refused events and acquisition records are not timed.

Each test prints, per kind, the worst latency, the records timed and those
skipped. ``top_full_load`` and ``top_full_load_open`` drive TREADY at random,
so they time only a few started events. The worst figures over the 59
top-level tests are listed below. The track record figure is the burst of 32
intervals ending together.

.. list-table:: Worst record latency
   :header-rows: 1

   * - Record
     - Worst (clocks)
     - Target
   * - Track record
     - 363
     - ``make test-top_fin_burst``
   * - Track event
     - 129
     - ``make test-top_fin_burst``
   * - Lock-lost event
     - 69
     - ``make test-top_cmd_report_race``
   * - Started event
     - 5
     - ``make test-top_acq_abort_h0`` and others
   * - Stopped event
     - 4
     - ``make test-top_cmd_report_race``

4. Tests
========

The tests below run in ``make test`` on seed 1. Every test uses
``INTERVAL_N`` = 4, ``LOCK_TRACK`` = 4, ``LOCK_MAX`` = 16 and
``PULLIN_LIMIT`` = 64 unless it says otherwise. A build marked
``GLJ_MACROS`` maps the tables to the register file and SRAM models, as
synthesis does, and the others keep the tables in flop arrays.

.. list-table:: Top-level tests
   :header-rows: 1

   * - Test
     - Build
     - Content
   * - ``model``
     - none
     - Self-test of the model on clean input (section 5)
   * - ``apb_agent``
     - none
     - The APB agent against a responder in place of ``glj_top``. Writes and
       reads with every count of wait states from 0 to 16 must complete with
       the written data and no error. An access held for 40 wait states must
       be ended after 16 with one APB error and one assertion failure, and the
       next access must complete normally. A write held through a reset of two
       clocks that starts on its access clock must end on the first clock
       after the reset with its data written.
   * - ``top_one_channel``
     - default
     - Register identity and access rules, one channel at 0.8 sample per
       clock from its first sample to four track records with a 3 kHz
       initial offset (1.2 kHz from the NCO in the open-loop build), a start
       refused on another channel with its interrupt, STOP in track
   * - ``top_all_channels``
     - default
     - 32 channels from the stimulus draw, one sample per clock in random
       order with runs of up to 64 samples, three track records each
   * - ``top_same_channel``
     - default
     - Three channels through distance 1, 2 and 3 and short random runs
   * - ``top_period_wrap``
     - default
     - Periods 127, 1000 and 3 with code Doppler of 8, -10 and 5 ppm, starts
       at the last and the first chip of the period, six track records each
   * - ``top_agc_run``
     - default
     - AGC of one channel in a 30,000-sample run with steps of +30 dB and
       -20 dB, then two channels; gain words, apply indices, ``CH_AGC_GAIN``
       and the settled level (mean of the last 15 blocks within 0.25 dB)
   * - ``top_backpressure``
     - default
     - Eight channels in bursts at 0.7 sample per clock, stalls of up to
       4,000 clocks on the record stream and 8,000 on the gain stream, AGC
       blocks of 512
   * - ``top_reset_mid``
     - default
     - Reset of 4 clocks with all channels tracking and the AGC running, a
       read on the first clock after it, every channel idle afterwards and a
       START_AT at a near index
   * - ``top_reprogram``
     - default
     - 32 channels started at index 400 and fed in the same order twice from
       reset. In the second run one channel is stopped after a track record,
       given new codes and started again. Every record of the other 31
       channels must equal the first run's bit for bit.
   * - ``top_reset_all``
     - default
     - Reset of 3 clocks with all channels tracking, the AGC running and
       words waiting on both output streams, APB accesses attempted inside
       the reset, a write, a sample and TREADY high on the first clock after
       it. Reset values, idle channels and indices of the samples sent since
       reset, no output word until a channel starts, a START_AT at a near
       index, then a reset of one clock in track.
   * - ``top_start_arm``
     - default
     - START_ACQ refused without an acquisition window, then accepted with
       one and stopped. One channel at one sample per clock, START_AT from 6
       samples behind to 100 ahead of the index at the command, one step
       apart, each ending in exactly one started or refused event at the
       start index. With the input stopped, a start at the next sample,
       2^31 - 1 ahead (armed), 2^31 ahead, 2^31 - 1 behind and one behind
       (refused). A run from the first chip of the period to two track
       records.
   * - ``top_restarts``
     - default
     - Three channels, STOP with a segment in flight, a restart stopped
       during its jump, STOP with a track record in flight, sixteen quick
       restarts that wrap the generation twice and a last run to three track
       records. No record of a generation follows its stopped event.
   * - ``top_start_acq_next``
     - default
     - Six START_ACQ and STOP pairs at one sample per clock and six at 0.05
       sample per clock. The started event must name a sample no more than
       8 samples before and 16 samples after ``CH_SAMPLE_INDEX`` at the
       write, because the start takes 15 clocks to load.
   * - ``top_restarts_acq``
     - default
     - One channel acquiring a period of 255 chips over its whole period,
       stopped with its capture, its search and its handoff jump in flight,
       then sixteen quick START_ACQ and STOP pairs that wrap the generation
       twice, and a last run through acquisition to three track records. No
       record of a generation follows its stopped event, and the handoff
       index and peak position agree with the specification and the stimulus.
   * - ``top_agc_handoff``
     - default
     - AGC with blocks of 512, ``AGC_KP`` = 96 and ``AGC_KI`` = 8192 on a
       channel started by START_ACQ, its input falling by 0.5 dB every 1,024
       samples from 0.5 dB below the setpoint level, so that every block is a
       loop update and the integrator carries the ramp. Gain words on time on
       both sides of the handoff, the first word after it predicted from the
       last words before it, and ``CH_AGC_GAIN`` read before the start, in
       acquire, 40 samples either side of the handoff and in track.
   * - ``top_rec_order``
     - default
     - ``INTERVAL_N`` = 16, ``LOCK_MAX`` = 4. STOP written as soon as a track
       record, a lock-lost event and a track record after an acquisition are
       out, and an acquisition whose record and handoff started event are held
       together in the record FIFO. Each case runs with the record stream
       always ready and again held at the record and random afterwards. The
       stopped event must be the next record of the channel, with the index
       of the STOP.
   * - ``top_gen_alias``
     - default
     - Channel 3 runs to two track records and is stopped, then started and
       stopped seven times, 3,000 samples apart, until its 4-bit generation
       has wrapped to the first run's value, then started once more with
       ``LOCK_MAX`` 16, ``LOCK_TRACK`` 12 and ``PULLIN_LIMIT`` 64. A loop
       table entry of an earlier run must not switch the last run to track,
       and no record may carry a generation that is not running.
   * - ``top_apb_reads``
     - default
     - Back-to-back reads of every channel's status and index at one sample
       per clock from the starts until every channel has two track records.
       Every clock takes a sample, and every read agrees with the model.
   * - ``top_gain_backpressure``
     - default
     - Four channels with blocks of 512 a quarter block apart, eight stalls
       of 1,200 to 40,000 clocks on the gain stream. ``CH_AGC_COUNTS`` and
       the words seen must equal the gain word queue of the model.
   * - ``top_gain_rr``
     - default
     - AGC on channels 9, 10 and 11 with blocks of 128 and the gain stream
       held. The word of 9 is presented, then words of 11 and 10 form, and
       the stream must give 9, 10, 11. A second word of 9 formed after and
       again before a word of 10, while the first is held, must give 9, 10, 9.
       Every word is also compared with the order of the model.
   * - ``top_apb_reset_held``
     - default
     - With ``IRQ_ENABLE`` written 0xFF, a write of 0x0F to ``IRQ_ENABLE``, a
       read of ``IRQ_ENABLE``, a START_AT and a read of ``CH_POLY_I`` are each
       set up and met on their access clock by a reset of 1, 2 and 3 clocks,
       and the master holds them until PREADY. Each must end on the first
       clock after the reset with PSLVERR, PRDATA zero and no effect, so that
       ``IRQ_ENABLE`` reads 0 and the channel stays idle. The same holds for
       the write when the reset starts on its setup clock. A write set up on
       the first clock after a reset must take effect.
   * - ``top_rec_overflow``
     - default
     - 16 channels, the record stream held until a record is dropped and
       20,000 clocks more, then stalls of up to 30,000 clocks. Records arrive
       whole and in order, ``REC_DROPPED`` equals the records missing, and
       the cause raises ``o_irq`` until it is cleared.
   * - ``top_irq``
     - default
     - Start refused, lock lost in track (``INTERVAL_N`` = 8, ``LOCK_MAX`` =
       4), record dropped, gain word late and saturation, each with its cause
       masked and enabled. W1C of a masked cause, a clear swept from 3 clocks
       before to 24 after the sample that refuses a start, every cause
       pending at once and cleared one at a time.
   * - ``top_dll_gains``
     - default
     - ``INTERVAL_N`` = 32, ``DLL_KP`` = 4,096 and ``DLL_KI`` = 16,384. Four
       channels at -3, 0, 0 and +3 dB with carriers from +1.5 to -1.5 kHz,
       started 0.3, -0.3, 0.45 and -0.1 chip off the true code phase, four
       track records each against the model
   * - ``top_full_load``
     - default
     - One channel acquired with a 64-chip window while it is fed alone,
       then the other 31 from the stimulus draw started 400 samples ahead
       and all 32 fed at one sample per clock in random runs. AGC on every
       channel with blocks of 512, stalls of up to 8,000 clocks on the gain
       stream and a record stream ready 80 % of the time. Status, index and
       interrupt reads every 2,000 clocks until every channel has two track
       records, then every channel in track and ``CH_AGC_COUNTS`` against
       the words seen. ``make gls`` runs it on the synthesized netlists.
   * - ``top_one_channel_open``, ``top_all_channels_open``
     - ACQ_EN = 0, FLL_EN = 0
     - As above
   * - ``top_full_load_open``
     - ACQ_EN = 0, FLL_EN = 0
     - As ``top_full_load`` without the acquisition, the 32nd channel
       started like the others
   * - ``top_start_acq_refused``
     - ACQ_EN = 0, FLL_EN = 0
     - START_ACQ with a valid configuration and window in idle, in track and
       in lost with ``AUTO_REACQUIRE`` set. Each is refused with PSLVERR and
       leaves no record, no change of state or generation and no
       start-refused cause. The lost channel stays lost, and a START_AT from
       lost reaches track.
   * - ``top_acq_one``
     - default
     - One channel, START_ACQ with the input held until the start is
       loaded, a 1,024-chip window: S_A, the acquisition record against the
       model, the true code phase within half a chip, the handoff started
       event at S0 + L_H(W), track, and the track records against the model
   * - ``top_acq_wrap``
     - default
     - Two channels whose 256-chip windows cross the end of a 1,023-chip
       period, one pilot just before the period end and one in the last
       chips of the window
   * - ``top_acq_short``
     - default
     - A code of period 127 searched over its whole period
   * - ``top_acq_traffic``
     - default
     - The same acquisition with and without START_AT starts and tracking
       on other channels; the acquisition records must be identical
   * - ``top_acq_capture_stop``
     - default
     - The captured channel's input stops mid-capture, ``ACQ_TIMEOUT``
       aborts it with an aborted record and its interrupt, STOP follows, and
       the next queued channel acquires normally
   * - ``top_acq_agc_step``
     - default
     - An input level step in mid-capture sets the gain-change flag
   * - ``top_acq_all``
     - default
     - 32 channels started with START_ACQ at once, searched in start order,
       all reach track with records that match the model
   * - ``top_acq_retry``
     - default
     - A noise-only channel with ``ACQ_RETRIES`` = 2 is retried and then
       lost with acquisition failed, and with ``AUTO_REACQUIRE`` set it
       re-enters acquire
   * - ``top_acq_timeout_short``
     - default
     - ``ACQ_CFG`` 0, channel 28 with a code of period 255 and a 4-chip window,
       one sample of the channel on every clock. START_ACQ with
       ``ACQ_TIMEOUT`` 1, 13, 16, 23 and 0 in turn. No capture may be aborted,
       each takes 8,192 samples from S0 with h0 = (S0 - S_A) mod 2P, and
       each record must match the model. With ``ACQ_TIMEOUT`` 13, samples
       exactly 13 clocks apart must not be aborted and samples 14 clocks apart
       must be. Then a channel queued behind a capture sends nothing after its
       start sample and must be aborted with S0 and h0 zero and left lost.
   * - ``top_acq_abort_h0``
     - default
     - ``ACQ_CFG`` 0, ``ACQ_TIMEOUT`` 2,000, two channels with codes of period
       255 fed in turn at one sample per clock and started by START_ACQ
       together. The second channel's input stops 1,000 clocks after the
       first channel's record, in mid-capture. Its record must be aborted
       with S0 taken and h0 = (S0 - S_A) mod 2P, as the model gives.
   * - ``top_acq_timeout_max``
     - default
     - ``ACQ_CFG`` 0 and channel 28 as in ``top_acq_timeout_short``, with
       ``ACQ_TIMEOUT`` first at its reset value 0xFFFF and then written 0 and
       0xFFFF. For each, the channel's input is held half-way through a
       capture so that two transfers are 65,535 clocks apart, which must not
       abort the capture, and then 65,536 clocks apart, which must. The
       aborted record must not come before 65,535 clocks after the last
       transfer, its capture must span the hold, h0 must be
       (S0 - S_A) mod 2P and the channel must be lost with the
       capture-aborted and acquisition-failed causes. Every record must
       match the model.
   * - ``top_acq_timeout_none``
     - default
     - As ``top_acq_timeout_max`` with ``ACQ_TIMEOUT`` 0 and two holds in one
       capture, of 65,537 and 131,074 clocks between transfers. The capture
       must not be aborted, must span both holds and must take its last
       samples after the second hold, and the record must match the model.
   * - ``top_acq_timeout_max_macros``
     - default, ``GLJ_MACROS``
     - As ``top_acq_timeout_max``, with the register file and SRAM models
   * - ``top_pullin_limit``
     - default
     - Channels that cannot reach ``LOCK_TRACK`` in time (a strong pilot, a
       pilot at -40 dBFS below the lock threshold, noise alone, a carrier of
       15.5 kHz or about one turn per segment, a start 37 chips off the code
       and a level toggled every two segments) under ``PULLIN_LIMIT`` = 1, 2,
       9 and 3, several at once, the last set restarted from lost. Each must
       end pull-in with a lock-lost event at segment ``PULLIN_LIMIT`` and
       nothing after it, show lost with the next generation and the last
       report's lock count in ``CH_STATUS``, and raise the lock-lost cause
       and ``o_irq``. With
       ``PULLIN_LIMIT`` = ``LOCK_TRACK`` = 4, a pilot from segment 1 tracks
       on the report of segment 4 and one from segment 2 is lost there. With
       ``AUTO_REACQUIRE`` set and ``PULLIN_LIMIT`` = 2, a channel is acquired
       again after each loss, its handoff run is lost at segment 2 as well,
       and a channel whose window is 0 stays lost.
   * - ``top_pullin_limit_open``
     - ACQ_EN = 0, FLL_EN = 0
     - As ``top_pullin_limit`` without the ``AUTO_REACQUIRE`` part. The NCO
       of the 15.5 kHz carrier stays at zero.
   * - ``top_pullin_limit_zero``
     - default
     - ``PULLIN_LIMIT`` = 0. A strong pilot, a weak pilot, noise alone and a
       start off the code are each lost on the report of segment 0. With
       ``LOCK_TRACK`` = 1 a strong pilot tracks on that report and a weak
       one is lost there.
   * - ``top_cmd_wait_states``, ``top_cmd_wait_states_open``
     - default; ACQ_EN = 0, FLL_EN = 0
     - Every CH_COMMAND value and kind (START_AT, START_ACQ and STOP accepted
       and refused, values other than 1, 2 and 4, partial strobes), every
       bank register, the globals and unmapped and unaligned addresses, in
       blocking and back-to-back rounds with all channels running. The wait
       states of every access of the run are counted at the ports and must
       equal the table of the specification, section 9.2. PSLVERR and PRDATA
       on the completing clock must agree with the model, and unmapped and
       unaligned reads must return zero with PSLVERR.
   * - ``top_cmd_report_race``, ``top_cmd_report_race_open``
     - default; ACQ_EN = 0, FLL_EN = 0
     - Two channels started on one sample with the DLL gains at zero, so that
       the sample that ends each segment is known. A STOP of the first
       completes from 3 clocks before to 2,000 after the sample of its
       started event, track decision, first interval record or lost decision
       (``PULLIN_LIMIT`` = 2). The clock from which the report comes first is
       found by halving, and every clock from 4 before it to 3 after is run.
       Each run must end either with the report and then the stopped event
       or with the stopped event alone, with the generation and idle state
       that follow, the STOP alone up to the switch and the report first from
       it on. The same run without a STOP reads ``CH_STATUS`` on every clock
       around the switch. The STOP wins on the clock of the report and a read
       shows the state of its setup or its completing clock, so the switch of
       the lost decision, told by the generation of the stopped event, must
       stand at the first clock whose read shows the loss or one clock before
       it. A started or track event of the run that the STOP ends may still
       be dropped by generation, so its switch may lie later than that place,
       measured against its own read, but never earlier. The interval record
       changes no state and is judged by its order and switch alone. The
       second channel's report falls on the same clocks and must be
       unaffected.
       After a STOP 12 clocks ahead of a track or lost report, a START_AT and
       a START_ACQ of the same channel have their wait clock from 2 clocks
       before to 2 after that report, which belongs to the stopped run and
       must not reach the new one.
   * - ``top_stop_after_started``
     - default
     - START_ACQ with the input held, the channel's first sample injected
       alone and a STOP completing from 1 clock before to 6 clocks after it,
       then three channels whose first samples come on consecutive clocks
       with a STOP of the middle one 0, 4, 5 and 6 clocks after its sample.
       The stopped channel must show the stopped event (after its started
       event at S_A, if that got out) and nothing more over a capture and a
       search, the other two must acquire in start order, a fresh START_ACQ
       must acquire normally, and a tracking channel runs on throughout.
   * - ``top_interval_n_live``
     - default
     - ``INTERVAL_N`` = 3, ``LOCK_MAX`` = 3, ``LOCK_TRACK`` = 1 and
       ``PULLIN_LIMIT`` = 40. Channel 2 with a code of period 127 and a pilot
       of 2,500 LSB per component, started at index 100 and sent one sample
       per clock. ``INTERVAL_N`` is written 5 after 5,120 clocks, in the
       channel's third track interval, and the input runs 6,144 clocks more.
       At least six track records must arrive, every one with N = 3, and a
       channel started after the write must give a record with N = 5.
   * - ``top_interval_n_zero``
     - default
     - As ``top_interval_n_live`` with ``INTERVAL_N`` written 0. The records
       of the running channel are unchanged, and a START_AT on an idle
       channel and one on the tracking channel after its STOP are refused
       with PSLVERR.
   * - ``top_fin_burst``
     - default
     - ``INTERVAL_N`` = 2, ``LOCK_TRACK`` = 1, pull-in FLL gains zero,
       ``FLL_KP_TRACK`` = 4,096 and ``FLL_KI_TRACK`` = 0. 32 channels with
       codes of period 511, all started at index 200 at one code phase so
       that their segments end together, in round robin. Once every channel
       has ended interval 1, channel 13 alone is sent one sample per clock
       for 2,560 clocks, then round robin resumes. Channel 13 (carrier 2 kHz,
       Ec/N0 30 dB) must give the records of intervals 0 to 3, and the
       frequency of interval 3 must lie closer to the carrier than half the
       correction step of interval 1, which holds only when that correction
       is in force from the first chip of interval 3.
   * - ``top_fin_burst_lost_open``
     - ACQ_EN = 0, FLL_EN = 0
     - The channels of ``top_fin_burst`` with ``INTERVAL_N`` = 1,
       ``LOCK_MAX`` = 1 and ``LOCK_TRACK`` = 1. Once every channel has ended
       interval 2, channel 17 alone is sent one sample per clock, and its
       pilot is removed 12 samples into segment 6. Channel 17 must give its
       track event, the track records of intervals 0 to 3 and the lock-lost
       event of segment 6, in that order and nothing after it.
   * - ``top_rho_precision``
     - default
     - ``INTERVAL_N`` = 4, ``LOCK_TRACK`` = 1, ``LOCK_THRESHOLD`` = 1 and
       both DLL gains zero. Eight channels with codes of period 1023, pilots
       of 40 to 180 LSB in RRC-filtered noise of 4 to 18 LSB per component,
       started 0.2 to 0.8 chip off the true code phase with alternating
       sign, in round robin to three track records each. Most channels sit
       at a prompt magnitude near 8 with rho of 1 to 2 chips. Every code
       phase must lie within 2^-10 + 2^-16 chip of the model's phi_rec.
   * - ``top_freq_lock_exact``
     - default
     - ``INTERVAL_N`` = 150, ``LOCK_TRACK`` = 2 and every FLL gain zero, so
       C stays zero. Eight channels with codes of degree 10 and noiseless
       pilots off a random ``CH_NCO_FREQ``, in round robin. Runs with
       ``FREQ_LOCK_THRESHOLD`` = 1 and 2 use offsets of 0, ±0.3, ±0.7, ±1.4
       and 2.6 NCO units, and a run with 64 uses ±63.2, ±63.8, ±63.45 and
       ±63.55. Each run goes to two track records per channel and is ended
       by STOP. Every record's frequency lock flag is compared exactly with
       its own F_N, and its F_rec with the model's band (section 3.1). Each
       run must compare at least 16 records, among them records with
       \|F_N\| one below the threshold and at it.
   * - ``top_freq_lock_exact_open``
     - ACQ_EN = 0, FLL_EN = 0
     - As ``top_freq_lock_exact`` with the reset FLL gains
   * - ``top_freq_lock_exact_macros``
     - default, ``GLJ_MACROS``
     - As ``top_freq_lock_exact``, with the register file and SRAM models
   * - ``top_agc_integrator_sat``
     - default
     - Channel 9 alone, one sample per clock, with a pilot whose block
       levels are first measured with the gain held at zero.
       ``AGC_BLOCK_LOG2`` = 7, ``AGC_KP`` = 16, ``AGC_KI`` = 65,535, gain
       limits -2,000 and 0, and ``AGC_SETPOINT`` about 110 above the
       measured level, so every block is a loop block, g stays at 0 and J
       clamps after about 1,230 blocks. ``CH_AGC_GAIN`` [16] and the
       saturation cause in ``IRQ_RAW`` must be clear four blocks before the
       model's clamp and set four blocks after it. The flag must stay set
       while the AGC is disabled and clear after the next enable.
   * - ``top_rho_limit``
     - default
     - ``INTERVAL_N`` = 4, ``LOCK_TRACK`` = 1, ``LOCK_THRESHOLD`` = 1, both
       DLL gains zero and ``CH_SPACING`` = 32. Three channels with pilots of
       1,000 LSB in noise of 20 LSB, started 0, 1 and 0.9 chip off the code
       phase, six track records each. The channels off the code phase must
       have records whose residual quotient is limited, with the saturation
       flag set as the model predicts, and the channel on it none.
   * - ``top_dll_clamp``
     - default
     - ``INTERVAL_N`` = 100, ``DLL_KP`` = 2,048, ``DLL_KI`` = 65,535 and
       ``CH_SPACING`` = 32. Channel 21 alone at Ec/N0 30 dB with a code
       Doppler ramped by 3 x 2^-16 sample per chip each segment, which the
       DLL follows with a discriminator near 0.4 until its rate clamps at
       about segment 2,730. The ramp goes on for six more segments and is
       then held at 0.1248 sample per chip for 300 segments, which the
       channel tracks. The model decides which records carry the flag, and
       at least one must, after at least one without it.
   * - ``top_loop_clamp_lost``
     - default
     - ``DLL_KP`` = 2,048, ``DLL_KI`` = 65,535, ``CH_SPACING`` = 32,
       ``LOCK_MAX`` = 1, ``LOCK_TRACK`` = 2 and ``PULLIN_LIMIT`` = 1,960,
       so the channel cannot leave pull-in. Channel 9 alone, one sample per
       clock, with a code of period 1,023, a pilot of 3,000 LSB per component
       in noise of 150 LSB, zero carrier and ``CH_NCO_FREQ`` 0, started at
       index 200 on the pilot's code phase. From segment 16 the chip period
       grows by 35 x 2^-19 sample per chip each segment. The DLL follows it
       until the update from segment 1,887 clamps r, and the ramp then turns
       back at the same slope to 2.121 samples and is held, with a few more
       clamps on the way. The lock-lost event of segment 1,960 must carry the
       run clamp, and the model must predict it as certain.
   * - ``top_loop_clamp_lost_open``
     - ACQ_EN = 0, FLL_EN = 0
     - As ``top_loop_clamp_lost``
   * - ``top_loop_clamp_stop``
     - default
     - The ramp of ``top_loop_clamp_lost`` with ``PULLIN_LIMIT`` = 4,000,
       stopped in pull-in 8 segments (about 4,600 clocks) after the first
       clamp that the model applies. The stopped event must carry the run
       clamp and ``CH_SAMPLE_INDEX`` of the STOP.
   * - ``top_loop_clamp_track``
     - default
     - As ``top_loop_clamp_lost`` with ``LOCK_TRACK`` = 1 and
       ``INTERVAL_N`` = 150, so the channel tracks from segment 2. The ramp
       is held at 0.122 sample per chip from about segment 1,842 until the
       interval from segment 1,952 begins, then resumes. The rate clamps with
       its first mark on segment 1,998, the code slips off, and the channel
       is lost on segment 2,008 in the same interval. No track record may
       carry the saturation flag, and the lock-lost event must carry the run
       clamp.
   * - ``top_fn_limit``
     - default
     - All FLL gains zero and ``LOCK_THRESHOLD`` = 1. Channel 27 alone at
       Ec/N0 30 dB with its carrier ramped from the track decision by 0.01
       turn per segment each segment up to 1.1 turns per segment. The phase
       unwrap follows the ramp up to the prompt's null at one turn per
       segment and slips there, and the intervals around the slip have a
       slope above one turn per segment. Their records must carry the
       saturation flag, as the model predicts, after at least one record
       without it.

``top_cmd_report_race`` bounds the switch of start events and track
decisions against their ``CH_STATUS`` change from below only. A STOP one
clock after either report is accepted in the new state and drops the
report's record by generation, as sections 5.4 and 12 of the specification
allow, and the specification gives no record latency that would bound the
switch from above.

The channel state check (``make chan-state``, build flow document, section
8) is a structural check of both shipped builds and runs apart from ``make
test``. No flop or writable array outside the RAM wrappers may hold
per-channel state that section 1 of the specification does not list, apart
from the entries of ``dv/chan_state/unlisted.tsv``.

5. Model self-test
==================

``tb_model`` checks the model on clean input from its own pilot source. The
loop cases run once with chips in double precision, the exact angle and the
magnitudes rounded to nearest, against limits set for that case, and once
with the fixed-point chips and the CORDIC, whose limits add 0.85 LSB of angle
to every phase of the regression. The results of the last run are listed
below. The code phase errors include the 16-bit quantisation of the input,
and the fractional delays include the interpolator's own bias.

.. list-table:: Model self-test results
   :header-rows: 1

   * - Case
     - Result
   * - Jump against stepping, degrees 2, 9 and 25
     - Equal
   * - CORDIC: arctangent table, zero sum, axes, diagonals and saturation
     - Equal to the values of the specification
   * - CORDIC against the exact angle and magnitude, 20,000 random sums
     - 0.81 LSB of angle, 0.72 LSB of magnitude
   * - Sine and cosine table, every 20-bit phase
     - Within 1.58 LSB of 2^17 cos and sin, no entry within 5.26e-4 of a
       rounding tie
   * - Fixed-point chips: derotation by 0, 1/4 and 1/2 turn, constant input
       at 256 fractions, a ramp at 512
     - Exact, exact, within 0.5 LSB
   * - Early and late at zero delay, triangular chips, DLL held
     - D = 0 to double precision
   * - Frequency loop, 1.5 kHz, period 256
     - 0.002 Hz, 4.2e-4 chip
   * - Open loop, NCO 15 Hz off, period 256
     - 0.007 Hz, 2.3e-4 chip
   * - 4.5 kHz and 11 chips of delay
     - 0.003 Hz, 2.6e-4 chip
   * - 11.37 chips of delay, period 1023
     - 0.06 Hz, 1.2e-3 chip
   * - DLL pull-in from 0.3 chip
     - 0.07 Hz, 1.2e-3 chip
   * - The five loop cases above with the fixed-point chips and the CORDIC
     - 0.058 to 0.130 Hz, code phase as above
   * - AGC from -22 dB and after a +30 dB step
     - Level within 1/64 dB of the setpoint once settled

6. Coverage
===========

Every test of ``make test`` is built with Verilator line coverage and cover
property counts (``--coverage-line --coverage-user``) and writes its own
``coverage.dat`` next to its result. ``make coverage`` merges the files of the
last run with ``verilator_coverage`` and counts the design files under
``rtl/``, so no test is built or run a second time. ``COVERAGE=0`` builds the
tests without coverage, for runs that do not need it. The two top-level tests
with the register file and SRAM models, ``top_freq_lock_exact_macros`` and
``top_acq_timeout_max_macros``, are built without coverage in every run and
are not merged, because the compiler takes over 20 minutes on one file of
that build with coverage. Their RTL is covered by the same tests without the
models, and the models by the unit tests with ``GLJ_MACROS``.

6.1 Figures
-----------

Verilator places a line point on every procedural block and a branch point on
the arms of ``if``, ``case`` and ``?:``. A source line is covered when a point
whose range contains it was hit in any test, and a branch when its own point
was hit. The points of every instance and parameter set of a module are
merged. The target is 90% of the lines and 90% of the branches of the design.
The figures are printed per file, per unit and for the design, and
``build/coverage`` receives the report, the list of lines and branches never
hit and sources annotated with their counts.

Only code that cannot run in a shipped build is excluded. The rules are kept in
``dv/coverage/exclusions.tsv``, each with its reason. They take the
``ifndef SYNTHESIS`` sections, which hold the assertions and their shadow
state, and the two constant functions of ``glj_interp_halfband`` that are
evaluated only for its localparams.

6.2 Cover points
----------------

The cover points of the test plan are listed in
``dv/coverage/cover_points.tsv``. A point is a source line, the taken arm of
an ``if`` or one arm of a ``?:``, found by a pattern that must match exactly
one line of its file, or a ``cover property`` of the RTL found by its label.
Every point must be hit by at least one test. The list is a selection, and
the other cover properties of the RTL are not checked by ``make coverage``.

6.3 Pass and fail
-----------------

``make coverage`` fails when a test left no coverage file, a coverage file
holds a line that cannot be parsed, an RTL file changed after the tests were
built, an exclusion matches nothing, or a figure or cover point misses without
being accepted. Accepted misses are listed in ``dv/coverage/known_misses.tsv``
with the lowest accepted figure and a reason. A lower figure fails, and an
accepted miss that is met again is reported for removal.

6.4 Results
-----------

The figures below come from every test of ``make test`` on seed 1, as
``make coverage`` reported them in a run of ``bash .ci/run`` on a clean
clone of the RTL as it stands. The design reaches 4,618 of 4,647 lines and
903 of 914 branches, and every cover point of the test plan is hit.

.. list-table:: Coverage per unit
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - acq
     - 98.5%
     - 98.3%
   * - agc
     - 99.0%
     - 100.0%
   * - common
     - 100.0%
     - 100.0%
   * - ctrl
     - 99.9%
     - 98.5%
   * - freq
     - 99.2%
     - 98.6%
   * - head
     - 100.0%
     - 100.0%
   * - interp
     - 99.0%
     - 98.4%
   * - macros
     - 100.0%
     - 100.0%
   * - nco
     - 99.7%
     - 97.2%
   * - pngen
     - 99.6%
     - 100.0%
   * - top
     - 100.0%
     - 100.0%
   * - track
     - 99.2%
     - 95.0%
   * - Design
     - 99.4%
     - 98.8%

7. Planted faults
=================

The table ``dv/mutants/mutants.tsv`` holds 32 one-line faults, each with its
old text, its new text and the test that must catch it. Thirty were drawn
at random from the RTL. Two were chosen outside the draw and are run against
the macro-model tests named for them: m34 rounds F_N with 2^9 in place of
2^7 (``top_freq_lock_exact_macros``), and m35 takes an ``ACQ_TIMEOUT`` of
0xFFFF in place of zero as no limit (``top_acq_timeout_max_macros``). On m34,
``top_freq_lock_exact``, ``top_freq_lock_exact_open``, ``freq_finalise`` and
``freq_finalise_fll_off`` fail as well, and on m35 ``top_acq_timeout_max``,
``top_acq_timeout_none`` and ``acq_timeout_range`` do. ``make mutants``
applies every fault to its own copy of the tree and runs that test. A fault
is killed when the test prints ``FAIL``, and a stop by the testbench's cycle
watchdog counts as a kill. A build error, a wall-clock time-out or a test
that leaves no result does not.

A row leaves the table only when its line is gone. Its identifier and reason
are then kept in ``dv/mutants/removed.tsv``, and ``scripts/mutants_draw.sh
--add`` draws the same number of rows from the lines changed since a given
revision, so the drawn part of the table keeps 30. The move of the per-channel state into RAM
tables removed m02, m05 and m10 and added m31 to m33, all three on lines of
``glj_interp`` that the move changed.

A fault that survives its test and has a proof in ``formal/eqy`` is then
checked with eqy against the original module, read with slang from a second
copy. It is reported as proved when every partition is proved equivalent.
An undecided or failed proof leaves the fault not killed. At most two faults
may be waived, each with its reason in ``dv/mutants/waivers.tsv``, and
``dv/mutants/known.tsv`` lists the faults that are still open.

The faults that their first test did not catch are handled as follows.

.. list-table:: Faults handled by a proof, a waiver or an added test
   :header-rows: 1

   * - Fault
     - Unit
     - Outcome
   * - m01
     - interp
     - Waived. The mutated half-band filter declares arrays of length zero,
       which slang rejects, so no proof can read it.
   * - m03
     - pngen
     - Proved for the three tree sizes that ``glj_jump`` instantiates
   * - m04
     - ctrl
     - Killed by ``mut_ctrl_reset``, which expects no event from ``glj_ctrl``
       in reset or in the clocks after it
   * - m06
     - ctrl
     - Proved at two channels. The mutated line does not depend on the
       channel count.
   * - m09
     - ctrl
     - Killed by ``mut_ctrl_acq_range``, which sends results for every
       channel number past an eight-channel build
   * - m16
     - acq
     - Proved with both RAMs as black boxes, whose read data are then shared
       inputs of the two designs
   * - m19
     - freq
     - Proved
   * - m21
     - interp
     - Killed by ``mut_interp_sat``. The clamp cannot be reached from 16-bit
       samples, so the test forces the rounded sums in front of it in every
       point and component.
   * - m25
     - freq
     - Killed by ``freq_exact``, which checks the kind of every FLL table
       entry. It passed ``freq_noise``, its first test, once the finaliser
       was rebuilt.

The draw gave no fault to ``nco``, ``track``, ``top`` or the common cells.
