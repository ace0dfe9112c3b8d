Monitor (chd_mon)
=================

chd_mon watches the chain without changing it. It keeps two constellation
histograms, turns the pilot noise estimate into an SNR figure, and captures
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

chd_llr reports the per-component pilot noise variance normalized to the
squared pilot amplitude as an unsigned Q0.16 value ``v``, which makes
``65536 / v`` the signal-to-noise ratio referred to the pilot power. chd_mon
converts the value to ``10 log10(65536 / v)`` in Q8.8 decibels
(``snr_db_q8``) every cycle while ``noise_valid`` is set. The conversion
takes five pipeline stages: a leading-one detector, a 64-entry log2 table and
a shift-and-add multiply by 10 log10(2). The table holds the midpoint of each mantissa step. Over every 16-bit
input the conversion error is at most 0.037 dB (computed exhaustively against
the exact formula), and ``dv/unit/mon`` checks ten points from 0 to 48 dB
against a 0.05 dB bound. A variance of zero reads as 255.996 dB. In QPSK mode
the pilots have the average symbol power. In 16QAM mode they sit on the corner
points, so the SNR referred to the average symbol power is
``10 log10(18 / 10)`` = 2.55 dB lower than the reported figure.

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
(bits 31 to 4, the low four bits are taken as zero). The first valid tap beat
after the start cycle is beat 0. The capture RAM holds one beat per row in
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
drain it lets an issued or issuing burst finish, with every data beat that is
presented after the reset carrying a zero ``WSTRB``, then waits for its
response and stops. The AXI4 channel logic is reset only by ``rst_n``, so the
protocol is never broken. Capture and drain never use the RAM in the same
cycle, because the drain starts after the last row is written.

Pipeline and limits
-------------------

The taps are read straight from the chain, so capture adds no load to the
datapath timing beyond the tap select. The drain relies on the macro holding
its read data until its next access, which the ASAP7 fake RAM does.
