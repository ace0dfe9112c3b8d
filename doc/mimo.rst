Adaptive equalizer (chd_mimo)
=============================

chd_mimo separates the two polarizations and removes the residual linear
distortion that chd_cdc leaves, mainly differential group delay and
polarization rotation. It is a 2×2 butterfly of four complex FIR filters with
15 taps spaced by half a symbol. It takes beats of S = 2P samples per
polarization from chd_tr at two samples per symbol and delivers beats of P
symbols per polarization to chd_foe at one sample per symbol. The taps adapt
once per beat, blindly, by the constant modulus algorithm (CMA). A 16QAM
link changes to the radius-directed equalizer (RDE) after acquisition, when
the sequencer asks for it and chd_llr's noise estimate is valid. The RDE rings
and the thresholds between them are raised in step with the noise power that
chd_llr estimates from the pilots. Without
a valid estimate, or with ``SEQ_CONTROL.rde_enable`` cleared, a 16QAM link
keeps CMA with a smaller tracking step. When a 16QAM link leaves the CMA
step, each output's taps are moved once by whole symbols to their energy
centroid (see Re-centre).

Throughout this page ``P`` is ``SymbolsPerBeat``, ``L = log2(P)``, the
polarizations are ``x`` (0) and ``y`` (1), and every index 0 is the earliest
in time. ``⌊v⌋`` is the floor, and every shift of a signed value is
arithmetic, so ``v >>> k`` is ``⌊v / 2^k⌋``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronized active-low asynchronous reset
   * - ``ctl_dp_reset``
     - in
     - Datapath soft reset, synchronous, active high
   * - ``ctl_dp_commit``
     - in
     - Commit of the shadowed configuration, matched on ``out_beat``
   * - ``ctl_mimo_cfg``
     - in
     - Shadowed configuration (``mimo_cfg_t``)
   * - ``ctl_mimo_ctrl``
     - in
     - Live controls (``mimo_ctrl_t``)
   * - ``llr_mimo_ring``
     - in
     - Noise estimate for the rings, a valid bit and the ring offset ``N``
       (``llr_ring_t``, *Demapper*, section Ring offset for the equalizer)
   * - ``tr_mimo_valid``, ``tr_mimo_sample``, ``tr_mimo_tag``
     - in
     - Input beats, ``sample[pol][0 .. S−1]``
   * - ``fsync_mimo_singularity``
     - in
     - One-cycle pulse, both outputs carry the same training word
   * - ``mimo_foe_valid``, ``mimo_foe_symbol``, ``mimo_foe_tag``
     - out
     - Output beats, ``symbol[pol][0 .. P−1]``, with the input beat's tag
   * - ``mimo_ctl_status``
     - out
     - Tap readback, error power of each output, singularity count and the
       latest re-centre (``mimo_status_t``)

There is no backpressure. A valid input beat is accepted in any cycle, and its
output beat is valid exactly 5 cycles later with the same tag. Every pipeline
stage advances every cycle and carries its own valid bit, so all latencies on
this page are in cycles and hold for any pattern of input bubbles.

Filter
------

Window and output sample
~~~~~~~~~~~~~~~~~~~~~~~~

For each polarization the unit keeps the last 13 samples of the previous valid
beat. Let ``u[j]`` be sample ``j`` of the current beat, with ``u[j]`` for
``j < 0`` meaning sample ``S + j`` of the previous valid beat. Output symbol
``n`` (0 to P−1) of each output polarization is computed from the window
``u[2n − 13 + k]`` for ``k = 0 .. 14``. The centre tap (``k = 7``) therefore
falls on input sample ``2n − 6``, an even sample, and the last sample of the
beat (``S − 1``) is the newest sample used by output symbol ``P − 1``. The
filter needs 13 samples of history rather than 14 because the window of
symbol ``n`` ends on the odd sample ``2n + 1``. If chd_tr places symbol
centres on even samples, output symbol ``n`` of a beat is the symbol centred
on input sample ``2n − 6`` of the same beat, that is input symbol ``n − 3``.

After reset and after a soft reset the history is zero.

Butterfly
~~~~~~~~~

With ``x[j]`` and ``y[j]`` the windows of the two input polarizations and
``h_xx``, ``h_xy``, ``h_yx``, ``h_yy`` the taps::

    acc_x[n] = Σ_k h_xx[k] · x[2n − 13 + k] + h_xy[k] · y[2n − 13 + k]
    acc_y[n] = Σ_k h_yx[k] · x[2n − 13 + k] + h_yy[k] · y[2n − 13 + k]
    z[n]     = sat12((acc[n] + 128) >>> 8)        per component

``sat12`` clamps to −2,048 .. 2,047. The sums are exact. Each complex product
``(c + jd)(a + jb)`` of a tap and a sample is formed with three real
multiplies, ``k1 = c(a + b)``, ``k2 = a(d − c)``, ``k3 = b(c + d)``, real part
``k1 − k3`` and imaginary part ``k1 + k2``. The sample sums ``a + b`` are formed
as the samples are registered and the tap sums ``c + d`` and ``d − c`` at the
root of the tap distribution, so no pre-add sits in a multiply stage.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Meaning
   * - Input sample
     - 10-bit signed per component
     - Nominal level is ±128 per axis at symbol centres (QPSK)
   * - Tap (filter and readback)
     - 12-bit signed per component
     - 1,024 is a gain of one, so a tap of 1,024 maps ±128 in to ±512 out
   * - Tap accumulator ``A``
     - 28-bit signed per component, 16 fraction bits
     - Tap = ``A >>> 16``
   * - Filter sum ``acc``
     - 27-bit signed
     - Exact
   * - Output symbol
     - 12-bit signed per component
     - QPSK at ±512 per axis, 16QAM at odd multiples of 256 after convergence

Tap reset
~~~~~~~~~

Reset, soft reset and ``tap_reset`` load the centre spike: ``h_xx[7]`` and
``h_yy[7]`` are ``1024 + 0j`` (accumulator ``2^26``), and every other tap is
zero. For a QPSK input at the nominal level of ±128 per axis at the symbol
centres, the output then starts at ±512, the QPSK target. A 16QAM input of the
same mean power gives a mean output power of 2·512² against the target
10·256², and CMA raises the gain by about 12 %. While ``tap_reset`` is high the
taps are held at the spike.

Adaptation
----------

Error
~~~~~

For every output symbol ``z`` the unit forms, per polarization:

#. ``p = zr² + zi²`` exactly (24 bits unsigned).
#. The target radius ``R²``:

   * CMA in QPSK mode: ``R² = 524,288`` (2·512²).
   * CMA in 16QAM mode: ``R² = 865,075`` (13.2·256², the ratio of the fourth
     to the second moment of 16QAM).
   * RDE (16QAM mode with ``rde_enable`` and the ring valid bit high):
     ``R² = 131,072 + 3N`` if ``p < 393,216 + N``, ``655,360 + 3N`` if
     ``393,216 + N ≤ p < 917,504 + N``, otherwise ``1,179,648 + 3N``. The
     nominal rings are √2, √10 and √18 times 256 with thresholds halfway in
     ``R²``, and ``N`` is the ring offset from chd_llr (see Ring powers).

#. ``d = R² − p`` (25-bit signed).
#. ``dg = clamp((d + 8192) >>> 14, −31, 31)`` (6-bit signed, ``d / 2^14``
   rounded).
#. ``zg = 2·(z >>> 5) + 1`` per component (8-bit signed, odd, ``z / 16``).
#. ``e = zg · dg`` per component (13-bit signed, ``z·d / 2^18``).

``rde_enable`` and ``track`` are live and are sampled in cycle 6 of the beat
(the cycle that loads stage 6 in the stage table below). The mode is the
committed one and travels with the beat (see Configuration). A beat is an RDE
beat when its mode is 16QAM and both ``rde_enable`` and the ring valid bit
are high in cycle 6. Every other beat is a CMA beat, and the choice applies
to both outputs of the beat, to the radius and to the step shift alike.

Ring powers
~~~~~~~~~~~

chd_mimo holds the five ring values (three ring powers, each the nominal
value plus ``3N``, and two thresholds, each the nominal value plus ``N``) and
a ring valid bit in registers. They
are loaded from ``llr_mimo_ring`` at the end of every cycle, so they change
only when chd_llr hands over a new estimate (once per superframe) or clears
its valid bit, and a copy of them per group of error slices is loaded one
cycle later. A beat takes the valid bit from the registers in cycle 6 and
the ring values from the copies in cycle 7, which are the registers as they
were in cycle 6. Every beat therefore uses the valid bit and the offset that
were on ``llr_mimo_ring`` in cycle 5 of the beat, as one set. Reset and soft
reset load the nominal rings (``N = 0``) with the valid bit low.

The largest ring power, ``1,179,648 + 3 × 65,538``, fits 21 bits, so ``d``
keeps its 25-bit signed range.

The thresholds move by ``N`` because the mean of ``p`` on a noisy ring is the
ring's nominal power plus the noise power. The ring powers move by ``3N``
because the error is weighted by ``z``, so the gain settles where the mean of
``p·d`` over a ring is zero. For a ring of nominal power ``A`` under complex
Gaussian noise of power ``N`` that is ``R² = E[p²] / E[p] = A + 3N −
N² / (A + N)``, about ``A + 3N``. Ring powers of ``A + N`` leave the gain
low, which moves symbols into the ring below and pulls the gain lower again,
and near the threshold SNR the bit error rate then grows from superframe to
superframe.

Gradient and update
~~~~~~~~~~~~~~~~~~~

The input samples are reduced to ``xg = 2·(x >>> 2) + 1`` per component
(9-bit signed, odd, ``x / 2``). For output polarization ``o`` and input
polarization ``i`` the beat gradient of tap ``k`` is the exact sum::

    G_oi[k] = Σ_n e_o[n] · conj(xg_i[2n − 13 + k])       n = 0 .. P−1

computed with three real multiplies per term as for the filter (``k1 =
u(er + ei)``, ``k2 = er(−u − v)``, ``k3 = ei(v − u)`` for ``xg = u + jv``, real
part ``k1 + k3``, imaginary part ``k1 + k2``). Each term fits 22 bits, and
``G`` fits ``22 + L`` bits. The step is then, per component::

    ΔA = (G · 2^(11 − L)) >>> μ

with the step shift ``μ`` chosen per beat:

.. list-table::
   :header-rows: 1

   * - Mode
     - ``track`` low
     - ``track`` high
   * - QPSK
     - ``mu_cma_shift``
     - ``mu_cma_shift``
   * - 16QAM, CMA beat
     - ``mu_cma_shift``
     - ``mu_qam_shift``
   * - 16QAM, RDE beat
     - ``mu_rde_shift``
     - ``mu_rde_shift``

While ``update_enable`` is high every accumulator becomes ``A + ΔA``. If either
component of ``A + ΔA`` falls outside the 28-bit range, that tap keeps its
value for the beat, so a runaway tap freezes instead of wrapping. Filter
``h_xx`` takes ``G_xx``, ``h_xy`` takes ``G_xy`` (X error, Y samples),
``h_yx`` takes ``G_yx`` and ``h_yy`` takes ``G_yy``. While ``update_enable`` is
low the gradients are discarded.

Loop delay and step size
~~~~~~~~~~~~~~~~~~~~~~~~

The pipeline, counted from the cycle in which a beat is on the input port:

.. list-table::
   :header-rows: 1

   * - Stage (register loaded at the end of cycle)
     - Content
   * - 0
     - Samples, history and sample sums ``a + b``
   * - 1
     - Window copies of the samples and sample sums, one per group of four
       output symbols per polarization
   * - 2
     - Filter partial products (radix-4 Booth) and the first four 4:2
       compressor levels (361 operands per output component)
   * - 3
     - The other four compressor levels, two vectors
   * - 4
     - Carry-propagate add, round and saturate, output symbol
   * - 5
     - ``zr²``, ``zi²``, ``zg``
   * - 6
     - ``p = zr² + zi²``
   * - 7
     - ``d`` for CMA and for the three rings (bits 14 and up), ring thresholds
   * - 8
     - Select and clamp ``dg``, ``e`` and ``er + ei``, ``xg`` and its sums
   * - 9
     - Gradient partial products, compressed to two vectors per filter, tap
       and component
   * - 10 to 9 + ⌈L/4⌉
     - L 4:2 compressor levels (2P operands), four per stage
   * - 10 + ⌈L/4⌉
     - Carry-propagate add and step shift
   * - 11 + ⌈L/4⌉
     - Tap accumulators
   * - 12 + ⌈L/4⌉
     - Root copies of the taps, tap sums ``c + d`` and ``d − c``
   * - 13 + ⌈L/4⌉
     - Leaf copies of the taps, one per group of four output symbols per
       polarization

The beat that is on the port ``12 + ⌈L/4⌉`` cycles after a beat is the first
one filtered with taps that include that beat's gradient. The loop delay is
therefore ``D = 12 + ⌈L/4⌉`` beats at most (13 at P = 16, 14 at P = 32 to
128), within the loop budget of 20 beats. The window copies of stage 1 do not
add to it, because the filter takes the taps in stage 2, one stage behind
them, and the gradient reaches the accumulators one stage later as well.
The filter sees a tap reset or a soft reset one cycle after the accumulators
take it, because the root copies are cleared with them, and a gradient step,
a re-seed load or a re-centre move two cycles after. The tap readback shows the accumulators.

Around convergence on QPSK at the nominal input level the magnitude error
decays by the factor ``κ = 2^(3 − μ)`` per beat, independent of P because the
gradient is divided by P. At ``mu_cma_shift = 8`` (the register's reset value)
``κ = 1/32``. A loop with delay ``D`` and gain ``κ`` is stable for
``κ < 2 sin(π / (4D + 2))``, which is 0.108 at D = 14, and ``κ·D = 0.44`` rad
leaves a phase margin of about 65°. On 16QAM the same shift gives 1.65 times
the gain (``κ = 0.052``), a loop that is stable but underdamped. That is
acceptable in the CMA step, where it brings the taps in quickly, but its tap
jitter costs about 0.6 dB near the 16QAM threshold SNR. A 16QAM link
therefore tracks with ``mu_qam_shift`` once the sequencer has left the CMA
step and raised ``track``. Its reset value of 10 gives ``κ = 0.013``. With
the loop delay of 17 beats of the earlier pipeline at P = 16, the 16QAM CMA
step took 418 to 431 beats in the 16QAM chain tests at 20 dB (``make test``),
against about 1,070 at the tracking step. These figures have not been
measured again at the present loop delay.
``mu_rde_shift = 10`` (reset value) gives ``κ ≈ 1/78`` under RDE. Settings
of 6 and below are unstable at D = 14 and must not be used.

Error power
~~~~~~~~~~~

Each output polarization ``o`` has its own ``error_power[o]``, a smoothed mean
of ``|dg|`` over that output's symbols, which is the dispersion of ``|z|²``
around the target radius in the error actually used. For every valid beat::

    m[o]  = (Σ over all n of |dg_o[n]|) · 2^(8 − L)
    EP[o] = EP[o] + ((m[o] − EP[o]) >>> 4)

``m[o]`` is 256 times the mean ``|dg|`` of the output over the beat, so each
``error_power`` reads 256 per unit of ``|R² − |z|²| / 2^14`` and never exceeds
7,936. Both are cleared by reset and soft reset. The value for a beat is
loaded at the end of cycle ``10 + ⌊L/2⌋`` of the beat (12 at P = 16 and 32, 13
at P = 128), and the status shows it from the next cycle.

The two outputs converge at their own pace. One of them can stay far from
its target while the other has converged (after a soft reset in 16QAM, for
example, or with a large polarization-dependent loss), so the sequencer
judges each output on its own power.

.. list-table:: Error power on the unit-test channels (``make test``)
   :header-rows: 1

   * - Condition
     - ``error_power`` of X and Y
     - Printed by
   * - QPSK, 20 dB SNR, taps held at the centre spike (model)
     - about 4,400 and 4,900
     - ``mimo_cma`` generator
   * - QPSK, 20 dB SNR, after CMA convergence
     - about 850 and 870
     - ``mimo_cma`` testbench
   * - QPSK, 20 dB SNR, Y input 12 dB down, after 410 beats
     - about 880 and 4,800
     - ``mimo_cma_late`` testbench
   * - The same after 830 beats
     - about 860 and 2,600
     - ``mimo_cma_late`` testbench
   * - 16QAM, 25 dB SNR, taps held at the centre spike (model)
     - about 6,300 and 6,100
     - ``mimo_rde`` generator
   * - 16QAM, 25 dB SNR, after CMA convergence
     - about 4,600 and 4,800
     - ``mimo_rde`` testbench
   * - 16QAM, 25 dB SNR, after RDE convergence
     - about 670 and 610
     - ``mimo_rde`` testbench

On QPSK the sequencer's default threshold of 4,096 therefore separates
converged from unconverged outputs. In ``mimo_cma_late`` at P = 16 the model
puts output Y below it only from beat 584, while X is below it throughout.
16QAM under CMA keeps a dispersion of its own close to that threshold, so in
16QAM mode you should raise the CMA exit threshold (about 5,200) or judge
convergence after RDE is switched on.

Singularity
-----------

The outputs are singular when both take one polarization. Two tests must
agree before chd_mimo re-seeds on its own: the two outputs are correlated over
a window, and the two rows of the equalizer are parallel at zero frequency.
The correlation alone cannot tell a singular equalizer from a separated one
whose two polarizations carry the same data symbols. The rows of a separated
equalizer invert the channel's Jones matrix, so they are close to orthogonal
(for the inverse of a channel with 1.5 dB of PDL their squared normalized
correlation is at most 0.03), and they are parallel when both outputs take one
polarization. Zero frequency lies inside the signal band for every carrier offset in range.

Correlation
~~~~~~~~~~~

The unit compares the two outputs over consecutive windows of ``2^w``
symbols per polarization, ``w = min(singularity_window_log2, 24)``, rounded
up to whole beats (``max(1, 2^(w − L))`` valid beats). Over the window it
sums, with ``zg`` and ``p = |z|²`` from the error path::

    C  = Σ zg_x · conj(zg_y)
    Px = Σ (p_x >>> 8)
    Py = Σ (p_y >>> 8)

At the end of the window all four sums are shifted right by the same ``s``,
the smallest value that brings both ``Px`` and ``Py`` below 2^11, giving
``Cr'``, ``Ci'``, ``Px'`` and ``Py'``. The outputs are correlated
when::

    256 · (Cr'² + Ci'²)  >  thr · Px' · Py'

with ``thr = singularity_threshold``. This is the squared normalized
cross-correlation at zero lag, ``|C|² / (Px · Py) > thr / 256``, so the
default of 192 fires above a correlation magnitude of 0.87. Note that a dead
output (``p = 0``) still has ``zg`` of ±1 in each part, so a window with a dead
output counts as correlated whenever ``C'`` is not zero. The row test then
decides.

A beat enters the correlation 7 cycles after it is on the input port and
joins its window ``10 + L`` cycles after it. The decision for a window comes
12 cycles after its last beat joins. The first window starts with the first
valid beat after reset or soft reset.

Equalizer rows
~~~~~~~~~~~~~~

In every cycle the unit sums each filter's taps, ``H_f = Σ_k h_f[k]`` for
``f`` in xx, xy, yx and yy (the 12-bit taps, so each part of ``H_f`` fits in 16
bits), and forms::

    D  = H_xx · conj(H_yx) + H_xy · conj(H_yy)
    Ex = |H_xx|² + |H_xy|²
    Ey = |H_yx|² + |H_yy|²

exactly. ``Dr``, ``Di``, ``Ex`` and ``Ey`` are then shifted right by a common
``s`` of their own, found as for the window sums (the smallest value that
brings both ``Ex`` and ``Ey`` below 2^11), and the rows are parallel when::

    256 · (Dr'² + Di'²)  >  thr · Ex' · Ey'

with the same ``thr``. The comparison is strict, so a row of zero taps is never
parallel. A window whose outputs are correlated is a singularity when the row
test of the taps and threshold as they are 14 cycles before the cycle of its
decision passes. The taps are those of the accumulators, as the readback shows
them. A re-seed load therefore reaches every later decision, because the first
window after a load is decided at least 16 cycles after it. The row test does
not pass in the 14 cycles after reset or a soft reset, while its pipeline
refills.

Both outputs on one polarization at different whole-symbol lags are not
correlated at zero lag, and chd_fsync finds them.

A pulse on ``fsync_mimo_singularity`` is a singularity as well. chd_fsync
finds both outputs on one word at any lag, and the correlation finds it at
zero lag within one window.

Re-seed
~~~~~~~

A singularity, which is a correlated window with parallel rows or a pulse on
``fsync_mimo_singularity``, starts a re-seed in a cycle ``T`` in which
``reseed_enable`` (of the active configuration) is high and no re-seed is in
progress. The unit computes the energy centroid ``c`` of the X taps and loads
the Y taps from them, whether or not ``update_enable`` is high. The X taps keep
adapting. The steps are:

#. In cycle ``T + 1 + k`` (``k = 0 .. 14``) tap ``k`` of ``h_xx`` and ``h_xy``
   is read. ``E_k`` is the sum over both filters and both components of
   ``(t >>> 2)²``, with ``t`` the 12-bit tap. ``E = Σ E_k`` and
   ``W = Σ k · E_k``.
#. ``c`` is the number of ``j`` from 1 to 14 for which ``2W ≥ (2j − 1) E``,
   one ``j`` per cycle, which is ``W / E`` rounded half up. If ``E = 0``,
   ``c = 7``. This takes the place of a divide.
#. With ``m = 2c − k``, ``h_yy[k] = conj(h_xx[m])`` and
   ``h_yx[k] = −conj(h_xy[m])`` for ``0 ≤ m ≤ 14``, and zero otherwise, from the
   X taps as they are in cycle ``T + 34``. The values are the 12-bit taps with
   zero fraction bits, and a negated −2,048 becomes 2,047.
#. The Y accumulators take these values at the end of cycle ``T + 35``, in
   place of that cycle's gradient step. ``tap_reset`` and soft reset take
   precedence.

Because ``c`` is a whole tap, the reflection moves every tap by a whole number
of symbols and keeps it on its own sampling phase. When the channel's
differential group delay is an odd number of samples, the Y filter still ends
up half a symbol away from its best position, and CMA moves it there over a
few hundred beats (see the ``mimo_reseed`` results).

``singularity_count`` counts the loads, saturates at 65,535 and is cleared by
``counter_clear``, reset and soft reset. A clear in the cycle of a load wins,
and that load is not counted. Singularities in cycles ``T`` to
``T + 35`` are dropped. At the load the correlation restarts: the window sums
are cleared, beats that entered the correlation in or before that cycle are
dropped, and so are pending window decisions. Nothing happens, and nothing is
counted, while ``reseed_enable`` is low.

Re-centre
~~~~~~~~~

With a large differential group delay, CMA builds each output's filter about
the centre spike of the tap reset, and the weaker principal state can end up
at the edge of the 15-tap span, which cuts its pulse. The cut costs more as
residual CD widens the pulse, and the gradient never moves the filter back.
For this reason, in 16QAM mode the unit moves each output's taps by whole
symbols to their energy centroid when ``track`` rises, which is when the
sequencer leaves the CMA step.

A re-centre is triggered by the first valid beat whose mode (the committed one
that travels with the beat) is 16QAM and whose ``track`` sample in cycle 6, the
sample that also selects the step size, is high while that of the previous
valid beat was low. ``recentre_enable`` of the active configuration must be
high and ``tap_reset`` low in that cycle, the trigger cycle, and
``update_enable`` does not matter. After reset and soft reset the previous
sample counts as low. QPSK beats never trigger a re-centre. The re-centre runs
on the reader of the re-seed, and its cycle ``T`` is the trigger cycle, or the
cycle after the load if a re-seed is in progress in the trigger cycle. The
steps are:

#. In cycle ``T + 1 + k`` (``k = 0 .. 14``) tap ``k`` of all four filters is
   read. For output X (``h_xx`` and ``h_xy``) and output Y (``h_yx`` and
   ``h_yy``) separately, ``E_o,k`` is the sum over the output's two filters
   and both components of ``(t >>> 2)²``, ``E_o = Σ E_o,k`` and
   ``W_o = Σ k · E_o,k``, in the same way as for the re-seed.
#. With ``D = 7E − W``, the shift ``s`` of an output in symbols is ``+j`` for
   the largest ``j`` in 1 to 3 with ``D ≥ (2j − 1) E``, ``−j`` for the largest
   ``j`` in 1 to 3 with ``D ≤ −(2j − 1) E``, and 0 otherwise or if ``E = 0``.
   This is ``(7 − W / E) / 2`` rounded half away from zero and limited to ±3.
   The three comparisons are made one per cycle in cycles ``T + 20`` to
   ``T + 22``.
#. At the end of cycle ``T + 35``, in place of that cycle's gradient step,
   accumulator ``k`` of both filters of output ``o`` takes the whole
   accumulator (fraction bits included) of tap ``k − 2s_o`` of its own filter,
   or zero if ``k − 2s_o`` is outside 0 to 14. Both outputs move in the same
   cycle, each by its own shift. ``tap_reset`` and soft reset take precedence.

After the move the output advances by ``s`` symbols (``y'[n] = y[n + s]``) and
its centroid is within one symbol of tap 7. Gradients that are still in the
pipeline, computed on outputs of the taps before the move, are applied as they
arrive and are not moved.

Only one sequence runs at a time. A trigger in cycles ``T`` to ``T + 35`` of a
re-centre is dropped. A trigger during a re-seed is held until the re-seed
ends, and one held trigger is kept at most. A singularity in cycles ``T`` to
``T + 35`` of a re-centre is dropped as during a re-seed, which includes a
singularity in the same cycle as a trigger that finds the reader idle. After
the trigger, neither ``recentre_enable`` nor ``tap_reset`` stops the sequence.
The move does not restart the correlation and is not counted in
``singularity_count``.

``recentre_shift[o]`` holds the shift of output ``o`` at the latest move as a
4-bit signed value and reads 0 after reset and soft reset.
``recentre_count`` counts the moves, saturates at 65,535 and is cleared by
``counter_clear``, reset and soft reset. A clear in the cycle of a move wins
in the same way, so the count reads 0 after it. A move that ``tap_reset`` overrides
is still counted and its shifts are shown, as a re-seed load is counted.

Configuration and status
------------------------

The unit never uses ``ctl_mimo_cfg`` directly. A ``chd_cfg_commit`` instance
(output beat domain) loads its active copy at the input beat whose
``out_beat`` matches the commit, and the active copy is captured into the
pipeline beside the beat one cycle later, so the tagged beat and every later
beat use the new mode and step sizes at every stage. Mode switches therefore
take effect inside the training word, which is QPSK-shaped in both modes. The
singularity window and threshold are taken from the active copy in the cycle
in which a beat joins its window and in the cycle in which a window ends, and
``reseed_enable`` and ``recentre_enable`` in the cycle of their triggers. A commit still pending at a soft
reset is dropped, and the reset loads the configuration presented at that
time.

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``cfg.mode``
     - CMA radius, RDE allowed in 16QAM only
   * - ``cfg.mu_cma_shift``, ``cfg.mu_qam_shift``, ``cfg.mu_rde_shift``
     - Step size ``μ``
   * - ``cfg.singularity_window_log2``, ``cfg.singularity_threshold``
     - Correlation window and threshold
   * - ``cfg.reseed_enable``
     - Re-seed on singularity
   * - ``cfg.recentre_enable``
     - Re-centre the taps when ``track`` rises in 16QAM mode
   * - ``ctrl.tap_reset``
     - Hold the taps at the centre spike
   * - ``ctrl.update_enable``
     - Apply the gradient
   * - ``ctrl.rde_enable``
     - RDE instead of CMA in 16QAM mode while the ring valid bit is high
   * - ``ctrl.track``
     - Tracking step ``mu_qam_shift`` instead of ``mu_cma_shift`` in 16QAM mode
   * - ``ctrl.tap_filter``, ``ctrl.tap_index``
     - Tap shown in ``status.tap`` (filter 0 xx, 1 xy, 2 yx, 3 yy, index 0 to 14,
       index 15 reads zero)
   * - ``ctrl.counter_clear``
     - Clear ``singularity_count`` and ``recentre_count``
   * - ``status.tap``
     - Selected 12-bit tap, registered, one cycle after the selection
   * - ``status.error_power[o]``
     - Smoothed dispersion of output ``o``, see Error power
   * - ``status.singularity_count``
     - Re-seeds, saturating
   * - ``status.rde[o]``
     - Output ``o`` took the RDE error for its latest valid beat, loaded with
       that beat's error (cycle 8)
   * - ``status.ring_valid``, ``status.ring_offset``
     - The ring valid bit and ``N`` as the ring registers hold them
   * - ``status.recentre_shift[o]``
     - Shift of output ``o`` at the latest re-centre, signed symbols
   * - ``status.recentre_count``
     - Re-centres, saturating

Soft reset
----------

While ``ctl_dp_reset`` is high the unit loads the centre spike, clears the
history, the pipeline valid bits, the error power, the singularity window, the
row test, the re-seed and re-centre sequences, a held re-centre trigger, the
previous ``track`` sample, both counts and the re-centre shifts, loads the nominal rings with the ring valid
bit low, and ``mimo_foe_valid`` stays low. In the first
cycle after it falls the unit accepts a beat and uses the committed
configuration.

Limits
------

.. list-table::
   :header-rows: 1

   * - Condition
     - Behaviour
   * - Filter sum outside the 12-bit output range
     - Output component saturates at −2,048 or 2,047
   * - ``R² − |z|²`` beyond ±31 · 2^14
     - ``dg`` clamps at ±31, which limits the step of a far-off symbol
   * - Tap accumulator would leave the 28-bit range
     - That tap holds its value for the beat (both components)
   * - ``singularity_window_log2`` above 24
     - Treated as 24
   * - ``mu_cma_shift``, ``mu_qam_shift`` or ``mu_rde_shift`` at 6 or below
     - Loop unstable at the design delay, not for use
   * - ``singularity_count`` at 65,535
     - Saturates
   * - ``tap_index`` of 15
     - ``status.tap`` reads zero

Timing and size
---------------

No multiply is resolved by a carry-propagate add of its own. Each product
enters its slice's compressor tree as radix-4 Booth partial products, with
the sample (or sample sum) as the recoded operand, and each output component
has one carry-propagate add. The sign bit of every partial product is
inverted so that it never goes negative, and the offsets this adds are
cancelled by one constant operand per tree. The +1 of a negated Booth row is
carried in the gap of the next row, and those of the last rows in one sparse
operand per term.

The filter's products span two stages. Stage 2 holds the pre-added operands'
partial products and the first four 4:2 compressor levels of the 361
operands of each output component. Stage 3 holds the other four levels, and
stage 4 the carry-propagate add, rounding and saturation. The pre-adds have
stages of their own (``a + b`` at the input registers, ``c + d`` and
``d − c`` at the root of the tap distribution).

Each gradient slice forms, in one stage, the partial products of ``k1`` and
``k3`` (``k1`` and ``k2`` for the imaginary part) of every tap of one filter
and compresses them to two 24-bit vectors. These operands are biased by
2^23, so that no carry leaves the slice tree, and the P biases vanish in the
``22 + L`` bits of the beat sum. The 2P vectors of each filter, tap and
component are summed by a 4:2 tree with four levels to a stage, followed by
the carry-propagate add and step shift in a stage of their own. The error
power tree registers every second level.

Every slice module registers its outputs, so no path crosses a slice port
unregistered. The squares of the error path are added in one stage and the
distance ``d`` is formed from their sum in the next, so no stage carries a
three-operand add. Only the bits of ``d`` from bit 14 up are kept, and the
gradient delay line holds only the sample bits that form ``xg``.

The tap update stage only adds ``ΔA`` to the accumulator and checks the range.
The taps reach the filter slices through a registered tree of two stages.
The root forms the filter operands of each tap (the 12-bit tap, ``c + d``
and ``d − c``) from the accumulator with one narrow add and holds them once
per eight leaves. Each leaf holds a copy for one group of four output symbols
per polarization, so the fan-out of every bit into the filter multipliers
does not grow with P. The input samples with their history and sums, and the
reduced samples ``xg`` with their sums, are held once per output
polarization for the same reason. The input samples then reach the filter
slices through window copies (stage 1), one per group of four output symbols
and polarization, each holding the 21 samples and sample sums of its group's
windows. The register that drives a slice's ``window`` port therefore feeds
at most four slices, whatever P is.

The row test sums each part of each filter's 15 taps with a carry-save tree of
three levels and resolves the sums in the next stage. The products of the sums
enter trees of 19 operands as radix-4 Booth rows and are compressed to two
vectors in the same stage, as in the filter's stage 2. Each of ``Dr``, ``Di``,
``Ex`` and ``Ey`` is summed in two halves of two products each, which are
resolved in one stage and added in the next, because a half fits the 32-bit
compressor words and the whole needs 33 bits. The normalizing and compare
stages are those of the correlation, which shares them. The row test runs every
cycle in 14 stages.

The filter is built from ``2P`` per-symbol slices (one per output symbol and
polarization), placed eight consecutive symbols of one output polarization to
a filter group (``chd_mimo_filter_group``), which takes its window and tap
copies as ports and has no parameters. If P is not a multiple of eight, the
symbols after the last whole group have a slice each. The error path is built
from ``2P`` error slices. The gradient is
formed by ``4P`` gradient slices, one per filter and symbol, each holding the
30 carry-save terms of its filter's 15 taps, and summed by 120 trees of ``2P``
operands, one per filter, tap and component. Each filter's 30 trees, 15 tap
accumulators and tap copies, with the whole-symbol move between the
accumulators, are held in one ``chd_mimo_filter_taps`` instance, whose only
parameter besides ``P`` is the reset value of its centre tap. That instance
and the filter's ``P`` gradient slices make up one ``chd_mimo_filter_update``
instance per filter, which takes the errors of the filter's output and the
reduced samples of its input. chd_mimo selects these, the re-seed values and
the move of each filter's output for it.

Verification
------------

The unit tests use a bit-accurate NumPy model of this page
(``dv/unit/mimo_common``), which runs the same cycle schedule as the
testbench, including the tap loop delay, the correlation windows and the
re-seed and re-centre sequences. Every test compares every output beat and
its tag with the model exactly, reads back the status where stated, and runs
with the bound checker ``dv/bind/chd_mimo_chk.sv``. The stimulus drives
``llr_mimo_ring`` cycle by cycle, valid with ``N = 0`` unless a test says
otherwise, so
``mimo_rde`` runs RDE on the nominal rings. ``mimo_rings`` tests the raised
rings at the unit, and ``top_16qam_threshold``, ``top_16qam_overflow`` and
``top_16qam_los`` test them in the chain. The checker asserts the output latency
and tag, that every gradient reaches the tap accumulators exactly
``11 + ⌈L/4⌉`` cycles after its beat, that every leaf copy of the taps equals
the accumulators of two cycles before (except after a clear), that the loop
delay ``D``, counted with those two stages and less the window stage, is
within the budget of 20, that the row test does not pass in the 14 cycles
after a soft reset, and the re-seed handshake and count steps. For the
re-centre the checker forms the triggers itself from the ``track`` samples of 16QAM beats in stage 6,
holds a trigger that arrives during a re-seed as the unit does, and sums each
output's tap energies from the taps it sees in cycles ``T + 1`` to ``T + 15``,
from which it computes the expected shifts. It asserts that a move comes in
cycle ``T + 35`` of every re-centre that starts and in no other cycle, that
the accumulators after a move equal their copies from the cycle before moved by
the expected shifts (unless a clear takes precedence), that the status then
shows the expected shifts, that no re-seed load comes within 70 cycles of a
re-centre's start, that ``recentre_move`` and the row test's flag are never
unknown, and that
``recentre_count`` steps by one at a move, holds without one and reads 0 after
a clear. Besides the ports, the checker reaches the reader's busy flag and the
active ``recentre_enable`` inside the unit through its bind.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the exact output match
   * - ``mimo_filter``
     - 200 beats of adaptation, then frozen taps on full-scale random samples
       with random bubbles, ``tap_reset``
     - All 60 taps read back before and after ``tap_reset`` (and index 15),
       saturated outputs present
   * - ``mimo_cma``
     - 1,500 QPSK beats, T/2 DGD, random SOP, 20 dB SNR, a bubble every
       seventh beat, re-seed on
     - EVM of each output below 16 % over beats 1,200 to 1,500, outputs on
       different polarizations, final error power of each output
   * - ``mimo_rde``
     - 1,200 beats of 16QAM CMA then 800 of RDE with ``track`` high, T/2
       DGD, random SOP, 25 dB SNR
     - EVM below 10 % over the last 200 RDE beats, outputs on different
       polarizations
   * - ``mimo_reseed``
     - Both rows preset to the X input (``h_yx[7]`` in place of ``h_yy[7]``),
       300 dual-polarization beats with ``reseed_enable`` low, an immediate
       commit that raises it, 1,200 more beats, then a
       ``fsync_mimo_singularity`` pulse on frozen taps
     - Correlated windows with parallel rows and no re-seed while
       ``reseed_enable`` is low, a re-seed within 40 cycles of the commit,
       EVM below 16 % and different polarizations over beats 1,300 to 1,500,
       all taps read back after the frozen re-seed, count before and after
       ``counter_clear``
   * - ``mimo_same_data``
     - 1,000 QPSK beats, T/2 DGD, random SOP, 20 dB SNR, a bubble in every ninth
       beat, re-seed on, then 400 beats with the same symbols on both
       transmitted polarizations, then 400 beats of independent symbols
     - At least 10 correlated windows in the model in the second phase and no
       re-seed (count 0), EVM below 16 % at the end of each phase, and the
       outputs on different polarizations before and after it
   * - ``mimo_rows``
     - ``chd_mimo_rows`` on its own: full-scale, parallel, orthogonal and zero
       rows at thresholds 0, 1, 192 and 255, 2,000 cycles of random taps and
       thresholds, 600 pairs of rows within 2 % of the threshold at shifts 0
       to 20, and soft resets of 1 and 3 cycles
     - The flag in every cycle against the model
   * - ``mimo_cma_late``
     - 1,200 QPSK beats, 20 dB SNR, no DGD and no SOP rotation, the Y input
       12 dB below X, a bubble every fifth beat
     - Both error powers against the model every fourth beat, at the cycle
       given in Error power. The generator refuses a stimulus in which Y
       falls below 4,096 less than 200 beats after X
   * - ``mimo_reset``
     - QPSK traffic with soft resets of 3 and 1 cycles while beats keep
       arriving, and a beat in the first cycle after each release
     - Output valid low during reset, centre tap, both error powers and count
       read in the first cycle after release
   * - ``mimo_overflow``
     - Full-scale random samples with ``mu_cma_shift = 0``, so taps run into
       the accumulator limits
     - All taps read back after freezing
   * - ``mimo_commit``
     - QPSK traffic with a commit of the 16QAM set on a tagged beat, a commit
       of the QPSK set at once, and a soft reset with a commit pending, with
       bubbles. ``track`` rises 80 beats after the 16QAM set, whose
       ``mu_cma_shift`` and ``mu_qam_shift`` differ
     - The exact output match shows the switch on the tagged beat (a model
       that switches one beat later mismatches) and the 16QAM step before and
       after ``track`` rises (a model that keeps ``mu_cma_shift`` mismatches)
   * - ``mimo_rings``
     - 16QAM at 13.5, 17 and 22 dB SNR, each after a soft reset, with T/2
       DGD, random SOP and a bubble in one cycle of ten. CMA until each error
       power is below 5,200 (as the sequencer's CMA step ends), 100 beats
       with ``rde_enable`` and ``track`` high but the ring valid bit low and
       a random offset on the port, then 1,500 RDE beats with the offset
       ``N`` that chd_llr forms for the level, raised by 12 % once and with
       the valid bit low for 3 cycles once
     - The RDE choice and the ring registers in the status after every
       25th beat and after every change of the choice, both error powers
       every 50 beats, and per level EVM below the channel's at 3 dB less
       SNR, the outputs on different polarizations, and a mean output power
       above that of the same run on nominal rings
   * - ``mimo_recentre``
     - 16QAM with a DGD of 6.4 samples and 53 ps/nm, CMA, then ``track``
       rising while a re-seed is in progress, a singularity and a second
       rise inside the re-centre, ``counter_clear``, a QPSK run,
       ``recentre_enable`` low, ``track`` held through a soft reset and a
       rise under ``tap_reset``
     - Every output, tap and error power exactly against the cycle model,
       the shifts and ``recentre_count`` in the status, and no move in QPSK,
       with the enable low or under ``tap_reset``
   * - ``mimo_recentre_shift``
     - 16QAM on random samples with updates off. Before each of five rises of
       ``track`` all 60 accumulators are preset about chosen centroids, so
       that X and Y move by +3 and -3, +2 and -2, -2 and +2, -3 and +3 (both
       past the limit) and +1 and -1, with nonzero taps moved out at the
       edges. A sixth rise on the moved taps has ``counter_clear`` in its move
       cycle
     - All taps, the shifts and ``recentre_count`` after every move, the count
       0 after the clear in the move cycle
   * - ``mimo_recentre_p128``
     - At P = 128 only: use case 7's seed 72 case, 18 dB, 70 ps/nm and a DGD
       of 6.4 samples, 500 CMA beats, 100 beats with ``track`` high, then 700
       RDE beats
     - Exact outputs against the cycle model, the SNR of each output at
       least 15.6 dB (the model reads 16.18 and 16.40 dB with the move and
       12.83 and 14.58 dB without it), the outputs on different
       polarizations and each output's centroid within two taps of tap 7

Each test but ``mimo_recentre_p128``, ``mimo_same_data`` and ``mimo_rows`` runs
at P = 16 (seed 1) and P = 32 (seed 2) from ``make test``. ``mimo_same_data``
runs at P = 16 only, and ``mimo_rows`` does not depend on P. At P = 128
(seed 3) only ``mimo_rde``, ``mimo_reseed`` and ``mimo_recentre_p128`` are registered, because a run at
that size can take minutes. Between them they cover CMA and RDE with
the ring decision, the correlation windows, the re-seed and the longest tap
loop. ``mimo_filter``, ``mimo_cma``, ``mimo_cma_late``, ``mimo_reset``,
``mimo_overflow`` and ``mimo_commit`` do not run at P = 128. All 18 registered
runs passed before the tracking step was added, and again after it. With
the window copies all 18 passed. ``mimo_recentre`` runs at P = 16 and 32, and
``mimo_recentre_p128``, a test of its own, at P = 128. With the re-centre the
P = 16 runs, ``mimo_rde_p128``, ``mimo_reseed_p128`` and the three re-centre
runs passed, and on the RTL of commit fa68a80 all 20 runs at P = 16 and 32
passed again (``make test``). With the row test, the 13 tests at P = 16,
``mimo_reseed_p32`` and ``mimo_reseed_p128`` passed (``make test``), and
``mimo_same_data`` fails on the RTL without the row test, which re-seeds twice
in its second phase. In ``mimo_same_data`` the model finds 23 correlated
windows in the second phase, none with parallel rows, and the rows' squared
normalized correlation at zero frequency is at most 0.003 in them. The same
test passed when it was run by hand at P = 32 (seed 2, 47 windows) and P = 128
(seed 3, 187 windows). At P = 128 the tap loop is 14 cycles, within
the budget of 20, by the checker's count. The unit is lint clean under Verilator
``-Wall`` at P = 16 and under slang at P = 16, 32 and 128. Verilator is not run
on the unit at P = 128, where it needs more memory than the machine has.

The testbench also builds under Verilator (``--binary --timing --assert``),
which ``make coverage`` uses, and so does that of ``mimo_rows``.

``make synth`` (``UNITS=mimo``, P = 16) on RTL commit 9d3f67f, with the
gradient delay line in RAM, gives 2,613,194 cells, 185,349 of them
registers, and 32 RAM macros, and meets the 1,739 ps clock with an estimated
37 ps to spare at the slow corner (``syn/README.rst``). The latest path runs
from a window copy register into the first stage of a filter tree (stage 2).
With the delay line in registers (commit f2139f0) the unit had 2,638,958
cells and 195,348 registers and met the clock by 5 ps, and before the window
copies by 34 ps. The same run on the RTL before the carry-save restructure
gave 2,640,387 cells, 308,598 of them registers, and missed by 270 ps in the
filter multiply of its stage 1.

``make synth SYNTH_SIZES=128 SYNTH_HIERARCHY=kept`` gives 22,852,442 cells,
1,476,148 of them registers, and misses by an estimated 29 ps. The latest
path runs from a window copy register, which feeds at most four slices, to
the ``window_sum`` port of a filter slice. The synthesis gives the outside of
that port 9 % of the period (155 ps) and the slice's partial product stage
behind it 1,536 ps. Before the window copies, with the path starting at an
input sample register, the unit missed by 30 ps, so the fan-out of the
samples was not what set the miss. The slack of paths across module ports
is not known at this size.

The synthesis figures above were taken before the re-centre was added and
have not been measured again since. At P = 16 the unit with the re-centre
meets the clock by 9 ps (``syn/README.rst``, section Synthesis at P = 16).

Known limitations
-----------------

* The slow-corner margin at P = 16 is an estimated 37 ps before layout and
  before the re-centre, and
  with the hierarchy kept at P = 128 the window copies miss the filter slice
  ports by an estimated 29 ps (see Verification). The ``window`` and
  ``window_sum`` ports have no explicit budget in that build.
* The normalized cross terms keep 12 bits, as they always did. A window of
  2^11 symbols or more in which both outputs are dead gives ``C = 2N`` for
  ``N`` symbols with both powers zero, which wraps in those 12 bits, so the
  unit can miss a correlation that the model counts. This was found by
  reading and has not been run.
* Both polarizations carrying the same data symbols: see *Framing and
  modulation*, Superframe.
* The correlation test only sees singularities at zero lag. Both outputs on
  one polarization a whole symbol apart are left to chd_fsync.
* After a re-seed on a channel with an odd-sample DGD, the Y output needs a
  few hundred beats of CMA to reach its best sampling phase.
* After a re-seed the Y output can settle one symbol away from X (seen in
  ``mimo_reseed`` at P = 32 and 128), which chd_fsync deskews.
