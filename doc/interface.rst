Ports and registers
===================

Changhua-DSP is one synchronous block on a single clock. Samples enter on four
ADC lanes, log-likelihood ratios leave on the LLR port, software controls the
block through a 32-bit AXI4-Lite slave and one interrupt, and snapshots leave
through a write-only 128-bit AXI4 master. This page gives what you can see at
those ports and in the register map. ``P`` is the parameter ``SymbolsPerBeat``
(128 in the product) and ``S = 2P`` is the number of samples per lane per beat.

Every port is sampled or driven on the rising edge of ``clk``. No port applies
backpressure to the ADC lanes or to the LLR port.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Single clock, 575 MHz in the product
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset, released through a two-flop synchronizer
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level

ADC lanes
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``adc_valid``
     - in
     - 1
     - The four lanes carry one beat in this cycle
   * - ``adc_xi``, ``adc_xq``, ``adc_yi``, ``adc_yq``
     - in
     - S × 8
     - Samples of lanes XI, XQ, YI and YQ, two's complement, index 0 earliest

A beat is taken in every cycle in which ``adc_valid`` is high and the block is
out of reset, and it is ignored otherwise. There is no ready signal. The
receiver expects two samples per symbol, and the symbol rate including clock
offset must never exceed ``P`` times the clock frequency (the framing
specification, section Pulse shape and rates).

LLR output
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``fec_valid``
     - out
     - 1
     - The port carries one beat of symbols in this cycle
   * - ``fec_llr[n][p][b]``
     - out
     - P × 2 × 4 × 6
     - LLR of bit ``b`` of symbol ``n`` on polarization ``p`` (0 is X), two's complement
   * - ``fec_data_mask[n]``
     - out
     - P
     - High when symbol ``n`` is a data symbol, low for training and pilot symbols
   * - ``fec_sf_start``
     - out
     - 1
     - Symbol 0 of this beat is symbol 0 of a superframe
   * - ``fec_mode``
     - out
     - 1
     - Modulation of this beat (0 QPSK, 1 16QAM)

The symbols of an ADC beat reach the LLR port a fixed number of cycles later
when beats arrive in every cycle. That latency contains the look-ahead of the
frame synchronizer, which holds the data until the cycle-slip decisions of
its sliding trellis are made: 39 beats at ``P = 16``, 23 at ``P = 32`` and 12
at ``P = 128`` (Frame synchronizer, section Beat steps and look-ahead). At
``P = 16`` the latency is 173 cycles
(``make test``, ``top_qpsk_fixed_cd``).

The other outputs are meaningful only while ``fec_valid`` is high. The sink
must take every valid beat. ``fec_valid`` is high only while the acquisition
sequencer is in its track step, and the first valid beat after lock need not
start a superframe. Superframes are aligned to beats, so while lock holds
``fec_sf_start`` is high on every ``8192 / P``-th valid beat.

An LLR is positive for bit value 0 and lies in -31 to +31, so -32 never occurs.
Its sign equals the hard decision and it is never zero on a data symbol, except
bit positions 2 and 3 in QPSK mode, which are zero. Every LLR of a masked
symbol is zero.

AXI4-Lite slave
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1, 1
     - Write address handshake
   * - ``s_axil_awaddr``
     - in
     - 16
     - Byte address
   * - ``s_axil_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1, 1
     - Write data handshake
   * - ``s_axil_wdata``, ``s_axil_wstrb``
     - in
     - 32, 4
     - Write data and byte strobes
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1, 1
     - Write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - ``OKAY`` (0) or ``SLVERR`` (2)
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1, 1
     - Read address handshake
   * - ``s_axil_araddr``
     - in
     - 16
     - Byte address
   * - ``s_axil_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1, 1
     - Read data handshake
   * - ``s_axil_rdata``, ``s_axil_rresp``
     - out
     - 32, 2
     - Read data and response, ``OKAY`` or ``SLVERR``

The slave follows the AXI4-Lite protocol. The write address and write data
channels are independent of each other and of the read channels, and either
may arrive first. The two low address bits are ignored, so every access is to
the aligned 32-bit word. Bytes whose ``WSTRB`` bit is low are left unchanged,
and a command or W1C bit acts only when its byte is strobed.

Each address channel holds one request beside the one being answered. A
channel is ready when that slot is free, or when the request in it completes
in the same cycle, so back-to-back requests run at one per cycle when the
master takes the responses at once. A write is performed at the first rising
edge after both its address and data handshakes at which the response slot is
free (no response is waiting, or the waiting one is taken in that cycle), and
its response is valid from that edge. A read is performed at the first rising
edge after its address handshake at which the read data slot is free, and its
data is valid from that edge. The value returned is the one held just before
that edge. Histogram accesses take longer (see Histogram window).

Every accepted request gets exactly one response, and responses on each
channel come in request order.

AXI4 capture master
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Value or description
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - Write address handshake
   * - ``m_axi_awid``
     - out
     - 4
     - 0
   * - ``m_axi_awaddr``
     - out
     - 32
     - Burst start address, 16-byte aligned
   * - ``m_axi_awlen``
     - out
     - 8
     - Beats in the burst less one, 0 to 15
   * - ``m_axi_awsize``
     - out
     - 3
     - 4 (16 bytes per beat)
   * - ``m_axi_awburst``
     - out
     - 2
     - 1 (INCR)
   * - ``m_axi_awcache``
     - out
     - 4
     - 3 (normal, non-cacheable, bufferable)
   * - ``m_axi_awprot``
     - out
     - 3
     - 0
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - Write data handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``
     - out
     - 128, 16
     - Data and byte strobes, all strobes high except in a burst cut short by a soft reset
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of the burst
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - Write response handshake, ``m_axi_bready`` is high whenever the block is out of reset
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 4, 2
     - Response ID (ignored) and response

The master writes only. A burst never crosses a 4 KB boundary, and one burst
is outstanding at a time. A capture of ``B`` beats of a tap whose beat is ``W``
bits wide writes ``B × W / 128`` consecutive 128-bit words starting at
``MON_CAPTURE_ADDRESS`` (with its four low bits taken as zero). Each beat is
the unit's packed output vector as declared at its port, bit 0 in bit 0 of the
beat's first word, and beat ``k`` follows beat ``k - 1`` with no gap. Every
tap packs lane or polarization 0 first and, within it, sample or symbol 0
first. Each complex value of taps 1 to 4 holds Q in its low half and I in its
high half.

.. list-table::
   :header-rows: 1

   * - ``capture_tap``
     - Tap
     - Bits per beat
     - Words per beat at P = 16
   * - 0
     - ADC lanes (XI, XQ, YI, YQ)
     - 64 P
     - 8
   * - 1
     - chd_fe output
     - 80 P
     - 10
   * - 2
     - chd_tr output
     - 80 P
     - 10
   * - 3
     - chd_mimo output
     - 48 P
     - 6
   * - 4
     - chd_cpr output
     - 48 P
     - 6

A write response other than ``OKAY`` ends the capture and pulses
``capture_error``. Because the response comes after the burst's last beat, no
further burst is issued and the protocol is never broken.

Reset
-----

Hard reset
~~~~~~~~~~

``rst_n`` asserts asynchronously and is released through a two-flop
synchronizer. Number the rising edges of ``clk`` at which ``rst_n`` is sampled
high as edge 1, edge 2 and so on (``rst_n`` must meet the recovery time to
edge 1). The synchronized reset is released just after edge 2, and edge 3 is
the first edge at which any port accepts a transfer.

While ``rst_n`` is low and up to and including edge 2:

* ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low, and
  ``s_axil_bvalid`` and ``s_axil_rvalid`` are low.
* ADC beats are ignored.
* ``fec_valid`` is low.
* ``m_axi_awvalid`` and ``m_axi_wvalid`` are low and ``m_axi_bready`` is low.
* ``irq`` is low.

In the cycle between edge 2 and edge 3 the AXI4-Lite ready signals are high,
so a request presented in that cycle is accepted at edge 3, and an ADC beat
valid at edge 3 is taken. Every register returns to its reset value, and an
acquisition starts at once because ``SEQ_CONTROL.enable`` resets to 1.

Datapath soft reset
~~~~~~~~~~~~~~~~~~~

Setting ``CONTROL.soft_reset`` resets the datapath. The bit drives the
datapath reset directly and stays set until software clears it. If the write
that clears it is performed at edge ``E``, the datapath is out of reset from
just after ``E``, and an ADC beat valid at edge ``E + 1`` is taken.

.. list-table::
   :header-rows: 1

   * - Reset by the soft reset
     - Not reset by the soft reset
   * - Every datapath unit (fe, cdc, tr, mimo, foe, cpr, fsync, llr) and its
       counters and status
     - The register file, including shadow and frozen sets and the sticky
       interrupt status
   * - The acquisition sequencer, which restarts from its first step after
       release
     - The AXI4-Lite slave, so accesses continue during a soft reset
   * - chd_mon's statistics and capture sequencing (a capture that is still
       filling is abandoned, and a burst being drained completes with strobes
       low)
     - The AXI4 master's channel logic, and chd_mon's histogram access path and
       histogram contents
   * - A tagged commit in flight (``commit_busy`` clears)
     - A commit request that waits (it is issued after release)

While the soft reset is set, ADC beats are ignored and ``fec_valid`` is low.
In the first cycle after release every unit runs with the frozen set, so what
you read back agrees with what the datapath does.

Register map
------------

Addresses are 16-bit byte addresses of 32-bit registers. Reserved bits read
as 0 and ignore writes. Each field has one of these access types:

.. list-table::
   :header-rows: 1

   * - Type
     - Meaning
   * - RW-S
     - Read and write, shadowed. A write changes the shadow set, which a read
       returns. The datapath sees the value only after a commit.
   * - RW
     - Read and write, live. The value acts from the cycle after the write.
   * - RO
     - Read only, live status. A write gives ``SLVERR``.
   * - W1C
     - Sticky status, cleared by writing 1. Writing 0 has no effect.
   * - WO
     - Command. Writing 1 starts the action once. Reads return 0.

Accesses give ``SLVERR`` with no side effect in these cases:

* an address that is not in the tables below or the histogram window
  (reads return 0),
* a write to a register whose fields are all RO,
* a write to ``CD_FIXED`` whose resulting value lies outside -2,600 to
  +2,600 ps/nm,
* a write of a value that the table marks as refused (``relock_step`` outside
  1 to 5, ``INTEGRATE_BEATS`` or ``COMMIT_HOLD`` of 0, ``capture_tap`` above 4, ``capture_beats``
  outside 1 to 64, ``hist_source`` above 1).

The value that is checked is the register's old value with the strobed bytes
replaced. A refused write leaves every field of the register unchanged.

Counters saturate at their maximum. All values wider than one bit are
unsigned unless the table says signed.

Block control and acquisition, 0x0000
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0000
     - ID
     - 31:0
     - id
     - RO
     - 0x43484453
     - Block identifier
   * - 0x0004
     - VERSION
     - 31:24
     - major
     - RO
     - 1
     - Register map major version
   * - 0x0004
     - VERSION
     - 23:16
     - minor
     - RO
     - 0
     - Register map minor version
   * - 0x0004
     - VERSION
     - 15:0
     - symbols_per_beat
     - RO
     - P
     - Symbols per beat of this build
   * - 0x0008
     - CONTROL
     - 0
     - soft_reset
     - RW
     - 0
     - Datapath soft reset while 1
   * - 0x000C
     - MODE
     - 0
     - mode
     - RW-S
     - 0
     - Modulation, 0 QPSK, 1 16QAM (chd_mimo, chd_foe, chd_cpr, chd_fsync, chd_llr)
   * - 0x000C
     - MODE
     - 1
     - diff_decode
     - RW-S
     - 0
     - Differential decoding in QPSK mode (chd_fsync, chd_llr)
   * - 0x0010
     - COMMAND
     - 0
     - commit
     - WO
     - 0
     - Request a commit of the shadow set
   * - 0x0010
     - COMMAND
     - 1
     - restart
     - WO
     - 0
     - Restart acquisition from its first step
   * - 0x0010
     - COMMAND
     - 2
     - counter_clear
     - WO
     - 0
     - Clear the counters of every unit
   * - 0x0014
     - CD_FIXED
     - 15:0
     - cd_ps_nm
     - RW
     - 0
     - Dispersion used while ``cd_fixed`` is set, signed ps/nm, -2,600 to +2,600
   * - 0x0018
     - SEQ_CONTROL
     - 0
     - enable
     - RW
     - 1
     - Run the acquisition sequencer
   * - 0x0018
     - SEQ_CONTROL
     - 1
     - cd_fixed
     - RW
     - 0
     - Skip the CD scan and use ``CD_FIXED``
   * - 0x0018
     - SEQ_CONTROL
     - 6:4
     - relock_step
     - RW
     - 3
     - Step entered on loss of lock, 1 to 5 (refused otherwise)
   * - 0x0018
     - SEQ_CONTROL
     - 8
     - rde_enable
     - RW
     - 1
     - Switch the equalizer of a 16QAM link from CMA to RDE after the CMA step, while
       chd_llr's noise estimate is valid
   * - 0x001C
     - STATUS
     - 0
     - commit_busy
     - RO
     - 0
     - A commit is in flight and the frozen set is held
   * - 0x001C
     - STATUS
     - 1
     - commit_waiting
     - RO
     - 0
     - A commit request has been performed and not yet issued
   * - 0x001C
     - STATUS
     - 2
     - frame_locked
     - RO
     - 0
     - The sequencer is in its track step
   * - 0x001C
     - STATUS
     - 3
     - signal_lost
     - RO
     - 0
     - The sequencer waits for signal after a loss of signal
   * - 0x001C
     - STATUS
     - 6:4
     - step
     - RO
     - 0
     - Current step (0 idle, 7 centring, 1 CD scan, 2 clock, 3 CMA, 4 FOE, 5 frame, 6 track)
   * - 0x001C
     - STATUS
     - 7
     - centre_timeout
     - RO
     - 0
     - The latest centring step ended at its timeout
   * - 0x0020
     - IRQ_STATUS
     - 8:0
     - status
     - W1C
     - 0
     - Sticky interrupt sources (see Interrupt)
   * - 0x0024
     - IRQ_ENABLE
     - 8:0
     - enable
     - RW
     - 0
     - Interrupt enables, one per source
   * - 0x0028
     - COMMIT_HOLD
     - 7:0
     - superframes
     - RW
     - 6
     - Superframes that a tagged commit holds the frozen set (see Shadow commit), 0 refused
   * - 0x002C
     - SEQ_OUTPUTS
     - 13:0
     - controls
     - RO
     - 0x70A
     - Live controls driven by the sequencer (see below)
   * - 0x0030
     - SEQ_CD
     - 15:0
     - cd_ps_nm
     - RO
     - 0
     - Dispersion setting sent to chd_cdc, signed ps/nm
   * - 0x0040
     - TIMEOUT_CD_SCAN
     - 31:0
     - beats
     - RW
     - 32768
     - CD scan step timeout in beats, 0 for none
   * - 0x0044
     - TIMEOUT_CLOCK
     - 31:0
     - beats
     - RW
     - 8192
     - Clock step timeout in beats, 0 for none
   * - 0x0048
     - TIMEOUT_CMA
     - 31:0
     - beats
     - RW
     - 4096
     - CMA step timeout in beats, 0 for none
   * - 0x004C
     - TIMEOUT_FOE
     - 31:0
     - beats
     - RW
     - 4096
     - FOE step timeout in beats, 0 for none
   * - 0x0050
     - TIMEOUT_FRAME
     - 31:0
     - beats
     - RW
     - 8192
     - Frame step timeout in beats, 0 for none
   * - 0x0054
     - SETTLE_BEATS
     - 15:0
     - beats
     - RW
     - 32
     - Hold phase of each step and settle time of each CD scan point
   * - 0x0058
     - INTEGRATE_BEATS
     - 15:0
     - beats
     - RW
     - 64
     - Metric beats integrated per CD scan point, 0 refused
   * - 0x005C
     - CMA_THRESHOLD
     - 15:0
     - error_power
     - RW
     - 4096
     - CMA step ends when the error power of each chd_mimo output has been below this on 256
       consecutive beats in QPSK mode
   * - 0x005C
     - CMA_THRESHOLD
     - 31:16
     - error_power_16qam
     - RW
     - 5200
     - The same threshold in 16QAM mode
   * - 0x0060
     - LOS_THRESHOLD
     - 23:0
     - power
     - RW
     - 256
     - Input power below this counts towards loss of signal
   * - 0x0064
     - LOS_BEATS
     - 15:0
     - beats
     - RW
     - 16
     - Consecutive beats for loss and for return of signal
   * - 0x0068
     - LOL_WINDOW
     - 15:0
     - pilots
     - RW
     - 1024
     - Pilots per pilot error rate window
   * - 0x006C
     - LOL_ERRORS
     - 15:0
     - errors
     - RW
     - 128
     - Loss of lock when a window holds more pilot errors than this
   * - 0x0070
     - CLOCK_HOLD
     - 15:0
     - beats
     - RW
     - 1088
     - Beats for which the clock step holds the timing loop before the rate preload
   * - 0x0074
     - TIMEOUT_CENTRE
     - 31:0
     - beats
     - RW
     - 4096
     - Centring step timeout in beats, 0 for none
   * - 0x0080
     - STEP_BEATS_CD_SCAN
     - 31:0
     - beats
     - RO
     - 0
     - Beats spent in the latest CD scan step, counted while it runs, cleared when it is entered
       and held after it ends, ``TIMEOUT_CD_SCAN`` plus up to 2 if it ended at its timeout
   * - 0x0084
     - STEP_BEATS_CLOCK
     - 31:0
     - beats
     - RO
     - 0
     - Beats spent in the latest clock step, counted while it runs, cleared when it is entered
       and held after it ends, ``TIMEOUT_CLOCK`` plus up to 2 if it ended at its timeout
   * - 0x0088
     - STEP_BEATS_CMA
     - 31:0
     - beats
     - RO
     - 0
     - Beats spent in the latest CMA step, counted while it runs, cleared when it is entered
       and held after it ends, ``TIMEOUT_CMA`` plus up to 2 if it ended at its timeout
   * - 0x008C
     - STEP_BEATS_FOE
     - 31:0
     - beats
     - RO
     - 0
     - Beats spent in the latest FOE step, counted while it runs, cleared when it is entered
       and held after it ends, ``TIMEOUT_FOE`` plus up to 2 if it ended at its timeout
   * - 0x0090
     - STEP_BEATS_FRAME
     - 31:0
     - beats
     - RO
     - 0
     - Beats spent in the latest frame step, counted while it runs, cleared when it is entered
       and held after it ends, ``TIMEOUT_FRAME`` plus up to 2 if it ended at its timeout
   * - 0x0094
     - STEP_BEATS_TRACK
     - 31:0
     - beats
     - RO
     - 0
     - Beats spent in the latest track step, counted while it runs, cleared when it is entered
       and held after it ends
   * - 0x0098
     - ACQ_BEATS
     - 31:0
     - beats
     - RO
     - 0
     - Beats from the start of the latest acquisition to the track step
   * - 0x009C
     - STEP_BEATS_CENTRE
     - 31:0
     - beats
     - RO
     - 0
     - Beats spent in the latest centring step, counted while it runs, cleared when it is entered
       and held after it ends, ``TIMEOUT_CENTRE`` plus up to 2 if it ended at its timeout

``CD_FIXED`` is live although it sets the dispersion, because the dispersion
is a live control of chd_cdc that the sequencer also steps. chd_cdc keeps
using its old coefficients until the new ones are complete and swaps them
between blocks.

A beat, for the sequencer's counts and timeouts, is a cycle in which
``power_valid`` of chd_fe's status is high, which happens once per ADC beat
taken.

``SEQ_OUTPUTS`` shows the live controls in this order, from bit 0:
``tr.loop_enable``, ``tr.loop_reset``, ``tr.rate_preload``,
``mimo.tap_reset``, ``mimo.update_enable``, ``mimo.rde_enable``,
``foe.coarse_load``, ``foe.fine_enable``, ``foe.loop_reset``,
``cpr.loop_reset``, ``fsync.search_restart``, ``llr.frame_locked``,
``cdc.centre_search`` and ``cdc.centre_track``. Its reset value is that of the
idle step. ``COMMAND.counter_clear`` drives the
``counter_clear`` control of chd_fe, chd_tr, chd_mimo, chd_fsync, chd_llr and
chd_mon high for one cycle.

Front end (chd_fe), 0x0100
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0100
     - FE_CONTROL
     - 0
     - dc_enable
     - RW-S
     - 1
     - DC removal on
   * - 0x0100
     - FE_CONTROL
     - 7:4
     - dc_leak_shift
     - RW-S
     - 10
     - DC average leak as a right shift
   * - 0x0100
     - FE_CONTROL
     - 8
     - gsop_enable
     - RW-S
     - 1
     - Gram-Schmidt orthogonalization on
   * - 0x0104
     - FE_GAIN_XI
     - 9:0
     - gain
     - RW-S
     - 256
     - Lane XI gain, 256 is unity
   * - 0x0108
     - FE_GAIN_XQ
     - 9:0
     - gain
     - RW-S
     - 256
     - Lane XQ gain, 256 is unity
   * - 0x010C
     - FE_GAIN_YI
     - 9:0
     - gain
     - RW-S
     - 256
     - Lane YI gain, 256 is unity
   * - 0x0110
     - FE_GAIN_YQ
     - 9:0
     - gain
     - RW-S
     - 256
     - Lane YQ gain, 256 is unity
   * - 0x0120
     - FE_SKEW_TAP
     - 9:0
     - tap
     - RW-S
     - see below
     - Skew filter taps, 32 registers (see below), signed
   * - 0x01A0
     - FE_CLIP_COUNT_XI
     - 15:0
     - count
     - RO
     - 0
     - Lane XI samples at a rail
   * - 0x01A4
     - FE_CLIP_COUNT_XQ
     - 15:0
     - count
     - RO
     - 0
     - Lane XQ samples at a rail
   * - 0x01A8
     - FE_CLIP_COUNT_YI
     - 15:0
     - count
     - RO
     - 0
     - Lane YI samples at a rail
   * - 0x01AC
     - FE_CLIP_COUNT_YQ
     - 15:0
     - count
     - RO
     - 0
     - Lane YQ samples at a rail
   * - 0x01B0
     - FE_POWER
     - 23:0
     - power
     - RO
     - 0
     - Input power of the latest beat
   * - 0x01B0
     - FE_POWER
     - 31
     - power_valid
     - RO
     - 0
     - ``power_valid`` in the cycle the read is performed

The skew filter of lane ``l`` (0 XI, 1 XQ, 2 YI, 3 YQ) has its tap ``t``
(0 to 7) at ``0x0120 + 32 l + 4 t``. Tap 3 of each lane resets to 256 and
the other taps to 0, which passes the lane through with a delay of three
samples.

Dispersion compensation (chd_cdc), 0x0200
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0200
     - CDC_CONTROL
     - 0
     - centre_enable
     - RW-S
     - 1
     - Band centring on: the centring step searches the band centre, and chd_foe's frequency
       takes over after its step (Dispersion compensation, section Band centring)
   * - 0x0200
     - CDC_CONTROL
     - 6:4
     - centre_blocks_log2
     - RW-S
     - 5
     - Blocks integrated per decision of the centre search's fast walk, as a power of
       two. The settling walk integrates 16 times as many, at most 1,024
   * - 0x0204
     - CDC_SAMPLE_RATE
     - 17:0
     - sample_rate_mhz
     - RW-S
     - 128000
     - ADC sample rate in MHz
   * - 0x0208
     - CDC_WAVELENGTH
     - 15:0
     - wavelength_pm
     - RW-S
     - 50000
     - Carrier wavelength less 1,500 nm, in pm (50,000 is 1,550.0 nm)
   * - 0x020C
     - CDC_STATUS
     - 15:0
     - cd_active
     - RO
     - 0
     - Dispersion of the coefficients in use, signed ps/nm
   * - 0x020C
     - CDC_STATUS
     - 16
     - coef_busy
     - RO
     - 0
     - Coefficients are being regenerated
   * - 0x020C
     - CDC_STATUS
     - 23:20
     - fft_saturated
     - RO
     - 0
     - Sticky saturation flag of each FFT instance
   * - 0x0210
     - CDC_CENTRE
     - 7:0
     - centre
     - RO
     - 0
     - Centre of the matched-filter magnitude in bins, signed
   * - 0x0210
     - CDC_CENTRE
     - 8
     - done
     - RO
     - 0
     - The latest centre search has stopped

Timing recovery (chd_tr), 0x0300
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0300
     - TR_LOOP
     - 3:0
     - kp_shift
     - RW-S
     - 6
     - Proportional gain as a right shift
   * - 0x0300
     - TR_LOOP
     - 7:4
     - ki_shift
     - RW-S
     - 12
     - Integral gain as a right shift
   * - 0x0300
     - TR_LOOP
     - 11:8
     - metric_shift
     - RW-S
     - 4
     - Averaging of the clock-tone magnitude as a right shift
   * - 0x0304
     - TR_METRIC
     - 23:0
     - metric
     - RO
     - 0
     - Averaged clock-tone magnitude, the CD scan metric
   * - 0x0304
     - TR_METRIC
     - 31
     - metric_valid
     - RO
     - 0
     - ``metric_valid`` in the cycle the read is performed
   * - 0x0308
     - TR_STATUS
     - 0
     - locked
     - RO
     - 0
     - Timing loop locked
   * - 0x0308
     - TR_STATUS
     - 1
     - overflow
     - RO
     - 0
     - Gearbox overflow flag of chd_tr
   * - 0x030C
     - TR_TAU
     - 11:0
     - tau
     - RO
     - 0
     - Fractional delay, signed
   * - 0x0310
     - TR_RATE
     - 23:0
     - rate
     - RO
     - 0
     - Loop integrator (clock rate offset), signed
   * - 0x0314
     - TR_OVERFLOW_COUNT
     - 15:0
     - count
     - RO
     - 0
     - Beats dropped by the gearbox
   * - 0x0318
     - TR_SLIP_COUNT
     - 15:0
     - count
     - RO
     - 0
     - Whole-sample slips

Equalizer (chd_mimo), 0x0400
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0400
     - MIMO_CONTROL
     - 3:0
     - mu_cma_shift
     - RW-S
     - 8
     - CMA step size as a right shift in the CMA step, and in QPSK mode after it, 6 or less unstable
   * - 0x0400
     - MIMO_CONTROL
     - 7:4
     - mu_rde_shift
     - RW-S
     - 10
     - RDE step size as a right shift
   * - 0x0400
     - MIMO_CONTROL
     - 12:8
     - singularity_window_log2
     - RW-S
     - 8
     - Singularity correlation window, log2 of symbols
   * - 0x0400
     - MIMO_CONTROL
     - 16
     - reseed_enable
     - RW-S
     - 1
     - Re-seed the Y taps on a singularity
   * - 0x0400
     - MIMO_CONTROL
     - 17
     - recentre_enable
     - RW-S
     - 1
     - Move each output's taps to their energy centroid by whole symbols when track rises in
       16QAM mode
   * - 0x0400
     - MIMO_CONTROL
     - 23:20
     - mu_qam_shift
     - RW-S
     - 10
     - CMA step size as a right shift in 16QAM mode after the CMA step
   * - 0x0404
     - MIMO_SINGULARITY
     - 7:0
     - threshold
     - RW-S
     - 192
     - Threshold on the squared normalized cross-correlation of the two outputs, and of the
       equalizer's two rows at zero frequency, 256 is 1.0
   * - 0x0408
     - MIMO_TAP_SELECT
     - 1:0
     - tap_filter
     - RW
     - 0
     - Filter shown in ``MIMO_TAP`` (0 xx, 1 xy, 2 yx, 3 yy)
   * - 0x0408
     - MIMO_TAP_SELECT
     - 11:8
     - tap_index
     - RW
     - 0
     - Tap shown in ``MIMO_TAP``, 0 to 14
   * - 0x040C
     - MIMO_TAP
     - 11:0
     - re
     - RO
     - 0
     - Selected tap, real part, signed
   * - 0x040C
     - MIMO_TAP
     - 27:16
     - im
     - RO
     - 0
     - Selected tap, imaginary part, signed
   * - 0x0410
     - MIMO_ERROR_POWER
     - 15:0
     - error_power_x
     - RO
     - 0
     - Averaged CMA or RDE error power of output X
   * - 0x0410
     - MIMO_ERROR_POWER
     - 31:16
     - error_power_y
     - RO
     - 0
     - Averaged CMA or RDE error power of output Y
   * - 0x0414
     - MIMO_SINGULARITY_COUNT
     - 15:0
     - count
     - RO
     - 0
     - Re-seed loads of the Y taps after a singularity, saturating (nothing is counted while
       ``reseed_enable`` is 0)
   * - 0x0418
     - MIMO_RDE
     - 0
     - rde_x
     - RO
     - 0
     - Output X took the RDE error for its latest beat
   * - 0x0418
     - MIMO_RDE
     - 1
     - rde_y
     - RO
     - 0
     - Output Y took the RDE error for its latest beat
   * - 0x0418
     - MIMO_RDE
     - 2
     - ring_valid
     - RO
     - 0
     - The ring powers hold a valid noise estimate
   * - 0x0418
     - MIMO_RDE
     - 24:8
     - ring_offset
     - RO
     - 0
     - Noise power added to every ring power and threshold, in the equalizer's output scale
   * - 0x041C
     - MIMO_RECENTRE
     - 3:0
     - shift_x
     - RO
     - 0
     - Shift of output X at the latest re-centre, in symbols, signed
   * - 0x041C
     - MIMO_RECENTRE
     - 7:4
     - shift_y
     - RO
     - 0
     - Shift of output Y at the latest re-centre, in symbols, signed
   * - 0x041C
     - MIMO_RECENTRE
     - 23:8
     - recentre_count
     - RO
     - 0
     - Re-centres, saturating

In 16QAM mode each output takes RDE once the sequencer has left the CMA step
with ``SEQ_CONTROL.rde_enable`` set and while ``ring_valid`` is set, and CMA
otherwise. The RDE ring powers are 131,072, 655,360 and 1,179,648 and the
ring thresholds 393,216 and 917,504, each plus ``ring_offset``. ``rde_x`` and
``rde_y`` show the choice for the latest beat, so they read 1 while RDE is
running. ``ring_valid`` and ``ring_offset`` follow ``LLR_NOISE.ring_valid``
and chd_llr's offset one cycle later. All four fields read 0 after reset and
soft reset.

``MIMO_RECENTRE`` shows the latest re-centre of the equalizer taps
(Adaptive equalizer, section Re-centre). In 16QAM mode a re-centre is made
each time the sequencer leaves the CMA step while ``recentre_enable`` is
set. ``shift_x`` and ``shift_y`` read from −3 to 3 and are 0 after reset
and soft reset. ``recentre_count`` is cleared by ``COMMAND.counter_clear``,
reset and soft reset.

Frequency offset (chd_foe), 0x0500
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0500
     - FOE_CONTROL
     - 3:0
     - kp_shift
     - RW-S
     - 4
     - Fine loop proportional gain as a right shift
   * - 0x0500
     - FOE_CONTROL
     - 7:4
     - ki_shift
     - RW-S
     - 7
     - Fine loop integral gain as a right shift
   * - 0x0500
     - FOE_CONTROL
     - 11:8
     - coarse_beats_log2
     - RW-S
     - 8
     - Shortest coarse window, log2 of beats. The window doubles until its estimate passes
       the noise test (Carrier recovery, section Coarse estimator)
   * - 0x0504
     - FOE_NCO_FREQ
     - 23:0
     - nco_freq
     - RO
     - 0
     - NCO frequency, the phase advance per symbol with an LSB of 2π/2^24, signed
   * - 0x0508
     - FOE_STATUS
     - 0
     - coarse_done
     - RO
     - 0
     - Coarse estimate loaded into the NCO

Carrier phase (chd_cpr), 0x0600
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0600
     - CPR_PHASE_SLOPE
     - 15:0
     - phase_slope
     - RO
     - 0
     - Unwrapped phase slope over the latest beat, signed

chd_cpr's only configuration field is its mode, taken from ``MODE``.

Frame synchronizer (chd_fsync), 0x0700
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0700
     - FSYNC_CONTROL
     - 5:0
     - detect_threshold
     - RW-S
     - 48
     - Training-word detection threshold, agreeing entries of 63
   * - 0x0700
     - FSYNC_CONTROL
     - 11:8
     - missing_limit
     - RW-S
     - 3
     - Superframes with the training word missing before lock is lost
   * - 0x0704
     - FSYNC_STATUS
     - 0
     - locked
     - RO
     - 0
     - Frame lock
   * - 0x0704
     - FSYNC_STATUS
     - 1
     - word_found
     - RO
     - 0
     - Training word found
   * - 0x0704
     - FSYNC_STATUS
     - 2
     - swapped
     - RO
     - 0
     - Polarizations swapped
   * - 0x0704
     - FSYNC_STATUS
     - 5:4
     - quadrant_x
     - RO
     - 0
     - Quadrant offset of the latest decided slot of output X, shown a few cycles
       before the slip count moves and before the symbols of the slot leave chd_fsync
   * - 0x0704
     - FSYNC_STATUS
     - 7:6
     - quadrant_y
     - RO
     - 0
     - Quadrant offset of the latest decided slot of output Y, shown a few cycles
       before the slip count moves and before the symbols of the slot leave chd_fsync
   * - 0x0704
     - FSYNC_STATUS
     - 8
     - singularity
     - RO
     - 0
     - Both outputs carry one training word
   * - 0x0704
     - FSYNC_STATUS
     - 9
     - sf_tag_valid
     - RO
     - 0
     - The superframe tags below are valid
   * - 0x0708
     - FSYNC_SLIP_COUNT
     - 15:0
     - count
     - RO
     - 0
     - Cycle slips
   * - 0x070C
     - FSYNC_PILOT_ERROR_COUNT
     - 15:0
     - count
     - RO
     - 0
     - Pilots received in error
   * - 0x0710
     - FSYNC_PILOT_COUNT
     - 15:0
     - count
     - RO
     - 0
     - Pilots received
   * - 0x0714
     - FSYNC_SF_TAG
     - 15:0
     - sf_in_beat
     - RO
     - 0
     - Input beat number of the coming superframe
   * - 0x0714
     - FSYNC_SF_TAG
     - 31:16
     - sf_out_beat
     - RO
     - 0
     - Output beat number of the coming superframe

Until the first slot of an output is decided, its ``quadrant_x`` or
``quadrant_y`` field shows the rotation found at the peak of its training
word, and from then on the offset of the latest decided slot (Frame
synchronizer, sections Rotation at the peak and Status). The tag fields are
described in Shadow commit.

Demapper (chd_llr), 0x0800
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0800
     - LLR_NOISE
     - 15:0
     - noise_variance
     - RO
     - 0
     - Noise variance estimated from the pilots
   * - 0x0800
     - LLR_NOISE
     - 16
     - noise_valid
     - RO
     - 0
     - The estimate is valid
   * - 0x0800
     - LLR_NOISE
     - 17
     - ring_valid
     - RO
     - 0
     - The estimate handed to the equalizer's RDE rings is valid

``ring_valid`` is set by the estimate of a 16QAM superframe spent wholly in
frame lock, with no loss-of-signal beat, gearbox overflow, soft reset or mode
change from its first beat until its estimate is taken, and with at most 31
pilot errors among its 382 known symbols. It is cleared by any of those
events and by every entry into acquisition. While it is set, the equalizer's
ring thresholds are raised by ``N`` and its ring powers by ``3N``, with
``N = (ν_r × 1,179,640 + 2^15) >> 16`` and
``ν_r = min(3641, max(36, noise_variance))`` of that estimate, which equals
``18 ν_r``. The full rule is in Demapper, section Ring offset for the
equalizer.

chd_llr's configuration fields (mode and differential decoding) are taken from
``MODE``.

Monitor and capture (chd_mon), 0x0900
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0900
     - MON_CAPTURE
     - 2:0
     - capture_tap
     - RW
     - 0
     - Capture tap (see AXI4 capture master), above 4 refused
   * - 0x0900
     - MON_CAPTURE
     - 14:8
     - capture_beats
     - RW
     - 64
     - Beats per capture, 1 to 64 (refused otherwise)
   * - 0x0904
     - MON_CAPTURE_ADDRESS
     - 31:0
     - address
     - RW
     - 0
     - Capture start address in system memory
   * - 0x0908
     - MON_HIST_CONTROL
     - 0
     - hist_enable
     - RW
     - 0
     - Histogram updates on
   * - 0x0908
     - MON_HIST_CONTROL
     - 1
     - hist_freeze
     - RW
     - 0
     - Histogram updates held
   * - 0x0908
     - MON_HIST_CONTROL
     - 5:4
     - hist_source
     - RW
     - 0
     - Histogram input, 0 chd_cpr output, 1 chd_mimo output, above 1 refused
   * - 0x090C
     - MON_COMMAND
     - 0
     - capture_start
     - WO
     - 0
     - Start a capture
   * - 0x0910
     - MON_STATUS
     - 0
     - capture_busy
     - RO
     - 0
     - A capture or its drain is in progress
   * - 0x0910
     - MON_STATUS
     - 1
     - capture_done
     - RO
     - 0
     - The latest capture completed, held until the next ``capture_start``
   * - 0x0910
     - MON_STATUS
     - 2
     - capture_error
     - RO
     - 0
     - A write error ended the latest capture, held until the next ``capture_start``
   * - 0x0914
     - MON_SNR
     - 15:0
     - snr_db_q8
     - RO
     - 0
     - SNR from the pilots, dB with 8 fraction bits
   * - 0x0918
     - MON_PILOT_BIT_ERRORS
     - 15:0
     - count
     - RO
     - 0
     - Pilot symbols received in error, the same count as ``FSYNC_PILOT_ERROR_COUNT``
   * - 0x091C
     - MON_INPUT_SNR
     - 15:0
     - snr_db_q8
     - RO
     - 0
     - Es/N0 at the ADC from the noise outside the signal band, dB with 8 fraction bits

The chd_mon registers are live because capture and histograms only read the
datapath. A capture takes the capture registers when it starts, so a write
while ``capture_busy`` is set applies to the next capture. A
``capture_start`` while ``capture_busy`` is set is ignored. Capture into the
buffer always ends before its drain to memory begins, so the two never meet.
``capture_done`` and ``capture_error`` stay set from the end of a capture
until the next ``capture_start``, and ``IRQ_STATUS`` bits 6 and 7 take their
rising edges.

Histogram window, 0x1000 to 0x2FFF
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The histograms hold 1,024 bins per polarization, each a saturating 16-bit
count. Bin ``k`` of polarization X is at ``0x1000 + 4 k`` and of
polarization Y at ``0x2000 + 4 k``. Bin ``k = 32 i + q`` counts symbols in
in-phase cell ``i`` and quadrature cell ``q``, where cell 0 is the most
negative. A read returns the count in bits 15:0 and zero above. A write of
any value with any strobe clears the bin. A write with all strobes low is
performed as a write to the other registers, with no effect.

A histogram access leaves chd_ctl as a one-cycle request to chd_mon and
completes when chd_mon answers with a one-cycle response. Only one histogram
access is outstanding at a time. An access is sent only when its response
channel is free (no response is waiting, or the waiting one is taken in that
cycle), so a response that you hold back never delays an access on the other
channel. When a read and a write can both be sent in one cycle, the read is
sent first and the write next, ahead of any later read. chd_mon answers two
or three cycles after the request, because the access takes the next update
slot of the RAM and the symbol that would have used the slot is not counted.
An access that finds the histogram port and its response slot free is
performed 5 or 6 cycles after its address handshake (the later of its two
handshakes for a write). If its response slot is still held, it is performed
4 or 5 cycles after the edge at which the held response is taken.
Software accesses are never lost, but one symbol is left out of
the histogram for each access made while updates are enabled and not frozen,
and counts read in that state move during the read. Freeze
the histogram before you read it. If no response arrives within 32 cycles of
the request, the access completes with ``SLVERR`` (and read data 0), so the
slave never waits longer. The next histogram access then waits until the
late response arrives, or for at most 32 more cycles, so a late response is
never taken as the answer to a later access. The histogram access path in
chd_mon is not reset by the datapath soft reset, so an access accepted
before or during a soft reset still completes normally.

Shadow commit
-------------

Registers of type RW-S form the shadow set. Software writes the shadow set
and then writes ``COMMAND.commit``. The commit copies the whole shadow set
into the frozen set, which drives the configuration of every unit, and sends
a commit request to the units.

* Before frame lock (``STATUS.frame_locked`` low), the request is immediate
  and every unit loads the frozen set at the next rising edge.
* In lock, the request carries the input and output beat numbers of the
  coming superframe, which chd_fsync reports while ``sf_tag_valid`` is high.
  Each unit loads the frozen set when that superframe reaches it, inside its
  training word, so every symbol of one superframe is processed with one
  set. The request is issued only while that superframe is still far enough
  ahead to reach chd_fe after the request does. Otherwise, and while
  ``sf_tag_valid`` is low, the request waits for the next tag.

If ``COMMAND.commit`` is performed at edge ``E`` and nothing is in flight,
the request is issued at the first edge ``X`` after ``E`` at which it may
be. Out of the track step that is ``E + 1``. In the track step it is the
first edge ``X`` at which both of these hold:

* ``sf_tag_valid`` is high in the two cycles before ``X``.
* The input beat number of the tag reported in the cycle before edge
  ``X − 1`` is at least 8 beats ahead of the count of ADC beats taken
  before edge ``X − 2`` since the last reset or soft reset, as a signed
  distance modulo 2\ :sup:`16`.

A tagged request carries that tag. At edge ``X`` the frozen set takes the
shadow set (including every write performed at ``X − 1`` or earlier) and
``STATUS.commit_busy`` is set, and the request is presented to the units in
the cycle after ``X``. The 8 beats cover the beats that chd_fe can take
before the request reaches it, with 4 to spare.

The frozen set never changes while ``commit_busy`` is set. An immediate
commit clears ``commit_busy`` one cycle after its request. A tagged commit
holds it until chd_fsync reports a superframe whose output beat number is at
least ``COMMIT_HOLD × 8192 / P`` beats (at most 32,767) after the committed
one. If frame lock is lost while a tagged commit is in flight, the same
frozen set is sent at once as an immediate commit and ``commit_busy`` then
clears, so no unit is left waiting for a superframe that will not come. A datapath soft reset also clears
``commit_busy``, and every unit reloads the frozen set on release.

chd_fsync reports the tag of a superframe ``A`` superframes before that
superframe reaches its alignment stage, with ``A`` = 4 at ``P = 128``, 2 at
``P = 64`` and 1 below (Frame synchronizer, section Commit tag). The
committed superframe then needs the frame synchronizer's look-ahead and the
demapper's five cycles to reach the LLR port, which is 19 to 46 beats and
less than one superframe at every ``P``. ``COMMIT_HOLD`` must therefore be at
least ``A + 1`` (2 at ``P`` = 16 and 32, 3 at ``P = 64`` and 5 at
``P = 128``), so that the frozen set stays in place until the last unit has
taken it. The reset value of 6 leaves one superframe of margin at
``P = 128``.

Beat numbers are 16 bits wide and wrap. An input beat number counts the ADC
beats taken since the last reset or soft reset, from 0 for the first, and an
output beat number counts the beats that timing recovery has passed on since
then in the same way. ``FSYNC_SF_TAG`` holds the numbers that the beat
carrying the first symbol of the X training word of the coming superframe is
expected to carry. chd_fsync forms them by adding ``A × 8192 / P`` to the
numbers of the superframe at its alignment stage, so the input beat number
can be off by the gearbox slips and idle beats in between (Frame
synchronizer, sections Alignment and Commit tag).

The same superframe passes chd_fe, the unit furthest ahead of the alignment
stage, some beats before it reaches that stage, so a new tag leads chd_fe's
count by ``A × 8192 / P`` beats less that distance. A request can therefore
be issued in a window of beats after each tag update, given in the table
below. A commit performed after the window waits for the next tag, so its
set applies one superframe later than the tag shown when it was performed.

.. list-table::
   :header-rows: 1

   * - ``P``
     - ``A``
     - ``A × 8192 / P``
     - chd_fe ahead of the alignment stage, full rate / 87 % duty
     - Window, full rate / 87 % duty
   * - 16
     - 1
     - 512
     - 129 / 114
     - 375 / 390
   * - 32
     - 1
     - 256
     - 138 / 121
     - 110 / 127
   * - 64
     - 2
     - 256
     - 141 / 123
     - 107 / 125
   * - 128
     - 4
     - 256
     - 150 / 131
     - 98 / 117

Distances and windows are in beats. The distance is ``A × 8192 / P`` less
the smallest lead of a new tag over chd_fe's count that the tag checker of
``dv/bind/chd_commit_chk.sv`` measured in lock, and the window is that lead
less 8. The checker asserts in every top-level test that each new tag leads
by more than 8 beats and reports its smallest lead. The figures come from
runs by hand of the top-level harness on one DP-QPSK link at 14 dB
(100 ps/nm, 1 GHz offset), each locked for more than 4,000 beats. At
``P = 16`` ``make test TESTS="top_commit_locked top_qpsk_duty87"`` reports the
same smallest leads, 383 and 398 beats. The windows are those of that link,
and the lead on another link can differ. The two conditions above decide
whether a request is issued, and a test should take its expectation from
them, with the table as a guide.

A commit is never made on its own. Settings that span several registers are
applied together only when you commit them together.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Read and write in one cycle, different addresses
     - Independent. Neither delays the other, apart from both needing the
       histogram.
   * - Read and write of the same register performed at the same edge
     - The read returns the value before the write.
   * - Read and write both waiting for the histogram window
     - The read is sent to chd_mon first, then the write (clear), ahead of any
       later read. An access whose response is still held (``RREADY`` or
       ``BREADY`` low) is not sent, and an access of the other channel goes
       ahead of it.
   * - Write to an RW-S register while ``commit_busy`` is set
     - The shadow set changes and the frozen set does not. The write is
       applied by the next commit.
   * - ``COMMAND.commit`` in lock, after the window that follows a tag
       update (see Shadow commit)
     - The request waits (``commit_waiting``) for the next tag and is issued
       with it, so the set applies one superframe later.
   * - ``COMMAND.commit`` while ``commit_busy`` is set
     - The request waits (``commit_waiting``) and is issued when
       ``commit_busy`` clears, taking the shadow set as it is then. Further
       requests while one waits merge with it.
   * - ``COMMAND.commit`` performed at edges ``E`` and ``E + 1``
     - A request performed at the edge at which a waiting one is issued
       merges with it.
   * - W1C of an ``IRQ_STATUS`` bit and a new event of that source at the
       same edge
     - The bit stays set.
   * - ``CD_FIXED`` written while the sequencer uses it
     - The new value is sent to chd_cdc from the next cycle.
   * - Software histogram access and a histogram update
     - The access takes the next update slot, and the symbol for that slot
       is not counted.
   * - Histogram read or clear and a datapath soft reset
     - The access completes normally.
   * - ``capture_start`` while a capture or drain runs
     - Ignored.
   * - Capture into the buffer and its drain to memory
     - Never at the same time, because the drain starts after the capture.
   * - Soft reset set while a capture drains
     - The burst in progress completes with strobes low, then the capture stops.
   * - Two writes or two reads in a row
     - Performed in order, one per cycle at most.

Interrupt
---------

``irq`` is high exactly when a bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``. A status bit is set by its event even while its enable is
clear, and stays set until software writes 1 to it. The event sets the bit
at most two cycles after the status change reaches chd_ctl.

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
     - Event
   * - 0
     - fft_saturation
     - A bit of chd_cdc's ``fft_saturated`` rises
   * - 1
     - gearbox_overflow
     - chd_tr's ``overflow`` rises or its overflow count increases
   * - 2
     - loss_of_signal
     - The sequencer detects loss of signal
   * - 3
     - loss_of_lock
     - The sequencer detects loss of lock in its track step
   * - 4
     - singularity
     - chd_mimo re-seeds its Y taps (``MIMO_SINGULARITY_COUNT`` increases) or chd_fsync's
       ``singularity`` rises
   * - 5
     - cycle_slip
     - chd_fsync's slip count increases
   * - 6
     - capture_done
     - chd_mon's ``capture_done`` rises
   * - 7
     - capture_error
     - chd_mon's ``capture_error`` rises
   * - 8
     - acq_timeout
     - An acquisition step times out, or the frequency guard rejects the coarse estimate

chd_mimo counts a singularity only when it re-seeds, so while
``MIMO_CONTROL.reseed_enable`` is 0 its singularities raise no interrupt.

Acquisition
-----------

The sequencer, its steps, exit conditions and re-entry rules are given in
Control unit, sections Acquisition sequencer, CMA convergence, Frequency
guard and Re-entry. What you control from here is ``SEQ_CONTROL``, the
timeouts, thresholds and counts in the 0x0000 block, ``CD_FIXED``,
``COMMAND.restart`` and the centring fields of ``CDC_CONTROL``. A step
timeout sets ``acq_timeout`` and restarts the whole sequence from its first
step (centring while ``centre_enable`` is set, otherwise the CD scan, or the
clock step when ``cd_fixed`` is set), with every tap and loop reset. A
timeout of the centring step instead keeps the centre reached, sets
``STATUS.centre_timeout`` and goes on to the next step.

The frequency guard acts as a step timeout. It keeps ``FOE_NCO_FREQ`` of the
cycle in which the FOE step sees ``coarse_done`` as the coarse estimate and
rejects it when ``FOE_NCO_FREQ`` less that estimate, as a 25-bit signed
value, lies outside -131,072 to +131,071 (1/128 turn per symbol) in any later
cycle. The guard watches the rest of that FOE step and the frame step
entered from it. It is not armed in the track step, nor in a frame step
entered from the track step (after a gearbox overflow, or on loss of lock
with ``relock_step`` 5), so the frequency can follow the laser there.

Recovery after ADC saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A burst that drives the ADC lanes to their rails corrupts the symbols it
covers, and the chain may lose lock over it. Number the superframes so that
superframe ``n`` holds the last symbol of the burst. From the superframe in
which the burst starts up to superframe ``n + 9``, superframes may leave the
LLR port corrupted or not at all, and their slips need not be counted. Nine
superframes are two pilot error windows at the reset ``LOL_WINDOW`` (2 ×
1,024 pilots at 254 pilots per superframe, rounded up), the time by which a
chain that does not ride through the burst must drop lock.

Every other superframe that leaves the port must be clean, which on a QPSK
link at 20 dB means at most 16 bit errors. The first clean superframe after
the burst must leave by superframe ``n + 10 + A``, where ``A`` is the time
the receiver took to acquire the same link from reset, in superframes
rounded up. From the later of that superframe and superframe ``n + 10``,
every superframe must leave the port clean and in order, whether the lock
held through the burst or was regained. ``top_adc_saturation``
(``make test``) checks this bound at ``P = 16``.
