Coverage
========

Line, branch and cover point coverage is measured in Verilator, because the
simulator counts no line or branch coverage. Each testbench is built once for
each size with ``--binary --timing --assert --coverage-line --coverage-user``,
and every test that uses it runs from that build with its own data folder,
seed and plusargs, between the same ``gen.py`` and ``check.py`` steps as in
``make test``. The target is 90 % of the RTL's lines and of its branches, for
the RTL as a whole and for each unit, with every exclusion given a reason,
and every bin of the test plan's cover points (*Verification*, section Cover
points) hit by at least one test.

Builds
------

Unit tests whose file lists name the same sources at the same size share one
build, so the eleven ``fsync_*`` tests at P = 16 run from one binary. The
top-level tests share one build for each size. ``dv/coverage/run_coverage.py``
turns each test's ``tb.sv`` into a named generate block of one testbench and
starts its initial blocks only when ``+test=NAME`` names the test. A
top-level test whose ``tb.sv`` does not have the usual form (one harness
named ``h``, a parameter ``SymbolsPerBeat`` and initial blocks only) gets a
build of its own, and the run says so. Today this is
``top_capture_backpressure``, which has a second harness.

The top-level build draws its start state at run time (``--x-initial unique
--x-assign unique``), so ``top_random_init`` runs from the shared build with
``+verilator+rand+reset+2`` and every other test with
``+verilator+rand+reset+0``. Every run gets ``+verilator+error+limit+1000``,
so a failed check does not stop the run before the testbench prints its
result, as in the simulator.

The C++ of each build is compiled without optimization, because a build takes
far longer than its runs. The top-level build is started first, because it
is the longest single step.

Running coverage
----------------

``make coverage`` builds and runs every test of ``dv/tests.list``, then
merges and reports. ``make coverage TESTS="fsync_acquire llr_qpsk"`` runs
some tests, which is useful to check a testbench in Verilator, but the report
then fails because the other tests gave no data. The results are placed under
``build/coverage``: one folder per build in ``builds``, one per test in
``tests``, the merged ``merged.dat`` and ``merged.info``, the annotated
sources in ``annotated``, and ``results.txt`` and ``builds.txt`` with each
test's result and each build's time.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``COVERAGE_BUILDS``
     - 2
     - Builds at a time
   * - ``COVERAGE_BUILD_JOBS``
     - 2
     - C++ compile jobs of each build, twice that for a top-level build
   * - ``COVERAGE_JOBS``
     - 3
     - Test runs at a time

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/coverage/run_coverage.py``
     - Groups the tests by build, writes the shared top-level testbench,
       builds and runs. With ``--reuse`` it keeps a build whose binary is
       newer than every source it was built from
   * - ``dv/coverage/report.py``
     - Merges every test's ``coverage.dat`` with ``verilator_coverage``,
       reports lines and branches per RTL file and per unit, and lists every
       cover point bin with its hits
   * - ``dv/coverage/exclusions.txt``
     - Excluded lines and branches, one ``file:line[-line] kind reason`` row
       each
   * - ``dv/coverage/recorded.txt``
     - The figures of the last full run and the cover point bins known to
       miss

A branch is what Verilator counts as one (each arm of an ``if``, a ``case``
item or a conditional operator). Testbench, checker and macro model files are
left out of the line and branch figures. A unit's files are those its
``rtl/chd_<unit>.f`` names, and the shared files of ``chd_common.f`` count as
the unit ``common``.

Pass and fail
-------------

``make coverage`` fails on a broken run and on a drop, and on nothing else:

* a build that fails, a test of the list that was not run, a test that
  fails in Verilator although ``dv/tests.list`` does not list it as
  ``known``, or such a test that writes no data file,
* a unit that no test builds, or no cover point at all,
* a line of a data file or of the merged ``.info`` file that the report
  cannot read, an exclusion row that it cannot read or that names lines that
  do not exist,
* a unit's line or branch figure under the one that
  ``dv/coverage/recorded.txt`` holds for it,
* a cover point bin that no test hits and that ``recorded.txt`` does not list
  as a known miss.

A figure under 90 % is a miss of the target. The report prints it, and it is
listed under Results below, but it fails ``make coverage`` only through the
rules above. When a change raises the figures, record the new ones in
``recorded.txt``, so that the next run holds them.

Results
-------

The figures below come from a partial run of the coverage runner and
``dv/coverage/report.py`` on a machine shared by the whole team, at a load of
45 to 60 runnable processes on eight cores. 57 of the 144 tests gave coverage
data, all of them unit tests at P = 16 (and the ``fsync`` and ``llr`` tests at
P = 128). The top-level build was not finished in time, so no top-level test
and no cover point was measured, and the units chd_ctl, chd_foe and chd_mon,
whose own tests had not run, have no figure. A unit's figure counts only the
tests that ran, and the total leaves out the three units without data.
``make coverage`` itself has not been run to its end.

.. list-table:: Partial run, 57 tests
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Meets 90 %
   * - cdc
     - 97.8 %
     - 96.8 %
     - Yes
   * - common
     - 90.1 %
     - 88.1 %
     - No, branches
   * - cpr
     - 97.2 %
     - 94.3 %
     - Yes
   * - ctl
     - No data
     - No data
     - Not measured
   * - fe
     - 97.9 %
     - 97.0 %
     - Yes
   * - fft
     - 57.0 %
     - 60.9 %
     - No, its own tests had not run (data from the ``cdc`` and ``tr_chain`` tests)
   * - foe
     - No data
     - No data
     - Not measured
   * - fsync
     - 100.0 %
     - 99.2 %
     - Yes
   * - llr
     - 99.3 %
     - 89.7 %
     - No, branches
   * - mimo
     - 99.4 %
     - 98.1 %
     - Yes
   * - mon
     - No data
     - No data
     - Not measured
   * - tr
     - 95.9 %
     - 90.9 %
     - Yes
   * - All RTL with data
     - 96.6 % (3,030 of 3,137)
     - 93.1 % (1,295 of 1,391)
     - Yes, for the nine units with data

Known misses of this run are the units under 90 % in the table, the three
units without data, and every cover point, since no top-level test ran.
``dv/coverage/recorded.txt`` holds the unit figures of this run. A whole run
must add the figures of ``ctl``, ``foe`` and ``mon`` and the cover point
bins that it misses before ``make coverage`` can pass, and it can also fail
where a unit's figure from the whole set of tests is under the one recorded
from this part of them. Two bins are recorded as known misses because no test
of the plan reaches them: ``chain_cover.step.cd_scan`` (every top-level test
fixes the dispersion) and ``chain_cover.gearbox_overflow.hit`` (the full-rate
+100 ppm run is not written).

Five ``tr_chain`` tests (``tr_chain_zero``, ``tr_chain_cd_centred``,
``tr_chain_cd_centre``, ``tr_chain_fast``, ``tr_chain_short``) failed in this
run because their build predates the int casts of the testbench logs (see
below), so their ``check.py`` read garbled ``tau`` and ``rate`` values. Their
coverage data is counted, because the casts change only what is printed.

Exclusions
----------

Every row of ``dv/coverage/exclusions.txt`` has its reason in the file. The
two rows exclude constant functions that only build localparams during
elaboration, so no simulation step runs them.

Testbenches in Verilator
------------------------

Verilator 5.052 differs from the simulator in the points below, and the
testbenches are written to give the same result in both.

* A ``%0d`` or ``%0h`` of a signed field of an element of a packed struct
  array that is selected by a variable index prints the field unmasked, with
  the bits of the next field above it. The testbenches print such fields
  through ``int'()``. This was the cause of the Verilator failures of
  ``cpr``, ``cpr_qam``, ``cpr_loop``, ``cpr_loop_qam`` and ``cdc_cd``,
  whose ``check.py`` read the logged values.
* A ``wait`` on an associative array lookup by a string key
  (``params.exists("cycles")``) is written into the C++ with unescaped
  quotes, and the build stops. The frame synchronizer and demapper
  testbenches wait on a flag instead.
* ``$urandom`` and ``$urandom_range`` draw another sequence from the same
  seed, so a test with random pacing gets other stimulus in Verilator, and
  its checks must hold for any draw.
