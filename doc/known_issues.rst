=====================
Hobart-EP Known Issues
=====================

.. sectnum::

Open items
==========

This list holds every failing test, missed target, feature not yet built and
weakness found so far, a line and a reason each. Work lands with these items
open, and a release closes them.

Features not built
------------------

The features below are specified or required and are not built yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - MSI-X moderation
     - The interrupt unit sends every message at once. The moderation interval registers are not implemented.
   * - Synthesis, layout and equivalence sign-off
     - ``make pnr`` does not exist yet, and ``make synth`` has been run once on the default build only (see the README for what it reported). No netlist has passed a gate-level test or an equivalence check.
   * - Gate-level start from X
     - Not run.

Missed targets
--------------

Each row names the make target that measured the figure.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Target
     - Measured
     - Reason
   * - 9 KB RX frames on cold translations without overflow (DR-07)
     - 9 of 40 frames dropped under RX overflow (``make test``, ``dv/top`` rx_jumbo_cold)
     - Three serial 1 µs walks per frame exceed what the packet buffer covers when every page is cold. The queue manager prefetches only the first and last page of each buffer.
   * - 12.5 KB of TX reads in flight at 1 µs latency
     - About 8 KB sustained for a stream of 9 KB frames (``make test``, ``dv/unit/dma_tx`` dma_tx_jumbo reports the peak only)
     - Each TX context holds one pin until its reads complete, so a 9 KB frame reads one page at a time. Frames of 1,500 bytes reach 22,500 bytes in flight (``dv/unit/dma_tx`` dma_tx_inflight).
   * - Insert engine within 25 slots per insert
     - 28 slots worst case by construction (21 search reads, then up to 3 re-reads and 4 writes)
     - Each move re-reads its source bucket. The rate target of one command every 256 cycles is still met (``dv/unit/flow_table`` flow_rate).
   * - Function reset within 2,048 cycles in every case
     - Can exceed it after 15 resets of one function within one flow-table sweep pass, or on a second PF FLR before the sweep of the first ends
     - A flow generation value is reused only after the sweep has cleared it, and the reset waits for that.
   * - Coverage of 90 % of lines and branches
     - 74.4 % of lines and 77.5 % of branches from an incomplete run (``make coverage``, see the coverage datasheet)
     - The top-level and flow-table testbenches take longer than 25 minutes to compile in Verilator, and the completion tracker's and counters' testbenches fail there on input handshake checks. ``make coverage`` is therefore not part of CI yet.

Verification gaps
-----------------

The items below are built but not fully checked.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Formal proofs of the counters
     - After the two faults the proofs found were fixed, ``stats_fresh`` still fails on a trace with a carry into the high half of the watched counter, and ``stats_exact_reset`` times out. The trace has not been analysed.
   * - Formal proof of the completion tracker's tags
     - The bounded proof does not finish: every grant waits for the 208-cycle fill of the pair free list. Its properties run in simulation only. ``make formal`` is therefore not part of CI yet.
   * - Protocol-model counterexamples as tests
     - Of the nine counterexamples in the protocol models datasheet, the walk-cache refill (DR-05) and the pinned invalidation have top-level tests. The others (late read after the snapshot, pin published after the hit, walk starvation, sweep split by a command, generation at write, stale entry moved behind the sweep) have no directed test yet.
   * - Protocol-model rules X2, X9 and F4 to F7 in the RTL
     - The rules are in the specification, but no test or proof shows that the translation unit and the flow table follow each of them.
   * - Forwarded frames with idle cycles
     - RX DMA reads take the packet buffer's read port first, so a forwarded frame can have idle beats on MAC TX. The specification allows it, and a MAC that cannot accept them would underrun.
   * - Port record queue full
     - A frame that starts while the 256-entry frame record queue is full is discarded and counted on the PF row. No test reaches that path.
   * - Cross-function blocking at RX DMA intake
     - Frames are handed from a port to RX DMA in one channel, so while every RX context is busy, delivered frames of all functions wait behind the first one.
   * - TX admission order
     - TX DMA admits descriptors in arrival order across all rings, so one frame waiting for its reservation holds back other rings. A port held off by forwarded traffic also blocks host frames for the other port.
   * - Other VFs' delivery during an FLR
     - The target that the other VFs deliver within 1 % of a run without the FLR is not measured. ``vf_flr_reads`` checks only that their traffic is not disturbed.
   * - Delivery rate measured over short runs
     - ``rx_one_vf`` and ``rx_one_ring_rate`` post all descriptors before traffic, so they measure at most one ring's worth of frames at line rate.
   * - Array reads past 65 functions
     - Synthesis elaboration (``make elab``) warns 20 times per build that a per-function array of 65 entries is read with a 7-bit index. The index never exceeds 64 in operation, but simulation would give X and a netlist any value.
   * - Timing
     - Not measured. Paths at risk include the 64-way byte shifters in RX and TX DMA, the 256-to-1 muxes of the queue manager's ring stage, the 192-entry pin compares of the translation unit and the TLP egress credit arithmetic.
   * - Files over the split guideline
     - hep_queue_mgr_ring.sv, hep_queue_mgr_fetch.sv, hep_xlate_pipe.sv, hep_xlate_walk.sv, hep_flow_table_engine.sv and hep_cfg_space.sv are past about 600 lines of logic.
   * - Flop arrays over 4,096 bits
     - The translation unit's pin table, walk cache and waiter table, the flow table's occupancy bits and the instance map's written flags are flops by design choice.
   * - Mutants in CI
     - ``make mutants`` kills 26 of the 30 deliberate test bugs. M09 and M32 change reset values that are never observed and are waived with their reasons. M20 (an idle operation issued during a queue-manager clear) and M28 (a loop bound one past the end of a four-bit vector) survive because they are equivalent to the design, and their equivalence proofs by eqy did not finish (``make mutants-eqy``, 3,089 of 3,090 partitions of M28 proved). ``make mutants`` therefore fails and is not part of CI yet.
   * - Mutant table order
     - The mutant table was first drawn and run before its first commit. Its rows have not changed since except as the table's own rules allow.
   * - Completion after a timeout
     - A tag is reused after its timeout, so a very late completion can be taken for a newer read of the same tag. The protocol model assumes no completion arrives after a timeout.
