..
   ==========================================================================
   implementation.rst
   Synthesis and layout on ASAP7
   ==========================================================================

==================================
Hobart-EP Synthesis and Layout
==================================

.. sectnum::

Flow
====

The block runs on one 450 MHz clock (2,222 ps) and targets ASAP7. Synthesis
uses the RVT cells of the slow corner and the platform's RAM macros, which the
RAM wrappers choose for arrays over 4,096 bits. Every build and unit is timed
against ``syn/constraints.sdc``. The tool of each step and its version are
listed in ``tools/README.rst``.

The whole design is too large for one layout, so ``make pnr`` lays out units
of ``hep_top`` one at a time. Each unit is synthesized and laid out under the
stock OpenROAD flow with ``syn/config.mk`` (``HEP_UNIT`` names the unit) and
the same SDC. Layout is timed at the WC and BC corners. A unit of more than
40,000 cells is laid out at a reduced size, set by a unit parameter in
``syn/config.mk``.

Timing rules
============

Two rules relate the timing of each unit alone to that of the whole design.

Port budgets
------------

A signal between two units leaves the sending unit, crosses the wires and
repeaters between the two unit outlines, and enters the receiving unit, all
in one cycle. Each unit is synthesized and laid out alone, so the SDC splits
the cycle into the shares given in the table below, which add up to the
period.

=================================================  =======  ==========  ===========================
Part of the path                                   Share    Time (ps)   Applied as
=================================================  =======  ==========  ===========================
Sending unit, clock edge to output port            40%      889         output delay of the unit
Wires and repeaters between unit outlines          15%      333         in both port delays
Receiving unit, input port to capturing register   40%      889         input delay of the unit
Clock jitter and skew between the units' clocks    5%       111         setup uncertainty
=================================================  =======  ==========  ===========================

Each port delay between units is the other unit's share plus the route
share, 1,222 ps, and the setup uncertainty takes the last 111 ps from every
path, so each unit is left exactly its 889 ps. The same uncertainty applies
inside the units. Hold has an uncertainty of 50 ps, for the skew between the
branches of the block's tree, because jitter does not move the edge that
launches and captures a hold check.

The ports of the block keep the delays of the controller and the MACs, which
take 40% of the cycle on their side. A unit port that is a block port keeps
the block port's name (``mac_*`` in ``hep_port``), so it takes the same delay
in a unit run. No share is kept for the wires from the block's pins to the
unit that uses them, so the units with block ports (``hep_tlp_rx``,
``hep_tlp_tx``, ``hep_cfg_space`` and ``hep_port``) must sit at the edge of
the block.

The table below gives the port delays of the SDC.

==============================  =============  =============
Ports                           Maximum delay  Minimum delay
                                (ps)           (ps)
==============================  =============  =============
Inputs from another unit        1,222          50
Outputs to another unit         1,222          -50
Inputs of the block             889            50
Outputs of the block            889            -50
==============================  =============  =============

Every output drives a load of 9.16 fF, which is 50 µm of signal wire at the
platform's 0.173 fF/µm and the input of a BUFx4 repeater outside the unit.
The same load stands for the inputs of the controller and the MACs. Every
input but the clock is driven by ``BUFx4_ASAP7_75t_R``, as by the last
repeater of a route. The driving cell is named without a library, so that
each corner takes the cell of its own library. After synthesis the layout
flow writes the constraints back out with the slow library named in every
driving cell line, and the later steps read that copy. The router still
times the BC corner with the fast library's cell, as a routed ``hep_stats``
showed (an input slew of 8.2 ps at BC against 17.9 ps at WC at
``mmio_reg_req_valid``, read by hand from the result of ``make pnr-stats``).
Timing views of a unit for each corner, which the flow does not make, must be
made from the SDC of the repository, not from that copy.

A signal that passes through a unit from an input to an output without a
register cannot meet both budgets, so every such path is registered in one of
the two units, or its own split is stated in the specification next to the
interface it belongs to.

Units that meet these budgets alone meet the clock together only if three
assumptions hold in the assembled block: every route between unit outlines
fits in 333 ps with its repeaters, the branches of the block's clock tree
reach the units within the uncertainty, and no port sees more load or weaker
drive than the SDC gives. The block has not been assembled or laid out, so
none of the three has been checked, and closure of the block at 450 MHz has
not been shown. A unit layout shows only that unit, under the budgets it was
laid out with. The synthesis of the whole design (section Synthesis) times the block only by
the synthesis estimate of wires and clock tree, with unit boundaries
flattened.

Selects by index
----------------

A value picked from a per-function or per-entry array by a loop of compares
(``for f ... if (func == f) flag = flags[f]``) is a priority chain as deep as
the array. Synthesis rebuilds such a chain as a tree in some runs and not in
others. In the first synthesis of the whole design, one such chain 65
functions deep in the translation unit missed the clock by 1.5 ns. The RTL
therefore never selects by a loop of compares. A select is written as an
index into an array padded to a power of two, so that no read passes the end
of the array and ``make elab`` stays clean, or as an AND-OR over a one-hot
decode.

Counter events
==============

Five sources send counter events to ``hep_stats``: the two ports, RX DMA, TX
DMA and the queue manager. An event carries a function, a counter and an
amount of 16 bits (``count_batch_t``). The queue manager counts RX delivered
when egress accepts a descriptor writeback, which reports up to 8 frames, and
counts the held frames of a quiescing function at once, so its amounts exceed
one. The other four sources send one frame an event, and the top sets their
amount to 1. The counter unit adds the amount to the low half of the counter
in the stage that added one before, so its pipeline and the snapshot slots
are unchanged. An amount must stay below 2^24, the low half of a counter.

The counter unit takes one event a cycle, in round robin over the five
sources padded to eight. Every RX frame ends in one event of a port, of RX
DMA or of the queue manager, and every TX frame in one of TX DMA, so both
ports at line rate of 256-byte frames (45.3 Mpps each, a frame every 9.9
cycles on each port) offer at most 4 events in 9.9 cycles, 40% of the slots.
A source holds an event until it is taken. The queue manager takes a
writeback commit only while its count queue of 4 entries has 2 free, so a
count is never dropped and a full queue holds the commits back. The queue
manager shows an interrupt event only while none of its counts waits to be
taken by the counter unit, which puts every writeback's count ahead of its
event.
``stats_line_rate`` (``dv/unit/stats``) offers each port's events every 9.93
cycles and those of RX DMA, TX DMA and the queue manager every 4.97 cycles
each, 81% of the slots, and no source fell more than 3 cycles behind its
schedule.

The queue manager keeps one 16-bit count per function of the RX frames that
were reported with status 0 and have no outcome yet. A report adds one, and a
commit subtracts the frames of status 0 in its writeback, with their count
under RX delivered or under the fault's reason. Once a quiescing function has
nothing left in the unit, its count is sent as VF disabled and cleared. A
function's count can reach every RX descriptor that its rings hold, 32,768
for 128 rings of 256.

A ring stopped by a failed writeback keeps, in the ring table, the stop, the
outcome of the failure and ``HEAD`` at the failure (17 bits a ring). Its
internal head moves on, because its later done descriptors are released
through writeback records that take no translation and send no write, and
their commits count under the outcome of the failure. Busy then follows the
internal head, and ``HEAD`` reads the kept value.

Timing exceptions
=================

The SDC holds one exception, which is listed below with its reason.

================================  ==============================================
Exception                         Reason
================================  ==============================================
False path from ``rst_n``         At the top, ``rst_n`` reaches the logic only
                                  through the reset synchronizer. In a unit
                                  layout the exception is removed before clock
                                  tree synthesis (``syn/reset_timing.tcl``), so
                                  recovery and removal from the unit's reset
                                  are timed once the net is buffered.
================================  ==============================================

Synthesis
=========

``make synth`` synthesizes both shipped builds at full size and prints the
latest paths of the synthesis estimate and the worst endpoints of each unit
(``syn/synth_paths.py``). The endpoint slacks are timed with ideal clocks and
wires estimated by fan-out, so they differ from the estimate that includes
the layout.

The table below gives both builds from the RTL of commit 394c014 under the
port budgets above (``make synth-default`` and ``make synth-lite``). The
estimate is the slack of the latest path with wires, clock tree and port
buffers estimated, and a positive figure or zero meets the clock.

=========  =========  ==========  ==========  ========  ==================================================
Build      Cells      Registers   Area (µm²)  Estimate  Latest path
                                              (ps)
=========  =========  ==========  ==========  ========  ==================================================
default    2,501,474  539,622     796,551     36        an admission queue entry of TX DMA into its ring
                                                        cap's fit flags
lite       1,915,904  378,202     708,525     24        the same path
=========  =========  ==========  ==========  ========  ==================================================

The default build of the merged RTL of commit 2c5b50a under the same SDC
(``make synth-default``) gave 2,540,672 cells (547,101 registers) and an
area of 802,149 µm², and met the clock by 14 ps by the estimate, on a path
from the queue manager's data intake into its set valid flag. It has 447
negative endpoints timed with ideal clocks, in TX DMA (144), the two ports
(192), the queue manager (74), the completion tracker (18), the counter unit
(10) and the translation unit (9). The worst is -271.7 ps in each port, from
the registered read address into the packet buffer macros, then -166.6 ps in
the translation unit's restart flags, -144.1 ps in TX DMA's ring cap fit
flags, -119.9 ps in the queue manager's held counts, -110.6 ps into the
counter unit's carry and -12.3 ps into the completion tracker's tag entries.

The default build of the present RTL, synthesized by ``make synth`` at commit
37b3549, gives 2,538,966 cells (547,679 registers) and meets the clock by 12
ps by the estimate of the layout. Endpoints timed with ideal clocks and
fan-out wires stay negative in TX DMA, the counter unit, the queue manager,
the completion tracker, the interrupt unit and the translation unit, worst
-174.3 ps into TX DMA's handover arbiter, -160.4 ps into the counter unit's
carry, -110.7 ps into the queue manager's register decode, -79.9 ps into the
tracker's tag entries, -62.7 ps into the moderation deadlines and -61.2 ps
into the walkers' restart flags. The lite build of the same commit gives
1,961,815 cells (386,416 registers) and meets the clock by 19 ps, worst -271.6
ps from each port's registered read address into the packet buffer macros and
-270.9 ps into a TX context's page. The number of negative endpoints was not
counted in this run.
The tables of endpoints below are of commit 394c014.

In the whole design the unit ports are inner nets, so the port budgets do not
apply. A path between units is timed from register to register, with its
wires estimated by fan-out and without the placement of the units, and the
setup uncertainty of 111 ps applies to it as to every path. The estimate of
each build therefore includes the paths between units, but not the
wires and repeaters between unit outlines that a layout of the block would
have.

Before the selects by index and the port budgets, the default build missed
the clock by 1,537 ps on the 65-deep select of the translation unit, and
synthesis then stopped trading area for time on the whole clock.

Some units keep endpoints with negative slack in the whole design, timed with
ideal clocks and wires estimated by fan-out. The estimate, which places
buffers on the nets, meets the clock in both builds. The worst endpoint of
each such unit is given below, and that of ``hep_dma_rx``, which had
negative endpoints in earlier runs. The figures move from run to run, because each run shifts
the netlist. The default build has 50 negative endpoints and the lite build
586, 514 of them in TX DMA.

=================  =========  =========  ==================================================
Unit               Default    Lite       Path
                   (ps)       (ps)
=================  =========  =========  ==================================================
hep_dma_tx         -106.0     -360.3     a port's frame scan into its next valid flag
                                         (lite: an admission queue entry into the ring
                                         cap's fit flags)
hep_stats          -79.4      -114.9     forward select into the carry
hep_xlate          -58.3      -84.6      the last walk start's function into the restart
                                         flags
hep_queue_mgr      93.5       -52.4      a ring's read view into its borrowed chunks
hep_cpl_tracker    102.6      -4.9       the sweep time into the age of a tag (lite: the
                                         retire scan into the free tag flags)
hep_dma_rx         46.7       23.1       a context's progress into the intake's claimed
                                         flags
=================  =========  =========  ==================================================

``make synth-unit-NAME`` synthesizes one unit alone with the same SDC, so
its ports take the budgets between units of the timing rules above. The
table below gives every unit at full size, from the RTL of commit 394c014
under the SDC of commit aba7b64, each synthesized on its own. The estimate
includes the layout, and the endpoint slack is timed with ideal clocks and
wires estimated by fan-out. The last column counts the endpoints with
negative slack.

=================  =========  =========  ==============  ========  ==============================================
Unit               Cells      Estimate   Worst endpoint  Negative  Worst endpoint path
                              (ps)       (ps)            ends
=================  =========  =========  ==============  ========  ==============================================
hep_acl            577,682    8          -29.4           1,102     register request into the action history
hep_cfg_space      12,352     119        56.8            0         a received error into the first AER stage
hep_classify       64,725     1          -115.7          1         the map's registered request into its written
                                                                   flag
hep_cpl_tracker    109,482    4          -176.8          225       a client release tag into the TX ready
hep_dma_rx         96,538     18         -176.8          1,727     ``cfg_func_ctrl`` into a context's progress
hep_dma_tx         500,260    23         -257.4          3,965     a completion done report into a context's open
                                                                   reads
hep_flow_table     216,625    5          -350.7          1,105     the engine state into the way RAM address
hep_irq            66,953     3          -378.6          11,949    ``cfg_func_ctrl`` into the moderation deadlines
hep_mmio           21,327     2          -165.8          199       ``irq_mmio_event_ready`` into the flags above
                                                                   the last event
hep_parser         13,885     26         -22.2           8         a beat into ``limit_s1``
hep_port           99,389     0          -1,243.3        79        RX stage 0 valid into the packet buffer's write
                                                                   address
hep_queue_mgr      398,388    12         -149.2          631       a fetch slot's function into the read
                                                                   allocation
hep_stats          13,888     10         22.1            0         register request into the register response
hep_tlp_rx         23,826     32         -154.2          449       ``cfg_func_ctrl`` into the UR FIFO
hep_tlp_tx         30,038     1          -160.9          23        a source request into the data credit room
hep_xlate          189,496    2          79.5            0         the last walk start's function into the walker
                                                                   states
=================  =========  =========  ==============  ========  ==============================================

Every unit meets the clock alone by the estimate, ``hep_port`` with 0.3 ps on
the forwarded beats (``port_peer_fwd_beat``), which pass from the flops of
the output queue through its read select to the port without a register.
Thirteen units keep negative endpoints. Most of them start at an input port,
whose path had 1,333 ps under the earlier split and has 889 ps now. The ideal clocks cost such a path the clock tree of its capturing
register, which the estimate credits, so the estimate is the nearer figure
for a layout. The worst endpoint of ``hep_port`` is the output of a
``NOR2x1`` that drives 321.8 fF of macro address pins, a net that synthesis
leaves for layout to buffer (OpenSTA by hand on the netlist of
``make synth-unit-port``, without wires).

The merged RTL of commit 2c5b50a, which holds the mends listed further
below and the other RTL changes of the same round, was synthesized unit by
unit again under the same SDC (``make synth-unit-NAME``), with the results
in the table below. Every unit meets the clock alone by the estimate, by 0 to
68 ps, and eleven units keep negative endpoints.

=================  =========  =========  ==============  ========  ====================================================
Unit               Cells      Estimate   Worst endpoint  Negative  Worst endpoint path
                              (ps)       (ps)            ends
=================  =========  =========  ==============  ========  ====================================================
hep_acl            577,682    8          -29.4           1,102     register request into the action history
hep_cfg_space      14,017     1          149.5           0         a received error into the first AER stage
hep_classify       64,725     1          -115.7          1         the map's registered request into its written flag
hep_cpl_tracker    108,883    33         -195.3          194       a client release tag into the TX ready
hep_dma_rx         97,516     0          -158.5          1,500     ``cfg_func_ctrl`` into the intake's claimed flags
hep_dma_tx         500,260    23         -257.4          3,965     a completion done report into a context's open reads
hep_flow_table     220,413    3          -300.6          54        register request into the result RAM's read address
hep_irq            67,357     3          -33.8           7         register request into the direct read data
hep_mmio           21,258     17         7.0             0         ``cfg_func_ctrl`` into the pending events
hep_parser         13,885     26         -22.2           8         a beat into ``limit_s1``
hep_port           101,212    3          -35.4           18        the delivery pick pointer into the offered block
hep_queue_mgr      426,918    30         -170.9          250       register request into the pair decode
hep_stats          14,362     12         100.3           0         register request into the register response
hep_tlp_rx         23,881     68         197.7           0         the decoded header into ``req_vf_high_s3``
hep_tlp_tx         31,590     0          -160.3          19        a source request into the data credit room
hep_xlate          189,152    5          28.4            0         a client release into the invalidation snapshot
=================  =========  =========  ==============  ========  ====================================================

The RTL of commit 394c014 synthesized under the earlier split gave negative
endpoints in six units: ``hep_irq`` (-96.8 ps, 91 endpoints), ``hep_dma_tx`` (-140.1 ps,
10), ``hep_flow_table`` (-51.0 ps, 432), ``hep_tlp_tx`` (-72.8 ps, 3),
``hep_queue_mgr`` (-20.6 ps, 1) and ``hep_cpl_tracker`` (-177.7 ps, 1). Its
estimates met the clock by 2 to 119 ps. The paragraphs below describe RTL
changes that were made for timing. Unless they name the present SDC, their
figures were measured under the earlier split.

At commit e624846, with eight egress sources, ``make synth-unit-tlp_tx`` gave
29,673 cells, an estimate of 9 ps and a worst endpoint of 89.6 ps. With the
eleven sources of commit 2a5ae78 it gave, under the earlier split, 31,604 cells, an estimate of 4 ps and
a worst endpoint of -48.1 ps, from a source's request through the index select
of the accepted request into the data room, with -47.5 ps around the class
taken. The accepted request is now formed as an AND-OR over the one-hot grant,
and both lowest picks of the round robin are formed before the choice between
them, which left 31,228 cells, an estimate of 3 ps and a worst endpoint of 60.3 ps at commit d5409f6.


At commit 814862a ``make synth-unit-queue_mgr`` gave 395,228 cells, an
estimate of 24 ps and a worst endpoint of -64.8 ps, from the slot functions
into the registered tag request, whose functions also fed the comparators of
the per-function read limit. The limit now reads its own copy of the slot
functions, which has no reset so that synthesis does not join it with them,
and the prefetch registers each returning line before it forms the buffers.
At commit 4261c43 (398,629 cells, an estimate of 12 ps and a worst endpoint
of -6.0 ps, from the chunk map's read row to the done bits) that path had
55.7 ps, and the completion line data, which had 132.9 ps into the prefetch
intake registers, now reach only the line register and the descriptor store
(508.2 ps from their valid, 1,189.3 ps from the data).

The outcome counts and the stop state of failed writebacks add about 27,000
cells and 5,900 registers. On commit 8905034, under the earlier split, the target gave 427,145 cells,
an estimate of 16 ps and a worst endpoint of -85.4 ps, from a staged
operation into a ring's completion count. On the RTL before them (commit
394c014) it gave 400,038 cells, an estimate of 3 ps and a worst endpoint of
-20.6 ps, into the shared-chunk count. The known issues list the negative
endpoints.

At commit 814862a, before the FIFO's push ready became a flop,
``make synth-unit-cpl_tracker`` gave 109,211 cells, an estimate of 12 ps and
a worst endpoint of 16.4 ps (the completion header to the tag entries), with
30.6 ps from a client release tag to the TX ready. ``make synth-unit-irq``
gave 66,587 cells, an estimate of 59 ps and a worst endpoint of -151.0 ps
(``cfg_func_ctrl`` to the pending flags). At commit 421be43 the tracker's
worst endpoint was -177.7 ps, from a client release tag into the TX ready,
and that of ``hep_irq`` -96.8 ps, into the pending flags. The tracker's allocation logic did not change between the two, and
a synthesis of commit 421be43 with the allocation stage of commit 814862a
gives the same figures, so the tracker's new worst endpoint comes from the
FIFO change alone (the TX pair free list), through a different netlist of
the TX ready, and was not traced further.

``hep_xlate`` kept an endpoint at -52.6 ps in the walker states until commit
ae59e8a. The path ran from an invalidation in lookup stage 2 through the
compare of its page range with each walker's page. The walkers now compare
the range while the command is in stage 1 and register the results, one for
each walker's page and one for each of the two pages that a walk started in
that edge can take. In stage 2 a walker that has just left idle takes the
result of its start's page, so that neither the command nor the start
decision passes through a compare on its way to the walker states.

``hep_dma_rx`` kept its worst endpoints on the 52-bit page numbers of its
contexts until commit 17ac292. A context's physical, I/O virtual and prefetch
pages now step in the cycle after the write that ends a page or after the
prefetch grant, from a flag of the context, so the prefetch grant and the
offset carry reach one flag instead of the page registers. Each step
increments the two 26-bit halves of the page side by side, and the carry of
the lower half selects the upper. The scheduler and the translation request
read a page no earlier than the cycle after its step, and a context with a
prefetch step pending asks for no prefetch. Descriptor and translation
responses reach the contexts through an input register, and each context
takes the quiesce of its function one cycle late. The count of accepted
writes whose payload is still ahead counts down when the last beat leaves the
output register, not when it loads, so that the egress data ready no longer
passes through the load enable of the 256-bit register. At commit 17ac292 the
page registers keep at least 646 ps of slack in ``make synth-unit-dma_rx``.

``hep_dma_tx`` kept endpoints at -142.6 ps from a context's pin release into
the busy flags of its lent pin numbers and at -128.8 ps from the frame pick
into the sender's count of lines at commit 10aca53. Its round-robin arbiters
over 64 contexts and 128 frame records found the first request through
priority chains of about 1,000 ps. The unit's arbiters now find it with
prefix OR trees and keep a mask of the requests above the last grant in place
of a pointer, which gives the same order of grants. The next frame of each
port waits in a register, loaded with its record and line count through an
AND-OR select on the one-hot grant, and a frame's count of lines is formed at
admission. The hand-over of a frame to its port's records, the release grant
of a pin slot and the busy flag of a lent pin number each pass through a
register, and the pages that a lookup moves on by are taken as the smaller of
two page counts, one of them formed from flops. The TX line-rate tests of the
unit and top level give the same figures within one frame of their windows,
and the 256-byte frames that cross a page are given in the known issues. At
commit afb44af the worst endpoints are -55.2 ps from a lookup answer into a
context's bytes left, -30.4 ps from the intake's head into the ring cap's fit
flags, whose logic is unchanged, and -4.3 ps into a hand-over arbiter's mask.
Between synthesis runs of nearly the same RTL the same endpoints moved by up
to 100 ps.

The worst endpoint of ``hep_port`` was not negative under the earlier split
because its netlist differed, not its logic. The packet buffer's write
enable and address were formed in the cycle of the write, from RX stage 0
and the free list, and each fans out to the 64 macros of the buffer. With the SDC of commit
fdc4d89, ``make synth-unit-port`` gave 541.9 ps at the worst buffer endpoint,
and its address passed one such net, behind a ``BUFx24``. Under the new SDC
it passes two of them in series, a ``NOR2x1`` on 321.8 fF and then an
``AO21x1`` on 320.0 fF (both netlists timed by hand in OpenSTA). The write is
now registered in front of the buffer, as the read already was.

The table below gives the endpoints that were mended in the RTL, each before
and after, from ``make synth-unit-NAME`` under the SDC of commit aba7b64.
"After" is the worst endpoint that the old path's capturing registers reach
now, or that the new register in front of them reaches.

=================  ===============================================  ==========  ==========
Unit               Endpoint and mend                                Before      After
                                                                    (ps)        (ps)
=================  ===============================================  ==========  ==========
hep_port           RX stage 0 valid into the buffer's write         -1,243.3    1,570.9
                   address, write registered
hep_port           ``dmarx_port_release_valid`` into the release    -127.2      543.0
                   queue's ready, release registered
hep_irq            ``cfg_func_ctrl`` into the moderation            -378.6      205.0
                   deadlines, controls registered
hep_irq            ``cfg_func_ctrl`` into ``engine_state_q``        -187.1      321.9
hep_irq            ``cfg_func_ctrl`` into ``pending_q``             -171.6      231.3
hep_irq            register request into the moderation's read      -32.2       392.8
                   index, index taken in every cycle
hep_mmio           ``irq_mmio_event_ready`` into the mailbox        -165.8      530.8
                   event flags, load only when empty
hep_mmio           ``cfg_func_ctrl`` into ``pending_q``, drop by    -118.6      312.1
                   the acknowledge alone
hep_flow_table     ``cfg_func_ctrl`` into ``discard_count_q``,      -127.9      152.8
                   PF reset registered for the GO
hep_tlp_rx         ``cfg_func_ctrl`` into the UR FIFO, push         -154.2      1,317.9
                   registered
=================  ===============================================  ==========  ==========

The mended units then give these worst endpoints: ``hep_port`` -35.4 ps
(18 endpoints, the delivery pick pointer into the offered block, -36.4 ps
before), ``hep_irq`` -33.8 ps (7, a register request into the direct read
data), ``hep_mmio`` 7.0 ps, ``hep_tlp_rx`` 197.7 ps and ``hep_flow_table``
-300.6 ps (54, a register request into the result RAM's read address, -83.5
ps before). The flow table's engine state into the way RAM address has
60.7 ps with no change to its logic, from a different netlist of the same
nets. ``hep_acl`` (-16.3 ps into ``rule_mask_q``) and ``hep_parser``
(-22.2 ps into ``limit_s1``) are unchanged.

Layout of units
===============

``make pnr`` runs every unit in ``PNR_UNITS``, one after another, and fails
at the end if any of them failed. ``make pnr-UNIT`` runs one. A unit passes when every net is routed, the router reports no DRC violation,
and setup and hold slack are not negative at either corner.
``syn/pnr_report.py`` prints these figures and the cell count after layout.
It fails on a missing report, a missing figure or path group of the clock,
and any line of its reports, or count line of the router's log, that it
cannot read.

The RAM macros have their signal pins on one edge, on M4, 24 nm deep, and
their own M4 supply straps end 24 nm behind the pins. Where an M5 track
crosses a pin, the router lands its via on the pin, and the M4 enclosure of
that via reaches the end-of-line and corner spacing of the straps. Neither
shape can move, so the router cannot clear these faults. Without the step
below, ``make pnr-stats`` ended with 2,209 violations, most of them of this
kind, and ``hep_mmio``, which holds the same macro, with 345. After macro
placement, ``syn/macro_align.tcl`` therefore moves each macro by less than
half a track, so that its pins lie on M4 tracks and midway between M5 tracks,
and the router enters them from outside the macro.

The move alone left ``make pnr-mmio`` with 3 violations at one pin of a
mailbox macro. There the router put the via on the M5 track just behind the
pin, inside the macro edge, where its enclosure again meets a strap. The same
script therefore places a V4 blockage along each pin row, from 34 nm to 72 nm
inside the macro edge. It covers that track and keeps one cut spacing (34 nm)
from the via on the track outside the edge. With the blockage
``make pnr-mmio``, ``make pnr-stats`` and ``make pnr-dma_rx`` end with 0
violations, also in the runs of the table below.

``hep_tlp_tx`` chooses each egress grant one cycle ahead, from registered
copies of the requests presented in the cycle before, so the request and
grant handshake has a register on each side of the boundary. A source's
request reaches only registers of egress, and ``tlptx_src_req_ready`` is the
grant register itself, which also holds the link state of the cycle before.
A request is accepted at the earliest in the second cycle after it is first
presented. A source that has just been served is granted again without its
next request in view when no other source waits and every class has credits
for the largest request, so one source still gets one acceptance per cycle.
Such a blind grant is counted as taking the largest request of every class
until the acceptance is known.

Egress takes requests from the eleven ports below in one round robin. Each
port carries one TLP class, so a request that waits for the credits of its
class holds back no request of another class from the same unit. The bound
checkers of ``hep_cfg_space``, ``hep_queue_mgr`` and ``hep_xlate`` assert the
class of each of their ports.

=======================  =================  =================================  ==========
Port                     Unit               Requests                           Class
=======================  =================  =================================  ==========
``EG_SRC_RX_CPL``        ``hep_tlp_rx``     Completions of unsupported         Completion
                                            requests
``EG_SRC_CFG_CPL``       ``hep_cfg_space``  Configuration completions          Completion
``EG_SRC_MMIO``          ``hep_mmio``       Memory read completions            Completion
``EG_SRC_QMGR_WB``       ``hep_queue_mgr``  Descriptor writebacks              Posted
``EG_SRC_DMA_RX``        ``hep_dma_rx``     Frame data writes                  Posted
``EG_SRC_DMA_TX``        ``hep_dma_tx``     Frame buffer reads                 Non-posted
``EG_SRC_XLATE_WALK``    ``hep_xlate``      Page table reads                   Non-posted
``EG_SRC_IRQ``           ``hep_irq``        MSI-X messages                     Posted
``EG_SRC_CFG_MSG``       ``hep_cfg_space``  Error messages                     Posted
``EG_SRC_QMGR_RD``       ``hep_queue_mgr``  Descriptor reads                   Non-posted
``EG_SRC_XLATE_RECORD``  ``hep_xlate``      Invalidation completion records    Posted
=======================  =================  =================================  ==========

A source's data ready (``tlptx_src_data_ready``) is decoded from the head of
the gather queue and the push ready of the payload FIFO. When that ready still
carried ``rst_n``, the layout that times the reset missed setup on the path
from the ``rst_n`` port to this output by 136.1 ps at WC and 71.8 ps at BC, so
the ready was taken from the FIFO count instead. The FIFO's ready is now a
flop (see below).

``hep_dma_rx`` registers ``dmarx_port0_frame_ready`` and
``dmarx_port1_frame_ready``. Each is chosen in the cycle before, from the
function that the port presents then, so that no path runs from a port's
offer or from ``cfg_func_ctrl`` to a ready in one cycle. This relies on each
port showing the function of an offer from the cycle before its valid and
holding it while the offer stands, which ``hep_port_deliver`` does (the offer
passes through a read state first), and which the bound checker of
``hep_dma_rx`` asserts. Taken frames wait in an intake queue of two, so a port
can be ready again in the cycle after a take. The payload beats to egress
leave through an output register, and the packet buffer read is offered
whatever the port's ready.

``rst_n`` reaches a unit alone with the budget of an input, and the reset
hook times it from clock tree synthesis on, so a path from ``rst_n`` through
a FIFO's ready to an output port cannot meet the port budgets. The first
layout of ``hep_irq`` missed setup by 88.7 ps at WC on such a path, from
``rst_n`` to ``irq_qmgr_event_ready``. The push ready of ``hep_fifo`` is
therefore a flop, which reset clears and which holds whether the FIFO will
have room in the next cycle. It opens in the second cycle after reset, and a
FIFO accepts its first push there. ``clear_i`` still closes both ports in its
own cycle, through one gate after the flop, so every caller drives it from a
flop (the queue manager's PF reset register is the only one). ``hep_irq``
(both event readies), ``hep_classify`` (``cls_flow_lookup_valid``),
``hep_port`` (``port_peer_fwd_ready`` and ``port_dmatx_ready``), the queue
manager's done readies and ``hep_tlp_tx`` (``tlptx_src_data_ready``) take
these outputs from the FIFO's ready. Before, each of them kept a flop of its
own beside the FIFO count for the same purpose, with the same timing of the
first transfer after reset.

Reduced sizes
-------------

The units below are laid out at a reduced size. Each size parameter
defaults to the shipped size, so the top and the default build are
unchanged, and the reduced value is the one of the unit's row in
``syn/config.mk``. Every parameter scales one structure, and the reduced
build keeps every structure of the full one.

===================  =============  =======  ======  ==================================================
Unit                 Parameter      Default  Layout  Structure it sets
===================  =============  =======  ======  ==================================================
``hep_irq``          ``VFS``        64       16      VFs with MSI-X entries, PBA bits and moderation
                                                     windows (32 PF vectors and 8 per VF)
``hep_classify``     ``MAP_VLANS``  4,096    512     VLAN IDs per port in the instance map
``hep_port``         ``BLOCKS``     256      16      256-byte blocks of the packet buffer, with the
                                                     free list, chains, owners and frame queues
``hep_port``         ``FUNCS``      65       16      functions with a buffer share and a delivery list
``hep_cpl_tracker``  ``TX_TAGS``    80       8       TX DMA read tags
``hep_cpl_tracker``  ``DESC_TAGS``  32       16      descriptor read tags and their line pairs
``hep_cpl_tracker``  ``WALK_TAGS``  16       8       page walk read tags
``hep_cpl_tracker``  ``TX_LINES``   384      32      completion buffer lines of TX DMA
``hep_cpl_tracker``  ``FUNCS``      65       16      functions with an outstanding read count
===================  =============  =======  ======  ==================================================

At a reduced size a unit behaves as follows where the full size would do
more. ``hep_irq`` gives a function past ``VFS`` no vectors, so its table
and PBA read 0 and its events are taken and dropped. ``hep_classify`` keeps
the register numbering of the full map (``port * 4096 + vlan``), ignores
writes above its last VLAN, reads them as 0, and misses the lookups of those
VLANs. ``hep_port`` counts a function at or past ``FUNCS`` as over its
share, so its delivered frames are dropped with reason overflow, and its
``PB_CAP`` reads 0. A 16-block buffer holds at most 4 KB, and the unit
tests at this size keep frames below 2 KB. ``hep_cpl_tracker`` counts no
outstanding reads for a function at or past ``FUNCS``. The clients of the
unit testbench at this size use only tags, lines and functions within it.

Layouts of the present RTL
--------------------------

Every unit of ``PNR_UNITS`` was laid out under the SDC of the timing rules
above (``make pnr-UNIT``) and its routed netlist proved equal to its RTL
(``make equiv-UNIT``). Thirteen units were run on the sources of commit
da8128f, whose RTL and layout settings of those units are those of the
present tree. ``hep_classify`` was run on commit c920356, ``hep_flow_table``
on commit 728c115 and ``hep_dma_tx`` on commit f223ed7 (RTL of commit 8131412), each the
present RTL of its unit. The table below gives the results. Cells are
counted after synthesis and after layout, hold buffers included, and macros
are counted apart. Slacks are the worst of each kind in picoseconds at the
end of the flow.
Every unit passes, with every net routed and no router DRC violation, and
every proof passes. ``make synth`` and then ``make pnr`` also ran from a clean
clone of commit 37b3549 on eight cores, in 21 and 65 minutes beside a CI run,
passed, and gave each unit the same figures as the table.

===============  ==========  =========  =======  ===============  ===  ========  =======  ========  =======  ======  ===========
Unit             Size        Synthesis  Layout   Nets routed      DRC  WC setup  WC hold  BC setup  BC hold  Result  Equivalence
===============  ==========  =========  =======  ===============  ===  ========  =======  ========  =======  ======  ===========
hep_parser       full        13,621     26,665   27,257/27,257    0    108.1     64.6     524.6     8.0      pass    pass
hep_cfg_space    full        14,163     25,191   27,205/27,205    0    248.7     73.0     596.4     8.6      pass    pass
hep_mmio         full        21,377     35,307   36,611/36,611    0    48.5      71.7     503.7     8.3      pass    pass
hep_stats        full        13,540     21,013   22,187/22,187    0    115.4     71.8     538.3     7.6      pass    pass
hep_tlp_rx       full        23,382     41,569   42,510/42,510    0    256.8     63.2     572.8     6.1      pass    pass
hep_tlp_tx       full        33,144     60,224   68,049/68,049    0    20.9      71.0     493.6     6.3      pass    pass
hep_dma_rx       8 contexts  50,522     78,845   82,034/82,034    0    16.1      63.5     490.1     7.4      pass    pass
hep_acl          16 rules    39,582     58,668   59,059/59,059    0    204.3     73.8     574.3     8.7      pass    pass
hep_irq          16 VFs      33,535     52,928   53,483/53,483    0    39.9      59.0     466.9     1.0      pass    pass
hep_classify     512 VLANs   36,441     67,438   68,428/68,428    0    221.8     75.3     568.3     8.2      pass    pass
hep_port         16 blocks   37,702     80,759   83,441/83,441    0    92.8      71.5     506.2     6.6      pass    pass
hep_cpl_tracker  32 tags     38,080     67,983   71,090/71,090    0    28.2      59.9     449.9     4.9      pass    pass
hep_flow_table   32 buckets  57,276     85,030   89,200/89,200    0    258.3     69.4     568.7     5.0      pass    pass
hep_xlate        4 walkers   69,773     104,284  105,759/105,759  0    113.4     74.0     510.4     8.7      pass    pass
hep_queue_mgr    8 pairs     148,558    220,779  225,847/225,847  0    58.0      70.5     490.4     1.2      pass    pass
hep_dma_tx       reduced     182,416    304,521  309,260/309,260  0    17.4      61.5     415.9     10.7     pass    pass
===============  ==========  =========  =======  ===============  ===  ========  =======  ========  =======  ======  ===========

The references of the proofs hold unknowns of the kinds given in section
Equivalence: x constants, x of an array index, the read data of flop FIFOs
(``pop_data_o``), and in ``hep_irq`` a read past the last moderation setting
held in flops.

In a unit layout hold repair aims 10 ps past zero (``HOLD_SLACK_MARGIN`` in
``syn/config.mk``), and 20 ps in ``hep_dma_tx``, because detailed routing
moves the repaired paths after the last repair. The repair after clock tree
synthesis stops at a cap of 20 % new buffers, and ``hep_parser``,
``hep_classify``, ``hep_port``, ``hep_tlp_rx`` and ``hep_dma_tx`` reached that
cap with thousands of ends still short of hold, so these take a second hold
repair with a cap of 60 % (``syn/hold_repair.tcl``). Most of the growth from
synthesis to layout is hold buffers. A unit input arrives 50 ps after the
ideal edge, while its capturing register sees the clock only after the unit's
own tree, so hold repair pads every input path, and that padding comes out of
the input's 889 ps for setup. The units therefore take an input that fans out
into deep logic into a register at the boundary, and keep inputs off load
enables and macro pins, as described below.

The flow table takes the reset and enable bits of ``cfg_func_ctrl`` and the
register request into registers at its boundary, the request in every cycle,
and loads its stage 1 lookup key in every cycle. Before, the function reset
reached the result counts, heads and generation state through
``func_clear``, the register request reached the result pop and the result
RAM's read address through the stage 0 decode, and the lookup valid reached
the load enable of the 304 key flops, and the layout missed WC setup by
59.8 ps over 179 endpoints. A register read now answers three cycles after
the request, within the register bus limit, and a reset is acknowledged a
cycle later. The acknowledge also takes the request from the port, so it
still falls in the cycle after the request.

The function RAM of the classifier's instance map takes its write data from
a register of its own, loaded in the same cycle as the request register, so
write timing at the ports is unchanged. From the request register, which sits
at the request port, the data reached the eight RAM macros on one wire of
about 135 um, and hold at their data pins rested on that wire's delay. The
estimates before routing put that delay at 131 ps after placement and 75 ps
after global routing, and the routed wire had 30 ps, so the layout missed BC
hold by 16.6 ps at 11 pins that no repair had touched. The new register is
placed beside the macros and hold repair pads its paths with cells.

TX DMA takes the register request, each bit of ``cfg_func_ctrl`` and the
completion tracker's done report into registers at its boundary. ``TX_PORT``
therefore takes effect one cycle after its write, and a read of it answers
two cycles after the request. The move takes the registered done at once when
its queue is empty. The line and tag counts of the TX share are loaded with
one of two sums formed from registers, which the load of a read selects,
because the load follows the tracker's tag ready. The unit's clock tree may
be skewed by up to 300 ps where a data path gains from it, as in the queue
manager, because with a balanced tree of about 365 ps the logic from the
parking queues to ``dmatx_qmgr_func_hold`` left those outputs 3.8 ps short
of their budget. A version in which that output left a flop loaded from the
next state of the queues missed by 30.4 ps inside the unit, and was not kept.

No input port of the queue manager reaches a register's load enable or a
macro pin. The descriptor fetch loads its read request in every cycle in
which no read waits for egress and applies a tag grant as the last choice of
a slot's state. A writeback record takes its pin handle from the translation
port in every cycle in which it waits for its translation, and its write
request to egress comes from registers. The descriptor store is written from
registers one cycle after the line returns, and a descriptor is read only
after its read has retired. A register without a reset kept in a block with
an asynchronous reset takes ``rst_n`` as its load enable, which puts the
reset on a data path, so such registers sit in blocks of their own.

Earlier layouts
---------------

The table below gives each unit that was laid out. Each row was measured by
``make pnr-UNIT`` for its unit (``make pnr-stats`` for ``hep_stats``), at the
size given by its row in ``syn/config.mk``. The rows of ``hep_parser``,
``hep_cfg_space``, ``hep_mmio``, ``hep_stats``, ``hep_tlp_rx``
and ``hep_acl`` were measured on the RTL of commit 3703df1, the row of
``hep_dma_rx`` on that of commit 17ac292 and the row of ``hep_dma_tx`` on
that of commit afb44af. The rows of ``hep_tlp_tx``, ``hep_irq`` and
``hep_cpl_tracker`` were measured on commits 421be43, 58e64d3 and cc29c72,
and the row of ``hep_queue_mgr`` on commit f6976e0, after the FIFO's push
ready became a flop. Every row of this table was laid out under the earlier
split of 889 ps for unit outputs and 1,333 ps for unit inputs, without
uncertainty, load or drive. Cells are counted after synthesis and after
layout, hold buffers included, and macros are counted apart. Slacks are the
worst of each kind in picoseconds at the end of the flow.

===============  ==========  =========  =======  ===============  ===  ========  =======  ========  =======  ======
Unit             Size        Synthesis  Layout   Nets routed      DRC  WC setup  WC hold  BC setup  BC hold  Result
===============  ==========  =========  =======  ===============  ===  ========  =======  ========  =======  ======
hep_parser       full        13,553     17,355   17,947/17,947    0    607.2     37.9     740.4     26.5     pass
hep_cfg_space    full        12,472     17,756   19,760/19,760    0    423.0     30.7     645.4     23.9     pass
hep_tlp_rx       full        23,340     30,486   31,427/31,427    0    242.6     55.2     556.3     28.5     pass
hep_tlp_tx       full        30,155     41,665   47,398/47,398    0    181.4     50.3     546.3     26.2     pass
hep_stats        full        13,458     16,405   17,247/17,247    0    329.2     62.7     603.6     14.3     pass
hep_mmio         full        21,313     25,943   27,247/27,247    0    502.4     50.9     688.1     17.8     pass
hep_dma_rx       8 contexts  50,530     64,463   67,671/67,671    0    235.9     58.3     559.8     13.6     pass
hep_acl          16 rules    39,630     45,251   45,642/45,642    0    550.6     44.5     704.4     20.0     pass
hep_irq          16 VFs      32,542     39,711   40,202/40,202    0    220.6     55.6     568.4     28.3     pass
hep_classify     512 VLANs   36,606     48,510   49,500/49,500    0    298.3     62.0     577.5     13.4     pass
hep_port         16 blocks   36,079     55,771   58,453/58,453    0    77.0      44.8     487.4     0.6      pass
hep_cpl_tracker  32 tags     38,351     53,132   56,223/56,223    0    230.7     45.2     470.6     7.0      pass
hep_flow_table   32 buckets  57,452     80,265   84,426/84,426    0    125.8     20.1     521.2     14.5     pass
hep_xlate        4 walkers   68,839     82,391   83,867/83,867    0    197.7     50.3     525.2     14.0     pass
hep_dma_tx       reduced     177,852    216,346  221,089/221,089  0    11.9      60.0     418.4     14.6     pass
hep_queue_mgr    8 pairs     136,874    191,865  195,837/195,837  0    -6.1      41.4     440.8     18.0     fail
===============  ==========  =========  =======  ===============  ===  ========  =======  ========  =======  ======

``hep_acl`` is laid out with 16 of its 256 rules, where synthesis gives
39,630 cells, just under the limit of one layout. ``hep_dma_rx`` at 8
contexts has grown to 50,530 cells after synthesis, and its layout took
10 minutes on two cores of a loaded machine. Its layout before the
translation context field of the package grew from 6 to 7 bits (commit
3703df1) gave 48,481 cells after synthesis and 62,134 after layout, and
passed as well.

``hep_irq``, ``hep_classify`` and ``hep_port`` are laid out at the reduced
sizes given above (``hep_port`` with 16 functions as well). At full size
``make synth-unit-NAME`` gives 66,587, 63,208 and 99,457 cells at commit
6c29f1e, after the readies above were taken from flops. The
``hep_irq`` row was measured at commit fa0fbad, and the ``hep_classify`` and
``hep_port`` rows at commit 6c29f1e, each with the RTL of its unit as it
stands at commit 6c29f1e. The first layout of ``hep_irq``, before its
readies were taken from flops, routed every net without violations but
missed setup by 88.7 ps at WC and 47.4 ps at BC, on the path from ``rst_n``
to ``irq_qmgr_event_ready``.

``hep_cpl_tracker`` is laid out with 8 TX, 16 descriptor and 8 walk tags,
32 TX lines and 16 functions, last from the sources of commit cc29c72. Its
parameters already existed for the formal harness, and they leave the default
build as it is (109,136 cells at commit 421be43). The descriptor tags stay at 16, because the line
pairs of 8 tags (4,096 bits in each bank) would fall to flops instead of a
RAM macro and give more cells than 16 tags do.

``hep_flow_table`` is laid out with 32 buckets in each sub-table, from the
sources of commit f25f5ba (``make pnr-flow_table``). ``hep_xlate`` is laid
out with 4 walkers, 8 walk cache entries, 8 waiters and 4 pin slots for each
client, from the sources of commit 10aca53 (``make pnr-xlate``). Both stay
above 40,000 cells, as the size parameters below explain, and both layouts
pass.

``hep_queue_mgr`` was laid out once at its row of ``syn/config.mk`` (8 pairs,
256 chunks, 79 macros), from the sources of commit e743fc8, although it
stays above the 40,000 cells of one layout. Every net was routed with no
violation and hold was met, but setup missed at both corners. The worst
endpoints are output ports against their 889 ps budget
(``qmgr_dmatx_done_ready`` and ``qmgr_dmarx_done_ready`` at -478.2 ps WC,
then the line read and tag release of the fill), and the completion line
data into the prefetch intake registers (-274.0 ps WC).

For the second round these paths were registered. The done readies
(``qmgr_dmarx_done_ready`` and ``qmgr_dmatx_done_ready``) now come from a
flop that reset clears, the PF clear and the counts of the two done queues,
and the queue pushes are gated by the same readies, as in ``hep_irq``. Done
reports are taken from the second cycle after reset. The fill issues each
line read into an output register (``qmgr_cpl_rd_valid`` and
``qmgr_cpl_rd``), so a line returns three cycles after the fill issues it
and still two after the read leaves the unit. The tag of a closed slot is
released from a register (``qmgr_cpl_release_valid`` and
``qmgr_cpl_release_tag``) one cycle after the slot closes. The prefetch
counts the extra read stage as a line in flight when it grants room for a
line read.

The layout of this round was run on commit 3eba6d8, which also registered
each returning line in the prefetch before the buffers of its descriptors
were formed, to split the path from the line data into the intake
registers. With that split, the seed of ``event_qm_xlate_hold_busy``
(``dv/formal/sim/queue_mgr_event``) left every ring with posted descriptors
when the test's drain time ran out, so the split was taken back. The rings
were still handing out, slowly, and no read waited for a tag, so the cause
is not that of the undrained rings with fewer descriptor tags (known issues,
queue manager drain under a held translation port). The split is now in
again, and the seed passes with it. One ring hands out a descriptor every
9.63 cycles in ``qm_one_ring_rate`` with the split (``make test``),
against 9.65 without it and 9.85 with it at commit 3eba6d8.

After clock tree synthesis the layout of commit 3eba6d8 showed one more such
path, from ``rst_n`` to ``qmgr_dmarx_desc_req_ready`` (-245.8 ps WC). The
descriptor request ready now leaves from a flop that reset clears and the
waiting entry count, and requests are taken from the second cycle after
reset. This change has not been laid out.

The second layout (``make pnr-queue_mgr`` on commit 3eba6d8) synthesized to
135,175 cells, 25,334 of them registers. After clock tree synthesis and
repair its worst setup slack at WC was -245.8 ps, on the path above, with a
total of -34,788.5 ps. Global routing then ended with congestion
(GRT-0116), worst in the strip beside the descriptor store macros at the
left edge of the die, where 3,902 nets cross an edge of 3,948 tracks. The
flow stopped there, before detailed routing, so that layout has no row in
the table. No second proof of equivalence was run.

In the third round only the layout settings of the unit changed at first. In a
floorplan with a core utilization of 40 % and macro halos of 2 µm, the macros
were packed with channels of about 3 µm in front of their pin edges.
``syn/config.mk`` now gives ``hep_queue_mgr`` a core utilization of 30 % (a
die 354 µm square in place of 307 µm) and macro halos of 6 µm across and 4 µm
along the rows. At these settings global routing leaves no gcell edge short of
tracks, and the router ends with no violation.

The first layout at these settings, on the RTL of commit 814862a (the stages
of ``make pnr-queue_mgr`` run one at a time), synthesized to 132,723 cells and
had 178,373 after layout, with 79 macros. All 182,342 nets were routed with no
violation, hold was met at both corners (30.9 ps at WC, 11.5 ps at BC) and
setup at BC (377.3 ps), but setup missed at WC by 68.0 ps, with a total of
-4,904.3 ps over 95 endpoints. The flow took about 45 minutes on two cores.
The balanced clock tree reaches every register 500 to 550 ps after the clock
port, which leaves an output with logic behind its register little of its 889
ps budget. 84 of the endpoints were ``qmgr_tlptx_req`` and
``qmgr_tlptx_req_valid``, which pass through the record select of the
writeback and the select between writeback and descriptor read. The others
were the prefetch intake registers (-43.0 ps), one bit of the TX done FIFO
(-9.2 ps) and two bits of ``qmgr_dmatx_desc`` (-0.7 ps). In trials of clock
tree synthesis alone on the placed design, sink clusters of up to 64
registers, a longer distance between tree buffers and slew targets of 60 ps
and 90 ps moved the latency of the tree by less than 40 ps.

The final layout of the round therefore lets the clock tree be skewed by up to
300 ps where a data path gains from it (tools README, section 3.4). It was run
on commit 20c2f5f, which holds the RTL of commit eadddf7 (descriptor tags
taken in ring order). The prefetch intake path was not registered in that RTL.
It is registered from commit 4261c43 on, and no layout has run on that RTL.
Every one of its 188,913 nets was routed with no violation, and hold and BC
setup were met, but setup missed at WC by 73.4 ps, with a total of -427.8 ps
over 13 endpoints (``make pnr-queue_mgr``, 37 minutes on two cores). The
outputs of the TLP TX request now meet their budget. Nine of the endpoints are
the prefetch intake registers, fed from the completion line data (-73.4 ps),
and the others are a pair register of the register decode (-35.0 ps), two bits
of the TX done FIFO and one writeback address (no worse than -9.7 ps). The
No proof of equivalence was run on it, because it did not pass.

One more layout at the same settings ran on commit f6976e0, whose RTL
registers the prefetch intake and takes the FIFO's ready from a flop. It
synthesized to 136,874 cells and had 191,865 after layout, with 79 macros.
Every one of its 195,837 nets was routed with no violation, hold was met at
both corners (41.4 ps at WC, 18.0 ps at BC) and setup at BC (440.8 ps), and
setup at WC missed by 6.1 ps at a single endpoint, bit 29 of a writeback
address register (``u_wb.addr_q``), which the adder of the ring's base and
offset feeds (``make pnr-queue_mgr``, 48 minutes on two cores). The table
above gives this layout, the best of the three rounds.

``hep_flow_table`` and ``hep_xlate`` take the size parameters in the table
below. Each default is the package size, which the top keeps, so the default
build is the same design. The reduced values are the rows of
``syn/config.mk``, and the unit tests named run the unit at those values.
Every value is a power of two from 2 (16 for ``BUCKETS``) up to the
default, and a value outside that range stops elaboration.

==============  ==========  ==================================  =======  =======  ===========================
Unit            Parameter   Sets                                Default  Reduced  Unit tests at reduced size
==============  ==========  ==================================  =======  =======  ===========================
hep_flow_table  BUCKETS     buckets of each sub-table, so the   2,048    32       ``flow_reduced``,
                            depth of the way RAMs and the                         ``flow_reduced_displace``
                            occupancy flops
hep_xlate       WALKERS     table walkers                       16       4        ``xlate_reduced``,
                                                                                  ``xlate_reduced_parallel``,
                                                                                  ``xlate_reduced_pin``,
                                                                                  ``xlate_reduced_cache``
hep_xlate       WALK_CACHE  walk cache entries                  64       8
hep_xlate       WAITERS     waiter table entries                32       8
hep_xlate       PIN_CTXS    pin slots of each client, one per   128      4
                            context, and at most the client's
                            own count (128 for TX DMA, 64 for
                            the others)
==============  ==========  ==================================  =======  =======  ===========================

A reduced flow table keeps the full alternate-bucket field in each entry,
with its upper bits zero. A reduced translation unit stores no pin for a
context above its pin slots, so its clients use only the contexts that have
one. The IOTLB keeps its 256 sets of 4 ways in RAM macros at every size.

Neither unit comes under 40,000 cells at these sizes. The flow table gives
57,452 cells at 32 buckets, and the translation unit 68,839 at the
reduced sizes above (both by the synthesis of ``make pnr-UNIT``). Much of
what remains is the state of each of the 65 functions and the selects that
read it, which no size parameter reaches. In the flow table these are the
generations, result queues and discard counts, and in the translation unit
the settings, generations, walker counts and busy flags. The walker cap test (``xlate_walker_cap``) stalls four
functions at a cap of two walkers each and needs more walkers than the
reduced size has, so it runs at full size only.

``hep_queue_mgr`` takes its size from two parameters, ``PAIRS`` (queue pairs,
two rings each) and ``POOL_CHUNKS`` (chunks of the descriptor store, half of
them shared). Their defaults are the package constants (128 pairs and 512
chunks), so the default build is the same design, and
``make synth-unit-queue_mgr`` gave the same netlist, byte for byte, before and
after the parameters were added. Inside the unit the TX ring of pair *p* is
ring ``PAIRS`` + *p*, while at the ports it keeps its number 128 + *p*, so the
unit testbench runs at any size. The unit tests ``qm_reduced`` (8 pairs, 256
chunks) and ``qm_reduced_pool`` (8 pairs, 64 chunks) run the traffic scenario
at reduced size. Ring, pair and chunk numbers keep their full width between
the blocks of the unit, and the arrays they index are read with their low
bits, which take every bit at full size. ``make lint-unit-queue_mgr`` lints
the unit alone at 8 pairs and 256 chunks, where the high bits that stay 0
carry waivers of that lint only. ``make synth-unit-queue_mgr`` gave the same
netlist, byte for byte, before and after this change.

At 8 pairs and 256 chunks, the row of ``syn/config.mk``, synthesis gives
132,478 cells, 24,655 of them registers (synthesis step of
``make pnr-queue_mgr``), against 393,838 at full size
(``make synth-unit-queue_mgr``). The remainder is set by structures that no
parameter sizes: the 32 read slots with their fill order and retire queue,
the reverse queue map of 65 functions with 8 local queues each, the prefetch
queue of 16 buffers, the waiting descriptor requests of 32 RX contexts and
the writeback records. The unit therefore stays above the 40,000 cells of one
layout.

``hep_dma_tx`` has four size parameters, given in the table below with their
full sizes and the reduced size of its row in ``syn/config.mk``.

============  ====================================  =========  =======
Parameter     Sets                                  Full size  Reduced
============  ====================================  =========  =======
``CONTEXTS``  frame contexts                        64         4
``CHUNKS``    frame-buffer chunks of 256 bytes,     128        64
              each port
``RINGS``     ring-order slots, each port           256        4
``PIN_IDS``   translation pin slots lent to frames  128        16
============  ====================================  =========  =======

The reduced buffer of 16 KB a port still holds the largest frame (39 chunks),
so every descriptor is served at that size. Rings that share a slot leave in
one order, which is stricter than ring order, and share one chunk count for
the ring cap. The port checker models the slots in the same way.
``dv/unit/dma_tx`` dma_tx_reduced runs the mixed traffic test at the reduced
size. Synthesis gives 177,852 cells (39,290 registers) at that size, far
above the limit of one layout, because the data path does not shrink with
these parameters: the write queues of the two frame buffers, the senders'
rotation and packing of 64-byte lines, the parking queues of admission and
the queues around them. The unit is laid out at that size all the same, from
the RTL of commit afb44af, where the synthesis estimate met the clock by
24 ps. ``make pnr-dma_tx JOBS=2`` took 36 minutes on a loaded machine, and
the layout holds 58 RAM macros. The layout before the arbiters were rebuilt
for timing (commit 10aca53) gave 172,165 cells after synthesis and 210,760
after layout, with 35.6 ps of WC setup slack, and an earlier one, before the
drop of quiescing frames and the ring cap were merged (commit d33b096),
135,143 and 163,809.

Equivalence
===========

``make equiv-UNIT`` proves the final netlist of a unit's layout equal to the
unit's RTL. That netlist is taken after placement, clock tree synthesis,
repair and routing, with the physical-only cells left out. Synthesis of the
unit is repeated with the layout's settings to keep its inner stages, which
guide the proof, and the reference is written from the same sources and
settings. Registers of the netlist need not pair one to one with those of the
RTL, and every power-up state of the netlist must act as some power-up state
of the RTL. Where the RTL gives an unknown value (x), the netlist may take
any value. Only a completed proof passes. A proof that ends without an answer
within its budget of 3,600 s fails, as does a unit without a layout.
``make equiv`` runs every unit of ``PNR_UNITS``.

The proofs of the layouts under the present port budgets are given with
those layouts (section Layouts of the present RTL), and all 16 pass.
The table below gives the proofs of the earlier layouts. The first eight units
below were laid out with ``make pnr-UNIT`` and proved with
``make equiv-UNIT`` on the RTL of commit 3703df1, ``hep_dma_rx`` and
``hep_acl`` at the sizes of their rows in ``syn/config.mk``, except ``hep_dma_rx``, ``hep_tlp_tx``, ``hep_irq`` and
``hep_cpl_tracker``, which were laid out and proved again on the RTL of commits
17ac292, 421be43, 58e64d3 and cc29c72. The wall time is that of ``make equiv-UNIT`` on a loaded
machine, synthesis runs included. Macros are compared at their pins.

===============  ============  ===================================  ==========  =============  ======
Unit             Routed cells  Unknowns in the RTL                  Layout      Wall time (s)  Result
===============  ============  ===================================  ==========  =============  ======
hep_parser       17,355        none                                 pass        58             pass
hep_cfg_space    17,756        x constants                          pass        73             pass
hep_tlp_rx       30,486        read data of two FIFOs               pass        59             pass
                               (``pop_data_o``)
hep_tlp_tx       41,665        none                                 pass        87             pass
hep_mmio         25,943        x constants                          pass        57             pass
                 (4 macros)
hep_stats        16,405        none                                 pass        34             pass
                 (12 macros)
hep_dma_rx       64,463        x constants                          pass        179            pass
                 (12 macros)
hep_acl          45,251        none                                 pass        68             pass
hep_irq          39,711        a read past the 160 entries of the   pass        75             pass
                 (3 macros)    moderation settings in flops
hep_classify     48,510        read data of the ACL response FIFO   pass        154            pass
                 (8 macros)    (``pop_data_o``)
hep_port         55,771        an x constant                        pass        101            pass
                 (8 macros)
hep_cpl_tracker  53,132        an x constant and read data of the   pass        74             pass
                 (48 macros)   TX pair free list (``pop_data_o``)
hep_flow_table   80,265        an x constant and an x of an array   pass        211            pass
                 (83 macros)   index
hep_xlate        82,391        an x constant and an x of an array   pass        134            pass
                 (12 macros)   index
hep_queue_mgr    191,865       an x constant and an x of an array   fail (WC    280            pass
                 (79 macros)   index                                setup)
hep_dma_tx       216,346       an x constant                        pass        224            pass
                 (58 macros)
===============  ============  ===================================  ==========  =============  ======

The layout column is the verdict of ``syn/pnr_report.py`` on the layout that
was proved. In every unit the netlist of the layout was the same, byte for
byte, as a synthesis of the sources that were proved.

``hep_queue_mgr`` at 8 pairs and 256 chunks was laid out and proved from the
sources of commit f6976e0 (``make pnr-queue_mgr`` and
``make equiv-queue_mgr``). Its layout missed setup by 6.1 ps, and the routed
netlist was proved all the same.

Where the reference holds an unknown value, the proof lets the netlist take
any value there. The table below gives each kind of unknown that the eight
units hold and why no defined value is lost.

=====================  =================  ==============================================
Unknown                Units              Reason
=====================  =================  ==============================================
x constants            ``hep_cfg_space``  The reference fills an ``if`` and ``else if``
                       ``hep_mmio``       chain that loads a register with x for the case
                       ``hep_dma_rx``     where no branch is taken. The register holds in
                                          that case, so the x is never loaded.
FIFO read data         ``hep_tlp_rx``     Flop storage is read at an index that the
(``pop_data_o``)                          reference cannot bound by the depth, and it
                                          gives x past the end. ``hep_fifo`` wraps its
                                          pointers below the depth, so that read never
                                          happens.
=====================  =================  ==============================================

``hep_irq`` at 16 VFs, ``hep_classify`` at 512 VLANs, ``hep_port`` at 16
blocks and 16 functions and ``hep_cpl_tracker`` at 32 tags were laid out
with ``make pnr-UNIT`` from the sources of commit fa0fbad (``hep_irq``) and
6c29f1e (the other three), and their reports pass ``syn/pnr_report.py`` as
it stands at commit 2d4c493. They were proved with ``make equiv-UNIT`` on the
sources of commit 2d4c493, in which only the bound checkers of the four
units, which synthesis does not read, differ from the layouts, and each
netlist of the layout was the same as a synthesis of the proved sources. The FIFO read data of ``hep_classify`` (its ACL
response FIFO of 18 entries) and of ``hep_cpl_tracker`` (its TX pair free
list of 20 entries) are unknowns of the kind given in the table above. At 16
VFs the moderation settings of ``hep_irq`` have 160 entries in flops behind
an 8-bit index, so the proof takes a read past the last entry as x. Every
index that reaches that RAM comes from a vector that exists, so no such read
occurs. The source of the x constants of ``hep_port`` and
``hep_cpl_tracker`` in the reference was not traced.

``hep_flow_table`` at 32 buckets was laid out from the sources of commit
f25f5ba and proved from those of commit dec3c6c, whose flow table sources
differ from them only in the layout of the text. ``hep_xlate`` at its
reduced sizes was laid out from the RTL of commit 10aca53, which gives TX
DMA 128 pin slots, and proved from the sources of commit 2dc2ea4, whose RTL
is the same (``make pnr-xlate`` and ``make equiv-xlate``). In both the
netlist of the layout was the same as a synthesis of the proved sources.
For each unit the reference reported one kind of x constant and one x of an
array index, which the proof takes as free values. Their source lines were
not traced.
``hep_dma_tx`` at its reduced size was laid out from the RTL of commit
afb44af and proved from the sources of commit 022f689, whose RTL is the same
(``make pnr-dma_tx`` and ``make equiv-dma_tx``), and both passed. The netlist
of the layout was the same as a synthesis of the proved sources. The source
of the x constant in the reference was not traced.

The proof was shown to find a planted fault. In a copy of the routed
``hep_parser`` netlist of the table above, one ``AND2x2`` cell was changed to
``OR2x2``, and the same job ended with a difference at
``parser_cls_key[254]`` and a failing exit code. This was run by hand on the
copy, outside ``make equiv``.

Gate level
==========

``make gate`` simulates the synthesized netlist of the default build
(``build/synth/default/hep_top.v``) with the ASAP7 cell models and the
project's RAM macro models. The netlist is placed under a shell with the
ports and parameters of ``hep_top``, so the top-level testbench runs
unchanged. Every flop starts at x, and delays and timing checks are off.

The table below gives the two runs of ``make gate`` on the netlist that
``make synth`` gave for commit 37b3549, which has 2,538,966 cells (547,679
registers), and
one further test on the netlist of commit 8f659fb (2,531,839 cells), which
took that netlist as it stood (make's ``-o``). Wall times of the runs
include compilation.

===================  ===========================================  ======  =============  ======
Target               Run                                          Cycles  Wall time (s)  Result
===================  ===========================================  ======  =============  ======
``make gate-test``   ``enum_basic`` of the top-level tests, seed  1,790   33             pass
                     201, 1,238 checks
``make gate-reset``  reset held 16 cycles, outputs read in the    274     10             pass
                     256 cycles after its release
``make gate-test``   ``rx_one_vf`` (``GATE_TEST=rx_one_vf``),     158,281 1,187          fail
                     seed 202, 4,434 checks, 232 errors
===================  ===========================================  ======  =============  ======

In the ``rx_one_vf`` run the read controls of port 0's RAM macros (the
deliver entries, the forward and record queues and the packet buffer) are
unknown from about cycle 30,300 on, when the frames start, and the frames
are not delivered. The same test passed on the netlist of commit e9d794d.
The unknown was not traced, so it is not known whether it is a fault of the
design or pessimism of the unknown values in the cell models (known issues).

``make gate-reset`` drives every input to an idle value and raises
``pcie_link_up`` when reset ends. The reset synchronizer holds the design for
two more edges, and the outputs are read at each falling edge from then on.
The run fails if a control output is x or z in any of these cycles, and it
lists each such output.

The table below gives the outputs that were read and their state in that
run.

===============================================================  ========  ==============
Output                                                           Class     Unknown cycles
===============================================================  ========  ==============
``pcie_rx_ready``, ``pcie_np_credit_return``, ``pcie_tx_valid``  control   0
``mac0_tx_tvalid``, ``mac1_tx_tvalid``                           control   0
``mac0_tx_tuser``, ``mac1_tx_tuser``                             framing   0
``pcie_tx_sop``, ``pcie_tx_eop``, ``pcie_tx_eop_dw``             framing   256 of 256
``pcie_tx_data``                                                 framing   256 of 256
``mac0_tx_tkeep``, ``mac0_tx_tlast``, ``mac0_tx_tdata``          framing   256 of 256
``mac1_tx_tkeep``, ``mac1_tx_tlast``, ``mac1_tx_tdata``          framing   256 of 256
===============================================================  ========  ==============

Framing outputs are read only while their valid is high, so they are listed
and do not fail the run. ``hep_top`` has no interrupt output, because MSI-X
messages leave as memory writes on ``pcie_tx_data``.

The check was shown to find a planted fault. In a copy of the netlist, the
flop behind ``mac0_tx_tvalid`` lost its reset and was made to hold its own
value, and ``tb_gate_reset`` then failed with that output unknown in all 256
cycles. This was run by hand on the copy.

None of these runs times the netlist, and only ``enum_basic`` and
``rx_one_vf`` of the top-level tests were run. The routed unit netlists were
not simulated.
