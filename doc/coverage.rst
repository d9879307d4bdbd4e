..
   ==========================================================================
   coverage.rst
   Line, branch and plan coverage of the RTL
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
``tests.txt`` and ``dv/top`` is read, so a new test joins the measurement
without a change to the flow. The cocotb tests need the simulator's VPI
set-up, and the folders under ``dv/formal/sim`` add no design point, so
neither is run.

One model is built for each testbench and is shared by all its tests.
Verilator writes the make file first, and the runtime library objects of an
earlier model are then copied in, so they are compiled once per run.
``dv/coverage/coverage.vlt`` turns coverage off for the testbench, the bound
checkers and the macro simulation models, which are not counted. The design
still holds about 42,000 points in the top-level model, and Verilator writes
one set-up function with a call for each. That function is compiled at
``-O0``, because gcc spent more than 25 minutes on it at ``-O1``, and the
rest at ``-O1``.

The top-level model is built first with ``JOBS`` compile jobs, and the other
models one job each beside it. Runs go ahead of builds, so the long top-level
runs start as soon as their model is ready. Every run starts from zeros,
because Verilator would otherwise draw a random start for the testbench as
well as the design. Random starts are run by ``make test``. A run passes when
it exits 0, its log holds ``TEST PASSED`` and no ``TEST FAILED``, ``%Error``
or ``%Fatal`` line, and it wrote its data file.

Test selection
==============

Every test runs except those of three kinds. Tests marked ``xfail`` in
their ``tests.txt`` add no data. A testbench is built with one set of ``-G``
overrides, none where one of its tests has none and otherwise those of its
first test, and a test with another set is left out and named in the log.
This leaves out 18 unit tests (the lite translation unit, the reduced ACL,
the classifier without ACL, the second port and parser, and all but one size
of each FIFO and RAM), and lines that exist only under their overrides are
not counted. The last kind is listed with a reason in
``dv/coverage/skipped.txt`` and given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``drops_lite``, ``rand_s8``
     - They run the lite build, which would be a second top-level model. Lines
       of the lite build alone are therefore not counted.
   * - ``rx_line_rate_mix``, ``vf_flr_repeat``
     - Each ran for more than 9 minutes with three jobs at a load near 80 and
       was stopped.
   * - ``rx_line_rate_256``, ``tx_line_rate_1500``, ``tx_ring_mix``
     - Each took over 100 s at that load and hit no line or branch that the
       other top-level tests missed.
   * - ``vf_flr_load``, ``mac_tx_no_gap``, ``msix_mod_rate``,
       ``rx_one_ring_sustained``, ``vf_hold_isolation``
     - Each took over 80 s at that load. With the three above they hit 16
       line and branch points that the other top-level tests missed.
   * - ``rand_s3`` to ``rand_s6``, ``rand_tx_odd``
     - Random seeds beyond ``rand_s1``, ``rand_s2`` and ``rand_s7``, left out
       for run time.

Counting
========

The data files of all runs are merged with ``verilator_coverage --write``.
The flow keeps the line and branch points of the design files (those of
``rtl/hep.f``) and removes the instance and the parameter set from each
point's name, so every line and branch of the source counts once, however
many instances and parameter sets it has. The kept points are written to
``BUILD/coverage/design.dat``. The figures are those of
``verilator_coverage --report summary`` on that file, and
``verilator_coverage --annotate`` writes the sources with their missed points
to ``BUILD/coverage/annotated``. A design file with an ``always`` block but
no point in the data is named in the log, because its lines are in neither
figure.

The cover points of the test plan are the covergroups of class
``hep_coverage``, listed in the Coverage section of the Hobart-EP Top-Level
Verification Plan. ``get_coverage()`` returns 0 in Verilator, so the bins are
read from the covergroup records of the merged file. Each record must be
named covergroup, cover point and bin. The missed bins are written to
``BUILD/coverage/bins_missed.txt``.

Exclusions
==========

An excluded line is one row of ``dv/coverage/exclusions.txt`` with the file,
the line or range of lines and the reason. The line and branch points on
those lines are then left out. A row without a reason, or one that matches
no point, fails the run. No line is excluded today.

Exit status
===========

The target exits 0 only when all of the conditions below hold, and 1
otherwise, with one ``ERROR`` line for each failed condition.

* Every model builds, and every selected test passes and writes its data.
* Every line of the merged file and of the summary report is understood, and
  every plan record is named as above.
* Lines and branches each reach 90%.
* At least one plan bin is in the data, and every exclusion and skipped test
  has a reason and matches a point or a test.

A plan bin that no test hits is reported but does not fail the run.

Results
=======

The last run of ``make coverage BUILD=build/h3 JOBS=3`` started at 20:26 UTC
on the design at commit ``cc971fd``, on eight shared cores at a load average
between 15 and 60. It had not finished by 21:16 UTC, so the target has no
complete result and is not yet one of the CI checks. The top-level model took
17 minutes to build, and every selected top-level test passed, including the
random seeds ``rand_s1``, ``rand_s2`` and ``rand_s7`` in about 8 minutes each.
The unit model of the flow table holds one C++ file of 34 MB, whose compile
at ``-O1`` had used more than 15 minutes of processor time by itself and held
up the end of the run. The time of a run with eight jobs on an idle
eight-core machine has therefore not been measured.

The figures below were read by the flow's own report functions from the 150
runs that had finished by 21:16 UTC. They leave out the flow table's unit
tests and some of the RAM and macro tests, and they are not a result of the
target.

=========  ===========  ======  ======
Figure     Hit/total    %       Target
=========  ===========  ======  ======
Lines      1883/1928    97.7    90
Branches   2508/2580    97.2    90
=========  ===========  ======  ======

The plan bins hit in those runs are given by covergroup in the table below,
215 of the 227 in all.

===================  ====  =====
Covergroup           Hit   Bins
===================  ====  =====
``outcome_cg``       19    19
``page_cg``          3     3
``completion_cg``    2     3
``credit_cg``        3     3
``outcome_port_cg``  43    44
``frame_shape_cg``   54    54
``page_fault_cg``    21    23
``invalidation_cg``  13    14
``reset_cg``         17    20
``flow_cg``          40    44
===================  ====  =====
