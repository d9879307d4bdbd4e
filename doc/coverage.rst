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
neither is run. The target is 90% of the lines and 90% of the branches of the
design files, those of ``rtl/hep.f``.

``dv/coverage/coverage.vlt`` turns coverage off for the testbenches, the
bound checkers and the macro simulation models, which are not counted and
whose points are not built at all.

Running
=======

The flow is started from the top of the repository with the command below.
``JOBS`` sets both the number of parallel tasks and the compile jobs of the
top-level model. CI runs it with one job per processor.

.. code-block:: sh

   make coverage BUILD=build JOBS=8

Each run is stopped after ``COVERAGE_TIMEOUT`` seconds of wall time (1,800 by
default), which a random seed can pass on a heavily loaded machine, so such a
run needs a higher value. Single tests can be run in Verilator by calling
``dv/coverage/coverage.py`` directly with ``-k`` and a regular expression that
selects test names, together with ``--skipped`` and a list of its own when the
tests are listed in ``dv/coverage/skipped.txt``. Only the models of the
selected tests are built.

.. code-block:: sh

   python3 dv/coverage/coverage.py -j 2 --out build/one \
     --skipped build/none.txt -k '^qm_slow_funcs$' dv/unit/queue_mgr

Such a run reports the figures of the selected tests alone, which are below
the target.

The outputs are written under ``BUILD/coverage`` and are listed in the table
below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Content
   * - ``models/DIR/TOP``
     - One model per testbench, with ``verilate.log`` and ``build.log``
   * - ``runs/NAME``
     - ``sim.log`` and ``coverage.dat`` of each run
   * - ``merged.dat``
     - All runs merged by ``verilator_coverage --write``
   * - ``design.dat``
     - The counted line and branch points of the design files
   * - ``annotated``
     - The design sources with their missed points
   * - ``bins_missed.txt``
     - The plan bins that no run hit

Build
=====

One model is built for each testbench and is shared by all its tests. The
top-level model has the most tests and is built first, alone, with ``JOBS``
compile jobs. The other workers wait for it, and then its runs go ahead of
the unit builds, which use one compile job each. Runs with the higher
``+WATCHDOG`` limit start first, so that the random seeds do not end the run.
The runtime library objects of the first model are copied into every later
model after Verilator has written its make file, so they are compiled once.

Each model is compiled at the optimisation levels in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Code
     - Level
     - Reason
   * - Evaluation (``OPT_FAST``)
     - ``-O1``
     - The runs are dominated by it
   * - Set-up and construction (``OPT_SLOW``)
     - ``-O0``
     - The coverage set-up function holds one call per point (about 40,000 in
       the top-level model), and gcc took more than 25 minutes on it at
       ``-O1``
   * - Runtime library (``OPT_GLOBAL``)
     - ``-O1``
     - Compiled once per run
   * - Any generated file over 8 MB
     - ``-O0``
     - See below

Verilator inlines each call of a task declared in a module, and it refuses
the ``no_inline_task`` metacomment on a task that uses the module's signals.
The flow-table testbench calls its register and check tasks from about 1,500
places in nested tasks, so its initial process became one coroutine of about
528,000 lines in a 34 MB file. A coroutine cannot be split by
``--output-split-cfuncs``, and gcc at ``-O1`` had not finished that file after
23 minutes of processor time. At ``-O0`` it takes about 2.5 minutes. Such a
file is compiled at ``-O0`` and without the ``-O1`` precompiled header, and
the rest of the model keeps the levels above.

The common RAM and FIFO testbenches drew every cycle with a constrained
``randomize()``, which Verilator hands to an SMT solver, so 20,000 cycles took
about 525 s. They now draw the same weights and ranges with ``$urandom`` and
check exactly as before.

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
   * - ``env_selftest``
     - The testbench environment is tested without a design instance. Its run
       hit none of the 3 design points of its model and no plan bin, and the
       model took 299 s of processor time to build.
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
       for run time. Each of ``rand_s1`` to ``rand_s6`` takes its first events
       from its own two cells of ``reset_cg.kind_by_traffic_cx``, so the cells
       of ``rand_s3`` to ``rand_s6`` are hit here only where another test hits
       them.

The run times and points of the full-load tests and the run times of
``rand_s4`` to ``rand_s6`` were measured in an earlier partial run on an
earlier design and have not been measured again. On the present design
``rand_s3`` passes in Verilator in 684 s of wall time and 513 s of processor
time, run alone with the top-level model of the flow beside a coverage run of
two jobs. In the complete run below,
``rand_s1`` and ``rand_s7`` hit no line or branch that no other run hit, and
``rand_s2`` hit 4, but they hit 4, 15 and 8 plan bins that no other run hit,
so they stay in the run.

Counting
========

The data files of all runs are merged with ``verilator_coverage --write``.
The flow keeps the line and branch points of the design files and removes the
instance and the parameter set from each point's name, so every line and
branch of the source counts once, however many instances and parameter sets
it has. The kept points are written to ``design.dat``. The figures are those
of ``verilator_coverage --report summary`` on that file, and
``verilator_coverage --annotate`` writes the sources with their missed points.
A design file with an ``always`` block but no point in the data is named in
the log, because its lines are in neither figure.

The cover points of the test plan are the covergroups of class
``hep_coverage``, listed in the Coverage section of the Hobart-EP Top-Level
Verification Plan. ``get_coverage()`` returns 0 in Verilator, so the bins are
read from the covergroup records of the merged file. Each record must be
named covergroup, cover point and bin.

An excluded line is one row of ``dv/coverage/exclusions.txt`` with the file,
the line or range of lines and the reason. The line and branch points on
those lines are then left out. No line is excluded today.

Exit status
===========

The target exits 0 only when all of the conditions below hold, and 1
otherwise, with one ``ERROR`` line for each failed condition.

* Every model builds, and every selected test passes within 30 minutes and
  writes its data.
* Every line of the merged file and of the summary report is understood, the
  summary holds a line and a branch figure, and every plan record is named as
  above.
* Lines and branches each reach 90%.
* At least one plan bin is in the data, and every exclusion and skipped test
  has a reason and matches a point or a test.

A plan bin that no test hits is listed but does not fail the run.

Results
=======

The present design has no complete run. A run with ``JOBS=2`` on a machine
whose load average read 57 to 122 when sampled built the top-level model in
1,984 s of wall time and 1,252 s of processor time. ``rand_s1`` then passed
in 954 s, and ``rand_s2`` and ``rand_s7`` were stopped at the limit of
1,800 s. The run was ended after 83 minutes with most top-level runs and every
unit model still to go, so it gave no figures. Run alone afterwards with the
same model at a lower load, ``rand_s2`` passed in 726 s and ``rand_s7`` in
544 s. The fourteen tests that first
passed on the present design were then run alone with the models of the flow,
and each passes in Verilator (Hobart-EP Known Issues, Sign-off not reached).

The complete run below is ``make coverage BUILD=build/c1 JOBS=4`` on a clean
export of commit ``c67eb96``, started at 23:14 UTC. The machine's eight cores
were shared with other work at a load average between 17 and 74 for the
whole run, so its wall times are several times those of an idle machine. The
run passed, and its figures are given in the table below.

=========  ===========  ======  ======
Figure     Hit/total    %       Target
=========  ===========  ======  ======
Lines      1961/2076    94.5    90
Branches   2605/2686    97.0    90
=========  ===========  ======  ======

All 171 selected tests passed. The plan bins hit are given by covergroup in
the table below, 221 of the 227 in all.

===================  ====  =====
Covergroup           Hit   Bins
===================  ====  =====
``outcome_cg``       19    19
``page_cg``          3     3
``completion_cg``    3     3
``credit_cg``        3     3
``outcome_port_cg``  42    44
``frame_shape_cg``   54    54
``page_fault_cg``    23    23
``invalidation_cg``  13    14
``reset_cg``         19    20
``flow_cg``          42    44
===================  ====  =====

The six bins missed were ``full_x_below_50`` and ``updated_x_below_50`` of
``flow_cg.result_by_load_cx``, ``out_of_range_x_port0`` and
``read_error_x_port0`` of ``outcome_port_cg.reason_by_port_cx``,
``invalidation_cg.scope_by_pinned_cx.whole_x_quiet`` and
``reset_cg.kind_by_traffic_cx.numvfs_write_x_busy``.

The time of each part of the run is given in the table below. Processor time
is that of the processes that the flow waits for, so it leaves out the SMT
solver that a simulation starts for ``randomize()``.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Part
     - Count
     - Wall (s)
     - Processor (s)
   * - Top-level model, verilated and compiled with 4 jobs
     - 1
     - 912
     - 820
   * - Unit models, one compile job each
     - 25
     -
     - 1164
   * - Runs, with the wall time of ``rand_s2``, the longest
     - 171
     - 883
     - 1554
   * - Whole run
     -
     - 3453
     - 3538

The flow-table model took 252 s of processor time to build. Its runs took
at most 26 s each, and those of the RAM and FIFO testbenches under 1 s each.

The whole run needs about 3,540 s of processor time, which is about 7.4
minutes on eight idle cores. Its longest chain is the top-level model (about
60 s of verilation and 760 s of compile over eight jobs) followed by the
longest random seed, which took 263 s of processor time in an earlier run.
A run on an idle eight-core machine is therefore expected to take about 10
minutes. This is an estimate from the processor times above, because no idle
machine was available to measure it.
