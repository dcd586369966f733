Coverage
========

We measure code coverage with Verilator's own instrumentation, and every test
gives its verdict and its coverage in one run. ``make test`` builds every
test with ``--coverage-line`` and ``--coverage-user`` under ``build/cov/``,
runs it and records its verdict and data there. ``make coverage`` then merges
that data with ``verilator_coverage --write`` and checks the RTL totals
without running the tests again. The target is 90% of the RTL's lines and 90%
of its branches, every exclusion with a reason, and every cover point of the
test plan hit. A failing test is measured like a passing one, and the report
lists it without changing the coverage verdict.

Running
-------

``make test`` writes ``build/cov/tests.txt`` with each verdict and a
fingerprint of the sources the tests read (``Makefile``, ``mk/``, ``rtl/``,
``sw/`` and ``dv/`` without the mutant, proof and model folders, the known
issues and the exclusions). ``make coverage`` uses the data only when the
fingerprint matches and every test of ``COVERAGE_TESTS`` is recorded, and
otherwise runs those tests itself first and says why. It prints a table per
file, the cover points and a closing line that starts with ``PASS coverage``
or ``FAIL coverage``, after which make returns an error.

* ``make coverage-report`` reports again from the last data and runs no test.
* ``COVERAGE_TESTS`` selects tests and ``COVERAGE_MIN`` changes the threshold
  for a trial run.
* ``COVERAGE_TIMEOUT`` (3600 s) bounds each test. A test that runs out of
  time fails and writes no data, and a test with no data file fails the run.

``programs`` is left out of ``COVERAGE_TESTS``, because it checks the QEMU
traces and simulates nothing. A test run by hand (``make test-<name>``) uses
the plain builds and writes no coverage data. The coverage builds use the
optimization levels given under Checks in CI in the verification note, which
change the run time only.

.. list-table::
   :header-rows: 1

   * - output in ``build/cov/``
     - contents
   * - ``data/<test>/<pid>.dat``
     - one data file per simulation run
   * - ``logs/<test>.log``
     - output of the test's make target
   * - ``tests.txt``
     - fingerprint and verdicts of the last ``make test``
   * - ``merged.dat``
     - every run merged, cover properties included
   * - ``rtl.dat``
     - RTL points only, merged over instances, after exclusions
   * - ``summary.txt``
     - ``verilator_coverage --report summary,hier`` of ``rtl.dat``
   * - ``annotate/``
     - annotated sources, every point hit once counts

A ``--binary`` model writes ``coverage.dat`` only when ``main()`` returns, and a
failing test ends in ``$fatal`` or a failed assertion before that. The
coverage build therefore adds ``dv/coverage/coverage_file.cpp``, which
replaces ``vl_finish`` and ``vl_stop`` (``VL_USER_FINISH``, ``VL_USER_STOP``)
so that every run, a stopping one included, writes its data under
``DMI_COVERAGE_DIR`` with its process id in the name. Messages and exit
status are unchanged.

What is counted
---------------

Only points in files under ``rtl/`` are counted. ``dv/coverage/coverage.vlt``
turns line and branch coverage off for every file under ``dv/``, while cover
properties there stay instrumented. A point is identified by file, line,
column and kind, so instances, parameter sets and tests are merged, and a
point counts as covered when any of them reached it.

.. list-table::
   :header-rows: 1

   * - figure
     - Verilator points
   * - lines
     - every ``line`` point, a statement block or one arm of an ``if`` or ``case``
   * - branches
     - every ``line`` point that is an ``if``, ``else``, ``elsif`` or ``case`` arm, and every ``branch`` point (an ``if`` without ``else``, both arms of a ``?:``)

Continuous assignments carry no line point, so a file made only of
assignments and instances (``dmi_ifu``, ``dmi_deliver``, ``dmi_ic_tags``,
``dmi_bpu_hash``) has no points and is listed as such. The script checks its
counts against ``verilator_coverage``'s own summary of ``rtl.dat`` and fails
when they differ. Toggle and expression coverage are not collected.

Cover points
------------

The test plan is the verification note. Its cover points are the names in
double back-quotes that open a row or an item in its section titled "Cover
points". Each name is the label of a ``cover property``, alone
(``c_commit_full``) or with its module (``dmi_ftq_checker.c_commit_full``), or
a covergroup, coverpoint or bin as ``group.point.bin``, where a group or point
is hit when all of its bins are. The report lists every cover point in the
data, the labelled cover properties and covergroups in ``dv/`` that no
instrumented build contains, and the state of each planned point. A missing
plan, a plan with no cover points, or a planned point absent from the data
fails the run.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion per line: the RTL file, a
piece of text found on exactly one line of it, and the reason, separated by
``|``. Every point that starts on that line is dropped. An entry with no
reason, whose text matches no line or several, or that drops no point fails
the run, so a stale entry cannot hide. We exclude only unreachable defaults,
branches of the other variant and debug code. The list is empty, because
every point still uncovered can be reached.

Results
-------

.. list-table::
   :header-rows: 1

   * - figure
     - result
     - target
     - make target
   * - lines
     - 98.7% (524 of 531)
     - 90%
     - ``coverage``
   * - branches
     - 98.6% (1,262 of 1,280)
     - 90%
     - ``coverage``
   * - planned cover points
     - 19 of 19
     - all
     - ``coverage``

These figures come from the ``.ci/run`` of a clean clone of commit 4404bda,
in which all 120 tests passed and no point was excluded.
