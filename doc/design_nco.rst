..
   ==========================================================================
   design_nco.rst
   Per-channel NCO and derotation
   ==========================================================================

###################################
glj_nco design
###################################

``glj_nco`` keeps the carrier phase of every channel and derotates the early,
prompt and late values of each chip by the phase of the sample that evaluates
it (interface section 6.3). In acquire it derotates every input sample for
the acquisition capture instead. The unit sits between ``glj_interp`` and
``glj_track`` and has a fixed latency of 10 clocks.

1. Operation
============

1.1 Phase accumulator
---------------------

The phase theta of a channel is 32 bits in units of 2^-32 cycle and is held
in a ``glj_ram_1r1w`` of one row per channel. It is read on the clock on which
the sample is at ``i_interp`` and updated one clock later. The phase used for
the sample is the stored value, or zero on the start sample (``sb.start``).
After the sample the phase advances by

   f_n = CH_NCO_FREQ + fll_corr,

where ``fll_corr`` travels with the sample from ``glj_interp``. The frequency
word arrives from its table on the update clock, so the update is one
three-input 32-bit add (a carry-save stage and one adder) behind the
forwarding multiplexer. Samples of an inactive channel (``sb.active`` low)
neither use nor write the phase.

The new phase is written back one clock after the update. A sample of the same
channel at distance 1 takes its phase from the write-back register and one at
distance 2 from the register behind it, because the RAM returns the old value
on the clock of a write. Both selects are decided on the read clock and
registered.

``CH_NCO_FREQ`` is kept as a pipeline copy in the frequency table, written
by ``i_cfg_wr`` with field ``CFG_NCO_FREQ``. A write is seen by every sample
that reaches ``i_interp`` on a later clock, so the table needs no forwarding.
Its content is unknown after reset. A flag per channel (``freq_written_r``)
is cleared in reset and set by a write, and a row that has not been written
reads as zero, the reset value of the register.

1.2 Tables
----------

Both tables are ``glj_ram_1r1w`` of one row per channel and take one
fakeregfile_32x46 tile each with ``GLJ_MACROS`` and 32 channels. They are
listed below.

.. list-table:: Tables of glj_nco
   :header-rows: 1

   * - Table
     - Writer
     - Read
     - Bits
     - Forwarding
     - After reset
   * - Phase (``u_phase_ram``)
     - Write-back, clock 2
     - Clock 0, every sample, used at clock 1
     - 32
     - Distance 1 from ``write_phase_r``, distance 2 from
       ``retire_phase_r``
     - The start sample uses zero and writes the row
   * - Frequency (``u_freq_ram``)
     - ``i_cfg_wr``
     - Clock 0, every sample, used at clock 1
     - 32
     - None
     - ``freq_written_r``

The assertion ``a_freq_read`` compares every frequency in use with a
simulation-only shadow copy in flops.

1.3 Cosine and sine
-------------------

The phase is rounded to 20 bits, which gives a 2-bit quadrant, an 8-bit table
interval and a 10-bit position x within the interval. Odd quadrants read the
quarter wave backwards (2^18 minus the offset within the quadrant), and the
upper two quadrants negate the result. The cosine uses the quadrant plus one,
so both values come from the same table.

The table holds 257 points T[k] = round(2^17 sin(pi k / 512)) and the chord
slopes S[k] = round(2^23 (sin(pi (k+1) / 512) - sin(pi k / 512))). A value is

   v = T[k] + round(S[k] x / 2^16),

so each interval meets both of its end points and the largest value is
exactly 2^17. The product S[k] x goes through a 16 x 10 ``glj_mult``. The
result is a signed 19-bit value in units of 2^-17. The table module
``glj_sincos_table`` is written by ``scripts/gen_sincos.py``, which also
checks that no interpolated value passes full scale.

1.4 Derotation
--------------

Each of the three lanes (early, prompt, late) forms

   I' = (I cos + Q sin + 2^16) >> 17,
   Q' = (Q cos - I sin + 2^16) >> 17,

with four 18 x 19 ``glj_mult`` per lane, which is x e^{-j 2 pi theta} rounded
half up. A result outside the 18-bit range is saturated and sets ``chip.sat``
when the sample carries a chip. The other chip fields and the sideband pass
unchanged.

A chip never occurs in acquire, so on an acquire sample (``sb.acq``) the early
lane takes the input sample instead, sign-extended to 18 bits. Its result is
``o_nco.acq_sample`` in input LSB units, which cannot saturate.

1.5 Pipeline
------------

The stages are listed in the following table, counted from the clock on which
the sample is at ``i_interp``.

.. list-table:: Stages of glj_nco
   :header-rows: 1

   * - Clock
     - Work
   * - 0
     - Phase and frequency reads, forwarding selects, acquire sample into
       the early lane
   * - 1
     - Forwarding multiplexer, phase plus frequency plus correction
   * - 2
     - Write-back, phase rounding and quadrant fold
   * - 3
     - Table lookup, slope multiply operands
   * - 4
     - Slope product
   * - 5
     - Base plus correction, sign
   * - 6, 7
     - Derotation products
   * - 8
     - Real and imaginary sums with rounding bias
   * - 9
     - Shift, saturation, output register
   * - 10
     - ``o_nco`` valid

1.6 Accuracy
------------

The phasor error \|(cos + j sin) - 2^17 e^{j 2 pi theta}\| is below 2 LSB of
2^17 for every phase. A derotated component therefore differs from the exact
value by at most 0.5 + 2 \|x\| / 2^17 LSB, where \|x\| is the magnitude of the
input value. The largest error seen in the phase test was 2.27 LSB on
full-scale input.

The spurious-free dynamic range of the phasor was measured for 22 frequency
words over 8,192 samples each (``make test-nco_sfdr``). The results are listed in the following table.
The worst word gives 109.1 dBc against the 90 dBc requirement.

.. list-table:: Measured SFDR of the phasor
   :header-rows: 1

   * - Frequency words
     - SFDR (dBc)
     - Largest phasor error (LSB)
   * - 0x00000001, 0xFFFFFFFF, 0x3FFFFFFF, 0x40000001, 0x7FFFFFFF,
       0x80000001
     - 122.5
     - 0.82
   * - 0x00000800
     - 110.5
     - 1.56
   * - 0x00001000
     - 109.1
     - 1.61
   * - 0x55555555, 0xAAAAAAAB
     - 111.3
     - 0.63
   * - 0x0FEDCBA9, 0x12345679
     - 116.5 to 117.1
     - 1.65
   * - 0x00010001, 0x0000ABCD, 0x00123457, 0x00F00F0F, 0x3A5C1E97,
       0x6789ABCD, 0x9E3779B9, 0xDEADBEEF
     - 118.1 to 120.9
     - 1.70 to 1.87
   * - 0x00280000, 0x1F380000 (on FFT bins)
     - 119.6 to 119.7
     - 1.63

The measurement fits the ideal tone to the output by least squares, removes
it, and takes the largest bin of the flat-top windowed residual against the
fitted carrier. A tone that does not fall on a bin therefore cannot hide a
spur under its own window leakage.

1.7 Implementation
------------------

With ``GLJ_MACROS`` the phase and frequency tables take one
fakeregfile_32x46 tile each. In the ACQ_EN = 0, FLL_EN = 0 build synthesized
at the slow corner (``make synth-acq0_fll0``), ``glj_nco`` is 40,336
cells, of which 3,598 are flops, and two macros after floorplan, with at least 1,287 ps of setup slack on
paths into and out of the unit at 2,604 ps. The unit has no build parameter,
so the default build holds the same logic.

2. Ports
========

The ports are listed in the following table.

.. list-table:: Ports of glj_nco
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - Clock and synchronous reset
   * - ``i_cfg_wr``
     - in
     - ``glj_cfg_wr_t``
     - Configuration broadcast, ``CFG_NCO_FREQ`` is used
   * - ``i_interp``
     - in
     - ``glj_interp_out_t``
     - Sample, sideband, FLL correction and chip from ``glj_interp``
   * - ``o_nco``
     - out
     - ``glj_nco_out_t``
     - Derotated chip or acquire sample with its sideband, 10 clocks later

3. Verification
===============

The unit tests are listed in the following table. Both run in ``make test``.

.. list-table:: Unit tests of glj_nco
   :header-rows: 1

   * - Test
     - Checks
   * - ``nco_phase``
     - 24 random trials of 4,000 clocks against a phase model written from
       interface section 6.3: random channel interleaving, same-channel runs
       (about 28,000, 5,700 and 2,500 samples at distance 1, 2 and 3),
       idle clocks, starts, stops, acquire samples, random ``fll_corr`` per
       sample, frequency writes to idle channels, full-scale values with
       saturation and the flag, pass-through of every other field, the
       latency, and reset in mid-traffic
   * - ``nco_sfdr``
     - ``glj_nco_sincos`` alone for the 22 words of section 1.6, FFT in the
       testbench, fails below 90 dBc or above 2 LSB of phasor error
