..
   ==========================================================================
   design_review.rst
   Faults found in the plan, their fixes and their tests
   ==========================================================================

####################
Design review
####################

The plan was reviewed twice, before and during design, and the move of the
per-channel state into RAM tables was reviewed again, each time
independently and by working concrete cases through it. Every fault that a
case could show is listed below with its severity, the fix in the design and
the test or run that covers it. A test named here is a ``make test`` test unless another make
target is given. A row whose test does not exist yet says so.

1. First review
===============

The table below lists the faults of the first review.

.. list-table:: First review
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1.1
     - Index, mode and epoch kept in a context RAM that is neither reset nor
       written while idle. After a reset in mid-traffic a channel read a stale
       track mode and kept producing records, and a start at index 1000 never
       matched because the index had not counted.
     - Serious
     - Index, run mode, generation and armed start are reset flops in
       glj_head, and the AGC enable is a reset register of glj_ctrl. The
       index counts every accepted sample. A start clears the interpolator
       history.
     - ``top_reset_mid``, ``top_reset_all``, ``head``; ``make xstart`` (the
       Yosys netlist of the RTL in Icarus from unknown state)
   * - 1.2
     - A handoff start index taken from the next sample after the search moved
       with other channels' jump traffic, so an acquired channel's records
       depended on unrelated channels.
     - Serious
     - Handoff at a fixed distance from the capture, replica lane first on the
       jump engine.
     - ``top_acq_traffic`` (identical acquisition records with and without
       START_AT traffic on other channels)
   * - 1.3
     - An armed start compared late in the pipeline could be missed, fire
       2^32 samples later, or be both taken and refused, and an unsigned
       "passed" test refused a valid start across the index wrap.
     - Serious
     - Compare and consume in flops at the head, exactly one starting sample,
       passed decided modulo 2^32.
     - ``head`` (arm before, on and after the matching sample, modulo compare
       at the half-range edges), ``top_start_arm``
   * - 1.4
     - A jump queued for a cancelled start armed the old start after STOP and
       a new START_AT, and a 2-bit epoch wrapped after four quick restarts.
     - Serious
     - 4-bit generation changed by every start and stop, carried by jumps,
       segments, table entries and records, stale work dropped.
     - ``ctrl`` (STOP at each step of a start and of an acquisition),
       ``top_restarts`` (sixteen quick restarts), ``top_restarts_acq`` (STOP
       with a capture, search and handoff in flight, sixteen quick restarts
       in acquire)
   * - 1.5
     - A capture whose channel stops sending held the acquisition engine for
       ever, and STOP acted only at the channel's next sample.
     - Serious
     - STOP acts at once in glj_ctrl; capture timeout in glj_acq.
     - ``ctrl`` (STOP with the channel queued, in capture and in search),
       ``acq_control`` (capture timeout, STOP at five points),
       ``top_acq_capture_stop`` (timeout, STOP, next queued channel acquires)
   * - 1.6
     - The last pull-in FLL update landed inside the first track interval, so
       the NCO frequency changed within it.
     - Serious
     - glj_ctrl notifies glj_freq of the track decision, no FLL update from the
       following segment, entries carry unit kind and index.
     - ``top_one_channel`` (first track record against the model with a large
       initial offset), ``freq_exact``, ``interp_tables``
   * - 1.7
     - AGC loop state written back by following same-channel samples
       overwrote the block-end update.
     - Serious
     - Loop state and gain in a separate table written only at block end.
     - ``agc_same_channel``, ``top_agc_run``
   * - 1.8
     - Unwrapping against the previous raw phase slips a turn often enough at
       -17 dB to ruin 1 to 3% of 150-segment trials.
     - Serious
     - Unwrap against a second-order prediction, in RTL and model.
     - ``freq_noise``; ``make uc1``; ``make corners`` (residual up to
       0.4997 turn in a segment, no slip)
   * - 1.9
     - Early and late at half a chip give 0.0167 chip RMS, above 1/64.
     - Serious
     - Three evaluations per chip at a programmable half-spacing (default
       1/8 chip) and a coherent residual in the record.
     - ``interp_bias``; ``make uc2`` (code-phase RMS below 1/64 chip)
   * - 1.10
     - Acquisition detection probability about 0.88 to 0.92 with straddle,
       quantisation and carrier losses.
     - Serious
     - Straddle cells, threshold for the larger cell count, capture shift from
       the AGC setpoint, loss budget in the specification.
     - ``acq_search`` for the cells and threshold; ``make uc3`` (97 of 100
       acquired at -20 dB within ±2 kHz, no false alarm in 100 searches)
   * - 1.11
     - APB reads stealing pipeline read ports held tready low half the time.
     - Serious
     - Configuration held twice, the control copy serving APB; tready low
       only in reset.
     - ``top_apb_reads`` with the tready assertion of the top testbench
   * - 1.12
     - A one-cycle square-and-reduce by a programmable polynomial is about
       4.8 ns, and a bit-serial seed multiply brings a jump to 78 cycles.
     - Serious
     - Reduction table built per jump, one-cycle square and reduce by XOR of
       rows, one-cycle seed multiply.
     - ``jump`` (30 and 53 cycles for degrees 2 and 25); ``make synth``
   * - 1.13
     - Interval finalisation on the segment path pushed the last table write
       to 577 clocks, past the limit.
     - Minor
     - Separate finalisation engine, since rebuilt to take one interval
       every 8 clocks (row 4.2).
     - ``freq_noise`` (last of 32 track FLL entries 122 clocks, last result
       328 clocks after its segment)
   * - 1.14
     - With one point per sample a skipped segment end lost its update.
     - Minor
     - Chip-centre timing, no chip lost or repeated.
     - ``interp_track``; ``make corners`` (code Doppler over many segments)
   * - 1.15
     - GAIN_LEAD of 64 was shorter than the queue and backpressure delay, and
       a 32-bit word could not hold a 32-bit index with the gain.
     - Minor
     - GAIN_LEAD 256, 16-bit index with a modular window, late words
       re-stamped and counted.
     - ``agc_backpressure``, ``top_gain_backpressure``
   * - 1.16
     - With P = 256 and W = 256, cells 0 and 511 are neighbours modulo the code
       but were listed as two peaks.
     - Minor
     - Peak distance modulo 2P.
     - ``acq_search`` (pilot across the window wrap, P = 127),
       ``top_acq_wrap``
   * - 1.17
     - Periods below 256 were refused and the handoff sum could need three
       subtractions.
     - Minor
     - Any period from 2, partial windows, offset reduced modulo 2P.
     - ``top_period_wrap`` (P = 3, 127 and 1,000), ``acq_search`` (P = 2, 3
       and 127), ``top_acq_short`` (P = 127 at the top level)
   * - 1.18
     - A handoff that reinitialised all contexts reset the AGC as pull-in
       began.
     - Minor
     - The AGC runs on its own enable, independent of starts.
     - ``top_agc_run``, ``top_agc_handoff`` (gain words continuous across a
       handoff)
   * - 1.19
     - With correlated noise a 64-sample block has a log-of-mean bias of about
       -0.064 dB.
     - Minor
     - Blocks of 128 to 1,024 samples, bias stated per length.
     - ``make uc4`` (mean steady error within 0.05 dB). The bias per block
       length is computed by ``dv/theory/crb.py``, which no make target runs.
   * - 1.20
     - The budgets depend on whether chip SNR is per chip or per sample and on
       the pulse shape.
     - Minor
     - Chip SNR is Ec/N0, RRC roll-off 0.22 in the channelizer model for
       chips and noise.
     - ``channelizer``

2. Second review
================

The table below lists the cases of the second review.

.. list-table:: Second review
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 2.1
     - A cubic interpolator at two samples per chip biases the early-late
       balance point with the 0.22 roll-off pulse. Computed here for the
       1/8-chip spacing, the bias reaches 0.031 chip over the fractional
       delays, against a 1/64-chip limit, and a model with the same cubic
       hides it.
     - Serious
     - The input is upsampled by two with a 15-tap half-band filter, and each
       of early, prompt and late is interpolated in the centre interval of its
       own four-sample window. The computed bias falls to 0.0008 chip.
     - ``interp_bias`` (0.0013 chip at spacings 8/64 to 32/64);
       ``interp_bias_narrow`` fails at 4/64 and is listed
   * - 2.2
     - The record added the interval-average residual to the local code phase
       at the interval's last sample. When the local code moves within the
       interval, the two do not refer to the same time and the report is off
       by up to half the movement.
     - Serious
     - The record reports the interval average of the local code phase plus
       the average residual, referred to the interval's middle sample.
     - ``freq_exact``, ``top_one_channel`` against the model
   * - 2.3
     - Straddle cells, being sums of two correlated cells, have about 3.4
       times the noise power of ordinary cells but share one threshold, so
       ordinary cells rarely detect.
     - Serious
     - Straddle energies are scaled by the noise-power ratio before the
       noncoherent sums, peak list and noise floor (specification, acquisition
       section).
     - ``acq_search`` checks the scaled energies against the model;
       ``top_acq_one`` against the top-level model; ``make uc3`` (97 of 100
       within ±2 kHz, no false alarm in 100)
   * - 2.4
     - A stalled gain word must either change while TVALID is high, which
       AXI4-Stream forbids, or arrive with an expired index and wait 2^16
       samples to apply.
     - Serious
     - Presented words are held stable. The channelizer applies a word whose
       index has passed at its next sample (window of 256 samples ahead).
     - ``agc_backpressure``, ``top_gain_backpressure``
   * - 2.5
     - The acquisition tap carries no derotated value on every other sample,
       so a programmed base frequency is not removed from the capture.
     - Serious
     - In acquire, glj_nco derotates every input sample with the current
       phase and passes it to the capture.
     - ``nco_phase`` (acquire path), ``acq_search`` (capture of derotated
       samples)

3. Review of the RAM tables
===========================

The per-channel configuration and loop state was moved from flip-flop arrays
into register-file tables whose content is unknown after reset. The review
worked collisions on one row (writes and reads of one channel on the same and
adjacent clocks, configuration writes against starts, jumps and acquisition
set-up, gain words against APB reads), resets in mid-operation, rows never
written since reset and quick restarts through the merged design. Its
findings are listed below. The first fault was already present in the
flip-flop design.

.. list-table:: Review of the RAM tables
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 3.1
     - A mode entry written in one run of a channel stays valid until reset
       and is matched on its 4-bit generation. Eight stop and start pairs
       later the generation is the same again, and the entry switches
       glj_interp to track at segment 4 of the new run while glj_ctrl is
       still in pull-in, so an unexpected track record leaves the port.
     - Serious
     - The start sample of a channel clears the written flags of its rows in
       the three loop tables, so only entries of the current run are applied.
     - ``top_gen_alias`` (seven pairs, channel 3), which failed before the
       fix
   * - 3.2
     - A lock flag that the finaliser writes one clock after a segment of
       the same channel has read the segment state row is overwritten by
       that segment's write two clocks after the read. The flag is lost
       until the next interval.
     - Minor
     - A segment in track leaves the lock flag out of its row write, because
       it only passes on the flag it read, so in track the finaliser is the
       flag's only writer. Pull-in segments and run starts still write it.
     - ``freq_lock`` and ``freq_lock_macros`` (flags 0 to 3 clocks after a
       read of the same channel and of another channel, read back by the
       channel's next segment). ``freq_lock`` failed before the fix, with 557
       of 7,324 checked flags wrong.
   * - 3.3
     - The pull-in limit is counted one segment apart in glj_ctrl (lost when
       the segment number reaches PULLIN_LIMIT) and in the reference model
       (lost when the number plus one reaches it). With PULLIN_LIMIT 64 the
       model expects the lock-lost event at segment 63 and the design sends
       it at segment 64.
     - Minor
     - The specification now names the segment whose number equals
       PULLIN_LIMIT, counted from 0, which is what glj_ctrl does, and the
       model follows it.
     - ``top_pullin_limit`` (limits 1, 2, 9 and a restart from lost, the
       boundary where the track count is reached on the last permitted
       segment or one later, AUTO_REACQUIRE), ``top_pullin_limit_zero``,
       ``top_pullin_limit_open``. With the model's old rule the test fails
       at channel 0, segment 0.

4. Review of the verification findings
======================================

Verification of ``glj_top`` against the interface specification found the
faults below. The finalisation engine was rebuilt as a result, which changes
the architecture of ``glj_freq``, and its new budgets were worked for 32
intervals ending together followed by a run of one channel. Each test named
failed on the design before its fix.

.. list-table:: Review of the verification findings
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 4.1
     - INTERVAL_N written while a channel tracks moved the running
       interval's end and middle, and a write of 0 fired an assertion of
       glj_interp.
     - Serious
     - The start loader keeps the INTERVAL_N of each run and loads it into
       glj_interp and glj_freq with the rest of the start.
     - ``top_interval_n_live``, ``top_interval_n_zero``,
       ``interp_interval_n``, ``freq_exact``, ``ctrl``
   * - 4.2
     - 32 intervals ending together, then one channel alone at one sample
       per clock: its FLL update came after interval k + 2 had begun, and
       after a loss its queued records were dropped.
     - Serious
     - A pipelined slope lane forms the FLL request, and a record lane of
       8-clock beats takes one interval every 8 clocks.
     - ``top_fin_burst``, ``top_fin_burst_lost_open``, ``freq_noise``
   * - 4.3
     - The coherent residual was formed from sums rounded to 2^6, up to
       0.0017 chip from its formula.
     - Minor
     - Exact 28- and 29-bit operands and 67-bit sums.
     - ``top_rho_precision``
   * - 4.4
     - A capture with ACQ_TIMEOUT below 24 was aborted although its
       channel sent a sample on every clock.
     - Serious
     - The timeout counts from the clock at which the command's own port
       clock reaches the capture, 29 clocks after the command.
     - ``top_acq_timeout_short``, ``acq_control``
   * - 4.5
     - An aborted capture reported h0 as zero.
     - Minor
     - The abort waits for h0 and keeps S0 and h0.
     - ``top_acq_abort_h0``, ``acq_control``
   * - 4.6
     - Gain words formed during a stall were not served round robin.
     - Minor
     - The next channel is chosen on the clock on which the output is free.
     - ``top_gain_rr``, ``agc_order``
   * - 4.7
     - An APB access held through a reset completed without error and
       without effect.
     - Minor
     - An access with no setup seen since reset is refused with PSLVERR.
     - ``top_apb_reset_held``, ``ctrl``
   * - 4.8
     - A lone interval's record waited up to seven clocks for the free
       beat count of the record lane, so a STOP against an interval record
       switched at a distance that varied by trial.
     - Minor
     - The beat count waits at zero while the lane is empty.
     - ``top_cmd_report_race``, ``top_cmd_report_race_open``
