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

The default build at commit f58f440 has 2,209,092 cells (483,476 registers)
and an area of 736,036 um\ :sup:`2`. The clock is missed by 1,170 ps by the
estimate. The latest path runs in the translation unit from the registered
function control (``cfg_func_ctrl_q``) to the walker's stale flags
(``u_walk.stale_q``). The same path meets the clock when the unit is
synthesized alone, and the cause of the difference was not found. Because the
clock is out of reach, synthesis of the whole design no longer trades time for
area elsewhere, and other paths can miss by up to the same amount. The worst
endpoints of the other units in that run lie on paths between units: TX DMA's
registered translation answers into its contexts (-754.8 ps), the egress
grant (-573.4 ps) and the queue manager's ring base reads (-509.1 ps).

``make synth-unit-NAME`` synthesizes one unit alone with the same SDC, so
every port of the unit takes the input or output delay of 40% of the period.
The table below gives each unit at commit d108e10, full size. The estimate
includes the layout, and the endpoint slack is timed with ideal clocks.

=================  =========  =========  ==============  ====================================================
Unit               Cells      Estimate   Worst endpoint  Worst endpoint path
                              (ps)       (ps)
=================  =========  =========  ==============  ====================================================
hep_acl            577,684    27         97.9            register request to the rule masks
hep_cfg_space      12,239     136        28.1
hep_classify       60,911     112        23.2
hep_cpl_tracker    100,819    8          -91.0           retire scan to the timeout sweep age
hep_dma_rx         86,142     -4         86.7            input ``cfg_func_ctrl`` to output ``dmarx_port0_frame_ready``
hep_dma_tx         300,748    80         2.2
hep_flow_table     216,698    2          134.4
hep_irq            67,938     35         92.7
hep_mmio           21,276     161        88.3
hep_parser         13,633     28         -7.9            input ``port_parser_beat`` to ``limit_s1``
hep_port           91,537     46         130.1
hep_queue_mgr      389,989    39         4.4
hep_stats          12,909     8          85.9
hep_tlp_rx         24,084     203        106.5
hep_tlp_tx         30,640     33         -157.2          input ``src_tlptx_req`` to the egress grant ``grant_q``
hep_xlate          160,809    67         42.0
=================  =========  =========  ==============  ====================================================

The estimate is the slack of the latest path with wires, clock tree and port
buffers estimated, and a positive figure meets the clock. ``hep_tlp_tx`` and
``hep_parser`` have negative endpoint slack from their inputs but pass their
layouts (see below), where the input delay meets real placement.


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

``hep_tlp_tx`` chooses each egress grant one cycle ahead, from the requests
then presented, so ``tlptx_src_req_ready`` is a register gated only by
``pcie_link_up``. A source that has just been served is granted again without
its next request in view when no other source waits and every class has
credits for the largest request, so one source still gets one acceptance per
cycle.

The table below gives each unit that was laid out. Each row was measured by
``make pnr-UNIT`` for its unit (``make pnr-stats`` for ``hep_stats``), at the
size given by its row in ``syn/config.mk``. Cells are counted after synthesis
and after layout, hold buffers included. Slacks are the worst of each kind in
picoseconds at the end of the flow.

=============  ==========  =========  ======  =============  ===  ========  =======  ========  =======  ======
Unit           Size        Synthesis  Layout  Nets routed    DRC  WC setup  WC hold  BC setup  BC hold  Result
=============  ==========  =========  ======  =============  ===  ========  =======  ========  =======  ======
hep_parser     full        13,615     17,642  18,293/18,293  0    293.6     34.5     846.0     23.9     pass
hep_cfg_space  full        12,240     17,513  19,517/19,517  0    650.7     31.9     1,001.2   24.5     pass
hep_tlp_rx     full        23,206     29,117  30,054/30,054  0    82.6      47.8     414.1     24.4     pass
hep_tlp_tx     full        30,933     42,987  48,578/48,578  0    164.9     22.5     314.3     12.6     pass
hep_stats      full        12,495     15,274  16,116/16,116  0    154.8     66.6     301.4     9.3      pass
hep_mmio       full        21,305     26,058  27,362/27,362  0    579.3     43.5     981.8     14.0     pass
hep_dma_rx     8 contexts  39,992     52,862  55,561/55,561  0    61.9      64.3     258.4     7.1      pass
hep_acl        16 rules    39,680     45,532  45,923/45,923  0    731.5     54.7     1,066.1   24.7     pass
=============  ==========  =========  ======  =============  ===  ========  =======  ========  =======  ======

``hep_acl`` is laid out with 16 of its 256 rules, where synthesis gives
39,680 cells, just under the limit of one layout.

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
=============  ============  ===================================  ==========  =============  ======

The layout column is the verdict of ``syn/pnr_report.py`` in the same run. At
commit e9d794d ``hep_tlp_tx`` missed setup at WC by 234.9 ps and the router left
one violation on ``hep_mmio``, but both layouts reached a routed netlist, and
that netlist was proved. In every unit the netlist of the layout was the same,
byte for byte, as a synthesis of the sources that were proved.

``hep_acl`` at 16 rules was laid out and proved later, from the sources of
commit 65f1466 (``make pnr-acl`` and ``make equiv-acl``), and both passed. The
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
