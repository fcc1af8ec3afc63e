..
   ==========================================================================
   formal.rst
   Formal proofs and the X-start run
   ==========================================================================

#####################################
Gilleleje-PSK formal verification
#####################################

Four parts of the design are proven with SymbiYosys: the FIFO ``glj_fifo``,
the head ``glj_head``, the jump engine arbiter ``glj_jump_arb`` and the
record path of ``glj_ctrl_rec``. Each proof runs on a wrapper in
``formal/<name>/glj_<name>_formal.sv`` that instantiates the unit at a small
size, constrains its inputs with assumptions and states the properties. Every
proof is unbounded. A second run, the X-start run, simulates ``glj_top`` in
Icarus Verilog with every flop starting unknown and checks the control
outputs after reset.

1. Running
==========

The targets are listed in the following table. They are defined in
``formal/formal.mk`` and write below ``build/formal``.

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - Content
     - Passes when
   * - ``make formal``
     - Every proof task and a Verilator run of every wrapper, in parallel
       (``FORMAL_JOBS``, 4 by default)
     - Every task and run prints ``PASS``. The summary is
       ``build/formal/summary.txt``.
   * - ``make formal-channel-order``
     - The task ``prove_channel_order`` of the record path alone
     - The task prints ``PASS``
   * - ``make xstart``
     - Icarus run of both shipped builds from unknown flops
     - Both builds print ``PASS``

``make formal`` takes 4 to 6 minutes on 4 cores, most of it in the order
proof of the record path. A proof task passes only with a proof. A failed,
undecided or aborted task is a failure, and so is a cover statement that is
not reached.

2. Method
=========

2.1 Wrappers
------------

A wrapper starts the proof in reset and checks from the first clock after it.
The wrapper drives the unit's inputs from free inputs, keeps a small model of
the expected behaviour and states each property as a clocked
``assert property`` of one expression, which both Yosys and Verilator accept.
Assumptions are written the same way with ``assume property``. The RTL is read
with ``SYNTHESIS`` defined, so the unit's own concurrent assertions are left
to simulation. Properties that read internal state use hierarchical
references into the unit, and only registers and nets are read that way,
because Yosys cannot read a memory inside a property.

2.2 Engines
-----------

Properties whose invariant the solver must find are proven with ``abc pdr``.
Properties that come with their own invariant are proven by k-induction with
``smtbmc`` and Yices. Every proof file also has a cover task that reaches the
interesting cases, so that no proof passes on an empty set of traces. The
tasks are listed in the following table.

.. list-table:: Proof tasks
   :header-rows: 1

   * - Proof file
     - Task
     - Size
     - Engine
   * - ``formal/fifo/fifo.sby``
     - ``prove_depth4``, ``prove_depth5``
     - ``DEPTH`` 4 and 5, ``WIDTH`` 8, flops
     - ``abc pdr``
   * - 
     - ``prove_ram_depth4``, ``prove_ram_depth5``
     - ``DEPTH`` 4 and 5, ``WIDTH`` 1025 and 820, RAM
     - ``abc pdr``
   * - ``formal/head/head.sby``
     - ``prove_ch2``, ``prove_ch4``
     - ``NUM_CHANNELS`` 2 and 4, 32-bit index
     - k-induction, depth 6
   * - ``formal/jump_arb/jump_arb.sby``
     - ``prove_safety``, ``prove_progress``
     - Engine latency up to 4 clocks
     - ``abc pdr``
   * - ``formal/ctrl_rec/ctrl_rec.sby``
     - ``prove_framing``, ``prove_order``
     - 2 channels, queues of 1, record FIFO of 4
     - ``abc pdr``
   * - 
     - ``prove_channel_order``
     - 2 channels, queues of 1, record FIFO of 4
     - k-induction, depth 6
   * - 
     - ``prove_hold``
     - 2 channels, queues of 2, record FIFO of 4
     - ``abc pdr``
   * - 
     - ``prove_entry``
     - 2 channels, queues of 2, record FIFO of 4
     - k-induction, depth 8
   * - 
     - ``prove_grant``
     - 2 channels, queues of 1, order queue of 5
     - k-induction, depth 2

2.3 Simulation of the wrappers
------------------------------

Every wrapper is also run in Verilator with random inputs that keep to its
assumptions (``formal/<name>/tb_<name>_formal.sv``). The one-expression
properties run there unchanged, the assumptions are checked as assertions and
a block under ``ifndef FORMAL`` adds temporal forms of the same properties.
Each run counts the events it was written for and fails when they are too
few.

3. glj_fifo
===========

The FIFO is proven at ``DEPTH`` 4 and 5 in both storages, with flops at
``WIDTH`` 8 and with the RAM and its two-word output stage at ``WIDTH`` 1025
and 820 (just over 4,096 bits). In the RAM proofs the data is compared on its
low 8 bits, because every bit of the data path is handled alike. Pushes into
a full FIFO and pops from an empty one are left free, and the unit must
ignore them. The wrapper counts the accepted pushes and pops. It may pick any
pushed element, remember its data and count the elements still ahead of it,
and while the first picked element is inside it may pick a second one. The
properties are listed below.

.. list-table:: FIFO properties
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_count``
     - ``o_count`` equals the accepted pushes less the accepted pops
   * - ``a_full``, ``a_empty``
     - ``o_full`` and ``o_empty`` hold exactly when the count is ``DEPTH``
       and zero
   * - ``a_tracked_at_head``
     - A picked element with no element ahead of it is at the head, with its
       data

Because the picked element is arbitrary, every element leaves after exactly
the elements pushed before it and with its own data. No element is lost or
duplicated, and two picked elements leave in push order.

4. glj_head
===========

The head is proven with ``NUM_CHANNELS`` 2 and 4 at the real 32-bit index.
Arm indices are free 32-bit inputs, so every distance between an armed index
and a channel's index is covered. The wrapper keeps a per-channel model of
the index, the arm and the run mode, written from the start rules of the
interface specification, and compares the unit's outputs with it. The proof
is by k-induction with a base depth of 6, with invariants that equal the
model state to the unit's own registers and to the rows of its arm table. The properties are listed below.

.. list-table:: Head properties
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_tready_outside_reset``
     - ``s_axis_sample_tready`` equals ``i_rst_n`` on every clock, reset
       included
   * - ``a_event_valid``, ``a_event_fields``
     - A start or refusal event is given exactly for the sample that the rule
       picks while an arm is open, with the arm's index and generation. The
       event closes the arm, so an arm gives one start or one refusal unless
       a stop cancels it.
   * - ``a_refusal_only_when_passed``
     - A refusal names an index S with (S − n) mod 2^32 ≥ 2^31 for the
       refused sample's index n, read from the event and ``o_head`` alone
   * - ``a_start_marks_sample``, ``a_start_has_event``
     - A start and the ``start`` flag of the starting sample come together,
       with the active flag and the arm's generation
   * - ``a_head_valid``, ``a_head_sideband``
     - ``o_head`` carries every sample of an existing channel two clocks
       after acceptance, with its index, generation and flags
   * - ``a_index_counts_samples``, ``a_index_own_samples_only``
     - A channel's index counts its own samples and does not change on a
       sample of another channel, or of a channel at or above
       ``NUM_CHANNELS``

The proof covers the safety part of "exactly one start per arm". That the arm
is eventually consumed follows from the rule: the index moves by one per
sample, so one of the next 2^31 samples of the channel either equals the
armed index or has passed it.

5. glj_jump_arb
===============

The arbiter is proven against an abstract jump engine. The engine's
readiness is free, and its only constraint in the safety task is that it
answers only a request that it holds. The properties are listed below.

.. list-table:: Arbiter properties
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_one_outstanding``
     - At most one request is in the engine. A new one is accepted on the
       clock its predecessor's response returns at the earliest.
   * - ``a_accept_is_one_handshake``
     - Every engine accept is exactly one requester handshake
   * - ``a_acq_request_forwarded``, ``a_ctrl_request_forwarded``
     - The engine receives the request of the requester that was served
   * - ``a_acq_first``
     - With both requests present, the control side is not served
   * - ``a_no_idle_grant``
     - A present request is accepted whenever the engine is free and ready
   * - ``a_acq_response_routed``, ``a_ctrl_response_routed``
     - Every response goes to the requester of the request it answers, and
       to that one only
   * - ``a_acq_wait_bounded``, ``a_ctrl_wait_bounded``
     - With the progress assumptions below, an acquisition request waits at
       most L − 1 clocks and a control request at most 2L − 1 clocks, for an
       engine latency of at most L clocks (L = 4 in the proof)

The progress task adds these assumptions: requests are held unchanged until
taken, the engine is ready when it holds nothing and answers within L clocks,
and the acquisition side has one request at a time, as ``glj_replica`` waits
for its response. Cover statements reach both wait bounds, so the bounds are
exact.

6. glj_ctrl_rec
===============

The record path is proven with 2 channels and a record FIFO of 4 words. The
framing, order and channel order tasks use source queues of 1 record, because
``abc pdr`` has not decided them with queues of 2 in 80 minutes since the
record builder took its order queue. ``prove_grant`` also uses queues of 1,
and ``prove_entry`` and ``prove_hold`` use queues of 2.
Records enter with free channel, generation, event
code and run-end flag, and all other fields zero. The wrapper may mark one
offered record of any source with a first mark, and a record offered on a
later clock with a second mark. The second record comes from the same source,
or in the task ``prove_channel_order`` from any source with the channel of
the first. The mark is written into every word of the record. A parser
follows the output stream and finds the record boundaries from the type and
TLAST. The properties are listed below.

.. list-table:: Record path properties
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_known_type``, ``a_tlast_on_last_word``
     - Every record starts with a known type and has TLAST on exactly its
       last word (1 word for an event, 2 for a track and 3 for an acquisition
       record)
   * - ``a_words_of_one_record``
     - Every word of a record carries the marks of its first word, so no
       record is cut or mixed with another
   * - ``a_first_once``, ``a_second_once``
     - A record is sent at most once
   * - ``a_source_order``
     - A source's earlier record is never sent after its later record
   * - ``a_channel_order``
     - A channel's earlier record is never sent after its later record, from
       whichever sources the two come
   * - ``a_stale_dropped``
     - A record whose generation differed from the channel's live generation
       on every clock since it was offered is never sent, unless it ends a run
   * - ``a_entry_balance``, ``a_entry_range``
     - The records offered equal the records taken into the record FIFO, the
       drops counted on ``o_dropped`` and the drops for generation, plus the
       records held in the queues, the candidate and the pending drop count
   * - ``a_word_held``
     - A presented word and its TLAST are held until taken
   * - ``a_grant_order``
     - A record offered on a later clock is never granted into the candidate
       register while an earlier record of the same channel waits

The balance is read from internal signals and proven by k-induction (base
depth 8) with invariants on the candidate and the queue counts. It holds
whatever the order queue contains, because a grant is given only to a source
whose queue holds a record. With the FIFO proof it gives the balance at the
port: every record is sent whole, or dropped whole and counted, or dropped for
its generation. The same balance stated at the port, with a drain check after
32 quiet clocks, is part of the Verilator run only, because ``abc pdr`` does
not decide it in 10 minutes.

The grant order is proven in the task ``prove_grant`` by k-induction (base
depth 2) on positions alone, with source queues of 1 record, because the
solver does not decide queues of 2 within 20 minutes. The wrapper follows each
marked record by the number of records ahead of it in its source queue and the
number of order queue entries ahead of its entry. The invariants state that
the first number equals the marks of its source in the entries ahead, less the
one already served. The order queue is a packed register, so the properties
can read it. With the FIFO proof for the source queues, and the single
candidate and record FIFO after the grant, this gives the channel order at the
port, which ``prove_channel_order`` also states there directly. The Verilator
run drives a second wrapper with the channel marks from the same inputs and
fails when too few marked pairs from two sources are sent.

The channel order at the port is proven in the task ``prove_channel_order``
by k-induction (base depth 6) with source queues of 1 record. ``abc pdr`` did
not decide it in 20 minutes, so the wrapper supplies the invariant. It takes
the grant-order invariants above and follows each marked record further, into
the candidate register at its grant and, by the number of words ahead of its
first word, through the record FIFO. The record position and length of every
FIFO word are kept beside the FIFO as it is written. The invariants listed
below tie the marks in the queue heads, in the candidate and in every FIFO
word that starts a record to this tracking, and order the two marked records
wherever they are. A third wrapper in the Verilator run, with queues of 1,
checks the same invariants as concurrent assertions on random traffic.

.. list-table:: Channel order invariants
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_fifo_level``, ``a_tail_state``
     - The FIFO level and pointers agree, and the last word written ends a
       record exactly when no record is being written
   * - ``a_slot_frame``, ``a_head_position``, ``a_next_position``,
       ``a_pending_words``, ``a_candidate_words``
     - Every FIFO word has a position below its record's length, TLAST on
       the last position, positions that follow each other up to TLAST, the
       output parser's position at the head, and room for the rest of a
       record being written
   * - ``a_head_marks``, ``a_empty_queue_untracked``
     - A queue head carries exactly the marks of the records followed in that
       queue
   * - ``a_candidate_marks``, ``a_candidate_tracked``
     - The candidate carries exactly the marks of the records followed in it
   * - ``a_slot_marks``, ``a_tracked_slot``
     - A FIFO word that starts a record carries exactly the marks of the
       records followed to that word
   * - ``a_one_place``, ``a_chosen_first``, ``a_chosen_second``,
       ``a_second_chosen_after_first``
     - A marked record is in one place at most, and only once chosen
   * - ``a_candidate_order``, ``a_fifo_order``, ``a_seen_order``,
       ``a_first_seen_gone``, ``a_second_seen_gone``
     - The later record is never further along than a first one still
       waiting, and a record sent is no longer held

7. X-start run
==============

7.1 Method
----------

Icarus Verilog 13 cannot parse the RTL of ``glj_top``. The run therefore
elaborates each shipped build with Yosys (``read_slang``, ``proc``, with
``SYNTHESIS`` defined and without optimisation) and simulates the written
netlist, in which every flop without a reset starts unknown as in the RTL.
The constructs that Icarus rejects are listed below.

.. list-table:: RTL constructs rejected by Icarus 13
   :header-rows: 1

   * - Construct
     - Files
   * - Assignment pattern with member names (``'{name: value}``)
     - ``glj_ctrl_pkg.sv``, ``glj_dll.sv``, ``glj_nco.sv``,
       ``glj_agc_words.sv``, ``glj_agc.sv``
   * - Unpacked array parameter
     - ``glj_interp_halfband.sv``, ``glj_cordic.sv``
   * - ``inside`` operator
     - ``glj_ctrl_pkg.sv``
   * - Whole unpacked array assignment, and an enum from a conditional
       without a cast
     - ``glj_head.sv``

7.2 Checks
----------

The testbench ``dv/xstart/tb_xstart.sv`` holds reset for 4 clocks and checks
that ``s_axis_sample_tready``, both TVALID outputs and ``pready`` are low in
reset. The first clock after reset carries a sample and the setup phase of an
ID read, which must complete without wait state and with the ID value. For
over 400 clocks a random sample stream flows while registers are read and
written, a start with a passed index is refused with one event record and the
interrupt, and the interrupt is cleared. The sample indices of two channels
are read back at the end. On every clock after reset
``s_axis_sample_tready``, ``m_axis_gain_tvalid``, ``m_axis_rec_tvalid``,
``m_axis_rec_tlast``, ``pready``, ``pslverr`` and ``o_irq`` must be 0 or 1.

7.3 Result
----------

Every check passes in both builds. ``m_axis_rec_tlast`` is taken from the
output stage of the record FIFO, which has no reset, so ``glj_ctrl_rec``
gates it with the FIFO's empty flag, a reset count. It is therefore low on
every clock without a record word after the first reset edge.
