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

No complete run of ``make coverage`` on a settled tree exists yet. The table
will hold the figures of the first such run.

Exclusions
==========

Every exclusion is a line of ``dv/coverage/exclusions.txt`` that gives the
file, the line or range of lines, the kind of point and the reason. No point
is excluded today.
