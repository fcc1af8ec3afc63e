..
   ==========================================================================
   design_track.rst
   Early, prompt and late correlators
   ==========================================================================

###################################
glj_track design
###################################

``glj_track`` despreads the derotated early, prompt and late values of every
chip with the channel's pilot chip and sums them over each 256-chip segment.
At the segment's last chip it emits one ``glj_seg_result_t`` to ``glj_freq``.
The code bank ``glj_pngen`` is instantiated inside it and supplies the chip
bits and the code index (see the glj_pngen and glj_jump design).

1. Operation
============

1.1 Despreading
---------------

Each of E', P' and L' is multiplied by conj(c) with c = a_I + j a_Q and
a = 1 - 2b. With the sum s = x_I + x_Q and the difference d = x_I - x_Q of a
value, the product is one of four terms, listed in the following table. No
multiplier is used.

.. list-table:: Despread term
   :header-rows: 1

   * - b_I
     - b_Q
     - Real part
     - Imaginary part
   * - 0
     - 0
     - s
     - -d
   * - 0
     - 1
     - d
     - s
   * - 1
     - 0
     - -d
     - -s
   * - 1
     - 1
     - -s
     - d

The terms are 20 bits wide, because a sum of two full-scale 18-bit values of
either sign reaches 2^18.

1.2 Context and accumulation
----------------------------

The context of a channel is held in a ``glj_ram_1r1w`` of 32 rows of 194
bits, listed in the following table. With ``GLJ_MACROS`` it maps to five
``fakeregfile_32x46`` tiles.

.. list-table:: Channel context
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``early``, ``prompt``, ``late``
     - 3 x 2 x 28
     - Running sums of the segment, I and Q
   * - ``mid_chip``
     - 25
     - Code index of the segment's middle chip
   * - ``sat``
     - 1
     - A chip or a sum of the segment saturated

A start sample clears the sums and the flag. A chip of an active channel adds
its three terms with saturation, latches the code index on ``seg_mid`` and,
on ``seg_last``, emits the result and clears the sums and the flag. Samples
without a chip and samples of inactive or acquiring channels write nothing.

The context is read one clock ahead of the accumulate stage and written back
one clock after it. A chip of the same channel at distance 1 or 2 takes the
context from the write-back register or the register behind it, and the
multiplexer select is registered, so the recurrence is the multiplexer, a
29-bit add and the saturation select.

A sum saturates at -2^27 and 2^27 - 1 instead of wrapping, and sets the flag.
With 18-bit values and 256 chips a sum stays within 2^26, so saturation is
not reached in operation. It is kept for safety and is tested with longer
segments.

1.3 Pipeline
------------

The stages are listed in the following table, counted from the clock on which
the sample is at ``i_nco``. The result leaves ``TRACK_LATENCY`` = 4 clocks
after the last chip, which is defined in ``glj_track_pkg`` from
``PNGEN_LATENCY``.

.. list-table:: Stages of glj_track
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Sample to the code bank
   * - 1
     - Input register, sum and difference of I and Q of each value
   * - 2
     - Chip bits from the code bank, term selection, context read,
       forwarding select
   * - 3
     - Forwarding multiplexer, saturating accumulation, middle-chip latch
   * - 4
     - Write-back, segment result

1.4 Implementation
------------------

With ``GLJ_MACROS`` the unit takes 12 ``fakeregfile_32x46`` tiles: five for
its context and seven in the code bank (two for the code context and five for
the configuration table). In the ACQ_EN = 0, FLL_EN = 0 build synthesized at
the slow corner (``make synth-acq0_fll0``), ``glj_track`` is 10,440
cells, of which 2,170 are flops, after floorplan, with at least 1,616 ps of setup slack on paths into and out
of the unit at 2,604 ps. The unit has no build parameter, so the default
build holds the same logic.

2. Ports
========

The ports are listed in the following table.

.. list-table:: Ports of glj_track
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
     - Configuration broadcast, used by the code bank
   * - ``i_nco``
     - in
     - ``glj_nco_out_t``
     - Derotated chip stream with its sideband
   * - ``o_seg_valid``
     - out
     - 1
     - Segment result valid for one clock
   * - ``o_seg``
     - out
     - ``glj_seg_result_t``
     - Segment result

3. Segment result
=================

The result fields are taken as listed in the following table.

.. list-table:: Segment result fields
   :header-rows: 1

   * - Field
     - Source
   * - ``ch``, ``gen``
     - Sideband of the last chip
   * - ``loop_mode``, ``seg_unit``, ``interval_unit``, ``seg_in_interval``,
       ``interval_last``
     - Chip fields of the last chip
   * - ``last_index``
     - ``sb.index`` of the sample that evaluated the last chip
   * - ``mid_time``
     - ``chip.seg_time`` of the last chip
   * - ``mid_chip``
     - Code index latched on the middle chip
   * - ``sat``
     - ``chip.sat`` of any chip of the segment, or a saturated sum
   * - ``early``, ``prompt``, ``late``
     - Sums over the segment, including the last chip

4. Verification
===============

The tests in ``dv/unit/track`` are listed in the following table. The
testbench drives ``i_nco`` directly with random chip streams and compares
with a model that draws the chip bits from the bit-serial code model and
sums x conj(c) with complex arithmetic.

.. list-table:: Correlator tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``track``
     - Every segment result field by field for 32 channels, with runs of one
       channel at distance 1, 2 and 3, full-scale and random values, chips
       with ``sat`` set, stops inside a segment and restarts, and segments of
       600 to 2,000 chips of full-scale values aligned with the code so that
       the sums saturate. After every write the channel's RAM row must equal
       the model, and a row of any other channel must not change
   * - ``track_macros``
     - The same with ``GLJ_MACROS``, the context in register-file tiles, and
       without the RAM row checks
