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
``build/formal/NAME``. A formal harness instances the unit, drives its inputs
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

``make formal`` runs every proof and prints one verdict a line. It fails when a
proof fails, errors, ends undecided or passes the time limit of 600 s
(``HEP_FORMAL_TIMEOUT``). A proof listed in ``FORMAL_XFAIL`` is a known
failure of the design. It must end in a counterexample (XFAIL), and a pass is
reported as XPASS so that its mark can be removed. ``make formal-NAME`` runs
one proof.

The targets are defined in ``dv/formal/formal.mk``, which the top Makefile
includes. They are not part of the per-landing checks.

Results
=======

The table gives each proof as last run by ``make formal``. The run times were
measured on a shared machine under heavy load and are wall-clock times.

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
     - 6 s
     - ``WIDTH`` 4, ``DEPTH`` 3, flop storage, reset at any cycle
   * - ``fifo_ram``
     - ``abc pdr``
     - full
     - proved
     - 21 s
     - ``WIDTH`` 4, ``DEPTH`` 5, RAM storage with output buffer, reset at
       any cycle
   * - ``stats_exact_idle``
     - ``smtbmc`` bitwuzla
     - bounded, 9
     - no failure
     - 114 s
     - Idle start with any counter values, events of two functions, no PF
       reset
   * - ``stats_exact_reset``
     - ``smtbmc`` yices
     - bounded, 84
     - known failure
     - 39 s
     - Start in reset, events of two functions, no PF reset
   * - ``stats_fresh``
     - ``smtbmc`` bitwuzla
     - bounded, 12
     - known failure
     - 15 s
     - Idle start as ``stats_exact_idle``
   * - ``cpl_tracker_tags``
     - ``abc pdr``
     - full
     - proved
     - 391 s
     - Two tags per client, four TX line pairs, two functions, 3-bit timer,
       one-beat completions with any header, quiesce of functions 0 and 1,
       no PF reset
   * - ``acl_commit``
     - ``smtbmc`` yices
     - bounded, 9
     - no failure
     - 178 s
     - All 256 rules, any key, any register traffic, PF reset at any cycle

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
Events are limited to the watched function and one other, which exercises the
forwarding between slots of the same row and of different rows. The reference
count is the number of events accepted for the watched counter since the row
was cleared.

Two starts are used. From reset, the clear engine takes 65 cycles, so the
counters stay small and the carry between the two halves of a counter is never
reached. From an idle unit, no slot, clear or snapshot is in flight and the RAM
holds any values, with the reference count set to the watched counter's value.
Every such state is reachable by counting, and this start reaches the carry and
the wrap of a counter.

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
tags for each of the three clients, a TX share of eight lines in four pairs,
two functions and a 3-bit timer. The pair free list fills in four cycles, so
grants start at once. Each client holds a request until it is granted, asks
for a line count it may use (one for walks, up to two for descriptors, up to
eight for TX), and releases a tag once, after its done event. Completions
have one beat, with every header field free, so unexpected, error, malformed,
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

The proof time depends strongly on the load of the machine. The 391 s of the
table were taken with a load average near 100 on eight cores. An earlier run
of ``make formal-cpl_tracker_tags`` under the same load reached the 600 s
limit and failed, and runs outside the make target took 299 s with a 2-bit
timer and 568 s with a 4-bit timer.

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

Known failures
==============

The two failures below are design faults found by the proofs. The proofs stay
in the suite, marked in ``FORMAL_XFAIL``. Both faults have since been fixed in
the counters (a clear slot zeroes its row in s2, and a snapshot slot carries
the parity of the request it answers), and the unit tests still pass. After
the fixes ``stats_exact_reset`` ran past its 600 s limit and ``stats_fresh``
still fails at step 8 on a trace in which the watched counter carries from its
low half to its high half (0x7FFFFFFFFFFF to 0x800000000001). That trace has
not been analysed yet, so it may be a third fault or a limit of the harness's
free start state.

1. ``stats_exact_reset``, ``p_snapshot_exact`` at step 71. The clear engine
   writes row 64 last. A snapshot of function 64 taken in the first cycle
   after the clear ends reads a low half of 0x800000 instead of zero. The
   slot in s2 forwards the low halves from the clear slot in s3, but a clear
   zeroes its row only on the way from s3 to s4, so s3 holds the stale data of
   the last RAM read. An increment of function 64 accepted in that cycle adds
   to the same stale value. The fault follows every reset and every PF reset,
   and only the function cleared last is exposed.
2. ``stats_fresh``, ``p_snapshot_fresh`` at step 8. A snapshot of function F
   is requested and takes its slot, and a second request for F follows before
   the first slot reaches s4. The first slot is captured when it reaches s4,
   because the capture only compares the function, and done is set. Until the
   second slot is captured, a read returns the row from before the second
   request, without an event accepted after it.

Limits
======

1. Every proof of ``hep_stats`` and ``hep_acl`` uses the package sizes.
   ``hep_fifo`` and ``hep_cpl_tracker`` are reduced through their
   parameters.
2. ``hep_stats`` is not run with a PF reset, and its snapshot progress bound
   (64 cycles of waiting) is not proved.
3. ``hep_cpl_tracker`` is run with one-beat completions and without a PF
   reset, TX reservation or line reads, so multi-beat reassembly, the TX
   budget and the quarantine kept across a PF reset are not covered by the
   proof. A completion that arrives after the quarantine of its tag is taken
   as data of a newer read by design, and the proof does not exclude it.
   That a quarantine or a timeout ends at all is not proved, because the
   sweep can be held off by finishing reads.
4. ``acl_commit`` was first run as a k-induction of depth 8. The base case
   passed, and the induction step had not ended after 600 s. A bounded check
   of depth 12 had not finished cycle 9 after 600 s either. At depth 9 the
   lookups of cycles 1 and 2 are answered in cycles 7 and 8, and every commit
   of cycles 1 to 7 overlaps one of them.
5. Yosys reports a missing asynchronous load value for two block-local
   variables of ``hep_cpl_tracker`` (``t`` and ``next``). Both are assigned
   before use in every cycle, so the warning is not acted on.
