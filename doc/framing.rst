Framing and modulation
======================

The transmitter that feeds the receiver must follow the rules on this page. The
channel emulator in ``dv/`` implements them, and the receiver's training-word
detector, pilot checks and demapper depend on them.

Superframe
----------

A superframe is 8,192 symbols per polarization. Symbol index ``n`` runs from 0
to 8,191 and restarts with every superframe. Both polarizations carry their
superframes in step.

.. list-table::
   :header-rows: 1

   * - Symbols
     - Content
   * - 0 to 63
     - Training word, 64 known QPSK symbols, different for X and Y
   * - every ``n`` that is a multiple of 64, from 64 to 8,128
     - Pilot, one known QPSK symbol (127 per superframe)
   * - all other symbols
     - Data (7,937 per superframe)

The equalizer separates the polarizations blindly, which needs independent
data symbols on them. With the same data on both polarizations the receiver
need not lock or hold lock.

In QPSK mode the training word and the pilots are ordinary QPSK points. In
16QAM mode they use the four corner points of the 16QAM constellation
(``±3 ± 3j`` before normalization), which are valid 16QAM points, so that
blind phase search, the radius-directed equalizer and the ring-classified
frequency estimator see them at the true phase.

Sequence generator
------------------

Every known sequence comes from the same 15-bit Fibonacci LFSR with the
polynomial x\ :sup:`15` + x\ :sup:`14` + 1. With state ``s[14:0]``, one step
computes ``b = s[14] ^ s[13]``, shifts ``s = {s[13:0], b}`` and outputs ``b``.
Two consecutive output bits form one symbol, the first as ``b0`` and the second
as ``b1``. The generator is reloaded with its seed at symbol 0 of every
superframe.

.. list-table::
   :header-rows: 1

   * - Sequence
     - Seed
     - Length
   * - X training word
     - ``15'h4C1F``
     - 64 symbols (128 bits)
   * - Y training word
     - ``15'h1D2B``
     - 64 symbols (128 bits)
   * - X pilots
     - ``15'h5A5A``
     - 127 symbols, pilot ``j`` (at ``n = 64 j``) takes symbol ``j - 1``
   * - Y pilots
     - ``15'h2B2B``
     - 127 symbols, pilot ``j`` takes symbol ``j - 1``

The receiver's training-word detector works on the differential quadrant
sequence ``(q[n] - q[n-1]) mod 4``, which has 63 entries per word. With these
seeds, at every shift other than the word's own alignment, at most 22 of the
overlapping entries agree, both between the X and Y words and between a word
and itself, against 63 at the aligned peak and about 16 for random data. The
channel emulator recomputes these figures when it starts and stops if they
differ.

Symbol mapping
--------------

QPSK maps ``(b0, b1)`` to ``I = 1 - 2 b0`` and ``Q = 1 - 2 b1``, scaled to the
mode's amplitude. The quadrant index ``q`` of a QPSK point counts
counter-clockwise from the first quadrant.

.. list-table::
   :header-rows: 1

   * - ``b0 b1``
     - Point
     - Quadrant ``q``
   * - 00
     - ``+1 + 1j``
     - 0
   * - 10
     - ``-1 + 1j``
     - 1
   * - 11
     - ``-1 - 1j``
     - 2
   * - 01
     - ``+1 - 1j``
     - 3

16QAM maps four bits ``(b0, b1, b2, b3)`` to a Gray-coded point. ``b0`` and
``b2`` give the in-phase level and ``b1`` and ``b3`` the quadrature level. The
sign bit selects the sign and the magnitude bit selects the inner (1) or outer
(3) level, so the in-phase level is ``(1 - 2 b0) (3 - 2 b2)`` and the
quadrature level ``(1 - 2 b1) (3 - 2 b3)``. Neighbouring levels differ in one
bit. Bit positions 0 and 1 are therefore the QPSK bits in both modes, and a
known corner point is a QPSK symbol with ``b2 = b3 = 0``.

The receiver's log-likelihood ratios follow ``LLR = log(P(b = 0) / P(b = 1))``,
so a positive LLR means bit 0.

Differential encoding
---------------------

Differential encoding is an option of QPSK mode, set at the transmitter and in
the receiver by register. It applies to data symbols only, separately per
polarization. The data quadrant ``d`` of each data symbol (from its bits by the
table above) is added to the quadrant sent for the previous data symbol of the
same superframe, so ``q[i] = (q[i-1] + d[i]) mod 4``, with ``q`` taken as 0
before the first data symbol. Training words and pilots are sent as they are
and do not advance the chain.

Pulse shape and rates
---------------------

The transmit pulse is root-raised-cosine with a roll-off of 0.1. The receiver
expects two samples per symbol. A valid ADC beat carries ``2 P`` samples per
lane, where ``P`` is the number of symbols per beat, and sample 0 of a beat is
the earliest. The symbol rate including any clock offset must never exceed
``P × f_clk``, which is 73.6 GBd at ``P = 128`` and 575 MHz. At 64 GBd the
idle beats absorb a clock offset of ±100 ppm. At 100 % beat duty only offsets
from 0 to -100 ppm (transmitter symbol clock slower than half the sampling
clock) are allowed, and a faster symbol clock overflows the timing-recovery
gearbox, which is reported by its own status bit.

Channel conventions
-------------------

The fibre's dispersion ``D`` (in ps/nm, accumulated over the link) acts on the
baseband spectrum as ``exp(-j π D λ² f² / c)``, and the receiver compensates
with the conjugate. ``λ`` is the carrier wavelength, which the receiver takes
from a register (1,550.0 nm by default). A positive timing delay ``τ``
(in samples) multiplies the spectrum by ``exp(-j 2 π k τ / N)`` for signed bin
index ``k``. A positive carrier offset turns the received symbols
counter-clockwise.
