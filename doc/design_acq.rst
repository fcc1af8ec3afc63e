..
   ==========================================================================
   design_acq.rst
   Design of glj_acq and the replica lane
   ==========================================================================

#############################
glj_acq design
#############################

glj_acq performs the blind code search of a channel in acquire. It captures
8,192 derotated samples of the channel at 4 bits per component, then searches
a window of W chips in batches of 256 half-chip hypotheses against a replica
of the channel's code. Each batch runs 256 correlators over 16 dwells of 512
samples, squares the ordinary and straddle cells of every dump and sums them
noncoherently. The final energies of the whole window feed one noise floor
and one top-four peak list, and a threshold on the largest peak decides the
detection. One search runs at a time. glj_ctrl queues the channels, sends the
commands and builds the handoff and the record from the result.

The replica lane, ``glj_replica``, is placed in ``rtl/pngen`` beside the
other code generators. It takes the code state of each batch's first chip
from the shared jump engine and streams the code one half-chip per clock.

1. Interface
============

1.1 Parameters
--------------

The parameter of glj_acq is listed below.

.. list-table:: Parameters of glj_acq
   :header-rows: 1

   * - Name
     - Default
     - Meaning
   * - ``NUM_CHANNELS``
     - 32
     - Channels, 1 to 32 (used by the assertions only)

1.2 Ports
---------

The ports of glj_acq are listed below. Types are those of glj_pkg.

.. list-table:: Ports of glj_acq
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset
   * - ``i_tap``
     - in
     - glj_nco_out_t
     - Every sample at the input of glj_track, ``acq_sample`` derotated by
       the channel's NCO, ``ACQ_TAP_DELAY`` clocks after its transfer on
       s_axis_sample
   * - ``i_cmd_valid``, ``o_cmd_ready``, ``i_cmd``
     - in, out, in
     - logic, logic, glj_acq_cmd_t
     - Search command, taken on a clock with both valid and ready high.
       Ready is high while no search runs
   * - ``i_stop``
     - in
     - glj_stop_t
     - STOP of a channel, ends the search of that channel at once
   * - ``i_gain_taken``
     - in
     - glj_gain_taken_t
     - Gain words accepted by the channelizer
   * - ``o_jump_req_valid``, ``i_jump_req_ready``, ``o_jump_req``
     - out, in, out
     - logic, logic, glj_jump_req_t
     - Replica jump request, held until taken
   * - ``i_jump_rsp_valid``, ``i_jump_rsp``
     - in
     - logic, glj_jump_rsp_t
     - Response to this unit's request, valid for one clock
   * - ``o_result_valid``, ``o_result``
     - out
     - logic, glj_acq_result_t
     - Search result, valid for one clock without backpressure
   * - ``o_busy``
     - out
     - logic
     - A search is in progress

1.3 Result
----------

The result fields are listed below. A result is produced for a completed
search and for a capture timeout, never after a STOP.

.. list-table:: Fields of glj_acq_result_t
   :header-rows: 1

   * - Field
     - Content
   * - ``ch``, ``gen``
     - Channel and generation of the command
   * - ``aborted``
     - The capture timed out. Only ``ch``, ``gen``, ``gain_change``, ``s0``
       and ``h0`` are then set, and the other fields are zero
   * - ``detected``
     - The decision of section 2.7
   * - ``gain_change``
     - A gain word of the channel was taken during the capture
   * - ``s0``
     - Sample index of the first captured sample, zero when an aborted
       capture took no sample
   * - ``h0``
     - (S0 - ``start_index``) mod 2P, half-chips, zero when an aborted
       capture took no sample
   * - ``noise_sum``
     - Sum of all final cell energies of the window, saturating at 2^44 - 1
   * - ``cells``
     - Number of cells in that sum
   * - ``peaks[0..3]``
     - Position (quarter-chips, modulo 4P) and final energy, largest first.
       Unused entries are zero

2. Operation
============

2.1 Capture
-----------

A command is taken only while no search runs. A command that arrives on the
clock of a STOP of its own channel is taken and dropped. From the clock after
the command is taken, every ``i_tap`` sample with ``valid``, ``sb.active``
and ``sb.acq`` set, ``sb.ch`` equal to ``cmd.ch`` and ``sb.gen`` equal to
``cmd.gen`` is captured until 8,192 have been taken. S0 is the ``sb.index``
of the first.

Each component x of ``acq_sample`` is quantised with rounding half up and
saturation:

   q = min(7, max(-8, floor(x / 2^shift + 1/2)))

The hardware shifts 2x right by ``shift`` and then adds one and halves,
which gives the same value without a divide. Sample k is stored in byte
k mod 4 of word floor(k / 4) of a 2,048 x 32 single-port RAM, with I in bits
[3:0] and Q in bits [7:4] of the byte.

The first captured sample also starts a shift-subtract remainder unit that
forms h0 = (S0 - ``start_index``) mod 2P, one dividend bit per clock, in 33
clocks.

2.2 Timeout
-----------

The timeout follows the channel's transfers on s_axis_sample. glj_head,
glj_interp and glj_nco have fixed latencies of 2, 17 and 10 clocks and never
stall, so every sample reaches ``i_tap`` ``ACQ_TAP_DELAY`` (29) clocks after
its transfer. The assertion ``a_tap_delay`` in glj_top checks this for every
sample. The samples that reach the tap on the first 28 clocks after the
command is taken were transferred before it. They are captured, but the
count waits for them and starts on the 29th clock, which shows the port
clock of the command. From then on the count advances on every clock without
a captured sample and restarts on every captured one, and the capture is
aborted when it reaches ``cmd.timeout``. Every sample transferred before that
port clock has then reached the tap, so a channel that sends at least once
every ``cmd.timeout`` clocks is never aborted. A timeout of zero disables the
check.

An abort clears the capture, the replica lane and the search at once. When
no sample was taken, the result is presented on the next clock, 29 +
``cmd.timeout`` clocks after the command, with S0 and h0 zero. Otherwise the
unit waits in ``ACQ_ABORT`` until the remainder has delivered h0, and the
result carries S0 and h0. It is then presented ``cmd.timeout`` + 2 clocks
after the later of the last captured sample and the 28th clock after the
command, but never before the 36th clock after the first captured sample.
``gain_change`` is set when ``i_gain_taken`` names the channel on any clock
from the one after the command is taken up to the end of the capture.

2.3 Hypotheses and batches
--------------------------

Hypothesis h, for h = 0 to 2W - 1, is the replica half-chip that meets the
sample at S0,

   Delta(h) = (2 ``offset`` + h0 + h) mod 2P.

The hypotheses are searched in batches of 256. Batch b covers h = 256 b to
256 b + 255 and has the base B_b = Delta(256 b). In the last batch the cells
at or beyond 2W are computed but excluded from the noise floor, the count and
the peak list. Correlator j of a batch correlates capture sample k with the
pilot chip of half-chip (B_b + j + k) mod 2P, conjugated:

   C_j = sum over the dwell's 512 samples of x_k conj(c)

with c = a_I + j a_Q and a = 1 - 2b the chip value. There are 16 dwells. Each
base is formed from the previous one by adding 256 and one conditional
subtraction of 2P, because a window of more than one batch implies
2P > 256.

2.4 Replica lane
----------------

The replica lane asks the jump engine for the LFSR states of chip
floor(B_b / 2) and keeps them, with the chip index and the half-chip parity
B_b mod 2, as the primed state. The jump of batch 0 is requested while the
capture runs, as soon as h0 is known. The jump of batch b + 1 is requested on
the eighth sample of batch b's stream. Both are therefore complete long before
they are needed, and the time a jump waits for the shared engine never
reaches the search.

A fill loads the generator from the primed state and pushes two half-chips a
clock into a 256-tap shift register, so it takes 128 clocks. The second
half-chip of a pair at an odd base belongs to the next chip, which is the top
bit of the stepped state. In the stream that follows, one half-chip enters
per clock in step with the samples, so tap j holds half-chip B_b + j + k
while sample k is correlated. The generator steps one chip every two
half-chips and loads the seeds after chip P - 1.

States, seeds and polynomials are held shifted up by 25 - d bits, as in the
code bank, so a step needs no degree mask. A request that is pending when a
search ends is withdrawn. A response that is still owed after a search ends
is awaited and dropped before the next request goes out.

2.5 Correlators
---------------

The term x conj(c) of one sample takes one of four values, selected by the
tap's chip bits. With s = I + Q and d = I - Q they are listed below.

.. list-table:: Correlator terms
   :header-rows: 1

   * - b_I, b_Q
     - Real
     - Imaginary
   * - 0, 0
     - s
     - -d
   * - 0, 1
     - d
     - s
   * - 1, 0
     - -d
     - -s
   * - 1, 1
     - -s
     - d

The four terms are formed once per sample and broadcast to the 256
correlators. Each correlator selects its term and adds it to a 15-bit complex
accumulator, which is the one-clock recurrence of the unit. A term is within
±16 and a dwell sum within ±8,192, so the sums never wrap. The first sample of
a dwell restarts the sum. The last sample copies the sums into a shadow bank,
which then shifts one cell per clock towards cell 0.

2.6 Energies and noncoherent sums
---------------------------------

For 256 clocks after each dump the shadow bank presents cell j and cell j + 1.
Four two-stage multipliers square the real and imaginary parts of C_j and of
C_j + C_{j+1}, two cells per clock. The straddle energy of a dwell is scaled
and rounded down::

   S_j = floor(19 |C_j + C_{j+1}|^2 / 64)

computed as 16 E + 3 E in two adds and a shift. Cell 255 has no straddle.

The noncoherent sums are kept in two ``glj_ram_1r1w`` of 128 x 64 bits, one
for ordinary and one for straddle cells, with cells 2w and 2w + 1 in word w.
Each maps to one fakeregfile_128x64. A word is read for its even cell and
written after its odd cell. The first dwell writes without reading and the
last dwell reads without writing and passes the final energies on. An
ordinary final energy is below 2^31 and a straddle one below 2^32, so the
32-bit sums need no saturation.

2.7 Peak list and decision
--------------------------

The final energies arrive as one pair per clock: ordinary cell h and the
straddle cell between h and h + 1. Ordinary cell h is at position
2 Delta(h) - 1 and the straddle cell at 2 Delta(h), both modulo 4P. The
replica holds each chip for two samples, so hypothesis h matches best a pilot
whose chip peaks between those samples, a quarter-chip before Delta(h) / 2.
The positions are therefore code phases at S0 as the interface defines them.
Every cell in the window is added to the noise sum (saturating at 2^44 - 1)
and counted. The count is 4W minus the number of batches, because the cell
pair that spans two batches has no straddle.

The two cells of a pair are a quarter chip apart, so only the larger of them
is offered to the peak list, the ordinary cell on a tie. The list then
applies the rules below to each offered cell in hypothesis order.

1. The list is sorted by energy, largest first. An entry is placed behind
   every entry of equal or larger energy.
2. A cell is near a listed peak when their distance modulo 4P is below 4
   quarter-chips. A cell that is near one or more peaks is compared with the
   highest-ranked of them. It replaces that peak if its energy is larger and
   is dropped otherwise.
3. A cell that is near no peak enters the list while fewer than four peaks
   are held, and otherwise replaces the fourth peak if its energy is larger.

Cells are offered in increasing hypothesis order, so a listed peak can be
near the offered cell only if it is one of the last ones offered, or, when
the window covers the whole period, if it lies at the start of the window.
The hardware therefore compares the linear cell index u = 2h or 2h + 1 with
u - 3 and with 4 - (4P - u), both prepared one clock ahead. The update of
the list closes in one clock.

After the last pair the decision is

   detected = (E_0 != 0) and (E_0 · cells · 2^12 >= THRESHOLD · noise_sum)

with E_0 the energy of ``peaks[0]``. Both sides stay below 2^60 and are
formed from five 16 x 16 multipliers and split compares over six clocks. The
zero test keeps an all-zero capture from being reported as a detection. The
positions are formed as 2 B_0 + u - 1 modulo 4P. A sum of zero gives 4P - 1
and a sum above 4P has 4P + 1 taken off.

2.8 STOP
--------

A STOP whose channel equals the command's channel ends the search on the
clock it arrives, in every state. The capture, the stream, the squaring
pipeline, the peak list and any pending jump request are cleared, and no
result leaves, including a result that is due on the same clock. The unit
takes a new command on the next clock.

3. Timing
=========

3.1 Schedule
------------

The schedule of a search is listed below, in clocks.

.. list-table:: Search schedule
   :header-rows: 1

   * - Phase
     - Clocks
     - Overlaps
   * - Capture
     - 8,192 samples of the channel
     - h0, jump and fill of batch 0
   * - Fill of batch b > 0
     - 132 from the last sample of one stream to the first of the next
     - Squaring of the previous batch's last dump
   * - Stream
     - 8,192, one sample a clock
     - Squaring of dumps 0 to 14, jump of the next batch
   * - Last dump to final energies
     - 263
     - Fill and stream of the next batch
   * - Peak list and decision
     - 10
     -

From the clock of the last captured sample the result leaves after
8,470 + 8,324 (n - 1) clocks for n batches, measured as 8,470, 25,118 and
266,515 clocks for 1, 3 and 32 batches (``make test-acq_search`` for 1 and 3,
``make test-acq_budget`` for 32). This is within
n x ``ACQ_BATCH_CLOCKS`` for every n, so the handoff distance that glj_ctrl
builds from ``ACQ_BATCH_CLOCKS`` holds at one sample per clock.

Two assertions check the budget on every batch. The final energies of batch
b must all be out within ``ACQ_BATCH_CLOCKS`` of the batch's start, which is
the capture end for batch 0 and the first clock of its fill otherwise. They
must also be out within (b + 1) x ``ACQ_BATCH_CLOCKS`` of the capture end.
The replica jump is outside both measures because it is requested one batch
ahead, and an assertion checks that the taps are filled when a stream starts.

3.2 Clock-critical logic
------------------------

The recurrences that close in one clock are listed below. Everything else is
pipelined around them.

.. list-table:: One-clock recurrences
   :header-rows: 1

   * - Logic
     - Path
   * - Correlators
     - 4:1 term select and 15-bit add, twice per correlator
   * - Replica generator
     - 25-bit compare with P - 1, LFSR step or seed load
   * - Peak list
     - Four 32-bit and eight 15-bit compares, priority select and a
       four-entry insertion
   * - Noise sum
     - 45-bit add and saturation
   * - Remainder
     - 27-bit subtract and select

The term registers, the dump and the shift controls each drive 256
correlators, so synthesis buffers them.

4. Implementation
=================

The modules are listed below.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - File
     - Content
   * - ``glj_acq``
     - rtl/acq/glj_acq.sv
     - Command, capture, buffer, search sequencing and result
   * - ``glj_acq_remainder``
     - rtl/acq/glj_acq_remainder.sv
     - Shift-subtract remainder for h0
   * - ``glj_replica``
     - rtl/pngen/glj_replica.sv
     - Replica jump, generator and 256-tap register
   * - ``glj_acq_corr``
     - rtl/acq/glj_acq_corr.sv
     - 256 correlators and the shadow bank
   * - ``glj_acq_energy``
     - rtl/acq/glj_acq_energy.sv
     - Squaring, straddle scale and noncoherent RAMs
   * - ``glj_acq_peaks``
     - rtl/acq/glj_acq_peaks.sv
     - Pair merge, peak list, noise sum and cell count
   * - ``glj_acq_decide``
     - rtl/acq/glj_acq_decide.sv
     - Threshold products, comparison and positions

``glj_acq_corr`` has one parameter, ``CELLS``, the number of correlators,
which defaults to ``ACQ_CELLS`` (256). Only the layout slice of the bank
sets it lower.

The RAMs are one 2,048 x 32 ``glj_ram_1p`` for the capture
(fakeram7_2048x39) and two 128 x 64 ``glj_ram_1r1w`` for the noncoherent
sums (fakeregfile_128x64). The correlator and shadow banks are 15,360 flops
and the taps 512.

In the default build synthesized at the slow corner (``make synth-default``),
``glj_acq`` is 197,418 cells, of which 19,620 are flops, and three macros
after floorplan, with at least 1,332 ps of setup slack on paths into and out
of the unit at 2,604 ps.

5. Verification
===============

The testbench in ``dv/unit/acq`` drives ``i_tap`` with the channel's samples
interleaved with other channels, idle clocks and samples of the channel with a
stale generation, inactive or not in acquire. It connects the real
``glj_jump`` through a priority arbiter with a second requester, which makes
the replica's jumps wait. The pilot is a code-modulated QPSK signal with a
small carrier offset and Gaussian noise, optionally a quarter chip between two
hypotheses. A pilot chip held on half-chips 2c and 2c + 1 has its pulse
centred between them, so the pilot placed on hypothesis h has code phase
Delta(h) / 2 - 1/4 chip, and a quarter-chip more with the offset.

An integer model written from section 2 quantises the captured samples,
correlates every cell and dwell, and forms the final energies, the list, the
noise sum, the count and the decision. Every capture word, every final
energy of every cell and every result field must match exactly, and the
result must leave within n x ``ACQ_BATCH_CLOCKS`` of the last captured
sample. For a strong pilot on a hypothesis the model's largest peak must lie
exactly at the pilot's code phase. A pilot between two hypotheses is allowed
one quarter-chip, because its straddle cell is missing at a batch or window
edge. The tests are listed below.

.. list-table:: Tests (``make test-<name>``)
   :header-rows: 1

   * - Test
     - Content
     - Result
   * - acq_search
     - Random primitive codes and windows up to 400 chips, a noise-only
       search, P = 127 with the full window and the pilot on the last
       hypothesis and across the window wrap, a window past chip P - 1 with
       a partial last batch, W = 1, P = 3 and P = 2
     - Pass
   * - acq_codes
     - Random polynomials including non-primitive ones, periods from 2 to
       beyond the sequence length, random shifts and thresholds, and a
       degree-25 code with P = 2^25 - 1 and the window across its end
     - Pass
   * - acq_control
     - Timeout in mid-capture and with no sample, checking S0, h0 and the
       clock of the abort, a
       sparse capture that does not time out, timeouts of 13 and 1 clocks
       with the channel's first sample 20 and 28 clocks after the command and
       then one a clock, a timeout of 13 with no sample, a timeout of 1 after
       a single sample that waits for h0, STOP with the command, in the
       capture, in the first stream while a jump is pending, in a fill and in
       a later stream, each followed by a clean search, gain words of the
       channel in the capture and of other channels only
     - Pass
   * - acq_budget
     - W = 4,096 with P = 8,191 (32 batches) through the macro models, jump
       contention, samples at 95 % of the clocks
     - Pass
   * - acq_timeout_range
     - Timeout 0xFFFF with no sample, with the channel stopping mid-capture
       and with samples only before the command, each aborted on exactly the
       65,535th quiet clock, and with a gap of 65,534 clocks and a first
       sample after 65,534 quiet clocks from the command, neither aborted. Timeout 0xFFFE at its
       own edge. Timeout 0 with gaps of 65,536, 65,537 and 131,073 clocks and
       a first sample after 65,536 quiet clocks from the command, never
       aborted
     - Pass

Mutants of the near rule, the replica's period wrap and the rounding were
each caught by acq_search.

For a very small window the peak and its neighbours are a large part of the
noise sum, so a pilot found at the right position may still fall below the
threshold (W = 1 gives at most 3 cells).

Detection at the conditions of use case 3 is measured on ``glj_top`` by
``make uc3`` and ``make uc3_long`` and set against a NumPy Monte Carlo of the
specified arithmetic (``make acq_mc``), as the measured accuracy document
describes in its section 6. The RTL agrees with that Monte Carlo. Of the
fixed-point steps only the 4-bit capture costs a measurable 0.05 dB at the
reset setpoint, which puts the noise deviation at 2.01 steps. The straddle
weight, the straddle rounding and the threshold rounding each stay within
0.004 dB.
