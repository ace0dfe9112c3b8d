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
       to a file for the Python checker. A gap of more than 64 idle cycles
       is taken as a new lock.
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

A test can place two harnesses side by side. The parameter ``FilePrefix``
names the output files of the second one, so that both can write into one
data folder. The harness task ``note`` appends a named value to
``notes.txt``, which the Python checker reads, and ``start_chain`` and
``end_chain`` split a chain run so that a test can act in the middle of the
traffic.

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
and 8-bit quantization. Every draw comes from the seed. For the corner cases
it can also add carrier phase jumps held to the end of the file, cut the
signal in a window (the noise stays) and scale the lanes by a factor in a
window ahead of quantization, each placed by its symbol in the transmitted
stream.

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
pages and leaves out their rounding and saturation. It takes the reset values of the
control registers that drive the steps: the fine frequency loop shifts
``kp_shift`` 4 and ``ki_shift`` 7, the CMA exit threshold of the mode (4,096
for QPSK, 5,200 for 16QAM) and the clock hold of 1,088 beats.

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
       before the previous one
     - Fixed-point formats and clip counters
   * - chd_cdc
     - *Dispersion compensation*, overlap-save with the dispersion phase, the
       delay term, the fixed delay of ``S/2`` samples and the
       root-raised-cosine magnitude
     - The coefficient engine, the phase table and band centring, which
       stays off (``CDC_CONTROL.centre_enable`` 0) in every top-level test
   * - chd_fft
     - NumPy's FFT stands in for the scaled transform
     - Stage scaling and saturation
   * - chd_tr
     - *Timing recovery*, the det M detector, PI loop, slips, gearbox, the
       windowed rate preload and the lock detector
     - The log-magnitude arithmetic, the divider and the arctangent
       approximation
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
     - The score tables
   * - chd_fsync
     - *Frame synchronizer*, differential detection, rotation at the peak,
       per-polarization alignment, the quadrant trellis over eight pilot slots
       with the marginal flags of carrier recovery, and differential decoding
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

Reference results
~~~~~~~~~~~~~~~~~

The model's own figures on the sample files of the chain tests at P = 16
(seed as in ``dv/tests.list``) are below. They come from
``reference.chain_ber``, which the check of each chain test calls, run on the
files that the test's generator writes. The first superframe after frame
lock is left out.

.. list-table::
   :header-rows: 1

   * - Sample file
     - Channel
     - Bit errors
     - Timing slips
   * - ``top_qpsk_fixed_cd``
     - DP-QPSK, 10 dB
     - 132 in 128,016 (1.0×10\ :sup:`-3`)
     - 0
   * - ``top_qpsk_duty87``
     - DP-QPSK, 10 dB
     - 104 in 96,012 (1.1×10\ :sup:`-3`)
     - 0
   * - ``top_qpsk_hisnr_fixed_cd``
     - DP-QPSK, 20 dB
     - 0 in 128,016
     - 0
   * - ``top_16qam_fixed_cd``
     - DP-16QAM, 20 dB
     - 108 in 256,032 (4.2×10\ :sup:`-4`)
     - 0
   * - ``top_qpsk_ppm_plus``, ``top_qpsk_ppm_minus``
     - DP-QPSK, 20 dB, ±100 ppm
     - 0 in 96,012 and 0 in 128,016
     - 15 and 16

At 10 dB Gray QPSK has a bit error rate of 7.8×10\ :sup:`-4`, so the
model's loss there is about 0.2 dB. At ±100 ppm the model preloads 0.0031
and -0.0032 sample per beat against a drift of 0.0032. The 16QAM model runs
CMA only, because it leaves out RDE, and reaches the bit error rate of Gray
16QAM at 17.2 dB on the 20 dB file.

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
   * - ``top_16qam_fixed_cd``
     - The chain of ``top_qpsk_fixed_cd`` in DP-16QAM at 20 dB Es/N0 with
       ``CMA_THRESHOLD`` at 5,200, all four bit positions compared, the bound
       taken from Gray 16QAM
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
   * - ``top_capture_backpressure``
     - Two chains on one sample file, one of them taking a capture of 64
       beats from every tap into a memory that stalls 60 % of AW and W
       cycles. Every capture starts 64 bytes short of a 4 KB boundary and
       must end with ``capture_done`` in ``MON_STATUS`` and ``IRQ_STATUS``,
       every byte written and no error. The two LLR files must be identical
       cycle for cycle, and each ADC capture must be a run of consecutive
       beats of the file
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
   * - ``top_adc_saturation``
     - The lanes at eight times their level for 2,000 symbols. Each
       ``FE_CLIP_COUNT`` equal to the rail samples in the file, lock at the
       end, at least two superframes after the burst and at most 16 bit
       errors in every superframe away from it
   * - ``top_qpsk_p128_short``
     - The chain of ``top_qpsk_fixed_cd`` at P = 128 with 800 ps/nm over
       3,072 beats. It is not in ``dv/tests.list`` because a P = 128 top-level
       run takes about three minutes, so you run it by hand. It passed by
       hand: lock after 2,072 beats, BER 1.0×10\ :sup:`-3` against a model
       bound of 1.3×10\ :sup:`-3`, latency 187 cycles

The chain tests at 20 dB separate the datapath from the acquisition limit at
10 dB, and the corner-case tests use 20 dB so that a lost symbol or a slip
stands out against the noise. Each is self-checking in the simulator (lock,
framing, counters) and in its ``check.py`` (decoded bits).

Every top-level test passes except ``top_soft_reset_traffic``, which is
listed as a known issue in ``dv/tests.list`` (see Known issues). ``top_random_init`` runs with seed 2,
whose start state once exposed an interrupt that was high in reset.

.. list-table:: Chain test results at P = 16
   :header-rows: 1

   * - Test
     - Frame lock after
     - Result
   * - ``top_qpsk_fixed_cd``
     - 3,182 beats
     - 1.2×10\ :sup:`-3` against a bound of 1.5×10\ :sup:`-3`, latency
       198 cycles
   * - ``top_16qam_fixed_cd``
     - 3,182 beats
     - 1.3×10\ :sup:`-4` against a bound of 6.2×10\ :sup:`-4`
   * - ``top_qpsk_ppm_plus``, ``top_qpsk_ppm_minus``
     - 2,760 and 2,660 beats
     - no bit error, 16 and 15 timing slips
   * - ``top_qpsk_cycle_slip``
     - 3,042 beats
     - 8, 0, 32 and 15 corrupted symbols for the four slips,
       ``FSYNC_SLIP_COUNT`` 10
   * - ``top_commit_locked``, ``top_commit_mode``
     - 3,182 beats
     - the new configuration from the first superframe after the commit
   * - ``top_adc_saturation``
     - 3,182 beats
     - two corrupted superframes after the burst, then loss of lock and
       lock again, clip counts exact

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
beats, CMA until ``error_power`` is below 4,096 (5,200 in 16QAM), a 32-beat
FOE hold, one cycle of ``coarse_load``, a wait for ``coarse_done``, then the
fine loop and chd_cpr released for 32 beats before the frame search. In 16QAM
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
  in QPSK, with ``error_power`` below the CMA threshold over the last 1,000
  beats,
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

Note that at the QPSK nominal level ``error_power`` rises from zero after
reset and is still below 4,096 when the CMA step first tests it, so the CMA
step can end after 32 beats of adaptation, well before the equalizer has
converged. The coarse window then overlaps the rest of the convergence, in
which the common phase of the taps still drifts, and this drift enters the
coarse estimate as frequency. A floating-point estimate on the logged
equalizer output of ``rx_chain_minus`` moves by about 10\ :sup:`-4` turn per
symbol when the window is shifted by 10 beats, which is why that test's coarse
error is close to its limit. The fine loop pulls such an error in, so lock and
bit errors are not affected.

Use-case targets
----------------

The targets are those of the requirements. Each row names the make target
and the test that measures it, and what it has shown at P = 16 so far.

.. list-table::
   :header-rows: 1

   * - Use case
     - Target
     - Where it is measured
   * - 1, DP-16QAM at full rate
     - 2M symbols with no overflow, output symbols equal to input samples / 2
       after slips, SNR at BER 2×10\ :sup:`-2` within 1.0 dB of Gray 16QAM
       and 0.3 dB of the model
     - ``make test``, ``top_16qam_fixed_cd`` checks the model bound at
       20 dB only. The SNR at the target BER is not yet measured, because
       ``make perf`` has no 16QAM sweep yet
   * - 2, DP-QPSK, with and without differential decoding
     - Same channel and bounds as use case 1
     - ``make perf`` (``dv/perf/run_perf.py``, P = 128, fixed dispersion).
       Run, but not measured, because the timing loop does not lock at most
       points (see Performance runs)
   * - 3, cold acquisition
     - Lock and case 1's BER within 20,000 beats from reset with random CD,
       SOP and offset, and again after loss of signal with a new CD
     - Not yet measured. ``top_los`` covers the loss and return with the
       same fixed dispersion only
   * - 4, polarization transients
     - 100 krad/s SOP rotation adds at most 0.5 dB with no loss of lock, no
       singular convergence over 50 seeded SOPs
     - Not yet measured (the emulator has the rotation, no test uses it)
   * - 5, clock offset ±100 ppm
     - Slips with no lost or repeated symbol at the LLR port
     - ``make test``, ``top_qpsk_ppm_plus`` and ``top_qpsk_ppm_minus``
       (P = 16, 87 % duty): no lost or repeated symbol, 16 and 15 slips. Not
       yet measured at P = 128
   * - 6, cycle slips from phase-noise bursts
     - At most 128 corrupted symbols per slip, every slip counted
     - ``make test``, ``top_qpsk_cycle_slip`` (P = 16, phase jumps rather
       than noise bursts): at most 32 corrupted symbols per slip, every slip
       counted. ``fsync_burst``, ``fsync_burst_p32`` and ``fsync_burst_p128``
       (the frame synchronizer alone, excursions over one to four pilots at
       the QPSK threshold SNR, flags placed by the test): at most 53, 41 and
       70 corrupted symbols per slip, and 80, 80 and 84 slips counted against
       82 injected, so not every slip is counted (``fsync_burst_count``,
       known issue). Noise bursts through carrier recovery are not yet
       measured
   * - 7, monitoring and capture
     - SNR within 0.3 dB and CD within ±100 ps/nm of the emulator, captures
       complete under AXI4 backpressure with the LLR output unchanged
     - ``make test``, ``top_capture_backpressure`` for the capture half:
       captures complete under backpressure and the LLR output is identical.
       The SNR and CD figures have no test yet

Performance runs
~~~~~~~~~~~~~~~~

``make perf`` sweeps DP-QPSK at use case 2's channel (2,400 ps/nm, 50 ps
DGD, 1.5 dB PDL, 2.5 GHz offset, 500 kHz linewidth) over 5 to 8 dB at
P = 128, with and without differential encoding, and interpolates the SNR at
BER 2×10\ :sup:`-2` for the model and for the design. You can run the model
half alone with ``python3 dv/perf/run_perf.py --reference-only``, which then
exits non-zero because the design targets were not measured.

Both halves have been run with seed 1 and 40 superframes per point. A design
point takes one to three minutes.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Plain, model
     - Plain, design
     - Differential, model
     - Differential, design
   * - 5 dB
     - no timing lock
     - no timing lock
     - no timing lock
     - 9.0×10\ :sup:`-2`
   * - 6 dB
     - no timing lock
     - no timing lock
     - 5.8×10\ :sup:`-2`
     - no timing lock
   * - 7 dB
     - 1.7×10\ :sup:`-2`
     - no timing lock
     - no timing lock
     - no timing lock
   * - 8 dB
     - 8.4×10\ :sup:`-3`
     - no timing lock
     - 1.6×10\ :sup:`-2`
     - no frame lock (FOE step at the end)

The clock hold of 1,088 beats leaves 1,472 of the 2,560 beats of a point
for the other steps and the measurement, so each figure rests on only 160,000
to 224,000 bits. At four points the model's timing lock detector never sets.
The plain sweep does not bracket BER 2×10\ :sup:`-2`, because no point below
7 dB locks. The differential sweep brackets it between 6 and 8 dB and
interpolates 7.67 dB from those two points alone, where Gray QPSK needs
6.25 dB. The design stays in the clock step at six of the eight points, with 10 to
35 timing slips at zero clock offset, and neither of its sweeps brackets the
target. Use case 2 is therefore not measured, for the model or the design,
until the timing issue below is resolved (see Known issues).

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
     - The chain tests require consecutive received superframes to be
       consecutive transmitted ones, ``top_qpsk_ppm_plus`` and
       ``top_qpsk_ppm_minus`` also at most 16 bit errors in each, which a
       lost or repeated symbol far exceeds, and a timing slip count that
       matches the clock offset
   * - LLR sign equals the hard decision
     - In part: nonzero on data symbols at the port. The decision is internal,
       so the sign rule itself is left to a bound unit checker
   * - Phase continuous across beats
     - Not yet written at the top level
   * - A slip in the same block as the training word
     - ``top_qpsk_cycle_slip`` (a carrier slip inside the training word).
       A timing slip placed there is not yet written
   * - A pilot straddling a beat edge after a slip
     - Not yet written
   * - Both equalizer outputs locking to one polarization
     - Not yet written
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
     - ``top_reset``

Known issues
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
     - Observed
     - Unit and section
   * - ``top_soft_reset_traffic``
     - DP-16QAM at 20 dB, -300 ps/nm fixed, soft reset of 20 cycles in lock
     - After lock returns, the bit error rate of the first lock (the
       reference bound is 6.2×10\ :sup:`-4`)
     - Lock returns after 3,360 beats with the mode port at 16QAM, but every
       later superframe has 3,200 to 4,100 bit errors in about 64,000 bits,
       against 22 before the reset. A commit written after the release
       changes nothing. Seeds 2 and 3 of the same test relock cleanly, and so
       do QPSK at -300 ps/nm and 16QAM at 100 ps/nm with seed 1, so the
       chain can lock into a degraded 16QAM state rather than missing a
       configuration reload. The equalizer output shows the cause. After
       the reset the X output converges in the CMA step but the Y output
       does not, and the error power of both outputs together falls below
       ``CMA_THRESHOLD.error_power_16qam`` once X has converged. The
       radius-directed update then starts on a half-converged Y, whose power
       falls from about 510,000 to 240,000 over 3,300 beats while X stays at
       the 16QAM target. With the threshold at 4,900 the CMA step ends only
       3 beats later, yet Y converges, so a relock depends on how far Y has
       got when the radius-directed update starts
     - chd_ctl and chd_mimo, *Control unit* (Acquisition sequencer, the CMA
       exit) and *Adaptive equalizer* (Error power)
   * - ``make perf``
     - Use case 2's channel (2,400 ps/nm, 50 ps DGD, 1.5 dB PDL, 2.5 GHz)
       at 5 to 8 dB, P = 128, no clock offset
     - Timing lock at every point
     - The design never leaves the clock step at six of the eight points,
       with 10 to 35 timing slips. The model of *Timing recovery* never sets
       lock at four of them. With a clock hold of 32 beats, at 8 dB without differential
       encoding, it preloaded 0.011 sample per beat, its lock average stayed
       negative and it slipped 20 times in 2,560 beats. With 1 GHz offset, or
       2.5 GHz without DGD and PDL, the same channel locks
     - chd_tr, *Timing recovery* (Rate preload, Lock detector)
   * - ``fsync_burst_count``
     - The phase excursions and slips of ``fsync_burst`` at a bit error rate
       of 2×10\ :sup:`-2`, P = 16, seed 1
     - Every injected slip counted (82)
     - 80 counted. Two single-pilot excursions are missed and one is read as
       a half turn and back, because one pilot of evidence at this SNR
       cannot always outweigh the change penalty, even a flagged one. The
       design and the model agree on every symbol and count
     - chd_fsync, *Frame synchronizer* (Offset decision, Error rates)

After an ADC saturation burst the chain keeps frame lock and delivers two
superframes at bit error rates of 0.32 and 0.49 before the pilot error
window of *Control unit* ends the lock. The test allows this stretch, since
no page bounds it.
