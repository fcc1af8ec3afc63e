..
   ==========================================================================
   flow.rst
   Build flow, common cells and RAM macro mapping
   ==========================================================================

#############################
Gilleleje-PSK build flow
#############################

The design is checked by the make targets at the top of the repository. The
checks cover both shipped builds, the default build and the build with
``ACQ_EN = 0`` and ``FLL_EN = 0``, and the layout runs on the units of the
default build. Every output goes below ``build/``, which is not tracked.

1. Targets
==========

The targets and their pass criteria are listed in the following table.

.. list-table:: Make targets
   :header-rows: 1

   * - Target
     - Tools
     - Passes when
   * - ``make lint``
     - Verilator ``--lint-only -Wall``, slang ``-Werror``
     - No warning remains in the common cells or in ``glj_top``, for each
       build, with and without ``GLJ_MACROS``
   * - ``make test``
     - Verilator 5.052
     - Every test prints ``PASS``, apart from listed known failures
   * - ``make coverage``
     - verilator_coverage on the data of the last ``make test``
     - Lines and branches reach 90 % and every cover point of the test plan
       is hit, apart from the accepted misses of dv/coverage/known_misses.tsv
   * - ``make elab``
     - Yosys with ``read_slang``
     - No latch, logic loop, multiply driven net, undriven net, initial
       value or oversized writable array is found in ``glj_top``
   * - ``make chan-state``
     - Yosys with ``read_slang``, Python
     - Every flip-flop register that grows with the channel count, in both
       builds, is a row of the reset state table of the interface
       specification, section 1 (section 8)
   * - ``make chan-state-check``
     - Python
     - The channel state check passes on the design and fails on each
       broken case of dv/tests/cases/chan_state
   * - ``make pnr-report-check``
     - Python
     - The layout report reader accepts a good report and fails on each
       broken case of dv/tests/cases/pnr_report with its own message (a
       missing file, section or key, a line it cannot parse, a report cut
       short, estimated parasitics, a DRC count that the report and the log
       give differently, negative setup or hold slack at WC or at BC, slack
       printed as −0.000, DRC violations, unrouted nets). The clock period
       that the flow gives ABC from ``syn/constraints.sdc`` is 2,604 ps, and
       ``scripts/clock_period_check.sh`` fails on a period kept in another
       variable and on none
   * - ``make formal``
     - SymbiYosys (smtbmc, abc pdr)
     - Every proof of the formal verification document is decided and
       holds, and the Verilator runs of the proof wrappers pass
   * - ``make xstart``
     - Yosys netlist of the RTL in Icarus
     - Every control output is known on every clock after reset, from
       unknown state, in both builds
   * - ``make mutants``
     - Verilator, the tests of dv/mutants/mutants.tsv
     - Every planted fault is killed by its test or proved equivalent by
       its eqy proof in formal/eqy, apart from those listed in
       dv/mutants/known.tsv and at most two waivers
   * - ``make mutants-eqy``
     - eqy with slang
     - Every eqy proof in formal/eqy is proved, one line per fault
   * - ``make synth``
     - OpenROAD flow, ASAP7
     - Synthesis and floorplan finish for each build, ABC gets the clock
       period, and no path but those from ``i_rst_n`` has negative setup
       slack at WC or BC after floorplan. Hold is reported, not gated
   * - ``make gls``
     - Verilator 5.052 on the netlists of ``make synth``
     - ``top_full_load`` passes on the synthesized netlist of each build
   * - ``make xstart-netlist``
     - Icarus on the netlists of ``make synth``
     - Every control output is known on every clock after reset, from
       unknown state, in each build
   * - ``make pnr``
     - OpenROAD flow, ASAP7
     - Every layout unit of section 6 is routed and reported with no
       negative setup or hold slack at WC or BC, no DRC violation after
       detailed route and no unrouted net, and ``make pnr-report`` reads
       every report
   * - ``make ci``
     - All of the above but ``mutants-eqy``, synthesis, netlist simulation
       and layout
     - ``lint``, ``test``, ``coverage``, ``elab``, ``chan-state``,
       ``chan-state-check``, ``pnr-report-check``,
       ``formal``, ``xstart`` and ``mutants`` pass, run in that order

Continuous integration runs ``bash .ci/run``, which installs what is missing
and then runs the targets of ``make ci``. Its last line is the test count.
Single steps have targets of their own: ``make test-<test>`` runs one test,
``make elab-<build>``, ``make synth-<build>``, ``make gls-<build>`` and
``make xstart-netlist-<build>`` one build (``default`` or ``acq0_fll0``),
``make pnr-<unit>`` one layout unit and ``make formal-channel-order`` the
channel order proof of the record path alone.
``make help`` prints the main targets and ``make clean`` removes the outputs
of lint, test, coverage, elaboration, the channel state check, synthesis,
formal and mutant runs.
The accuracy and acquisition runs are described in the measured accuracy
document.

2. Lint
=======

Lint runs on the file list ``rtl/glj_top.f`` and on each common cell in the
shapes that select flops and every macro tiling. Verilator waivers are kept
in ``rtl/lint_waivers.vlt``, and every waiver carries a comment with its
reason. Logs are written to ``build/lint``.

3. Tests
========

3.1 Test directories
--------------------

A test directory is ``dv/unit/<unit>``, ``dv/top`` or ``dv/top/<name>``. The
simple form holds ``tb_<unit>.sv`` and ``files.f`` and gives one test named
after the directory. A directory with several tests or options holds a
``test.mk`` fragment instead, which appends names to ``TESTS`` and can set
the variables below for each test.

.. list-table:: Per-test variables in test.mk
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``<test>_TOP``
     - ``tb_<test>``
     - Top module
   * - ``<test>_FILES``
     - none
     - File lists (``.f``) and sources, relative to the repository root
   * - ``<test>_FLAGS``
     - none
     - Extra Verilator options, such as ``-D`` and ``-G``
   * - ``<test>_SEED``
     - 1
     - Seed passed as ``+seed=N``
   * - ``<test>_ARGS``
     - none
     - Extra plusargs
   * - ``<test>_TIMEOUT``
     - 900
     - Wall-clock limit in seconds

3.2 Build and run
-----------------

Each test is built with ``--binary --timing --assert -Wall -Wno-fatal
--x-assign unique --x-initial unique`` and, unless ``COVERAGE=0`` is given
or the test is listed in ``NO_COVERAGE_TESTS``, with line and
cover-property coverage. Tests with the same top and options
share one simulator in ``build/test/.builds``, which is rebuilt when an
option changes or a file in Verilator's dependency list is newer than the
binary. Each test runs in ``build/test/<test>`` with
``+verilator+rand+reset+2``, ``+seed=N`` and ``+testname=<test>``. The seed
is fixed per test, so a failure can be reproduced with ``make test-<test>``.
A testbench must print exactly one line ``PASS <test>`` or
``FAIL <test>: <reason>``. A build error, a failed assertion, a run past the
wall-clock limit or a missing or repeated result line counts as a failure.
Testbenches end a hung run with their own cycle watchdog.

``make test`` builds the tests in parallel, writes one line per test to
``build/test/summary.txt`` and prints ``N passed, M failed`` last. It fails
when any test that is not a known failure fails.

3.3 Known failures
------------------

``dv/known_failures.txt`` holds one test name and its reason per line. A
listed test that fails is printed with the reason as a known issue and is not
counted as failed. A listed test that passes is reported so that its entry
can be removed.

4. Elaboration checks
=====================

``scripts/elab.tcl`` reads the design with ``read_slang`` and
``SYNTHESIS`` defined, runs ``proc`` and then checks each module and the
flattened design. Each build is checked with behavioural RAMs and with
``GLJ_MACROS``, where the macros are black boxes from their Liberty files.
The slang frontend ties an undriven variable to x through a buffer, so
buffers with an x input are reported as undriven. Initial values are refused
because the flow drops them without a warning. With ``GLJ_MACROS``, a
writable array of more than 4096 bits that is not behind a RAM wrapper is
refused, because the flow would build it from flops. Constant tables are
ROMs and are only listed in the log.

5. Synthesis
============

``syn/config.mk`` configures the OpenROAD flow for ASAP7 with the slang
frontend, ``SYNTH_ARGS = -noabc``, hierarchical synthesis and the macros of
section 7.2. The memory limit of the flow is raised to 32768 bits so that
ROMs, which become logic, pass. Writable arrays are held to 4096 bits by
``make elab``. Timing is checked at the WC corner, and the BC corner is loaded
as well. ``make synth`` runs the steps ``synth`` and ``floorplan`` for each
build in ``build/synth/<build>`` and then ``scripts/synth_report.tcl``.

``-noabc`` removes only the generic ABC pass of the Yosys ``synth`` script.
The flow still maps every combinational gate to ASAP7 cells with its own
``abc`` call and speed script (``abc_speed.script``), which maps the logic in
five rounds for delay and then buffers and sizes the gates against the
driving cell and load of the flow. The flow takes the clock period for that
call from the first ``set clk_period`` line of the constraints and passes it
as ``-D 2604``. Yosys puts this value only into a ``{D}`` placeholder of the
script, and the speed script of the flow has none, so the mapping does not
depend on the period.

The constraints in ``syn/constraints.sdc`` are given in the following table.
Every input but the clock and every output has its own minimum and maximum
delay.

.. list-table:: Timing constraints
   :header-rows: 1

   * - Constraint
     - Value
     - Source
   * - Clock ``i_clk``
     - 2604 ps (384 MHz)
     - Requirements
   * - Input delay, max
     - 781.2 ps (30 % of the period)
     - Budget of the logic before the port
   * - Input delay, min
     - 32 ps
     - Fastest clock-to-Q of the WC and BC flops (``DFFHQNx1_ASAP7_75t_R``,
       CLK to QN falling at BC, 32.2 ps at the smallest transition and load)
   * - Output delay, max
     - 781.2 ps (30 % of the period)
     - Budget of the logic after the port
   * - Output delay, min
     - −50 ps
     - Hold of every register-file and RAM macro input (50 ps)
   * - Reference of the port delays
     - Clock at the clock pin of the first edge-triggered register
     -

The port delays are taken from the clock as it arrives at a register's clock
pin (``-reference_pin``), because the registers on the other side of every
port hang on the same balanced clock tree. Before the clock tree that latency
is zero, so synthesis and floorplan see the budgets of the ideal clock.

The minimum delays are those of a port wired straight between registers. An
input can change no earlier than the fastest flop can launch it, and an
output must hold for the largest hold requirement of a pin that can receive
it. The register files and the RAM ask for 50 ps at every input, and the
flop D pins ask for at most 22.7 ps at BC and 41.5 ps at WC while the clock
transition stays below 80 ps. A flop that drives an output straight
therefore needs hold buffers at BC, where its clock-to-Q is 32 ps to 48 ps.
The maximum delays leave 70 % of the period on each side of a port, so a path
through two units is timed as a whole only in the synthesis of ``glj_top``.

The report ``build/synth/<build>/report.txt`` lists, for each unit (the first
level of instance names), its cell count, macro count, area and the worst
setup slack of paths ending in and starting from the unit. It ends with the
worst setup and hold slack at WC and at BC. Paths from ``i_rst_n`` are left
out because the reset is not buffered before placement. ``make synth-<build>``
fails when the clock period file of the synth step holds no number, when the
report cannot be written, and when the setup slack at either corner is
negative. The report is printed in each case. No hold repair runs before the
clock tree, so hold at this stage is that of the ideal clock with the port
delays of the table above. It is reported without failing the run, because
hold is signed off on the layout after the clock tree and hold repair
(section 6), where ``make pnr`` fails on negative hold slack.

5.1 Netlist simulation
----------------------

Two runs take the netlist that ``make synth-<build>`` writes,
``build/synth/<build>/results/asap7/glj_top/base/1_2_yosys.v``, which is the
netlist that the floorplan loads. Neither runs in ``make ci``, and each
fails when the netlist is missing, so ``make synth-<build>`` must run first.
The register files and the RAM are simulated with the models in
``rtl/macros``, as in the RTL tests.

``make gls-<build>`` (``scripts/gls.sh``) runs the top-level test
``full_load`` in Verilator with ``--x-initial unique`` and ``--x-assign
unique`` and the plusarg ``+verilator+rand+reset+2``, against the reference
model and the scoreboard of the RTL tests. The testbench is ``tb_top`` with
``dv/gls/glj_top_dut.sv`` in place of ``dv/top/glj_top_dut.sv``. It
instantiates the netlist without parameters and adds an assertion that no
output is unknown on any clock out of reset. Verilator has no UDPs, and with
the cells kept as separate modules it stays in one pass for over half an
hour. Yosys therefore reads the cell functions from the platform's RVT
Liberty files and flattens the cells into the units of the netlist
(``read_liberty -ignore_miss_func``, ``flatten``), while the units keep their
hierarchy and the macros stay black boxes. The result is written to
``build/gls/<build>/glj_top_cells.v``. Because Verilator has two states, an
unknown value shows as a random one there, and the unknown-output assertion
cannot fire.

Verilator holds 9.3 GB for the flattened tracking-only netlist in one piece
and keeps it while the C++ is compiled. ``scripts/gls_split.py`` therefore
splits the flattened netlist into blocks. A block is the largest subtree of
units below ``glj_top`` with at most ``GLS_BLOCK_LIMIT`` statements (assigns
and flops). Subtrees of less than a twentieth of the limit stay with
``glj_top``, because every block boundary costs a call into the block's
library on each change of its inputs. Each block is verilated on its own
with ``--lib-create`` into a static library and a wrapper module of the same
name, and its C++ is compiled at ``-O1``. The testbench build then verilates
``glj_top``, the units above the blocks and the wrappers, and links the
libraries. The libraries share the runtime of the testbench, so
``+verilator+rand+reset+2`` and the seed also reach their flops. The blocks
are kept in ``build/gls/<build>/split`` and are built again only when the
netlist, the split or the block options change.

The variables of ``scripts/gls.sh`` are listed in the following table.

.. list-table:: Netlist simulation variables
   :header-rows: 1

   * - Variable
     - Default
     - Effect
   * - ``GLS_TEST``
     - ``full_load``
     - Test run on the netlist
   * - ``GLS_SEED``
     - 1
     - Seed of the test and of the random initial state
   * - ``GLS_TIMEOUT``
     - 14400
     - Limit of the run in seconds
   * - ``GLS_BLOCK_LIMIT``
     - 250000
     - Most statements in one block
   * - ``GLS_BLOCK_JOBS``
     - 2
     - Blocks built at once
   * - ``GLS_JOBS``
     - 2
     - C++ compile jobs of each block and of the testbench
   * - ``GLS_MEMORY_FLOOR_GB``
     - 0
     - Available memory in GB that each heavy step waits for (0 waits for
       nothing)

The script prints one ``PASS`` or ``FAIL`` line and exits with 1 on a
failure. A missing netlist, a failed Yosys step, split or block build, a
failed testbench build, a run over ``GLS_TIMEOUT`` and a run without a
``PASS`` line all fail.

The steps are the cell functions written by Yosys, the split of the
netlist into blocks, the Verilator and C++ build of the blocks, the build
of the testbench and the run, and their times are given in section 5.2.
The default netlist has about 3.2 million statements and the tracking-only
netlist about 2.1 million. The correlator bank of ``glj_acq`` is one module
of about 860,000 statements, which cannot be split and becomes a block of
its own. Writing the cell functions takes about 6.6 GB for the default
netlist and 4.1 GB for the tracking-only one. The block build of the
default netlist holds about 4.6 GB in all, 3.7 GB of it in Verilator for
the correlator bank. ``GLS_MEMORY_FLOOR_GB`` makes each heavy step wait
for that much free memory on a shared machine.

``make xstart-netlist-<build>`` (``scripts/xstart_netlist.sh``) runs the
X-start testbench ``dv/xstart/tb_xstart.sv`` (formal verification document,
section 7) on the netlist in Icarus with the platform's ``*RVT*.v`` models
and ``empty.v``, so every flop without a reset starts unknown. Icarus does
not support the edge-sensitive ``ifnone`` paths of the sequential cells. It
says so and skips them, which the script accepts because the runs take no
delays from the cells.

``make xstart-netlist-jump`` runs ``dv/xstart/tb_jump_xstart.sv`` in the
same way on the ``glj_jump`` netlist of the synth step of ``make pnr-jump``
(``JUMP_NETLIST`` selects another one). After four reset clocks it sends five
jumps of degree 2 and 25 and checks that ``o_req_ready``, ``o_busy`` and
``o_rsp_valid`` are known on every clock and that each response matches a
bit-serial model.

5.2 Netlist simulation results
------------------------------

The runs of section 5.1 are listed with their results in the following
table.

.. list-table:: Netlist simulation results
   :header-rows: 1

   * - Run
     - Result
   * - ``make xstart-netlist-acq0_fll0``
     - Passes on the netlist of section 5.3 (compile 38 s at 4.3 GB, run
       65 s at 1.6 GB)
   * - ``make xstart-netlist-default``
     - Passes on the netlist of section 5.3 (compile 62 s at 6.5 GB, run
       95 s at 2.4 GB)
   * - ``make xstart-netlist-jump``
     - Passes on the ``glj_jump`` netlist with the reset of its row and bit
       counters. A netlist without that reset goes unknown from the first
       request on and fails
   * - ``make gls-acq0_fll0``
     - ``full_load`` passes on the netlist of section 5.3 (267,879 clocks,
       64 track and 64 event records, 443 gain words, blocks built in
       648 s, testbench build 101 s, run 91 s)
   * - ``make gls-default``
     - ``full_load`` passes on the netlist of section 5.3 (317,561 clocks,
       one acquisition, 76 track and 66 event records, 513 gain words,
       blocks built in 995 s, testbench build 99 s, run 159 s)

The row and bit counters of ``glj_jump`` are reset for the netlist
simulation. Without the reset, synthesis folds the hold path of the row
counter ``row_pos_r`` into its load, so its next value depends on its own
output even on the clock that loads the code degree. The logic gives the same
value for either output, but the simulation keeps it unknown. The
end-of-table compare carries the unknown into ``state_r`` and on to the
start, its event record and the interrupt, so without the reset
``m_axis_rec_tvalid``, ``m_axis_rec_tlast`` and ``o_irq`` of either netlist
of ``glj_top`` go unknown from the first START_AT on. The RTL without the
reset passes the same testbench with the macros mapped, because its
simulation does not see the folded path.

5.3 Synthesis results
---------------------

Both builds hold their per-channel state in register-file tables
(section 7.2). The default build maps to 101 ``fakeregfile_32x46``,
5 ``fakeregfile_128x64`` and one ``fakeram7_2048x39``, and the build with
``ACQ_EN = 0`` and ``FLL_EN = 0`` to 86 and 3 register files. The figures
are those of the report of ``make synth-default`` and
``make synth-acq0_fll0`` on the current RTL after floorplan, before
placement, with the port delays of section 6.1. The ASAP7 libraries have no
wire-load models, and neither the floorplan nor the report estimates wires,
so every net is timed with the capacitance of its pins alone and the figures
carry no wire delay. The report leaves out every path from ``i_rst_n``.

Setup is met at both corners: +327 ps at WC and +967 ps at BC in the default
build, +374 ps and +990 ps without acquisition and FLL. Hold, reported with
an ideal clock before the clock tree and any hold repair, is −18 ps at both
corners in both builds, and it does not fail the run (section 5). The worst
hold paths run from ``paddr`` straight into the read address of the
configuration table of ``glj_ctrl_regs``, where the minimum input delay of
32 ps meets the 50 ps hold of the register file. The layout runs repair hold
after the clock tree (section 6.2), and the layout of ``ctrl_regs`` meets
hold on these paths (section 6.4).

In both builds the worst setup path runs from the channel register of an
APB access in ``glj_ctrl`` to the write mask of its configuration table.
Elsewhere the worst paths run into ``glj_freq`` from the configuration write
of ``glj_ctrl`` to a table's write enable (default build) and into the
residual products of the segment path, into ``glj_agc`` to the write mask of
the loop table, and into ``glj_interp`` and ``glj_nco`` from the input
register of a multiplier to its product register.

6. Layout
=========

``make pnr`` lays out each unit of the default build alone through detailed
route in the OpenROAD flow, with the settings of section 5, because the whole
``glj_top`` does not fit one ASAP7 layout run on a 24 GB machine. Each unit
runs at its shipped parameters in ``build/pnr/<unit>``, with
``PNR_CORES`` threads (``JOBS`` by default). After the route,
``scripts/pnr_metrics.tcl`` writes the unit's figures and
``scripts/pnr_report.py`` prints one row per unit. The columns are listed in
the following table.

.. list-table:: Columns of the layout table
   :header-rows: 1

   * - Column
     - Content
   * - ``Area um2``, ``Core um2``, ``Util %``, ``Macros``
     - Cell and macro area, core area, utilisation and macro count
   * - ``WNS WC ps``, ``TNS WC ps``, ``WNS BC ps``
     - Worst setup slack at WC, total negative setup slack at WC, worst setup
       slack at BC
   * - ``WHS WC ps``, ``WHS BC ps``
     - Worst hold slack at WC and at BC
   * - ``DRC``
     - Violations after the last detailed route, from its log, checked
       against the count of its DRC report
   * - ``Unrouted``
     - Signal nets with two or more pins and no wire
   * - ``Power mW``
     - Total power at WC

The slacks are taken on parasitics extracted from the routing. The report
fails on a missing file, a missing section or a line that it cannot parse,
and on a unit with negative setup or hold slack at either corner, a DRC
violation or an unrouted net, after printing its row. ``make pnr-<unit>``
also fails when ABC got no clock period, and ``make pnr`` fails when any unit
fails. ``make pnr-report`` prints the table again from the reports on disk and
fails in the same way. A unit
that is too large for one run is laid out as its largest submodules or as a
slice of a repeated array. Hold is repaired a last time after detailed
route (section 6.2). The layout units are listed below.

.. list-table:: Layout units
   :header-rows: 1

   * - Unit
     - Top module
     - Parameters
   * - ``head``, ``track``, ``agc``, ``jump``, ``nco``
     - ``glj_head``, ``glj_track``, ``glj_agc``, ``glj_jump``, ``glj_nco``
     - Defaults
   * - ``ctrl_rec``, ``ctrl_regs``, ``ctrl_acq``, ``ctrl_load``
     - ``glj_ctrl_rec``, ``glj_ctrl_regs``, ``glj_ctrl_acq``,
       ``glj_ctrl_load``
     - Defaults
   * - ``interp_halfband``, ``interp_farrow``, ``interp_dll``
     - ``glj_interp_halfband``, ``glj_interp_farrow``, ``glj_dll``
     - ``FIRST = 0`` for the Farrow point (the early point, one of three
       identical datapaths)
   * - ``freq_input``, ``freq_segment``, ``freq_finalise``, ``freq_fll``
     - ``glj_freq_input``, ``glj_freq_segment``, ``glj_finalise``,
       ``glj_fll``
     - Defaults
   * - ``acq_corr``, ``acq_energy``, ``acq_peaks``, ``acq_decide``
     - ``glj_acq_corr``, ``glj_acq_energy``, ``glj_acq_peaks``,
       ``glj_acq_decide``
     - ``CELLS = 32`` for the correlators, one eighth of the bank

Every unit is placed at the core utilisation of 40 % of ``syn/config.mk``
except ``ctrl_regs``, which is placed at 25 % (``PNR_UTIL_ctrl_regs`` in
``syn/pnr.mk``). Its 3,614 port bits need more places on the die edge than
the 2,960 that the pin placer finds at 40 %.

A unit below 60,000 cells is laid out alone. Four units of the default build
are larger and are laid out as their submodules, each below 60,000 cells, or
as a slice. Their cell counts are listed in the following table, the whole
unit from the report of ``make synth-default`` and the parts from the cell
statistics of the same run before the floorplan
(``build/synth/default/reports/asap7/glj_top/base/synth_stat.txt``), so
the parts and the whole do not add up exactly. The logic of these units outside the listed parts is not laid out alone. It is
the own logic of ``glj_ctrl`` (9,208 cells, and 567 in its check table)
and of ``glj_interp`` (9,764 cells, and 2,275 in its context, loop and
configuration tables) and the own logic, replica lane and sample buffer of
``glj_acq`` (11,431 cells). ``glj_freq`` has no logic between its parts.
This logic is timed only in the synthesis and floorplan of ``make synth``.

.. list-table:: Units laid out in parts, cells after synthesis
   :header-rows: 1

   * - Unit
     - Cells
     - Parts
   * - ``glj_acq``
     - 197,418
     - Bank of 256 correlator cells 159,467, laid out as a slice of 32
       cells, decision 12,407, energy 10,429, replica lane 5,505, peak list
       3,745
   * - ``glj_interp``
     - 126,256
     - Half-band filter 31,345, three Farrow points 75,715 together, DLL
       6,511
   * - ``glj_freq``
     - 125,351
     - Input stage with the CORDIC 42,443, segment unit 33,358, finaliser
       41,086, FLL 8,503
   * - ``glj_ctrl``
     - 63,756, just above the limit
     - Record path 29,906, register block 10,979, its own logic with the
       check table 10,487, acquisition control 6,945, start loader 5,464

6.1 Port budgets
----------------

A unit laid out alone sees its neighbours only through the port delays of
section 5. They are taken at a register's clock pin, so they move with the
clock insertion delay of the unit, some 200 ps to 250 ps at WC. Against the
ideal clock every input would miss hold by about that delay, and the clock
tree step of ``freq_finalise`` reaches the resizer's buffer limit after
4,936 hold buffers with −165 ps left. With the delays taken at the clock
pin, the same step repairs 320 endpoints with 444 hold buffers
(``make pnr-freq_finalise``).

Hold at the ports is checked with inputs that change 32 ps after the clock
and outputs that must hold for 50 ps after it, the figures of a port wired
straight between registers (section 5). The skew between the clock trees
of two units is not modelled, because ``glj_top`` is not timed after a
clock tree.

6.2 Hold after detailed route
-----------------------------

Hold is repaired with the flow's margin of 0 ps in the clock tree step, on
placement parasitics, and after global route, on global-route parasitics.
``syn/config.mk`` then sets ``POST_DETAIL_ROUTE_TCL`` to
``scripts/pnr_route_hold.tcl``, which the detailed-route step sources after
its last route. The script extracts the parasitics with the platform's RCX
rules and reads the worst hold slack over both corners. When it is negative,
hold is repaired with a margin of ``GLJ_ROUTE_HOLD_MARGIN`` (2 ps), the new
buffers are legalised, the touched nets are routed again by incremental
global route and detailed route, and the parasitics are extracted again, up
to three times (``GLJ_ROUTE_HOLD_PASSES``). A unit that meets hold after
extraction is left unchanged. The repaired database is the one that the fill
step, ``scripts/pnr_metrics.tcl`` and the report read, and the DRC count of
the report is that of the last route. The repairs in the clock tree step
and after global route can take a margin per unit
(``PNR_HOLD_MARGIN_<unit>`` in ``syn/pnr.mk``), and no unit sets one.

The paths that miss without the script end at register-file inputs
(``wdata_in``, ``waddr_in`` and ``raddr_in`` of ``fakeregfile_128x64``) that
are driven straight from a flop. Their hold slack is the clock-to-Q delay of
about 50 ps at BC less the register file's 50 ps hold, plus the skew between
the register file's clock pin and the launching flop. The clock tree gives
the register files a branch of their own (three delay buffers and one long
net to the macro clock pins), and the skew between that branch and the flop
branch moves with the parasitics while the data path does not. The figures
of the worst endpoint of ``acq_energy`` (``ord6_r[1]`` to ``wdata_in[33]`` of
``u_ord_ram``) at each stage are given in the following table.

.. list-table:: Worst hold path of acq_energy at BC, ps
   :header-rows: 1

   * - Stage
     - Parasitics
     - Macro clock pin
     - Flop clock pin
     - Skew
     - Data path
     - Slack
   * - Clock tree
     - Placement
     - 114.7
     - 122.6
     - +7.9
     - 55.0
     - +12.8
   * - Global route, after its repair
     - Global route
     - 112.0
     - 106.3
     - −5.7
     - 56.4
     - +0.7
   * - Detailed route
     - Extracted
     - 97.9
     - 86.8
     - −11.1
     - 54.8
     - −6.3

The last repair before detailed route leaves +0.7 ps on this path, and
extraction moves the skew by a further 5.4 ps. After extraction, 38
endpoints of ``acq_energy`` miss hold, all of them register-file inputs (32
write data bits of ``u_str_ram``, two write data, two write address and two
read address bits of ``u_ord_ram``). A margin in the repairs before detailed route is not
confined to such paths, because it applies to every endpoint at both
corners, so the repair is made after detailed route, on extracted
parasitics and only where hold is negative.

6.3 Run time
------------

Detailed route, with the repair of section 6.2, takes most of every layout
run, and global route, with its pin access, comes second. The step times of
three units that ran with 3 threads, two layouts at a time beside
simulation jobs, are given in the following table, from the elapsed-time
summary of the flow.

.. list-table:: Step times of head, acq_peaks and interp_halfband, min
   :header-rows: 1

   * - Step
     - head (9,693 cells)
     - acq_peaks (3,410 cells)
     - interp_halfband (30,648 cells)
   * - Synthesis
     - 0.4
     - 0.3
     - 2.0
   * - Floorplan and macro placement
     - 2.2
     - 0.4
     - 0.6
   * - Placement
     - 2.8
     - 0.9
     - 4.7
   * - Clock tree
     - 0.5
     - 0.3
     - 1.1
   * - Global route
     - 4.9
     - 0.8
     - 11.4
   * - Detailed route, repair after detailed route included
     - 54.8
     - 5.6
     - 52.5
   * - Total, fill included
     - 65.7
     - 8.3
     - 72.3

The cell counts are those after the layout. Detailed route of ``head`` ran
18 iterations before it reached no violation, and its repair after detailed
route took one pass. ``interp_halfband`` reached no violation in 4
iterations and needed no repair after detailed route. Pin access is
computed twice, in the global-route step and again in detailed route.
Global placement without its timing and routability modes
(``GPL_TIMING_DRIVEN = 0``, ``GPL_ROUTABILITY_DRIVEN = 0``) takes 41 s
instead of 144 s on ``acq_energy``, but the wire length rises by 16 %,
which detailed route would have to pay for, so neither is set.

The run times of the other units are given in the following table, as the
sums of the flow's elapsed times per step. They ran with the threads of the
table, most of them two at a time, beside simulation and synthesis jobs.
The run times of the layouts of ``track`` and ``acq_energy`` were not
kept.

.. list-table:: Run times of the layouts, min
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Threads
     - Detailed route, repair included
     - Total
   * - ``ctrl_load``
     - 5,520
     - 4
     - 7.9
     - 10.7
   * - ``interp_dll``
     - 6,411
     - 2
     - 31.9
     - 38.9
   * - ``ctrl_acq``
     - 6,924
     - 3
     - 24.2
     - 27.8
   * - ``freq_fll``
     - 8,394
     - 2
     - 36.8
     - 45.1
   * - ``ctrl_regs``
     - 10,929
     - 2
     - 53.3
     - 65.4
   * - ``acq_decide``
     - 12,431
     - 3
     - 9.8
     - 14.2
   * - ``acq_corr``
     - 20,963
     - 3
     - 20.8
     - 27.3
   * - ``jump``
     - 25,861
     - 4
     - 27.2
     - 35.4
   * - ``interp_farrow``
     - 25,942
     - 4
     - 30.7
     - 41.1
   * - ``agc``
     - 27,451
     - 2
     - 72.8
     - 91.7
   * - ``ctrl_rec``
     - 29,370
     - 4
     - 47.8
     - 65.3
   * - ``freq_segment``
     - 32,312
     - 5 in detailed route, 4 before
     - 31.8
     - 44.6
   * - ``freq_finalise``
     - 41,026
     - 6
     - 63.5
     - 82.8
   * - ``nco``
     - 40,493
     - 7
     - 54.7
     - 70.9
   * - ``freq_input``
     - 41,629
     - 7
     - 184
     - 217

The detailed route of ``freq_input`` took 79 min to reach no violation and
left hold at −23.14 ps, and its two repair passes took most of the rest.

Detailed route holds 0.3 GB to 0.6 GB of memory per 1,000 cells of the
unit: 15.1 GB in ``freq_input``, 14.7 GB in ``freq_finalise``, 14.2 GB
in ``nco``, 8.8 GB in ``agc``, 8.0 GB in ``interp_farrow`` and 6.2 GB in
``ctrl_regs``. ``freq_segment`` needs more than 13 GB and ``ctrl_rec``
10.5 GB, so the two cannot run together. Two layouts at a time must stay
below about 21 GB together on the 24 GB machine, so beside ``freq_input``,
``freq_finalise`` or ``nco`` only a unit of about 11,000 cells can run.

6.4 Results
-----------

The figures of every unit laid out are printed by ``make pnr-report`` and
kept in the layout table of the README. The figures are taken with
parasitics extracted from the routing and power at the WC corner with the
default switching activity of the tool. All twenty units are laid out with
the constraints of section 5 and the RTL as it stands, and they pass every
check of ``make pnr-report`` (table below).

The units with a negative figure in the fourth column of the table below
meet hold after the repair passes of the last column,
with the hold slack of the README. The worst misses of ``head``,
``track``, ``interp_dll``, ``acq_energy`` and ``freq_input`` are at
register-file inputs whose data comes from a flop without logic between or
straight from an input port, for example the write data of the segment
FIFO of ``freq_input``, which comes from the input ``i_seg``. The register
file asks for 50 ps of hold, and the skew between its clock pin and the
launching flop moves by several ps from the global-route estimate to the
extracted wires (section 6.2).

The layouts run with the constraints of section 5 are listed in the
following table. Each meets the sign-off criteria of section 6 and passes
``make pnr-<unit>``, and its area, slacks, DRC count and power are given in
the layout table of the README.

.. list-table:: Layouts with the constraints of section 5
   :header-rows: 1

   * - Unit
     - Cells after synthesis / layout
     - Hold buffers in the clock tree, global route and repair after
       detailed route
     - Worst hold slack at BC after detailed route, before its repair, ps
     - Repair passes after detailed route
   * - ``head``
     - 8,726 / 9,693
     - 22, 16, 20
     - −6.78
     - 1
   * - ``acq_peaks``
     - 3,347 / 3,410
     - 0, 0, 0
     - +9.77
     - 0
   * - ``interp_halfband``
     - 31,491 / 30,648
     - 87, 0, 0
     - +1.25
     - 0
   * - ``track``
     - 9,887 / 11,364
     - 455, 171, 28
     - −3.49
     - 1
   * - ``acq_energy``
     - 10,467 / 10,556
     - 8, 65, 65
     - −5.56
     - 2
   * - ``ctrl_load``
     - 5,520 / 6,845
     - 427, 0, 0
     - +2.19
     - 0
   * - ``ctrl_rec``
     - 29,370 / 28,828
     - 13, 0, 0
     - +4.37
     - 0
   * - ``ctrl_regs``
     - 10,929 / 13,900
     - 0, 0, 0
     - +2.74
     - 0
   * - ``ctrl_acq``
     - 6,924 / 8,839
     - 1,307, 100, 55
     - −5.40
     - 2
   * - ``agc``
     - 27,451 / 28,357
     - 90, 9, 0
     - +3.66
     - 0
   * - ``interp_dll``
     - 6,411 / 6,396
     - 20, 0, 1
     - −2.27
     - 1
   * - ``freq_segment``
     - 32,312 / 35,092
     - 1,227, 0, 109
     - −3.90
     - 1
   * - ``freq_fll``
     - 8,394 / 8,756
     - 24, 57, 18
     - −4.18
     - 1
   * - ``acq_decide``
     - 12,431 / 12,429
     - 0, 0, 0
     - +2.55
     - 0
   * - ``jump``
     - 25,861 / 25,826
     - 3, 0, 0
     - +4.86
     - 0
   * - ``acq_corr``
     - 20,963 / 19,865
     - 0, 0, 0
     - +8.80
     - 0
   * - ``freq_input``
     - 41,629 / 40,568
     - 0, 42, 354
     - −23.14
     - 2
   * - ``freq_finalise``
     - 41,026 / 40,476
     - 444, 0, 13
     - −0.89
     - 1
   * - ``interp_farrow``
     - 25,942 / 24,776
     - 0, 0, 0
     - +9.08
     - 0
   * - ``nco``
     - 40,493 / 40,122
     - 158, 82, 8
     - −4.25
     - 1

The worst hold path of ``head`` at BC runs from the input ``i_arm`` to the
write data of its arm table (``fakeregfile_32x46``), which the load
sequencer of ``glj_ctrl`` writes from its flops. With the input arriving
32 ps after the clock at the reference register, the arm table's 50 ps hold
and its own clock branch, it is met by +1.78 ps after the repair.

The paths from the APB address into the read address of the register
block's configuration table miss hold by 18 ps after the floorplan of
``make synth``, with an ideal clock and no repair (section 5.3). In the
layout of ``ctrl_regs`` they meet hold by +65.1 ps at BC with no hold
buffer. The address arrives at the register file 250 ps after the clock
edge, through the input buffer and the wire from the die edge, against a
required 185 ps, the register file's clock branch plus its 50 ps hold.
The worst setup path of ``ctrl_regs`` at WC runs from the input
``i_state`` to the output ``o_write``, through the unit's logic between
the two port budgets, with +254 ps.

7. Common cells
===============

7.1 RAM wrappers
----------------

Every array is placed behind ``glj_ram_1r1w`` or ``glj_ram_1p``. Both have a
read latency of one clock. The read data of ``glj_ram_1r1w`` is the word at
``i_rd_addr`` one clock after ``i_rd_en``, and it holds while ``i_rd_en`` is
low. A read and a write of the same address in the same cycle return the old
word. The read data of ``glj_ram_1p`` changes only after a cycle with
``i_en`` high and ``i_wr_en`` low, so a write never updates ``o_rd_data``.
Neither wrapper has a reset, and a word that was never written reads as an
unknown value.

7.2 Macro mapping
-----------------

Without ``GLJ_MACROS``, every array is a behavioural array. With
``GLJ_MACROS`` (synthesis, and simulation of the mapping), an array of more
than 4096 bits is mapped as given in the following table. A
``glj_ram_1r1w`` of exactly 32 rows, a per-channel table, is mapped to
``fakeregfile_32x46`` tiles whatever its width, because a flop copy would
need a 32-way read multiplexer. Any other shape over 4096 bits stops
elaboration with an error.

.. list-table:: Macro mapping
   :header-rows: 1

   * - Wrapper
     - Shape
     - Macro
     - Tiling
   * - ``glj_ram_1r1w``
     - DEPTH up to 32
     - ``fakeregfile_32x46``
     - ceil(WIDTH / 46) columns
   * - ``glj_ram_1r1w``
     - DEPTH 33 to 128
     - ``fakeregfile_128x64``
     - ceil(WIDTH / 64) columns
   * - ``glj_ram_1p``
     - DEPTH 2048, WIDTH up to 39
     - ``fakeram7_2048x39``
     - one macro

The last column is padded with zeros and its spare read bits are left
unused. The write mask ``i_wr_mask`` of ``glj_ram_1r1w`` drives the macro's
bit mask, so a table row can be written one field at a time, and the spare
bits of the last column are never written. ``glj_ram_1p`` writes whole
words. The macro read data is registered
on the clock, so the wrappers keep their one-clock latency. The macros give
no defined output after an idle or write cycle, so a mapped wrapper holds the
last read word in a register of WIDTH bits and selects it while no new read
data is due. The simulation models in ``rtl/macros`` drive unknown data in
that case to prove the hold.

The macros of each unit of the default build are listed in the following
table.

.. list-table:: Macros per unit, default build
   :header-rows: 1

   * - Unit
     - Tables
     - Macros
   * - ``glj_head``
     - Arm table
     - 1 ``fakeregfile_32x46``
   * - ``glj_interp``
     - Context, configuration, DLL, FLL and mode tables, DLL integrator
     - 19 ``fakeregfile_32x46``
   * - ``glj_nco``
     - Phase and frequency
     - 2 ``fakeregfile_32x46``
   * - ``glj_track``
     - Correlator context, code bank context and configuration
     - 12 ``fakeregfile_32x46``
   * - ``glj_agc``
     - Power context, apply index, loop state, gain word
     - 6 ``fakeregfile_32x46``
   * - ``glj_freq``
     - Segment FIFO, context, segment state, interval length, FLL state and
       correction, snapshot queue, configuration, slope
     - 39 ``fakeregfile_32x46``
   * - ``glj_ctrl``
     - Configuration copies, gain, acquisition configuration and state, check
       table, record FIFO
     - 22 ``fakeregfile_32x46``, 3 ``fakeregfile_128x64``
   * - ``glj_acq``
     - Capture buffer, noncoherent sums
     - 1 ``fakeram7_2048x39``, 2 ``fakeregfile_128x64``
   * - ``glj_jump``, ``glj_jump_arb``
     - None
     - None

7.3 FIFO
--------

``glj_fifo`` is a synchronous show-ahead FIFO. ``o_pop_data`` is the oldest
word whenever ``o_empty`` is low, and ``i_pop`` removes it. A push while full
and a pop while empty are ignored and flagged by assertions. ``o_count`` is
the number of words held, ``o_empty`` is high at zero and ``o_full`` at
DEPTH. A FIFO of more than 4096 bits stores its words in ``glj_ram_1r1w`` and
keeps the two oldest words in a register stage. A push into an empty or
nearly empty FIFO goes straight to that stage, so both storage forms have
the same timing at the ports and sustain one push and one pop per clock.

7.4 Multiplier
--------------

``glj_mult`` registers its operands and then its product. ``o_p`` holds the
full ``A_W + B_W`` bit product of the operands presented two clocks earlier,
signed when ``SIGNED`` is 1. It has no reset.

8. Channel state check
======================

Section 1 of the interface specification lists the only per-channel state
held in flip-flops, the reset state in its table and the queue entries of
``glj_ctrl`` below it. Every other per-channel value must sit in a RAM
wrapper. ``make chan-state`` checks this for both shipped builds with
``scripts/chan_state.py``, which runs ``scripts/chan_state.tcl`` in Yosys.

Each build is elaborated three times with ``read_slang``, ``SYNTHESIS``
defined and behavioural RAMs: at the shipped 32 channels and at 16 and 8,
where a copy of ``glj_pkg`` also sets ``MAX_CHANNELS`` and ``CH_W`` to the
smaller count. After ``proc``, ``flatten`` and ``memory_collect``, the flops
and writable arrays outside ``glj_ram_1r1w``, ``glj_ram_1p`` and
``glj_ram_hold`` are counted per register. A register is named by its
flattened path with array and generate indexes removed. Over the three
counts N a register holds c + k N + m log2(N) bits, where m covers channel
numbers, and it is per-channel state when k is at least 1. A writable array
of 32 rows outside the wrappers is always per-channel state. Constant tables
are left out. Storage sized by a literal channel count instead of
``NUM_CHANNELS``, ``MAX_CHANNELS`` or ``CH_W`` does not scale and is not
found.

Every per-channel register must match a line of ``dv/chan_state/allowed.tsv``
or of ``dv/chan_state/unlisted.tsv``. A line gives an instance pattern, a
register pattern, the unit cell of the specification table and a
description. The second file holds per-channel state that the table does not
list, each entry with a note, until the table lists it or the design drops
it, and is empty. The entries of the start and acquisition queues, which the
specification places in flip-flops without reset below its table, are lines
of the first file. The check prints one line per register with its
build, unit, name, bits at 32 channels, bits per channel and row of the
table. It fails on the conditions below.

* A per-channel register is in neither file.
* An entry matches no register in any build, or names no row of the table.
* A line of either file or of the storage that Yosys writes cannot be parsed.
* An elaboration fails, writes no storage file or has no RAM wrapper of the
  channel count, or ``glj_pkg`` has no single definition of ``MAX_CHANNELS``
  and ``CH_W``.

``make chan-state-check`` runs the check on the unchanged default build,
which must pass, and on broken cases, each of which must fail with its own
message. Three cases insert a reset flop array, flags sized by
``MAX_CHANNELS`` and an array without reset from ``dv/tests/cases/chan_state``
into a copy of ``glj_head``. The others drop an allowlist entry, add a stale
entry, a row outside the table or a short line, break the RTL or the
package, hide Yosys or replace it with one that writes nothing, and give the
reader storage files that are cut short, hold an unknown line or cell or no
cell at all.

The six elaborations of ``make chan-state`` take about 30 s and 0.3 GB, and
``make chan-state-check`` takes about 100 s.
