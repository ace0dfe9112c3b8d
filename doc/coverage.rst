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
longer than the runs from it. Verilator writes the C++ in files of at most
5,000 statements and joins them into four compile units for each compile
job. By default it joins them into one unit per job, and one unit of the
top-level testbench then needs 1.8 GB to compile. Only one top-level build
runs at a time, the top-level builds are started first, and a build starts
only when the machine has its estimated memory free beside a reserve of
4 GB (1.5 GB for each compile job of a top-level build, 0.8 GB for a unit
build). While a build waits for memory the run says so.

Sizes
-----

Coverage builds and runs the tests at P = 16 and P = 32, which are 138 of
the 169 tests in ``dv/tests.list``. The 31 tests at P = 128 are left out,
because a Verilator build of a unit at that size takes far longer than the
test itself (the lint of chd_cdc at P = 128 alone takes 340 s and 3 GB),
and these builds would not fit CI. Every test left out has a twin at P = 16
that runs the same testbench and test folder with another seed, so its
lines are counted from the twin. ``make coverage`` checks this and fails if a
test has no twin at the sizes it builds. Code that only P = 128 elaborates,
such as a generate branch taken only at that size, is not in any build and
is not counted. The tests left out are:

* ``fft_p128``, ``foe_p128``, ``ctl_p128``,
* ``tr_p128``, ``tr_loop_p128``, ``tr_gearbox_p128``,
* ``mimo_rde_p128``, ``mimo_reseed_p128``,
* ``cpr_p128``, ``cpr_qam_p128``, ``cpr_loop_p128``, ``cpr_loop_qam_p128``,
  ``cpr_marginal_p128``,
* ``cdc_search_minus_p128``, ``cdc_search_zero_p128``,
  ``cdc_search_plus_p128``,
* ``fsync_acquire_p128``, ``fsync_slip_p128``, ``fsync_false_slip_p128``,
  ``fsync_singularity_p128``, ``fsync_diff_p128``, ``fsync_reset_p128``,
  ``fsync_loss_p128``, ``fsync_commit_p128``, ``fsync_clear_p128``,
  ``fsync_mode_p128``, ``fsync_burst_p128``,
* ``llr_qpsk_p128``, ``llr_16qam_p128``, ``llr_reset_p128``,
  ``llr_quiet_p128``.

``COVERAGE_SIZES`` sets the sizes. With ``COVERAGE_SIZES=16`` the tests at
P = 32 are left out as well and counted by their twins at P = 16.

Running coverage
----------------

``make coverage`` builds and runs the tests of ``dv/tests.list`` at the
sizes above, then merges and reports. ``make coverage TESTS="fsync_acquire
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
     - 16 32
     - Sizes that are built and run
   * - ``COVERAGE_OPTIONS``
     -
     - Further options of the runner, such as ``--reuse`` or
       ``--memory-reserve GB``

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
   * - ``dv/coverage/exclusions.txt``
     - Excluded lines and branches, one ``file:line[-line] kind reason`` row
       each
   * - ``dv/coverage/recorded.txt``
     - The figures of the last whole run and the cover point bins known to
       miss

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
* a unit's line or branch figure, or that of all RTL, under the one that
  ``dv/coverage/recorded.txt`` holds for it,
* a cover point bin that no test hits and that ``recorded.txt`` does not list
  as a known miss.

A figure under 90 % is a miss of the target. The report prints it, and it is
listed under Results below, but it fails ``make coverage`` only through the
rules above. When a change raises the figures, record the new ones in
``recorded.txt``, so that the next run holds them.

Results
-------

The figures below come from the coverage runner and
``dv/coverage/report.py`` at P = 16 and 32, run on a machine shared by the
whole team at a load of 20 to 40 runnable processes on eight cores. The run
was stopped and resumed three times with ``--reuse`` to change its number of
builds and runs at a time, and it keeps every result and data file that a
finished test left. 135 of the 138 tests gave coverage data. The report
failed, because of the tests below, so this is not yet a whole run and
``make coverage`` is not in CI.

.. list-table:: Tests without a result that counts
   :header-rows: 1

   * - Test
     - Result
     - Cause
   * - ``top_capture_backpressure``
     - No build
     - The first build stopped with exit 2 in its C++ compile after 899 s,
       and its log was overwritten by the next attempt before it was read.
       The second attempt was stopped by hand, because the machine had 1 GB
       of memory left. The cause is not known
   * - ``top_qpsk_slip_training``, ``top_qpsk_slip_pilot_edge``
     - Failed
     - Their file lists add the slip log from ``dv/top/common``, which the
       shared top-level build did not hold, so ``check.py`` found no slip
       log. The runner now puts such sources into the shared build, but the
       build has not been remade since. Their other checks passed
   * - ``top_qpsk_overflow``, ``top_reset_lock``
     - Not run
     - The run was stopped before them, and a resumed run would have had to
       remake the top-level build
   * - ``fsync_burst_count``
     - Failed, known issue
     - 80 of 82 slips counted, as in the simulator

Every other test gave the result that it gives in the simulator. No
difference between Verilator and the simulator in the design itself was
found. The differences found were in the testbenches and the runner (see
Testbenches in Verilator).

.. list-table:: Lines and branches, 135 tests
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Meets 90 %
   * - cdc
     - 97.2 %
     - 97.6 %
     - Yes
   * - common
     - 90.8 %
     - 93.4 %
     - Yes
   * - cpr
     - 97.7 %
     - 95.0 %
     - Yes
   * - ctl
     - 99.6 %
     - 98.4 %
     - Yes
   * - fe
     - 97.9 %
     - 83.7 %
     - No, branches
   * - fft
     - 100.0 %
     - 100.0 %
     - Yes
   * - foe
     - 98.5 %
     - 97.8 %
     - Yes
   * - fsync
     - 99.7 %
     - 99.1 %
     - Yes
   * - llr
     - 100.0 %
     - 95.7 %
     - Yes
   * - mimo
     - 99.4 %
     - 98.6 %
     - Yes
   * - mon
     - 95.0 %
     - 91.6 %
     - Yes
   * - tr
     - 98.3 %
     - 97.8 %
     - Yes
   * - All RTL
     - 98.5 % (4,340 of 4,407)
     - 96.2 % (3,188 of 3,313)
     - Yes

chd_fe misses the branch target with 83.7 %. Most of its missed branches
are saturation arms of its clamp functions (such as ``clamp_out`` in
``chd_fe_gsop.sv``), which no test drives. Verilator counts the branches
inside such functions in some builds and not in others, so a unit's branch
figure can change as builds join the run. chd_fe had 97.0 % in the partial
run before this one, which did not build its own testbench at P = 16.

.. list-table:: Cover points, 135 tests
   :header-rows: 1

   * - Bin
     - Hits
   * - ``step`` idle, CD scan, clock, CMA, FOE, frame, track
     - 1,522, 292, 29,070, 7,204, 8,003, 19,422, 106,405
   * - ``llr_mode`` QPSK, 16QAM, QPSK with differential decoding
     - 73,957, 14,391, 4,976
   * - ``soft_reset_in_lock``, ``commit_in_lock``, ``signal_lost_in_lock``
     - 1, 2, 2
   * - ``clip_in_lock``, ``carrier_slip_in_lock``
     - 201, 145
   * - ``timing_slip_in_lock`` advance, retard
     - 15, 68
   * - ``gearbox_overflow``
     - 0 (``top_qpsk_overflow`` did not run)
   * - ``capture_address_stall``, ``capture_data_stall``
     - 0 and 0 (``top_capture_backpressure`` did not build)

``dv/coverage/recorded.txt`` holds the unit figures of this run and the
gearbox overflow bin as a known miss. The CD scan bin, which the partial
run before it recorded as a known miss, is hit. The runs took 3,042 s of
processor time. The 36 builds with a record took 4,597 s of processor time,
and four more finished without a record when the run was stopped, so the
builds took about 5,400 s in all (the top-level testbench 564 s, the
largest unit testbench 358 s for ``fft_p32``). Since the machine was shared,
no wall time of a whole ``make coverage`` is given.

Exclusions
----------

Every row of ``dv/coverage/exclusions.txt`` has its reason in the file.
Three rows exclude constant functions that only build localparams and
parameters during elaboration (the dispersion tables, the ring tables of
carrier recovery and the butterfly slots, rotations and twiddle entries of
the FFT), so no simulation step runs them. The fourth excludes the rotation
functions of ``chd_fft_butterfly``, whose arm is chosen by a parameter.
Verilator folds each call at elaboration and counts none of its arms, not
even the one that every FFT test runs through.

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
