Design review
=============

The architecture was reviewed against the requirements before any RTL was
written, and a second reading of the plan added five more cases (S1 to S5).
A review of the later changes to acquisition, slip decisions and layout added
C1 to C3.
Each row gives the case that failed, its severity, the fix now in the design
and the test or run that covers it. A row whose test does not exist yet says
so.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 28 26

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A cycle slip just after a pilot, corrected by a two-beat feedback loop,
       leaves about 315 symbols in the wrong quadrant at P = 128, and pilots
       compared on the corrected stream count one slip twice.
     - serious
     - Feed-forward slip correction in chd_fsync on the uncorrected stream,
       with the data held behind the pilot decisions.
     - ``fsync_slip`` (P = 16, 32, 128: slips just after and before a pilot, across a superframe boundary and a half turn, corrupted symbols and count), ``top_qpsk_cycle_slip``
   * - R2
     - In 16QAM mode a QPSK training word at average power sits 26.6° from
       middle-ring points, so blind phase search folds into a false π/2 unwrap.
     - serious
     - Training word and pilots on the 16QAM corner points, noise and SNR
       referred to pilot power.
     - ``cpr_qam`` and ``cpr_loop_qam`` (corner training word followed by data, phase continuous), ``top_16qam_fixed_cd``
   * - R3
     - At full beat rate a symbol clock 100 ppm fast exceeds the chain's
       capacity and overflows the gearbox again and again.
     - serious
     - The specification states the capacity limit. Overflow drops a beat,
       counts it and has its own status, and re-acquisition follows.
     - ``tr_gearbox`` (overflow drop, status and counter), ``top_qpsk_ppm_plus`` and ``top_qpsk_ppm_minus`` (87 % duty), ``top_qpsk_overflow`` (full rate at +100 ppm, overflow status, count and re-acquisition)
   * - R4
     - A shadow commit reaches the sample-domain units after the superframe
       has passed them, and a mode change hits symbols of the old superframe.
     - serious
     - Input and output beat tags, commit points announced ahead, every unit
       switching inside the QPSK-shaped training word.
     - ``fsync_mode``, ``fsync_commit``, ``top_commit_mode``, ``top_commit_locked``,
       ``top_commit_late`` (a commit after the issue window takes the next
       superframe), ``top_commit_sweep_duty87_p32`` and
       ``top_commit_sweep_duty87_p64`` (mode commits swept across the
       superframe at 87 % duty). ``top_commit_sweep_duty87`` at P = 16 fails
       as a known issue on a transient of the equalizer's gain after a switch
       to 16QAM, while every commit takes its tagged superframe
   * - R5
     - Re-seeding by plain conjugate reversal puts Y whole symbols away from X
       when X converged off-centre, and a common alignment then loses lock.
     - serious
     - Reflection about the X taps' energy centroid, per-output detection and
       deskew in chd_fsync, one word on both outputs treated as singular.
     - ``mimo_reseed`` (forced singular start), ``fsync_singularity``, ``top_qpsk_singular`` (both outputs on one polarization at the top level). Use case 4 over 50 seeded SOPs is ``make perf`` run ``uc4``, in which all 50 locked with their outputs on different polarizations on RTL 86455a7
   * - R6
     - Godard products over both band edges make det M real, and a band
       centred on N/4 loses the tone at ±2.5 GHz offset.
     - moderate
     - One band edge with signed indexing, wide enough for roll-off plus
       offset, timing error from Im(det M).
     - ``tr`` (S-curve at 0 and ±2.5 GHz and at DGD of T/2 with 45° SOP, P = 16, 32, 128)
   * - R7
     - At 2,400 ps/nm the chirp exceeds the 256-sample overlap unless the
       roll-off is small, and none was fixed.
     - moderate
     - Roll-off fixed at 0.1, H(k) carries the matched-filter magnitude and is
       zero out of band.
     - ``cdc_cd`` (residual dispersion of a chirped RRC signal). The ±2,400 ps/nm comparison at P = 128 is not run yet.
   * - R8
     - The stage rules allowed two CORDIC micro-rotations, two compare levels
       or a 16 × 16 multiply in one 1,739 ps stage.
     - moderate
     - One micro-rotation and one compare-select level per stage, multiplies
       over 12 × 12 across two stages.
     - ``make synth`` at P = 16, every unit met on RTL 9d3f67f, before the re-centre of chd_mimo (``syn/README.rst``)
   * - R9
     - Loop budgets were shorter than the stage counts their paths need.
     - moderate
     - Budgets of 32, 16, 20 and 64 beats, gains designed for them.
     - Loop-delay assertions in ``dv/bind/chd_tr_chk.sv`` and ``dv/bind/chd_mimo_chk.sv``, the loop-delay check of ``cpr_loop``, the front-end loop latency in ``fe_gsop``
   * - R10
     - A metric within half an LSB of zero rounds to LLR 0, whose sign
       disagrees with the hard decision.
     - moderate
     - Such a metric takes magnitude 1 with the hard decision's sign,
       saturation symmetric at ±31.
     - ``llr_qpsk``, ``llr_16qam``, ``llr_quiet`` and the sign assertion of ``dv/bind/chd_llr_chk.sv`` in every test that contains chd_llr
   * - R11
     - After a datapath soft reset the units run reset values while readback
       shows the written ones.
     - moderate
     - Every unit reloads the committed set in its first cycle after release
       (``chd_cfg_commit``).
     - ``fe_reset``, ``mimo_commit`` (commit pending across a soft reset), ``top_soft_reset_traffic``, ``top_reset_lock``
   * - R12
     - A software histogram access competes with the update for the single
       RAM port and either never completes or corrupts a count.
     - moderate
     - The access takes the next update slot, that sample is not counted.
     - ``mon`` (reads under full-rate traffic within 3 cycles, exact counts when frozen),
       ``top_hist_arbitration`` (reads and clears queued and held at the
       AXI4-Lite slave, each performed within its bound)
   * - R13
     - A transfer in the first cycle after ``rst_n`` rises reaches logic still
       held by the synchronizer.
     - moderate
     - Reset ends a stated number of edges after ``rst_n`` rises, ready is low
       until then.
     - ``top_reset`` (write, read and ADC beat at the first accepting edge after a hard and a soft reset), ``ctl``
   * - R14
     - Two units were said to compute the CD scan metric.
     - moderate
     - chd_tr owns the clock-tone metric.
     - ``tr`` (metric against the model), ``ctl`` (scan over a synthetic metric). The cold acquisition at P = 128 is ``make perf`` run ``uc3``, which has not run to its end
   * - R15
     - The full design is too large for flat synthesis and each unit at P = 16
       is past 40,000 cells.
     - moderate
     - Slice modules, three-multiply complex products, unit-by-unit layout.
     - ``make synth`` and ``make pnr`` (sizes and misses in README and ``syn/README.rst``)
   * - R16
     - The fast CI size cannot reach the use-case targets.
     - moderate
     - The test plan names where each target is measured, ``make perf`` runs
       P = 128.
     - The target table of ``doc/verification.rst``
   * - R17
     - A coefficient engine writing one bin per cycle makes the CD scan exceed
       the acquisition bound.
     - moderate
     - At least 32 bins per cycle, 64-beat integration.
     - ``cdc_change`` (64 bins per cycle, old coefficients until the swap). At P = 128 the scan took 6,004 beats in runs by hand of use case 3 (*Verification*, Findings) and 5,890 beats in the reference model (``make scan-sweep``).
   * - S1
     - At P = 128 and 100 ppm the timing phase turns 0.161 rad per beat, a
       stable proportional gain cannot capture it, and the integrator's drive
       reverses between about 30 and 91 ppm.
     - serious
     - Rate preload: with τ held in the clock step, chd_tr measures the
       beat-to-beat rotation of det M and loads the loop integrator before
       closing the loop.
     - ``tr_loop`` (preload and pull-in at ±100 ppm, P = 16, 32, 128), ``tr_chain_fast`` and ``tr_chain_slow``
   * - S2
     - In QPSK at BER 2×10\ :sup:`-2` two successive pilots agree on a wrong
       offset once per 1,300 pilots, and a real slip followed by one misread
       pilot corrupts about 191 symbols.
     - serious
     - A single-change test over an eight-pilot window of soft pilot values,
       with the data held to match. The computed false-slip rate is
       6.2×10\ :sup:`-9` per pilot.
     - ``fsync_false_slip`` (40 superframes of QPSK pilots at BER 2×10\ :sup:`-2`, no false slip where the two-pilot rule gives 22), ``fsync_slip``
   * - S3
     - A register write during a commit splits the set between units, and
       committing every superframe applies multi-register settings partly old.
     - serious
     - A commit request copies the shadow set into a frozen set that stays
       until the last unit has switched, a later request waits on a busy bit.
     - ``ctl`` (immediate and tagged commits, the freeze, the busy bit and a write during a commit)
   * - S4
     - A datapath soft reset loses a histogram read waiting in chd_mon, and
       the AXI4-Lite slave waits for ever.
     - serious
     - The histogram access path is reset only by ``rst_n``, and the slave
       ends an unanswered access with SLVERR after 32 cycles.
     - ``mon`` (read across a soft reset), ``ctl`` (histogram time-out and late answer)
   * - S5
     - The outcome of a step timeout was undefined, and retrying the step after
       the dispersion changed under a short dark gap never relocks.
     - serious
     - Any step timeout sets a sticky status bit and restarts from the first
       step (the centring step while it is enabled, otherwise the CD scan, or
       the clock step with the CD fixed), taps and loops reset. A timeout of
       the centring step keeps the centre reached and goes on to the next
       step.
     - ``ctl`` (a step timeout restarts from the CD scan, or the clock step with the CD fixed, and a centring timeout goes on to the next step)
   * - C1
     - Carrier at +10 bins with the centre at 0: the upper band-edge window
       sits on the flat part of the spectrum and is the stronger one, so
       stepping toward the weaker edge runs away, and a return from loss of
       signal with the offset's sign flipped starts from a stale centre.
     - serious
     - The centre search steps one bin toward the stronger window, stops when
       the imbalance changes sign and restarts from bin 0 on every entry of
       the centring step, which is now the first step of the sequencer.
     - ``cdc_search_minus``, ``cdc_search_zero`` and ``cdc_search_plus`` at P = 16, 32 and 128 (the centre's path logged), ``make centre-sweep`` (40 seeds at each size and offset in the model), ``cdc_search_return``, ``top_los_flip``, ``ctl``, ``tr_chain_cd`` and ``tr_chain_cd_centre_late``
   * - C2
     - A phase-noise burst slips +π/2 just after a pilot and back before the
       fifth, so no eight-pilot window holds more than four rotated pilots and
       a one-change test neither corrects nor counts either slip. A slip
       3 symbols after a pilot whose next pilot is misread is corrected a
       pilot late.
     - serious
     - A four-state quadrant trellis over the soft pilot metrics of the
       window, several changes allowed, a change located at a sub-block that
       chd_cpr flags as marginal, the data held for the whole window.
     - ``fsync_burst`` at P = 16, 32 and 128 (excursions over one to four pilots, slips 0 to 8 symbols after a pilot, at the QPSK threshold SNR, against the model), ``fsync_burst_count`` (82 of 82 slips counted at P = 16), ``cpr_marginal`` and ``cpr_marginal_noise`` at P = 16 and 128, ``fsync_false_slip``, ``fsync_false_slip_flags`` and ``fsync_false_slip_flags_p32`` (spurious flags, no slip), ``fsync_false_slip_flags_p128`` (known issue: 2 false slips)
   * - C3
     - A per-symbol cut of chd_mimo for layout leaves a remainder with about
       19,000 gradient inputs and crosses the CMA loop twice, and the size
       estimate missed that chd_mimo alone is about 21 million cells at
       P = 128.
     - moderate
     - Units within the 400,000 cells of one layout run are laid out whole.
       chd_fe, chd_cdc, chd_cpr and chd_mimo are laid out in parts, each part
       within that limit: blocks laid out alone (a lane of chd_fe, the
       transforms and bin groups of chd_cdc, the coarse and fine stages of
       chd_cpr's blind phase search, the filter groups and per-filter
       updates of chd_mimo) and placed as macros in the unit, whose own
       logic is laid out around them. The crossings between the parts are
       not registered on both sides.
     - ``make pnr`` at P = 16 on RTL 7284ac1: the six other units whole and
       chd_fe in parts meet every check. chd_cpr and chd_cdc miss setup
       around their blocks (by 128.7 and 718.8 ps at the slow corner, and
       chd_cdc recovery by 336.2 ps), with every block clean and every part
       equivalent to its RTL. chd_mimo's blocks meet every check, and the
       unit around them has no result (README, Known issues, Layout
       misses). ``make synth SYNTH_SIZES=128 SYNTH_HIERARCHY=kept`` (all ten
       units, seven of them on RTL older than 7284ac1, see
       ``syn/README.rst``)

Review of the RDE rings, the sliding slip trellis and the delay-line RAMs (after the second build)
--------------------------------------------------------------------------------------------------

A review of three later changes (RDE tracking by default with rings raised by
the pilot noise estimate, the sliding slip trellis of chd_fsync and the
delay lines held in RAM) added the rows below.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 28 26

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - At P = 128 and full rate two pilots per polarization arrive every
       cycle, and two chained add-compare-select steps are about six stages
       of logic in one cycle. One step per cycle falls a pilot behind every
       beat. The hold must also cover the pilot interval before the deciding
       pilot, so 8 beats is too few.
     - serious
     - The branch metrics of the beat's two pilots are combined ahead of the
       loop into one two-pilot transition per state pair, and the loop does
       one four-way step per cycle with the penalties added in advance and
       wrap-around metrics. The hold is 9 beats at P = 128, and the latency
       200 cycles plus 1 + 12 beats (the look-ahead of chd_cpr and
       chd_fsync).
     - ``make synth`` of chd_fsync at P = 128, flat, with 63 ps of slack
       (*Frame synchronizer*, Size and timing), the hold and look-ahead by
       ``make test``, where every chd_fsync unit test but ``fsync_mode``
       checks the first valid output step (``fsync_acquire_p128``,
       ``fsync_slip_p128`` and ``fsync_hold_bubbles_p128`` at P = 128). The
       latency is reported by ``make perf`` and has not been measured at
       P = 128 on this design
   * - D2
     - After a gearbox overflow drops a beat in 16QAM, chd_llr compares
       pilots with the wrong known values until chd_fsync notices, estimates
       noise at about twice the pilot power and hands it over, or a loss of
       signal mid-superframe leaves half the pilots as noise. Rings raised by
       that much settle the output 2.3 to 5.3 dB hot, past chd_foe's and
       chd_cpr's ring classes, and the receiver may never lock again.
     - serious
     - The estimate handed to chd_mimo carries a valid bit, set only by a
       16QAM superframe spent wholly in frame lock with at most 31 pilot
       errors, its value clamped to 10 to 30 dB Es/N0, and cleared on loss of
       lock, a beat below the loss-of-signal threshold, gearbox overflow, soft
       reset, a mode change and every entry into acquisition. chd_mimo runs
       CMA while it is clear (Demapper, section Ring offset for the
       equalizer).
     - ``top_16qam_overflow`` (gearbox overflow in 16QAM at full rate and
       +100 ppm) and ``top_16qam_los`` (loss of signal mid-superframe in
       16QAM), each locking again within the bound with RDE resuming, with
       the ring loop checker ``dv/bind/chd_ring_chk.sv``, and ``llr_ring``
       (the valid bit against the rule cycle by cycle), all in
       ``dv/tests.list``
   * - D3
     - A delay line on two alternating single-port banks reads and writes
       the same bank in the same beat whenever the hold is even, and after a
       reset the RAM returns stale or unknown valid and start bits.
     - serious
     - A two-port wrapper on the 1R1W register-file macros, tiled across the
       width, with a flop fallback at 4,096 bits and below. The RAM holds
       data only. Each beat's control bits and settings stay in reset flops
       beside it, and a fill count forces the read data to zero until the
       line is full.
     - chd_fsync unit tests at P = 16, 32 and 128 with bubbles
       (``fsync_acquire``, ``fsync_commit``, ``fsync_mode`` and
       ``fsync_clear`` run with bubbles, and ``fsync_hold_bubbles`` runs
       30 % bubbles through a soft reset and a reset in lock), the fill and
       unknown-bit checks of the unit testbench after every reset, and the
       from-X netlist reset check (``make gate``)
   * - D4
     - With chd_fsync eight or more beats deep, a commit switching
       differential decoding or the mode at symbol 0 either leaves the last
       beats of the old superframe decoded with the new setting or scores
       the new superframe's pilots with the old.
     - serious
     - The committed settings load as symbol 0 of the new superframe enters
       the hold line and travel through it beside each beat, so scoring
       switches on entry and the decoder and mode field on exit.
     - ``fsync_commit``, ``fsync_diff`` and ``fsync_mode`` at P = 16, 32 and
       128, and ``top_commit_diff_mode`` (a commit of differential decoding and
       of the mode under traffic, bit-exact LLRs against the model across
       the boundary), written from the specification on its own branch
   * - D5
     - Taking slip truth by majority per pilot interval calls a slip-and-return
       inside one interval two slips that no pilot can see, and misses an
       excursion that crosses one pilot but is a minority in both intervals.
     - serious
     - Truth per 8-symbol sub-block by correlation with the transmitted
       symbols. A counted slip is a change of offset between consecutive
       pilots, and excursions between two pilots (at most 63 symbols) are
       stated as uncounted and reported.
     - Use case 6 at P = 128 (``make perf RUNS=uc6``), ``top_16qam_slip_bursts`` (P = 16) and ``top_16qam_slip_bursts_p128``.
       On RTL fa68a80 use case 6 failed on one excursion of output X
       across a single pilot, which the truth counts as two slips and
       chd_fsync did not count. Whether such an excursion should be counted
       depends on carrier recovery's marginal flags, which the carrier log
       does not hold. On RTL dc6f750 use case 6 passes, with all 7 real
       slips after lock counted and none invented (*Verification*,
       Performance runs, Results)

Review of the equalizer's row test
----------------------------------

The singularity test gained a second condition, that the equalizer's rows
are parallel at zero frequency (*Adaptive equalizer*, Singularity). The case
that led to it and the cases that a review of the change could show are
below. The review worked them in an integer model of the equalizer written
from the specification, not in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 28 26

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - Both polarizations carry the same data symbols, each with its own
       training word and pilots. The outputs of a separated equalizer are
       then correlated at zero lag, so every window declares a singularity
       and Y is re-seeded about every 70 beats. Y's error power stays about
       ``CMA_THRESHOLD``, the CMA step never sees 256 converged beats in a
       row, and acquisition restarts without end.
     - serious
     - A correlated window is a singularity only when the two rows of the
       equalizer are parallel at zero frequency as well, which does not
       depend on the data. chd_fsync's word test is unchanged, and so are
       the CMA step's exit and the frequency guard.
     - ``top_qpsk_same_data`` (fails on the RTL before the change, locks
       after 2,173 ADC beats with no re-seed after it), ``mimo_same_data``
       (correlated windows, no re-seed), ``mimo_reseed`` (a genuinely
       singular start is re-seeded), ``mimo_rows`` (the row test against the
       model), ``top_qpsk_singular``
   * - E2
     - With the same data on both polarizations the received field is of
       rank one apart from the training words and pilots, so CMA's noise
       term pulls both rows toward one polarization. In the review's model
       the rows became parallel and Y was re-seeded after 479 to 1,359
       beats at 8 to 14 dB and in 18 of 24 runs at 12 and 20 dB with 50 ps
       DGD and 1.5 dB PDL, again every 430 to 1,411 beats, each re-seed
       holding Y's error power near 7,000 for 50 to 100 beats. In the track
       step each such re-seed corrupts Y's data.
     - serious
     - None. The equalizer separates the polarizations blindly, which
       needs independent data symbols on them, so the specification
       requires them (*Framing and modulation*, Superframe). With the same
       data on both polarizations the receiver need not lock or hold lock.
     - No test. ``top_qpsk_same_data`` runs at 22 dB without DGD, where
       no re-seed happens
   * - E3
     - When one row is far weaker than the other, the common shift leaves
       ``Ey'`` or ``Ex'`` at zero, and a nonzero ``D'`` (a floored -1 among
       them) then passes the strict comparison.
     - minor
     - None. Listed in Known issues.
     - No test
