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
build, so 17 of the frame synchronizer tests at P = 16 run from one
binary. A source named in ``dv/coverage/joined.txt`` does not count in this
comparison. It joins the build of its testbench for every test of the group,
because it acts only when a test's own data asks for it. Today this is the
tap preset bind of ``mimo_recentre_shift``, which forces the equalizer's tap
accumulators only when the test's data folder holds ``preset.txt``, so that
test runs from the build of the other equalizer tests and needs no build of
its own (about 600 s of processor time in the last whole run). The top-level tests share one build for each size. ``dv/coverage/run_coverage.py``
turns each test's ``tb.sv`` into a named generate block of one testbench and
starts its initial blocks only when ``+test=NAME`` names the test. A test
whose file list takes the ``tb.sv`` of another test's folder runs that
test's block with its own data, so ``top_16qam_sop_fast`` runs as
``top_16qam_sop_rotation`` and ``top_los_wide`` as ``top_los_flip``, and
neither needs a build of its own. Both passed in Verilator from a shared
build of those two blocks, which took 422 s of processor time. A
top-level test whose ``tb.sv`` does not have the usual form (one harness
named ``h``, a parameter ``SymbolsPerBeat`` and initial blocks only) gets a
build of its own, and the run says so. Today this is
``top_capture_backpressure``, which has a second harness. Such a build also
reads ``dv/coverage/own_build.vlt``, which keeps the AXI4 memory model out of
line (see Testbenches in Verilator).

The top-level build draws its start state at run time (``--x-initial unique
--x-assign unique``), so ``top_random_init`` runs from the shared build with
``+verilator+rand+reset+2`` and every other test with
``+verilator+rand+reset+0``. Every run gets ``+verilator+error+limit+1000``,
so a failed check does not stop the run before the testbench prints its
result, as in the simulator.

The C++ of each build is compiled without optimization, because a build takes
longer than the runs from it. Verilator writes the C++ in files of at most
5,000 statements and joins them into four compile units for each compile
job. By default it joins them into one unit per job, and one unit of the
top-level testbench then needs 1.8 GB to compile. Only one top-level build
runs at a time, the top-level builds are started first, and a build starts
only when the machine has its estimated memory free beside a reserve of
4 GB (1.5 GB for each compile job of a top-level build, 0.8 GB for a unit
build). While a build waits for memory the run says so. Note that Verilator
itself stays resident while the C++ compiles, with about 2.7 GB for the
top-level testbench.

A top-level build at ``-O1`` (``--optimize-top 1``) was measured against
``-O0`` on the loaded shared machine, with the blocks of ``top_regs``,
``top_los`` and ``top_16qam_fixed_cd``. Verilator took 266 s of processor
time, 21 of the 22 C++ objects took 2,099 s, and the last one (a compile
unit of the slow code) had taken 1,025 s without ending when it was
stopped, against 1,053 s for the whole ``-O0`` build of all the top-level
blocks in the last whole run. The build ran past the runner's limit of
3,600 s of wall time. So ``-O1`` costs at least 2,300 s more in the shared
top-level build alone, and an estimated as much again in the build of
``top_capture_backpressure``. To pay, the runs from ``-O1`` builds would
have to save about as much as the selected top-level runs take at ``-O0``
(about 4,600 s), so ``-O0`` stays the default for every build. The runs
from the ``-O1`` build were not timed, and ``-O2`` was not tried, because
it can only cost more to build. At ``-O0`` on the same machine, ``top_regs`` took 90 s and
``top_16qam_fixed_cd`` 229 s of processor time.

Every build links the same Verilator runtime library (``verilated.cpp``,
coverage, cover groups, threads and timing), which takes about 22 s of
processor time to compile at ``-O0``. The first build of a run keeps its
runtime objects in ``build/coverage/runtime_O<level>``, and each later
build copies them in and tells make to take them as they are, because they
depend on the makefile that each build writes anew. A kept object that is
older than one of its sources is dropped. This cut the unit builds of
``mon`` and ``tr`` from 70 s and 56 s to 45 s and 34 s of processor time.
Within each build, the runs start longest first, by the seconds in
``selected.txt`` (see Selection), and a test that the selection has not
seen starts before them.

Sizes
-----

Coverage builds and runs the tests at P = 16, which are 131 of the 238 tests
in ``dv/tests.list``. The tests at P = 32, 64 and 128 are left out, because
a Verilator build takes far longer than the test itself, and with a second
size the builds and runs would not fit the half hour of CI beside the other
targets. A test left out normally has a twin at P = 16 that runs the same
testbench and test folder with another seed, so its lines are counted from
the twin. ``make coverage`` checks this and fails if a test has no twin at
the sizes it builds, unless the test is named in ``dv/coverage/left_out.txt``
with its reason. Two tests are named there, and their lines are not counted.
The -520 ps/nm link of ``top_16qam_offset_minus_p32`` needs the overlap-save
block of P = 32. ``mimo_recentre_p128`` has a test folder of its own,
because its channel is built for P = 128, and ``mimo_recentre`` runs the
re-centre at P = 16. Code that only another size elaborates, such as a
generate branch taken only at that size, is not in any build and is not
counted, neither as hit nor as missed.

``make coverage`` prints the names of the 107 tests at P = 32, 64 and 128
that it leaves out, and the reason for each of the two without a twin.

``COVERAGE_SIZES="16 32"`` builds and runs the tests at P = 32 as well. The
figures in ``dv/coverage/recorded.txt`` hold for the default size only.

Selection
---------

``make coverage``, which CI runs, runs the tests that
``dv/coverage/selected.txt`` marks ``run`` and every test that it does not
name, and leaves out those marked ``skip``. Every test together needs about
18,000 s of processor time, and CI on two cores leaves coverage about 3,500 s
beside the other targets, so the pick is made for that budget
(``COVERAGE_BUDGET``). ``make coverage-all`` runs every test and holds the
figures of the whole run.

``selected.txt`` is a generated file. ``make coverage-select`` writes it with
``dv/coverage/select_tests.py --budget SECONDS`` from the ``coverage.dat`` of
each test in ``build/coverage``, and ``--data`` can name further runs. The
script counts the RTL lines and branches as the report does, less the
exclusions, and the cover point bins by name. A test costs its run, and its
build as well while no test taken so far shares that build. The pick is made
in four steps:

#. Take the tests that hit the cover point bins, by the most bins not yet hit
   per second.
#. Add tests until every unit and all RTL reach 90 % of lines and of
   branches, by the most needed points per second.
#. Add tests by the most new points per second while the total stays within
   the budget.
#. Drop any pick whose points the other picks hit, the dearest first.

The first two steps do not look at the budget, so a bin or a unit that only
a dear test reaches can take most of it, and the pick can then miss points
that the candidates hit.

Only tests with data are candidates. A test without data in the runs read is
written as ``skip`` with ``-`` for its seconds, and a test that
``selected.txt`` does not name, such as a test added after the pick, runs,
and the run says so. The data of a known issue counts, because the report
merges it as well. Without ``--budget`` the script picks the cheapest set
that hits every point of the runs read.

Redo the pick when the tests or the RTL change much, because a shortened or
changed test can lose points that the pick relied on. Run the candidates
(``make coverage-all``, or ``make coverage TESTS="..."`` for a part), then
``make coverage-select``, then ``make coverage`` to measure the pick, and
write its figures into ``dv/coverage/recorded_pick.txt``. Runs into the same
build folder add up, because each run keeps the rows of the tests that it did
not run. The row of a build in ``builds.txt`` names only the tests of the last
run that built it, though, and a test that no row names is priced without its
build. So run every top-level candidate in one run.

The pick was made in two steps. The first was one run of 85 candidates at P = 16 with
``make coverage TESTS="..."``, one build of two jobs and three tests at a
time: the 78 tests that had data in the earlier pick and the seven tests at
P = 16 that it did not name (``top_hist_arbitration``,
``top_qpsk_early_cma``, ``top_16qam_coarse_fast``, ``top_fe_silence``,
``top_qpsk_los_dc``, ``top_fsync_status_track`` and ``top_commit_late``).
``top_fe_silence_p32`` is counted through its twin ``top_fe_silence``. Every
candidate passed in Verilator. The run took 2,540 s of processor time in its
21 builds (968 s in the top-level build) and 4,801 s in its runs (3,834 s in
the 13 top-level runs). The 37 tests that had no data in the earlier pick
were not candidates, and ``selected.txt`` lists them as ``skip`` with ``-``.

With ``--budget 3500`` the script keeps 15 of the 85 tests, which took
3,494 s of processor time with their 6 builds in that run (1,179 s in builds
and 2,315 s in runs). The first two steps alone took 3,207 s, of which
897 s went to ``top_qpsk_los_dc``, the only candidate that hits
``signal_lost_in_lock``. The pick hits 16 of the 20 cover point bins, which
are every bin that a candidate hits, and 4,807 of the 4,824 RTL lines and
1,864 of the 1,873 RTL branches that the candidates hit.

The second step took the tests added after the first (``top_qpsk_coarse_short``,
``top_qpsk_coarse_short_low``, ``top_16qam_coarse_short``,
``top_fe_silence_dc``, ``top_16qam_fade`` and ``top_commit_sweep_duty87``)
and ``foe``, whose unit gained the growing coarse window, as candidates
beside the 15. The six ran with the 15 in an eight-core CI run of
``make coverage`` on commit ``324cd36``, beside other simulations, and
``make coverage TESTS=foe`` added ``foe`` to the same folder. The costs of
that run came out about 15 % above those of the first, so the budget was
raised to 4,200 s. With ``--budget 4200`` the script keeps the 15 tests and
adds ``foe``, 4,157 s of processor time with their builds in that run. The
16 tests hit every point that the 22 candidates hit (4,836 RTL lines, 1,882
RTL branches and 16 bins), so the six added tests hit no point that the pick
misses, although their runs took about 6,800 s.

The third step took the three tests added with the equalizer's row test
(``mimo_same_data``, ``mimo_rows`` and ``top_qpsk_same_data``) as candidates
beside the 16, from the five-core CI run of ``make coverage`` on commit
``f7e6585``, which ran beside a use case simulation at P = 128. Under that
load the 16 took 4,332 s with their builds, so the budget was raised to
4,500 s, and with ``--budget 4500`` the script keeps the 16 and leaves out
the three, which hit no point that the 16 miss (4,897 RTL lines, 1,942 RTL
branches and 16 bins). ``top_qpsk_same_data`` alone took 817 s of processor
time in that run and ``mimo_same_data`` 613 s with its build.

.. list-table:: Tests of ``make coverage``
   :header-rows: 1

   * - Group
     - Tests
   * - Top level (one build)
     - ``top_reset``, ``top_random_init``, ``top_regs``,
       ``top_16qam_fixed_cd``, ``top_qpsk_ppm_minus``,
       ``top_qpsk_cycle_slip``, ``top_fe_silence``, ``top_qpsk_los_dc``,
       ``top_commit_late``
   * - Unit level
     - ``ctl``, ``mon``, ``foe``, ``fe_gsop``, ``fe_clip``, ``tr_gearbox``,
       ``llr_quiet``

The top-level tests added to the pick are there for bins.
``top_commit_late`` hits ``commit_in_lock``, ``top_qpsk_los_dc``
``signal_lost_in_lock``, and ``top_fe_silence`` both capture stall bins.

.. list-table:: Points that the candidates hit and the pick does not
   :header-rows: 1

   * - Unit
     - Points
     - Candidates that hit them
   * - cdc
     - The advance slip of the sample window (``chd_cdc.sv``, 3 lines), the
       clamp of the search centre at both ends of its span (3 lines, 1
       branch) and its follow in track (1 line, 1 branch) in
       ``chd_cdc_search.sv``
     - ``cdc_slip``, ``tr_chain_fast`` and ``tr_chain_short`` the slip,
       ``cdc_centre`` the centre, and ``tr_chain_cd_centre`` its follow
   * - fsync
     - The differential turn-back of the output (1 line, 1 branch) and the
       mark miss count in lock (1 branch)
     - ``fsync_commit``, ``fsync_diff`` and ``fsync_mode`` the turn-back,
       ``fsync_loss`` and ``fsync_slip_unlock`` the miss count
   * - mimo
     - The tap readback of an index past the last tap (2 lines, 1 branch),
       a re-centre request while busy (1 line, 1 branch) and the load of the
       tap accumulators (3 lines, 3 branches)
     - ``mimo_filter`` the readback, ``mimo_recentre`` the request, and
       ``mimo_cma``, ``mimo_recentre`` and ``mimo_reseed`` the load
   * - tr
     - The advance slip of the clock recovery loop (3 lines)
     - ``tr_loop``, ``tr_chain_fast``, ``tr_chain_short``

Every other test at P = 16 is left to ``make coverage-all``: the other 66
unit-level candidates, among them the nine ``tr_chain`` tests and their
build, the six unit-level tests that were not candidates (the three
``rx_chain`` tests, ``mimo_cma_late``, ``mimo_reset`` and ``mimo_rings``),
the top-level candidates ``top_hist_arbitration``, ``top_qpsk_early_cma``,
``top_16qam_coarse_fast`` and ``top_fsync_status_track``, the six top-level
candidates of the second step, and the 31
top-level tests that were not candidates, among them the build and run of
``top_capture_backpressure`` and ``top_commit_diff_mode``, the overflow tests,
the re-centre tests and the long runs such as ``top_soft_reset_traffic``,
``top_adc_saturation``, ``top_los`` and ``top_commit_locked``.

Running coverage
----------------

``make coverage`` builds and runs the tests of ``dv/tests.list`` at the
sizes above that the selection keeps, then merges and reports. ``make coverage TESTS="fsync_acquire
llr_qpsk"`` runs some tests, which is useful to check a testbench in
Verilator, but the report then fails because the other tests gave no data.
``make coverage COVERAGE_OPTIONS=--reuse`` keeps every build whose binary is
newer than its sources, and the result and data of every test that ran from
such a binary, so that you can resume a run that was stopped. The results
are placed under ``build/coverage``: one folder per build in ``builds``, one
per test in ``tests``, the merged ``merged.dat`` and ``merged.info``, the
annotated sources in ``annotated``, and ``results.txt`` and ``builds.txt``
with each test's result and each build's time, processor time and peak
memory.

Each step of a build or run (the Verilator build with its compile jobs, or
one test's ``gen.py``, simulation and ``check.py``) is stopped when it and
the processes it started have used ``--timeout`` seconds of processor time
(3,600 by default), by the same step limit as in ``make test`` (see Running a
test in *Verification*). A wall-clock limit would also count the time that a
step spends behind other work, and on two loaded cores that stopped the
top-level build and ``top_16qam_overflow`` in CI although neither had hung.
The time a build waits for memory is spent before its step starts and counts
against no limit. A step that gains under 1 s of processor time in 1,200 s,
or runs four times ``--timeout`` in wall time, is stopped as hung, and a
simulation that hangs inside the testbench is stopped by its cycle watchdog.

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
     - C++ compile jobs of each build
   * - ``COVERAGE_JOBS``
     - 3
     - Test runs at a time
   * - ``COVERAGE_SIZES``
     - 16
     - Sizes that are built and run
   * - ``COVERAGE_ALL``
     -
     - Any value runs every test, not only the selection
   * - ``COVERAGE_BUDGET``
     - 3500
     - Processor seconds of builds and runs that ``make coverage-select``
       picks for
   * - ``COVERAGE_OPTIONS``
     -
     - Further options of the runner, such as ``--reuse``,
       ``--memory-reserve GB`` or ``--optimize-top LEVEL``

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/coverage/run_coverage.py``
     - Groups the tests by build, writes the shared top-level testbench,
       builds and runs
   * - ``dv/coverage/report.py``
     - Merges every test's ``coverage.dat`` with ``verilator_coverage``,
       reports lines and branches per RTL file and per unit, and lists every
       cover point bin with its hits
   * - ``dv/coverage/select_tests.py``
     - Picks the tests of ``make coverage`` from the data of a whole run
   * - ``dv/coverage/joined.txt``
     - Sources that join the build of their testbench for all its tests,
       each with its reason
   * - ``dv/coverage/selected.txt``
     - The pick, generated by ``select_tests.py``
   * - ``dv/coverage/exclusions.txt``
     - Excluded lines and branches, one ``file:line[-line] kind reason`` row
       each
   * - ``dv/coverage/recorded.txt``
     - The floors of ``make coverage-all`` from the last whole run, and the
       cover point bins known to miss
   * - ``dv/coverage/recorded_pick.txt``
     - The floors of ``make coverage`` from a measured run of the pick, and
       the bins that the pick leaves to ``make coverage-all``

A branch is what Verilator counts as one (each arm of an ``if``, a ``case``
item or a conditional operator). Testbench, checker and macro model files are
left out of the line and branch figures. A unit's files are those its
``rtl/chd_<unit>.f`` names, and the shared files of ``chd_common.f`` count as
the unit ``common``.

Pass and fail
-------------

``make coverage`` fails on a broken run and on a drop, and on nothing else:

* a build that fails, a test at the sizes built that was not run, a test
  that fails in Verilator although ``dv/tests.list`` does not list it as
  ``known``, or such a test that writes no data file,
* a test of another size without a twin at the sizes built,
* a unit that no test builds, or no cover point at all,
* a line of a data file or of the merged ``.info`` file that the report
  cannot read, an exclusion row that it cannot read or that names lines that
  do not exist,
* a unit's line or branch figure, or that of all RTL, under the floor that
  the floors file holds for it,
* a floor in the floors file under 90 %,
* a cover point bin that no test hits and that the floors file does not list
  as a known miss.

The floors file of ``make coverage`` is ``dv/coverage/recorded_pick.txt``,
and that of ``make coverage-all`` and of ``make coverage TESTS="..."`` is
``dv/coverage/recorded.txt``. A figure under 90 % is a miss of the target.
The report prints it, and it is listed under Results below, but it fails the
run only through the rules above. When a change raises the figures, record
the new ones in the floors file of the target that measured them, so that the
next run holds them. A floor must not be set above the figure that its
target measured.

Results
-------

The figures below are those of the 16 picked tests, merged by
``dv/coverage/report.py`` with the pick from the folder of the second step,
and less 0.5 they are the floors in ``dv/coverage/recorded_pick.txt``. The
floors sit below the figures because the start state that
``top_random_init`` draws, and the points that only it hits, can move with
the set of blocks in the shared top-level build. Every unit but chd_foe and
chd_cpr gave the figures of the first step's measured pick, whose run took
3,451 s of processor time. chd_cpr's branches rose from 97.3 % to 97.4 %
with the held beat's own mode, and its floor was kept. Every unit and all RTL meet 90 %, and 16 of the 20 cover
point bins are hit. The column of the candidates is that of the first step,
on the RTL before the coarse window grew.

.. list-table:: The pick at P = 16, ``make coverage``
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - The 85 candidates (``make coverage TESTS="..."``)
     - Floor of the whole run (``recorded.txt``)
   * - cdc
     - 95.7 %
     - 94.5 %
     - 97.2 %, 95.5 %
     - 97.1 %, 95.5 %
   * - common
     - 93.5 %
     - 95.3 %
     - 93.5 %, 95.3 %
     - 90.8 %, 93.4 %
   * - cpr
     - 97.9 %
     - 97.4 %
     - 97.9 %, 97.3 %
     - 97.9 %, 97.3 %
   * - ctl
     - 99.6 %
     - 98.2 %
     - 99.6 %, 98.2 %
     - 99.6 %, 98.1 %
   * - fe
     - 96.9 %
     - 97.7 %
     - 96.9 %, 97.7 %
     - 97.9 %, 98.5 %
   * - fft
     - 100.0 %
     - 100.0 %
     - 100.0 %, 100.0 %
     - 100.0 %, 100.0 %
   * - foe
     - 97.7 %
     - 97.6 %
     - 98.4 %, 98.5 %
     - 98.4 %, 98.3 %
   * - fsync
     - 98.6 %
     - 96.4 %
     - 98.8 %, 97.2 %
     - 98.8 %, 97.6 %
   * - llr
     - 99.7 %
     - 94.0 %
     - 99.7 %, 94.0 %
     - 99.7 %, 93.2 %
   * - mimo
     - 94.7 %
     - 96.5 %
     - 95.6 %, 98.7 %
     - 95.5 %, 98.1 %
   * - mon
     - 96.7 %
     - 95.5 %
     - 96.7 %, 95.5 %
     - 98.6 %, 95.5 %
   * - tr
     - 97.8 %
     - 96.6 %
     - 98.3 %, 96.6 %
     - 98.3 %, 96.6 %
   * - All RTL
     - 97.5 % (4,836 of 4,960)
     - 96.5 % (1,882 of 1,950)
     - 97.9 %, 97.0 %
     - 98.1 %, 97.0 %

The pick hits the same 16 bins as the 85 candidates. It does not hit
``gearbox_overflow``, ``soft_reset_in_lock``, ``llr_mode`` QPSK with
differential decoding and ``timing_slip_in_lock`` advance, which
``recorded_pick.txt`` lists as the known misses of ``make coverage``. An
earlier coverage run of further tests on commit e6fff1c found the tests
below for three of them, and the earlier whole run below found
``top_qpsk_overflow`` for ``gearbox_overflow``. None of them was a candidate of this pick.

.. list-table:: Tests that hit the pick's missed bins, commit e6fff1c, 3 runs at a time on shared cores
   :header-rows: 1

   * - Test
     - Wall time of the run
     - Bins of the pick's misses that it hits
   * - ``top_qpsk_ppm_plus``
     - 241 s
     - ``timing_slip_in_lock`` advance
   * - ``top_commit_locked``
     - 365 s
     - ``llr_mode`` QPSK differential
   * - ``top_commit_diff_mode``
     - 372 s, and a build of its own (878 s of processor time)
     - ``llr_mode`` QPSK differential
   * - ``top_soft_reset_traffic``
     - 511 s, failed its bit error bound (151 errors against 149)
     - ``soft_reset_in_lock``

``top_soft_reset_traffic`` fails in Verilator by 2 errors over its bound,
where it passes in the simulator with 144 errors, so ``make coverage-all``
failed on it in that run.

The figures of the 85 candidates are not those of a whole run, because the
capture test, the overflow tests and the other top-level tests without data
were not among them. They stay under the floors of ``recorded.txt`` in the
lines of all RTL and of chd_mon, the branches of chd_fsync and both figures
of chd_fe, and meet every other floor of it. In no candidate does
Verilator count a hit of the saturation arms of ``clamp_out``,
``limit_step`` and ``clamp_state`` in ``chd_fe_gsop.sv`` (122 of 131 lines
and 49 of 52 branches hit), although ``fe_gain_skew`` and ``fe_saturate``
were among them and the generator of ``fe_saturate`` asserts that the model
reaches each of these limits. Why the arms read zero was not determined. So
chd_fe reads 96.9 % of lines and 97.7 % of branches in the pick and in the
candidates alike, under the 97.9 % and 98.5 % of ``recorded.txt``.

The figures of the latest whole run at P = 16 were taken before its
last test, ``top_16qam_overflow``, had ended, so 107 tests gave data. Over
all RTL it hit 98.1 % of the lines and 97.0 % of the branches, every unit
reached 93.5 % or more in both, and all 20 cover point bins were hit. The
figures of cdc, foe, fsync, llr and mimo fell below those of the earlier
run below, because the sliding trellis, the ring estimate, the carry-save
arithmetic and the delay lines in RAM added arms that no test takes, among
them the P = 128 arm of the trellis, the saturation of the pilot error count
and the equalizer's output clamp. ``recorded.txt`` holds the lowered figures
of those units and of all RTL. The two saturation functions of the FFT are
excluded (see Exclusions). The
re-centre of chd_mimo and the registered marks of chd_fsync came after it,
and no whole run has been made since, so their lines and branches have not
been counted.

The figures below come from an earlier whole ``make coverage`` run at P = 16
on a clean clone, with two builds of two jobs and three
tests at a time, while the machine also ran other work. It took 8,296 s of
processor time in builds and runs. All 100 tests at P = 16 ran and passed,
and every test of another size has its twin among them, except
``top_16qam_offset_minus_p32`` (``left_out.txt``). The report found every
unit and all RTL at 90 % or more of lines and branches and all 20 cover
point bins hit. It failed only its comparison with the recorded figures of
an earlier run, because the input SNR added to chd_mon brought three branches
that no test takes: the saturation arms of the window totals in
``chd_mon_band.sv`` (``power_total``, ``noise_sum_q`` and ``power_sum_q``).
``recorded.txt`` then took the figures of this run.

After this run, the adder trees of chd_mon and chd_llr became one shared
tree, ``chd_sum_tree.sv``, which ``chd_common.f`` lists and the report
counts in the unit common, and the input SNR stages of chd_mon got one valid
shift register in place of a reset block per stage. chd_mon lost 51 lines
and 17 branches, all of which the ``mon`` test hits (16 lines and 7
branches of the tree, 35 lines and 10 branches of the reset blocks), so
``recorded.txt`` holds chd_mon at 98.6 % of lines (412 of 418) and 95.5 %
of branches (147 of 154), computed from the table below less those points.
chd_llr lost the 2 branches of its tree, of which 1 was hit, and common
gained the tree with every line and branch hit, so their figures can only
rise. The latest whole run above came after these changes.

.. list-table:: Lines and branches at P = 16
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Meets 90 %
   * - cdc
     - 97.1 %
     - 95.7 %
     - Yes
   * - common
     - 90.8 %
     - 93.4 %
     - Yes
   * - cpr
     - 97.9 %
     - 97.3 %
     - Yes
   * - ctl
     - 99.6 %
     - 98.1 %
     - Yes
   * - fe
     - 97.9 %
     - 98.5 %
     - Yes
   * - fft
     - 100.0 %
     - 100.0 %
     - Yes
   * - foe
     - 98.5 %
     - 98.3 %
     - Yes
   * - fsync
     - 99.7 %
     - 98.5 %
     - Yes
   * - llr
     - 100.0 %
     - 93.2 %
     - Yes
   * - mimo
     - 99.4 %
     - 98.1 %
     - Yes
   * - mon
     - 98.7 %
     - 95.9 %
     - Yes
   * - tr
     - 98.3 %
     - 96.6 %
     - Yes
   * - All RTL
     - 98.7 % (4,631 of 4,692)
     - 97.1 % (1,850 of 1,905)
     - Yes

Verilator counted 1,841 branches in the first whole run at P = 16, against 3,313 in the earlier
partial run at P = 16 and 32, where the builds of the two sizes gave the same
lines separate branch points. The branch figures of chd_cdc, chd_ctl,
chd_fsync, chd_llr, chd_mimo and chd_tr are 0.3 to 2.5 points lower than in
that run, and ``dv/coverage/recorded.txt`` then took the figures of this run.
The lowest are chd_llr at 93.2 % (``chd_llr_slice.sv`` has 20 of 27 branches
hit, and the adder tree 1 of 2) and chd_cdc at 95.7 %. The ten
tests of chd_fsync at P = 32 that ran in the stopped part of the run hit no
line or branch that the tests at P = 16 missed, and elaborated no line that
the P = 16 build lacks. The other units were not compared in this way.

chd_fe reaches 98.5 % of its branches, against 83.7 % before. The unit test
``fe_saturate`` drives the gain, the skew filter, both output clamps and both
orthogonalizer states to both limits, the steps of the states to both limits
of their 17-bit saturation and past their 24-bit form, and checks every output beat, power and clip count against the
model. Its generator asserts that the model reaches each of these limits.
Limits that are one LSB off are not seen by it, because the 22-bit states
reach the outputs only through their top 12 bits.

.. list-table:: Cover points, 100 tests
   :header-rows: 1

   * - Bin
     - Hits
   * - ``step`` idle, CD scan, clock, CMA, FOE, frame, track
     - 2,133, 561, 45,042, 9,893, 12,616, 32,058, 226,839
   * - ``llr_mode`` QPSK, 16QAM, QPSK with differential decoding
     - 125,141, 75,322, 4,462
   * - ``soft_reset_in_lock``, ``commit_in_lock``, ``signal_lost_in_lock``
     - 2, 2, 3
   * - ``clip_in_lock``, ``carrier_slip_in_lock``
     - 523, 217
   * - ``timing_slip_in_lock`` advance, retard
     - 107, 64
   * - ``gearbox_overflow``
     - 13,458 (``top_qpsk_overflow``)
   * - ``capture_address_stall``, ``capture_data_stall``
     - 210 and 3,810 (``top_capture_backpressure``)

An earlier run, pieced together from restarts on the loaded machine, took
4,420 s of processor time in builds and 3,864 s in runs. The two top-level
builds (about 900 s and 1,130 s of processor time) run one after the other,
and the capture test can only start after the second, so they form the
longest chain of a run. ``.ci/run`` gives the wall time of the run in CI.

Exclusions
----------

Every row of ``dv/coverage/exclusions.txt`` has its reason in the file.
Three rows exclude constant functions that only build localparams and
parameters during elaboration (the dispersion tables, the ring tables of
carrier recovery and the butterfly slots, rotations and twiddle entries of
the FFT), so no simulation step runs them. The fourth excludes the rotation
functions of ``chd_fft_butterfly``, whose arm is chosen by a parameter.
Verilator folds each call at elaboration and counts none of its arms, not
even the one that every FFT test runs through. The last two exclude the
saturation functions of ``chd_fft_butterfly`` and ``chd_fft_twiddle``, which
are called only from continuous assignments. Verilator counts no such call,
so their arms read zero although every FFT test runs through them.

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
* A reference to an enum item through the hierarchy
  (``dut.u_search.SearchDecide``) stops the build with an internal error
  when the module is parameterized away from its default, as at P = 32. The
  search testbench compares the state by its ``name()`` instead.
* The same unmasked print also hits a signed field of a plain packed struct
  through ``$signed()``, as in ``$signed(cdc_ctl_status.centre)``, which
  failed ``cdc_search_zero_p32`` and ``cdc_search_plus_p32``. The search
  testbench prints it through ``int'()`` as well.
* An unpacked struct type declared inside a module (``burst_t`` of
  ``chd_axi_mem``) is written twice into one C++ header when the module is
  inlined into two specializations of its parent, and the C++ compile stops
  with a redefinition error. This stopped the build of
  ``top_capture_backpressure``, whose two harnesses differ in
  ``FilePrefix``. The build of that test reads ``dv/coverage/own_build.vlt``,
  which keeps ``chd_axi_mem`` out of line. Moving the type into
  ``chd_tb_pkg`` would also avoid it, but that changes a source of every
  top-level build.
