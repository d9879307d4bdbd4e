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
classes joined by mailboxes and tasks. The directed tests draw their values
with ``$urandom``. The random regression calls ``randomize()`` on scalar
fields only and sizes and fills every array in ``post_randomize()``, so the
same code runs in the simulator and in Verilator.

The models of the environment are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Role
   * - ``hep_tlp``
     - TLP fields, encode to the link byte stream and decode from it. MRd and MWr with 3 and 4 DW headers, CfgRd0/1 and CfgWr0/1, Cpl and CplD, messages. Header dwords are big endian as on the link, and byte 0 of the stream is bits 7:0 of a beat.
   * - ``hep_rc_driver``
     - Root complex. Sends TLPs on ``pcie_rx_*``, one start per beat with the header at byte 0 and ``eop_dw`` set, and holds 8 non-posted credits that ``pcie_np_credit_return`` gives back. Posted requests and completions pass a non-posted request that waits for a credit. Matches completions to its requests by tag, and notes the cycle at which the block accepted the last host completion of each function.
   * - ``hep_link_credits``
     - Link partner's receive buffers. Drives the six cumulative limits and the infinite flags, returns credits 8 to 64 cycles after each TLP, and can freeze any kind (starvation).
   * - ``hep_tx_monitor``
     - Drives ``pcie_tx_ready`` with random backpressure, rebuilds TLPs, checks the stream rules and the credit limits, and dispatches reads to the host, writes to host memory and completions to the root complex. A test can forbid requests with a function's requester ID from a given cycle on.
   * - ``hep_host_mem``
     - Sparse byte-addressed host memory with page allocators below and above 4 GB, a record of every write in link order, and error injection on reads (poison, UR, CA, no completion).
   * - ``hep_host_responder``
     - Serves the block's reads after a latency of 450 cycles plus up to 40 cycles of jitter. Completions are split at random 64-byte boundaries (256 bytes at most) and interleaved across tags. Data is read from host memory when each completion leaves. Reads can be held by function, by address range or all together, and are served once the hold is released.
   * - ``hep_page_table``
     - Builds the design's page tables in host memory (1 to 3 levels, 4 KB, 2 MB and 1 GB leaves, read and write permissions) and walks them as the specification describes.
   * - ``hep_mac_rx_driver``
     - One per port. Sends frames with the start-of-frame flag on the first beat and the error flag with ``tlast``, either at 100 GbE line rate, back to back, or with a fixed gap.
   * - ``hep_mac_tx_sink``
     - One per port. Random ``tready``, frame collection, the rules on ``tkeep`` and ``tuser``, and a count of the idle cycles inside each frame. An idle cycle inside any frame fails the test, because a 100 GbE MAC would underrun on it.
   * - ``hep_ref_model``
     - Reference model, section 2.
   * - ``hep_scoreboard``
     - Compares frames on the MAC ports, ring writebacks, RX data, ordering, MSI-X messages and fault records with the model.
   * - ``hep_env``
     - Builds the models and holds the register helpers: configuration and MMIO access, enumeration, MSI-X, fault queue, translation, rings, instance map, default actions, flow commands, ACL commits and counter snapshots. A configuration request that completes with CRS is repeated after 16 to 64 cycles, as a root complex does, and the test checks the final completion. A CRS is accepted only for a request that arrives after the start of a reset of its function, as the specification places it, and at most 20,000 cycles later, because the end of a reset is not visible at the pins. The first SC of the function closes that window, and an SC within the shortest reset of 4 cycles after the start is an error. A function still in reset 20,000 cycles after its first CRS fails the test.
   * - ``hep_host_driver``
     - Host driver of the full-load tests (section Full-load tests). Keeps rings at a bounded number of posted descriptors and checks each writeback as it arrives.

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
     - Captured bus number, Memory Space and Bus Master Enable per function, MSI-X Enable and Function Mask, VF Enable, VF MSE, NumVFs (values above 64 taken as 64, writes ignored while VF Enable is set), Max_Payload_Size and Max_Read_Request_Size of the PF. A VF FLR, and every VF when VF Enable is cleared, resets the VF's configuration, rings, MSI-X table, mailbox, flow entries and flow results.
   * - Mailboxes
     - Both messages and both pending bits of every VF, as each side may write them.
   * - Translation
     - ``XL_ROOT`` and ``XL_CTRL`` per function. A VF transfer is translated by walking the host's tables at the time of the transfer. The PF is not translated.
   * - Queues
     - ``QMAP`` per pair (ignored while a ring of the pair is enabled), base, size, enable, vector and interrupt enable per ring, the posted descriptors (read from host memory at the ``TAIL`` write), the descriptors posted and taken since enable was set, and the outcome of each used descriptor. ``PB_CAP`` of each function on each port.
   * - Classification
     - Instance map, default actions, flow entries by key and function, flow command results per window, the 256 ACL rules, and the parser (next table).
   * - Observables
     - 16 counters per function row, the expected fault records, the MSI-X table entries and every frame outcome.
   * - Moderation
     - ``IRQ_MOD`` interval and threshold per vector, cleared by the function's own reset. For a series of events on one vector the model gives the cycles at which each window closes, once with every window expiring as early and once as late as the specification allows.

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

Two outcomes depend on timing that the model cannot know: RX overflow, and
whether a ring still had a descriptor when a frame was taken. The model
predicts delivery, and the scoreboard settles every received frame at the
next check (``settle_rx``) to one of the outcomes that the specification
allows it at that point. Settling counts a frame as holding its packet buffer
blocks from its start until its descriptor is written back or it has left the
other port. Any other frame is taken to hold them until the check. A frame may
then be dropped under RX overflow when the frames of its port that started
before it and may still hold blocks leave fewer blocks than it needs, or when
it is delivered and those of its function leave it over its ``PB_CAP``, both
on its function's row, or when they number 256, on the PF row. A delivered
frame may be dropped under no descriptor only when the frames that can have
been taken before it (those of its port that arrived earlier and every frame
of the other port, because the order across ports is free) took every
descriptor posted to its ring when it was sent.

The steps of settling are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Step
     - Action
   * - Ring
     - The ring's writebacks from the first descriptor that the open frames may take are matched in ring order to those frames, by the data for status 0 and by the status that the descriptor gives each frame for statuses 1 and 2. A frame found twice, a frame sent to another ring or dropped by its verdict, a frame taken ahead of an earlier frame of its own port, a status that no open frame gets, and a writeback after a descriptor without one all fail. The model's delivery is then done again in the matched order.
   * - Forwarded frames
     - A frame not seen on the other port may only have been dropped under RX overflow.
   * - Other frames
     - Each may have the reason of its verdict (no descriptor for a delivered frame, where allowed) or RX overflow, where allowed. A frame that is allowed neither fails.
   * - Counters
     - For each row and reason, the snapshot less the frames that can only have that reason gives how many of the frames that may have it or RX overflow took it. That number must lie between 0 and the number of such frames, and the others are RX overflow. The full comparison of every counter row follows.

While settling is on, a check waits until every host frame is written back, no
host read is pending, nothing has been written or sent for 1,000 cycles (3,000
in ``rx_isolation_slow``, both test bounds), and a completion timeout has
passed since the last read that the host left without completion, instead of
waiting for the model's outcomes. The random
regression and ``rx_isolation_slow`` settle at every check, and the other
tests compare the model's outcomes as predicted.

Settling is checked without the design in ``env_selftest``, against
writebacks and counters made up for it. A legal mix of delivery, RX overflow
and no descriptor, and frames of two ports taken in either order, must pass.
Five faults planted in the design's view must each be caught: a frame
delivered twice, a frame delivered into the wrong ring, two frames of one
port taken out of arrival order, a drop under no descriptor while the ring had
descriptors and the buffer had room, and the RX overflow or RX delivered
counter one high.

The scoreboard checks the items below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Item
     - Check
   * - MAC TX frames
     - Every frame leaving a port equals exactly one forwarded or TX frame that the model sends to that port. None is missing at the end. No frame has an idle cycle between its beats (checked by the MAC TX sink). Order across frames is not checked.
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
     - Testbench classes alone (``tb_hep_env``): TLP encodings against hand-assembled headers and their decode, parser statuses and keys of built frames, page-table walks of every page size and fault, and the settling of open RX outcomes with the faults planted in section 2.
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
   * - ``vf_flr_reads``
     - VF 1 with four 9,000-byte TX frames and an RX descriptor fetch whose reads the host holds, while VF 2 receives 60 frames. FLR of VF 1, a UR for its BAR during the reset, then the held completions. No request with VF 1's requester ID more than 1,000 cycles (a test bound) after the FLR is accepted, no unexpected completion counted, the reset over within 2,048 cycles of the last completion (polled through ``VF_ID``, with one poll interval allowed), rings disabled with ``HEAD`` and ``TAIL`` 0, ``QMAP`` and ``XL_ROOT`` kept, MSI-X entry, command register and MSI-X control at reset values. Then VF 3 with ``CPL_TIMEOUT`` at 3,000 cycles: the reset over within 2,048 cycles of the timeout, and each completion released after it counted as unexpected and logged in AER. VF 2's deliveries, counters and writebacks are unaffected.
   * - ``vf_enable_clear``
     - Four VFs with rings, flow entries, mailbox messages and traffic. Clearing VF Enable: UR for a VF's configuration and memory reads, frames dropped as VF disabled. After VF Enable is set again, every VF has its rings disabled at 0, ``QMAP`` kept, command register, MSI-X control, MSI-X entry, mailbox and ``FC_RESULT`` at reset values, and a frame matching an old flow entry takes the default action.
   * - ``hot_reset``
     - Eight 9,000-byte RX frames and six TX frames in DMA, then a ``pcie_hot_reset`` pulse and a CfgRd0 presented in the next cycle, which must be accepted in that cycle. It may complete with CRS while the reset runs, and is then repeated until it completes with SC and the PF's IDs. Frames sent across the pulse are whole TX frames. Configuration reads before any CfgWr0 carry bus 0 and show command, BARs, Device Control, MSI-X, SR-IOV control and NumVFs at reset values, and VF 1 is gone. After enumeration, BAR0 registers and counter rows 0 to 2 are cleared, and traffic runs again.
   * - ``invalidate_pinned``
     - A 9,000-byte frame into three warm pages of VF 1. Once its first write to page 1 is seen, page 1 is remapped and a single-page invalidation is queued. The completion record follows the last write under the old page in link order, within 512 cycles, and no write goes to the old page after it. The next frame into page 1 lands in the new page.
   * - ``invalidate_large_page``
     - Two frames through a 2 MB leaf, then the leaf is split into 4 KB pages with one of them moved, and that page is invalidated. A frame into the moved page lands in the new page and one into another page of the leaf in the old place. No write goes to the old 4 KB page after the record.
   * - ``invalidate_range_unrelated``
     - VF 1 TX frames held on port 0 by a stalled MAC and forwarded traffic, 60 frames of 1,500 bytes into one ring, and one 9,000-byte frame into a three-page range of another ring. A range invalidation of that range, queued at its first write, completes within 512 cycles of the last write into the range and before the TX frames leave.
   * - ``walk_poisoned``
     - Walk reads of five buffers fail: poisoned at levels 3, 2 and 1, UR at level 1 and CA at level 2. Each frame is dropped under table read error with writeback status 2 and a fault record of reason 4, and the next frames are delivered.
   * - ``flow_reset_queued``
     - While both ports carry minimum frames of VF 2, eight PF inserts for VF 2 and six VF 1 inserts are queued back to back, then VF 1 gets an FLR. No result of VF 1 is left, the PF results come in order, VF 1's ``FC_STATUS`` shows no discard, VF 1's keys take the default action and the PF's entries for VF 2 hit.
   * - ``flow_flr_edges``
     - Flow commands of VF 1 written through its window one cycle before, during and after the start of its FLR, and an insert and a delete in the last cycle of the reset and the first cycle after it, with VF 2 commands in the same cycles. Commands written before the reset are served and then cleared, those written during it are dropped, the results after the reset match the model, no frame of VF 1 hits an entry from before the reset, and VF 2's results and entries are untouched.
   * - ``flow_reset_pf_flr``, ``flow_reset_hot``, ``flow_reset_vf_enable``
     - Commands queued in the PF window and two VF windows when a PF FLR, a hot reset or a VF Enable clear starts. Afterwards no result is left, the command queue has 16 free slots and no discard is counted, VF entries are gone and inserted again as new. After a PF reset the PF staging registers read their reset values, and across a VF Enable clear the PF's own commands and entries survive.
   * - ``imap_write_edges``
     - Instance map writes with frames on the VLAN starting from 12 cycles before to 8 cycles after each write, and two writes back to back. The entry reads back new in the cycle after its write, frames from 4 cycles after the write use the new value and those up to 8 cycles before use the old one, and the counters match each frame's outcome. Also writes in the first cycles after a reset and after a PF FLR.
   * - ``tx_holdoff_order_port1``, ``tx_holdoff_order_same_port``
     - Two VF 1 rings of 120 frames of 1,500 bytes behind port 0, whose MAC holds off, while VF 3 sends on port 1 or VF 2 shares port 0 with the hold toggling. After the release every frame leaves once and in ring order, each descriptor is written back once and ``TX_HEAD`` reaches 120, and the other function keeps sending during the hold.
   * - ``mailbox``
     - PF to VF and VF to PF messages of VF 1 and VF 2 with both views of ``PF_MSG``, ``VF_MSG`` and ``MBX_CTRL``, writes to the other side's message ignored, writes of 0 without effect, each set and clear, ``MBX_PENDING``, one message on VF vector 0 or PF vector 1 per set, a masked VF vector held in its PBA bit and sent on unmask, and an FLR of VF 2 clearing both directions.
   * - ``snapshot_under_traffic``
     - Port 0 sends VF 1 flow drops, ACL drops and malformed frames in a fixed rotation at line rate, port 1 sends forwarded frames of VF 2, and row 1 is read by snapshots throughout. Each count lies between the model's count of frames ended 1,000 cycles (a test bound) before the request and its count at done, never falls, and the three drop counts differ as at one instant of the rotation. A request of row 2 replaced by one of row 1 returns row 1.
   * - ``rx_overflow``
     - With every host read held and posted credits starved, 120 frames of 1,024 bytes for one ring (480 blocks). Some are dropped under RX overflow, every frame has exactly one outcome, and ``PB_STATUS`` stays within 256 blocks. Then with ``PB_CAP`` of VF 1 at 16 blocks, 30 frames of VF 1 and 24 of VF 2 under the same stall: VF 1 loses frames and VF 2 none.
   * - ``rx_one_ring_rate``
     - Frames of 252 bytes (256 with FCS) at line rate into one ring of VF 1 (``+FRAMES``, 400 by default), with one buffer in twenty in a cold page and the others in pages that warm-up frames translated. Every frame is delivered or dropped under RX overflow, and the delivered rate is measured.
   * - ``tx_jumbo_rings``
     - Four TX rings of two VFs on both ports, six 9,000-byte frames each (``+FRAMES``) in cold read-only pages, all posted at once. Every frame is sent whole and written back.
   * - ``rx_jumbo_cold``
     - 40 frames of 9,000 bytes (``+FRAMES``) at line rate into one ring, with descriptors posted as the frames start so that no buffer page is translated. Every frame is delivered or dropped under RX overflow, and the overflow drops are counted.
   * - ``classify_rate_acl_drop``
     - 2,000 minimum frames on each port at line rate (``+FRAMES``), every one dropped by one ACL rule, with a flow insert or delete through the PF window every 256 cycles. Every counter row equals the model, with frames the block could not take counted as RX overflow.
   * - ``ring_rules``
     - VF 1 and VF 2 with one RX ring each. A ``QMAP`` write to an enabled pair, VF writes to a local queue that the VF does not own and an ``RX_BASE`` write to an enabled ring are ignored: ``QMAP`` and the unused pairs read as before, the VF's view of the queue reads 0, and frames use the old base. A ``TAIL`` write to a disabled ring is ignored and the next frame is dropped under no descriptor, a ``QMAP`` write to the disabled pair is taken, and setting enable through the VF's view clears ``HEAD`` and ``TAIL``.
   * - ``vf_flr_tx_parked``
     - Port 0's MAC holds off while eight 1,500-byte frames of VF 1 wait whole and the first of 24 frames of VF 2 waits for a held read, so that at most 9 frames of VF 2 may issue reads (the held one and the 48 chunks behind it) and the rest park. VF 2 gets an FLR and its read is released 1,500 cycles later. The reset ends within 2,048 cycles of that completion while the port is still held, and VF 1's frames leave whole and in ring order once it is free.
   * - ``desc_read_limit``
     - Four RX rings of VF 1, ``QM_IDLE_TIMER`` at its highest value, and the host holding every read of ring memory. After the VF's reset at most 2 descriptor reads are outstanding, before and after they are late. Once a read returns in time, all 32 reads of the next batch are outstanding together. After those are late, the next batch has at most 2 outstanding until one returns, and its third read follows within 500 cycles (a test bound). Frames into each ring are then delivered.
   * - ``rx_caps``
     - Reset values of ``RX_CTX_CAP``, ``RX_WAIT_CAP``, ``PB_CAP``, ``XL_WALKER_CAP``, ``CPL_TIMEOUT``, ``QM_WB_TIMER``, ``QM_IDLE_TIMER`` and ``TX_PORT``, and the values stored for caps out of range. With ``RX_CTX_CAP`` 0 a VF's frames are dropped under RX overflow and its ring is left untouched, and with both caps at 1 ten frames at line rate are delivered. ``PB_STATUS`` reads 0 after each part.
   * - ``forward_order``
     - Frames of 60 to 6,000 bytes forwarded from port 0 by a default action and a flow entry, mixed with flow drops and MAC errors, while port 1's MAC holds off, then 120 short frames with port 1's ``tready`` at 55%, with port 1 forwarding to port 0 throughout. Forwarded frames leave each port in the order they arrived, and ``PB_STATUS`` reads 0 at the end.
   * - ``fault_queue_full``
     - A fault queue of 16 records takes 20 faults one at a time: ``FQ_TAIL`` 15, overflow set and 5 records counted as dropped. Overflow clears on a write of 1 only, records wrap once ``FQ_HEAD`` moves, a masked PF vector 0 sets its PBA bit and sends one message to its rewritten entry on unmask, and a disabled queue drops and counts.
   * - ``writeback_timer``
     - ``QM_WB_TIMER`` at 3,000 cycles. Three frames, then three more, are each written back in one TLP 3,000 cycles after the first frame's data (64 cycles earlier to 300 later, test bounds), and the eight frames of an aligned group in one TLP within 300 cycles of the last data.
   * - ``irq_mod_change``
     - ``IRQ_MOD`` of a VF vector written inside an open window of 20 µs. A shorter interval leaves the window's expiry and applies to the next window, and a threshold of 2 closes the window at the next event, with one message for both events.
   * - ``idle_return``
     - ``QM_IDLE_TIMER`` at 2,000 cycles. Two RX rings idle with prefetched descriptors and then take 40 and 30 frames, one every 200 cycles, and later 100 more past a new tail. A descriptor beyond the first chunk must be read again after the idle return. A TX ring of 30 frames waits 10,000 cycles behind a held-off port. Every frame is delivered or sent in ring order.
   * - ``length_limits``
     - TX descriptors of 9,728, 9,727 and 60 bytes at odd offsets across pages are sent, and those of 9,729 and 65,535 bytes get status 4. RX frames of 9,728 bytes fill a buffer of 9,728 and are too small for one of 9,727, a frame of 9,727 bytes is delivered, and frames of 9,729 bytes are MAC errors, received and forwarded. ``PB_STATUS`` reads 0 at the end.
   * - ``pb_cap_boundary``
     - ``PB_CAP`` of VF 1 at 4 blocks, every read of the VF held, and ten one-block frames. The function already holds more than 4 blocks only from the sixth frame on, so 5 frames are kept (``PB_STATUS`` 5) and delivered once the reads are released, and 5 are dropped under RX overflow.
   * - ``vf_flr_tx_parked_both``
     - As ``vf_flr_tx_parked``, with 24 frames of VF 1 and 24 of VF 2 posted together and the first read of each held, so that the parked descriptors of both VFs share the parking queue. VF 2 gets an FLR, its read returns 1,500 cycles later, and VF 1's read and the port are released after VF 2's reset. VF 1's 24 frames leave in ring order and no frame of VF 2 starts after the FLR.
   * - ``vf_flr_tx_midframe``
     - VF 2's first 9,216-byte frame has begun on port 0 when the MAC holds off, and VF 2 gets an FLR. The reset ends within 2,048 cycles of VF 2's last read while the frame is stopped, the frame leaves whole and alone when the MAC resumes 12,000 cycles later, and VF 2 then sends four frames after it is set up again. The stopped frame may count once as TX sent or not at all.
   * - ``msix_function_mask``
     - A VF vector with an interval of 20 µs. An event while Function Mask is set, and one while MSI-X Enable is clear, set the PBA bit at once and send no message. Clearing the mask or setting enable sends one message within 2,000 cycles (a test bound) and clears the bit. A pending bit of a masked vector does not survive the VF's FLR, and the first event after the VF is set up again is sent at once.
   * - ``late_completion``
     - ``CPL_TIMEOUT`` at 3,000 cycles. The host holds the read of one 200-byte TX frame, whose descriptor is written back with status 3 after the timeout and the tag sweep (within the sweep's 264 cycles, the writeback timer and 300 cycles, a test bound). 120 frames of 1,500 bytes follow, and the held completion is returned 4,500 cycles after its request. The tag of the failed read is not used again within twice ``CPL_TIMEOUT``, the late completion is counted once in ``CPL_STATUS`` and logged in AER, and every other frame is sent with its own data.
   * - ``desc_read_error``
     - An RX ring of 32 with 31 descriptors posted at once, whose read of descriptors 8 to 15 gets UR while the reads around it succeed, and a TX ring whose first 8 frames are sent before the read of its descriptors 8 to 15 gets CA. The error bit sets and the ring's vector fires, and no descriptor is handed out after the error, neither one already read nor one read after it. After enable is cleared and set, ``HEAD`` and ``TAIL`` read 0 and only descriptors posted anew, with other buffers, are used.
   * - ``memory_enable``
     - With VF MSE clear, reads of VF 1's BAR complete with UR and its writes to ``IRQ_MOD`` and ``RX_TAIL`` are dropped, and logged in AER, while frames are still delivered into its ring with their messages. The same with the PF's Memory Space Enable clear, for a doorbell write through the PF's BAR.
   * - ``flr_walk_held``
     - Eight TX descriptors of VF 1, half of them in pages that are not present, are read, and every later read of VF 1 is then held, so that the lookups of their buffers wait on held walks. VF 1 gets an FLR while VF 2 receives frames, and the holds end 1,500 cycles later. No fault record is written, no frame of VF 1 is sent, and the reset ends within 2,048 cycles of the last completion.
   * - ``reset_start_edge``
     - The write that starts a VF FLR, then one that starts a PF FLR, arriving in cycle W, followed in W + 1 to W + 7 by memory reads and configuration reads of the same function and, in W + 2, a write of its command register. Requests up to W + 3 are served as before the reset (SC with the IDs, ``VF_ID`` or ``HEP_ID``), and from W + 4 memory reads get UR and configuration reads CRS. The command write is cleared by the reset. Then eight reads of the PF arrive from 5 cycles before the cycle H in which ``pcie_hot_reset`` is sampled high to 2 cycles after it, and those from H - 3 on get UR.
   * - ``flow_lookup_moves``
     - 48 keys of VF 1 whose flow entries forward are looked up on both ports, a frame every 40 cycles or so on each, while the table is loaded to 80% with keys of VF 2 through the PF window and a tenth of those are deleted again. Every frame of a resident key is forwarded (no flow drop on row 1), with the full scoreboard check.
   * - ``acl_commit_torn``
     - ACL rule 0 is committed 16 times, alternating between a match on destination port 1234h and one on destination port 5678h with source port 7, while minimum frames whose keys match only a rule torn between the two arrive at line rate. None of them is forwarded, and one frame of the rule in force, sent 1,000 cycles after each commit, is.
   * - ``np_blocked_walk``
     - Finite egress credits (1 non-posted header and data credit, 8 headers and 64 data credits for posted requests and completions, each returned within 10 cycles). VF 1 walks one level, its RX ring of 64 has 32 descriptors prefetched on 8 translated pages after 12 frames, and ``QM_IDLE_TIMER`` is at its highest value. The host then keeps every non-posted credit, a TX descriptor is posted on a ring whose page is not translated, and the walk read of that page takes the last credit, so the descriptor read waits. Eight RX frames of 60 to 1,000 bytes must each be written back within ``QM_WB_TIMER`` and 300 cycles (a test bound) of their data, with no TX descriptor read sent. The credits then return and every frame is checked.
   * - ``np_blocked_warm``
     - As ``np_blocked_walk`` with the TX ring page translated by an earlier frame, and the last non-posted credit taken by a descriptor read of a PF ring, so that only the TX descriptor read waits.
   * - ``wb_fail_bus_master``
     - Host read latency of 400 cycles. Six 300-byte frames on VF 1's TX ring of 32, Bus Master Enable of VF 1 cleared 20 cycles after the descriptor read leaves and set again 800 cycles later. The frames complete with status 2 and count as TX error, nothing is sent, one fault record of reason 5 for the writeback is written and the error bit sets. After the ring is disabled, busy must clear within 4,000 cycles (a test bound), and after enable ``HEAD`` and ``TAIL`` read 0 and four new frames are sent and written back.
   * - ``wb_fail_read_only``
     - VF 1's TX ring page allows reads only. Four 300-byte frames are sent, their writeback fails with one fault record of reason 2 and the error bit sets. The ring is disabled, busy must clear within 4,000 cycles, the ring is moved to a writable page and enabled, and four new frames are sent and written back.
   * - ``rx_count_vf_flr``
     - ``QM_WB_TIMER`` at 6,000 cycles. Five frames of VF 2 are written to their buffers, and VF 2 gets an FLR 1,000 cycles later. No writeback is sent, and row 2 counts none of the frames as RX delivered and all five as VF disabled.
   * - ``rx_count_wb_fault``
     - VF 1's RX ring page allows reads only. Three frames are written to their buffers, their one writeback fails with a fault record of reason 2, the error bit sets and ``RX_HEAD`` stays 0. Row 1 counts the three frames as permission drops and none as RX delivered.
   * - ``enable_while_busy``
     - ``QM_WB_TIMER`` at 4,000 cycles. Three frames of VF 1 are written to their buffers and the RX ring is disabled before their writeback. Enable written while busy is set is ignored: enable stays clear, busy stays set, ``RX_HEAD`` reads 0 and ``RX_TAIL`` 8. The pending writeback is still sent, ``RX_HEAD`` moves to 3, busy clears and the three frames count as RX delivered. Enable written once busy is clear starts the ring afresh, and four new frames are written back.
   * - ``wb_fail_read_held``
     - VF 1's RX ring page of 32 descriptors allows reads only, 16 descriptors are posted and the host holds the read of descriptors 8 to 15. The writeback of two frames fails with one fault record of reason 2, and busy must read set for 4,000 cycles (a test bound) while the read is held, before and after enable is cleared. Busy clears after the read completes, the two frames count as permission drops, and after the ring moves to a writable page and is enabled, twelve new frames land only in the buffers of the new run.
   * - ``wb_fail_tx_held``
     - VF 1's TX ring page allows reads only. Four 300-byte frames are sent, MAC 0 then holds off, and a fifth frame is read whole into port 0. The writeback of the four fails with one fault record of reason 2, and busy must read set for 4,000 cycles (a test bound) while the fifth frame waits. It clears after MAC 0 resumes and the frame is sent, and no write reaches the ring. Busy reads clear while the frame waits, so the test is marked xfail and is listed in the known issues. Being xfail, it is left out of the coverage run.
   * - ``held_read_rx_desc``
     - Egress credits of 1 non-posted header and data credit, ``CPL_TIMEOUT`` at 700 and six PF RX rings. The host keeps every non-posted credit after ring 0's descriptor read, and ring 1's read waits at egress for 2,330 cycles before descriptors are posted on rings 2 to 5 and the credits return. No read leaves after its ring reports an error, no tag is used by two outstanding reads, and rings 2 to 5 get their descriptors.
   * - ``held_read_tx_buffer``
     - The same credits and timeout with a PF TX ring. A 200-byte frame's buffer read waits at egress while the host keeps the credits. Either the read leaves once the credits return and the frame is sent, or the frame is written back with status 3 and its read never leaves, never both.
   * - ``held_read_vf_flr``
     - A VF's descriptor read waits at egress while the host keeps every non-posted credit, and the VF gets an FLR. The reset ends within 10,000 cycles (a test bound) with the credits still held, and the read never leaves.
   * - ``poisoned_unsupported``
     - Poisoned memory writes to PF BAR0 + 200000h (no BAR), to a VF with VF MSE clear and to a VF in reset, and a poisoned CfgWr0 to a VF above NumVFs. Each logs Unsupported Request with its header and First Error Pointer 20, not Poisoned TLP Received, and sends the message that the severity selects.
   * - ``completion_attributes``
     - Memory reads of the PF's ``SCRATCH`` with ID-based ordering set and several traffic classes and attribute values. Each completion copies the traffic class, relaxed ordering and no-snoop and has ID-based ordering clear. The testbench checks this for every completion of every test.
   * - ``bme_msix_vf``
     - VF 2's Bus Master Enable is cleared, and 200 cycles later the PF sets VF 2's mailbox event. No message of VF 2 leaves, its PBA bit reads set, and one message leaves once the bit is set again. Also run in the lite build.
   * - ``bme_pf_ring``
     - The PF's Command register is written with Memory Space Enable set and Bus Master Enable clear, and two TX descriptors are posted 200 cycles later. No descriptor read leaves, the ring reports its error, and the ring works again after the bit is set and the ring is enabled anew. Also run in the lite build.
   * - ``bme_fault_record``
     - With the PF's Bus Master Enable clear, a TX buffer of VF 1 faults. No fault record leaves, and the record is counted in ``FQ_STATUS`` with overflow set.
   * - ``bme_inv_record``
     - With the PF's Bus Master Enable clear, whole-function invalidations of VF 1 and of function 0 complete. No completion record leaves until the bit is set again, and then both do.
   * - ``bme_walk_level``
     - Three-level tables with a host read latency of 1,500 cycles. VF 1's Bus Master Enable is cleared 20 cycles after the first table read of a walk leaves. No later table read leaves, and the walk ends with a fault of reason 5.
   * - ``bme_tx_queue``
     - Two 9,000-byte TX frames of VF 2 on port 0 and four of VF 1 on port 1, with two non-posted credits. Once both VF 2 frames have reads out, the host keeps its credits, VF 2's Bus Master Enable is cleared, the credits return 300 cycles later and the bit is set again 600 cycles after the clear. No read of VF 2 leaves after the cut-off, both VF 2 frames are written back with status 2, and VF 1's frames are sent whole. Also run in the lite build.
   * - ``bme_walk_shown``
     - Eleven VFs each walk three levels with a host read latency of 1,500 cycles, and each VF's Bus Master Enable is cleared 1 to 20 cycles before its second table read would leave, after a calibration walk of another VF. A read due up to W + 14 leaves, none later, and every walk ends with one fault of reason 5.
   * - ``bme_random_1``
     - TX and RX traffic of the PF and VFs 1 to 3 with host latencies of 20 to 120 cycles, and random clears and sets of Bus Master Enable. In every test of this group no write of a function other than an RX frame write leaves after W + 13, and no read after W + 14, plus the 45-cycle drain of egress, and every frame gets one outcome. ``bme_random_2`` runs the lite build and ``bme_random_3`` holds ``pcie_tx_ready`` low in 30 % of cycles.
   * - ``rx_count_flr_sweep``
     - ``QM_WB_TIMER`` at 1,500 cycles and no read jitter. A first round measures when the writeback of three frames of VF 2 is seen on the link. Twelve more rounds, each from reset, write VF 2's FLR at offsets from 30 cycles before that point to 8 after it, 2 cycles apart. In each round the three frames count exactly once, all as RX delivered when their writeback was seen and all as VF disabled when it was not, no TLP of VF 2 leaves 1,000 cycles (a test bound) after the FLR, and the sweep must give both outcomes.
   * - ``poisoned_tx_read``
     - Three PF TX frames of 60 bytes whose buffer read completes with EP, with the AER severity at reset, with Poisoned TLP set to fatal, and with it masked. Each frame gets status 3 and counts as TX error. Poisoned TLP Received is set in the AER status, the header of the completion is logged, and ERR_NONFATAL, ERR_FATAL or no message is sent, with the PF's requester ID. A clean frame follows.
   * - ``status_error_bits``
     - TX reads of the PF answered with UR and with CA, then a poisoned memory write to the PF. The Status register sets Received Master Abort, Received Target Abort, Detected Parity Error and, with the error message sent and SERR# Enable set, Signaled System Error, and each clears when written with 1. The same for VF 1 in its own Status register (bit 14 left out), and the PF's bits stay clear after the VF's UR completion.
   * - ``parity_error_response``
     - Two PF TX frames whose buffer read completes with EP, the first with Parity Error Response clear and the second with it set. Detected Parity Error sets after each, and Master Data Parity Error only after the second. Both clear when written with 1.
   * - ``withdrawn_walk``
     - Egress credits of 1 non-posted header and data credit. The host keeps every non-posted credit after a PF ring's descriptor read, so the first table read of the walk of VF 1's RX ring page waits at egress. 300 cycles later VF 1's Bus Master Enable is cleared and set again 0 to 10 cycles after the clear, each gap from reset. The table read never leaves, ``RX_CTRL`` reads 80000103h, and exactly one fault record of reason 5 for the ring page is written. After the credits return the PF ring's frames are delivered. Also run in the lite build.
   * - ``withdrawn_tx_buffer``
     - As ``withdrawn_walk`` with a TX frame of VF 1 whose buffer read waits at egress. At every gap the read never leaves, the frame is written back with status 2 and no fault record is written, and a later frame is sent. Also run in the lite build.
   * - ``withdrawn_rx_desc``
     - As ``withdrawn_walk`` with VF 1's descriptor reads waiting at egress on a translated ring page. At every gap no read of the ring leaves, the ring stops with its error bit and busy clear, and no fault record is written. Also run in the lite build.
   * - ``vf_flr_walks_0``, ``_100``, ``_200``
     - Two-level tables with table reads of 1,000 cycles. Four frames of VF 2 (60, 1,500, 400 and 1,000 bytes) arrive on port 0, and VF 2's FLR is written 0 to 300 cycles after the first frame starts, one delay a round, with a whole-function and a page invalidation of VF 2 queued right behind it. Delays 152 to 180 meet the return of a root read. In every round the reset ends within 2,048 cycles of VF 2's last completion, both invalidation records are written within 512 cycles, no fault record is written, every frame counts once, and VF 2 delivers a frame after it is set up again. ``vf_flr_walks_lite`` runs delays 100 to 200 in the lite build. The frames of the sweep all end as VF disabled, so only the frame after the reset exercises delivery.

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
     - Met, 297.7 Mpps offered with every frame counted once (``make test TESTS=top/burst_min_frames``)
   * - RX delivery rate
     - Offered rate of the second part of ``rx_one_vf`` with every frame delivered
     - 45.3 Mpps for 256-byte frames
     - Met over 200 frames, 45.3 Mpps offered with every frame delivered (``make test TESTS=top/rx_one_vf``)
   * - RX delivery into one ring
     - Delivered rate of ``rx_one_ring_rate`` at 1 µs reads and one miss in twenty
     - 45.3 Mpps for 256-byte frames
     - Met, 45.3 Mpps with no frame lost over 400 frames (``make test TESTS=top/rx_one_ring_rate``). The sustained figure is given by ``rx_one_ring_sustained``.
   * - Classification with ACL drops
     - Offered rate of ``classify_rate_acl_drop`` with every frame counted as an ACL drop
     - 297.6 Mpps with one flow command every 256 cycles
     - Met, 297.6 Mpps with no RX overflow (``make test TESTS=top/classify_rate_acl_drop``)
   * - 9 KB frames on cold translations
     - RX overflow drops in ``rx_jumbo_cold``
     - 0 of 40 frames
     - Not met, 6 of 40 frames dropped (``make test TESTS=top/rx_jumbo_cold``)
   * - 9 KB TX frames on several rings
     - Frames sent in ``tx_jumbo_rings``
     - 24 of 24
     - Met, 24 sent in 45,426 cycles (``make test TESTS=top/tx_jumbo_rings``)
   * - TX DMA frame rate, 9,216-byte frames
     - Frames per second on port 0 over the middle 80% of 2,600 frames of two VFs, 1 µs read latency, with the MAC model taking beats at 100 GbE line rate with 20 bytes of preamble and gap per frame, in the TX DMA testbench (``dma_tx_rate_9216``)
     - 1.353 Mpps (12.47 GB/s), within 1%
     - Met, 1.353 Mpps (12.47 GB/s) over 2,080 frames (``make test TESTS=dma_tx_rate_9216``)
   * - TX DMA frame rate, 1,500-byte frames
     - As above (``dma_tx_rate_1500``)
     - 8.22 Mpps (12.34 GB/s), within 1%
     - Met, 8.224 Mpps (12.34 GB/s) over 2,080 frames (``make test TESTS=dma_tx_rate_1500``)
   * - TX DMA frame rate, 256-byte frames
     - As above with every buffer across a 4 KB page (``dma_tx_rate_256``) and with buffers placed at random (``dma_tx_rate_256_page``)
     - 45.29 Mpps (11.59 GB/s), within 1%
     - Met at random places, 45.29 Mpps (``make test TESTS=dma_tx_rate_256_page``). Not met across pages, 39.02 Mpps, bounded by the 80 TX tags (``make test TESTS=dma_tx_rate_256``, marked xfail)
   * - Host TX of 256-byte frames at random buffer offsets
     - Frames per second on port 0 over 2,000 frames of 252 bytes without FCS from buffers one after another at random byte offsets, 1 µs read latency, with the MAC model taking beats at line rate with 24 bytes of FCS, preamble and gap per frame (``tx_offset_rate_1``, ``_2`` and ``_4`` for one, two and four rings)
     - 45.29 Mpps, within 1%
     - Met, 45.29 Mpps with one, two and four rings (``make test TESTS=top/tx_offset_rate``). One ring with buffers every 256 bytes reaches 45.29 Mpps (``make test TESTS=top/tx_aligned_rate_1``).
   * - Host TX of 256-byte frames whose buffers all cross a page
     - As above with four rings (``tx_page_cross_rate_4``)
     - 45.29 Mpps, within 1%
     - Not met, 35.50 Mpps, bounded by the 80 TX tags (``make test TESTS=top/tx_page_cross_rate_4``, marked xfail)
   * - TX port independence
     - Port 1 frame data while port 0 is held off for 22,500 cycles, against the same span before, in the TX DMA testbench (``dma_tx_holdoff``)
     - At least 95% of the rate before
     - Met, 11.26 GB/s before and 21.57 GB/s during (``make test TESTS=dma_tx_holdoff``)
   * - TX rings behind a lost completion
     - Frame data of the other three rings of port 0 while one ring waits 4,000 cycles for a read that then times out, MAC at line rate, 1,500-byte frames (``dma_tx_lost_cpl``)
     - At least 90% of line rate
     - Met, 12.38 GB/s against 12.34 GB/s, with at most 11 descriptors parked (``make test TESTS=dma_tx_lost_cpl``)
   * - TX DMA line rate of one ring
     - Frames per second of one ring of one VF alone on port 0, otherwise as the frame-rate rows above (``dma_tx_one_ring_1500``, ``dma_tx_one_ring_9216``)
     - 8.22 Mpps for 1,500-byte and 1.353 Mpps for 9,216-byte frames, within 1%
     - Met, 8.224 Mpps and 1.353 Mpps (``make test TESTS=dma_tx_one_ring``)
   * - TX quiesce in a held port
     - Cycles from the quiesce request, or the function's last read end if later, to TX DMA's quiesce acknowledge, with port 0 held off and frames of the function waiting in its buffer and queue, in the TX DMA testbench (``dma_tx_quiesce_hold``, ``dma_tx_quiesce_hold_2``)
     - 2,048 cycles
     - Met, 337 and 114 cycles with 8 and 4 frames of the function in the held port (``make test TESTS=dma_tx_quiesce_hold``)
   * - Invalidation latency
     - Cycles from the last write under the invalidated page to the completion record in ``invalidate_pinned`` and ``invalidate_range_unrelated``
     - 512 cycles
     - Met, 1 cycle in each (``make test TESTS='top/invalidate_(pinned|range_unrelated)'``)
   * - FLR quiesce
     - Cycles from the last completion, or the timeout, of a VF's reads to the end of its reset in ``vf_flr_reads``
     - 2,048 cycles
     - Met, 334 cycles after the last completion and 378 after the timeout (``make test TESTS=top/vf_flr_reads``). The other VFs' delivery during an FLR is measured by ``vf_flr_load`` (section Full-load tests).

Note that the delivery measurement keeps sixteen buffers to a 4 KB page, so at
most one frame in sixteen (6.25%) can miss the IOTLB. The requirement states
95% hits, which is close to but not the same load.

Full-load tests
===============

The tests of this section load the block at the rates that the requirements
state, compare every frame, writeback, message and counter with the model,
and fail on any mismatch and on any missed target. Each prints its figures on
``measure:`` lines and lines named after the test.

Host driver
-----------

In these tests ``hep_host_driver`` acts as the host's driver. Each ring it
serves starts with a window of posted descriptors, not a full ring. The driver
polls ring memory every 4 cycles, checks each writeback as it lands, and posts
the buffer again 200 cycles later, in batches of eight or after a second 200
cycles, with one ``TAIL`` write per batch. An RX writeback must carry the
buffer posted in its slot, and the bytes there must equal a frame that the
model delivered into that ring, whose last data write precedes the writeback
on the link. A TX writeback must carry the model's status and length. After
the run, a message of the ring's vector must follow its last writeback.

The model takes a frame's descriptor when the frame is queued to the MAC
model, a few frames ahead of the design. The windows are large enough that no
ring runs dry in either view at the offered rate.

Buffers come back in last-in first-out order, so their pages stay in the
IOTLB. At a rate set per test a buffer is replaced by a fresh one, in pages
never mapped before, which the driver counts as cold. The rate is chosen so
that about one page use in twenty is cold, the 95% hits of the requirement.
The hit ratio seen is one minus the host's reads of leaf entries of buffer
pages over the page uses of delivered frames, so a page walked twice counts
twice. Buffer regions of different rings are 293 pages apart, so that rings
start in different IOTLB sets.

Tests
-----

The table below lists the tests and their pass conditions. A run that reaches
its cycle watchdog fails.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Test
     - Stimulus
     - Pass condition
   * - ``rx_line_rate_256``
     - Port 0 at line rate, 500 warm-up frames then 5,000 frames of 256 bytes (with FCS) to VLANs of VFs 1 to 8, each VF with two rings (an ACL rule sends odd UDP source ports to local queue 1). Windows of 40 descriptors, 256-byte buffers. Port 1 forwards line-rate frames of 64 to 1,504 bytes to port 0 throughout.
     - Offered rate of 99.9 Gb/s or more after warm-up, every frame written back into its ring, no RX overflow or no-descriptor drop, counters equal to the model
   * - ``rx_line_rate_mix``
     - As ``rx_line_rate_256`` with lengths drawn from 256 to 9,216 bytes, buffers of 9,216 bytes and windows of 8. Port 1 forwards frames of 1,004 to 1,504 bytes.
     - As ``rx_line_rate_256``
   * - ``rx_one_ring_sustained``
     - 4,000 frames of 256 bytes at line rate into one ring of VF 1 with every descriptor posted before the traffic, one buffer page in sixteen cold
     - No frame dropped under RX overflow
   * - ``vf_flr_load``
     - VFs 1 to 8 each receive on port 0 at line rate (256 to 1,504 bytes) and send 1,500-byte frames on port 1. VF 1's frames stop 8,000 cycles in. Its reads are held from 10,000 cycles, and at 12,000 cycles it gets an FLR. At the FLR every other outstanding read of VF 1 is dropped by the host and times out (``CPL_TIMEOUT`` 4,000), and the others complete 600 cycles later. The same run from reset with the same frames and no hold or FLR follows.
     - Reset over within 2,048 cycles after the last completion or timeout, no request of VF 1 after 1,000 cycles from the FLR, and the other VFs' frames and bytes that start in the 20,000 cycles from the FLR and are written back by 2,000 cycles after them (a test bound) within 1% of the run without it
   * - ``vf_flr_repeat``
     - 100 FLRs of VF 1, each with four 3,000-byte TX frames whose data reads the host holds and releases 100 to 500 cycles after the FLR. VFs 2 to 5 receive frames of 256 to 1,504 bytes, with 200 idle cycles between frames, through the driver throughout.
     - Every reset over within 2,048 cycles after its last completion, no request of VF 1 after 1,000 cycles from each FLR, every frame of VFs 2 to 5 delivered
   * - ``pf_flr_repeat``
     - A PF FLR under RX delivery, forwarding and held TX data reads of VF 4, then, as soon as it has ended, a second PF FLR with held PF TX reads. ``pf_flr_held_walk`` holds VF 4's descriptor and walk reads as well.
     - Both resets over within 2,048 cycles after the last completion, no VF request after 1,000 cycles from the first FLR, frames that left before the first reset whole, nothing sent after the second, every counter row clear
   * - ``vf_hold_isolation``
     - Every read of VF 4 (descriptor, walk and data) held by the host while VFs 1 to 3 receive 1,500 frames at line rate, then released
     - Every frame of VFs 1 to 3 delivered, VF 4's TX frames sent after the release
   * - ``tx_line_rate_9216``, ``_1500``, ``_256``
     - Eight TX rings of VFs 1 to 4 on port 0 with frames of 9,216, 1,500 or 256 bytes, 1 µs read latency, one buffer in twenty replaced by a fresh one, both MAC sinks taking beats at no more than line rate with 20 bytes of preamble and gap a frame. The rate is taken over 2,000 frames after a warm-up of 200 frames and the first use of every buffer of the rings (584 frames at 256 bytes), so that the measured frames see about 95% IOTLB hits, and the hit ratio is printed for them.
     - 99% of line rate at the frame size: 45.29, 8.22 or 1.353 Mpps
   * - ``tx_line_rate_mix``
     - As ``tx_line_rate_1500`` with two rings each of 256, 257 to 1,500, 1,501 to 4,096 and 4,097 to 9,216-byte frames
     - 99 Gb/s or more on the wire, 20 bytes a frame counted
   * - ``tx_offset_rate_1``, ``_2``, ``_4``
     - One TX ring of VF 1, one ring of each of VFs 1 and 2, or two rings of each, on port 0 with 252-byte frames (without FCS). The buffers of a ring lie one after another with a random gap of 0 to 63 bytes, so a frame takes about 1.5 reads and 2 frame-buffer chunks, and are posted again as they are written back, with windows of 192, 128 or 96 descriptors. Reads take 450 to 490 cycles, completions carry up to 256 bytes, and both MAC sinks take beats at line rate with 24 bytes a frame. The rate is taken as in ``tx_line_rate_256``, over 2,000 frames after 200 frames and the windows. The ports are watched as well, and the reads and completions per frame, reads in flight and the time of each step of a frame are printed.
     - 99% of 45.29 Mpps, nothing sent on port 1, every buffer from the placed set
   * - ``tx_page_cross_rate_4``
     - As ``tx_offset_rate_4`` with each buffer starting 1 to 251 bytes before a page boundary, so every frame takes two reads
     - 99% of 45.29 Mpps
   * - ``tx_aligned_rate_1``
     - As ``tx_offset_rate_1`` with one buffer every 256 bytes, one read and one chunk a frame
     - 99% of 45.29 Mpps
   * - ``tx_port_holdoff``
     - Eight TX rings of 1,500-byte frames with windows of 32, four on each port, both MAC sinks at line rate. Port 0's MAC accepts nothing for 22,500 cycles (50 µs). 2,000 cycles into the hold, an invalidation of every page of a port 0 VF whose frames wait is queued.
     - Port 1 at 99 Gb/s or more on the wire during the hold, leaving out its first 2,000 cycles, the completion record within 512 cycles of the write that queues the command, and every frame of port 0 sent after the hold
   * - ``tx_lost_completion``
     - Four TX rings of VFs 1 and 2 on port 0 with 1,500-byte frames, MAC sinks at line rate, ``CPL_TIMEOUT`` 9,000 cycles. After 300 frames, the read of bytes 512 to 575 of the next frame that the first ring posts gets no completion.
     - That frame written back with status 3 no sooner than the timeout after its read, port 0 at 99 Gb/s or more on the wire from 1,000 cycles after the read until that writeback, and every frame of every ring sent
   * - ``rx_isolation_slow``
     - Port 0 at line rate with 2,400 frames of 256 bytes (with FCS) spread over VFs 1 to 12, one ring of 4,096 slots each with every descriptor posted before the traffic, 16 buffers to a page (15 of 16 page uses hit), and the caps that the specification gives for twelve active VFs (``RX_CTX_CAP`` 8, ``RX_WAIT_CAP`` 2, ``PB_CAP`` 16). The same frames are sent twice, first with every read at 1 µs, then with the walks and descriptor reads of VFs 1 to 4 at 10 µs.
     - Frames of VFs 5 to 12 delivered in the second pass at least 99% of those in the first, and every frame settled to an outcome that the specification allows
   * - ``tx_ring_mix``
     - Eight TX rings of port 0, four with 9,216-byte frames and four with 64-byte frames, for 70,000 cycles
     - Every ring sends a frame in each of six 10,000-cycle windows after warm-up
   * - ``mac_tx_no_gap``
     - Both ports at line rate with 64 to 1,504-byte frames, half forwarded to the other port and half delivered into rings of VFs 1 to 4
     - No idle cycle inside any frame on MAC TX
   * - ``tx_read_remap``
     - A 1,000-byte TX frame whose data read the host holds, and one whose read never completes (``CPL_TIMEOUT`` 6,000). Both pages are remapped and invalidated page by page while the reads are outstanding, and the held read is released after 1,500 cycles.
     - No completion record before its read completed or timed out, each within 512 cycles of it, the held frame sent with the data from before the remap, the other written back with status 3, a later frame from the remapped page sent with the new data
   * - ``msix_mod_rate``
     - 3,000 frames of 256 bytes at line rate into one ring whose vector has an interval of 4 µs and no threshold, every descriptor posted before the traffic. Frames dropped under RX overflow are found from the writebacks and taken out of the model.
     - Messages no more than one per interval over the run, and their number and times within the model's windows
   * - ``msix_mod_lone``
     - Lone frames with intervals of 10, 3, 0 and 1 µs
     - Each message from *I* × 450 to (*I* + 1) × 450 + 32 cycles after its writeback, with the slack below
   * - ``msix_mod_threshold``
     - Interval 100 µs. Eight frames in one writeback with a threshold of 8, then four single writebacks with a threshold of 4.
     - One message each, within the slack of the writeback that reaches the threshold
   * - ``msix_mod_mask``
     - Interval 5 µs. Five frames while the vector is masked, then the unmask.
     - No message while masked, the PBA bit set, exactly one message after the unmask and the PBA bit clear
   * - ``msix_mod_flr``
     - VFs 1 and 2 with intervals of 20 µs each receive a frame, then VF 1 gets an FLR inside both windows. VF 1 is set up again without writing ``IRQ_MOD``, and both VFs receive another frame.
     - VF 2's messages within their windows, no message of VF 1 for the frame before its reset, VF 1's ``IRQ_MOD`` read as 0 and VF 2's kept, VF 1's next message at once
   * - ``vf_flr_tx_held``, ``vf_flr_tx_forwarding``
     - VFs 1 and 2 each post eight 1,500-byte frames on port 0, VF 1's first, with port 0 already busy: its MAC accepts nothing (held), or port 1 forwards 64-byte frames into it at line rate with the port 0 sink counting 24 bytes a frame, so that once a host frame has gone the forwarded frames take every turn (forwarding). With VF 2's frames whole in the frame buffer, VF 2 gets an FLR, and the port stays busy for 12,000 cycles more.
     - Reset over within 2,048 cycles after VF 2's last read, no request of VF 2 after 1,000 cycles from the FLR, VF 1's frames sent whole and in ring order once the port is free with their writebacks and counters equal to the model. The same run without the FLR follows, and VF 1's last frame and the forwarded frames in the 3,000 cycles from the FLR's cycle must be within 1% of it.

The moderation tests take an event to lie within 64 cycles of its writeback
on the link, and a message to reach the link within 80 cycles of its window's
close (16 cycles of the specification and 64 of link delay). These are test
bounds, not limits of the specification.

Results
-------

The table below gives the figures of the last run of each test on the design
as committed, with ``make test TESTS=top/<test>``. A target counts as met
only when its test passes.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Target
     - Test
     - Result
   * - RX line rate, 256-byte frames, 95% IOTLB hits
     - ``rx_line_rate_256``
     - Met. 100.00 Gb/s offered, 45.29 Mpps delivered into 16 rings with no frame lost, page layout 94.2% warm, hit ratio seen 94.1%.
   * - RX line rate, 256 to 9,216 bytes
     - ``rx_line_rate_mix``
     - Met. 100.00 Gb/s offered, 2.61 Mpps and 99.5 Gb/s of frame data delivered with no frame lost, page layout 94.5% warm, hit ratio seen 94.1%.
   * - RX line rate into one ring (DR-02)
     - ``rx_one_ring_sustained``
     - Met. 45.29 Mpps over 4,000 frames with none lost, with 256 descriptors per ring. With 64 per ring, 1,727 frames were dropped (25.7 Mpps). The 400 frames of ``rx_one_ring_rate`` fit in the packet buffer, so that test alone cannot show such a shortfall.
   * - FLR quiesce under full load
     - ``vf_flr_load``
     - Met. Reset over 355 cycles after the last read timed out.
   * - Other VFs within 1% during an FLR
     - ``vf_flr_load``
     - Met. 608 frames and 540,339 bytes with and without the FLR (100.00%).
   * - 100 VF FLRs in a row
     - ``vf_flr_repeat``
     - Met. Worst 343 cycles after step 3, mean 321.
   * - Two PF FLRs in a row
     - ``pf_flr_repeat``, ``pf_flr_held_walk``
     - Met. 170 and 233 cycles after step 3, and 252 and 233 with walk and descriptor reads held.
   * - Host TX at line rate, 1 µs latency, about 95% IOTLB hits
     - ``tx_line_rate_9216``, ``_1500``, ``_256``
     - Met for every size, 45.290 Mpps at 256 bytes, 8.224 Mpps at 1,500 and 1.353 Mpps at 9,216 (100.00 Gb/s on the wire), with 94.7%, 94.1% and 95.8% of the measured frames' page uses hitting the IOTLB. Before the warm-up took the first use of every buffer, the 256-byte run measured its first 384 buffers cold, saw 79.6% hits, and reached 38.16 Mpps.
   * - Host TX at line rate, 256 to 9,216 bytes
     - ``tx_line_rate_mix``
     - Met. 99.40 Gb/s on the wire, with no frame dropped.
   * - Port 1 at line rate while port 0 is held off (DR-22), invalidation during the hold (DR-20)
     - ``tx_port_holdoff``
     - Met. Port 1 sent 100.10 Gb/s on the wire while port 0 was held, and the record of every page of VF 1, whose frames waited on port 0, came 25 cycles after the command.
   * - Other rings while one frame waits for a completion timeout (DR-23)
     - ``tx_lost_completion``
     - Met. Port 0 sent 99.59 Gb/s on the wire in the 5,000 cycles before the lost read, and 99.71 Gb/s from 1,000 cycles after it until the frame was written back with status 3, 9,451 cycles after the read (timeout 9,000).
   * - Other VFs within 1% while four VFs read at 10 µs (DR-21)
     - ``rx_isolation_slow``
     - Not met. VFs 5 to 12 delivered 1,493 frames against 1,571 with every read at 1 µs (95.04%), 80 dropped under RX overflow. VFs 1 to 4 delivered 734 of 827.
   * - Every TX ring makes progress
     - ``tx_ring_mix``
     - Met. Every ring sent in every window, 36 to 40 jumbo and 62 to 77 small frames per ring in 70,000 cycles.
   * - No idle beat inside a MAC TX frame
     - ``mac_tx_no_gap``
     - Met. No idle cycle in 2,987 forwarded frames at line rate with 3,013 frames delivered.
   * - Read pin held to its last completion (DR-11)
     - ``tx_read_remap``
     - Met. Record 25 cycles after the held read's last completion and 224 cycles after the other read's timeout, frame sent with the old data.
   * - MSI-X moderation
     - ``msix_mod_rate``, ``_lone``, ``_threshold``, ``_mask``, ``_flr``
     - Met. 14 messages in 29,243 cycles at 4 µs (at most 17 allowed), closest two 2,244 cycles apart. Lone messages 4,732, 1,404, 13 and 592 cycles after the writeback for 10, 3, 0 and 1 µs. Threshold messages 10 and 13 cycles after the writeback that reached it. One message after the unmask. VF 2's messages 9,270 and 9,366 cycles after their writebacks at 20 µs across VF 1's FLR, and VF 1's 13 cycles after it.
   * - Other VFs while one VF's reads are held
     - ``vf_hold_isolation``
     - Met. 1,500 frames delivered, start of frame to writeback 291 cycles on average and 1,884 at worst.
   * - FLR quiesce with frames queued on a busy port (DR-25)
     - ``vf_flr_tx_held``, ``vf_flr_tx_forwarding``
     - Met. Reset over 396 (held) and 360 (forwarding) cycles after the last read, while the port was still busy. VF 1's last frame 437 and 478 cycles after the port was free, against 437 and 476 without the FLR, and 992 forwarded frames in the 3,000 cycles from the FLR in both runs.

Random regression
=================

The test ``random`` (``dv/top/hep_top_random.sv``) runs a random number of
epochs on a random configuration, with classes of ``dv/env`` whose names start
with ``hep_rand_``. Each epoch posts descriptors, sends frames on both ports,
queues flow commands and side requests at the same time, waits until every
expected effect is seen, checks everything against the model, and then draws
an event. The state of the run is printed on lines that start with
``random:``, which give the stimulus of a failing seed up to its failure.

The ``hep_rand_`` classes use no ``dist`` constraint, because Verilator's
``randomize()`` refuses some of them. Each weighted choice is a 30-bit draw
with no constraint, which ``post_randomize()`` maps to a value by the weights
of the values that the other choices still allow, and a range weighted as a
whole is then filled evenly. The weights are those listed below.

What is drawn is listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Range
   * - Run
     - NumVFs 4 to 16 with 3 to 6 VFs set up, 8 to 10 epochs of 50 to 100 frames, 4 to 24 ACL rules on function, protocol and destination port
   * - Host latency phase
     - Per epoch, at weights 3:1:1:1: no change, the walks of a random half of the VFs (every page of their tables), their descriptor reads (every page of their rings), or every read, at 450 to 4,500 cycles (1 to 10 µs) plus the jitter. ``CPL_TIMEOUT`` is raised by that latency for the epoch. Half of the slow epochs send frames at line rate without waiting for room in the packet buffer, and give the VFs drawn slow a ``PB_CAP`` of 8 to 64 blocks for the epoch.
   * - Host and link
     - Read latency 100 to 900 cycles plus up to 200 of jitter, completions split at 64-byte boundaries in 0 to 90% of places and interleaved across tags, ``pcie_tx_ready`` 60 to 100%, finite or infinite completion credits, ``CPL_TIMEOUT`` 3,000 to 6,000 cycles
   * - MAC
     - Frames at up to line rate with a random gap after each, ``tready`` 40 to 100% per port
   * - VF
     - 1 to 3 table levels, its port and TX port, 1 to 3 VLANs and untagged frames for the first VF of a port, 1 or 2 RX rings of 8 to 32 descriptors, a TX ring of 8 or 16, buffers of 2,048, 4,096 or 9,216 bytes, interrupt enable, default action
   * - Buffer
     - 4 KB, 2 MB or 1 GB page, offset in the page on a 64-byte line or on any byte (RX only unless ``+TX_ODD_OFFSETS``), and about 15% of buffers without a present entry, without the permission, out of range or with a walk read that is poisoned, UR, CA or never completed. The failing read is that of the leaf entry, at the level of the page size. A mapped buffer takes 4 KB, 2 MB and 1 GB pages at 6:3:1 and a faulting one at 1:1:1, as the table depth allows. An out-of-range buffer is placed above the reach of the VF's tables, on a boundary of its page size.
   * - Frame
     - 60 to 9,216 bytes, 0 to 2 tags of 8100h or 88A8h, IPv4 with 0 to 10 option words, IPv6 with 0 to 3 extension headers, fragments, TCP, UDP, ICMP and another protocol, EtherType 0806h, bad IPv4 version or IHL, IP length beyond the frame, transport header cut at the minimum length, end-of-frame error and oversize, about half with a flow key of their VF
   * - TX descriptor
     - 3 to 8 a VF an epoch, 60 to 9,216 bytes, bad lengths of 0 and above 9,728, and a data read that is poisoned, UR, CA or never completed
   * - Flow command
     - 4 to 12 inserts and deletes an epoch through the PF window or the VF's own, at least 256 cycles apart, and in one PF-window command of nine a function that does not exist. In one epoch of three, and after the last preload step, 12 inserts of keys that share both buckets
   * - Side request
     - Invalidation of every scope under traffic, a page moved and invalidated at a quiet point, an invalidation of any scope at a quiet point in one epoch of three, mailbox messages both ways, counter snapshots, and one credit type starved for 200 to 800 cycles, types in turn
   * - Descriptor read
     - In one epoch of four, the read of the first descriptor posted to a TX ring, or to an RX ring with no descriptor left, answered with UR or CA
   * - RX overflow
     - In one epoch of three, after a check, a burst of 512 blocks of frames of 257 bytes to the buffer size into one VF, with its default action set to deliver into its first ring, ``PB_CAP`` of 8 to 64 blocks in two bursts of three and 256 in the third, and posted credits starved, at normal latency
   * - Event
     - VF FLR, PF FLR, hot reset, ``rst_n``, VF Enable cleared and set, NumVFs write while VF Enable is set, each with traffic idle or busy. A VF FLR with traffic busy has the VF's own reads in flight in half of the draws, and VF Enable cleared with traffic busy has the reads of every VF in flight

After a few epochs the flow table is loaded through the PF window to 30%, after
the next epoch to 60% and after the one after that to more than 80% of its
16,384 entries, in groups of eight inserts whose results are read before the
next group, so that epochs run at each load. Each step ends with a delete of a
preloaded key, a delete of a key never inserted and an insert for a function
that does not exist. A run that has crossed no reset of the whole block by its
third epoch from the end takes ``rst_n`` there.

A VF FLR with traffic busy stops that VF's frames, waits until every effect
of them is seen and compared, and then resets the VF while the other VFs carry
traffic. In half of the draws the host then holds every read of the VF, TX
descriptors are posted, and the FLR is issued once a read of the VF is
outstanding. The holds end 200 to 1,000 cycles later, well within a read
timeout. No TLP of the VF may leave later than 1,000 cycles after the FLR
write, a read of its BAR during the reset must get UR, its TX descriptors are
withdrawn from the model, and the count of unexpected completions in
``CPL_STATUS`` must not change. Frames sent to a VF between its FLR and its
restart must be dropped under VF disabled. A reset of the whole block with
traffic busy happens with DMA and forwarding in flight and the MAC receivers
idle, and only the frames that left before it are compared. Each reset is
followed by an access in the first cycle the specification allows (``rst_n``
and hot reset) or by polling (PF and VF FLR). Because the specification gives
no time at which a PF FLR or hot reset is over, the test polls until the PF's
BAR reads 0 and then waits a read timeout and 2,048 cycles before
enumeration. A hot reset clears the bus number only after its PF FLR, so the
monitor expects bus 0 in requester IDs only once the BAR reads 0.

VF Enable is cleared and set at a quiet point. With traffic busy, the host
first holds every read of the VFs that are set up, TX descriptors are posted
on each of them, and VF Enable is cleared once a read of a VF is outstanding.
No TLP of a VF may leave later than 1,000 cycles after the configuration
write, and a read of a VF's BAR and a configuration read of a VF must get UR.
The holds end 200 to 1,000 cycles later, and one frame for each VF is then
sent while VF Enable is still clear, which must be dropped under VF disabled.
After VF Enable is set again the first configuration read of a VF may complete
with CRS while its reset runs, and is repeated until it completes with SC and
the VF's IDs. Every VF must then answer, and its rings, command
register, MSI-X control, MSI-X entry 1 and ``MBX_CTRL`` must read their reset
values. The count of unexpected completions in ``CPL_STATUS`` must not change.
With traffic idle, the holds, the frames, the BAR read and the ``CPL_STATUS``
check are left out.

A failed descriptor read must set the ring's error bit, and the ring's vector
must fire when its interrupt is enabled. The model then hands out no
descriptor of the ring, so frames for it are dropped under no descriptor and
no TX frame of it is sent. After the next check the ring is disabled, enabled
again once busy clears, and its error bit and ``HEAD`` must read 0.

Outside the slow epochs, a frame is sent only while the frames that may still
hold blocks of its port leave room for it in half of the packet buffer, so
RX overflow comes mostly from the bursts and the unpaced slow epochs. The
frames of a burst and of every epoch are settled as section 2 describes, and
the last line of a run gives the epochs of each phase and the delivered
frames settled under RX overflow and no descriptor.

At each check the scoreboard compares the items of the table of section 2
(MAC frames, writebacks, RX data, the order of data, writeback and message,
MSI-X messages, fault records and counters) and also reads ``RX_HEAD``,
``TX_HEAD`` and ``FQ_TAIL``. Flow results are read after every eight commands
of a window and compared in order. A table-full result is taken only for an
insert of a new key whose two buckets each hold four keys in the model,
counting keys of reset functions that the sweep may not yet have cleared, and
the key then leaves the model. Of 12 keys that share both buckets no more
than 8 may be inserted, and every other one must be table full. Invalidation
records must arrive with the cookie, and after a page is moved the next frame
into it must land in the new page. A snapshot under traffic must lie between
the counts of the last check and the model's counts.

Each test prints the bins it hit in each covergroup of the Coverage section,
as the simulator's ``get_coverage()`` counts them, and names the bins it missed
on a line that starts with ``coverage missed``. The table below gives the
fewest and the most bins hit by one seed in ``make test TESTS=dv/top/rand_``
on the design as committed, and the bins hit by the nine seeds together. Each
seed hit 195 to 224 of the 246 bins, and the nine together hit all 246.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14

   * - Covergroup
     - Bins
     - Fewest
     - Most
     - Together
   * - ``outcome_cg``
     - 19
     - 16
     - 19
     - 19
   * - ``page_cg``
     - 3
     - 2
     - 3
     - 3
   * - ``completion_cg``
     - 3
     - 3
     - 3
     - 3
   * - ``credit_cg``
     - 3
     - 3
     - 3
     - 3
   * - ``outcome_port_cg``
     - 44
     - 31
     - 42
     - 44
   * - ``frame_shape_cg``
     - 54
     - 53
     - 54
     - 54
   * - ``page_fault_cg``
     - 23
     - 14
     - 22
     - 23
   * - ``invalidation_cg``
     - 14
     - 7
     - 13
     - 14
   * - ``reset_cg``
     - 20
     - 9
     - 13
     - 20
   * - ``flow_cg``
     - 44
     - 40
     - 43
     - 44
   * - ``settle_cg``
     - 19
     - 10
     - 17
     - 19

The seeds of ``make test`` are ``rand_s1`` to ``rand_s8`` in
``dv/top/tests.txt``, the last on the lite build, and ``rand_tx_odd``, which
also places TX buffers on any byte. Seeds ``rand_s1`` to ``rand_s6`` take
the events of their first two epochs from the twelve pairs of event kind and
traffic state in turn (``+EVENT_CELL``, VF FLR idle first), so that together
they cross every pair. More seeds run with
``make random SEEDS=N SEED_BASE=S``, which writes their list under the build
folder and runs them in the same way. A seed that fails stays in the list,
marked xfail, and is listed in the known issues.

Coverage
========

Class ``hep_coverage`` holds the cover points below. They are sampled from the
model's outcomes, the host responder and the credit model at the end of each
test, and printed by each test. In Verilator they are written to the coverage
data file, which ``make coverage`` reads.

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

The random regression adds the covergroups below. Their names and the names
of their cover points and crosses are those of the coverage data file.

.. list-table::
   :header-rows: 1
   :widths: 24 34 42

   * - Covergroup
     - Cover points and crosses
     - Bins
   * - ``outcome_port_cg``
     - ``outcome_reason_cp``, ``outcome_port_cp``, ``reason_by_port_cx``
     - RX delivered, RX forwarded and each drop reason, by input port
   * - ``frame_shape_cg``
     - ``shape_tags_cp``, ``shape_l3_cp``, ``shape_l4_cp``, ``shape_extensions_cp``, ``shape_options_cp``, ``shape_fragment_cp``, ``shape_fault_cp``, ``shape_ending_cp``, ``shape_length_cp``, ``l3_by_l4_cx``, ``l3_by_tags_cx``
     - 0 to 2 tags, IPv4, IPv6 or other, TCP, UDP, ICMP or other, 0 to 3 extension headers, no, some or all IPv4 options, fragment, the malformed shapes, end-of-frame error and oversize, lengths from 60 to 9,216 bytes and above 9,728
   * - ``page_fault_cg``
     - ``buffer_page_cp``, ``buffer_kind_cp``, ``page_by_kind_cx``
     - 4 KB, 2 MB and 1 GB pages by mapped, hole, missing permission, out of range and walk read error, for buffers that a transfer translated
   * - ``invalidation_cg``
     - ``inval_scope_cp``, ``inval_pinned_cp``, ``scope_by_pinned_cx``
     - Page, range, whole function and no function, issued at a quiet point or under traffic
   * - ``reset_cg``
     - ``reset_kind_cp``, ``reset_traffic_cp``, ``kind_by_traffic_cx``
     - VF FLR, PF FLR, hot reset, ``rst_n``, VF Enable cleared and set, NumVFs write, with traffic idle or busy
   * - ``flow_cg``
     - ``flow_op_cp``, ``flow_result_cp``, ``flow_load_cp``, ``op_by_load_cx``, ``result_by_load_cx``
     - Insert and delete, the six results, table load below 25, 50 and 80% and above 80%
   * - ``settle_cg``
     - ``settle_phase_cp``, ``settle_reason_cp``, ``phase_by_reason_cx``
     - Frames with a deliver verdict settled as delivered, RX overflow or no descriptor, by host latency phase (normal, slow walks, slow descriptor reads, slow host)

The 19 bins of ``settle_cg`` are not yet in the bin counts of the coverage
run. The split cover point
takes the number of completions of every read that the host served. The pinned bin of ``inval_pinned_cp`` records an invalidation
issued while frames of the function were being sent, which makes a pinned
entry likely but does not observe the pin.

``make coverage`` reads the bins of all its Verilator runs together. In its
last run, which had not finished, the 150 runs done by then hit 215 of the
227 bins (see the Hobart-EP Code Coverage document).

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
     - ``rx_one_ring_rate`` (95% IOTLB hits), and the second part of ``rx_one_vf``
   * - DR-03
     - Back-to-back 9 KB TX frames on several rings
     - ``tx_jumbo_rings``
   * - DR-04
     - Flow inserts queued across a VF FLR
     - ``flow_reset_queued``
   * - DR-05
     - Single-page invalidation inside a 2 MB leaf
     - ``invalidate_large_page``
   * - DR-06
     - Frame in the first cycle after reset, frame cut by reset
     - ``reset_mid_traffic``
   * - DR-07
     - 9 KB frames on cold translations
     - ``rx_jumbo_cold``, cold pages only (the 95% hits of the finding are not set up)
   * - DR-08
     - Every frame dropped by one ACL rule at 297.6 Mpps
     - ``classify_rate_acl_drop``
   * - DR-09
     - Inserts at 90% table load with 297.6 Mpps of lookups
     - Partly ``burst_min_frames`` (one insert every 256 cycles at low load)
   * - DR-10
     - Range invalidation with unrelated pinned traffic
     - ``invalidate_range_unrelated``
   * - DR-20
     - Invalidation of a queued TX frame's pages while its port is held off
     - ``tx_port_holdoff``, record within 512 cycles
   * - DR-21
     - Four of twelve VFs with walks and descriptor reads at 10 µs
     - ``rx_isolation_slow``, with the caps for twelve active VFs
   * - DR-22
     - One port held off while the other sends
     - ``tx_port_holdoff``, port 1's rate during the hold
   * - DR-23
     - A lost completion on one ring's TX frame
     - ``tx_lost_completion``
   * - DR-24
     - MAC TX underrun inside a host frame
     - The MAC TX sink's idle-cycle check in every test, under load in ``mac_tx_no_gap``, ``tx_line_rate_*`` and ``tx_lost_completion``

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
7. A TX translation fault. The specification now counts it under TX error
   only, and the model follows it. The random regression drives it.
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
    they use. The reset tests expect 1 after a VF reset.
16. A TX descriptor cut by a VF reset. The model neither counts it nor
    expects its writeback.
17. Completions that arrive while a VF reset waits for its tags are discarded
    and are not unexpected completions. Only completions after a timeout are.
    ``vf_flr_reads`` checks both.
18. Whether ``pcie_rx_ready`` may drop after a hot reset, and when the first
    access after a hot reset is due. The test takes the cycle after the pulse
    and expects the request to be accepted there.
19. Completer ID after a hot reset and before any CfgWr0 (see 11). The test
    expects bus 0, since a hot reset clears the bus number.
20. A second VF setting VF_TO_PF while another VF's bit is still set. The test
    expects a new message on PF vector 1 for each set.
21. Order in which one port's drops are counted. ``snapshot_under_traffic``
    takes that a port's verdicts are counted in arrival order.
22. A fault record for a translation that a VF's own reset cut. In the runs so
    far the block writes a VF-disabled record for a TX buffer of VF 1 after its
    FLR, which the scoreboard does not expect.
23. When a PF FLR or a hot reset is over, so that software may enumerate
    again. The random regression polls the PF's BAR until its address reads 0
    and then waits a completion timeout and 2,048 cycles.
24. Whether a ring writes back at once when the last descriptor of an
    aligned group of 8 is done while earlier descriptors of the group were
    already written back by ``QM_WB_TIMER``. The block does, 91 cycles after
    the frame's data in a run of ``writeback_timer``, which now leaves the
    case out.

Running
=======

``make test TESTS=top`` runs every test of ``dv/top`` in the simulator.
``dv/top/verilate.sh TEST [SEED]`` builds the same testbench in Verilator 5
with line, branch and user coverage into ``build/top/verilator`` and runs one
test. It turns off Verilator's stop on ``$error`` so that a test runs to its
closing line. A test that fails and cannot be fixed at once is marked
``xfail`` in ``tests.txt`` and listed in the known issues.
