..
   ==========================================================================
   verification_plan.rst
   Top-level verification of Hobart-EP
   ==========================================================================

=====================================
Hobart-EP Top-Level Verification Plan
=====================================

.. sectnum::

Environment
===========

The top-level testbench ``tb_hep`` instances ``hep_top`` as ``dut`` with the
``ACL_EN`` and ``PAGE_1G_EN`` parameters of the build under test, and runs at
450 MHz (2,222 ps period). Every model drives its inputs at the falling edge
and samples the outputs there, so no model races the design's flops. The
classes live in the package ``hep_env_pkg`` (``dv/env``). They are plain
classes joined by mailboxes and tasks. Nothing is randomized with
``randomize()``, so the same code runs in the simulator and in Verilator.

The models of the environment are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Role
   * - ``hep_tlp``
     - TLP fields, encode to the link byte stream and decode from it. MRd and MWr with 3 and 4 DW headers, CfgRd0/1 and CfgWr0/1, Cpl and CplD, messages. Header dwords are big endian as on the link, and byte 0 of the stream is bits 7:0 of a beat.
   * - ``hep_rc_driver``
     - Root complex. Sends TLPs on ``pcie_rx_*``, one start per beat with the header at byte 0 and ``eop_dw`` set, and holds 8 non-posted credits that ``pcie_np_credit_return`` gives back. Posted requests and completions pass a non-posted request that waits for a credit. Matches completions to its requests by tag.
   * - ``hep_link_credits``
     - Link partner's receive buffers. Drives the six cumulative limits and the infinite flags, returns credits 8 to 64 cycles after each TLP, and can freeze any kind (starvation).
   * - ``hep_tx_monitor``
     - Drives ``pcie_tx_ready`` with random backpressure, rebuilds TLPs, checks the stream rules and the credit limits, and dispatches reads to the host, writes to host memory and completions to the root complex.
   * - ``hep_host_mem``
     - Sparse byte-addressed host memory with page allocators below and above 4 GB, a record of every write in link order, and error injection on reads (poison, UR, CA, no completion).
   * - ``hep_host_responder``
     - Serves the block's reads after a latency of 450 cycles plus up to 40 cycles of jitter. Completions are split at random 64-byte boundaries (256 bytes at most) and interleaved across tags. Data is read from host memory when each completion leaves.
   * - ``hep_page_table``
     - Builds the design's page tables in host memory (1 to 3 levels, 4 KB, 2 MB and 1 GB leaves, read and write permissions) and walks them as the specification describes.
   * - ``hep_mac_rx_driver``
     - One per port. Sends frames with the start-of-frame flag on the first beat and the error flag with ``tlast``, either at 100 GbE line rate, back to back, or with a fixed gap.
   * - ``hep_mac_tx_sink``
     - One per port. Random ``tready``, frame collection, and the rules on ``tkeep``, ``tuser`` and gaps inside a frame.
   * - ``hep_ref_model``
     - Reference model, section 2.
   * - ``hep_scoreboard``
     - Compares frames on the MAC ports, ring writebacks, RX data, ordering, MSI-X messages and fault records with the model.
   * - ``hep_env``
     - Builds the models and holds the register helpers: configuration and MMIO access, enumeration, MSI-X, fault queue, translation, rings, instance map, default actions, flow commands, ACL commits and counter snapshots.

Line-rate pacing keeps time in ninths of a byte. One port carries 12.5 GB/s,
which is 250/9 bytes a cycle at 450 MHz, and a frame costs its length plus 4
bytes of FCS and 20 bytes of preamble and inter-frame gap. A 60-byte frame
(64 bytes on the wire) therefore starts every 3.02 cycles on each port, which
is 148.8 Mpps per port and 297.6 Mpps for the two ports together.

Every test has a cycle watchdog (``+WATCHDOG``, 400,000 cycles by default). A
test prints ``TEST PASSED`` only when at least one check ran and none failed.

Reference model
===============

The model is written from the interface specification. Register writes made
through the helpers are applied to the model as they are sent, so the model
decodes every register offset itself.

The state that the model keeps is listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - State
     - Contents
   * - Configuration
     - Captured bus number, Memory Space and Bus Master Enable per function, MSI-X Enable and Function Mask, VF Enable, VF MSE, NumVFs (values above 64 taken as 64, writes ignored while VF Enable is set), Max_Payload_Size and Max_Read_Request_Size of the PF.
   * - Translation
     - ``XL_ROOT`` and ``XL_CTRL`` per function. A VF transfer is translated by walking the host's tables at the time of the transfer. The PF is not translated.
   * - Queues
     - ``QMAP`` per pair (ignored while a ring of the pair is enabled), base, size, enable, vector and interrupt enable per ring, the posted descriptors (read from host memory at the ``TAIL`` write) and the outcome of each used descriptor.
   * - Classification
     - Instance map, default actions, flow entries by key and function, flow command results per window, the 256 ACL rules, and the parser (next table).
   * - Observables
     - 16 counters per function row, the expected fault records, the MSI-X table entries and every frame outcome.

The parser model decodes Ethernet II with up to two 802.1Q or 802.1ad tags,
IPv4 with options, IPv6 with up to two hop-by-hop, routing or destination
options headers, and TCP, UDP and ICMP (ICMPv6 for IPv6). It takes the TCP
header as 20 bytes and the UDP and ICMP headers as 8 bytes. The status is
decided in this order:

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Step
     - Status
     - Condition
   * - 1
     - non-IP
     - EtherType after the tags is neither 0800h nor 86DDh
   * - 2
     - malformed
     - IPv4 version not 4 or IHL below 5, IPv4 total length or IPv6 payload length beyond the frame
   * - 3
     - fragment
     - IPv4 MF set or fragment offset not zero, IPv6 fragment header among the extension headers
   * - 4
     - beyond window
     - A third IPv6 extension header, or the transport header ending past byte 192
   * - 5
     - malformed
     - Transport header cut by the end of the frame
   * - 6
     - ok
     - Otherwise, with ports 0 for another IP protocol

The verdict follows the order of the specification: MAC error (end-of-frame
error or a frame above 9,728 bytes), malformed, no instance (PF row), function
disabled, in reset or without Bus Master Enable, default action for the
statuses other than ok, flow entry, first matching valid ACL rule (ACL build
only), default action. A delivery takes the next posted descriptor of the
ring that the function's local queue maps to. It fails as no descriptor when
no pair maps, the ring is disabled or empty, and with writeback status 1 when
the buffer is too small. A VF's buffer is translated page by page for a write,
and the first fault gives the drop reason, writeback status 2 and one fault
record. A TX descriptor is checked for length (status 4), translated for a
read, and its frame is read from host memory at the ``TAIL`` write.

The scoreboard checks the items below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Item
     - Check
   * - MAC TX frames
     - Every frame leaving a port equals exactly one forwarded or TX frame that the model sends to that port. None is missing at the end. Order across frames is not checked.
   * - Writebacks
     - Every used descriptor is written back with its buffer address, status, done flag and zero reserved bytes. Length is checked for every status except delivered.
   * - RX data
     - The bytes at each delivered descriptor's buffer equal one delivered frame of that ring. Frames may take the ring's descriptors in another order.
   * - Order
     - For every delivered frame, the last data write precedes the descriptor writeback, and an MSI-X write to the ring's vector follows the writeback when the vector is enabled and unmasked.
   * - MSI-X
     - Every write in the message window goes to a programmed entry with its data, 4 bytes long, with the function's requester ID.
   * - Fault records
     - Records in the fault queue equal the expected ones (function, reason, access and faulting page), with byte 11 set to 1 and bytes 12 to 15 zero.
   * - Counters
     - Snapshot rows of the PF and of every function that the model counted on equal the model (every row in ``burst_min_frames``).
   * - Requests issued
     - 3 DW header below 4 GB and 4 DW at or above, requester ID of the captured bus and a function index, no 4 KB crossing, writes within Max_Payload_Size and reads within Max_Read_Request_Size, tags below 128 and never reused while outstanding, TC, attributes, TD and EP clear.
   * - Stream and credits
     - No idle beat inside a TLP, no start inside a TLP, payload length equal to the Length field, no TLP beyond the credit limits of its class.
   * - Reset
     - ``pcie_rx_ready`` and every ``valid`` and ``tvalid`` output low from the third cycle of a reset until two cycles after ``rst_n`` rises, and ``pcie_rx_ready`` high from the third cycle after it.

Tests
=====

The tests are listed in ``dv/top/tests.txt`` and run with
``make test TESTS=top``. All of them use ``tb_hep`` with ``+TEST=<name>``,
except ``env_selftest``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus and checks
   * - ``env_selftest``
     - Testbench classes alone (``tb_hep_env``): TLP encodings against hand-assembled headers and their decode, parser statuses and keys of built frames, page-table walks of every page size and fault.
   * - ``enum_basic``
     - A CfgRd0 waiting through reset, accepted in the first normal cycle. PF header, capability offsets and contents of PCI Express, MSI-X, AER, ARI and SR-IOV, BAR sizing of BAR0 to BAR5 and of the VF BARs, NumVFs above 64, VF Enable with NumVFs 4, a NumVFs write while VF Enable is set, VF headers and capabilities, UR for a VF beyond NumVFs and for CfgRd1, ``HEP_ID``, ``HEP_BUILD``, ``SCRATCH``, ``VF_ID``, a 1 DW read, UR for a read to no BAR with its AER status, header log and error message, a poisoned write to ``SCRATCH`` dropped and logged, UR for a 3 DW read.
   * - ``rx_one_vf``
     - VF 1 with 3-level tables, a 256-entry RX ring on pair 5 as local queue 2, an instance map entry and an exact-match flow entry inserted through the VF's window. Twelve frames of 60 to 9,000 bytes into buffers in 4 KB, 2 MB and 1 GB pages, some crossing pages, first missing and then hitting the IOTLB. Data, writebacks, order, MSI-X, counters and ``RX_HEAD``. Then 200 frames of 256 bytes at line rate with sixteen buffers to a page.
   * - ``forward``
     - Flow entries (IPv4 UDP from the PF window, IPv6 TCP from the VF window), an ACL rule and a default action that forward, on both ports. Frames leave the other port unchanged.
   * - ``drops``, ``drops_lite``
     - Each drop reason: malformed, no instance, flow drop, ACL drop (default build), MAC error, VF disabled by verdict, the default action for fragment, non-IP and beyond window, and on one ring a good buffer, not present, permission, out of range, table read error (poisoned level-1 entry read), buffer too small and an empty ring, then a local queue with no pair and a VF with translation disabled. Fault records and PF MSI-X vector 0. ``drops_lite`` runs the same in the lite build, where the ACL frame falls to the default action.
   * - ``tx_one_vf``
     - TX ring on pair 7 of VF 1, ``TX_PORT`` 1, frames of 60, 1,000 and 5,000 bytes from read-only pages and a descriptor of length 0. Frames on port 1, writebacks, counters, ``TX_HEAD``.
   * - ``desc_single``
     - One descriptor posted on an empty RX ring, then one frame, and one descriptor on an empty TX ring. Each must be used within 2,236 cycles (section 5).
   * - ``reset_mid_traffic``
     - Forwarding traffic, then a burst cut by ``rst_n``. Frames that left before the reset are unaltered. A 9,000-byte frame starts inside the reset and a 60-byte frame starts in the first normal cycle. After re-enumeration the PF row holds one MAC error and one no instance. Traffic after the reset is forwarded normally.
   * - ``backpressure``
     - MAC TX ready 30%, PCIe TX ready 60%, small posted and non-posted credit buffers and finite completion credits. Non-posted starvation while 8 frames are delivered into buffers whose pages and descriptors were used before (posted TLPs must still leave), posted starvation with 60 frames in both directions, and completion starvation across an MMIO read. Nothing is lost.
   * - ``burst_min_frames``
     - 1,000 minimum frames on each port at line rate (``+FRAMES`` changes it), a third forwarded by flow entries, a third dropped by an ACL rule and a third by the default action, with one flow insert through the PF window every 256 cycles. Every row of the counters and the sum of outcomes equal the frames sent.

The tests print ``measure:`` lines for the requirement targets. The table
below gives what is measured and the target it is compared with. A target
counts as met only when the test that measures it passes.

.. list-table::
   :header-rows: 1
   :widths: 22 38 20 20

   * - Target
     - Measurement
     - Target value
     - Result
   * - Classification rate
     - Offered rate of ``burst_min_frames`` with every frame counted once
     - 297.6 Mpps without loss
     - Not met yet, the test does not pass
   * - RX delivery rate
     - Offered rate of the second part of ``rx_one_vf`` with every frame delivered
     - 45.3 Mpps for 256-byte frames
     - Not met yet, the test does not pass

Note that the delivery measurement keeps sixteen buffers to a 4 KB page, so at
most one frame in sixteen (6.25%) can miss the IOTLB. The requirement states
95% hits, which is close to but not the same load.

Coverage
========

Class ``hep_coverage`` holds the cover points below. They are sampled from the
model's outcomes, the host responder and the credit model at the end of each
test, and printed by each test. In Verilator they are written to the coverage
data file (``dv/top/verilate.sh``).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Cover point
     - Bins
   * - Outcome
     - Each drop reason of counters 3 to 14, RX delivered, RX forwarded
   * - Parse status
     - ok, beyond window, malformed, fragment, non-IP
   * - Page size
     - 4 KB, 2 MB, 1 GB leaves used by delivered buffers
   * - Completion split
     - Read completed in one completion, in two, in three or more
   * - Credit stall
     - Posted, non-posted and completion header credits starved

The split cover point records only whether split and whole reads occurred,
not the number of parts, and the drop reason RX overflow has no test yet.

Design-review cases
===================

The table gives, for each design-review case, the test that covers it. A case
without a test is written as such.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Case
     - Failing case
     - Test
   * - DR-01
     - 1 to 7 descriptors posted on an empty ring
     - ``desc_single``, with a bound of two host round trips, the writeback timer and 1,000 cycles
   * - DR-02
     - One ring at 256-byte line rate at 1 µs latency
     - Second part of ``rx_one_vf`` (200 frames into one ring)
   * - DR-03
     - Back-to-back 9 KB TX frames on several rings
     - No test yet
   * - DR-04
     - Flow inserts queued across a VF FLR
     - No test yet (FLR is not driven by these tests)
   * - DR-05
     - Single-page invalidation inside a 2 MB leaf
     - No test yet (invalidation is not driven by these tests)
   * - DR-06
     - Frame in the first cycle after reset, frame cut by reset
     - ``reset_mid_traffic``
   * - DR-07
     - 9 KB frames on cold translations
     - Partly ``rx_one_vf`` (one 9,000-byte frame on cold pages), no overflow target measured
   * - DR-08
     - Every frame dropped by one ACL rule at 297.6 Mpps
     - Partly ``burst_min_frames`` (a third of the frames dropped by the ACL, all counters exact)
   * - DR-09
     - Inserts at 90% table load with 297.6 Mpps of lookups
     - Partly ``burst_min_frames`` (one insert every 256 cycles at low load)
   * - DR-10
     - Range invalidation with unrelated pinned traffic
     - No test yet

Open questions
==============

The points below are not decided by the interface specification. The model's
present choice is given for each.

1. Reset timing. The tests take "two cycles after it rises" as the two cycles
   that start at the first and second rising edges with ``rst_n`` high, so a
   beat presented in the third cycle is the first one accepted. In the runs
   so far the design accepts one cycle earlier.
2. Row of a malformed frame, and of an oversize frame or an end-of-frame error
   without an instance map entry. The model counts them on the mapped
   function's row when the entry is valid, otherwise on the PF row.
3. Parse status when the transport header both ends past byte 192 and is cut
   by the frame end, and whether the TCP header length is 20 bytes or the data
   offset. The model gives beyond window and uses 20 bytes. The tests avoid
   both cases.
4. IPv4 total length below IHL × 4, and an IPv6 fragment header in third
   position. Not decided by the model, not tested.
5. Fault record IOVA: the faulting byte address or its page. The scoreboard
   compares the page only.
6. A VF with ``XL_CTRL`` enable clear cannot translate its own ring either, so
   the writeback of a frame dropped as VF disabled, and extra records for its
   ring addresses, are not decided. The scoreboard skips that writeback and
   accepts, without requiring, VF-disabled records inside the function's own
   rings.
7. A TX translation fault: whether it counts under TX error, under the fault's
   drop reason, or both. The model counts both. No test drives it yet.
8. Whether a fault record is written when a descriptor buffer's translation is
   prefetched, or only when the transfer uses it. The model expects one record
   per transfer.
9. Order of forwarded frames between one input port and one output port. The
   scoreboard does not check it.
10. Whether an Unsupported Request on a non-posted request is reported as
    ERR_NONFATAL or as an advisory ERR_COR. The test accepts either.
11. Completer ID of a completion sent before any CfgWr0 has set the bus
    number. The test does not check it.
12. Whether the credit consumed counters restart when ``pcie_link_up`` falls.
    The tests keep the link up.
13. A TX descriptor shorter than the 60-byte minimum frame. Not decided, not
    tested.
14. Whether setting ``RX_CTRL`` enable on a ring that is already enabled
    clears ``HEAD`` and ``TAIL``. The model clears only on a rise.
15. Reset value of the MSI-X vector control mask. The model takes 1, as the
    PCI Express Base Specification does, and the tests program every vector
    they use.

Running
=======

``make test TESTS=top`` runs every test of ``dv/top`` in the simulator.
``dv/top/verilate.sh TEST [SEED]`` builds the same testbench in Verilator 5
with line, branch and user coverage into ``build/top/verilator`` and runs one
test. It turns off Verilator's stop on ``$error`` so that a test runs to its
closing line. Tests that fail because a unit is not finished are marked
``xfail`` in ``tests.txt``.
