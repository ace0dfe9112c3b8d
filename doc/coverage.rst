Coverage
========

Line and branch coverage is measured in Verilator, because the simulator
counts neither. Every test of ``dv/tests.list`` is built from its own file
list with ``--binary --timing --assert --coverage-line --coverage-user`` and
run with the plusargs and seed that the simulator gets, between the same
``gen.py`` and ``check.py`` steps. The target is 90 % of the RTL's lines and
of its branches, for the RTL as a whole and for each unit, with every
exclusion given a reason.

Running coverage
----------------

``make coverage`` runs the test runner with the coverage hook in place of the
simulator hook (three builds at a time), then merges and reports. It fails
while any test gives no coverage data, while a unit or the whole RTL is under
90 %, and while the testbenches hold no cover point that has been hit.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/coverage/verilator_run.sh``
     - Coverage hook: builds one test in Verilator and runs it. The
       ``random_init`` feature maps to a random start state
       (``--x-initial unique``, ``+verilator+rand+reset+2``)
   * - ``dv/coverage/report.py``
     - Merges every test's ``coverage.dat`` with ``verilator_coverage``,
       writes an annotated copy of the sources, and reports lines and
       branches per RTL file and per unit
   * - ``dv/coverage/exclusions.txt``
     - Excluded lines and branches, one ``file:line[-line] kind reason`` row
       each

The results are placed under ``build/formal/coverage``: one folder per test,
the merged ``merged.dat`` and ``merged.info``, and the annotated sources in
``annotated``. A branch is what Verilator counts as one (each arm of an
``if``, a ``case`` item or a conditional operator). Testbench, checker and
macro model files are left out of the figures. A unit's files are those its
``rtl/chd_<unit>.f`` names, and the shared files of ``chd_common.f`` count as
the unit ``common``.

The C++ of each build is compiled without optimization, because the builds
take far longer than the runs. On a shared machine with eight cores, one unit
test took 1.5 to 15 minutes to build, and a top-level test over 15 minutes.

Results
-------

The figures below come from a partial run of the ``make coverage`` recipe
(the coverage hook under the test runner, then ``dv/coverage/report.py``) on
a clean copy of the repository. The run was stopped after 50 of the 139
tests, and 30 of them gave coverage data. The whole run was not completed,
because one build takes 1 to 20 minutes here, so ``make coverage`` itself has
not yet been run to its end. A unit's figure counts only the tests that ran,
and the fsync and llr figures come from two top-level tests alone.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Meets 90 %
   * - cdc
     - 97.6 %
     - 96.6 %
     - Yes
   * - common
     - 90.0 %
     - 89.8 %
     - No
   * - cpr
     - 97.2 %
     - 96.2 %
     - Yes
   * - ctl
     - 99.6 %
     - 97.0 %
     - Yes
   * - fe
     - 97.8 %
     - 97.4 %
     - Yes
   * - fft
     - 57.0 %
     - 54.3 %
     - No, its own tests were not reached
   * - foe
     - 98.2 %
     - 98.2 %
     - Yes
   * - fsync
     - 38.1 %
     - 21.7 %
     - No, its tests do not build
   * - llr
     - 69.6 %
     - 46.8 %
     - No, its tests do not build
   * - mimo
     - 99.4 %
     - 98.6 %
     - Yes
   * - mon
     - 95.0 %
     - 96.5 %
     - Yes
   * - tr
     - 92.8 %
     - 89.3 %
     - No
   * - All RTL
     - 85.0 %
     - 72.4 %
     - No

Tests that do not run in Verilator
----------------------------------

.. list-table::
   :header-rows: 1

   * - Tests
     - Failure
   * - ``fsync_acquire``, ``fsync_slip``, ``fsync_false_slip``,
       ``fsync_singularity``, ``fsync_diff``, ``fsync_reset``, ``fsync_loss``,
       ``fsync_commit``, ``fsync_clear``, ``fsync_mode``, ``llr_qpsk``,
       ``llr_16qam``, ``llr_reset``, ``llr_quiet``
     - Do not build. Their testbenches (``fsync_tb.sv``, ``fsync_llr_tb.sv``
       and ``llr_tb.sv``) wait on ``params.exists("cycles")``, and Verilator
       writes the event's name into the C++ with unescaped quotes, so the
       C++ compiler stops (``unable to find string literal operator``)
   * - ``tr_loop``
     - Builds and runs, then stops on the testbench's own check
       ``tr_loop: slip count differs from strobes``, so it writes no
       coverage
   * - ``cpr``, ``cpr_loop``
     - Build and run, but ``check.py`` reads output coordinates of about
       1.07e9 instead of about 512
   * - ``cpr_qam``, ``cpr_loop_qam``
     - Build and run, but ``check.py`` finds a quadrant jump
   * - ``cdc_cd``
     - Builds and runs, but ``check.py`` finds an SNR of about −149 dB after
       compensation
   * - ``top_qpsk_hisnr_fixed_cd``
     - Builds and runs, then stops on ``no frame lock within 5000 ADC
       beats``, as it does in the simulator (a known issue)

The builds of ``top_random_init``, ``top_qpsk_fixed_cd`` and
``top_qpsk_duty87`` were stopped to free the machine for the unit tests, so
those tests did not run. The run step of ``top_regs`` and ``top_reset`` was
repeated by hand on their finished builds after an interrupted run, and both
printed ``TEST PASSED``. The other 89 tests were not built in this run. The
60 test folders of the list at the time all passed Verilator's lint-only
check (``--lint-only --timing``), which does not compile the C++, so the build
failure above is the only one known so far.


Exclusions
----------

There are no exclusions yet. Lines that are unreachable by design are
excluded only once a full run shows which they are.

Cover points
------------

The test plan's testbenches and checkers hold no ``cover property`` and no
covergroup, so there is no cover point to report. ``make coverage`` fails on
that until the checkers get their cover points.
