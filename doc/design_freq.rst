..
   ==========================================================================
   design_freq.rst
   Design of glj_freq
   ==========================================================================

#############################
glj_freq design
#############################

glj_freq turns segment results into loop updates and interval measurements.
Every segment of a running channel gives a prompt phase and three magnitudes
from a pipelined vectoring CORDIC. From these the unit unwraps the phase,
counts lock, forms the DLL discriminator, runs the pull-in FLL and
accumulates the regression sums of the track interval. When an interval ends,
a snapshot of its sums goes to a separate finaliser. Its slope lane computes
the slope, the record frequency and the track FLL update within 17 clocks,
and its record lane computes the code phase in ten beats of eight clocks with
many intervals in flight.

The segment path accepts one segment every three clocks and keeps up with 32
segments that arrive on consecutive clocks. The finaliser accepts a snapshot
on any clock and completes one record every eight clocks, so the results of
32 intervals that end together reach glj_ctrl within 448 clocks of the last
sample of each and every track FLL entry is written within 256 clocks
(section 6).

1. Interface
============

1.1 Parameters
--------------

The parameters are listed below.

.. list-table:: Parameters of glj_freq
   :header-rows: 1

   * - Name
     - Default
     - Meaning
   * - ``NUM_CHANNELS``
     - 32
     - Channels, 1 to 32
   * - ``FLL_EN``
     - 1
     - 0 removes the FLL filter and its table writes, and the record
       frequency is the programmed NCO frequency plus the regression

1.2 Ports
---------

The ports are listed below. Types are those of glj_pkg.

.. list-table:: Ports of glj_freq
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset
   * - ``i_cfg_wr``
     - in
     - glj_cfg_wr_t
     - Configuration broadcast, CFG_PERIOD, CFG_NCO_FREQ and CFG_INTERVAL_N
       are kept
   * - ``i_loop_cfg``
     - in
     - glj_loop_cfg_t
     - FLL gains, DISC_GAIN, lock and FLL lock thresholds, LOCK_MAX
   * - ``i_gen``
     - in
     - 4 bits per channel
     - Current generation of every channel
   * - ``i_seg_valid``, ``i_seg``
     - in
     - logic, glj_seg_result_t
     - Segment results, at most one per clock
   * - ``i_track_note``
     - in
     - glj_track_note_t
     - Track decision from segment k, no pull-in FLL update after it
   * - ``o_disc``
     - out
     - glj_disc_t
     - DLL discriminator, one per segment
   * - ``o_fll_wr``
     - out
     - glj_table_wr_t
     - FLL table write, never valid with ``FLL_EN = 0``
   * - ``o_lock``
     - out
     - glj_lock_t
     - Lock report, one per segment
   * - ``o_interval_valid``, ``o_interval``
     - out
     - logic, glj_interval_result_t
     - Interval result, one-clock pulse
   * - ``o_fifo_overflow``
     - out
     - logic
     - A segment met a full segment FIFO and was lost (never expected)

1.3 Structure
-------------

The unit is split into the modules below.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Content
   * - ``glj_freq``
     - Wiring of the modules below
   * - ``glj_freq_input``
     - Segment FIFO, stale drop, CORDIC issue and result capture
   * - ``glj_cordic``
     - 16-iteration vectoring CORDIC, one vector per clock
   * - ``glj_freq_segment``
     - Context pipeline: unwrap, lock, pull-in FLL request, regression sums
   * - ``glj_freq_seg_state``
     - Segment state table with its lock flag and FLL hold writes
   * - ``glj_freq_disc``, ``glj_divider``
     - Discriminator with a pipelined shift-subtract divider
   * - ``glj_fll``
     - FLL filter, its state table, the correction table of the finaliser
       and the FLL table writes
   * - ``glj_finalise``
     - Snapshot queue and slope table between the two lanes
   * - ``glj_fin_slope``
     - Slope lane: slope, record frequency, FLL lock flag, track FLL
       request, configuration table
   * - ``glj_fin_record``
     - Record lane: ratio, means, rho, code phase and the result
   * - ``glj_fin_divide``
     - Restoring divider spread over a chain of beats
   * - ``glj_recip_table``
     - Generated reciprocal table of the regression denominator
   * - ``glj_freq_pkg``
     - Local widths and records

2. Segment path
===============

2.1 Input and CORDIC issue
--------------------------

Segments enter a 32-entry ``glj_fifo``. A push that meets a full FIFO is
dropped, pulses ``o_fifo_overflow`` and fails ``a_segment_fifo_never_full``.
The head of the FIFO is popped when the issue stage is free. A segment whose
generation differs from ``i_gen`` of its channel is dropped on the pop, one
per clock. A live segment sends P, E and L to the CORDIC on three
consecutive clocks, so the next pop is three clocks later.

The segment's own fields travel past the CORDIC in a 12-entry flop FIFO, which
holds at most nine segments. They include the operands of the timing
residual, the 28-bit prompt sum and the 29-bit L - E, both exact.

2.2 CORDIC
----------

``glj_cordic`` computes the recurrence of the interface specification
(section 7.1) exactly. A vector with negative x is first rotated by half a
turn, so the 16 iterations only have to cover the right half plane, and the
29-bit result holds the negation of -2^27. Then the vector is normalised.
The leading-one search runs over x OR y, with y inverted when it is negative,
and the shift brings that leading one to bit 21 of a 26-bit datapath, so
small vectors keep the same relative precision as large ones. Every
iteration shift is an arithmetic right shift that truncates. The values stay
within +-2^24, so the datapath never wraps. The angle accumulator has 24
fraction bits of a turn and is rounded half up to 16 bits at the end.

The magnitude is formed from x >> 5, a 20-bit value, times round(2^18 / K16)
= 159188 in a 20 x 18 ``glj_mult``, where K16 = 1.64676 is the gain of 16
iterations. The product is shifted right by 17 plus the normalisation shift,
and the one remaining fraction bit is rounded half up, which gives 2^11 units
of the correlation sum. The result is saturated to 16 bits. The latency is 24
clocks.

The accuracy against the exact angle and magnitude was measured over every
16-bit angle at nine radii from 1.3e8 down to 5, over every vector with both
components within +-64 and over the random and corner vectors of
``freq_cordic`` (section 7), about a million in all. The radii include
57,344 and 71,680, which are prompt magnitudes of 28 and 35 in 2^11 units.
The results are listed below.

.. list-table:: CORDIC accuracy
   :header-rows: 1

   * - Quantity
     - Worst error
     - Note
   * - Angle
     - 0.83 LSB of a 16-bit turn
     - Against the exact angle
   * - Angle below a magnitude of 64 (2^11 units)
     - 0.82 LSB of a 16-bit turn
     - Normalisation keeps small vectors at full precision
   * - Magnitude
     - 1 LSB
     - Against the exact magnitude rounded to 2^11 units
   * - Angle of an exact 16-bit grid angle at radius 2^26
     - 0
     - Relied on by the exact FLL test

2.3 Context pipeline
--------------------

After the CORDIC a segment passes seven stages in ``glj_freq_segment``. The
context of the channel is read from ``glj_ram_1r1w`` (32 x 568 bits) on the
clock before stage 1 and written back from stage 7. A channel's next segment
comes at least 480 samples later, so no forwarding is needed, and
``a_one_per_channel`` checks that no channel is in the pipeline twice. The
stages are listed below.

.. list-table:: Segment stages
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Run start, prediction a + w, phase step, lock count, FLL request,
       discriminator issue, cross products issued, interval bookkeeping
   * - 2
     - Phase error against the prediction, FLL lock flag, lock report,
       square products issued, time sum
   * - 3
     - Unwrapped phase and tracker update
   * - 4
     - Phase relative to the interval's first segment, cross sum, issue of
       j times phase
   * - 5
     - Phase sum and power sum
   * - 6
     - Weighted phase sum
   * - 7
     - Context write and interval snapshot

The context fields are listed below.

.. list-table:: Channel context
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - ``track_a``, ``track_w``
     - 48 each
     - Tracker a and w, 16 integer and 32 fraction bits of a turn
   * - ``angle_prev``
     - 16
     - Last segment angle, for the pull-in error
   * - ``phi_first``
     - 32
     - Unwrapped phase of the interval's first segment, 16.16 turns
   * - ``sum_phi``, ``sum_jphi``
     - 48 each
     - Sums of phi_j - phi_0 and j (phi_j - phi_0), 2^-16 turn
   * - ``sum_cross``, ``sum_power``
     - 67 each
     - Sums of Re{(L - E) conj(P)} and \|P\|^2, exact
   * - ``sum_dt``
     - 48
     - Sum of t_j - t_0, 2^-16 sample
   * - ``t_first``, ``t_mid``
     - 48 each
     - t_0 and t_m, index and 16 fraction bits
   * - ``c_mid``
     - 25
     - Code index of the middle chip of segment m
   * - ``sum_mag``
     - 24
     - Sum of \|P_j\|
   * - ``sat``
     - 1
     - OR of the segment flags

The sums restart on the first segment of every interval and on every pull-in
segment. Lock count, FLL lock flag, FLL hold and the run bookkeeping are kept
in the segment state table of section 5.

The interval's first and last segments are marked by glj_interp
(``seg_in_interval`` and ``interval_last``). The middle segment m = floor(N/2),
whose time and code index become ``t_mid`` and ``c_mid``, is found with N, the
INTERVAL_N of the channel's run, read from the interval length table (section
5.1). The INTERVAL_N register is not used, so a write reaches only runs
started after it. The assertion ``a_interval_last_matches_n`` checks that
every live segment that ends an interval is segment N - 1.

2.4 Unwrap
----------

The tracker of the interface specification (section 7.2) runs with a and w
as 48-bit turns with 32 fraction bits, modulo 2^16 turns. The error is the
low 32 bits of the 16-bit angle minus the prediction, read as a signed
fraction, which is the wrap to [-1/2, 1/2). Because phi_j = pred + e equals the
angle plus a whole number of turns, its low 16 fraction bits are zero and the
unwrapped phase is exact in 16.16 format. The halving and the step of w/8 are
arithmetic shifts, so the tracker differs from double precision by less than
2^-30 turn.

2.5 Discriminator
-----------------

D = (\|L\| - \|E\|) / (\|L\| + \|E\|) is formed from the 16-bit magnitudes.
``glj_divider`` produces 17 quotient bits of \|L - E\| x 2^16 / (L + E), one
per stage, and the result is rounded half up to Q1.15, given the sign and
saturated at +32767. Both magnitudes zero give zero. ``o_disc`` leaves 19
clocks after stage 1.

2.6 Lock
--------

The lock count and ``code_lock`` follow the interface specification (section
7.6). The FLL lock flag is the magnitude of the last FLL error against
FREQ_LOCK_THRESHOLD. In pull-in it is updated from every segment's error. In
track only the finaliser writes it, when it emits an interval result, so on
``o_lock`` it reflects whichever interval has been finished by then. The
record carries the flag of its own interval.

2.7 Run start
-------------

Segment 0 of a run clears the tracker, lock count, FLL state, FLL hold and
the interval bookkeeping. A segment 0 that directly follows segment 65535 of
the same generation is the unit count wrapping, not a new run, and clears
nothing. In the same way the correction in force of section 3.2 is chosen by
whether an interval of the track run has already ended, not by the interval
number.

3. FLL
======

3.1 Filter
----------

``glj_fll`` keeps C and R of every channel in its state table (section 5). It
takes pull-in requests from stage 1 of the segment path and track requests
from the finaliser, and the pull-in request wins a clock on which both
arrive. Pull-in requests are at least three clocks apart, so a track request
waits at most one clock in the two-entry request FIFO of the slope lane. The update is

   R = sat(R + (KI x err) >>> 24)

   C = sat(C + (KP x err) >>> 16 + R)

where ``>>>`` rounds down and sat clamps to the signed 32-bit range. R is
clamped like C so it cannot wrap. The error of a pull-in segment is the
16-bit phase step times 2^7, which is exact. The error of a track interval is
F rounded half up to NCO units and limited to +-(2^23 - 1), a whole turn per
segment. The products are ``glj_mult`` instances of 24 x 17 bits. The table
write {gen, kind, unit, sat, C} leaves six clocks after the request. Its
``sat`` is set when the update clamped R or C, for pull-in and track updates
alike. Each flag comes from the comparison of the stage that clamps its sum,
so it adds no logic depth. Requests of a stale generation are dropped.

A pull-in segment requests an update unless a track note has arrived for the
run. The note of segment k arrives a few clocks after ``o_lock`` of segment k,
long before segment k + 1, so segment k + 1 and every later segment write no
pull-in entry.

3.2 Correction in force
-----------------------

An update computed from interval k is in force over interval k + 2. The
record frequency therefore uses the last pull-in correction for the first
two intervals of a track run and the correction written two intervals back
for every later one. This is the current C when the first interval is
finalised and the previous C after that, because each finalisation writes
exactly one update. The slope lane reads C and the previous C 13 clocks
after the snapshot and issues its own update 4 clocks later. A channel's
snapshots are at least one segment (480 clocks) apart, so the update of its
previous interval has always been written by then, which
``a_correction_settled`` checks, and no other update of the channel can
come between the read and the request. With ``FLL_EN = 0`` the correction
is zero.

4. Interval finalisation
========================

4.1 Lanes
---------

Stage 7 of the segment path sends a snapshot of the sums when the last
segment of a track interval passes, at most one every three clocks. The
snapshot enters the slope lane and, on the same clock, the 32-entry snapshot
queue of the record lane. The slope lane is a pipeline of 17 stages. It
writes its results into the slope table, a row per channel, and the record
lane reads that row when it needs the frequency and the period. The queue
push is asserted never to meet a full queue.

Both lanes keep snapshot order, so records leave in the order their
snapshots arrived. Every snapshot runs through both lanes. A track request,
FLL lock flag or result whose generation differs from ``i_gen`` of its
channel when it leaves is not sent, so the results of a stopped or restarted
run are dropped without taking the place of any other snapshot.

4.2 Slope lane
--------------

Snapshots are at least three clocks apart, because segments are. A register
that the slope lane loads for one snapshot therefore holds its value for
three clocks, and each multiplier takes the three limbs of a snapshot on
three consecutive clocks. The stages are listed below, counted from the
clock after the snapshot.

.. list-table:: Slope lane stages
   :header-rows: 1

   * - Stage
     - Work
   * - 0 to 4
     - The three limbs of sum phi times N - 1 on one 17 x 9 ``glj_mult``,
       subtracted from 2 sum jphi as they arrive, giving the numerator
       2 sum jphi - (N - 1) sum phi, then the reciprocal entry
   * - 5 to 9
     - The three limbs of the numerator times the two limbs of the mantissa
       on two 17 x 17 ``glj_mult``, accumulated into the 80-bit product
   * - 10
     - Shift by the exponent and saturation
   * - 11
     - F_fine rounded
   * - 12
     - F in NCO units, correction and configuration reads issued
   * - 13 to 15
     - FLL error limit and its flag, correction in force, NCO base, FLL
       lock flag, record frequency
   * - 16
     - Slope table write, track request, lock flag to the segment state

4.3 Record lane
---------------

The record lane is a chain of ten stages that all advance together at the end
of a beat of eight clocks. Each stage holds one interval for a beat, so ten
intervals are in flight and one result leaves every beat. An interval that
is at the head of the queue on the first clock of a beat enters the first
stage for that beat and is popped at its end. Inside a beat every register
takes a new value on every clock from registers that settled earlier in the
beat, so no stage needs a sequencer. A division is spread over several
stages by ``glj_fin_divide``, which steps the division held in each stage on
every clock and hands it to the next stage on the last step of the beat. The
stages are listed below.

.. list-table:: Record lane stages
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - \|sum cross\|, ratio limits and the ratio's saturation flag,
       t_0 - S_ref
   * - 1 to 3
     - Ratio (24 quotient bits), mean time (48, two per clock) and mean
       magnitude (24)
   * - 4
     - Ratio, rho from a 25 x 17 ``glj_mult``, offsets, value V, slope
       table read
   * - 5 to 8
     - V modulo P x 2^16, 32 quotient bits
   * - 9
     - Code phase and the result

The result leaves on the second clock of the last beat, 74 clocks after the
interval entered the first stage.

4.4 Fixed point
---------------

With the phases in 2^-16 turn the slope numerator is
NUM = 2 sum jphi - (N - 1) sum phi, and the residual is

   F_fine = NUM x 12 / (N (N^2 - 1)) x 2^14

in 2^-40 cycle per sample. ``glj_recip_table`` holds 12 / (N (N^2 - 1)) for N =
2 to 150 as a 32-bit mantissa in [2^31, 2^32) and an exponent. It is written
by ``scripts/gen_recip.py`` and is the only generated file. The product is
shifted by the exponent less 14, rounded half up and saturated to 48 bits.
N = 1 gives zero. F in NCO units for the FLL and the flag is F_fine / 2^8
rounded half up.

The record frequency is ((CH_NCO_FREQ + C) mod 2^32) x 2^8 + F_fine, taken
modulo 2^40. The 32-bit sum wraps as the NCO itself does.

The timing residual uses the exact sums of the interface specification
(section 6.4), and the 67-bit interval sums cannot overflow. The ratio
sum cross / sum power is computed to 22 fraction bits, rounded towards zero,
and saturates at +-(4 - 2^-22). Rho is DISC_GAIN x ratio x 2^-12, rounded
half up to 2^-24 chip, so unless the ratio saturates it lies within
2^-18 + 2^-25 chip of the formula at the largest DISC_GAIN. The ratio
saturates when \|sum cross\| >= 4 sum power, with a non-zero sum power.

The result's ``sat`` is the OR of the segment flags, of a limited F_N and of
a saturated ratio. The segment flags include the marks of clamped loop terms
that glj_interp carries onto the chips. The F_N flag is set with the FLL error
limit when F_N lies outside +-(2^23 - 1), is kept in the slope table row and
is ORed in on record stage 9. The ratio flag joins the segment flags on record
stage 0. Neither changes the latency. The FLL lock flag is formed from the
unlimited F_N.

The mean time is (sum of t_j - t_0) x 2^8 / N, so t_bar - S_ref is formed in
2^-24 sample without the 32-bit index. Times are differences modulo 2^48, so
an interval across the index wrap needs nothing special. The code phase is

   V = c_m x 2^16 + round(2^16 x (256 ((N-1)/2 - m) - (t_bar - S_ref)/2 - rho))

in 2^-16 chip. Its magnitude, saturated to 43 bits, is reduced modulo
P x 2^16 with 32 quotient bits, where 26 are enough for any period from 2. A
negative V with a non-zero remainder gives P x 2^16 minus the remainder. The
mean prompt magnitude is the sum divided by N, rounded down. A period below 2
is an assertion failure (``a_period_valid``).

5. Channel tables
=================

5.1 Tables
----------

Every per-channel value of the unit is held in a ``glj_ram_1r1w`` of 32
rows, which maps to ``fakeregfile_32x46`` tiles with ``GLJ_MACROS``. The read
is registered, so each table is read one clock ahead of its use. Contents
after reset are unknown. The tables are listed below, with the context RAM
of section 2.3 for completeness.

.. list-table:: Channel tables
   :header-rows: 1

   * - Table
     - Fields
     - Bits
     - Writer
     - Reader
   * - Context (``glj_freq_segment``)
     - Section 2.3
     - 568
     - Stage 7
     - Issued with the segment, used on stage 1
   * - Segment state (``glj_freq_seg_state``)
     - ``last_gen`` (4), ``unit_wraps``, ``interval_seen``, ``lock_count``
       (8), ``freq_lock``, ``fll_hold``
     - 16
     - Stage 2 (``freq_lock`` only in pull-in and on a run start), with
       masked writes of ``freq_lock`` from the finaliser and of ``fll_hold``
       from the track note
     - Issued with the segment, used on stage 1
   * - FLL state (``glj_fll``)
     - C, R
     - 64
     - Filter stage 4
     - Issued on stage 0, registered on stage 1, used on stage 2
   * - Correction (``glj_fll``)
     - C, previous C
     - 64
     - Filter stage 4, the same write as the FLL state
     - Issued on stage 12 of the slope lane, used on stage 13
   * - Interval length (``glj_freq_segment``)
     - INTERVAL_N of the run (8)
     - 8
     - ``i_cfg_wr``, CFG_INTERVAL_N
     - Issued with the segment, used on stage 1
   * - Configuration (``glj_fin_slope``)
     - ``CH_PERIOD`` (25), ``CH_NCO_FREQ`` (32)
     - 57
     - ``i_cfg_wr``, one field per write through the write mask
     - Issued on stage 12 of the slope lane, registered on stage 13, used
       on stage 14
   * - Slope (``glj_finalise``)
     - Record frequency (40), FLL lock flag, F_N limited, ``CH_PERIOD``
       (25)
     - 67
     - Stage 16 of the slope lane
     - Issued on every clock of record stage 4, used on its last clock

The FLL state table is read on stage 0 and its read data is registered
before the adders of stage 2, because the tile's read path and the wrapper's
hold multiplexer leave too little of the clock for a 34-bit add with
saturation.

5.2 Write order and forwarding
------------------------------

The segment state table has one write port, which the stage 2 write of a
segment owns. A lock flag from the finaliser or a track note that finds the
port taken waits in its own one-entry register and is written on the next
free clock, the lock flag first. Segment writes are at least three clocks
apart, so a lock flag waits at most one clock and a track note at most two.
A lock flag and a segment write of the same channel on one clock therefore
end with the lock flag, as before. A segment write that clears ``fll_hold``
drops a track note of the same row that is still waiting, because the note
arrived first.

A segment in track that does not start a run leaves ``freq_lock`` out of the
mask of its row write, because it only passes on the flag that it read. A
lock flag that the finaliser writes between that read and the row write is
therefore kept, and the channel's next segment reads it.

The read distances are listed below. A distance is counted from the write
clock to the clock on which the read is issued, and the table returns a write
only at distance 1 or more.

.. list-table:: Read after write
   :header-rows: 1

   * - Table
     - Same-channel case
     - Handling
   * - Context, segment state (segment write)
     - Next segment of the channel, at least 480 clocks later
     - ``a_one_per_channel``, ``a_read_after_write``
   * - Segment state (lock flag, track note)
     - Written on the read clock or still waiting
     - Forwarded from the arriving write or the waiting register
   * - FLL state
     - Next request of the channel, at least six clocks later
     - ``a_one_per_channel``, ``a_state_read_after_write``
   * - Correction
     - Filter write on the read clock
     - Forwarded from the write data
   * - Interval length
     - ``i_cfg_wr`` on the read clock
     - Only a stale segment can meet it, because a start loads the row before
       its arm, so no forwarding (``a_interval_row_stable``)
   * - Configuration
     - ``i_cfg_wr`` on the read clock
     - Forwarded field by field
   * - Slope
     - Written at least 16 clocks before the first read, next write of the
       channel at least one segment later
     - ``a_slope_row_own``

A track note always arrives after the stage 2 write of its own segment,
which ``a_note_after_row`` checks, so the clear of ``fll_hold`` at a run
start can never overtake it.

5.3 Reset
---------

The segment state table has a reset flag per channel that is set by the
first segment write after reset. A row whose flag is clear reads as zero,
the reset value of every field, and the first segment write after reset
also clears ``fll_hold``. A track note or a lock flag for a row whose flag
is clear is an assertion failure.

Every other row is written before it can be read. The first FLL request of
a run clears the filter, and the start sequence of ``glj_ctrl`` writes
``CH_PERIOD``, ``CH_NCO_FREQ`` and INTERVAL_N before the channel produces a
segment. The remaining reset state is the generation input, the beat counter
of the record lane and the valid bits of the pipelines.

6. Budgets
==========

The budgets measured in the unit tests are listed below. Latencies count
from the clock on which the segment is at ``i_seg``, and the testbench
checks them against the budget less 32 clocks, which it leaves for
glj_track. The lone figures are printed by ``make test-freq_exact`` and
the others by ``make test-freq_noise``, where the segments of 32 channels,
and at N = 150 their last segments, arrive on consecutive clocks.

.. list-table:: Measured budgets
   :header-rows: 1

   * - Item
     - Budget
     - Measured
   * - DLL discriminator, lone segment
     - 256 clocks from glj_interp
     - 49 clocks
   * - Pull-in FLL entry, lone segment
     - 256 clocks from glj_interp
     - 37 clocks
   * - Last of 32 segments on consecutive clocks
     - 256 clocks from glj_interp
     - 111 (discriminator), 99 (FLL entry)
   * - Track FLL entry, lone interval
     - 256 clocks from glj_interp
     - 60 clocks
   * - Interval result, lone interval
     - 448 clocks from glj_interp
     - 118 clocks
   * - 32 intervals ending together, last track FLL entry
     - 256 clocks from glj_interp
     - 122 clocks
   * - 32 intervals ending together, last result
     - 448 clocks from glj_interp
     - 328 clocks
   * - 32 intervals ending together, spacing of the results
     - 8 clocks
     - 8.0 clocks

The result budget follows from the lock report of the channel's next
segment, which comes at least 480 samples after the interval's last sample.
The result always reaches glj_ctrl first, so a loss decided on that segment
never overtakes it. The worst case is the burst above, because the segment
path takes at most one segment every three clocks and a channel's next
snapshot is at least 480 clocks after its last one. The slope lane adds a
fixed 17 clocks to the segment path, and a track request waits at most one
clock at ``glj_fll``. In the record lane a snapshot waits at most one beat
for the queue head, then a beat for each snapshot ahead of it, then 74
clocks. RTL assertions check the slope table write against 19 clocks and the
result against 320 clocks from the snapshot (``a_slope_budget``,
``a_record_budget``).

In the default build synthesized at the slow corner (``make synth-default``)
``glj_freq`` is 125,351 cells, 20,942 flops and 39 register-file tiles after
floorplan, with at least 955 ps of setup slack on paths into it.

Every stage holds at most one adder of up to 80 bits, one shifter or
a ``glj_mult``. The two 29 x 29 products of the timing residual in
``glj_freq_segment`` are split by ``glj_mult`` into four products of 15-bit
and 14-bit halves, formed from its inputs in the first stage and summed in
the second. The largest whole products are 25 x 17 and 24 x 17.

7. Verification
===============

The testbench ``tb_freq`` drives segment sums and plays glj_ctrl for the
track decision and the note. Its reference model is a double-precision class
written from the interface specification (section 7). The model takes the
exact angle and magnitudes in place of the CORDIC recurrence of section 7.1,
so its tolerances follow from a 2-LSB bound on the angle. Stimulus with exact 16-bit angles makes every pull-in
FLL entry exact, and the frequency of a record must then agree within about
one LSB of 2^-40. The code phase must agree within 1/1024 chip. The
unwrapped phase of every segment is compared with the model's. The
discriminator must lie within the range that +-1 LSB of the magnitudes allows,
and it must equal the value formed from the 16-bit magnitudes that the CORDIC
returned for the segment.
Lock counts, units, flags, indices and the order of every output are exact.
The saturation bits of the results and of the FLL entries are exact as well,
except where an FLL sum, F_N or the ratio lies within the model's tolerance
of its limit, where they are not checked.
Every latency is checked against its budget of section 6, and where the
channels start together the results of intervals that end together must
be at most eight clocks apart.
In track the per-segment FLL lock flag is not checked, for the reason given
in section 2.6.

Two further testbenches drive the tables of section 5 on their own, so that
every forwarding case is met many times. ``tb_freq_seg_state`` compares the
segment state table with a flop array written in the old order (segment row,
then lock flag, then track note) on four channels, with segment writes three
clocks apart and lock flags and notes aimed at the channel being read. A
segment write changes the lock flag of a written row only when it is told to.
``tb_fll`` compares the correction reads and every table entry, ``sat``
included, of ``glj_fll`` with the filter step of the interface specification
(section 7.4) applied five clocks after each request. After the random
traffic, every channel is cleared and driven with the largest gains and the
largest error of its sign until C and then R saturate, and cleared again.
Both testbenches reset in mid-run and fail unless each forwarding case was
seen.

``tb_freq_lock`` drives ``glj_freq_segment`` with segments of four channels
(32 on the register file models), first in pull-in and then in track, and
plays the finaliser's lock flag 0 to 3 clocks after the read of a segment of
the same channel, also with a segment of another channel in between, then in
random trials. Following section 7.6 of the interface specification, a report
in pull-in must carry the flag of its own segment's error, and a report in
track the flag of the last FLL error before its segment's read, from the last
pull-in segment or the finaliser. A report whose segment was in the pipeline
when a flag for its channel arrived is not checked, because the specification
leaves that timing open. Every flag sent is the inverse of the channel's
current flag, and the test fails unless such a flag was read back at each
distance from a read of its own channel and of another channel.

The tests are listed below, with their results for the seeds in
``dv/unit/freq/test.mk``.

.. list-table:: Tests (``make test-<name>``)
   :header-rows: 1

   * - Test
     - Content
     - Result
   * - freq_cordic
     - Every 16-bit angle at nine radii down to 5, exact grid angles,
       corners, every vector within +-64, 100,000 random vectors, then
       axes, powers of two, the saturation edge, half-LSB points,
       54,000 vectors with y = -2^k and 150,000 further random vectors,
       each against the exact values and
       bit for bit against the recurrence of the interface specification
       (section 7.1)
     - Pass, 997,319 vectors bit-exact, angle within 0.83 LSB and
       magnitude within 1 LSB of the exact values
   * - freq_exact
     - 8 staggered channels, exact angles, N = 7, nearly half a turn per
       segment on channel 0, a channel across the index wrap. In this and
       every other ``tb_freq`` test the run's N is loaded through
       CFG_INTERVAL_N and the INTERVAL_N input of ``i_loop_cfg`` is rewritten
       every 3,000 clocks with 0, 150, 1, 255 and 3
     - Pass, frequency within 0.8 LSB
   * - freq_noise
     - 32 channels in bursts on consecutive clocks, noise, fades, N = 150,
       32 intervals ending together, the budgets of section 6
     - Pass, last track FLL entry after 122 clocks, last result after 328
       clocks, results 8.0 clocks apart, code phase within 7e-6 chip
   * - freq_short
     - N = 1, 40 intervals on 4 channels
     - Pass
   * - freq_stale
     - Restarts with segments still in the FIFO, with a snapshot being
       finalised and with snapshots queued
     - Pass
   * - freq_reset
     - Reset in mid-traffic, a burst on the first clock after it
     - Pass
   * - freq_wrap
     - Segment and interval numbers wrapping inside a track run
     - Pass
   * - freq_fll_off
     - ``FLL_EN = 0``, noise, N = 2
     - Pass, no FLL writes
   * - freq_limits
     - 8 channels, exact angles, N = 7, 16 intervals, no segment flags.
       Frequency ramps of +-0.01 turn per segment squared carry F_N through
       +-(2^23 - 1), prompts of 1/64 the size of early and late saturate the
       ratio either way, and one channel stays within both limits
     - Pass, 32 intervals with F_N limited, 48 with the ratio saturated,
       every saturation bit checked
   * - freq_macros
     - freq_stale with every table, the segment FIFO and the snapshot queue
       on the register file models (``GLJ_MACROS``)
     - Pass
   * - freq_seg_state
     - Segment state table against the flop array, 40,000 clocks
     - Pass, 1,786, 205 and 478 reads of a lock flag on the read
       clock, waiting and one clock old
   * - freq_seg_state_macros
     - As freq_seg_state with 32 channels on the register file models
     - Pass
   * - freq_fll
     - Correction reads and table entries of ``glj_fll`` against the filter
       model, 40,000 clocks, then 66,020 directed updates per channel
     - Pass, 3,748 reads on the clock of their row's write, 1,439
       one clock after it, 276,012 entries, 261,400 with C saturated alone,
       1,852 with R saturated
   * - freq_lock
     - Lock flags from the finaliser 0 to 3 clocks after a segment's read,
       directed and in 4,000 random trials on four channels
     - Pass, 7,324 flags checked in track, changed flags read back at
       distance 0 to 3: 123, 596, 593 and 736 after a read of their own
       channel, 1,124, 567, 558 and 505 after another channel's
   * - freq_lock_macros
     - As freq_lock with 32 channels on the register file models
     - Pass, 10,375 flags checked in track
   * - freq_finalise
     - Snapshots driven into ``glj_finalise`` with exact slope numerators,
       N from 74 to 150 and random corrections, so that F_rec steps through
       127, 128, -128, -129, 383, 384, -384, -385, the edges of the F_N limit
       and the flag edges of thresholds 1, 2 and a random one. The FLL error,
       its limit flag and the lock flag are compared exactly with
       floor((F_rec + 2^7) / 2^8), F_rec taken from the record
     - Pass, 2,771 intervals, 40 of 40 edges reached
   * - freq_finalise_fll_off
     - As freq_finalise with ``FLL_EN = 0`` and 8 channels, flags only
     - Pass, 2,949 intervals, 40 of 40 edges reached
