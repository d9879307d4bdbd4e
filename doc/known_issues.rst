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
open, and a release closes them.

Sign-off not reached
--------------------

The sign-off steps below are built in part or not yet built.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State and reason
   * - Clock of 450 MHz in synthesis
     - Missed by 1,191 ps by the pre-layout estimate of the default build (``make synth``, latest path in the translation pipeline from ``s1_q`` to ``s2_disabled_q``). Thirteen units have endpoints with negative slack, listed in the synthesis and layout datasheet. The lite build was not synthesized.
   * - Unit layouts
     - ``make pnr`` passes for ``hep_parser``, ``hep_cfg_space`` and ``hep_tlp_rx``. ``hep_tlp_tx`` misses setup at WC by 234.9 ps on the same-cycle path from ``src_tlptx_req`` to ``tlptx_src_req_ready``. ``hep_stats`` and ``hep_mmio`` end with 926 and 345 router violations on M4 at the pins of the ``fakeregfile_128x64`` macros. The other nine units have not been laid out, and ``hep_acl`` has no rule-count parameter to reduce its 577,684 cells.
   * - Equivalence and gate level
     - No routed netlist has been compared with its RTL, and no netlist has run a top-level test or a start from X.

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
     - Every page of a posted buffer is now prefetched, but the translation unit drops a prefetch while all 16 walkers are busy (118 dropped against 54 walked in this test). A variant that held such prefetches and pushed back on the queue manager dropped none and lost 7 frames, and broke three other tests (see the weaknesses below), so it was not taken. With every page cold, the ring page walk, the descriptor read and the buffer walks of the first frames take longer than the packet buffer covers.
   * - Host TX at 12.5 GB/s for 9,216-byte frames
     - 5.70 GB/s at the top level (``make test``, ``dv/top`` tx_line_rate_9216, xfail). TX DMA alone reaches 13.79 GB/s with 13,788 bytes of reads in flight on average (``dv/unit/dma_tx`` dma_tx_rate_9216).
     - About one pinned lookup in four misses at the top level and waits about 500 cycles for a walk. Most are first pages of TX buffers, which nothing prefetches.
   * - Host TX at 12.5 GB/s for 256-byte frames
     - 2.75 GB/s at the top level (``dv/top`` tx_line_rate_256, xfail) and 3.66 GB/s in TX DMA alone (``dv/unit/dma_tx`` dma_tx_rate_256, xfail)
     - The 16 TX contexts hold at most 4 KB of reads. About 56 contexts would cover 1 µs of latency at this frame size.
   * - TX admission per port at the top level
     - 0.40 GB/s on port 1 while port 0's MAC is held off, against 6.14 GB/s before (``make test``, ``dv/top`` tx_port_holdoff, xfail). TX DMA alone keeps the rate (``dv/unit/dma_tx`` dma_tx_holdoff).
     - TX DMA raises a hold for functions whose port queue is full, but the queue manager does not take it, so it keeps handing out descriptors of the held port. A version that passed over the held functions' TX rings met the target (7.70 GB/s) but made ``rand_s2`` see an idle cycle inside a host frame on MAC TX, with a cause not found, so it was not kept.
   * - Insert engine within 25 slots per insert
     - 28 slots worst case by construction (21 search reads, then up to 3 re-reads and 4 writes)
     - Each move re-reads its source bucket. Keeping whole entries from every search read would avoid it at a high flop cost. The rate target of one command every 256 cycles is met (``dv/unit/flow_table`` flow_rate).
   * - Formal proof of the ACL commit in CI
     - Not decided (``make formal``, acl_commit)
     - Model preparation of the full 256-rule ACL ran past the 600 s proof limit on a lightly loaded machine, and the ACL has no rule-count parameter to prove it smaller. The proof is left out of ``make formal-ci``, and its properties run in simulation (``dv/formal/sim/acl``).
   * - Coverage of 90 % of lines and branches
     - 94.4 % of lines and 94.8 % of branches over the 115 tests that passed in Verilator, from a run that did not finish (``make coverage``), and 23 of 227 plan bins hit
     - ``make coverage`` is not in CI. It ran past 40 minutes on a loaded machine. 29 tests stop on the completion tracker's checker, whose ``|=>`` inside a generate loop Verilator 5.052 evaluates with the first iteration's values, and ``rand_s1``, ``rand_s2`` and ``rand_s7`` stop on a page-size ``dist`` constraint that Verilator's ``randomize()`` does not solve.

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
   * - ``dv/top`` tx_port_holdoff
     - TX admission per port, see the missed targets above.
   * - ``dv/unit/dma_tx`` dma_tx_rate_256
     - TX context count, see the missed targets above.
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
   * - Completion tracker proof
     - Proved in full at reduced sizes in 144 s on a lightly loaded machine (``make formal``), but it ran past the 600 s limit three times out of four at load averages of 40 to 100, so a busy CI machine can fail it. The proof drives no PF reset.
   * - Descriptor pool
     - No proof that the chunked pool loses or duplicates no slot.
   * - Mutant M20
     - Waived. It advances the arbitration pointer and marks ring 0's function busy during a PF clear, which changes timing only. No equivalence proof was run.
   * - Mutant rows with repeated text
     - M28's text occurs four times in ``hep_xlate_pipe.sv``, so an edit above it gives no result until the table's line is updated.
   * - Translation model and the tag quarantine
     - The quarantine of timed-out tags is not in ``make model``, because it doubles the state count and ran past five minutes under load. The protocol models datasheet says why its checks still hold.
   * - Random regression reach
     - The random test holds frames back to keep the packet buffer under half full, so it never reaches RX overflow. It draws no descriptor read failure and no VF FLR with that VF's own reads in flight. No seed got a table-full flow result at 81 % load, so the model's check of a refusal is not exercised.
   * - CI run time
     - A fresh clone ran ``.ci/run`` in 9.5 minutes on eight cores. It was not measured on two cores.
   * - Configuration-space checker
     - ``a_quiesce_ack_hold`` fired once during a PF FLR with one VF's walk and descriptor reads held, and could not be reproduced.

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
     - When the translation unit held prefetches and pushed back on the queue manager's translation port (a variant, not committed), ``rx_line_rate_mix`` and ``mac_tx_no_gap`` saw RX descriptors carrying bytes that matched no frame, and ``vf_flr_load`` left 30 RX frames outstanding. The same tests pass on the committed design. The cause is not found, and it may be a data fault in the queue manager or RX DMA that the committed translation timing does not reach.
   * - Idle cycle inside a host frame
     - With the queue manager passing over held TX rings, ``rand_s2`` saw TX DMA drop ``valid`` inside a 90-byte host frame on port 1 (its checker's ``a_port1_no_gap``). The committed design does not reach it in any test, but the fault behind it may lie in TX DMA's stream and only wait for other timing.
   * - Prefetch order
     - The queue manager issues the prefetches of frames 8 to 15 of a read before those of frames 0 to 7, so with every walker busy the first frame's pin waits longest.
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
   * - TX read span
     - Nothing asserts that a read in the TX stream spans at most 8 lines. It holds because reads end on an MRRS boundary and MRRS is at most 512 bytes.
   * - Specification gaps
     - The specification does not say when a PF FLR or hot reset is over for the host, or what accesses to a VF do after VF Enable is set again while the reset of every VF is still running.
   * - Flop arrays over 4,096 bits
     - The translation unit's pin table, walk cache and waiter table, the flow table's occupancy bits, the instance map's written flags, the moderation deadlines (5,984 bits) and frame counts (4,352 bits), and the queue manager's chunk-valid flags (8,192 bits) are flops, because each is compared or updated across many entries in one cycle.
