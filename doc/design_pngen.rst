..
   ==========================================================================
   design_pngen.rst
   Code bank and LFSR jump engine
   ==========================================================================

###################################
glj_pngen and glj_jump design
###################################

The code bank ``glj_pngen`` holds the I and Q code LFSRs of every channel and
steps them once per chip inside the ``glj_track`` pipeline. The jump engine
``glj_jump`` computes the LFSR states of any chip for ``glj_ctrl`` when a
channel is started at a given code phase. Both follow the code definition of
the interface specification, section 4.1.

1. Code bank
============

1.1 Operation
-------------

Each channel's context holds the I state, the Q state and the code index of
the next chip. It is kept in a ``glj_ram_1r1w`` of 32 rows of 75 bits, which
maps to two ``fakeregfile_32x46`` tiles with ``GLJ_MACROS``. The
context and the channel's code configuration (section 1.3) are read on the
clock a sample enters, and the updated context is written back two clocks
later. A sample of the same channel at distance 1 or 2 takes the context from
the write-back register or the register behind it instead of the RAM.

A start sample loads ``CFG_START_LFSR_I``, ``CFG_START_LFSR_Q`` and
``CFG_START_CHIP``. A chip sample of an active channel outputs the top state
bits and the index, then steps both LFSRs and the index. When the index was
P - 1 the seeds and index 0 are loaded instead. Samples without a chip, and
every sample of an inactive channel, leave the context unchanged and write
nothing.

States, seeds and polynomials are held shifted up by 25 - d bits. The chip
bit is then always bit 24, and a step is a shift and a conditional XOR with
no degree mask. The alignment shift is applied to the configuration row on
the clock after the read, beside the forwarding multiplexer and outside the
recurrence.

1.2 Ports
---------

The ports are listed in the following table. The outputs follow the inputs
by ``PNGEN_LATENCY`` clocks, which is defined in ``glj_pngen_pkg``.

.. list-table:: Ports of glj_pngen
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
     - Configuration broadcast
   * - ``i_valid``
     - in
     - 1
     - Sample present
   * - ``i_ch``
     - in
     - 5
     - Channel
   * - ``i_start``
     - in
     - 1
     - Start sample, loads the start states
   * - ``i_active``
     - in
     - 1
     - Channel running
   * - ``i_chip``
     - in
     - 1
     - The sample evaluates a chip
   * - ``o_valid``
     - out
     - 1
     - Chip bits valid, one per chip sample of an active channel
   * - ``o_code_i``, ``o_code_q``
     - out
     - 1
     - Chip bits b of the current chip
   * - ``o_chip_index``
     - out
     - 25
     - Code index of the current chip

1.3 Configuration table
-----------------------

The unit keeps its own copy of the code configuration in one table, a
``glj_ram_1r1w`` of one row per channel that maps to five ``fakeregfile_32x46``
tiles with ``GLJ_MACROS``. Every ``i_cfg_wr`` write of a field below is a
masked write of that field alone, and bits above a field's width are
ignored. The period and the degree are stored in the form the step uses. The
fields are listed in the following table, in ``glj_pngen_cfg_t``.

.. list-table:: Configuration table of glj_pngen
   :header-rows: 1

   * - Row field
     - Bits
     - Written from
     - Stored value
   * - ``poly_i``, ``poly_q``
     - 25
     - ``CFG_POLY_I``, ``CFG_POLY_Q``
     - Feedback polynomials
   * - ``seed_i``, ``seed_q``
     - 25
     - ``CFG_SEED_I``, ``CFG_SEED_Q``
     - States of chip 0, loaded after chip P - 1
   * - ``start_i``, ``start_q``
     - 25
     - ``CFG_START_LFSR_I``, ``CFG_START_LFSR_Q``
     - States of the first chip c_1
   * - ``start_chip``
     - 25
     - ``CFG_START_CHIP``
     - Index of the first chip c_1
   * - ``last_chip``
     - 25
     - ``CFG_PERIOD``
     - P - 1, modulo 2^25
   * - ``shift``
     - 5
     - ``CFG_DEGREE``
     - Alignment shift 25 - d, modulo 32

The row is 205 bits. The table has one writer, the configuration bus, and one
reader, the sample on the clock it enters. A write is seen by a read on the
next clock and not by a read on the same clock, which is what the flop copy
it replaces did, so the table needs no forwarding. No field is reset. The
start sequence of ``glj_ctrl`` writes every field of the channel before it
arms a start, and a channel only writes its context and outputs chips after
a start, so a row never written since power-up cannot reach an output. An
assertion compares every row that a start or a chip uses with a reference
copy written field by field.

1.4 Pipeline
------------

The stages are listed in the following table, counted from the clock on which
the sample is at the input.

.. list-table:: Stages of glj_pngen
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Context and configuration read, forwarding select
   * - 1
     - Forwarding multiplexer, alignment shift, chip bits, LFSR step or
       reload (the recurrence)
   * - 2
     - Write-back, outputs

2. Jump engine
==============

2.1 Operation
-------------

The engine computes s_k = seed x^k mod g(x) for I and Q side by side, for any
k below 2^25. It takes one request at a time and holds ``o_req_ready`` low
while it works. A request waits with ``i_req_valid`` high until it is taken.
The response is valid for one clock and carries the request's channel and
generation.

The work is done in four phases:

1. Table. Row m of a table of 50 rows holds x^m mod g. Rows below d are unit
   vectors and are written on the clock the request is taken. Rows d to
   2d - 1 are built one per clock, each the previous row times x mod g,
   starting from x^d mod g = POLY.
2. Power. Starting from 1, each of 25 clocks squares the value, multiplies by
   x when the next exponent bit is set and reduces. Squaring places bit i at
   position 2i, or 2i + 1 with the multiply, so the reduced result is the XOR
   of rows 2i or 2i + 1 for every set bit i.
3. Product. The carry-less product of the seed and the power, up to 49 bits,
   is formed as an XOR of shifted copies of the power.
4. Reduce. The product is reduced as the XOR of the rows selected by its
   bits.

Every XOR of rows is a balanced tree (``glj_xor_tree``), because synthesis
runs without logic restructuring and a written chain would stay as deep as
the row count. The power step is one AND, one 2:1 multiplexer and five XOR
levels.

The table holds every power from x^0 up, each at its own exponent, instead of
only x^d to x^(2d-1). A squared value then selects rows by its bit positions
directly, and the one-clock step needs no shift by the programmable degree.
The cost is 25 more rows per code, 2,500 table flops in all.

2.2 Latency
-----------

A jump takes d + 28 clocks from the clock the request is taken to the clock
on which ``o_rsp_valid`` is high: one to take it, d for the table, 25 for the
power, one for the product and one for the reduction. The latencies measured
by ``make test-jump`` are listed below. An assertion checks every jump against the 64-clock limit.

.. list-table:: Jump latency
   :header-rows: 1

   * - Degree
     - Chips
     - Clocks
   * - 2
     - 0, 1, P - 1, 2^25 - 2
     - 30
   * - 25
     - 0, 1, P - 1, 2^25 - 2, 2^25 - 1
     - 53

2.3 Ports
---------

The ports are listed in the following table.

.. list-table:: Ports of glj_jump
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - Clock and synchronous reset
   * - ``i_req_valid``
     - in
     - 1
     - Request present
   * - ``o_req_ready``
     - out
     - 1
     - Engine idle, the request is taken on this clock
   * - ``i_req``
     - in
     - ``glj_jump_req_t``
     - Channel, generation, degree, polynomials, seeds and chip k
   * - ``o_rsp_valid``
     - out
     - 1
     - Response valid for one clock
   * - ``o_rsp``
     - out
     - ``glj_jump_rsp_t``
     - Channel, generation and the two states
   * - ``o_busy``
     - out
     - 1
     - A jump is in progress

3. Implementation
=================

The synthesis results at the slow corner after floorplan are listed in the
following table. They come from the ACQ_EN = 0, FLL_EN = 0 build at
2,604 ps (``make synth-acq0_fll0``), and neither unit has a build parameter.
The slack is the worst of the paths into and out of the unit. ``glj_pngen``
is not reported apart from ``glj_track``, which contains it.

.. list-table:: Synthesis results
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst setup slack (ps)
   * - ``glj_jump``
     - 27,919
     - 2,961
     - 0
     - 1,975
   * - ``glj_track`` with ``glj_pngen``
     - 10,440
     - 2,170
     - 12
     - 1,616

4. Verification
===============

The tests in ``dv/unit/pngen`` are listed in the following table. Both
compare with a bit-serial model in ``glj_pngen_tb_pkg``, which steps the
Galois register one bit at a time and forms seed x^k mod g by square and
multiply with a bit-serial modular product. The model checks itself against
plain stepping for k up to 3,000.

.. list-table:: Code bank tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``pngen``
     - Chip bits and index of every chip for 32 channels under random
       traffic, with runs of one channel at distance 1, 2 and 3, idle clocks,
       inactive samples and configuration writes to other channels. Degrees
       2 to 25, random polynomials and seeds, periods 2, 3 and 127, short
       and truncated long periods, periods longer than the sequence, and
       starts near P - 1 so that the code wraps inside a run
   * - ``jump``
     - Chips 0, 1, P - 1 and 2^25 - 2 for degrees 2 and 25 with the latency
       printed, x^(2^25 - 1) = 1 for a primitive polynomial, 400 random
       jumps, a request held while the engine is busy, channel and
       generation returned
