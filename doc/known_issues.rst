..
   ==========================================================================
   known_issues.rst
   Open items of Hobart-EP
   ==========================================================================

======================
Hobart-EP Known Issues
======================

.. sectnum::

Open items
==========

This list holds every failing test, missed target, check not yet in CI and
weakness found so far, a line and a reason each. Work lands with these items
open. Release 1.0 is not tagged, because the requirements make a release wait
for the clock, the layouts, coverage in CI and the other checks below.

Sign-off not reached
--------------------

The sign-off steps below are built in part, or missed after two rounds of
work. Each names the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State and reason
   * - Clock of 450 MHz in synthesis
     - Missed by 1,170 ps by the estimate of the default build at commit f58f440 (``make synth``). Synthesized alone at commit d108e10 (``make synth-unit-NAME``), every unit meets the clock by the estimate except ``hep_dma_rx`` (missed by 4 ps on a same-cycle path from ``cfg_func_ctrl`` to ``dmarx_port0_frame_ready``), and three units keep negative endpoints: ``hep_tlp_tx`` (-157.2 ps from ``src_tlptx_req`` to the egress grant), ``hep_cpl_tracker`` (-91.0 ps into the timeout sweep age) and ``hep_parser`` (-7.9 ps from its beat input). Of the units changed since then, ``hep_cpl_tracker``, ``hep_dma_tx``, ``hep_queue_mgr`` and ``hep_xlate`` were synthesized alone again and still meet the clock by the estimate, with the figures given under thin layout margins below. The FIFO's RAM path changed in every unit that uses it, and the others of those units were not synthesized again. In the whole design the latest path runs from the translation unit's registered function control to the walker's stale flags, which met the clock when the unit was synthesized alone, and the cause of the difference was not found. Paths between units (TX DMA's translation answers, RX DMA's issue queue into the egress grant) miss as well. Synthesis of the whole design stops trading time for area once the clock is out of reach, so its endpoint figures are worse than those of the units alone. The lite build was not synthesized.
   * - Unit layouts
     - ``make pnr`` passes for ``hep_parser``, ``hep_cfg_space``, ``hep_tlp_rx``, ``hep_tlp_tx``, ``hep_stats`` and ``hep_dma_rx`` (at 8 contexts). ``hep_mmio`` ends with 3 router violations on M4 at one pin of a mailbox macro. ``hep_xlate``, ``hep_queue_mgr``, ``hep_flow_table``, ``hep_port``, ``hep_classify``, ``hep_irq``, ``hep_acl``, ``hep_dma_tx`` and ``hep_cpl_tracker`` were not laid out, because they stay above 40,000 cells at the sizes their parameters allow (``hep_irq`` has 67,938 cells and no size parameter), or, for ``hep_acl`` at 16 rules, for lack of time.
   * - Equivalence
     - ``make equiv`` proved the routed netlists of seven units equal to their RTL at commit e9d794d (``hep_dma_rx`` at e2ce191). Five of them allow any netlist value where the RTL gives x (FIFO read data, x constants and x array indexes). The layouts of ``hep_tlp_tx`` and ``hep_mmio`` in those runs had failed their own checks. RTL changes made since then are not proved.
   * - Gate level
     - ``make gate`` ran the synthesized default build at commit e9d794d: ``enum_basic`` and ``rx_one_vf`` pass on the netlist, and every control output is known after reset from x. The runs use no timing, and RTL changes made since then were not run at gate level. The framing outputs (``pcie_tx_data``, ``tdata`` and their flags) stay x until their first valid beat.

Missed targets
--------------

Each row names the make target that measured the figure. The host TX and
cold RX targets have had two rounds of work.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Target
     - Measured
     - Reason
   * - 9 KB RX frames on cold translations without overflow (DR-07)
     - 6 of 40 frames dropped under RX overflow (``make test``, ``dv/top`` rx_jumbo_cold, xfail)
     - Every page of a posted buffer is prefetched, a ring's reads fill in ring order, and a prefetch that finds every walker busy now waits in a queue of 16 instead of being dropped, which left the figure unchanged (a queue of 128 that dropped no prefetch lost 7 frames). With every page cold, the ring page walk (about 3.3 µs), the descriptor read and the buffer walks of the first 16 pages, each of three table reads against a cold walk cache, take longer than the packet buffer covers.
   * - Host TX at 12.5 GB/s for 9,216-byte frames
     - 9.12 GB/s at the top level, with 18,520 bytes of reads in flight at peak and 11,524 on average (``make test``, ``dv/top`` tx_line_rate_9216, xfail). It was 9.33 GB/s before the translation unit queued its prefetches.
     - TX buffer pages are prefetched when the descriptor is handed to TX DMA, which cut the slow pinned lookups from 53 to 5 in one run, but the mean bytes in flight (11,524) stay below the 12.5 KB that 1 µs needs. Prefetching when the descriptor arrives gave no gain.
   * - Host TX at 12.5 GB/s for 256-byte frames
     - 12.05 GB/s at the top level, with 16,896 bytes in flight at peak and 13,662 on average (``dv/top`` tx_line_rate_256, xfail) and 10.64 GB/s in TX DMA alone (``dv/unit/dma_tx`` dma_tx_rate_256, xfail)
     - TX DMA has 64 contexts, and the translation unit's 64 TX pin slots bound the frames in flight. In the unit test most buffers cross a page, so a frame holds 1.55 pins on average. More TX pin slots in the translation unit would raise both figures.
   * - Insert engine within 25 slots per insert
     - 28 slots worst case by construction (21 search reads, then up to 3 re-reads and 4 writes)
     - Each move re-reads its source bucket. Keeping whole entries from every search read would avoid it at a high flop cost. The rate target of one command every 256 cycles is met (``dv/unit/flow_table`` flow_rate).

Failing tests
-------------

The tests below fail and are marked xfail in their ``tests.txt``, so they do
not fail CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``dv/top`` tx_line_rate_9216, tx_line_rate_256
     - Host TX rate, see the missed targets above.
   * - ``dv/unit/dma_tx`` dma_tx_rate_256
     - TX pin slots, see the missed targets above.
   * - ``dv/top`` rx_jumbo_cold
     - Cold 9 KB frames, see the missed targets above.

Verification gaps
-----------------

The items below are built but not fully checked.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Completion tracker proofs
     - The six property groups have bounded checks of 40 cycles, which pass. The full proofs of the ownership, quarantine, retirement and done event groups pass in 37 to 293 s at a load average of 64 to 82. The full proofs ``cpl_tracker_accept`` and ``cpl_tracker_done_once`` ended undecided after 2,400 s once the grants were registered and the completion header decoded per tag, so ``make formal``, which CI runs, fails on them. They are listed in ``FORMAL_NOT_CI``, which ``make formal-ci`` leaves out. ``p_accept_owner``, ``p_stray_unexpected`` and ``p_done_once`` are proved only to 40 cycles, and the full proofs that assume them rest on that. The proofs cover one-line, one-beat reads and no PF reset, so reads of several lines, reassembly, the TX share and PF reset are left to simulation. At a one-bit timer, ``p_reuse_after_quarantine`` cannot fail, and the end of a quarantine is covered by the pool and grant properties instead. The full proof of ``p_done_reported`` assumes ``p_done_once``, so it passes with the planted fault ``cpl_done_client``, which breaks that assumption.
   * - Limits of the pool, order and record bound proofs
     - ``queue_mgr_pool`` is proved at 4 rings and 8 chunks, where a ring holds at most 4 chunks, so the limit of 32 chunks per ring rests on simulation, as do the chunk map path and the chunk named by a writeback commit, which the proof assumes. Its ring pickers are cut, so it shows no progress. The order of data, writeback and message is proved in four parts (``dma_rx_order_bmc``, ``queue_mgr_order``, ``queue_mgr_event``, ``irq_order``), and the RX DMA part is bounded to 22 cycles at two contexts. Their composition rests on the rule that a writeback record holds only descriptors already reported done, which has no proof, and on egress keeping one acceptance order. ``hep_irq`` is proved with one VF only. ``inval_record_bound`` proves the record bound at egress waits of up to 15 cycles. At full size the 512-cycle bound needs egress to take each request and data beat of a record within 30 cycles, which is not proved.
   * - ACL commit proof size
     - ``acl_commit`` is proved at 16 rules to a depth of 9. The full 256 rules are checked in simulation only.
   * - Formal tool on tracker counterexamples
     - The proof tool stops with an internal error on a tracker counterexample, so such a run ends as an error rather than a failure. It still fails ``make formal``. The planted-fault runner reads the engine's own verdict.
   * - Mutant M20
     - Waived. It advances the arbitration pointer and marks ring 0's function busy during a PF clear, which changes timing only. No equivalence proof was run.
   * - Random regression reach
     - The nine seeds of ``make test`` hit all 227 plan bins together and 190 to 202 each. Several bins are hit by one or two seeds only, so a design change that moves timing can move which of them a seed reaches. The twelve reset and traffic pairs are drawn by seed, but the flow command and invalidation crosses still depend on the draws. Most overflows come from the VF's ``PB_CAP`` share, and a full port buffer was reached in 1 of 7 bursts in an earlier measurement. A descriptor read failure is drawn on RX rings only while the ring is empty. The pinned bin of the invalidation cover point records an invalidation issued while frames of the function are sent, and does not observe a pin.
   * - Top-level reference model
     - The model decides that a frame finds no descriptor when the frame is sent, while the design takes the descriptor when a context asks for it, and the model does not predict RX overflow drops. With slower translations or descriptor supply, as in a probe that held the translation unit's prefetches, frames that the design delivered correctly after more descriptors were posted are reported as buffers that match no frame, and overflow drops as frames left outstanding.
   * - Coverage run
     - ``make coverage`` passes in CI (94.5 % of lines, 97.1 % of branches and 224 of 227 plan bins in the CI run below). It leaves out the lite build (``drops_lite``, ``rand_s8``), 18 unit tests with a second parameter set, ten slow full-load tests and five random seeds, each with its reason in ``dv/coverage/skipped.txt``, so lines reached only there are not counted. The reasons of the full-load tests and of ``rand_s3`` to ``rand_s6`` come from an earlier partial run and were not measured again. The random seeds are slow in Verilator because every constrained ``randomize()`` of the stimulus classes goes to an SMT solver.
   * - CI run time
     - CI aims at half an hour. A fresh clone of commit 3e7c689 passed ``.ci/run`` with an empty HOME in 20.4 minutes on eight cores at a load average under 13 (lint 51 s, test 342 s with 280 passed, elab 14 s, formal 69 s, mutants 115 s, coverage 623 s). It was not measured on fewer cores, where coverage and the test suite would take several times as long.
   * - Translation model and the tag quarantine
     - The quarantine of timed-out tags is not in ``make model``, because it doubles the state count and ran past five minutes under load. The protocol models datasheet says why its checks still hold.
   * - TX prefetch under a slow translation port
     - A TX descriptor that finds the prefetch queue full is handed out without its prefetch (2,559 of 5,083 TX pages in ``qm_backpressure``, 25 % ready). The unit check of at most one page in ten missed applies only at full ready.
   * - Configuration-space checker
     - ``a_quiesce_ack_hold`` fired once during a PF FLR with one VF's walk and descriptor reads held, and could not be reproduced. It also fired for RX DMA five and ten cycles after a hot reset under traffic that followed a VF Enable clear with held reads (one random seed of 159 on a tree with changes in flight), and was not reproduced in a rerun of the seed or in 14 directed runs.
   * - ``vf_flr_load`` stall
     - One run in a copy of the tree with changes in flight left two RX frames outstanding. It was not reproduced on the committed tree, where the test and four more seeds of it pass. In a probe with a held prefetch port the same symptom came from RX overflow drops that the reference model does not predict (see above), which is the likely cause.
   * - Gate-level runs
     - Only ``enum_basic`` and ``rx_one_vf`` ran on the netlist, without timing. The routed unit netlists were not simulated.

Weaknesses found by reasoning
-----------------------------

The items below were found by reading the design or by probes, and have no
test in the suite.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Fault records lost with early TX prefetch
     - A pinning lookup that joined a failing walk finishing just before its function's reset got the fault without a record. This is fixed (the replayed fault now checks the function's state, ``dv/unit/xlate`` xlate_join_fault). The variant that first lost three records in ``rand_s3`` and ``rand_s8`` did not fail again when rebuilt, so the link between the two rests on reasoning.
   * - Translation port held by the translation unit
     - In a probe in which the translation unit held the queue manager's prefetches while any walk had waiters, step 4 of a VF reset took 5,449 cycles against the 2,048-cycle bound, because a function reset waits for that port to drain. The committed translation unit takes every prefetch.
   * - Translation prefetches around a reset and a free walker
     - The prefetch queue is emptied one cycle after the start of any function's quiesce or reset, which also drops prefetches of other functions pushed in those cycles (DR-18). A new prefetch in the lookup stage can take a walker that frees while a pinning lookup waits (DR-19). Both were found by reading.
   * - Prefetch queue shared by TX and RX
     - TX hand-outs may fill the queue manager's translation prefetch queue to 15 entries, while an RX line is filled only with the queue at 11 or fewer, so a slow translation port could hold RX fills back. Found by reading. Giving RX lines priority in a trial did not change the slow unit test, which was bound by throughput, and was not kept.
   * - Invalidation record order
     - Ready records are served in round robin, and ``inval_record_bound`` proves that at most seven other records start ahead of a ready slot with commands in any cycle. No simulation test drives such a stream.
   * - Completion after the quarantine
     - A completion that arrives more than twice ``CPL_TIMEOUT`` after its request can be taken for a newer read of the same tag. The specification requires the host to answer within that time.
   * - Timeout report held behind a completion error
     - A timeout that meets a completion error in the same cycle is held and reported in a later cycle that carries no other error, and the error output is never left free two cycles in a row while a timeout is held. A stream of erroneous completions in every cycle holds the report back for as long as it lasts, because each completion error must be reported in its own cycle. Its tag retires only after the report.
   * - Finish delayed behind a timeout
     - A completion's finish pushed out by a timeout is held for one cycle. A finish pushed out twice in a row, as when neighbouring tags time out every other cycle while a completion finishes every cycle, is deferred on its tag and sent in the first cycle after that has no timeout and no held finish. Under completions that finish a read in every cycle the held finishes follow one another, so a deferred finish waits until that stream pauses. No test measures this wait beyond the 24-cycle bound of ``cpl_finish_meet``.
   * - TX grant after a grant
     - The completion tracker's ready is a register, computed for the request that waits, or for a read of 8 lines when none waits or the waiting one is granted in that cycle. A TX request that follows a grant at once therefore waits one cycle while fewer than 8 lines of the TX share are free, and a grant that takes the last staged line pairs leaves the next TX request waiting up to four cycles while the stage refills. Found by reading, not measured.
   * - TX line pairs at a PF reset
     - A PF reset marks the line pairs of every TX read for return at once, while the completion pipeline can still write the lines of a completion accepted just before the reset for up to about ten cycles. A pair returned and granted again within that time could take such a write. In the reset sequence no read is outstanding when the reset request rises, so only a bare reset pulse, as in the unit testbench, can reach this. Found by reading.
   * - Outstanding count after a grant
     - A grant enters its function's outstanding count one cycle after the grant, so step 3 of a reset could miss a read granted in the cycle before it reads the count. This rests on each client acknowledging a quiesce only after its last grant, which no assertion checks.
   * - RX contexts held by two functions
     - Two stalled functions at the 16-context cap hold all 32 RX contexts, and frames of other functions then wait. The cap limits each function but reserves nothing for the others.
   * - RX DMA intake rate
     - A port offers RX DMA at most one frame every 3 cycles. That covers 256-byte frames at line rate (45.3 Mpps) but not 64-byte frames (148.8 Mpps per port).
   * - IOTLB range-command share
     - A function that issues range or whole-function invalidations faster than one every 3.5 cycles can use up its share of generation values. The next such command then waits up to one scrub pass (1,800 cycles), past the 512-cycle record bound.
   * - ``TX_PORT`` change with descriptors outstanding
     - Up to 5 descriptors of the function can reach the new port's queue. If it is full, both ports' descriptor streams wait for as long as that port is held off. The specification asks software to change ``TX_PORT`` only with no TX descriptor outstanding.
   * - Egress rate of one source
     - One source gets an acceptance every cycle only while every class has credits for the largest request (17 data credits). Otherwise it waits a cycle between acceptances, and a request from an idle source is accepted one cycle after it is first presented.
   * - Queue manager hand-out margin
     - One ring hands out a descriptor every 9.77 cycles against the 9.9 that 256-byte line rate needs (``dv/unit/queue_mgr`` qm_one_ring_rate), so the pipeline stages added for timing left little margin.
   * - Thin layout margins
     - Synthesized alone (``make synth-unit-NAME``), ``hep_flow_table`` and ``hep_stats`` meet the clock by 2 to 8 ps by the estimate of the layout, so their layouts may miss. After the changes of the last round, ``hep_cpl_tracker`` meets by 1 ps with a worst endpoint of -90.7 ps, ``hep_dma_tx`` by 61 ps with an endpoint at -92.3 ps (from the translation answer to a context's progress, a path that was not changed), ``hep_queue_mgr`` by 17 ps with an endpoint at -25.4 ps in its data stage (also unchanged), and ``hep_xlate`` by 39 ps with an endpoint at -11.0 ps into the walkers' stale flags (165,255 cells with the new prefetch queue). The first three runs used a working tree with changes of other units in flight.
   * - TX DMA area
     - The 64 TX contexts raised TX DMA from 117,167 to 300,748 cells, and the completion tracker's TX line pairs from 208 to 256.
   * - Long files
     - ``hep_cpl_tracker.sv`` (647 lines of logic), ``hep_queue_mgr.sv`` (631), ``hep_xlate_pipe.sv`` (622), ``hep_xlate_walk.sv`` (614) and ``hep_queue_mgr_ring.sv`` (607) are a little past the split at about 600 lines of logic of the house style.
   * - Specification gaps
     - The specification does not say when a PF FLR or hot reset is over for the host, or what accesses to a VF do after VF Enable is set again while the reset of every VF is still running.
   * - Flop arrays over 4,096 bits
     - The translation unit's pin table, walk cache and waiter table, the flow table's occupancy bits, the instance map's written flags, the moderation deadlines (5,984 bits) and frame counts (4,352 bits), and the queue manager's chunk-valid flags (8,192 bits) are flops, because each is compared or updated across many entries in one cycle.
