..
   ==========================================================================
   design_ctrl.rst
   Design of the head, the control block and the top level
   ==========================================================================

#####################################
glj_head, glj_ctrl and glj_top design
#####################################

The head (``glj_head``) is the first stage of the sample pipeline. It owns
every per-channel fact that decides whether a sample is processed: the sample
index, the run mode, the generation and the armed start. The index, run mode,
generation and armed flag are reset flops, and the rest of the armed start is
held in a register-file table.
The control block (``glj_ctrl``) owns the APB registers, the control copy of
the configuration, the channel states, the start sequence, the acquisition
queue and handoff, the record FIFO and the interrupt. ``glj_top`` wires the
units together and holds the jump engine's arbiter. Register addresses,
fields and codes are in ``glj_reg_pkg``.

1. Head
=======

1.1 Operation
-------------

Every accepted sample is registered once at the input and decided on the
next clock, the head clock. On the head clock the channel's index is read,
attached to the sample and incremented. If a start is armed for the channel,
the sample starts it when its index equals the armed index and refuses it
when the armed index minus the sample index, modulo 2^32, is 2^31 or more.
Either outcome consumes the arm and produces one ``o_start_event``. An arm
with ``next_sample`` set starts the channel on its next sample whatever the
index and is never refused. Its start event carries the index of that
sample. A start takes the run mode and generation of the arm from that
sample on. An arm may be taken while the channel runs in acquire, which is
how a handoff starts the channel in pull-in. The AGC enable is independent of
the run mode, so a handoff leaves the AGC running. A stop sets
the run mode to off, clears any arm and takes the new generation. The
sideband bits are derived from the run mode after the start decision
(``active`` for any mode but off, ``acq`` for acquire).

Samples whose channel number is at or above ``NUM_CHANNELS`` are dropped at
the head, which only matters in reduced builds.

1.2 Timing
----------

The head timing is listed in the following table.

.. list-table:: Head timing
   :header-rows: 1

   * - Item
     - Value
   * - ``s_axis_sample_tready``
     - Equal to ``i_rst_n``, so the first edge after reset can accept a sample
   * - Latency from acceptance to ``o_head`` and ``o_start_event``
     - 2 clocks
   * - Arm or stop sampled on edge *e*
     - Applies to samples accepted on edge *e* and later
   * - Arm or stop on the head clock of a sample of its channel
     - That sample does not see it, the next sample of the channel does
   * - Arm and stop of one channel on one edge
     - The stop wins and the arm is lost (the control block never does this)

An arm whose index equals the index of the sample on the head clock is
therefore refused by the next sample. The control block never arms a channel
that is already armed. An assertion checks it.

1.3 Arm table
-------------

An arm writes its start index, generation, run mode and next-sample flag into
the arm table and sets the channel's armed flag. The table is a
``glj_ram_1r1w`` that maps to one ``fakeregfile_32x46`` tile with
``GLJ_MACROS``. Its row is read on the clock a sample is accepted, addressed
by ``s_axis_sample_tuser``, and the start compare uses it on the head clock.
The table is described below.

.. list-table:: Arm table
   :header-rows: 1

   * - Item
     - Value
   * - Rows
     - ``NUM_CHANNELS``, addressed by channel
   * - Fields
     - ``index`` (32), ``gen`` (4), ``run`` (2), ``next_sample`` (1), 39 bits
       in ``glj_arm_row_t``
   * - Writer
     - ``i_arm``, the whole row on every arm, including an arm that a stop
       of the same clock cancels
   * - Reader
     - Accepted sample, read on the acceptance clock, used on the head clock
   * - Forwarding
     - Distance 1. An arm on the acceptance clock of a sample of its channel
       is registered beside the table and replaces the row on the head clock.
   * - Reset
     - None. The armed flag is the reset flag, and a row is used only while
       it is set.

An arm on the head clock of a sample is not seen by that sample (section
1.2), so one forwarding distance is enough. The start event fields are loaded
only on a start or refusal, so a row never written since power-up cannot
reach ``o_start_event``. ``s_axis_sample_tready`` stays high outside reset,
and samples never wait for the table.

2. Control block
================

2.1 Structure
-------------

The control block is split into five modules, listed below.

.. list-table:: Control modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``glj_ctrl``
     - Channel states, stops, re-acquisition, mode entries, track notes,
       drop counter and interrupt
   * - ``glj_ctrl_regs``
     - APB decode and checks, global registers, control copy and the
       configuration outputs
   * - ``glj_ctrl_load``
     - Start queue, jump request and response, pipeline copy load and arm
   * - ``glj_ctrl_acq``
     - Acquisition queue, search commands, result decode, attempt counts and
       handoff arithmetic (only with ``ACQ_EN = 1``)
   * - ``glj_ctrl_rec``
     - Per-source record queues, arrival order queue, generation and fit
       checks, record FIFO

Per-channel configuration and acquisition state are held in RAM tables
behind ``glj_ram_1r1w`` (section 2.8). Flops are kept only for the state that
must be reset, such as the channel state, the generation, the lock count, the
marks of the start and acquisition queues and the written flags of the
tables, and for the entries of the two queues, which are not reset.

2.2 APB access
--------------

An access without a table read takes two clocks. On the setup clock the
address is decoded, the static checks are made and read data is registered,
so ``prdata`` is stable through the access clock. The static checks are an
unmapped or unaligned address, a write with ``pstrb`` other than all ones, a
write to a read-only register, a malformed command and a START_ACQ in a build
without acquisition.

A read of a configuration register or of CH_AGC_GAIN, and a write of START_AT
or START_ACQ, issue the table read on the setup clock and hold ``pready`` low
on the first access clock, the wait clock. On the wait clock the row is
taken from the read output, or the reset values when the row has not been
written since reset, and the read data and the configuration check
(interface section 9.3) are registered. ``pready`` is high on the next clock,
which completes the access. The written flag is sampled with the read, so
data and flag always belong to the same clock.

Every effect of an access is formed from registers. APB holds the address,
direction, strobes and write data from the setup clock to the completion,
and the access clock always follows the setup clock. The completing clock is
therefore known one clock ahead. The setup clock registers the write data,
and the setup and wait clocks register what the completing clock must do, as
listed below.

.. list-table:: Completion registers
   :header-rows: 1

   * - Register
     - Loaded on
     - Content
   * - ``complete_r``
     - Setup clock of an access without a wait state, wait clock
     - The next clock completes the access
   * - ``write_r``, ``wdata_r``
     - Setup clock
     - ``pwrite`` and ``pwdata``
   * - ``reg_write_due_r``
     - Setup clock
     - Global register write that passed the static checks
   * - ``cfg_write_due_r``
     - Setup clock
     - Configuration register write that passed the static checks
   * - ``stop_due_r``
     - Setup clock
     - STOP that passed the static checks
   * - ``start_at_due_r``, ``start_acq_due_r``
     - Wait clock
     - START_AT or START_ACQ that passed the static and configuration checks

On the completing clock the state checks use the channel state of that clock:
configuration writes, START_AT and START_ACQ need idle or lost, STOP needs
any state but idle. The state check is the one check that cannot be made
ahead, because a report on the wait clock can still move the channel to idle
or lost. It reads the state flops. The write strobes, the table writes, the
commands to the channel states, the start queue and the acquisition queue
are formed from the due registers and this check. No path runs from an APB
input to them, and a START_ACQ reaches the queue of ``glj_ctrl_acq`` from
flops. The APB inputs drive only the setup decode, the
table reads issued on the setup clock and the write test of re-acquisition
(section 2.3). On the completing clock they are compared with the registers
by assertions. A cover property (``c_start_after_state_change``) records a
START_AT or START_ACQ whose channel was moved by a report on the wait clock.

A refused write has no effect. A write reaches the tables on its completing
clock, and the next access cannot read before the clock after, so APB always
reads what it has written.

A reset that meets an access clears ``complete_r``, ``wait_r`` and the due
registers. When the master holds ``psel`` and ``penable`` through the reset,
the first clock after it is an access clock with neither ``complete_r`` nor
``wait_r`` set, whether the reset began on the setup clock, the access clock
or the wait clock. Such a stray access is answered on that clock with
``pready`` and ``pslverr`` high. It has no effect, because the due registers
are clear, and a read returns zero, because ``prdata_r`` still holds its reset
value. The stray term adds a path from ``psel`` and ``penable`` to
``pslverr``, the only path from an APB input to an APB output besides the
reset term of ``pready``. An access set up on the first clock after a reset
is decoded as usual. The assertions ``a_stray_only_before_setup``,
``a_stray_refused`` and ``a_stray_no_effect`` check that a stray access
occurs only before the first setup after a reset, is refused with read data
zero and writes nothing, and ``a_access_completes`` checks that every other
completion was predicted.

The rules below refine the interface where it leaves a choice.

.. list-table:: Access rules as implemented
   :header-rows: 1

   * - Case
     - Outcome
   * - Address with bit 1 or bit 0 set
     - Unmapped, PSLVERR, read data zero
   * - Channel bank of a channel at or above ``NUM_CHANNELS``
     - Unmapped
   * - CH_COMMAND value other than 1, 2 or 4 (reserved bits included)
     - PSLVERR
   * - START_ACQ with ``ACQ_EN = 0``
     - PSLVERR, even with a valid configuration
   * - ACQ_CFG, ACQ_THRESHOLD, ACQ_TIMEOUT and CH_ACQ_WINDOW with
       ``ACQ_EN = 0``
     - Mapped and writable, without effect
   * - IRQ_STATUS read
     - Pending causes masked by IRQ_ENABLE
   * - IRQ_RAW read
     - Pending causes before the mask
   * - Write of ones to IRQ_STATUS
     - Clears those pending causes, enabled or not
   * - Register field written with a value outside its documented range
       (INTERVAL_N, AGC_BLOCK_LOG2)
     - Stored as written. INTERVAL_N is checked by START_AT, START_ACQ and
       re-acquisition, and a running channel keeps the value of its start.
   * - Access held by the master across a reset that covered its setup or
       access clock
     - PREADY on the first clock after the reset, PSLVERR, read data zero,
       no effect, for every address

2.3 Channel states
------------------

Each channel has a state, a 4-bit generation and the lock count of its last
report. The transitions are listed in the following table. A command to a
channel wins over a start event, lock report or interval result of the same
channel on the same clock, which is then ignored. Only a STOP can meet a
report that would be used, because a start is accepted only in idle or lost
and a refused STOP leaves the channel idle. The reports, and the acquisition
results in ``glj_ctrl_acq``, are therefore masked by ``stop_due_r`` and the
channel alone, without the state check.

.. list-table:: State transitions
   :header-rows: 1

   * - From
     - Event
     - To
     - Generation
     - Outputs
   * - Idle, lost
     - START_AT accepted
     - Starting
     - +1
     - Jump queued, lock count cleared
   * - Idle, lost
     - START_ACQ accepted
     - Acquire
     - +1
     - Acquisition start queued, lock count cleared
   * - Acquire
     - Start event
     - Acquire
     - Same
     - Started record, channel joins the acquisition queue on the next clock
   * - Acquire
     - Result, detected
     - Starting
     - Same
     - Acquisition record, done cause, handoff
   * - Acquire
     - Result, missed or aborted, retries left
     - Acquire
     - Same
     - Acquisition record, channel joins the queue again
   * - Acquire
     - Result, missed or aborted, no retry left
     - Lost
     - +1
     - Stop, acquisition record, failed cause
   * - Starting
     - Start event, started
     - Pull-in
     - Same
     - Started record
   * - Starting
     - Start event, refused
     - Idle
     - Same
     - Start-refused record and cause, and a stop after a handoff
   * - Pull-in
     - Lock count at or above LOCK_TRACK
     - Track
     - Same
     - Mode entry, track note, track record
   * - Pull-in
     - Segment number at or above PULLIN_LIMIT, no track decision
     - Lost
     - +1
     - Stop, lock-lost record and cause
   * - Track
     - Lock count zero
     - Lost
     - +1
     - Stop, lock-lost record and cause
   * - Any but idle
     - STOP accepted
     - Idle
     - +1
     - Stop, stopped record
   * - Lost, AUTO_REACQUIRE set
     - Re-acquisition
     - Acquire
     - +1
     - As START_ACQ

An aborted result also raises the capture-aborted cause. Start events, lock
reports, interval results and acquisition results are used only when their
generation equals the channel's generation and the channel is in the state
that expects them. An acquisition result must also belong to the command
that was sent for the channel. Everything else is dropped silently.

A channel that enters lost while AUTO_REACQUIRE is set is marked for
re-acquisition. The row of the lowest marked channel is read from the check
table on one clock, its configuration is checked into a register on the next,
and on the third the channel is started as by START_ACQ. The read is used, and
the check is taken, only on clocks with no write access in progress (``psel``
and ``pwrite`` not both high), because a write that completes on any of the
three clocks would make the loaded configuration differ from the checked one.
The check table reads on every clock on which a channel is marked, so the
APB inputs drive two flops here and not the read enable of the table. An access
with at most one wait state that completes on the start clock is in progress
on the check clock, so the start clock never completes a write and the start
channel is selected from flops alone. A channel whose configuration is no
longer valid is unmarked and stays lost. A command to the channel also
unmarks it.

Stops to the head leave through a per-channel pending mask, lowest channel
first, one per clock, so a STOP and a lock loss on one clock both reach the
head. A channel's arm waits until its own stop has left.

2.4 Start sequence
------------------

An accepted START_AT or START_ACQ, and a re-acquisition, place the channel
in the start queue, which holds each channel at most once and serves starts
in order. A STOP leaves the entry in place and marks it void, and a later
start of the channel reuses it, so the queue cannot overflow. A handoff from
``glj_ctrl_acq`` goes ahead of the queue.

INTERVAL_N is taken per run. On the clock on which a START_AT or START_ACQ
is accepted, or a re-acquisition fires, the register's value is written into
the channel's row of the loader's configuration table. That value was checked
with the start, because no write can complete between the check and the
start (section 2.3). The row keeps it through the queue, the retries and the
handoff, and a later write of the register reaches only later starts.

The loader reads its configuration table one clock ahead of the issue: the
handoff channel from the clock before the offer, else the queue head, else
the channel being queued on that clock. A start issues only on a row fetched
on the clock before for its channel and not written on that clock by a
configuration write, so a command accepted into an empty queue issues on the
next clock. The INTERVAL_N written on the clock of the fetch is not in the
row yet, so it is forwarded from a register. No read is issued from the issue
until the NCO word has been written, so the read output holds the row through
the field writes. The queue waits while a handoff is
on offer, also on the clock on which the handoff of a stopped channel is
withdrawn, so the configuration select does not depend on the liveness
check. The loader serves one channel at a time. For START_AT:

1. On the issue clock, where the configuration port is free, the run's
   INTERVAL_N is written on ``o_cfg_wr`` as CFG_INTERVAL_N.
2. The request to ``glj_jump`` is built from the control copy, with the first
   chip c_1 = CH_START_CHIP + (CH_START_FRAC != 0), and zero when that equals
   CH_PERIOD.
3. While the jump runs, the other configuration fields of the channel are
   written on ``o_cfg_wr``, one field per clock: CFG_POLY_I, CFG_POLY_Q,
   CFG_SEED_I, CFG_SEED_Q, CFG_DEGREE, CFG_SPACING, CFG_PERIOD, CFG_NCO_FREQ,
   CFG_START_CHIP (c_1) and CFG_START_OFFSET, which is zero for a zero
   fraction and (65536 - CH_START_FRAC) shifted left by 9 otherwise.
4. The response with the channel's generation gives CFG_START_LFSR_I and
   CFG_START_LFSR_Q.
5. The arm {channel, generation, RUN_TRACK, CH_START_INDEX} follows the last
   field by one clock.

An acquisition start needs no jump, because the LFSR states of chip 0 are
the seeds. The loader writes CFG_INTERVAL_N and the same ten fields with
CFG_START_CHIP and CFG_START_OFFSET zero, then the seeds as CFG_START_LFSR_I
and CFG_START_LFSR_Q, and arms {channel, generation, RUN_ACQ, next sample}. A
handoff runs the START_AT sequence with the index, chip and fraction of the
handoff in place of CH_START_INDEX, CH_START_CHIP and CH_START_FRAC. It
rewrites the configuration fields, CFG_INTERVAL_N included, with the values
they already hold.

Configuration registers are written to the control copy only. The pipeline
copy is loaded in full by every start, so the units' copies need no reset
and cannot differ from the registers of the run.

A STOP, or any change of generation, ends the load at once. A response that
arrives for a load that has ended is dropped, and no new request is issued
until it has arrived.

The latency of the sequence is listed below, for a single START_AT with the
jump engine free.

.. list-table:: START_AT latency
   :header-rows: 1

   * - Step
     - Clocks
   * - Command accepted to request valid
     - 1
   * - Request accepted to response (``glj_jump``)
     - L
   * - Response to arm registered
     - 3
   * - Command accepted to arm held at the head
     - L + 6, and at least 15

With no search running and no start queued, the interface places the arm
at most the jump latency plus 6 clocks after the command, under 70 clocks
(interface specification, section 5.3), so the jump engine must respond
within 64 clocks. The assertion ``a_latency`` of ``glj_jump`` checks that limit on
every jump. Queued commands of other channels add their own load times.

2.5 Acquisition
---------------

``glj_ctrl_acq`` keeps, per channel, the start index S_A from the
acquisition's start event and the attempt number in its state table. The
start event that ``glj_ctrl`` finds live is registered on entry
(``start_valid_r``, ``start_ch_r``, ``start_index_r``), so the channel
look-up and the queue update fall on separate clocks. The channel joins its
queue from this register on the next clock, and again on a retry. The
registered start writes the whole row with attempt 0. A retry writes the
attempt alone when the channel joins the queue. The queue works like the
start queue: each channel at most once, void entries dropped at the head. A
retry that meets a registered start on the same clock waits for the next
clock without one.

A STOP of the channel that completes on the clock after the start event
drops the registered start, so the channel never joins the acquisition
queue. A STOP on the clock of the event masks the event itself (section
2.3). The started record is queued on the clock of the event, and a STOP
that completes before the record has left drops it by the generation check
of section 2.6. A STOP on the clock right after the started event therefore
drops the started record together with the rest of the run, and software
sees a stopped record without a started one, which section 5.4 of the
interface specification allows. From two clocks after the event on, the
started record is kept.

The head of the queue becomes a registered ``glj_acq_cmd_t`` built from the
acquisition configuration table and the state table, both read one clock
ahead at the queue head or at the channel being queued: S_A, the window,
W0 = CH_START_CHIP, the code, the shift and
the global threshold and timeout. The shift is a registered compare of
AGC_SETPOINT against the fifteen limits of interface section 11.2, so no
multiplier is used. The command is held until ``glj_acq`` takes it. If the
channel leaves acquire or changes generation first, the command is
withdrawn, so a search never waits for samples of a stopped channel.

The period, window and attempt of the command are registered when
``glj_acq`` takes it. One search runs at a time, so they serve the result of
that search, and the result needs no table read. A result is used when its
channel is in acquire with the same generation, has a command outstanding and
has no STOP due on the same clock (``stop_due_r``). Every
such result produces an acquisition record. The record of a final failed
attempt is marked as ending its run, so it passes the generation check after
the loss has changed the generation.

A detection starts the handoff arithmetic, which offers the handoff 22 clocks
after the result:

1. L_H(W) is selected from a constant table indexed by ceil(2W / 256), with
   entries computed at elaboration.
2. A restoring shift-subtract unit forms 2 L_H(W) mod 4P, one bit of the
   20-bit dividend per clock. The remainder stays below 4P < 2^27.
3. q = p_0 + remainder is reduced by one conditional subtraction of 4P, and
   S = S0 + L_H(W).
4. The handoff {channel, generation, S, floor(q / 4), (q mod 4) · 2^14} is
   offered to the loader until it is taken. It is withdrawn if the channel
   is stopped.

One search runs at a time and the arithmetic is done within a few dozen
clocks, so a second detection never arrives while a handoff is pending. An
assertion checks it.

2.6 Records
-----------

Records come from five sources, each with its own queue: start events, lock
decisions, STOP commands (16 entries each), interval results (4 entries) and
acquisition results (2 entries). On every clock on which any queue takes a
record, an order queue takes the set of sources that did. It is a shift
register of 54 entries, so its head is read from flops. The records are served
in the order of these entries, one at a time into a candidate register, and
the records of one entry lowest source first. Every entry holds at least one
queued record, so the order queue never fills before the source queues. The
records of one entry belong to different channels, with one exception. A lock
loss and an interval result of the same channel can arrive together, and then
the lock-lost event is served first and the interval record fails the
generation check, as the interface requires. The candidate is then checked:

* A record whose generation differs from the channel's current generation is
  dropped without counting, unless it is a start-refused, lock-lost or
  stopped event or the record of a final failed acquisition, which carry the
  generation of the run they end.
* A record that does not fit in the 64-word record FIFO is dropped whole and
  counted.
* Otherwise its one, two or three words are pushed on consecutive clocks,
  TLAST on the last.

Each channel's records therefore leave in the order of its events, whatever
queues they waited in. A record of a run that has ended is still dropped by
the generation check, so nothing of that run follows the event that ended it.
A source queue that is full when a record arrives counts the record as
dropped. REC_DROPPED saturates, and every drop raises the record-dropped
cause.

A start event or lock report changes the channel state on its own clock, but
its record meets the generation check two or more clocks later. A STOP that
completes in between is accepted in the new state and changes the generation
first. A started or track event is then dropped, so the records read as if
the STOP had come first, although the channel had entered pull-in or track
and a track decision had written its mode entry and track note. A
lock-lost event ends its run and is kept, and the STOP accepted in lost adds a
stopped event of the next generation. Judged by the records alone, a STOP
therefore overtakes a started or track event one clock later than a lock-lost
event of the same clock.

The event record index is the armed start index for started and refused
events (S_A for the start of an acquisition), the last sample index of the
deciding segment for track and lock-lost events, and the channel's next
sample index (CH_SAMPLE_INDEX) on the clock of the STOP for stopped events.
Track and lock-lost events also carry the deciding segment number.

Lock-lost and stopped events carry the run-clamp bit. ``glj_interp`` reports
every applied loop update with a clamped term on ``i_loop_clamp``, with the
channel and generation of its sample. A report of the channel's current
generation while the channel is in pull-in or track sets its flag in
``run_clamp_r``, and every change of the generation clears the flag. The
lock-lost and stopped events take the flag together with a report of the
same clock. The update from segment j - 1 is applied on the last chip of
segment j, and its report leaves ``glj_interp`` two clocks after that chip's
sample reaches it, while the lock report of segment j still has the rest of
the segment path to pass. A lock-lost event therefore holds every update
applied before its deciding segment.

With TREADY high the record path never idles while a record waits. A record
that a queue takes on clock A is granted on clock A + 1, its first word enters
the record FIFO on clock A + 2 and TVALID shows it from clock A + 3 when
nothing is ahead of it. The candidate takes the next grant on the clock of a
record's last word and the FIFO gives a word every clock, so each word ahead
adds one clock. Only words in the source queues, the candidate and the record
FIFO can be ahead, because later records queue behind it in the order queue.
That is at most 61 queued words (47 events, 4 interval records of two words
and 2 acquisition records of three words besides its own), 3 in the candidate
and 64 in the FIFO, so the path takes at most 131 clocks. The record bounds of
the interface specification (section 10) add the clocks before the queue. A
STOP reaches its queue on its own APB clock and a start event 2 clocks after
its sample is accepted. A lock report comes within the head and interpolator
latency of 19 clocks plus the segment path budget of 256 clocks, and an
interval result within 19 plus 448 clocks (the budgets of the frequency unit
design, section 6). The lock report leaves stage 2 of the context pipeline,
ahead of the discriminator, so the segment path budget covers it.

2.7 Interrupt
-------------

A cause sets its IRQ_RAW bit on the clock of its event. A write of one to
IRQ_STATUS clears the bit unless the event occurs on the same clock.
``o_irq`` is the OR of the IRQ_RAW bits whose IRQ_ENABLE bit is set, formed
from flops. The causes raised
here are start refused, lock lost, record dropped, gain word late
(``i_late_event``), saturation (``i_sat_event``), acquisition done,
acquisition failed and capture aborted.

2.8 RAM tables
--------------

Each reader of per-channel state has its own table, and every table has one
write port. The configuration tables are written together by the APB write
of a configuration register, with a write mask for the field. The first write
to a row after reset writes the whole row with the reset value in every other
field, so a written row holds no unknown bits. One flag per channel records
that the row has been written since reset, and APB reads of an unwritten row
return the reset values. The other readers never read an unwritten row for a
run, because a start needs a valid configuration. The tables are listed below.
Widths and tiles are for the 32-channel build, which maps each table to
``fakeregfile_32x46`` tiles with ``GLJ_MACROS``. The three tables of the
acquisition path (``glj_ctrl_acq`` and the check table) exist only with
``ACQ_EN = 1``, so the control block takes 22 tiles in the default build and
13 in the build without acquisition. The 64-word record FIFO of
``glj_ctrl_rec`` is 129 bits wide and takes three ``fakeregfile_128x64``
tiles in both builds.

.. list-table:: Control block tables
   :header-rows: 1

   * - Table
     - Writer
     - Reader and read clock
     - Fields
     - Bits
     - Tiles
   * - ``glj_ctrl_regs.u_cfg_table``
     - APB configuration write
     - APB, setup clock of a read or START command
     - Every field of ``glj_ctrl_ch_cfg_t``
     - 254
     - 6
   * - ``glj_ctrl_regs.u_gain_table``
     - ``i_gain_wr``
     - APB, setup clock of a CH_AGC_GAIN read
     - g and the J-saturated flag (``glj_ctrl_gain_row_t``)
     - 17
     - 1
   * - ``glj_ctrl_load.u_cfg_table``
     - APB configuration write, and INTERVAL_N on an accepted start or a
       re-acquisition
     - Loader, clock before the issue, held to the NCO word
     - Every field of ``glj_ctrl_ch_cfg_t`` and the run's INTERVAL_N
       (``glj_ctrl_load_row_t``)
     - 262
     - 6
   * - ``glj_ctrl_acq.u_cfg_table``
     - APB configuration write
     - Command builder, clock before the head issue
     - ``glj_ctrl_acq_cfg_t`` (codes, degree, spacing, period, start chip,
       window)
     - 174
     - 4
   * - ``glj_ctrl_acq.u_state_table``
     - Registered start (row) or retry (attempt), start first
     - Command builder, clock before the head issue
     - S_A, attempt
     - 36
     - 1
   * - ``glj_ctrl.u_check_table``
     - APB configuration write
     - Re-acquisition check, two clocks before the start
     - ``glj_ctrl_acq_cfg_t``
     - 174
     - 4

The written flags are ``cfg_written_r`` (configuration tables) and
``gain_written_r`` (gain table), one bit per channel each.

The hazards between a write and a read of one row are handled as follows.

.. list-table:: Write and read of one row
   :header-rows: 1

   * - Table
     - Same row written on the read clock
   * - APB configuration table
     - Cannot occur, APB writes on access clocks and reads on setup clocks
   * - Gain table
     - The read returns the old gain (interface section 9.2)
   * - Loader configuration table
     - A configuration write discards the fetch, which is repeated, and the
       issue waits one clock. The INTERVAL_N of a start is forwarded.
   * - Acquisition configuration table
     - The fetch is discarded and repeated
   * - Acquisition state table
     - The write is merged into the read data by its mask on the next clock
       (distance 0), so a command can issue on the clock after the
       registered start
   * - Check table
     - The read is not used, because the check takes only the read of a
       clock without a write in progress

Assertions check that no configuration write meets a read of the APB table or
a read that the check uses, that the loader row is never written during a
load, that every issue uses a row fetched for its channel, that every live
acquisition result belongs to the one search in flight and that a registered
start finds its channel in acquire. Cover properties record the merged
state reads for a start and a retry, discarded fetches, the handoff fetched
ahead of its offer, a gain read on the clock of a gain write and a
registered start dropped by a STOP.

3. Top level
============

``glj_top`` has the ports of interface section 2 and the parameters
``NUM_CHANNELS``, ``ACQ_EN`` and ``FLL_EN``. It instantiates ``glj_head``,
``glj_interp``, ``glj_nco``, ``glj_track``, ``glj_agc``, ``glj_freq``,
``glj_jump``, ``glj_jump_arb`` and ``glj_ctrl``, connected by name, and
``glj_acq`` only when ``ACQ_EN = 1``. ``glj_acq`` taps the ``glj_nco`` output,
takes the stops of ``glj_ctrl`` and the gain words taken by the channelizer
(``o_gain_taken`` of ``glj_agc``, one clock after the handshake). The segment
FIFO overflow output of ``glj_freq`` is checked by an assertion only.
``rtl/glj_top.f`` lists the packages and the common cells and includes each
unit's file list.

``glj_jump_arb`` shares the jump engine between the replica lane of
``glj_acq`` and the start loader. It passes one request at a time, the
replica lane's first, and routes the response to the requester. A new request
can be taken on the clock the previous response returns. The replica lane
asks once per batch, so a handoff jump waits for at most one replica jump.

4. Verification
===============

The unit tests are listed below. All are self-checking against models
written from the interface and run with assertions on.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - Contents
   * - ``head``
     - 60 trials of 2,000 clocks with random channel runs and valid gaps
       against a channel model. Arms at distances -2 to +3 from the next
       sample (before, on and after the head clock of the matching sample),
       at 2^31 - 1, 2^31 and 2^31 + 1 ahead and behind, refusals, stops with
       an arm pending, reset in mid-traffic and ``tready``. Then a channel
       that sends on every clock is armed for its sixth sample on each clock
       from three before its acceptance to two after, four times each. Every
       such arm gives one event with the armed index, a start up to the
       acceptance clock (the forwarded arm) and a refusal from the head clock
       on.
   * - ``ctrl``, ``ctrl_32``
     - Reset value of every register, read-write and read-only access,
       partial strobes, unmapped and unaligned addresses, each invalid
       configuration and window and malformed command, the START_AT sequence
       against a GF(2) jump model (request, every pipeline field, arm),
       pull-in, track and lock loss with record contents, STOP at each step of
       a run, start refusal, pull-in limit, queue order with a new INTERVAL_N
       before every command and 0 after the last (each arm must carry the
       value written before its own command), record FIFO overflow with drop
       counting, interrupt masking and clear against a new event,
       reset in a run. Every access checks its wait states against interface
       section 9.2, and a gain word is written one clock before, on and one
       clock after the setup clock of a CH_AGC_GAIN read, with g and the
       J-saturated flag both changed. A write with the flag set reads back
       as bit 16, and a clear write returns CH_AGC_GAIN to zero. Reports of the
       command's channel meet its access: a lock loss and a start refusal on
       the wait clock of START_AT (start accepted), a lock loss on its
       completing clock (start refused, loss kept) and a lock loss on the
       completing clock of STOP (loss dropped). Accesses held by the master
       across a reset of 1 to 3 clocks from their setup or access clock (a
       write and a read of IRQ_ENABLE) or from the wait clock or the clock
       after it (a START_AT write and a CH_PERIOD read) must be refused on the
       first clock after the reset with read data zero and without effect,
       and a write set up on that clock must be carried out. Loop clamp
       reports of the current and of other generations arrive in every
       state, also on the clock of a lock report, a track decision and a
       STOP, and the run-clamp bit of each lock-lost and stopped event is
       checked against the testbench's own flag. ``ctrl`` uses 8 channels
       and ``ctrl_32`` the full 32.
   * - ``ctrl``, ``ctrl_32`` (acquisition)
     - A ``glj_acq`` model answers commands with planned results. START_ACQ
       arm and pipeline copy, every command field, the shift at setpoints on
       both sides of its limits, handoff index, jump, pipeline fields and arm
       against an independent calculation (P = 127 with W = P and W = 1, P = 2,
       the largest L_H, the index wrap, random codes), retries with records
       and causes, loss, automatic re-acquisition after a failed acquisition
       and after a lock loss, no re-acquisition once the configuration is
       invalid, queue order with retries at the tail, STOP of a
       queued channel, under capture, in search with a crossing result and
       during the handoff arithmetic, STOP completing one, two and three
       clocks after the started event (started record optional, nothing of
       the run after the stopped record, no search left, a later START_ACQ
       searched), sixteen quick restarts with stale results of every
       generation, a refused handoff. Every acquisition start and
       re-acquisition must load the INTERVAL_N of its start, and every handoff
       must load it again after the register was written 0 during the search.
   * - ``ctrl_acq0``
     - The same test in the build without acquisition, where START_ACQ is
       refused and the acquisition phases are left out.
   * - ``ctrl_rec``
     - ``glj_ctrl_rec`` alone with 4 channels. 40 trials of random records
       from all five sources, at most one per channel and clock, with random
       output stalls. Every record carries a serial number. Each channel's
       records must leave in the order offered and with the fields of the
       interface, and no record of a run may follow the record that ended
       it. Trials without run ends must account for every record as sent or
       counted as dropped. A directed case sends a lock loss and the STOP of
       the same channel two clocks later behind a backlog of other
       channels' records.

The head test covers arms for the next sample and starts out of acquire as
well. The five tests pass with ``make test-head test-ctrl test-ctrl_32
test-ctrl_acq0 test-ctrl_rec``, and ``glj_top`` passes the lint and
elaboration checks in both shipped builds. Acquisition through
``glj_top`` is covered by the ``top_acq_*`` tests of the verification document.
