Delay lines in RAM
==================

A pure delay line of more than 4,096 bits is built as a RAM. It writes one
entry and reads one entry in the same valid beat, so it needs a RAM with a
read port and a write port. ``chd_delay_line`` provides the line and
``chd_ram_2p`` the RAM. Alternating single-port banks are not used, because
with an even delay the read and the write fall in the same bank in the same
beat.

Two-port RAM
------------

``chd_ram_2p`` tiles one of the platform's register-file macros across the
width and picks the macro by depth. Each macro has one read port and one
write port on the same clock, and its read data is registered at the edge of
the read and held while the read enable is low.

.. list-table::
   :header-rows: 1

   * - Depth
     - Macro
     - Words × bits
   * - up to 32
     - ``fakeregfile_32x46``
     - 32 × 46
   * - 33 to 64
     - ``fakeregfile_64x64``
     - 64 × 64
   * - 65 to 128
     - ``fakeregfile_128x64``
     - 128 × 64

A RAM of 4,096 bits or less is an array of flops with the same one-cycle
read. Deeper shapes are refused at elaboration. The simulation models of the
macros are in ``dv/macros``, and their LEF and Liberty files are added to the
layout in ``syn/config.mk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``write_enable``, ``write_address``, ``write_data``
     - write at the clock edge
   * - ``read_enable``, ``read_address``
     - read at the clock edge
   * - ``read_data``
     - data of the last read, from the edge after it

A read and a write of the same address in the same cycle are never issued,
because the macros do not define the result.

Delay line
----------

``chd_delay_line`` delays its input by ``Delay`` steps (``Delay`` of 2 or
more), exactly as a chain of ``Delay`` registers enabled by ``step`` would.
In each step it writes the input at the write address and reads the entry
written ``Delay - 1`` steps before, which sits at the next write address, so
a read never meets the write of its own step. The RAM holds data only. A fill
count in reset flops, cleared by reset and by ``clear``, forces the output to
zero until ``Delay`` steps have passed, so nothing stale or unknown leaves the
line. Control bits that travel with the data (valid, tags, flags, settings)
are kept in reset flops by the unit that uses the line.

Delay lines of the design
-------------------------

The delay lines of more than 4,096 bits at ``P = 128`` are listed below.
chd_cpr's look-ahead window is read in every cycle at several depths, so it is
not a pure delay line and stays in flops.

.. list-table::
   :header-rows: 1

   * - Unit and line
     - Bits at ``P = 128``
     - Built as
   * - chd_fsync hold line (``u_hold``)
     - 9 × 6,400
     - ``chd_delay_line``, 140 macros of 32 × 46
   * - chd_cpr_pol ``u_symbol_delay``, per polarization
     - 24 × 3,072
     - ``chd_delay_line`` in ``chd_cpr_delay``
   * - chd_cpr_bps ``u_input_delay``
     - 7 × 3,072
     - ``chd_delay_line`` in ``chd_cpr_delay``
   * - chd_cpr_bps ``u_extended_delay``
     - 6 × 3,648
     - ``chd_delay_line`` in ``chd_cpr_delay``
   * - chd_mimo ``u_coarse_delay`` (the reduced samples for the gradient)
     - 7 × 8,608
     - ``chd_delay_line``

The chd_cpr and chd_mimo lines step in every cycle, so their output is the
input of exactly ``Delay`` cycles before, as the register chains that they
replace gave it. ``chd_cpr_delay`` builds a line of 4,096 bits or less as a
register chain, and a longer one with ``chd_delay_line``. The chd_mimo line is
longer than 4,096 bits at every size (about 10,000 bits at ``P = 16``).
