Dispersion compensation (chd_cdc)
=================================

chd_cdc compensates chromatic dispersion in the frequency domain by
overlap-save with 50 % overlap. Every valid input beat forms a block of
``N = 2S = 4P`` points per polarization, the previous beat's ``S`` samples
followed by the current beat's ``S`` samples. A forward chd_fft transforms the
block, every bin is multiplied by the response ``H(k)``, and an inverse chd_fft
returns to the time domain. The last samples of the inverse transform are the
output. There are four chd_fft instances, a forward and an inverse transform
for each polarization, and both polarizations use the same ``H(k)``.

``H(k)`` holds the dispersion phase, a linear phase for the fractional delay
``τ`` from chd_tr, and the root-raised-cosine matched filter as its magnitude.
chd_cdc also hands chd_tr the bins of one band edge of the compensated spectrum
and takes whole-sample slips at block boundaries.

``P`` is ``SymbolsPerBeat``, ``S = 2P``, ``N = 4P`` and ``L = log2(N)``.
Bin ``b`` (0 to ``N - 1``) of a transform has the signed index ``k = b`` for
``b < N/2`` and ``k = b - N`` otherwise. Rounding written ``round(v / 2^n)``
means ``floor((v + 2^(n-1)) / 2^n)``, and ``sat_w`` clamps to the range of a
``w``-bit two's-complement number.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``ctl_dp_reset``, ``ctl_dp_commit``
     - in
     -
     - Soft reset and commit, as for every unit
   * - ``ctl_cdc_cfg``
     - in
     - ``cdc_cfg_t``
     - Frozen register set, taken through the commit register
   * - ``ctl_cdc_ctrl``
     - in
     - ``cdc_ctrl_t``
     - Live dispersion setting ``cd_ps_nm``
   * - ``fe_cdc_valid``, ``fe_cdc_sample``, ``fe_cdc_tag``
     - in
     -
     - Input beat from chd_fe
   * - ``tr_cdc_valid``
     - in
     - logic
     - One-cycle strobe that carries ``tr_cdc_tau`` and ``tr_cdc_slip``
   * - ``tr_cdc_tau``
     - in
     - ``tau_t``
     - Fractional delay in samples, 10 fractional bits, within ±1
   * - ``tr_cdc_slip``
     - in
     - ``slip_t``
     - Whole-sample slip for one block
   * - ``foe_cdc_freq``
     - in
     - ``freq_t``
     - Carrier frequency from chd_foe's NCO, used when ``centre_enable`` is set
   * - ``cdc_tr_valid``
     - out
     - logic
     - Output block valid
   * - ``cdc_tr_sample[p][i]``
     - out
     - ``sample_t``
     - Output sample ``i`` (0 to ``S``) of polarization ``p``
   * - ``cdc_tr_window``
     - out
     - ``slip_t``
     - Number of valid output samples ``W`` of the block
   * - ``cdc_tr_tag``
     - out
     - ``beat_tag_t``
     - Tag of the input beat that completed the block
   * - ``cdc_tr_edge_valid``
     - out
     - logic
     - One pulse per block with the band-edge bins
   * - ``cdc_tr_edge_low[p][i]``, ``cdc_tr_edge_high[p][i]``
     - out
     - ``spectrum_t``
     - Band-edge bins of the compensated spectrum
   * - ``cdc_ctl_status``
     - out
     - ``cdc_status_t``
     - ``cd_active``, ``coef_busy``, ``fft_saturated``

Registers
---------

.. list-table::
   :header-rows: 1

   * - Field
     - Source
     - Meaning
   * - ``cd_ps_nm``
     - live control
     - Dispersion to compensate ``D``, signed ps/nm
   * - ``sample_rate_mhz``
     - frozen set
     - ADC sample rate ``fs`` in MHz
   * - ``wavelength_pm``
     - frozen set
     - Carrier wavelength less 1,500 nm, in pm, so that
       ``λ_pm = 1,500,000 + wavelength_pm``
   * - ``centre_enable``
     - frozen set
     - Centres the matched-filter magnitude on the carrier (see Band centring)

Datapath
--------

.. list-table::
   :header-rows: 1

   * - Point
     - Width
     - Scale
   * - Input sample ``x``
     - 10, signed
     - chd_fe output
   * - Forward transform input
     - 14, signed
     - ``8x``
   * - Forward transform output ``X``
     - 14, signed
     - stages 0, 2, 4 ... divided by 2
   * - Compensated spectrum ``Y``
     - 14, signed
     - ``X · H``
   * - Inverse transform output ``z``
     - 14, signed
     - stages 1, 3, 5 ... divided by 2
   * - Output sample
     - 10, signed
     - ``sat_10(round(z / 8))``

The forward transform divides by 2 in its ``ceil(L/2)`` even stages and the
inverse transform in its ``floor(L/2)`` odd stages (chd_fft's
``ScaleSchedule`` of ``32'h5555_5555`` and ``32'hAAAA_AAAA``). The pair
therefore divides by ``N``, and a bin with ``H(k) = 1`` passes at unity gain
from input to output.

The response
~~~~~~~~~~~~

For bin ``b`` with signed index ``k``,
``H(k) = M(k) · exp(j 2π θ(k))``. The phase in turns is

``θ(k) = φ(|k|) - k τ / N - k / 4``,

where ``φ`` is the dispersion phase and ``τ = tr_cdc_tau / 1024`` in samples.
``exp(-j 2π k τ / N)`` delays the block by ``τ`` samples. The last term is a
fixed delay of ``S/2`` samples. The response of the dispersion is two-sided,
and the fixed delay centres it in the half of the block that is kept, so the
output of a block is valid for a response of up to ``±S/2`` samples. Output
position ``m`` of a block therefore corresponds to input position
``m - S/2 - τ`` of the same block.

The hardware forms, for every bin,

* ``φ16(|k|) = floor((A · k² mod 2^32) / 2^16)``, held in the coefficient bank,
* ``θ20 = (φ16 · 2^4 - k · tau · 2^(10 - L) - k · 2^18) mod 2^20``, in units
  of ``2^-20`` turn, where ``tau`` is the integer ``tr_cdc_tau``,
* ``q = floor(θ20 / 2^10)``, a 10-bit phase, and
* ``c = C(q)`` and ``s = S(q)`` from the phase table.

The phase table is stored as one quarter wave,
``T(i) = min(2047, round(2048 sin(2π (i + 0.5) / 1024)))`` for ``i = 0`` to
255. With ``q = 256 u + i``, the pair ``(c, s)`` is ``(T(255 - i), T(i))``,
``(-T(i), T(255 - i))``, ``(-T(255 - i), -T(i))`` or ``(T(i), -T(255 - i))``
for ``u = 0``, 1, 2 or 3. That is the cosine and sine at the middle of each
phase interval, which makes the truncation of ``θ20`` a rounding of the phase.

The magnitude ``M(b)`` is a 12-bit unsigned constant with 11 fractional bits,
``M = round(2048 · R(f))``, where ``R`` is the root-raised-cosine response of
roll-off 0.1 at two samples per symbol, unity in the passband and zero beyond
``|f| = 0.55 · fs / 2``, with ``f = k · fs / N``.

The multiply takes ``X`` through two rounding steps,

* ``V = sat_14(round(X · M / 2^11))``, each part separately, and
* ``Y = sat_14(round(V · (c + j s) / 2^11))``, real and imaginary parts
  rounded separately,

where the complex product uses three real multiplies with the same exact result
as the four-multiply form.

Dispersion phase
~~~~~~~~~~~~~~~~

``φ`` compensates the fibre, so ``2π φ(|k|) = π D λ² f² / c`` with
``f = k · fs / N``. That is ``φ = A · k² / 2^32`` turns with
``A = 2^32 · D λ² fs² / (2 c N²)`` (SI units inside). The hardware computes
``A`` without a divide, by four serial multiplies run in sequence,

#. ``u = λ_pm · fs``, then ``uh = floor(u / 2^7)`` (32 bits),
#. ``vh = floor(uh² / 2^24)`` (40 bits),
#. ``Q = floor(vh · K / 2^(16 + 2L))`` with the constant ``K = 8,456,855``
   (``round(2^28 · 10^-15 · 2^86 / (2 c · 64²))``), which is ``A`` per ps/nm in
   units of ``2^-16`` of the LSB of ``A``, and
#. ``A = sign(D) · floor(|D| · Q / 2^16)``, kept modulo ``2^32``.

Each step keeps the bits named, so ``uh`` is bits 38 to 7 of ``u``, ``vh``
bits 63 to 24 of ``uh²``, ``Q`` 36 bits from bit ``16 + 2L`` of the product,
and ``A`` bits 47 to 16 of ``|D| · Q`` before the sign is applied.

Steps 1 to 3 run only when ``wavelength_pm`` or ``sample_rate_mhz`` of the
frozen set has changed since the last run. The relative error of ``A`` is
below ``2^-20``, which is far below one phase-table step at the band edge.

The coefficient engine then writes ``φ16`` for ``|k| = 0`` to ``N/2`` into the
idle bank. It runs 32 interleaved second-difference recurrences, one per lane
``j``, each stepping 32 bins per cycle: lane ``j`` starts at
``φ(j) = A j²`` with first difference ``A · 32 · (2j + 32)``, and the first
difference grows by ``A · 2 · 32²`` per step. The lane start values come from
five doubling steps that use only shifts and adds. Every addition is modulo
``2^32``, so the recurrences give ``A · k² mod 2^32`` exactly. Each stored
value serves the two bins ``b = |k|`` and ``b = N - |k|``, so the engine writes
64 bins per cycle.

Regeneration
~~~~~~~~~~~~

The engine starts when it is idle and ``cd_ps_nm``, ``wavelength_pm`` or
``sample_rate_mhz`` differs from the values of its last run. It takes the
values as they are in the cycle in which it sees the difference. When it finishes, the banks swap, and
``cd_active`` takes the dispersion of the new bank. A setting that changes
during a run is taken up by the next run, which starts in the cycle after the
swap. The phase of a block is read from the active bank in a single cycle, so
every block uses one bank throughout, and the swap falls between blocks.

.. list-table::
   :header-rows: 1

   * - Run
     - Cycles with ``coef_busy`` high
   * - ``cd_ps_nm`` changed only
     - ``49 + ceil((N/2 + 1) / 32)`` (51 at ``P = 16``, 58 at ``P = 128``)
   * - wavelength or sample rate changed
     - ``175 + ceil((N/2 + 1) / 32)`` (177 at ``P = 16``, 184 at ``P = 128``)

The four multiplies are serial, one multiplier bit per cycle in a 32 × 40-bit
shift-and-add unit, because the scale changes only with the settings and a
parallel multiplier that wide would not fit the per-stage rules. A run that
the engine starts in cycle ``c`` for a dispersion change swaps the banks at
the end of cycle ``c + 49 + ceil((N/2 + 1) / 32)``, and 126 cycles later for a
change of the optical settings. The run that starts in the first cycle after a
reset, before the commit register has loaded, may take a zero scale, and the
next run then follows at once.

``coef_busy`` rises in the cycle after the change is seen and falls in the
cycle after the swap. While it is high, blocks use the old bank.

Timing, τ and slips
-------------------

If an input beat is valid in cycle ``t``, its block enters the forward
transforms in cycle ``t + 1``. The forward transform's ``out_valid`` for the
block is cycle ``h0 = t + 1 + Lf``, where ``Lf`` is the forward chd_fft's
latency. The H multiply takes seven stages, so the band-edge bins are valid in
cycle ``h0 + 7`` and enter the inverse transforms in that cycle. The output
block is valid in cycle ``h0 + 8 + Li``, where ``Li`` is the inverse
chd_fft's latency. With ``Lf = Li = L + 3 · floor((L - 1) / 2)`` that is cycle
``t + 33`` at ``P = 16`` and ``t + 51`` at ``P = 128``.

``tr_cdc_valid`` in cycle ``t_s`` latches ``tr_cdc_tau`` and ``tr_cdc_slip``
at the end of that cycle. The first block with ``h0 ≥ t_s + 1`` uses the new
``τ``, and that block's band-edge bins reflect it in cycle ``h0 + 7``. The path
from the strobe to the H multiply output is therefore 8 cycles at the least.
``τ`` stays in use for every later block until the next strobe.

A slip other than ``SlipNone`` stays pending until the first block with
``h0 ≥ t_s + 1`` takes it, and applies to that block alone. A strobe with
``SlipNone`` leaves a pending slip in place, and a strobe with a slip replaces a
pending one. chd_tr sends ``τ`` already moved by the slip (one sample lower
with ``SlipAdvance``, one higher with ``SlipRetard``), which keeps the output
continuous on the sample grid.

Output window
~~~~~~~~~~~~~

A block with slip ``SlipNone``, ``SlipAdvance`` or ``SlipRetard`` has the
window ``W = S``, ``S + 1`` or ``S - 1``. Its output samples are the last ``W``
samples of the inverse transform, positions ``N - W`` to ``N - 1``, placed at
``cdc_tr_sample[p][0]`` to ``cdc_tr_sample[p][W - 1]`` in time order.
``cdc_tr_window`` gives the slip of the block, and the entries from ``W`` to
``S`` are zero. ``cdc_tr_tag`` is the tag of the input beat that completed the
block.

Band edge
~~~~~~~~~

With ``B = 3P/8``, ``cdc_tr_edge_low[p][i] = Y`` at bin ``N/4 - B/2 + i`` and
``cdc_tr_edge_high[p][i] = Y`` at bin ``N/4 - B/2 + i + N/2``, for ``i = 0``
to ``B - 1``. ``Y`` includes the ``τ`` term and the magnitude. The edge bins
of a block are valid with ``cdc_tr_edge_valid`` in cycle ``h0 + 7``, ahead of
the block's time-domain output.

Timing loop
~~~~~~~~~~~

The timing loop is budgeted at 32 beats from the H multiply through chd_tr's
detector, loop filter and phase back to the H multiply. chd_cdc's share is the
path from the strobe to the band-edge output of the first block that uses it,
8 cycles. chd_tr must fit its detector and loop filter in the rest.

Band centring
-------------

A carrier offset moves the received spectrum off zero frequency, and a
magnitude centred on zero then cuts one band edge of the signal and passes
noise on the other. With ``centre_enable`` set, chd_cdc moves the magnitude to
the carrier by rotating it a whole number of bins, ``M'(b) = M((b - s) mod N)``.
The phase terms of ``H`` are not moved.

The shift ``s`` comes from ``foe_cdc_freq``, the NCO frequency ``ω`` of chd_foe
(a ``freq_t``, the phase advance per symbol with an LSB of 2^-24 turn). At two
samples per symbol a bin is ``fs/N``, so the carrier sits ``ω · N / 2^25`` bins
from zero. The hardware rounds this and limits it to the shifter's range,

``s = min(max(floor((ω + 2^(24 - L)) / 2^(25 - L)), -N/16), N/16 - 1)``.

The range of ``±N/16`` bins is ``±fs/16`` (±8 GHz at 128 GS/s) at every size,
which holds the ±2.5 GHz of carrier offset the receiver must accept. Because
the shift is whole bins, the magnitude can sit up to half a bin (``fs / 2N``)
from the carrier. That is 1 GHz at ``P = 16`` and 125 MHz at ``P = 128``. With
``centre_enable`` clear, or while ``foe_cdc_freq`` is zero, ``s = 0`` and the
response is the centred one of the previous sections.

.. list-table::
   :header-rows: 1

   * - ``P``
     - ``N``
     - Shift range (bins)
     - Shifter stages ``G = L - 3``
     - ``s`` at +2.5 GHz, 64 GBd
   * - 16
     - 64
     - -4 to 3
     - 3
     - 1
   * - 32
     - 128
     - -8 to 7
     - 4
     - 3
   * - 128
     - 512
     - -32 to 31
     - 6
     - 10

Note that chd_foe gives its frequency only after its own acquisition step.
Until then ``ω`` is zero, the magnitude stays centred, and the acquisition up
to and including the clock step runs as it does without centring.

Shifter and timing
~~~~~~~~~~~~~~~~~~

``foe_cdc_freq`` is sampled in every cycle that takes an input beat, so the
table moves at most once per block. The sampled value passes a rounding stage,
a limit stage that also adds ``N/16`` to form an offset of ``G`` bits, and a
barrel shifter of ``G`` stages. Stage ``i`` rotates the magnitude table by
``2^i`` bins where bit ``i`` of the offset is set, and its input table is the
magnitude rotated by ``-N/16``. The shifter output is registered into the
applied table, which every bin reads in the block's first H multiply stage
(cycle ``h0``). A block reads the whole table in that one cycle, so a change
falls between two blocks.

A block whose first H multiply stage is cycle ``h0`` uses the frequency sampled
with the last input beat taken in or before cycle ``h0 - G - 4``. That is
``h0 - 7`` at ``P = 16`` and ``h0 - 10`` at ``P = 128``. The latency of the
data path is unchanged.

Only bins whose magnitude differs over the shift range need a shifter register
and a variable magnitude multiply. The other bins keep the constant magnitude
of the centred table. The table and the test for a flat run of bins come from
``chd_cdc_table_pkg``.

Band edge
~~~~~~~~~

The band-edge window stays at the bins given in Band edge and does not follow
the shift, which keeps the ports and their meaning for chd_tr as they are. The
clock tone is the product of bins one symbol rate apart. A carrier offset
moves both band edges of the signal by the same number of bins, so the pairs
in the window still straddle the two edges with the same spacing, and the
tone's phase does not depend on the carrier. The offset moves the signal's
roll-off by ``Δf · N / fs`` bins within the ``B``-bin window (1.25 of 6 bins at
``P = 16`` and 2.5 GHz, 10 of 48 at ``P = 128``), so part of the window sees
less of the excess band. Centring removes the noise and the cut edge that the
centred magnitude caused, and the window keeps the rest.

Static delay
~~~~~~~~~~~~

A carrier offset also delays the whole block by ``D λ² Δf / c`` after
compensation. chd_cdc does not add this term to the linear phase. chd_tr's
``τ`` and slips follow it in any case, so what matters is whether the shifted
response still fits the kept half. At 2.5 GHz the shift is about 0.8 sample at
300 ps/nm and 128 GS/s, which the sizes tested here hold easily. At
2,400 ps/nm and 147.2 GS/s the band of ±40.5 GHz spans about ±115 samples,
±122 with the offset, against the ±128 that the fixed ``S/2`` delay leaves at
``P = 128``, so that margin is all there is at the dispersion limit.

Verification
~~~~~~~~~~~~

The unit test ``cdc_centre`` (``make test``, at ``P = 16`` and 32) runs a
centred band and bands at +2.5 and -2.5 GHz with centring on and off,
frequencies beyond the range in both directions, a soft reset in traffic and a
frequency that changes with every beat, and compares every output sample and
band-edge bin with the NumPy model. The chain tests ``tr_chain_cd_centre`` and
``tr_chain_cd_centre_late`` run the ``tr_chain_cd`` link (10 dB, 200 ps/nm,
-2.5 GHz) at ``P = 16`` with centring on and the true offset given from the
first band edge, or from band edge 2,600.

With the offset from the first band edge, the timing loop locks 625 band edges
after it is enabled, with no slip and 0.038 sample rms of ``τ`` residual
(``make test``). The late case is a known failure. Up to band edge 2,600 it
runs exactly as ``tr_chain_cd`` and has not locked, and it slips once on the
way. It locks 168 band edges after the frequency arrives, 1,742 after the loop
is enabled against the limit of 1,000, and then holds lock to the end with
0.037 sample rms. ``tr_chain_cd`` itself locks only after 3,006 band edges.
Centring therefore mends the timing loop at -2.5 GHz, but not a clock step
that must lock before chd_foe has its estimate.

Errors and resets
-----------------

Every chd_fft stage saturates and sets a sticky flag. ``fft_saturated`` has one
bit per instance, the OR of its stage flags: bit 0 the X forward transform,
bit 1 the Y forward transform, bit 2 the X inverse transform and bit 3 the Y
inverse transform. The flags clear only on a reset. The H multiply and the
output rounding saturate without a flag.

During ``rst_n`` or ``ctl_dp_reset`` every state returns to its reset value:
the previous-beat samples (zero), the transforms' pipelines and flags, ``τ``
(zero), the pending slip (none), both coefficient banks (zero phase),
``cd_active`` (zero), the sampled frequency and the applied magnitude
(centred) and the engine, which then regenerates if the settings
differ from zero. Input beats presented while ``ctl_dp_reset`` is high are
ignored, and ``cdc_tr_valid`` and ``cdc_tr_edge_valid`` are low in every cycle
in which it is high. The first block after either reset uses zeros for its
previous half.
