Coverage
========

We measure code coverage with Verilator's own instrumentation. Every test
runs once per CI run and gives both its verdict and its coverage. ``make
test`` builds every test with ``--coverage-line`` and ``--coverage-user``
under ``build/cov/``, runs each one and records its verdict and data there.
``make coverage`` then merges that data with ``verilator_coverage --write``
and checks the RTL totals against the target, without running the tests
again.
The target is 90% of the RTL's lines and 90% of its branches, with every
exclusion given a reason, and every cover point of the top-level test plan
hit.

The tests are run whatever their verdict, and a failing test is measured like
a passing one. The report lists the tests that failed, but a test failure does
not change the coverage verdict.

Running
-------

``make test`` writes ``build/cov/tests.txt`` when it ends, with each test's
verdict and a fingerprint of the sources that the tests read (``Makefile``,
``mk/``, ``rtl/``, ``sw/`` and ``dv/`` without the mutant, proof and model
folders, the known issues and the exclusions). ``make coverage`` uses the
data only if that record exists, its fingerprint matches the current sources
and it names every test of ``COVERAGE_TESTS``. Otherwise it runs those tests
itself first, on the same builds, and says why. A test registered in
``TESTS`` is in both runs without further change.

``make coverage`` prints the table per file, the cover points and a closing
line that starts with ``PASS coverage`` or ``FAIL coverage`` and gives the
figures. After a FAIL line make returns an error.

* ``make coverage-report`` reads the data of the last run again, for example
  after an exclusion has changed, and never runs a test.
* ``COVERAGE_TESTS`` selects a subset of the tests, and ``COVERAGE_MIN``
  changes the threshold for a trial run.
* ``COVERAGE_TIMEOUT`` (3600 s) bounds each test of ``make test``. A test that
  runs out of time is stopped and reported as failed, and the run that was
  cut writes no data. A test that leaves no data file at all fails the
  coverage run.

A single test built by hand (``make test-<name>``) uses the plain builds
under ``build/`` and writes no coverage data.

The coverage builds of the unit testbenches compile their C++ without
optimization, and those of the top level, the FTQ, the prediction pipeline
and its reference model, and the PMP and PMA checks with ``-O1``, as
described under Checks in CI in the
top-level verification note. The optimization level changes the run time
only, not what is counted.

``programs`` runs in ``make test`` but is left out of ``COVERAGE_TESTS``,
because it checks the QEMU traces and simulates nothing. The top-level tests
build the programs they replay.

.. list-table::
   :header-rows: 1

   * - output in ``build/cov/``
     - contents
   * - ``data/<test>/<pid>.dat``
     - one data file per simulation run
   * - ``logs/<test>.log``
     - output of the test's make target
   * - ``tests.txt``
     - fingerprint of the sources and the verdict of each test of the last ``make test``
   * - ``merged.dat``
     - every run merged, cover properties of the checkers included
   * - ``rtl.dat``
     - RTL points only, merged over instances, after exclusions
   * - ``summary.txt``
     - ``verilator_coverage --report summary,hier`` of ``rtl.dat``
   * - ``annotate/``
     - ``verilator_coverage --annotate`` of ``rtl.dat``, every point hit at least once counts

Per-run data files
~~~~~~~~~~~~~~~~~~

A ``--binary`` model writes ``coverage.dat`` into its working directory when
``main()`` returns. Every test runs from the repository root, and a failing
test ends in ``$fatal`` or a failed assertion, which exits before ``main()``
writes anything. The fragments are left as they are, and the coverage build
adds ``dv/coverage/coverage_file.cpp`` to each Verilator command through
``VERILATOR``. It replaces Verilator's ``vl_finish`` and ``vl_stop``
(``VL_USER_FINISH``, ``VL_USER_STOP``) so that each run names its file after
its process id under ``DMI_COVERAGE_DIR``, and a stopping run writes its data
before it exits. Messages and exit status are unchanged. Without
``DMI_COVERAGE_DIR`` a run writes ``coverage.dat`` as usual.

What is counted
---------------

Only points in files under ``rtl/`` are counted. The coverage builds read
``dv/coverage/coverage.vlt``, which turns line and branch coverage off for
every file under ``dv/``, so testbench, checker and model code carries no
counters. Cover properties in ``dv/`` are instrumented as before. A point is identified by its file, line,
column and kind, so the instances of a module, its parameter sets and all the
tests are merged, and a point counts as covered when any of them reached it
once.

.. list-table::
   :header-rows: 1

   * - figure
     - Verilator points
   * - lines
     - every ``line`` point, which is a statement block or one arm of an ``if`` or ``case``
   * - branches
     - every ``line`` point that is an ``if``, ``else``, ``elsif`` or ``case`` arm, and every ``branch`` point (an ``if`` without an ``else``, both arms of a ``?:``)

Continuous assignments carry no line point, and a ``?:`` in one carries two
branch points. A file made only of assignments and instances (``dmi_ifu``,
``dmi_deliver``, ``dmi_ic_tags``, ``dmi_bpu_hash``) therefore has no points
and is listed as such. The script checks its line and branch counts against
``verilator_coverage``'s own summary of ``rtl.dat`` and fails when they
differ. Toggle and expression coverage are not collected.

Cover points
------------

The test plan is the top-level verification note. Its cover points are the
names in double back-quotes that open a row or an item in its section titled
"Cover points" (and any subsection of it). Each name is one of:

* the label of a ``cover property``, alone (``c_commit_full``) or with its
  module (``dmi_ftq_checker.c_commit_full``);
* a covergroup, a coverpoint or a bin, as ``group.point.bin``, where a group or
  point is hit when all of its bins are.

The report lists every cover point found in the data, the labelled cover
properties and covergroups in ``dv/`` that no instrumented build contains, and
the state of each planned point. A missing plan, a plan with no cover points,
or a planned point that is absent from the data fails the run.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion per line, as the RTL file,
a piece of text that appears on exactly one line of it, and the reason,
separated by ``|``. Every point that starts on that line is dropped. An entry
with no reason, whose text matches no line or several lines, or that drops no
point fails the run, so a stale entry cannot hide.

We exclude only unreachable defaults, branches that belong to the other
variant, and code that exists only for debug. A feature that is not built yet
stays counted and shows as a miss. The list is empty at present, because every
point still uncovered can be reached.

Results
-------

Measured with ``make coverage`` on the tree that holds the fetch target
queue, prediction pipeline, L1I, ITLB, delivery and fence units, with 43 tests
run and none excluded.

.. list-table::
   :header-rows: 1

   * - tests
     - lines
     - branches
     - planned cover points
   * - all
     - 345 of 346 (99.7%)
     - 785 of 789 (99.5%)
     - none in the plan
   * - top level only
     - 325 of 330 (98.5%)
     - 731 of 752 (97.2%)
     - none in the plan

The run ends in FAIL, because the plan has no cover points yet. No
``cover property`` or covergroup was in any simulated build. The three in the
latency checkers under ``dv/formal/`` are not yet in a checker file list, and
the report names them. Line and branch coverage meet the target.

Nine top-level tests failed in that run and were measured all the same:
``top_interp``, ``top_recursion``, ``top_rvc``, ``top_fence_i_inflight``,
``top_sfence_inflight``, ``top_ftq_full``, ``top_dec_ready_low``,
``top_ubtb_loop`` and ``top_mbtb_loop``. ``tlm_icache_replace`` failed as a
known issue. An uninstrumented build fails ``top_ubtb_loop`` at the same
cycle, so the instrumentation does not change the verdicts.

One file is below 90%: ``dmi_ram_1r1w`` with 5 of 6 branches. The four
points still uncovered over all tests are:

* ``dmi_bpu``, the P3 redirect of the next block start, because ``p3_fire`` is
  tied low until the ITTAGE override is built;
* ``dmi_ftq``, the commit-stage bypass of a predecode record written in the
  same cycle as its commit read, never reached by any test;
* ``dmi_ram_1r1w``, the scrambled data that the simulation model returns for
  a read of the row written in the same cycle, which none of its users (FTQ,
  BPU, training) produced in any test;
* ``dmi_itlb``, an access fault returned by the L2 TLB, which neither the unit
  testbench nor the top-level L2 TLB model produces.

At the top level alone, the fence unit is the largest gap (16 of 24 branches
in ``dmi_fence_mon``, 4 of 5 in ``dmi_event_counter``), followed by
``dmi_bpu_train`` (17 of 19 lines) and four branches of ``dmi_ftq``.

Not covered yet
---------------

* Variant B has no top-level build, so its RTL is measured only through
  ``fence_regs_b``.
* The target joins CI once every unit runs at the top level.
