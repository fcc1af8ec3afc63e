..
   ==========================================================================
   software.rst
   Register header for software and its consistency test
   ==========================================================================

#############################
Gilleleje-PSK software header
#############################

Software reaches the block through the C99 header ``sw/glj_regs.h``. It holds
the register map of ``glj_top`` as macros: byte offsets from the block's APB
base address, field positions and masks, reset values, command bits, channel
state codes and interrupt causes. The header includes only ``<stdint.h>``,
contains no code other than macros, and compiles cleanly with
``-std=c99 -Wall -Wextra -Werror -pedantic -Wconversion``. Register behaviour
is specified in the interface specification, section 9.

1. Macro names
==============

Every name starts with ``GLJ_`` and is otherwise the name the register
package ``glj_reg_pkg`` uses, with the suffix ``_W`` written as ``_WIDTH``.
The macro forms are listed in the following table.

.. list-table:: Macro forms
   :header-rows: 1

   * - Form
     - Value
   * - ``GLJ_REG_<REGISTER>``
     - Offset of a global register, or of a channel register within its bank
   * - ``GLJ_REG_CH_BASE``, ``GLJ_REG_CH_STRIDE``
     - Offset of channel 0's bank (0x800) and distance between banks (0x40)
   * - ``GLJ_<FIELD>_LSB``, ``_WIDTH``, ``_MASK``
     - Lowest bit, width and in-place mask of a field
   * - ``GLJ_<FIELD>_BIT``, ``_MASK``
     - Position and mask of a command bit, a control bit, a status flag
       (CH_AGC_GAIN J saturated) or an interrupt cause
   * - ``GLJ_<REGISTER>_RESET``
     - Reset value of a configuration register that does not reset to zero,
       and of AGC_ENABLE
   * - ``GLJ_ID_VALUE``, ``GLJ_VERSION_VALUE``
     - Contents of ID and VERSION
   * - ``GLJ_<NAME>_MIN``, ``GLJ_<NAME>_MAX``
     - Limits of a valid configuration
   * - ``GLJ_STATE_<STATE>``
     - Channel state code in CH_STATUS
   * - ``GLJ_IRQ_<CAUSE>_BIT``
     - Interrupt cause in IRQ_STATUS, IRQ_ENABLE and IRQ_RAW

A field is named after its register, as in ``GLJ_LOCK_CFG_LOCK_TRACK``. Two
value fields are shared by several registers. ``GLJ_GAIN_VALUE`` covers
DLL_KP, DLL_KI, the four FLL gains, DISC_GAIN and LOCK_THRESHOLD, and
``GLJ_CH_CODE_WORD`` covers the polynomials, the seeds, CH_PERIOD and
CH_START_CHIP. Registers that use all 32 bits, such as CH_NCO_FREQ and
CH_START_INDEX, have no field macros. BUILD.ACQ_EN and BUILD.FLL_EN are
one-bit fields in the ``_LSB`` form. ``GLJ_IRQ_MASK`` covers every interrupt
cause and ``GLJ_CH_COMMAND_MASK`` every command bit.

2. Access
=========

A channel register is addressed with ``GLJ_CH_REG(ch, offset)``, which adds
the bank base and ``ch`` times the stride to the offset within the bank.
Fields are read and written with ``GLJ_FIELD_GET(field, word)`` and
``GLJ_FIELD_PREP(field, value)``, where the field is named without its
suffix. The example below uses the platform's own 32-bit accessors.

.. code-block:: c

   uint32_t lock_cfg = GLJ_FIELD_PREP(GLJ_LOCK_CFG_LOCK_MAX, 64u) |
                       GLJ_FIELD_PREP(GLJ_LOCK_CFG_LOCK_TRACK, 32u) |
                       GLJ_FIELD_PREP(GLJ_LOCK_CFG_PULLIN_LIMIT, 1024u);
   write32(base + GLJ_REG_LOCK_CFG, lock_cfg);

   write32(base + GLJ_CH_REG(ch, GLJ_REG_CH_COMMAND), GLJ_CH_COMMAND_START_AT_MASK);
   status = read32(base + GLJ_CH_REG(ch, GLJ_REG_CH_STATUS));
   tracking = GLJ_FIELD_GET(GLJ_CH_STATUS_STATE, status) == GLJ_STATE_TRACK;

A CH_COMMAND write must carry exactly one of ``GLJ_CH_COMMAND_START_AT_MASK``,
``GLJ_CH_COMMAND_START_ACQ_MASK`` and ``GLJ_CH_COMMAND_STOP_MASK``, because
any other value is refused with PSLVERR. An interrupt cause is cleared by
writing its ``_MASK`` to IRQ_STATUS.

3. Consistency test
===================

The unit test ``regs`` (``make test-regs``) keeps the header, the register
package and the register tables of the interface specification in step.
``scripts/regs_list.py`` reads the three sources before every run and writes
the check lists to ``build/test/regs/gen``. The header is compiled with gcc and
the flags given above into a DPI-C object that hands every object-like macro
to the testbench, so the values come from the compiler. The checks are listed
in the following table.

.. list-table:: Checks of the regs test
   :header-rows: 1

   * - Source
     - Check
   * - Every localparam and state of ``glj_reg_pkg``
     - A header macro of the same name exists and has the same value. Only the
       bus widths and the address decode parameters are exempt.
   * - Register tables, bank base and stride, state table
     - Offsets, reset values, state codes and every named field match the
       header. A row that gives several fields in prose is checked field by
       field where ``PROSE_FIELDS`` in ``scripts/regs_list.py`` names them
       all (CH_AGC_GAIN), and is otherwise left to the package comparison.
       Registers without a ``_RESET`` macro must reset to zero.
   * - Every header constant
     - It has a package counterpart, or it is a mask that follows from its
       field, the width 1 of a package position or the position 0 of a
       package width. Offsets, resets and state codes must also appear in the
       interface tables.
   * - ``GLJ_CH_REG``
     - Every channel offset in all 32 banks matches the bank decode of the
       package. Offsets are word aligned and distinct.
   * - ``GLJ_FIELD_GET``, ``GLJ_FIELD_PREP``
     - Every field on eight random words

A register is added in the package, the interface table and the header
together, and the test fails until the three agree. A header that fails the
strict compile or a source that cannot be read also makes the test fail. The
variables ``REGS_PACKAGE``, ``REGS_HEADER`` and ``REGS_DOC`` point the test at
edited copies of the sources.
