Frame synchronizer (chd_fsync)
==============================

chd_fsync finds the superframe in the carrier-corrected symbol stream, resolves
the polarization swap and the quadrant ambiguity of each output, aligns
symbol 0 of every superframe to index 0 of an output beat, corrects cycle
slips from the pilots with the help of the marginal-unwrap flags of carrier
recovery, and marks every symbol as data, pilot or training for the demapper. The framing it relies on is defined in *Framing and modulation*
(``doc/framing.rst``).

Throughout this page ``P`` is ``SymbolsPerBeat``, ``NB = 8192 / P`` is the
number of beats in a superframe and ``n`` is the symbol index inside a
superframe.

Beat steps and look-ahead
-------------------------

Every register of chd_fsync advances only in a cycle in which
``cpr_fsync_valid`` is high (a step), so all latencies below are counted in
steps, that is in input beats. The output beat produced in a step is the beat
that entered ``LookAhead`` steps earlier, and ``fsync_llr_valid`` is the input
valid delayed by one cycle. With back-to-back input the data latency is
therefore ``LookAhead`` beats plus one cycle. ``fsync_llr_valid`` stays low
for the first ``LookAhead`` steps after reset or soft reset, while the hold
line fills.

.. list-table::
   :header-rows: 1

   * - ``P``
     - ``Wait`` (beats)
     - ``Hold`` (beats)
     - ``LookAhead`` (beats)
     - Hold line data (bits)
   * - 16
     - 32
     - 36
     - 39
     - 28,800
   * - 32
     - 16
     - 20
     - 23
     - 32,000
   * - 64
     - 8
     - 12
     - 15
     - 38,400
   * - 128
     - 4
     - 9
     - 12
     - 57,600

``Hold = Wait + Pipe`` and ``LookAhead = Hold + 3``. ``Wait`` is the number
of beats from a beat to the beat that brings the last slot its offsets
depend on. A beat needs the offsets of its own slots and, for its marked
symbols, of the slot after its last slot (see Where the correction starts).
Slot ``j`` is decided when slot ``j + 7`` enters the trellis, so the beat
that needs slot ``j + 1`` waits for the pilot of slot ``j + 8``. That is eight
pilot intervals (``8 × 64 / P`` beats) for ``P`` up to 64. At ``P = 128``
beat ``m`` holds slots ``2 m`` and ``2 m + 1``, needs slot ``2 m + 2``, and
that slot is decided in the step of beat ``m + 4``.

``Pipe`` is the number of registers from the aligned beat to the offset table:

.. list-table::
   :header-rows: 1

   * - Stage
     - Steps
     - Reason
   * - soft values
     - 1
     - pilot values, and the training-tail sum of 16 terms in a carry-save
       tree with one carry-propagate add
   * - branch metrics
     - 1 (2 at ``P = 128``)
     - at ``P = 128`` the two-pilot sums, then one compare-and-select level
       over the four middle offsets
   * - trellis step
     - 1
     - one four-way add-compare-select per state and the survivor update
   * - decision
     - 1
     - best state, offsets read from its survivor, offset table written

which is 4 for ``P`` up to 64 and 5 at ``P = 128``. The other three steps of
``LookAhead`` are the alignment stage in front of the hold line and the two
output stages after it. Each stage keeps to the timing rule of one
carry-propagate add, or one compare-and-select level, per cycle at 575 MHz.

Acquisition
-----------

Hard decisions and differential sequence
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each input symbol is sliced to its quadrant ``q`` by the signs of its
components (a component equal to zero counts as positive), with ``q`` counting
counter-clockwise from the first quadrant as in the framing page. The
detector works on ``d[k] = (q[k] - q[k-1]) mod 4`` of each input polarization,
which does not change when the whole stream is rotated by a multiple of 90°.

Correlation
^^^^^^^^^^^

For every input polarization, every step and each of the ``P`` symbol
positions ``i`` of the current beat, the detector counts the agreements
between the 63 differential entries of each training word and the 63
differential entries of the stream that end at position ``i``. Position ``i``
is thus the candidate position of training symbol 63. That is ``2 × 2 × P``
popcounts of 63 two-bit compares per step.

A count of at least ``detect_threshold`` is a hit. ``detect_threshold`` is in
agreements out of 63. The framing page bounds the off-peak count at 22 and
random data gives about 16, while the aligned word at a symbol error rate of
4 % still gives about 58. The register resets to 48, which you should keep.
A value of 22 or less gives false hits on the sidelobes.

When several positions of a beat hit, the lowest position wins, and the X
word wins over the Y word at the same position.

Rotation at the peak
^^^^^^^^^^^^^^^^^^^^

For the winning hit, the 64 stream quadrants that carry the word are compared
with the word's own quadrants. The rotation ``r`` of that input polarization
is the most frequent value of ``(q_received - q_word) mod 4`` over the 64
symbols (ties go to the lower ``r``). A rotation ``r`` means the received
points sit ``r × 90°`` counter-clockwise of the sent ones.

Candidates and lock
^^^^^^^^^^^^^^^^^^^

Each input polarization keeps its own candidate: the word it carries, the
start position ``φ`` of that word (``n = 0``) modulo 8,192 in its own stream
and its rotation. A hit on a polarization without a candidate makes a new
candidate. 8,192 symbols later the hit flag of the candidate's word at the
candidate's exact position is read. If it is set the candidate is confirmed,
otherwise it is dropped (and a hit elsewhere in that beat starts a new one).

Lock is declared when both candidates are confirmed, they carry different
words and their start positions differ by at most 8 symbols. That takes two
superframes from the first sighting of both words.

When both candidates carry the same word, ``fsync_mimo_singularity`` pulses
for one cycle and the status bit ``singularity`` stays high for as long as the
condition lasts. The pair is never locked as a swap.

While locked, the word is checked once per superframe at each polarization's
expected position. A check that fails increments that polarization's miss
count, and a check that passes clears it. Lock is dropped, and the search
starts again, when a miss count reaches ``missing_limit`` (a value of 0 acts
as 1). ``search_restart`` does the same at any time.

Alignment
---------

At lock the input polarization that carries the X word becomes output X
(``swapped`` is set when that is input Y). With ``φx`` and ``φy`` the start
positions of the X and Y words and ``δ = φy - φx`` (from -8 to 8), output X is
delayed by ``Dx = 8 + b`` symbols and output Y by ``Dy = 8 - δ + b``, where
``b = (-(φx + 8)) mod P`` is the common barrel shift. Symbol 0 of each
superframe then falls on index 0 of a beat on both outputs. Before lock both
delays are zero.

Each aligned beat carries the tag of the input beat that held its symbol 0.
The beat that starts a superframe therefore carries the tag of the input beat
that held the first symbol of the X training word.

Pilot slots
-----------

After alignment the superframe is divided into 128 slots of 64 symbols.
Slot ``j`` covers ``n = 64 j`` to ``64 j + 63``. Slot 0 is the training word,
and slot ``j`` from 1 to 127 starts with pilot ``j``.

Soft value
^^^^^^^^^^

Each known symbol ``z`` on the aligned, not yet rotated stream is turned back
by its known quadrant ``k`` (``z' = z × j^(-k)``). Its soft value is the pair
``u = Re z' + Im z'`` and ``v = Im z' - Re z'``, formed exactly at 13 bits.
The four offset scores of the slot are ``s(0) = u``, ``s(1) = v``,
``s(2) = -u`` and ``s(3) = -v``. A pilot slot uses its pilot. Slot 0 uses the sums of ``u`` and
``v`` over training symbols 56 to 63, shifted right by 3 (arithmetic, so
rounded toward minus infinity).

Marginal flags
^^^^^^^^^^^^^^

chd_cpr raises ``cpr_fsync_marginal`` for a sub-block whose unwrap decision
was marginal (Carrier recovery, section Unwrapping). The flag marks the first
symbol of that sub-block and is aligned with the symbols. The pilot interval
of slot ``j`` holds its symbols after pilot ``j``, ``n = 64 j + 1`` to
``64 j + 63``. A flag on the pilot itself or on one of the seven symbols
before it counts as a flag on ``n = 64 j + 1``, because the sub-block that
carries it can start before the pilot. Slot ``j`` is flagged when its pilot
interval holds a flag, and each symbol of the interval from the first flag on
is marked. The training slot (``j = 0``) is treated the same way. The marks
are formed in the alignment stage and registered there beside the aligned
symbols, so that a register drives them into the slot stage and the hold
line.

A flag on pilot ``j`` or on one of the seven symbols after it also flags slot
``j - 1``, without marking any of its symbols. The sub-block that holds a
pilot, or starts just after it, can carry a slip on either side of the pilot,
and a slip on the pilot itself turns that pilot, which makes the change fall
between slots ``j - 1`` and ``j``. A flag in the seven symbols before the pilot
already flags both slots through the rules above. The slot before the first
slot decided after lock takes no flag this way.

A pilot with exactly one flag from 7 symbols before it to 7 symbols after it
(``n = 64 j - 7`` to ``64 j + 7``) is weakened: its ``u`` and ``v`` are shifted
right by 3 (arithmetic) before they enter the trellis. That one
flag makes the changes on both sides of the pilot cheap, so the pilot alone
would otherwise decide a one-pilot excursion, and a pilot read a quarter turn
off by more than ``2 T = 64`` would count two false slips. Weakened, it must
read off by more than 512. A pilot with two flags in that span keeps its full
value, because each flag can stand for one of the two changes. The flag count
takes the flags of the previous beat for the symbols before a pilot at index 0.
The training slot is never weakened.

Sliding trellis
^^^^^^^^^^^^^^^

Each output runs a four-state Viterbi trellis over its slots in stream order,
one state per offset ``r`` (0 to 3). Slot ``k`` scores ``s_k(r)`` in state
``r``. A change from offset ``a`` in slot ``k`` to offset ``b`` in slot
``k + 1`` costs

.. list-table::
   :header-rows: 1

   * - ``(b - a) mod 4``
     - ``C(a, b, k)``
   * - 0
     - 0
   * - 1 or 3 (a quarter turn)
     - ``T_k``
   * - 2 (a half turn)
     - ``T_k + 1,152``

with ``T_k = 32`` when slot ``k`` is flagged and ``T_k = 1,152`` otherwise.
A half turn pays the full slip penalty once more because a flag stands for one
quarter-turn slip. The change into slot 0 of the first tracked superframe
uses ``T_(-1) = 1,152``.

The trellis takes ``L`` slots per trellis step, in stream order: ``L = 1``
for ``P`` up to 64 and ``L = 2`` at ``P = 128``, where the step takes slots
``2 m`` and ``2 m + 1`` (the two slots of beat ``m``). Slot 0 steps at the
beat that holds training symbol 63, and a pilot slot at the beat that holds
its pilot. Each step adds a branch metric ``B(a, b)`` from the state ``a``
of the slot before the step to the state ``b`` of the step's last slot.

For ``L = 1`` and slot ``k``:

``B(a, b) = s_k(b) - C(a, b, k - 1)``

For ``L = 2`` and slots ``k = 2 m`` and ``k + 1``, the middle offset ``x``
(the offset of slot ``k``) is chosen ahead of the loop:

``Y(a, x, b) = s_k(x) + s_(k+1)(b) - C(a, x, k - 1) - C(x, b, k)``

``B(a, b)`` is the largest ``Y(a, x, b)`` over ``x``, and ``x(a, b)`` is the
first ``x`` that reaches it in the order ``a``, ``a + 1``, ``a - 1``,
``a + 2`` (mod 4). ``Y`` and ``B`` are exact and fit 16 bits signed, so the
choice is made on exact values.

Path metrics
^^^^^^^^^^^^

Each state keeps a path metric ``M(r)`` of 16 bits that wraps around
(arithmetic modulo 2\ :sup:`16`), and is never normalized. A metric value
``p`` wins over ``q`` when the 16-bit difference ``p - q``, read as a signed
number, is greater than zero. Every comparison of path metrics below uses
this rule. The metrics of the four states stay less than 18,700 apart, and
any two candidates compared less than 2\ :sup:`15` apart, so the rule orders
them as exact sums would.

Tracking starts at slot 0 of the first superframe that begins after lock.
Before its first step, ``M(c) = 0`` and ``M(r) = -4,096`` for the other
three states, where ``c`` is the rotation found at the peak. Each step
then forms, for every state ``b``,

``M'(b) = M(a) + B(a, b)`` for the predecessor ``a`` that wins,

where the candidates are compared in the order ``a = b``, ``b - 1``,
``b + 1``, ``b + 2`` (mod 4) and the first in that order that no other
candidate beats is taken. In hardware the penalties are part of ``B``, and the loop holds a
single add, compare and select per state.

Survivors and decisions
^^^^^^^^^^^^^^^^^^^^^^^

Each state keeps a survivor, the offsets of the not yet decided slots on its
best path, by register exchange. After a step, the survivor of state ``b``
is the survivor of its chosen predecessor ``a``, followed by ``x(a, b)`` when
``L = 2``, followed by ``b``. The survivors are empty before the first step.

The decision depth is seven slots. After the step whose last slot is ``k``,
every slot ``j`` that is not yet decided and has ``j ≤ k - 7`` is decided,
in slot order. That is slot ``k - 7`` for ``L = 1``, and slots ``k - 8``
and ``k - 7`` for ``L = 2`` (only slot 0 after the step of slots 6 and 7).
Its offset is the survivor entry for slot ``j`` of the best state ``β``,
the state with the winning metric after the step. The metrics are compared
in the order ``c``, ``c + 1``, ``c - 1``, ``c + 2`` (mod 4), where ``c`` is
the offset of the last slot decided before the step (the rotation at the
peak before the first decision), and the first in that order that no other
state beats is taken. A survivor entry is dropped once its slot is decided, so
each state holds 8 entries after a step when ``L = 1`` and 9 when ``L = 2``.

When the offset of slot ``j`` differs from that of slot ``j - 1`` (the
rotation at the peak for the first decided slot), the slip count rises by
the circular distance, 1 for a quarter turn and 2 for a half turn. A slip
is therefore counted once, when its slot is decided. The decided offsets
are written to an offset table of 8 slots per output, which the output
stage reads.

Decisions run on for as long as lock is held, across superframe
boundaries. Losing lock, ``search_restart`` and soft reset clear the
metrics, survivors, table and decision state, and the next lock starts
again from slot 0 of the first superframe after it.

Where the correction starts
^^^^^^^^^^^^^^^^^^^^^^^^^^^

When slot ``j`` has marked symbols (see Marginal flags), those symbols take
the offset of slot ``j + 1``, and every symbol of slot ``j`` before the first
marked one keeps the offset of slot ``j``. A change of offset between slots
``j`` and ``j + 1`` therefore takes effect at the first marked symbol of slot
``j``, or at pilot ``j + 1`` when slot ``j`` holds no marked symbol. This
is why every beat waits for the slot after its last slot.

Error rates
^^^^^^^^^^^

For QPSK at a bit error rate of 2×10\ :sup:`-2`, ``A / σ = 2.054`` per
component, and a clean pilot scores ``2 A`` (1,024). For a pilot on offset
``c`` the difference ``s(c ± 1) - s(c)`` has mean ``-2 A`` and deviation
``2 σ``. Without flags, a false change of ``m`` slots followed by a return
needs the sum of ``m`` differences to exceed ``2 T``, and a false lasting
change needs the sum over the seven slots after it to exceed ``T``. With
``T = 1,152`` the sum of these probabilities over ``m = 1 … 7`` and both
directions is
1.4×10\ :sup:`-9` per slot. A genuine excursion of ``m`` pilots without flags
is missed with a probability of 0.995, 0.64, 0.19 and 0.036 for ``m`` = 1 to
4. With both ends flagged (``T = 32``) a single-pilot excursion is missed with
a probability of 0.027 and a two-pilot one with 0.0024, and a noisy pilot can
also turn a single-pilot excursion into the wrong change. These figures are
computed, not measured.

The unit test ``fsync_false_slip`` (``make test``) runs 40 superframes of
QPSK at this bit error rate without flags and requires a slip count of zero.
Its generator also applies a rule that confirms a change at the next pilot to
the same pilots, which counts 22 false slips there (``P = 16``, seed 1).

Carrier recovery raises about 1.6×10\ :sup:`-3` spurious flags per sub-block
at this SNR at ``P = 16`` and 2.7×10\ :sup:`-3` at ``P = 128``
(``cpr_marginal_noise``). A lone flag near a pilot flags the slots on both
sides of it, and the weakened pilot then makes a false single-pilot excursion
with a probability of 2.1×10\ :sup:`-3`, against 0.029 at full value. The
price is a genuine single-pilot excursion whose two slips share one flag,
which is missed with a probability of 0.15 instead of 0.027. Two slips of
carrier recovery fall on different sub-blocks, and so normally carry two
flags. Two spurious flags in neighbouring pilot intervals still make a cheap
excursion over the pilots between them. ``fsync_false_slip_flags`` runs the
link of ``fsync_false_slip`` with spurious flags at these rates and requires no
slip (see the results below).

A real slip between pilots ``p - 1`` and ``p`` with a flag in its interval is
corrected from that flag, so only the symbols between the slip and the flag
are corrupted. A misread pilot ``p`` does not delay it, because a change in
the flagged interval costs far less than one in the next. Without a flag the
slip is corrected from pilot ``p``, and at most 63 data symbols keep the old
offset, unless pilot ``p`` reads against it (a probability of about 0.02).
It is then corrected from pilot ``p + 1`` with at most 126. Only two
successive misread pilots, with a probability of about 4×10\ :sup:`-4` per
unflagged slip, push a slip past 128 corrupted symbols. A slip inside the
training word makes slot 0 or slot 1 the first disagreeing slot, and no data
symbol is corrupted. These counts leave out the symbols that carrier recovery
itself turns while it follows the phase.

An excursion that starts and ends between two pilots leaves every pilot on
the channel's offset, so the trellis cannot see it. It corrupts at most the
63 symbols between the two pilots and is not counted as a slip.

In 16QAM mode the pilots sit on the corners, so ``A / σ`` is about three
times larger at the same bit error rate and these figures are negligible.

Hold line
---------

The aligned beats wait ``Hold`` steps for their offsets in the hold line,
which writes one entry and reads one entry in each step. Each entry holds
the data of a beat, ``50 P`` bits: both polarizations' symbols (``48 P``)
and the marks of both polarizations (``2 P``). The data sits in a two-port
RAM of depth 32 (64 at ``P = 16``) made of the register-file macros of the
platform, tiled across the width:

.. list-table::
   :header-rows: 1

   * - ``P``
     - Macro
     - Tiles
   * - 16
     - 64 × 64
     - 13
   * - 32
     - 32 × 46
     - 35
   * - 64
     - 32 × 46
     - 70
   * - 128
     - 32 × 46
     - 140

The entry written in a step is read ``Hold - 1`` steps later, and the read
data is registered at that step's edge, so a read never meets the write of
the same step (see *Delay lines in RAM*, ``doc/ram.rst``).

The RAM holds data only. The beat's tracking flag, beat number, tag and
settings wait beside it in flops with an asynchronous reset. A fill count,
cleared by reset and soft reset, counts the steps up to ``Hold``. Until it
reaches ``Hold`` the read data is forced to zero and the control bits read
as an untracked beat, so nothing stale or unknown leaves the hold line after
a reset. ``search_restart`` keeps the hold line and its fill count.

Settings through the hold
^^^^^^^^^^^^^^^^^^^^^^^^^

The committed configuration loads at the step in which the beat holding
symbol 0 of the committed superframe enters the hold line, and each beat
takes the values of ``mode`` and ``diff_decode`` in force as it enters.
They travel through the hold line beside it. The soft values and flags are
formed as the beat enters, so pilot and training-word scoring switch with
symbol 0 of the new superframe, and the differential decoder and the mode
seen by the output stage switch when that beat leaves. The last beats of the
old superframe therefore keep the old settings. The soft values and the
trellis do not depend on ``mode``.

Output
------

Each output symbol is the aligned symbol turned back by the offset of its
slot, or by the offset of the next slot if the symbol is marked (a swap and
negation of components, with -2048 negated to 2047). In QPSK
mode with ``diff_decode`` set, each data symbol is then turned back by the
quadrant of the previous data symbol of the same superframe (0 before the
first data symbol, ``n = 65``), so that its quadrant is the data quadrant
``d`` of the framing page. Pilots and training symbols are not
decoded. ``mode`` and ``diff_decode`` are the settings of the beat (see
Settings through the hold).

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``cpr_fsync_marginal[pol][b]``
     - input, unwrap decision of sub-block ``b`` was marginal (from chd_cpr)
   * - ``fsync_llr_symbol[pol][i]``
     - corrected symbol, ``pol`` 0 carries the X word
   * - ``fsync_llr_mask[i]``
     - 1 for a data symbol of a tracked superframe
   * - ``fsync_llr_pilot[i]``
     - 1 for a pilot or training symbol of a tracked superframe
   * - ``fsync_llr_reference[pol][i]``
     - known quadrant of that pilot or training symbol, 0 otherwise
   * - ``fsync_llr_sf_start``
     - the beat holds ``n = 0`` of a tracked superframe
   * - ``fsync_llr_tag``
     - tag of the beat (see Alignment)
   * - ``fsync_mimo_singularity``
     - one-cycle pulse when both outputs take the same word

A superframe is tracked from the first superframe start after lock until lock
is dropped. Outside tracked superframes mask, pilot, reference and sf_start
are zero, and the symbols pass with the current alignment.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``locked``
     - lock declared
   * - ``word_found``
     - both words were found at their last checked positions
   * - ``swapped``
     - input Y carries the X word
   * - ``quadrant_x``, ``quadrant_y``
     - offset of the latest decided slot of output X and Y, and the peak
       rotation until the first slot is decided
   * - ``singularity``
     - both candidates carry the same word
   * - ``slip_count``
     - sum of the applied offset changes, saturating
   * - ``pilot_error_count``
     - output pilots (not training symbols) whose corrected quadrant differs
       from the reference, both polarizations, saturating
   * - ``pilot_count``
     - output pilots checked, both polarizations, saturating
   * - ``pilot_error_increment``, ``pilot_increment``
     - pilot errors and pilots of the beat counted at the same edge, 0 when
       no beat is counted, and reported even in a cycle of ``counter_clear``
   * - ``sf_out_beat``, ``sf_in_beat``
     - tag of a coming superframe start
   * - ``sf_tag_valid``
     - lock is held and the tag fields are current

The three counters clear on ``counter_clear``, on soft reset and on reset. A
clear takes priority over a count in the same cycle, so the counters read
zero in the cycle after the clear and count again from the next step. An
output beat adds its pilots in the first step after it has appeared on the
port, so the pilots of the beat on the port when the clear arrives are not
counted.

Commit tag
^^^^^^^^^^

Each time a superframe start passes the alignment stage while locked,
``sf_out_beat`` and ``sf_in_beat`` are set to that beat's tag plus
``Ahead × NB`` (modulo 2\ :sup:`16`), with ``Ahead = 4`` at ``P = 128``,
2 at ``P = 64`` and 1 below. This is the tag that the beat holding the first
symbol of the X training word of the superframe ``Ahead`` superframes later
will carry, assuming both tag numbers rise by one per beat. A commit for
``out_beat = sf_out_beat`` loads chd_fsync's configuration exactly at that
superframe's symbol 0. The input-beat number can be off by the gearbox slips
and idle beats of the span.

Configuration
-------------

chd_fsync takes ``ctl_fsync_cfg`` through its commit register, fed by the
aligned beat's valid and tag, so a commit at a reported tag takes effect at
that superframe's symbol 0. ``detect_threshold`` and ``missing_limit`` apply
from the step after the load.

Size and timing
---------------

The figures below come from the synthesis step of ``make synth`` at the slow
corner, run for this unit alone with the flat hierarchy. They are estimates
before layout, which the synthesis step rates as accurate to about 3 %, so
the small margins below are not a guarantee of closure after layout.

.. list-table::
   :header-rows: 1

   * - ``P``
     - Trellis
     - Cells
     - Registers
     - Area (µm²)
     - Slack at 1,739 ps
   * - 16
     - backward window, hold line in flops
     - 264,293
     - 70,426
     - 38,767
     - 24 ps
   * - 16
     - sliding, hold line in 13 macros
     - 92,849
     - 14,980
     - 16,102
     - 35 ps

   * - 128
     - sliding, hold line in 140 macros
     - 835,028
     - 71,829
     - 131,003
     - 63 ps

The cell counts of the sliding trellis include the macros of the hold line.
At ``P = 128`` the backward-window trellis was not synthesized. The sliding
row at ``P = 16`` is of the RTL with the marks of the symbols after a
marginal flag registered in the alignment stage (93,798 cells and 37 ps
before the move). With the quadrant status that shows the peak rotation
until the trellis's first step, the synthesis step of ``make pnr UNITS=fsync``
gives 91,988 cells, 15,073 registers and 55 ps at ``P = 16``. The flat row at ``P = 128`` was measured before the move
and was not measured again. At ``P = 16`` the unit is laid out with every
net routed, no negative slack at either corner and its routed netlist
proved equivalent (``make pnr UNITS=fsync``, ``syn/README.rst``, section
Results). With the hierarchy
kept (``make synth SYNTH_SIZES=128 SYNTH_HIERARCHY=kept UNITS=fsync``) the
unit gives 869,374 cells and meets the clock with 61 ps to spare. Before the
move it missed by 484 ps, because the marks were formed without a register in
front of the ports of the slot stage and the hold line (``syn/README.rst``,
section Synthesis at P = 128).

Soft reset and restart
----------------------

While ``ctl_dp_reset`` is high every register returns to its reset value and
``fsync_llr_valid`` is low, from the first cycle of the reset. A
``search_restart`` drops lock and clears the candidates, alignment, offsets
and trellis, but the counters and the hold line are kept.

Verification
------------

The unit tests drive chd_fsync from a bit-exact model of this page
(``dv/unit/fsync_model``) and compare every output symbol of every tracked
beat with it, together with the status at the end of the run. In every
test the bound checker ``dv/bind/chd_fsync_chk.sv`` also checks that, in
lock, ``quadrant_x`` and ``quadrant_y`` change only in a cycle in which their
output counts a slip.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``fsync_slip``, ``fsync_slip_p32``, ``fsync_slip_p128``
     - noise-free slips just after and before a pilot, across a superframe
       boundary, in the training word and a half turn, without flags
   * - ``fsync_slip_lock``, ``fsync_slip_lock_p128``
     - noise-free slips inside training words, at symbols 4 to 63 and in the
       first superframe after lock, one a half turn, each flagged on the
       sub-block grid. Every slip must be counted
   * - ``fsync_false_slip``, ``fsync_false_slip_p32``,
       ``fsync_false_slip_p128``
     - 40 superframes at a bit error rate of 2×10\ :sup:`-2` without flags,
       no slip counted
   * - ``fsync_burst``, ``fsync_burst_p32``, ``fsync_burst_p128``
     - at the same SNR (Es/N0 of 6.3 dB), 36 excursions of a quarter turn that
       span 1 to 4 pilots and start 0 to 8 symbols after a pilot, and nine
       lasting slips 0 to 8 symbols after a pilot (one a half turn). Each slip
       is flagged on the sub-block grid of its input stream, and spurious
       flags are added to one sub-block in 256. The slip count and the
       corrupted data symbols of each slip (symbols turned by another offset
       than the channel's) must equal the model's, and no slip may corrupt
       more than 128
   * - ``fsync_burst_count``
     - the run of ``fsync_burst``, which must also count every injected slip
   * - ``fsync_false_slip_flags``, ``fsync_false_slip_flags_p32``,
       ``fsync_false_slip_flags_p128``
     - the run of ``fsync_false_slip`` with spurious flags on one sub-block in
       625 at ``P = 16`` and one in 370 at ``P = 32`` and 128, the rates of
       ``cpr_marginal_noise`` at ``P = 16`` and 128, which must count no slip
   * - ``fsync_slip_boundary``, ``fsync_slip_boundary_p128``
     - at light noise, slips in the last pilot interval of a superframe and
       on symbol 0, with and without a flag, a flagged half turn 5 symbols
       before the boundary, and flagged excursions over the training
       word. Every slip must be counted exactly once, a half turn as two, and
       no slip may corrupt more than 128 data symbols
   * - ``fsync_slip_unlock``, ``fsync_slip_unlock_p128``
     - training words replaced from superframe 5 on, so lock is lost at the
       word of superframe 7, with flagged slips 20 and 40 slots before that
       word and two in the last slots stepped before lock falls, some 15
       input beats after the word. The slots stepped before the loss
       are those whose pilot entered before the input beat in which lock
       falls, and each is decided seven slots later. The slips decided before
       the loss must be counted, the two inside the decision depth must not,
       and no beat that needs a slot undecided at the loss may leave as
       tracked. The test must find a slip inside the decision depth
   * - ``fsync_hold_bubbles``, ``fsync_hold_bubbles_p32``,
       ``fsync_hold_bubbles_p128``
     - input valid low in 30 % of the cycles, a soft reset in lock in
       superframe 4, a reset in lock in superframe 8 and flagged slips after
       the second lock
   * - ``fsync_slip_before_word``, ``fsync_slip_before_word_p32``,
       ``fsync_slip_before_word_p128``
     - 16QAM at light noise with the inputs swapped, and in each of six
       superframes a quarter-turn slip on both outputs at the same symbol,
       before the next training word by 1,152 symbols twice (9 beats at
       P = 128), 288 (9 beats at P = 32), 144 (9 beats at P = 16), 1,536
       (12 beats at P = 128) and 1,151. The first pair and the pair at
       1,536 carry no flag, the others are flagged on the sub-block grid.
       All 12 slips must be counted, and the corrupted data symbols of each
       slip must equal the model's and be at most 128

The testbench of every unit test checks the hold line after reset, soft
reset and the start of the run: ``fsync_llr_valid`` must first rise in step
``LookAhead + 1`` and then follow the input valid one cycle later, and
neither it nor ``fsync_llr_sf_start`` may be unknown.

The results of ``make test`` with the seeds of ``dv/tests.list`` are below.

.. list-table::
   :header-rows: 1

   * - Test
     - Injected slips
     - Slips counted (design and model)
     - Most corrupted data symbols per slip
   * - ``fsync_burst``
     - 82
     - 82
     - 19
   * - ``fsync_burst_p32``
     - 82
     - 80
     - 41
   * - ``fsync_burst_p128``
     - 82
     - 82
     - 30
   * - ``fsync_false_slip_flags``
     - 0
     - 0
     - 0
   * - ``fsync_false_slip_flags_p32``
     - 0
     - 0
     - 0
   * - ``fsync_false_slip_flags_p128``
     - 0
     - 2
     - 156 in all, with no slip injected
   * - ``fsync_slip_before_word``, ``fsync_slip_before_word_p32``,
       ``fsync_slip_before_word_p128``
     - 12
     - 12
     - 4

The sliding trellis gives the same counts and the same most corrupted
symbols per slip as the backward-window trellis it replaced, on every test
above but ``fsync_slip_before_word``, which was added later and ran only on
the sliding trellis, and ``top_qpsk_cycle_slip``, ``top_16qam_slip_bursts``,
``top_qpsk_slip_pilot_edge`` and ``top_qpsk_slip_training`` corrupt the same
symbols as before. In ``fsync_burst_p32`` one output misses a single-pilot
excursion whose ends are flagged, because its one rotated pilot reads the old
quadrant 146 higher than the new one, which hides the excursion from the
trellis.

``fsync_false_slip_flags_p128`` fails and is listed as a known issue. A
spurious flag one symbol before a pilot flags the slots on both sides of it
and weakens that pilot, and a second spurious flag 31 symbols after the
second pilot after it flags the slot that ends there. The excursion over the
two pilots between the flags then costs 64, and those pilots read against it
by 454 and for it by 672, so the trellis takes it and counts two false
slips. Any trellis that takes the best path does the same with these
penalties, and a higher flagged penalty loses genuine excursions (a model
run of ``fsync_burst`` with a flagged penalty of 64 counts 78 of 82).

The tests differ only in their seed, which sets the position of the
sub-block grid and the noise. A model sweep of the sliding trellis over
seeds 1 to 8 at ``P = 128`` counts exactly 82 in ``fsync_burst`` on every
seed but seed 2, which counts 80, and 2 false slips in
``fsync_false_slip_flags`` on seeds 1 and 3 and none on the others. These
sweeps are not part of ``make test``.

The flags in these tests are placed by the test at every slip. Carrier
recovery now flags every abrupt step of ``cpr_marginal`` in the sub-block
that holds it or the next one (Carrier recovery, section Unwrapping), but
its flag rate under phase-noise bursts at this SNR has not been measured. An
excursion without flags is detected only as the unflagged error rates above
state, so a burst over one or two pilots that carrier recovery does not flag
is likely to be missed.
