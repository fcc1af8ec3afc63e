..
   ==========================================================================
   interface.rst
   Ports, streams, records, codes and measurement definitions
   ==========================================================================

#############################
Gilleleje-PSK interface
#############################

Gilleleje-PSK measures up to 32 QPSK pilot channels that share one sample
stream. For every channel it reports the carrier frequency by pilot
phase-slope regression, the code phase to better than 1/64 chip and the
level, and it closes an AGC loop through the channelizer that feeds it. This
document specifies everything that is seen at the ports and registers. The
reference model and the top-level tests are written from it.

1. Clock, reset and builds
==========================

The block has one clock, ``i_clk``, at 384 MHz, and one synchronous
active-low reset, ``i_rst_n``. APB runs on the same clock. While
``i_rst_n`` is low the block accepts no transfer: ``s_axis_sample_tready``
and ``pready`` are low, and ``m_axis_gain_tvalid`` and ``m_axis_rec_tvalid``
are low. The first clock edge with ``i_rst_n`` high may carry a sample, an
APB access and an output transfer. After reset every channel is idle, every
sample index is zero and every register holds its reset value.

The block can be reset alone, without the sample source, the channelizer or
the record consumer. A record whose first words have left ``m_axis_rec`` when
``i_rst_n`` falls is cut without TLAST, and the next word presented is the
first word of a new record. An APB access that the master holds through a
reset that began on its setup, access or wait clock, with PSEL, PENABLE, PWRITE, PADDR and PWDATA held through and after the reset,
is answered on its first access clock after reset with PREADY high, PSLVERR
high and, for a read, PRDATA zero. It has no effect. This holds for reads and
writes to every address. An access set up on the first clock after reset is
an ordinary access.

Per-channel configuration and loop state is held in register-file RAMs
whose content is unknown after reset. Only the per-channel state in the
following table is reset. A RAM row is used only after a start or a write
has initialised it, and a flag of the table says which rows have been, so no
unknown value reaches a record, a gain word or PRDATA.

.. list-table:: Per-channel state that is reset
   :header-rows: 1

   * - Unit
     - State
     - Reset value
   * - ``glj_head``
     - Sample index, run mode, generation, armed flag
     - 0, off, 0, not armed
   * - ``glj_ctrl``
     - Channel state, generation, lock count, AGC enable, pending stop,
       handoff, re-acquisition and run-clamp flags, start and acquisition
       queue marks, acquisition search flag, configuration and gain written
       flags
     - Idle, 0, 0, disabled, clear
   * - ``glj_agc``
     - Run flag, realignment pending flag, run epoch, pending gain word
       flags, late and replaced word counters
     - Clear, 0
   * - ``glj_interp``, ``glj_nco``
     - Written flags of the loop tables, the DLL integrator table and the
       NCO frequency table
     - Clear
   * - ``glj_freq``
     - Written flags of the segment state table
     - Clear

The start queue and the acquisition queue of ``glj_ctrl`` each hold up to 32
channel numbers in flip-flops. Their entries are not reset, because an entry
is read only after a push has written it and the queue counts are reset.

The parameters of ``glj_top`` are listed below. The shipped builds are the
default build and the build with ``ACQ_EN = 0`` and ``FLL_EN = 0``.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_CHANNELS``
     - 32
     - Number of channels, 1 to 32 (smaller values for formal runs and unit tests)
   * - ``ACQ_EN``
     - 1
     - 1 includes blind acquisition (``glj_acq``)
   * - ``FLL_EN``
     - 1
     - 1 closes the frequency loop into the NCO, 0 leaves the NCO at its
       programmed frequency and reports the regression alone

2. Ports
========

The ports are listed in the following table.

.. list-table:: Ports of glj_top
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axis_sample_tvalid``
     - in
     - 1
     - Sample valid
   * - ``s_axis_sample_tready``
     - out
     - 1
     - High whenever ``i_rst_n`` is high
   * - ``s_axis_sample_tdata``
     - in
     - 32
     - I in [15:0], Q in [31:16], two's complement
   * - ``s_axis_sample_tuser``
     - in
     - 5
     - Channel number
   * - ``m_axis_gain_tvalid``
     - out
     - 1
     - Gain word valid
   * - ``m_axis_gain_tready``
     - in
     - 1
     - Gain word accepted
   * - ``m_axis_gain_tdata``
     - out
     - 32
     - Gain in [15:0] (1/64 dB, two's complement), apply index in [31:16]
   * - ``m_axis_gain_tuser``
     - out
     - 5
     - Channel number
   * - ``m_axis_rec_tvalid``
     - out
     - 1
     - Record word valid
   * - ``m_axis_rec_tready``
     - in
     - 1
     - Record word accepted
   * - ``m_axis_rec_tdata``
     - out
     - 128
     - Record word
   * - ``m_axis_rec_tlast``
     - out
     - 1
     - Last word of a record
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``,
       ``pprot``
     - in
     - 12, 1, 1, 1, 32, 4, 3
     - APB4 request
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, OR of enabled pending causes

Both output streams follow AXI4-Stream. A word that is presented is held
unchanged until it is accepted or the block is reset.

3. Sample stream and sample index
=================================

Every accepted sample belongs to the channel in TUSER. Samples of one channel
are nominally two per chip at 3.84 Mcps, 7.68 Msps. The block accepts one
sample per clock in any channel order, including runs of one channel.

The chip SNR Ec/N0 is the energy per chip of the pilot over the one-sided
density of the white noise ahead of the channelizer's root-raised-cosine
filter (roll-off 0.22, unit energy), which shapes both chips and noise. With
that filter it equals the signal-to-noise power ratio of each sample.

Every channel keeps a 32-bit sample index. It is zero after reset and
increases by one with every accepted sample of that channel, whether the
channel is running or not. Index *n* below always means the channel's own
index. It wraps modulo 2^32.

4. Codes
========

4.1 Code definition
-------------------

Each channel has an I code and a Q code. Each is a Galois LFSR sequence of
degree *d* (2 to 25, one degree for both codes) with generator polynomial

   g(x) = x^d + g_{d-1} x^{d-1} + ... + g_1 x + g_0,

whose coefficients g_0 to g_{d-1} are bits 0 to d-1 of the POLY register
field. The seed is a non-zero polynomial of degree below *d* held the same
way. The state of chip *k* is

   s_k = seed · x^k mod g(x)   over GF(2),

and the chip bit b_k is the coefficient of x^{d-1} in s_k. In register terms
s_{k+1} = ((s_k << 1) and (2^d - 1)) xor (b_k ? POLY : 0). The code is
truncated to its period *P* (2 to 2^25 - 1): it runs through chips 0 to
P - 1 and then restarts from the seed. A period longer than the sequence's
own period simply repeats the sequence. The chip value is a = 1 - 2b, and
the complex pilot chip is c_k = a_{I,k} + j a_{Q,k}.

4.2 Code phase
--------------

The code phase at an instant is a real number in [0, P): its integer part
names the chip whose pulse peak is nearest below and its fraction the
position towards the next peak. Chip *k*'s pulse peak is at code phase *k*.
A received pilot with delay tau (chips) has true code phase
phi(n) = phi_0 + n/2 - tau (mod P) at sample *n*. Code phases in
registers and records are unsigned 25.16 fixed point (chips).

5. Channel operation
====================

5.1 States
----------

Each channel is in one of the states idle, starting, acquire, pull-in,
track and lost. A channel leaves reset idle.

.. list-table:: Channel states
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - Idle
     - 0
     - Not running. Configuration may be written.
   * - Starting
     - 1
     - START_AT accepted or acquisition detected, LFSR jump in progress or
       start armed at the head
   * - Acquire
     - 2
     - Started by START_ACQ, queued for or under blind acquisition
       (ACQ_EN = 1)
   * - Pull-in
     - 3
     - Running with per-segment loop updates
   * - Track
     - 4
     - Running with per-interval FLL updates, producing track records
   * - Lost
     - 5
     - Lock lost or acquisition failed. The channel is not running.

5.2 Generation
--------------

Every channel carries a 4-bit generation. It is zero after reset and
increases by one (modulo 16) with every START_AT, START_ACQ and STOP that is
accepted and with every entry to lost. Every record carries the generation of
the run that produced it, so software can tell the records of a stopped run
from those of the new one. A retry and a handoff from acquire to pull-in keep
the generation, so an acquisition and the tracking that follows it form one
run. A re-acquisition started by AUTO_REACQUIRE counts as a START_ACQ.

5.3 START_AT
------------

START_AT starts the channel at the programmed start index S with the
programmed start code phase phi_S (registers CH_START_INDEX,
CH_START_CHIP, CH_START_FRAC). It is accepted only in idle and lost and only
with a valid configuration (section 9.3). The block computes the LFSR states
of the first chip, c_1 = ceil(phi_S) mod P, then arms the start. The sample
with index S starts the channel in pull-in: its local code phase is phi_S.

The start is refused, and the channel returns to idle with a
start-refused event, when the armed index has already passed. Passed is
decided modulo 2^32 on every sample of the channel while the start is armed:
the sample with index n refuses the start when (S - n) mod 2^32 >= 2^31,
starts the channel when n = S, and otherwise leaves it armed. An arm that is
written on the clock on which a sample of the channel is at the head applies
from the next sample of that channel on.

With no other start queued and no acquisition search running, the first
sample of the channel transferred on s_axis_sample jump latency plus 6 clocks
(under 70 clocks) or more after the clock on which the command completes sees
the arm. While a search runs, one replica jump can be in flight ahead of it,
and the bound is two jump latencies plus 6 clocks (under 134 clocks). Each
start queued ahead adds one jump, so S must lie far enough ahead of the
current index to cover the queue.

5.4 STOP
--------

STOP is accepted in every state other than idle. It acts at once: the channel
is idle when the APB write completes, any armed start, jump or acquisition
of the channel is cancelled, and no record of the stopped run is written
after the stopped event record. Results of the stopped run still in the
block are dropped by their generation.

5.5 Pull-in, track and lost
---------------------------

In pull-in the DLL and the FLL update once per segment. The per-segment lock
count (section 7.6) decides the state. A channel in pull-in enters track on
the segment whose lock count reaches LOCK_TRACK. That decision, made from
segment k, takes effect at segment k + 2: segment k + 2 is the first segment
of track interval 0. No FLL update is made from segment k + 1, so the NCO
frequency is constant over every track interval. In track the FLL updates
once per interval from the regression. A channel in track whose lock count
falls to zero enters lost: it stops, raises the lock-lost event and the
interrupt. A channel in pull-in also enters lost, without a track decision,
on the lock report of the segment whose number (counted from 0) equals
PULLIN_LIMIT. When that report also brings the lock count to LOCK_TRACK, the
channel enters track. With LOCK_TRACK = 0 the report of segment 0 is a
track decision. LOCK_CFG must be written while no channel is in pull-in or
track, because the report at which a new value takes effect is not
specified. DLL_KP, DLL_KI, the four FLL gains, DISC_GAIN, LOCK_THRESHOLD and
FREQ_LOCK_THRESHOLD must be written only while no channel runs (every channel
idle or lost), because a running channel reads them at segments and
intervals whose timing is not specified. With AUTO_REACQUIRE set, a channel
that enters lost goes on to acquire (section 11.5).

5.6 START_ACQ
-------------

START_ACQ starts a blind acquisition of the channel (ACQ_EN = 1). It is
accepted only in idle and lost, with a valid configuration and a valid
acquisition window (section 9.3). The channel enters acquire at once and
starts, whatever the sample index, with local code phase 0. The start is
loaded like the arm of a START_AT without its jump: with no other start
queued, the first sample of the channel transferred on s_axis_sample 15 or
more clocks after the clock on which the access completes (PREADY high)
starts the channel, and its index is S_A. Earlier samples advance the
channel's index only. Each START_ACQ queued ahead adds 14 clocks, a START_AT
ahead adds its jump load (section 5.3), and a pending handoff goes first. The
channel is then searched, and a detection hands it off to pull-in at a sample
index and code phase derived from the search (section 11).

6. Sample processing
====================

This section defines what the block computes from a channel's samples. The
real-valued definitions give the ideal values. The block computes them in
fixed point with the rounding given at the end of sections 6.1 to 6.3, and a
model that rounds at the same points, in double precision elsewhere, gets
the same integers. In those rules every quantity is an integer, every
product is exact, no intermediate wraps, and floor(v / 2^k) rounds towards
minus infinity, as an arithmetic right shift does.

6.1 Upsampling and interpolation
--------------------------------

Let x[n] be the channel's complex samples, with x[n] = 0 for every n before
the channel's start sample. An upsampled sequence u at four samples per chip
is formed. Its even samples are the input samples, u[2n] = x[n], and its odd
samples come from a half-band filter:

   u[2n+1] = sum_{k=0}^{3} h_k (x[n-k] + x[n+1+k]),

with h_0 = 39739, h_1 = -8869, h_2 = 2222, h_3 = -324, all times 2^-16.
Sample u[m] lies at time m/2 in input-sample units.

The value at a real time t (input-sample units) is the cubic Lagrange
interpolation through the four u samples around it. With p = 2t,
m_0 = floor(p) and mu = p - m_0, and y_j = u[m_0 + j] for j = -1..2::

   c_3 = (y_2 - y_-1)/6 + (y_0 - y_1)/2
   c_2 = (y_-1 + y_1)/2 - y_0
   c_1 = y_1 - y_2/6 - y_0/2 - y_-1/3
   v(t) = ((c_3 mu + c_2) mu + c_1) mu + y_0

The interpolation at four samples per chip removes the early-late bias that
a cubic at two samples per chip has with the 0.22 roll-off pulse.

In fixed point, U[m] is u[m] in units of 2^-2 (19 bits signed). The odd
samples are rounded half up, with the integer coefficients H_k = 2^16 h_k::

   U[2n]   = 4 x[n]
   U[2n+1] = floor((sum_{k=0}^{3} H_k (x[n-k] + x[n+1+k]) + 2^13) / 2^14)

The fraction mu is truncated to 16 bits, M = floor(2^16 mu), from the exact
p of section 6.2. With Y_j = U[m_0 + j], the coefficients are kept as
W_i = 24 c_i, mu/6 as G in units of 2^-20 and the value as T in units of
2^-4. T is rounded half up to V, the value in units of the input LSB::

   W_3 = Y_2 - Y_-1 + 3 (Y_0 - Y_1)
   W_2 = 3 (Y_-1 + Y_1) - 6 Y_0
   W_1 = 6 Y_1 - Y_2 - 3 Y_0 - 2 Y_-1
   H_2 = floor(W_3 M / 2^16) + W_2
   H_1 = floor(H_2 M / 2^16) + W_1
   G   = floor((174763 M + 2^15) / 2^16)
   T   = floor(H_1 G / 2^18) + 4 Y_0
   V   = floor((T + 2^3) / 2^4)

The constant 174763 is 2^20/6 rounded to nearest. V is saturated to 18 bits
signed (-2^17 to 2^17 - 1). The I and Q components are computed separately
by the same rule.

6.2 Chips, early, prompt and late
---------------------------------

Chip c of the local code is centred at time t_c. The start sample S with
start code phase phi_S gives the first chip c_1 = ceil(phi_S) (mod P) at
t_{c_1} = S + 2 (c_1' - phi_S), where c_1' = ceil(phi_S) before the modulo.
Each later chip is centred at t_{c+1} = t_c + 2 + r, where r is the DLL rate
in force for chip c + 1 (samples per chip). The half-spacing d is
CH_SPACING/64 chip. For every chip

   E_c = v(t_c - 2d),   P_c = v(t_c),   L_c = v(t_c + 2d).

Chip c is evaluated on the sample n_c = floor(t_c) + 6. Chips are counted
from c_1: the first 256 form segment 0, the next 256 segment 1, and so on.
The chip numbered 128 within a segment is its middle chip, and the time of
its centre, t_mid, is kept for the segment.

The time t_c is exact as an integer number of 2^-24 sample, because phi_S
has 16 fraction bits and r is a multiple of 2^-24 (section 7.3). The offset
2d is CH_SPACING/32 sample, so p = 2 t_c - CH_SPACING/16, 2 t_c and
2 t_c + CH_SPACING/16 are exact for E_c, P_c and L_c, and mu is truncated
from them as in section 6.1. E_c, P_c and L_c are the 18-bit values V. The
middle-chip time is kept truncated to 2^-16 sample, floor(2^16 t_mid) 2^-16.

6.3 Derotation
--------------

The NCO of a channel has a 32-bit phase theta (unit 2^-32 cycle). It is zero
on the channel's start sample and advances by the frequency
f_n = CH_NCO_FREQ + C_n after every sample of the channel, where C_n is the
FLL correction in force (section 7.4; zero with FLL_EN = 0 and zero in
acquire). The values of chip c are derotated with the phase of the sample
that evaluates it:

   E'_c = E_c e^{-j 2 pi theta_{n_c}}, and likewise P'_c and L'_c.

In acquire, every input sample x[n] is derotated with theta_n and passed to
the acquisition capture.

In fixed point, theta is exact modulo 2^32. It is rounded half up to a
20-bit phase Phi with quadrant q and offset o, and the cosine C and sine S
(units of 2^-17) come from a quarter-wave table with linear interpolation.
For a quadrant Q, the table value W(Q) is formed from o::

   Phi  = floor((theta + 2^11) / 2^12) mod 2^20
   q    = floor(Phi / 2^18),   o = Phi mod 2^18
   a    = o for even Q,   a = 2^18 - o for odd Q
   k    = floor(a / 2^10),   f = a mod 2^10
   W(Q) = A_k + floor((B_k f + 2^15) / 2^16)

Then S = W(q) for q < 2 and S = -W(q) otherwise, and C = W(q') for q' < 2
and C = -W(q') otherwise, with q' = (q + 1) mod 4. The table holds
A_k = round(2^17 sin(pi k / 512)) for k = 0..256 and
B_k = round(2^23 (sin(pi (k+1) / 512) - sin(pi k / 512))) for k = 0..255,
with B_256 = 0. Computed in double precision, no entry lies within
5 · 10^-4 of a rounding tie. C and S lie within ±2^17 and within 2 LSB of
2^17 cos(2 pi theta 2^-32) and 2^17 sin(2 pi theta 2^-32).

The derotated components, for E_c = E_I + j E_Q, are rounded half up to the
input LSB and saturated to 18 bits signed (-2^17 to 2^17 - 1)::

   E'_I = floor((E_I C + E_Q S + 2^16) / 2^17)
   E'_Q = floor((E_Q C - E_I S + 2^16) / 2^17)

P'_c and L'_c follow the same rule, and in acquire x[n] takes the place of
E_c. With 16-bit samples neither saturation is reached, because each
component of v stays below 1.25 · 51,154 < 2^16.

6.4 Correlation
---------------

For each segment j of the channel

   E_j = sum_c E'_c conj(c_c), P_j = sum_c P'_c conj(c_c),
   L_j = sum_c L'_c conj(c_c),

over the segment's 256 chips, where c_c is the pilot chip at the chip's code
index (c mod P). The sums are exact. Each component of a term is
±E'_I ± E'_Q, so every component of a sum stays within ±2^26, inside the
28-bit range of section 7.1.

7. Loops and measurements
=========================

Every loop update computed from unit k (a segment, or an interval in track)
takes effect from the first chip of unit k + 2. The DLL unit is always the
segment. The FLL unit is the segment in pull-in and the interval in track.

7.1 Phase and magnitude
-----------------------

For segment j, theta_j is the angle of P_j in turns, and \|E_j\|, \|P_j\| and
\|L_j\| are the magnitudes of E_j, P_j and L_j in units of 2^11 of the
correlation sum. Each comes from its own sum through a 16-iteration vectoring
CORDIC, which is defined here bit for bit. The real part I and the imaginary
part Q of a sum are signed 28-bit integers (-2^27 <= I, Q < 2^27). Every
quantity below is an integer, and floor(v / 2^k) rounds towards minus
infinity, as an arithmetic right shift does.

1. The vector is moved to the right half-plane. For I < 0, X = -I, Y = -Q
   and z_0 = 2^23, otherwise X = I, Y = Q and z_0 = 0. The angle z_i is
   counted in units of 2^-24 turn.

2. The vector is normalised. With m = max(X, Y) for Y >= 0 and
   m = max(X, -Y - 1) for Y < 0, the shift is n = 27 - floor(log2 m), and
   n = 27 when m = 0. The normalised components are::

      x_0 = floor(X · 2^(n-6))
      y_0 = floor(Y · 2^(n-6))

3. Sixteen iterations follow for i = 0..15, with d_i = +1 when y_i >= 0 and
   d_i = -1 otherwise::

      x_{i+1} = x_i + d_i · floor(y_i / 2^i)
      y_{i+1} = y_i - d_i · floor(x_i / 2^i)
      z_{i+1} = (z_i + d_i · A_i) mod 2^24

4. The magnitude is corrected for the CORDIC gain, rounded half up and
   saturated to 16 bits::

      p = floor(x_16 / 2^5) · 159188
      M = floor((p + 2^(17+n)) / 2^(18+n))
      magnitude = min(M, 65535)

5. The angle is rounded half up to 16 bits of a turn::

      T = floor((z_16 + 2^7) / 2^8) mod 2^16
      theta = T · 2^-16 turn

The values x_i and y_i stay within ±2^24, so no step wraps. The gain
constant 159188 is 2^18 / K rounded to nearest, where
K = prod_{i=0}^{15} sqrt(1 + 2^-2i) = 1.646760 is the gain of the
iterations. The arctangent constants A_i are round(2^24 · atan(2^-i) / (2 pi))
and are listed in the following table.

.. list-table:: CORDIC arctangent constants
   :header-rows: 1

   * - i
     - A_i
     - i
     - A_i
   * - 0
     - 2,097,152
     - 8
     - 10,430
   * - 1
     - 1,238,021
     - 9
     - 5,215
   * - 2
     - 654,136
     - 10
     - 2,608
   * - 3
     - 332,050
     - 11
     - 1,304
   * - 4
     - 166,669
     - 12
     - 652
   * - 5
     - 83,416
     - 13
     - 326
   * - 6
     - 41,718
     - 14
     - 163
   * - 7
     - 20,860
     - 15
     - 81

Note that a zero sum has a magnitude of 0 and T = 18,183, because every d_i
is then +1.

The DLL discriminator of section 7.3 is formed from the 16-bit magnitudes and
rounded to nearest in units of 2^-15, with +1 saturated to 1 - 2^-15.

7.2 Phase unwrap
----------------

The segment phases are unwrapped against a second-order prediction. The
tracker keeps a phase estimate a and a slope w (turns, turns per segment),
both zero at the start. For each segment

   pred = a + w
   phi_j = pred + wrap(theta_j - pred)      (wrap to [-1/2, 1/2))
   e = phi_j - pred
   a = pred + e/2
   w = w + e/8

and phi_j is the unwrapped phase. The tracker runs through pull-in and track
without reset.

7.3 DLL
-------

The DLL discriminator of segment j is D_j = (\|L_j\| - \|E_j\|) / (\|L_j\| + \|E_j\|)
(zero when both are zero). The DLL keeps an integrator I (samples per chip),
zero at start. From segment j

   I = I + DLL_KI · D_j · 2^-29
   r = I + DLL_KP · D_j · 2^-21

and r takes effect from the first chip of segment j + 2. The rate is held at
zero in acquire and is saturated to ±2^-3 sample per chip, and I is clamped
to the same range. A clamp of either is reported in the records (section 10). In fixed point, with D in units of 2^-15, I is kept
exactly in units of 2^-44 sample per chip (its increment is DLL_KI · D), and
r in units of 2^-24 is floor(I · 2^24) + floor(DLL_KP · D / 2^12). Flooring
each increment of I instead would bias it towards negative rates. A new run
restarts I at zero: the first discriminator of a new generation, or a
segment 0 that does not follow the same run's segment 65,535.

With the reset gains (section 9.1) and a pull-in of 32 segments, a code
Doppler of ±10 ppm on a long code leaves a lag of about 0.017 chip when track
starts and a mean lag below 0.001 chip over the first track interval. The
discriminator and the coherent residual of section 7.5 both scale with the
slope of the code's correlation, and DISC_GAIN assumes the slope of a long
code. A code truncated to a few chips can have a smaller slope. At a period
of 3 chips it is about a third of a long code's for six of the nine degree-2
seed pairs (0.33 in the discriminator, 0.34 in the residual), and at a
period of 5 chips it falls to 0.22 and 0.23. The loop then settles more
slowly, and the residual removes only that share of a lag and of the loop's
noise.

7.4 FLL
-------

The FLL keeps a correction C and a drift term R (both in NCO units,
2^-32 cycle per sample), zero at start. In pull-in the error of segment j is

   err_j = wrap(theta_j - theta_{j-1}) · 2^32 / 512,

(zero for the first segment), and

   R = R + FLL_KI_PULLIN · err_j · 2^-24
   C = C + FLL_KP_PULLIN · err_j · 2^-16 + R

takes effect from segment j + 2. In track the error of interval k is the
regression residual err_k = F_k (section 7.5) in NCO units and the same
update with FLL_KP_TRACK and FLL_KI_TRACK takes effect from interval k + 2.
In fixed point the updates are R = sat(R + floor(KI · err / 2^24)) and
C = sat(C + floor(KP · err / 2^16) + R), where sat limits to a signed 32-bit
value, and the track error is F_N (section 7.5) limited to ±(2^23 - 1).
A saturation of R or C and the limit of F_N are reported in the records
(section 10). F_N is limited, and the limit reported, in either build.
With FLL_EN = 0 the correction stays zero. At sample level, the sample that
evaluates the last chip of unit k + 1 still advances the NCO with the old
correction, and the new correction advances it from the channel's next
sample.

7.5 Interval measurement
------------------------

A track interval has N segments, j = 0..N-1, where N is the INTERVAL_N of
the run (1 to 150, section 9.3). With the unwrapped phases phi_j (turns), the
regression slope is

   s = 12 (sum_j j phi_j - (N-1)/2 sum_j phi_j) / (N (N^2 - 1))   turns per segment

(s = 0 for N = 1), and the residual frequency in NCO units is
F = s · 2^32 / 512. The block keeps F · 2^8 as an integer F_rec in units of
2^-40 cycle per sample. It is formed from the exact slope numerator with
12 / (N (N^2 - 1)) held to 32 significant bits, one truncation and a rounding
half up. With e = 2^-32 \|F · 2^8\| it lies within::

   -1 - e < F_rec - F · 2^8 <= 1/2 + e

F_rec is zero for N = 1. Rounded to NCO units, F_N = floor((F_rec + 2^7) /
2^8) is the track FLL error (section 7.4) and decides the FLL lock flag
(section 7.6). The record's frequency is f_base + C + F, where C is the
correction in force over the interval, formed as
((CH_NCO_FREQ + C) mod 2^32) · 2^8 + F_rec modulo 2^40. The record's mean
prompt magnitude is the mean of \|P_j\| rounded down. Times t_j are taken as
differences modulo the index wrap.

The coherent timing residual is::

   rho = DISC_GAIN · 2^-12 · sum_j Re{(L_j - E_j) conj(P_j)} / sum_j |P_j|^2   chips.

The quotient is zero when sum_j \|P_j\|^2 is zero and is limited to
±(4 - 2^-22) when its magnitude is 4 or more, so \|rho\| stays below 4 DISC_GAIN 2^-12 chips (4.28 chips at
the reset gain). The limit is reported in the record (section 10).

The record's code phase refers to the interval's middle. With m = floor(N/2),
t_j the middle-chip time of segment j, c_m the code index of the middle chip
of segment m, S_ref = floor(t_m) and t_bar = (1/N) sum_j t_j,

   phi_rec = c_m + 256 ((N-1)/2 - m) - (t_bar - S_ref)/2 - rho   (mod P).

This is the average of the local code phase over the interval plus the
average residual, referred to sample S_ref, so a code phase that settles
within the interval is not reported at its end value.

7.6 Lock
--------

A segment is good when \|P_j\| >= LOCK_THRESHOLD. The lock count starts at
zero, increases by one on a good segment up to LOCK_MAX and decreases by one
on any other segment down to zero. With LOCK_MAX = 0 the count stays zero,
so the report after a track decision takes the channel to lost. The FLL lock
flag is set when the magnitude of the last FLL error (the segment error err_j
in pull-in, F_N of the interval in track, section 7.5) is below
FREQ_LOCK_THRESHOLD. F_N is not limited for the flag. Near the threshold the
flag of an interval can therefore differ from \|F\| < FREQ_LOCK_THRESHOLD
only when \|F\| lies within 1/2 + 2^-7 NCO unit of it (for thresholds below
2^24). The record carries the flag of its own interval. In the per-segment
lock report of a channel in track the flag follows the last finalised
interval, whose timing is not fixed, so only the record's flag is specified.

8. AGC and gain words
=====================

8.1 Power and gain
------------------

The AGC of a channel runs while its enable bit in AGC_ENABLE is set,
whatever the tracking state. It measures blocks of L = 2^AGC_BLOCK_LOG2
samples (128 to 1,024) of the channel's input:

   P_B = (1/L) sum_n (I_n^2 + Q_n^2)        (I, Q in LSB units)

and its level in 1/64 dB, lev = 64 · 10 log10(P_B), computed by log2 with
a leading-one detector and a 64-entry table interpolated linearly. Blocks
start at the sample on which the enable is first seen. The error is
e = AGC_SETPOINT - lev (1/64 dB). Every block makes exactly one of the
following updates, the first that applies:

* Attack, when the count S of component values of the block at full scale
  (+32767 or -32768) is above AGC_SAT_LIMIT, sets
  g = g + min(e - floor(192 S / L), -AGC_ATTACK_STEP).
* Step, when the magnitude of e is above 128 (2 dB), sets g = g + e.
* Loop, in every other block, updates an integrator J and g as follows.

   J = J + AGC_KI · e · 2^-16
   g = g + floor(AGC_KP · e · 2^-8) + floor(J)

J is left unchanged by attack and step blocks. After every update g is
saturated to [AGC_GAIN_MIN, AGC_GAIN_MAX]. With AGC_GAIN_MIN above
AGC_GAIN_MAX, a g above AGC_GAIN_MAX is set to AGC_GAIN_MAX and every other g
to AGC_GAIN_MIN. g starts at zero when the AGC is enabled. The channelizer
applies 10^(g/(64 · 20)) to the amplitude.

An attack or step block realigns the blocks of its channel to the apply
index A formed for its word (section 8.2, before any late re-stamp), so the
next block is measured wholly at the new gain. The channel's samples whose
index m has (m - A) mod 2^16 >= 2^15 are not measured, and the first sample
with (m - A) mod 2^16 < 2^15 starts a new block.

The recommended loop gains for each block length are listed in the
following table. The reset values of AGC_CFG and AGC_GAINS are the row for
AGC_BLOCK_LOG2 = 8.

.. list-table:: Recommended loop gains
   :header-rows: 1

   * - AGC_BLOCK_LOG2
     - AGC_KP
     - AGC_KI
   * - 7
     - 64
     - 0
   * - 8
     - 96
     - 0
   * - 9
     - 192
     - 0
   * - 10
     - 256
     - 0

With these gains, blocks of 128 and 256 samples bring the level to within
0.25 dB of the setpoint in less than 500 µs after a 30 dB step (340 and
357 µs measured at an Ec/N0 of -17 dB by ``make uc4``). Blocks of 512 and
1,024 samples take longer (523 and 723 µs), because each correction lands a
block plus 256 samples after the previous one.

The level is rounded half up to an integer 1/64 dB, and a block sum of zero
is taken as one. For a non-zero sum the level lies within 0.514 of
640 log10(P_B), of which 0.5 is the rounding and the rest the table, its
interpolation and the scale. The step test and the attack use the rounded
level. J is kept to 2^-16 of the gain unit, so its fraction carries from
block to block, and is saturated to 18 integer bits (-2^17 to 2^17 - 2^-16).
A loop block whose J is clamped there sets the channel's J-saturated flag,
CH_AGC_GAIN[16], and raises the saturation cause (section 9.4). The flag
reaches CH_AGC_GAIN with the block's g and stays set until the AGC is enabled
again.
AGC_BLOCK_LOG2 outside 7 to 10 is clamped to that range. The enable is seen
through the channel's samples. A write of AGC_ENABLE is seen by the channel's
samples transferred from the clock on which the write completes. The first
enabled sample clears g, J, the counters and a pending realignment, and
starts the first block. AGC_SETPOINT, AGC_CFG, AGC_GAINS, AGC_SAT and
AGC_LIMITS must be written only while no channel has its AGC enabled,
because a running AGC reads them at block stages whose timing is not
specified.

8.2 Gain words
--------------

At the end of a block whose last sample has index n, the word (g, A) is
formed with A = (n + 256) mod 2^16. It is pending 16 clocks after the block's
last sample is transferred on s_axis_sample. One word per channel is kept. A
newer word replaces a pending word that has not been presented, and the
replacement is counted. Presented words are held until accepted. A word
pending from an earlier run of the AGC is still sent after a restart.

Words are presented round robin. After the word of channel c has been
presented, the next word presented is that of the first channel after c, in
increasing channel number modulo NUM_CHANNELS, that has a word pending when
the choice is made. The choice is made when the output register is free or
its word is being accepted. A channel therefore never has two words
presented while another channel's word is pending. At the choice, a word
whose index has already arrived (the channel's next sample index minus A,
modulo 2^16, is below 2^15) is re-stamped to the channel's next sample index
plus 256 and counted as late.

The channelizer accepts a word with index A when the channel's next sample
index is n. Let D = (A - n) mod 2^16. If D <= 256 the gain applies from the
sample whose index is congruent to A; otherwise it applies from sample n.
A reset of the block drops words the channelizer holds that have not yet
taken effect. The gain already applied stays in force until the next word.

9. Registers
============

9.1 Map
-------

All registers are 32 bits wide at word addresses. Bits outside the fields
are not stored and read as zero. Global registers occupy
0x000 to 0x0FC, and channel ch's bank starts at 0x800 + 0x40 · ch. The
global registers are listed below.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x474C4A50
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Major [31:16], minor [15:0]
   * - 0x008
     - BUILD
     - RO
     - build
     - NUM_CHANNELS [5:0], ACQ_EN [8], FLL_EN [9]
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - 0
     - Pending causes (section 9.4)
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - Cause enables
   * - 0x018
     - IRQ_RAW
     - RO
     - 0
     - Pending causes before enable
   * - 0x01C
     - REC_DROPPED
     - RO
     - 0
     - Records dropped whole, saturating
   * - 0x020
     - INTERVAL_N
     - RW
     - 150
     - N [7:0], 1 to 150
   * - 0x024
     - DLL_KP
     - RW
     - 2048
     - [15:0]
   * - 0x028
     - DLL_KI
     - RW
     - 32768
     - [15:0]
   * - 0x02C
     - FLL_KP_PULLIN
     - RW
     - 4096
     - [15:0]
   * - 0x030
     - FLL_KI_PULLIN
     - RW
     - 4096
     - [15:0]
   * - 0x034
     - FLL_KP_TRACK
     - RW
     - 32768
     - [15:0]
   * - 0x038
     - FLL_KI_TRACK
     - RW
     - 4096
     - [15:0]
   * - 0x03C
     - DISC_GAIN
     - RW
     - 4386
     - [15:0], chips per unit of discriminator times 2^12
   * - 0x040
     - LOCK_THRESHOLD
     - RW
     - 100
     - [15:0], prompt magnitude
   * - 0x044
     - LOCK_CFG
     - RW
     - 0x04002040
     - LOCK_MAX [7:0], LOCK_TRACK [15:8], PULLIN_LIMIT [31:16] segments
   * - 0x048
     - FREQ_LOCK_THRESHOLD
     - RW
     - 0x00010000
     - NCO units
   * - 0x050
     - AGC_ENABLE
     - RW
     - 0
     - One bit per channel
   * - 0x054
     - AGC_SETPOINT
     - RW
     - 4818
     - [15:0] 1/64 dB of P_B, two's complement (4818 is an rms of 4096 per
       component)
   * - 0x058
     - AGC_CFG
     - RW
     - 0x00000008
     - AGC_BLOCK_LOG2 [3:0] (7 to 10)
   * - 0x05C
     - AGC_GAINS
     - RW
     - 0x00000060
     - AGC_KP [15:0], AGC_KI [31:16], unsigned (settings per block length in
       section 8.1)
   * - 0x060
     - AGC_SAT
     - RW
     - 0x00C00010
     - AGC_SAT_LIMIT [15:0] unsigned, AGC_ATTACK_STEP [31:16] two's
       complement (1/64 dB)
   * - 0x064
     - AGC_LIMITS
     - RW
     - 0x7FFF8000
     - AGC_GAIN_MIN [15:0], AGC_GAIN_MAX [31:16], two's complement
   * - 0x070
     - ACQ_CFG
     - RW
     - 0x00000002
     - ACQ_RETRIES [3:0], AUTO_REACQUIRE [8]
   * - 0x074
     - ACQ_THRESHOLD
     - RW
     - 0x00002940
     - [15:0], detection threshold, unsigned Q4.12
   * - 0x078
     - ACQ_TIMEOUT
     - RW
     - 0x0000FFFF
     - [15:0], clocks without a transfer of the channel before a capture
       is aborted (section 11.2), 0 for no limit

The channel bank is listed below.

.. list-table:: Channel registers (offset within the bank)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - CH_COMMAND
     - WO
     - 
     - START_AT [0], START_ACQ [1], STOP [2]; exactly one bit per write
   * - 0x04
     - CH_STATUS
     - RO
     - 0
     - STATE [2:0], GENERATION [7:4], LOCK_COUNT [15:8]
   * - 0x08
     - CH_POLY_I
     - RW
     - 0
     - [24:0]
   * - 0x0C
     - CH_POLY_Q
     - RW
     - 0
     - [24:0]
   * - 0x10
     - CH_SEED_I
     - RW
     - 0
     - [24:0]
   * - 0x14
     - CH_SEED_Q
     - RW
     - 0
     - [24:0]
   * - 0x18
     - CH_CODE
     - RW
     - 0x00000800
     - DEGREE [4:0], CH_SPACING [13:8] (1/64 chip, reset 8)
   * - 0x1C
     - CH_PERIOD
     - RW
     - 0
     - [24:0]
   * - 0x20
     - CH_NCO_FREQ
     - RW
     - 0
     - Signed, 2^-32 cycle per sample
   * - 0x24
     - CH_START_INDEX
     - RW
     - 0
     - Start sample index
   * - 0x28
     - CH_START_CHIP
     - RW
     - 0
     - [24:0] integer part of the start code phase
   * - 0x2C
     - CH_START_FRAC
     - RW
     - 0
     - [15:0] fraction of the start code phase
   * - 0x30
     - CH_SAMPLE_INDEX
     - RO
     - 0
     - Index of the channel's next sample (samples accepted since reset)
   * - 0x34
     - CH_AGC_GAIN
     - RO
     - 0
     - g of the channel's last block [15:0], two's complement; J saturated
       [16], set by a loop block whose J was clamped since the AGC was
       enabled (section 8.1). The first enabled sample of a run sets both to
       zero, and they are kept while the AGC is disabled
   * - 0x38
     - CH_AGC_COUNTS
     - RO
     - 0
     - Late words [15:0], replaced words [31:16], saturating; cleared when
       the AGC is enabled
   * - 0x3C
     - CH_ACQ_WINDOW
     - RW
     - 0
     - [12:0] acquisition window W in chips

9.2 Access rules
----------------

Reads of write-only fields return zero. PSLVERR is set, and the write has no
effect, for an unmapped or unaligned address (a channel bank at or above
NUM_CHANNELS is unmapped; a refused read returns zero), a write to a read-only register, a
configuration write to a channel that is not idle or lost, and a command that
is invalid in the current state or build (START_AT or START_ACQ while
running, START_ACQ with ACQ_EN = 0, STOP in idle, more or fewer than one
command bit, that is a CH_COMMAND value other than 1, 2 or 4) or whose
configuration is invalid. PSTRB must be all ones on
writes; a partial write is refused with PSLVERR. PPROT is ignored.

Per-channel configuration and the AGC gain are held in RAM, and an access
that reads them takes one wait state. The wait states of each kind of access
are listed in the following table. PREADY is low for exactly that many clocks of
the access phase, and PSLVERR and PRDATA are valid on the clock on which
PREADY is high.

.. list-table:: Wait states
   :header-rows: 1

   * - Access
     - Wait states
   * - Read of CH_POLY_I to CH_START_FRAC, CH_ACQ_WINDOW or CH_AGC_GAIN of a
       mapped channel
     - 1
   * - Write of 1 (START_AT) or 2 (START_ACQ) to CH_COMMAND of a mapped
       channel, accepted or refused, whatever PSTRB
     - 1
   * - Every other access, unmapped and unaligned ones included
     - 0

A read returns the configuration as written by every write that completed
before the read started. A gain word reaches CH_AGC_GAIN when it is written
before the setup clock of the read. A word written on the setup or the wait
clock is returned by the next read. Configuration writes are refused while a
channel is not idle or lost, and a start, a handoff jump or an acquisition
command reads only the configuration of a channel in a run, so these never
meet a write of the same channel. A START_AT or START_ACQ checks the
configuration as written before the command started, and it is the
configuration the start loads. An automatic re-acquisition (section 11.5)
checks and loads the configuration written before it is decided, and it is
decided only on clocks without a write access in progress.

INTERVAL_N is taken per run in the same way. A START_AT or START_ACQ takes
the value written before the command and an automatic re-acquisition the
value written before it is decided. The run keeps that value through its
retries and its handoff. A write of INTERVAL_N of any value, 0 included, is
stored, never affects a running channel and reaches only runs started after
it.

Status registers return the block's state on the setup clock of the read.
CH_SAMPLE_INDEX does not yet count the samples in the input pipeline, at most
3 clocks' worth. A state
change decided from a segment shows in CH_STATUS once the segment's result
has reached glj_ctrl, within 1,024 of the channel's samples. LOCK_COUNT shows
the last lock report of the current or last run and is zero after a start
until the first report. A channel in acquire makes no lock reports.

9.3 Valid configuration
-----------------------

A start is refused with PSLVERR when DEGREE is outside 2 to 25, PERIOD is
outside 2 to 2^25 - 1, CH_SPACING is outside 2 to 32, either seed is zero or
has a bit at or above DEGREE, either polynomial has a bit at or above DEGREE,
the start chip is at or above PERIOD, or INTERVAL_N is outside 1 to 150.
START_ACQ is also refused when CH_ACQ_WINDOW is outside 1 to
min(4,096, PERIOD). The start chip is then the window offset W0.

9.4 Interrupt causes
--------------------

IRQ_STATUS bits are: start refused [0], lock lost [1], record dropped [2],
gain word late [3], saturation [4], acquisition done [5], acquisition failed
[6], capture aborted [7]. A cause sets its IRQ_RAW bit when the event
happens. IRQ_STATUS reads IRQ_RAW masked by IRQ_ENABLE. Writing one to an
IRQ_STATUS bit clears the cause whether it is enabled or not; an event in the
same cycle as the clear leaves it set. ``o_irq`` is high while any bit of IRQ_STATUS and IRQ_ENABLE is set.

The saturation cause is raised by an AGC block whose saturated component
count exceeds AGC_SAT_LIMIT (a fast-attack block) and by a loop block whose
J is clamped (section 8.1).

The acquisition causes are raised by results of the channel's current run.
Acquisition done is raised by a detection, capture aborted by every aborted
capture, and acquisition failed when an attempt without a detection leaves no
retry (section 11.5).

10. Records
===========

Records leave ``m_axis_rec`` as one or more 128-bit words, with TLAST on the
last. The type is in bits [127:124] of the first word. A channel's records
are in event order. A record that does not fit in the record FIFO is dropped
whole, REC_DROPPED counts it and the record-dropped cause is raised.

While TREADY of ``m_axis_rec`` is held high, the first word of a record is
presented within a bound counted from the event that completes it, with every
channel running and even with the record FIFO full at that event. The bound is
600 clocks from the sample n_c that evaluates the last chip of the interval
for a track record, 410 clocks from the sample n_c for a track or lock-lost
event, and 140 clocks for a started, start-refused or stopped event, counted
from the start sample, the sample that refuses the start (section 5.3) or the
APB clock of the STOP. No bound is given for an acquisition record, because
its search can wait behind the searches of other channels (section 11.1).

.. list-table:: Track record, word 0
   :header-rows: 1

   * - Bits
     - Field
   * - [127:124]
     - Type, 1
   * - [123:119]
     - Channel
   * - [118:115]
     - Generation
   * - [111:96]
     - Interval number since track entry
   * - [95:88]
     - N, segments in the interval
   * - [82]
     - Saturation in the interval
   * - [81]
     - Code lock (lock count above zero at the interval's end)
   * - [80]
     - FLL lock flag
   * - [79:64]
     - Mean prompt magnitude
   * - [63:32]
     - S_ref, the sample index the code phase refers to

.. list-table:: Track record, word 1
   :header-rows: 1

   * - Bits
     - Field
   * - [127:88]
     - Frequency, signed, 2^-40 cycle per sample
   * - [87:47]
     - Code phase phi_rec, 25.16 chips

.. list-table:: Event record, one word
   :header-rows: 1

   * - Bits
     - Field
   * - [127:124]
     - Type, 2
   * - [123:119]
     - Channel
   * - [118:115]
     - Generation
   * - [111:108]
     - Event: started 1, start refused 2, track 3, lock lost 4, stopped 5
   * - [96]
     - Run clamp: a loop term of the run was clamped (lock-lost and stopped
       events only)
   * - [95:64]
     - Sample index of the event: the start index, the sample n_c
       (section 6.2) that evaluates the last chip of the deciding segment, or
       CH_SAMPLE_INDEX on the clock of a STOP
   * - [63:48]
     - Segment number of the deciding segment

Reserved bits are zero. Event records carry the generation of the run they
report on: a lock-lost or stopped event carries the generation of the run
that ended, not the new one. The segment field is zero for started, refused
and stopped events. Only the interval that ends on the segment that takes the
channel to lost produces no track record, because its result arrives after
the lock decision and carries the old generation.

The saturation bit of a track record is set when, in a segment of the
interval, a chip value V (section 6.1), a derotated component (section 6.3) or
a component of a correlation sum (section 6.4) was saturated, when a segment
of the interval is marked by a clamped loop term, and when the interval's own
F_N was limited (section 7.4) or its residual quotient was limited (section
7.5). With 16-bit samples V, the derotated components and the sums are never
saturated. The loop terms are the DLL integrator I and rate r (section 7.3)
and the FLL drift R and correction C (section 7.4). An update that clamps one
of them marks the segment from whose first chip it takes effect: segment j + 2
for an update from segment j, the first segment of interval k + 2 for a track
FLL update from interval k. A term that lands exactly on its limit is not
clamped. A mark made in pull-in is kept on every later segment of pull-in
and on the first segment of track, so the run's first track record carries
it.

The run-clamp bit of a lock-lost or stopped event is set when an update of
the run that ended clamped I, r, R or C and was applied before the event was
decided, whether or not a track record carried its mark. An update is
applied on the last chip before the segment it marks. The update from
segment j - 1 is therefore applied before the report of segment j reaches
the lock decision, and a lock-lost event covers every update made before its
deciding segment. A stopped event covers the updates applied before the clock of the
STOP. An update that a sample still in the block applies after the event
belongs to results dropped by their generation (section 5.4). The bit is
zero in the other events.

The code phase has a resolution of 2^-16 chip, and rho is computed to within
2^-10 chip of its formula. The record's phi_rec lies within 2^-10 + 2^-16
chip of the formula of section 7.5, with the middle-chip times t_j kept to
2^-16 sample (section 6.2). Beyond rho's 2^-10 chip the bound covers three
roundings. t_bar is truncated to 2^-24 sample, (t_bar - S_ref)/2 in the
offset 256 ((N-1)/2 - m) - (t_bar - S_ref)/2 is truncated to 2^-24 chip, and
the sum of that offset and -rho is rounded half up to 2^-16 chip before c_m
is added.

The started event of an acquisition carries the index S_A of the channel's
first sample in acquire, and the started event of a handoff carries the
handoff index S (section 11).

Every result of an acquisition attempt produces an acquisition record of
three words. Its fields are listed in the following tables.

.. list-table:: Acquisition record, word 0
   :header-rows: 1

   * - Bits
     - Field
   * - [127:124]
     - Type, 3
   * - [123:119]
     - Channel
   * - [118:115]
     - Generation
   * - [114]
     - Detected
   * - [113]
     - Capture aborted
   * - [112]
     - Gain change, a gain word of the channel was taken during the capture
   * - [111:108]
     - Attempt, 0 for the first
   * - [107:64]
     - Noise sum, the sum of all cell energies of the window
   * - [63:32]
     - S0, index of the first captured sample
   * - [25:0]
     - h0 = (S0 - S_A) mod 2P, half-chips

.. list-table:: Acquisition record, word 1
   :header-rows: 1

   * - Bits
     - Field
   * - [127:96]
     - Energy of peak 0, the largest
   * - [95:64]
     - Energy of peak 1
   * - [63:32]
     - Energy of peak 2
   * - [31:0]
     - Energy of peak 3

.. list-table:: Acquisition record, word 2
   :header-rows: 1

   * - Bits
     - Field
   * - [127:112]
     - Cells in the noise sum
   * - [107:81]
     - Position of peak 0, quarter-chips modulo 4P
   * - [80:54]
     - Position of peak 1
   * - [53:27]
     - Position of peak 2
   * - [26:0]
     - Position of peak 3

An aborted capture reports the S0 of the first sample it took and
h0 = (S0 - S_A) mod 2P, with zero energies, positions, noise sum and cells.
S0 and h0 are zero when the aborted capture took no sample. Unused peak
entries are zero.

11. Acquisition
===============

Blind acquisition belongs to builds with ACQ_EN = 1. It finds the code phase
of a channel whose timing is unknown and then starts the channel in pull-in
at that phase.

11.1 Start and queue
--------------------

START_ACQ starts the channel at its next sample, with index S_A, with local
code phase 0 and the loops frozen, so the local code advances exactly half a
chip per sample. The start produces a started event with index S_A, and the
channel joins the acquisition queue. Channels are searched one at a time, in
the order in which their acquisitions started, and a retry joins the tail of
the queue. The queue holds each channel at most once and never overflows.

A capture begins when its channel reaches the head of the queue, so S0
depends on the searches of other channels. Everything from S0 on depends on
the channel alone.

11.2 Capture
------------

For the channel at the head of the queue the capture takes the next 8,192
samples after derotation by the channel's NCO (section 6.3), with the first
sample's index S0 and local half-chip phase h0 = (S0 - S_A) mod 2P. Each
component x is quantised to 4 bits as

   q = min(7, max(-8, floor(x / 2^s + 1/2))).

The shift s is derived from AGC_SETPOINT, so that the step 2^s lies between a
quarter and a half of the noise deviation sigma per component that the
setpoint implies for a noise-dominated input. With
log2(sigma) = AGC_SETPOINT / (1280 log10 2) - 1/2,

   s = min(15, max(0, floor(log2(sigma)) - 1)),

which is the largest k from 1 to 15 with
AGC_SETPOINT >= ceil(385.318 (k + 1.5)), or 0 if there is none. The reset
setpoint 4818 gives s = 11. The shift, ACQ_THRESHOLD and ACQ_TIMEOUT are
taken when the channel's search command is formed. That is when the search
of the channel ahead of it in the queue begins, or at once when the channel
reaches the head of the queue with no command waiting. The moment lies
between the channel's entry to the queue and the start of its capture.

Samples reach the capture exactly 29 clocks after their transfer on
s_axis_sample, and the capture takes those that arrive after the clock on
which it begins. It is aborted when ACQ_TIMEOUT consecutive clocks pass
without a transfer of the channel on s_axis_sample, counted from the clock on
which the capture begins, so every sample transferred before the limit is
reached is still captured. A value of zero disables the limit.

11.3 Search and decision
------------------------

A window of W chips (1 to min(4,096, P)) from offset W0 = CH_START_CHIP is
searched in batches of 256 half-chip hypotheses with 256-chip coherent and
16-fold noncoherent integration. W0 counts chips of the local code, which
has phase 0 at S_A. Hypothesis j (0 to 2W - 1) is the half-chip
H_j = (2 W0 + h0 + j) mod 2P, and batch b holds hypotheses 256 b to
256 b + 255. In dwell k (0 to 15) the correlator of hypothesis j multiplies
capture sample m, for m = 512 k to 512 k + 511, by the conjugate of chip
floor((H_j + m) / 2) mod P of the code and sums the products to Z_{j,k}. The
cell energy X_j of hypothesis j and the straddle energy Y_j of hypotheses j
and j + 1 are::

   X_j = sum_k |Z_{j,k}|^2
   Y_j = sum_k floor(19 |Z_{j,k} + Z_{j+1,k}|^2 / 64)

Y_j is formed only when j + 1 is in the window and in the same batch, so the
window has 4W - ceil(2W / 256) cells. Because neighbouring correlators share
about 0.69 of their noise, a straddle has about 3.4 times the noise power of
an ordinary cell, which the weight 19/64 offsets. Every cell of the window is
added to noise_sum, which saturates at 2^44 - 1, and counted in cells.

Because the replica holds each chip for two samples, cell X_j matches best a
pilot whose code phase at S0 is H_j/2 - 1/4 chip. Its position is therefore
2 H_j - 1 quarter-chips and that of Y_j is 2 H_j, both modulo 4P. Peak
positions are absolute code phases at S0 in quarter-chips modulo 4P. Two
positions are near when their distance modulo 4P is below 4 quarter-chips.

For each j in increasing order, the larger of X_j and Y_j (X_j on a tie or
without Y_j) is offered to the peak list by the rules below.

1. The list holds up to four peaks sorted by energy, largest first. An entry
   is placed behind every entry of equal or larger energy.
2. A cell near one or more listed peaks is compared with the highest-ranked
   of them. It replaces that peak if its energy is larger and is dropped
   otherwise.
3. A cell near no listed peak enters the list while fewer than four peaks are
   held, and otherwise replaces the fourth peak if its energy is larger.

The channel is detected when the largest energy E_0 is non-zero and

   E_0 · cells >= (ACQ_THRESHOLD / 4096) · noise_sum.

A noise-only cell energy divided by its mean follows a gamma distribution of
shape 16 and scale 1/16. The reset threshold 0x2940 (2.578) is its upper
quantile at 0.01 / 4,088, which puts the false-alarm probability near 1% per
search over the 4,088 cells of a 1,024-chip window.

11.4 Handoff
------------

A detection hands the channel off to pull-in at a fixed distance from the
capture,

   L_H(W) = 8,192 + ceil(2W / 256) · 8,704 + 512 samples,

which covers the capture, the longest search of W chips and the handoff jump
at one sample per clock. Because L_H depends on W alone, the handoff never
depends on the traffic of other channels. With p_0 the position of peak 0,

   S = (S0 + L_H(W)) mod 2^32
   q = (p_0 + 2 L_H(W)) mod 4P
   phi_S = q / 4 chips.

The channel enters starting with its generation unchanged and is started as
by START_AT at S and phi_S (section 5.3). The handoff jump goes ahead of
queued START_AT jumps. The sample with index S starts the channel in pull-in
and produces a started event with index S. The AGC of the channel runs on
through the handoff. A refused handoff leaves the channel idle with a
start-refused event, as a refused START_AT does.

11.5 Retry, loss and re-acquisition
-----------------------------------

An attempt that is not detected, or whose capture was aborted, is retried
with the same S_A while fewer than ACQ_RETRIES retries have been made. After
the last permitted attempt the channel enters lost and raises acquisition
failed. The record of that attempt is the last record of the run.

A channel that enters lost for any reason while AUTO_REACQUIRE is set
re-enters acquire as if START_ACQ had been written, provided its
configuration and window are still valid (section 9.3). Otherwise it stays
lost. The loss and the new acquisition each increase the generation.

STOP cancels the channel's queue entry, capture, search or handoff. Results
of the stopped run are dropped.

12. Where requests meet
=======================

.. list-table:: Outcomes of simultaneous requests
   :header-rows: 1

   * - Case
     - Outcome
   * - Arm and a sample of the same channel on one clock
     - The sample does not see the arm; later samples do (section 5.3)
   * - STOP and an in-flight jump, start, segment or record of the channel
     - STOP wins. Stale results are dropped by generation.
   * - Acquisition result and STOP of the channel on one clock
     - STOP wins and the result is dropped
   * - APB configuration write and a running channel
     - Refused with PSLVERR
   * - IRQ_STATUS clear and a new event of the same cause
     - The bit stays set
   * - Two channels' records ready on one clock
     - Order is free across channels; each channel's records stay in order
   * - Gain words of several channels pending
     - Presented round robin from the channel after the last one presented,
       one word per channel pending (section 8.2)
   * - A gain word and a newer word of the same channel
     - The newer one replaces the pending word if that has not been presented
