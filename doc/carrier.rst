Carrier recovery
================

Carrier recovery takes the equalized symbols of both polarizations from
chd_mimo and hands phase-corrected Cartesian symbols to chd_fsync. It is split
over two units. chd_foe converts every symbol to polar form, estimates and
removes the carrier frequency offset with a numerically controlled oscillator
(NCO), and passes the symbols on in polar form. chd_cpr estimates the remaining
carrier phase per 8-symbol sub-block, unwraps it across sub-blocks and beats,
removes it and converts the symbols back to Cartesian form. chd_cpr also
reports the phase slope of every beat, which closes the fine frequency loop
through chd_foe. Both units are built around one pipelined CORDIC,
``chd_cordic``.

Throughout this page ``P`` is ``SymbolsPerBeat``. Phases are unsigned
fractions of a turn unless a signed range is given. ``wrap_B(v)`` is ``v``
reduced modulo ``2^B`` into the signed range ``[-2^(B-1), 2^(B-1))``,
``v >>> s`` is an arithmetic right shift (rounding towards minus infinity),
and ``sat_B(v)`` clamps ``v`` to the signed range of ``B`` bits. Index 0 of a
beat is the earliest symbol. A cycle count ``L`` from port A to port B means
that a beat presented at A in cycle ``c`` appears at B in cycle ``c + L``.

CORDIC
------

``chd_cordic`` performs one micro-rotation per pipeline stage. The mode is a
parameter. In vectoring mode it turns ``(x, y)`` into magnitude and angle, in
rotation mode it turns ``(x, 0)`` and an angle into ``(x, y)``. A valid bit and
a side-band word of ``SideWidth`` bits travel with every input and come out
with its result.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Meaning
   * - ``Vectoring``
     - 1 for vectoring mode, 0 for rotation mode
   * - ``Width``
     - signed width of ``in_x``, ``in_y``, ``out_x`` and ``out_y``
   * - ``Stages``
     - number of micro-rotations (at most 24)
   * - ``PhaseWidth``
     - width of ``in_z`` and ``out_z``, a full turn is ``2^PhaseWidth``
   * - ``Guard``
     - fraction bits added below the LSB of ``x`` and ``y``
   * - ``AngleGuard``
     - fraction bits added below the LSB of the angle
   * - ``Compensate``
     - 1 to remove the CORDIC gain at the output
   * - ``SideWidth``
     - width of the side-band word

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``in_valid``, ``in_x``, ``in_y``, ``in_z``, ``in_side``
     - in
     - operands, ``in_z`` is added to the angle
   * - ``flush``
     - in
     - clears every valid bit in the pipeline (soft reset)
   * - ``out_valid``, ``out_x``, ``out_y``, ``out_z``, ``out_side``
     - out
     - results, ``Stages + 2`` or ``Stages + 3`` cycles after the operands

Internally ``x`` and ``y`` are ``XW = Width + 2 + Guard`` bits wide and the
angle ``Z`` is ``ZW = PhaseWidth + AngleGuard`` bits, wrapping modulo a turn.
The arctangent table holds ``A_i = round(2^ZW · atan(2^-i) / (2π))`` for
``i = 0 … Stages-1``.

The pipeline works as follows, one register per step:

1. Pre-rotation. ``X = in_x · 2^Guard``, ``Y = in_y · 2^Guard`` and
   ``Z = in_z · 2^AngleGuard``. In vectoring mode, if ``in_x < 0`` the vector
   is turned by half a turn (``X = -X``, ``Y = -Y``, ``Z = Z + 2^(ZW-1)``). In
   rotation mode, if the two top bits of ``Z`` differ (the angle lies in the
   second or third quadrant), the vector is turned the same way and
   ``Z = Z - 2^(ZW-1)``. From here on, rotation mode reads ``Z`` as signed.
2. Micro-rotation ``i`` for ``i = 0 … Stages-1``. The direction is
   ``d = +1`` if ``Y < 0`` (vectoring) or ``Z ≥ 0`` (rotation), otherwise
   ``d = -1``. Then ``X' = X - d·(Y >>> i)``, ``Y' = Y + d·(X >>> i)`` and
   ``Z' = Z - d·A_i`` in both modes. All three update from the values before
   the stage.
3. Output. Without compensation,
   ``out_x = sat_Width((X + 2^(Guard-1)) >>> Guard)`` and the same for
   ``out_y`` (no rounding term when ``Guard`` is 0). With compensation the
   gain is removed by the constant ``KInv = 39797`` (``2^16 / 1.64676``),
   ``out_x = sat_Width((X · KInv + 2^(15+Guard)) >>> (16+Guard))``, and the
   same for ``out_y``. This takes two stages. The first forms three parts
   from the signed digits of ``KInv = 2^10 · (32 + 8 - 1) + (4 - 16 - 128) + 1``,
   which are ``39X``, ``-140X`` and ``X``. The second adds ``2^10`` times the
   first part, the other two and the rounding term, and saturates.
   ``out_z = (Z + 2^(AngleGuard-1)) >>> AngleGuard``
   modulo ``2^PhaseWidth`` (no rounding term when ``AngleGuard`` is 0).

Note that in vectoring mode ``d = +1`` when ``Y < 0``, which turns the vector
counter-clockwise and subtracts ``A_i``, so ``Z`` ends at the input angle plus
``in_z``. The latency is ``Stages + 2`` cycles, or ``Stages + 3`` with
compensation. Without compensation the outputs carry the gain
``K = Π sqrt(1 + 2^(-2i))``, which is 1.64676 for ten or more stages.

The instances are listed below. The error bounds hold against floating point
for every input vector of at least 64 LSB magnitude (1,024 LSB for the coarse
and sub-block angles) and are checked by the ``cordic`` test, which also compares
the RTL bit for bit with the rules above.

.. list-table:: CORDIC instances
   :header-rows: 1

   * - Use
     - Mode
     - ``Width``
     - ``Stages``
     - ``PhaseWidth``
     - ``Guard``
     - ``AngleGuard``
     - Gain
     - Latency
     - Error bound
   * - chd_foe polar conversion
     - vectoring
     - 13
     - 14
     - 12
     - 5
     - 4
     - compensated
     - 17
     - angle 1 LSB, magnitude 1 LSB
   * - chd_foe coarse angle
     - vectoring
     - 14
     - 20
     - 20
     - 8
     - 4
     - not compensated
     - 22
     - angle 3 LSB
   * - chd_cpr phasor
     - rotation
     - 10
     - 10
     - 12
     - 2
     - 3
     - not compensated
     - 12
     - 3 LSB per coordinate
   * - chd_cpr sub-block angle
     - vectoring
     - 15
     - 14
     - 16
     - 4
     - 2
     - not compensated
     - 16
     - angle 4 LSB
   * - chd_cpr Cartesian output
     - rotation
     - 13
     - 14
     - 12
     - 5
     - 4
     - compensated
     - 17
     - 2 LSB per coordinate

The magnitude bound applies below saturation. For the uncompensated
instances the bound is taken against the input scaled by ``K``.

Frequency offset (chd_foe)
--------------------------

Polar conversion
~~~~~~~~~~~~~~~~

Every symbol of both polarizations enters its own 13-bit vectoring CORDIC
(``in_x`` and ``in_y`` are the sign-extended real and imaginary parts,
``in_z = 0``). The result is a ``polar_t`` whose ``mag`` is the low 12 bits of
``out_x`` (saturated at 4,095, in the units of the Cartesian input) and whose
``phase`` is ``out_z`` (a full turn is 4,096).

NCO and derotation
~~~~~~~~~~~~~~~~~~

The NCO frequency ``ω`` is a ``freq_t``, the phase advance per symbol with an
LSB of 2π/2^24. The NCO phase ``θ0`` is a 24-bit register. For every beat in
the NCO stage the symbol phases are ``θn = (θ0 + n·ω) mod 2^24`` for
``n = 0 … P-1``, and ``θ0`` then advances by ``P·ω``. Each symbol is derotated
by ``phase - ((θn + 2^11) >>> 12)`` modulo 4,096. Both polarizations use the
same ``θn``. The magnitude is not changed and the output stays polar.

The products ``n·ω`` are registered from the frequency register one cycle
before use, together with the frequency that ``θ0`` advances by, so the phase
stays continuous when the frequency changes. Each product is kept as two
parts, ``8·⌊n/8⌋·ω`` and ``(n mod 8)·ω + 2^11``, which the NCO stage adds to
``θ0``. The sum is the same modulo ``2^24``. The symbols are formed in groups
of eight, and each group holds its own copy of ``θ0`` and its own high part.
A register shared by the groups therefore feeds one adder in each group, and
the phase of every symbol is a register of its group. A frequency that appears on
``foe_cdc_freq`` in cycle ``t`` is first used for the beat presented at the
input in cycle ``t - 16``. A ``loop_reset`` or soft reset asserted in cycle ``r``
clears ``θ0`` and ``ω``, and the beats presented from cycle ``r - 16`` onward
start again from ``θ0 = 0``.

Coarse estimator
~~~~~~~~~~~~~~~~

The coarse estimator is feed-forward and works on the polar symbols before
derotation. For every symbol ``n`` of a polarization it forms
``δ = (4·(φ[n] - φ[n-1])) mod 4096``, where ``φ[-1]`` is the last symbol of
the previous valid beat of the same polarization (phase 0 and magnitude 0
after ``rst_n``). In QPSK mode every difference is used. In 16QAM mode a difference is used only if both of its
symbols are classed as inner ring (``mag < 586``) or outer ring
(``mag > 948``), because only those rings have their points at odd multiples
of 45°. The thresholds lie halfway between the nominal ring radii 362, 809 and
1,086.

Each used ``δ`` becomes a unit phasor from a 256-entry table indexed by
``k = δ >>> 4``, holding ``round(511·cos(2π(16k+6)/4096))`` and
``round(511·sin(2π(16k+6)/4096))``. Unused differences give zero. Because
``δ`` is a multiple of four, entry ``k`` stands for the four values ``16k`` to
``16k+12``, and the table angle sits at their centre. The quantization error
is then ``±2`` or ``±6`` in units of 2π/4096 and has no mean, so it adds no
bias to the estimate. Note that rounding ``δ`` to the nearest multiple of 16
instead breaks the ties at ``16k+8`` upward and biases the estimate by about
1.2·10^-4 turn per symbol (7.8 MHz at 64 GBd). The ``2P`` phasors
of the beat (both polarizations) are summed by a registered adder tree, the
beat sum is shifted right by ``max(0, log2(2P) - 4)`` and accumulated in two
30-bit registers. Each register is kept as two 15-bit halves, and the carry out
of the low half reaches the high half one cycle later. The normalization
below adds a carry that is still pending, so the result is the plain sum.

When you pulse ``ctl_foe_ctrl.coarse_load``, chd_foe clears the accumulators and
``coarse_done`` and opens a window, counted from the first beat that reaches
the accumulator after the pulse. These are the beats presented to chd_foe from
cycle ``t - 18 - log2(2P)`` onward, where ``t`` is the cycle of the pulse. The
window is tested each time its length reaches ``2^j`` beats, for
``j = L, L + 1, … 15`` with ``L = coarse_beats_log2``, and the accumulators run
on between tests. The 30-bit accumulators cannot overflow in 2^15 beats. At
each test both accumulators are shifted right by ``j`` and truncated to 14
bits, which always hold them because a shifted beat sum is at most
16 · 511 = 8,176. The 14-bit vectoring CORDIC returns the 20-bit angle ``a`` of
this phasor, which is four times the phase advance per symbol, and its
uncompensated magnitude ``m`` (``out_x``, saturated at 8,191). The window
passes the test when ``m ≥ T_j``, with

``T_j = ⌈16 · 511 · K · sqrt(2P · 2^j) / (2^s · 2^j)⌉``,

where ``K = 1.64676`` and ``s = max(0, log2(2P) - 4)`` is the shift of the beat
sum. The table of ``T_j`` is computed in double precision at elaboration
(``foe_coarse_threshold`` in ``chd_pkg``). The test asks that the summed
phasor is at least 16 times the noise amplitude of the window's ``2P · 2^j``
phasor slots, where unused 16QAM slots are counted too. The angle error of an
estimate that passes then has a standard deviation of at most about 0.09 rad
in the fourth-power domain, even with the correlation of neighbouring
differences. This is far inside the 0.59 rad (3/128 turn per symbol) from which
the fine loop can reach a false frequency (Control unit, section Frequency
guard), and a window of noise alone passes with vanishing probability.
Because ``m`` saturates, a window whose ``T_j`` is above 8,191 never passes.
The shortest window that can pass therefore holds 512 symbols (``j = 5`` at
P = 16, 4 at P = 32, 3 at P = 64 and 2 at P = 128), whatever the value of
``coarse_beats_log2``.

The first window that passes gives the estimate ``ω = 4·wrap_20(a)``, which
covers ±1/8 turn per symbol. It is loaded into the frequency register and the
loop integrator, and ``coarse_done`` is set. The window then stops, and the
tests of longer windows that are still in the CORDIC are dropped. At small
``j`` the tests follow each other by a few beats, so several can be in the
CORDIC at once. They leave it in order, and the shortest window that passes
gives the estimate. A window that fails at ``j = 15`` as well starts again
from empty accumulators at ``j = L`` with the next beat, and ``coarse_done``
stays low. The estimator therefore keeps trying on a FOE step that has no
timeout (``TIMEOUT_FOE`` of 0) and takes the signal once it is good enough.
``coarse_done`` stays set until the next ``coarse_load``, ``loop_reset`` or
soft reset. A ``coarse_load`` during a window restarts the window and drops
its tests in the CORDIC.

The frequency register takes the estimate and ``coarse_done`` rises
``45 + log2(2P)`` cycles after the last beat of the window that passes is
presented to chd_foe (50 at P = 16). This is the sum of the stages in the order
above: 17 for the polar conversion, 1 for the phase differences, 1 for the
table, ``log2(2P)`` for the adder tree, 1 for the accumulator, 1 for the
normalization, 22 for the uncompensated angle CORDIC, 1 for the threshold
compare and 1 for the frequency register. The ``foe`` tests check this cycle
for every coarse estimate.

Fine loop
~~~~~~~~~

While ``ctl_foe_ctrl.fine_enable`` is high, every strobe of ``cpr_foe_valid``
updates a proportional-integral loop from ``cpr_foe_slope``. The slope ``s`` is
the unwrapped carrier-phase advance over one beat (LSB 2π/65536), so the
frequency error per symbol is ``e = s · 2^(8 - log2 P)`` in ``freq_t`` units.
The loop computes, on successive cycles:

1. ``e`` from the slope, and the steps ``e >>> ki_shift`` and
   ``e >>> kp_shift``,
2. integrator ``I = sat_24(I + (e >>> ki_shift))`` and proportional term
   ``Pr = e >>> kp_shift``,
3. frequency ``ω = sat_24(I + Pr)``.

While ``fine_enable`` is low the integrator holds and ``Pr`` is zero. The
frequency register therefore changes three cycles after the strobe, and the
first beat that uses it is the one presented to chd_foe 13 cycles before that
strobe.

The loop runs through chd_cpr. With beats on every cycle, the delay from the
beat whose data drives a slope to the first beat derotated with the updated
frequency is ``43 + log2(P/8)`` beats (44 at P = 16, 47 at P = 128), against a
budget of 64 beats. The ``cpr_loop`` and ``cpr_loop_qam`` tests of
``make test`` measure this delay for every slope at P = 16, 32 and 128, in
QPSK mode and in 16QAM mode, where the slope comes from blind phase search.
With idle cycles the delay in beats is smaller. The frequency error is
integrated once per beat with this delay, and you should set ``kp_shift = 4`` and ``ki_shift = 7`` for it. With these and a
noise-free slope the loop settles to within 2 % of a residual offset of
0.002 turn per symbol in about 400 beats, without overshoot. With 500 kHz
linewidth the slope carries the laser phase noise, and the frequency then
wanders by a few percent of that offset (``cpr_loop``). The loop behaves the
same in 16QAM mode (``cpr_loop_qam``). A ``ki_shift`` of 5 or less overshoots
by more than half the step, and 4 or less oscillates. Because ``e >>> ki_shift``
truncates, the integrator stops moving once the error is below
``2^ki_shift`` units (about 0.5 MHz at 64 GBd for the recommended setting).
chd_cpr tracks what is left.

Ports and status
~~~~~~~~~~~~~~~~

.. list-table:: chd_foe ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``mimo_foe_valid``, ``mimo_foe_symbol``, ``mimo_foe_tag``
     - in
     - equalized symbols, ``symbol_t [2][P]``
   * - ``cpr_foe_valid``, ``cpr_foe_slope``
     - in
     - phase slope of one beat from chd_cpr
   * - ``foe_cpr_valid``, ``foe_cpr_polar``, ``foe_cpr_tag``
     - out
     - derotated polar symbols, 19 cycles after the input
   * - ``foe_cdc_freq``
     - out
     - NCO frequency ``ω``
   * - ``foe_ctl_status.nco_freq``
     - out
     - NCO frequency ``ω``, same value
   * - ``foe_ctl_status.coarse_done``
     - out
     - coarse estimate loaded

``ctl_foe_cfg`` (``mode``, ``kp_shift``, ``ki_shift``, ``coarse_beats_log2``)
is taken through the committed copy, which switches with the tagged input
beat. ``ctl_foe_ctrl`` is live. ``loop_reset`` clears ``θ0``, ``ω``, the
integrator, the proportional term and the coarse window, while the beats in
the pipeline carry on. A soft reset does the same and also drops every beat
in the pipeline and every beat presented while it is asserted.
``foe_cpr_valid`` is low in every cycle in which ``ctl_dp_reset`` is high.

Carrier phase (chd_cpr)
-----------------------

QPSK estimator
~~~~~~~~~~~~~~

The QPSK estimator is the polar Viterbi-Viterbi form without a magnitude term,
run separately for each polarization. Four times the phase of each symbol
plus half a turn (``(4·phase + 2048) mod 4096``) drives a rotation CORDIC
with the constant ``in_x = 291``, which gives a phasor of length about 479. Four phasors are
summed into a quarter sum. The window of sub-block ``b`` (symbols ``8b`` to
``8b+7``) is the 32 symbols from ``8b-12`` to ``8b+19``, the sum of eight
quarter sums. The window sum ``(Sx, Sy)`` (15 bits each) goes to the
vectoring CORDIC, whose 16-bit angle ``a`` is the angle of the fourth power.
The half turn moves the fourth power of the QPSK points, which lie at odd
multiples of 45°, to angle 0. The sub-block estimate is
``e_b = wrap_16(a) >>> 2``, in units of 2π/65536, inside ``[-8192, 8192)``,
that is within ±π/4.

Windows at the ends of the beat reach 12 symbols into the previous and the
next beat. chd_cpr therefore holds one beat. It keeps the last three quarter
sums of the previous beat, and when the next beat's quarter sums arrive, it
forms all ``P/8`` windows of the held beat at once. After a reset the
previous-beat quarter sums are zero.

16QAM estimator
~~~~~~~~~~~~~~~

16QAM uses a two-stage blind phase search over the same 32-symbol windows,
separately for each polarization. Each symbol is classed by its magnitude as
inner ring (``mag < 586``), outer ring (``mag > 948``) or middle ring, and its
nearest point is taken on that ring. The squared distance to that point is
``r² + |c|² - 2r|c|·cos Δ``, where ``r`` is the symbol magnitude, ``|c|`` the
ring radius and ``Δ`` the angle to the nearest point of the ring. Because
``r`` and ``|c|`` do not depend on the test phase, the search maximises the
window sum of the symbol score ``min(511, (m · C_ring[i]) >>> 7)`` instead,
where ``m = min(r, 2047) >>> 3``. This picks the same test phase as the
smallest summed distance, apart from the quantization of the table and of
``m`` and the score limit, which a symbol reaches only above about 1,900 in
magnitude. The eight bits of ``m`` keep the weight multiply at 8 × 9 bits.

For a test phase ``θ`` the score is formed as follows, all angles in units of
2π/4096:

1. ``ψ = (phase - θ) mod 1024``, the angle within a quarter turn.
2. ``s = ψ - p``, the signed step to the nearest point ``p`` of the ring. For
   the inner and outer rings, whose points lie at 45°, ``p = 512``. For the
   middle ring, whose points lie at 18.43° and 71.57°, ``p = 210`` if
   ``ψ < 512`` and ``p = 814`` otherwise.
3. ``i = s >>> 2`` if ``s ≥ 0``, otherwise ``i = (-s - 1) >>> 2``. The
   hardware forms the second case by inverting the bits of ``s``, which needs
   no carry.
4. ``C_ring[i] = round(|c| · cos(2π(4i + 2)/4096) / 4)`` with ``|c|`` equal to
   256√2, 256√10 or 256√18 for the inner, middle and outer ring.

The coarse stage scores every symbol at the 16 test phases
``θ_i = 64i - 512`` (``i = 0 … 15``) and sums the scores over each window with
the same quarter sums and look-ahead as the QPSK estimator. The first test
phase with the largest sum wins (``i1``). The fine stage scores the 32 symbols
of the window again at ``θ_j = 64·i1 + 8j - 544`` (``j = 0 … 7``), and again
the first largest sum wins (``j1``). The sub-block estimate is
``e_b = 16 · wrap_10(64·i1 + 8·j1 - 544)``, in the units of the QPSK estimate.
Symbols outside a window's beat that are not available (after a reset) count
with magnitude 0 and add nothing.

The search of each polarization (``chd_cpr_bps``) contains one coarse stage,
``chd_cpr_bps_coarse``, for all windows of the beat, and one fine stage,
``chd_cpr_bps_fine``, per sub-block. Every fine stage is the same module, and
it is given the 32 symbols and the coarse winner of its window.

Both estimators run in every mode. The committed ``mode`` that the held beat
took on arrival selects which of its estimates is unwrapped, so the latency does
not depend on the mode. The beat that releases it can already carry a new set
(see Ports and status). The 16QAM training word and pilots sit on the corner
points, which the search treats like any outer-ring data symbol.

Unwrapping
~~~~~~~~~~

The estimates have a π/2 ambiguity and are unwrapped into a continuous phase.
For each beat:

1. ``d_b = wrap_14(e_b - e_(b-1))`` for ``b = 0 … P/8-1``, where ``e_(-1)`` is
   the last estimate of the previous beat (0 after a reset).
2. ``D_b = d_0 + … + d_b`` by a parallel prefix sum (Kogge-Stone) with
   ``log2(P/8)`` registered levels.
3. ``U_b = (C + D_b) mod 2^16``, where the carry ``C`` is ``U_(P/8-1)`` of the
   previous beat (0 after a reset). This add is the one-beat loop.

``U_b`` is the unwrapped phase of sub-block ``b`` modulo a full turn, LSB
2π/65536. A phase step of more than π/4 between neighbouring sub-blocks is
read as the nearest one, so a real step of that size shows as a π/2 slip,
which chd_fsync corrects.

The 32-symbol window spreads an abrupt phase step over the sub-blocks whose
windows straddle it, so no single difference shows its size. The marginal
flag therefore looks at the sums of neighbouring differences,
``s_b = |d_(b-1) + d_b|``, where ``d_(-1)`` is the last difference of the
previous beat. Pair ``b`` is a peak when

* ``s_b ≥ 3,584`` (7π/64),
* ``s_b ≥ s_(b-1)``, where ``s_(-1)`` is the last pair of the previous beat,
* and ``s_b > s_(b+1)``, where the last pair of a beat has no right
  neighbour, because the next beat's differences are not yet formed.

A peak flags sub-block ``b - 1`` when ``b > 0`` and ``|d_(b-1)| > |d_b|``,
and sub-block ``b`` otherwise, and the flag is raised on
``cpr_fsync_marginal``. In a restarted beat ``d_0`` counts as zero in the
pairs and ``s_(-1)`` and ``d_(-1)`` as zero, because the first difference is
taken against zero. The pair sums and the compare of neighbouring ``|d_b|``
are registered in the stage after the differences, and the peaks and flags
in the next, so the flag keeps the latency of the unwrap (at ``P = 16``,
with one prefix level, the flags go straight to the output register). The
flag travels with the first symbol of its sub-block through the output
CORDIC, so it leaves with the beat's symbols. chd_fsync uses the flags to
weigh and locate quadrant changes (Frame synchronizer, section Marginal
flags).

.. list-table::
   :header-rows: 1

   * - Test (``make test``)
     - Marginal flags
   * - ``cpr_marginal`` (``P = 16``, 16 dB, 21 steps of 0.21π to 0.29π on
       both polarizations)
     - every one of the 42 steps flagged, 22 in the sub-block that holds the
       step and 20 in the next one, 13 other flags
   * - ``cpr_marginal_p128``
     - every one of the 42 steps flagged, 23 in the sub-block that holds the
       step and 19 in the next one, 4 other flags
   * - ``cpr_marginal_noise`` (``P = 16``, 6.3 dB, no step)
     - 15 flags in 9,396 sub-blocks, 1.6×10\ :sup:`-3` per sub-block
   * - ``cpr_marginal_noise_p128``
     - 206 flags in 75,232 sub-blocks, 2.7×10\ :sup:`-3` per sub-block

A step is flagged in the next sub-block when it lies in the second half of
the sub-block that holds it, because the window of a sub-block is centred on
it. chd_fsync then starts its correction up to 15 symbols after the step.
The phase slope of the beat is
``sat_16((D_X + D_Y) >>> 1)``, where ``D_X`` and ``D_Y`` are the
``D_(P/8-1)`` of the two polarizations.

Correction and output
~~~~~~~~~~~~~~~~~~~~~

Each symbol of sub-block ``b`` is corrected in polar form,
``phase - ((U_b + 8) >>> 4)`` modulo 4,096, and converted to Cartesian form by
the compensated 13-bit rotation CORDIC (``in_x = mag``, ``in_y = 0``). The
result is saturated to the 12-bit ``symbol_t``. A QPSK input of the nominal
magnitude 724 lands at ±512 per axis, and 16QAM inputs land at odd multiples
of 256.

Timing
~~~~~~

The output beat ``k`` is released by the arrival of beat ``k+1``. Counting
from the cycle in which beat ``k+1`` is presented:

.. list-table:: chd_cpr pipeline
   :header-rows: 1

   * - Step
     - Cycles
   * - phasor CORDIC
     - 12
   * - quarter sums
     - 2
   * - window sums
     - 3
   * - angle CORDIC, or in 16QAM mode coarse selection (4), fine scores (5),
       window sum (3), fine selection (3) and a register (1)
     - 16
   * - wrapped differences
     - 1
   * - prefix sum
     - ``log2(P/8)``
   * - carry
     - 1
   * - correction, in parallel the slope to ``cpr_foe_slope``
     - 1
   * - output CORDIC
     - 17
   * - saturation to ``symbol_t``
     - 1

``cpr_foe_valid`` therefore rises ``36 + log2(P/8)`` cycles after beat ``k+1``
is presented, and ``cpr_fsync_valid`` ``54 + log2(P/8)`` cycles after it. The
last beat before an input gap stays in chd_cpr until the next beat arrives.

.. list-table:: chd_cpr ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``foe_cpr_valid``, ``foe_cpr_polar``, ``foe_cpr_tag``
     - in
     - derotated polar symbols
   * - ``cpr_foe_valid``, ``cpr_foe_slope``
     - out
     - phase slope of each beat, one strobe per beat
   * - ``cpr_fsync_valid``, ``cpr_fsync_symbol``, ``cpr_fsync_tag``
     - out
     - corrected Cartesian symbols, ``symbol_t [2][P]``
   * - ``cpr_fsync_marginal``
     - out
     - marginal unwrap flag per polarization and sub-block, ``[2][P/8]``
   * - ``cpr_ctl_status.phase_slope``
     - out
     - last phase slope, same value as ``cpr_foe_slope``

You select the estimator with ``ctl_cpr_cfg.mode``, which is taken through the
committed copy. The copy loads in the cycle in which the tagged input beat is
presented, so the new mode applies from the beat after it, to the ring
selection of the fourth-power phasors and to the choice of estimate alike. Up
to P = 64 the tagged beat holds no data of the new superframe. At P = 128 it
holds up to 64 of its data symbols when the superframe starts in the first half
of the beat, and these are processed with the old mode. The tag of each beat
leaves with its own symbols.

``ctl_cpr_ctrl.loop_reset`` restarts the unwrap but keeps the held beat and
the beats in the pipeline. The wrapped differences of a released beat are
formed 33 cycles after the releasing beat is presented. A ``loop_reset`` in
cycle ``r`` restarts the first released beat whose differences are formed
after cycle ``r``. That beat uses ``e_(-1) = 0`` and ``C = 0``, so its
unwrapped phase equals its own estimates, and it reports the advance
``D_(P/8-1) - D_0`` because the step from the previous beat is unknown. You
will see the output turn by a multiple of π/2 at a restart. A soft reset
clears the held beat, the quarter sums and symbols of the previous beat, the
carry, the last estimate, a pending restart and every valid bit.

Errors and limits
-----------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Behaviour
   * - symbol magnitude above 4,095
     - ``mag`` saturates at 4,095, the phase stays correct
   * - offset beyond ±1/8 turn per symbol
     - coarse estimate aliases by a quarter turn per symbol
   * - integrator or frequency beyond the ``freq_t`` range
     - saturates
   * - phase advance over a beat beyond ±π
     - ``cpr_foe_slope`` saturates at ±32,767
   * - phase step above π/4 between sub-blocks
     - unwrapped as a π/2 slip
   * - sum of two neighbouring wrapped steps of 7π/64 or more, larger than
       its neighbours' sums
     - sub-block of the larger step flagged as marginal
   * - corrected coordinate beyond 12 bits
     - saturates

Size and timing
---------------

The figures below come from the synthesis step of ``make synth`` at the slow
corner, run for these two units alone at P = 16. They are estimates before
layout.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Slack at 1,739 ps
   * - chd_foe
     - 124,144
     - 31,854
     - 2 ps
   * - chd_cpr
     - 964,697
     - 163,392
     - 2 ps

Synthesis trades spare time for area, and it builds most adders as ripple
chains until the period is used up. The slack is therefore small on many paths
and does not show how deep a stage is.

Blind phase search takes most of chd_cpr. Every symbol is scored 48 times per
beat (16 coarse test phases, and 8 fine ones in each of the four windows it
belongs to), and each score holds an 8 × 9 multiply. chd_cpr therefore costs
about 30,100 cells per symbol (964,697 cells for the 32 symbols of a beat at
P = 16). The size grows linearly with P, so you should expect about eight
times these figures at P = 128.

Verification
------------

The unit tests compare the RTL with a bit-exact NumPy model of the rules on
this page.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``cordic``
     - both modes against the exact rules and the accuracy bounds above
   * - ``foe``
     - polar conversion and derotation against the model, coarse estimates for
       QPSK and 16QAM at offsets up to ±0.039 turn per symbol, fine loop
       convergence with a behavioural slope source, soft reset in traffic.
       Short windows that must grow (QPSK at 9 dB from ``L = 0``, 16QAM at
       22 dB from ``L = 2``), a shortest window that passes at once, and a
       ``coarse_load`` while a passing test is in the CORDIC, each checked for
       the estimate and the cycle of ``coarse_done``, which fix the window
       that passed. At P = 16 only, 2^15 beats of pure noise give no
       estimate, and a signal in the next round gives the model's. The
       threshold table of the RTL is compared with the model at P = 16, 32,
       64 and 128. The stimulus generator also checks that the mean error of
       the model's coarse estimate over 32 QPSK windows at random offsets
       stays within 2·10^-5 turn per symbol
   * - ``cpr``
     - QPSK output, marginal flags and slopes against the model with 500 kHz
       combined linewidth at 64 GBd, phase continuity over a long run,
       ``loop_reset`` and soft reset in traffic
   * - ``cpr_marginal``, ``cpr_marginal_p128``
     - QPSK at 16 dB with 21 carrier phase steps of 0.21π to 0.29π, output and
       marginal flags against the model, and every step flagged in the
       sub-block that holds it or the next one
   * - ``cpr_marginal_noise``, ``cpr_marginal_noise_p128``
     - QPSK at 6.3 dB with no step, output and marginal flags against the
       model, and at most 1/256 flags per sub-block, the rate that the frame
       synchronizer's burst tests assume
   * - ``foe_p32``, ``cpr_p32``, ``cpr_qam_p32``, ``cpr_loop_p32``,
       ``cpr_loop_qam_p32``
     - the same runs at P = 32, without the pure-noise case
   * - ``foe_p128``, ``cpr_p128``, ``cpr_qam_p128``, ``cpr_loop_p128``,
       ``cpr_loop_qam_p128``
     - the same runs at P = 128, without the pure-noise case
   * - ``cpr_loop``
     - chd_foe and chd_cpr with the fine loop closed, QPSK at 0.002 turn per
       symbol with 500 kHz linewidth: loop delay of every slope, mean frequency
       within 2 % after 1,500 beats, phase continuity
   * - ``cpr_qam``
     - the same for 16QAM with blind phase search, with a corner-point
       training word every 1,024 symbols and corner pilots every 64 symbols
   * - ``cpr_loop_qam``
     - the fine loop closed in 16QAM mode, with the blind phase search slope:
       16QAM superframes with their corner-point training words and pilots,
       0.002 turn per symbol with 500 kHz linewidth and 21 dB SNR. It checks
       the loop delay of every slope, the mean frequency within 2 % after
       1,500 beats, phase continuity and the RMS phase error
