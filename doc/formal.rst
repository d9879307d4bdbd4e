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

Running
=======

``make formal`` runs every proof, ``JOBS`` at a time, and prints one verdict a
line. It fails when a proof fails, errors, ends undecided or passes the time
limit of 600 s (``HEP_FORMAL_TIMEOUT``). A proof listed in ``FORMAL_XFAIL`` is
a known failure of the design. It must end in a counterexample (XFAIL), and a
pass is reported as XPASS so that its mark can be removed. No proof is listed
today. ``make formal-NAME`` runs one proof. The targets are defined in
``dv/formal/formal.mk``, and ``make formal`` is one of the CI checks.

Results
=======

The table gives each proof as last run by ``make formal``. The run times are
wall-clock times on eight cores shared with other jobs, at a load average near
100, and are several times those of an idle machine.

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
     - 14 s
     - ``WIDTH`` 4, ``DEPTH`` 3, flop storage, reset at any cycle
   * - ``fifo_ram``
     - ``abc pdr``
     - full
     - proved
     - 115 s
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
   * - ``cpl_tracker_tags``
     - ``abc pdr``
     - full
     - proved once, 3 of 4 runs time-out
     - 134 s
     - Two tags per client, two TX line pairs, two functions, 2-bit timer,
       one-beat completions with any header, quiesce of functions 0 and 1,
       no PF reset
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
     - ``count_o`` equals pushes less pops since reset.
     - ``a_count_step``
   * - ``p_count_range``
     - ``count_o`` never exceeds ``DEPTH``.
     - ``a_count_range``
   * - ``p_push_ready``
     - ``push_ready_o`` is high exactly when the FIFO is not full.
     - new, ``hep_fifo_props`` (``a_no_push_full`` holds one direction)
   * - ``p_pop_not_empty``
     - ``pop_valid_o`` is never high on an empty FIFO.
     - ``a_no_pop_empty``
   * - ``p_pop_hold``
     - A refused output stays valid with the same data.
     - ``a_pop_hold``
   * - ``p_pop_follows``
     - An entry is offered within two cycles of the FIFO holding one.
     - ``a_pop_follows``
   * - ``p_reset_closed``
     - Both ports are closed and the count is zero during reset.
     - ``a_reset_closed``

``p_reset_closed`` is asserted in the harness only. In simulation
``a_reset_closed`` holds it from the second cycle of reset, because a run that
starts in reset sees no reset edge.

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
tags for each of the three clients, a TX share of four lines in two pairs,
two functions and a 2-bit timer. One tag per client is not possible, because
the tag index of a client then has no bits. The pair free list fills in two
cycles, so grants start at once. Each client holds a request until it is
granted, asks for a line count it may use (one for walks, up to two for
descriptors, up to eight for TX), and releases a tag once, after its done
event. A TX request of more than four lines never gets its pairs at these
sizes and holds the TX client from then on. Completions have one beat, with every header field free, so unexpected, error, malformed,
poisoned and late completions all occur. The completion timeout register can
be written with any value at any cycle, and the timer wraps, so timeouts and
quarantines of every length are covered. The watched tag is a free constant.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Property
     - Statement
     - Checker assertion
   * - ``p_grant_free``
     - The watched tag is never granted between its grant and its retirement.
     - new, ``hep_cpl_tracker_props`` (``assert_walk_tag_free`` and
       ``assert_desc_tag_free`` check the free bitmap only)
   * - ``p_grant_single``
     - No two clients are granted the watched tag in one cycle.
     - new, ``hep_cpl_tracker_props``
   * - ``p_pool_exact``
     - The watched tag is in the pool exactly when no read holds it, no TX
       allocation has claimed it and it is not in quarantine, so no tag is
       lost or granted twice.
     - new, ``hep_cpl_tracker_props``
   * - ``p_quarantine_after_timeout``
     - The watched tag is in quarantine only after a timeout of its read.
     - new, ``hep_cpl_tracker_props``
   * - ``p_reuse_after_quarantine``
     - After a timeout, the watched tag is granted again only when at least
       the least ``CPL_TIMEOUT`` value held since the timeout has passed.
     - new, ``hep_cpl_tracker_props``
   * - ``p_accept_owner``
     - Completion data for the watched tag is taken only while a read holds
       it and has not finished.
     - new, ``hep_cpl_tracker_props``
   * - ``p_stray_unexpected``
     - Any other completion for the watched tag, in quarantine or free, is
       reported as unexpected.
     - new, ``hep_cpl_tracker_props``
   * - ``p_done_once``
     - The watched tag has at most one done event per allocation, sent to the
       client it was granted to.
     - new, ``hep_cpl_tracker_props`` (``assert_done_once`` checks the
       ``done_sent`` flag)
   * - ``p_done_reported``
     - Every finish of the watched tag that is not orphaned by a quiesce is
       reported to its owner in the next cycle.
     - new, ``hep_cpl_tracker_props``
   * - ``p_retire_after_end``
     - The watched tag retires only while allocated and after its last
       completion or timeout has been reported.
     - new, ``hep_cpl_tracker_props`` (``assert_retire_after_last`` checks
       the ``expecting`` flag)

In simulation the bind watches tag 80, the first descriptor tag, which
``cpl_late_reuse`` times out and reuses after its quarantine.

Every property is proved in full. The sizes were cut from four TX line pairs
and a 3-bit timer, at which the proof took 391 s to 649 s when run alone and
reached the 600 s limit under load. The proof runs on one
core. At the sizes above, ``make formal-cpl_tracker_tags`` passed in 134 s
of wall-clock time and 89 s of processor time, on eight cores shared with
other jobs at a load average of 40 to 55. No idle machine was at hand, so
the time on one is not measured. Three later runs at a load average of 40
to 97, where the proof got a tenth to a third of a core, did not end in
time. One was stopped after 7 minutes with 103 s of processor time used, and
two reached the 600 s limit, one of them after more than 110 s of processor
time and one with TX requests limited to four lines after about 90 s. The processor time the proof needs therefore varies from run to run,
and ``make formal`` can still fail on this proof on a loaded machine.

The harness drives no PF reset, so the flush of finishes in flight at a PF
reset is checked only by the unit test ``cpl_pf_reset_race``.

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

Limits
======

1. ``hep_fifo``, ``hep_stats``, ``hep_acl`` and ``hep_cpl_tracker`` are
   reduced through their parameters. ``acl_commit`` covers 16 of the 256 rules
   in two groups of 8, and the full size runs in simulation only.
2. ``hep_stats`` is not run with a PF reset, and its snapshot progress bound
   (64 cycles of waiting) is not proved.
3. The queue manager's descriptor pool has no proof. That nothing in it is
   lost or handed out twice rests on simulation only.
4. ``hep_cpl_tracker`` is run with one-beat completions and without a PF
   reset, TX reservation or line reads, so multi-beat reassembly, the TX
   budget and the quarantine kept across a PF reset are not covered by the
   proof. A completion that arrives after the quarantine of its tag is taken
   as data of a newer read by design, and the proof does not exclude it.
   That a quarantine or a timeout ends at all is not proved, because the
   sweep can be held off by finishing reads.
5. ``acl_commit`` was first run at 256 rules as a k-induction of depth 8. The
   base case passed, and the induction step had not ended after 600 s. A
   bounded check of depth 12 had not finished cycle 9 after 600 s either, and
   at 32 rules the same check was still in cycle 10 at the 600 s limit. At
   depth 9 the lookups of cycles 1 and 2 are answered in cycles 7 and 8, and
   every commit of cycles 1 to 7 overlaps one of them.
6. Yosys reports a missing asynchronous load value for two block-local
   variables of ``hep_cpl_tracker`` (``t`` and ``next``). Both are assigned
   before use in every cycle, so the warning is not acted on.
