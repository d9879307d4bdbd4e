..
   ==========================================================================
   formal.rst
   Formal proofs of unit properties
   ==========================================================================

======================================
Hobart-EP Formal Proofs of Unit Blocks
======================================

.. sectnum::

Method
======

The proofs run under SymbiYosys, with the SystemVerilog front end of Yosys
(``read_slang``). Each proof is one ``.sby`` file in ``dv/formal`` and runs in
``BUILD/formal/NAME``. A formal harness instances the unit, drives its inputs
from free values, restricts them where the table below says so, and picks the
watched item (a FIFO entry, a counter, a rule or a tag) as a free constant.

The properties of each unit sit in ``dv/formal/<unit>_props.sv``. Every one is
a clocked assertion of a single expression, so the same text is the formal
property and a concurrent SVA assertion in simulation. For simulation a bind
file (``<unit>_props_bind.sv``) attaches the module to every instance of the
unit with a fixed watched item, and the tests in ``dv/formal/sim`` rerun the
unit testbenches with it. These tests are found by ``make test``.

A proof is either full (``abc pdr``, unbounded) or bounded (``smtbmc`` or
``abc bmc3``) to the depth given, counted in clock cycles from the first
state. A bounded result says only that no trace of that length breaks a
property.

Before ``abc pdr`` the full tracker proofs simplify the model in ABC. ``dc2``
rewrites its logic, and ``scorr`` merges registers and nodes that it proves
equal by induction, which leaves every property as it was. The quarantine and
done proofs repeat both steps once. SymbiYosys asks ``pdr`` for a time-sliced
schedule (``-l``), under which the steps of a run depend on the load of the
machine. One and the same model of the quarantine proof was proved in 7 s in
one run and was still open at the 600 s limit in another. The tracker
proofs give ``-l`` once more, which turns the schedule off, so that every run
takes the same steps. The proof of ``p_done_reported`` keeps the schedule,
because ``scorr`` alone leaves its property constant and ``pdr`` reports a
constant property as undecided without it.

Running
=======

``make formal`` runs every proof, ``JOBS`` at a time, and prints one verdict a
line. It fails when a proof fails, errors, ends undecided or passes the time
limit of 600 s (``HEP_FORMAL_TIMEOUT``). A proof listed in ``FORMAL_XFAIL`` is
a known failure of the design. It must end in a counterexample (XFAIL), and a
pass is reported as XPASS so that its mark can be removed. No proof is listed
today. ``make formal-NAME`` runs one proof. ``make formal-ci`` runs every
proof but those listed in ``FORMAL_NOT_CI``, which lists the full proofs
``cpl_tracker_accept``, ``cpl_tracker_done_once``, ``cpl_tracker_own`` and
``cpl_tracker_done_sent`` (see Completion tags), and is the CI check. The
first three ended at the time limit in the last runs, and the last has
passed in 41 to 446 s, too close to the limit on a loaded machine. Their bounded
versions are in CI. The targets are defined in
``dv/formal/formal.mk``.

Results
=======

The table gives each proof as last run by ``make formal``. The run times are
wall-clock times on eight cores shared with other jobs, two proofs at a time.
Those of the counter and ACL proofs were taken at a load average near 100
and are several times those of an idle machine. The FIFO proofs were timed by
``make formal-fifo_flop`` and ``make formal-fifo_ram`` at a load average near
75, after the push ready became a flop. The ``inval_record`` rows also give the processor time in parentheses,
which is the nearest measure at hand of the time on an idle machine. The
tracker rows were timed after a TX tag could retire through the pair
return and poisoned, UR and CA completions raised reports, by
``make formal-NAME``, two at a time, at a load average of 13 to 26. The
bounded tracker rows and the full ``cpl_tracker_quarantine``,
``cpl_tracker_retire`` and ``cpl_tracker_done_sent`` rows were timed again
the same way, at a low load, after egress gained its sent and drop notices
and the harness its facts of them. The row
of ``cpl_tracker_done_once`` keeps its result from ``make formal`` with
``JOBS`` 2 and ``HEP_FORMAL_TIMEOUT`` at 2,400 s at a load average of 64 to
82, before those changes, because it was not run again. The full proofs of
``cpl_tracker_own``, ``cpl_tracker_accept`` and ``cpl_tracker_done_once``
end undecided (see Completion tags). ``inval_record_release`` and ``inval_record_bound`` by ``make formal-NAME``
at 30 to 40, ``inval_record_bound_bmc`` at 48 to 61. The
whole of ``make formal`` ran in 3 min 33 s with ``JOBS`` 3 at a load average
of 12 to 35 and used 6 min 32 s of processor time.
The two writeback record proofs were timed by ``make formal-NAME`` at a
load average near 70, and the two descriptor pool proofs by ``make formal``
with ``JOBS`` 2 at a load average of 66 to 100. The ring stage event proofs
and the RX DMA order check were timed by ``make formal-NAME`` at a load
average near 60, the MSI-X order proofs at a load average near 54, and the two record pick checks at 41 to 57.

.. list-table::
   :header-rows: 1
   :widths: 20 16 12 14 10 28

   * - Proof
     - Engine
     - Kind
     - Result
     - Time
     - Sizes and limits
   * - ``fifo_flop``
     - ``abc pdr``
     - full
     - proved
     - 3 s
     - ``WIDTH`` 4, ``DEPTH`` 3, flop storage, reset at any cycle
   * - ``fifo_ram``
     - ``abc pdr``
     - full
     - proved
     - 16 s
     - ``WIDTH`` 4, ``DEPTH`` 5, RAM storage with output buffer, reset at
       any cycle
   * - ``stats_reset``
     - ``abc bmc3``
     - bounded, 16
     - no failure
     - 134 s
     - Start in reset, two rows of two-bit counters, events of two functions
       and two counters, no PF reset
   * - ``stats_idle``
     - ``abc bmc3``
     - bounded, 8
     - no failure
     - 64 s
     - Idle start with any values in two rows of eight-bit counters, events
       as ``stats_reset``
   * - ``cpl_tracker_own_bmc``
     - ``abc bmc3``
     - bounded, 40
     - no failure
     - 20 s
     - Two tags per client, three TX line pairs, two functions, 1-bit timer,
       one-line reads, one-beat completions with any header, quiesce of
       functions 0 and 1, no PF reset
   * - ``cpl_tracker_quarantine_bmc``
     - ``abc bmc3``
     - bounded, 40
     - no failure
     - 6 s
     - As ``cpl_tracker_own_bmc``
   * - ``cpl_tracker_accept_bmc``
     - ``abc bmc3``
     - bounded, 40
     - no failure
     - 10 s
     - As ``cpl_tracker_own_bmc``
   * - ``cpl_tracker_retire_bmc``
     - ``abc bmc3``
     - bounded, 40
     - no failure
     - 9 s
     - As ``cpl_tracker_own_bmc``
   * - ``cpl_tracker_done_once_bmc``
     - ``abc bmc3``
     - bounded, 40
     - no failure
     - 9 s
     - As ``cpl_tracker_own_bmc``
   * - ``cpl_tracker_done_sent_bmc``
     - ``abc bmc3``
     - bounded, 40
     - no failure
     - 5 s
     - As ``cpl_tracker_own_bmc``
   * - ``cpl_tracker_own``
     - ``abc pdr`` after ``scorr``
     - full
     - undecided
     - over 600 s
     - As ``cpl_tracker_own_bmc``
   * - ``cpl_tracker_quarantine``
     - ``abc pdr`` after ``scorr`` twice
     - full
     - proved
     - 12 s
     - As ``cpl_tracker_own_bmc``
   * - ``cpl_tracker_accept``
     - ``abc pdr`` after ``scorr``
     - full
     - undecided
     - over 600 s
     - As ``cpl_tracker_own_bmc``
   * - ``cpl_tracker_retire``
     - ``abc pdr`` after ``scorr``
     - full
     - proved
     - 56 s
     - As ``cpl_tracker_own_bmc``
   * - ``cpl_tracker_done_once``
     - ``abc pdr`` after ``scorr`` twice
     - full
     - undecided
     - over 2,400 s
     - As ``cpl_tracker_own_bmc``
   * - ``cpl_tracker_done_sent``
     - ``abc pdr`` after ``scorr``
     - full
     - proved
     - 107 s to 176 s
     - As ``cpl_tracker_own_bmc``
   * - ``inval_record_release``
     - ``smtbmc`` yices
     - full (k-induction, 8)
     - proved
     - 4 s (3 s)
     - Eight command slots, two pin slots, commands in any cycle, egress
       waits of up to 15 cycles, PF reset with no record in flight
   * - ``inval_record_bound``
     - ``smtbmc`` yices
     - full (k-induction, 8)
     - proved
     - 3 s (3 s)
     - As ``inval_record_release``, ``BOUND`` 264
   * - ``inval_record_bound_bmc``
     - ``abc bmc3``
     - bounded, 56
     - no failure
     - 101 s (39 s)
     - As ``inval_record_release`` with egress waits of up to one cycle,
       ``BOUND`` 40
   * - ``queue_mgr_order``
     - ``smtbmc`` bitwuzla
     - full (k-induction, 3)
     - proved
     - 25 s (11 s)
     - ``hep_queue_mgr_wb`` at full size (eight records), ring stage
       modelled by its latencies, translation answers only for a waiting
       record, egress, quiesce and PF reset free in every cycle
   * - ``queue_mgr_order_bmc``
     - ``abc bmc3``
     - bounded, 24
     - no failure
     - 9 s (7 s)
     - As ``queue_mgr_order``, without the facts of the harness
   * - ``queue_mgr_order_bound``
     - ``abc bmc3``
     - bounded, 40
     - no failure
     - 33 s (12 s)
     - As ``queue_mgr_order`` with egress and translation port waits of up to
       one cycle, translation answers within two, loads at most one in 8
       cycles, ``BOUND`` 16
   * - ``queue_mgr_order_send``
     - ``abc bmc3``
     - bounded, 72
     - no failure
     - 133 s (41 s)
     - As ``queue_mgr_order_bound`` with loads in any cycle, ``SEND_BOUND``
       56
   * - ``queue_mgr_order_xreq``
     - ``abc bmc3``
     - bounded, 48
     - no failure
     - 35 s (8 s)
     - As ``queue_mgr_order_send``, ``XREQ_BOUND`` 14
   * - ``queue_mgr_pool``
     - ``smtbmc`` bitwuzla
     - full (k-induction, 3)
     - proved
     - 50 s (17 s)
     - ``hep_queue_mgr_ring`` with two pairs (four rings), eight chunks of
       which four are shared, rings of up to 32 descriptors, ring pickers
       and timer scan cut, every input and the PF reset free in every cycle
   * - ``queue_mgr_pool_bmc``
     - ``smtbmc`` bitwuzla
     - bounded, 12
     - no failure
     - 72 s (24 s)
     - As ``queue_mgr_pool``
   * - ``queue_mgr_event``
     - ``smtbmc`` bitwuzla
     - full (k-induction, 3)
     - proved
     - 4 s (3 s)
     - As ``queue_mgr_pool``, commits and retires free in every cycle
   * - ``queue_mgr_event_bmc``
     - ``abc bmc3``
     - bounded, 12
     - no failure
     - 9 s (4 s)
     - As ``queue_mgr_event``, without the facts of the harness
   * - ``dma_tx_pool``
     - ``smtbmc`` bitwuzla
     - full (k-induction, 3)
     - proved
     - 11 s
     - ``hep_dma_tx_chunk_pool`` with eight chunks, reserves, takes and
       returns free in every cycle within the rules of its users
   * - ``dma_tx_pool_bmc``
     - ``smtbmc`` bitwuzla
     - bounded, 16
     - no failure
     - 44 s
     - As ``dma_tx_pool``
   * - ``dma_rx_order_bmc``
     - ``abc bmc3``
     - bounded, 22
     - no failure
     - 47 s (34 s)
     - ``hep_dma_rx`` with two contexts, issue and finish queues of two,
       frames of any length from both ports, every other input free in
       every cycle, buffer reads answered after two cycles
   * - ``irq_order``
     - ``abc pdr``
     - full
     - proved
     - 32 s (24 s)
     - ``hep_irq`` with one VF (40 entries), table and setting RAMs cut,
       every input free in every cycle
   * - ``irq_order_bmc``
     - ``abc bmc3``
     - bounded, 20
     - no failure
     - 22 s (18 s)
     - As ``irq_order``
   * - ``acl_commit``
     - ``smtbmc`` yices
     - bounded, 9
     - no failure
     - 68 s
     - ``NUM_RULES`` 16 (two groups of 8), any key, any register traffic, PF
       reset at any cycle

At the full 256 rules the model preparation of ``acl_commit`` in Yosys ran
past the 600 s limit, so the proof runs at 16 rules. Below 32 rules the ACL
splits its rules into two groups, so both encode stages and the action
history are in the proof, with groups of 8 rules instead of 16.

Properties
==========

FIFO
----

Both storage modes of ``hep_fifo`` are proved with the same properties. One
entry, chosen freely, is followed from push to pop together with the number of
entries in front of it. Its data must be the data popped when it reaches the
head, which rules out loss, duplication and reordering of any entry.

The synchronous clear ``clear_i`` is a free input of the harness. While it is
high, ``push_ready_o`` and ``pop_valid_o`` are low, and the FIFO is empty in
the next cycle. The port defaults to low, so instances that never clear leave
it unconnected. ``push_ready_o`` leaves a flop that reset clears, gated only by
``clear_i``, so it opens in the second cycle after reset. The properties
follow that cycle with a flop of their own.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Property
     - Statement
     - Checker assertion
   * - ``p_tracked_order``
     - The followed entry leaves with its own data, after exactly the entries
       pushed before it.
     - new, ``hep_fifo_props``
   * - ``p_tracked_inside``
     - The followed entry is inside the FIFO until it leaves.
     - new, ``hep_fifo_props``
   * - ``p_count_exact``
     - ``count_o`` equals pushes less pops since reset or the last clear.
     - ``a_count_step``
   * - ``p_count_range``
     - ``count_o`` never exceeds ``DEPTH``.
     - ``a_count_range``
   * - ``p_push_ready``
     - ``push_ready_o`` is low in the first cycle after reset, and from the
       second on it is high exactly when the FIFO is neither full nor being
       cleared.
     - ``a_ready_first_closed`` and ``a_ready_rule``
   * - ``p_pop_not_empty``
     - ``pop_valid_o`` is never high on an empty FIFO.
     - ``a_no_pop_empty``
   * - ``p_pop_hold``
     - A refused output stays valid with the same data unless a clear comes.
     - ``a_pop_hold``
   * - ``p_no_bubble``
     - After a pop that leaves entries in the FIFO, ``pop_valid_o`` is high in
       the next cycle.
     - ``a_no_bubble``
   * - ``p_pop_follows``
     - An entry is offered within two cycles of the FIFO holding one.
     - ``a_pop_follows``
   * - ``p_clear_closed``
     - Both ports are closed while ``clear_i`` is high.
     - ``a_clear_closed``
   * - ``p_clear_empties``
     - The count is zero and no entry is offered in the cycle after a clear.
     - ``a_clear_empties``
   * - ``p_reset_closed``
     - Both ports are closed and the count is zero during reset.
     - ``a_reset_closed``

``p_reset_closed`` is asserted in the harness only. In simulation
``a_reset_closed`` holds it from the second cycle of reset, because a run that
starts in reset sees no reset edge.

Before a push could enter the output buffer beside the last RAM read, the RAM
storage failed ``p_no_bubble`` at cycle 9 of a bounded run outside the make
targets. The FIFO testbench also checks in both modes that ``pop_valid_o`` is
high exactly when its reference queue holds an entry.

Counters
--------

The harness of ``hep_stats`` watches one function and one counter, both free.
Events use the watched function and counter and one other of each, which
exercises the forwarding between slots of the same row and of different rows.
The reference count is the number of events accepted for the watched counter
since the row was cleared.

The unit takes its row count and counter width as parameters, and both proofs
use two rows. From reset (``stats_reset``) the counters are two bits wide, so
the carry from the low half into the high half comes with the second event and
the wrap with the fourth, well within the depth of 16. From an idle unit
(``stats_idle``) no slot, clear or snapshot is in flight, the eight-bit
counters hold any values, and the reference count starts at the watched
counter's value. Every such state is reachable by counting. A depth of 8 is
the shortest that takes a snapshot request through to a register read of its
result.

An earlier form of the fresh-data proof failed on three snapshot requests for
one row, the second in the cycle in which the first took its slot and the
third two cycles later. The one-bit request tag of ``hep_stats`` had then come
back to the value of the first slot, which was captured while the third
request's slot was still in flight, so done was raised with a row read before
the last request. The carry into the high half in that trace came from the
free start values and played no part. This was a fault of the design. The tag
is now three bits wide, because at most four requests fit between a slot's
take and its capture, and ``stats_snap_repeat`` in ``dv/unit/stats`` shows the
case in simulation. The proof from reset had timed out at full size, where the
clear engine alone takes 65 cycles, and is now run at two rows.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Property
     - Statement
     - Checker assertion
   * - ``p_snapshot_exact``
     - A snapshot slot of the watched function leaves the pipeline with the
       watched counter equal to the events accepted before the slot was taken.
     - new, ``hep_stats_props``
   * - ``p_snapshot_fresh``
     - A register read of the watched counter, while the snapshot of the
       watched function is done, returns the count at the first slot taken
       after the last snapshot request.
     - new, ``hep_stats_props``

Completion tags
---------------

The harness of ``hep_cpl_tracker`` reduces the unit by its parameters: two
tags for each of the three clients, a TX share of four lines in three pairs,
two functions and a 1-bit timer. One tag per client is not possible, because
the tag index of a client then has no bits. The pair free list fills in three
cycles, so grants start at once. Each client holds a request for one line
until it is granted, and releases a tag once, after its done event.
Completions have one beat, with every header field free, so unexpected,
error, malformed, poisoned and late completions all occur. The completion
timeout register can be written with any value at any cycle, and the timer
wraps. The watched tag is a free constant.

Egress is modelled by one flag per tag, which is set in the cycle after the
grant and cleared by the sent or drop notice of the tag. A notice is given
only for a tag whose flag is set, never both notices for one tag in one
cycle, and none in a PF reset, as egress gives them.

The properties fall into six groups, and each group is one proof, named in
the table below. The proofs take the groups in the order of the table. Each
proof asserts its own group and assumes the groups before it, which are
proved without it, so no proof rests on a property that it proves itself.
The harness parameters ``CHECK`` and ``ASSUME`` select the groups.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Property
     - Statement
     - Checker assertion
   * - ``p_grant_free``
     - Ownership (``cpl_tracker_own``). The watched tag is never granted
       between its grant and its retirement.
     - new, ``hep_cpl_tracker_props`` (``assert_walk_tag_free`` and
       ``assert_desc_tag_free`` check the free bitmap only)
   * - ``p_grant_pool``
     - Ownership. The watched tag is granted only from the pool.
     - new, ``hep_cpl_tracker_props``
   * - ``p_grant_single``
     - Ownership. No two clients are granted the watched tag in one cycle.
     - new, ``hep_cpl_tracker_props``
   * - ``p_pool_exact``
     - Ownership. The watched tag is in the pool exactly when no read holds it
       and it is not in quarantine, so no tag is lost or granted twice.
     - new, ``hep_cpl_tracker_props``
   * - ``p_quarantine_after_timeout``
     - Quarantine (``cpl_tracker_quarantine``). The watched tag is in
       quarantine only after a timeout of its read.
     - new, ``hep_cpl_tracker_props``
   * - ``p_reuse_after_quarantine``
     - Quarantine. After a timeout, the watched tag is granted again only when
       at least the least ``CPL_TIMEOUT`` value held since the timeout has
       passed.
     - new, ``hep_cpl_tracker_props``
   * - ``p_timeout_after_sent``
     - Quarantine. The watched tag times out only after its sent notice, and
       no earlier than the least ``CPL_TIMEOUT`` value held since the notice.
     - ``assert_timeout_after_sent`` (the sent flag and the notice timing)
   * - ``p_accept_owner``
     - Completion (``cpl_tracker_accept``). Completion data for the watched tag
       is taken only while a read holds it and has not finished.
     - new, ``hep_cpl_tracker_props``
   * - ``p_stray_unexpected``
     - Completion (``cpl_tracker_accept``). Any other completion for the
       watched tag, in quarantine or free, is reported as unexpected.
     - new, ``hep_cpl_tracker_props``
   * - ``p_retire_after_end``
     - Retirement (``cpl_tracker_retire``). The watched tag retires only while
       allocated and after its last completion or timeout has been reported.
     - new, ``hep_cpl_tracker_props`` (``assert_retire_after_last`` checks
       the ``expecting`` flag)
   * - ``p_done_once``
     - Done (``cpl_tracker_done_once``). The watched tag has at most one done
       event per allocation, sent to the client it was granted to.
     - new, ``hep_cpl_tracker_props`` (``assert_done_once`` checks the
       ``done_sent`` flag)
   * - ``p_done_reported``
     - Done (``cpl_tracker_done_sent``). Every finish of the watched tag that
       is not orphaned by a quiesce is reported to its owner in the next cycle.
     - new, ``hep_cpl_tracker_props``
   * - ``p_drop_status``
     - Done (``cpl_tracker_done_sent``). A finish of the watched tag carries
       ``RD_WITHDRAWN`` exactly when egress dropped its read. A dropped read
       that ended with ``RD_TIMEOUT`` would fail ``p_timeout_after_sent``,
       which this proof assumes, so it is caught by the quarantine proof.
     - ``assert_withdrawn_unsent`` (against the sent flag of the tag)

In simulation the bind watches tag 80, the first descriptor tag, which
``cpl_late_reuse`` times out and reuses after its quarantine.

The ownership proof also asserts the helper invariants below. They state
facts of the pair return and of held timeout reports, so that ``pdr`` does
not have to find them. They are asserted in the same run as the ownership
properties and are never assumed, and each is also an assertion of the bound
checker, so that the unit tests check it for every tag.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Helper
     - Statement
     - Checker assertion
   * - ``h_back_tx``
     - The tag named by the pair return is a TX tag.
     - ``assert_back_tag_tx``
   * - ``h_back_owned``
     - The tag named by the pair return is allocated, expects no completion,
       and has been released or is an orphan.
     - ``assert_back_tag_owned``
   * - ``h_held_ended``
     - While a timeout report is held on the watched tag, outside a PF
       reset, the tag is allocated and expects no completion.
     - ``assert_held_report_ended``, for every tag

The quarantine and done proofs also assert the harness facts below, which
relate the notices to the state of the watched tag. They are proved in the
same runs and never assumed. With them ``cpl_tracker_quarantine`` and
``cpl_tracker_done_sent`` are proved in 9 s to 12 s and 107 s to 176 s
(``make formal-NAME``, two runs each), where without them the first ended at the 600 s limit and the
second took 538 s. The other proofs leave the facts out, because
``cpl_tracker_retire`` with them passed the 600 s limit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Fact
     - Statement
   * - Egress
     - While the watched tag waits at egress it is neither free nor in
       quarantine, no notice of it is in the decode flops, and it is loading
       or allocated, expecting data and not sent.
   * - Notice in flight
     - A decoded notice names an allocated tag that expects data and is not
       sent, and an allocated, expecting tag that is not sent waits at egress
       or has a notice in flight.
   * - Notice record
     - The sent bit of the allocated tag matches the sent notice seen by the
       properties, an unsent tag that expects no data was dropped, and a
       tag holds ``RD_WITHDRAWN`` if and only if it was dropped.
   * - Timeout status
     - Only the sweep gives ``RD_TIMEOUT`` and only a drop gives
       ``RD_WITHDRAWN``, so no completion finish in the intake delay line or
       the finish hold carries either, and a tag with ``RD_TIMEOUT`` was sent,
       not dropped, and has timed out after its sent notice.
   * - Finish in flight
     - A finish of the watched tag in the delay line or the hold, or a
       deferred one, belongs to an allocated, finishing tag that was not
       dropped.

Each group has a bounded check of 40 cycles (``cpl_tracker_<group>_bmc``)
and a full proof, and ``make formal``, which CI runs, runs both. Since the grants
were registered and the completion header decoded to one flop per tag, the
full proofs of ``p_accept_owner`` and ``p_stray_unexpected``
(``cpl_tracker_accept``) and of ``p_done_once``
(``cpl_tracker_done_once``) end undecided after 2,400 s, where the design
before that change took 145 s and 172 s at a load average of 45 to 67.
``make formal`` therefore fails on them, and ``make formal-ci`` leaves them
out. The full proofs of the retirement group and of
``p_done_reported`` assume one or both of these groups, so they rest on
properties that are now proved only to 40 cycles.

The full ownership proof (``cpl_tracker_own``) took 37 s to 293 s before a
TX tag could retire through the pair return and before poisoned, UR and CA
completions raised reports. With both changes it ends undecided at the
600 s limit, with ``pdr`` stalled near frame 23 while the clause counts of
its middle frames keep growing. The table below gives the runs made to find
whether the proof is hard or false. Each ran ``dc2``, ``scorr``, ``dc2`` and
``pdr`` without the time-sliced schedule, as the ``.sby`` file does. The
first two rows gave these commands to ABC by hand, on the model that
SymbiYosys builds from the design at that point, and the others ran the
``.sby`` file or a copy of it with another limit or depth. The
report changes alone already stall the proof, so the pair return is not its
only cause. No run found a counterexample.

.. list-table::
   :header-rows: 1
   :widths: 46 24 30

   * - Model
     - Result
     - Time
   * - Before both changes
     - proved
     - 31 s
   * - Report changes, no pair return
     - undecided, frame 18
     - stopped after 69 s
   * - Both changes, limit raised to 1,500 s
     - undecided, frame 23
     - stopped after 914 s
   * - Both changes, with the helper invariants
     - undecided, frame 30
     - over 600 s (the limit)
   * - As the row above, with the function and line count of the harness
       requests folded into their ranges instead of assumed
     - undecided, frame 25
     - stopped after 416 s
   * - Both changes, ``abc bmc3`` to 80 cycles
     - no failure
     - 21 s

The helper invariants are kept, because they hold and the unit tests
now check them, but they did not close the proof. The bounded check
``cpl_tracker_own_bmc`` stays at 40 cycles. Every later full tracker proof
assumes the ownership group, so each of them now rests on properties that
are proved only to 40 cycles.

A bounded check assumes the earlier groups
only within its own 40 cycles, where the earlier bounded checks hold, so the
bounded checks do not rest on the full proofs. The full proofs run at the
sizes above. With ``abc pdr`` alone they took 62 s to 247 s of processor time
and the proof of ``p_done_reported`` had not ended after 600 s. After the
simplification described under Method they took 9 s to 48 s of processor
time, before the change above.

At a 1-bit timer ``CPL_TIMEOUT`` is 0 or 1, and a tag cannot be granted again
in the cycle after its timeout, so ``p_reuse_after_quarantine`` cannot fail at
these sizes. The end of a quarantine is checked by ``p_pool_exact``,
and ``p_grant_pool`` together, which keep a tag in quarantine out of the pool
and out of every grant.

The earlier single proof of all groups, at a 2-bit timer and with TX reads of
up to eight lines, passed once in 134 s of wall-clock time and 89 s of
processor time and reached the 600 s limit in later runs at load averages of
40 to 97. Split into four groups at those sizes, the ownership proof
passed in 30 s of processor time, and the other three reached the 600 s limit
at a load average near 85, with and without the ownership group assumed. The
timer and the read length were then cut to the sizes above.

The harness drives no PF reset, so the flush of finishes in flight at a PF
reset is checked only by the unit test ``cpl_pf_reset_race``.

Invalidation records
--------------------

An invalidation command holds a slot of ``hep_xlate_inval`` from its
acceptance to its record. After its pass through the lookup pipeline the slot
waits for the release of every pin in its snapshot, and a record engine then
writes the records of waiting slots whose snapshot is empty, in round robin. The
properties below are held for every slot in simulation. Their bound
``BOUND`` is 511 there, counted from the first cycle in which the snapshot is
empty, so the record data is accepted by egress within 512 cycles of the last
release. A quiesce or reset of the PF holds records back by design and
restarts the count.

The properties are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Property
     - Statement
     - Checker assertion
   * - ``p_record_after_release``
     - A record is in flight for a slot only while the slot waits with an
       empty snapshot.
     - new, ``hep_xlate_inval_props``
   * - ``p_record_turn``
     - While a slot waits with an empty snapshot, at most seven records of
       other slots start.
     - new, ``hep_xlate_inval_props``
   * - ``p_record_bound``
     - A slot that waits with an empty snapshot has its record accepted by
       egress within ``BOUND`` cycles.
     - new, ``hep_xlate_inval_props``
   * - ``p_record_master``
     - A record starts only in a cycle after one in which the PF's Bus Master
       Enable was set. A clear of the bit restarts the count of
       ``p_record_bound``.
     - new, ``hep_xlate_inval_props``

The tests in ``dv/formal/sim/xlate`` rerun five unit tests of the translation
unit (``inval_pin``, ``queue_full``, ``random``, ``pf_flr`` and
``gen_wrap``) with the bind. All three properties hold in them.

The harness ``hep_xlate_inval_formal`` runs the unit with two pin slots
(parameter ``PIN_SLOTS``) and its eight command slots. The pipeline is free
but reports each issued command once, egress takes each record and data beat
within ``EGRESS_WAIT`` cycles, commands come at most one in ``CMD_GAP``
cycles, and a PF reset comes only while no record is in flight. The harness
also asserts facts of the unit that make the properties inductive: the issue
queue between head and tail holds each queued slot exactly once, its count
matches the queued slots, a record in flight belongs to a waiting slot whose
snapshot is empty, and the record arbiter points one past the slot of the
record in flight. Two more facts bound the wait of the watched slot and are
described below.

``inval_record_release`` proves ``p_record_after_release``,
``p_record_turn`` and these facts in full, by k-induction of depth 8, with
commands in any cycle and egress waits of up to 15 cycles.
``inval_record_bound`` adds ``p_record_bound`` at the bound derived below.
The depth of 8 lets the base case reach a record of a slot that was accepted
after reset, which a depth of 4 does not, so ``inval_record_early`` is caught
there.

Record bound at reduced size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine writes one record at a time. With egress waits of at most W
cycles, a record takes its start cycle, at most W + 1 cycles until egress
takes the request and at most W + 1 cycles until it takes the data beat. The
next record can start in the following cycle, so one record holds the engine
for at most 3 + 2W cycles from start to start. A slot that becomes ready lets
at most seven other records start first, because each grant to another slot
moves the round-robin pointer closer to it, and the first of them can start in
the same cycle. Its own data beat is accepted at most 2 + 2W cycles after its
own start. The last release comes one cycle before the snapshot is empty, so
the record is written at most

N = XL_CMDS × (3 + 2W) = 8 × (3 + 2W)

cycles after the last release. The proofs allow W = 15, so N is 264 and
``inval_record_bound`` proves ``p_record_bound`` with ``BOUND`` 264. The unit
has the same eight command slots at full size, so the 512 cycles of the
specification hold as long as egress takes each request and data beat of a
record within 30 cycles (8 × 63 = 504). That wait is set by the egress
arbitration and has no proof.

The induction rests on two facts of the harness about the watched slot. The
first adds to its age the longest wait still possible: the rest of the
record in flight at W-cycle waits, one whole record for each slot that the
pointer places ahead of it, and its own record. This sum stays below
``BOUND`` and falls by at least one in every cycle. The second adds the
records that have passed the slot to the slots still ahead of the pointer and
stays below eight. With ``BOUND`` 263 the first fact fails in the induction
step.

The bound is exact. ``inval_record_bound_bmc`` checks the properties with
egress waits of at most one cycle, where N is 40, to a depth of 56 cycles.
The check runs without the facts of the harness, so that a planted fault is
reported against the property it breaks. A run of it at ``BOUND`` 39 ended in
a counterexample of ``p_record_bound`` at step 50, so the depth of 56 covers
that trace with six cycles to spare.

The stream of commands that could hold back a record under a fixed priority
is covered by ``p_record_turn``. Commands may come in every cycle and the
pipeline may finish any issued slot, so the slots around a ready slot are
refilled as fast as the unit allows, and the ready slot still has its record
started after at most seven others.

Writeback order
---------------

An RX frame's data writes must precede the descriptor writeback that reports
it, and the writeback must precede the ring's MSI-X message. All three are
posted requests and egress keeps one order of acceptance, so the order holds
on the link when each request is made only after egress has accepted the one
before it. The order is kept in three steps:

1. RX DMA reports a frame's descriptor to the queue manager
   (``dmarx_qmgr_done``) only after egress has accepted the frame's data
   writes. TX DMA reports a descriptor when it has finished its frame.
2. ``hep_queue_mgr_data`` marks the reported descriptor done, and a
   writeback check of the ring loads a record of ``hep_queue_mgr_wb`` with
   the run of done descriptors from head. ``hep_queue_mgr_wb`` requests the
   write of a record only after its load, and queues the record's commit
   when egress accepts the write request.
3. The ring stage advances head and raises the writeback event for
   ``hep_irq`` only when it takes a commit without error. A commit with
   error, after a failed translation, raises a ring error instead.

The proofs cover step 2 from the load of a record to its commit, in
``hep_queue_mgr_wb``, the smallest unit that holds both orders of that step.
The unit runs at its full size of eight records. Its harness
``hep_queue_mgr_order_formal`` watches one record, chosen freely, from the
take by the ring stage to the take of its commit. The ring stage is modelled
by its latencies, which are assumptions of the proofs: the select takes one
operation a cycle and a commit ahead of a check, a taken record is released
two cycles later if its check does not go ahead and is otherwise loaded or
dropped five cycles after the take, and a committed record is released two
cycles after the take of its commit. Translation answers a writeback context
only while its record waits for the answer. Egress, the translation port,
quiesce requests and the PF reset are free in every cycle.

The properties are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Property
     - Statement
     - Checker assertion
   * - ``p_request_loaded``
     - A write request of the watched record is shown only after the record
       was loaded since its take, and only until egress accepts it once.
     - new, ``hep_queue_mgr_order_props``
   * - ``p_request_count``
     - The request's byte count is 16 times the descriptor count of the load.
     - new, ``hep_queue_mgr_order_props``
   * - ``p_commit_accepted``
     - A commit without error of the watched record is at the head of the
       commit queue only after egress accepted its write request, and once
       per acceptance.
     - new, ``hep_queue_mgr_order_props``
   * - ``p_commit_exact``
     - That commit carries the ring and descriptor count of the load, which
       become the event's ring and frame count.
     - new, ``hep_queue_mgr_order_props``
   * - ``p_request_bus_master``
     - A write request is newly presented only if its function had Bus Master
       Enable two cycles earlier at the unit's input, so none is from the
       third cycle after the bit falls.
     - new, ``hep_queue_mgr_order_props``
   * - ``p_writeback_bound``
     - A loaded record whose function is not quiesced and whose translation
       has not failed has its write request accepted by egress within
       ``BOUND`` cycles of the load.
     - new, ``hep_queue_mgr_order_props``
   * - ``p_send_turn``
     - While the watched record is ready to send and its function is not
       quiesced, at most seven writes of other records start.
     - new, ``hep_queue_mgr_order_props``
   * - ``p_send_bound``
     - Such a record starts its write within ``SEND_BOUND`` cycles.
     - new, ``hep_queue_mgr_order_props``
   * - ``p_xreq_turn``
     - While the watched record waits to ask for its translation and its
       function is not quiesced, at most seven translation requests of other
       records are picked.
     - new, ``hep_queue_mgr_order_props``
   * - ``p_xreq_bound``
     - Such a record has its translation request picked within
       ``XREQ_BOUND`` cycles.
     - new, ``hep_queue_mgr_order_props``

The harness also asserts facts of the unit that make the first four
properties inductive. The commit queue holds at most one entry per record,
and only of committed records, and its count matches head and tail. A record
in the check pipeline is reserved and appears there once, and the record
pick offers only free records. The translation request and the write
request in flight belong to records in the matching state, and the watched
record's table entry agrees with its load. An accepted write of the watched
record keeps exactly one entry in the commit queue until the ring stage takes
it, so no accepted writeback loses its commit. ``queue_mgr_order`` proves the
four properties and the facts in full, by k-induction of depth 3.
``queue_mgr_order_bmc`` checks the four properties to a depth of 24 cycles
without the facts, so that a planted fault is reported against the property
it breaks.

``queue_mgr_order_bound`` checks ``p_writeback_bound`` to a depth of 40
cycles, without the facts, with egress and the translation port taking each
request and data beat within one wait cycle, translation answering within
two cycles and a record loaded at most once in 8 cycles. One write holds the
engine for at most 8 cycles at these waits, from its start to the next start,
so the loads do not outrun the engine.

The least bound follows from the path of a record of a VF function. Loaded in
cycle t, it asks for translation from t + 2, its request is taken by t + 4
and answered by t + 7, so it is ready at t + 8. A write that started before
then has ended by t + 8, because the previous load came at least 8 cycles
earlier, so the record starts at once and egress takes its request by
t + 11. That is 10 cycles after the first cycle of its wait, and ``BOUND`` 11
is the least that holds. The check with ``BOUND`` 10 ended in a
counterexample at step 19 with this path and no other record, and
``BOUND`` 11 to 16 passed. CI runs ``BOUND`` 16, which took 12 s of
processor time, against 41 s at ``BOUND`` 12 and 65 s at ``BOUND`` 11.

Record picks
~~~~~~~~~~~~

The write engine and the translation request each pick among the waiting
records in round robin, starting one past the record picked last. Every pick
of another record moves the pointer closer to a waiting record, so at most
seven others are picked ahead of it, as ``p_send_turn`` and ``p_xreq_turn``
state. A picked record leaves the ready state in the engine's read cycle,
one cycle after its pick, and that cycle is not counted as a wait.

With egress waits of at most W cycles, one write holds the engine for at
most 5 + 3W cycles from its start to the next start: the start cycle, the
payload read, the request and two data beats, each of the last three with up
to W waits. A record that becomes ready in cycle r either finds the engine
free, so that at most seven other writes start from cycle r on, or finds a
write started before r. The pointer has then passed the record in flight,
and at most six others start after it. The record therefore starts within

SEND_BOUND = 7 × (5 + 3W)

cycles. A translation request is held in one register until the port takes
it, after at most W wait cycles, and the next pick is loaded in the cycle of
the take. Picks are then at most W + 1 cycles apart, and

XREQ_BOUND = 7 × (W + 1).

``queue_mgr_order_send`` and ``queue_mgr_order_xreq`` check the two pairs of
properties with loads in any cycle and the waits of
``queue_mgr_order_bound``. At W = 1 ``SEND_BOUND`` is 56 and ``XREQ_BOUND``
is 14. The checks run without the facts of the harness, and whether the
bounds are the least was not checked. All four properties together passed
to a depth of 72 cycles in one run of 421 s, which is past the 600 s limit
at a heavier load, so CI runs them as two checks and the translation pair to
48 cycles only.

The tests in ``dv/formal/sim/queue_mgr_order`` rerun eight scenarios of the
queue manager testbench (traffic of VF rings with slow translations, egress
backpressure, errors, function reset, PF FLR, rings of 8, TX hold, and eight
rings written back under slow egress with a ``QM_WB_TIMER`` of 4 cycles) with
the bind, which watches all eight records with ``BOUND``, ``SEND_BOUND`` and
``XREQ_BOUND`` of 4095. All nine properties hold in them.

Step 1 is checked in ``hep_dma_rx``, the smallest unit that holds both the
end of a frame and the frame's writes on the egress port. The unit runs with
two contexts, an issue queue of two writes and a finish queue of two records.
Its harness ``hep_dma_rx_order_formal`` watches one context, chosen freely.
The function controls, frames of any length from both ports, descriptor and
translation answers, register traffic and the ready signals of egress, the
queue manager and the statistics unit are free in every cycle. The one
assumption of a neighbour is that a port answers each packet buffer read two
cycles after it is issued, as the port's buffer does.

A write of a context is open from its pick by the write scheduler until
egress takes the last data beat of its TLP. The properties keep the write
requests that egress has accepted and whose data is not complete, in the
order of acceptance, because egress takes the data beats of accepted
requests in that order. A context ends a frame when the finish arbiter
pushes the frame's record into the finish queue. The report to the queue
manager (``dmarx_qmgr_done``) leaves that queue in order, and ``hep_fifo``
is proved to keep its order (``fifo_flop`` and ``fifo_ram``), so the report
of a frame follows its end. The properties are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Property
     - Statement
     - Checker assertion
   * - ``p_finish_sent``
     - The watched context ends a frame only when egress has taken the last
       data beat of every write picked for it.
     - new, ``hep_dma_rx_order_props``
   * - ``p_sent_picked``
     - A write of the watched context completes on egress only after it was
       picked.
     - new, ``hep_dma_rx_order_props``
   * - ``p_data_open``
     - Egress takes a data beat only while an accepted write request has
       data left.
     - new, ``hep_dma_rx_order_props``
   * - ``p_open_room``
     - At most four accepted writes per context have data left.
     - new, ``hep_dma_rx_order_props``

``dma_rx_order_bmc`` checks the four properties to a depth of 22 cycles. The
shortest trace in which the watched context ends a frame that it has written
is 17 cycles long, found by the cover statement of the harness in a run in
cover mode outside the make targets, so the check holds the end of a first
frame and the writes of a second. The check is bounded because no full proof
was reached. ``abc pdr`` was stopped after 110 s without a result, at frame
31, and step 24 of the bounded check alone took 97 s. A full proof needs facts that
tie the open writes of the properties to the issue queue, the payload
command queue and the beat queue of ``hep_dma_rx_read``, and these facts
have not been written.

Step 3 is proved in ``hep_queue_mgr_ring``, which holds the select that takes
a commit from ``hep_queue_mgr_wb`` and the ring stage that raises the event.
The harness ``hep_queue_mgr_event_formal`` runs the unit with the sizes, the
environment and the cut ring pickers of the descriptor pool harness, with
commits and retires free in every cycle. The properties follow each commit
and retire that the select takes through the two cycles to the ring stage,
and a PF reset clears them as it clears the pipeline. An event toward
``hep_irq`` carries no kind, so it is named by the operation it follows. The
properties are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Property
     - Statement
     - Checker assertion
   * - ``p_event_taken``
     - An event is raised only two cycles after the select took a commit or
       a retire, with no PF reset in between.
     - new, ``hep_queue_mgr_event_props``
   * - ``p_event_writeback``
     - An event that follows a commit without error carries the commit's
       descriptor count as its frame count. This is the writeback event.
     - new, ``hep_queue_mgr_event_props``
   * - ``p_event_error``
     - An event that follows an operation with error carries a frame count
       of 1. This is the ring error event.
     - new, ``hep_queue_mgr_event_props``
   * - ``p_event_kind``
     - No event follows a retire without error.
     - new, ``hep_queue_mgr_event_props``

The harness also asserts that the properties' record of a taken operation
matches the operation registers of the select and of the ring stage.
``queue_mgr_event`` proves the properties and this fact in full, by
k-induction of depth 3, and ``queue_mgr_event_bmc`` checks the properties to
a depth of 12 cycles without the fact, for the planted faults. The event
leaves the queue manager through a ``hep_fifo`` in order.

The tests in ``dv/formal/sim/queue_mgr_event`` rerun seven scenarios of the
queue manager testbench with the bind, and those in
``dv/formal/sim/dma_rx_order`` rerun six scenarios of the RX DMA testbench
(mixed frames at both payload sizes, egress backpressure, short frames,
quiesce and port stalls) with the bind on all 32 contexts. All properties
hold in them.

The writeback event reaches ``hep_irq``, which must send the ring's message
only after that event. This rule is proved in ``hep_irq``, the smallest unit
that holds both the moderation windows and the message engine. The unit takes the number of VFs
with vectors as a parameter (``VFS``), and the harness
``hep_irq_order_formal`` runs it with one VF, so 40 entries: the 32 of the
PF and the 8 of VF 1. Events on the vectors of other VFs are taken and
dropped as for a VF that does not exist. The MSI-X table and the moderation
settings RAM are cut, so every read returns any value, and every input,
including the function controls, register traffic, events of all three
sources and the ready signals of egress, is free in every cycle. The
harness watches one entry, chosen freely.

An event that moderation takes for the entry, from the queue manager, the
mailbox or the fault queue, is held until a window of the entry closes. The
entry then owes a message until the message engine picks it. An event taken
while an earlier window's message is on its way is held for the next window,
because the pick of that message may come before the new window closes. The
properties are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Property
     - Statement
     - Checker assertion
   * - ``p_close_held``
     - A window of the watched entry closes only when an event of the entry
       was taken since its previous close.
     - new, ``hep_irq_order_props``
   * - ``p_pick_owed``
     - The message engine picks the watched entry only when a window of the
       entry closed since its previous pick.
     - new, ``hep_irq_order_props``
   * - ``p_message_picked``
     - Egress accepts a message request of the watched entry only after a
       pick of the entry since its previous accepted message.
     - new, ``hep_irq_order_props``
   * - ``p_withdraw_picked``
     - A message is withdrawn for Bus Master Enable only after a pick of the
       watched entry, and the entry then owes the message again.
     - new, ``hep_irq_order_props``

``irq_order`` proves the three properties in full with ``abc pdr``, and
``irq_order_bmc`` checks them to a depth of 20 cycles, for the planted
faults. A first form of ``p_pick_owed`` cleared the owed message at any
pick, and ``irq_order_bmc`` ended in a counterexample at step 12. In it an
event of the watched entry was taken in the cycle before a pick of the
entry, its window closed after the pick and set the pending bit again, and a
second message followed. Both messages follow an event, so the order holds,
and the property was corrected as described above. The tests in
``dv/formal/sim/irq_order`` rerun seven scenarios of the interrupt testbench
(messages, egress backpressure, the fault queue, and moderation by rate,
threshold, mask and FLR) with the bind on all 544 entries, and the three
properties hold in them. The full size of ``hep_irq`` is run in simulation
only. With ``abc bmc3`` the model of the unit at 544 entries had not been
built after 270 s, and with ``smtbmc`` bitwuzla the check reached step 9 of
12 in 174 s.

The three steps and the message rule give the order on the link only
together with the following rules, which no proof covers:

1. A writeback record holds only descriptors that RX DMA or TX DMA has
   reported done. This rule lies in ``hep_queue_mgr_data`` and the
   writeback check of the ring stage.
2. Egress takes requests of all sources in one order, puts them on the link
   in that order, and takes data beats in the order of their requests.
3. The neighbours behave as the harnesses assume: the ring stage latencies
   of ``queue_mgr_order``, translation answers only for a waiting record,
   and packet buffer reads answered after two cycles.

The queue manager testbench checks rule 1 in simulation, because its
scoreboard reports a writeback ahead of a reported completion as an error.
The scoreboard of the top-level tests checks the whole order on the link,
with each frame's data writes ahead of its writeback and an MSI-X message
after it when the vector is enabled and unmasked.

Descriptor pool
---------------

The descriptor store of ``hep_queue_mgr`` is held in chunks of 8 slots. The
free set is a bitmap of chunks in ``hep_queue_mgr_select``, and a find-first
pick offers one free chunk at a time. A ring takes a chunk in the ring stage
when a read starts a group of 8 descriptors that has none, and the chunk
number is written to the chunk map entry of that ring and group. The ring
keeps a flag per group and a count of its chunks, and a shared count holds
the chunks borrowed by all rings beyond their first. A chunk leaves a ring in
the ring stage by a writeback commit that moves the head past its group, by
the drain that follows a reset or an enable, or by the idle return. Its
number comes with the commit or is read from the map in stage 2, and it
rejoins the free set from stage 3.

The harness ``hep_queue_mgr_pool_formal`` runs ``hep_queue_mgr_ring``, which
holds the free set, the ring table and the ring stage, with two queue pairs
(four rings), eight chunks of which four are shared, and rings of at most 32
descriptors. The unit takes these sizes as parameters (``PAIRS``,
``POOL_CHUNKS`` and ``SHARED``). Eight chunks are exactly one per ring and
the shared four, as 512 are at full size, so the reserve for a ring's first
chunk has no slack. A ring of 32 descriptors holds up to four chunks, so the
shared limit is reached. Register writes, hand-outs, retirements, commits,
completion reports, quiesce and reset requests of every function and the PF
reset are free in every cycle. Rings are written with any size up to 32
descriptors.

The outputs of the five ring pickers (fetch, TX push, writeback, idle return
and drain) and of the timer scan are cut, which makes them free inputs of the
proof. Operations of every kind can therefore be issued for any ring in any
cycle, which includes every order that the pickers and timers produce. The
pick of the free set is not cut. The chunk map and stage 3 of
``hep_queue_mgr_data`` and the writeback records of ``hep_queue_mgr_wb`` are
outside the harness. The properties model the map from its writes, and the
proof assumes the two properties of those paths, ``p_free_path`` and
``p_commit_chunk``, which are asserted in simulation. The harness also
asserts facts of the unit that make the properties inductive: the ring stage
works on the stored state of its ring with the pending flag write, as
``hep_queue_mgr_ring_checker`` checks in simulation, operations name rings of
the harness and sizes of at most 32 descriptors, every ring index stays below
32, and the reset sweep names a ring of the harness while it runs.

The properties are listed in the following table. The owner of a chunk is the
ring and group whose map entry took it last.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Property
     - Statement
     - Checker assertion
   * - ``p_chunk_single``
     - Every chunk is in exactly one place: the free set, a free in stage 2
       or 3, or its owner's map entry with the owner's flag set.
     - new, ``hep_queue_mgr_pool_props``
   * - ``p_slot_owner``
     - A group whose flag is set holds a chunk of the pool and is that chunk's
       owner, so no chunk is held by two groups or two rings.
     - new, ``hep_queue_mgr_pool_props``
   * - ``p_take_free``
     - A chunk is taken only when the pick offers it and it is free.
     - new, ``hep_queue_mgr_pool_props``
   * - ``p_count_exact``
     - A ring's chunk count equals its set flags.
     - new, ``hep_queue_mgr_pool_props``
   * - ``p_ring_limit``
     - A ring holds at most ``CHUNKS_PER_RING`` (32) chunks, its first and
       31 borrowed.
     - new, ``hep_queue_mgr_pool_props``
   * - ``p_borrowed_exact``
     - The shared count equals the chunks that rings hold beyond their first.
     - new, ``hep_queue_mgr_pool_props``
   * - ``p_borrowed_limit``
     - The shared count never exceeds ``SHARED`` (256).
     - new, ``hep_queue_mgr_pool_props``
   * - ``p_free_count``
     - The free chunks, those in flight to the free set and the chunks held
       by rings add up to the pool.
     - new, ``hep_queue_mgr_pool_props``
   * - ``p_first_chunk_reserved``
     - The free set, with the frees in flight, holds at least one chunk for
       every ring that holds none.
     - new, ``hep_queue_mgr_pool_props``
   * - ``p_idle_keeps_first``
     - An idle return leaves its ring at least one chunk.
     - new, ``hep_queue_mgr_pool_props``
   * - ``p_map_range``
     - A map write names a ring and group within the sizes of the check and
       a chunk of the pool.
     - new, ``hep_queue_mgr_pool_props``
   * - ``p_slots_in_map``
     - No flag is set, or pending, for a group beyond those sizes.
     - new, ``hep_queue_mgr_pool_props``
   * - ``p_free_in_pool``
     - A free in stage 2 or 3 names a chunk of the pool.
     - new, ``hep_queue_mgr_pool_props``
   * - ``p_free_path``
     - A chunk named for freeing in stage 2 is freed in the next cycle, with
       the number of its commit or of its map entry as stage 2 read it.
     - new, ``hep_queue_mgr_pool_props``, assumed in the proof
   * - ``p_commit_chunk``
     - A commit that frees a chunk names the chunk of the map entry of the
       ring's head group.
     - new, ``hep_queue_mgr_pool_props``, assumed in the proof

A chunk that a ring drops is in flight for two cycles, so ``p_chunk_single``
with ``p_free_count`` states that no chunk is lost on its way back, for every
way of leaving a ring. A function reset drains its rings through the same
free, and the PF reset returns every chunk at once.

The free set is written with the low bits of the chunk number. In the proof
eight chunks carry 9-bit numbers, and a free of a number beyond the pool
would mark a held chunk free. ``p_free_in_pool`` excludes such a free and is
needed for the induction step of ``p_chunk_single`` and ``p_free_count``.
Without it the step fails at depth 3 from an unreachable state, in which
stage 2 frees chunk 511, read from the map entry of its group, and chunk 7
is then both free and held. At full size the 512 chunks use every 9-bit
number, so the property cannot fail in the simulation tests.

``queue_mgr_pool`` proves all properties but the two assumed ones, and the
facts, in full, by k-induction of depth 3. Its base case of 3 cycles ends
before the first take, so a fault of the pool leaves the proof with a failed
induction step, which is no counterexample. ``queue_mgr_pool_bmc`` checks the
same to a depth of 12 cycles, which reaches a free and a take in one cycle,
and the planted fault of the pool runs against it. The same check to 20
cycles passed in 461 s of processor time, outside the make targets. In a
cover run of 20 cycles, also outside the make targets, the harness reached a
free by commit and by drain at step 7, an idle return at step 10, the shared
count at ``SHARED`` at step 17, and a take of a ring's first chunk with the
shared set used up at step 18.

With ``abc pdr`` the full proof had not ended when it was stopped after
350 s. With ``smtbmc`` yices an earlier form of it, without the pending flag
write in ``p_slots_in_map``, took 82 s of processor time.

The tests in ``dv/formal/sim/queue_mgr_pool`` rerun the seventeen unit tests
of the queue manager, with their options and new seeds, with the bind, which attaches the properties to
every instance of ``hep_queue_mgr_ring`` at full size. All properties hold
in them, including ``p_free_path`` on the store and ``p_commit_chunk`` on
the writeback records.

TX frame-buffer pool
--------------------

Each TX port keeps the free chunks of its frame buffer in
``hep_dma_tx_chunk_pool``, a list in flops that starts full with every chunk
in order. An admitted frame reserves the chunks of its span at once and takes
their numbers from the head of the list, one a cycle, and the sender returns
each chunk to the tail when its last line has been read. The harness
``hep_dma_tx_pool_formal`` runs the pool with eight chunks (``CHUNKS``, 128
at full size). Reserves, takes and returns are free in every cycle, within
the rules that ``hep_dma_tx_admit`` and ``hep_dma_tx_send`` keep: a reserve
fits in the free count, a take has a chunk promised to it, and a return names
a chunk that is out of the list. The proof assumes these three rules, and
simulation asserts them. The properties track the chunks out of the list and
the count promised, and are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Property
     - Statement
     - Checker assertion
   * - ``p_chunk_single``
     - Every chunk is in exactly one place: once between the head and the
       tail of the list, or out of it.
     - new, ``hep_dma_tx_pool_props``
   * - ``p_tail_follows``
     - The tail is the head plus the listed count, modulo the size.
     - new, ``hep_dma_tx_pool_props``
   * - ``p_listed_exact``
     - The listed count and the chunks out of the list add up to the pool.
     - new, ``hep_dma_tx_pool_props``
   * - ``p_free_exact``
     - The free count and the chunks promised but not yet taken add up to
       the listed count.
     - new, ``hep_dma_tx_pool_props``
   * - ``p_take_listed``
     - A take finds a listed chunk that is not out.
     - new, ``hep_dma_tx_pool_props``
   * - ``p_reserve_fits``, ``p_take_promised``, ``p_give_owned``
     - The rules of the users above.
     - new, ``hep_dma_tx_pool_props``, assumed in the proof

``dma_tx_pool`` proves the properties in full by k-induction of depth 3.
Its base case of 3 cycles ends before the first return, so
``dma_tx_pool_bmc`` checks the same to 16 cycles for the planted faults
``tx_pool_give_head`` and ``tx_pool_free_lost``. The tests in
``dv/formal/sim/dma_tx_pool`` rerun five TX DMA unit tests with the bind, which
attaches the properties to both pools at full size, where the three rules of
the users are asserted. Which frame owns a chunk, the order of frames within
a ring and the MAC TX beats are checked in simulation by
``hep_dma_tx_port_checker`` and not proved.

ACL commit
----------

A lookup samples the rule table one cycle after it is presented. The harness
watches one rule, chosen freely, and takes its match and action at that
instant. Together the two properties below state that the response is the
first matching rule of the table of that instant and that rule's action,
whatever commits follow during the lookup.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Property
     - Statement
     - Checker assertion
   * - ``p_response_latency``
     - A response follows each lookup after six cycles, and no other.
     - ``assert_lookup_latency``, ``assert_no_spurious_response``
   * - ``p_match_reported``
     - If the watched rule matched, the response hits a rule of the same or
       higher priority.
     - new, ``hep_acl_props``
   * - ``p_hit_consistent``
     - If the response reports the watched rule, that rule matched and the
       action is the one it had at the same instant.
     - new, ``hep_acl_props``

Faults found
============

The proofs of the counters found the three design faults below. Each is fixed
in ``hep_stats``, and no proof is marked as a known failure.

1. A snapshot of the function cleared last, taken in the first cycle after the
   clear engine ended, read a stale low half. The slot in s2 forwarded the low
   halves from the clear slot in s3, but a clear zeroed its row only on the way
   from s3 to s4. A clear slot now zeroes its row in s2.
2. A second snapshot request for a row, given before the first request's slot
   reached s4, let that slot be captured as the answer, because the capture
   compared only the function. A slot now carries a tag of the request it
   answers.
3. The tag of item 2 was one bit, which comes back to its old value after two
   requests. Three requests within the four cycles from a slot's take to its
   capture again captured a stale slot, as described under Counters. The tag
   is now three bits wide.

A bounded check of ``p_writeback_bound`` with loads in any cycle found a
fault of ``hep_queue_mgr_wb``. Its write engine started the lowest ready
record, so a ready record could be passed over without bound while lower
records were loaded again. With ``BOUND`` 48, to a depth of 75 cycles and
otherwise the waits of ``queue_mgr_order_bound``, the check ended in a
counterexample at step 63, in which record 2 was ready from step 21 to step
59 and was passed over five times by records 1 and 0 in turn. The
translation request was picked the same way. Both picks are now round robin,
as described under Record picks. The unit test ``qm_wb_fair`` keeps eight
rings writing back under slow egress with a ``QM_WB_TIMER`` of 4 cycles and
fails when a descriptor is written back more than 3,000 cycles after its
report. On the RTL before the change it failed with waits above 6,000
cycles, and the longest wait is now 1,112 cycles.

Planted faults
==============

A planted fault is a one-line change of the RTL, placed in a copy, that a
proof or a simulation test of the properties must catch. The faults are
listed in ``dv/formal/planted.txt`` and run by ``make formal-planted``
(``FORMAL_FAULTS`` picks some by name). A proof must end in a
counterexample. A simulation test must fail in an assertion of the bound
checker, which is instance ``u_props``, and a failure of the testbench alone
is not taken as a catch. The table below gives the result of the last run
of ``make formal-planted``, in which every fault was caught, with
``qm_xreq_fixed`` run alone after it. The two faults of the TX frame-buffer
pool were added later and run alone, by name. The fault
``qm_event_error_commit`` (a commit with error advances head) left the list
when a failed writeback came to stop its ring, which removed its line, so
``p_event_error`` has no planted fault of its own.

.. list-table::
   :header-rows: 1
   :widths: 22 40 22 16

   * - Fault
     - Change
     - Caught by
     - Result
   * - ``cpl_retire_free``
     - A tag that retires in quarantine goes back to the pool.
     - ``cpl_tracker_own_bmc``
     - counterexample
   * - ``cpl_retire_expecting``
     - A tag retires while its read still expects data.
     - ``cpl_tracker_retire_bmc``
     - counterexample
   * - ``cpl_done_client``
     - Every done event goes to the descriptor client.
     - ``cpl_tracker_done_once_bmc``
     - counterexample
   * - ``cpl_done_lost``
     - No done event is sent for a finish.
     - ``cpl_tracker_done_sent``
     - counterexample
   * - ``inval_record_early``
     - A record starts before the pins of its snapshot are released.
     - ``inval_record_release``
     - counterexample of ``p_record_after_release`` in the base case, at
       step 6
   * - ``inval_record_early_sim``
     - A record starts before the pins of its snapshot are released.
     - ``props_xlate_inval_pin``
     - caught by ``p_record_after_release``
   * - ``inval_record_late_sim``
     - A record starts only in a cycle with a new command.
     - ``props_xlate_inval_pin``
     - caught by ``p_record_bound``
   * - ``tx_pool_give_head``
     - A returned chunk is written at the head of the list.
     - ``dma_tx_pool_bmc``
     - counterexample
   * - ``tx_pool_free_lost``
     - A returned chunk is not counted as free.
     - ``dma_tx_pool_bmc``
     - counterexample
   * - ``inval_record_fixed``
     - The record arbiter always grants the lowest ready slot.
     - ``inval_record_bound_bmc``
     - counterexample of ``p_record_turn``
   * - ``inval_record_late``
     - A record starts only in a cycle with a new command.
     - ``inval_record_bound_bmc``
     - counterexample of ``p_record_bound``
   * - ``fifo_ram_bubble``
     - A push that meets the last RAM read in flight is written to the RAM.
     - ``fifo_ram``
     - counterexample
   * - ``fifo_ram_bubble_sim``
     - A push that meets the last RAM read in flight is written to the RAM.
     - ``props_fifo_ram_odd``
     - caught by ``p_no_bubble``
   * - ``qm_request_early``
     - A taken writeback record is ready to send before its load.
     - ``queue_mgr_order_bmc``
     - counterexample of ``p_request_loaded`` at step 7
   * - ``qm_commit_early``
     - A write request counts as accepted when it is shown.
     - ``queue_mgr_order_bmc``
     - counterexample of ``p_commit_accepted`` at step 13
   * - ``qm_commit_lost``
     - The commit of an accepted write is not written to the commit queue.
     - ``queue_mgr_order_bmc``
     - counterexample of ``p_commit_accepted`` at step 13
   * - ``qm_commit_early_sim``
     - A write request counts as accepted when it is shown.
     - ``props_qm_order_backpressure``
     - caught by ``p_commit_accepted``
   * - ``qm_wb_blocked``
     - A picked writeback of a function without Bus Master Enable is presented.
     - ``queue_mgr_order_bmc``
     - counterexample of ``p_request_bus_master``, run alone by name
   * - ``qm_send_held``
     - The write engine starts no write in a cycle with a translation answer.
     - ``queue_mgr_order_bound``
     - counterexample of ``p_writeback_bound``
   * - ``qm_send_fixed``
     - Every round robin arbiter grants the lowest request, which restores
       the lowest-first picks of the writeback records.
     - ``queue_mgr_order_send``
     - counterexample of ``p_send_turn`` at step 50
   * - ``qm_send_fixed_sim``
     - As ``qm_send_fixed``.
     - ``props_qm_order_wb_fair``
     - caught by ``p_send_turn``
   * - ``qm_xreq_fixed``
     - As ``qm_send_fixed``.
     - ``queue_mgr_order_xreq``
     - counterexample of ``p_xreq_bound`` at step 41
   * - ``qm_pool_take_free``
     - A chunk taken in a cycle in which another chunk is freed stays in
       the free set.
     - ``queue_mgr_pool_bmc``
     - counterexample of ``p_chunk_single`` and ``p_free_count`` at step 10
   * - ``qm_pool_borrow_last_sim``
     - The shared count also falls when a ring frees its only chunk.
     - ``pool_qm_idle_return``
     - caught by ``p_borrowed_exact`` and ``p_borrowed_limit``
   * - ``qm_event_at_check``
     - A writeback check that goes ahead also commits and raises the
       writeback event.
     - ``queue_mgr_event_bmc``
     - counterexample of ``p_event_taken`` and ``p_event_kind`` at step 6
   * - ``qm_event_at_check_sim``
     - As ``qm_event_at_check``.
     - ``event_qm_traffic_vf``
     - caught by ``u_props``
   * - ``rx_finish_unsent``
     - A context ends its frame without waiting for its data beats.
     - ``dma_rx_order_bmc``
     - counterexample of ``p_finish_sent`` at step 11
   * - ``rx_finish_unsent_sim``
     - As ``rx_finish_unsent``.
     - ``order_dma_rx_backpressure``
     - caught by ``u_props``
   * - ``rx_sent_on_accept``
     - A write counts as sent when egress accepts its request.
     - ``dma_rx_order_bmc``
     - counterexample of ``p_finish_sent`` at step 11
   * - ``irq_pick_kept``
     - A pick leaves the entry's pending bit set.
     - ``irq_order_bmc``
     - counterexample of ``p_pick_owed`` at step 12
   * - ``irq_pick_kept_sim``
     - As ``irq_pick_kept``.
     - ``order_irq_messages``
     - caught by ``p_pick_owed``
   * - ``irq_select_all``
     - An event of one entry selects the windows of every entry.
     - ``irq_order_bmc``
     - counterexample of ``p_close_held`` at step 3

The five writeback record faults were run by ``make formal-planted`` with
``FORMAL_FAULTS`` naming them. The failed properties were read from the
traces, replayed outside the make targets, because the witness reader stops
as described below. On the three faults of the bounded check the full proof
``queue_mgr_order`` ends UNKNOWN, with its base case of 3 cycles passed and
its induction step failed, which is no catch, so the faults are run against
the bounded check.

``qm_send_fixed`` places the fault in the arbiter that both record picks
use. With ``p_send_turn`` taken out of a copy of the properties, the same
faulty copy failed ``p_send_bound`` at step 73 in a run of 96 cycles outside
the make targets. ``qm_xreq_fixed`` is the same fault run against
``queue_mgr_order_xreq``. It took 448 s at a load average near 50, close to
the 600 s limit of the script.

The ring stage, RX DMA and MSI-X faults were run by
``dv/formal/run_planted.sh`` with their names, which ``make formal-planted``
calls. The witness reader stopped on the RX DMA and MSI-X faults, so the
failed property was read from a bounded run (``smtbmc``, 14 cycles) of the
same faulty copy outside the make targets.

The two FIFO faults were run by ``make formal-planted`` with
``FORMAL_FAULTS`` naming them. The full proof leaves no trace, and a bounded
run (``smtbmc``, 12 cycles) of the same faulty copy, outside the make targets,
fails ``p_no_bubble`` alone, at cycle 9.

The bounded checks found each tracker fault within 12 cycles. Run with the
fault in a copy of the present RTL, the full proofs ``cpl_tracker_own``,
``cpl_tracker_retire`` and ``cpl_tracker_done_once`` also ended in a
counterexample for ``cpl_retire_free``, ``cpl_retire_expecting`` and
``cpl_done_client`` in turn. ``cpl_tracker_done_sent`` passes with
``cpl_done_client`` in place, because it assumes ``p_done_once``, which that
fault breaks. ``inval_record_fixed`` and ``inval_record_late`` failed
``p_record_turn`` at step 28 and ``p_record_bound`` at step 45.

When a proof of ``hep_cpl_tracker`` or ``hep_fifo``, or the bounded check of
``hep_queue_mgr_wb``, finds its counterexample,
the witness reader of SymbiYosys stops with an internal assertion before it writes the
trace, and the run ends in ERROR. The script therefore also takes an
engine's FAIL in the log as a counterexample when the engine has written its
trace file (``trace.aiw``, ``trace.yw`` or ``trace.vcd``) and the FAIL is not
that of an induction step. A failed induction step of a k-induction leaves
the run UNKNOWN and shows no trace from the initial state, so it is no
catch. Of the proof faults of the last run, eleven were caught this way
and six with the status FAIL. A proof of the tracker marked in
``FORMAL_XFAIL`` would for the same reason be reported as FAIL.

Limits
======

1. ``hep_fifo``, ``hep_stats``, ``hep_acl``, ``hep_cpl_tracker``,
   ``hep_xlate_inval``, ``hep_dma_rx`` and ``hep_irq`` are reduced through
   their parameters. ``acl_commit`` covers 16 of the 256 rules
   in two groups of 8, and the full size runs in simulation only.
2. ``hep_stats`` is not run with a PF reset, and its snapshot progress bound
   (64 cycles of waiting) is not proved.
3. The descriptor pool is proved at four rings, eight chunks and rings of up
   to 32 descriptors. A ring then holds at most four chunks, so the limit of
   32 chunks per ring is not reached in the proof, and ``p_ring_limit`` at
   full size rests on simulation. The chunk map and stage 3 of
   ``hep_queue_mgr_data`` and the chunk that a commit of
   ``hep_queue_mgr_wb`` names are assumed in the proof (``p_free_path`` and
   ``p_commit_chunk``) and checked in simulation only. A commit still in
   flight when its function is reset would break ``p_commit_chunk``, and the
   proof rests on the reset steps of the specification to keep it out,
   because the quiesce of a function is acknowledged only when its
   writeback records are free. The ring pickers and
   the timer scan are cut, so that a ring with no chunk is served at all, and
   that a free chunk is offered while the pick holds back recent takes, is
   not proved.
4. ``hep_cpl_tracker`` is run with one-beat completions, reads of one line
   and without a PF reset, TX reservation or line reads, so multi-beat
   reassembly, reads of several lines or pairs, the TX budget and the
   quarantine kept across a PF reset are not covered by the proofs. At its
   1-bit timer ``p_reuse_after_quarantine`` cannot fail. A completion that arrives after the quarantine of its tag is taken
   as data of a newer read by design, and the proof does not exclude it.
   That a quarantine or a timeout ends at all is not proved, because the
   sweep can be held off by finishing reads.
5. ``acl_commit`` was first run at 256 rules as a k-induction of depth 8. The
   base case passed, and the induction step had not ended after 600 s. A
   bounded check of depth 12 had not finished cycle 9 after 600 s either, and
   at 32 rules the same check was still in cycle 10 at the 600 s limit. At
   depth 9 the lookups of cycles 1 and 2 are answered in cycles 7 and 8, and
   every commit of cycles 1 to 7 overlaps one of them.
6. The order of an RX frame's data writes, its writeback and its MSI-X
   message is proved in ``hep_queue_mgr_wb`` from the load of a record to its
   commit, under the ring stage latencies of its harness, and in
   ``hep_queue_mgr_ring`` from the take of a commit to its event. The report
   of RX DMA after its data writes is checked to 22 cycles only, at two
   contexts, and the message of ``hep_irq`` after its event is proved at one
   VF. The load of a record with done descriptors only rests on the
   scoreboards of the queue manager and top-level tests, as described under
   Writeback order.
7. ``p_record_bound`` is proved at egress waits of at most 15 cycles with a
   free pipeline. The 512 cycles at full size need egress to take every beat
   of a record within 30 cycles, which no proof covers.
8. Yosys reports a missing asynchronous load value for two block-local
   variables of ``hep_cpl_tracker`` (``t`` and ``next``). Both are assigned
   before use in every cycle, so the warning is not acted on.
9. The record picks of ``hep_queue_mgr_wb`` are checked to 72 and 48
   cycles at waits of one cycle, and no full proof of them was run.
   ``p_writeback_bound`` is still checked only with loads at most one in 8
   cycles, and a bound from load to acceptance under loads in any cycle,
   which adds the translation path to the pick bounds, is not checked.
