Timing recovery (chd_tr)
========================

chd_tr closes the clock loop of the receiver. It measures the timing phase on
one band edge of the dispersion-compensated spectrum from chd_cdc, filters it
in a proportional-integral loop, and returns a fractional delay ``τ`` to
chd_cdc, which applies it as a linear phase in its H multiply. Whole-sample
corrections are made as slips at block boundaries, and a gearbox repacks the
resulting blocks of S−1, S or S+1 samples into beats of S samples for chd_mimo.

The unit is sized by ``SymbolsPerBeat`` (P). S = 2P samples per beat, the FFT
has N = 4P points and each band edge carries B = 3P/8 bins.

.. list-table::
   :header-rows: 1

   * - Quantity
     - P = 16
     - P = 32
     - P = 128
   * - Band-edge bins B
     - 6
     - 12
     - 48
   * - Adder tree levels T
     - 2
     - 3
     - 4
   * - Edge input to ``tr_cdc_valid`` (cycles)
     - 16
     - 17
     - 18

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``cdc_tr_edge_valid``
     - in
     - One band edge per block that passed the H multiply
   * - ``cdc_tr_edge_low[pol][i]``
     - in
     - Bin ``k_i = N/4 − B/2 + i`` of the compensated spectrum
   * - ``cdc_tr_edge_high[pol][i]``
     - in
     - Bin ``k_i + N/2`` (DFT index), its partner one symbol rate away
   * - ``cdc_tr_valid``
     - in
     - One output block of chd_cdc
   * - ``cdc_tr_sample[pol][0 .. W−1]``
     - in
     - The last W samples of the inverse transform, earliest first
   * - ``cdc_tr_window``
     - in
     - W of this block (``SlipNone`` S, ``SlipAdvance`` S+1, ``SlipRetard`` S−1)
   * - ``cdc_tr_tag``
     - in
     - Tag of the block, its ``in_beat`` is kept
   * - ``tr_cdc_valid``
     - out
     - Strobe, one per loop update
   * - ``tr_cdc_tau``
     - out
     - New fractional delay, signed, 10 fractional bits
   * - ``tr_cdc_slip``
     - out
     - Slip for the next block, valid with the strobe
   * - ``tr_mimo_valid``, ``tr_mimo_sample``, ``tr_mimo_tag``
     - out
     - Output beats of S samples per polarization
   * - ``tr_ctl_status``
     - out
     - Status, described below

Note that ``cdc_tr_edge_low`` sits at positive frequencies around +N/4 and its
partner ``cdc_tr_edge_high`` at DFT index ``k_i + N/2``, which is the negative
signed frequency ``k_i − N/2``. The sign of the detector and of ``τ`` below
depends on this pairing.

Delay convention
----------------

A positive ``τ`` delays the output of chd_cdc by ``τ`` samples. chd_cdc
multiplies signed bin ``k`` by ``exp(−j 2π k τ / N)``, the delay convention of
Framing and modulation, section Channel conventions. ``τ`` is two's complement with ``TauFracBits`` = 10
fractional bits and stays within ±1 sample in normal operation.

Detector
--------

For each polarization pair (a, b) from (x, y) the unit forms the clock-tone sum

``M_ab = Σ_i A_low(i) · conj(B_high(i))``

and its determinant ``det M = M_xx · M_yy − M_xy · M_yx``. With a total delay
``D`` of the signal after chd_cdc, ``M_ab`` turns as ``exp(−j π D)`` and
``det M`` as ``exp(−j 2π D)``, so the determinant has a period of one sample.
Its magnitude does not depend on ``D``, on the carrier offset or on the state
of polarization, which makes it the CD scan metric.

The arithmetic is fixed point and bit exact. Every shift is arithmetic and
rounds towards minus infinity (floor).

#. Bin products use three real multiplies. For ``A = a_r + j a_i`` and
   ``B = b_r + j b_i`` they are ``k1 = b_r (a_r + a_i)``,
   ``k2 = a_r (−b_i − b_r)`` and ``k3 = a_i (b_r − b_i)``. Each product is
   shifted right by 6 bits (``ProductShift``) and then summed over the B bins.
   ``Re M = Σk1 − Σk3`` and ``Im M = Σk1 + Σk2``. At P = 128 the components
   are 31 bits wide.
#. A block exponent ``e`` is shared by the eight components of M. Each
   component ``v`` gives ``u = v`` when ``v ≥ 0`` and ``u = −v − 1``
   otherwise. ``h`` is the position of the highest set bit of the OR of all
   ``u`` (−1 if all are zero) and ``e = max(0, h − 13)``. The mantissas
   ``M' = M >> e`` fit in 15 bits.
#. ``det' = M'_xx · M'_yy − M'_xy · M'_yx``, exact, 32 bits per component.
   The full determinant is ``det' · 2^(2e)``.
#. The magnitude is ``m = max(u(Re det'), u(Im det'))`` with ``u`` as above.
   For ``m > 0``, ``l`` is the position of its leading one and
   ``f = floor(m · 2^(16 − l)) − 2^16``. The log magnitude is
   ``L = (l + 2e) · 2^16 + f``, a piecewise linear ``log2`` with 16
   fractional bits. ``L = 0`` for ``m = 0``.
#. The average ``A`` is loaded with ``L`` at the first update after a reset or
   soft reset, and after that ``A ← A + (L >> s) − (A >> s)`` with
   ``s = metric_shift``.
#. The timing error is ``Im det'`` normalized by the integer part of the
   average, ``err = sat((Im det' · 2^14) >> max(0, (A >> 16) − 2e))``,
   saturated to ±(2^17 − 1). Beat ``n`` uses ``A`` as it stood after beat
   ``n − 1``. ``err`` has 14 fractional bits, so one unit is
   ``|det M| ≈ 2^(A >> 16)``, and near lock ``err ≈ −2π c (D − D0)``. Because
   the magnitude is taken as the larger part, ``c`` lies between about 1 and 3.
#. ``err_re`` is ``Re d(n)``, the real part of the determinant normalized to
   16 bits (step 1 of Rate preload). It drives the lock detector.

The normalization is a shift by the integer part of the log average. It needs
no divide and no CORDIC in the loop, and leaves a detector gain that varies by
at most a factor of three.

Metric
~~~~~~

``tr_ctl_status.metric`` is ``A``, the averaged log magnitude of ``det M``
(units of 2^−16 in ``log2``). It grows monotonically with the clock-tone
strength, so the CD scan picks the largest value. ``metric_valid`` is asserted
once ``2^metric_shift`` updates have been averaged since the last reset or
soft reset. The metric runs whether or not the loop is enabled.

Loop filter
-----------

The loop updates once per band edge. ``phase`` has 28 fractional bits and is
31 bits wide, and the integrator ``rate`` has 28 fractional bits (samples per
beat) and is 24 bits wide. For every ``err`` while ``loop_enable`` is high:

.. list-table::
   :header-rows: 1

   * - Step
     - Rule
   * - Proportional term
     - ``prop = (err · 2^11) >> kp_shift``
   * - Phase
     - ``phase ← phase + rate + prop − slip``
   * - Integrator
     - ``rate ← sat(rate + ((err · 2^10) >> ki_shift))``, saturated to ±(2^23 − 1)
   * - ``τ``
     - ``tr_cdc_tau = phase >> 18``

The phase update uses ``rate`` from before the same update. ``slip`` is 2^28
(one sample) for ``SlipAdvance``, −2^28 for ``SlipRetard`` and zero otherwise,
as decided below. The gains are
``Kp = 2^−(3 + kp_shift)`` samples and ``Ki = 2^−(4 + ki_shift)`` samples per
beat per unit of ``err``. With the detector slope of about 9.4 per sample at
``c = 1.5``, the register defaults (``kp_shift`` = 6, ``ki_shift`` = 12) give
a loop gain of 0.018 per beat and a damping of about 0.77. Against the 32-beat
budget of the timing loop this leaves a crossover near 0.025 rad per beat,
with 45° of delay at the crossover, and keeps the loop stable over the range
of ``c``. The proportional path alone can follow at most about
``Kp · 1.6`` = 0.003 sample per beat, the peak of the S-curve times ``Kp``.

Loop delay
~~~~~~~~~~

The timing loop must close within 32 beats, counted from the block whose band
edge drives an update to the first block that uses the new ``τ``. chd_tr takes
14 + T cycles from ``cdc_tr_edge_valid`` to the registered strobe on
``tr_cdc_valid`` (18 cycles at P = 128), which leaves 14 cycles for chd_cdc
from its H multiply to the band-edge output and from ``tr_cdc_tau`` back to
the H multiply. chd_cdc uses 10 of them, 7 for the H multiply and 3 for the
latch and the registered tree that carries ``τ`` to its bins. The loop
therefore closes in ``24 + T`` cycles, 26 at P = 16 and 28 at P = 128, which
is the delay in beats of the reference model at full beat rate.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - Pre-adds of the bin products
     - 1
   * - Bin multiplies
     - 2
   * - Adder tree, three operands per level
     - T
   * - Components of M
     - 1
   * - Block exponent and the shift by its multiple of 8
     - 1
   * - Shift by the rest of the exponent and pre-adds
     - 1
   * - Determinant multiplies
     - 2
   * - Determinant sum
     - 1
   * - Magnitude
     - 1
   * - Log magnitude
     - 1
   * - Average and error
     - 1
   * - Integrator
     - 1
   * - Phase, slip and strobe
     - 1

Synthesis of chd_tr alone at the slow corner (the unit step of ``make synth``,
with ``SYNTH_SIZES`` set to the size) met the 1,739 ps clock at every size in
the table. Synthesis trades spare time for area, so a slack of a few
picoseconds does not mean that the latest path is long.

.. list-table::
   :header-rows: 1

   * - P
     - Cells
     - Registers
     - Slack
     - Latest path
   * - 16
     - 99,691
     - 14,484
     - 1 ps
     - Phase integrator of the loop
   * - 32
     - 186,678
     - 26,479
     - 2 ps
     - Bin multiplies of the clock-tone sums
   * - 128
     - 705,453
     - 96,634
     - 14 ps
     - Bin multiplies of the clock-tone sums

Slips
-----

A slip is decided on the phase left by the previous update. If it is above
+0.75 sample the update subtracts one sample and commands ``SlipAdvance``. If
it is below −0.75 sample the update adds one sample and commands
``SlipRetard``. After a slip the phase sits about 0.25 sample on the other
side of zero, 0.5 sample from the opposite threshold, which is the
hysteresis.

The strobe of that update carries the new ``τ`` and the slip. chd_cdc applies
both to the next block that reaches its H multiply. That block delivers W
samples:

.. list-table::
   :header-rows: 1

   * - ``tr_cdc_slip``
     - Change of ``τ``
     - W
   * - ``SlipNone``
     - loop update only
     - S
   * - ``SlipAdvance``
     - −1 sample
     - S+1
   * - ``SlipRetard``
     - +1 sample
     - S−1

The block delivers the last W samples of the inverse transform at
``cdc_tr_sample[pol][0 .. W−1]`` in time order, with ``cdc_tr_window`` telling
which, and unused entries are zero. Because ``τ`` jumps by one sample the
opposite way, the output stream is continuous and no sample is lost or
repeated.

A slip is pending from its strobe until chd_tr receives a block whose
``cdc_tr_window`` is not ``SlipNone``. While a slip is pending the loop keeps
updating and sending strobes, but decides no further slip, so chd_cdc never
holds more than one slip. chd_cdc must keep a received slip until a block
takes it. A later strobe with ``SlipNone`` updates ``τ`` only and never cancels
the held slip. If 64 blocks arrive without the slipped window, chd_tr takes
the slip as lost and clears the pending state, so that slips can resume.
``slip_count`` counts commanded slips.

Note that ``τ`` advances once per band edge. When bubbles separate two blocks,
the block that follows can see one update more or less than the drift asks
for, which adds a jitter of one update's worth of drift (±0.026 sample at
P = 128 and 100 ppm).

Gearbox
-------

The gearbox holds a residue of up to 2S samples per polarization, in flops.
In every cycle the block of that cycle (if any) is appended to the residue,
and if S or more samples are then present the earliest S are sent as one
output beat. One beat at most leaves per cycle.

* A block of S−1 samples leaves a bubble when the residue was empty.
* A residue of S or more samples after an output is a surplus beat, which is
  sent in the next cycle without an input block (or with one, if one arrives).
* If more than 2S samples would remain after the output beat, the next S
  samples after it are dropped as one whole beat, ``overflow_count`` counts
  it (saturating) and ``overflow`` is set until a reset or soft reset.

Overflow occurs only when the symbol rate including the clock offset exceeds
``P × f_clk``. A beat that a block completes is on ``tr_mimo_valid`` two
cycles after that block's ``cdc_tr_valid``.

The fill, the output and drop decisions and the count of samples that belong
to older blocks are worked out in parallel for each of the four block lengths
(none, S−1, S and S+1), each from registered counts and constant compares. The
registered window of the block then selects one set, so no decision waits on
the sum of the fill and the block length.

Every output beat gets ``out_beat`` from a counter that starts at zero after a
reset or soft reset and wraps. ``in_beat`` is the ``in_beat`` tag of the
newest block that has samples in the beat.

Rate preload
------------

At P = 128 and 100 ppm the timing drifts 0.0256 sample per beat and
``det M`` turns about 0.161 rad per beat. With a 32-beat loop delay no stable
proportional gain pulls this in, and the integrator alone cannot either. The
unit therefore measures the rotation while the loop is held and loads the
integrator with it.

At small P a single determinant is mostly noise (at P = 16 and 10 dB the
mean of ``d`` was 0.1 to 0.2 of its magnitude in the chain tests), so the unit averages ``d``
coherently over a window of ``W = 512/P`` band edges before it measures the
turn between windows. At ±100 ppm the determinant then turns by 0.64 rad from
one window to the next at every P.

#. Each ``det'`` is normalized to 16 bits by a shift of ``l − 14`` (right for
   a positive amount, left otherwise), giving ``d(n)``. ``d`` is zero for a
   zero magnitude.
#. Every ``W`` band edges since the last reset, the window average
   ``a(k) = (Σ d) >> log2(W)`` over those edges is formed, and
   ``c(k) = a(k) · conj(a(k − 1)) >> 4``, with ``a`` zero before the first
   window.
#. ``R ← R + (c >> L) − (R >> L)`` with ``L = log2 P``, for the real and
   imaginary parts, once per window. That is a time constant of P windows,
   which is 512 band edges at every P and half the shortest hold.
#. An iterative divider forms ``q = floor(|Im R| · 2^20 / Re R)``, one bit per
   cycle, restarting as soon as it finishes. ``q`` is zero when ``Re R ≤ 0``
   and is limited to 2^20 − 1.
#. The tangent is turned into an angle as ``φ = q − (t³ >> 6)``, where
   ``t = q >> 8`` and ``t³ = ((t · t) >> 12) · t``. That is
   ``atan(x) ≈ x − x³/4``, within 1.2 % for angles up to 0.65 rad.
#. The preload value is ``sign(Im R) · min((φ · 5215) >> (16 − log2 P), L)``
   with the limit ``L = min(80,531 P, 2^23 − 1)``, which is a drift of 150 ppm
   or the integrator rail, whichever is lower.

The time constant is set in band edges rather than in windows because the
noise of the turn falls with the number of band edges averaged. At P = 128 a
window holds four band edges, so a time constant of 16 windows would use
only 64 of the 1,024 band edges of the hold. On use case 2's channel at low
SNR, where a carrier 2.5 GHz off the centre of the matched filter weakens the
clock tone, such a preload misses the drift by more than the pull-in range
and the loop slips in the clock step. With 512 band edges the model's
preload on that sweep (``make perf``, model half, zero clock offset) is
within 0.0026 sample per beat at every point but one, and 0.0035 at 5 dB
with differential encoding, where the loop slips once before it locks.

The rotation average, the window sum, the window count and the previous
window are cleared by a soft reset and in the first cycle of a loop reset,
that is a cycle with ``loop_reset`` high after one with it low. While the
loop was closed the determinant hardly turned, and with a time constant of
512 band edges such turns would still hold about 12 % of the average after
a hold of 1,088 beats, so the preload would fall short of the drift by that
much. A sample that arrives in the clearing cycle is dropped. The window
count starts again from zero, so the first window after the clear is a full
one.

In every cycle in which ``rate_preload`` is high the integrator takes the
preload value and the phase is not changed. The sequencer must hold
``loop_enable`` low for at least 1,024 band edges of the clock step, assert
``rate_preload`` for one cycle and then raise ``loop_enable``. A shorter hold
leaves the average partly filled with the rotation seen before the hold, or
with zero after a reset, and the limit ``L`` keeps such a preload off the
rail. Note that ``L`` is 0.0048 sample per beat at P = 16, so a preload at the
limit against the drift is outside the pull-in range. In ``tr_chain_short``
the hold is 32 band edges after a reset, the preload is zero because only one
window has been seen, and the loop pulls in at +100 ppm without it.

The preload must land within the proportional pull-in range of about 0.003
sample per beat. In ``make test`` it came within 0.0001 sample per beat of
the drift in ``tr_loop`` at P = 16, 32 and 128, within 0.0004 in the
``tr_chain`` tests at 20 dB, and within 0.001 at 10 dB and P = 16.

Controls and status
-------------------

.. list-table::
   :header-rows: 1

   * - Control
     - Effect
   * - ``loop_enable``
     - Low holds ``phase``, ``rate`` and ``τ``, and sends no strobe. Metric
       and rotation keep running.
   * - ``loop_reset``
     - Clears ``phase``, ``rate``, the lock state and any pending slip, and
       sends a strobe with ``τ`` = 0 and no slip in every cycle it is high.
       Its first cycle after a cycle low also restarts the rotation average
       (see Rate preload).
   * - ``rate_preload``
     - Loads the integrator with the preload value.
   * - ``counter_clear``
     - Clears ``overflow_count`` and ``slip_count``. A drop or slip in the
       same cycle is not counted.

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
   * - ``metric``, ``metric_valid``
     - Averaged log magnitude of ``det M``
   * - ``locked``
     - Loop is locked (below)
   * - ``tau``
     - Latest ``τ``
   * - ``rate``
     - Integrator
   * - ``overflow``
     - Sticky gearbox overflow
   * - ``overflow_count``
     - Dropped beats, saturating
   * - ``slip_count``
     - Commanded slips, saturating

The lock detector averages the real part of the normalized determinant as
``E ← E + err_re − (E >> 9)`` on every update while the loop is enabled, so
``E`` is 512 times the mean of ``Re d``. After each update, ``locked`` is set
once ``E`` has been above 2,048 · 512 for 64 consecutive updates, and cleared
as soon as ``E`` falls below 1,024 · 512, when the loop is disabled, or on a
loop reset.

In lock the determinant points along the real axis and ``E`` settles at the
coherent part of ``d``, which depends on the SNR and P but not on the signal
level. A full-scale ``d`` is 16,384 to 23,170. In the chain tests at P = 16,
``E/512`` in lock was 8,600 to 15,500 at 20 dB, 7,800 at 10 dB, and 1,900 at
10 dB with a carrier offset of 2.5 GHz. Out of lock the determinant turns
and ``E`` averages towards zero. Because ``Re d`` stays within about
±23,000, the noise of ``E/512`` over its 512-update memory stays below about
23,000/32 = 720. A loop that slips cycles does not turn evenly, because it
dwells near the lock point between slips. At P = 16 and 20 dB such a loop
(``tr_loop``, 0.0256 sample per beat without the preload) held ``E/512`` at
1,000 to 1,650 for some hundreds of updates, so the entry threshold is set
above that. At P = 16 and 10 dB with a 2.5 GHz carrier offset the margin is
gone unless chd_cdc centres its matched filter on the carrier, and the loop
of ``tr_chain_cd`` was then reported locked only late.

Resets
------

``rst_n`` and ``ctl_dp_reset`` return the loop, the metric, the rotation
average, the gearbox, the counters and the sticky flags to zero. While
``ctl_dp_reset`` is high no strobe and no output beat is sent. The
configuration (``kp_shift``, ``ki_shift``, ``metric_shift``) is committed
through ``chd_cfg_commit`` in the input tag domain, qualified by
``cdc_tr_valid`` and ``cdc_tr_tag``.

Verification
------------

The unit tests drive chd_tr alone from NumPy stimulus, with expected values
from the NumPy model in ``dv/unit/tr/tr_model.py``, which follows this page.
``make test`` runs them from ``dv/tests.list``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``tr``
     - Detector S-curve against the model at 0 and ±2.5 GHz carrier offset
       and at a DGD of T/2 with 45° SOP, bit exact for ``err``, ``err_re``,
       ``metric`` and ``metric_valid``, with random gaps between band edges
   * - ``tr_loop``
     - Lock to a fixed delay, rate preload and tracking of ±100 ppm, with
       slips in both directions, closed through a behavioural chd_cdc that
       holds a slip until a block takes it, one slip lost on the way (slips
       resume after the 64-block expiry), and a soft reset in mid-traffic
       followed by a new lock
   * - ``tr_gearbox``
     - Gearbox output, tags and status against a sample-queue model under
       random slips, runs of slips, bubbles, surplus beats, overflow drops,
       counter clear and a soft reset in mid-traffic

The loop test requires a mean timing error within 0.05 sample of the model's
lock point, no error beyond 0.25 sample (a loop cycle slip would exceed 0.5),
the expected number and direction of slips and a preload within 0.0005 sample
per beat of the drift. Each hold begins with a pulse of ``loop_reset`` after
the loop has tracked the opposite drift or a fixed delay, so the bound fails
if the rotation average is not restarted. After the lost slip it runs 2,400
blocks at +100 ppm
and requires the slips to resume. It also runs 0.0256 sample per block
without the preload (beyond 100 ppm below P = 128), reports whether the loop
locks, and requires ``locked`` to stay low throughout if the loop slips
cycles. Its ``check.py`` replays the logged errors,
controls and returned slips through the loop model of ``tr_model.py`` cycle
by cycle and requires every strobe (``τ`` and slip), the integrator and
``locked`` to match bit for bit. It also replays the rotation average from the
logged ``d(n)`` and requires every new preload value to equal the model's
value for one of the averages of the previous 64 cycles, because the divider
takes its snapshot at a time of its own.

Chain tests
~~~~~~~~~~~

The ``tr_chain`` tests run the real chd_fe, chd_cdc and chd_tr on DP-QPSK
from the channel emulator of ``dv/model/channel.py`` (root-raised cosine 0.1,
random SOP), about 5,000 beats at 87 % beat duty. The testbench holds the loop
for 1,024 band edges, pulses ``rate_preload`` and then raises
``loop_enable``, with the configuration committed at once (``kp_shift`` 6,
``ki_shift`` 12, ``metric_shift`` 6). Its ``check.py`` requires:

* a preload within the 150 ppm limit and, after a full hold, within 0.003
  sample per beat of the drift,
* ``locked`` within 1,000 band edges of ``loop_enable``, and held to the end,
* from 512 band edges after lock, ``τ`` (unwrapped over the slips) on a line
  whose slope is the drift within 10 % (or 0.0002 sample per beat), with a
  residual below 0.1 sample rms and 0.35 sample peak, and the integrator on
  the drift within the same bound,
* no slip after ``loop_enable`` at zero offset, otherwise slips in lock within
  two of the drift times the band edges, all in the direction of the drift,
* no gearbox overflow and every block sample in the output beats, and
* no lost or repeated sample in the output stream, seen as a sign change of
  the clock tone of ``|x|²`` between windows of 4,096 samples.

.. list-table::
   :header-rows: 1

   * - Test
     - Link
     - P = 16
     - P = 32
   * - ``tr_chain_zero``
     - 0 ppm, 20 dB, +2.5 GHz, 5 ps DGD
     - locked after 177 edges, no slip
     - locked after 129 edges, no slip
   * - ``tr_chain_cd``
     - 0 ppm, 10 dB, 200 ps/nm, −2.5 GHz, 4 ps DGD, centre searched
     - locked after 680 edges, no slip
     - locked after 430 edges, no slip
   * - ``tr_chain_cd_centred``
     - as ``tr_chain_cd`` without carrier offset
     - locked after 236 edges, no slip
     - not run
   * - ``tr_chain_cd_slow``
     - −100 ppm, 20 dB, 200 ps/nm, +2 GHz, 6 ps DGD
     - locked after 172 edges, 13 slips for 12.6
     - locked after 142 edges, 25 slips for 25.3
   * - ``tr_chain_fast``
     - +100 ppm, 20 dB, +1 GHz, 5 ps DGD
     - locked after 223 edges, 12 slips for 12.4
     - locked after 275 edges, 25 slips for 24.4
   * - ``tr_chain_slow``
     - −100 ppm, 10 dB, −1.5 GHz, 3 ps DGD
     - locked after 397 edges, 12 slips for 11.8
     - locked after 286 edges, 25 slips for 24.4
   * - ``tr_chain_short``
     - as ``tr_chain_fast`` at +2.5 GHz, held for 32 edges only
     - preload 0, locked after 262 edges, 15 slips for 15.4
     - not run

The slips are counted from the lock to the end of the run, against the drift
times the band edges in that span. The drift is ``2P`` times the clock offset
of the emulator, with its sign, so these tests also check the delay convention
and the band-edge pairing between chd_cdc and chd_tr end to end. A positive
offset, for which the receiver takes fewer samples than were sent, raises
``τ`` and is answered with ``SlipAdvance``, whose blocks deliver S + 1
samples.

No run overflowed the gearbox or lost a sample. In ``tr_chain_cd`` the
testbench runs chd_cdc's centre search from the first band edge, as the
centring step does, without being told the offset (Dispersion compensation,
section Band centring). The search stops at bin -1 after 123 band edges, well
inside the hold, so the clock step starts with the matched filter on the
carrier. Without the search the same link locked only after 3,006 band edges,
because a filter centred on zero at 2.5 GHz offset moves the signal's
roll-off band away from the filter's and weakens the clock tone.

``dv/bind/chd_tr_chk.sv`` checks sample conservation (samples in equal samples
out plus buffered plus dropped), the fill bound, that no second slip is sent
while one is pending, that every strobe other than a loop reset follows its
band edge by exactly 14 + T cycles, and that no beat or strobe leaves during a
soft reset.
