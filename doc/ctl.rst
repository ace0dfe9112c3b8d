Control unit (chd_ctl)
======================

chd_ctl holds everything that software sees: the AXI4-Lite slave, the
register file, the interrupt, the commit of the shadow register set and the
acquisition sequencer that drives the units' live controls. The ports,
register map, reset rules and the outcome of colliding requests are given in
the port and register specification (Ports and registers). This page covers
how the unit is built and how the sequencer steps.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``chd_ctl``
     - Wiring, mapping of the frozen set and the live registers onto the unit ports
   * - ``chd_ctl_axil``
     - AXI4-Lite channels, one holding slot per address channel, histogram access
   * - ``chd_ctl_regfile``
     - Shadow and live registers, address decode, refusal checks, read multiplexer
   * - ``chd_ctl_commit``
     - Frozen set, commit requests, busy and waiting flags
   * - ``chd_ctl_seq``
     - Acquisition sequencer, loss-of-signal and loss-of-lock detection
   * - ``chd_ctl_irq``
     - Event detection on the status inputs, sticky status, interrupt output
   * - ``chd_ctl_pkg``
     - Register set types and reset values
   * - ``chd_ctl_reg_pkg``
     - Register addresses, select bits and write access, generated from the
       specification table by ``sw/gen_regs_header.py``, which also writes
       ``sw/chd_regs.h``

AXI4-Lite slave
---------------

Each address channel and the write data channel has one holding slot. A slot
fills on its handshake and empties when its request completes, and its ready
is high when the slot is empty or empties in the same cycle. A register
access completes in one cycle once its slots are full and its response slot
is free, so the write and read paths each sustain one access per cycle. All
three readies and both response valids are gated by ``rst_n``, which is the
synchronized reset, so no request is taken and no response is shown before
the synchronizer releases, whatever state the flops powered up in.

Histogram accesses share one request port to chd_mon. Only one is
outstanding. An access starts only when its response slot is free or frees in
the same cycle, so a response that the master holds never keeps the port
busy. When a read and a write can both start, the read goes first and the
write is marked as passed over. A write passed over starts next, and a read
goes ahead of it again only while the write's own response slot is held. The
access waits for chd_mon's one-cycle response, and after 32 cycles without a
response it completes with ``SLVERR``. The request port then stays closed
until the owed response arrives or for 32 more cycles, and a response in
that time is dropped.

Register file
-------------

The shadow set holds one copy of every unit's ``*_cfg_t``. A write to
``MODE`` updates the mode field of chd_mimo, chd_foe, chd_cpr, chd_fsync and
chd_llr and the differential-decoding field of chd_fsync and chd_llr
together, so the copies never disagree.

Each address is decoded into one select bit per register in the cycle its
handshake completes, alongside the slot that holds it, so the cycle that
performs the access starts from registered selects. A write also registers
whether its register is writable. In the cycle that performs a write, every
register forms its own old value with the strobed bytes replaced, and each
refusal check reads only its own register's value. The error, the accept and
the register enables then follow from the selects without an address compare
or a wide multiplexer. Command bits are decoded as one-cycle pulses in the
cycle the write completes. ``counter_clear`` and ``capture_start`` leave the
unit through a register, one cycle later.

The read multiplexer is an AND-OR of the register words under the registered
selects. It takes status straight from the status ports, so a read returns
the status as it stood in the cycle before the read was performed.

Commit control
--------------

.. list-table::
   :header-rows: 1

   * - State
     - Action
     - Next state
   * - Idle
     - A waiting request is issued unless the datapath soft reset is set.
       Out of lock the frozen set takes the shadow set and an immediate
       request is sent. In lock, once chd_fsync's tag is far enough ahead of
       chd_fe's beat count (Ports and registers, section Shadow commit), the
       frozen set takes the shadow set and a request with that tag is sent.
     - Immediate or Tagged
   * - Immediate
     - ``commit_busy`` is high for this one cycle, in which the request is
       presented.
     - Idle
   * - Tagged
     - The frozen set is held. When frame lock falls, the same set is sent
       again as an immediate request.
     - Idle one cycle after chd_fsync reports a superframe ``COMMIT_HOLD``
       superframes past the committed one, Immediate on loss of lock, Idle on
       soft reset

The hold in beats and the distance from the committed tag to chd_fsync's
current tag are registered before they are compared, which is why the
tagged state ends one cycle after the tag is reported. The distance of the
first tagged cycle still belongs to the previous tag and is not used.

chd_fe's beat count (``fe_ctl_in_beat``) is registered on entry. The next
stage registers chd_fsync's tag together with whether its input beat number
leads the registered count by at least 8 beats, and a tagged request carries
that registered tag, so it is always the one that was checked. The margin is
a power of two, so the compare is the sign and an OR of the upper bits of one
subtraction. Every unit compares the pending tag for equality, and a tag that
a unit has already passed would load only when the 16-bit beat number comes
round, so the request must reach chd_fe before the tagged beat does.

Each unit's ``chd_cfg_commit`` holds the active copy and reloads the frozen
set after any reset, so the frozen set is the one place where a
configuration lives between commits.

Acquisition sequencer
---------------------

The sequencer counts beats from ``power_valid`` of chd_fe and samples every
status input it uses through one register. Each step begins with a hold
phase in which its own loop is held in reset. The hold lasts ``SETTLE_BEATS``
beats, except in the clock step, where it lasts ``CLOCK_HOLD`` beats. The
CMA, FOE and frame steps test their exit condition only after a further
``SETTLE_BEATS`` beats, so a stale status from before the reset cannot end
the step. The clock step needs no such delay, because chd_tr clears
``locked`` on a loop reset and while the loop is disabled. The centring step
tests ``centre_done`` from the second beat of its run phase, because the flag
of the previous search still reads high for two cycles after a new search
starts.

.. list-table::
   :header-rows: 1

   * - Step
     - Phases
     - Exit
     - Next
   * - 0 idle
     - Entered when ``SEQ_CONTROL.enable`` is 0, during a soft reset and while
       waiting for signal
     - ``enable`` set (or signal back)
     - First step
   * - 7 centring
     - Hold, then run with ``cdc.centre_search`` high, which restarts
       chd_cdc's centre search from bin 0
     - chd_cdc's ``centre_done``
     - CD scan, or clock while ``cd_fixed`` is set
   * - 1 CD scan
     - For each point: settle (``SETTLE_BEATS`` beats counted only while
       ``coef_busy`` is low), integrate bits 23:8 of ``metric`` over
       ``INTEGRATE_BEATS`` cycles with ``metric_valid``, compare. Coarse points
       run from -2,600 to +2,600 ps/nm in steps of 200, then fine points in
       steps of 20 from 100 below to 100 above the best coarse point, clipped
       to the range.
     - Last fine point done, the setting stays at the best fine point
     - Clock
   * - 2 clock
     - Hold (loop reset, ``loop_enable`` low) for ``CLOCK_HOLD`` beats counted
       while ``coef_busy`` is low, one cycle of ``rate_preload``, then
       ``loop_enable``
     - ``tr.locked``
     - CMA
   * - 3 CMA
     - Hold (``tap_reset``), then ``update_enable``
     - The error power of each output below ``CMA_THRESHOLD.error_power`` in
       QPSK mode, or below ``error_power_16qam`` in 16QAM mode, on 256
       consecutive beats
     - FOE
   * - 4 FOE
     - Hold (FOE loop reset), one cycle of ``coarse_load``, a wait for
       ``coarse_done``, then ``fine_enable`` for ``SETTLE_BEATS`` beats
     - Fine phase settled, unless the frequency guard rejects the estimate
     - Frame
   * - 5 frame
     - Hold (``search_restart``), then search
     - ``fsync.locked``, unless the frequency guard rejects the estimate
     - Track
   * - 6 track
     - ``llr.frame_locked`` high
     - None
     - Stays

The best point is the first one with the largest integrated metric. The scan
has 38 points, and each costs about 156 beats at full rate (the coefficient
run, ``SETTLE_BEATS`` and ``INTEGRATE_BEATS``). The nearest coarse point is at
most 100 ps/nm from the dispersion, and the fine points reach 100 ps/nm
either side of the best coarse point. ``make scan-sweep`` runs the reference
model's centre search and then its scan on the cold links of use case 3
(seeds 31 to 40) at P = 128, with this grid and with the earlier one of 62
points (steps of 100, fine points 80 either side), both from where the search
stopped.

.. list-table::
   :header-rows: 1

   * - Grid
     - Scans
     - Largest error
     - Beats at full rate
   * - 200 ps/nm, fine points 100 either side
     - 10
     - 81 ps/nm
     - 5,890
   * - 100 ps/nm, fine points 80 either side
     - 10
     - 68 ps/nm
     - 9,610

The design's step took 9,796 beats with the earlier grid in use case 3 at
P = 128 (``make perf``), about 190 more than the model, which leaves out the
status register stages. With the new grid it took 6,004 beats on both links
of seed 31 in a run by hand (*Verification*, Findings).

The first step is centring while ``CDC_CONTROL.centre_enable`` is set in the
frozen set. Otherwise, and after centring, it is the CD scan, or the clock
step while ``SEQ_CONTROL.cd_fixed`` is set. While ``cd_fixed`` is set,
``CD_FIXED`` is sent to chd_cdc in every step. The centring step has code 7,
so the codes of the other steps are those of a sequencer without it. From the
frame step on, ``cdc.centre_track`` hands the centre to chd_foe's frequency
(Dispersion compensation, section Band centring).

The clock hold fills chd_tr's rotation average before the rate preload,
which needs the loop held for at least 1,024 band edges (Timing recovery,
section Rate preload). chd_cdc sends one band edge per beat, and it reaches
chd_tr less than 64 cycles after the sequencer has counted that beat. The
reset value of ``CLOCK_HOLD``, 1,088 beats, therefore covers at least 1,024
band edges at any beat rate. Beats with ``coef_busy`` high are not counted,
because the coefficients change when the clock step follows a CD scan. When
the clock step is entered from a later step, ``loop_reset`` rises and chd_tr
restarts its rotation average, so the preload is measured in the hold alone.
``TIMEOUT_CLOCK`` must exceed the hold plus the time chd_tr takes to lock,
which was 3,006 band edges in its chain test at 2.5 GHz offset without band
centring, so it resets to 8,192 beats.

``coarse_load`` is a pulse, because chd_foe restarts its coarse window on
every ``coarse_load`` (Carrier recovery, section Coarse estimator). The
``CMA_THRESHOLD`` reset values follow the error power that chd_mimo reads
after CMA convergence (Adaptive equalizer, section Error power). That is
about 900 on QPSK, and about 4,700 on 16QAM, which CMA cannot bring lower.
The threshold of the mode applies to each output on its own. An exit on the
mean of the two outputs can start RDE on an output that is still far from its
target while the other has converged, and RDE can then hold that output in a
degraded state.

CMA convergence
~~~~~~~~~~~~~~~

The CMA step counts the beats in a row on which every output's error power
is below the threshold of the mode, from ``SETTLE_BEATS`` beats into its run
phase. A beat on which any output reads at or above the threshold clears the
count, and the step ends in the cycle after the count reaches 256. With the
outputs below the threshold from the start of the count, the step therefore
lasts twice ``SETTLE_BEATS`` plus 256 beats, and a few beats more for the
status register stages.

A single beat is not enough. Near 9 dB Es/N0 the error power of an
unconverged QPSK equalizer can stay just above the threshold of 4,096 for
hundreds of beats, and its noise takes it below on single beats. A coarse
estimate from those outputs can be off by more than the fine loop's pull-in
range. The error power is a mean over 16 beats, so 256 beats in a row below
the threshold need a mean that is below it.

After the CMA step a 16QAM equalizer is told to change to RDE while
``SEQ_CONTROL.rde_enable`` is set, which is its reset value. Because the CMA
step ends only after each output's own error power has stayed below the
threshold, RDE never starts on an output that is still converging. chd_mimo
takes RDE only while chd_llr's noise estimate is valid, and runs CMA with the
tracking step otherwise (Adaptive equalizer, section Error). Clear
``rde_enable`` to keep a 16QAM link on CMA after acquisition.

Frequency guard
~~~~~~~~~~~~~~~

When the FOE step sees ``coarse_done``, the sequencer keeps the NCO frequency
of that cycle as the coarse estimate. From then until the end of the frame
step that follows, it compares the NCO frequency with that estimate in every
cycle. When the difference (``FOE_NCO_FREQ`` less the estimate, as a 25-bit
signed value) lies outside -131,072 to +131,071, the estimate is rejected. This
acts as a step timeout of the step the sequencer is in. ``acq_timeout`` is
set, and acquisition restarts from the first step with every tap and loop
reset. The guard is not armed in the track step, nor in a frame step entered
from the track step, so the frequency can follow the laser there.

The bound is 1/128 turn per symbol, the residual offset at which chd_cpr's
32-symbol window of the fourth power spans a full turn. From a residual
beyond 1/64 turn per symbol the loop is pulled to a false frequency 1/32 turn
from the offset, at which the fourth power turns once per sub-block and the
pilots still read right. A loop that reaches such a frequency from an
estimate within 3/128 turn of the offset therefore moves by more than the
bound. A coarse estimate from a converged equalizer lies within
10\ :sup:`-4` turn per symbol of the offset in QPSK and within
2·10\ :sup:`-3` in 16QAM at 20 dB (Verification, section Equalizer to LLR
chain). At low SNR, or with a short ``coarse_beats_log2``, the coarse
estimator lengthens its window until its sum clears the noise, which keeps
its error far inside 3/128 turn per symbol (Carrier recovery, section Coarse
estimator). The guard catches a loop that still walks away from such an
estimate.

Ring clear
~~~~~~~~~~

chd_llr's noise estimate for chd_mimo's rings carries a valid bit (Demapper,
section Ring offset for the equalizer). The sequencer drives the live
control ``llr.ring_clear``, which clears that bit and keeps it clear. It is a
register, high in the cycle after any cycle in which:

* the step is not the track step (every entry into acquisition, loss of
  lock, loss of signal, ``enable`` cleared and ``COMMAND.restart`` leave
  it),
* a beat's ``power`` is below ``LOS_THRESHOLD``, so a fade clears the bit
  before ``LOS_BEATS`` beats have confirmed a loss of signal,
* a gearbox overflow event is seen, in any step.

``ring_clear`` resets to 1 and is 1 during a soft reset. chd_llr clears the
bit on a soft reset and on a mode change by itself. Like ``track``,
``ring_clear`` is not part of ``SEQ_OUTPUTS``.

chd_mimo's ``track`` control is high in the FOE, frame and track steps. It is
decoded in ``chd_ctl`` from the registered step, so it changes in the same
cycle as the other live controls of a step, but it is not part of
``SEQ_OUTPUTS``. With ``track`` high a 16QAM equalizer on CMA takes the
smaller tracking step ``MIMO_CONTROL.mu_qam_shift`` instead of
``mu_cma_shift`` (Adaptive equalizer, section Loop delay and step size).

The live controls in each phase, as ``SEQ_OUTPUTS`` shows them
(``rde`` is 0x020 when the frozen mode is 16QAM and ``SEQ_CONTROL.rde_enable``
is set, and 0 otherwise, and ``track`` is 0x2000 when the frozen
``centre_enable`` is set and 0 otherwise):

.. list-table::
   :header-rows: 1

   * - Step and phase
     - ``SEQ_OUTPUTS``
   * - Idle, centring hold, CD scan, clock hold
     - 0x70A
   * - Centring run
     - 0x170A
   * - Clock preload
     - 0x70C
   * - Clock run, CMA hold
     - 0x709
   * - CMA run
     - 0x711
   * - FOE hold
     - 0x711 + rde
   * - FOE coarse load (one cycle)
     - 0x651 + rde
   * - FOE wait for ``coarse_done``
     - 0x611 + rde
   * - FOE fine
     - 0x491 + rde
   * - Frame hold
     - 0x491 + rde + track
   * - Frame search
     - 0x091 + rde + track
   * - Track
     - 0x891 + rde + track

Every step holds the loops of the steps after it in reset, so entering a
step from anywhere resets exactly the state that the step and its successors
rebuild.

Re-entry
~~~~~~~~

The conditions are tested in this order, and the first that holds decides.

.. list-table::
   :header-rows: 1

   * - Condition
     - Where tested
     - Action
   * - ``enable`` cleared
     - Any step
     - Idle
   * - ``COMMAND.restart``
     - Any step
     - First step
   * - Loss of signal: ``power`` below ``LOS_THRESHOLD`` on ``LOS_BEATS``
       consecutive beats (0 acts as 1)
     - Steps 1 to 7
     - ``loss_of_signal`` set, idle with ``signal_lost``, LLR port idle
   * - Signal back: ``power`` at or above the threshold on ``LOS_BEATS``
       consecutive beats
     - While ``signal_lost``
     - First step
   * - Step timeout: beats in the step reach the step's timeout (0 disables)
     - Steps 1 to 5
     - ``acq_timeout`` set, first step with every tap and loop reset
   * - Frequency guard: the NCO frequency less the coarse estimate outside
       -131,072 to +131,071
     - Step 4 after ``coarse_done``, and step 5 entered from step 4
     - As a step timeout
   * - Centring timeout: beats in the step reach ``TIMEOUT_CENTRE``
       (0 disables)
     - Step 7
     - ``acq_timeout`` and ``STATUS.centre_timeout`` set, the next step with
       the centre reached so far
   * - Gearbox overflow event
     - Steps 5 and 6
     - Frame step
   * - Loss of lock: ``fsync.locked`` low, or more than ``LOL_ERRORS`` pilot
       errors among ``LOL_WINDOW`` pilots
     - Step 6
     - ``loss_of_lock`` set, the step in ``SEQ_CONTROL.relock_step`` (the
       first step when it is 1)

A step timeout never retries the step it timed out in, because a dispersion
change under a short dark gap would make every retry fail in the same way.
A centring timeout does not restart the sequence either, because a new search
would start again from bin 0. ``STATUS.centre_timeout`` clears when the
centring step is entered again.

The pilot window counts the pilots and pilot errors that chd_fsync reports
for each of its count steps (``pilot_increment`` and
``pilot_error_increment``), not its saturating counters, so a counter clear
or saturation does not affect it. The window is cleared outside the track
step and while ``LOL_WINDOW`` is 0. The cycle in which it holds at least
``LOL_WINDOW`` pilots ends it, and the next window starts with that cycle's
pilots.

The loss-of-signal compare uses ``LOS_BEATS`` − 1 (0 for 0) from a register,
so a new ``LOS_BEATS`` applies one cycle after its write.

Interrupt
---------

The event inputs are sampled twice. A flag event is a 0 to 1 change between
the two samples and a counter event is an increase, so a counter clear or a
soft reset raises nothing. Each sticky bit is set by its event and cleared by
a write of 1, and the set wins when both happen at one edge. ``irq`` is the OR
of the sticky bits that are enabled, gated by ``rst_n``. The gate is needed
when the synchronized reset is already low at power-up. It then has no
falling edge, and the flops keep their power-up values until the first clock
edge.

Timing
------

Addresses are decoded into select bits when they are taken, so neither the
write path nor the read multiplexer compares an address in the cycle that
performs the access. Each stage holds at most one carry chain:

* The 32-bit compare of the step beats against the selected timeout, the
  pilot error compares and the restart command are registered before they
  reach the next-step decision, so each of these conditions acts one cycle
  after it becomes true.
* The pilot window adds each beat's increments in one stage and compares the
  registered sums against ``LOL_WINDOW`` and ``LOL_ERRORS`` in the next.
* The frequency guard subtracts the coarse estimate from the sampled NCO
  frequency into a register, and the range check of its top eight bits is
  registered again before it reaches the next-step decision.
* The loss-of-signal compare reads ``LOS_BEATS`` − 1 from a register.
* The commit hold and the tag distance are registered ahead of their compare,
  and so are chd_fe's beat count and the tag lead.
* The CD scan accumulator adds a 16-bit metric slice into 32 bits, and the
  compare of two 32-bit sums has its own cycle (``PhaseDecide``).

.. list-table::
   :header-rows: 1

   * - Symbols per beat
     - Cells
     - Registers
     - Slow-corner timing at 1,739 ps
   * - 16
     - 10,815
     - 2,334
     - met, 14 ps slack
   * - 128
     - 10,739
     - 2,326
     - met, 1 ps slack

These figures come from the unit synthesis that ``make synth`` runs (with
``SYNTH_SIZES=128`` for the second row), here for chd_ctl alone. The timing
is the synthesis estimate with wires, clock tree and port buffers, not a
routed result. The synthesis spends any spare time on area, so the small
slack is not the depth of the logic.

Verification
------------

The unit test ``dv/unit/ctl`` reads the register table from the port and
register specification, builds its own register model from it, and drives
chd_ctl through an AXI4-Lite master that stalls every channel at random. A
port monitor finds the edge at which each access was performed and applies
the model in that order, with a read seen before a write at the same edge.
A behavioural model of the units' status stands around the unit. It has a
coefficient engine that is busy for four cycles, a synthetic clock-tone
metric that peaks at a chosen dispersion, loops that lock after a fixed
number of cycles, a coarse frequency window of ten beats that restarts on
every ``coarse_load`` as chd_foe's does, superframe tags four superframes
ahead, and pilot counters that saturate as chd_fsync's do, with the per-beat
pilot and error increments of the same edge. Beats arrive in every cycle or
at a set duty. A port monitor checks in every run that ``rate_preload`` lasts one cycle with the
loop held, that it follows at least ``CLOCK_HOLD`` beats of loop reset, and
that ``loop_enable`` rises only in the cycle after it, and that
``coarse_load`` lasts one cycle and ``fine_enable`` rises only after
``coarse_done``. The bound checker ``dv/bind/chd_ctl_chk.sv`` checks the
AXI4-Lite handshake rules, one response per request, the select bits held
for the address in each slot, the interrupt equation, a low ``irq`` in reset
and the same pulse and order rules for ``coarse_load``, ``rate_preload`` and
``loop_enable``.

.. list-table::
   :header-rows: 1

   * - Scenario
     - What is checked
   * - Random start
     - ``irq``, the response valids and the readies stay low in reset while
       the interrupt status, the live registers and the response flops are
       forced to random set values (the simulator's random start is applied
       only to chd_top, in ``top_random_init``)
   * - Reset values
     - Every register after a hard reset, including the 32 skew taps
   * - Random traffic
     - 1,500 random reads and writes on two threads, random strobes, mapped
       and unmapped addresses, refused values, checked against the model
   * - Refused writes
     - Each refusal rule, including one reached through a partial strobe,
       with the register unchanged afterwards
   * - Same cycle
     - Read and write of one register performed at one edge returns the old
       value, and different registers proceed together
   * - Histogram
     - Reads and clears of both polarizations, read and clear of one bin in
       one cycle, a strobeless write, ``SLVERR`` within 40 cycles when
       chd_mon does not answer, and a late answer that must not reach the
       next access
   * - Histogram order
     - A clear presented behind a stream of 12 histogram reads is sent after
       at most one read. A clear behind a read whose data is held for 200
       cycles is answered within 12 cycles of its handshakes, and the read
       behind the held one waits. A read behind a clear whose response is
       held is answered within 12 cycles, and the second clear waits
   * - Interrupt
     - Each hardware source sets its bit, enable and W1C, no event on falling
       flags or cleared counters, a clear and an event at the same edge
   * - Commit
     - Immediate commit timing and content, no leak of shadow writes, tagged
       commit with chd_fsync's tags, writes and a second request while busy,
       the hold distance, loss of lock during a tagged commit
   * - Commit margin
     - The status model's chd_fe count is moved to 24 beats short of four
       superframes ahead of the aligned beat. Commits performed at ten phases
       of the tag, some before and some after the tag falls below 8 beats
       ahead, must each be issued at the first edge that Ports and registers
       (section Shadow commit) allows, with the tag checked, and show
       ``commit_waiting`` alone while they wait
   * - Sequencer
     - Path through every step with the CD fixed and with a scan (chosen
       dispersion against the model's), live controls against the step table
       and chd_mimo's ``track`` against the step,
       short dips that must not count as loss of signal, loss of signal and
       return with a new dispersion, loss of lock by training word and by
       pilot error rate, the pilot error rate once chd_fsync's pilot counters
       have saturated (no loss at ``LOL_WINDOW`` errors among ``LOL_WINDOW``
       pilots with ``LOL_ERRORS`` at 16, loss at 15), a dip of
       ``LOS_BEATS`` − 1 beats that is not a loss of signal and one of
       ``LOS_BEATS`` that is, gearbox overflow, step timeout from the clock
       step and from the CD scan
   * - Clock hold
     - The reset value of ``CLOCK_HOLD`` at 70 % beat duty: at least 1,024,
       ``rate_preload`` after ``CLOCK_HOLD`` − 1 to ``CLOCK_HOLD`` + 2 held
       beats counted at the ports (the sequencer counts a beat one cycle
       after the ports and leaves the hold one cycle after its count is
       reached), ``loop_enable`` in the next cycle, one ``coarse_load`` in the
       FOE step and the clock step left at lock. Without lock the clock step
       is held until ``TIMEOUT_CLOCK`` and then times out.
   * - CMA threshold
     - A converged error power of 4,700 ends the CMA step in 16QAM mode and
       holds it until its timeout in QPSK mode
   * - CMA per output
     - In 16QAM mode the status model lowers the error power of one output
       from 6,000 to 1,000 after 20 cycles of the run phase and that of the
       other after 300 (X late) or 400 (Y late), so the mean of the two is
       below the threshold long before the late output. The CMA step must
       last the hold plus the late output's cycles plus 256 beats, within
       four beats, and must not time out
   * - CMA run
     - In QPSK mode both outputs read 2,800 from cycle 20 of the run phase
       except at cycle 200, where they read 4,500 for one beat or for 100
       beats. The CMA step must last the hold plus the cycle at which the
       outputs are below the threshold again plus 256 beats, within four
       beats. An error power of exactly 4,096 times the step out, and one of
       4,095 ends it after the hold plus 20 plus 256 beats
   * - Frequency guard
     - The status model loads a coarse estimate and moves the NCO frequency
       from it 2 or 20 cycles into the fine phase, which is in the FOE step or
       in the frame step. Moves of +131,071 and -131,072 reach the track step
       without ``acq_timeout``, and moves of +131,072 and -131,073 go to the
       first step with ``acq_timeout`` set and the FOE loop reset. Estimates
       at both ends of the 24-bit range check the 25-bit difference. A move
       of 400,000 in the track step and a gearbox re-entry into the frame
       step after it leave the lock alone
   * - Resets
     - Soft reset in mid-traffic with a tagged commit in flight, frozen set
       kept, a histogram read during the soft reset, release write and a read
       taken in the first cycle after release,
       reacquisition, hard reset in mid-traffic with requests presented from
       the first edge and taken at edge 3

``make test TESTS="ctl ctl_p32 ctl_p128"`` runs it at 16, 32 and 128 symbols
per beat, and all three pass with about 25,300 checks each. Lint (Verilator
``-Wall`` and slang) is clean on chd_ctl alone at 16 and 128 symbols per
beat, and the synthesis elaboration check on chd_ctl alone at both sizes
finds no latch, loop, or undriven or multiply driven net.

Limitations
-----------

* A histogram response later than 64 cycles after its request would be
  taken as the answer to the next histogram access.
* The frequency guard sees only how far the fine loop moves. An estimate
  near 1/128 turn per symbol from the offset, where the loop barely moves
  because chd_cpr's window sum vanishes, is not rejected. The coarse
  estimator's threshold keeps the standard deviation of the estimate below
  about 1/280 turn per symbol, so such an estimate needs an error of at
  least about two standard deviations. How the receiver behaves after such
  an estimate has not been measured.
* The guard ends with the frame step. At ``P = 128`` a superframe is 64
  beats, so the frame step can end before a slow fine loop has moved
  outside the bound.
* ``COMMIT_HOLD`` below its minimum of ``A + 1`` (Ports and registers,
  section Shadow commit) and ``CLOCK_HOLD`` below 1,088 are accepted,
  although they can let the frozen set change before the last unit has taken
  it, or preload chd_tr from a partly filled average.
