Demapper (chd_llr)
==================

chd_llr turns every data symbol from chd_fsync into max-log Gray
log-likelihood ratios, scaled by the reciprocal of a noise variance that it
estimates from the known symbols of each superframe. The bit mapping and the
sign convention (a positive LLR means bit 0) are those of *Framing and
modulation*, section Symbol mapping.

Pipeline
--------

chd_llr is a plain pipeline of 5 cycles. The input beat is registered in the
first stage together with the committed configuration. The second stage forms
each metric as a sign and a magnitude, the third multiplies the magnitude by
the two halves of the scale, the fourth adds the partial products with the
rounding constant, and the fifth shifts, saturates and applies the zero rule
in the registers that drive the output. ``llr_fec_valid`` is the pipeline valid ANDed with
the live ``ctl_llr_ctrl.frame_locked`` and with the inverse of
``ctl_dp_reset``, so the port is never valid while frame lock is low or during
a soft reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``llr_fec_llr[i][pol][b]``
     - LLR of bit position ``b`` of symbol ``i`` of polarization ``pol``
   * - ``llr_fec_mask[i]``
     - ``fsync_llr_mask[i]`` of the beat
   * - ``llr_fec_sf_start``
     - ``fsync_llr_sf_start`` of the beat
   * - ``llr_fec_mode``
     - mode the beat was demapped with
   * - ``llr_ctl_status.noise_variance``
     - latest noise estimate ``ν``, unsigned Q0.16
   * - ``llr_ctl_status.noise_valid``
     - at least one estimate has been made since reset
   * - ``llr_mimo_ring.valid``, ``llr_mimo_ring.offset``
     - the noise estimate handed to chd_mimo, a valid bit and the ring
       offset ``N`` (17 bits unsigned) in chd_mimo's output scale (see Ring
       offset for the equalizer). chd_ctl reads the valid bit as
       ``LLR_NOISE.ring_valid``.

Metrics
-------

Let ``x`` be one component of the symbol (I for positions 0 and 2, Q for
positions 1 and 3), a 12-bit signed value. In QPSK mode the metric of
positions 0 and 1 is ``m = x``, and positions 2 and 3 are zero. In 16QAM mode,
with ``U = 256``:

.. list-table::
   :header-rows: 1

   * - Position
     - Metric
   * - 0, 1 (sign bit)
     - ``m = x`` when ``|x| ≤ 2U``, otherwise ``m = 2x - 2U`` for ``x > 0`` and
       ``m = 2x + 2U`` for ``x < 0``
   * - 2, 3 (magnitude bit)
     - ``m = |x| - 2U``

These are the max-log LLRs ``2 U m / σ²`` for a per-component noise variance
``σ²`` (``2 A x / σ²`` with ``A = 512`` in QPSK). The metric is a 13-bit
signed value.

Scaling and rounding
--------------------

The output LSB is half a nat, so the output is ``4 U m / σ²`` (``4 A x / σ²``
in QPSK), rounded. With the reciprocal ``R`` described below this is
``p = m × R`` followed by a shift of ``k = 18`` bits in 16QAM mode and
``k = 17`` in QPSK mode:

1. ``mag = min(31, (|p| + 2^(k-1)) >> k)``, which rounds half away from zero
   and saturates symmetrically.
2. If ``mag`` is 0 it becomes 1.
3. The LLR is ``-mag`` when ``p < 0`` and ``+mag`` otherwise.

``p < 0`` exactly when ``m < 0``, which is the hard decision of that bit being
1 (a component of exactly 0 decides bit 0, and ``|x| = 2U`` decides the outer
level). The sign of every LLR therefore equals the hard decision. QPSK
positions 2 and 3 and every position of a symbol whose mask bit is 0 are set
to 0 and are the only exemptions.

The multiply is split as ``|m| × R[9:0]`` and ``|m| × R[19:10]``, two
12 × 10 bit products, in the third stage. The fourth stage adds them with
the rounding constant. For a negative metric it adds the complements of both
products instead, which gives ``-mag`` before saturation without a
negation after the add. ``|m|`` is at most 3,584.

Noise estimate
--------------

Every symbol with ``fsync_llr_pilot`` set is compared with its known point,
``(±A, ±A)`` with the signs of its reference quadrant and ``A = 512`` in QPSK
or ``A = 768`` in 16QAM (the corner points). Each error component is
saturated to a magnitude of 2,047 and squared, and the squares of both
components of both polarizations are summed over the superframe into ``E``
(32 bits, saturating). A superframe holds 2 × 191 known symbols, so the
per-component variance is ``σ² = E / 764``.

The sum is closed at each ``fsync_llr_sf_start``. It is used only when the
sum began at the previous ``fsync_llr_sf_start``, so a partial superframe
after reset, soft reset or a lock change is discarded. From a closed sum two
sequential restoring dividers compute:

.. list-table::
   :header-rows: 1

   * - Value
     - Definition
     - Use
   * - ``ν``
     - ``min(65535, floor(E / 3056))`` in QPSK, ``min(65535, floor(E / 6876))``
       in 16QAM, the mode of the summed superframe
     - status, ``σ² / A²`` in Q0.16
   * - ``R``
     - ``min(2^20 - 1, floor(764 × 2^28 / E))``, and ``2^20 - 1`` for ``E = 0``
     - scale of the metrics

``R`` is ``2^28 / σ²``, so ``m × R >> 18`` is ``4 × 256 × m / σ²`` and
``x × R >> 17`` is ``4 × 512 × x / σ²``. The ``ν`` divider takes one quotient
bit per cycle and finishes in 32 cycles. Because ``R`` saturates for every
``E`` up to ``764 × 2^8 = 195,584``, the ``R`` divider starts from that
partial remainder and forms only the last 20 quotient bits, two cycles per
bit, with the 32-bit trial subtraction split into halves. It finishes in 40
cycles.
The estimate counts every pilot error, so besides the channel noise it holds
the distortion that the chain adds (adaptation noise of the equalizer,
residual phase and timing error), which is what the demapper must scale by.
In 16QAM mode the pilots are corner points, and a phase error moves a corner
point 1.8 times as far in power as the average symbol. ``ν`` therefore
overstates the noise of the average symbol by 0.1 to 0.5 dB on use case 7's
channel (*Monitor*, section Gap between the pilot SNR and the channel).

The new ``R`` is taken at the next ``fsync_llr_sf_start``, so superframe
``k + 2`` is demapped with the estimate of superframe ``k``. Until the first
estimate is taken ``R`` is 16,384, which is ``ν = 1/16`` in QPSK. The
estimate and the scale are kept across a loss of frame lock and return to
their reset values on reset and soft reset.

Ring offset for the equalizer
-----------------------------

chd_mimo raises the target power of its three 16QAM rings and its two ring
thresholds by the noise power of its own output, because the mean power of a
noisy ring is its nominal power plus the noise power. chd_llr provides that
power, ``N``, from the pilot estimate of one superframe, once per superframe,
together with a valid bit. While the bit is clear chd_mimo runs CMA, so an
estimate that did not come from a clean superframe never drives the rings.

Conversion
~~~~~~~~~~

``ν`` is the per-component variance of a 16QAM pilot error divided by
``A² = 768²`` in Q0.16, so the per-component variance at chd_llr's input is
``σ² = 9 ν`` and the complex noise power is ``18 ν``. Between chd_mimo's
output and chd_llr's input the symbols pass two compensated CORDICs of the
same instance (chd_foe's polar conversion and chd_cpr's Cartesian output,
14 stages, *Carrier recovery*, section CORDIC). Each has the amplitude gain
``c = K × 39,797 / 2^16 = 1.0000018`` with ``K = 1.6467603``, the product
of ``sqrt(1 + 2^(-2i))`` for ``i = 0 … 13``. chd_fsync turns symbols by whole
quarter turns, and the sign extension into chd_foe and the saturations on the
way change nothing below full scale, so the power gain from chd_mimo's output
to chd_llr's input is ``c⁴ = 1.0000072``. In chd_mimo's output scale the
complex noise power is therefore::

    N = 18 ν / c⁴ = 17.99987 ν

rounded half up with the constant ``1,179,640 = 2^20 + 2^17 − 2^3``, which
is ``18 × 2^16 / c⁴`` rounded::

    N = (ν_r × 1,179,640 + 2^15) >> 16

``ν_r`` is ``ν`` clamped to the SNR range of the ring rule::

    ν_r = min(3,641, max(36, ν))

The product is ``18 ν_r × 2^16 + (2^15 − 8 ν_r)``, and ``8 ν_r`` is below
``2^15`` over the whole range, so ``N = 18 ν_r`` exactly. chd_llr forms it as
``(ν_r << 4) + (ν_r << 1)``, in the cycle after ``ν_r`` is loaded. The
CORDIC gains therefore change no value of ``N``, and they would matter only
for estimates above ``ν = 4,096``, which the clamp excludes.

The range is a 16QAM data Es/N0 of 10 to 30 dB. The data symbols have the
mean power ``10 × 256²`` and the pilots ``18 × 256²``, so the Es/N0 that an
estimate stands for is ``655,360 / (18 ν)``, which is 10.0 dB at ``ν = 3,641``
and 30.0 dB at ``ν = 36``. ``N`` therefore lies between 648 and 65,538.

Pilot-error test
~~~~~~~~~~~~~~~~

A known symbol is a pilot error when the quadrant of the received symbol
differs from its reference quadrant. Each component is decided by its sign,
and a component of exactly 0 counts as positive, as in Metrics. Reference
quadrant 0 is ``(+, +)``, 1 is ``(−, +)``, 2 is ``(−, −)`` and 3 is
``(+, −)``, the signs of the known point in Noise estimate. The errors of
both polarizations are counted over the same superframe as ``E``, and a
superframe passes the test when it holds at most 31 pilot errors out of its
382 known symbols. A superframe whose pilots are compared with the wrong known
values (after a dropped beat) gives about 290 errors, and one of which half
is noise (after a loss of signal) about 140. At the 16QAM threshold SNR the
corner points see no pilot error in practice, and QPSK at its threshold SNR
gives about 15.

Valid bit
~~~~~~~~~

A clear event is any of the following, seen with the beat in the first
pipeline stage:

* ``ctl_llr_ctrl.frame_locked`` low,
* ``ctl_llr_ctrl.ring_clear`` high (chd_ctl raises it outside the track
  step, on a beat below the loss-of-signal threshold and on a gearbox
  overflow event, *Control and sequencer*, section Ring clear),
* a valid beat whose mode differs from that of the previous valid beat (a
  mode change, which happens only at symbol 0 of a superframe).

Soft reset and reset clear everything below.

A superframe qualifies when every one of these holds:

#. Its first beat (``fsync_llr_sf_start`` high) and its closing beat (the
   next ``fsync_llr_sf_start``) are both valid beats in the first stage, and
   no clear event occurs in any cycle from the cycle of its first beat to the
   cycle at whose end the valid bit is set, both included. A superframe spent
   wholly in frame lock and without a clear therefore qualifies, and one that
   begins with a mode change does not.
#. It is a 16QAM superframe.
#. It passes the pilot-error test.

``ν_r`` is loaded at the end of the cycle in which the ``ν`` divider
finishes. For a qualifying superframe ``llr_mimo_ring.offset`` takes ``N``
and ``llr_mimo_ring.valid`` is set at the end of the next
cycle, so the new estimate is on the port ``D + 36`` cycles after the closing
beat is in the first stage, where ``D = 4 + log2(4P)`` is the delay of the
sum tree (46 cycles at P = 16, 47 at P = 32 and 49 at P = 128). The estimate
of a superframe that does not qualify changes neither. In every cycle that
follows a clear event ``llr_mimo_ring.valid`` is low,
and a clear takes precedence over a set at the same edge. The offset keeps
its value across a clear. Reset and soft reset clear the valid bit and set
``ν_r`` and the offset to 0.

After the bit is cleared it is set again only by the estimate of the first
superframe that starts after the clear events have ended, so a stale or
garbage estimate (pilots misaligned after a dropped beat, half the pilots
noise after a loss of signal) never drives the rings. The estimate of
superframe ``k`` reaches chd_mimo during superframe ``k + 1``, within
64 cycles of its closing beat, and the loop budget for
the ring powers is 2 superframes from the start of superframe ``k`` to the
first chd_mimo beat that uses them (*Adaptive equalizer*, section Error).
The bound checker ``dv/bind/chd_ring_chk.sv`` measures it in every top-level
test, in beats at chd_llr's input from the first beat of the estimated
superframe to the cycle in which the first chd_mimo beat loads stage 9 with
the new rings, and fails above ``2 × 8192 / P`` beats. It also reports the
time from where that superframe left chd_mimo, which adds the latency of the
chain between the two units.

The demapper's own scale ``R`` and the status ``noise_variance`` follow
Noise estimate and do not depend on the valid bit.

The unit test ``llr_ring`` (P = 16 and 32) compares every change of
``llr_mimo_ring`` with this rule cycle by cycle, over a change from QPSK to
16QAM, estimates clamped at both ends, a superframe with 80 pilot errors, a
lost frame lock and a ring clear (the last two at P = 16 only). The other
demapper tests compare the port with the rule as well, and the checker
``dv/bind/chd_llr_chk.sv`` asserts that the bit is low after every clear and
that the offset is a multiple of 18 within the clamped range.

Mode
----

The mode comes from the committed configuration (``chd_cfg_commit`` in the
output tag domain, fed by the input beat's valid and tag). A commit tagged
with the out-beat number of a superframe start changes the mode exactly at
symbol 0 of that superframe, and ``llr_fec_mode`` reports it from that beat
on. ``diff_decode`` is applied by chd_fsync and is not used here.

Size and timing
---------------

The figures below come from ``make synth`` at the slow corner with
``SYNTH_SIZES`` set to 16 and 32, run for this unit and chd_fsync alone. They
are estimates before layout, which the synthesis step rates as accurate to
about 3 %, so the margins below are not a guarantee of closure after layout.

.. list-table::
   :header-rows: 1

   * - ``P``
     - Cells
     - Registers
     - Slack at 1,739 ps
   * - 16
     - 105,175
     - 15,125
     - 8 ps
   * - 32
     - 209,223
     - 29,879
     - 0 ps

The latest path at both sizes is the 12 × 10 bit partial product of the third
stage. ``P = 128`` was not synthesized.

Soft reset
----------

While ``ctl_dp_reset`` is high every register returns to its reset value and
``llr_fec_valid`` is low. In the first cycle after release the unit runs with
the committed configuration.
