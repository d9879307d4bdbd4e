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

Two rules keep the units' own timing valid in the whole design.

Port budgets
------------

A signal between two units may use 40% of the cycle (889 ps) in the unit that
sends it, from the clock edge to the unit's output port, and 60% (1,333 ps) in
the unit that receives it, from its input port to the capturing register. The
two parts add up to one cycle, so units that meet the clock alone meet it
together. The SDC applies the budgets as port delays, as the table below
shows. The ports of the block itself keep the delays that the controller and
the MACs need, and a unit port that drives a block port keeps the block
port's name, so it takes the same delay in a unit run.

==========================  ===============  =============================
Ports                       Maximum delay    Minimum delay
==========================  ===============  =============================
Inputs of a unit or block   40% of period    50 ps
Outputs between units       60% of period    -50 ps
Outputs of the block        40% of period    -50 ps
==========================  ===============  =============================

A signal that passes through a unit from an input to an output without a
register cannot meet both budgets, so every such path is registered in one of
the two units, or its own split is stated in the specification next to the
interface it belongs to.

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

The table below gives both shipped builds from the RTL of commit 45f92f7,
which later commits have not changed. The estimate is the slack of
the latest path with wires, clock tree and port buffers estimated, and a
positive figure or zero meets the clock.

=========  =========  ==========  =================  ========  ==================================================
Build      Cells      Registers   Area (um\ :sup:`2`)  Estimate  Latest path
                                                     (ps)
=========  =========  ==========  =================  ========  ==================================================
default    2,349,622  514,347     775,651            0         TX DMA's copy of a translation answer into a context's lookup page
lite       1,768,118  352,944     687,811            23        TX DMA's frame pick pointer into a port's ring flags
=========  =========  ==========  =================  ========  ==================================================

Before the selects by index and the port budgets, the default build missed
the clock by 1,537 ps on the 65-deep select of the translation unit, and
synthesis then stopped trading area for time on the whole clock.

Some units keep endpoints with negative slack in the whole design, timed with
ideal clocks and wires estimated by fan-out. The estimate, which places
buffers on the nets, meets the clock in both builds. The worst endpoint of
each such unit is given below and in the known issues. The figures move from
run to run, because each run shifts the netlist.

=================  =========  =========  ==================================================
Unit               Default    Lite       Path
                   (ps)       (ps)
=================  =========  =========  ==================================================
hep_dma_tx         -323.0     -617.6     a port's frame pick and records into its ring flags
hep_dma_rx         -179.1     -79.5      a context's 52-bit page increment
hep_cpl_tracker    -88.0      -118.1     the decoded completion header into the tag entries
                                         and held reports
hep_xlate          40.2       -125.5     lookup stage 2 into the walker states
hep_queue_mgr      96.2       -80.9      fill slot into the retire FIFO
=================  =========  =========  ==================================================

``make synth-unit-NAME`` synthesizes one unit alone with the same SDC, with
the port budgets between units of the timing rules above. The table below
gives each unit at full size, at the commit named in its row, each of which
carries the present RTL of that unit. The estimate includes the layout, and the
endpoint slack is timed with ideal clocks.

=================  =========  =========  ==============  =======  ==========================================
Unit               Cells      Estimate   Worst endpoint  Commit   Worst endpoint path
                              (ps)       (ps)
=================  =========  =========  ==============  =======  ==========================================
hep_acl            578,089    29         212.9           715493c  register request to the rule actions
hep_cfg_space      12,279     73         336.2           0bbd8d7  sequencer state to ``cfg_func_ctrl``
hep_classify       62,953     6          188.0           88475f4  key FIFO count to the map's written flag
hep_cpl_tracker    109,211    12         16.4            bd6dcca  completion header to the tag entries
hep_dma_rx         95,263     125        9.7             0fff7f4  a context's page increment
hep_dma_tx         380,348    53         -203.4          d33b096  frame pick to the sender's line count
hep_flow_table     217,054    87         87.3            87d25f3  bucket valid to the way RAM address
hep_irq            66,448     21         133.8           f3ba75e  settings RAM to the deadlines
hep_mmio           21,279     174        116.7           0bbd8d7  ``cfg_func_ctrl`` to the pending flags
hep_parser         13,934     11         127.7           9d35d2a  start of frame to ``limit_s1``
hep_port           99,656     0.5        164.0           90f2b51  block walk to the dispatch flags
hep_queue_mgr      389,382    19         -11.2           0bbd8d7  slot functions to the registered tag request
hep_stats          13,900     69         376.7           a23b822  forward select to the carry
hep_tlp_rx         24,081     105        104.5           0bbd8d7  ``cfg_func_ctrl`` into the UR FIFO
hep_tlp_tx         29,673     9          89.6            e624846  grant's view of the class taken
hep_xlate          173,989    1          -52.6           b35a27a  lookup stage 2 to the walker states
=================  =========  =========  ==============  =======  ==========================================

``hep_dma_tx``, ``hep_queue_mgr`` and ``hep_xlate`` meet the clock alone by
the estimate but keep negative endpoints, and ``hep_port`` meets it by 0.5 ps, on the packet
buffer's read data that leave the unit without a register. These margins are
in the known issues.

Layout of units
===============

``make pnr`` runs the units in ``PNR_UNITS`` and ``make pnr-UNIT`` runs one.
A unit passes when every net is routed, the router reports no DRC violation,
and setup and hold slack are not negative at either corner.
``syn/pnr_report.py`` prints these figures and fails on a missing report.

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
violations.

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

The table below gives each unit that was laid out. Each row was measured by
``make pnr-UNIT`` for its unit (``make pnr-stats`` for ``hep_stats``), at the
size given by its row in ``syn/config.mk``. Cells are counted after synthesis
and after layout, hold buffers included. Slacks are the worst of each kind in
picoseconds at the end of the flow.

=============  ==========  =========  =======  ===============  ===  ========  =======  ========  =======  ======
Unit           Size        Synthesis  Layout   Nets routed      DRC  WC setup  WC hold  BC setup  BC hold  Result
=============  ==========  =========  =======  ===============  ===  ========  =======  ========  =======  ======
hep_parser     full        13,615     17,642   18,293/18,293    0    293.6     34.5     846.0     23.9     pass
hep_cfg_space  full        12,240     17,513   19,517/19,517    0    650.7     31.9     1,001.2   24.5     pass
hep_tlp_rx     full        23,206     29,117   30,054/30,054    0    82.6      47.8     414.1     24.4     pass
hep_tlp_tx     full        30,933     42,987   48,578/48,578    0    164.9     22.5     314.3     12.6     pass
hep_stats      full        12,495     15,274   16,116/16,116    0    154.8     66.6     301.4     9.3      pass
hep_mmio       full        21,305     26,058   27,362/27,362    0    579.3     43.5     981.8     14.0     pass
hep_dma_rx     8 contexts  39,992     52,862   55,561/55,561    0    61.9      64.3     258.4     7.1      pass
hep_acl        16 rules    39,680     45,532   45,923/45,923    0    731.5     54.7     1,066.1   24.7     pass
hep_dma_tx     reduced     135,143    163,809  168,814/168,814  0    127.6     76.0     496.9     13.4     pass
=============  ==========  =========  =======  ===============  ===  ========  =======  ========  =======  ======

``hep_acl`` is laid out with 16 of its 256 rules, where synthesis gives
39,680 cells, just under the limit of one layout.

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
one order, which is stricter than ring order. ``dv/unit/dma_tx``
dma_tx_reduced runs the mixed traffic test at the reduced size. Synthesis
gives 135,143 cells at that size, far above the limit of one layout, because
the data path does not shrink with these parameters: the write queues of the
two frame buffers, the senders' rotation and packing of 64-byte lines, and
the queues around them. The unit is laid out at that size all the same, from
the sources of commit d33b096. ``make pnr-dma_tx JOBS=2`` took 29 minutes on
a loaded machine, and the layout holds 58 RAM macros.

``hep_irq`` synthesizes to 67,938 cells (``make synth-unit-irq``) and has no
parameter that sets its size, so it is not laid out.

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

The table below gives the units that were proved. Each was laid out with
``make pnr-UNIT`` and proved with ``make equiv-UNIT`` from the sources of
commit e9d794d, but for ``hep_dma_rx``, which joined ``PNR_UNITS`` later and
was run from those of commit e2ce191 at its reduced size (``CONTEXTS`` 8).
The wall time is that of ``make equiv-UNIT`` on a loaded machine, synthesis
runs included. Macros are compared at their pins.

=============  ============  ===================================  ==========  =============  ======
Unit           Routed cells  Unknowns in the RTL                  Layout      Wall time (s)  Result
=============  ============  ===================================  ==========  =============  ======
hep_parser     17,642        none                                 pass        58             pass
hep_cfg_space  17,513        an x constant and an x of an array   pass        46             pass
                             index
hep_tlp_rx     29,117        read data of two FIFOs               pass        78             pass
                             (``pop_data_o``)
hep_tlp_tx     43,060        an x of an array index               fail (WC    92             pass
                                                                  setup)
hep_mmio       25,721        an x constant                        fail (one   33             pass
               (4 macros)                                         DRC)
hep_stats      15,274        none                                 pass        15             pass
               (12 macros)
hep_dma_rx     52,862        an x constant                        pass        64             pass
               (12 macros)
hep_dma_tx     163,809       an x constant                        pass        313            pass
               (58 macros)
=============  ============  ===================================  ==========  =============  ======

The layout column is the verdict of ``syn/pnr_report.py`` in the same run. At
commit e9d794d ``hep_tlp_tx`` missed setup at WC by 234.9 ps and the router left
one violation on ``hep_mmio``, but both layouts reached a routed netlist, and
that netlist was proved. In every unit the netlist of the layout was the same,
byte for byte, as a synthesis of the sources that were proved.

``hep_acl`` at 16 rules was laid out and proved later, from the sources of
commit 65f1466 (``make pnr-acl`` and ``make equiv-acl``), and both passed.
``hep_dma_tx`` at its reduced size was laid out and proved later still, from
the RTL of commit d33b096 (``make pnr-dma_tx`` and ``make equiv-dma_tx``), and
both passed. The same layout was proved again, and passed, against the RTL of
commit 3c40612, which only collects unused high bits at the reduced size. The
passing layouts of ``hep_tlp_tx`` and ``hep_mmio`` in the layout table were
made after the RTL changes that followed commit e9d794d and were not proved,
and neither were the RTL changes made since in the other units.

The proof was shown to find a planted fault. In a copy of the routed
``hep_parser`` netlist one ``AND2x2`` cell was changed to ``OR2x2``, and the
same job ended with a difference at ``parser_cls_key[317]``. This was run by
hand on the copy, outside ``make equiv``.

Gate level
==========

``make gate`` simulates the synthesized netlist of the default build
(``build/synth/default/hep_top.v``) with the ASAP7 cell models and the
project's RAM macro models. The netlist is placed under a shell with the
ports and parameters of ``hep_top``, so the top-level testbench runs
unchanged. Every flop starts at x, and delays and timing checks are off.

The table below gives the two runs of ``make gate`` from the sources of
commit e9d794d, and one further test, which took the same netlist as it
stood (make's ``-o``). The netlist has 2,055,293 cells (445,930 registers),
and ``make gate`` took 46 minutes, most of it synthesis. Wall times include
compilation. The longer test ran at about 54 cycles a second.

===================  ===========================================  ======  =============  ======
Target               Run                                          Cycles  Wall time (s)  Result
===================  ===========================================  ======  =============  ======
``make gate-test``   ``enum_basic`` of the top-level tests, seed  1,585   158            pass
                     201, 1,048 checks
``make gate-reset``  reset held 16 cycles, outputs read in the    274     57             pass
                     256 cycles after its release
``make gate-test``   ``rx_one_vf`` (``GATE_TEST=rx_one_vf``),     32,648  605            pass
                     seed 202, 8,794 checks
===================  ===========================================  ======  =============  ======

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
