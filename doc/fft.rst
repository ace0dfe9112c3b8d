Fast Fourier transform (chd_fft)
================================

chd_fft is a fully parallel, pipelined radix-2\ :sup:`2` transform. It takes
all ``N`` complex points of a block in one cycle and delivers all ``N`` bins of
the transform in one cycle, so it sustains one transform per cycle. The
direction, the width and the scaling are parameters of the instance. chd_cdc
holds four instances, a forward and an inverse transform per polarization.

In this page ``N`` is ``Points``, ``L = log2(N)``, ``W`` is ``Width`` and
``F = 15`` is the number of fraction bits of the twiddle constants. ``S`` is
the number of bits set in ``ScaleSchedule[L-1:0]``.

While no stage saturates, bin ``k`` of the output is

``X[k] = 2^-S · Σ x[n] · exp(∓j 2π n k / N)``,

with the minus sign for the forward transform and the plus sign for the
inverse transform, within the error bound given below. The inverse transform
has no ``1/N`` factor of its own. Its gain comes from the schedule alone.

Ports and parameters
--------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``Points``
     - 64
     - ``N``, a power of two from 64 to 512
   * - ``Inverse``
     - 0
     - 1 selects the inverse transform (conjugate twiddles)
   * - ``Width``
     - 14
     - Bits of every real component at the input, inside and at the output
   * - ``ScaleSchedule``
     - all ones
     - Bit ``s`` set halves the result of radix-2 stage ``s``, with rounding
   * - ``TagWidth``
     - 1
     - Bits of the tag that travels with each beat

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset of the valid bits and the flags
   * - ``clear``
     - in
     - 1
     - Synchronous, drops every beat in flight, including one presented in the same cycle
   * - ``in_valid``, ``in_tag``
     - in
     - 1, ``TagWidth``
     - Input beat qualifier and its tag
   * - ``in_re``, ``in_im``
     - in
     - ``N × W``
     - Input points in natural order, element ``n`` is ``x[n]``
   * - ``out_valid``, ``out_tag``
     - out
     - 1, ``TagWidth``
     - Output beat qualifier and the tag of its input beat
   * - ``out_re``, ``out_im``
     - out
     - ``N × W``
     - Output bins in natural order, element ``k`` is ``X[k]``
   * - ``sat_clear``
     - in
     - 1
     - Synchronous, clears the saturation flags
   * - ``sat_flag``
     - out
     - ``L``
     - Sticky saturation flag of each radix-2 stage

The port values are meaningful only while ``out_valid`` is high. ``out_tag``
and ``out_re``/``out_im`` hold their last values otherwise.

Latency
-------

A beat presented with ``in_valid`` in cycle ``t`` leaves with ``out_valid`` in
cycle ``t + Latency``, where

``Latency = L + 3 · floor((L - 1) / 2)`` cycles.

.. list-table::
   :header-rows: 1

   * - ``N``
     - ``P`` (``N = 4P``)
     - Latency in cycles
   * - 64
     - 16
     - 12
   * - 128
     - 32
     - 16
   * - 256
     - 64
     - 17
   * - 512
     - 128
     - 21

The tag and the valid bit travel through the pipeline, so you do not need the
latency to pair outputs with inputs. The transform never stalls and accepts a
beat in every cycle, back to back or with gaps.

Algorithm and stage structure
-----------------------------

The transform is decimation in frequency. Radix-2 stage ``s`` (``s = 0`` to
``L - 1``) holds ``N/2`` butterflies of span ``h = N / 2^(s+1)``, and each pairs
wire ``p`` with wire ``p + h``. The sum goes to wire ``p`` and the difference
to wire ``p + h``. The bins leave the last stage in bit-reversed order, and the
output ports are wired to put them in natural order, which costs no logic.

In the radix-2 form, the difference wire at offset ``i`` in its block is
multiplied after stage ``s`` by ``W^(i · 2^s)``, with ``W = exp(-j 2π / N)``.
The radix-2\ :sup:`2` form takes stages in pairs. After the first stage of a
pair only the trivial part ``(-j)^i1`` of the twiddle is applied, where ``i1``
is the top bit of ``i``. The rest is common to both inputs of the next
butterfly, so it is deferred past the second stage of the pair, and after that
stage each wire is multiplied once by the combined twiddle. When ``L`` is odd,
the last stage is a single radix-2 stage. No twiddle follows the last stage.

A twiddle whose exponent is a multiple of ``N/4`` (``±1`` or ``±j``) costs no
multiplier. It is a quarter turn, folded into the adders of the butterfly that
reads the wire as swapped and negated operands. The other twiddles use a
constant multiplier. They occur only after the odd stages below the last, which
gives ``floor((L - 1) / 2)`` multiplier stages. The inverse transform uses the
conjugate of every twiddle, quarter turns included.

The transform is built from slices, so that synthesis can time one slice with
its hierarchy kept.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``chd_fft``
     - Stage wiring, valid and tag pipeline, delay registers, flags
   * - ``chd_fft_butterfly``
     - One radix-2 butterfly with its input quarter turns, rounding, saturation to ``W`` bits
       and register
   * - ``chd_fft_twiddle``
     - One constant complex multiplier over three register stages
   * - ``chd_fft_twiddle_pkg``
     - Twiddle constants

Pipeline
~~~~~~~~

Every butterfly stage ends in a register. A multiplier stage has three
registers. The first holds the pre-add ``a + b`` of the input ``a + jb``. The
second holds partial products. The product of ``c + jd`` uses the three real
products ``k1 = c(a + b)``, ``k2 = a(d - c)`` and ``k3 = b(c + d)``, with
``re = k1 - k3`` and ``im = k1 + k2``. The constants ``c``, ``d - c`` and
``c + d`` are each split into a signed high part and an 8-bit low part, so at
``W = 14`` each partial product is at most 15 × 9 bits. The rounding bias is folded into
the low part of ``k1``. The third register holds the result after one 4:2
compressor level, one carry-propagate add, rounding and saturation. Wires with
trivial twiddles pass a multiplier stage through three delay registers.

Data registers load only with the valid bit of the beat entering them and have
no reset. The valid bits, the saturation events and the flags are reset by
``rst_n``.

Fixed-point formats and rounding
--------------------------------

Every component at the input, between stages and at the output is a ``W``-bit
two's-complement integer. No format carries a binary point of its own, and the
value scale changes only where the schedule halves.

.. list-table::
   :header-rows: 1

   * - Step
     - Arithmetic
   * - Butterfly sum and difference
     - Exact in ``W + 2`` bits, quarter turns included
   * - Halving, when the stage's schedule bit is set
     - ``floor((v + 1) / 2)``, round half up
   * - Twiddle constants
     - 16-bit signed, ``F = 15`` fraction bits, rounded to nearest from ``cos`` and ``sin``
   * - Twiddle product
     - Exact, then ``floor((v + 2^(F-1)) / 2^F)``
   * - Every stage and multiplier output
     - Saturated to ``W`` bits

Scaling schedule
----------------

Bit ``s`` of ``ScaleSchedule`` belongs to radix-2 stage ``s``, counted from the
input. A set bit halves that stage's sums and differences with rounding, and
bits at ``L`` and above are ignored. The transform's gain is ``2^-S``. With the
default of all ones the forward transform computes ``DFT / N``. chd_cdc uses
``32'h5555_5555`` for its forward and ``32'hAAAA_AAAA`` for its inverse
transforms, so the pair has a gain of ``1/N``.

An unscaled stage can double the magnitude of a value, and a scaled stage
cannot increase it beyond rounding. No stage saturates if every input point
satisfies

``|x[n]| ≤ (2^(W-1) - 1 - B) / 2^(L-S)``,

where ``B`` is the error bound below. Note that the limit is on the complex
magnitude. A point whose components are both near full scale has a magnitude of
up to ``√2 · 2^(W-1)``, and a twiddle can turn it onto one axis, so it can
saturate even when every stage is scaled.

Saturation
----------

A component that leaves the ``W``-bit range in a butterfly or in a twiddle
multiplier is clamped to ``-2^(W-1)`` or ``2^(W-1) - 1``. A clamp in the
butterflies of stage ``s``, or in the multipliers that follow stage ``s``, sets
``sat_flag[s]``. Only valid beats count. The flag is high no later than two
cycles after the saturating beat's ``out_valid``, and it stays high until
``sat_clear``.

``sat_clear`` clears every flag at the next clock edge. A saturation event
that reaches a flag in the same cycle is kept, so the flag stays high. A beat
dropped by ``clear`` can still set the flags of the stages it passed before it
was dropped.

Error bound
-----------

The bound is derived for one output component against the exact transform of
the same integer inputs, and it holds while no stage saturates.

A halving stage leaves an error of 0 or 1/2 on each component, which is at
most ``√2/2`` of complex magnitude per wire. A twiddle multiplier rounds its
product, which adds at most ``√2/2``. Its rounded constant differs from the
exact twiddle by at most ``√2 · 2^-(F+1)`` in magnitude, and a wire carries at
most ``√2 · 2^(W-1)``, which adds at most ``2^(W-1-F)`` (1/4 of an LSB at
``W = 14``). The error introduced on a wire after stage ``s`` is therefore at
most

``e_s = [s scaled] · √2/2 + [multiplier after s] · (√2/2 + 2^(W-1-F))``.

One output depends on ``2^(L-1-s)`` wires after stage ``s``. Every twiddle has
unit magnitude, and every later scaled stage halves, so the error that reaches
one output from stage ``s`` is at most ``e_s`` times the product over the later
stages ``t`` of 1 for a scaled stage and 2 for an unscaled one. The bound is
the sum of these terms over all stages,

``B = Σ_s e_s · Π_(t > s) (1 if t is scaled, else 2)``.

A component is within ``B`` of the exact value, because a component's error is
at most the complex error.

.. list-table:: Error bound ``B`` in output LSBs at ``W = 14``
   :header-rows: 1

   * - ``N``
     - all ones
     - ``32'h5555_5555``
     - ``32'hAAAA_AAAA``
     - none
   * - 64
     - 6.16
     - 15.64
     - 10.69
     - 19.14
   * - 128
     - 7.82
     - 17.31
     - 23.30
     - 40.20
   * - 256
     - 8.53
     - 34.61
     - 24.01
     - 80.40
   * - 512
     - 10.19
     - 36.28
     - 49.93
     - 162.71

The bound is a worst case, and the errors measured in the tests stay below half
of it. Note that round half up has a mean error of 1/4 of an LSB, which the
bound covers.

Resources
---------

.. list-table:: Slices per transform
   :header-rows: 1

   * - ``N``
     - Butterflies
     - Multiplier stages
     - Twiddle multipliers
     - Real multiplies
   * - 64
     - 192
     - 2
     - 76
     - 228
   * - 128
     - 448
     - 3
     - 204
     - 612
   * - 256
     - 1,024
     - 3
     - 492
     - 1,476
   * - 512
     - 2,304
     - 4
     - 1,196
     - 3,588

Every real multiply has a constant operand, so it reduces to shifts and adds.
The table below gives the result of synthesizing one transform flat at the
slow corner of the ASAP7 library against the project's 575 MHz constraints,
with the timing estimated for layout.

.. list-table:: Synthesis of one forward transform, ``W = 14``
   :header-rows: 1

   * - ``N``
     - Cells
     - Registers
     - Area (µm²)
     - Slack at 1,739 ps
   * - 64
     - 147,863
     - 28,971
     - 21,686
     - 12 ps
   * - 128
     - 382,108
     - 77,366
     - 56,958
     - 0 ps
   * - 512
     - 2,119,470
     - 422,248
     - 314,631
     - -3 ps

The latest path in every run is the third stage of a twiddle multiplier. The
synthesis trades spare time for area until little is left, and it rates the
3 ps at ``N = 512`` as within the accuracy of its layout estimate. Built alone
for speed, a twiddle slice needs a period of about 670 ps and a butterfly
slice about 390 ps, so the slices have ample margin at 1,739 ps.

Twiddle constants
-----------------

``rtl/chd_fft_twiddle_pkg.sv`` holds ``exp(-j 2π k / 512)`` for ``k = 0`` to
511. A transform of ``N`` points reads entry ``k · 512 / N`` for
``W^k``, and the inverse transform negates the imaginary part. The package is
generated. To regenerate it, run
``python3 rtl/gen/gen_fft_twiddle.py rtl/chd_fft_twiddle_pkg.sv``.

Verification
------------

The unit testbench in ``dv/unit/fft`` drives four transforms with the same
control: the default forward transform, chd_cdc's forward and inverse
schedules, and an unscaled inverse transform. A NumPy script writes the inputs
and the reference transforms in double precision, and the testbench compares
every component of every output beat with the reference within the bound
``B`` of its transform. It picks ``N = 4 × SymbolsPerBeat``.

Each run plays impulses (at bin 0, at random positions and as DC), single tones
(on and between bins) and random data within each transform's safe input
magnitude. Each group starts with back-to-back beats, continues with random gaps
in ``in_valid`` and has one ``clear`` in mid-traffic. The testbench checks
every tag, that every beat not dropped by ``clear`` comes out exactly once and
in order, and that no flag rises. A DC input at full scale then overflows the
partly scaled and unscaled transforms. The flags must match the stages that
the input overflows, while the default transform's flags stay low. After
``sat_clear`` the flags must be low again. The same input is then sent with
``sat_clear`` held high, and every expected flag must still show for a cycle
and be low once ``sat_clear`` falls. The flags must stay low through the random
traffic that follows. ``dv/bind/chd_fft_chk.sv`` is bound into every instance and asserts
the latency of ``out_valid``, the tag, the effect of ``clear`` and that no flag
falls without ``sat_clear``.

.. list-table:: Test results
   :header-rows: 1

   * - Test
     - ``N``
     - Beats compared per transform
     - Worst error against ``B`` (LSB)
     - Result
   * - ``fft_p16``
     - 64
     - 811 to 813
     - 2.50, 5.25, 3.66, 5.23
     - passed
   * - ``fft_p32``
     - 128
     - 521 to 523
     - 2.72, 5.06, 6.47, 7.88
     - passed
   * - ``fft_p128``
     - 512
     - 219 to 221
     - 3.17, 8.94, 12.12, 18.24
     - passed

The worst errors are given in the order of the four transforms above, and the
bounds ``B`` of the same transforms are in the error bound table. Every flag
check and tag check passed. Each test runs in under ten seconds. ``N = 256`` is not in the test list, and it
passed once by hand. The module passes Verilator ``-Wall`` and slang without
warnings at ``N = 64``, 128 and 512, and with one waiver in
``chd_fft_twiddle``, whose product bits below the rounding point only carry
into the result.
