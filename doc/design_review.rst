=====================================
Hobart-EP Design Review Findings
=====================================

.. sectnum::

Findings
========

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and reported the faults that
they could show. Each finding below has its failing case, its severity, the
fix that the architecture and the specification now carry, and the test or run
that covers it. A case marked "not yet" is listed in the known issues.

The first table holds the findings of the first review.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-01
     - A driver posts 1 to 7 descriptors on an empty ring. Fetching only whole batches of 8 leaves them unread, so the frame waits forever and the port fills.
     - high
     - A read of up to 8 descriptors is issued whenever a ring has a posted descriptor not yet fetched.
     - ``dv/top`` desc_single, ``dv/unit/queue_mgr`` qm_single_post
   * - DR-02
     - One ring at 45.3 Mpps needs a descriptor every 9.9 cycles, and one batch per 1 µs round trip gives about 7 Mpps.
     - high
     - Shared descriptor pool, up to 256 descriptors per ring from the read until the writeback is sent, and up to 16 reads of 8 in flight per ring.
     - ``dv/top`` rx_one_ring_sustained, rx_one_ring_rate and rx_one_vf, ``dv/unit/queue_mgr`` qm_one_ring_rate
   * - DR-03
     - Three 9 KB TX frames each hold part of the 24 KB TX share. None can complete and TX stops for every function.
     - high
     - A TX frame is admitted only when all its lines and the tags of all its reads can be reserved, in ring order within its ring, and its pages are pinned only after admission.
     - ``dv/top`` tx_jumbo_rings and tx_ring_mix, ``dv/unit/dma_tx`` dma_tx_jumbo and dma_tx_ring_mix
   * - DR-04
     - A VF's flow insert waits in the command FIFO across the VF's FLR and lands in the new tenant's table.
     - medium
     - Commands are stamped with the function's flow generation and dropped without a result when stale. A full FIFO discards and counts.
     - ``dv/unit/flow_table`` flow_reset, ``dv/top`` flow_reset_queued
   * - DR-05
     - A single-page invalidation inside a 2 MB leaf is refilled from the walk cache, so DMA uses the old translation after the completion record.
     - high
     - A single-page command also kills every walk-cache entry of the function that covers the page.
     - ``dv/unit/xlate`` xlate_dr05, ``dv/top`` invalidate_large_page
   * - DR-06
     - A minimum frame in the first cycle after reset cannot be told from the tail of a frame cut by reset.
     - medium
     - MAC RX carries a start-of-frame flag. A frame whose start arrived during reset is discarded and counted once as a MAC error on the PF row.
     - ``dv/unit/port`` port_resets, ``dv/top`` reset_mid_traffic
   * - DR-07
     - A 9 KB frame with three cold pages waits for three serial walks, longer than the packet buffer covers.
     - high
     - The translations of every page of a posted buffer are prefetched when its descriptor arrives, and every page of a frame is looked up at hand-off. Pins are still taken one page at a time.
     - ``dv/top`` rx_jumbo_cold, which still sees RX overflow drops (see the known issues)
   * - DR-08
     - 0.661 counter updates per cycle, each a read and a write, overload a single-port RAM.
     - high
     - Counters are in 1R1W RAM with forwarding across the pipelined add.
     - ``dv/unit/stats`` stats_busy and stats_one_row, ``dv/top`` classify_rate_acl_drop
   * - DR-09
     - At high load an insert's search reads up to 170 buckets and falls behind one insert every 256 cycles.
     - medium
     - Occupancy bits per way in flops, and buckets read only to follow alternate indices, at most 21 reads and 4 writes per insert.
     - ``dv/unit/flow_table`` flow_rate
   * - DR-10
     - A range invalidation waited for every pin of the function, including unrelated ones, and missed its 512-cycle bound.
     - high
     - The command takes a snapshot of the pins that overlap its range when it leaves the lookup pipeline and waits only for those.
     - ``dv/unit/xlate`` xlate_dr10, ``dv/top`` invalidate_range_unrelated

A second review of the plan found the cases in the next table. The
architecture and the specification were changed for each.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-11
     - A TX read's pin was released when egress accepted the request, about 1 µs before its data returned. An invalidation could complete in between, the host could remap the page, and the read would carry another VF's data.
     - high
     - A read transfer uses its translation until the last completion of its last read under the page has arrived or timed out, and releases its pin only then.
     - Translation protocol model (``make model``), ``dv/unit/dma_tx`` dma_tx_mixed (pin held until the last done event), ``dv/top`` tx_read_remap (a read completion held past the invalidation of its page)
   * - DR-12
     - Idle rings prefetch up to 64 descriptors each and take the whole 2,048-slot pool. A ring with traffic then cannot fetch, its frames hold every RX context, and delivery stops for every VF.
     - high
     - The pool has 4,096 slots in chunks of 8. Every ring may always hold one chunk, and borrows more from 256 shared chunks up to its limit. A ring idle for ``QM_IDLE_TIMER`` cycles returns its borrowed chunks.
     - ``dv/unit/queue_mgr`` qm_idle_return
   * - DR-13
     - The MSI-X table shared the VF's doorbell page. A guest could program any host address and data into it and write host memory without translation.
     - high
     - Each VF's MSI-X table and PBA sit in their own 4 KB page of the VF BAR, so the host can trap that page and map only the doorbell page.
     - ``dv/unit/irq`` irq_messages, ``dv/unit/mmio`` mmio_random
   * - DR-14
     - Non-first IP fragments were parsed as if their first payload bytes were ports, so flow entries and drop rules matched payload.
     - high
     - The parse status fragment. Fragments skip the flow table and the ACL and take the function's default action.
     - ``dv/unit/parser`` parser_frames_p0 and parser_frames_p1
   * - DR-15
     - A TX buffer that crosses a page needs more 64-byte lines than its rounded length, so its last read could never get buffer space.
     - high
     - A frame reserves the number of lines that its buffer address range spans.
     - ``dv/unit/dma_tx`` dma_tx_mixed
   * - DR-16
     - Each invalidation restarted every walk of the function, so steady invalidations of other pages starved a walk, its frame held the circular packet buffer, and the port dropped every frame.
     - high
     - Only walks whose page the command covers restart. The packet buffer allocates 256-byte blocks from a free list, frees them per frame, and caps each function's blocks and RX contexts.
     - ``dv/unit/port`` port_share, ``dv/unit/xlate`` xlate_restart, ``dv/top`` rx_overflow

Three later changes were reviewed in the same way: the queue of translation
prefetches, the output buffer of the FIFO's RAM path, and the completion
tracker's held timeout report and held finish. The review found no fault in the
FIFO and the cases in the next table. All three have been fixed since.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-17
     - A timeout meets an unexpected completion, so its AER report is held on its tag, and a PF reset follows. The held report reaches AER about 400 cycles after the reset, naming a VF that no longer exists.
     - low
     - A PF FLR or hot reset clears every held timeout report, as the specification now states under requests issued.
     - ``dv/unit/cpl_tracker`` cpl_held_reset
   * - DR-18
     - The prefetch queue is emptied one cycle after any function's quiesce or reset starts, so prefetches of other functions pushed in that cycle and the next are dropped too.
     - low
     - The start of a function's quiesce or reset marks only that function's queued prefetches, in the cycle it is seen, and the head of the queue drops them.
     - ``dv/unit/xlate`` xlate_prefetch_other
   * - DR-19
     - With every walker busy and a pinning miss waiting, a walker that frees while a new prefetch of another page is in the lookup stage is taken by that prefetch, and the pinning lookup waits for the next walker.
     - low
     - A new prefetch starts a walk only while no pinning lookup waits, and otherwise joins the queue, whose head already waits for the pinning lookups.
     - ``dv/unit/xlate`` xlate_walker_order

A review of the TX frame buffer per port and of the RX caps for stalled
functions found the cases in the next table. The fixes are in the
specification's TX frames and RX DMA sections. Tests that fail on the design
as committed are in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-20
     - With frame-buffer space taken per read, a frame pinned its pages and then waited for space while its port's MAC was held off, so an invalidation of those pages waited as long as the hold, later frames took every TX pin slot, and frames could pin all four ways of a set that an earlier frame's miss needed.
     - high
     - A frame takes the chunks of its whole span at admission, and starts its lookups and reads only once it holds all of them.
     - ``dv/top`` tx_port_holdoff (invalidation of every page of a VF with queued frames during the hold, record within 512 cycles)
   * - DR-21
     - Two functions stalled on their host at the reset ``RX_CTX_CAP`` of 16 hold all 32 RX contexts, and one at the reset ``PB_CAP`` of 256 blocks holds the whole packet buffer, so every function drops.
     - high
     - A cap on the contexts of a function that wait for a descriptor or a first translation (``RX_WAIT_CAP``), a cap on the walkers of one function (``XL_WALKER_CAP``), and the caps that software should set for twelve active VFs.
     - ``dv/top`` rx_isolation_slow (four of twelve VFs at 10 µs, with the caps for twelve active VFs), ``dv/unit/dma_rx`` dma_rx_slow_hosts, ``dv/unit/xlate`` xlate_walker_cap
   * - DR-22
     - With one port held off, the half shares of contexts, lines and tags still applied to the sending port, bounding it near 71 % of line rate at 256 bytes.
     - medium
     - A port whose head waits only for chunks of its own buffer does not count as waiting, and a frame holds its context, tags, lines and pins only until its reads have moved into its chunks.
     - ``dv/unit/dma_tx`` dma_tx_holdoff and ``dv/top`` tx_port_holdoff (port 1's rate during the hold)
   * - DR-23
     - A circular frame buffer sent in order stalls every ring of the port for up to ``CPL_TIMEOUT`` behind one frame that lost a completion.
     - medium
     - Chunks on a free list, frame records linked per ring, and order kept within a ring only. The later frames of the waiting ring are capped by the ring cap of DR-27.
     - ``dv/unit/dma_tx`` dma_tx_lost_cpl and ``dv/top`` tx_lost_completion
   * - DR-24
     - A frame buffer time-shared on a one-port macro yields a line every other cycle, so a frame sent at one beat per cycle underruns.
     - low
     - Two banks of one-port RAM by line parity, with MAC reads first and a queue of 4 lines for the moves.
     - ``a_port_no_gap`` of the port checker in every unit test, and the MAC TX sink, which fails any idle cycle inside a frame in every top-level test

The specification text of those changes, with the caps for stalled functions,
the walker cap and the ends of the resets, was reviewed again by a reviewer
with no part in it, by reading only. The next table holds the cases found and
the state of each. Rows without a fix are in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-25
     - A VF's frames sit in port 0's frame buffer behind another VF's frame while port 1 forwards 64-byte frames into port 0 at line rate, or while port 0's MAC holds off. The VF is reset. Its frames are dropped only at their turn in ring order, which comes only when port 0 sends a host frame, so its quiesce waits for as long as the forwarding or the hold lasts, past the 2,048-cycle bound.
     - high
     - A quiescing function's frames that the port has not begun to read out are dropped outside the send order as soon as each is first of its ring, and its descriptors leave the port queue from any entry. A scan of the frame records finds them, their chunks return to the free list in cycles the sender leaves free, and other functions' frames keep their ring order and data. A frame already being read out is sent to its end, and its outcome is reported at once, so the quiesce never waits for the port.
     - ``dv/unit/dma_tx`` dma_tx_quiesce_hold and dma_tx_quiesce_hold_2 (port 0 held off, the function quiesced with 8 and 4 frames in the held port, acknowledge 337 and 114 cycles after the request), and the port checker's ``a_ring_order``, ``a_give_drop`` and ``a_take_once`` in every unit test., and ``dv/top`` vf_flr_tx_held and vf_flr_tx_forwarding (a VF FLR with frames queued behind a held-off MAC and behind line-rate forwarding).
   * - DR-26
     - A per-function walker cap of 2, built in, limits one VF at 256-byte line rate with 5 % misses, which needs 2.26 walkers at 1 µs reads, so its ring fell from 45.29 to 23.55 Mpps.
     - high
     - The cap is the register ``XL_WALKER_CAP``, which resets to all 16 walkers. Software sets 2 for twelve active VFs.
     - ``dv/top`` rx_one_ring_sustained, ``dv/unit/xlate`` xlate_walker_cap
   * - DR-27
     - Later frames of a ring whose frame waits for a completion timeout are still admitted from the port's queue and fill the port's frame buffer, so every ring of the port waits until the timeout, about 42,000 cycles at the reset ``CPL_TIMEOUT``.
     - medium
     - While a ring's first waiting frame is not whole, the frames behind it may hold at most 48 chunks, with two frames always allowed so that one ring alone keeps line rate for 9,216-byte frames. A head at its ring's cap, and every later descriptor of its ring, moves to a parking queue of 16 descriptors per port, so the port queue goes on. The other rings of the waiting ring's function stop once 11 of its descriptors are parked, because the queue manager holds TX descriptors per function.
     - ``dv/unit/dma_tx`` dma_tx_lost_cpl, ``dv/top`` tx_lost_completion, one ring alone at line rate in ``dv/unit/dma_tx`` dma_tx_one_ring_1500 and dma_tx_one_ring_9216, and the port checker's ``a_ring_held``, ``a_ring_first``, ``a_ring_few`` and ``a_ring_cap`` in every unit test
   * - DR-28
     - 256-byte host frames whose buffers cross a page need two reads each. At 45.29 Mpps and at least 450 cycles per tag that is 90.6 tags against the 80 of the TX share, so the rate is bound near 40 Mpps.
     - medium
     - The TX client has 128 pin slots in the translation unit instead of 64, so pins no longer bind. The 80 TX tags stay, because the other shares cannot give any up: a split of 96, 24 and 8 tags reached line rate in TX DMA alone but lost 38 frames to RX overflow in ``dv/top`` rx_line_rate_256, and the queue manager left rings undrained with 20 or fewer descriptor tags in its unit testbench. The specification states the limit of about 39 Mpps when every buffer crosses a page, and the case stays a missed target in the known issues.
     - ``dv/unit/dma_tx`` dma_tx_rate_256_page and ``dv/top`` tx_line_rate_256, passing, and dma_tx_rate_256, failing
   * - DR-29
     - Clearing VF Enable removes the VFs at once and puts them in reset, so a configuration request to a VF in the cycles after the clear could be read as either UR (no function) or CRS (function in reset).
     - low
     - The reset section says that the VFs cease to exist at a VF Enable clear, as at the clear in step 4 of a PF reset, so a request to a VF from W + 4 of the clearing write completes with UR while the VFs' resets run on.
     - ``dv/top`` reset_vf_enable_clear_ur (UR from W + 4, served as before in W + 1 to W + 3), reset_end_vf_enable and reset_overlap_end_vf_en
   * - DR-30
     - A second reset of a function already in reset (a PF FLR during a VF FLR, or VF Enable cleared, set and cleared again) has no stated end.
     - low
     - A reset that starts while its function is in reset extends it, and the function leaves reset after the last of its resets has reached the end that the specification gives for it.
     - ``dv/top`` reset_overlap_end_vf_en and reset_overlap_end_pf_flr
   * - DR-31
     - The chunk count of a 9,216-byte frame was given as 37 on any alignment, but an aligned buffer spans 144 lines, 36 chunks.
     - low
     - The text gives 36 or 37 by alignment.
     - Reading
   * - DR-32
     - A frame that ends on an even line and the next frame give two reads of the even bank in a row, and one-line frames read it every cycle, so a move write can wait more than the one cycle that the text claimed, and a full write queue holds back the moves of both ports.
     - low
     - The text states the longer wait and its effect. The rate tests meet line rate at 1,500 and 9,216 bytes.
     - ``dv/unit/dma_tx`` dma_tx_rate_1500 and dma_tx_rate_9216
   * - DR-33
     - The translation rules said a TX read waits only for tags returned within the completion timeout, but a timed-out tag is held out for a quarantine of ``CPL_TIMEOUT`` more.
     - low
     - The text gives twice ``CPL_TIMEOUT`` and the sweep as the bound. The invalidation bound is counted from the end of the transfer, so it is unaffected.
     - Reading
   * - DR-34
     - The completion tracker's text of the held timeout report and the TX DMA text carried different bounds on when a tag returns.
     - low
     - The tracker's text stands: a held report is sent in the next cycle free of other errors.
     - ``dv/unit/cpl_tracker`` cpl_held_reset and cpl_finish_meet

The frame buffer path of TX DMA was then reviewed by reading its RTL, with
probes that change function state from a wrapper around the unit testbench.
The cases found, and their fixes, are in the next table.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-35
     - A VF's Bus Master Enable is cleared, without a reset, while its frames are in TX contexts. A context stops only when its function quiesces, so the frames go on taking tags and issuing reads. In the probe 9 tags were granted and 9 reads left between 37 and 244 cycles after the clear, although a function with Bus Master Enable clear issues no request.
     - medium
     - A context of a function without Bus Master Enable takes status 2, so it makes no further lookup or tag request and cancels a read not yet given a tag. It ends once its reads in flight are in, and its frame is dropped in its turn and counted as TX error, as a descriptor refused at the head. The probe saw no tag and no read from 16 cycles after the clear. RX DMA had the same gap, found by reading, and its contexts now stop at a Bus Master Enable clear as at a quiesce, with the frame dropped under VF disabled. No test drives that case in RX DMA.
     - ``dv/unit/dma_tx`` dma_tx_probe_bme
   * - DR-36
     - A function that holds nothing in TX DMA starts to quiesce while a descriptor that the queue manager handed out earlier is on its way to the intake. TX DMA raises its quiesce acknowledge in the next cycle and lowers it when the descriptor reaches the intake stage (raised in cycle 29 and low in cycle 30 of the probe), so the acknowledge does not stay up under its request as the configuration-space checker requires. The acknowledge of RX DMA in the known issues was traced by reading to the same pattern.
     - low
     - The acknowledge stays up under its request. A descriptor that arrives after it is refused at the intake with status 2 and not counted, as the intake already did for a quiescing function, and the reset acknowledge waits until no descriptor of the function is at the intake. RX DMA's acknowledge stays up the same way, and its reset acknowledge waits until the function claims no context, so a frame taken after the acknowledge has been dropped at the intake head. The RX DMA unit testbench now checks in every test that a raised acknowledge stays up under its request, but none of its tests offers a frame too late to be seen.
     - ``dv/unit/dma_tx`` dma_tx_probe_ack, the acknowledge check of ``dv/unit/dma_rx``
   * - DR-37
     - A frame whose read failed or whose translation faulted ends its context and waits in the frame buffer when its function starts to quiesce. The quiesce drops it and counts it as TX error, while a failed frame whose context is still open at the quiesce is not counted. The specification says that a frame dropped by the quiesce is not counted. The probe saw two such drops, with status 3 and 2, in a held port.
     - low
     - A frame dropped by the quiesce, by the scan or in its turn, is not counted, whatever its status.
     - ``dv/unit/dma_tx`` dma_tx_probe_count
   * - DR-38
     - A parked head whose ring is below its cap, but which lacks chunks, is passed by the port queue's head whenever that frame fits, although the parked head is to be admitted first. In the lost-completion load 16 admissions passed a parked head that needed 7 chunks with 6 free. Frames of other functions' rings that need fewer chunks than a parked 9,216-byte frame (37) can then keep it waiting for as long as they come, and the other rings of its function stop once 11 of its descriptors are parked. That long wait was found by reading and was not driven.
     - medium
     - While the parked head is below its cap, the port queue's head waits for it. The unit rate tests keep line rate (``make test``). In dma_tx_lost_cpl the whole run gave 8.211 Mpps against 8.219 Mpps before the change, and the other rings still sent 12.38 GB/s while the lost read waited.
     - ``dv/unit/dma_tx`` dma_tx_probe_park and the rate tests
   * - DR-39
     - The parking queue is full and its head belongs to a ring whose next descriptor is at the head of the port queue. When the parked head, a one-chunk frame, is admitted, the port queue's head can be admitted in the next cycle on a cap answer that was formed before the parked frame was counted. The ring can then pass its cap, or its two frames, by one frame.
     - low
     - After a parked head is admitted, a port queue head of a ring in the same slot of the port's counts waits one cycle, so its cap answer counts the admitted frame.
     - Reading

A review of the egress class split, ring recovery, delivered counting and
received error changes, made by reading the requirements, the specification
and the plan, found the cases in the next table.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-40
     - An RX ring's writeback of descriptors 0 and 1 fails its translation and stops the ring, while descriptors 2 and 3 are still in RX DMA contexts. When those frames finish, a writeback of 2 and 3 breaks ring order, and without it the two frames get no outcome. Their function does not quiesce, their own writeback's translation never failed, and RX DMA no longer counts delivered frames.
     - high
     - Once a ring stops on a failed writeback, no further writeback of it is sent and HEAD stays at the failed one. Its other handed-out descriptors are released without a writeback when they are done, and their status-0 frames are counted under the failed writeback's reason.
     - ``dv/unit/queue_mgr`` qm_wb_fault_rx, qm_wb_fault_rx_np, qm_wb_fault_rx_rd, ``dv/top`` rx_count_wb_fault
   * - DR-41
     - Software clears and then sets enable on a ring while busy is set. HEAD and TAIL go to 0, and the previous run's last writeback is then accepted and moves HEAD to 7. Once busy has cleared, software posts 3 descriptors, but HEAD already reports 7 as written back, and it moves backward when the new run's first writeback is accepted. When the enable is applied in the same cycle as that HEAD update, nothing says which of the two writes wins.
     - high
     - An enable written while busy is set is ignored, so the previous run has ended before HEAD and TAIL are cleared.
     - ``dv/top`` enable_while_busy. An enable in the cycle in which busy clears is not forced (known issues)
   * - DR-42
     - A ring fails a writeback while one of its descriptor reads has been sent and its completion is outstanding. Busy counts only DMA contexts and writebacks, so it clears at once. Software reuses the ring memory, re-enables the ring and posts new descriptors, and the old read's 8 descriptors then return into the new run. The read also still counts against the ring and function read limits and holds its pin.
     - high
     - Busy also stays set while a descriptor read of the ring is outstanding, and the data of a read that returns after the ring has stopped is dropped.
     - ``dv/unit/queue_mgr`` qm_wb_fault_rx and qm_wb_fault_tx, ``dv/top`` wb_fail_read_held
   * - DR-43
     - A writeback of 3 delivered frames is accepted by egress in the cycle in which its function's quiesce reaches the queue manager. It counts 3 as delivered at acceptance and 3 under VF disabled because the function quiesced before the writeback was sent, so 6 outcomes are counted for 3 frames. In the same way a writeback lookup that the translation unit refuses with reason 5 at the reset's start is counted once for the failed translation and once more at the quiesce.
     - medium
     - Egress acceptance decides. A writeback accepted before the queue manager's quiesce acknowledge counts its frames as delivered, and one not accepted by then is never sent and counts them under VF disabled. Each descriptor is counted once, when the queue manager releases it, so a writeback refused with reason 5 at the reset counts only through the failure.
     - ``dv/unit/queue_mgr`` qm_flr_pending, ``dv/top`` rx_count_vf_flr and rx_count_flr_sweep (FLR writes at 12 offsets 2 cycles apart around the writeback)
   * - DR-44
     - A pair's rings are disabled while three of its frames are in RX DMA contexts, and ``QMAP`` is rewritten from VF 1 to VF 2, which the register accepts because only disabled rings are required. Counting at the writeback charges the frames to VF 2, not to the function that the instance map gave. With valid cleared the pair is not served, the writeback is never sent, and the frames get no outcome.
     - medium
     - Open. Counts go on the row of the ring's owner when the frame is reported, not of the frame's own function (known issues).
     - None
   * - DR-45
     - A failed writeback covers a status-0 frame, a frame too long for its buffer that is already counted as no descriptor, and a frame whose data translation faulted that is already counted under its fault. The rule for frames whose writeback is never sent gives all three the writeback's fault reason, so two frames are counted twice. In the same way a frame that RX DMA aborts at a quiesce, and counts under VF disabled, is counted again if the queue manager counts every handed-out descriptor whose writeback will not be sent.
     - low
     - The queue manager counts status-0 frames only. RX DMA keeps counting the frames that it ends itself, in a context or at a quiesce.
     - ``dv/top`` rx_count_wb_fault, ``dv/unit/dma_rx`` dma_rx_quiesce and dma_rx_mixed
   * - DR-46
     - During a PF FLR a VF's descriptor read gets its last completion with EP in step 3, which discards completions. The read is still held, so the new rule logs a Poisoned TLP Received error, whose sticky status and header survive the reset. In a VF FLR the same completion can set the VF's Detected Parity Error after step 4 has cleared the VF's registers, so the first configuration read after the reset finds it set.
     - medium
     - A poisoned, UR or CA completion to a read of a function whose quiesce request is up, from step 1 to the end of step 4, gives no AER report, Status bit or message.
     - ``dv/unit/cpl_tracker`` cpl_quiesce_errors
   * - DR-47
     - A VF's read gets a poisoned completion. The new rule logs it in the function's own AER registers, but a VF has no AER capability, and the PF's AER registers hold the only Header Log and First Error Pointer. A later poisoned request to another VF must leave the first header in place.
     - medium
     - VFs have no AER capability. The PF's AER registers log a poisoned completion of any function with the completion's header under the first-error rules, and the function's own Status register takes its bits. The specification says so.
     - ``dv/unit/cpl_tracker`` cpl_errors and cpl_poison_stream, ``dv/top`` poisoned_tx_read
   * - DR-48
     - The PF's Parity Error Response is set and a PF ring's descriptor read gets a poisoned completion. The PCI Express Base Specification sets Master Data Parity Error (Status bit 8) as well as Detected Parity Error, and the new rule sets only bit 15, so Status reads 8000h where 8100h is required.
     - low
     - The PF's Parity Error Response (Command bit 6) is read-write, and with it set a poisoned completion to a read of any function also sets that function's Master Data Parity Error. VFs use the PF's bit.
     - ``dv/unit/cfg_space`` cfg_space_status, ``dv/top`` parity_error_response
   * - DR-49
     - The host holds back non-posted credits, and the queue manager's descriptor read for a VF waits on its new non-posted port. The VF's FLR starts while its posted port is empty. Nothing says that the acknowledge of step 1 covers both ports of a source, so the quiesce point can pass and the read can leave with the VF's requester ID once credits return. The translation unit's walk-read port behaves the same way while its record port is empty.
     - medium
     - Egress holds a function's quiesce and reset acknowledges while any of its 11 ports presents a request of the function, and each two-port source acknowledges only when neither of its ports holds one. No port withdraws a request.
     - Checker assertions of configuration space, the queue manager and the translation unit on every port, in every test. No test starves non-posted credits across a reset
   * - DR-50
     - A TX ring's writeback fails while one of its descriptors waits in a port queue that its MAC holds off and another waits as a whole frame in the frame buffer. Neither is in a TX frame context, so busy clears. Software reuses the buffers and the ring, and the held descriptor later reads a buffer that software has reused. For a PF ring that memory is then sent on the wire.
     - medium
     - Busy covers every handed-out descriptor that the queue manager has not yet written back or released. TX DMA reports a sent frame done once its last line has left the frame buffer, before its beats leave the port, so a frame in a held-off port is not covered after a failed writeback (known issues).
     - ``dv/unit/queue_mgr`` qm_wb_fault_tx and qm_wb_fault_tx_oor, ``dv/top`` wb_fail_bus_master and wb_fail_read_only. ``dv/top`` wb_fail_tx_held, which holds a frame in a held-off port at the failure, fails (xfail)
   * - DR-51
     - The last data write of an RX frame is accepted just before its function's quiesce. The done descriptor is still on its way from RX DMA to the queue manager when both units acknowledge, and it arrives after the queue manager's acknowledge. Dropped as late work, the frame gets no outcome. Counted on arrival, its count comes after the quiesce point that the counting rule names.
     - low
     - RX DMA acknowledges a quiesce only once its finished frames have left for the queue manager. The queue manager holds its acknowledge while RX DMA offers a report, and counts a report taken after its acknowledge before its reset acknowledge.
     - ``dv/unit/queue_mgr`` qm_flr_pending, ``dv/unit/dma_rx`` dma_rx_quiesce
   * - DR-52
     - A writeback of 4 delivered frames is accepted, its MSI-X message is sent within 16 cycles, and the host writes ``SNAP_CTRL`` at once. Nothing bounds the delay from the acceptance to the count, or makes the 4 frames count in one cycle, so the snapshot can leave out frames whose message the host has already had.
     - low
     - Each count event carries an amount, so the frames of one writeback are added in one cycle, and the queue manager shows a writeback's interrupt event only once its counts have been taken by the counters.
     - ``dv/unit/stats`` stats_qmgr_batches, ``dv/unit/queue_mgr`` qm_traffic_pf and qm_backpressure
   * - DR-53
     - The host withholds non-posted credits for more than twice ``CPL_TIMEOUT``. A descriptor read that holds its tag but waits at egress times out, and its tag leaves quarantine and is granted to another ring's read of the same function while the first read still waits, because a port may not withdraw a request. Both reads then leave with one transaction ID. A reset of the first read's function cannot reach its quiesce point before the credits return.
     - high
     - A read's completion timeout is counted from the cycle in which its header leaves, so a read that has its tag but has not left never times out. Egress withdraws a read of a function in reset or without Bus Master Enable, with no credit or slot, and the completion tracker ends it at once with no AER report and no quarantine.
     - ``dv/top`` held_read_rx_desc, held_read_tx_buffer and held_read_vf_flr, ``dv/unit/tlp_tx`` tlp_tx_quiesce_np_frozen, ``dv/unit/cpl_tracker`` cpl_unsent_no_timeout, cpl_sent_timeout and cpl_drop_done

A review of the Bus Master Enable, held read, error precedence and completion
attribute changes, made by reading the specification, the plan and the RTL
before the changes were built, found the cases in the next table. DR-54 to
DR-56 were shown at the ports of the RTL before the change, and the rest are
faults of the plan.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-54
     - Bus Master Enable of a function is cleared. An MSI-X event of the function still sends its message, a PF ring still reads and writes back descriptors, the PF's fault records and invalidation records are still written, and a walk that has started reads its later levels, up to about 1,500 cycles after the clear under a slow host.
     - high
     - Every source of requests tests the function's Bus Master Enable, and the specification gives the cycle from which each presents no new request. An MSI-X event sets its PBA bit as under Function Mask. The queue manager refuses a read or writeback and fails it as a failed one, with no fault record. Fault records are dropped and counted while the PF's bit is clear, and invalidation records wait until it is set. The walker tests the bit before every level and ends a refused walk with reason 5.
     - ``dv/top`` bme_msix_vf, bme_pf_ring, bme_fault_record, bme_inv_record, bme_walk_level and bme_random_1 to bme_random_3, with unit tests of the interrupt unit, the queue manager and the translation unit
   * - DR-55
     - A memory write with EP set to an address that no BAR covers, or to a function that is closed or in reset, is logged as Poisoned TLP Received, and Unsupported Request is not logged. A poisoned configuration request to a function that does not exist is handled in the same way.
     - low
     - TLP ingress tests EP only after the BAR hit, the open function, the size checks and the function's existence. Detected Parity Error is still set for a poisoned request reported as unsupported.
     - ``dv/top`` poisoned_unsupported, ``dv/unit/tlp_rx`` tlp_rx_poisoned, ``dv/unit/cfg_space`` cfg_space_status
   * - DR-56
     - A memory read with ID-Based Ordering set gets a completion with ID-Based Ordering set, although the block implements no IDO Completion Enable.
     - low
     - A completion carries the traffic class, relaxed ordering and no-snoop of its request, with ID-Based Ordering clear.
     - ``dv/top`` completion_attributes, ``dv/unit/tlp_tx`` tlp_tx_completion_attr
   * - DR-57
     - Non-posted credits are withheld, and the head of TX DMA's issue queue is a read of VF 3, whose Bus Master Enable is set. A read of VF 2 waits behind it with its tag, and VF 2 is reset. Egress withdraws only a presented read, so VF 2's read is neither sent nor withdrawn, and the reset waits until the host returns credits. The walker's one read register behaves in the same way.
     - high
     - Open. The specification states the limit in section Resets (known issues).
     - None
   * - DR-58
     - A TX read is first presented in the cycle after its function's Bus Master Enable falls, while egress holds a blind grant for TX DMA. Egress takes what a granted source presents, so the read is accepted and leaves.
     - high
     - Egress checks every accepted request one cycle after acceptance. A read of a blocked function is not passed to the framer, its slot and non-posted header credit are returned, and its drop notice is sent. No read of a blocked function is passed to the framer from W + 10.
     - ``dv/unit/tlp_tx`` tlp_tx_blind_blocked, ``dv/top`` bme_tx_queue
   * - DR-59
     - A withdrawn read ends with a timeout status. The walker turns it into reason 4 and writes a fault record with it, and TX DMA completes the frame with status 3, where the specification gives reason 5 and status 2 for a function without Bus Master Enable.
     - medium
     - The completion tracker ends a withdrawn read with a status of its own, apart from a timeout. On it the walker ends the walk with reason 5 and TX DMA gives the frame status 2, however soon the bit is set again, and a read that left and failed stays a read error. The queue manager's read pick passes over slots whose function lacks the bit, and those reads fail in place.
     - ``dv/top`` bme_tx_queue, bme_walk_shown, withdrawn_walk, withdrawn_tx_buffer and withdrawn_rx_desc, ``dv/unit/cpl_tracker`` cpl_drop_in_timeouts, ``dv/unit/dma_tx`` dma_tx_probe_withdraw and dma_tx_withdrawn_read, ``dv/unit/xlate`` xlate_master_random, xlate_master_reduced, xlate_master_withdrawn and xlate_master_timeout, ``dv/unit/queue_mgr`` qm_errors_withdrawn
   * - DR-60
     - At a PF FLR every unsent read is withdrawn, one a cycle, while completions of other reads finish in every cycle. A done queue of fixed depth either overflows, so a client and the outstanding count of step 3 wait for ever, or holds back the withdrawals at egress.
     - medium
     - A withdrawn read waiting for the done port is flagged on its tag, as a deferred finish is, so no done is lost and the bound is the number of tags.
     - ``dv/unit/cpl_tracker`` cpl_drop_done and cpl_drop_sent_same
   * - DR-61
     - The fault writer takes a record as soon as it is idle and then waits for the port that it shares with the MSI-X engine. A record taken just before the PF's Bus Master Enable clear would be written after it. An MSI-X message returned to the PBA after it has been presented would leave and stay pending, and be sent twice.
     - medium
     - The interrupt unit tests Bus Master Enable where it gives the port to a record or a message. A record that fails is dropped and counted, and a message that fails returns to the PBA. A presented TLP is never withdrawn.
     - ``dv/unit/irq`` irq_bus_master and irq_bus_master_fault, whose sweeps move the clear across the pick and the presentation
   * - DR-62
     - A PF RX ring's writeback is refused because the PF's Bus Master Enable is clear. Nothing ends the writeback, so busy never clears and the frames get no outcome.
     - medium
     - A refused writeback fails as a failed writeback does. The ring stops with its error bit, HEAD stays, and its frames are counted under VF disabled.
     - ``dv/unit/queue_mgr`` qm_bme_pf_wb, ``dv/top`` bme_pf_ring and bme_random_1 to bme_random_3
   * - DR-63
     - A notice from egress that finds no allocated, unsent tag is ignored. A register added in egress or a client would then leave the tag allocated for ever without any symptom, because an unsent tag never times out.
     - low
     - The tracker's checker asserts that every sent or drop notice outside a PF reset finds its tag allocated and unsent, and that no notice arrives while the PF's reset request is up.
     - The assertion, in every test of the tracker and the top level
   * - DR-64
     - A PF reset frees an unsent tag without quarantine. A read that is still queued in a source at the reset could later be presented with a tag that has been granted again.
     - low
     - Egress withdraws every presented read of a quiescing function, so a source's queue drains before the acknowledges of step 1. A sent notice in the last cycle of the reset is ignored (known issues).
     - Reading
   * - DR-65
     - A poisoned configuration request to a VF that does not exist is reported as an unsupported request, but its Device Status and Status bits are set in that VF, which keeps them until VF Enable is cleared.
     - low
     - Open (known issues). Any unsupported request to such a VF sets them, poisoned or not.
     - None
   * - DR-66
     - The specification would say that requests presented before a clear still leave, but a read that has not left is withdrawn. An invalidation record held while the PF's bit is clear breaks the 512-cycle record bound.
     - low
     - The specification gives, for a clear of Bus Master Enable or VF Enable, the cycle from which each unit presents no new request, says that writes presented before then still leave and reads are withdrawn, and that held records are written once the PF's bit is set again.
     - Reading
