Monitor (chd_mon)
=================

chd_mon watches the chain without changing it. It keeps two constellation
histograms, reports the SNR of the pilots and the Es/N0 at the ADC, and captures
snapshots of a selected tap into a RAM that it then writes to system memory
through the AXI4 master. Its registers are live, because none of them changes
the datapath.

Constellation histograms
------------------------

There is one histogram per polarization, 32 × 32 bins of 16-bit saturating
counts, held in a 256 × 64-bit single-port RAM with four bins per word. The
source is the chd_cpr output (``hist_source`` 0) or the chd_mimo output
(``hist_source`` 1). Each component of the 12-bit symbol is binned by its top
five bits after offsetting by 2,048, so bin ``b`` of a component covers
``-2048 + 128 b`` to ``-1921 + 128 b``. The bin number is
``32 × I bin + Q bin``.

Every valid source beat, while ``hist_enable`` is set and ``hist_freeze`` is
clear, samples one symbol per polarization. The symbol index advances by one
with each sampled beat, so that every position of the beat is visited. The RAM
works in two-cycle slots: the word is read in the first cycle and written back
in the second. A sample waits at most one cycle for its slot, and a newer
sample replaces one that is still waiting, so at full beat rate about half of
the beats are counted. At one valid beat every second cycle or slower, every
sample is counted.

Software access
~~~~~~~~~~~~~~~

A register read or write in the histogram window arrives as a one-cycle
request (``ctl_mon_hist_request``) with the polarization, the bin and whether
it clears. It takes the next slot, in which no sample is counted for either
polarization. A read returns the count, and a clear writes zero to the bin and
returns the count it had. The response (``mon_ctl_hist_response``) is a
one-cycle pulse two or three cycles after the request. Only one request may be
outstanding. The request path and the slot sequencing are reset only by
``rst_n``, so a request accepted before or during a datapath soft reset is
always answered. Set ``hist_freeze`` before reading a histogram, so that the
counts form one snapshot. The RAM is not cleared by any reset, so clear every
bin before use.

SNR
---

chd_mon reports two SNR figures. ``MON_SNR`` is the SNR of the pilots after
the whole chain, so it includes the receiver's own loss and sets the margin
of the decoded link. ``MON_INPUT_SNR`` is the Es/N0 of the signal at the ADC,
which is the figure of the channel and the one to compare with a channel
emulator or an OSNR budget.

Pilot SNR
~~~~~~~~~

chd_llr reports the per-component pilot noise variance normalized to the
squared pilot amplitude as an unsigned Q0.16 value ``v``, which makes
``65536 / v`` the signal-to-noise ratio referred to the pilot power. chd_mon
converts the value to ``10 log10(65536 / v)`` in Q8.8 decibels
(``MON_SNR``) every cycle while ``noise_valid`` is set. The conversion takes
five pipeline stages: a leading-one detector, a 64-entry log2 table and a
shift-and-add multiply by 10 log10(2). The table holds the midpoint of each
mantissa step. Over every 16-bit input the conversion error is at most
0.037 dB (computed exhaustively against the exact formula), and
``dv/unit/mon`` checks ten points from 0 to 48 dB against a 0.05 dB bound. A
variance of zero reads as 255.996 dB. In QPSK mode the pilots have the
average symbol power. In 16QAM mode they sit on the corner points, so the SNR
referred to the average symbol power is ``10 log10(18 / 10)`` = 2.55 dB lower
than the reported figure.

Input SNR
~~~~~~~~~

At two samples per symbol and a roll-off of 0.1, the signal occupies less
than 0.275 of the sample rate on either side of the carrier, and less than
0.295 with a carrier offset of 2.5 GHz at 64 GBd. Between that edge and half
the sample rate there is only noise. chd_mon measures the noise density there
on the ADC tap and compares it with the total power, lane by lane:

1. Every 16th sample of every lane goes through a 21-tap high-pass filter,
   which reaches back five samples into the previous beat. The filter
   attenuates everything below 0.295 of the sample rate by at least 51.6 dB,
   is 3 dB down at 0.4 and passes half the sample rate at 0 dB. Its taps
   (``chd_mon_band_pkg``, written by ``rtl/gen/gen_mon_band_pkg.py``) are
   integers whose squares sum to 261,741, within 0.16 % of 2^18.
2. Each filter output is shifted right by 6 bits and squared. Every fourth
   sample is squared for the power, alternately on the even and the odd
   sample, because at low dispersion the power at the symbol instants
   differs from the power between them by up to 4 %.
3. The squares are summed over 2^14 filter outputs, which is 2^15 / P beats
   (2,048 at P = 16 and 256 at P = 128), four superframes at every size. The
   power total ``T`` is the sum of 2^16 sample squares. The noise total
   ``N`` is the sum of the filter squares shifted right by 4 bits, which is
   the noise power of one lane in the units of ``T``. Both saturate at
   2^32 - 1.
4. About 20 cycles after the last beat of the window, ``MON_INPUT_SNR``
   becomes ``10 log10(2 (T - N) / N)`` in Q8.8 decibels, formed with the log2
   table of the pilot SNR. It reads 0 when ``T ≤ N`` (no signal) and
   255.996 dB when ``N`` is zero and ``T`` is not, and holds until the next
   window ends.

Each lane carries half of the signal power and half of the complex noise
power of its polarization, and Es/N0 is twice the ratio of signal power to
complex noise power at two samples per symbol, which gives the formula in
step 4. The ADC beats are counted from reset. A soft reset sets the figure to
0 and starts a new window. The figure is not gated by any lock, so it is
valid from the first window after reset, before acquisition.

.. list-table::
   :header-rows: 1

   * - Source of error
     - Size
   * - log2 table, once for ``T - N`` and once for ``N``
     - at most 0.074 dB
   * - Spread of ``N`` over 2^14 outputs
     - about 0.05 dB RMS for Gaussian noise
   * - Tap energy 0.16 % below 2^18
     - 0.007 dB high
   * - ADC quantization noise, counted as channel noise
     - about 0.02 dB low at 20 dB with 32 LSB RMS per lane
   * - Signal leaking through the stop band
     - at most 0.02 dB low at 30 dB, ten times as much for every 10 dB above

The figure assumes that the noise at the ADC is white up to half the sample
rate, as the channel emulator makes it (*Verification*, section Channel
emulator and sample files). A front end whose response or noise density
falls toward half the sample rate makes the figure read high by the ratio of
the in-band density to the density near half the sample rate, so on such a
front end it must be calibrated against a known OSNR. Clipping at the ADC
adds distortion across the band and makes it read low, which the clip
counters of chd_fe show.

.. list-table::
   :header-rows: 1

   * - Test (``make test``)
     - Channel
     - Result
   * - ``mon_input``, ``mon_input_p32``
     - Use case 7's channel with seed 71's CD and offset, three windows at
       each of 14, 17 and 20 dB, beats with random gaps
     - Every window equal to the model (``InputSnr`` in
       ``dv/model/reference.py``) bit for bit, and 0.00 to 0.11 dB from the
       emulator (bound 0.3 dB). Zero with no signal, zero after a soft reset
   * - ``top_mon_snr``
     - The whole chain at P = 16 on use case 7's channel with 100 ps/nm and
       -2.4 GHz, lock at 18 dB, then two windows at each point
     - Every reading equal to the model's window, medians -0.03, 0.00 and
       +0.02 dB from the emulator at 14, 17 and 20 dB (bound 0.3 dB)

.. list-table::
   :header-rows: 1

   * - Run (``make perf``, ``uc7``, P = 128)
     - 18 dB
     - 14 dB
     - 17 dB
     - 20 dB
   * - ``monitor_plus`` (seed 71, 1,398 ps/nm, +0.32 GHz)
     - 17.96
     - 13.96
     - 16.94
     - 19.98
   * - ``monitor_minus`` (seed 72, -2,073 ps/nm, -2.40 GHz)
     - 18.03
     - 14.10
     - 16.97
     - 20.03

These are the medians of ``MON_INPUT_SNR`` in dB, each read where the last
two windows lie inside the level. The two monitor parts were simulated on
their own (``--shards``), so the run's verdict is FAIL for want of the
capture part, which was not run with this figure.

Gap between the pilot SNR and the channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On use case 7's channel the Es/N0 read from ``MON_SNR`` is about 1 to 2 dB
below the emulator's. ``make snr-split`` runs the reference model at P = 16
on that channel for seeds 71 and 72, with 100 ps/nm in place of the drawn
dispersion because the overlap-save block does not hold more at P = 16. It
locks at 18 dB and measures four superframes at each of 14, 17 and 20 dB,
once on the full channel and once with each impairment taken out in turn. For
every superframe it forms the model's ``MON_SNR`` and the Es/N0 of all data
symbols at the demapper input against the transmitted points, with a fitted
gain. The second figure is the true SNR after the chain, so the difference
between the two is the bias of the pilot estimator, and the difference
between the second and the emulator is the loss of the chain.

.. list-table::
   :header-rows: 1

   * - Part, dB
     - 14 dB
     - 17 dB
     - 20 dB
   * - Es/N0 from ``MON_SNR`` less the emulator's
     - -1.15
     - -1.24
     - -1.81
   * - Bias of the pilot estimator
     - -0.29
     - -0.27
     - -0.46
   * - Loss of the chain
     - -0.86
     - -0.97
     - -1.36
   * - Of the loss, 1.5 dB PDL
     - -0.14
     - -0.11
     - -0.11
   * - Of the loss, 50 ps DGD (seed 72)
     - -0.01
     - -0.05
     - -0.15
   * - Of the loss, 500 kHz linewidth (seed 72)
     - -0.02
     - -0.04
     - 0.00
   * - Of the loss, 100 ps/nm and the carrier offset (seed 72)
     - -0.01
     - -0.03
     - -0.05
   * - Loss of the chain on a channel without these impairments
     - -0.71
     - -0.73
     - -1.06
   * - Of the loss, noise enhancement of the equalizer
     - -0.19
     - -0.21
     - -0.23

Without DGD the model did not reach frame lock on seed 71 within the run, so
the DGD, linewidth and dispersion rows come from seed 72 alone. The other rows
are the mean of both seeds. The four superframes of a point give the pilot
figure a spread of about 0.1 dB.

The bias of the pilot estimator comes from the corner points. A phase error
and a gain error of the equalizer grow with the amplitude, so they weigh 1.8
times as much on a corner as on the average symbol, and the 2.55 dB
correction holds only for noise that does not depend on the symbol. The
noise enhancement is the pilot noise referred to the equalizer input through
the energy of the taps, weighted by the noise correlation at T/2 lags behind
the matched filter, and compared with the power at the equalizer input. It is
0.2 dB, of which the PDL takes about half. The rest of the loss is present on
a channel with no impairment but noise. It grows with the SNR, from 0.7 dB at
14 dB to 1.1 dB at 20 dB, so it acts as a distortion 21 to 26 dB below the
signal. It is the adaptation noise of the equalizer (CMA on 16QAM has no zero-error point),
and the residual phase and timing error, all of which the pilots see as
noise.

Of the gap, only the bias of the estimator and the noise enhancement can be
computed from the receiver's own state. In the model, fitting the pilot
amplitude and weighing the radial and tangential pilot errors apart recovers
0.0 to 0.2 dB, and referring the noise through the taps recovers 0.2 dB more,
which leaves 0.8 to 1.4 dB. The rest is a loss of the receiver that looks
like noise to any estimator at its output. ``MON_SNR`` therefore keeps its
definition, the SNR after the chain, and the channel's Es/N0 is measured at
the ADC instead (``MON_INPUT_SNR``, section Input SNR).

Snapshot capture
----------------

A capture takes a programmed number of consecutive valid beats of one tap.

.. list-table::
   :header-rows: 1

   * - ``capture_tap``
     - Tap
     - Bits per beat
     - 128-bit words per beat
   * - 0
     - ADC input, four lanes
     - 64 P
     - P / 2
   * - 1
     - chd_fe output
     - 80 P
     - 5 P / 8
   * - 2
     - chd_tr output
     - 80 P
     - 5 P / 8
   * - 3
     - chd_mimo output
     - 48 P
     - 3 P / 8
   * - 4
     - chd_cpr output
     - 48 P
     - 3 P / 8

A ``capture_start`` pulse while the capture is idle latches the tap, the
number of beats (1 to 64, where 0 or more than 64 means 64) and the address
(bits 31 to 4, the low four bits are taken as zero). The start cycle is the
cycle after the edge ``E`` that performs the ``MON_COMMAND`` write, and the
first valid tap beat after it is beat 0, so at tap 0 beat 0 is the first ADC
beat taken at edge ``E + 2`` or later. The capture RAM holds one beat per row in
tiles of 64 × 256-bit macros (``80 P / 256`` tiles).

When the last beat is stored, the drain writes the beats to memory one after
the other, each beat as its packed vector split into 128-bit words, word 0
holding bits 127 to 0. Beat ``b``, word ``w`` lands at
``address + 16 (b W + w)`` for ``W`` words per beat. The drain uses INCR
bursts of 16-byte beats (``AWSIZE`` 4), up to 16 beats long, that never cross
a 4 KB boundary, with ``AWID`` 0, ``AWCACHE`` 3 and ``AWPROT`` 0. One burst is
outstanding at a time. ``capture_busy`` is high from the start until the last
response. ``capture_done`` is set by the last OKAY response and
``capture_error`` by a response other than OKAY, which ends the capture. Both
stay set until the next ``capture_start``, and the interrupt sources take
their rising edges.

A datapath soft reset abandons a capture that is still filling. During the
drain it lets an issued or issuing burst finish, with every data beat first
presented from the second cycle after the edge that sets ``soft_reset``
carrying a zero ``WSTRB``, then waits for its
response and stops. The AXI4 channel logic is reset only by ``rst_n``, so the
protocol is never broken. Capture and drain never use the RAM in the same
cycle, because the drain starts after the last row is written.

Pipeline and limits
-------------------

The taps are read straight from the chain, so capture adds no load to the
datapath timing beyond the tap select. The drain relies on the macro holding
its read data until its next access, which the ASAP7 fake RAM does.

The input SNR takes P / 2 filter outputs and 2 P power samples per beat, so
its size grows with P. The squares go to their adder trees unsigned and
without spare bits (23 bits for a filter output, whose magnitude after the
shift is at most 2,740, and 15 bits for an ADC sample). The filter squares
are summed in two trees, one for their low 12 bits and one for their high
11 bits, and the two sums are joined in one more stage. A single tree at
P = 128 needs adds of 26 to 29 bits, which synthesis builds as ripple chains
that miss the clock. Each tree registers its operands, so that no module
border of the kept hierarchy lies in front of an adder. The figure is
written to ``MON_INPUT_SNR`` 18 cycles after the clock edge that takes the
last beat of the window at P = 16, 19 at P = 32 and 21 at P = 128.

.. list-table::
   :header-rows: 1

   * - Build of chd_mon
     - Cells
     - Worst slack at 1,739 ps
     - Latest path
     - Measured by
   * - P = 16, flat
     - 24,523
     - 9 ps
     - ``remaining_q`` to ``address_q`` in ``chd_mon_capture``
     - ``make synth UNITS=mon``
   * - P = 128, hierarchy kept
     - 196,142
     - 88 ps
     - the noise total's window accumulator in ``chd_mon_band``
     - ``make synth SYNTH_SIZES=128 SYNTH_HIERARCHY=kept UNITS=mon``

Without the input SNR chd_mon had 4,904 cells at P = 16 and met the P = 128
build with 154 ps to spare. With a single noise tree of 25-bit operands it
had 24,338 cells and 6 ps at P = 16, and 203,423 cells and a miss of 28 ps
at P = 128, in a 27-bit add of the third tree level.
