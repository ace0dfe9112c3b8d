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
checker ``chd_top_chk`` is bound to ``chd_top`` from ``dv/bind/chd_top_chk.sv``.
The top-level file list ``dv/top/common/files.f`` also binds every unit
checker of ``dv/bind`` and the symbol count checker ``chd_chain_chk``, so all
of them run in every top-level test.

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
       to a file for the Python checker. A gap of more than 64 idle cycles
       is taken as a new lock.
   * - AXI4-Lite master
     - ``dv/bfm/chd_axil_master.sv``
     - ``read`` and ``write`` tasks with independent random delays on the AW,
       W, B, AR and R channels, and a mode that presents a request in the next
       cycle exactly, for the reset tests. In its split mode ``issue_read``
       and ``issue_write`` return after the address handshakes, so requests
       can follow one another in every cycle, ``RREADY`` and ``BREADY`` stay
       low while the test holds them, and every transfer records the cycles
       of its handshake, of its first valid response and of the response
       handshake.
   * - AXI4 memory slave
     - ``dv/bfm/chd_axi_mem.sv``
     - Write-only memory with random backpressure on AW, W and B, a checked
       WLAST and an error response on a chosen burst.
   * - Port checker
     - ``dv/bind/chd_top_chk.sv``
     - Concurrent assertions on the AXI4-Lite slave, the AXI4 master, the
       LLR port and the reset rules (see Invariants and corner cases).
   * - Symbol count checker
     - ``dv/bind/chd_chain_chk.sv``
     - Bound to chd_tr. Counts the ADC beats taken at the top-level port
       (through an upward reference to ``chd_top.adc_valid``), the blocks that
       reach chd_tr with their slip windows, and the beats that leave and are
       dropped by the gearbox (see Invariants and corner cases).
   * - Slip log
     - ``dv/top/common/chd_slip_log.sv``
     - Bound to chd_tr by the slip corner tests only. Writes the number of
       every block that carries a slip window to ``slips.txt``.
   * - Carrier recovery log
     - ``dv/top/common/chd_carrier_log.sv``
     - Bound to chd_cpr by ``top_perf`` and the slip-burst tests. When the
       data folder's ``settings.txt`` holds ``carrier_log 1``, writes the
       cycle and the packed ``cpr_fsync_symbol`` vector of every beat with
       ``cpr_fsync_valid`` to ``carrier.txt``, for the slip truth (see
       Carrier slip truth).

A test can place two harnesses side by side. The parameter ``FilePrefix``
names the output files of the second one, so that both can write into one
data folder. The harness task ``note`` appends a named value to
``notes.txt``, which the Python checker reads, and ``start_chain`` and
``end_chain`` split a chain run so that a test can act in the middle of the
traffic. ``begin_chain`` is the part of ``start_chain`` before the lock wait,
for a test that watches the acquisition steps itself.

The harness also writes ``axil.txt``, with one line for every completed
AXI4-Lite read (cycle, ``R``, address, data, response), every write response
(cycle, ``W``, address, data, strobes, response) and every change of ``irq``
(cycle, ``I``, level). The cycle is that of the handshake, counted from the
start of the simulation as in ``llr.txt``. No check reads the file. It is kept
for ``make compare`` (see Comparing two RTL trees).

The BFMs and the checker have a self-test of their own,
``dv/bfm/selftest``, that connects them to small behavioural peers inside the
test folder. It checks the played beats against the file, the pacing, the
register and error responses of the AXI4-Lite master and its split transfers
with held readies, the bursts in the memory
slave and the LLR file format.

Running a test
--------------

``make test`` runs every test in ``dv/tests.list`` except the size twins of
``dv/size_twins.txt`` and the long tests of ``dv/long_tests.txt``, which
``make test-sizes`` and ``make test-long`` run (Size twins outside CI, Long
tests outside CI). Once a test has passed, the runner deletes its samples,
waveforms and every other file over 256 kB except ``run.log``,
``result.json`` and ``notes.txt``, and notes in ``run.log`` how much it kept.
A failing test keeps all of its files, and ``TEST_KEEP=1`` keeps them for
every test. To run one test by hand at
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

Comparing two RTL trees
-----------------------

A change that only adds pipeline registers must leave the block's function as
it was. The top-level tests bound each run by the reference model, so a small
change of function can still pass them. ``make compare`` runs top-level tests
on two RTL trees from one stimulus and tells whether the block's outputs are
the same, apart from one constant delay::

   make compare REF=main TESTS="top_regs top_qpsk_fixed_cd top_16qam_fixed_cd"

``REF`` is a revision of this repository or a folder that holds ``rtl/``.
``NEW`` is the tree under test, the working tree by default, and can be
given the same way. Only ``rtl/`` is taken from each of them. The testbench,
the generators and the checkers are those of the tree in which you run the
command, so that nothing but the RTL differs. Run it from the branch under
test when that branch has changed the testbench, for example a checker bound
to a unit's internals. The build goes to ``build/compare`` (set ``BUILD`` to
move it).

Every test is taken from ``dv/tests.list`` with its seed and size, and only
tests at P = 16 and 32 are accepted. The stimulus is generated once and
copied into the run folder of each tree. Each tree is then simulated and the
test's checker is run on its output. The records are compared as follows.

.. list-table::
   :header-rows: 1

   * - Record
     - File
     - Rule
   * - LLR port
     - ``llr.txt`` (and the files of a second harness)
     - Beats are paired in order. Superframe start, mode, data mask and
       every LLR must be equal, and every beat must be later by one offset
       in cycles, which is printed
   * - Register accesses
     - ``axil.txt``
     - Address, data, strobes and response of every access, in order. The
       cycles are not compared, because the testbench starts an access after
       its own waits. How far the accesses moved is printed
   * - Interrupt
     - ``axil.txt``
     - The same levels in order, later by one offset of their own
   * - Noted values and status report
     - ``notes.txt``, ``run.log``
     - Equal. These hold the lock beat, the step beats, the re-centre and the
       counters of the final status report, such as ``TR_SLIP_COUNT`` and
       ``FSYNC_SLIP_COUNT``
   * - Checker figures
     - ``result.json``
     - Equal, except the latency, which must move by the LLR offset
   * - Verdict
     - ``run.log``
     - The test passes on both trees or fails on both
   * - Other output files
     - such as ``adc_log.txt`` and capture files
     - Equal byte for byte. The logs of unit internals that some tests write
       (``carrier.txt``, ``slips.txt`` and those of
       ``top_commit_diff_mode``) are compared and reported, but a difference
       there does not count, because a pipeline change moves them on purpose

Each test is judged on its own offset, and the tool says when the tests moved
by different offsets. Where a record differs, the tool prints the first beat
or access that differs, with the field (for an LLR its symbol, polarization,
bit position and both values), and every figure that differs with both values
and the change, such as the bit error rate, the bit errors, the lock beat,
the slip counts and the latency. The command fails when any test differs by more than
a constant offset. With ``ALLOW_CHANGE=1`` (``--allow-change``) it still
prints every difference but passes. A run that fails its test or stops at the
testbench's cycle watchdog is compared like any other. The command also
fails, whatever the option, when a run ends without a verdict (a build error,
a crash or a time-out), when the checker stops on an exception or when a
record is missing. Each run is left in
``build/compare/<test>/ref`` and ``build/compare/<test>/new``.

Note that the lock wait reads ``STATUS`` every 64 cycles or so. When a change
moves the lock or a step change by a few cycles across one of these reads,
that read and the following ones differ, and the lock beat moves by one read
interval, although the block may work as before. The tool reports this as a
difference, because it cannot tell it from a change of function. Judge such
a case by the LLR comparison and the other figures.

The tool was run with ``REF=main`` on the three tests above at P = 16, unless
the table names others, against main itself and against copies of main with
deliberate test bugs.
Each bug was planted in a copy of ``rtl/chd_top.sv`` outside the repository
and changes only the assignment of one output port.

.. list-table::
   :header-rows: 1

   * - NEW
     - Result
     - Measured by
   * - The same RTL as ``REF``
     - Identical on all three tests, offset 0, and on
       ``top_capture_backpressure`` with its second harness and its five
       capture files
     - ``make compare``
   * - Test bug: every LLR port output delayed by one register
     - Identical on all three, offset +1 cycle on both chain tests, whose
       latency reads 174 cycles against 173. Also identical with offset +1
       on ``top_16qam_offset_minus_p32`` at P = 32 (latency 167 against 166)
     - ``make compare``
   * - Test bug: the sign of one LLR inverted once, on valid beat 1,000
     - Both chain tests differ at LLR beat 1,000 only (symbol 8,
       polarization X, bit 0, 31 against -1) with one more bit error (154
       against 153 and 47 against 46), so the command fails, while both tests
       still pass. ``top_regs`` is identical
     - ``make compare``
   * - Test bug: bit 0 of the AXI4-Lite read data inverted on the 300th read
     - ``top_regs`` differs at access 551, where ``MON_CAPTURE`` reads
       ``0x00001E05`` against ``0x00001E04``, and the test fails on this copy
       alone, so the command fails
     - ``make compare TESTS=top_regs``

``irq`` did not change in any of these runs, nor in ``top_los``, which reads
``IRQ_STATUS`` but leaves the interrupt disabled, so the comparison of the
interrupt has not been exercised.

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
and 8-bit quantization. Every draw comes from the seed. For the corner cases
it can also add carrier phase jumps held to the end of the file, change the
carrier offset with its phase kept continuous, cut the
signal in a window (the noise stays) and scale the lanes by a factor in a
window ahead of quantization, each placed by its symbol in the transmitted
stream. For the performance runs it can also step the Es/N0 at given symbols
and add phase-noise bursts, each a random walk over a window that is tied to a
given net phase change at its end.

For the equalizer's singularity tests the emulator can send the X symbols on
Y in a window, training words and pilots included, or send the X data symbols
on Y over the whole file while each polarization keeps its own training word
and pilots. In both cases ``tx.npz`` holds what was sent on each
polarization. The static SOP can also be held within 0.2 rad of the identity
(``sop="near_identity"``), in which case the Jones rotation angle of the drawn
random SOP is scaled from the range 0 to π/2 into the range 0 to 0.2 rad, with
its axis and common phase kept. Neither option draws a random number, so the
other draws of a seed stay as they are.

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
dispersion is fixed, so the CD scan is skipped). ``CdScan`` models the CD
scan on its own, with the points, the coefficient wait, the settling and the
metric integration of the control unit page, and gives the scanned
dispersion and the step's beats at full rate. Each step holds its loop for
``SETTLE_BEATS``, the clock step then loads the rate preload, and the exit
tests follow that page. It keeps the structure and the loop gains of the unit
pages and leaves out their rounding and saturation. It takes the reset values of the
control registers that drive the steps: the fine frequency loop shifts
``kp_shift`` 4 and ``ki_shift`` 7, the CMA exit threshold of the mode (4,096
for QPSK, 5,200 for 16QAM) and the clock hold of 1,088 beats.

``Chain`` also lists the block that takes each timing slip, numbered from the
first ADC beat as the slip log numbers the design's blocks, so that the slip
tests can pair the design's slips with the model's.

The clock step ends on the timing lock flag, as in the control unit. The
model's rate preload averages the normalized determinant over windows of
``512/P`` band edges and its lock detector averages the real part, both as
*Timing recovery* gives them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Modelled from
     - Left out
   * - chd_fe
     - *Front end*, DC removal, gain, skew filter and the per-beat
       Gram-Schmidt loop, normalized by the power of the updating beat
       before the previous one, with loop delays of ``L2 + 1`` beats (DC)
       and ``L2 + 8`` beats (orthogonalizer)
     - Fixed-point formats and clip counters
   * - chd_cdc
     - *Dispersion compensation*, overlap-save with the dispersion phase, the
       delay term, the fixed delay of ``S/2`` samples, the
       root-raised-cosine magnitude rotated to the centre, the centre search
       with its window sums and the handover with half a bin of hysteresis
     - The coefficient engine, the phase table, and the search's pipeline
       timing (the model decides after every ``K`` blocks)
   * - chd_fft
     - NumPy's FFT stands in for the scaled transform
     - Stage scaling and saturation
   * - chd_tr
     - *Timing recovery*, the det M detector normalized by the power of two
       of the averaged log2 of its larger part, PI loop with the loop delay of
       ``24 + T`` beats (26 at P = 16, 28 at P = 128), slips, gearbox, the
       windowed rate preload and the lock detector
     - The fixed-point formats of the detector, the divider and the
       arctangent approximation
   * - chd_mimo
     - *Adaptive equalizer*, window, butterfly, CMA and RDE errors with their
       clamp, the RDE rings raised by three times the ring offset and the
       thresholds by once while its valid bit is set, beat gradient, step
       size with the 16QAM tracking step, the loop delay of ``12 + ⌈L/4⌉``
       beats, re-seed about the centroid, and the re-centre of each output's
       taps (``Equalizer.recentre``) wherever the CMA step ends in 16QAM mode
       while ``recentre_enable`` is set, as it is by default
     - The fixed-point formats and chd_fsync's singularity pulse. A
       zero-lag correlation of the outputs over 16 beats, whose normalized
       magnitude must exceed 0.75, stands in for the singularity test, and
       the window re-seeds only when the squared normalized correlation of
       the two rows at zero frequency exceeds 0.75 as well (*Adaptive
       equalizer*, Singularity)
   * - chd_foe
     - *Carrier recovery*, coarse fourth-power estimator with its window
       doubled from ``2^coarse_beats_log2`` beats until the sum passes its
       threshold, NCO and fine loop
     - CORDIC precision, and the saturation of the magnitude, for which
       lengths whose threshold is above full scale are skipped
   * - chd_cpr
     - *Carrier recovery*, polar Viterbi-Viterbi over 32-symbol windows with
       the half-turn offset, two-stage blind phase search for 16QAM, and the
       unwrap across sub-blocks and beats
     - The score tables
   * - chd_fsync
     - *Frame synchronizer*, differential detection, rotation at the peak,
       per-polarization alignment, the quadrant trellis over eight pilot slots
       with the marginal flags of carrier recovery, and differential decoding
     - Beat-exact latency, candidate bookkeeping and loss of lock
   * - chd_llr
     - *Demapper*, max-log metrics, pilot noise estimate, rounding with the
       zero rule, and the ring offset with its clamp, pilot-error test and
       valid bit, loaded into the equalizer once per superframe
     - Superframe-exact timing of the noise estimate and of the ring load,
       and the clears on loss of lock or signal, soft reset and mode change,
       which the chain never sees
   * - chd_ctl
     - *Control unit*, the steps from clock to track with their hold phases
       and exit tests, ``rde_enable`` (set by default), the ring clear outside
       the track step, a gearbox overflow that clears the ring estimate and
       restarts the frame step, and the CD scan apart from ``Chain``
     - The CMA step's converged run (the model ends the step on its first
       beat with both outputs below the threshold), the frequency guard,
       timeouts, other re-entries, loss of signal and lock, the register
       file and shadow commits
   * - chd_mon
     - *Monitor*, the input SNR (``InputSnr``), bit for bit from the ADC
       samples
     - Histograms, capture and the pilot SNR's conversion

The model's bit error rate on the very samples that a top-level test plays is
the bound for that test. Its effective SNR is the Es/N0 at which Gray QPSK has
the model's bit error rate, and the design may have at most the bit error rate
of Gray QPSK at 0.3 dB less, plus a Poisson allowance with a tail of 10\
:sup:`-3`.

Reference results
~~~~~~~~~~~~~~~~~

The model's own figures on the sample files of the chain tests at P = 16
(seed as in ``dv/tests.list``) are below. They come from
``reference.chain_ber``, which the check of each chain test calls, run on the
files that the test's generator writes. The first superframe after frame
lock is left out. The rows of ``top_qpsk_fixed_cd``, ``top_qpsk_duty87``,
``top_qpsk_hisnr_fixed_cd`` and ``top_16qam_fixed_cd`` were taken again with
the loop delays of the front end and the timing loop and the timing
detector's normalization in the model. The ppm rows were
taken before the model had the equalizer's loop delay and have not been
taken again.

.. list-table::
   :header-rows: 1

   * - Sample file
     - Channel
     - Bit errors
     - Timing slips
   * - ``top_qpsk_fixed_cd``
     - DP-QPSK, 10 dB
     - 73 in 64,008 (1.1×10\ :sup:`-3`)
     - 0
   * - ``top_qpsk_duty87``
     - DP-QPSK, 10 dB
     - 71 in 64,008 (1.1×10\ :sup:`-3`)
     - 0
   * - ``top_qpsk_hisnr_fixed_cd``
     - DP-QPSK, 20 dB
     - 0 in 64,008
     - 0
   * - ``top_16qam_fixed_cd``
     - DP-16QAM, 20 dB
     - 35 in 192,024 (1.8×10\ :sup:`-4`)
     - 0
   * - ``top_qpsk_ppm_plus``, ``top_qpsk_ppm_minus``
     - DP-QPSK, 20 dB, ±100 ppm
     - 0 in 96,012 and 0 in 128,016
     - 15 and 16

At 10 dB Gray QPSK has a bit error rate of 7.8×10\ :sup:`-4`, so the
model's loss there is about 0.3 dB. At ±100 ppm the model preloads 0.0031
and -0.0032 sample per beat against a drift of 0.0032. The 16QAM row was
taken with the model on CMA throughout, before RDE became the default, and
reached the bit error rate of Gray 16QAM at 17.8 dB on the 20 dB file.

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
       LLR beat holding its symbols against the bound of Latency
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
       control and status registers, idle ports, and 1,200 beats of traffic
       under the port checker with the sequencer past the centring step in a
       valid step
   * - ``top_regs``
     - Every register of the map in *Ports and registers*, parsed from that
       page by the test's generator: reset value, RW and RW-S readback with
       reserved bits reading 0, byte strobes, SLVERR with no side effect for
       RO registers, refused values and 16 unmapped addresses (among them
       0x0420, the word after ``MIMO_RECENTRE``), W1C and WO behaviour, and
       histogram clear and read
   * - ``top_hist_arbitration``
     - Histogram bins counted from 1,500 beats of the chain's equalizer
       output, then frozen. A histogram read and clear on a free port must be
       performed 5 or 6 cycles after their handshakes. A clear presented
       after the fourth of 36 back-to-back reads of its bin, with ``RREADY``
       high, must be performed within 18 cycles (three accesses) with at
       most 2 reads performed between its handshakes and itself. A clear
       beside a read whose R beat is held for 200 cycles, with a second read
       waiting, and a read beside a clear whose B response is held for 200
       cycles, with a second clear waiting, must each be performed within 6
       cycles, and the access waiting behind the held one 4 or 5 cycles after
       the held response is taken. A read presented 0 to 8 cycles after a
       clear whose B response is held for 200 cycles must be performed
       within 12 cycles, before that response is taken, after the clear
       unless both handshakes fall in one cycle, in which case before it. A
       read presented after the fourth of 36 back-to-back clears must be
       performed within 18 cycles with at most 2 clears performed between
       its handshake and itself, and with 24 reads and 24 clears queued
       together every access must be performed within 18 cycles of its
       handshake. Every read returns the bin's count or 0, as the order of
       the performed accesses gives, and every bin used reads 0 or its
       frozen count at the end
   * - ``top_16qam_fixed_cd``
     - The chain of ``top_qpsk_fixed_cd`` in DP-16QAM at 20 dB Es/N0 with
       ``CMA_THRESHOLD`` at 5,200, all four bit positions compared, the bound
       taken from Gray 16QAM, with band centring off (``CDC_CONTROL`` 0x50)
       in the design and the model. ``MIMO_RECENTRE`` is read at lock and at
       the end of the file, and both readings must hold the model's
       re-centre count and the shifts of its latest re-centre
   * - ``top_16qam_centred``
     - The same link and checks with band centring on, its reset state
   * - ``top_qpsk_early_cma``
     - DP-QPSK at 9 dB Es/N0 with no dispersion, offset, DGD or PDL and one
       static SOP, ``CD_FIXED`` 0, band centring off, ``CLOCK_HOLD`` 256 and
       ``coarse_beats_log2`` 6, 42 superframes. The testbench follows the
       steps to the end of the file and notes every entry to the track step
       with ``FOE_NCO_FREQ``, which must lie within 131,072 (1/128 turn per
       symbol) of the true offset at every entry. Every piece of a superframe that the LLR port
       delivers, in any lock, is compared with the same symbols of every
       transmitted superframe and must meet the Gray bit error rate 2 dB below
       the reference's effective SNR, with a Poisson tail of 10⁻⁶. The lock
       held to the end must start by ADC beat 20,000 and deliver a whole
       superframe, and the total meets the reference bound
   * - ``top_16qam_coarse_fast``
     - The checks of ``top_qpsk_early_cma`` on the same link in DP-16QAM at
       22 dB with ``CLOCK_HOLD`` at its reset value
   * - ``top_qpsk_coarse_short``
     - The link, testbench and checks of ``top_qpsk_early_cma`` with
       ``FOE_CONTROL`` 0x0074, so a shortest coarse window of one beat with
       the reset loop gains
   * - ``top_qpsk_coarse_short_low``
     - The same at 6.6 dB Es/N0, use case 2's threshold, with
       ``FOE_CONTROL`` 0x0274 (a shortest coarse window of four beats)
   * - ``top_16qam_coarse_short``, ``top_16qam_coarse_short_p32``
     - The link and checks of ``top_16qam_coarse_fast`` with
       ``coarse_beats_log2`` 2 (``FOE_CONTROL`` 0x0274), at P = 16 and 32.
       The file holds 21,504 ADC beats at both sizes (84 superframes at
       P = 32)
   * - ``top_qpsk_same_data``
     - The link, settings and checks of ``top_qpsk_early_cma`` at 22 dB
       Es/N0, with the same data symbols on both polarizations and each
       polarization's own training word and pilots, a static SOP within
       0.2 rad of the identity and a sampling phase drawn from the seed
       (seed 4, 0.088 rad and 0.810 samples). ``MIMO_SINGULARITY_COUNT`` and
       ``MIMO_ERROR_POWER`` are printed at every step change and every 16
       polls of ``STATUS``, and the count at the end of the file must equal
       its reading at the entry to the last track step, because a separated
       equalizer is not singular, whatever its data (*Adaptive equalizer*,
       Singularity). On RTL c0ef037 it locks after 2,173 ADC beats with no
       re-seed and no bit error
   * - ``top_16qam_no_recentre``
     - The link of ``top_16qam_threshold`` at 20 dB throughout, 14
       superframes, with ``MIMO_CONTROL.recentre_enable`` cleared before the
       first commit and band centring on. The checks of
       ``top_16qam_fixed_cd`` against the model run with the re-centre off,
       so ``MIMO_RECENTRE`` must read 0 at lock and at the end. The
       generator fails unless the model with the re-centre on moves an
       output on the same file
   * - ``top_16qam_threshold``
     - DP-16QAM with the DGD, PDL, SOP, offset and linewidth of use case 1,
       but 100 ps/nm, which the overlap-save block holds at P = 16. Lock at
       20 dB, then 13 superframes at 13.46 dB Es/N0, of which the last 11 are
       counted. The design's bit error rate must be within the model's at
       0.3 dB less SNR, with the Poisson allowance. ``MIMO_RDE`` and
       ``LLR_NOISE`` are read once per superframe: every superframe whose
       estimate comes from the counted ones must run RDE on a valid estimate,
       with a ring offset equal to the one that ``noise_variance`` gives,
       and the median offset within 0.5 dB of the model's. The model on RDE
       must need at most 0.3 dB more SNR than the model on CMA tracking on
       the same file
   * - ``top_16qam_threshold_recentre``
     - The generator, seed and settings of ``top_16qam_threshold``, so the
       same file, but the testbench cuts the file two superframes after
       lock. ``MIMO_RECENTRE`` is read at lock and after the cut, and both
       readings must hold the re-centre count and latest shifts of the
       model run on the ADC beats that the design took. Listed as known
       (Known issues)
   * - ``top_16qam_overflow``
     - DP-16QAM at 20 dB, +100 ppm and full rate, so that the gearbox drops a
       beat once, about 20,000 beats after the timing loop closes. The file
       (54 superframes) ends after the relock and RDE on a fresh estimate.
       The checks of ``top_qpsk_overflow``, with up to 1 % of a
       superframe's bits in errors (at least 16 in a part at a lock's edge).
       ``MIMO_RDE`` and ``LLR_NOISE`` are polled with the overflow count:
       RDE must run within three superframes of every lock, the estimate
       must read clear at the poll that sees each overflow and until frame
       lock again, and RDE must resume on an offset that ``noise_variance``
       gives, within 2 dB of the one before the overflow
   * - ``top_16qam_los``
     - DP-16QAM at 20 dB with the signal cut for 600 beats from the middle of
       superframe 12, after RDE has started, and ``LOS_BEATS`` at 128. The
       checks of ``top_los`` with up to 1 % of a superframe's bits in errors.
       The estimate must read clear within 64 beats of the first dark beat
       and before ``signal_lost`` is set, stay clear until frame lock again,
       and RDE must resume within three superframes of that lock on an
       offset that ``noise_variance`` gives, within 2 dB of the one before
       the loss
   * - ``top_16qam_offset_minus_p32``
     - DP-16QAM at P = 32 on use case 7's seed 72 channel (-2.4 GHz, 50 ps
       DGD, 1.5 dB PDL, 500 kHz linewidth) at 17 dB, with -520 ps/nm, which
       is the same share of the overlap-save block at this size as
       -2,073 ps/nm at P = 128. The dispersion is set by ``CD_FIXED`` and
       band centring is on. The bit error rate is bounded by the model as in
       ``top_16qam_fixed_cd``
   * - ``top_mon_snr``
     - DP-16QAM on the same channel with seed 72's offset of -2.4 GHz. Lock at
       18 dB, then 8 superframes at each of 14, 17 and 20 dB, each two
       windows of the input SNR. ``MON_INPUT_SNR`` and ``MON_SNR`` are read
       every 1,024 cycles after lock. Every ``MON_INPUT_SNR`` reading must
       equal the model's figure for the window it shows and lie within
       0.3 dB of the emulator's Es/N0. The Es/N0 from ``MON_SNR`` is
       reported at each point and not bounded
   * - ``top_16qam_sop_rotation``
     - The link of ``top_16qam_threshold`` with the SOP turning at 100 krad/s
       from the first sample (use case 4), and the same lock, SNR step and
       bound against the model on the same file. After the first lock there
       must be one lock at the LLR port, no loss-of-lock or singularity
       interrupt and no change of ``MIMO_SINGULARITY_COUNT``
   * - ``top_16qam_sop_fast``
     - The same at 800 krad/s, which turns the SOP as far per beat of 16
       symbols as 100 krad/s turns it per beat of 128, with the same checks
   * - ``top_16qam_sop_rotation_recentre``, ``top_16qam_sop_fast_recentre``
     - The files of ``top_16qam_sop_rotation`` and ``top_16qam_sop_fast``
       with the testbench and checks of ``top_16qam_threshold_recentre``.
       Listed as known (Known issues)
   * - ``top_qpsk_ppm_plus``, ``top_qpsk_ppm_minus``
     - DP-QPSK at +100 and -100 ppm clock offset and 87 % beat duty, 20 dB.
       Consecutive superframes in order with at most 16 bit errors each, so
       that no symbol is lost or repeated at the LLR port, ``TR_SLIP_COUNT``
       within two of the slips that the offset needs between lock and the
       end of the file, and ``TR_OVERFLOW_COUNT`` zero
   * - ``top_qpsk_cycle_slip``
     - Carrier phase jumps of +1, -1, +2 and +1 quarter turns at 20 dB, one
       of them inside a training word. At most 128 corrupted data symbols per
       slip and polarization, none for the slip in the training word, at most
       four per superframe elsewhere, ``FSYNC_SLIP_COUNT`` equal to the five
       quarter turns applied on each of the two outputs (10) and
       ``IRQ_STATUS.cycle_slip`` set
   * - ``top_16qam_slip_bursts``, ``top_16qam_slip_bursts_p128``
     - The six phase-noise bursts of ``uc6`` (16 symbols, a random walk of
       0.3 rad RMS per sample tied to net changes of +1, -1, +2, +1, 0 and -1
       quarter turns, two superframes apart, the second inside a training
       word) on use case 6's link with 100 ps/nm, from two superframes after
       the frame synchronizer locks (superframe 10 at P = 16, 68 at
       P = 128). At most 128 corrupted data symbols per burst and polarization,
       at most four per superframe elsewhere, and ``FSYNC_SLIP_COUNT``
       rising by 12 after lock. The count assumes that carrier recovery
       slips by the net turn of every burst, which the slip truth checks as
       well: every real slip counted, no count without a real slip, and at
       most 128 corrupted data symbols per slip. The test reads
       ``FSYNC_SLIP_COUNT`` every 64 cycles after lock, notes every change
       with its cycle, and reports the real, counted and invented slips and
       the excursions between pilots
   * - ``top_qpsk_slip_training``, ``top_qpsk_slip_training_p128``
     - DP-QPSK at 20 dB and full rate with a slow symbol clock, so that
       timing slips fall in the blocks that carry the training word. At
       P = 16 the clock is 61.04 ppm slow (one sample per superframe) and
       the slips keep their place in the superframe. At P = 128 it is
       61.39 ppm slow, so each slip falls 48 symbols earlier in the
       superframe than the one before, and the start symbol puts a block
       centre near symbol 32 and the model's slips into that block near
       ADC beat 4,100, after lock. The file ends about five superframes
       later, at 70 superframes. At least one slip in lock in a block
       centred on the training word, the superframe of that word received,
       one lock to
       the end, at most 16 bit errors in every superframe and in every part
       of one at the edges of the lock, ``TR_SLIP_COUNT`` within two of the
       drift, no overflow, ``FSYNC_SLIP_COUNT`` and
       ``FSYNC_PILOT_ERROR_COUNT`` zero, the bit error rate against the
       reference bound, and every timing slip in lock paired with a slip of
       the model in the same direction, at most 0.1 sample of drift away,
       and every slip of the model with one of the design
   * - ``top_qpsk_slip_pilot_edge``, ``top_qpsk_slip_pilot_edge_p128``
     - The checks of the test above but the training-word slip, at -100 ppm
       and full rate, with the pilots split across two blocks. At P = 16 a pilot keeps one place in the blocks,
       and the net slip count in lock must take all 32 block-edge phases,
       each for a pilot spacing or more. At P = 128 two pilots sit in every
       block and all 128 phases would take 128 slips, so the generator
       places a block edge on a pilot's centre sample at ADC beat 4,150,
       about 700 beats after lock, in a file of 74 superframes, and
       the edges estimated from the block positions of *Dispersion
       compensation* must pass a pilot with 8 samples to spare on each side,
       with a block that begins within a sample of a pilot in a received
       superframe
   * - ``top_fsync_status_track``
     - DP-QPSK at 20 dB, random SOP, no offset, with a peak rotation of 2 on
       output X and 3 on output Y. ``FSYNC_STATUS`` is read in every cycle
       from the frame step until 1,024 cycles after ``sf_tag_valid`` rises,
       with a ``STATUS`` read in every 64 that must see the track step begin.
       Every read after frame lock must show lock and the peak rotation, and
       ``FSYNC_SLIP_COUNT`` must read 0 afterwards
   * - ``top_capture_backpressure``
     - Two chains on one sample file, one of them taking a capture of 64
       beats from every tap into a memory that stalls 60 % of AW and W
       cycles. Every capture starts 64 bytes short of a 4 KB boundary and
       must end with ``capture_done`` in ``MON_STATUS`` and ``IRQ_STATUS``,
       every byte written and no error. The two LLR files must be identical
       cycle for cycle, and each ADC capture must be a run of consecutive
       beats of the file
   * - ``top_fe_silence``, ``top_fe_silence_p32``
     - Gaussian noise of 32 LSB RMS with 0.4 LSB of DC on every lane for
       1,500 beats, 150 beats of zero samples with ``adc_valid`` high, then
       the noise again. chd_fe's output is captured through tap 1 for 64
       beats from beat 400 and from 1,500 beats after the return. Each
       capture must equal consecutive output beats of the front-end unit
       model, fed with the beats in the cycles they were taken, and the Q/I
       power of each output must lie within five standard deviations of 1.
       The deviation is the larger of the model's spread over 64-beat windows
       before the silence and the noise of one window's estimate, which gives
       a tolerance of 0.229 at P = 16 and 0.156 at P = 32. In every captured
       beat some 12-bit ``a'`` from 256 to 2,047, with some ``b'``, must give
       the beat's Q outputs from its orthogonalizer inputs
   * - ``top_fe_silence_dc``, ``top_fe_silence_dc_p32``
     - The checks of ``top_fe_silence`` with 4 LSB of DC on every lane and
       2,000 silent beats. The DC removal leaves 16 quarter LSB on every
       silent sample, so ``PI = 4S`` and the silent beats update the
       orthogonalizer until the DC estimate has leaked below about 2.4 LSB.
       In the front-end model ``a`` is at its upper bound and ``b`` within
       0.2 of its lower bound at the end of the silence, at both sizes, and
       at P = 16 the Q/I power is back within the tolerance about 110 beats
       after the return
   * - ``top_commit_locked``
     - In lock, in the middle of a superframe, ``MODE.diff_decode`` set and
       committed on plain DP-QPSK. Every superframe is decoded wholly plain or
       wholly differential, with at most 16 bit errors, plain before the
       switch and differential after it, and the switch falls on the first or
       second superframe to start after the commit. ``commit_busy`` clears and
       lock holds
   * - ``top_commit_mode``
     - DP-QPSK that the emulator turns into DP-16QAM from superframe 10.
       ``MODE.mode`` set and committed when the ADC player is half-way
       through superframe 9, so the tag takes superframe 10. Every superframe
       reaches the port with one mode, the one it was sent in, and decodes in
       that mode with a bit error rate of at most 1 %
   * - ``top_commit_diff_mode``
     - DP-QPSK that the emulator turns into DP-16QAM from superframe 14, with
       ``MODE.diff_decode`` committed in lock and then ``MODE.mode``. The
       testbench records chd_fsync's input and output beats. The check runs
       the unit models of chd_fsync and chd_llr on them, with the alignment
       taken from the training words, and every tracked output beat and
       every LLR beat must equal the model's bit for bit, with the settings
       of each beat's superframe. Both committed superframes and the ones
       before them must be compared in full, and the slip count must equal
       the model's
   * - ``top_commit_late``
     - DP-QPSK at 24 dB that the emulator turns into DP-16QAM from
       superframe 12 and back into DP-QPSK from superframe 16, with
       ``COMMIT_HOLD`` 2. The testbench polls ``FSYNC_SF_TAG`` and commits
       16QAM 477 cycles after the tag changes to superframe 11, past the
       window in which chd_fe can still meet that tag, so the commit must
       take superframe 12. It then commits QPSK 50 cycles after the tag
       changes to superframe 16, which that commit must take. Before each
       commit the tag, ``sf_tag_valid`` and frame lock are read back, and the
       tag again after it. Every superframe must reach the port with the mode
       it was sent in and meet the Gray bit error rate 5 dB below the link,
       with a Poisson tail of 10⁻⁶, and the superframes on both sides of each
       switch must be received whole
   * - ``top_commit_sweep_duty87`` (and ``_p32``, ``_p64``)
     - The link of ``top_commit_late`` at 87 % beat duty, which the emulator
       switches between DP-16QAM and DP-QPSK every ``COMMIT_HOLD`` + 2
       superframes, with ``COMMIT_HOLD`` = A + 1. Each switch is committed
       at its own delay after a tag update. The delays spread evenly over
       the superframe up to 24 cycles before the next update (12 of them at
       P = 16 and 32, 8 at P = 64), with 4 more at P = 16 and 32 around the
       end of the issue window at 87 % duty (Shadow commit), which at P = 64
       ends after the last delay. Inside that window the testbench commits
       under the switch's own tag, and after it under the tag before. The check finds the superframe at which the LLR port
       takes each mode. It must be the tagged superframe when the tag led
       the ADC beat count by 8 beats or more at the commit, and the next one
       when it led by less than 3 (the testbench reads the count up to 5
       beats late, so either is accepted in between). Every superframe from
       two before the first switch to two after the last must reach the port
       whole in that mode, and every one sent in the same mode must meet the
       bound of ``top_commit_late``. A superframe that a commit near the
       window's end puts one superframe off the transmitter is reported and
       not counted. The unit commit checker of ``chd_commit_chk.sv`` fails
       the run if any unit's beat number passes a pending tag
   * - ``top_soft_reset_traffic``
     - DP-16QAM at -300 ps/nm fixed by ``CD_FIXED``. A soft reset of 20
       cycles in the middle of a superframe, ``MODE`` and ``CD_FIXED`` read
       back, the LLR mode port equal to the read mode on every later beat,
       lock again within 5,000 beats, superframes before and after the reset
       in order and the bit error rate against the reference bound
   * - ``top_los``
     - The signal cut for 600 beats from the middle of superframe 8, with
       ``LOS_THRESHOLD`` 10 dB under the signal's power. ``signal_lost`` and
       ``IRQ_STATUS.loss_of_signal`` set, frame lock low and the LLR port
       idle while it lasts, lock again within 5,000 beats of its return and
       superframes in order before and after
   * - ``top_los_flip``
     - ``top_los`` with the carrier at +2.5 GHz before the cut and -2.5 GHz
       after it. The same checks, the sequencer back in its centring step
       after the return, and ``CDC_CENTRE`` within three quarters of a bin of
       the carrier at each lock
   * - ``top_los_wide``
     - ``top_los_flip`` with the carrier at +3.5 GHz and -3.5 GHz (1.75 bins),
       beyond the requirements' offset but inside the centre range, so that
       the centre before the cut is two bins from zero. The same checks, and
       the centre at least two bins from zero before the cut, so that the
       restart of the search jumps by more than one bin under the bound
       checker
   * - ``top_qpsk_los_dc``
     - ``top_los`` with 0.4 LSB of DC on every lane and 600 beats of zero
       samples with ``adc_valid`` high in place of the cut. The checks of
       ``top_los``, lock again within 20,000 beats of the return (use case
       3), and the bit error rate against the bound of the reference chain
       run from the first beat after the silence
   * - ``top_16qam_fade``
     - DP-16QAM at 20 dB with 0.4 LSB of DC on every lane, in lock with RDE
       running, and six beats of zero samples with ``adc_valid`` high from
       the middle of superframe 12. ``STATUS`` is polled every 16 cycles to
       the end of the file. ``signal_lost`` must stay clear, because the fade
       is shorter than ``LOS_BEATS``, and frame lock must hold or return
       within 20,000 beats of the fade (use case 3). The superframe that holds
       the fade is left out of the bit error rate, and the others must meet
       the bound of the reference chain run from the first beat after the
       fade, with at least two of them after the fade
   * - ``top_adc_saturation``
     - The lanes at eight times their level for 2,000 symbols of superframe
       8 of 28. Each ``FE_CLIP_COUNT`` equal to the rail samples in the file
       and lock at the end. Every received superframe is judged by its
       distance from the burst, whichever lock it falls in, against the bound
       of *Ports and registers* (Recovery after ADC saturation), with the
       acquisition at the start of the file as the acquisition time. The
       test fails when the file ends before the recovery bound
   * - ``top_checker_probe``
     - One fault forced into each of ``chd_cpr_chk``, ``chd_llr_chk`` and
       ``chd_chain_chk`` at P = 128 after lock, each followed by its own
       assertion (see Corner cases at P = 128). Run by hand, because the
       simulation ends with assertion failures
   * - ``top_qpsk_p128_short``
     - The chain of ``top_qpsk_fixed_cd`` at P = 128 with 800 ps/nm over
       3,072 beats. It is not in ``dv/tests.list`` because a P = 128 top-level
       run takes about three minutes, so you run it by hand. It passed by
       hand: lock after 2,072 beats, BER 1.0×10\ :sup:`-3` against a model
       bound of 1.3×10\ :sup:`-3`, latency 187 cycles

Every top-level test but ``top_16qam_fixed_cd`` runs with band centring on,
so its acquisition starts with the centring step. The reference chain of
*Reference model* centres the same way (``cdc_control`` in the settings file
turns it off in both).

The chain tests at 20 dB separate the datapath from the acquisition limit at
10 dB, and the corner-case tests use 20 dB so that a lost symbol or a slip
stands out against the noise. Each is self-checking in the simulator (lock,
framing, counters) and in its ``check.py`` (decoded bits).

``top_soft_reset_traffic`` relocks since the CMA step judges each equalizer
output on its own error power. A 16QAM link acquires at ``mu_cma_shift`` and
tracks at ``mu_qam_shift``, so its CMA step takes about 420 beats in the
16QAM chain tests at 20 dB (about 1,070 with the tracking step throughout).
On CMA tracking the soft-reset test locked after 3,691 beats and again
3,855 beats after the reset, and passed with 232 bit errors in 704,088
(3.3×10\ :sup:`-4`) against a bound of 3.7×10\ :sup:`-4` (260 errors, 311
with the Poisson allowance). On RDE by default it locks after 3,695 beats
and again 3,856 cycles after the reset, and passes with 142 bit errors
(2.0×10\ :sup:`-4`) against a bound of 1.7×10\ :sup:`-4` (120 errors, 156
with the allowance). Its model runs
through the reset, so the superframes after the relock are held to a
converged model.

The model's timing loop had no loop delay and a detector gain fixed at 1.5
times the averaged magnitude, where *Timing recovery* then specified a delay
of ``22 + T`` beats and a normalization by the power of two of the averaged
log of the larger part. The model's front end applied its DC and orthogonalizer
updates to the next beat, where *Front end* specifies ``L2 + 1`` and
``L2 + 8`` beats. Its timing phase jittered about half as much as the
design's, and the 16QAM tests at 20 dB, which are the most sensitive to
these loops, had bounds set by better loops than the specified ones. With
the model following both pages, its timing jitter comes within about 10 % of
the design's. A comparison by hand on a 30-superframe file of
``top_16qam_fixed_cd``'s link, in which the model took the design's signal
at each unit boundary in turn, then left about 0.1 dB between design and
model at 20 dB, in chd_foe with chd_cpr and in the rest of the timing
jitter, and none in chd_mimo. The loss grows with the SNR, so
``top_16qam_threshold`` was 0.03 dB from the model on CMA tracking. The
corner cases that depend on the beat size also run at P = 128 (see Corner
cases at P = 128).

With the ring powers and thresholds both raised by the ring offset, the
first form of the rule, the model on ``top_16qam_threshold``'s file
(superframes 14 to 27, 13.46 dB) lost 3.06 dB against CMA tracking, a bit
error rate of 7.5×10\ :sup:`-2` against 2.56×10\ :sup:`-2`. The equalizer's
output power fell, the pilot estimate grew with it, and the offset reached
its clamp (65,538) within nine superframes of the step, in the design as in
the model, so ``top_16qam_threshold`` and ``top_16qam_sop_fast`` failed.
RDE weights its error by ``|z|²``, so a ring of nominal power ``A`` settles
where its target is about ``A + 3N``, and *Adaptive equalizer* now raises
the ring powers by ``3N`` and the thresholds by ``N``. On the same file the
model then gives 2.39×10\ :sup:`-2`, 0.14 dB better than CMA tracking, with
the offset steady at 35,500 to 40,400. On the same link at 17 and 22 dB
(files written by hand with the step moved) it gives 1.9×10\ :sup:`-3` and
2.2×10\ :sup:`-6` against 2.8×10\ :sup:`-3` and 8.9×10\ :sup:`-6` on CMA
tracking.
``top_random_init`` runs with seed 2, whose start state once exposed an
interrupt that was high in reset.

The row of ``top_qpsk_fixed_cd`` comes from a run on RTL commit fa68a80.
The rows of ``top_qpsk_cycle_slip`` and ``top_los_flip`` come from runs
with the settling walk of the centre search
(*Dispersion compensation*, Centre search), which lengthens the centring
step at this size by 500 to 600 beats. The RDE figures of the 16QAM rows
from ``top_16qam_fixed_cd`` to ``top_16qam_sop_fast`` and the row of
``top_16qam_no_recentre`` come from runs on RTL commit fa68a80, one test at
a time. The other rows that lock with band centring on come from earlier
runs and have not been rerun since.

.. list-table:: Chain test results at P = 16
   :header-rows: 1

   * - Test
     - Frame lock after
     - Result
   * - ``top_qpsk_fixed_cd``
     - 3,695 beats
     - On RTL fa68a80: 1.2×10\ :sup:`-3` (153 bit errors in 128,016)
       against a bound of 1.46×10\ :sup:`-3` (230 errors allowed), latency
       173 cycles
   * - ``top_16qam_fixed_cd``
     - 3,197 beats
     - On RDE by default: 1.4×10\ :sup:`-4` (46 bit errors) against a bound
       of 1.33×10\ :sup:`-4` (43 errors), 64 errors allowed, so passing on
       the Poisson allowance
   * - ``top_16qam_centred``
     - 3,695 beats
     - On RDE by default: 1.3×10\ :sup:`-4` (66 bit errors) against a bound
       of 1.16×10\ :sup:`-4` (59 errors), 84 errors allowed, so passing on
       the Poisson allowance
   * - ``top_16qam_threshold``
     - 3,691 beats
     - On CMA tracking: 2.59×10\ :sup:`-2` against the model's
       2.56×10\ :sup:`-2` (0.03 dB), bound 2.93×10\ :sup:`-2`. On RDE by
       default (3,695 beats, 11 superframes counted): 2.39×10\ :sup:`-2`
       against the model's 2.39×10\ :sup:`-2` (0.00 dB), bound
       2.75×10\ :sup:`-2` (16,800 bit errors, 19,789 allowed), the model
       0.13 dB ahead of CMA tracking, median ring offset 40,041 against the
       model's 39,762
   * - ``top_16qam_sop_rotation``
     - 3,619 beats
     - On CMA tracking: 2.61×10\ :sup:`-2` against the model's
       2.60×10\ :sup:`-2` (0.01 dB), bound 2.98×10\ :sup:`-2`, no loss of
       lock and no re-seed after lock. On RDE by default (3,628 beats, 11
       superframes counted): 2.40×10\ :sup:`-2` against the model's
       2.41×10\ :sup:`-2` (-0.01 dB), bound 2.77×10\ :sup:`-2` (16,882 bit
       errors, 19,909 allowed), with the same lock checks
   * - ``top_16qam_sop_fast``
     - 3,619 beats
     - On CMA tracking: 2.77×10\ :sup:`-2` against the model's
       2.74×10\ :sup:`-2` (0.03 dB), bound 3.12×10\ :sup:`-2`, no loss of
       lock and no re-seed after lock. On RDE by default (3,628 beats, 11
       superframes counted): 2.59×10\ :sup:`-2` against the model's
       2.55×10\ :sup:`-2` (0.04 dB), bound 2.92×10\ :sup:`-2` (18,263 bit
       errors, 21,016 allowed), with the same lock checks
   * - ``top_qpsk_ppm_plus``, ``top_qpsk_ppm_minus``
     - 2,760 and 2,660 beats
     - no bit error, 16 and 15 timing slips
   * - ``top_qpsk_cycle_slip``
     - 3,619 beats
     - 8, 0, 32 and 15 corrupted symbols for the four slips,
       ``FSYNC_SLIP_COUNT`` 10
   * - ``top_16qam_slip_bursts``
     - 4,107 beats
     - 4, 0, 31, 8, 14 and 40 corrupted symbols on output X for the six
       bursts (7, 0, 31, 10, 16 and 39 on Y), 17 elsewhere in 15
       superframes, ``FSYNC_SLIP_COUNT`` 12. The burst inside the training
       word is counted on both outputs
   * - ``top_16qam_slip_bursts_p128``
     - 4,375 beats
     - 9, 0, 32, 11, 6 and 39 corrupted symbols on output X (10, 0, 31, 10,
       6 and 35 on Y), 4 elsewhere in 15 superframes, ``FSYNC_SLIP_COUNT``
       12, the training-word burst counted on both outputs. The frame
       synchronizer tracks from superframe 66, so a burst at superframe 64,
       where ``uc6`` puts its first, comes before lock
   * - ``top_commit_locked``, ``top_commit_mode``
     - 3,182 beats
     - the new configuration from the first superframe after the commit
   * - ``top_los_flip``
     - 3,746 beats, and 3,425 after the return
     - centre at bin 1 before the cut and -1 after it, the centring step
       taking 617 beats after the return, no bit error
   * - ``top_los_wide``
     - 3,746 beats, and 3,419 after the return
     - centre at bin 2 before the cut and -2 after it, no bit error. With the
       checker's earlier one-bin rule the run stopped on its assertion at the
       restart
   * - ``top_adc_saturation``
     - 3,208 beats
     - superframes 8 and 9 at bit error rates of 0.30 and 0.50, loss of
       lock, the LLR port idle for 1,538 cycles and clean from superframe 15
       (7 after the burst, due by 25) to 27, clip counts exact
   * - ``top_16qam_overflow``
     - 3,695 beats
     - one overflow (seen at ADC beat 22,220), frame lock again 938 beats
       later, RDE after both locks, ring offset 8,676 before the overflow
       and 10,188 after it (0.70 dB apart), bit error rate
       6.0×10\ :sup:`-5`
   * - ``top_16qam_los``
     - 3,758 beats
     - estimate clear before ``signal_lost``, frame lock again after the
       return, ring offset 9,378 before the loss and 12,096 after, bit error
       rate 1.3×10\ :sup:`-4`
   * - ``top_16qam_fade``
     - 3,751 beats
     - On RTL d2af162: lock held through the fade, 369 bit errors in the
       faded superframe, 5.3×10\ :sup:`-5` (152 bit errors in 2,880,360)
       against a bound of 6.8×10\ :sup:`-5` (241 errors allowed) in the
       others
   * - ``top_16qam_threshold_recentre``,
       ``top_16qam_sop_rotation_recentre``, ``top_16qam_sop_fast_recentre``
     - 3,695, 3,628 and 3,628 beats
     - ``MIMO_RECENTRE`` against the model as in Equalizer re-centre,
       failing as a known issue on one output each
   * - ``top_16qam_no_recentre``
     - 3,761 beats
     - ``MIMO_RECENTRE`` 0 at lock and at the end, 8.7×10\ :sup:`-5` (28 bit
       errors) against a bound of 1.2×10\ :sup:`-4` from the model with the
       re-centre off (57 errors allowed)

Latency
~~~~~~~

The symbols of an ADC beat must reach the LLR port within 200 cycles plus the
cycles that the look-ahead beats of carrier recovery (one) and the frame
synchronizer (39 at P = 16, 23 at P = 32 and 12 at P = 128) take to arrive.
With a beat in every cycle that is 240 cycles at P = 16, 224 at P = 32 and
213 at P = 128. At a lower beat rate the look-ahead beats take more cycles,
so the bound of each ADC beat is 200 cycles plus the cycles from that beat to
the ADC beat one look-ahead later in the testbench's beat log.

Every top-level test that checks its superframes with ``check_chain`` of
``dv/model/toptest.py``, and every run of ``make perf`` that reports a
latency, measures it on each ADC beat of every matched superframe, from the
cycle in which the beat is taken to the cycle of the LLR beat that holds its
last symbol. The test fails when any beat is over its bound, and a test
with matched superframes but no beat to measure fails as well. The log gives
the range of latencies and the largest latency less its look-ahead span,
which must be at most 200.

.. list-table:: Latency in make test
   :header-rows: 1

   * - Test
     - P
     - Beat rate
     - Latency in cycles
     - Less the look-ahead span
   * - ``top_qpsk_fixed_cd``
     - 16
     - Full rate
     - 173
     - 133
   * - ``top_adc_saturation``
     - 16
     - Full rate
     - 173
     - 133
   * - ``top_qpsk_duty87``
     - 16
     - 87 % duty
     - 180 to 181
     - 135
   * - ``top_qpsk_ppm_plus``
     - 16
     - 87 % duty, +100 ppm
     - 179 to 180
     - 134
   * - ``top_qpsk_ppm_minus``
     - 16
     - 87 % duty, -100 ppm
     - 180 to 181
     - 135
   * - ``top_16qam_offset_minus_p32``
     - 32
     - Full rate
     - 166
     - 142

The other 22 tests at P = 16 that use ``check_chain`` passed with the check,
run one at a time by the test runner of ``make test``, at 172 to 175 cycles
and at most 135 past the
look-ahead span (``top_qpsk_slip_training``, ``top_qpsk_slip_pilot_edge``
and ``top_qpsk_hisnr_duty87``).

Band centring
~~~~~~~~~~~~~

The centring cases of the test plan and the tests that cover them are listed
below. Each of these tests passed in ``make test`` on RTL commit
3aa0844.

.. list-table::
   :header-rows: 1

   * - Case
     - Tests
     - Sizes
   * - Search at -2.5, 0 and +2.5 GHz on DP-QPSK at 6.3 dB Es/N0 (the QPSK
       threshold) with 2,400 ps/nm, 50 ps DGD, 1.5 dB PDL and a random SOP,
       the centre's path and window sums logged and checked against the
       model
     - ``cdc_search_minus``, ``cdc_search_zero``, ``cdc_search_plus``, each
       also with ``_p32`` and ``_p128``
     - 16, 32, 128
   * - Handover to chd_foe's frequency, against the cycle model
     - ``cdc_centre``, ``cdc_centre_p32``, ``cdc_centre_p128``
     - 16, 32, 128
   * - Handover in the chain, the centre within three quarters of a bin of
       the carrier at each lock
     - ``top_los_flip``, ``top_los_wide``
     - 16
   * - Loss of signal and return with the offset's sign flipped
     - ``cdc_search_return``, ``cdc_search_return_p32``, ``top_los_flip``
       (±2.5 GHz), ``top_los_wide`` (±3.5 GHz, a restart two bins from
       zero)
     - 16, 32
   * - Timing lock after a search, with no offset given
     - ``tr_chain_cd``, ``tr_chain_cd_centre_late``, ``tr_chain_cd_p32``
     - 16, 32

The handover runs at P = 128 as well, because its rounding and limits shift
with ``L``. The return does not run at P = 128. What depends on the size
there is the jump of the centre back to zero at the restart, which is more
than one bin from P = 32 on, so ``cdc_search_return_p32`` covers it.

A path lists the centre after each decision, so a bin repeats where the
settling walk starts in place.

.. list-table:: Centre paths of the search tests
   :header-rows: 1

   * - Test
     - Carrier (bins)
     - Centre path
   * - ``cdc_search_minus``
     - -1.25
     - 0, -1, -2, -2, -1, -1
   * - ``cdc_search_zero``
     - 0
     - 0, 1, 1, 0, -1, 0
   * - ``cdc_search_plus``
     - +1.25
     - 0, 1, 2, 2, 1, 1
   * - ``cdc_search_return``
     - +1.25, then -1.25
     - 0, 1, 2, 2, 1, 1, then 0, -1, -1, -2, -1
   * - ``cdc_search_minus_p32``
     - -2.5
     - 0, -1, -2, -3, -3, -2, -3
   * - ``cdc_search_zero_p32``
     - 0
     - 0, 1, 1, 0, 0
   * - ``cdc_search_plus_p32``
     - +2.5
     - 0, 1, 2, 3, 3, 2, 2
   * - ``cdc_search_return_p32``
     - +2.5, then -2.5
     - 0, 1, 2, 3, 3, 2, 2, then 0, -1, -2, -2, -3, -2
   * - ``cdc_search_minus_p128``
     - -10
     - 0, -1 ... -11 in steps of one, -11, -10, -10
   * - ``cdc_search_zero_p128``
     - 0
     - 0, 1, 1, 0, 0
   * - ``cdc_search_plus_p128``
     - +10
     - 0, 1 ... 10 in steps of one, 10, 11, 10

Corner cases at P = 128
~~~~~~~~~~~~~~~~~~~~~~~

A beat and a block hold P symbols, while the training word and the pilots are
placed by symbol. A corner case therefore runs at P = 128 as well when the
beat size changes where it falls on the block edges. A case whose rules are
given per clock edge, per event or per tap runs at P = 16 in ``make test``,
and the table gives the reason for each. Its generator also takes P = 128
for a run by hand, each of which was made once.

.. list-table::
   :header-rows: 1

   * - Case
     - Depends on P
     - Reason
     - Tests
   * - A slip in the same block as the training word
     - Yes
     - At P = 16 the 64-symbol word spans four blocks, and a slipped block of
       S ± 1 samples holds a quarter of it. At P = 128 the word lies in one
       block or across two, and a slipped block can hold all of it. The
       superframe is 512 beats at P = 16 and 64 at P = 128
     - ``top_qpsk_slip_training``, ``top_qpsk_slip_training_p128``
   * - A pilot straddling a beat edge after a slip
     - Yes
     - With a pilot every 64 symbols, a pilot keeps one place in every fourth
       block at P = 16, and two pilots sit in every block at P = 128. A block
       edge meets a pilot at one of 32 edge phases at P = 16 and at one of
       128 at P = 128
     - ``top_qpsk_slip_pilot_edge``, ``top_qpsk_slip_pilot_edge_p128``
   * - Both equalizer outputs on one polarization
     - No
     - The correlation window is ``2^w`` symbols rounded up to whole beats,
       256 symbols at both sizes with the reset value of
       ``singularity_window_log2`` (8), and the re-seed works on the 15 taps
       at any P (*Adaptive equalizer*, Singularity). ``mimo_reseed_p128``
       and ``fsync_singularity_p128`` run the re-seed and chd_fsync's
       singularity detection at P = 128. The generator also takes P = 128,
       with 120 superframes (7,680 beats), which you run by hand (see below)
     - ``top_qpsk_singular``
   * - Gearbox overflow at full rate and +100 ppm
     - No
     - The sequencer returns to the frame step on the overflow event
       (*Control unit*), and the drop, the count and the flag are per beat
       (*Timing recovery*, Gearbox), which ``tr_gearbox_p128`` checks. The
       residue grows by 2P×10\ :sup:`-4` samples a beat and the first drop
       needs 2S + 1 of them, so it comes after about 20,000 beats at every
       P. At P = 16 the file holds 52 superframes, which end two
       superframes past the relock limit of 3,000 beats after that drop.
       Note that a dropped beat at P = 128 removes exactly two pilot
       spacings, which the P = 16 test does not reproduce. The generator
       therefore also takes P = 128, with 440 superframes (about 28,150
       beats), which is too long for ``make test``, and you run it by hand
       (see below)
     - ``top_qpsk_overflow``
   * - Hard and soft reset in lock
     - No
     - The reset rules of *Ports and registers* (Reset) are given in clock
       edges. ``chd_top_chk`` checks the hard reset rules at the start of
       every top-level test, those at P = 128 included. A run with a reset
       in lock needs three locks, which at P = 128 is 200 superframes
       (12,800 beats), too long for ``make test``, so the generator also
       takes P = 128 and you run it by hand (see below).
       ``fsync_reset_p128`` and ``llr_reset_p128`` reset those units at
       P = 128
     - ``top_reset_lock``

At P = 128 the training-word test plays 70 superframes (4,480 beats) and
the pilot-edge test 74 (4,736 beats), of which about 1,100 and 1,300 come
after frame lock, and each check runs the reference model on the same
samples. The start symbol of ``top_qpsk_slip_training_p128`` puts the model's slips into
the block of the training word near ADC beat 4,100, and that of
``top_qpsk_slip_pilot_edge_p128`` is worked out from the block positions of
*Dispersion compensation*. The run times below were measured with ``make
test TESTS=...`` on the shared machine at a load of 20 to 34 on 8 cores, and
earlier runs of the same tests before the centring step grew took 233 to
379 s. Each simulation took about 3.5 GB.

.. list-table:: Corner-case results at P = 128
   :header-rows: 1

   * - Test
     - Frame lock after
     - Result
     - Run time
   * - ``top_qpsk_slip_training_p128``
     - 3,406 beats
     - 32 timing slips, 15 of them in lock and each paired with a slip of
       the model. Two in a block that holds the whole training word (blocks
       4,064 and 4,128). No bit error in 608,076 bits against a bound of 2,
       latency 168 cycles
     - 162 s, 136 s of it in the simulator, 356 s of processor time in all,
       at a load of about 20
   * - ``top_qpsk_slip_pilot_edge_p128``
     - 3,406 beats
     - 60 timing slips, 31 of them in lock and each paired with a slip of
       the model. Block starts from 18.8 to -11.9 samples after the nearest
       pilot, 78 blocks starting within a sample of one, in superframes 64
       and 65. No bit error in 704,088 bits against a bound of 2, latency
       168 cycles
     - 274 s, 234 s of it in the simulator, 396 s of processor time in all,
       at a load of about 25

With the longer centring step, frame lock at P = 128 comes after about
3,300 to 3,550 beats, and the generators of the overflow and reset runs now
hold the longer runs given in the table above. Both were run again with
them on RTL commit 86455a7, and the singular run was made after the
change.

``top_qpsk_overflow`` at P = 128 was run again by hand with seed 3 on RTL
commit 86455a7, with the longer file of 440 superframes (28,157 beats), as in
Running a test. The simulation took about 390 s and up to 4.5 GB and the
check 150 s on the shared machine. It passed with every check of the
testbench (1,562) and of ``check.py``: frame lock after 3,402 beats, one
gearbox overflow seen at ADC beat 22,521, frame lock again 288 beats later,
``TR_OVERFLOW_COUNT`` 1 for 659 timing slips (at most 723 for 100 ppm), no
bit error in 12,225,528 bits, the parts of superframes at the edges of both
locks clean, and a latency of 186 to 187 cycles. Its earlier run, before the
centring step grew, also passed (lock after 2,155 beats, 400 superframes).

``top_qpsk_singular`` at P = 128 was run by hand with seed 3, with Y carrying
the X symbols from ADC beat 2,600 to 4,100. The simulation took 246 s and
3.6 GB, and it passed: both polarizations carried X from the CMA step on,
``MIMO_SINGULARITY_COUNT`` rose from 0 to 24 before they parted and to 26
by frame lock (after 4,489 beats) and stayed there to the end,
``IRQ_STATUS.singularity`` was set, and 52 superframes had no bit error. It
was run again by hand on RTL commit 86455a7 with the same seed and passed
with the same figures (seven checks of the testbench and ``check.py``, no
bit error in 1,632,204 bits, latency 188 cycles), in 136 s.

``top_reset_lock`` at P = 128 was run again by hand with seed 3 on RTL
commit 86455a7, with the longer file of 200 superframes. The simulation took
about 200 s and 3.4 GB on the shared machine, and it passed with every check
of the testbench (17) and of ``check.py``: frame lock after 3,265 beats,
again 3,272 beats after the hard reset and 3,869 beats after the soft reset,
no LLR beat during either reset, two superframes before the hard reset, two
between the resets and 31 after the soft reset, no bit error in 1,120,140
bits, and a latency of 187 cycles. Its earlier run, before the centring step
grew, also passed (lock after 2,293 beats, 140 superframes).

Every top-level test reads ``dv/top/common/files.f``, so the unit checkers and
``chd_chain_chk`` are bound at every size and take ``SymbolsPerBeat`` from the
unit they are bound to. slang elaborates the top-level testbench at P = 128
with every bind and reports no width mismatch on a bound port, and no checker
fired in any of the five runs at P = 128 above.

``top_checker_probe`` shows that the three invariant checkers can fire at
P = 128. It locks on a short DP-QPSK file at 20 dB (64 superframes), lets 128
LLR beats pass and then forces one fault into each checker, 64 cycles apart.
Its simulation ends with these assertion failures, so it is not in
``dv/tests.list``. Run it by hand from the top of the repository, with the
simulator's output kept as ``sim.log`` in the data folder::

   python3 dv/top/top_checker_probe/gen.py --out $PWD/build/probe --seed 3 --symbols-per-beat 128
   cd build/probe
   ../../tools/sim_run.sh ../../dv/top/top_checker_probe/test.f 128 $PWD 3 > sim.log
   cd ../..
   python3 dv/top/top_checker_probe/check.py --out build/probe

The check requires that no checker fired before the first fault and that
each fault was followed by its own assertion. It passed by hand with seed 3
and frame lock after 3,265 beats. ``a_beat_continuity`` fired on both
polarizations (with ``a_carry``), the sign assertion on 2,308 bit positions
of the beats after the cleared copy, and ``a_symbols_conserved`` in each of
the 7 cycles to the end, with nothing before the first fault. The simulation
took 172 s and 3.6 GB.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Fault
     - Assertion expected
   * - Phase continuity across beats
     - The carry that ``chd_cpr_chk`` sees turned by half a turn for one
       cycle
     - ``a_beat_continuity`` on both polarizations
   * - LLR sign rule
     - ``chd_llr_chk``'s own copy of the demapper's input symbols cleared for
       four cycles
     - The sign assertion of ``chd_llr_chk``
   * - Symbol conservation
     - ``chd_chain_chk``'s count of dropped beats raised by one
     - ``a_symbols_conserved`` in every later cycle

The simulator joins a bound checker's input port to the design's net, so a
force on the port reaches the design as well. A first version of the probe
forced the symbols at the port of ``chd_llr_chk``, chd_llr then put out LLRs
of +1 for those beats, and nothing fired. The probe therefore forces a
checker's own state where it has one. ``chd_cpr_chk`` keeps no copy of the
carry, so that force may reach chd_cpr as well, but the superframes decoded
after it had no bit error.

Equalizer to LLR chain
~~~~~~~~~~~~~~~~~~~~~~

The ``rx_chain`` tests in ``dv/unit/rx_chain/`` run chd_mimo, chd_foe,
chd_cpr, chd_fsync and chd_llr together on samples from the channel emulator,
so that you can tell a fault between these units from one in the control unit
or in front of the equalizer. The link has no dispersion and no clock offset,
so the emulator samples every symbol centre on an even sample and the
testbench feeds the ADC codes straight to chd_mimo, shifted left by two bits.
With the lane RMS at 32 this is the equalizer's nominal input level of ±128
per axis. The configuration is committed at once after reset, at the
registers' reset values.

The testbench drives the live controls in the order of the acquisition
sequencer (*Control unit*, section Acquisition sequencer): taps held for 32
beats, CMA until the error power of each output is below 4,096 (5,200 in
16QAM), a 32-beat FOE hold, one cycle of ``coarse_load``, a wait for
``coarse_done``, then the fine loop and chd_cpr released for 32 beats before
the frame search. In 16QAM
``rde_enable`` is set when the CMA step ends. chd_llr gets ``frame_locked``
once chd_fsync reports lock.

.. list-table::
   :header-rows: 1

   * - Test
     - Link (20 dB Es/N0, random SOP, 10 superframes at P = 16)
   * - ``rx_chain_plus``
     - QPSK, +2.0 GHz offset, 100 kHz linewidth, 3 ps DGD
   * - ``rx_chain_minus``
     - QPSK, -1.5 GHz offset, 500 kHz linewidth, 2 ps DGD
   * - ``rx_chain_qam``
     - 16QAM, +1.0 GHz offset, 300 kHz linewidth, 2 ps DGD
   * - ``rx_chain_plus_p32``
     - the link of ``rx_chain_plus`` at P = 32

Each test checks the following at the unit boundaries:

* the equalizer output power within 20 % of the mode's target, on one ring
  in QPSK, with the error power of each output below the CMA threshold over
  the last 1,000 beats,
* the coarse estimate within 10\ :sup:`-4` turn per symbol of the true offset
  in QPSK, and in 16QAM within the fine loop's pull-in range of
  2·10\ :sup:`-3` turn, because the ring-classified estimator uses only about
  a quarter of the differences,
* the mean NCO frequency over the last 1,000 beats within
  2·10\ :sup:`-5` turn per symbol plus three standard deviations of the
  laser's frequency wander over that span,
* the phase recovery output, aligned with the sent symbols, with an SNR of at
  least 3 dB under the link's and no change of its quadrant offset from the
  frame search on,
* frame lock to the end, no frame slip and no pilot error,
* the decisions at the frame synchronizer output and the signs of the LLRs
  against the sent bits, with at most the errors of Gray coding at 3 dB under
  the link's Es/N0 and a Poisson tail of 10\ :sup:`-3`.

.. list-table:: Results (``make test TESTS="rx_chain_plus rx_chain_minus rx_chain_qam rx_chain_plus_p32"``)
   :header-rows: 1

   * - Test
     - Frame lock, beats from reset
     - Coarse error, turn per symbol
     - Phase recovery SNR
     - Bit errors
   * - ``rx_chain_plus``
     - 1,025
     - 2.2·10\ :sup:`-5`
     - 18.8 dB
     - 0 of 224,028
   * - ``rx_chain_minus``
     - 1,292
     - 9.8·10\ :sup:`-5`
     - 18.7 dB
     - 0 of 192,024
   * - ``rx_chain_qam``
     - 1,025
     - 1.3·10\ :sup:`-4`
     - 17.7 dB
     - 127 of 448,056
   * - ``rx_chain_plus_p32``
     - 874
     - 4.3·10\ :sup:`-6`
     - 18.8 dB
     - 0 of 480,060

Note that at the QPSK nominal level each ``error_power`` rises from zero after
reset and is still below 4,096 when the CMA step first tests it, so the CMA
step can end after 32 beats of adaptation, well before the equalizer has
converged. The coarse window then overlaps the rest of the convergence, in
which the common phase of the taps still drifts, and this drift enters the
coarse estimate as frequency. A floating-point estimate on the logged
equalizer output of ``rx_chain_minus`` moves by about 10\ :sup:`-4` turn per
symbol when the window is shifted by 10 beats, which is why that test's coarse
error is close to its limit. The fine loop pulls such an error in, so lock and
bit errors are not affected.

Equalizer re-centre
~~~~~~~~~~~~~~~~~~~

The re-centre of chd_mimo (*Adaptive equalizer*, Re-centre) is tested at the
unit against the cycle model of ``dv/unit/mimo_common``, which follows the
re-centre's cycle schedule: the track edge sampled in cycle 6 of each beat,
the wait behind a re-seed, the energy pass, the shift of each output, the
move in place of that cycle's gradient step and the singularities dropped
meanwhile. Each test compares every output beat with the model exactly and
checks ``recentre_shift`` and ``recentre_count`` in the unit status, which
hold the fields of ``MIMO_RECENTRE``. The channel has a DGD of 6.4 samples
(50 ps at 128 GS/s) between principal states that split each polarization's
power unequally, and a residual CD, so that CMA builds one principal state of
each output near the edge of the span.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the exact output match
   * - ``mimo_recentre``, ``mimo_recentre_p32``
     - 16QAM at 20 dB with 53 ps/nm, 600 CMA beats, then ``track`` rises
       three cycles after a ``fsync_mimo_singularity`` pulse, so the
       re-centre waits behind the re-seed, and a second pulse falls inside
       the re-centre. ``track`` then falls and rises again on frozen taps,
       with a second rise inside that re-centre, and ``counter_clear``
       follows 40 cycles after the last beat, late enough for a move that
       the second rise would wrongly start. After soft resets, QPSK with
       ``track`` rising, 16QAM with ``recentre_enable`` low, 16QAM with
       ``track`` held high through the reset, and a rise of ``track`` while
       ``tap_reset`` is high. Bubbles in one cycle of ten
     - Shifts and count after each part (count 1, then 2 with the second
       rise dropped, then 0 after the clear, 0 in QPSK and with the enable
       low, 1 after the reset and still 1 after the rise under
       ``tap_reset``), singularity count 1 (the second pulse dropped), all
       taps read back at the end. The generator fails if the model's first
       re-centre does not wait or moves no output
   * - ``mimo_recentre_p128``
     - 16QAM at 18 dB with 70 ps/nm, 500 CMA beats, 100 beats of the
       tracking step with the ring valid bit low, then 700 RDE beats on the
       rings raised for 18 dB, bubbles in one cycle of twenty
     - SNR of each output over its last 300 beats at least 15.6 dB (the
       model gives 16.18 and 16.40 dB, and 12.83 and 14.58 dB with
       ``recentre_enable`` low), the outputs on different polarizations, all
       taps read back and each output's tap centroid within two taps (one
       symbol) of tap 7
   * - ``mimo_recentre_shift``, ``mimo_recentre_shift_p32``
     - 16QAM on random samples with ``update_enable`` low throughout. Before
       each of five rises of ``track`` the testbench presets all 60
       accumulators, drawn about centroids chosen so that the model moves X
       and Y by +3 and -3, +2 and -2, -2 and +2, -3 and +3 (centroids past
       the limit) and +1 and -1. A sixth rise on the moved taps has
       ``counter_clear`` in its move cycle. Bubbles in one cycle of ten
     - Shifts and count after every move (the count 0 after the clear in the
       move cycle), all taps read back after every move. The generator fails
       if the model's shifts differ from the targets of a preset, or if a
       move of three symbols does not move nonzero taps out of the span and
       zeros in at the other edge

The model's figures for ``mimo_recentre_p128`` with ``recentre_enable`` high
and low are below (``gen.py --no-recentre`` writes the second). The bound of
15.6 dB lies between them. The model without the re-centre misses it by
2.8 dB on output X and by 1.0 dB on output Y, so the RTL without the re-centre
fails the test. Note that the centroids stay within two taps of tap 7 on this
channel without the re-centre as well, so the SNR bound is the check that
catches a missing move.

.. list-table:: ``mimo_recentre_p128`` in the unit model, last 300 beats
   :header-rows: 1

   * - ``recentre_enable``
     - Shifts (X, Y)
     - SNR of X and Y
     - Tap centroids of X and Y at the end
   * - 1
     - -1, +1
     - 16.18 dB, 16.40 dB
     - 6.95, 7.28
   * - 0
     - none
     - 12.83 dB, 14.58 dB
     - 8.74, 5.40

On the RTL before the re-centre, with the testbench's new configuration bit
and status fields left out, ``mimo_recentre_p128`` matched the model with
``recentre_enable`` low beat for beat and failed its bound, and
``mimo_recentre`` matched the model up to the first output beat after the
move and then failed on the outputs, the taps and the re-centre status. With
the re-centre in the RTL the three tests passed with 19, 29 and 113 s of
processor time by the test runner's count, and so did ``mimo_commit`` and
the other mimo unit tests at P = 16. On the RTL of commit fa68a80 every mimo
unit test at P = 16 and 32 passed again. The deliberate test bug M34, which
lets QPSK beats trigger the re-centre, is killed by ``mimo_recentre``. M35,
in which positive shifts move the taps by one tap per symbol, and M36, which
limits the shift to ±1, pass ``mimo_recentre`` and are killed by
``mimo_recentre_shift`` (``dv/mutants/run_mutants.py --only M35 M36``).

In 24 draws of such channels at P = 16 (power splits of 0.72 to 0.8 rad,
DGD of 6.4 to 8 samples, two seeds) the model's shifts after CMA were 0 or
±1, and ``mimo_recentre`` only moves output X by -1. The unit has no port that
loads the taps, so ``mimo_recentre_shift`` presets them from the testbench.
It forces every tap accumulator to the preset value for one cycle with
``track`` low and releases it, and the cycle model takes the same values in
that cycle. Because ``update_enable`` is low, the accumulators then hold the
preset until the move. The expected shifts, taps and status come from the
cycle model, and the bound checker computes the shifts again from the taps
that it sees during the read.

At the top level, the 16QAM chain tests at P = 16 read ``MIMO_RECENTRE``
over AXI4-Lite at lock and at the end of the file. Both readings must hold
the re-centre count and the latest shifts of ``Equalizer.recentre`` in the
model on the same file. ``top_16qam_fixed_cd``, ``top_16qam_centred`` and
``top_16qam_no_recentre`` compare them with the model that bounds their bit
error rate (``chain_ber`` in ``dv/model/reference.py``).
``top_16qam_no_recentre`` clears ``recentre_enable`` in the design and the
model, and its generator checks that the model with the re-centre on would
move output X by -1 on its file. The links of ``top_16qam_threshold``,
``top_16qam_sop_rotation`` and ``top_16qam_sop_fast`` get short tests of
their own for the comparison (``check_recentre_at_lock`` in
``dv/model/toptest.py``). These take the long tests' generators, so the
files are the same, cut the file two superframes after lock and run the
model over the ADC beats that the design took. The long tests do not
compare ``MIMO_RECENTRE``. The table gives the model's ``(7 − W/E) / 2`` of
each output at the end of the CMA step (``Equalizer.centre_offsets``),
which the re-centre rounds half away from zero.

.. list-table:: ``MIMO_RECENTRE`` in the 16QAM chain tests at P = 16
   :header-rows: 1

   * - Test
     - Model ``(7 − W/E) / 2``, X and Y
     - Model shifts and count
     - Design shifts and count
     - Result
   * - ``top_16qam_fixed_cd``
     - +0.10, -0.09
     - 0, 0, 1
     - 0, 0, 1
     - Pass
   * - ``top_16qam_centred``
     - +0.12, -0.12
     - 0, 0, 1
     - 0, 0, 1
     - Pass
   * - ``top_16qam_no_recentre``
     - -0.78, +0.42 with the re-centre on
     - 0, 0, 0
     - 0, 0, 0
     - Pass
   * - ``top_16qam_threshold_recentre``
     - +0.44, -0.43
     - 0, 0, 1
     - 0, -1, 1
     - Fail, known
   * - ``top_16qam_sop_rotation_recentre``
     - +0.34, -0.42
     - 0, 0, 1
     - 0, -1, 1
     - Fail, known
   * - ``top_16qam_sop_fast_recentre``
     - +0.43, -0.62
     - 0, -1, 1
     - +1, -1, 1
     - Fail, known

Every output on which the design and the model differ has a model figure
within 0.09 symbol of a rounding boundary, and every output on which they
agree is at least 0.11 symbol from one. The three failing tests run the
50 ps DGD and 1.5 dB PDL link with seed 1, two of them with the SOP
turning. On ``top_16qam_threshold``'s file a probe bound
into chd_mimo, run by hand and not kept, recorded the 12-bit taps of the 40
cycles before the move. With tap ``k`` taken in cycle ``T + 1 + k``, the rule
of *Adaptive equalizer* (Re-centre) gives -0.51 symbol for output Y and
+0.43 for output X on these taps, so the shifts -1 and 0 that the design
reported. Output Y's figure moved from -0.46 in cycle ``T`` to -0.53 at the
move, because CMA was still pulling the edge taps in, while the model takes
its float taps at the step change and reads -0.43. The exact shift of the
model is therefore not a firm expectation on these links, and the three
short tests stay listed as known until the expectation or the model changes
(see Known issues). With its expectation set by hand to the design's
reading (0, -1, 1) and not kept, the check of
``top_16qam_threshold_recentre`` passed on the same output folder. The
three short tests cut their files after 4,716, 4,615 and 4,615 of the
12,800 ADC beats and took 157 s of processor time together, against 393 s
for the three long tests, in the test runner of ``make test`` with one test
at a time.

Use-case targets
----------------

The targets are those of the requirements. Each use case has a run of
``make perf`` at P = 128 (see Performance runs), and some also have a test
of ``make test`` at P = 16.

.. list-table::
   :header-rows: 1

   * - Use case
     - Target
     - Where it is measured
   * - 1, DP-16QAM at full rate
     - 2M symbols with no overflow, output symbols equal to input samples / 2
       after slips, SNR at BER 2×10\ :sup:`-2` within 1.0 dB of Gray 16QAM
       and 0.3 dB of the model
     - ``make perf``, run ``uc1``. ``make test``, ``top_16qam_fixed_cd``
       checks the model bound at 20 dB and ``top_16qam_threshold`` at
       13.46 dB, both at P = 16
   * - 2, DP-QPSK, with and without differential decoding
     - Same channel and bounds as use case 1
     - ``make perf``, run ``uc2``
   * - 3, cold acquisition
     - At beat 20,000 from reset, frame lock reported and a BER of at most
       2×10\ :sup:`-2` over the last four superframes before that beat, at
       use case 1's SNR bound, with random CD, SOP and offset, and again
       after two losses of signal with a return at a different CD
     - ``make perf``, run ``uc3``. ``top_los`` covers the loss and return
       with the same fixed dispersion at P = 16
   * - 4, polarization transients
     - 100 krad/s SOP rotation adds at most 0.5 dB with no loss of lock, no
       singular convergence over 50 seeded SOPs
     - ``make perf``, run ``uc4``. ``make test``, ``top_16qam_sop_rotation``
       runs 100 krad/s at P = 16, where the Jones angle turns by 0.18 rad over
       the file and by one eighth of its turn per beat at P = 128, and
       ``top_16qam_sop_fast`` runs 800 krad/s, the turn per beat of use case 4
   * - 5, clock offset ±100 ppm
     - Slips with no lost or repeated symbol at the LLR port
     - ``make perf``, run ``uc5``. ``make test``, ``top_qpsk_ppm_plus`` and
       ``top_qpsk_ppm_minus`` at P = 16 and 87 % duty: no lost or repeated
       symbol, 16 and 15 slips
   * - 6, cycle slips from phase-noise bursts
     - Every real slip counted and corrected with at most 128 corrupted
       symbols, and no slip counted where none happened, by the slip truth
     - ``make perf``, run ``uc6``. ``make test``, ``top_qpsk_cycle_slip`` (P = 16, phase jumps rather
       than noise bursts): at most 32 corrupted symbols per slip, every slip
       counted. ``fsync_burst``, ``fsync_burst_p32`` and ``fsync_burst_p128``
       (the frame synchronizer alone, excursions over one to four pilots at
       the QPSK threshold SNR, flags placed by the test): at most 19, 41 and
       30 corrupted symbols per slip, and 82, 80 and 82 slips counted against
       82 injected (``fsync_burst_count`` requires the count at P = 16).
       Spurious flags at the rates carrier recovery raises in noise give no
       false slip at P = 16 and 32 and one false excursion at P = 128
       (``fsync_false_slip_flags`` at each size, a known issue at P = 128).
       ``top_16qam_slip_bursts`` (P = 16) puts the bursts of ``uc6`` through
       the chain. ``uc6`` puts noise bursts through carrier recovery.
       ``fsync_slip_before_word``, ``fsync_slip_before_word_p32`` and
       ``fsync_slip_before_word_p128`` place quarter-turn slips on both
       outputs at the same symbol, 144 to 1,536 symbols before a training
       word, with and without flags: 12 of 12 counted at each size
   * - 7, monitoring and capture
     - SNR within 0.3 dB and CD within ±100 ps/nm of the emulator, captures
       complete under AXI4 backpressure with the LLR output unchanged
     - ``make perf``, run ``uc7``. ``make test``, ``top_mon_snr`` for the
       SNR and ``top_capture_backpressure`` for the capture half at P = 16

Performance runs
~~~~~~~~~~~~~~~~

``make perf`` measures the use cases at P = 128 as named runs (``uc1`` to
``uc7``), each with the pass criterion of its use case. ``make perf RUNS="uc1
uc3"`` runs some of them, and ``PERF_OPTIONS="--jobs N"`` sets how many
simulations run at once (3 by default). Each run prints its progress and
figures and ends with PASS or FAIL. It writes ``result.json`` into its folder
under ``build/perf``, and ``build/perf/perf_results.json`` collects the runs
with the RTL commit they ran on. A run whose simulation does not finish, or
whose check cannot find a note, a superframe or a register value that it
needs, fails. ``--quick`` shortens every file and cuts the seed counts, so
that you can try the runs in a few minutes. A quick run fails its counts and
does not measure a use case. Below P = 128 a quick run also takes the
100 ps/nm of the P = 16 top-level tests (a CD within ±100 ps/nm for
``uc3``), because at P = 16 the chain was seen not to lock within the
windows at 2,400 ps/nm and not within 20,000 beats at -655 to 1,435 ps/nm
with the CD scan, and ``uc3`` keeps its bound of 20,000 beats there.
``--limit N`` runs only the first N seeds of ``uc3`` and SOPs of ``uc4``,
which then fail their counts.
``--shards`` simulates only the named parts of the runs (such as
``uc1_plus`` or ``seed_33``) and checks each run with the other parts'
earlier results. ``--merge`` plays the named parts of a run in one
simulation, ``--generate-only`` writes their sample files without
simulating, and ``--reuse-files`` keeps the files that an earlier call wrote
for exactly the same case. On a loaded machine a new simulation was seen to
run several times slower for its first 10 to 30 minutes, so a few long
simulations finish sooner than many short ones.

The runs use the top-level testbench ``dv/top/top_perf``, which plays a list
of cases in one simulation, each from its own sample file. A case starts from
a hard reset, sets the mode, the front-end gain and either the fixed
dispersion or the CD scan, and restarts acquisition. A return-of-signal case
follows the case before it with no reset. The testbench reads ``STATUS``
every 64 cycles and notes every step that the sequencer enters with the ADC
beats played so far. At frame lock it notes ``STEP_BEATS_*``, ``ACQ_BEATS``,
``SEQ_CD`` and the slip counters. After lock it reads ``FSYNC_SLIP_COUNT``
at every poll and notes each change with its cycle. It reads ``MON_SNR`` and
``MON_INPUT_SNR`` once per superframe
and notes every loss of lock. A case ends a set number of superframes after
lock, at a judged beat, or at the end of its file. At a judged beat the
testbench stops the player after exactly that many ADC beats from reset or
from the return of signal, then reads ``STATUS`` and ``STEP_BEATS_*``.
``uc1``, ``uc4`` (its two sweeps), ``uc6`` and ``uc7`` (its two monitor
parts) log carrier recovery's output for the slip truth. The capture run uses
``top_capture_backpressure`` with the use-case channel.

The BER runs lock at a high SNR and then step the noise down at superframe
boundaries through four or five levels. The first two superframes of each
level are not counted, and the floating-point model runs on the same sample
file. The SNR at BER 2×10\ :sup:`-2` is interpolated in log BER between the
two levels that bracket it. For differential decoding the closed form is
2p(1 − p), where p is the Gray QPSK bit error rate, because a quadrant error
on either of the two symbols of a differential pair corrupts the decoded
quadrant and a quarter-turn error flips one Gray bit. It needs 7.32 dB where
Gray QPSK needs 6.25 dB and Gray 16QAM 12.71 dB.

Every run uses the requirements' channel of use case 1 (50 ps DGD, 1.5 dB
PDL, random SOP, 500 kHz combined linewidth, AWGN) unless the table says
otherwise. The emulator works at 64 GBd and 128 GS/s, the reset value of
``CDC_SAMPLE_RATE``, and full rate means an ADC beat in every cycle. The
product's 73.6 GBd (P × 575 MHz) would give the same dispersion a longer
impulse response in samples, which these runs do not cover. A superframe is
64 beats at P = 128 and holds 8,001 data symbols per polarization.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
     - Pass criterion
     - Statistics
   * - ``uc1``
     - DP-16QAM at full rate, +2,400 ps/nm with +2.5 GHz and -2,400 ps/nm
       with -2.5 GHz, each 281 superframes (2,301,952 symbols): 96 at 20 dB,
       then 37 at each of 12.46, 12.96, 13.46, 13.96 and 14.46 dB
     - Frame lock, no overflow and no loss of lock, LLR symbols equal to the
       superframes they carry, SNR at BER 2×10\ :sup:`-2` within 1.0 dB of
       Gray 16QAM and within 0.3 dB of the model
     - 2,240,280 bits per level and sign (35 superframes)
   * - ``uc2``
     - DP-QPSK at full rate, plain at +2,400 ps/nm and +2.5 GHz, differential
       at -2,400 ps/nm and -2.5 GHz, each 176 superframes: 96 at 12 dB, then
       16 at each of five levels from 0.25 dB below to 1.75 dB above the
       closed form
     - As use case 1, against Gray QPSK or 2p(1 − p)
     - 448,056 bits per level (14 superframes)
   * - ``uc3``
     - DP-16QAM with the CD scan, ten seeds of random CD (±2,400 ps/nm),
       offset (±2.5 GHz) and SOP at 13.71 dB (the closed form plus 1.0 dB,
       use case 1's bound). For two seeds the signal is then lost for 64
       beats and returns with a new CD, offset and SOP. Each acquisition is
       judged at ADC beat 20,000 from reset or from the return seen by the
       testbench, and the simulation stops there
     - Frame lock reported at beat 20,000, and BER at most
       2×10\ :sup:`-2` over the last four superframes that left the LLR port
       after lock and before that beat. Reported per seed: the beats of
       each acquisition step (``STEP_BEATS_*`` at lock and at beat 20,000,
       and the beat at which the sequencer entered each step), the lock
       beat, the scanned CD error (``SEQ_CD`` against the emulator) and the
       BER
     - 256,032 bits per acquisition
   * - ``uc4``
     - DP-16QAM at +2,400 ps/nm and +2.5 GHz, with and without 100 krad/s
       rotation, each 96 superframes at 20 dB, then 16 at each of 12.96,
       13.46, 13.96 and 14.46 dB. Then 50 seeded SOPs at 20 dB from reset,
       with the dispersion fixed
     - Rotation penalty at BER 2×10\ :sup:`-2` at most 0.5 dB, no loss of
       lock. Every SOP locks within 8,192 beats, and its two outputs carry
       different polarizations, each at a BER below 0.05, with
       ``FSYNC_STATUS.singularity`` clear
     - 896,112 bits per level, and every superframe that leaves the LLR
       port after lock for each SOP (the case stops three superframes after
       lock)
   * - ``uc5``
     - DP-16QAM at 22 dB and +2,400 ps/nm, +100 and -100 ppm, 87 % beat duty,
       100 superframes
     - Consecutive superframes, LLR symbols equal to the superframes they
       carry, no window of 32 data symbols that agrees better with the
       transmitted stream shifted by one or two symbols than in place, timing
       slips after lock within 10 % (plus 2) of the drift, no overflow
     - Every data symbol after lock
   * - ``uc6``
     - DP-16QAM at 22 dB and +2,400 ps/nm with six carrier phase-noise bursts
       of 16 symbols (a random walk of 0.3 rad RMS per sample, tied to a net
       change of +1, -1, +2, +1, 0 and -1 quarter turns), one in a training
       word
     - By the slip truth, every real slip counted and corrected with at
       most 128 corrupted data symbols, no slip counted where none happened,
       and at most four corrupted symbols per superframe outside the bursts.
       Reported per burst: the real slips, the counted slips, the
       between-pilot excursions and the corrupted symbols per slip
     - Every slip after lock on both outputs, 2,048 symbols after each
   * - ``uc7``
     - DP-16QAM with the CD scan at a random CD and offset of each sign, lock
       at 18 dB, then 10 superframes at each of 14, 17 and 20 dB. Capture run:
       five captures of 8 beats under 60 % AXI4 stalls after lock, beside an
       identical chain without capture, 256 superframes at 20 dB
     - ``SEQ_CD`` within 100 ps/nm of the emulator's CD, the median
       ``MON_INPUT_SNR`` of each level within 0.3 dB of its Es/N0, every
       capture complete and the LLR output identical line for line. The
       median ``MON_SNR`` less 2.55 dB (the 16QAM pilots' gain over the
       average symbol power, *Monitor*, section SNR) is reported
     - One reading per superframe, eight per level for ``MON_SNR``. The
       input SNR is placed by the ADC beat at which it is read, which runs
       three superframes ahead of the LLR port at P = 128, and counts where
       the last two windows of four superframes lie in the level

With the dispersion fixed, a run waits up to 6,144 beats for frame lock
(8,192 for a seeded SOP of ``uc4``), and the noise steps and bursts begin
after that window, because at P = 128 the centring step alone takes up to
about 3,100 beats (*Dispersion compensation*, Centre search). The
requirements' acquisition bound of 20,000 beats applies to ``uc3``.

A burst of 16 symbols is far shorter than the carrier recovery can follow, so
each burst is expected to leave its net quarter turns as a slip, but ``uc6``
is judged by the slip truth below and does not rely on it. The latency at
full rate comes from ``uc1`` and at 87 % duty from ``uc5``.

Carrier slip truth
~~~~~~~~~~~~~~~~~~

Slips are judged against carrier recovery's own output, not against the
turns that the emulator injects. ``dv/perf/slip_truth.py`` reads
``carrier.txt`` and aligns each output of chd_cpr with the transmitted stream
of its polarization by correlation over 4,096 symbols after lock. It then
follows the alignment in windows of 1,024 symbols and takes a shift of one or
two symbols where the shift raises the summed sub-block correlation by half.
The phase of chd_cpr is constant over an 8-symbol sub-block, so each
sub-block gets the quadrant offset of the correlation of its symbols with the
transmitted ones.

The offsets are read at every pilot and at symbol 63 of the training word,
which stands for slot 0. The frame synchronizer takes its offset at lock from
a training word and decides from slot 0 of the first superframe that leaves
the LLR port after lock. The reference points therefore start at symbol 63
of the superframe before that one, and the alignment found at lock is carried
two superframes back to cover it. A real slip is a change of offset between
consecutive reference points. A quarter turn counts one slip and a half turn
two, and a slip and a return across a pilot are two slips. An excursion that starts and ends between two
pilots is invisible to the pilots and corrupts at most 63 symbols. It is not
counted, and the check reports how many occurred.

Each rise of ``FSYNC_SLIP_COUNT`` noted by the testbench is paired with a
real slip that left chd_cpr at most 1,024 symbols plus 64 beats, 400 cycles
and one poll before it (536 cycles at P = 128, 592 at P = 16). The pairing
covers as many rises as it can and, among those pairings, takes the least
total delay from slip to rise, because chd_fsync decides a slip a fixed
number of slots after it. A rise is therefore not charged to an older slip
that is still inside the window. Slips that left chd_cpr in the same cycle
cannot be told apart by the count. A rise with no real slip is an invented
slip, and a real slip with no rise is a missed one. A slip in the last 512 symbols of the log is not called missed, because
the frame synchronizer cannot decide it before the input ends. Every
corrupted data symbol at the LLR port is given to the last slip or excursion
of its polarization that began, at the reference point before the change,
within 2,048 symbols before it.

``uc6`` and the slip-burst tests fail on a missed slip, an invented slip or a
slip with more than 128 corrupted data symbols. ``uc1`` and ``uc4`` report
the real and counted slips of their sweeps after lock, and an excess of the
count over the real slips is reported as such, not as a failure of their
own criteria. ``uc7`` reports the same figures for its monitor parts. At the
low SNR of the sweeps the corrupted symbols given to a slip include the noise
errors of its window, so they are not compared with 128 there.

The files of ``make perf`` hold about 814,000 beats, but a case of ``uc3``
stops at its judged beat and a seeded SOP three superframes after lock, so
most of the simulated beats are in ``uc3`` and the 50 SOPs of ``uc4``. The
wall times of the runs are in Results, and an SOP group of ten SOPs runs as
one simulation. The simulator can start a run afresh, which the testbench allows for by
rewriting its notes at the start of every case. The runner starts a
simulation once more if the system kills it, which a full memory does. In
the runs of Results a P = 128 simulation of ``top_perf`` peaked at 3.8 to
4.4 GB of resident memory, and the capture run, which holds two chains, at
7.3 GB (sampled every 15 s). Allow for that when you choose ``--jobs``.

Results
^^^^^^^

Every use case was run at P = 128 on RTL commit dc6f750 with the runner and
testbench of tree commit 5cf4be3. RTL commit c0ef037 adds the equalizer's
row test to dc6f750 (*Adaptive equalizer*, Singularity). ``uc3`` was run
again on it (``--reuse-files``, three simulations at a time on three cores),
and every link gave the same lock beat, step lengths, scanned CD and BER as
on dc6f750, seed 40 failing at 2.22×10\ :sup:`-2` again. The other six use
cases were not run on c0ef037, so their figures below are of dc6f750. No
use case was run on RTL commit 7284ac1, which groups the logic of chd_cdc, chd_cpr and chd_mimo into the blocks of their layouts. The figures
below come from ``perf_results.json``, the ``result.json`` of each run and
the console log of each ``make perf`` call. Each use case had calls of its
own on four cores (``taskset -c 4-7``), beside other work on the machine.
The first call wrote the sample files with ``--generate-only``, and the
second simulated and checked them with ``--reuse-files``, two simulations at
a time (``--jobs 2``). ``uc7`` was simulated in two calls with ``--shards``.
The first simulated ``monitor_plus`` and ``monitor_minus`` and failed
``uc7`` as not complete, because its capture part had not run. The second
simulated the capture part alone (``--jobs 1``) and gave the verdict of
``uc7`` with the results of the monitor parts. No simulation was stopped or
started again.

.. list-table:: Use cases at P = 128 on RTL commit dc6f750
   :header-rows: 1

   * - Run
     - Figure at P = 128
     - Requirement
     - Verdict
     - Statistics
   * - ``uc1``
     - SNR at BER 2×10\ :sup:`-2` 13.63 dB in both sweeps, 0.92 dB above
       Gray 16QAM (12.71 dB) and 0.08 and 0.09 dB above the model (13.55 dB
       in ``uc1_plus``, 13.54 dB in ``uc1_minus``). 2,301,952 symbols in
       each sweep with no overflow and no loss of lock. In each sweep the
       223 superframes matched hold 1,826,816 symbols, exactly as many as
       the LLR port delivered
     - Within 1.0 dB of Gray 16QAM and 0.3 dB of the model
     - PASS
     - 2,240,280 bits per level and sweep for the design and the model
       (2,176,272 for the design at 14.46 dB in ``uc1_plus``, whose file
       ends inside the last superframe)
   * - ``uc2``
     - Plain 6.57 dB, 0.32 dB above Gray QPSK (6.25 dB), and the model
       6.57 dB. Differential 7.69 dB, 0.37 dB above 2p(1 − p) (7.32 dB),
       and the model 7.69 dB. No overflow or loss of lock, and the 119 and
       117 superframes matched hold as many symbols as the LLR port
       delivered
     - As ``uc1``
     - PASS
     - 448,056 bits per level and sweep
   * - ``uc3``
     - All 12 acquisitions report frame lock at beat 20,000, after 9,475 to
       11,586 beats, with no loss of lock and ``SEQ_CD`` 6 to 61 ps/nm from
       the emulator's CD. The BER over the last four superframes before beat
       20,000 is 1.789×10\ :sup:`-2` to 1.971×10\ :sup:`-2` on eleven of
       them and 2.220×10\ :sup:`-2` on seed 40 (-1,939 ps/nm, +0.89 GHz)
     - Lock and BER at most 2×10\ :sup:`-2` at beat 20,000, ten seeds cold
       and two after the return of signal
     - FAIL (BER of seed 40)
     - 256,032 bits per acquisition
   * - ``uc4``
     - The still sweep crosses 2×10\ :sup:`-2` at 13.59 dB and the rotating
       one at 13.62 dB, a penalty of 0.04 dB, with no loss of lock. All 50
       seeded SOPs lock after 3,658 to 5,244 beats with their outputs on
       different polarizations, each at a BER of at most
       1.9×10\ :sup:`-4` (``sop_45``), and ``FSYNC_STATUS.singularity``
       clear
     - Rotation penalty at most 0.5 dB with no loss of lock, no singular
       convergence over 50 SOPs
     - PASS
     - 896,112 bits per level and sweep, and the four to six superframes
       that left the LLR port after lock for each SOP
   * - ``uc5``
     - +100 ppm: lock after 4,214 beats, 56 timing slips after lock against
       55.94 from the drift, 35 superframes in sequence with at most 1 bit
       error each. -100 ppm: lock after 4,029 beats, 61 slips against
       60.70, 38 superframes in sequence with at most 13 bit errors each. No
       window of symbols shifted against the transmitted stream, no
       overflow, LLR symbols equal to the superframes they carry
     - No lost or repeated symbol
     - PASS
     - Every data symbol of the superframes after lock, both outputs
   * - ``uc6``
     - By the slip truth 7 real slips after lock, all counted by
       ``FSYNC_SLIP_COUNT``, with none invented. At most 69 corrupted
       symbols per slip, 1 excursion between pilots, and 102 corrupted
       symbols away from the bursts
     - Every real slip counted and corrected with at most 128 corrupted
       symbols, no slip invented
     - PASS
     - 2,048 symbols after each slip on both outputs
   * - ``uc7``
     - ``MON_INPUT_SNR`` within 0.10 dB of the emulator at every level of
       both monitor parts. ``SEQ_CD`` 1,460 ps/nm for 1,398 (seed 71) and
       -2,020 for -2,073 (seed 72). The Es/N0 taken from ``MON_SNR`` is
       13.42, 16.04 and 18.70 dB (seed 71) and 12.97, 15.63 and 18.26 dB
       (seed 72) at 14, 17 and 20 dB. Five captures complete under AXI4
       backpressure, and the 12,727 LLR beats of the chains with and
       without capture are identical (197 superframes matched)
     - SNR within 0.3 dB, CD within 100 ps/nm, captures complete with the
       LLR output unchanged
     - PASS
     - Median of the readings of each level, one per superframe

The figures of each sweep of ``uc1`` and ``uc2`` are below, with the frame
lock counted in ADC beats from reset.

.. list-table:: Sweeps of ``uc1`` and ``uc2``
   :header-rows: 1

   * - Sweep
     - Design (dB)
     - Model (dB)
     - Closed form (dB)
     - Frame lock (beats)
   * - ``uc1_plus`` (+2,400 ps/nm, +2.5 GHz)
     - 13.63
     - 13.55
     - 12.71
     - 3,784
   * - ``uc1_minus`` (-2,400 ps/nm, -2.5 GHz)
     - 13.63
     - 13.54
     - 12.71
     - 3,797
   * - ``uc2_plain``
     - 6.57
     - 6.57
     - 6.25
     - 3,750
   * - ``uc2_differential``
     - 7.69
     - 7.69
     - 7.32 (2p(1 − p))
     - 3,847

Each acquisition of ``uc3`` is below. The step columns are ``STEP_BEATS_*``
read at lock. The results hold no count of the centring step, so its column
gives the beats between the polls of ``STATUS`` that saw it begin and end,
to within one poll (64 beats). The lock beat counts from reset or from the
return of signal, and the CD error is ``SEQ_CD`` less the emulator's CD.
Every acquisition was still locked at beat 20,000, and the BER is over the
last four superframes before it. The FOE step took 359 beats on six
acquisitions and 615 on the other six, one shortest coarse window
(2\ :sup:`8` beats) longer. The log does not record the length of the
window that each estimate used.

.. list-table:: Acquisitions of ``uc3`` at 13.71 dB
   :header-rows: 1

   * - Case
     - CD (ps/nm)
     - Offset (GHz)
     - Centring
     - CD scan
     - Clock
     - CMA
     - FOE
     - Frame
     - Lock (beats)
     - ``SEQ_CD`` (error)
     - BER (×10\ :sup:`-2`)
   * - ``seed_31_cold``
     - -655
     - +1.93
     - 1,462
     - 6,004
     - 1,314
     - 563
     - 359
     - 147
     - 9,983
     - -640 (+15)
     - 1.937
   * - ``seed_31_return``
     - 1,435
     - -2.05
     - 1,514
     - 6,004
     - 1,261
     - 1,137
     - 615
     - 126
     - 10,640
     - 1,420 (-15)
     - 1.875
   * - ``seed_32_cold``
     - 910
     - -0.24
     - 1,174
     - 6,004
     - 1,297
     - 366
     - 359
     - 128
     - 9,475
     - 920 (+10)
     - 1.840
   * - ``seed_32_return``
     - -518
     - +0.99
     - 1,307
     - 6,004
     - 1,609
     - 498
     - 359
     - 110
     - 9,855
     - -480 (+38)
     - 1.858
   * - ``seed_33_cold``
     - -801
     - +2.30
     - 2,072
     - 6,004
     - 1,322
     - 692
     - 615
     - 117
     - 10,946
     - -740 (+61)
     - 1.971
   * - ``seed_34_cold``
     - -468
     - -1.67
     - 1,935
     - 6,004
     - 1,303
     - 1,423
     - 615
     - 116
     - 11,586
     - -440 (+28)
     - 1.865
   * - ``seed_35_cold``
     - 374
     - +0.25
     - 1,720
     - 6,004
     - 1,267
     - 400
     - 359
     - 113
     - 9,961
     - 380 (+6)
     - 1.789
   * - ``seed_36_cold``
     - 726
     - +2.06
     - 1,447
     - 6,004
     - 1,585
     - 431
     - 359
     - 109
     - 10,098
     - 720 (-6)
     - 1.843
   * - ``seed_37_cold``
     - 2,052
     - -2.38
     - 1,527
     - 6,004
     - 1,260
     - 659
     - 615
     - 141
     - 10,312
     - 2,060 (+8)
     - 1.956
   * - ``seed_38_cold``
     - 2,143
     - +1.94
     - 1,377
     - 6,004
     - 1,334
     - 420
     - 359
     - 161
     - 9,829
     - 2,160 (+17)
     - 1.916
   * - ``seed_39_cold``
     - -925
     - +0.50
     - 2,284
     - 6,004
     - 1,516
     - 799
     - 615
     - 147
     - 11,503
     - -880 (+45)
     - 1.881
   * - ``seed_40_cold``
     - -1,939
     - +0.89
     - 1,252
     - 6,004
     - 1,323
     - 691
     - 615
     - 143
     - 10,180
     - -1,880 (+59)
     - 2.220

The six bursts of ``uc6`` are below, with the real slips that the slip truth
gives each burst and the corrupted data symbols of each output in the
2,048 symbols from the burst's start.

.. list-table:: Bursts of ``uc6``, seed 61
   :header-rows: 1

   * - Burst (superframe, symbol, net turn)
     - Real slips
     - Counted
     - Corrupted symbols per slip
     - Corrupted symbols in the window (X, Y)
   * - 96, 3,000, +1
     - 0
     - 0
     - none
     - 31, 23
   * - 98, 20, -1 (in the training word)
     - 1
     - 1
     - 2
     - 2, 0
   * - 100, 4,128, +2
     - 2
     - 2
     - 69, 13
     - 44, 40
   * - 102, 6,001, +1
     - 2
     - 2
     - 48, 37
     - 27, 30
   * - 104, 1,000, 0
     - 0
     - 0
     - none
     - 30, 22
   * - 106, 7,000, -1
     - 2
     - 2
     - 37, 52
     - 39, 20

The burst at superframe 96 left no slip at carrier recovery's output, and
the burst of +2 quarter turns left -1 on output X and +1 on output Y. The
burst at superframe 102 left a quarter turn on both outputs.
``FSYNC_SLIP_COUNT`` rose from 0 at lock to 7, 18 to 93 cycles after each
slip left chd_cpr. The excursion between pilots is on output Y after symbol
4,096 of superframe 100, four sub-blocks long.

The monitor readings of ``uc7`` per level are below. The Es/N0 is
``MON_SNR`` less 2.55 dB.

.. list-table:: Monitor parts of ``uc7``, median per level (dB)
   :header-rows: 1

   * - Part
     - Emulator Es/N0
     - ``MON_INPUT_SNR``
     - ``MON_SNR``
     - Es/N0 from ``MON_SNR``
   * - ``monitor_plus`` (seed 71)
     - 14.0
     - 13.96
     - 15.98
     - 13.42
   * -
     - 17.0
     - 16.91
     - 18.59
     - 16.04
   * -
     - 20.0
     - 19.98
     - 21.25
     - 18.70
   * - ``monitor_minus`` (seed 72)
     - 14.0
     - 14.10
     - 15.52
     - 12.97
   * -
     - 17.0
     - 16.97
     - 18.18
     - 15.63
   * -
     - 20.0
     - 20.03
     - 20.81
     - 18.26

In the capture part, capture 0 holds ADC beats 3,878 to 3,885 with XI in
the low bits.

The slip truth of every part that logs carrier recovery's output is below.
Only ``uc6`` is judged on it (see Carrier slip truth). At the low SNR of the
sweeps of ``uc1`` and ``uc4`` and at 14 dB in ``uc7`` the corrupted symbols
given to a slip include the noise errors of its window.

.. list-table:: Slip truth after lock
   :header-rows: 1

   * - Part
     - Real slips
     - Counted
     - Invented
     - Missed
     - Excursions between pilots
     - Corrupted symbols per slip
   * - ``uc1_plus``
     - 64
     - 62
     - 0
     - 2
     - 29
     - 5 to 406
   * - ``uc1_minus``
     - 91
     - 87
     - 4
     - 8
     - 26
     - 3 to 376
   * - ``uc4_still``
     - 19
     - 17
     - 0
     - 2
     - 6
     - 31 to 296
   * - ``uc4_rotation``
     - 23
     - 23
     - 0
     - 0
     - 5
     - 76 to 251
   * - ``uc6``, ``bursts``
     - 7
     - 7
     - 0
     - 0
     - 1
     - 2 to 69
   * - ``uc7``, ``monitor_plus``
     - 1
     - 1
     - 0
     - 0
     - 2
     - 140
   * - ``uc7``, ``monitor_minus``
     - 1
     - 1
     - 0
     - 0
     - 0
     - 130

The slips that were not counted are these:

* ``uc1_plus``: a quarter turn forward and back on output X at symbols
  2,624 and 2,688 of superframe 250, an excursion over one pilot.
* ``uc1_minus``: on output Y, single quarter turns at symbol 8,128 of
  superframe 111, 448 of superframe 114 and 6,656 of superframe 149, and
  excursions over one pilot at symbols 256 and 320 of superframe 141 and
  2,048 and 2,112 of superframe 279. On output X, a quarter turn at symbol
  7,104 of superframe 150.
* ``uc4_still``: a quarter turn on output X at symbol 1,216 and one on
  output Y at symbol 6,400 of superframe 99.

The four invented counts of ``uc1_minus`` rose in pairs at cycles 7,095
and 16,959. The single slip of each ``uc7`` part falls in the 14 dB level,
on output Y at symbol 2,176 of superframe 250 for seed 71 and on output X
at symbol 5,504 of superframe 254 for seed 72, and corrupts more than the
128 symbols that ``uc6`` allows. ``carrier.txt`` does not hold carrier
recovery's marginal flags, so whether chd_fsync should count an excursion
over one pilot is not settled (*Frame synchronizer*, Error rates). The
criteria of ``uc1``, ``uc4`` and ``uc7`` do not cover these counts.

The latency from an ADC beat to the LLR beat that holds the last symbol of
that beat was measured on every matched superframe and judged as in
Latency. Every beat met its bound, and less its look-ahead span the latency
was at most 156 cycles.

.. list-table:: Latency at P = 128 on RTL commit dc6f750
   :header-rows: 1

   * - Beat rate
     - Run
     - Latency in cycles
     - Bound in cycles
   * - Full rate
     - ``uc1`` (``uc1_plus``, ``uc1_minus``)
     - 166 and 167, the same on every beat
     - 213
   * - Full rate
     - ``uc2`` (both sweeps)
     - 167
     - 213
   * - 87 % duty
     - ``uc5`` (``ppm_plus``, ``ppm_minus``)
     - 167 to 168 and 170 to 171
     - 215 and 214

The wall times of the simulated parts are below. The sample files were
written in calls of their own, so the times do not include them.

.. list-table:: Wall times on RTL commit dc6f750
   :header-rows: 1

   * - Part
     - Beats in the sample files
     - Wall time
   * - ``uc1_plus``, ``uc1_minus``
     - 17,984 each
     - 365 s and 373 s
   * - ``uc2_plain``, ``uc2_differential``
     - 11,264 each
     - 274 s and 263 s
   * - ``seed_31`` and ``seed_32`` of ``uc3`` (cold and return)
     - 41,280 each
     - 402 s and 387 s
   * - ``seed_33`` to ``seed_40`` of ``uc3``
     - 20,096 each
     - 316 s, 314 s, 270 s, 288 s, 264 s, 265 s, 239 s and 243 s
   * - ``uc4_still``, ``uc4_rotation``
     - 10,240 each
     - 244 s and 265 s
   * - ``sop_group_0`` to ``sop_group_4`` of ``uc4``
     - 84,480 each (ten SOPs)
     - 550 s, 514 s, 541 s, 568 s and 447 s
   * - ``ppm_plus``, ``ppm_minus`` of ``uc5``
     - 6,399 and 6,400
     - 216 s and 212 s
   * - ``bursts`` of ``uc6``
     - 7,040
     - 161 s
   * - ``monitor_plus``, ``monitor_minus`` of ``uc7``
     - 17,920 each
     - 329 s each
   * - ``capture`` of ``uc7``, two chains
     - 16,384
     - 448 s

Each run's folder under ``build/perf`` keeps its ``result.json``, which has
every figure above with the RTL and tree commit of each simulated part.

Results on earlier RTL
^^^^^^^^^^^^^^^^^^^^^^

The runs below are of RTL older than dc6f750, and their figures are not
those of Results.

``uc1`` was simulated again on RTL commit a6df33e, with RDE on by default,
the equalizer's carry-save arithmetic, the sliding slip trellis and the delay
lines in RAM, beside the CI's tests at a load of 10 to 28 on 8 cores (473 s
and 487 s of simulation for the two sweeps). It passed: 13.63 dB at
2×10\ :sup:`-2` in both sweeps against 13.55 and 13.54 dB for the model and
12.71 dB for the closed form, with no overflow and the symbols conserved.
Against the slip truth ``uc1_plus`` had 70 real slips after lock, 68
counted, and ``uc1_minus`` 83 real, 81 of them counted and 4 counts with no
slip behind them. No other use case ran on that RTL.

The runs of ``uc1``, ``uc3``, ``uc4``, ``uc6`` and ``uc7`` below were
simulated at P = 128 on RTL commit 86455a7 with a runner whose lock windows
with the dispersion fixed and whose capture file were longer than those of
the runs before it. A first call with the earlier windows took ``uc6`` to
the end of its file without a lock, because with the dispersion fixed frame
lock came after 3,400 to 5,800 beats on that RTL, and the capture run
of ``uc7`` started its fifth capture after the end of its file. ``uc2`` and ``uc5`` were
not rerun and keep their results from RTL commit ba3f98d. Each verdict comes
from ``make perf RUNS=... PERF_OPTIONS=--check-only`` over the folders that
the simulations left, or from the call that simulated the run's last part
(``uc1_minus`` and the last SOP group). The team's lint, coverage, layout
and other P = 128 simulations ran beside these at a load of 9 to 57 on 8
cores, so a simulation ran at 50 to 6,000 ADC beats a minute.

.. list-table:: Use cases at P = 128 on RTL commits 86455a7 and ba3f98d
   :header-rows: 1

   * - Run
     - Figure at P = 128
     - Requirement
     - Verdict
     - RTL
     - Statistics
   * - ``uc1``
     - SNR at BER 2×10\ :sup:`-2` 13.63 dB in both sweeps, 0.92 dB above
       Gray 16QAM (12.71 dB) and 0.03 dB above the model (13.60 dB in
       ``uc1_plus`` and 13.61 dB in ``uc1_minus``). 2,301,952
       symbols in each sweep with no overflow and no loss of lock. The 224
       and 223 superframes matched are consecutive and have as many LLR
       symbols as they carry. Frame lock after 3,714 and 3,797 beats
     - Within 1.0 dB of Gray 16QAM and 0.3 dB of the model
     - PASS
     - 86455a7
     - 2,240,280 bits per level and sweep for the design and the model
       (2,176,272 for the design at 14.46 dB in ``uc1_plus``, whose file ends
       inside the last superframe)
   * - ``uc2``
     - Plain 6.61 dB, 0.36 dB above Gray QPSK (6.25 dB) and 0.01 dB above
       the model (6.60 dB). Differential 7.69 dB, 0.37 dB above 2p(1 − p)
       (7.32 dB) and 0.01 dB above the model (7.68 dB). No overflow or loss
       of lock, and 98 consecutive superframes in each sweep
     - As ``uc1``
     - PASS
     - ba3f98d
     - 448,056 bits per level and sweep (416,052 for the design at 8.0 dB,
       plain)
   * - ``uc3``
     - Seeds 36 to 40 lock after 13,610 to 15,391 ADC beats, 9,796 of them
       in the CD scan, with ``SEQ_CD`` within 35 ps/nm of the emulator's
       CD. The BER over the superframes after lock is 1.9×10\ :sup:`-2` for
       seed 38 and 2.2×10\ :sup:`-2` to 3.5×10\ :sup:`-2` for the other
       four. Seeds 31 to 35 and both returns of signal were not simulated
     - Lock and BER at most 2×10\ :sup:`-2` within 20,000 beats, cold and
       after the return of signal, ten seeds
     - FAIL, did not finish
     - 86455a7
     - 448,056 bits per acquisition (the seven superframes after lock, eight
       for seed 37), five acquisitions
   * - ``uc4``
     - The still sweep crosses 2×10\ :sup:`-2` at 13.60 dB and the rotating
       one at 13.62 dB, a penalty of 0.02 dB, with no loss of lock (frame
       lock after 4,509 and 3,891 beats, ``FSYNC_SLIP_COUNT`` 19 and 22
       after lock). All 50 seeded SOPs (seeds 101 to 150)
       lock after 3,448 to 5,730 beats with their outputs on different
       polarizations, each at a BER of at most 9.4×10\ :sup:`-4`, and
       ``FSYNC_STATUS.singularity`` clear
     - Rotation penalty at most 0.5 dB with no loss of lock, no singular
       convergence over 50 SOPs
     - PASS
     - 86455a7
     - 896,112 bits per level and sweep, and the three superframes after
       lock of each SOP
   * - ``uc5``
     - +100 ppm: 101 timing slips after lock against 101.1 from the drift,
       62 consecutive superframes. -100 ppm: 96 slips against 96.0, 59
       consecutive superframes. No window of symbols shifted against the
       transmitted stream, no overflow, LLR symbols equal to the superframes
       they carry
     - No lost or repeated symbol
     - PASS
     - ba3f98d
     - Every data symbol of the 121 superframes after lock, both outputs
   * - ``uc6``
     - Frame lock after 4,955 beats. At most 44 corrupted symbols per burst
       and output, and 103 corrupted symbols away from the bursts.
       ``FSYNC_SLIP_COUNT`` rose by 7, where the bursts hold 12 quarter
       turns over both outputs
     - At most 128 corrupted symbols per slip, every slip counted
     - FAIL (count)
     - 86455a7
     - 2,048 symbols after each of the six bursts on both outputs
   * - ``uc7``
     - ``monitor_minus`` (seed 72, -2,073 ps/nm, -2.40 GHz): ``SEQ_CD``
       -2,040 ps/nm, and Es/N0 from ``MON_SNR`` 11.19, 13.26 and 15.03 dB
       at 14, 17 and 20 dB. ``monitor_plus`` (seed 71, 1,398 ps/nm,
       +0.32 GHz): ``SEQ_CD`` 1,440 ps/nm, and Es/N0 12.84, 15.41 and
       17.66 dB. The capture run was not simulated on this RTL. With ``MON_INPUT_SNR``
       (later RTL), the two monitor parts alone read within 0.10 dB of the
       emulator at every level
     - CD within 100 ps/nm, SNR within 0.3 dB, captures complete with the
       LLR output unchanged
     - FAIL (SNR), capture not run. With the input SNR, the SNR and CD pass
       in the two monitor parts
     - 86455a7
     - Median of eight readings per level, one per superframe

The latencies of these runs are below. On their RTL the look-ahead of
chd_fsync was 30 beats at P = 128.

.. list-table:: Latency at P = 128 on earlier RTL
   :header-rows: 1

   * - Beat rate
     - Run
     - RTL
     - Latency in cycles
   * - Full rate
     - ``uc1`` (``uc1_plus``, ``uc1_minus``)
     - 86455a7
     - 187 and 188, the same on every beat
   * - Full rate
     - ``uc2`` (both sweeps)
     - ba3f98d
     - 188
   * - 87 % duty
     - ``uc5`` (``ppm_plus``, ``ppm_minus``)
     - ba3f98d
     - 191 to 192 and 193 to 194

The wall times of the simulated parts on RTL commit 86455a7 are below. They
include writing their sample files unless the files were written ahead, and
a restart where there was one.

.. list-table:: Wall times on RTL commit 86455a7
   :header-rows: 1

   * - Part
     - Wall time
   * - ``uc1_plus``, ``uc1_minus``
     - 1,121 s and 1,868 s
   * - ``seed_36`` to ``seed_40`` of ``uc3``, in one simulation
     - 4,898 s
   * - ``uc4_still``, ``uc4_rotation``
     - 1,517 s and 1,692 s
   * - ``sop_group_0`` to ``sop_group_4`` of ``uc4``
     - 3,103 s, 835 s, 605 s, 591 s and 569 s (groups 1 to 4 from files
       written ahead, about 610 s each)
   * - ``bursts`` of ``uc6``
     - about 66 minutes, at 70 to 440 beats a minute
   * - ``monitor_minus``, ``monitor_plus`` of ``uc7``
     - 887 s and 1,154 s

The simulator started eight of the 26 simulations of those runs again from
time 0 at a slower setting (``tools/README.rst``, Known behaviour), seven of
them within the first 150 beats and one after its verdict. A restarted run
went on at about 50 beats a minute, so it was killed, and the runner started
it once more, which it does once after signal 9. The pass after the verdict
of ``monitor_plus`` rewrote its notes, so the runner now counts a
simulation as finished only if no pass from cycle 0 follows its verdict.

What did not finish
^^^^^^^^^^^^^^^^^^^

On RTL commit 86455a7, seeds 31 to 35 and both returns of signal of
``uc3`` were not simulated.
Seed 31 was stopped at ADC beat 1,138 of its cold case, in the centring
step, to give its place to the parts above, and seeds 32 to 35 were not
started. ``uc2`` and ``uc5`` were not rerun on that RTL. The capture run of
``uc7`` was not simulated on that RTL with its longer file. Its run with the earlier file of
11,264 beats locked after 4,196 beats and completed four captures, and the
fifth started after the file had ended
(``build/perf/uc7/capture_11264_beats.log``).

Cases for the designers
^^^^^^^^^^^^^^^^^^^^^^^

Each failure below was found by the runs on RTL commit 86455a7 above, and
the design was not changed for it then. The folders are under ``build/perf`` of the tree
that ran them, one per case, each with the testbench's ``notes.txt``, the
LLR record ``llr.txt``, the emulator's ``run.json`` and the sample file, and
one ``*_sim`` folder per simulation with its ``sim.log``. The bit error rates
count 64,008 bits per superframe.

.. list-table::
   :header-rows: 1

   * - Run, simulation and seed
     - Stimulus
     - Expected
     - Observed
     - Files in ``build/perf``
   * - ``uc3``, ``seed_36+seed_37+seed_38+seed_39+seed_40`` (one
       simulation), cases ``seed_36_cold``, ``seed_37_cold``,
       ``seed_39_cold`` and ``seed_40_cold``
     - DP-16QAM at 13.71 dB with the CD scan from reset: 726 ps/nm and
       +2.06 GHz, 2,052 ps/nm and -2.38 GHz, -925 ps/nm and +0.50 GHz,
       -1,939 ps/nm and +0.89 GHz
     - BER at most 2×10\ :sup:`-2` over the superframes after lock, within
       20,000 beats
     - Lock after 14,458, 14,416, 15,391 and 13,892 beats, with 9,796 in
       the CD scan and ``SEQ_CD`` within 35 ps/nm, then a BER of
       3.0×10\ :sup:`-2`, 3.5×10\ :sup:`-2`, 3.0×10\ :sup:`-2` and
       2.2×10\ :sup:`-2` over the seven or eight superframes that leave by
       the case's end (about 510 beats after lock). The bit errors per
       superframe fall, in seed 36 from 2,069 to 1,764 and in seed 37 from
       2,471 to 2,037. Seed 38 gives 1.9×10\ :sup:`-2`.
       ``uc1`` needs 13.63 dB for 2×10\ :sup:`-2` once settled, so 13.71 dB
       leaves 0.08 dB for the convergence after lock. A case stops eight
       superframes after lock, so the BER later within the 20,000 beats is
       not measured
     - ``uc3/seed_36_cold`` and the other case folders,
       ``uc3/seed_36+seed_37+seed_38+seed_39+seed_40_sim/sim.log``,
       ``uc3/result.json``
   * - ``uc7``, ``monitor_plus``, seed 71
     - DP-16QAM with the CD scan, 1,398 ps/nm, +0.32 GHz, 18 dB to lock,
       then 10 superframes each at 14, 17 and 20 dB from superframe 250
       (beat 16,000)
     - ``MON_SNR`` less 2.55 dB within 0.3 dB of 14, 17 and 20 dB
     - Lock after 13,943 beats with ``SEQ_CD`` 1,440 ps/nm. Es/N0 from
       ``MON_SNR`` 12.84, 15.41 and 17.66 dB, that is 1.16, 1.59 and
       2.34 dB low. The chain's BER at the three levels is
       2.0×10\ :sup:`-2`, 2.9×10\ :sup:`-3` and 1.4×10\ :sup:`-4`, again
       far above Gray 16QAM at 17 and 20 dB. ``FSYNC_SLIP_COUNT`` rises from
       0 to 1
     - ``uc7/monitor_plus``, ``uc7/monitor_plus_sim/sim.log``,
       ``uc7/result.json``
   * - ``uc7``, ``monitor_minus``, seed 72
     - DP-16QAM with the CD scan, -2,073 ps/nm, -2.40 GHz, 18 dB to lock,
       then 10 superframes each at 14, 17 and 20 dB from superframe 250
       (beat 16,000)
     - ``MON_SNR`` less 2.55 dB within 0.3 dB of 14, 17 and 20 dB
     - Lock after 15,339 beats with ``SEQ_CD`` -2,040 ps/nm. Es/N0 from
       ``MON_SNR`` 11.19, 13.26 and 15.03 dB, that is 2.81, 3.74 and
       4.97 dB low. The chain's own BER at the three levels is
       3.7×10\ :sup:`-2`, 1.2×10\ :sup:`-2` and 2.5×10\ :sup:`-3`, where Gray
       16QAM gives 9.4×10\ :sup:`-3`, 5.8×10\ :sup:`-4` and
       2.9×10\ :sup:`-6`, so the monitor follows a loss of the chain on
       this link. ``FSYNC_SLIP_COUNT`` rises from 2 at lock to 21 at the end
       of the file (beat 17,920)
     - ``uc7/monitor_minus``, ``uc7/monitor_minus_sim/sim.log``
   * - ``uc6``, ``bursts``, seed 61
     - DP-16QAM at 22 dB, +2,400 ps/nm, +2.5 GHz, with bursts of 16 symbols
       at symbol 3,000 of superframe 96 (+1 quarter turn), symbol 20 of
       superframe 98 (-1, in the training word), 4,128 of 100 (+2), 6,001
       of 102 (+1), 1,000 of 104 (0) and 7,000 of 106 (-1), that is from
       ADC beat 6,144 to ADC beat 6,815
     - ``FSYNC_SLIP_COUNT`` rising by 12 after lock
     - It rose by 7. Each burst corrupts 31 and 24, 2 and 0, 44 and 39, 30
       and 29, 30 and 23, and 38 and 20 symbols on the two outputs, so the
       stream is right again after every burst. ``FSYNC_STATUS`` goes from
       0x217 at lock (``quadrant_x`` 1, ``quadrant_y`` 0) to 0x277 at the
       end (``quadrant_x`` 3, ``quadrant_y`` 1). Output X has moved by the
       bursts' net two quarter turns and output Y by one, so either carrier
       recovery followed part of a burst on Y, or a change on Y was made
       and not counted. The testbench then read the count only at lock and
       at the end, so this run does not tell which bursts went uncounted
     - ``uc6/bursts``, ``uc6/bursts_sim/sim.log``, ``uc6/result.json``

The passing runs also count carrier slips that no criterion covers.
``FSYNC_SLIP_COUNT`` reaches 66 in ``uc1_plus`` and 109 in ``uc1_minus``
over the noise sweep, and 19 and 22 after lock in the two sweeps of
``uc4``. The testbench of these runs read it only at lock and at the end,
so the levels at which these slips came are not known. The design's BER in ``uc1`` still
agrees with the model's within 0.03 dB.

Findings
^^^^^^^^

The cases below were found by earlier runs and by runs by hand. The first
six items and the item on ``uc4_rotation`` come from runs on RTL commit
ba3f98d, older than 86455a7, whose table is not kept here. The four items
after them that look into seed 31's return, and the items on seed 72 and on
the carrier sign, come from runs by hand and model replays on RTL older
than fa68a80. Their figures are of that older RTL, except the design's
readings on RTL dc6f750 that one item on seed 72 quotes from Results.

* ``uc1`` at both signs loses 0.46 dB against the model, while ``uc2`` on
  the same channel agrees with the model within 0.01 dB, so the loss is in
  the 16QAM path. After each step of the noise level the design's errors
  per superframe drift for about 15 superframes (about 1,000 beats). At
  12.46 dB in ``uc1_plus`` (seed 11) the first counted superframe has 2,279
  bit errors (3.6×10\ :sup:`-2`, the model's level average is
  3.6×10\ :sup:`-2`) and the last ones about 3,800 (5.9×10\ :sup:`-2`).
  After each step up the errors fall over a similar span.
* At 22 dB the first 18 superframes after frame lock carry scattered
  errors in ``uc6`` and in ``ppm_minus`` of ``uc5``. In ``uc6`` (seed 61)
  superframe 40, the first after lock, has 899 corrupted data symbols on
  output X and none on output Y, falling to zero by superframe 58. In
  ``ppm_minus`` (seed 52) the first two superframes have 95 and 98 bit
  errors on isolated symbols of both outputs, falling to about 15.
* In ``uc6`` the burst inside the training word of superframe 66 (symbol 20,
  net -1 quarter turn) corrupts no symbol, and ``FSYNC_SLIP_COUNT`` does not
  count it. The other four bursts with a net turn are counted, 10 in all.
  ``FSYNC_STATUS`` shows ``quadrant_x`` going from 0 to 2 and
  ``quadrant_y`` from 2 to 0 between lock and the end, which is the net of
  all five bursts (+2), so the offset was changed for that burst as well
  (*Frame synchronizer*, section Offset decision, counts every applied
  change).
* ``monitor_minus`` of ``uc7`` (seed 72, -2,073 ps/nm, -2.40 GHz, CD scan)
  locks after 12,701 ADC beats, and ``FSYNC_SLIP_COUNT`` then rises from 3
  to 78 over the 5,200 beats that follow. The bit error rate is
  2.3×10\ :sup:`-2` at 18 dB and 6.8×10\ :sup:`-3` at 20 dB, and
  ``MON_SNR`` follows that loss. In ``monitor_plus`` the Es/N0 read from
  ``MON_SNR`` is 1.1 to 1.5 dB below the emulator's, close to the 1.4 dB
  that ``uc1`` loses against Gray 16QAM, so the monitor reads the SNR after
  the equalizer and carrier recovery rather than the channel's.
* In ``uc3`` every acquisition spends 9,796 beats in the CD scan step and
  locks well inside 20,000 beats, but the BER counted over the superframes
  right after lock is above 2×10\ :sup:`-2` at 13.71 dB for every seed. That
  span holds the convergence after lock seen in ``uc6``. A case stops eight
  superframes after lock, so the BER later within the 20,000 beats is not
  measured, but ``uc1`` interpolates about 2.6×10\ :sup:`-2` at 13.71 dB
  even when settled.
* After the return of signal of seed 31 in ``uc3`` (1,435 ps/nm,
  -2.05 GHz, seed 131) the CMA step runs from ADC beat 11,643 to 15,787
  without its exit, and the sequencer starts again with centring. The bound
  checker of the centre search reports twice that the search moved the
  centre by more than one bin (``dv/bind/chd_cdc_chk.sv``, simulation times
  28,543 and 59,825), the first while the signal is lost and the second in
  the centring step entered again. The case ends without lock at 20,096
  beats.
* Seed 31's return was run again at P = 32 with the same channel
  (``make perf RUNS=uc3 PERF_OPTIONS="--symbols-per-beat 32 --shards
  seed_31"``). Both assertion errors fell in the cycle after a rising edge
  of ``centre_search``, when the search restarts from bin 0 as specified
  (*Dispersion compensation*, Centre search). The checker's one-bin rule
  did not allow for that jump. It now does, and the restart itself is
  checked by the checker's rule for a new search. ``cdc_search_return_p32``
  and ``top_los_wide`` stopped on the old rule.
* At P = 32 that return fails for a reason of its own. At 13.71 dB the
  clock tone of 16QAM in 12 band-edge bins is too weak, so the CD scan chose
  -760 ps/nm for 1,435, and with the dispersion fixed at 1,435 the rate
  preload was -0.0079 sample per beat and the loop slipped 16 times in its
  first 2,000 beats. The reference model's CD scan metric on that sample
  file is flat within its noise at P = 32, while on the P = 128 file it
  peaks about 3.5 (log2 units) over the floor at the dispersion. Use case 3
  therefore cannot be judged at P = 16 or 32. These model figures and those
  of the next item come from runs by hand of ``CdScan`` and ``Chain`` on the
  sample files that ``make perf`` writes with ``--generate-only``.
* At P = 128 the reference model on the return's sample file, with the
  dispersion fixed at 1,400 ps/nm, needs 3,271 beats in the CMA step before
  both error powers are below 5,200, against a ``TIMEOUT_CMA`` of 4,096. Its
  centre search ends at -9 bins for a carrier at -8.21, and the error powers
  with the centre held at -8 or at -9 stay within 30 of each other over the
  CMA step. The earlier design's CMA step ran 4,144 beats without its exit,
  so the return failed on the 16QAM CMA exit at 13.71 dB, where the
  converged error power lies close to ``CMA_THRESHOLD.error_power_16qam``,
  and not on the centre. The timeout then started again from centring, and
  the second CD scan left too little of the 20,000 beats.
* Seed 31 (cold and return) was run again at P = 128 on the RTL with the CD
  scan of 38 points, by hand, with a copy of ``top_perf`` that also reads
  ``SEQ_CD``, ``CDC_CENTRE`` and the error powers, on the sample files of
  ``--generate-only``, and checked with ``PERF_OPTIONS="--shards seed_31
  --check-only"``. No assertion fired. The cold case locks after 10,307
  beats (scan -640 ps/nm for -655) and the return after 11,930 (scan 1,420
  for 1,435), with the steps below. Both fail on the BER after lock,
  2.3×10\ :sup:`-2` and 4.8×10\ :sup:`-2`. The return's CMA step left at
  error powers of 5,117 and 5,162, close to the threshold of 5,200.

  .. list-table::
     :header-rows: 1

     * - Case
       - Centring
       - CD scan
       - Clock
       - CMA
       - FOE
       - Frame
       - ``ACQ_BEATS``
     * - ``seed_31_cold``
       - about 1,450
       - 6,004
       - 1,314
       - 921
       - 358
       - 113
       - 10,179
     * - ``seed_31_return``
       - about 1,490
       - 6,004
       - 1,261
       - 2,693
       - 358
       - 110
       - 11,938

  The centring beats come from ``STATUS`` polled every 64 cycles, the
  others from ``STEP_BEATS_*``.
* With 100 krad/s rotation (``uc4_rotation``, seed 41) the BER stays at
  3.4×10\ :sup:`-2` to 4.1×10\ :sup:`-2` from 12.96 to 14.46 dB, and
  ``FSYNC_SLIP_COUNT`` reaches 127 over the 5,080 beats after lock, without
  a loss of lock. The still channel crosses 2×10\ :sup:`-2` at 14.08 dB.
* The loss of seed 72 (``monitor_minus`` of ``uc7``) against the model came
  from the model replay, not from the design, which was not changed. The
  replay (``dv/perf/model_replay.py``) starts the model without the CD
  scan, so the model locked about 10,000 beats before the design and its
  equalizer had converged when the noise steps came. The 16QAM equalizer
  converges slowly after frame lock in the model as in the design, and the
  measured windows of use case 7 lie 1,000 to 2,700 beats after the
  design's lock. With ``--skip-beats`` the replay drops the first ADC beats,
  and with 10,715 of them the model locks at beat 15,376 against the
  design's 15,339. The design then reads within 0.14 dB of the model at
  every level. The model counts 10 slips after lock where the design counts
  19, which was not looked into further. These runs and those of the next
  item used the RTL and the model before the 16QAM tracking step
  (``MIMO_CONTROL.mu_qam_shift``) and the model's loop delays were added.

  .. list-table:: Seed 72 at P = 128, Es/N0 from the pilot estimate
     :header-rows: 1

     * - Chain
       - CD (ps/nm)
       - Beats skipped
       - Frame lock
       - 14 dB
       - 17 dB
       - 20 dB
       - Slips after lock
     * - Design (``make perf RUNS=uc7``)
       - -2,040 (scan)
       - none
       - 15,339
       - 11.22
       - 13.26
       - 14.94
       - 19
     * - Model
       - -2,040
       - none
       - 4,633
       - 12.50
       - 15.27
       - 17.31
       - 9
     * - Model
       - -2,040
       - 9,796
       - 14,420
       - 11.51
       - 13.63
       - 15.51
       - 12
     * - Model
       - -2,040
       - 10,715
       - 15,376
       - 11.16
       - 13.30
       - 15.08
       - 10
     * - Model
       - -2,073
       - 10,715
       - 15,315
       - 12.02
       - 14.52
       - 16.92
       - 4

  The design's row is taken from the ``monitor_minus`` folder of the last
  ``uc7`` run. The model rows come from ``model_replay.py`` on that
  folder's sample file. Locking 956 beats earlier (second and third model
  rows) is worth 0.33 to 0.43 dB to the model. The last two rows show that
  the CD scan's error of 33 ps/nm costs 0.86, 1.22 and 1.84 dB at the same
  lock time.

  The merged model, with the 16QAM tracking step and the loop delays, was
  replayed on the same file at -2,040 ps/nm. Started at beat 0 it locks at
  beat 3,537 and reads 12.57, 15.36 and 17.42 dB. With 10,715 beats
  skipped its shorter CMA step makes it lock at beat 14,293, and it reads
  11.52, 13.74 and 15.62 dB with 13 slips. On RTL dc6f750, which has
  both changes and the equalizer's re-centre, the design scans -2,020 ps/nm
  and reads 12.97, 15.63 and 18.26 dB with 1 slip after lock (Results).
* Seed 72's loss at P = 128 lies in where chd_mimo places its filters, not
  in the CD scan or in slow convergence as such. The 50 ps DGD of use case 7
  is 6.4 samples. CMA builds each output's filter about the centre spike of
  the tap reset, so the stronger principal state stays at tap 7 and the weaker
  one is built about 6.4 taps away, at the end of the 15-tap span (tap 0 on
  output X, tap 14 on output Y). The span then cuts that state's pulse, and
  the cut costs more as the residual CD widens the pulse. Nothing in that RTL
  moves the filters back. After lock the edge tap grows from about 0.45 to 0.6
  of the largest tap's energy at 18 dB and 0.7 at 20 dB, and the energy
  centroids drift from taps 5.7 and 8.3 at the end of the CMA step to 4.9 and
  9.6. ``dv/perf/unit_snr.py`` replays the ``monitor_minus`` sample file of
  the last ``uc7`` run in the model from ADC beat 8,214, where the design
  starts centring, and gives the SNR of chd_mimo's output (turned by the
  emulator's carrier) and of chd_cpr's output against the transmitted symbols.
  Its ``--recentre`` trial moves each output's taps by whole symbols to their
  centroid when the CMA step ends (two taps on each output here). Moving the
  gradients in flight with the taps, dropping them or leaving them as they are
  gives the same figures within 0.03 dB (``--in-flight``). The trial now calls
  ``Equalizer.recentre``, which rounds and clamps the shift as chd_mimo does
  and leaves the gradients in flight as they are. The table below was made
  before that, with the gradients moved, and the trial has not been rerun
  since, because the sample file of that run is no longer in the build folder.
  The model locks at ADC beat 11,804 (the design at 10,427). The figures below
  are for outputs X and Y at chd_cpr, over ADC beats 13,304 to 15,994 at 18 dB
  and over the last eight superframes of the 14 and 20 dB levels. The best
  linear filters, fitted on chd_tr's output turned by the emulator's carrier,
  reach 17.10 and 17.21 dB with 15 taps and 17.42 and 17.57 dB with 31 taps at
  18 dB and -2,020 ps/nm, so a centred 15-tap span is enough.

  .. list-table:: Seed 72 at P = 128 in the model, SNR at chd_cpr (dB)
     :header-rows: 1

     * - CD (ps/nm)
       - Equalizer
       - 18 dB
       - 14 dB
       - 20 dB
       - Slips from lock to the end of 18 dB
     * - -2,020 (the design's scan)
       - As specified
       - 13.48, 13.65
       - 11.53, 11.77
       - 15.40, 15.59
       - 19
     * - -2,020
       - Taps moved at the end of the CMA step
       - 16.58, 16.95
       - 13.30, 13.59
       - 18.84, 19.04
       - 0
     * - -2,073 (the fibre's)
       - As specified
       - 16.22, 16.32
       -
       -
       - 2
     * - -2,073
       - Taps moved at the end of the CMA step
       - 16.95, 17.17
       -
       -
       - 0
     * - -2,020
       - RDE tracking
       - 11.16, 10.42
       -
       -
       - 312
     * - -2,020
       - ``mu_qam_shift`` 12
       - 12.32, 12.22
       -
       -
       - 43
     * - -2,020
       - ``mu_qam_shift`` 8, the CMA step's
       - 15.09, 15.33
       -
       -
       - 5
     * - -2,020
       - CMA step held for 1,501 beats
       - 14.47, 14.68
       -
       -
       - 5

  The design read about 14.3 dB at 18 dB and 15.7 dB at 20 dB at the same
  point. With the filters centred the scan's 53 ps/nm error costs 0.2 to
  0.4 dB. No step size and no length of the CMA step brings the filters
  back to the centre. A larger tracking step drives the edge tap up to the
  size of the centre tap, and the longer CMA step locks 948 beats later
  (its figures start 1,500 beats after that lock) with edge taps of 0.7.
  The move was then added to chd_mimo as its re-centre (*Adaptive
  equalizer*, Re-centre), which ``mimo_recentre_p128`` tests on a
  unit-level copy of this channel (see Equalizer re-centre). ``uc7`` on RTL
  dc6f750, which has the re-centre, is in Results.
* No dependence on the sign of the carrier was found at P = 32, where the
  overlap-save block holds about 600 ps/nm. The runs below used DP-16QAM
  at 17 dB with 50 ps DGD, 1.5 dB PDL, a random SOP, 500 kHz linewidth,
  band centring on, seed 1 and 48 superframes, the dispersion set by
  ``CD_FIXED``, and were run by hand from copies of ``top_16qam_centred``.
  The model ran at the ``CD_FIXED`` value. In every row the design is 0.23
  to 0.24 dB behind the model (from the Gray 16QAM curve), which is the gap
  of CMA tracking noted under Tests. Both chains converge slowly
  after lock. In the third row the bit errors per superframe fall from 770
  in the design and 582 in the model in the first superframe after lock to
  165 and 146 about thirty superframes (7,700 beats) later. A ``CD_FIXED``
  33 ps/nm short of the fibre more than doubles the bit error rate in both.
  At P = 16 on the link of ``top_16qam_centred`` (100 ps/nm, 20 dB) with
  the carrier at -2.4 and +2.4 GHz the design had 89 and 77 bit errors in
  448,056, against 75 and 82 allowed by the model's bound.

  .. list-table:: Carrier and dispersion sign at P = 32, 17 dB
     :header-rows: 1

     * - Fibre CD (ps/nm)
       - ``CD_FIXED``
       - Carrier (GHz)
       - Design BER
       - Model BER
       - ``FSYNC_SLIP_COUNT`` at the end
     * - -300
       - -300
       - -2.4
       - 4.92×10\ :sup:`-3`
       - 4.05×10\ :sup:`-3`
       - 2
     * - -300
       - -300
       - +2.4
       - 4.86×10\ :sup:`-3`
       - 4.04×10\ :sup:`-3`
       - 3
     * - -520
       - -520
       - -2.4
       - 5.00×10\ :sup:`-3`
       - 4.11×10\ :sup:`-3`
       - 0
     * - -520
       - -487
       - -2.4
       - 1.07×10\ :sup:`-2`
       - 9.17×10\ :sup:`-3`
       - 2
     * - -520
       - -487
       - +2.4
       - 1.07×10\ :sup:`-2`
       - 9.20×10\ :sup:`-3`
       - 1
     * - +520
       - +487
       - -2.4
       - 1.09×10\ :sup:`-2`
       - 9.19×10\ :sup:`-3`
       - 2

Model sweep of use case 2
~~~~~~~~~~~~~~~~~~~~~~~~~

The earlier sweep script ran the floating-point model alone on use case 2's channel with seed 1 and
40 superframes per point, with the rotation average of *Timing recovery* over 512 band edges. The
clock step's beats count from its start, the hold of 1,088 beats included.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Plain, model BER
     - Plain, model clock step
     - Differential, model BER
     - Differential, model clock step
   * - 5 dB
     - no superframe matched
     - 1,525 beats
     - no superframe matched
     - 1,775 beats (one timing slip)
   * - 6 dB
     - 3.0×10\ :sup:`-2`
     - 1,292 beats
     - 5.8×10\ :sup:`-2`
     - 1,354 beats
   * - 7 dB
     - 1.7×10\ :sup:`-2`
     - 1,242 beats
     - 3.3×10\ :sup:`-2`
     - 1,329 beats
   * - 8 dB
     - 8.4×10\ :sup:`-3`
     - 1,237 beats
     - 1.6×10\ :sup:`-2`
     - 1,268 beats

The model now leaves the clock step at every point. At 5 dB it reaches the
track step without differential encoding but matches no superframe, and with
differential encoding it is still in the CMA step when the file ends. The
plain sweep brackets BER 2×10\ :sup:`-2` between 6 and 7 dB and
interpolates 6.71 dB, where Gray QPSK needs 6.25 dB. The differential sweep
interpolates 7.71 dB between 7 and 8 dB. Each figure rests on 160,000 to
256,000 bits only. ``uc2`` in Results runs the design beside the model.

Model split of the monitor SNR
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make snr-split`` runs the floating-point model at P = 16 on use case 7's
channel with 100 ps/nm, seeds 71 and 72, on the full channel and with PDL,
DGD, linewidth, dispersion and offset taken out in turn. It prints for each
run and SNR point the Es/N0 of the model's pilot estimate, of every data
symbol against the transmitted points, of two corrected pilot estimates and
of the pilot noise referred to the equalizer input through the taps, and then
a table of the parts of the gap. It checks nothing, and its results are in
*Monitor*, section Gap between the pilot SNR and the channel. It takes about
40 minutes on a loaded machine with two processes.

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
   * - Symbol conservation through slips and the gearbox. ``2P`` times the
       ADC beats taken, plus advance slips and less retard slips, equals
       twice the symbols that leave the gearbox, plus dropped beats, the
       gearbox residue and the beats still in chd_fe and chd_cdc. Every beat
       taken becomes one block, and none is left in flight 256 cycles after
       the last beat
     - ``chd_chain_chk`` and the sample count of ``chd_tr_chk``, every
       top-level test. At the port, the chain tests also require consecutive
       received superframes to be consecutive transmitted ones, and the slip
       and overflow tests check the beats at the edges of each lock
   * - LLR sign equals the hard decision of the demapper's input symbol on
       every unmasked position, except positions 2 and 3 in QPSK
     - ``chd_llr_chk``, every top-level test, and ``chd_top_chk`` for the
       rest of the LLR rules at the port
   * - Phase continuous across beats. The first unwrapped sub-block phase of
       a beat lies within a quarter turn of the previous beat's carry, except
       after a restart
     - ``chd_cpr_chk``, every top-level test
   * - A slip in the same block as the training word
     - ``top_qpsk_cycle_slip`` (a carrier slip inside the training word),
       ``top_qpsk_slip_training`` and ``top_qpsk_slip_training_p128``
       (timing slips in the blocks of the training word)
   * - A pilot straddling a beat edge after a slip
     - ``top_qpsk_slip_pilot_edge`` and ``top_qpsk_slip_pilot_edge_p128``
       (a pilot's two samples in two blocks)
   * - Both equalizer outputs locking to one polarization
     - ``top_qpsk_singular``
   * - Gearbox overflow at full rate with the symbol clock 100 ppm fast
     - ``top_qpsk_overflow``
   * - An ADC saturation burst
     - ``top_adc_saturation``
   * - Loss of signal mid-superframe
     - ``top_los``
   * - A shadow commit in lock switching exactly at a superframe
     - ``top_commit_locked`` (differential decoding), ``top_commit_mode``
       (modulation)
   * - Configuration and mode port after a soft reset in traffic
     - ``top_soft_reset_traffic``
   * - Reset and an access in the first cycle after it ends, for each reset
     - ``top_reset`` (out of lock), ``top_reset_lock`` (in lock)

Cover points
------------

The top-level harness samples the cover points below in its covergroup
``chain_cover`` at every clock edge after reset, from the values ahead of the
edge. Each is a corner case of the table above or a step of the acquisition
sequence, and every bin must be hit by at least one test. ``make coverage``
lists the hits of every bin (see *Coverage*).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - ``step``
     - Each acquisition step of ``STATUS`` (idle, CD scan, clock, CMA, FOE,
       frame, track)
   * - ``llr_mode``
     - A valid LLR beat in QPSK, in 16QAM and in QPSK with differential
       decoding
   * - ``soft_reset_in_lock``
     - A datapath soft reset while chd_fsync is locked
   * - ``commit_in_lock``
     - A shadow commit request while chd_fsync is locked
   * - ``signal_lost_in_lock``
     - Loss of signal raised while chd_fsync is locked
   * - ``clip_in_lock``
     - A rise of an ``FE_CLIP_COUNT`` in the track step
   * - ``carrier_slip_in_lock``
     - A rise of ``FSYNC_SLIP_COUNT`` in the track step
   * - ``timing_slip_in_lock``
     - An advance and a retard slip of chd_tr in the track step
   * - ``gearbox_overflow``
     - Overflow of the chd_tr gearbox
   * - ``capture_address_stall``, ``capture_data_stall``
     - The AXI4 memory holding AW, and W, while a capture writes

Continuous integration
----------------------

CI (``.ci/run``) sizes its pools to the cores that it may use, as ``nproc``
gives them, so that the same script fits a machine of two cores and one of
eight. It starts the longest target first. ``make coverage`` starts at once
in the background, beside ``make lint`` (with half of the cores, at most
three, as ``LINT_JOBS``) and ``make elab``. ``make test`` starts when lint and
elaboration have ended, with one test for each core (``TEST_JOBS``), and
``make mutants-ci`` (one mutant for each core, ``MUTANT_JOBS``) and then
``make formal`` (up to three proofs, ``FORMAL_JOBS``) follow it, while
coverage goes on beside them. The lines of a background target carry its
name as a tag (``[lint]``, ``[elab]``, ``[coverage]``). CI fails if any
target fails, and it names every failed target at the end.

The tests wait for lint because of memory. ``.ci/run`` counts on up to 9 GB
for a Verilator lint at P = 128 such as chd_cdc's beside the coverage builds.
The three top-level tests at P = 128, which took about 4 GB each, are no
longer in ``make test`` (Long tests outside CI). On two cores the wait costs
no processor time, because coverage takes the second core while lint runs. Note that Verilator reported 5.0 GB allocated for
the lint of chd_cdc on RTL fa68a80 (Processor time of single steps).
Coverage starts a build only when the machine has its memory free
(*Coverage*, Builds), and only one top-level build runs at a time. From the peaks of the single
steps, the estimated peak of the whole run is near 20 GB on eight cores and
near 15 GB on two. It has not been measured.

.. list-table:: Pools of ``.ci/run``
   :header-rows: 1

   * - Target
     - Two cores
     - Eight cores
   * - ``make coverage``
     - 1 build of 2 compile jobs, 2 runs, niceness 5
     - 2 builds of 2 compile jobs, 3 runs, niceness 0
   * - ``make lint``
     - 1 run
     - 3 runs
   * - ``make test``
     - 2 tests
     - 8 tests
   * - ``make mutants-ci``
     - 2 mutants, niceness 5
     - 8 mutants, niceness 0
   * - ``make formal``
     - 2 proofs, niceness 5
     - 3 proofs, niceness 0

On fewer than four cores coverage, the mutants and the proofs run at
niceness 5, and the tests keep most of the cores while coverage runs beside
them. The runner's limit per step (``dv/run_tests.py``, which the coverage,
mutant and comparison runners share) is 3,600 s of the step's own processor
time, that of the step and of every process under it, so a step that waits
behind other targets at a lower priority does not run out of time. It only
stops a simulator that has hung outside its testbench's cycle watchdog. A
step that gains less than 1 s of processor time in 1,200 s, or runs four
times its limit in wall time, is stopped as hung too. A wall-clock limit
stopped steps before: at 1,200 s a P = 128 test ran out of time on two cores
when memory ran short (``top_qpsk_slip_training_p128``, 1,370 ADC beats in
1,200 s), and at 3,600 s two coverage steps ran out beside the tests (see
below). The time-out was checked on small commands only: a busy loop with a
limit of 3 s, one whose processes were reaped under it, and a sleeping one.

CI prints the wall time and the processor time of each target, and of the
whole run at the end. The processor time is the user and system time of the
target and of everything that it ran, which the shell's ``times`` gives in a
subshell that runs the target alone.

``make test`` starts the tests that took longest in the last run into the same
build folder first (``build/tests/times.txt``). Without that file, as in a
clean clone, it takes the seconds in ``dv/test_seconds.txt``, a generated
file that ``make test-seconds LOG=FILE`` (``dv/test_seconds.py``) writes from
the output of a whole run, and a test that neither file names goes by a
guess that puts the top-level tests and the larger sizes first. The file
now holds the seconds of the two-core run below. Each test's ``run.log`` gives the
time, processor time and peak memory of each step. ``make lint`` runs the
Verilator lint of the top and of the units in one pool of ``LINT_JOBS`` (4)
runs, longest first, both slang sizes at once, and skips Verilator's
data-flow optimization (``-fno-dfg``), which gives no lint message.

The simulator compiles and runs a test in one call, and the compile is the
small part of it. To measure it, each of the 89 distinct pairs of file list
and size in ``dv/tests.list`` was run with the simulator's run cut at time
step 1, which leaves the compile and the work of time 0. Over the 205 tests
then in the list this came to about 440 s of processor time, 9 % of the
5,112 s of the last whole ``make test``. The top-level tests each have their own
``tb.sv``, so they share no file list, and a compile once for each file list,
size and feature set would save about 140 s, under 3 %. Its batch mode, which
runs several tests from one compile, ran every test after the first more
slowly (``tools/README.rst``). ``make test`` therefore keeps one call per
test. Coverage builds each Verilator testbench once and runs all of its tests
from that build (*Coverage*, Builds).

The aims are ten minutes for ``make lint elab test`` and half an hour for
all six targets on eight cores, and the limit of CI is 120 minutes on a
machine that may have only two cores, where the whole of ``.ci/run`` must
end within 100 minutes to leave room for the tests that are still to come.
``make coverage`` runs a pick of tests within a budget of processor time,
which leaves 4 of the 20 cover point bins to ``make coverage-all``
(*Coverage*, Selection), and ``make coverage-all`` runs every test. The size
twins and the long tests below run in ``make test-sizes`` and
``make test-long`` instead of ``make test``. Every other check of the six
targets runs in CI.

Size twins outside CI
~~~~~~~~~~~~~~~~~~~~~

``make test`` leaves out the tests named in ``dv/size_twins.txt``, and
``make test-sizes`` runs them, after it has checked that the file is up to
date. Each is a test at P = 32 whose test folder also holds a test at
P = 16. ``dv/size_twins.py`` (``make size-twins``) elaborates the test
folder's file list in slang at both sizes and compares the modules and
generate blocks that each size elaborates, with the indices of generate
arrays dropped. A test is named in the file only when both sizes give the
same set, so that it takes no generate arm or module that its twin at
P = 16 does not take. The two tests then differ in widths, counts and seeds
only. Note that the comparison does not see a condition on a parameter
inside a process, so an arm that such a condition takes at P = 32 alone is
not found. A test whose testbench slang does not elaborate stays
in ``make test``, and so does every test at P = 128, the product size.

``dv/size_twins.txt`` names 30 tests, those at P = 32 of chd_cdc, chd_fe,
chd_fft, chd_foe, chd_llr, chd_mimo and chd_mon. They took 592 s of wall
time in ``make test`` of the two-core run, about 470 s of processor time.
``make test-sizes`` (``TEST_JOBS=2``) passed on a tree before this
release's RTL, on two shared cores, with the list up to date and all 30
tests passing, in 329 s of wall time with the check and 261 s of processor time in the tests. The other 28 tests at P = 32 stay in
``make test``:

.. list-table:: Tests at P = 32 that stay in ``make test``
   :header-rows: 1

   * - Tests
     - What P = 32 elaborates differently
   * - The 14 frame synchronizer tests at P = 32
     - ``chd_ram_2p`` places its small register-file tile instead of the
       medium one
   * - ``cpr_p32``, ``cpr_qam_p32``, ``cpr_loop_p32``, ``cpr_loop_qam_p32``
       and ``rx_chain_plus_p32``
     - ``chd_cpr_unwrap`` takes its carry arm instead of its direct arm
   * - ``tr_p32``, ``tr_loop_p32`` and ``tr_gearbox_p32``
     - ``chd_tr_tree`` places a node whose second input is zero
   * - ``ctl_p32`` and the five ``tr_chain_*_p32``
     - Not compared, because slang does not elaborate their testbenches

Long tests outside CI
~~~~~~~~~~~~~~~~~~~~~

``make test`` leaves out the tests of ``dv/long_tests.txt``, and
``make test-long`` runs them. These are the three top-level tests at
P = 128, ``top_16qam_slip_bursts_p128``, ``top_qpsk_slip_training_p128`` and
``top_qpsk_slip_pilot_edge_p128``, which took 573, 548 and 470 s of wall
time and 3 to 6 GB each in ``make test`` of the two-core run below, and two
at P = 32, ``top_16qam_coarse_short_p32`` and ``top_fe_silence_dc_p32``,
which took 512 s and 181 s in an eight-core CI run. Their
twins at P = 16 in the same test folders stay in ``make test``. Before it
runs them, ``make test-long`` (``dv/long_tests.py``) checks that each listed
test has a twin of a smaller size in its folder that ``make test`` runs, and
that the README's known issues name the test with ``make test-long``.

Unlike the size twins, these tests elaborate arms that their twins at P = 16
do not. In slang the testbenches at P = 128 add the carry arm of
``chd_cpr_unwrap``, the pair arm of ``chd_fsync_branch`` and the small tile
of ``chd_ram_2p``, and drop the direct, single and medium arms. The unit
tests at P = 128 of chd_cpr and chd_fsync elaborate the same arms and stay in
``make test``, but the whole chain at P = 128 is then run only by
``make test-long`` and ``make perf``. ``make test-long`` has not been run on
this tree, so these tests last passed in ``make test`` of the two-core run.

The same comparison in slang, P = 128 against P = 16, finds 12 unit tests at
P = 128 that elaborate exactly the arms of their twins:
``cdc_centre_p128``, the three ``cdc_search_*_p128``, ``fft_p128``,
``foe_p128``, the four ``llr_*_p128``, ``mimo_rde_p128`` and
``mimo_reseed_p128``. They took 671 s of wall time in the two-core run. They
stay in ``make test``, because they are the only tests of these units at the
product size in CI, and the comparison does not see widths. The other unit
tests at P = 128 elaborate arms of their own (chd_cpr, chd_fsync and chd_tr),
have no twin (``mimo_recentre_p128``), or have a testbench that slang does
not elaborate (``ctl_p128``). Every unit test at P = 128 stays in CI.

Measured times
~~~~~~~~~~~~~~

The whole ``.ci/run`` of commit e6fff1c passed in 3,975 s (66 minutes) on
two cores, from a clean clone with an empty HOME under ``taskset -c 0,1``.
The other six cores ran other simulations for part of the run (load average
2.9 to 15.2, and 9.4 GB or more of memory available, sampled every 30 s).
The disk had 52.8 GB free at the start and 45.0 GB at the end, and the build
folder held 4.3 GB.

.. list-table:: ``.ci/run`` on two cores, commit e6fff1c
   :header-rows: 1

   * - Target
     - Wall time
     - Processor time
     - Result
   * - ``make elab``
     - 48 s
     - 46 s
     - passed
   * - ``make lint`` (``LINT_JOBS=1``)
     - 771 s
     - 754 s
     - passed
   * - ``make test`` (``TEST_JOBS=2``)
     - 2,146 s
     - 3,292 s
     - passed, 184 tests, 180 pass and 4 fail as listed known issues
   * - ``make mutants-ci`` (``MUTANT_JOBS=2``)
     - 509 s
     - 442 s
     - passed
   * - ``make formal`` (``FORMAL_JOBS=2``)
     - 549 s
     - 363 s
     - passed
   * - ``make coverage`` (``COVERAGE_BUILDS=1``, ``COVERAGE_JOBS=2``),
       beside the others at niceness 5
     - 3,892 s
     - 2,974 s
     - passed, 20 of 20 tests, every floor of ``recorded_pick.txt`` held
   * - Whole run
     - 3,975 s
     - 7,871 s
     - passed

On all 8 cores, from a clean clone of commit ee68c4b (the same CI targets)
with no other simulation on the machine, the whole run passed in 1,379 s
with 8,545 s of processor time: ``make elab`` 56 s (56 s of processor time),
``make lint`` 470 s (841 s), ``make test`` 603 s (4,012 s),
``make mutants-ci`` 87 s (412 s), ``make formal`` 219 s (288 s) and
``make coverage`` 1,271 s (2,935 s). ``make lint elab test`` took about 18
minutes there, against an aim of 10, and the whole run 23 minutes, against
an aim of 30.

Coverage's shared top-level build took 1,489 s of wall time for 930 s of
processor time beside the tests on two cores. On the same commit and outside CI,
``make test-sizes`` passed its 30 tests (272 s of processor time) and
``make test-long`` its 3 tests (758 s of processor time, one job).

The largest test folder held 53 MB before its data was deleted, and a
failing test keeps all of it (37 MB for ``fsync_false_slip_flags_p128``).
Each mutant keeps its copy of ``rtl``, ``dv``, ``tools``, ``doc`` and ``sw``
(about 8 MB) and the files of the tests that it ran, 5 to 32 MB in all, because
the mutant runner does not delete the data of its tests. Most of the disk
of a CI run goes to coverage's Verilator builds, which the coverage runner
keeps. ``.ci/run`` prints the free disk at its start and end, and stops
before the first target if less than 12 GB is free.

Nothing in the lint could go without dropping a check. Verilator's lint of
chd_cdc at P = 128 takes 483 s of its 853 s, and it lints the product build,
which slang alone would check less strictly. slang's lint of chd_mimo alone
at P = 128 took 1 s. The compile of the simulator is about 9 % of
``make test`` (see Continuous integration), so one build for many tests would
save under 3 %, and ``make test`` keeps one call per test.

The whole ``.ci/run`` does not pass on two cores on the older trees below. The latest run, on a clean
clone of commit 9450e66 with an empty HOME under ``taskset -c 0,1``, ran
while the other six cores held the team's synthesis and unit simulations
(load average 3.0 to 19.9 and available memory 3.1 to 20.6 GB, sampled every 30 s from its seventh minute). ``make coverage``
failed in it, and the run was stopped after 6,475 s, when every other
target had ended and coverage had finished 4 of its 91 tests. At its lower
priority beside the tests, coverage's shared top-level build took 2,366 s
(1,227 s of processor time), and both ``top_16qam_overflow`` (3,679 s) and
the build for ``top_capture_backpressure`` ran past the runner's limit of
3,600 s per step.

.. list-table:: Time of each target on two cores, commit 9450e66
   :header-rows: 1

   * - Target
     - Wall time
     - Processor time
     - Result
   * - ``make elab``
     - 85 s
     - 60 s
     - passed
   * - ``make lint`` (``LINT_JOBS=1``)
     - 886 s
     - 853 s
     - passed
   * - ``make test`` (``TEST_JOBS=2``)
     - 4,047 s
     - 6,355 s
     - passed, 213 pass and 4 fail as listed known issues
   * - ``make mutants-ci`` (``MUTANT_JOBS=2``)
     - 691 s
     - 591 s
     - passed
   * - ``make formal`` (``FORMAL_JOBS=2``)
     - 834 s
     - 432 s
     - passed
   * - ``make coverage``
     - stopped at 6,475 s
     - not known
     - failed, two steps past 3,600 s

In the run on eight cores of commit e33dea5, coverage's 90 tests took
11,383 s of wall time added over the tests and its 23 builds 6,650 s of
processor time, so coverage needs about 18,000 s of processor time, about
150 minutes on two cores by itself, beside about 8,300 s for the other
five targets. An earlier estimate of 83 to 105 minutes counted coverage
at 4,700 to 7,300 s and the tests at 3,654 s, before further tests were
added to ``make test``, and is superseded. CI therefore runs a pick of
coverage tests within a budget of processor time (*Coverage*,
Selection), the runner's limit per step counts processor time, and the three
top-level tests at P = 128 moved out of CI (Long tests outside CI).

Two earlier runs on two cores, on older trees, were stopped before their
end. In the first, top-level tests at P = 128 ran past the runner's earlier
limit of 1,200 s at niceness 10. In the second, ``make test`` passed in
2,456 s (3,654 s of processor time) with 191 tests, and ``make lint elab
test`` took 41 minutes.

The changes to the schedule that followed these runs, and what each saves
by the figures above, are listed below. The processor times of ``make test`` are
taken as 0.79 of the wall times that its runner printed, the ratio of the
whole two-core run.

.. list-table:: Changes to the CI schedule
   :header-rows: 1

   * - Change
     - Measured
     - Saves on two cores
   * - The size twins run in ``make test-sizes`` (Size twins outside CI)
     - 30 tests named, 592 s of wall time in the two-core run.
       ``make test-sizes`` passed, 261 s of processor time
     - about 470 s
   * - ``mimo_recentre_shift`` runs from the coverage build of the other
       equalizer tests (*Coverage*, Builds)
     - The build with the tap preset bind took 608 s of processor time and
       1.7 GB, against 640 s without it in the eight-core run, and
       ``mimo_filter`` and ``mimo_recentre_shift`` (5 tap presets, 24 s
       of processor time in the simulation step) passed from it
     - about 600 s
   * - A clean clone starts the longest tests first by
       ``dv/test_seconds.txt``
     - Not timed. It puts the three top-level tests at P = 128 first, as the
       guess did, and then the longest of the rest instead of the top-level
       tests in list order
     - no processor time, less idle time at the end of ``make test``
   * - The coverage pick chooses 15 tests within a budget of 3,500 s of
       processor time (*Coverage*, Selection)
     - ``make coverage`` of the pick took 3,451 s of processor time
       (*Coverage*, Results), against about 18,000 s for every test
     - about 14,500 s, at the cost of 4 cover point bins left to
       ``make coverage-all``
   * - The three top-level tests at P = 128 run in ``make test-long``
       (Long tests outside CI)
     - 1,591 s of wall time in the two-core run, and a two-core
       ``make test`` on RTL fa68a80 3,632 s of processor time in all. ``make test-long`` passed on
       commit e6fff1c
     - about 1,260 s
   * - The runner's limit per step counts processor time
     - Checked on small commands only
     - no processor time, no coverage step stopped for waiting
   * - A passing test deletes its data
     - 76 MB left of 1,599 MB written in ``make test``
     - no time, about 1.5 GB of disk

With every change in place the whole run took 7,871 s of processor time
and 66 minutes on two cores (see above). No test was shortened. The top-level tests spend much of
their beats in acquisition, the overflow tests need their first drop about
20,000 beats after the loop closes, the error counts of the BER tests set
their Poisson allowance, and the windows of the SOP tests set how far the
SOP turns. Halving the 13 measured superframes of ``top_16qam_threshold``,
whose beats after lock add only statistics, would save about 40 s of its
159 s, and ``top_16qam_threshold_recentre`` runs the same stimulus. The
simulator compiles a test in a small part of its run (see above), so
``make test`` keeps one call per test.

Options that skip Verilator's optional passes in the lint (``-fno-life``,
``-fno-localize``, ``-fno-combine``, ``-fno-subst``, ``-fno-split``,
``-fno-reorder`` and others) saved under 10 % at P = 32, ``-O0`` made it
longer (72 s against 53 s of processor time), because the modules are then
not inlined, and ``--verilate-jobs 2`` saved under 10 % of the lint of
chd_cdc at P = 32 (63 s against 67 s of processor time on the shared
machine). These options are not used.

.. list-table:: Processor time of single steps
   :header-rows: 1

   * - Step
     - Processor time
     - Memory that Verilator reports
   * - Verilator lint of ``chd_top`` at P = 16
     - 114 s
     - 1.8 GB
   * - Verilator lint of ``chd_cdc`` at P = 128
     - 483 s
     - 5.0 GB
   * - Verilator lint of ``chd_cpr`` at P = 128 and ``chd_mimo`` at P = 16
     - 128 and 50 s
     - 1.5 and 1.1 GB
   * - Verilator lint of ``chd_fe``, ``chd_tr``, ``chd_llr``, ``chd_mon``,
       ``chd_ctl``, ``chd_foe`` and ``chd_fsync`` at P = 128
     - 15.3, 2.3, 5.6, 1.4, 0.3, 12.6 and 16.6 s
     - 0.03 to 0.34 GB
   * - slang at P = 16 and 128, and the register header check
     - about 23 s
     -
   * - Coverage build of the top-level testbench at P = 16
     - 1,227 s
     - 2.9 GB peak
   * - Coverage build of the equalizer testbench with the tap preset bind
     - 608 s
     - 1.7 GB peak

The lint figures are those that Verilator printed in the two-core run of
commit 9450e66, and
the slang figure is the rest of the lint's processor time. The build of the
equalizer testbench ran on one shared core of this machine with one compile
job (``run_coverage.py --builds 1 --build-jobs 1``).

Known issues
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
     - Observed
     - Unit and section
   * - ``make perf``, ``uc3``
     - DP-16QAM from reset with the CD scan at 13.71 dB, seeds 31 to 40,
       and the return of signal with a new CD and offset for seeds 31 and 32
     - Frame lock and BER at most 2×10\ :sup:`-2` at beat 20,000
     - On RTL commits dc6f750 and c0ef037 every acquisition reports lock at beat 20,000,
       but seed 40 (-1,939 ps/nm, +0.89 GHz) reads a BER of
       2.220×10\ :sup:`-2` over the last four superframes before it. Seed 37,
       which failed on earlier RTL, now passes. The run is at 13.71 dB, where
       ``uc1`` needs 13.63 dB once settled (Performance runs, Results)
     - Not located
   * - ``make perf``, ``uc1``, ``uc4`` and ``uc7``, slip truth
     - The sweeps of ``uc1`` and ``uc4`` and the monitor parts of ``uc7``
       (seeds 71 and 72)
     - No criterion of these runs covers the count. Every real slip counted
       and corrected with at most 128 corrupted symbols, none invented, as
       for ``uc6``
     - On RTL commit dc6f750 ``uc1_plus`` misses 2 of 64 real slips.
       ``uc1_minus`` misses 8 of 91 and counts 4 with no real slip behind
       them. ``uc4_still`` misses 2 of 19. Each ``uc7`` part has one real
       slip after lock, counted, which corrupts 140 symbols on seed 71 and
       130 on seed 72 at 14 dB (Performance runs, Results). The BER and SNR
       criteria of the three runs pass
     - chd_fsync, not located. For the excursions over one pilot, chd_fsync
       or the slip truth, not settled, because ``carrier.txt`` does not
       hold carrier recovery's marginal flags (*Frame synchronizer*, Error
       rates)
   * - ``make perf``, ``uc7``, ``MON_SNR``
     - DP-16QAM with the CD scan, seeds 71 (1,398 ps/nm) and 72
       (-2,073 ps/nm), 14, 17 and 20 dB
     - ``MON_INPUT_SNR`` within 0.3 dB of the emulator's Es/N0, ``MON_SNR``
       reported
     - On RTL commit dc6f750 ``MON_INPUT_SNR`` reads within 0.10 dB of the
       emulator, and the Es/N0 taken from ``MON_SNR`` reads 0.6 to 1.3 dB
       (seed 71) and 1.0 to 1.7 dB (seed 72) below it, which is the SNR
       after the equalizer and carrier recovery (Performance runs, Results)
     - chd_mon, *Monitor* (Gap between the pilot SNR and the channel). Not
       a fault, because the criterion is met by ``MON_INPUT_SNR``
   * - ``fsync_false_slip_flags_p128``
     - 40 superframes of QPSK pilots at a bit error rate of 2×10\ :sup:`-2`,
       P = 128, spurious marginal flags on one sub-block in 370, no slip
     - No slip counted
     - 2 slips counted, a false two-pilot excursion on one output, with 156
       data symbols turned. Two spurious flags in neighbouring pilot
       intervals make the excursion cheap, and one of its pilots reads a
       quarter turn off by 672. The design and the model agree on every
       symbol and count
     - chd_fsync, *Frame synchronizer* (Error rates)
   * - ``top_16qam_threshold_recentre``,
       ``top_16qam_sop_rotation_recentre``, ``top_16qam_sop_fast_recentre``
     - The files of ``top_16qam_threshold``, ``top_16qam_sop_rotation`` and
       ``top_16qam_sop_fast`` at P = 16, seed 1, cut two superframes after
       lock, with ``MIMO_RECENTRE`` read at lock and after the cut
     - The model's shifts and count: 0 and 0, 0 and 0, 0 and -1, count 1
     - 0 and -1, 0 and -1, +1 and -1, count 1. Each output that differs has
       a model figure within 0.09 symbol of a rounding boundary, and on
       ``top_16qam_threshold``'s file the taps that the design read give
       its shifts (Equalizer re-centre).
       The long tests on these files pass every check of theirs
     - chd_mimo against the model, *Adaptive equalizer* (Re-centre). Not a
       fault located in the design
   * - ``top_commit_sweep_duty87``
     - P = 16, 87 % duty, DP-QPSK at 24 dB switched to DP-16QAM and back
       every 4 superframes, each switch committed at one of 16 delays after
       a tag update
     - Every superframe within the bound of ``top_commit_late`` (11 bit
       errors in 16QAM)
     - Every commit takes effect where the Shadow commit rule puts it, but
       the first 16QAM superframe after each switch carries 1 to 25 errors,
       and the three after it at most 3. Superframe 46 has 25, with one
       carrier slip counted. In a run with probes, chd_mimo's mean output power
       in superframe 46 averaged about 510,000 over beats 4 to 36 and
       600,000 over beats 37 to 47, against the 16QAM power of 655,360, and chd_cpr
       flagged marginal unwraps in beats 15 and 16, where the slip lies
     - chd_mimo, *Adaptive equalizer*. A transient of the equalizer's gain,
       not a late set. CMA on QPSK holds the output near a mean power of
       524,288, and the link keeps its power across the switch, so the
       first 16QAM beats reach the blind phase search and the demapper's
       decision levels about 1 dB low until CMA raises the gain


After an ADC saturation burst the chain keeps frame lock and delivers two
superframes at bit error rates of 0.30 and 0.50 before the pilot error
window of *Control unit* ends the lock. *Ports and registers* (Recovery after
ADC saturation) bounds this stretch and the time to clean traffic, and
``top_adc_saturation`` checks that bound at P = 16 only. The bound lets a
chain that keeps lock corrupt up to 9 superframes after the burst.
