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
     - Missed by 1,170 ps by the estimate of the default build at commit f58f440 (``make synth``). Synthesized alone at commit d108e10 (``make synth-unit-NAME``), every unit meets the clock by the estimate except ``hep_dma_rx`` (missed by 4 ps on a same-cycle path from ``cfg_func_ctrl`` to ``dmarx_port0_frame_ready``), and three units keep negative endpoints: ``hep_tlp_tx`` (-157.2 ps from ``src_tlptx_req`` to the egress grant), ``hep_cpl_tracker`` (-91.0 ps into the timeout sweep age) and ``hep_parser`` (-7.9 ps from its beat input). In the whole design the latest path runs from the translation unit's registered function control to the walker's stale flags, which met the clock when the unit was synthesized alone, and the cause of the difference was not found. Paths between units (TX DMA's translation answers, RX DMA's issue queue into the egress grant) miss as well. Synthesis of the whole design stops trading time for area once the clock is out of reach, so its endpoint figures are worse than those of the units alone. The lite build was not synthesized.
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
     - Every page of a posted buffer is prefetched and a ring's reads fill in ring order, but the translation unit drops a prefetch while all 16 walkers are busy. With every page cold, the ring page walk, the descriptor read and the buffer walks of the first frames take longer than the packet buffer covers.
   * - Host TX at 12.5 GB/s for 9,216-byte frames
     - 9.33 GB/s at the top level, with 18,520 bytes of reads in flight at peak and 11,510 on average (``make test``, ``dv/top`` tx_line_rate_9216, xfail)
     - TX buffer pages are prefetched when the descriptor is handed to TX DMA, which cut the slow pinned lookups from 53 to 5 in one run, but the mean bytes in flight (11,510) stay below the 12.5 KB that 1 µs needs. Prefetching when the descriptor arrives gave no gain.
   * - Host TX at 12.5 GB/s for 256-byte frames
     - 12.14 GB/s at the top level, with 17,024 bytes in flight at peak and 13,740 on average (``dv/top`` tx_line_rate_256, xfail) and 10.64 GB/s in TX DMA alone (``dv/unit/dma_tx`` dma_tx_rate_256, xfail)
     - TX DMA has 64 contexts, and the translation unit's 64 TX pin slots bound the frames in flight. In the unit test most buffers cross a page, so a frame holds 1.55 pins on average. More TX pin slots in the translation unit would raise both figures.
   * - Insert engine within 25 slots per insert
     - 28 slots worst case by construction (21 search reads, then up to 3 re-reads and 4 writes)
     - Each move re-reads its source bucket. Keeping whole entries from every search read would avoid it at a high flop cost. The rate target of one command every 256 cycles is met (``dv/unit/flow_table`` flow_rate).
   * - Coverage in CI
     - No complete run of ``make coverage``. A partial run over the 150 tests that finished reached 97.7 % of lines, 97.2 % of branches and 215 of 227 plan bins.
     - The Verilator model of the flow-table unit testbench is one 34 MB C++ file, which compiled for over 23 processor minutes without finishing, and the top-level model took 17 minutes to build on a loaded machine. So ``make coverage`` is not in CI. The run leaves out ``drops_lite``, ``rand_s8`` and 18 unit tests that need a second parameter set, and 10 slow full-load tests and five random seeds for run time, each with its reason in ``dv/coverage/skipped.txt``. ``rand_s3`` failed in Verilator on the cycle of the first request after ``rst_n`` before a testbench race at that edge was fixed, and was not run there again.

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
   * - ``dv/unit/xlate`` xlate_prefetch_burst
     - A burst of 32 prefetches loses the 16 that find every walker busy.

Verification gaps
-----------------

The items below are built but not fully checked.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Completion tracker proofs in CI
     - ``make formal-ci`` checks the six property groups of the tracker to a depth of 40 cycles only. The full proofs (``make formal``) took 256 to 519 s at load averages of 30 to 60 and can pass the 600 s limit on a busier machine. ``p_done_reported`` has no full proof. The proofs cover one-line, one-beat reads and no PF reset, so reads of several lines, reassembly, the TX line budget and PF reset are left to simulation. At a one-bit timer, ``p_reuse_after_quarantine`` cannot fail, and the end of a quarantine is covered by the pool and grant properties instead.
   * - Proofs not written
     - No proof covers the queue manager's descriptor pool (no slot lost or handed out twice), the order of a frame's data writes, writeback and message across RX DMA, the queue manager and the interrupt unit, or the 512-cycle invalidation record bound. The record bound is checked in simulation (five translation unit tests with the bound checker), and ``inval_record_release`` proves that a record is written only after the pins are released.
   * - ACL commit proof size
     - ``acl_commit`` is proved at 16 rules to a depth of 9. The full 256 rules are checked in simulation only.
   * - Formal tool on tracker counterexamples
     - The proof tool stops with an internal error on a tracker counterexample, so such a run ends as an error rather than a failure. It still fails ``make formal``. The planted-fault runner reads the engine's own verdict.
   * - Mutant M20
     - Waived. It advances the arbitration pointer and marks ring 0's function busy during a PF clear, which changes timing only. No equivalence proof was run.
   * - Random regression reach
     - The random test now draws RX overflow bursts, failed descriptor reads, VF FLRs with the VF's reads in flight and table-full inserts. Most of its overflows come from the VF's ``PB_CAP`` share, and a full port buffer was reached in 1 of 7 bursts. A descriptor read failure is drawn on RX rings only while the ring is empty. Four plan bins cannot be hit as the test draws: out of range on 2 MB and 1 GB pages (out-of-range buffers use 4 KB pages), VF Enable cycled under traffic, and completions split in several parts (the split is sampled only as whole or split).
   * - CI run time
     - A fresh clone ran ``.ci/run`` in 9.5 minutes on eight cores at commit 26890ba (lint 58 s, test 353 s, elab 14 s, formal-ci 17 s, mutants 114 s). It was not measured on two cores.
   * - Translation model and the tag quarantine
     - The quarantine of timed-out tags is not in ``make model``, because it doubles the state count and ran past five minutes under load. The protocol models datasheet says why its checks still hold.
   * - New queue-manager paths
     - The forwarding of ring state into the ring stage and the ring-order fill added in the timing work have no checker assertion of their own, and no test checks the fill order directly.
   * - TX prefetch under a slow translation port
     - A TX descriptor that finds the prefetch queue full is handed out without its prefetch (2,559 of 5,083 TX pages in ``qm_backpressure``, 25 % ready). The unit check of at most one page in ten missed applies only at full ready.
   * - Configuration-space checker
     - ``a_quiesce_ack_hold`` fired once during a PF FLR with one VF's walk and descriptor reads held, and could not be reproduced.
   * - ``vf_flr_load`` stall
     - One run in a copy of the tree with changes in flight left two RX frames outstanding. It was not reproduced on the committed tree, where the test and four more seeds of it pass.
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
   * - RX data with slow translations
     - When the translation unit held prefetches and pushed back on the queue manager's translation port (a variant, not committed), ``rx_line_rate_mix`` and ``mac_tx_no_gap`` saw RX descriptors carrying bytes that matched no frame, and ``vf_flr_load`` left 30 RX frames outstanding. The same tests pass on the committed design. The cause is not found.
   * - Fault records lost with early TX prefetch
     - Prefetching TX buffers when their descriptors arrive (a variant, not committed) made ``rand_s3`` and ``rand_s8`` lose three expected fault records each, during a VF reset with reads held. The cause is not found. It may lie in how the translation unit records a fault for a pinned lookup that joins a prefetch's walk.
   * - TX frame offered before it is whole
     - A frame is offered on MAC TX at 96 beats, before its last beat is queued. It rests on the argument that its queue cannot run dry, since each port gets at least every other line read. Nothing asserts it apart from the port checker's no-gap assertion in the tests that run.
   * - Invalidation record order
     - The record engine served the lowest ready slot, so a stream of commands could hold a higher slot's record back past the 512-cycle bound. Ready slots are now served in round robin, which bounds the wait by seven other records. No test or proof drives such a stream.
   * - Completion after the quarantine
     - A completion that arrives more than twice ``CPL_TIMEOUT`` after its request can be taken for a newer read of the same tag. The specification requires the host to answer within that time.
   * - Timeout and unexpected completion in one cycle
     - The tracker's error output has one slot and the unexpected completion takes it, so the timeout's AER report is lost.
   * - Finish delayed behind a timeout
     - A completion's finish pushed out by a timeout waits for the retire scan, up to 128 cycles, and longer when further timeouts take the slot.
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
     - Synthesized alone, ``hep_flow_table``, ``hep_stats`` and ``hep_cpl_tracker`` meet the clock by 2 to 8 ps by the estimate of the layout, and ``hep_dma_tx`` and ``hep_queue_mgr`` have 2.2 and 4.4 ps of endpoint slack (``make synth-unit-NAME``), so their layouts may miss.
   * - TX DMA area
     - The 64 TX contexts raised TX DMA from 117,167 to 300,748 cells, and the completion tracker's TX line pairs from 208 to 256.
   * - Long files
     - ``hep_queue_mgr_ring.sv`` (817 lines) and ``hep_queue_mgr_fetch.sv`` (774 lines) are past the 600-line split of the house style.
   * - TX read span
     - Nothing asserts that a read in the TX stream spans at most 8 lines. It holds because reads end on an MRRS boundary and MRRS is at most 512 bytes.
   * - Specification gaps
     - The specification does not say when a PF FLR or hot reset is over for the host, or what accesses to a VF do after VF Enable is set again while the reset of every VF is still running.
   * - Flop arrays over 4,096 bits
     - The translation unit's pin table, walk cache and waiter table, the flow table's occupancy bits, the instance map's written flags, the moderation deadlines (5,984 bits) and frame counts (4,352 bits), and the queue manager's chunk-valid flags (8,192 bits) are flops, because each is compared or updated across many entries in one cycle.
