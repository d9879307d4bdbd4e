Protocol models
===============

Two Murphi models check the translation protocol of ``hep_xlate`` and the
lookup pipeline of ``hep_flow_table`` ahead of their RTL. The models are in
``dv/murphi``. ``make model`` runs them outside CI through
``make -C dv/murphi``, which builds each model with rumur, compiles the
generated checker with ``cc -O2 -mcx16 -pthread`` and fails if a checker
reports an error, leaves a cover point unhit or does not finish within
300 s. Generated code and logs are placed in ``build/murphi``.

Each model carries its protocol choices as boolean constants. The committed
settings are the ones this document asks the specification to take. The
``replay`` part of the same make run turns one choice back at a time and
requires the checker to report the counterexample listed in section 4, so a
counterexample that stops reproducing fails the run.

1. Translation protocol model
-----------------------------

1.1 Contents
~~~~~~~~~~~~

``hep_xlate_protocol.m`` is a model of messages. Every rule is one event of
the host, a requester, the walker, the completion tracker, the invalidation
queue or the scrub, and any order of events is explored. An event that
arrives in a state that does not expect it (a completion for a free tag, a
walk completion with no walk waiting, a pin release on an entry with no
pins) is an error.

The host holds the page tables of one virtual function. Two 4 KB pages (P0
and P1) lie in one 2 MB page that starts mapped by a 2 MB leaf. The host may
remap P0 once, which splits the 2 MB page, and may then queue invalidation
commands at any time. A ghost epoch per page records which translation each
entry, pin and read carries, and the completion record of a command retires
every epoch that was stale when the command was queued.

The translation unit contains the IOTLB, the walk cache, one walker, the
generation register with its scrub, and the invalidation queue. Whether P0
and P1 hash to one IOTLB set or to two is chosen in the start state, and
both are explored. One requester context takes pinning lookups and issues a
posted write (RX) or a read (TX) under its pin. Reads return in one or two
completions, can time out, and hold their tag until the last completion or
the timeout. Descriptor prefetch starts walks without pinning. A function
reset runs the quiesce request, quiesce point, read drain and state reset
of the specification.

1.2 Sizes
~~~~~~~~~

The model sizes are listed below.

=============================  =========  =========================================
Item                           Model      Design
=============================  =========  =========================================
Functions                      1          65
4 KB pages                     2          by table
IOTLB sets and ways            2 by 1     256 by 4
Walk-cache entries             1          64
Walkers                        1          16
Requester contexts             1          32 RX, TX and descriptor contexts
Tags                           2          128
Completions per read           1 or 2     up to 8 for 512 bytes
Generation values              2          by specification
Commands in flight             1          by queue depth
Host remaps                    P0, once   any
=============================  =========  =========================================

1.3 Properties
~~~~~~~~~~~~~~

The checks are listed below. The first four are the requirements, and the
others back them.

==========================================================  ======================================================
Check                                                       Form
==========================================================  ======================================================
No DMA under a translation after its invalidation record    error at egress acceptance of a write or read request
No completion data consumed after its invalidation record   error at every completion of a read that is not discarded
No tag reused before its last completion or timeout         error at tag allocation
No TLP of the function after its quiesce point              error at egress acceptance
Pin count equals the contexts holding the entry             invariant, so a pinned entry is never a victim
Pinned entry never evicted                                  error at fill
Walk not restarted twice by commands outside its page       invariant
Return to quiet                                             liveness: no command, reset, walk or tag in flight
Deadlock                                                    rumur's stuttering check
==========================================================  ======================================================

The ``liveness`` property asks that a quiet state is reachable from every
state. It is not a fairness check, so it finds deadlock and livelock but
not starvation, and the walk restart check stands in for starvation as
section 4.6 explains. Twelve cover points (reads waiting in a snapshot,
a refill from the walk cache, a fill waiting on a pinned set, a completion
discarded after reset and others) must each be reached.

1.4 Left out
~~~~~~~~~~~~

The following are not in the model.

* The lookup pipeline is one atomic step per lookup. The hit decision, pin
  count increment and pin publication happen together, and an invalidation
  probe is applied in queue order between lookups. A read of the IOTLB in
  one stage and the hit decision in a later one is not modelled, so the
  forwarding this needs in the RTL is stated as rule X2 rather than checked.
* Range commands. With one 2 MB page, a range and a whole-function command
  are the same generation raise.
* 1 GB pages, non-leaf walk-cache entries and table levels. A walk is one
  read of the leaf.
* Walk faults other than a timeout, fault records, and the timing bounds
  (512 cycles for an invalidation, 2,048 for a function reset).
* A second context, so two pins on one entry are not explored.
* The quarantine of a timed-out tag (rule X9). The model frees the tag at
  its timeout and assumes that no completion of it arrives afterwards. The
  design holds the tag out of the pool for one more timeout period and
  discards a completion that arrives meanwhile, with no effect on any read,
  walk or translation. Every run of the design is therefore a run of the
  model in which the free tag is not chosen until the quarantine ends and
  the discarded completion is a step that changes nothing, so the checks of
  the model hold for it. A completion after the quarantine is outside the
  specification. A version of the model with the quarantine, in which a late
  completion may arrive until the quarantine ends and a tag in quarantine
  cannot be allocated, passed every check and cover point, liveness
  included, over 7,660,476 states in 231 s of checker time on a heavily
  loaded machine. It was run once by hand and is not part of the make
  target, because it doubles the state count.

2. Flow table pipeline model
----------------------------

2.1 Contents
~~~~~~~~~~~~

``hep_flow_pipeline.m`` is a cycle model. One firing of the ``clock`` rule is
one cycle, in which a lookup key may arrive, the verdict of the previous
lookup is checked, and the RAM ports go to one lookup or to the maintenance
engine. Command writes and function resets are the only events between
cycles.

Each way of each sub-table is a single-port RAM. A lookup reads both
candidate buckets in every way RAM in one cycle, and the RAM returns data
one cycle later, when the 8-way compare gives the verdict (read latency of
one cycle, chosen for the model). Lookups have priority. The engine gets the
cycle when no lookup is waiting, and after three cycles in which it waited
it takes the fourth while the lookup is held at the input.

The engine runs one command at a time. An insert reads both candidate
buckets in one slot, writes a free way if the occupancy flops show one,
and otherwise spends two read slots on a breadth-first search of up to two
moves along the stored alternate indices. It then copies from the free end
backwards, one way per slot, so each key is written to its new way before
its old way is overwritten in a later slot. A delete reads both buckets and
clears the way in a later slot. The sweep reads one bucket in one slot and
clears its stale ways in a later one, and commands run between sweep
buckets. A function reset raises the flow generation, which is reused only
after a sweep pass.

2.2 Sizes
~~~~~~~~~

The model sizes are listed below. Two buckets of two ways per sub-table is
the smallest table in which an insert needs a chain of two moves, and no
chain of three moves exists at this size.

=========================  ==========================  =================
Item                       Model                       Design
=========================  ==========================  =================
Sub-tables                 2                           2
Buckets per sub-table      2                           2,048
Ways per bucket            2                           4
Keys                       7                           by traffic
Keys named by commands     3 (N, A, B)                 any
Keys looked up             2 (N, A)                    any
Longest chain              2 moves                     3 moves
Generation values          2                           by specification
Command FIFO depth         1                           by specification
RAM read latency           1 cycle                     by RAM
=========================  ==========================  =================

The start state holds six keys placed so that inserting N moves B to its
alternate bucket, then A into the way B left, then writes N where A was.

2.3 Properties
~~~~~~~~~~~~~~

The checks are listed below. A ghost flag marks each key present or absent,
and a window is open on a key from the first slot of a command naming it to
its last write. A lookup expects a hit or a miss only if no window on its
key and no function reset overlapped it between its read and its verdict.

========================================================  ===========================
Check                                                     Form
========================================================  ===========================
Lookup of a key present throughout never misses           error at verdict
Lookup of a key absent throughout never hits              error at verdict
Present key visible in every cycle, any key               invariant
Absent key invisible in every cycle, any key              invariant
Each present key exactly once when the engine is idle     invariant
Every entry in its own buckets with a correct alternate   invariant
Occupancy flops match the table                           invariant
Engine returns to idle with the FIFO empty                liveness
========================================================  ===========================

The invariants in every cycle are the lookup property in state form for all
seven keys, which holds because a lookup reads both buckets in one cycle in
which the engine writes nothing. Eight cover points (a two-move chain, a
lookup during a chain, a lookup that sees a key in two ways, a guaranteed
engine slot taken, a stale command discarded and others) must each be
reached.

2.4 Left out
~~~~~~~~~~~~

The following are not in the model.

* One function. The instance map, the ACL and the verdict merge are absent.
* The search reads are counted as two slots, and the path is computed in
  the last of them from the table, which no other writer can change in the
  meantime. The read budget of 21 bucket reads is not checked.
* Actions. An insert of a key that is already present is answered
  ``exists`` without a write (rule F8), so an entry never changes value.
* The result FIFO, a full command FIFO and the error counter.
* Lookups of keys other than N and A go only through the state invariants
  above, not through the pipeline.

3. Results
----------

The figures below were measured by ``make -C dv/murphi`` on the build
machine. Run times are wall-clock seconds for one checker, including its
liveness pass. They vary with the load on the machine, and the range gives
every run of the committed models.

==========================  ===========  ========  ==============  ======
Model                       States       Time (s)  Range (s)       Result
==========================  ===========  ========  ==============  ======
``hep_xlate_protocol``      3,691,444    93        93 to 179       pass
``hep_flow_pipeline``       1,252,555    53        53 to 148       pass
==========================  ===========  ========  ==============  ======

The whole target, with the nine replays of section 4, took 4 min 14 s. Each
replay reproduced its counterexample in 7 to 29 steps.

With the walk restart of the plan (every walk of the function restarts on
every command), and with the restart check and the cover point of a
narrowed walk removed, the translation model passed every other check,
liveness included, over 2,561,422 states. That run was made once by hand
and is not part of the make target.

4. Counterexamples
------------------

Each counterexample below is reproduced by the named replay of
``make -C dv/murphi``. Steps are in order, and P0 and P1 are 4 KB pages of
one 2 MB page.

4.1 Late read completion (plan as written)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Replay ``xlate_no_read_snapshot`` takes the plan's snapshot of published
pins only.

1. A TX context misses on P0 and a walk reads the 2 MB leaf.
2. The host remaps P0 and queues a single-page invalidation of P0, and the
   walk fills the 2 MB leaf it read before the remap.
3. The TX context hits, pins the entry, and egress accepts its read on a tag.
   The pin is released at acceptance.
4. The command kills the entry. No pin is published, so the snapshot is
   empty and the completion record is written.
5. The read completes and its data, from the page the host has just
   released, is consumed.

4.2 Read issued after the snapshot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Replay ``xlate_no_tag_inherit`` adds the read tags that overlap the command
at the snapshot, but nothing more.

1. The TX context pins P0.
2. The host remaps P0 and queues a single-page invalidation of P0.
3. The command kills the entry and its snapshot holds the TX pin. No read is
   in flight.
4. Egress accepts the read under the pin, and the pin is released, which
   empties the snapshot.
5. The completion record is written, and then the read completes and its
   data is consumed.

4.3 Walk-cache refill
~~~~~~~~~~~~~~~~~~~~~

Replay ``xlate_walk_cache_kept`` confirms the fix of finding DR-05 of the
design review. P0 and P1 are in separate sets.

1. A walk for P0 fills the 2 MB leaf into the IOTLB and the walk cache.
2. The host remaps P0 and queues a single-page invalidation of P0.
3. The command kills the IOTLB entry but not the walk-cache entry.
4. A lookup of P0 misses and refills the 2 MB leaf from the walk cache.
5. The completion record is written, and a write to P0 then uses the old
   translation.

4.4 Uncovered walk fills a 2 MB entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Replay ``xlate_uncovered_full_fill`` takes the walk restart rule proposed in
review as written (restart only walks whose page the command covers, and let
the others finish without filling the walk cache). P0 and P1 hash to one
set.

1. A lookup of P1 misses and the walker reads the leaf. The host answers
   with the 2 MB leaf.
2. The host remaps P0 and queues a single-page invalidation of P0.
3. The walk completion arrives.
4. The command does not restart the walk, because P1 is outside its range.
5. The walk fills the 2 MB entry, which still holds the old P0 translation,
   into the set that P0 shares.
6. A lookup of P0 hits that entry and pins it after the snapshot.
7. The completion record is written, and the write to P0 uses the old
   translation.

4.5 Pin published after the hit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Replay ``xlate_publish_after_hit`` lets a context publish its pin one step
after the hit that counted it.

1. A walk fills the 2 MB leaf. The host remaps P0 and queues a single-page
   invalidation of P0.
2. A lookup of P0 hits and increments the pin count, but the pin is not yet
   published.
3. The command kills the entry and takes an empty snapshot.
4. The pin is published and the completion record is written.
5. The write to P0 uses the old translation.

4.6 Walk restarted by commands on other pages (plan as written)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Replay ``xlate_restart_all_walks`` restarts every walk of the function on
every command.

1. A lookup of P1 misses and the walker issues its read.
2. A single-page invalidation of P0 restarts the walk, and its record is
   written.
3. A second single-page invalidation of P0 restarts the walk again.

The state after step 3 repeats the state after step 2, so a host that keeps
invalidating P0 keeps the walk for P1 from ever finishing. The model shows
the loop but cannot prove starvation without fairness, so the invariant
that a walk is not restarted twice by commands outside its page is the
check. With the committed rule, a walk can still be restarted without bound
by commands that cover its page or the whole function.

4.7 Sweep clear split by a command
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Replay ``flow_sweep_split_by_command`` lets a command run between the sweep
read of a bucket and its clear.

1. A function reset raises the flow generation, so every entry is stale.
2. The sweep reads bucket 0 of sub-table 0 and marks both ways stale.
3. An insert of N finds every candidate way occupied, plans a two-move
   chain through stale entries (which are dropped), and writes N into way 0
   of that bucket.
4. The sweep clears both ways from its earlier read, and N is gone while
   present.

4.8 Entry generation taken at write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Replay ``flow_entry_gen_at_write`` writes a new entry with the generation
current at the write instead of the command's stamp.

1. A delete of A frees a way of N's bucket.
2. An insert of N is accepted with the current generation and reaches its
   write slot.
3. A function reset raises the generation.
4. N is written with the new generation and is visible to the function's
   new owner, who never inserted it.

4.9 Stale entry moved behind the sweep
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Replay ``flow_move_copies_stale`` lets a move copy an entry of an old
generation.

1. An insert of N starts, and a function reset raises the generation from 0
   to 1 while the table is full.
2. Inserts of A and B of generation 1 need chains through stale entries.
   One chain copies a stale entry into a bucket that the sweep has already
   passed.
3. The sweep pass ends and generation 0 is marked clean.
4. A second function reset raises the generation back to 0. The stale copy
   is now a current entry of a key that the new owner never inserted.

4.10 Tests of the counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample has a directed test in the unit testbench of the
translation unit or of the flow table, with expected values taken from the
specification. Three also have an assertion in the unit's bound checker, which
runs in every test that instantiates the unit. The table below lists them.

=====  =========================================  ========================  =====================
Case   Counterexample                             Test                      Assertion
=====  =========================================  ========================  =====================
4.1    Late read completion                       ``xlate_inval_pin``
4.2    Read issued after the snapshot             ``xlate_late_read``
4.3    Walk-cache refill                          ``xlate_dr05``
4.4    Uncovered walk fills a 2 MB entry          ``xlate_uncovered_fill``
4.5    Pin published after the hit                ``xlate_publish_race``
4.6    Walk restarted by commands on other pages  ``xlate_walk_starve``
4.7    Sweep clear split by a command             ``flow_sweep_split``      ``a_sweep_not_split``
4.8    Entry generation taken at write            ``flow_gen_at_write``     ``a_entry_stamp``
4.9    Stale entry moved behind the sweep         ``flow_stale_move``       ``a_move_current``
=====  =========================================  ========================  =====================

``flow_stale_move`` failed on the engine as first built, which copied stale
entries in a move, and passes since moves drop them (rule F6). The rules of
section 5 that the counterexamples do not reach on their own are checked as
listed below.

======  ==================================================================
Rule    Test or assertion
======  ==================================================================
X2      ``a_lookup_sees_kill`` and ``a_lookup_sees_raise`` in the
        translation checker, and ``xlate_publish_race``, where lookups
        enter the pipeline on both sides of a page command
X9      ``xlate_timeout_tag``: a timed-out walk read gives a table read
        error and its tag serves the next walks with their own data. The
        quarantine and the discard of a late completion are tested in the
        completion tracker's testbench by ``cpl_late_reuse`` and proved by
        the formal proof ``cpl_tracker_tags``.
F4      ``a_sweep_not_split`` in the flow-table checker
F5      ``a_entry_stamp`` in the flow-table checker
F6      ``a_move_current`` in the flow-table checker
F7      ``flow_stale_move``: an insert into a closed bucket pair of stale
        entries is refused as table full before the sweep reaches the pair,
        and accepted after it
======  ==================================================================

5. Rules for the specification
------------------------------

The models had to decide the rules below. Each must be stated in the
specification, and the committed models check them as written.

5.1 Translation
~~~~~~~~~~~~~~~

The translation rules are listed below.

======  ==============================================================================
Rule    Statement
======  ==============================================================================
X1      A pinning hit increments the pin count and publishes the pin (function, page,
        size) in the same cycle. A command takes its snapshot only after every
        lookup ahead of it has done both (section 4.5).
X2      A lookup that decides after an invalidation probe has marked entries dead
        must see the kill, by forwarding within the lookup pipeline if the IOTLB
        is read before the hit stage.
X3      A read tag uses its translation from egress acceptance of the request
        until its last completion or its timeout. Each outstanding read tag
        holds the function, page and size it was issued under (section 4.1).
X4      A command's snapshot holds the published pins and the outstanding read
        tags that overlap its range. A read issued later under a pin that is in
        the snapshot joins the snapshot. The completion record waits for every
        pin and tag in the snapshot (section 4.2).
X5      Overlap is computed on the published page and size, so a 2 MB pin or
        read overlaps every 4 KB page of its 2 MB page.
X6      A walk in flight when a command of its function arrives restarts if the
        command covers its page. Otherwise it completes but fills only a 4 KB
        IOTLB entry for its own page and does not fill the walk cache
        (sections 4.4 and 4.6).
X7      A single-page command kills every walk-cache entry of the function that
        covers the page (section 4.3).
X8      An entry killed while pinned keeps its pin count, and a way with a
        non-zero pin count is never a victim. A fill into a set whose ways are
        all pinned waits.
X9      A timed-out tag is held out of the pool for one more timeout period, and
        a completion for it meanwhile is discarded as unexpected. No completion
        is assumed to arrive after that quarantine.
X10     The walker takes the generation when each walk attempt starts and fills
        with it. A generation raise, by command or function reset, waits until
        the scrub has cleared the next value.
X11     At a function reset, lookups during the quiesce request return no pin,
        walks of the function are aborted and their reads finish with the
        result dropped. Walk reads are issued with the PF requester ID. The
        host may reuse every page of the function once the reset completes.
======  ==============================================================================

5.2 Flow table
~~~~~~~~~~~~~~

The flow table rules are listed below.

======  ==============================================================================
Rule    Statement
======  ==============================================================================
F1      A lookup reads both candidate buckets in every way RAM in one cycle, and
        the engine accesses no way RAM in a cycle in which a lookup reads.
F2      The engine gets a cycle when no lookup is waiting. After three cycles in
        which it waited, it takes the fourth and the waiting lookup is held.
F3      A chain copies from the free end backwards, one way per slot. A key's old
        way is overwritten by the next copy or cleared in a later slot.
F4      A sweep never has an engine write to a bucket between its read of that
        bucket and its clear (section 4.7). Commands may run between buckets.
F5      A new entry carries the generation stamped on its command, not the
        generation at the write (section 4.8).
F6      A move drops an entry whose generation is not current instead of
        copying it (section 4.9).
F7      An entry of an old generation counts as occupied until it is swept.
F8      An insert of a key that is present with the current generation writes
        nothing and returns ``exists``.
F9      A flow generation value is reused only after a full sweep pass has
        cleared it. A function reset that would reuse it waits.
======  ==============================================================================

The models do not check the result of a command that becomes stale while it
runs. The specification must say whether such a result is dropped, as it is
for a command that is stale when it starts.
