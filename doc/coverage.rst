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

The requirement is 90% of the RTL's lines and branches, every exclusion with a
reason, and the cover points of the test plan. The simulator counts no line or
branch coverage, so ``make coverage`` runs the same testbenches in Verilator
5.052 with ``--coverage-line --coverage-user``. Every folder under ``dv/``
that holds a ``tests.txt`` is picked up, so new units and tests join the
measurement without a change to the flow.

Each testbench is built once for every distinct top and set of ``-G``
overrides, into ``build/coverage/<folder>/<top>__<overrides>/``. Each test line
then runs with its plusargs and with ``+verilator+seed+SEED`` and
``+verilator+rand+reset+2``, so that it starts from a random state drawn from
its seed. Note that Verilator draws the random start for the whole model,
testbench included, while the simulator draws it for the instance ``dut``
only. A test contributes when its run exits 0, its log holds ``TEST PASSED``
and neither ``TEST FAILED`` nor a Verilator ``%Error`` line, and it wrote its
coverage data file. cocotb tests are built against cocotb's Verilator main
with ``--vpi`` and are judged on their results file, as in the simulator.

The data files of the contributing tests are merged with
``verilator_coverage --write`` into ``build/coverage/coverage.dat``, and one
merge a folder is kept under ``build/coverage/merged/``. Uncovered points are
listed in ``build/coverage/missed.txt``.

Verilator's ``randomize()`` calls an SMT solver for every call. Its default
solver, z3, managed fewer than four calls a second on the RAM testbench's
transaction class while the build machine was heavily loaded, against about
twenty for yices, so yices is used when it is installed. yices rejects the queries of some testbenches (the FIFO's), and a
run whose log shows that the solver gave no answer is repeated with z3. A run
is stopped after 1,800 s (``HEP_COVERAGE_TIMEOUT``).

Counting
========

The figures count Verilator's own coverage points. A line point stands for one
block of statements and a branch point for one arm of an ``if``, ``case`` or
``?:``. A point is identified by its file, line, column and kind, so the
instances of a module and the runs of every testbench add up to one count for
each point of the source. The points counted are listed below.

* Every point of the design files, read from ``hep_top`` verilated without
  compilation for each shipped build (``default`` and ``lite``), with and
  without ``HEP_MACROS``. A file that no test reaches is counted this way at
  0%.
* Every further point of a design file that a testbench's parameters add.

Design files are those of ``rtl/hep.f``. The files of ``rtl/hep_sva.f``
(checkers), the macro simulation models under ``rtl/common/macro_models/`` and
every testbench file are not counted. A unit is one entry of ``rtl/hep.f``,
either a unit file list or a single file.

Exit status
===========

The target exits as given in the table below.

======  =============================================================
Status  Meaning
======  =============================================================
0       Every test ran, and the figures and cover points meet the target
1       A test without ``xfail`` failed to build or run, a design build
        failed, an exclusion matches no point, or a file under ``rtl/``
        or ``dv/`` changed during the run
2       Every test ran, but a figure or a cover point misses the target
======  =============================================================

Tests marked ``xfail`` are not run, and are recorded as not contributing.
Builds are incremental, and ``dv/coverage/coverage.py --report-only`` reports
the runs already recorded in the build folder without running anything.
``COVERAGE_XFAIL=1`` runs them for their cover points, which are shown apart
and never counted.

Results
=======

No complete run of ``make coverage`` exists yet. The figures below come from
the one run so far, which was stopped after 33 minutes on eight cores shared
with other jobs, and were read from its recorded runs with
``dv/coverage/coverage.py --report-only``. They are below the 90% target and
must be replaced by those of a complete run on an unchanged tree.

Three kinds of gap make the figures incomplete:

* The testbenches of the whole design (``tb_hep``, ``tb_hep_cocotb``) and
  ``tb_flow_table`` verilated without error, but their C++ had not finished
  compiling. Single generated class files took more than 25 minutes each. Their
  tests did not run, so ``flow_table`` stands at 0% and the top-level and
  cocotb tests added nothing.
* Every test of ``cpl_tracker`` and ``stats`` fails in Verilator on an input
  checker of the unit (``assert_alloc_held`` and ``assert_event_stable``), so
  both units stand at 0%. ``dma_tx_quiesce`` fails the testbench's own check
  at cycle 7,986. ``regs_header`` does not link, because Verilator compiles
  ``regs_dpi.c`` as C++ and the C++ name of ``hep_header_value`` does not
  match the C name that the DPI import calls.
* The files of ``common``, ``acl`` and ``port`` were edited while the run was
  going, so some of their points moved lines between the build and the report.
  The ``common`` figure in particular is not a measurement of the tests.

The table gives the points hit and counted for each unit.

================  ===========  ======  ===========  ======  ================
Unit              Lines        %       Branches     %       Note
================  ===========  ======  ===========  ======  ================
``common``        42/171       24.6    60/118       50.8    tree changed
``tlp_rx``        53/53        100.0   98/106       92.5
``tlp_tx``        68/68        100.0   82/82        100.0
``cpl_tracker``   0/95         0.0     0/174        0.0     tests fail
``cfg_space``     167/168      99.4    123/124      99.2
``mmio``          112/112      100.0   101/102      99.0
``queue_mgr``     294/326      90.2    379/398      95.2
``dma_rx``        74/81        91.4    142/144      98.6
``dma_tx``        70/72        97.2    161/166      97.0    one test fails
``irq``           61/66        92.4    104/120      86.7
``xlate``         242/254      95.3    299/300      99.7
``parser``        47/47        100.0   64/64        100.0
``classify``      40/40        100.0   63/66        95.5
``flow_table``    0/163        0.0     0/178        0.0     not compiled
``acl``           31/33        93.9    49/50        98.0    tree changed
``stats``         0/27         0.0     0/56         0.0     tests fail
``port``          76/76        100.0   107/116      92.2    tree changed
Total             1377/1852    74.4    1832/2364    77.5
================  ===========  ======  ===========  ======  ================

``hep_pkg.sv`` and ``hep_top.sv`` hold no line or branch point. Of the 153
tests listed, 101 contributed, 17 failed in their runs, ``regs_header`` did
not build and 34 had not run.

Exclusions
==========

Every exclusion is a line of ``dv/coverage/exclusions.txt`` that gives the
file, the line or range of lines, the kind of point and the reason. No point
is excluded today.

Cover points of the test plan
=============================

The cover points are those of the Coverage section of the Hobart-EP Top-Level
Verification Plan, held by the class ``hep_coverage``. They are read from the
covergroup records of the merged data file, matched by covergroup, cover point
and bin name.

No contributing test instantiates ``hep_coverage``, so none of the 28 bins
below is hit. The top-level tests that sample them had not run (section
Results).

=================  ====================================================  =====
Cover point        Bins                                                  Hit
=================  ====================================================  =====
Outcome            malformed, no_instance, flow, acl, mac_error,         0/14
                   overflow, no_desc, not_present, permission,
                   out_of_range, read_error, vf_disabled, delivered,
                   forwarded
Parse status       ok, beyond_window, malformed, fragment, non_ip        0/5
Page size          page_4k, page_2m, page_1g                             0/3
Completion split   whole, two, several                                   0/3
Credit stall       posted, non_posted, completion                        0/3
=================  ====================================================  =====
