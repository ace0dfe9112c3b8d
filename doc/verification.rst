Verification
============

The receiver is verified at the top level by a module-based SystemVerilog
testbench that plays sample files from a NumPy channel emulator into the ADC
lanes, collects every LLR beat and compares the decoded bits with the
transmitted ones. The expected values come from the framing specification and
from a floating-point reference model of the chain, never from the design. The
testbench avoids what Verilator lacks, so that it can also run there for
coverage. The BFM self-test and ``top_reset`` build with ``verilator --binary
--timing --assert`` and give the same results there as in the simulator. Run
the Verilator binary with ``+verilator+error+limit+N``, because by default the
first failed assertion stops it.

Testbench
---------

Every top-level test instantiates ``chd_top_harness``
(``dv/top/common/chd_top_harness.sv``), which holds the design, one bus
functional model per port and the tasks that the tests share (reset, register
access, fixed-dispersion set-up, lock wait and a status report). The port
checker ``chd_top_chk`` is bound to ``chd_top`` from ``dv/bind/chd_top_chk.sv``
and runs in every top-level test.

.. list-table::
   :header-rows: 1

   * - Model
     - File
     - What it does
   * - ADC lane player
     - ``dv/bfm/chd_adc_player.sv``
     - Plays a sample file on the four lanes with a beat in every cycle, at a
       duty such as 87 % spread evenly, or with random gaps. Idle cycles carry
       random data. Logs the cycle of every beat it plays.
   * - LLR sink
     - ``dv/bfm/chd_llr_sink.sv``
     - Takes every valid beat, checks the data mask against the superframe
       layout, the superframe start period and the mode, and writes each beat
       to a file for the Python checker.
   * - AXI4-Lite master
     - ``dv/bfm/chd_axil_master.sv``
     - ``read`` and ``write`` tasks with independent random delays on the AW,
       W, B, AR and R channels, and a mode that presents a request in the next
       cycle exactly, for the reset tests.
   * - AXI4 memory slave
     - ``dv/bfm/chd_axi_mem.sv``
     - Write-only memory with random backpressure on AW, W and B, a checked
       WLAST and an error response on a chosen burst.
   * - Port checker
     - ``dv/bind/chd_top_chk.sv``
     - Concurrent assertions on the AXI4-Lite slave, the AXI4 master, the
       LLR port and the reset rules (see Invariants and corner cases).

The BFMs and the checker have a self-test of their own,
``dv/bfm/selftest``, that connects them to small behavioural peers inside the
test folder. It checks the played beats against the file, the pacing, the
register and error responses of the AXI4-Lite master, the bursts in the memory
slave and the LLR file format.

Running a test
--------------

``make test`` runs every test in ``dv/tests.list``. To run one test by hand at
P = 16, generate its stimulus into your build folder and start the simulator
with the test's file list::

   cd dv/top/top_qpsk_fixed_cd
   python3 gen.py --out $PWD/../../../build/top_qpsk_fixed_cd --seed 1 --symbols-per-beat 16
   <simulator> -F test.f --top tb -G SymbolsPerBeat=16 +data_dir=<same folder> --seed 1
   python3 check.py --out <same folder> --symbols-per-beat 16

The simulator command is given in ``tools/``. Pass ``--out`` as an absolute
path, because the generator runs in the test folder and the simulator in the
data folder. ``top_random_init`` needs the random start state options that
``sim.opts`` in its folder lists.

Channel emulator and sample files
---------------------------------

``dv/model/framing.py`` builds superframes per the framing specification: the
training words and pilots from the 15-bit generator, Gray QPSK and 16QAM maps
and differential encoding. It recomputes the training-word agreement figures
when it starts and stops if they differ from the specification.
``dv/model/channel.py`` shapes the symbols with root-raised-cosine roll-off 0.1
at two samples per symbol and applies, in this order, chromatic dispersion,
first-order PMD (DGD about a random axis), PDL, a static random SOP, the clock
offset (by band-limited resampling), SOP rotation at a rate, carrier offset
and Wiener laser phase noise common to both polarizations, AWGN at a given
Es/N0 per polarization, the hybrid's phase and amplitude imbalance, I/Q skew
and 8-bit quantization. Every draw comes from the seed.

The emulator works at 64 GBd and 128 GS/s, which matches the reset value of
``CDC_SAMPLE_RATE``. The beat duty only spaces the beats in simulation time.
A rotation rate is a Stokes-space rate, so the Jones angle turns at half of
it. The ADC gain is set as the RMS of a lane in LSBs over the whole file.

The sample file ``adc.hex`` holds one line per beat per lane, in the order XI,
XQ, YI, YQ within a beat. A line is the beat's ``2P`` samples as two hex digits
each, latest sample first, so that ``$fscanf`` with ``%h`` into a packed
``[2P-1:0][7:0]`` vector puts sample 0 in the low byte. The generator also
writes ``tx.npz`` (transmitted points, bits and symbol kinds), ``run.json``
(channel and run settings) and ``settings.txt`` (the integers the testbench
reads: dispersion, mode, front-end gain, lock and watchdog limits). The LLR
sink writes ``llr.txt`` with one line per valid beat: cycle, superframe start,
mode, data mask and the LLR vector, all in hex but the first three. Generated
files are written only into the build folder.

Reference model
---------------

``dv/model/reference.py`` is a floating-point model of each unit with one class
per unit, a beat in and a beat out, and ``Chain`` composes them with the
sequencer steps of the control unit page from the clock step on (the
dispersion is fixed, so the CD scan is skipped). Each step holds its loop for
``SETTLE_BEATS``, the clock step then loads the rate preload, and the exit
tests follow that page. It keeps the structure and the loop gains of the unit
pages and leaves out their rounding and saturation.

For the bit error rate bound the model leaves the clock step after its hold
and settle phases without waiting for the timing lock flag. Below P = 128 the
detector's self-noise keeps the lock average of *Timing recovery* above its
threshold, so a model that waits never leaves the clock step, and the bound is
meant for the datapath, not for the acquisition. The acquisition itself is
checked in the design by the lock wait of each chain test.

.. list-table::
   :header-rows: 1

   * - Unit
     - Modelled from
     - Left out
   * - chd_fe
     - *Front end*, DC removal, gain, skew filter and the per-beat
       Gram-Schmidt loop
     - Fixed-point formats and clip counters
   * - chd_cdc
     - *Dispersion compensation*, overlap-save with the dispersion phase, the
       delay term and the root-raised-cosine magnitude
     - The coefficient engine and the phase table
   * - chd_fft
     - NumPy's FFT stands in for the scaled transform
     - Stage scaling and saturation
   * - chd_tr
     - *Timing recovery*, the det M detector, PI loop, slips and gearbox
     - The log-magnitude arithmetic (the rate preload over non-overlapping
       blocks and the lock detector are modelled)
   * - chd_mimo
     - *Adaptive equalizer*, window, butterfly, CMA error with its clamp,
       beat gradient, step size and re-seed about the centroid
     - RDE and the fixed-point singularity test (a zero-lag correlation stands
       in)
   * - chd_foe
     - *Carrier recovery*, coarse fourth-power estimator, NCO and fine loop
     - CORDIC precision
   * - chd_cpr
     - *Carrier recovery*, polar Viterbi-Viterbi over 32-symbol windows with
       the half-turn offset, two-stage blind phase search for 16QAM, and the
       unwrap across sub-blocks and beats
     - The score tables. The 16QAM chain has not yet been run to lock in the
       model
   * - chd_fsync
     - *Frame synchronizer*, differential detection, rotation at the peak,
       per-polarization alignment, the eight-slot pilot decision and
       differential decoding
     - Beat-exact latency, candidate bookkeeping and loss of lock
   * - chd_llr
     - *Demapper*, max-log metrics, pilot noise estimate, rounding with the
       zero rule
     - Superframe-exact timing of the noise estimate
   * - chd_ctl
     - *Control unit*, the steps from clock to track with their hold phases
       and exit tests
     - CD scan, timeouts, re-entry, loss of signal and lock, the register file
       and shadow commits
   * - chd_mon
     - Not modelled
     -

The model's bit error rate on the very samples that a top-level test plays is
the bound for that test. Its effective SNR is the Es/N0 at which Gray QPSK has
the model's bit error rate, and the design may have at most the bit error rate
of Gray QPSK at 0.3 dB less, plus a Poisson allowance with a tail of 10\
:sup:`-3`.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``bfm_selftest``
     - The BFMs and the port checker against behavioural peers (see Testbench)
   * - ``top_qpsk_fixed_cd``
     - DP-QPSK at 100 ps/nm fixed by ``CD_FIXED``, 5 ps DGD, random SOP,
       1 GHz offset, 500 kHz linewidth and 10 dB Es/N0, a beat every cycle.
       Lock through ``STATUS`` within 5,000 beats, the LLR port valid only in
       the track step, the mask, start and mode of every beat, every complete
       superframe matched to a transmitted one in order, the bit error rate
       against the reference bound, and the latency from an ADC beat to the
       LLR beat holding its symbols (reported)
   * - ``top_qpsk_duty87``
     - The same at 87 % beat duty with another seed
   * - ``top_qpsk_hisnr_fixed_cd``, ``top_qpsk_hisnr_duty87``
     - The two tests above at 20 dB Es/N0. At 10 dB the rate preload of
       *Timing recovery* at P = 16 lands far from zero in the model as well,
       so these two separate the datapath from that acquisition limit
   * - ``top_reset``
     - Hard reset asserted between edges with beats flowing, beats at edges 1
       and 2 ignored, a write, a read and an ADC beat in the first cycle after
       reset taken at edge 3, registers back at their reset values, soft reset
       in mid-traffic with the LLR port idle, beats up to the releasing edge
       ignored and a beat at the edge after it taken (seen in ``FE_POWER``,
       whose value follows the chd_fe formula), and AXI4-Lite accesses during
       the soft reset
   * - ``top_random_init``
     - Start from a random state (``sim.opts``), then reset values of the
       control and status registers, idle ports, and 400 beats of traffic
       under the port checker with the sequencer in a valid step
   * - ``top_regs``
     - Every register of the map in *Ports and registers*, parsed from that
       page by the test's generator: reset value, RW and RW-S readback with
       reserved bits reading 0, byte strobes, SLVERR with no side effect for
       RO registers, refused values and unmapped addresses, W1C and WO
       behaviour, and histogram clear and read
   * - ``top_qpsk_p128_short``
     - The chain of ``top_qpsk_fixed_cd`` at P = 128 with 800 ps/nm over
       1,280 beats. It is not in ``dv/tests.list`` because a P = 128 top-level
       build does not fit the CI time, so you run it by hand

The top-level tests are listed as known issues in ``dv/tests.list`` until they
pass. ``top_random_init`` runs with seed 2, whose start state exposes an
interrupt that is high in reset.

Use-case targets
----------------

The targets are those of the requirements. None is measured yet, because the
chain does not lock in the top-level tests.

.. list-table::
   :header-rows: 1

   * - Use case
     - Target
     - Where it is measured
   * - 1, DP-16QAM at full rate
     - 2M symbols with no overflow, output symbols equal to input samples / 2
       after slips, SNR at BER 2×10\ :sup:`-2` within 1.0 dB of Gray 16QAM
       and 0.3 dB of the model
     - Not yet measured (16QAM chain test and 16QAM in ``make perf`` not
       written)
   * - 2, DP-QPSK, with and without differential decoding
     - Same channel and bounds as use case 1
     - ``make perf`` (``dv/perf/run_perf.py``, P = 128, fixed dispersion),
       not yet run against the design
   * - 3, cold acquisition
     - Lock and case 1's BER within 20,000 beats from reset with random CD,
       SOP and offset, and again after loss of signal with a new CD
     - Not yet measured
   * - 4, polarization transients
     - 100 krad/s SOP rotation adds at most 0.5 dB with no loss of lock, no
       singular convergence over 50 seeded SOPs
     - Not yet measured (the emulator has the rotation)
   * - 5, clock offset ±100 ppm
     - Slips with no lost or repeated symbol at the LLR port
     - Not yet measured (the emulator has the offset; the chain tests check
       superframe order)
   * - 6, cycle slips from phase-noise bursts
     - At most 128 corrupted symbols per slip, every slip counted
     - Not yet measured
   * - 7, monitoring and capture
     - SNR within 0.3 dB and CD within ±100 ps/nm of the emulator, captures
       complete under AXI4 backpressure with the LLR output unchanged
     - Not yet measured (the memory slave has the backpressure)

Invariants and corner cases
---------------------------

.. list-table::
   :header-rows: 1

   * - Rule
     - Where it is checked
   * - AXI4-Lite and AXI4 valid held until ready, payload stable while
       waiting
     - ``chd_top_chk``, every top-level test
   * - AXI4 WLAST on the last beat of each burst, no 4 KB crossing, INCR of
       16 bytes, at most 16 beats, no data ahead of its address
     - ``chd_top_chk``
   * - A response for every request: no response without a request, and
       every AXI4-Lite request answered within 256 cycles, AXI4 data and
       responses within 1,024
     - ``chd_top_chk``
   * - Ports idle up to and including edge 2 after ``rst_n`` rises, AXI4-Lite
       ready in the cycle after, ``m_axi_bready`` high out of reset
     - ``chd_top_chk``, ``top_reset``
   * - LLR port idle from the cycle after a soft reset is performed
     - ``chd_top_chk`` (it follows the writes to ``CONTROL``), ``top_reset``
   * - LLR range -31 to +31, masked symbols all zero, QPSK positions 2 and 3
       zero, never zero on a data symbol
     - ``chd_top_chk``
   * - Superframe start on every 8,192 / P-th valid beat while lock holds (a
       gap of more than 64 idle cycles is taken as a new lock)
     - ``chd_top_chk``, LLR sink
   * - Data mask equal to the framing layout
     - LLR sink
   * - Symbol conservation through slips and the gearbox
     - In part: the chain tests require consecutive received superframes to be
       consecutive transmitted ones. A count per symbol is not yet written
   * - LLR sign equals the hard decision
     - In part: nonzero on data symbols at the port. The decision is internal,
       so the sign rule itself is left to a bound unit checker
   * - Phase continuous across beats
     - Not yet written at the top level
   * - A slip in the same block as the training word
     - Not yet written
   * - A pilot straddling a beat edge after a slip
     - Not yet written
   * - Both equalizer outputs locking to one polarization
     - Not yet written
   * - An ADC saturation burst
     - Not yet written
   * - Loss of signal mid-superframe
     - Not yet written
   * - Reset and an access in the first cycle after it ends, for each reset
     - ``top_reset``
