Dispersion compensation (chd_cdc)
=================================

chd_cdc compensates chromatic dispersion in the frequency domain by
overlap-save with 50 % overlap. Every valid input beat forms a block of
``N = 2S = 4P`` points per polarization, the previous beat's ``S`` samples
followed by the current beat's ``S`` samples. A forward chd_fft transforms the
block, every bin is multiplied by the response ``H(k)``, and an inverse chd_fft
returns to the time domain. The last samples of the inverse transform are the
output. There are four chd_fft instances, a forward and an inverse transform
for each polarization, and both polarizations use the same ``H(k)``. The multiply
of every bin is one chd_cdc_bin instance, and chd_cdc places these in four
chd_cdc_bin_group instances of ``N/4`` consecutive bins each.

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
     - Live dispersion setting ``cd_ps_nm``, and ``centre_search`` and
       ``centre_track`` from the sequencer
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
     - Carrier frequency from chd_foe's NCO, which sets the centre while
       ``centre_track`` is high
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
     - ``cd_active``, ``coef_busy``, ``fft_saturated``, ``centre``,
       ``centre_done``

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
     - Band centring on (see Band centring)
   * - ``centre_blocks_log2``
     - frozen set
     - Blocks integrated per decision of the fast walk of the centre search,
       ``K = 2^centre_blocks_log2``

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
values as they are in the cycle in which it sees the difference. When it
finishes, the written bank is copied into the applied bank in one cycle (the
swap), and ``cd_active`` takes the dispersion of the new phases. A setting that changes
during a run is taken up by the next run, which starts in the cycle after the
swap. The applied bank is a register that feeds at most two bins for each
entry. The phase of a block is read from it in a single cycle, so every block
uses one set of phases throughout, and the swap falls between blocks.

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

``tr_cdc_valid`` in cycle ``t_s`` latches ``tr_cdc_tau`` at the end of that
cycle. The latched ``τ`` reaches the bins through a registered tree of two
levels, a branch register for every 16 bins and a leaf register in each bin,
so the first block with ``h0 ≥ t_s + 3`` uses the new ``τ``. That block's
band-edge bins reflect it in cycle ``h0 + 7``. The path from the strobe to the
H multiply output is therefore 10 cycles at the least.
``τ`` stays in use for every later block until the next strobe.

The slip of the strobe is held back by two registers to stay with its ``τ``.
A slip other than ``SlipNone`` stays pending until the first block with
``h0 ≥ t_s + 3`` takes it, and applies to that block alone. A strobe with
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
10 cycles. chd_tr must fit its detector and loop filter in the rest.

Band centring
-------------

A carrier offset moves the received spectrum off zero frequency, and a
magnitude centred on zero then cuts one band edge of the signal and passes
noise on the other. With ``centre_enable`` set, chd_cdc moves the magnitude to
the carrier by rotating it a whole number of bins ``s``, the centre, so that
``M'(b) = M((b - s) mod N)``. The phase terms of ``H`` are not moved. The
centre lies from ``-N/16`` to ``N/16 - 1`` bins, which is ``±fs/16`` (±8 GHz
at 128 GS/s) at every size and holds the ±2.5 GHz of carrier offset the
receiver must accept.

The centre comes from two sources. During acquisition a blind search on the
uncompensated spectrum finds it, before the dispersion, the polarization state
or the timing are known. Once chd_foe's fine loop has settled, its NCO
frequency takes over. The sequencer selects the source with ``centre_search``
(high in the run phase of its centring step) and ``centre_track`` (high from
the frame step on). With ``centre_enable`` clear the centre is 0 and both
controls are ignored, except that a search reports itself stopped at once.

.. list-table::
   :header-rows: 1

   * - ``P``
     - ``N``
     - Centre range (bins)
     - Window width ``W`` (bins)
     - Carrier at ±2.5 GHz, 64 GBd (bins)
   * - 16
     - 64
     - -4 to 3
     - 8
     - ±1.25
   * - 32
     - 128
     - -8 to 7
     - 16
     - ±2.5
   * - 128
     - 512
     - -32 to 31
     - 64
     - ±10

Centre search
~~~~~~~~~~~~~

Dispersion and polarization rotation are all-pass and the noise floor is
flat, so the power spectrum of the received signal, summed over both
polarizations, falls away from the carrier symmetrically on both sides. The
search compares the power in two windows of ``W = N/8`` bins on the band
edges, placed symmetrically about the current centre ``s``:

* the upper window holds the signed bins ``k`` with ``3N/16 ≤ k - s < 5N/16``,
* the lower window holds the bins with ``-5N/16 < k - s ≤ -3N/16``.

For every bin of a window and each polarization the forward transform output
``X`` (before the ``H`` multiply) is cut to its top 10 bits,
``x = floor(X / 16)`` for the real and imaginary parts, and
``x_re² + x_im²`` is added over both polarizations. A block's window sum is
the sum over the window's bins, divided by ``2^(L - 3)`` and rounded down.
The search adds the window sums of the blocks of one decision into ``U``
(upper) and ``D`` (lower), each 31 bits wide, and takes the imbalance
``U - D``. It runs in two walks with the same stepping rule, a fast walk on
``K`` blocks per decision and a settling walk on
``K_s = 2^min(c + g, 10)`` blocks, where ``c`` is ``centre_blocks_log2`` and
``g = max(3, L - 5)``. At the reset value ``c = 5`` that is 256 blocks at
``P = 16`` and 32 and 512 at ``P = 128``:

* The search stops at once on a zero imbalance in the first decision of the
  fast walk or in any decision of the settling walk.
* On the first decision of a walk, or while the imbalance keeps the sign of
  the previous decision, the centre steps one bin toward the stronger window
  (up when ``U > D``) and the next decision follows.
* When the sign changes in the fast walk, or the imbalance is zero there, the
  centre stays and the settling walk starts from it with its own first
  decision.
* When the sign changes in the settling walk, the search stops. It first
  steps once more toward the stronger window, back to the previous centre, if
  the previous decision's ``|U - D|`` was smaller than the present one, so the
  centre ends on the better of the two bins.
* A step that would leave the centre range is not taken, and the search stops.

The settling walk is needed because one bin from the carrier the imbalance of
``K`` blocks is about as large as its own spread at the QPSK threshold SNR.
At ``P = 128`` and 6.3 dB Es/N0 the fast walk alone stopped one bin short of
a carrier at -10 bins. The spread grows with the square root of the window
width while the change per bin does not, so ``K_s`` grows with ``N`` above
``P = 32``. The smaller sizes have wider bins and must place a carrier a
quarter of a bin from the nearest one (±1.25 bins at ``P = 16``), which the
floor of eight times ``K`` covers. The fast walk keeps the far steps short.

Every rising edge of ``centre_search`` restarts the search from centre 0 with
its first decision, so a return from loss of signal with the opposite offset
takes no more steps than a cold start. The centre then jumps to 0 in the
cycle after the edge from wherever the search or the handover left it, which
at ``P = 128`` can be ten bins or more. ``centre_done`` is high from the stop
until the next rising edge. While ``centre_search`` is low the search waits.

The blocks of one decision are the first ``K`` (or ``K_s``) blocks that
leave the forward transforms after the centre has reached the window
selection. The decision follows once the last of them has passed the power
pipeline, and the next blocks are taken from the second cycle after a step.
At ``P = 16``, 87 % beat duty and ``K = 32`` a fast step took 42 to 46 cycles
(``cdc_search_return``, ``make test``).

The centring step's beat count comes mostly from the settling walk, which
takes two to four decisions. ``make centre-sweep`` runs the reference model's
search on the link of the search tests (below) for 40 seeds at each of
-2.5, 0 and +2.5 GHz with ``K = 32``. It counts the valid beats from the
start of the search to its stop, with 12 blocks skipped after every
decision for the power pipeline.

.. list-table::
   :header-rows: 1

   * - ``P``
     - Searches more than half a bin off
     - Valid beats, mean
     - Valid beats, most
     - Cycles at 87 % duty, most
   * - 16
     - 0 of 120
     - 692
     - 968
     - 1,113
   * - 32
     - 0 of 120
     - 725
     - 1,012
     - 1,163
   * - 128
     - 0 of 120
     - 1,641
     - 2,656
     - 3,053

On the cold links of use case 3 at ``P = 128`` (DP-16QAM at 13.71 dB), the
model's search ended at most 0.67 bins from the carrier after at most 2,044
beats over seeds 31 to 40 (``make scan-sweep``).

At ``P = 128`` the centring step therefore takes up to about 2,700 of the
20,000 beats of the acquisition bound, and with about 6,000 beats of CD scan
(Control unit, section Acquisition sequencer) about 11,300 remain for the
steps after it. The centring timeout (``TIMEOUT_CENTRE``) resets to 4,096
beats, above the longest search of the sweep.

Frequency handover
~~~~~~~~~~~~~~~~~~

While ``centre_track`` is high and no search runs, the centre follows
``foe_cdc_freq``, the NCO frequency ``ω`` of chd_foe (a ``freq_t``, the phase
advance per symbol with an LSB of 2^-24 turn). At two samples per symbol a
bin is ``fs/N``, so the carrier sits ``f = ω · N / 2^25`` bins from zero. The
centre moves only when ``f`` differs from it by more than three quarters of a
bin, and then to the nearest bin,

``s = min(max(floor((ω + 2^(24 - L)) / 2^(25 - L)), -N/16), N/16 - 1)``.

A move from ``s`` to ``s + 1`` and the move back are therefore half a bin
apart. This hysteresis keeps the centre still when the carrier sits near the
middle between two bins, where a plain rounding of ``f`` toggled the centre
with the noise of the frequency loop.

``foe_cdc_freq`` is sampled in every cycle that takes an input beat. The
limits ``(4s ± 3) · 2^(23 - L)`` are registered from the centre, the rounded
bins and both compares are registered next, then the clamped bins and the
decision to move, and the centre takes them in the following cycle.
The frequency must therefore be in place before ``centre_track`` rises, as it
is when the sequencer leaves the FOE step, or the first cycles of the
handover act on the older frequency. ``centre_track`` going low holds the
centre.

Because the centre is whole bins, the search leaves the magnitude up to half
a bin (``fs / 2N``) from the carrier when it works as intended, 1 GHz at
``P = 16`` and 125 MHz at ``P = 128``. The handover allows up to three
quarters of a bin.

Shifter and timing
~~~~~~~~~~~~~~~~~~

The centre passes a register that adds ``N/16`` to form an offset of
``G = L - 3`` bits, and a barrel shifter of ``G`` stages. Stage ``i`` rotates
the magnitude table by ``2^i`` bins where bit ``i`` of the offset is set, and
its input table is the magnitude rotated by ``-N/16``. The shifter output is
registered into the applied table, whose entries are placed in the bins
themselves, so that the shifter sends registers straight to registers. Every
bin reads its entry in the block's first H multiply stage (cycle ``h0``). A
block reads the whole table in that one cycle, so a change falls between two
blocks. A block whose first H multiply stage is cycle ``h0`` uses the centre
held in cycle ``h0 - G - 2``. The latency of the data path is unchanged.

Only bins whose magnitude differs over the centre range need a shifter
register and a variable magnitude multiply. The other bins keep the constant
magnitude of the centred table. The table and the test for a flat run of bins
come from ``chd_cdc_table_pkg``.

The power pipeline squares the 10-bit parts in its first stage, adds the
polarizations under the window mask in the second, and then sums four bins
per stage, each stage one compression level and one carry-propagate add of at
most 29 bits. It holds ``ceil((L - 2) / 2)`` such stages. The window mask is
registered from the centre. The accumulators, the imbalance, its magnitude and
the compare with the previous magnitude each have their own cycle. The
accumulators keep ``U`` and ``D`` as a sum and a carry word, so that each block
adds one compression level. Both are resolved into registers in every cycle,
and the imbalance stage reads those of the last integration cycle, in which
the accumulators no longer change.

Band edge
~~~~~~~~~

The band-edge window for chd_tr stays at the bins given in Band edge and does
not follow the centre, which keeps the ports and their meaning for chd_tr as
they are. The clock tone is the product of bins one symbol rate apart. A
carrier offset moves both band edges of the signal by the same number of bins,
so the pairs in the window still straddle the two edges with the same
spacing, and the tone's phase does not depend on the carrier. The offset
moves the signal's roll-off by ``Δf · N / fs`` bins within the ``B``-bin
window (1.25 of 6 bins at ``P = 16`` and 2.5 GHz, 10 of 48 at ``P = 128``),
so part of the window sees less of the excess band. Centring removes the
noise and the cut edge that the centred magnitude caused, and the window
keeps the rest.

Verification
~~~~~~~~~~~~

The search tests ``cdc_search_minus``, ``cdc_search_zero`` and
``cdc_search_plus`` run at ``P = 16``, 32 and 128 on a DP-QPSK link at
6.3 dB Es/N0 with 2,400 ps/nm, 50 ps DGD, 1.5 dB PDL and a random SOP, at
87 % beat duty. ``cdc_search_return`` (``P = 16`` and 32) searches at
+2.5 GHz, loses the signal and searches again at -2.5 GHz. At ``P = 32`` the
first search ends two or three bins above zero, so the restart moves the
centre back to zero by more than one bin in one cycle, which the bound
checker allows only in the cycle after a rising edge of ``centre_search``.
Each test logs
the centre's path and both window sums per step, as the testbench prints
them, and checks them against
the reference model on the same blocks: the window sums within 1 % of the
model's, the sign of every imbalance outside 1 % of the window total, every
step and stop against the rule, ``K`` or ``K_s`` blocks per decision as the rule
gives, and the final
centre within half a bin of the carrier.

``cdc_centre`` (``P = 16``, 32 and 128) runs the handover with the NCO
frequency at 0 and ±2.5 GHz, either side of both move limits, beyond the range
in both directions, changing with every beat, held with ``centre_track`` low,
and across a soft reset. It compares the centre in every cycle with the cycle
model, and every output sample and band-edge bin with the NumPy model.

The chain tests ``tr_chain_cd`` and ``tr_chain_cd_centre_late`` run the
``tr_chain_cd`` link (10 dB, 200 ps/nm, -2.5 GHz, ``P = 16``) with a search
from the first band edge and no offset given. ``tr_chain_cd_centre_late``
then hands the true offset over from band edge 2,600. ``tr_chain_cd_centre``
hands the offset over from the first band edge without a search.

.. list-table::
   :header-rows: 1

   * - Test (``make test``)
     - Centre path
     - Timing lock after loop enable
   * - ``tr_chain_cd``
     - 0, -1, -2, -1 (stopped after 650 band edges)
     - 680 band edges
   * - ``tr_chain_cd_centre_late``
     - the same, unchanged by the handover
     - 680 band edges
   * - ``tr_chain_cd_centre``
     - -1 from band edge 6
     - 625 band edges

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
``cd_active`` (zero), the centre search (waiting, not stopped), the centre
(zero), the handover registers, the shifter's offset (centred, and the
applied magnitude follows ``G + 2`` cycles later, before any block reaches the
H multiply) and the engine, which then regenerates if the settings differ from zero. Input beats presented while ``ctl_dp_reset`` is high are
ignored, and ``cdc_tr_valid`` and ``cdc_tr_edge_valid`` are low in every cycle
in which it is high. The first block after either reset uses zeros for its
previous half.
