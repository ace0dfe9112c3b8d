Front end (chd_fe)
==================

chd_fe takes the four ADC lanes (XI, XQ, YI, YQ) and hands chd_cdc one beat of
complex samples per polarization. Each lane passes through DC removal, digital
gain and an 8-tap skew filter, in that order. Each polarization then passes
through a Gram-Schmidt orthogonalizer that removes the phase and amplitude
imbalance of the optical hybrid. Beside the datapath, chd_fe counts samples at
the ADC rails, measures the input power of every beat and numbers every beat
it takes.

``P`` is ``SymbolsPerBeat``, ``S = 2P`` is the number of samples per lane per
beat and ``L2 = log2(S)``. Index 0 of a beat is the earliest sample. Rounding
written ``round(v / 2^n)`` means ``floor((v + 2^(n-1)) / 2^n)`` (half up), and
``sat_w`` clamps to the range of a ``w``-bit two's-complement number.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``ctl_dp_reset``
     - in
     - logic
     - Datapath soft reset, synchronous, active high
   * - ``ctl_dp_commit``
     - in
     - ``commit_t``
     - Commit request for the frozen register set
   * - ``ctl_fe_cfg``
     - in
     - ``fe_cfg_t``
     - Frozen register set, taken through the commit register
   * - ``ctl_fe_ctrl``
     - in
     - ``fe_ctrl_t``
     - Live control (``counter_clear``)
   * - ``adc_fe_valid``
     - in
     - logic
     - The lanes carry a beat in this cycle
   * - ``adc_fe_sample[l][n]``
     - in
     - ``adc_sample_t``
     - Lane ``l`` (0 XI, 1 XQ, 2 YI, 3 YQ), sample ``n``
   * - ``fe_cdc_valid``
     - out
     - logic
     - Output beat valid
   * - ``fe_cdc_sample[p][n]``
     - out
     - ``sample_t``
     - Polarization ``p`` (0 X, 1 Y), sample ``n``, I in ``re`` and Q in ``im``
   * - ``fe_cdc_tag``
     - out
     - ``beat_tag_t``
     - ``in_beat`` of the beat, ``out_beat`` zero
   * - ``fe_ctl_status``
     - out
     - ``fe_status_t``
     - Clip counters and beat power
   * - ``fe_ctl_in_beat``
     - out
     - ``beat_number_t``
     - ``in_beat`` of the next beat to be taken, which is the count of beats
       taken since reset or soft reset (modulo 2\ :sup:`16`), from a register

Registers
---------

The register fields come from the frozen set through ``chd_cfg_commit``. The
reset values are those of the register file.

.. list-table::
   :header-rows: 1

   * - Field
     - Format
     - Reset
     - Meaning
   * - ``dc_enable``
     - 1 bit
     - 1
     - DC removal on. While it is 0 the DC estimate of every lane is held at 0.
   * - ``dc_leak_shift``
     - 4-bit unsigned ``k``
     - 10
     - The DC estimate moves by ``2^-k`` of its error per beat
   * - ``gain[l]``
     - 10-bit unsigned, 8 fractional bits
     - 256
     - Lane gain, 256 is unity and 1,023 is 3.996
   * - ``skew_tap[l][m]``
     - 10-bit signed, 8 fractional bits
     - 256 for ``m = 3``, 0 otherwise
     - Tap ``m`` of lane ``l``. The reset taps give a pure delay of three
       samples with unity gain.
   * - ``gsop_enable``
     - 1 bit
     - 1
     - Orthogonalizer on. While it is 0 the coefficients are held at
       ``a = 1``, ``b = 0``.

A commit that takes effect at the beat tagged ``T`` applies to beat ``T`` and
every later beat in every stage of the pipeline. Beats before ``T`` finish
with the old values.

Datapath
--------

The formats at each boundary are given in units of the ADC's least
significant bit (LSB).

.. list-table::
   :header-rows: 1

   * - Point
     - Width
     - Fractional bits
     - Range
   * - ADC sample ``x``
     - 8, signed
     - 0
     - -128 to +127
   * - After DC removal ``y``
     - 11, signed
     - 2
     - exact
   * - After gain ``g``
     - 12, signed
     - 2
     - saturating
   * - After the skew filter ``f``
     - 12, signed
     - 2
     - saturating
   * - Output sample
     - 10, signed (``sample_t``)
     - 1
     - saturating

At unity gain with the reset taps and the orthogonalizer at its reset values,
one ADC LSB is two output LSBs, so a full-scale ADC input of ±128 lands at
±256 and leaves a factor of two of headroom in the 10-bit chain for gain and
imbalance correction.

DC removal
~~~~~~~~~~

Every lane keeps a DC estimate ``d`` in 25-bit signed format with 16
fractional bits. For every beat, ``Σx`` is the sum of the lane's ``S`` raw
samples and ``m = Σx · 2^(16 - L2)``. Once per beat the estimate is updated as
``d ← d - floor(d / 2^k) + floor(m / 2^k)`` with ``k = dc_leak_shift``. The estimate that
is subtracted is ``dq = round(d / 2^14)``, and ``y = 4x - dq``. The estimate is
fed from the raw input, so the DC path is a first-order average and is stable
for every ``k``.

Gain
~~~~

``g = sat_12(round(y · gain / 2^8))``.

Skew filter
~~~~~~~~~~~

Each lane has its own 8-tap filter,
``f[n] = sat_12(round(Σ_{m=0..7} h[m] · g[n - m] / 2^8))``, where
``h[m] = skew_tap[l][m]`` and ``g[n - m]`` for ``n - m < 0`` comes from the
previous beat of the lane. The history is zero after reset.

Gram-Schmidt orthogonalization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For polarization ``p``, ``I = f`` of lane ``2p`` and ``Q = f`` of lane
``2p + 1``. The outputs are

* ``I_o = sat_10(round(I / 2))``,
* ``Q_o = sat_10(round((a' · Q + b' · I) / 2^11))``,

where ``a' = floor(a / 2^10)`` and ``b' = floor(b / 2^10)`` are the 12-bit
coefficients in use (10 fractional bits). The coefficient states ``a`` and
``b`` are 22-bit signed with 20 fractional bits and reset to ``a = 2^20``
(unity) and ``b = 0``.

Once per beat chd_fe forms, from the top eight bits of the output samples of
that beat (``I_s = floor(I_o / 4)`` and ``Q_s = floor(Q_o / 4)``),
``PI = Σ I_s²``, ``C = Σ I_s · Q_s`` and ``PQ = Σ Q_s²``. The steps are
normalized by a power of two, ``2^e`` with ``e = floor(log2(R))``, where ``R``
is the ``PI`` of an earlier beat. If ``PI`` is at least ``4S``, the states
become

* ``b ← clamp(b - sat_17(floor(C · 2^14 / 2^e)), -2^21, 2^21 - 1)``,
* ``a ← clamp(a + sat_17(floor((PI - PQ) · 2^13 / 2^e)), 2^18, 2^21 - 1)``,

where ``clamp(v, lo, hi)`` limits ``v`` to ``lo`` to ``hi``. A beat with a
smaller ``PI`` leaves the states and ``R`` as they are. Every beat that
updates the states also sets ``R = PI``. A beat taken in cycle ``x`` uses
``R`` as set by the latest updating beat taken up to cycle ``x - 2``, so when
beats come in consecutive cycles the beat just before it is not yet included.
Until the first update after a reset, or after ``gsop_enable`` was 0, ``e`` is
taken from the beat's own ``PI``.

The loop drives ``C`` to zero and ``PQ`` to ``PI``, which is Gram-Schmidt
orthogonalization with the Q branch scaled to the power of the I branch.
Taking ``e`` from an earlier beat keeps the normalization independent of the
beat's own noise, because a power of two taken from the beat's own ``PI``
weights the beats unevenly and biases the power ratio by several percent. The
loop gain for ``b`` is between ``2^-6`` and ``2^-5``, and about the same for
``a``, whatever the input level above the floor. That gain is chosen for the
loop delay below and for the noise of a single beat's estimate at ``P = 16``.

The floor of ``4S`` is a mean ``I_s²`` of 4, which a lane reaches at about
4 LSB RMS at unity gain (18 dB below the reference level of 32 LSB RMS), while
a silent lane whose DC removal leaves a few quarter LSB gives ``I_s = -1`` and
``PI = S``. Such a beat would otherwise set a tiny ``R``, and the first beats
of a returning signal would take steps hundreds of times too large. The step
limit of ``2^16`` (1/16 of unity) bounds the steps of the beats that are still
normalized by the ``R`` of a weak updating beat, at most two in a row.
Otherwise it is reached only while the Q/I power ratio is above about 5, and
then it slows the first steps of ``a``. The lower bound of ``a``
keeps the loop away from its second equilibrium near ``a = -1``, which is
unstable, because beyond it every step drives ``a`` further out.

Beat statistics
~~~~~~~~~~~~~~~

A sample is at a rail when it is -128 or +127. Each lane has a 16-bit clip
counter that adds the lane's rail samples of every beat and saturates at
65,535. ``counter_clear`` sets every counter to zero, and a beat that would be
added in the same cycle is lost.

``power = floor(256 · Σx² / (4S))``, where the sum runs over the raw samples of
all four lanes of the beat. It is the mean square input in ADC LSB² with 8
fractional bits, and ``power_valid`` is high for one cycle per beat taken.

Freeze on clipping
~~~~~~~~~~~~~~~~~~

If any sample of any lane of a beat is at a rail, that beat updates neither the
DC estimates nor the orthogonalizer states. Its output samples, clip counts and
power are produced as usual.

Beat numbering
~~~~~~~~~~~~~~

Every beat taken gets ``in_beat``, which is 0 for the first beat after either
reset and counts up by one per beat, wrapping at 65,536. ``out_beat`` is zero.
The commit register compares ``in_beat`` with the tag of a commit.

Timing
------

If an ADC beat is taken in cycle ``t``, the following happen at fixed cycles.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - ``fe_cdc_valid`` with that beat
     - ``t + 12``
   * - Clip counters include that beat
     - ``t + L2 + 2``
   * - ``power_valid`` with that beat's power
     - ``t + L2 + 4``
   * - DC estimate updated by that beat, used from the beat taken in
     - ``t + L2 + 1``
   * - Orthogonalizer updated by that beat, used from the beat taken in
     - ``t + L2 + 8``

The orthogonalizer loop, from the beat whose statistics drive an update to the
first beat processed with it, is ``L2 + 8`` cycles (13 at ``P = 16``, 16 at
``P = 128``). With idle cycles between beats it is fewer beats, so it meets the
front-end loop budget of 16 beats at every ``P``. The loop gain of at most
``2^-5`` with that delay keeps the loop well damped.

Resets
------

During ``rst_n`` or ``ctl_dp_reset`` every state returns to its reset value:
the valid pipeline, ``in_beat``, the DC estimates, the orthogonalizer states,
the skew filter history, the clip counters and ``power``. ADC beats presented
while ``ctl_dp_reset`` is high are ignored, and ``fe_cdc_valid`` and
``power_valid`` are low in every cycle in which it is high, so a beat in the
pipeline when the reset starts never appears. In the first cycle after release
chd_fe takes a beat and processes it with the frozen register set.
