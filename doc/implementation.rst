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
against ``syn/constraints.sdc``. It gives every data port a maximum delay of
40% of the period and a minimum delay of 50 ps on inputs and -50 ps on
outputs. The tool of each step and its version are listed in
``tools/README.rst``.

The whole design is too large for one layout, so ``make pnr`` lays out units
of ``hep_top`` one at a time. Each unit is synthesized and laid out under the
stock OpenROAD flow with ``syn/config.mk`` (``HEP_UNIT`` names the unit) and
the same SDC. Layout is timed at the WC and BC corners. A unit of more than
40,000 cells is laid out at a reduced size, set by a unit parameter in
``syn/config.mk``.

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


Layout of units
===============

``make pnr`` runs the units in ``PNR_UNITS`` and ``make pnr-UNIT`` runs one.
A unit passes when every net is routed, the router reports no DRC violation,
and setup and hold slack are not negative at either corner.
``syn/pnr_report.py`` prints these figures and fails on a missing report.

The table below gives each unit that was laid out (``make pnr``), all at
full size. Cells are counted after synthesis and after layout, hold buffers
included. Slacks are the worst of each kind in picoseconds at the end of the
flow.

=============  =========  =======  =============  ===  ========  =======  ========  =======  ======
Unit           Synthesis  Layout   Nets routed    DRC  WC setup  WC hold  BC setup  BC hold  Result
=============  =========  =======  =============  ===  ========  =======  ========  =======  ======
hep_parser     13,615     17,642   18,293/18,293  0    293.6     34.5     846.0     23.9     pass
hep_cfg_space  12,240     17,513   19,517/19,517  0    650.7     31.9     1,001.2   24.5     pass
hep_tlp_rx     23,206     29,117   30,054/30,054  0    82.6      47.8     414.1     24.4     pass
hep_tlp_tx     30,628     43,060   48,739/48,739  0    -234.9    58.9     110.6     27.0     fail
hep_stats      12,569     stopped  stopped        926  n/a       n/a      n/a       n/a      fail
=============  =========  =======  =============  ===  ========  =======  ========  =======  ======

The setup total of ``hep_tlp_tx`` at WC is -1,854.0 ps over the eight
``tlptx_src_req_ready`` outputs. Each is reached from ``src_tlptx_req`` through
the egress arbiter within the same cycle, and the SDC leaves such a path 20% of
the period between the input and output delays.

The router did not converge on ``hep_stats``. After 20 iterations it still
reported 926 violations. Of these, 853 are Fixed Spacing on M4, every one
within 0.5 um of the left or right edge of a ``fakeregfile_128x64`` macro of
the counter memory, where the macro pins are. The run was
stopped after 26 minutes. Its timing was not measured. This run was made
before unit pins were placed on every track.

The remaining units were not laid out. ``hep_acl`` has no parameter for its
rule count, so it cannot be reduced below its full size, which is far past
the limit of one layout.
