..
   ==========================================================================
   design_agc.rst
   Block power, level loop and gain words
   ==========================================================================

###################################
glj_agc design
###################################

``glj_agc`` taps the head output, sums I^2 + Q^2 of every channel whose AGC
is enabled over blocks of L = 2^AGC_BLOCK_LOG2 samples, turns each block into
a level in 1/64 dB, runs the second-order loop of interface section 8.1 and
sends the gain words of section 8.2 on ``m_axis_gain``. It runs on its own
enable, whatever the tracking state of the channel.

1. Operation
============

1.1 Enable and blocks
---------------------

A reset flop ``running`` per channel follows ``sb.agc_en`` of the channel's
samples. The first sample that carries the enable while the channel is not
running starts the first block and clears the power context, the loop state,
the gain and both word counters. A sample without the enable stops the
channel and drops its partial block. The enable is seen only through the
channel's samples, so a disable and enable between two samples of the
channel does not restart it.

A block ends on the sample that brings the count to L. ``AGC_BLOCK_LOG2`` is
used in the range 7 to 10, and a value outside it is taken as the nearest
end of the range. Note that a change of ``AGC_BLOCK_LOG2`` while a channel
runs ends a partial block that is already longer than the new L on its next
sample.

1.2 Realignment
---------------

An attack or step block (section 1.5) sets a pending flag of its channel and
records the apply index A of its word. While the flag is set, the channel's
samples are held: they write an empty context and never end a block. The
first sample whose index is at or after A, tested as (index - A) mod 2^16
below 2^15, clears the flag and starts a new block from an empty context.
The new block is therefore measured wholly at the gain of the word.

The flag is set by the last stage of the block-end pipeline, about 13 clocks
after the block's last sample, and the test is made at stage 1. A sample of
the same channel in between is accumulated into the context and then
dropped by the first held sample, which is the same result as holding it.
Each channel has an epoch bit that toggles on every run start and travels
with the block end. A request whose epoch no longer matches comes from a
run that has ended and is ignored, and a run start clears the flag.

The flag and the epoch are reset flops, and A is kept in the apply index
table (section 1.8). The table is read for every enabled sample at stage 0.
A request written on the clock of that read is not in the RAM's answer, so
its index is taken from a register at stage 1.

1.3 Power context
-----------------

The context of a channel is held in a ``glj_ram_1r1w`` of one 65-bit row per
channel, listed in the following table.

.. list-table:: Channel context
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``sum``
     - 43
     - Sum of I^2 + Q^2 over the block so far
   * - ``count``
     - 10
     - Samples in the block so far
   * - ``sat``
     - 12
     - Components at +32767 or -32768 in the block so far

The squares come from two 16 x 16 ``glj_mult`` and are added two clocks
ahead of the update, so the recurrence is the forwarding multiplexer and a
43-bit add. The context is read one clock ahead of the update and written
back one clock after it, and a same-channel sample at distance 1 or 2 takes
its context from the write-back register or the one behind it. A block end
writes an empty context.

1.4 Level
---------

A block end or a run start enters the block-end pipeline, at most one per
clock. The level of a block is

   lev = round(640 log10(P_B)) = round(640 log10(2) (log2(sum) - AGC_BLOCK_LOG2)),

rounded half up. A sum of zero is taken as one, so an empty block reads as
the lowest level (-1349 to -1927 by block length). The leading one of the
sum gives the integer part of log2(sum). The six bits below it address a
64-entry table of log2(1 + k/64) in units of 2^-16, and the next ten bits
interpolate linearly between two entries with an 11 x 10 ``glj_mult``. The
table module ``glj_agc_log2_table`` is written by ``scripts/gen_log2.py``.
The log2 value is scaled by 640 log10(2) held as 197,283 / 2^10 in a
24 x 19 ``glj_mult``.

For a non-zero block sum the level differs from 640 log10(P_B) by at most
0.514 (1/64 dB), of which 0.5 is the rounding. The table, its interpolation
and the scale add at most 0.014 (0.01375 worst over every mantissa,
exponent and block length, from a calculation of the arithmetic above that
no make target runs). A block therefore rounds to the neighbour of the
exactly rounded level only within 0.014 of a rounding boundary.

1.5 Loop
--------

With e = AGC_SETPOINT - lev, each block takes one of three updates, listed
in the following table in order of precedence.

.. list-table:: Loop updates
   :header-rows: 1

   * - Update
     - Condition
     - New g
     - J
   * - Attack
     - Saturated-component count S above ``AGC_SAT_LIMIT``
     - g + min(e - ((192 S) >> AGC_BLOCK_LOG2), -AGC_ATTACK_STEP)
     - Kept
   * - Step
     - \|e\| > 128 (``STEP_LIMIT``, 2 dB)
     - g + e
     - Kept
   * - Loop
     - Any other block
     - g + ((AGC_KP e) >>> 8) + (J >>> 16)
     - J + AGC_KI e

The shift >>> is arithmetic (rounding towards minus infinity). J is held
with 16 fraction bits, so a small AGC_KI still moves the gain over several
blocks, and it is saturated to 34 bits (18 integer bits) so that a loop held
at a gain limit cannot wrap it. A loop block whose J is clamped sets the
channel's J-saturated flag. Attack and step blocks and loop blocks without a
clamp keep the flag, and only the clear of a run start resets it. The clamp
is taken from the compare that saturates J and is registered beside J, so
the stage 12 path is not lengthened. The new g is saturated to
[AGC_GAIN_MIN, AGC_GAIN_MAX] and is reported on ``o_gain_wr``. Attack and
step blocks realign the blocks of their channel (section 1.2).

A clipped block reads below its true level, by about 0.6 dB at 7 % of the
components clipped and without bound when all of them are. The attack
therefore takes the full error, widened by up to 6 dB in proportion to the
clipped fraction, whenever that is more than the attack step. The term
192 S is formed as (S << 7) + (S << 6) in the block-end stage and travels
with the block to the loop. The step correction removes a large error in one
word, and the realignment keeps the next block free of samples at the old
gain, which would dominate its mean power.

The loop state (g, J and the J-saturated flag) is a table written only by the last stage of the
block-end pipeline, so same-channel samples in flight cannot write back
stale state. It is read at stage 11 for use at stage 12. Block ends of one
channel are at least 128 samples apart, so the read never misses a write and
needs no forwarding. The write mask keeps J on attack and step blocks. The
clear of a run start writes the whole row as zero and travels the same pipeline,
so it never overtakes a block end of the run before it and always precedes
the first block end of its own run. ``o_sat_event`` pulses for one clock on
every fast-attack block and on every loop block whose J is clamped.

Every block end and every clear is also sent to ``glj_ctrl`` on
``o_gain_wr`` one clock after the write, with the new g and the flag as
written to the loop state, both zero on a clear.

1.6 Gain words
--------------

Every block end forms the word (g, A) with A = (n + 256) mod 2^16, n being
the index of the block's last sample. Each channel has one pending word in
the word table of ``glj_agc_words`` and a pending flag in a reset flop. A new
word replaces a pending word that has not been presented and counts it in
``o_replaced_count``. A word arriving on the clock on which its channel's
pending word is loaded for presentation becomes the next pending word and is
not counted.

A word is loaded into the output register on every clock on which a word is
pending and the output is empty or accepted. The load takes the first
channel after the one presented last, in increasing channel number modulo
``NUM_CHANNELS``, that has a word pending on that clock. Words that form
while the output is held therefore take their turn, and a channel whose
second word forms while its first is held waits behind every other pending
channel. After reset the search starts at channel 0.

The choice is a register, ``choice_ch_r``, loaded on every clock from the
pending flags and the last presented channel as they will stand on the next
clock. Both outcomes of the current load are arbitrated ahead, so TREADY
only drives the final select. Its value on any clock is exactly the round-robin choice among
the words pending on that clock, which the assertion ``a_choice_round_robin``
checks. The row of the next choice is read on every clock, and a word
written on the clock of the read is taken from a register instead.

The late test is made on the load clock. The word is late when
(i_index[ch] - A) mod 2^16 is below 2^15, with ``i_index`` the channel's next
sample index. A late word is re-stamped to A = i_index[ch] + 256, counted in
``o_late_count``, and ``o_late_event`` pulses on the clock on which the word
is first presented. The output register is held until TREADY, so TDATA and
TUSER never change while TVALID is high. TVALID is masked by the reset, so no
word is offered on any clock of a reset.

The word counters saturate at 65,535 and are cleared when the channel's AGC
starts. A pending word of an earlier run is still sent after a restart.
``o_gain_taken`` reports every accepted word (channel and apply index) one
clock after its handshake, for the gain-change flag of the acquisition
capture.

1.7 Pipeline
------------

The stages are listed in the following table, counted from the clock on which
a block's last sample is at ``i_head``.

.. list-table:: Stages of glj_agc
   :header-rows: 1

   * - Clock
     - Work
   * - 0
     - Enable decision, square operands, full-scale components, apply index
       read
   * - 1
     - Square products, apply index forwarding, realignment test
   * - 2
     - I^2 + Q^2, context read, forwarding selects
   * - 3
     - Forwarding multiplexer, context update, block-end decision
   * - 4
     - Write-back, block-end event, leading one and normalization
   * - 5 to 8
     - Table, interpolation product, log2 value, scale product
   * - 9
     - Level rounding
   * - 10
     - Error, KP and KI operands
   * - 11
     - KP and KI products, step test, attack change, loop state read
   * - 12
     - Integrator, proportional, attack and step sums
   * - 13
     - Gain sum and saturation, loop state, apply index and word table writes
   * - 14
     - Word pending, ``o_gain_wr`` written, ``o_sat_event``, earliest load
       into the output register
   * - 15
     - Earliest TVALID of the word

1.8 Tables
----------

Every per-channel table is a ``glj_ram_1r1w`` with one writer, listed in the
following table. Stages are those of section 1.7. With ``GLJ_MACROS`` each
table takes ``fakeregfile_32x46`` tiles, six in all.

.. list-table:: Per-channel tables
   :header-rows: 1

   * - Table
     - Fields (bits)
     - Writer
     - Read issued, used
     - Forwarding
     - Tiles
   * - Sample context, ``u_context_ram``
     - ``sum`` (43), ``count`` (10), ``sat`` (12)
     - Context update, stage 4
     - Stage 2, stage 3
     - Distances 1 and 2, from the write-back and retire registers
     - 2
   * - Apply index, ``u_realign_ram``
     - A (16)
     - Apply stage 13, attack and step blocks of the current epoch
     - Stage 0, stage 1
     - Distance 0 (write on the clock of the read), from a register
     - 1
   * - Loop state, ``u_loop_ram``
     - J saturated (1), J (34), g (16)
     - Apply stage 13, J masked on attack and step blocks
     - Stage 11, stage 12
     - None
     - 2
   * - Gain word, ``u_word_ram`` in ``glj_agc_words``
     - A (16), g (16)
     - Apply stage 13, every block end
     - Every clock for the next choice, the load
     - Distance 0, from a register
     - 1

Each forwarding case is exercised by same-channel samples on consecutive
clocks in ``agc_same_channel``, ``agc_random`` and ``agc_word_forward`` and
has a cover property (``c_context_near``, ``c_context_far``,
``c_realign_forward``, ``c_word_forward_on_choice``,
``c_word_forward_while_waiting``). Assertions check that the forwarded value
is used and that a loop state read never meets a write of its row in the
last two stages.

The table contents are unknown after reset. Every row is written before
it can be read, so no unknown value reaches a word or ``o_gain_wr``. The
first sample of a run forces an empty context and its clear writes the loop
state. The apply index is used only while the realignment flag is set, and a
word is read only for a channel that is pending. The state that must be known after
reset stays in reset flops, listed in the following table.

.. list-table:: Reset flops per channel
   :header-rows: 1

   * - Flop
     - Bits
     - Meaning
   * - ``running_r``
     - 1
     - The AGC of the channel runs
   * - ``realign_pending_r``
     - 1
     - Apply index row written in this run and not yet reached
   * - ``epoch_r``
     - 1
     - Toggles on every run start
   * - ``pending_r``
     - 1
     - Word row holds a word that has not been loaded
   * - ``late_count_r``, ``replaced_count_r``
     - 16 each
     - Word counters read by software

1.9 Log-of-mean bias
--------------------

The level is the logarithm of a mean, so on noise-like input its expectation
lies below the level of the true power, and the loop holds the mean power
slightly above the setpoint. For complex Gaussian samples with N independent
samples in the block the bias is 10 (psi(N) - ln N) / ln 10 dB. The
channelizer's noise at two samples per chip (root-raised cosine, roll-off
0.22) has about 0.53 L independent samples in a block of L. The bias for
each block length is listed in the following table.

.. list-table:: Log-of-mean bias of the block level on noise
   :header-rows: 1

   * - L
     - Bias, white samples (dB)
     - Independent samples, filtered noise
     - Bias, filtered noise (dB)
   * - 128
     - -0.017
     - 68
     - -0.032
   * - 256
     - -0.008
     - 136
     - -0.016
   * - 512
     - -0.004
     - 271
     - -0.008
   * - 1024
     - -0.002
     - 542
     - -0.004

A pilot well above the noise lowers the bias further, because its power does
not fluctuate.

1.10 Loop settling
------------------

A word applies 256 samples after its block ends, so without realignment the
block after a gain change would be measured partly at the old gain. At 512
and 1,024 samples its mean power is then dominated by the louder part, and a
full correction per block rings at 128 and 256 samples. Errors above 2 dB are
therefore removed by step and attack updates, each followed by a block
measured wholly at the new gain, and the loop gains only act on the
remaining error. The recommended ``AGC_KP`` rises with the block length,
because a longer block is less noisy and its correction lands only a quarter
or half of a block into the next one.

The settling after a 30 dB step, measured by ``make test-agc_loop`` to within 16
(0.25 dB) of the setpoint on a constant-envelope channel through the
channelizer rule, is listed in the following table as the largest value over
the channels of the seed-1 run. An upward step first clips at full scale, so
the attack acts before the loop.

.. list-table:: Measured settling after a 30 dB step (samples)
   :header-rows: 1

   * - AGC_BLOCK_LOG2
     - AGC_KP
     - AGC_KI
     - Step down
     - Step up
   * - 8
     - 96
     - 0
     - 986
     - 1,306
   * - 9
     - 192
     - 0
     - 1,399
     - 1,374
   * - 10
     - 256
     - 0
     - 2,164
     - 2,147

The settling on noise-like input through ``glj_top`` is measured by the
``uc4`` accuracy run. At 1,024 samples only three corrections fit in the
3,840 samples of the 500 us target, and the level of a block spreads by
about 0.19 dB, so the last of them can land just outside 0.25 dB.

1.11 Implementation
-------------------

In the default build synthesized at the slow corner (``make synth-default``)
``glj_agc`` is 27,420 cells, 2,697 of them flops, and six
``fakeregfile_32x46`` tiles after floorplan, with at least 1,183 ps of setup
slack on paths into and out of it.

2. Ports
========

The ports are listed in the following table.

.. list-table:: Ports of glj_agc
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - Clock and synchronous reset
   * - ``i_head``
     - in
     - ``glj_head_t``
     - Head output, ``sb.agc_en``, ``sb.index`` and the sample are used
   * - ``i_agc_cfg``
     - in
     - ``glj_agc_cfg_t``
     - AGC registers
   * - ``i_index``
     - in
     - 32 x ``NUM_CHANNELS``
     - Next sample index of each channel, for the late test
   * - ``m_axis_gain_tvalid``, ``m_axis_gain_tready``
     - out, in
     - 1
     - Gain stream handshake
   * - ``m_axis_gain_tdata``
     - out
     - 32
     - Gain [15:0], apply index [31:16]
   * - ``m_axis_gain_tuser``
     - out
     - 5
     - Channel
   * - ``o_gain_wr``
     - out
     - ``glj_gain_wr_t``
     - New g and J-saturated flag of a channel, one write per block end,
       zero on a clear
   * - ``o_late_count``, ``o_replaced_count``
     - out
     - 16 x ``NUM_CHANNELS``
     - Word counters, saturating
   * - ``o_late_event``
     - out
     - 1
     - One-clock pulse with the first TVALID clock of a late word
   * - ``o_sat_event``
     - out
     - 1
     - One-clock pulse for a fast-attack block or a loop block whose J is
       clamped
   * - ``o_gain_taken``
     - out
     - ``glj_gain_taken_t``
     - Accepted word, one clock after the handshake

3. Verification
===============

The unit tests are listed in the following table. All run in ``make test``.
The word tests compare every word bit for bit with a model written from
interface section 8 in double precision. The model also expects a load on
every clock on which a word is pending and the output is free or accepted,
and the round-robin choice among the words pending on that clock. A block whose exact level lies
within 0.05 of a rounding boundary has its last sample nudged by the
testbench before it is sent, so one rounded level is expected.

.. list-table:: Unit tests of glj_agc
   :header-rows: 1

   * - Test
     - Checks
   * - ``agc_level``
     - ``glj_agc_level`` alone: zero, every power of two and its neighbours,
       200,000 log-uniform sums and one octave in 65,536 steps, every block
       length, against 640 log10(P_B) within 0.52
   * - ``agc_random``
     - Random channel mix, levels, block lengths (out-of-range values too),
       gains, limits, saturation, enable toggles, backpressure and reset in
       mid-traffic. Words, attack, step and loop updates, realignment,
       round-robin order, late re-stamps, events, counters, ``o_gain_wr`` and
       ``o_gain_taken``
   * - ``agc_backpressure``
     - Random and long (up to 12,000 clocks) TREADY low, with replaced and
       late counts against the model and the AXI stability assertion
   * - ``agc_loop``
     - Closed loop through the channelizer rule with 30 dB steps up and down
       at the recommended gains, settling of section 1.10
   * - ``agc_same_channel``
     - Long runs of one channel through 40 to 80 block ends each, with TREADY
       raised exactly when a new word arrives or when the index reaches the
       word's apply index
   * - ``agc_word_forward``
     - ``agc_same_channel`` with 12 trials on seed 2, in whose stalls a
       channel with a waiting word is chosen on the clock of its next word
   * - ``agc_order``
     - Directed order on channels 9 to 14 with 128-sample blocks and TREADY
       low until every block has ended, the first word shown and held. Ends
       9, 11, 10 give 9, 10, 11. Ends 9, 9, 10 and 9, 10, 9 give 9, 10, 9.
       Ends 12, 3, 14 give 12, 14, 3.
   * - ``agc_integrator``
     - Directed J clamp on channel 0 (128-sample blocks, AGC_KP 16, AGC_KI
       65535, gains limited to -2000 to 0, noise 1 dB below AGC_SETPOINT), so
       J reaches 2^17 after about 2,050 blocks. The flag on every gain write
       from the clamping block on, the saturation event of each clamping
       block, the flag kept clear on channel 1, and zero again from the
       clear of a new run
   * - ``agc_random_macros``, ``agc_same_channel_macros``
     - ``agc_random`` and ``agc_same_channel`` with ``GLJ_MACROS``, the tables
       in the register file models, whose read data is unknown on a clock
       without a read
