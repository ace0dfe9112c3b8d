Formal proofs
=============

Five small blocks carry the properties that simulation misses most easily:
ordering, exclusive ownership, nothing lost or duplicated, and progress within
a bound. Each is proved with SymbiYosys at a small size, through Yosys with
its SystemVerilog front end, and each proved property is also written as a
concurrent assertion that runs in the simulator inside the unit tests. A
proof is either unbounded (k-induction or PDR) or bounded at a stated depth.
A proof that ends undecided or runs out of time counts as a failure.

Running the proofs
------------------

``make formal`` runs every proof task in ``dv/formal`` (three at a time),
then the unit tests of the table below in the simulator with the property
checkers bound in, and fails if any proof or test does not pass. The work
folders are placed under ``build/formal``. To run one proof by hand, start
SymbiYosys in ``dv/formal`` with a work folder of your own:

.. code-block:: sh

   cd dv/formal
   sby -f -d ../../build/formal/sby/cfg_commit_in_domain cfg_commit.sby in_domain

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``<block>.sby``
     - Proof tasks, sizes and engines
   * - ``<block>_formal.sv``
     - Proof harness: the block at a small size, the environment assumptions
       and the properties as immediate assertions
   * - ``<block>_props.sv``
     - The same properties as concurrent SVA, bound to the block in
       simulation (``mon_props.sv`` holds both monitor blocks)
   * - ``free_ram.sv``
     - A RAM with free read data that replaces ``chd_ram_sp`` in proofs that
       depend on access timing only
   * - ``sim_props.sh``
     - Simulation hook that adds the checkers to a test's file list and hands
       it to the simulator hook
   * - ``run_formal.py``
     - Runs the proofs and the simulation twins and summarizes them

The SystemVerilog front end of the prover takes immediate assertions and
clocked assertions of one expression only. Each harness therefore builds its
own counters and shadow registers and states every property as a comparison
in one cycle. A constant chosen by the prover is written as a register with no
reset that keeps its value, because ``$anyconst`` is not available. The
asynchronous resets are proved with ``async2sync``, and ``rst_n`` is free after
the first cycle, so every property also holds across a reset at any time.

Properties
----------

The table lists every property that is proved, with the unit test in which
its simulation twin runs. Helper invariants, which make a k-induction proof
go through, are proved as well and are listed after the table. The results
are those of one run of ``make formal`` on a clean copy of the repository,
which took four and a half minutes with three proofs at a time. The
fair-slave proof of ``capture_ends`` was added after that run. It passed in
23 seconds in a run of the proof tasks alone, two at a time
(``run_formal.py --no-sim``), and its simulation twin, which did not change,
was not rerun.

.. list-table::
   :header-rows: 1

   * - Property
     - Module
     - Size
     - Engine
     - Depth
     - Result
     - Simulation twin
   * - ``conservation``: samples taken equal samples sent, dropped and held
     - ``chd_tr_gearbox``
     - P = 2, 4, 16
     - smtbmc yices
     - Unbounded, induction at 4
     - Pass
     - ``tr_gearbox_props.conservation`` in ``tr_gearbox``, ``tr_gearbox_p32``
   * - ``fill_bound``: the residue never holds more than 2S samples
     - ``chd_tr_gearbox``
     - P = 2, 4, 16
     - smtbmc yices
     - Unbounded, induction at 4
     - Pass
     - ``tr_gearbox_props.fill_bound``
   * - ``drop_only_when_full``: a beat is dropped only when the residue
       would exceed 2S
     - ``chd_tr_gearbox``
     - P = 2, 4, 16
     - smtbmc yices
     - Unbounded, induction at 4
     - Pass
     - ``tr_gearbox_props.drop_only_when_full``
   * - ``beat_when_available``: a beat leaves exactly when S samples are held
     - ``chd_tr_gearbox``
     - P = 2, 4, 16
     - smtbmc yices
     - Unbounded, induction at 4
     - Pass
     - ``tr_gearbox_props.beat_when_available``
   * - ``order_kept``: any chosen input sample leaves once, at its stream
       position, unless dropped
     - ``chd_tr_gearbox``
     - P = 2, 4, 16
     - smtbmc yices
     - Unbounded, induction at 4
     - Pass
     - ``tr_gearbox_props.order_kept`` (checks every sample of polarization X
       against a queue)
   * - ``change_only_on_cause``: the active copy changes only after reset, on
       a soft reset, an immediate commit or the tagged beat
     - ``chd_cfg_commit``
     - Width 4, both tag domains
     - abc pdr
     - Unbounded
     - Pass
     - ``cfg_commit_props.change_only_on_cause`` in every unit test that
       builds the block (``mimo_commit``, ``fsync_commit``)
   * - ``pending_matches``, ``pending_beat_matches``: a pending commit is
       taken exactly once, at its beat
     - ``chd_cfg_commit``
     - Width 4, both tag domains
     - abc pdr
     - Unbounded
     - Pass
     - ``cfg_commit_props.pending_matches``, ``pending_beat_matches``
   * - ``response_needs_request``, ``response_not_early``,
       ``response_within_three``: every request gets exactly one response,
       two or three cycles later, across soft resets
     - ``chd_mon_hist``
     - P = 2, RAM data free
     - abc pdr
     - Unbounded
     - Pass
     - ``mon_hist_props`` in ``mon``, ``mon_p32``
   * - ``aw_stable``, ``w_stable``, ``wstrb_stable``: AW and W payloads and
       WSTRB hold while waiting
     - ``chd_mon_capture``
     - 8 rows of 2 words, RAM data free
     - smtbmc yices
     - Unbounded, induction at 12
     - Pass
     - ``mon_capture_props`` in ``mon``, ``mon_p32``
   * - ``w_inside_burst``, ``wlast_on_last_beat``: exactly AWLEN + 1 data beats
       per burst, WLAST on the last
     - ``chd_mon_capture``
     - 8 rows of 2 words
     - smtbmc yices
     - Unbounded, induction at 12
     - Pass
     - ``mon_capture_props``
   * - ``no_page_crossing``: no burst crosses a 4 KB boundary
     - ``chd_mon_capture``
     - 8 rows of 2 words
     - smtbmc yices
     - Unbounded, induction at 12
     - Pass
     - ``mon_capture_props``
   * - ``one_burst_outstanding``, ``response_accepted``: one burst at a time,
       and its response is always taken
     - ``chd_mon_capture``
     - 8 rows of 2 words
     - smtbmc yices
     - Unbounded, induction at 12
     - Pass
     - ``mon_capture_props``
   * - ``capture_ends``: a capture ends within 312 cycles when every slave
       channel and the tap answer within 4 cycles
     - ``chd_mon_capture``
     - 4 rows of 4 words
     - smtbmc yices
     - Unbounded, induction at 12
     - Pass
     - ``mon_capture_props.capture_ends``, with a bound of one million cycles
   * - ``ready_low_in_reset``
     - ``chd_ctl_axil``
     - As built
     - abc pdr
     - Unbounded
     - Pass
     - ``ctl_axil_props`` in ``ctl``, ``ctl_p32``
   * - ``write_response_needs_request``, ``one_response_per_write``,
       ``read_response_needs_request``: one response per request, none
       without one
     - ``chd_ctl_axil``
     - As built
     - abc pdr
     - Unbounded
     - Pass
     - ``ctl_axil_props``
   * - ``read_data_in_order``, ``write_data_in_order``: every response and
       register write belongs to its own request
     - ``chd_ctl_axil``
     - As built
     - abc pdr
     - Unbounded
     - Pass
     - ``ctl_axil_props``
   * - ``hist_timeout_bound``: a histogram access waits at most 32 cycles
     - ``chd_ctl_axil``
     - As built
     - abc pdr
     - Unbounded
     - Pass
     - ``ctl_axil_props.hist_timeout_bound``
   * - ``hist_request_only_when_clear``: no histogram request while an
       answer can still arrive, for answers within 40 cycles
     - ``chd_ctl_axil``
     - As built
     - abc pdr
     - Unbounded
     - Pass
     - ``ctl_axil_props.hist_request_only_when_clear``

Helper invariants, proved with the properties above: in the gearbox, the
residue and the input stage hold zeros past their fill, the stage length is
S − 1 to S + 1 and the chosen sample sits at its position in the residue or
stage; in the capture master, the burst model agrees with the state, the
sizes are in range and the address is 16-byte aligned, and for
``capture_ends`` a count of the steps left in the capture never grows and
falls at least every ``N + 2`` cycles; in the register slave,
the request counts agree with the holding slots, the slots keep their
contents and a histogram access keeps its slots until it completes.

Two twins differ in form from their proofs, because simulation has no free
constant. ``order_kept`` compares every output sample of polarization X with
a queue of the input samples, and ``read_data_in_order`` compares each read
response with the register file's data in the cycle the read completed.

The simulation twins ran in the simulator in the eight unit tests of the table
(``tr_gearbox``, ``tr_gearbox_p32``, ``mon``, ``mon_p32``, ``ctl``,
``ctl_p32``, ``mimo_commit`` and ``fsync_commit``) and all passed. A twin
fails its test: a deliberately broken copy of ``fill_bound``, applied to a copy
of the checker, made the ``tr_gearbox`` test exit with an assertion failure.

Assumptions
-----------

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumption
   * - Every proof
     - ``rst_n`` is low in the first cycle
   * - ``chd_mon_hist``
     - One request at a time, the next no earlier than the response, as the
       register slave sends them
   * - ``chd_mon_capture``
     - ``tap_words`` is 1 to the row's word count. The slave answers only a
       finished burst and holds BVALID until taken. For ``capture_ends``,
       AWREADY, WREADY, BVALID and the tap's valid each come within
       ``N = 4`` cycles, that is after at most 3 wait cycles
   * - ``chd_ctl_axil``
     - The master holds VALID and the payload until READY. chd_mon answers a
       histogram request at most once, within 40 cycles or never. Read data
       is the word address, so a response shows which read it answers

Checks of the proofs
--------------------

The proofs were checked against deliberate faults, each applied to a copy
of the block in the build folder, never to the design.

.. list-table::
   :header-rows: 1

   * - Block
     - Deliberate fault
     - Caught by
   * - ``chd_tr_gearbox``
     - The residue keeps the samples one position off after a beat
     - ``tracked_in_residue``, step 3
   * - ``chd_mon_hist``
     - A request in the write-back cycle is not held for the next slot
     - ``response_within_three``, step 6
   * - ``chd_mon_capture``
     - The 4 KB limit allows one word more
     - ``no_page_crossing``, step 3
   * - ``chd_mon_capture``
     - Rows are fetched only in the address phase, so a burst that spans two
       rows stops
     - ``stall_row_idle``, step 8
   * - ``chd_mon_capture``
     - ``capture_ends`` with a bound of 30 cycles instead of 312 (a check that
       the fair slave allows long captures)
     - ``capture_ends``, step 32
   * - ``chd_cfg_commit``
     - The design before its fix of the lost commit (see below)
     - ``change_only_on_cause``, step 4
   * - ``chd_ctl_axil``
     - Histogram answers allowed up to 80 cycles late (an environment change)
     - ``hist_request_only_when_clear``, step 69, the documented limit of 64
       cycles



Known issues and limits
-----------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Finding
   * - 1. ``chd_cfg_commit`` lost a tagged commit (fixed)
     - The proof found that a tagged commit request arriving in the same
       cycle as the beat of the commit already pending was dropped, because
       the tag hit cleared ``pending_q`` ahead of the request.
       Counterexample: reset; a tagged commit for input beat 0x8002; two
       cycles later beat 0x8002 arrives together with a tagged commit for
       beat 0x0002; the configuration loads for 0x8002, but beat 0x0002 one
       cycle later loads nothing. The design now lets the request arm the
       next commit, and the proof holds with no assumption on the request
       timing.
   * - 2. ``chd_mon_capture`` at small sizes
     - With fewer than 16 words in the capture RAM, ``TotalWidth`` is below
       five bits and the 16-beat burst limit wraps to zero in the length
       compare, so a burst can be longer than the words left. The product
       sizes hold 640 or more words and are not affected. The proofs use 16
       words.
   * - 3. Progress in simulation
     - The testbench slave is not held to the 4-cycle bound of the proof, so
       the simulation twin of ``capture_ends`` only checks a bound of one
       million cycles.
   * - 4. The progress bound is loose
     - The 312 cycles of ``capture_ends`` come from the ranking, which
       allows ``N + 2`` cycles for each of the at most 52 steps of a capture
       of 4 rows of 4 words (a row written, or an address, data beat or
       response per word). The longest capture that the fair slave allows
       was not searched for. The proof holds only while the slave and the
       tap keep the assumed bound.
   * - 5. Sizes
     - The gearbox is proved at P = 2, 4 and 16, the capture master at 16
       words and the histogram at P = 2. The histogram RAM and the capture RAM are
       replaced by a model with free read data, so data values through the
       RAMs are not proved.
