==========================================
Hobart-EP Interface Specification
==========================================

.. sectnum::

Design
======

Hobart-EP is a PCI Express Gen4 x16 SR-IOV endpoint with one physical function
(PF), 64 virtual functions (VFs) and 128 RX/TX queue pairs, in front of a
two-port 100 GbE classifier. Each VF belongs to one virtual firewall instance.
Frames received on either Ethernet port are parsed, mapped to a function,
looked up in a 16,384-entry flow table and a 256-rule ternary ACL, and then
forwarded to the other port, delivered into a ring of the function, or dropped
and counted. Every DMA address of a VF is translated through an IOTLB of
1,024 entries with lock-on-use pinning.

The block runs on one clock, ``clk``, at 450 MHz. This document specifies what
is seen at the ports, in configuration space and in the BARs. Internal
structure is described only where it decides an outcome that software or a
testbench can see.

Functions are numbered by a 7-bit function index. Index 0 is the PF and index
*n* (1 to 64) is VF *n*. The same index names a function in every register,
record and counter row of this document.

Two top-level parameters remove features. ``ACL_EN`` (default 1) removes the
ACL, and ``PAGE_1G_EN`` (default 1) removes 1 GB pages. The shipped builds are
the default and the build with both at 0 (the lite build).

Ports
=====

Port list
---------

The top-level module ``hep_top`` has the ports below. Every input is sampled
and every output is driven on the rising edge of ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 450 MHz clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, released synchronously inside
   * - ``pcie_rx_data``
     - in
     - 512
     - TLP stream from the controller, byte *i* of the TLP (numbered as in the PCI Express Base Specification, byte 0 holds Fmt and Type) in bits 8i+7:8i
   * - ``pcie_rx_sop`` / ``pcie_rx_eop``
     - in
     - 1 / 1
     - First and last beat of a TLP
   * - ``pcie_rx_eop_dw``
     - in
     - 4
     - Index of the last valid dword in the beat with ``pcie_rx_eop``
   * - ``pcie_rx_valid`` / ``pcie_rx_ready``
     - in / out
     - 1 / 1
     - Beat handshake. ``pcie_rx_ready`` is low only in reset.
   * - ``pcie_np_credit_return``
     - out
     - 1
     - One-cycle pulse returning one non-posted request credit
   * - ``pcie_tx_data``, ``_sop``, ``_eop``, ``_eop_dw``
     - out
     - 512, 1, 1, 4
     - TLP stream to the controller, same format as RX
   * - ``pcie_tx_valid`` / ``pcie_tx_ready``
     - out / in
     - 1 / 1
     - Beat handshake
   * - ``pcie_tx_ph_limit``, ``_nph_limit``, ``_cplh_limit``
     - in
     - 8 each
     - Cumulative header credit limits of the link partner
   * - ``pcie_tx_pd_limit``, ``_npd_limit``, ``_cpld_limit``
     - in
     - 12 each
     - Cumulative data credit limits, in units of 16 bytes
   * - ``pcie_tx_credit_infinite``
     - in
     - 6
     - Infinite flags for PH, PD, NPH, NPD, CPLH, CPLD (bits 0 to 5)
   * - ``pcie_link_up``
     - in
     - 1
     - Data link is up. Credit limits are valid only while it is high.
   * - ``pcie_hot_reset``
     - in
     - 1
     - Hot reset received from the link, one-cycle pulse
   * - ``macN_rx_tdata``
     - in
     - 512
     - Frame data from MAC *N* (N = 0, 1), first byte in bits 7:0
   * - ``macN_rx_tkeep``
     - in
     - 64
     - Valid bytes. All ones except in the last beat, where it is contiguous from bit 0.
   * - ``macN_rx_tvalid`` / ``macN_rx_tlast``
     - in
     - 1 / 1
     - Beat valid and last beat of a frame. There is no ready.
   * - ``macN_rx_tuser``
     - in
     - 2
     - Bit 0 start of frame (first beat). Bit 1 end-of-frame error (FCS or PHY), valid with ``tlast``.
   * - ``macN_tx_tdata``, ``_tkeep``, ``_tlast``
     - out
     - 512, 64, 1
     - Frame data to MAC *N*, same format as RX
   * - ``macN_tx_tuser``
     - out
     - 1
     - Abort. Never asserted by this design, because frames are sent only when complete.
   * - ``macN_tx_tvalid`` / ``macN_tx_tready``
     - out / in
     - 1 / 1
     - Beat handshake. Once the first beat of a frame is presented, ``tvalid`` stays high in every cycle until the beat with ``tlast`` is taken.

Stream rules
------------

A TLP starts at byte 0 of a beat, and at most one TLP starts in a beat. A TLP
ends in the beat with ``eop``. Dwords of a beat above ``eop_dw`` carry no data.
The same rules hold in both directions. On the TX side the block never inserts
an idle beat inside a TLP.

The MAC must end each frame with ``tlast`` before the next start of frame.
Minimum frame length is 60 bytes without FCS, and maximum length is 9,728
bytes. Frames arrive without FCS. A longer frame is dropped as a MAC error.

MAC TX never has an idle cycle inside a frame, because a 100 GbE MAC underruns
when ``tvalid`` falls before ``tlast``. Each port sends forwarded frames from
the other port and host frames from TX DMA, and switches between the two only
at frame boundaries, with forwarded frames first. A forwarded frame waiting
since two or more cycles before a host frame's first beat would appear on MAC
TX is sent ahead of that host frame. A forwarded frame is read out
of the other port's packet buffer, where forwarding has priority over RX DMA
for the buffer's read port, so it gets a beat every cycle that MAC TX takes
one. TX DMA offers a host frame only once it can deliver every beat of the
frame in consecutive cycles.

Non-posted credits
------------------

The block holds at most 8 received non-posted requests (configuration and
memory reads and configuration writes). The controller starts with 8 credits,
and the block returns one credit on ``pcie_np_credit_return`` when egress has
accepted the completion of a non-posted request. Posted requests and
completions are always accepted, because the block advertises infinite
completion credits and sinks one beat every cycle.

Resets
======

A reset of the clock domain (``rst_n`` low) clears every register and all state
of the block. The controller's transaction layer must be reset with it
(``pcie_link_up`` low until the link is up again, credit limits restarting
from their initial values, 8 non-posted credits), and so must both MACs,
because the block takes the credit limits after the release as if nothing
had been consumed, returns no credit for the non-posted requests that it
held, and does not end a TLP or frame that the reset cut. The release of
``rst_n`` passes through a two-stage reset
synchronizer. ``pcie_rx_ready`` and every ``tvalid`` and ``valid`` output are
low while ``rst_n`` is low and until the second rising edge of ``clk`` after
``rst_n`` rises, and MAC RX beats sampled until that edge are ignored. A beat
presented after that edge is accepted at the next one, which makes the cycle
after the second edge the first normal cycle. MAC RX beats that continue a frame whose start of frame arrived
during reset are discarded up to the ``tlast`` of that frame, and the frame is
counted once as a MAC error drop on the PF row.

Function resets run in four steps:

1. Every unit that issues TLPs for the function stops starting new work for
   it, aborts its contexts, releases pins and buffer space, and acknowledges.
   Once raised, the acknowledge stays high until the request falls. Work of
   the function that reaches a unit after its acknowledge is dropped there
   without a TLP, and the unit's acknowledge of step 4 waits until it has
   left.
2. The quiesce point. After it, no TLP with the function's requester ID leaves
   the block.
3. The block waits until no read of the function is outstanding. Completions
   for its tags are discarded as they arrive, and a tag is freed only at its
   last completion, at the end of the quarantine that follows its timeout,
   or, for a read withdrawn at egress before it left, once its client has
   released it.
   For a PF reset this step waits for the reads of every function. Step 4 of
   a PF reset then ends every read that the completion tracker still holds,
   and a finish of such a read that is still in the completion pipeline at
   the reset is dropped, so it never counts against a later reset.
4. Every unit clears the state of the function, listed below, and
   acknowledges.

A read of the function that waits at egress for non-posted credits is
withdrawn there in step 1, so the quiesce point does not wait for the host's
credits. The exception is a read that TX DMA or the translation unit queues
behind a read of another function. It is presented only after that read has
left, so the reset then waits until the host returns non-posted credits.

Step 4 completes within 2,048 cycles after step 3 ends. Frames classified to a
function that is disabled or in reset are dropped under the reason VF
disabled.

In step 4 the translation unit and the flow table retire the function's
entries by raising its generation, which takes a few cycles. A background
sweep in each clears entries of old generations, and a generation value is
reused only after a full sweep pass has cleared it. The generations are wide
enough that no series of resets of one function, however short, can need a
value that the sweep has not yet cleared, so step 4 never waits for a sweep.
The calculation is given in the table below. Two raises of one function are
at least 4 cycles apart, because a reset request stays high until the unit's
registered acknowledge and then falls for at least one cycle. Entries of a
function carry at most the generations raised within two sweep passes.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Item
     - IOTLB
     - Flow table
   * - Shortest reset of one function
     - 4 cycles
     - 4 cycles
   * - Sweep pass under any lookup and command load
     - 1,800 cycles
     - 49,152 cycles
   * - Raises of one function within two passes
     - 901
     - 24,577
   * - Generation width
     - 11 bits
     - 15 bits
   * - Values available to resets
     - 1,022 (range commands may use the other 1,024)
     - 32,767

The IOTLB pass is 256 sets at 7 cycles each, because a scrub that has waited
4 cycles goes ahead of every other lookup-pipeline operation and then waits
at most 2 cycles behind an IOTLB write. The flow-table pass is 2,048 buckets
at 8 cycles each (a read and a clear in two engine slots, one slot in every
4 cycles under full lookup load), with one command of at most 128 cycles
between each 8 buckets.

The table below lists each reset and its effect.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Reset
     - Effect
   * - ``rst_n``
     - Everything, including the captured bus number and all configuration space.
   * - Hot reset
     - A PF FLR, which resets all configuration space to its reset values, the bus number included, in its step 4.
   * - PF FLR
     - Every function is reset by the four steps. Then all PF BAR0 registers, all ring and queue assignments, translation settings, instance map, default actions, ACL rules, flow table, counters and the fault queue are cleared, and the configuration space of the PF (except sticky AER bits) and of every VF returns to its reset values. VF Enable is cleared.
   * - VF FLR
     - The VF is reset by the four steps. Its state is cleared: the rings assigned to it are disabled with head and tail set to 0, its prefetched descriptors are discarded, its MSI-X table, PBA and moderation registers are reset and its moderation windows discarded, both directions of its mailbox are cleared, its IOTLB entries and walk-cache entries are killed by a generation raise, its flow-table entries are retired by a generation raise, and its queued flow commands and flow results are discarded. Its VF configuration registers return to reset values. PF state survives: ring assignment, translation root and levels, instance map entries, default action, ACL rules and counters.
   * - Clearing VF Enable
     - Every VF is reset as by a VF FLR, at the same time. The VFs cease to exist at once, and requests to them are answered as to a function that does not exist.

A VF FLR is started by writing 1 to Initiate Function Level Reset in the VF's
Device Control register, and a PF FLR by the same bit of the PF. The
configuration write completes at once with SC.

Requests during a function reset
--------------------------------

A function is in reset from the start of its reset until the sequencer has
collected the release of every step 4 acknowledge. A PF FLR and a hot reset
put every function in reset, a VF FLR its VF, and clearing VF Enable every
VF. Requests to a function in reset are answered as below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Request to a function in reset
     - Outcome
   * - CfgRd0 / CfgWr0
     - Completion with Configuration Request Retry Status (CRS), without data. The request has no other effect, so a write neither changes a register nor captures the bus number.
   * - Memory read
     - UR completion, logged as unsupported request
   * - Memory write, doorbells included
     - Dropped, logged as unsupported request

The PCI Express Base Specification lets a function that is not yet ready after
a conventional reset or an FLR, and a VF after VF Enable is set, complete
configuration requests with CRS. The root complex then repeats the request or
shows CRS to software, so the host sees the reset end at the first
configuration request to the function that completes with SC. Memory
requests get the answer given to a disabled function, because the function's
memory space is closed until its state has been cleared. A PF FLR and a hot
reset leave Memory Space Enable and the BAR clear, so memory requests to the
PF keep that answer after the reset until the host enables them again.

Clearing VF Enable removes the VFs at once, and a PF FLR or hot reset clears
VF Enable in step 4. From then on requests to a VF get the answer to a
function that does not exist (UR for a configuration request), although the
resets of the VFs still run inside the block. Setting VF Enable while those
resets are still running makes the VFs exist at once. Each VF stays in reset
until its own reset ends, and its requests get the answers above until then.

Every request is judged by its function's state at one instant, so
configuration and memory requests see the start and the end of a reset in the
same cycle. The reference is the cycle in which the request's last beat is
accepted on ``pcie_rx`` (its arrival), and the cycles below are counted from
there.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Requests treated as in reset
   * - Configuration write that starts a VF FLR, a PF FLR or a VF Enable clear, arriving in cycle W
     - From arrival W + 4
   * - ``pcie_hot_reset`` sampled high in cycle H
     - From arrival H - 3
   * - End of the reset
     - Up to arrival E - 1, where E is the first arrival served normally

Requests arriving between W + 1 and W + 3 are served as before the reset, and
their effects on the function's state are cleared by the reset. A request
arriving in cycle E or later is served as by a function out of reset, with
every register at its reset value. The function leaves reset in the second
cycle after the acknowledges of every unit for it are low again, and E is 4
cycles before that cycle, because a request is judged on the state 4 cycles
after its arrival. For a write that clears VF Enable, requests to a VF arriving
from W + 4 get the answer to a function that does not exist.

A reset that starts while its function is already in reset extends that
reset. The function stays in reset until each of its resets has reached the
end that this section gives for it, and leaves reset after the last of them,
so E follows the last end. A PF FLR or hot reset that arrives during a VF
reset starts its step 1 when that reset has ended, so a read that the host
holds delays both, and the PF reset ends within the bound of step 4 after the
last read of every function has completed or timed out. A PF FLR during a VF
FLR keeps the VF in reset until the later of the two ends, and the PF FLR
removes the VF in its step 4.
After VF Enable is cleared, set and cleared again, each VF stays in reset
until the resets of both clears have ended, and it answers as a function in
reset only while VF Enable is set.

PCI Express transactions
========================

TLP formats
-----------

TLPs follow the PCI Express Base Specification, in the forms built and parsed
by cocotbext-pcie's TLP class. The block never sets TD or EP in a TLP that it
issues. Its requests and messages use traffic class 0 with relaxed ordering and
no-snoop clear. A completion carries the traffic class, relaxed ordering and
no-snoop of its request, with ID-based ordering clear, because the block
implements no IDO Completion Enable. Error
messages use the codes of the PCI Express Base Specification (ERR_COR 30h,
ERR_NONFATAL 31h, ERR_FATAL 33h).

Requests received
-----------------

The table below gives the outcome of each received request.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Request
     - Outcome
   * - CfgRd0 / CfgWr0, 1 DW, to an existing function
     - Served by the configuration space, completion with SC. The bus number is captured from every CfgWr0.
   * - CfgRd0 / CfgWr0 to a function in reset
     - Completion with CRS, no other effect (see Resets)
   * - CfgRd0 / CfgWr0 to a function that does not exist
     - UR completion
   * - CfgRd1 / CfgWr1
     - UR completion
   * - MRd32 / MRd64 to BAR0 of an enabled function, 1 or 2 DW within one aligned qword
     - CplD with the register data
   * - MWr32 / MWr64 to BAR0 of an enabled function, 1 or 2 DW within one aligned qword
     - Register write
   * - Memory request to no BAR, to a function with Memory Space Enable clear, to a function in reset, or longer than 2 DW or crossing a qword
     - Read: UR completion. Write: dropped. Both logged as unsupported request.
   * - Memory write with EP set to BAR0 of an enabled function, 1 or 2 DW within one aligned qword
     - Dropped, logged as poisoned TLP received
   * - I/O, atomic, locked and other request types
     - UR completion if non-posted, dropped if posted, logged as unsupported request
   * - Messages
     - Dropped without error
   * - Completion whose tag is free, in quarantine or held by a read that has not left
     - Dropped with its data, logged as unexpected completion
   * - TLP whose payload length differs from its Length field, or a memory write longer than 256 bytes
     - Dropped, logged as malformed TLP

A VF's memory space is enabled by VF MSE in the SR-IOV capability, and the PF's
by Memory Space Enable in its Command register. The function is found from the
address: PF BAR0 hits function 0, and the VF BAR0 aperture hits VF *n* at
``VF_BAR0 + (n - 1) * 8 KB`` for *n* up to NumVFs.

Requests issued
---------------

The block issues memory reads and writes with a 3 DW header below 4 GB and a
4 DW header at or above it, as the PCI Express Base Specification requires.
The requester ID is the bus number captured from configuration writes and the
function index. Tags 0 to 127 are used. Memory writes carry at most 256 bytes
(or the PF's Max_Payload_Size if smaller) and never cross a 4 KB boundary.
Memory reads request at most 512 bytes (or the PF's Max_Read_Request_Size if
smaller) and never cross a 4 KB boundary. Reads for TX frames are split at
naturally aligned 512-byte boundaries. Completions to received requests carry
the completer ID of the addressed function, and error messages (ERR_COR,
ERR_NONFATAL, ERR_FATAL) carry the PF's requester ID. A UR completion to a
configuration request for a function that does not exist carries the
addressed ID for functions 1 to 64 and the PF's ID above 64. A completion
carries the bus number held when egress accepts it, so one accepted after a
hot reset has cleared the configuration space carries bus 0.

The completion buffer holds 32 KB, and a read takes its tag and its lines
of the buffer when the tag is allocated. TX reads use tags 0 to 79 and a
share of 384 lines, descriptor reads tags 80 to 111 and walk reads tags 112
to 127. A TX read of 1 to 8 lines is granted only when a TX tag and that many
lines of the share are free. Its lines return to the share when TX DMA
releases the tag, or at a PF FLR or hot reset, which ends every read. The tag
returns to the pool once its lines are back in the free list, which takes one
cycle for every two lines, so a TX tag whose lines do not wait behind those of
another tag can be granted again at most 8 cycles after its release.

Completions received are accepted split at any 64-byte boundary and in any
order across tags, as the PCI Express Base Specification allows. A read fails
if a completion of it has UR or CA status, carries EP, or does not arrive
before the completion timeout (register ``CPL_TIMEOUT``). The timeout is
counted from the cycle in which the read's header leaves on the TX stream,
so a read that has its tag but has not left never times out. A read that
waits at egress while its function is in reset or without Bus Master Enable
is withdrawn there and never leaves. It ends at its client as a withdrawn
read, which the client tells from a failed one, with no AER report and no
quarantine.

A tag returns to the pool after its last completion. A tag whose read timed
out is held out of the pool for a quarantine of ``CPL_TIMEOUT`` cycles more,
counted from the timeout, and returns only when both the quarantine has ended
and its client has released it. A tag is therefore never granted again
earlier than twice ``CPL_TIMEOUT`` after its read left, for a read that
timed out. Timeouts and quarantine ends are taken by a sweep of the tags, so
each is taken after its period ends, never before, and at most 264 cycles
after it whatever the completion traffic. A timeout is reported by the done
event of the read in the next cycle, and logged in AER under the function of
the read. The tracker reports one error a cycle to AER, and a completion
error goes first, because its header is at hand only in its own cycle. A
timeout that meets a completion error is held, and the held timeouts are
reported one a cycle in the cycles that carry no other error. The output is
never left free two cycles in a row while a timeout is held, so a held
timeout waits only about as long as completion errors and other timeouts keep
the output busy, and a stream of erroneous completions in every cycle holds
it back for as long as the stream lasts. The tag does not return to the pool before its
report is sent. A completion
for a tag in quarantine, for a tag that is not allocated, or for a tag whose
read has not left, is an unexpected completion, and a completion whose first
beat arrives less than 2 cycles after its read's header left is taken as one
of the last kind. Its data is discarded, it is counted in ``CPL_STATUS`` and logged
in AER, and no read is affected. The host must return every completion
within twice ``CPL_TIMEOUT`` of the request, because a completion after the
quarantine can be taken for a newer read of the same tag. A PF FLR or hot
reset keeps every tag in quarantine there, and puts a tag whose read still
expects data into quarantine from the reset. It also drops every timeout
report that is still waiting for AER, because the function that the report
names may no longer exist after the reset.

Ordering
--------

Egress keeps one order of acceptance for all TLPs, and the TX stream carries
them in that order. Each class (posted, non-posted, completion) is held back
only by its own header and data credits. Posted requests therefore pass
non-posted requests and completions that wait for credits. Each source offers
each of its classes on a request port of its own, so requests of one source
in different classes are ordered only by their acceptance. Egress accepts at
most one request per cycle, and only while ``pcie_link_up`` was high in the
cycle before, so one request can still be accepted in the cycle in which
``pcie_link_up`` falls.
Requests accepted up to that cycle still leave, except a read whose function
is in reset or without Bus Master Enable in the cycle of its acceptance, which
is withdrawn in the next cycle.
Egress holds at most 8 accepted requests besides the TLP it is sending, a TLP
has at most 5 beats, and a TLP with data starts only once its whole payload
has reached egress. While ``pcie_tx_ready`` is high the last of them has
therefore left within 45 cycles of the fall of ``pcie_link_up``, or of the
cycle in which the last of their payloads has reached egress if that is
later. Every source but RX DMA hands over its payload with its request. RX
DMA can have writes accepted before their payload is read from the packet
buffer, where forwarding has priority over RX DMA for the read port, so no
fixed bound from the fall holds for its writes.

The block keeps these orders on the link:

* The data writes of an RX frame precede the descriptor writeback that reports
  it, and the writeback precedes the MSI-X message for the ring.
* A register that reflects DMA progress (ring head, fault queue tail) changes
  only after egress has accepted the writes that it reports.
* No TLP with a function's requester ID leaves after the quiesce point of a
  reset of that function.

Configuration space
===================

Register layouts and capability IDs follow the PCI Express Base Specification
and the offsets of the Linux kernel header ``pci_regs.h``. Capability offsets
are fixed as below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Function
     - Offset
     - Structure
   * - PF
     - 00h
     - Type 0 header. Class code 020000h, revision 01h, no INTx.
   * - PF
     - 40h
     - PCI Express capability, version 2, endpoint. FLR capable, Max_Payload_Size supported 256 bytes, link x16 at 16 GT/s.
   * - PF
     - 80h
     - MSI-X, 32 vectors. Table in BAR0 at F0000h, PBA in BAR0 at F8000h.
   * - PF
     - 100h
     - AER, version 2
   * - PF
     - 148h
     - ARI, Next Function Number 0
   * - PF
     - 150h
     - SR-IOV
   * - VF
     - 00h
     - Type 0 header. Vendor ID and Device ID read FFFFh, BARs read 0.
   * - VF
     - 40h
     - PCI Express capability, FLR capable
   * - VF
     - 80h
     - MSI-X, 8 vectors. Table in VF BAR0 at 1000h, PBA at 1800h.
   * - VF
     - 100h
     - ARI, Next Function Number 0

The PF's BAR0 and BAR1 form one 64-bit non-prefetchable memory BAR of 1 MB.
BAR2 to BAR5 read 0. Vendor ID, PF Device ID and VF Device ID are top-level
parameters (defaults ABCDh, 0100h and 0101h), and the subsystem IDs equal
them.

The SR-IOV capability reports InitialVFs and TotalVFs of 64, First VF Offset 1,
VF Stride 1, Supported Page Sizes 1 (4 KB only) and one 64-bit
non-prefetchable VF BAR (VF BAR0 and VF BAR1) of 8 KB per VF. NumVFs accepts 0
to 64, and a larger value is taken as 64. A write of NumVFs while VF Enable is
set is ignored. VF Enable and VF MSE take effect at once. Clearing VF Enable
resets every VF.

Max_Payload_Size and Max_Read_Request_Size of the PF's Device Control apply to
every function. Values above 256 and 512 bytes are taken as 256 and 512.
Each VF has its own Bus Master Enable, MSI-X Enable and Function Mask. A
function with Bus Master Enable clear issues no request, and its frames are
dropped under the reason VF disabled.
The table below gives, for a configuration write arriving in cycle W that
clears Bus Master Enable or VF Enable, the first cycle from which each unit
presents no new request of the function to egress.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Unit
     - Requests
     - None from
   * - Translation unit
     - Walk starts
     - W + 10
   * - Interrupt unit
     - MSI-X messages, and fault records when the PF is written
     - W + 11
   * - Translation unit
     - Invalidation completion records, when the PF is written
     - W + 11
   * - Queue manager
     - Tag requests of descriptor reads
     - W + 11
   * - Queue manager
     - Descriptor reads and writebacks
     - W + 12
   * - Translation unit
     - Tag requests of further walk levels
     - W + 12
   * - TX DMA
     - Tag requests of buffer reads
     - W + 12
   * - RX DMA
     - Writes queued
     - W + 13

A write presented before its cycle still leaves. A read does not. From cycle
W + 10 egress passes no read of the function to its framer, whichever unit
presents it. It withdraws such a read, returns any credit that the read was
charged, and the read ends as given in section Requests issued. A walk
whose next level is refused, or whose read is withdrawn, ends with the fault
of reason 5 (VF disabled). A
descriptor read that the queue manager refuses, or whose read is withdrawn,
stops its ring as a failed read does, with no fault record, and a refused
writeback fails as a failed writeback does. MSI-X events of the function are
held as under Function Mask (section Interrupts), and a PF fault record is
dropped and counted (section Fault queue).

AER logs malformed TLPs, unsupported requests, poisoned TLPs received,
unexpected completions and completion timeouts in the PF's
AER registers with the header of the TLP, and sends the error message that the
severity registers select, subject to the reporting enables of Device Control
and the Command register's SERR# Enable. An unsupported request that is
non-posted and an unexpected completion are advisory non-fatal errors when
their severity is non-fatal. They are then signalled with ERR_COR, only when
Correctable Error Reporting Enable is set and the Advisory Non-Fatal Error
Mask, which is set at reset, is clear.

A poisoned TLP received is a memory write or configuration request with EP
set that is not an unsupported request, or a completion with EP set to a read
of any function. Unsupported Request takes precedence, so a request with EP
set that is unsupported (no BAR, a closed function or one in reset, a bad
size, or a function that does not exist) is logged and signalled only as an
unsupported request. It still sets Detected Parity Error of the function
named below. A poisoned
completion is logged with its header as received, whose Requester ID names the
function of the read, and is signalled like a poisoned request. Each error
also sets the Device Status and Status bits of one function. This is the
addressed function for a request (the PF for a memory request that hits no
BAR), the function of the read for an error of a completion to a read or a
timeout, and the PF otherwise. The tracker reports an error of a completion
with the completion's header in the cycle after its first beat, so a run of
poisoned completions loses no report. A poisoned, UR or CA completion to a
read of a function in reset is discarded with no log, status bit or message,
as step 3 of a function reset requires. The first unmasked error fills the
Header Log, and later ones set only status bits until software clears the
status bit that the First Error Pointer names.

The Status register (06h) of every function has the error bits below. Each is
cleared by writing 1 to it, and a bit set in the same cycle as that write
stays set. They return to 0 with the function's other configuration registers
(see Resets). Capabilities List (bit 4) reads 1, and the other bits read 0.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Bit
     - Name
     - Set when
   * - 15
     - Detected Parity Error
     - The function receives a poisoned TLP, whatever the AER mask
   * - 14
     - Signaled System Error
     - An error of the function is signalled with ERR_NONFATAL or ERR_FATAL while the PF's SERR# Enable is set
   * - 13
     - Received Master Abort
     - A completion with UR status, or a reserved status, ends a read of the function
   * - 12
     - Received Target Abort
     - A completion with CA status ends a read of the function
   * - 8
     - Master Data Parity Error
     - A completion with EP set reaches a read of the function while the PF's Parity Error Response is set

Parity Error Response (Command bit 6) is read-write in the PF and is cleared
with the PF's other registers. The block sends no poisoned request, so only a
poisoned completion sets Master Data Parity Error. Signaled Target Abort (bit
11) reads 0 because the block sends no completion with CA status. The SR-IOV
error handling of the PCI Express Base Specification gives every VF its own
Master Data Parity Error, Signaled Target Abort, Received Target Abort,
Received Master Abort, Signaled System Error and Detected Parity Error, and
makes SERR# Enable and Parity Error Response reserved in a VF's Command
register, where they read 0. The VFs therefore have the same Status bits as
the PF, and use the PF's SERR# Enable and Parity Error Response.

BAR map
=======

PF BAR0
-------

PF BAR0 is 1 MB. Its regions are listed below. Registers are 64 bits wide and
accessed with 1 DW or 2 DW requests inside one aligned qword. Reserved
locations read 0 and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Offset
     - Size
     - Contents
   * - 00000h
     - 32 KB
     - Global registers
   * - 08000h
     - 8,320 B
     - PF side of the mailboxes, 128 bytes per VF at ``08000h + n * 128`` (n = 1 to 64)
   * - 10000h
     - 2 KB
     - Translation settings, 16 bytes per function at ``10000h + f * 16``
   * - 18000h
     - 64 B
     - Invalidation command queue
   * - 20000h
     - 8 KB
     - Queue pair registers of every pair *q* at ``20000h + q * 64``
   * - 24000h
     - 1 KB
     - Queue assignment, 8 bytes per pair at ``24000h + q * 8``
   * - 26000h
     - 64 B
     - Queue manager settings
   * - 30000h
     - 64 B
     - Fault queue
   * - 31000h
     - 256 B
     - MSI-X moderation of the PF's vectors, 8 bytes per vector at ``31000h + v * 8``
   * - 40000h
     - 4 KB
     - Flow command window and flow table status
   * - 50000h
     - 64 KB
     - Instance map, 8 bytes per entry at ``50000h + (port * 4096 + vlan) * 8``
   * - 60000h
     - 1 KB
     - Default action per function at ``60000h + f * 8``
   * - 70000h
     - 256 B
     - ACL rule staging and commit
   * - 80000h
     - 256 B
     - Counter snapshot
   * - 90000h
     - 64 B
     - Completion tracker
   * - 94000h
     - 1 KB
     - RX DMA settings per function at ``94000h + f * 8``
   * - 98000h
     - 1 KB
     - TX DMA settings per function at ``98000h + f * 8``
   * - A0000h / A8000h
     - 2 KB each
     - Port 0 and port 1 settings
   * - F0000h
     - 512 B
     - PF MSI-X table, 32 entries
   * - F8000h
     - 8 B
     - PF MSI-X PBA

VF BAR0
-------

Each VF has 8 KB. The first 4 KB page holds its registers and doorbells. The
second page holds only its MSI-X table and PBA, so that a host can trap the
MSI-X page while it maps the doorbell page into a guest. The table below lists
the VF page.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Offset
     - Size
     - Contents
   * - 0000h
     - 256 B
     - VF global registers
   * - 0100h
     - 128 B
     - VF side of the mailbox
   * - 0200h
     - 128 B
     - Flow command window of the VF
   * - 0400h
     - 512 B
     - Queue pair registers of the VF's local queues 0 to 7, at ``0400h + l * 64``
   * - 0800h
     - 64 B
     - MSI-X moderation of the VF's vectors 0 to 7, at ``0800h + v * 8``
   * - 1000h
     - 128 B
     - MSI-X table, 8 entries
   * - 1800h
     - 8 B
     - MSI-X PBA

Registers
=========

Each table below gives offset, name, access and reset value. RW registers read
back what was written. RO registers ignore writes. W1C bits are cleared by
writing 1. Fields not listed are reserved. Reserved bits of a register read an
undefined value, and software writes them as 0.

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 000h
     - ``HEP_ID``
     - RO
     - 48455001h
     - Block identifier and version
   * - 008h
     - ``HEP_BUILD``
     - RO
     - see fields
     - Bit 0 ACL present, bit 1 1 GB pages present, bits 15:8 number of VFs (64), bits 23:16 number of queue pairs (128)
   * - 010h
     - ``SCRATCH``
     - RW
     - 0
     - 64-bit scratch register
   * - 020h
     - ``MBX_PENDING``
     - RO
     - 0
     - Bit *n* - 1 is the VF_TO_PF pending bit of VF *n*

The VF global register ``VF_ID`` at VF BAR0 offset 000h (RO) holds the
function index in bits 6:0. The PF tells a VF which local queues it has
through the mailbox.

Mailbox
-------

Each VF has a mailbox of two 32-byte messages, one in each direction. The PF
reaches it at ``08000h + n * 128`` and the VF at VF BAR0 0100h, with the same
layout.

.. list-table::
   :header-rows: 1
   :widths: 12 18 22 48

   * - Offset
     - Name
     - Access
     - Fields
   * - 00h-18h
     - ``PF_MSG[0..3]``
     - RW by PF, RO by VF
     - Message from PF to VF
   * - 20h-38h
     - ``VF_MSG[0..3]``
     - RO by PF, RW by VF
     - Message from VF to PF
   * - 40h
     - ``MBX_CTRL``
     - see fields
     - Bit 0 PF_TO_VF pending, set by a PF write of 1 and cleared by a VF write of 1. Bit 1 VF_TO_PF pending, set by a VF write of 1 and cleared by a PF write of 1. Writes of 0 have no effect.

When PF_TO_VF pending is set, the VF's MSI-X vector 0 is raised. When VF_TO_PF
pending is set, the PF's MSI-X vector 1 is raised. A VF FLR clears both
messages and both bits of that VF.

Translation settings
--------------------

The translation registers of each function are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 16 8 8 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - f*16 + 0h
     - ``XL_ROOT``
     - RW
     - 0
     - Bits 51:12 physical address of the function's top-level table
   * - f*16 + 8h
     - ``XL_CTRL``
     - RW
     - 0
     - Bits 1:0 number of levels (1 to 3, and 0 acts as translation disabled), bit 8 translation enable
   * - 8h
     - ``XL_WALKER_CAP``
     - RW
     - 16
     - Bits 4:0 table walkers that one function may use at once. A value above 16 is stored as 16, and 0 is stored as 1.

The entries of function 0 are otherwise reserved, because PF DMA is not
translated. Their second word holds ``XL_WALKER_CAP``, which applies to every
function alike.

Software must issue a whole-function invalidation after it changes
``XL_ROOT`` or ``XL_CTRL`` of a function with translations in use.

Invalidation command queue
--------------------------

A command is built in the first three registers and queued by the write of
``INV_RECORD``. The queue holds 8 commands.

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 00h
     - ``INV_CMD``
     - RW
     - Bits 6:0 function (1 to 64), bits 9:8 scope (0 one 4 KB page, 1 range, 2 or 3 whole function), bits 63:32 cookie
   * - 08h
     - ``INV_ADDR``
     - RW
     - IOVA of the page, or start of the range, 4 KB aligned
   * - 10h
     - ``INV_LEN``
     - RW
     - Length of the range in bytes, a multiple of 4 KB (range scope only)
   * - 18h
     - ``INV_RECORD``
     - RW
     - Physical address of the completion record, 8-byte aligned. Writing it queues the command.
   * - 20h
     - ``INV_STATUS``
     - RO
     - Bits 3:0 free command slots, bits 47:32 commands discarded because the queue was full

A command that names function 0 or a function above 64 invalidates nothing and
completes at once. When a command completes, the block writes an 8-byte
completion record to
``INV_RECORD``: bytes 0 to 3 hold the cookie and bytes 4 to 7 hold 1. Records
are written in the order in which commands complete, which may differ from
the order in which they were queued. A command written while the queue is full
is discarded and counted, because a posted write cannot be refused.

Queue pairs
-----------

A queue pair has one RX ring and one TX ring. Its registers are reached by the
PF at ``20000h + q * 64`` for every pair *q*, and by the owning VF at
``0400h + l * 64`` of its page for its local queue *l*. Both views reach the
same registers. A VF access to a local queue that is not assigned to it reads
0 and is ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 8 58

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 00h
     - ``RX_BASE``
     - RW
     - 0
     - IOVA of the RX ring, 128-byte aligned (bits 6:0 ignored)
   * - 08h
     - ``RX_CTRL``
     - RW
     - 0
     - Bits 3:0 log2 of the ring size (3 to 12, a smaller value is stored as 3 and a larger one as 12), bit 8 enable, bits 20:16 MSI-X vector, bit 24 interrupt enable, bit 30 busy (RO), bit 31 error (RO)
   * - 10h
     - ``RX_HEAD``
     - RO
     - 0
     - Bits 11:0 index of the next descriptor to be written back
   * - 18h
     - ``RX_TAIL``
     - RW
     - 0
     - Bits 11:0 index one past the last posted descriptor (doorbell)
   * - 20h-38h
     - ``TX_BASE``, ``TX_CTRL``, ``TX_HEAD``, ``TX_TAIL``
     - as RX
     - 0
     - The same for the TX ring

The ring holds 2^size descriptors of 16 bytes. Software posts descriptors by
writing them to memory and then writing ``TAIL``. A ring is full when
``TAIL + 1 = HEAD`` modulo its size. Setting enable clears ``HEAD``,
``TAIL`` and the error bit. While enable is clear, ``TAIL`` writes are
ignored. Clearing enable stops descriptor fetch and hand-out at once.
Descriptors already handed out are finished and written back. Busy is set
while a handed-out descriptor of the ring is neither written back nor
released, wherever it is in RX DMA or TX DMA, or while a descriptor read of
the ring is outstanding, and is clear otherwise. Descriptors that were
fetched and not handed out do not hold busy. Software must wait for busy to
clear before it reuses the ring memory or sets enable again. A write that
sets enable while busy is set is ignored. Changes of base and size are taken
only while the ring is disabled.

A descriptor read that fails stops the ring. The error bit is set, no further
descriptor read of the ring is started and no descriptor is handed out, and an
interrupt is raised on the ring's vector if interrupts are enabled. Reads of
the ring that hold no tag when the error is set are dropped. One that holds its
tag still leaves, its descriptors are discarded, and busy stays set until it
completes.

A descriptor writeback whose translation fails stops the ring in the same
way, and no further writeback of the ring is sent. ``HEAD`` stays at the
first descriptor of the failed writeback. The ring's other handed-out
descriptors are still finished, and each is released without a writeback once
it is done. Its RX frame, if it has status 0, is then counted under the
reason of the failed writeback. Once busy has cleared, disabling the ring and
setting enable start it afresh.

Queue assignment and queue manager settings
-------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 16 18 8 8 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 24000h + q*8
     - ``QMAP``
     - RW
     - 0
     - Bits 6:0 owning function, bits 10:8 local queue index, bit 16 valid
   * - 26000h
     - ``QM_WB_TIMER``
     - RW
     - 256
     - Bits 15:0 writeback coalescing time in cycles
   * - 26008h
     - ``QM_IDLE_TIMER``
     - RW
     - 4096
     - Bits 19:0 cycles without a hand-out after which a ring returns its borrowed descriptor slots

A ``QMAP`` write is applied only while both rings of the pair are disabled, and
is ignored otherwise. Two pairs must not map to the same local queue of one
function. A pair with valid clear belongs to no function and is not served.

Descriptor prefetch
-------------------

Posted descriptors are read ahead of use into a store of 4,096 descriptor
slots, held in chunks of 8. Every ring always holds one chunk and borrows
further chunks from a shared set. A descriptor counts against its ring from
the read that fetches it until its writeback has been sent. Whenever a ring is
enabled, has posted descriptors not yet read and is under its limit, a read of
up to 8 descriptors is issued, never past the end of an aligned group of 8 or
past ``TAIL``. A ring that hands out nothing for
``QM_IDLE_TIMER`` cycles returns the borrowed chunks that lie beyond its
hand-out point, and borrows again only after its next hand-out.

The limits are listed below.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Limit
     - Value
   * - Descriptor slots in the store
     - 4,096
   * - Chunks borrowed by all rings together
     - 256
   * - Descriptors per ring, prefetched or not yet written back
     - 256
   * - Descriptor reads in flight per ring
     - 16
   * - Descriptor reads in flight per function held low after a late read or its reset
     - 2

The per-ring limit is set by one ring at 100 GbE line rate for 256-byte
frames, 45.3 Mpps or one descriptor every 9.9 cycles, at 1 µs host read
latency. A descriptor is held for about 1.3 µs from its read until it arrives,
then for about 1.1 µs until the translation prefetch of its buffer has
finished, because a walk that misses needs a host read, and for about 0.2 µs
from hand-out until its writeback is sent. These 2.6 µs hold about 118
descriptors. Chunks are taken and freed 8 descriptors at a time, which adds up
to 16 more, so a limit of 128 is short and the limit is the next power of two.
With 16 reads of 8 in flight a ring is supplied 128 descriptors per 1.3 µs
round trip, against the 59 that line rate uses.

The 32 descriptor reads in flight, with their tags and the descriptor share
of the completion buffer, are shared by every function, so a function whose
reads are late is held low. A read counts against its function from the fetch
decision until its descriptors are in the store and the read is retired in
ring order. The reads of one ring take their tags, and are sent, in the order
the ring fetched them. A function held low starts no read while it holds 2 or more. It is
held low from reset, PF reset and the start of its quiesce, and whenever one
of its reads is still waiting for its done event 2,048 cycles after its tag
grant. A done event that arrives before its read is late releases the
function, which then has only the per-ring limit. The age of a read is kept in
steps of 32 cycles, so a read can be taken as late from 2,017 cycles after
its grant. A fetch that would pass the limit is refused at the ring stage, and
the ring is passed over by fetches until the next 32-cycle mark.

A VF whose descriptor reads take 10 µs would otherwise hold up to 16 reads
per ring for that long, and two such VFs all 32, so every other function's
rings run dry. Held low, four such VFs hold 8 reads and leave 24 to the
others. A function whose reads return within about 1 µs is released by its
first read and keeps the full rate of its rings. The threshold of 2,048 cycles
(4.6 µs) is well above the 1 µs read latency of the design point, so a working
function is held low only by a read that is slow itself, and is released again
by its next read that returns in time. Functions whose reads return in time
are not limited below the per-ring limit, because their reads are short-lived
and a split of the 32 reads between them would slow a function whose reads
wait for room in the translation prefetch queue.

The buffers of VF rings are looked up in the translation unit without a pin,
so that a walk that misses starts before the buffer is used. An RX buffer is
looked up when its descriptor arrives in the store, and a TX buffer when its
descriptor is handed to TX DMA. Every page that the buffer spans is looked up
in page order, the buffer counting from its address over its length (buffer
length for RX, frame length for TX) up to 9,728 bytes, which is at most four
pages. The reads of one ring enter the store in the order they were issued,
and buffers are looked up in ring order. Lookups wait in a queue of 16
buffers and use the translation port when no pinned lookup of the queue
manager is waiting. A line of RX descriptors is moved into the store only
when the queue has room for its buffers, and a TX descriptor that finds the
queue full is handed out without a lookup. PF rings hold physical addresses
and are not looked up.

Descriptors
-----------

Descriptors are 16 bytes, little endian. Software writes the first 10 bytes
and the block writes the whole descriptor back.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Bytes
     - Field
     - Meaning
   * - 0-7
     - Buffer address
     - IOVA of the buffer (physical address for PF rings). Unchanged in the writeback.
   * - 8-9
     - Length
     - Posted: buffer length (RX) or frame length (TX). Writeback: frame length written (RX) or sent (TX).
   * - 10
     - Status
     - Writeback only: 0 ok, 1 buffer too small, 2 translation fault, 3 read error, 4 bad length
   * - 11
     - Flags
     - Writeback only: bit 0 done
   * - 12-15
     - Reserved
     - Written as 0

Each RX frame uses one descriptor. A frame longer than the buffer is dropped
under the reason no descriptor, and its descriptor is written back with length
0 and status 1. An RX frame dropped by a translation fault is written back
with length 0 and status 2. A TX descriptor with a length of 0 or above 9,728
gets status 4 and nothing is sent. A TX frame whose read fails gets status 3.

Descriptors are written back in ring order, up to 8 per write TLP, within an
aligned group of 8, when 8 are done or ``QM_WB_TIMER`` cycles have passed
since the oldest unwritten completion. Then ``HEAD`` advances, and the
interrupt is raised if enabled.

TX frames
---------

TX DMA sends each TX frame on the port set in its function's ``TX_PORT``,
taken when the descriptor reaches TX DMA. Each port has its own intake queue of
8 descriptors and its own TX frame buffer of 32 KB. A frame is read from host
memory into its port's frame buffer and is sent on MAC TX only once it is whole
there. The frame buffer, not the completion buffer, therefore holds a frame
while it waits for its port, so a frame held back by its MAC holds no read
tag, no completion-buffer line and no pin.

The table below lists the TX resources and who holds them.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Resource
     - Size
     - Held
   * - Frame contexts
     - 64, shared
     - By a frame from admission until every read of it has moved into its chunks or failed
   * - Frame-buffer chunks (256 bytes)
     - 128 per port
     - By a frame from admission until the chunk has been read out to MAC TX, or the frame is dropped
   * - Read tags and completion-buffer lines (64 bytes)
     - 80 tags, 384 lines, shared
     - By one read from its tag allocation until its data have moved into the frame buffer
   * - Pins
     - 128 pin slots, shared
     - By a frame for one page, as described under translation

Admission
^^^^^^^^^

A frame spans the 64-byte lines from its buffer address rounded down to 64 to
its last byte, at most 153 lines for a frame of 9,728 bytes, and takes one
chunk for each 4 lines of its span, rounded up (36 or 37 chunks for 9,216
bytes, by alignment). A descriptor at the head of its port's queue is admitted when
a context is free, within the port's allowance below, and when its port's
frame buffer has free chunks for the whole span. The frame takes its chunks at
admission, and only once it holds all of them does it take pins and issue
reads. A frame never waits for buffer space while it holds a pin, so an
invalidation is never held up by a port that its MAC holds off. A frame that
waits for chunks or a context keeps its place at the head, so later frames of
that port do not pass it, and the two ports take turns for admission.

While the first waiting frame of a ring in a port's buffer is not whole, the
ring's frames behind it may hold at most 48 chunks (12 KB), and two frames
behind it are always allowed. A frame that waits for a slow completion or a
completion timeout therefore never fills the buffer. For 1,500-byte frames the
other rings of the port keep at least 74 chunks, more than the 60 or so that
their line rate needs at 1 µs read latency. A ring alone whose first frame is
not whole still has 13.5 KB in flight with 1,500-byte frames, which covers
its line rate at that latency, and the two frames let it keep three
9,216-byte frames in flight, as its line rate needs. A ring whose first frame
is whole has no cap, so one ring alone can use the whole buffer.

A head whose ring is at its cap moves to the port's parking queue of 16
descriptors, and so does every later descriptor of a ring that has a
descriptor parked, so ring order is kept and the port queue goes on. The
parked head is admitted ahead of the port queue's head once its ring is below
the cap, and while it waits there for chunks the port queue's head waits
too. After a parked head is admitted, a port queue head of the same ring
waits one cycle, while the admitted frame enters its ring's count. A head
that finds the parking queue full waits at the head of the port queue. A new head of either queue waits one cycle before it can be
admitted, while its ring's count is read.

While the other port has a descriptor waiting at the head of its queue for a
context, a port may hold at most 32 of the 64 contexts. A port alone may use
all of them. A port whose head waits only for chunks of its own frame buffer
does not count as waiting, because it is bounded by its MAC and not by the
shared resources, so a port held off by its MAC does not limit the other port.
A frame holds its context only until its reads have moved, so frames that
wait in a held-off port's buffer hold no context.

Reads
^^^^^

Reads of a frame are split at naturally aligned blocks of Max_Read_Request_Size
and issue in frame order. Each read takes its tag and its 1 to 8 lines of the
completion buffer's TX share together, at tag allocation. When the completion
tracker reports that all completions of a read have arrived, its lines are
read out of the completion buffer one per cycle and written into the frame's
chunks, and its tag and lines are released as soon as the last line has been
read. The reads of both ports share the completion buffer's read port and move
in the order their done events arrive. A read that fails (UR, CA, poisoned
data or timeout) is released without being read. A pin is released after the
last completion of the last read under its page has arrived or timed out, as
for every read transfer.

A buffer that crosses a 4 KB boundary takes at least one read on each side of
it. A read holds its tag from one grant to the next for about 505 cycles at
read latencies of 450 to 490 cycles, about 475 cycles from the request to the
last completion and about 30 more until the tag is back in the pool. The 80
tags of the TX share therefore carry about 71 million reads per second. A
256-byte frame at a random buffer offset takes 1.5 reads on average, and host
TX of such frames holds the line rate of 45.29 Mpps
(``make test TESTS=top/tx_offset_rate``). Frames whose buffers all cross a
page take 2 reads each, and the tags limit them to about 35.5 Mpps, below
their line rate (``make test TESTS=top/tx_page_cross_rate_4``).

Frame buffer
^^^^^^^^^^^^

Line *n* of a frame's span is held in line *n* mod 4 of the frame's chunk
*n* div 4, in the byte positions it has in host memory, so the data of a read
move without a shift and reads of one frame may move in any order. The buffer
of each port is built from two banks of one-port RAM, one for even and one for
odd lines (256 lines of 64 bytes each). In every cycle the port's MAC side reads
one line and the move writes one line. When both need the same bank the read
goes first and the write waits one cycle in a queue of 4 lines. The reads of a
frame alternate between the banks, so within a frame a write waits at most
one cycle and the buffer sustains one line written and one line read per
cycle. Where one frame ends on an even line and the next starts, two reads of
the even bank follow each other, and a run of one-line frames reads the even
bank in every cycle. A write can then wait longer, and while the queue of 4
lines is full the moves of both ports wait for it.

Free chunks of a port are kept on a free list in the order they return. A
chunk is either on the free list or owned by exactly one frame, and the free
count plus the chunks owned equals 128 at all times.

Sending
^^^^^^^

A frame is ready to send once every read of it has moved into its chunks.
Frames of one ring leave their port in ring order, so a ready frame is sent
only after every earlier frame of its ring on that port has started. Among the
ready frames that are first of their ring, the port takes the next in round
robin over its frame records. Frames of different rings therefore pass each
other, and a frame that waits for a slow completion or a completion timeout
holds back the later frames of its own ring. The ring cap of admission keeps
those later frames from filling the port's frame buffer, so the other rings of
the port keep sending until the completion or the timeout. The other rings of
the waiting ring's own function stop once 11 of its descriptors are parked,
because the queue manager then holds the function (see Descriptor flow).

A frame is read from its chunks at one line per cycle, the offset of its buffer
address is removed, and its beats enter a queue of 32 beats for its port. The
port sees the first beat once 8 beats, or the whole frame, are in the queue.
Because the buffer gives the port's reads a line every cycle, every later
beat of the frame is ready in consecutive cycles, and MAC TX sees no idle beat
inside a host frame. A chunk returns to the free list when its last line has
been read.

Errors and resets
^^^^^^^^^^^^^^^^^

A frame whose read fails, or whose translation faults, issues no further read,
waits for its reads in flight, and then takes its turn in ring order like a
ready frame. It is not sent. Its chunks return to the free list one per cycle,
its descriptor completes with status 3 (read error) or 2 (translation fault),
and it is counted as TX error. A descriptor whose function is disabled, in
reset or without Bus Master Enable when it reaches the head of its queue
completes with status 2 and sends nothing, and one with a bad length
completes with status 4.

A frame in a context whose function loses Bus Master Enable without a reset
issues no further tag request or read and waits for its reads in flight. It
is then handled as a failed frame with status 2, even if Bus Master Enable is
set again before its turn. A frame whose reads have all moved is sent.

When a function starts to quiesce, TX DMA releases what it holds of the
function without waiting for its port:

* A descriptor of the function leaves its port queue or parking queue from
  any entry, or the intake stage in front of the queues once it waits there,
  and completes with status 2. It does not wait behind another function's
  descriptor at the head.
* A frame in a context issues no further read and waits for its reads in
  flight.
* A frame whose reads have all moved or failed is dropped as soon as it is
  the first waiting frame of its ring on the port, whether or not the port
  sends. A scan visits the port's frame records one per cycle to find such
  frames, and after each drop it takes the next frame of the same ring. The
  chunks of a dropped frame return to the free list one per cycle, in cycles
  in which the sender returns none, and its descriptor completes with status
  2 (or the status of its failure) and is not counted.

Frames of other functions keep their order within their rings and their data.
The queue manager sends no descriptor writeback of a function in quiesce, so
none of these outcomes leads to a TLP after the quiesce point.

Frames that the port has begun to read out of its buffer are sent to their
end and counted as sent. They are the frames with beats in the port's queue of
32 beats, so with small frames there can be several. Their outcomes are
reported as soon as their function starts to quiesce, if not before, so the
quiesce does not wait for them. Once MAC TX takes beats they leave within the
32 beats of the queue and one frame at line rate, 351 cycles for 9,728 bytes.
While the MAC holds off, or forwarded frames go ahead of them, they stay in
the port and keep their chunks until the port takes host frames again, after
the end of the function's reset if need be. They are not dropped, because
their first beats may already be in the port's beat queue or on MAC TX, and
MAC TX has no abort.

The function is quiesced for TX DMA when no frame of it is held in a context
or waits in a frame buffer and no descriptor of it waits at the intake. A
descriptor that the queue manager handed out before the quiesce can still
reach the intake after the acknowledge. It is refused there with status 2 and
is not counted. After
the function's last read has completed or timed out, this takes one scan pass
of 128 cycles and at most 5 cycles for each dropped frame and 1 for each of
its chunks, under 1,000 cycles, whatever the port does. A frame of a quiescing
function that waits in its ring behind a frame of another function is dropped
only once that frame has started. This happens only when ``QMAP`` gives a
queue pair to another function while its TX ring still has frames in TX DMA,
and software should change ``QMAP`` only after busy has cleared.

Descriptor flow
^^^^^^^^^^^^^^^

The queue manager hands out the TX descriptors of a port's rings in round
robin. TX DMA raises ``dmatx_qmgr_func_hold`` for every function whose port
queue holds 3 or more descriptors, and for every function with a descriptor in
a parking queue that holds 11 or more, and the queue manager hands out no TX
descriptor of a held function, so the descriptor stream that both ports share
never waits on a held-off port. A held ring keeps its place in the round robin
and is served again, from the descriptor it would have handed out, once the
hold drops. At most 5 descriptors of a function reach TX DMA after its hold is
raised (4 that the queue manager can have on the way and 1 chosen before the
hold is seen), so a port queue never overflows from its own functions.

Every TX ring of a function sends on the function's ``TX_PORT``, so a
function's hold is that of the port its ``TX_PORT`` names and follows a change
of the register at once. The hold drops once fewer than 3 descriptors remain in
that port's queue, which depends only on the port's own frames, so a held-off
port never holds a function of the other port. Descriptors handed out before a
``TX_PORT`` change are sent on the new port. Up to 5 of them can then reach the
new port's queue after it is held, and if that queue is full the descriptor
stream of both ports waits until the new port has admitted frames. To avoid
this, software should change ``TX_PORT`` only while the function has no TX
descriptor outstanding.

Fault queue
-----------

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 8 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 00h
     - ``FQ_BASE``
     - RW
     - 0
     - Physical address of the queue, 4 KB aligned
   * - 08h
     - ``FQ_CTRL``
     - RW
     - 0
     - Bits 3:0 log2 of the number of records (4 to 12), bit 8 enable
   * - 10h
     - ``FQ_HEAD``
     - RW
     - 0
     - Bits 11:0 index of the next record software will read
   * - 18h
     - ``FQ_TAIL``
     - RO
     - 0
     - Bits 11:0 index of the next record the block will write
   * - 20h
     - ``FQ_STATUS``
     - see fields
     - 0
     - Bit 0 overflow (W1C), bits 63:32 records dropped (RO)

Fault records are written only for translations that a transfer is about to
use, never for prefetches, and never for a lookup that a reset of its own
function refuses. A failed translation of a descriptor writeback
stops the ring as a failed descriptor read does. A fault record is 16 bytes:
bytes 0 to 7 hold the IOVA that the transfer presented, byte 8 the
function, byte 9 the reason (1 not present, 2 permission, 3 out of range, 4
table read error or poisoned completion, 5 VF disabled), byte 10 the access
(0 read, 1 write), byte 11 is 1, and bytes 12 to 15 are 0. The queue is full
when ``FQ_TAIL + 1 = FQ_HEAD`` modulo its size. A record that finds the queue
full or disabled, or the PF's Bus Master Enable clear, is dropped and
counted, and overflow is set. So is a record that has not been presented to
egress when the PF's Bus Master Enable clears. After a record
is written, ``FQ_TAIL`` advances and the PF's MSI-X vector 0 is raised.

Translation
===========

Page tables
-----------

Each VF has a root pointer and 1 to 3 levels of tables. A table is 4 KB and
holds 512 entries of 8 bytes. The levels are named by what an entry maps:
a level-3 entry maps 1 GB, a level-2 entry 2 MB and a level-1 entry 4 KB. A
walk with *L* levels starts at level *L* and covers IOVAs below
2^(12 + 9L). A higher IOVA is an out-of-range fault. The index at level *k* is
IOVA bits ``(12 + 9k - 1) : (12 + 9(k - 1))``.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 0
     - Present
     - 0 makes the entry a not-present fault
   * - 1
     - Read
     - Reads allowed
   * - 2
     - Write
     - Writes allowed
   * - 3
     - Leaf
     - At level 3 or 2, the entry maps a 1 GB or 2 MB page. At level 1 the entry is always a leaf.
   * - 51:12
     - Address
     - Physical address of the next table, or of the page (low bits of a large page's address are ignored)
   * - others
     - Reserved
     - Ignored

Permissions are checked only on the leaf entry. In the lite build a level-3
leaf is a not-present fault.

Faults
------

A translation for a transfer ends with one of the results below. A fault drops
the frame (RX) or fails the descriptor (TX and descriptor rings), counts the
drop on the function's row, and writes a fault record. A fault of a
descriptor writeback counts each RX frame of status 0 in the writeback, and
each one that its ring releases without a writeback afterwards, under the
fault's reason. It counts nothing for TX descriptors, which TX DMA has already
counted.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Fault
     - Cause
   * - Not present
     - An entry on the walk has Present clear, or a 1 GB leaf in the lite build
   * - Permission
     - The leaf lacks the permission of the access
   * - Out of range
     - The IOVA is at or above 2^(12 + 9L)
   * - Table read error
     - A walk read failed with UR, CA, poison or timeout
   * - VF disabled
     - ``XL_CTRL`` enable is clear, or the function is disabled, in reset or without Bus Master Enable

VF disabled comes before the other faults. A lookup answered while its
function is in one of those states gets it, whatever fault its walk ended
with.

The IOTLB caches leaves by function and page, including 2 MB and 1 GB pages,
and a walk cache keeps non-leaf entries and large leaves. Host page tables may
therefore be cached until an invalidation completes. Faults are not cached.

A lookup without a pin is a prefetch. It gets no response, and a prefetch that
misses starts a walk so that a later pinning lookup of the page hits. The
translation unit runs 16 walks at once, and a miss of a page whose walk is
already running joins that walk. A prefetch that finds every walker busy and
no running walk of its page waits in a queue of 16 prefetches. Prefetches are
queued because the buffers of a cold RX ring and the pages of a TX burst are
prefetched faster than 16 walks finish. A dropped prefetch leaves its walk to
the pinning lookup, when the buffer is already needed. Queued prefetches
take free walkers in the order they arrived, and only while no pinning lookup
waits for a walker. A new prefetch that misses likewise starts a walk only
while no pinning lookup waits, and otherwise joins the queue. A queued
prefetch whose page has a running walk when it reaches the head of the queue
joins that walk. A prefetch that finds the queue full is dropped, and its
requester is not told. The translation port never waits for room in the
queue.

A function holds at most ``XL_WALKER_CAP`` of the 16 walkers at once. A
function whose host is slow to answer its table reads, as when a VF's reads
take 10 µs, would otherwise take every walker while its reads wait, and the
lookups of every other function would wait with it. The reset value of 16
limits no function. A lower cap also limits a function with a fast host, since
one VF at 256-byte line rate (45.3 Mpps) with 5% of its lookups missing and
table reads of 1 µs needs 2.26 walkers on average. Software that runs many
functions should therefore lower the cap. With twelve active VFs the
recommended value is 2, so that four functions at the cap hold at most 8
walkers and leave the other 8 to the rest.

A walker counts against its function from the start of its walk until the
cycle after it is free again. A function that holds more walkers than a newly
lowered cap keeps them until their walks end. A pinning lookup of a function at
its cap waits for one of the function's walks to end, and does not hold back
the prefetches of other functions. A prefetch of a function at its cap is
dropped, when it misses and when it reaches the head of the queue, so that it
never holds the prefetches of other functions behind it. At a cap of 16 no
function is at its cap, and prefetches queue as described above.

The start of a function's quiesce or reset discards the queued prefetches of
that function, from the cycle in which the translation unit sees the request,
and the queued prefetches of other functions stay in the queue. A prefetch of
a function that is disabled or in quiesce or reset is discarded when it
reaches the head of the queue. A function reset does not wait for queued
prefetches. A queued prefetch holds only its function and page, and its walk
reads the tables when it starts. A generation raise while it waits therefore
leaves nothing stale.

Pinning and invalidation
------------------------

A transfer pins the translation of a page while it uses it. A write transfer
uses it until egress has accepted its last write TLP under the page. A read
transfer uses it until the last completion of its last read under the page has
arrived or timed out, because a read is served by host memory only when its
completion returns. A pinning lookup that misses joins a running walk of its
page, a prefetch's walk included, and otherwise waits for a free walker.

A TX frame looks up the pages of its buffer in page order, one lookup at a
time, from the moment it is admitted, and keeps each translation pinned until
the last completion of its last read under that page has arrived or timed out.
It may therefore hold the pins of every page its buffer spans at once, which is
at most four because a buffer of up to 9,728 bytes spans at most four 4 KB
pages. The reads of one page issue while those of the page before are still in
flight. When a VF frame is admitted it also looks up each later page of its
buffer without a pin, so that a walk for it starts early. The TX client has
128 pin slots in the translation unit, and the RX and descriptor clients 64
each. TX needs more because a frame holds each pin for about 480 cycles at
1 µs read latency, so 256-byte frames at line rate hold up to 97 pins when
every buffer crosses a page. The slots are still fewer than the TX contexts
can hold, so a slot is lent to a frame for each pinning lookup and returned
when the lookup fails or the pin is released. A frame whose next page finds
every slot lent waits, while the reads under its earlier pins go on. Every
held pin takes part in invalidation snapshots.

An invalidation command completes when every transfer that was using a
translation in the command's range when the command took effect has finished
with it. Transfers that start to use a translation in the range after that
point walk the tables again. The completion record is written within 512
cycles after the last such transfer finishes. While the PF's Bus Master
Enable is clear, records are held and written once it is set again, and a PF
FLR or hot reset discards them. After the record is written, no
TLP issues under an invalidated translation and no completion data of such a
translation is used. A single-page command also removes every cached large leaf
and table entry of the function that covers the page. A range or
whole-function command invalidates every translation of the function by
raising its generation. Such commands of one function may take at most 1,024
generation values that the scrub has not yet cleared, and the rest are kept
for function resets (section Resets). A command that finds its share taken
waits for the scrub, which can happen only when one function queues range or
whole-function commands faster than one every 3.5 cycles. A walk in flight is
restarted only if its page lies in the command's range.

Protocol rules
--------------

The translation protocol and the flow-table pipeline were model-checked at
their smallest colliding sizes (see the protocol models datasheet). The rules
below close the faults that the models found, and both the design and the
reference model follow them.

* A pinning hit publishes its pin in the same cycle as it decides the hit, and
  an invalidation's snapshot waits for the lookups ahead of it.
* A lookup that enters the pipeline after an invalidation sees that
  invalidation's kill or generation raise, however closely it follows.
* Overlap with a command's range is computed on the page and size of the pin,
  so a 2 MB pin overlaps every 4 KB page of its 2 MB.
* A read transfer keeps its pin from before egress accepts its first read
  until the last completion of its last read under the page has arrived or
  timed out. A read issued under a pin in a snapshot therefore delays the
  record.
* A walk restarts only if the command covers its page. Any other walk of the
  function finishes, fills only a 4 KB IOTLB entry for its own page and adds
  nothing to the walk cache.
* A pinned way is never chosen as a victim. A fill into a set whose four ways
  are pinned is dropped, and its lookups walk again.
* A TX frame asks for the translation of a page only once every earlier page
  of its buffer is pinned. The reads under a pin it holds need only a tag
  with its completion-buffer lines and egress, and the frame took its
  frame-buffer chunks before its first pin. A read therefore waits only for
  tags and lines held by reads in flight, and never for another translation
  or for buffer space. A tag comes back within the completion timeout after
  its read leaves, or, after a timeout, within twice ``CPL_TIMEOUT`` and the
  sweep, because of its quarantine. A read that waits at egress for
  non-posted credits keeps its tag until it leaves or is withdrawn, so these
  bounds hold while the host returns non-posted credits.
  A frame that waits for a lookup holds only pins of earlier pages, whose
  reads go on. Every pin is therefore released within the completion timeout
  of its reads after they leave, whatever lookups wait, and a set whose four
  ways are pinned
  always drains. The same holds for RX and descriptor transfers, which pin one
  page at a time and only when they can issue under it.
* Walk reads carry the requester ID of the function whose translation they
  serve. During a function's quiesce its lookups get no pin and its walks are
  aborted, and their results are dropped when their reads end.
* A walk read that times out ends its walk with a table read error. A
  completion that arrives for it later is discarded by the completion tracker,
  so it never reaches a later walk that holds the same tag.
* A flow lookup reads every way of both buckets in one cycle, in which the
  maintenance engine accesses no way. The engine takes every fourth cycle
  after three in which it waited.
* A move copies a key into its new way before the old way is cleared, from the
  free end of the chain, one way per engine slot. A move drops an entry of an
  old generation instead of copying it.
* An entry takes the generation stamped on its command when the command was
  accepted. Entries of old generations count as occupied until the sweep
  clears them, and no engine write meets a bucket between the sweep's read
  and clear of it. A generation value is reused only after a full sweep pass,
  and a function reset never waits for one (section Resets).

Classification
==============

Parsing
-------

Each port parses the first 192 bytes of a frame. It decodes Ethernet II, up to
two 802.1Q or 802.1ad tags, IPv4 with options, IPv6 with up to two extension
headers (hop-by-hop, routing, destination options, fragment), and TCP, UDP and
ICMP (ICMPv6 for IPv6). The parse status is one of:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Status
     - Condition
   * - ok
     - Headers decoded through the transport header, or an IP packet with another protocol (ports 0)
   * - beyond window
     - The transport header does not end within the first 192 bytes, or more than two IPv6 extension headers precede it
   * - malformed
     - IPv4 version or IHL invalid, IPv4 total length or IPv6 payload length beyond the frame, a transport header cut by the end of the frame
   * - fragment
     - IPv4 with MF set or a non-zero fragment offset, or IPv6 with a fragment header
   * - non-IP
     - An EtherType other than IPv4 or IPv6 after the tags

A frame that meets several conditions takes the status of the first of them
in this order: non-IP, an IP header that is malformed (version, IHL, or a
header or length that passes the frame), an IPv4 fragment or the IPv6
extension headers in their order (a fragment header gives fragment, a header
cut by the end of the frame malformed and by the end of the window beyond
window), more than two extension headers, and then the transport header.

The key holds IP version, protocol, source and destination address (IPv4 in
bits 31:0 of the 128-bit field, upper bits 0) and source and destination port.
For ICMP the source port holds type (bits 15:8) and code (bits 7:0), and the
destination port is 0. The outer VLAN ID is that of the first tag, or 0 for an
untagged frame. The key is all zero for every status other than ok, while the
VLAN fields are reported for every status.

A transport header is taken as 20 bytes for TCP (options are not counted) and
8 bytes for UDP, ICMP and ICMPv6. A header that passes the end of the frame
makes the frame malformed when the frame ends inside the window, and beyond
window otherwise. The IPv4 total length and IPv6 payload length are checked
against the frame only when the frame ends inside the window. A fragment
header found after two other extension headers still gives the status
fragment. The IPv4 version field is checked, and the IPv6 version field is
not, because the EtherType already selects IPv6.

Verdict
-------

The instance map gives the function from (port, outer VLAN ID). The verdict is
taken in this order:

1. Malformed: drop, reason malformed.
2. No valid instance map entry: drop, reason no instance, on the PF row.
3. Function disabled, in reset or without Bus Master Enable: drop, reason VF
   disabled.
4. Status beyond window, fragment or non-IP: the function's default action.
5. Flow table hit of the function's current generation: the entry's action.
6. Highest-priority ACL match: the rule's action.
7. Otherwise the function's default action.

An action is one of deliver to local queue *l* of the function, forward to the
other port, or drop. A drop from a flow entry is counted under flow drop, from
an ACL rule under ACL drop, and from a default action under flow drop. A frame
delivered to a local queue that is not assigned, whose ring is disabled, or
whose ring has no posted descriptor, is dropped under no descriptor.

Instance map and default actions
--------------------------------

An instance map entry (``50000h + (port * 4096 + vlan) * 8``) holds the
function in bits 6:0 and valid in bit 8. Every entry is empty after a reset
or a PF FLR, and can be written from the first cycle after either. A default action register
(``60000h + f * 8``) holds the action kind in bits 1:0 (0 deliver, 1 forward,
2 drop) and the local queue in bits 10:8. Its reset value is deliver to local
queue 0.

Flow table
----------

The flow table holds up to 16,384 entries of key, function and action. A key is
unique per function. Entries are changed only by commands, which the block
executes one at a time in the order accepted.

The command window is at PF BAR0 40000h for the PF and at VF BAR0 0200h for a
VF. Each function has its own staging registers.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - Offset
     - Name
     - Access
     - Fields
   * - 00h
     - ``FC_KEY``
     - RW
     - Bits 6:0 function (PF window only, ignored in a VF window), bit 8 IPv6, bits 23:16 protocol, bits 47:32 source port, bits 63:48 destination port
   * - 08h
     - ``FC_SRC_HI``
     - RW
     - Source address bits 127:64
   * - 10h
     - ``FC_SRC_LO``
     - RW
     - Source address bits 63:0
   * - 18h
     - ``FC_DST_HI``
     - RW
     - Destination address bits 127:64
   * - 20h
     - ``FC_DST_LO``
     - RW
     - Destination address bits 63:0
   * - 28h
     - ``FC_ACTION``
     - RW
     - Bits 1:0 kind, bits 10:8 local queue
   * - 30h
     - ``FC_GO``
     - WO
     - Bits 1:0 operation (0 insert, 1 delete), bits 31:16 cookie. The write queues the command.
   * - 38h
     - ``FC_STATUS``
     - RO
     - Bits 4:0 free slots in the command FIFO (16 deep), bits 47:32 commands of this function discarded because it was full (saturating at FFFFh)
   * - 40h
     - ``FC_RESULT``
     - RO
     - Read pops the function's result FIFO (8 deep). Bit 63 valid, bits 2:0 result, bits 31:16 cookie.

Results are 0 inserted, 1 updated (the key existed and its action was
replaced), 2 deleted, 3 not found, 4 table full (no free way within 3 moves),
and 5 denied (the named function does not exist when the command executes).
An ``FC_GO`` write with operation 2 or 3 queues nothing. An action of kind 3
drops the frame as kind 2 does. A result that finds the
function's result FIFO full is dropped. A command is stamped with its
function's flow generation when the FIFO accepts it, and is discarded without
a result if the function has been reset before it executes. A command whose
function is reset while it executes gives no result, and an entry that it
writes carries its stamp and never matches.

A lookup that overlaps an insert, move or delete of its key returns the old or
the new entry, and a key present throughout is always found. Entries of an old
generation never match and are cleared by a background sweep. An insert does
not reuse the way of an entry of an old generation, so it can find the table
full until the sweep has cleared that entry, within one pass. While a sweep
pass runs, the engine clears 8 buckets after each command before it starts
the next, so a command can start up to 64 cycles later than it would
otherwise.

The buckets of a key are found from a CRC-32 (polynomial 04C11DB7h, initial
value FFFFFFFFh, no reflection, no final inversion) over the 304-bit key record
``{function[6:0], ipv6, protocol, source port, destination port, source
address, destination address}``, most significant bit first. Bits 10:0 of the
CRC index sub-table 0 and bits 26:16 index sub-table 1. Each bucket has 4
ways.

ACL
---

The ACL holds 256 rules. Rule 0 has the highest priority. A rule matches a
frame when every key bit whose mask bit is 1 equals the rule's value bit. The
key has the layout of the flow-table key, function included. Rules are written
through staging registers and committed one at a time, atomically.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 00h-20h
     - ``ACL_VALUE[0..4]``
     - RW
     - Key value, in the layout of ``FC_KEY`` to ``FC_DST_LO``
   * - 28h-48h
     - ``ACL_MASK[0..4]``
     - RW
     - Key mask, same layout
   * - 50h
     - ``ACL_ACTION``
     - RW
     - Bits 1:0 kind, bits 10:8 local queue
   * - 58h
     - ``ACL_COMMIT``
     - WO
     - Bits 7:0 rule index, bit 16 valid. The write copies the staging registers into the rule.

A lookup sees each rule either wholly before or wholly after its commit. In
the lite build this region reads 0 and ignores writes.

Outcomes and counters
=====================

Every frame received with a start of frame has exactly one outcome: forwarded,
delivered into a ring, or dropped under one reason. Each outcome increments
one 48-bit counter in the row of the frame's function. The counter indices are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Index
     - Counter
     - Counted when
   * - 0
     - RX delivered
     - Egress accepts the descriptor writeback that reports the frame with status 0
   * - 1
     - RX forwarded
     - The frame is handed to the other port's TX
   * - 2
     - TX sent
     - A host frame is handed to its port's MAC
   * - 3
     - Drop malformed
     - Parse status malformed
   * - 4
     - Drop no instance
     - No instance map entry (PF row)
   * - 5
     - Drop flow
     - Drop action from a flow entry or a default action
   * - 6
     - Drop ACL
     - Drop action from an ACL rule
   * - 7
     - Drop MAC error
     - End-of-frame error, oversize frame, or frame cut by reset (PF row)
   * - 8
     - Drop RX overflow
     - No packet buffer space, the function is over its share, or the port already holds 256 frames (PF row)
   * - 9
     - Drop no descriptor
     - No posted descriptor, queue not assigned or ring disabled, or buffer too small
   * - 10
     - Drop not present
     - Translation fault
   * - 11
     - Drop permission
     - Translation fault
   * - 12
     - Drop out of range
     - Translation fault
   * - 13
     - Drop table read error
     - Translation fault (read error or poisoned completion)
   * - 14
     - Drop VF disabled
     - Function disabled or in reset, or the frame's own buffer translation meets translation disabled. With translation disabled, a ring's first descriptor read faults with reason 5 and stops the ring, so the ring's later frames count as no descriptor.
   * - 15
     - TX error
     - A TX descriptor failed (read error, translation fault or bad length)

The queue manager counts each RX frame that RX DMA reports with status 0
exactly once, when it releases the frame's descriptor. The frame is delivered
when egress accepts its writeback, and a writeback of n such frames counts n
in one update, so a snapshot holds all of them or none. The count reaches the
counters before the writeback's event reaches the interrupt unit, so a
snapshot requested after the writeback's MSI-X message includes it. A frame whose
writeback is not accepted before the queue manager acknowledges the quiesce of
its function is never written back and counts under VF disabled. A frame
whose writeback fails translation, or that a ring stopped by such a failure
releases, counts under the fault's reason (10 to 14). Frames still in an RX
DMA context are counted by RX DMA. RX DMA acknowledges a quiesce only after
its finished frames have been taken by the queue manager, which counts a
frame taken after its own acknowledge before it acknowledges the reset.

A drop that happens before the function is known (frame cut by reset, no
instance, no frame record) is counted on the PF row. Every other outcome is counted on the row
of the function that the instance map gives, which for a malformed frame
without an instance map entry is the PF row. At the port a MAC error
(end-of-frame error or oversize frame) takes precedence over RX overflow,
which takes precedence over the verdict. A TX translation fault is counted as
TX error, not under the fault's reason. A TX frame that a reset of its own
function cuts short is not counted. Forwarded frames leave a port in the
order in which they arrived.

Counters are read through a snapshot. Writing a function index to
``SNAP_CTRL`` (80000h) copies all 16 counters of that row at one instant into
``SNAP_DATA[0..15]`` (80100h + c * 8). ``SNAP_STATUS`` (80008h) has bit 0
done, set when the copy is complete and cleared by the write of
``SNAP_CTRL``, and bits 14:8 the function of the snapshot. A snapshot includes
exactly the outcomes counted before its instant. Counters wrap at 2^48, are
cleared only by ``rst_n``, hot reset and PF FLR, and survive a VF reset.

Other settings
==============

.. list-table::
   :header-rows: 1
   :widths: 16 18 8 10 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 90000h
     - ``CPL_TIMEOUT``
     - RW
     - 45000
     - Bits 31:0 completion timeout in cycles
   * - 90008h
     - ``CPL_STATUS``
     - RO
     - 0
     - Bits 7:0 tags in use (allocated or in quarantine), bits 47:32 unexpected completions
   * - 94000h + f*8
     - ``RX_CTX_CAP``
     - RW
     - 16
     - Bits 5:0 RX DMA contexts the function may hold at once. A value above 16 is stored as 16.
   * - 94400h + f*8
     - ``RX_WAIT_CAP``
     - RW
     - 16
     - Bits 5:0 RX DMA contexts of the function that may wait for a descriptor or a translation at once. A value of 0 is stored as 1 and a value above 16 as 16.
   * - 98000h + f*8
     - ``TX_PORT``
     - RW
     - 0
     - Bit 0 port on which the function's TX frames leave
   * - A0000h + f*8
     - ``PB_CAP``
     - RW
     - 256
     - Bits 8:0 packet buffer blocks of 256 bytes that the function may hold in port 0 (A8000h for port 1)
   * - A0400h
     - ``PB_STATUS``
     - RO
     - 0
     - Bits 8:0 blocks in use in port 0 (A8400h for port 1)

Each port's packet buffer has 256 blocks of 256 bytes. A frame takes
``ceil(length / 256)`` blocks from a free list as it arrives, and returns them
when its outcome is decided and it has left the buffer. A frame that finds no
free block is truncated and dropped under RX overflow. A port holds at most
256 frames between their start and their outcome. A frame that starts while
256 are held is discarded without reaching the classifier and counted once
under RX overflow on the PF row. A delivered frame
whose function already holds more than ``PB_CAP`` blocks is dropped under RX
overflow, so that one function cannot hold the buffer of the port.

RX DMA has 32 frame contexts, and a function holds at most ``RX_CTX_CAP`` of
them, never more than 16. Each port queues its delivered frames per function
in arrival order and offers RX DMA the oldest frame of one function at a time,
chosen round robin among the functions whose frames RX DMA can take. RX DMA
takes a frame while both of these hold:

* its function holds fewer than ``RX_CTX_CAP`` contexts, and
* fewer than ``RX_WAIT_CAP`` contexts of its function wait for their reads.

Both counts include a frame taken and not yet given a context. A context
waits for its reads from the take of its frame until its descriptor and the
translation of its first page have arrived, or until it finishes without
them. Translations of later pages of a frame are not counted. A port
withdraws an offer that RX DMA no longer takes and offers another function's
frame. A function whose frames wait on translations, descriptors or egress
therefore delays only its own frames, which wait in the packet buffer within
its ``PB_CAP`` share, and the frames of other functions are delivered past
them. Frames of one function from one port are taken in arrival order, and
the order across functions is free. While every context is busy, frames wait
in the packet buffer. Frames of a function that is disabled or in reset, or
whose ``RX_CTX_CAP`` is 0, are always taken and dropped without a context,
under VF disabled or RX overflow. A context whose function loses Bus Master
Enable stops as at a quiesce, makes no further descriptor, translation or
write request, and its frame is dropped under VF disabled.

The wait cap is there because a function whose host answers slowly (slow page
walks or slow descriptor reads) would otherwise hold all of its
``RX_CTX_CAP`` contexts while its reads are outstanding. At the reset values
two such functions hold all 32 contexts, and one can hold the whole packet
buffer, so every other function waits or drops. The contexts of a slow
function pile up while they wait for their reads, whereas a context whose
translation has arrived writes its frame and finishes without waiting on the
host. Capping the waiting
contexts therefore bounds a slow function at ``RX_WAIT_CAP`` contexts plus the
few that are writing, while a function whose reads are answered on chip or
within about 1 µs seldom has more than one of its contexts waiting at its
share of the line. The reset value of 16 leaves only ``RX_CTX_CAP`` in force,
for a few active functions that each need up to 8 contexts at 256-byte line
rate (the 5% of frames that miss the IOTLB each hold a context for at least
450 cycles at 1 µs read latency).

Software that runs more than two functions at once should set the caps below.
The table gives the caps for twelve active VFs sharing one port at line rate,
the case in which four of them may see host reads of 10 µs while the other
eight keep their delivery.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Register
     - Value
     - Reason
   * - ``RX_CTX_CAP``
     - 8
     - Room for one VF's burst after a miss, and twelve caps of 8 are not all needed at once
   * - ``RX_WAIT_CAP``
     - 2
     - A slow VF holds at most 2 contexts that wait for reads, plus the few that are writing
   * - ``PB_CAP``
     - 16
     - Twelve shares of 16 blocks leave 64 of the 256 blocks of the port for forwarding and other functions
   * - ``XL_WALKER_CAP``
     - 2
     - Four functions at the cap hold 8 of the 16 walkers and leave the other 8 to the rest

At one port of 256-byte frames at line rate (45.3 Mpps, a frame every 9.9
cycles) over twelve VFs, each VF gets a frame every 119 cycles. A slow VF
stops taking frames while 2 of its contexts wait for reads, so it holds 2
contexts and the few that are writing, and four slow VFs hold at most about
16. That leaves 16 contexts for the eight other VFs, which at this rate hold
about one context each. The frames that a slow VF cannot take wait in the
packet buffer and are dropped under RX overflow once it holds more than
``PB_CAP`` blocks, so four slow VFs hold at most 68 blocks. The other eight
VFs are then delivered as if all twelve saw host reads of 1 µs. A working VF
whose two waiting contexts both missed the IOTLB stops taking frames for
about 1 µs. Its ``PB_CAP`` of 16 blocks holds the 16 frames that it receives
in 1,900 cycles, which covers that wait.

Interrupts
==========

Each function has an MSI-X table in the standard format: per entry a 64-bit
message address, 32-bit message data and a vector control word whose bit 0 is
the mask. The PF has 32 vectors and each VF has 8. A message is a 1 DW memory
write with the function's requester ID. A vector whose event occurs while it
is masked, or while the function's MSI-X Enable or Bus Master Enable is clear
or Function Mask is set, sets its PBA bit, and the message is sent when the
mask is cleared and Bus Master Enable is set. A message that has been picked
but not yet presented to egress when Bus Master Enable clears returns to its
PBA bit. An event on a vector whose PBA bit is already set is merged with it.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Function
     - Vector
     - Event
   * - PF
     - 0
     - Fault record written
   * - PF
     - 1
     - VF_TO_PF mailbox message pending
   * - VF
     - 0
     - PF_TO_VF mailbox message pending
   * - any
     - from ``RX_CTRL`` or ``TX_CTRL``
     - Ring writeback or ring error

Moderation
----------

Each vector has a moderation register ``IRQ_MOD`` in the register page of its
function. The table below gives its location and fields.

.. list-table::
   :header-rows: 1
   :widths: 24 12 8 8 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - PF BAR0 31000h + v*8, VF BAR0 0800h + v*8
     - ``IRQ_MOD``
     - RW
     - 0
     - Bits 9:0 interval *I* in microseconds, bits 23:16 frame threshold *T*

The PF has 32 such registers and each VF has 8. Only a function's own reset
clears them (a VF FLR, clearing VF Enable, a PF FLR or ``rst_n``), and the
reset also discards every open window of the function's vectors.

An event carries a frame count. A ring writeback event counts the descriptors
that its writeback TLP covers (1 to 8), and every other event (ring error,
mailbox message or fault record) counts 1. An event on a vector without an
open window opens one, and the window's count starts at the event's count.
Each later event adds its count, saturating at 255. The window closes at the
first of these instants:

* the interval expires;
* an event brings the count to *T* or above, when *T* is not 0;
* an event arrives while *I* is 0 (the register's value when the event
  arrives, whatever interval the window opened with).

When the window closes, the vector's message becomes pending and is sent
under the mask rules above. An event that arrives while its vector is masked,
or while the function's MSI-X Enable or Bus Master Enable is clear or
Function Mask is set, closes the window at once, so it sets the PBA bit at
once. Unmasking then sends one
message for all such events. An event that arrives after the window closes
opens a new window, even when the previous message has not been sent yet.

Interval 0 is the reset value and sends every event's message at once. A
vector with *I* above 0 and *T* of 0 is limited by the interval alone.

The interval is counted on a time base shared by all vectors, which ticks once
every 450 cycles (1 µs at 450 MHz). The resolution is 1 µs and the range is
1 to 1,023 µs. A window opened by an event in cycle *t* expires no earlier
than cycle *t* + *I* * 450 and no later than cycle *t* + (*I* + 1) * 450 + 32.

A message is accepted by egress within 16 cycles after its window closes, when
egress accepts at once and no other message of the block is waiting. Under
these conditions, and with *T* of 0, two messages of one vector are at least
*I* * 450 cycles apart however often its events arrive.

The ordering of the requirements holds with moderation. The queue manager
raises a writeback event only after egress has accepted the writeback, and
the writeback only after egress has accepted the data writes of its frames.
A message therefore follows every writeback whose event its window holds.

Concurrent requests
===================

Where two requests meet on one register or resource, the outcome is as listed.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Requests
     - Outcome
   * - Two MMIO writes to one register
     - Applied in arrival order, the later one wins
   * - ``TAIL`` write to a disabled ring, or during a ring's reset
     - Ignored
   * - ``QMAP`` write to an enabled pair
     - Ignored
   * - NumVFs write while VF Enable is set
     - Ignored
   * - Flow insert or delete, and a lookup of the same key
     - The lookup returns the old or the new entry. A key present throughout is found.
   * - Flow commands from several functions
     - Executed in the order the FIFO accepted them
   * - Flow command queued, then a reset of its function
     - Discarded without a result
   * - Invalidation and a transfer on the same page
     - A transfer using the translation when the command takes effect finishes with the old translation and delays the record. A later transfer uses the new tables.
   * - Counter update and a snapshot of its row
     - The snapshot holds the counts of exactly the outcomes before its instant
   * - ACL commit and a lookup
     - The lookup sees the rule wholly before or wholly after the commit. A commit arriving in cycle W is applied in cycle W + 9. A frame whose start of frame is in cycle W or later sees the new rule, and one whose start of frame is in W - 3 or earlier the old rule. These cycles hold while no earlier MMIO request waits for the register bus, for a frame whose first three beats arrive in consecutive cycles and whose key does not wait in the classifier. Each cycle that the key waits moves the bound of the old value one cycle earlier.
   * - Instance map or default action write, and frames in flight
     - A write arriving in cycle W is applied in cycle W + 10. A frame whose start of frame is in cycle W + 4 or later uses the new value, and one whose start of frame is in W - 8 or earlier the old value. A frame that starts in between may use either value, for the instance map and the default action apart. The conditions of the ACL commit row apply.
   * - MSI-X table write while the vector has an event pending
     - The message uses the entry as it is when the message is sent
   * - ``IRQ_MOD`` write while the vector has an open window
     - The window keeps the expiry it got when it opened. The new threshold applies from the next event, the new interval from the next window.
   * - ``FQ_HEAD`` write and a new fault record
     - The full test uses the head value at the time the record is written
   * - Mailbox set by one side and clear by the other
     - Applied in arrival order
   * - Completion for a read that timed out, and a new read of the same client
     - The new read gets another tag, because the timed-out tag is in quarantine. The completion is dropped as unexpected and the new read receives only its own data.
   * - ``SNAP_CTRL`` write while a snapshot is in progress
     - The new snapshot replaces it. ``SNAP_DATA`` then holds the new row once done is set.
