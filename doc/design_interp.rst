..
   ==========================================================================
   design_interp.rst
   Design of glj_interp and glj_dll
   ==========================================================================

#############################
glj_interp design
#############################

glj_interp is the first stateful stage of the sample pipeline. For every
accepted sample of a tracking channel it advances the channel's chip timing,
decides whether the sample evaluates a chip, and if so interpolates the early,
prompt and late values of that chip from the channel's last twelve input
samples. It counts chips, segments and track intervals, and it applies the
DLL, FLL and mode updates from the loop tables at segment ends. The DLL
filter, glj_dll, sits inside the unit and writes the DLL table.

Samples of an idle, stopped or acquiring channel pass through with their
sideband and produce no chip. One output leaves for every input, exactly
``INTERP_LATENCY`` clocks later, so ``o_interp.valid`` follows
``i_head.valid``.

1. Interface
============

1.1 Parameters
--------------

The parameters and the fixed latency are listed below.

.. list-table:: Parameters of glj_interp
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``NUM_CHANNELS``
     - 32
     - Channels, 1 to 32
   * - ``FLL_EN``
     - 1
     - 0 removes the FLL table, holds the correction at zero and never
       expects an FLL entry
   * - ``INTERP_LATENCY``
     - 17
     - Local parameter, clocks from ``i_head`` to ``o_interp``

1.2 Ports
---------

The ports of glj_interp are listed below. Types are those of glj_pkg.

.. list-table:: Ports of glj_interp
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset
   * - ``i_head``
     - in
     - glj_head_t
     - Samples with the head's sideband
   * - ``i_cfg_wr``
     - in
     - glj_cfg_wr_t
     - Configuration broadcast, CFG_START_OFFSET, CFG_SPACING and
       CFG_INTERVAL_N are kept
   * - ``i_loop_cfg``
     - in
     - glj_loop_cfg_t
     - DLL_KP and DLL_KI are used
   * - ``i_disc``
     - in
     - glj_disc_t
     - DLL discriminator per segment, at most one per clock
   * - ``i_fll_wr``
     - in
     - glj_table_wr_t
     - FLL table write
   * - ``i_mode_wr``
     - in
     - glj_table_wr_t
     - Mode table write
   * - ``o_interp``
     - out
     - glj_interp_out_t
     - Sample, sideband, FLL correction and chip
   * - ``o_loop_clamp``
     - out
     - glj_loop_clamp_t
     - Channel and generation of a sample whose update applied a DLL or FLL
       entry with a clamped loop term, on clock 2
   * - ``o_table_error``
     - out
     - logic
     - Pulse with the output of a sample on which an expected DLL or FLL
       entry was missing

glj_dll has the ports ``i_clk``, ``i_rst_n``, ``i_dll_kp``, ``i_dll_ki``
(16 bits each), ``i_disc`` and ``o_dll_wr`` (glj_table_wr_t).

2. Pipeline
===========

The stages are listed below, counted from the clock on which a sample is at
``i_head``.

.. list-table:: Stages
   :header-rows: 1

   * - Clock
     - Stage
     - Work
   * - 0
     - Lookup
     - Context, configuration and loop table reads, forwarding selects
   * - 1
     - Update
     - Tag checks, chip decision, timing recurrence, counters, table
       application
   * - 2
     - Grid
     - Half-band pair sums and evaluation points
   * - 3
     - Grid
     - Half-band tap products by shift and add
   * - 4
     - Grid
     - Half-band tap sums and rounding
   * - 5 to 16
     - Farrow
     - Window select, coefficients, three multiply-add steps, rounding
   * - 17
     - Output
     - ``o_interp`` and ``o_table_error``

2.1 Context read-modify-write
-----------------------------

The context of a channel is held in a 536-bit row of the context table
(section 2.2). The read is issued at the lookup stage and the updated context
is registered at the end of the update stage, then written on the next clock.
A sample of the same channel at distance 1 takes the context from the update
register and one at distance 2 from the register behind it, because the RAM
returns the old word for a read issued on the clock of the write. Only
tracking samples (active and not acquiring) read or write the context, so the
forwarding selects consider only those.

The context fields are listed below.

.. list-table:: Channel context
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - ``hist``
     - 352
     - x[n-11] to x[n-1]
   * - ``delta``
     - 28
     - t_c - n for the next chip, 24 fraction bits, in [-6, 2)
   * - ``rate``
     - 24
     - DLL rate in force, 2^-24 sample per chip
   * - ``fll_corr``
     - 32
     - FLL correction in force, NCO units
   * - ``loop_mode``
     - 1
     - Pull-in or track
   * - ``chip_count``
     - 8
     - Chip within the segment
   * - ``seg_unit``, ``interval_unit``
     - 16 each
     - Segments since the start, intervals since track entry
   * - ``seg_in_interval``
     - 8
     - Segment within the interval
   * - ``seg_time``
     - 48
     - Middle-chip time of the segment, index and 16 fraction bits
   * - ``seg_seen``, ``interval_seen``
     - 1 each
     - A segment of the run, or an interval of the track run, has ended
   * - ``loop_sat``
     - 1
     - The segment is marked by a clamped loop term (section 6.2)

The start sample needs no context. It writes a fresh one with the history
cleared except for its own sample, delta equal to CFG_START_OFFSET minus one
sample (the start sample itself never evaluates a chip), rate, correction and
counters zero, the mode pull-in and ``loop_sat`` clear.

2.2 Tables
----------

Every per-channel array of the unit is a ``glj_ram_1r1w`` of one row per
channel, which takes fakeregfile_32x46 tiles with ``GLJ_MACROS`` and 32
channels. Each table has exactly one writer. A read returns its row on the
next clock, and a write is seen by reads issued on later clocks. The tables
are listed below.

.. list-table:: Tables of glj_interp and glj_dll
   :header-rows: 1

   * - Table
     - Writer
     - Read
     - Fields (bits)
     - Tiles
   * - Context (``u_ctx_ram``)
     - Update stage, one clock later
     - Lookup stage, tracking samples, used at the update stage
     - The context of section 2.1 (536)
     - 12
   * - Configuration (``u_cfg_ram``)
     - ``i_cfg_wr``, CFG_START_OFFSET, CFG_SPACING and CFG_INTERVAL_N, each
       under its own write mask
     - Lookup stage, every sample, used at the update stage
     - ``start_offset`` (25), ``spacing`` (6), ``last_segment`` (8)
     - 1
   * - DLL (``u_dll_table``)
     - ``glj_dll``
     - Lookup stage, tracking samples, used at the update stage
     - ``gen`` (4), ``kind`` (1), ``unit_next`` (16), ``sat`` (1), rate (24)
     - 1
   * - FLL (``u_fll_table``)
     - ``i_fll_wr`` (glj_freq)
     - As DLL
     - ``gen``, ``kind``, ``unit_next``, ``sat``, correction (32)
     - 2
   * - Mode (``u_mode_table``)
     - ``i_mode_wr`` (glj_ctrl)
     - As DLL
     - ``gen``, ``kind``, ``unit_next``, ``sat`` (unused), mode (1)
     - 1
   * - Integrator (``u_integ_ram`` in glj_dll)
     - DLL update, two clocks after ``i_disc``
     - With ``i_disc``, registered one clock before the update
     - ``gen`` (4), ``unit_next`` (16), integrator (44)
     - 2

A loop table entry stores its unit index plus one (``unit_next``), formed
on the write side, so the update stage only compares it with the context.
The gen and kind checks are made on the read data at the update stage.

The configuration and loop tables are written by other units, and a write is
seen by the samples that reach ``i_head`` on later clocks. These tables need
no forwarding. The context and integrator tables are read and written by their
own pipelines and take the row of a write still in flight from a register. The
forwarding paths are listed below.

.. list-table:: Forwarding
   :header-rows: 1

   * - Table
     - Same-channel distance
     - Source
     - Taken at
   * - Context
     - 1
     - ``ctx_r``
     - Update stage
   * - Context
     - 2
     - ``ctx_far_r``
     - Update stage
   * - Integrator
     - 1
     - ``last_row_r``, the row being written
     - Update
   * - Integrator
     - 2
     - ``last_row_r``
     - Read register, one clock before the update

Table content is unknown after reset. The flags and rules that keep an
unknown row from being used are listed below.

.. list-table:: Rows after reset
   :header-rows: 1

   * - Table
     - Protection
   * - Context
     - Only tracking samples read it, and a run begins with the start
       sample, which writes a fresh context without reading
   * - Configuration
     - The glj_ctrl start sequence writes every field before every arm
       (glj_head, glj_ctrl and glj_top design, section 2.4)
   * - DLL, FLL, mode
     - ``written_r``, one flop per channel, cleared in reset and by the
       channel's start sample at the update stage, and set by a write. A row
       not written in the current run reads as no entry, so an entry of an
       old run cannot match after the 4-bit generation has wrapped. A write
       on the clock of the clear wins.
   * - Integrator
     - ``written_r`` as above. A row not written restarts the integrator.

Each table has a simulation-only shadow copy in flops, and the assertions
``a_context_read``, ``a_config_read``, ``a_read_row``, ``a_row_read`` and
``a_row_written`` compare every row in use with it. They cover the
forwarding paths and the case of a write on the clock of a read.

3. Chip timing
==============

With delta = t_c - n, sample n evaluates a chip when the integer part of delta
is -6, which is n = floor(t_c) + 6. The next delta is then
delta + 1 + r, and otherwise delta - 1. Because the DLL holds
\|r\| <= 2^-3 sample per chip, 2 + r is at least one sample and at most one chip
falls on a sample.

This is the only single-clock recurrence in glj_interp. Its path is the
three-way forwarding multiplexer, a 4-bit compare for the chip decision, the
segment-end table match (an 8-bit and a 16-bit compare against the DLL table
read data), a rate multiplexer and one 28-bit adder.
The addend 1 + r is wired rather than added: with \|r\| < 1/2 sample, bit 24 of
r + 2^24 is the inverted sign of r and the lower bits are r itself.

The table entry that takes effect at a segment end changes the rate used for
the step from the segment's last chip, so the first chip of the next segment
already lies at t_c + 2 + r with the new rate.

4. Interpolation
================

4.1 Method
----------

The window x[n-11..n] leaves the update stage. Five half-band samples
u[2j+1], j = n-8 to n-4, are formed with the coefficients of the interface
specification (section 6.1), and together with x[n-7..n-4] they make the grid
u[2n-15..2n-7] at four samples per chip. Each of E, P and L is a cubic Lagrange
evaluation in the centre interval of its own four grid samples. The prompt
window starts at one of two grid positions and the early and late windows at
one of four, chosen by the integer part of the point's grid position.

The architecture specification evaluates one cubic at two samples per chip.
That cubic biases the early-late balance by about 0.03 chip with the 0.22
roll-off pulse, about twice the 1/64-chip code-phase budget. Upsampling by two
first reduces the bias to about 0.0015 chip at most at the default spacing
(section 8), so the upsampler was added ahead of the cubic.

4.2 Fixed point
---------------

The half-band products are shift-add trees over the canonical signed digits
of the four coefficients, 21 nonzero digits in all, so the upsampler needs no
multiplier. Every other multiply is a ``glj_mult`` with two stages. The widths
of the datapath are listed below.

.. list-table:: Datapath widths
   :header-rows: 1

   * - Quantity
     - Format
     - Note
   * - Grid sample u
     - 19 bits, 2 fraction bits
     - Half-band sum rounded, \|u\| <= 51154
   * - Position mu
     - 16 fraction bits
     - Truncated from 24 bits, error below 2^-17 sample
   * - 6 c3, 6 c2, 6 c1
     - 23 bits, 2 fraction bits
     - Shift-add from the four grid samples
   * - Horner terms
     - 24 bits, 2 fraction bits
     - Products 23 x 17 and 24 x 17, truncated
   * - mu / 6
     - 18 bits, 20 fraction bits
     - 16 x 18 product with the rounded constant 2^20/6, rounded
   * - E, P, L
     - 18 bits, integer
     - Last product 24 x 19, rounded half up, clamped

The last Horner step multiplies by mu/6 instead of dividing the coefficients
by six, so the only inexact constant is 2^20/6. The largest difference from a
double-precision evaluation seen in the tests is 1.3 LSB, with full-scale
input. Because \|v\| <= 1.25 x 51154 < 2^16, the 18-bit clamp cannot act for
16-bit input. The clamp is kept so a wider input would be flagged rather than
wrapped. Its flag is per chip and is ORed into ``chip.sat`` with the
segment's loop clamp mark (section 6.2). glj_track collects ``chip.sat`` over
the segment.

5. Segments, intervals and outputs
==================================

Chips are counted from the first chip of the run. Chip 0 of a segment sets
``seg_first``, chip 128 ``seg_mid`` and chip 255 ``seg_last``. On the middle
chip the time sb.index + delta, with delta truncated to 16 fraction bits, is
latched, and it is output as ``seg_time`` on the last chip. In track,
``seg_in_interval`` runs from 0 to N - 1 and ``interval_last`` is set on every
chip of an interval's last segment. In pull-in both are zero.

N is the INTERVAL_N of the channel's run. The start loads it as
CFG_INTERVAL_N, and the configuration table keeps N - 1 as ``last_segment``,
so the update stage compares ``seg_in_interval`` with it directly. A later
write of the INTERVAL_N register reaches only channels started after it,
because ``i_loop_cfg.interval_n`` is not used. The assertion ``a_interval_n_range``
checks that every track sample finds N from 1 to 150 in its row.

The output fields are listed below.

.. list-table:: Output fields
   :header-rows: 1

   * - Field
     - Content
   * - ``valid``, ``sb``, ``sample``
     - As received
   * - ``fll_corr``
     - Correction in force for the sample, zero for the start sample and for
       samples that are not tracking
   * - ``chip.valid``
     - The sample evaluates a chip
   * - ``chip.loop_mode``, ``seg_unit``, ``interval_unit``, ``seg_in_interval``
     - Of the segment the chip belongs to
   * - ``chip.seg_time``
     - Valid on ``seg_last``
   * - ``chip.early``, ``prompt``, ``late``
     - E, P and L in input LSB
   * - ``chip.sat``
     - One of the six values was clamped, or the segment is marked by a
       clamped loop term

Note that the sample which applies an FLL entry still carries the old
correction in ``fll_corr``. The new correction is carried from the next
sample of the channel on.

6. Loop tables
==============

6.1 Application
---------------

Each table holds one entry per channel (section 2.2). A write replaces the
channel's entry. The entry is read at the lookup stage, and its generation,
kind and unit index are compared with the sample's in the update stage. The
rules applied on the sample that evaluates the last chip of segment s are
listed below, where k = s - 1 and i is the interval index of the ending
interval.

.. list-table:: Table application at a segment end
   :header-rows: 1

   * - Table
     - Condition
     - Entry looked for
     - Effect from the next chip
   * - DLL
     - s >= 1
     - (gen, segment, k), expected
     - Rate
   * - Mode
     - s >= 1
     - (gen, segment, k), optional
     - Loop mode, a change to track starts interval 0
   * - FLL
     - Pull-in and s >= 1
     - (gen, segment, k), expected
     - Correction
   * - FLL
     - Track, last segment of interval i >= 1
     - (gen, interval, i - 1), expected
     - Correction

The FLL entry of the segment that follows a track decision is never looked
for, because the segment after it already runs in track and the first interval
of a track run has no predecessor. An expected entry that is absent leaves the
previous value in force, pulses ``o_table_error`` with the sample's output and
fails the assertion ``a_dll_entry_present`` or ``a_fll_entry_present``. With
``FLL_EN = 0`` no FLL entry is expected.

The unit counts wrap at 2^16 and the matches compare modulo 2^16. Whether a
segment or an interval has ended before is kept in ``seg_seen`` and
``interval_seen``, so the checks stay right after the wrap.

6.2 Loop clamp mark
-------------------

A DLL or FLL entry carries ``sat`` when its update clamped a loop term (I or
r in glj_dll, R or C in glj_fll). The mark of the next segment is formed on
the last chip of segment s and kept in ``loop_sat``:

   loop_sat = (DLL hit and sat) or (FLL hit and sat) or (loop_sat and pull-in)

where pull-in is the mode before the segment end's own mode update. Every
chip of a segment carries the mark formed at the end of the segment before
it, so an update from segment k marks segment k + 2, and a track FLL update
from interval i marks the first segment of interval i + 2. A mark on a
pull-in segment is held on every later pull-in segment and on the first
track segment, so it reaches the run's first track record. A start clears
it, and a table error leaves it unset for that entry. The mode entry's
``sat`` is not used.

Each applied entry with ``sat`` is also reported on ``o_loop_clamp`` with
the sample's channel and generation, one clock after the update stage.
``glj_ctrl`` keeps the report for the run-clamp bit of the run's lock-lost or
stopped event, which covers clamps whose mark no track record carries.

6.3 DLL filter
--------------

glj_dll implements the interface specification (section 7.3) with D in
Q1.15. The integrator I is kept in 2^-44 sample per chip and the rate r in
2^-24 sample per chip:

   I = sat(I + DLL_KI x D)

   r = sat((I >>> 20) + (DLL_KP x D) >>> 12)

where sat clamps to +-2^-3 sample per chip (2^41 and 2^21 in the two units)
and >>> is an arithmetic shift. The KI product is added whole, and I is
floored only where the rate is formed, because flooring every increment
biases the integrator towards negative rates. The integrator is clamped to
the same range as the rate to avoid windup. It restarts at zero on the first discriminator of a generation, and on
a segment 0 unless that segment follows the channel's own segment 65535. The
table write {gen, segment, seg_unit, sat, r} leaves four clocks after the
discriminator, with ``sat`` set when the update clamped I or r. A value that
lands exactly on the limit is not a clamp. The clamp of I is flagged at the
integrator stage and registered, and that of r at the output stage, so
neither flag lengthens a path. The integrators and their tags are kept in the integrator
table of section 2.2, whose recurrence (forwarding multiplexer, tag
compares, a 45-bit add and the clamp) closes in one clock.

The discriminator slope is about 0.48 per chip of timing error at the default
spacing, and a rate r moves the chips by 128 r chips per segment. The
resulting loops are listed below.

.. list-table:: DLL loop at the default spacing
   :header-rows: 1

   * - DLL_KP, DLL_KI
     - Natural frequency
     - Damping
     - Peak lag at 10 ppm without noise
   * - 2048, 32768 (reset)
     - 0.061 rad per segment (146 Hz)
     - 0.49
     - 0.025 chip
   * - 1024, 4096
     - 0.022 rad per segment (52 Hz)
     - 0.69
     - 0.056 chip
   * - 256, 200
     - 0.0048 rad per segment (11 Hz)
     - 0.78
     - 0.23 chip, for about 20 ms
   * - 2048, 16384
     - 0.043 rad per segment (103 Hz)
     - 0.69
     - 0.029 chip

The rate takes effect two segments after its discriminator, which lowers the
damping of the reset loop to about 0.46. At 10 ppm the integrator must reach
2 x 10^-5 sample per chip (335 LSB of the rate), and the discriminator is
linear only within the half-spacing. With gains of 256 and 200 the loop stays
outside that range for tens of milliseconds.

The reset gains were chosen for codes truncated to a few chips. The discriminator
and the coherent residual of the record both scale with the slope of the
code's correlation, and DISC_GAIN assumes the slope of a long code. For six
of the nine degree-2 seed pairs at a period of 3 chips that slope is about a
third, so the loop runs at a third of its gain and the residual removes only
a third of the lag. With gains of 1024 and 4096 such a channel at -10 ppm
missed by 0.092 chip in its first interval (``make corners``). With 2048 and
32768 a long code lags by 0.017 chip when track starts, and without noise
the weakest period-3 code keeps a mean lag of 0.004 chip over the first
interval, of which the residual removes a third.

Wider loops follow the noise more closely, but on a long code the residual
removes that jitter from the record. The proportional path also turns a
one-LSB difference of an early or late magnitude between the design and the
model into a rate step, which moves the chips of the later segments about
twice as far at DLL_KP = 2048 as at 1024. Section 3.2 of the verification
document gives the effect on the record comparison.

7. Implementation
=================

The synthesis results of the default build at the slow corner after
floorplan (``make synth-default``) are listed below.

.. list-table:: Synthesis of glj_interp
   :header-rows: 1

   * - Item
     - Result
   * - Cells
     - 126,256
   * - Flops
     - 13,540
   * - Macros
     - 19 fakeregfile_32x46 tiles (section 2.2)
   * - Worst setup slack into and out of the unit
     - 1,215 ps at 2,604 ps

8. Verification
===============

The testbench drives glj_interp as the head, glj_freq and glj_ctrl would, and
checks every output against a double-precision model written from the
interface specification (sections 6.1 and 6.2) and the rules of section 6.
E, P and L must agree within 1 LSB plus the effect of the 16-bit position and
the mu/6 rounding on that chip. Timing, flags, units, ``seg_time``,
``fll_corr``, the error pulse and every DLL table write must match exactly.
Every context write is checked against the sample that caused it. The tests
are listed below.

.. list-table:: Tests (``make test-<name>``)
   :header-rows: 1

   * - Test
     - Content
     - Result
   * - interp_random
     - 32 channels in random order with runs, starts, stops, acquire runs,
       a channel across the index wrap, a reset under traffic, random and
       constant rates through glj_dll
     - Pass
   * - interp_runs
     - Same-channel distances 1, 2 and 3, each seen over 1000 times
     - Pass
   * - interp_tables
     - Missing DLL and FLL entries, entries of a stale generation and of a
       wrong unit
     - Pass
   * - interp_track
     - Track entry and interval counting with INTERVAL_N from 1 to 4
     - Pass
   * - interp_interval_n
     - Four channels in track, each run with its own INTERVAL_N from 1 to 6,
       while the INTERVAL_N register input is rewritten ten times with 0,
       1, 2, 3, 7, 150, 151 and 255
     - Pass
   * - interp_bias
     - Early-late bias at spacing 8/64, 16/64 and 32/64, limit 0.002 chip
     - Pass, worst 0.0013 chip
   * - interp_bias_narrow
     - The same at spacing 2/64 and 4/64
     - Fail, up to 0.004 chip at 4/64
   * - interp_nofll
     - ``FLL_EN = 0``, random traffic
     - Pass
   * - interp_macros
     - Context in register-file macros, same-channel runs
     - Pass
   * - interp_small
     - ``NUM_CHANNELS = 3``, track
     - Pass
   * - interp_loop_sat
     - ``chip.sat`` on every chip: FLL entries flagged at random in pull-in
       and track with pull-in marks held into track, then two channels whose
       DLL is driven into its clamp in track by full gains and a full-scale
       discriminator. Every test checks ``o_loop_clamp`` against the applied
       entries written with ``sat``, two clocks after the sample
     - Pass
   * - interp_dll
     - glj_dll alone against the DLL rule of section 6.3, discriminators
       of one to four channels on consecutive clocks (same-channel
       distances 1, 2 and 3, each over 1000 times), new generations, new
       runs, unit jumps and the wrap, clamped values, reset under traffic.
       Runs of three channels driven to both limits and held there, with
       ``sat`` checked on every write (r alone, I alone, both, neither)
     - Pass
   * - interp_dll_macros
     - The same with the integrator table in register-file macros
     - Pass

The bias tests run four channels on a noise-free pilot of 256 random QPSK
chips repeated every segment and shaped by a root-raised-cosine pulse of
roll-off 0.22, each with a different fractional delay. The DLL is closed
through the testbench's discriminator, and the bias is the mean error of the
middle-chip time over segments 30 to 43. The periodic code makes the
interference of neighbouring chips symmetric in E and L, so the measured bias
is that of the interpolation alone.

At narrow spacing the half-band and cubic errors are a larger fraction of the
small early-late slope. The bias then exceeds 0.002 chip for some delays,
which is a property of the interpolation of the interface specification
rather than of its implementation. The default spacing is 8/64.
