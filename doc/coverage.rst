..
   ==========================================================================
   coverage.rst
   Line and branch coverage of the RTL
   ==========================================================================

=============================
Hobart-EP Code Coverage
=============================

.. sectnum::

Method
======

The simulator counts no line or branch coverage, so ``make coverage`` runs the
unit and top-level testbenches again in Verilator 5.052 with
``--coverage-line --coverage-user``. Every folder ``dv/unit/*`` that holds a
``tests.txt`` and ``dv/top`` is run, so a new test joins the measurement
without a change to the flow. The folders under ``dv/formal/sim`` rerun unit
testbenches with the proof properties bound and add no design point, and the
cocotb tests of ``dv/cocotb`` need the simulator's VPI set-up. Neither is run
for coverage.

A model is built once for each testbench and set of ``-G`` overrides and is
shared by every test of that testbench. Verilator writes one set-up function
holding a call for every coverage point, about 37,000 in the top-level
testbench, and gcc spent more than 25 minutes on that one function at ``-O1``.
The code that runs once is therefore compiled with ``-O0`` and the rest with
``-O1``. The top-level model then builds in under three minutes on three
cores of an idle machine.

Each test runs with its plusargs and seed. Verilator would draw a random start
for the testbench as well as for the design, which the tests are not written
for, so every run starts from zeros. Random starts are covered by
``make test``. A test contributes when it exits 0, its log holds
``TEST PASSED`` and no ``TEST FAILED``, ``%Error`` or ``%Fatal`` line, and it
wrote its data file. A test marked ``xfail`` runs but adds no data, and a pass
of it (XPASS) fails the run so that its mark is removed.

Counting
========

The data files of the contributing tests are merged with
``verilator_coverage --write``. The flow keeps the line and branch points of
the design files (those of ``rtl/hep.f``) and removes the instance and the
parameter set from each point's name. The instances and parameter sets of one
source line then merge into one point, so every line and branch of the source
counts once. Bound checkers, macro simulation models and testbench files are
not counted.

The kept points are written to ``BUILD/coverage/design.dat``. The totals are
read from ``verilator_coverage --report summary`` of that file, and the
annotated sources with the missed points are written by
``verilator_coverage --annotate`` to ``BUILD/coverage/annotated``. The table
per unit is counted from the same points and must add up to the totals. A
unit is one entry of ``rtl/hep.f``.

The cover points of the test plan are those of the Coverage section of the
Hobart-EP Top-Level Verification Plan, held by the class ``hep_coverage``. They
are read from the covergroup records of the merged data file, by covergroup,
cover point and bin, because ``get_coverage()`` returns 0 in Verilator.

Exit status
===========

The target exits as given in the table below.

======  ================================================================
Status  Meaning
======  ================================================================
0       Every test ran and passed, and every figure and bin meets the
        target or is listed as a miss
1       A check could not run: a build failed, a test failed or wrote no
        data, a report line was not understood, an exclusion matched no
        point, or a design file with procedural code had no point
2       Every check ran, but a figure or bin misses the target and is not
        listed
======  ================================================================

A missed target is listed in ``dv/coverage/misses.txt`` with a reason, and
the same line stands in the known-issues list. A figure is listed with the
value it had when listed. The target is still printed with "not met", and the
run fails again when the figure drops under the listed value. A bin that no
test hits is listed by name.

Results
=======

No complete run of ``make coverage`` exists yet. The last run started at a
load average near 90 on eight shared cores, with three jobs. After 40 minutes
it had run 159 of the 199 tests, and the figures below were read from the 115
that had passed, with the flow's own report functions. They are not a result
of the target and must be replaced by those of a complete run. The target
itself fails on the test failures listed after the table.

The table gives the points hit and counted for each unit.

================  ===========  ======  ===========  ======
Unit              Lines        %       Branches     %
================  ===========  ======  ===========  ======
``acl``           31/33        93.9    50/50        100.0
``cfg_space``     164/168      97.6    121/122      99.2
``classify``      40/40        100.0   64/66        97.0
``common``        42/42        100.0   63/64        98.4
``cpl_tracker``   92/103       89.3    171/198      86.4
``dma_rx``        72/81        88.9    145/148      98.0
``dma_tx``        103/105      98.1    209/212      98.6
``flow_table``    125/169      74.0    154/182      84.6
``irq``           97/101       96.0    146/164      89.0
``mmio``          112/112      100.0   100/102      98.0
``parser``        39/48        81.2    59/64        92.2
``port``          88/88        100.0   129/134      96.3
``queue_mgr``     321/326      98.5    384/402      95.5
``stats``         27/27        100.0   56/56        100.0
``tlp_rx``        53/53        100.0   100/108      92.6
``tlp_tx``        68/68        100.0   82/82        100.0
``xlate``         260/272      95.6    306/312      98.1
Total             1734/1836    94.4    2339/2466    94.8
================  ===========  ======  ===========  ======

The macro wrappers (``hep_ram_sp_asap7.sv``, ``hep_ram_1r1w_asap7.sv``) had no
point yet, because their tests had not run, so they are missing from the
totals. Of the 227 bins of the plan's covergroups, 23 were hit, because the
top-level tests that sample them fail in Verilator.

The failures seen in that run are listed below.

* Every test of ``dv/unit/cpl_tracker`` and every top-level test that reads
  through the completion tracker stops on ``assert_alloc_held`` of its
  checker. The handshake is correct. Verilator 5.052 evaluates ``|=>`` and
  ``$stable`` inside the checker's ``for`` generate loop with the values of the
  first iteration, as it did in the counter checker, which now holds the
  previous cycle in flops instead.
* The random top-level regression (``rand_s1``, ``rand_s2``, ``rand_s7``)
  stops on an unsatisfied ``dist`` constraint of the page size in Verilator's
  ``randomize()``.
* The counter tests failed in Verilator for the same checker fault before the
  counter checker was changed, and now pass.

Exclusions
==========

Every exclusion is a line of ``dv/coverage/exclusions.txt`` that gives the
file, the line or range of lines, the kind of point and the reason. No point
is excluded today.
