================
Companion blocks
================

A companion block is a separate IP beside the sequencer: its own directory
under ``rtl/``, its own file list, a top with flat ports, its own chapter
here, its own model, benches and bound checkers. It is usable without the
sequencer and shares only the ``rtl/lib`` wrappers and the register port
defined below. The sequencer's top does not change for any of them.

==========================  =========================================  ==========================
block                       does                                       chapter
==========================  =========================================  ==========================
``mmio_bridge``             lets a sequencer program reach the         `MMIO bridge`_
                            register ports of up to four companion
                            blocks through four MMIO registers
``overseer_safe_out``       safe-state output driver: readback,        `Safe-state output driver`_
                            staggered test pulses, asynchronous safe
                            request, keyed unlock
``overseer_wdt``            windowed watchdog on its own clock         `Windowed watchdog`_
``overseer_icap``           debounced, timestamped input capture with  `Debounced input capture`_
                            one interrupt output per channel, for the
                            sequencer's IRQ pins
``lockstep_cmp``,           compares two copies of a block, one        `Lockstep comparator`_
``overseer_seq_lockstep``   delayed, in groups, with a self-test; the
                            pair of sequencers built on it
``overseer_rom_scrub``      program-memory bus shim: CRC-32 passes     `Program-memory CRC scrubber`_
                            over the memory in the core's idle Q3/Q4
                            clocks, compared with a reference
``overseer_dualch``         dual-channel safety inputs checked as a    `Dual-channel safety input monitor`_
                            safety relay does: discrepancy time,
                            demand before re-arm, monitored manual
                            reset button (release 1.2)
==========================  =========================================  ==========================

Register port
=============

Every companion block has one register port: a synchronous 8-bit port on the
block's ``clk``. The block is the port's *slave*; the master is
``mmio_bridge`` or a bench.

==============  =====  ==========  ===================================================
signal          width  direction   meaning
==============  =====  ==========  ===================================================
``addr``        4..6   to slave    register address; the width ``ADDR_WIDTH`` is the
                                   block's (the watchdog uses 5)
``wdata``       8      to slave    write data, valid with ``write``
``write``       1      to slave    write strobe: one clock = one write
``read``        1      to slave    read strobe: one clock = one read
``rdata``       8      to master   read data, valid in the clock of ``read``;
                                   0 in every clock without ``read``
==============  =====  ==========  ===================================================

Protocol
--------

* A write lands at the rising edge that ends its strobe clock. A read is
  combinational: ``rdata`` shows the addressed register during the strobe
  clock, and a read's side effect (if the register has one) happens at the
  edge that ends the strobe clock.
* Strobes may come in every clock, back to back. A read in the clock after a
  write sees the written value; a read in the clock of a write to the same
  register is not possible, because the master never raises ``write`` and
  ``read`` in the same clock (the port checker asserts this).
* ``addr`` and ``wdata`` matter only in a strobe clock.
* An address that no register decodes reads 0 and ignores writes; a read of
  it has no side effect.
* ``rdata`` is 0 outside read strobes, so that a master may OR several
  slaves' read data.
* Each register's table says whether a read has a side effect; registers
  without that note have none.
* A value wider than a byte that a block latches for reading over several
  accesses (the watchdog's COUNT, the input capture's timestamps and event
  entries, the scrubber's RESULT) is one sample while the block is not reset
  between the accesses; a reset of the block clears the latch, and a later
  byte then reads what the block holds after the reset, not the sample. A master that reads across a reset of
  the target alone (a target on another pin) reads the value again.
* A read takes one period P of ``clk`` in all, split between the two sides
  by each block's constraints (``flow/<block>/constraint.sdc``): the master
  drives ``addr``, ``wdata`` and the strobes from its flops by 0.25 P after
  the edge, and leaves 0.25 P for ``rdata`` into its flops; the slave has
  0.5 P from ``addr`` and ``read`` to ``rdata`` (its port inputs arrive at
  0.25 P, its ``rdata`` is due at 0.75 P).

Timing, one column per clock (``write`` to register A1, then ``read`` of A2,
then ``read`` of A1)::

   clock           0        1        2        3
   addr            A1       A2       A1       x
   wdata           D1       x        x        x
   write           1        0        0        0
   read            0        1        1        0
   rdata           0        R(A2)    D1       0
   register A1     old      D1       D1       D1

Flat-port naming at a companion top
-----------------------------------

* The register port's clock and reset are ``clk`` and ``rst_n`` (active low,
  asynchronous from outside, conditioned inside the block by a
  ``reset_sync``); its signals are ``reg_addr``, ``reg_wdata``,
  ``reg_write``, ``reg_read`` and ``reg_rdata``.
* A second clock domain is named by its clock, ``<domain>_clk``, with its own
  reset ``<domain>_rst_n``; every port of that domain starts with
  ``<domain>_`` (the watchdog's ``wdt_clk``, ``wdt_rst_n``, ``wdt_trip``).
* A master of register ports (the bridge) names its side ``tgt_addr``,
  ``tgt_wdata``, ``tgt_write[k]``, ``tgt_read[k]`` and
  ``tgt_rdata[8*k +: 8]`` for target k; ``tgt_addr`` and ``tgt_wdata`` are
  shared by all targets.
* Ports that connect to the sequencer keep the sequencer's pin names
  (``mmio_value``, ``mmio_write_event``, ``field_wr_addr``, ``field_wr_data``,
  ``field_wr_strobe``, ``field_wr_lost``, ``core_halted``).

Inside a block the port is the interface ``reg_port_if`` (parameter
``ADDR_WIDTH``) with modports ``master``, ``slave`` and ``monitor``; the
shared widths are in the package ``reg_port_pkg`` (``RegDataWidth`` = 8,
``RegAddrWidthMin`` = 4, ``RegAddrWidthMax`` = 6). The checker
``reg_port_checker`` asserts the protocol rules above at each companion top.

Reset conditioning
==================

Every flop of a block has a synchronous reset, taken from the conditioned
reset of its clock domain. ``reset_sync`` conditions a reset pin: the pin
clears a release flop at once, and the reset itself is a second flop, of the
domain's clock, with no reset of its own::

   rst_n --[clear]--> release_meta --> not --> rst_q ---------> rst
                      (D = 1, clk)             (clk)

   ASSERT_AT_ONCE = 1:
   rst_n --[clear]--> release_meta --[clear]--> release_sync --> not --> rst
                      (D = 1, clk)              (clk)

Timing, with E1 the first rising edge of the domain's clock after the pin
falls and R1 the first after it rises:

==================================  ===================================================
pin                                 ``rst``
==================================  ===================================================
``rst_n`` falls                     1 from E1 (from E2 if E1's setup and hold window
                                    catches the fall; from the edge before E1 if that
                                    edge's hold window catches it); the domain's flops
                                    take the reset at the edge after that and at every
                                    edge until the release
``rst_n`` rises                     0 from R2 (R3 if R1's window catches the rise); R3
                                    (R4) is the domain's first edge out of reset
a low pulse of one clock period or  ``rst`` = 1 at one edge at least; a shorter pulse
longer                              may be missed, by each ``reset_sync`` of the pin on
                                    its own
==================================  ===================================================

A pulse is missed only when it rises before E1 and its fall reaches
``rst_q`` inside E1's setup window, a pulse shorter than the flop's clear
time plus its setup time; a low pulse of one period always holds
``release_meta`` at 0 through one clean sample. The reset pin of a block is
held low for at least one period of each of its clocks (the benches hold it
for several).

Why the reset is a flop: a synchronous reset is a term of the next state of
every flop of its domain. A reset that asserted between two edges, without a
clock, would be an untimed input to all of them, and a fall inside the setup
and hold window of an edge could reach the flops of one register group at
that edge and at the next. Inside the domain that would do no harm, as the
whole domain is reset at the next edge; but a consumer on another reset, or
on none, would take the mixed group in the clock between: a program-memory
write with part of its address reset, a target write with part of its data
reset, a CAUSE copied half reset. As a flop, the reset changes only at an
edge of its clock, on timed paths, so every flop of a domain takes it at the
same edge: a register group is reset whole, and a consumer beyond the
domain takes it as it was before that edge or as the reset left it, never a
mix. Where the fall comes inside E1's window, ``rst_q`` can go metastable;
it has a whole clock to resolve before any flop samples it at E2, as the
second stage of a synchronizer has. The release is timed the same way, as
it always is in a reset synchronizer.

``ASSERT_AT_ONCE`` = 1 (default 0) gives the conditioner with both flops
cleared by the pin: the reset asserts at once, without a clock, for a pulse
of any width, and releases at the same edge as the plain one (R2; R3 with
metastability). Its output is a single flop's, so it cannot glitch. It is
for a user that must see a reset no later than any other
``reset_sync`` of the same pin does, and which takes it as an asynchronous
input: no flop at all (the safe-state driver's output gates, which force the
safe values before any clock edge, `Safe-state output driver`_), a single
flop whose users allow it a clock to resolve (the lockstep comparator's flag
of the shadow's reset, `Lockstep comparator`_), or a ``cdc_handshake``,
whose synchronizer-input gates must mask a side in reset from the moment
its pin falls so that no request from before a reset is taken after it,
and which hands its user one such flop with a word that no reset reaches
(`cdc_handshake`_). A user's own registers take the plain copy.

Two ``reset_sync``\ s of one pin in one clock domain may take a fall inside
an edge's window one edge apart. A block so takes one plain ``reset_sync``
per pin and clock and gives every register group one reset (a reset that
combines two pins is the OR of their plain copies, as the watchdog's
crossings' reset is); where a register shows bits of a copy asserted at
once beside the others, its chapter says so.

Clock-domain crossings
======================

The library holds every synchronizing structure; a block instantiates them
and writes none of its own.

=====================  ================================================================
wrapper                use
=====================  ================================================================
``sync_2ff``           a level (1 or more independent bits) into a clock domain
``reset_sync``         an asynchronous reset pin into the domain's synchronous reset, a
                       flop of the domain's clock: asserted at the 1st edge after the pin
                       falls, released at the 2nd after it rises (`Reset conditioning`_)
``cdc_handshake``      a word from one domain to another with a four-phase
                       request/acknowledge handshake, each direction through a
                       ``sync_2ff``
``async_pulse_catch``  an asynchronous active-low pulse of any width: a capture flop
                       with an asynchronous set from the pin, then a ``sync_2ff``;
                       cleared synchronously once the user holds the request (the
                       safe-state driver's latched safe request). The one place in
                       the design with an asynchronous set
=====================  ================================================================

cdc_handshake
-------------

::

   src_clk domain                                       dst_clk domain
   src_valid --+
   src_data ---+--> data_q ==========================================> word_q --> dst_data
               +--> req_q --[& ~src_rst]--> sync_2ff (dst) --> req_sync --+--> ack_q
                                                                          +--> take =
   src_busy <-- req_q | ack_sync <-- sync_2ff (src) <--[& ~dst_rst]-- ack_q     req_sync & ~ack_q
                                                                          take & ~dst_rst --> valid_q --> dst_valid

* Source: ``src_valid`` in a clock with ``src_busy`` = 0 loads ``data_q``
  and, out of reset, raises ``req_q`` at the edge that ends that clock.
  ``src_valid`` while ``src_busy`` = 1 is ignored (the checker asserts that
  the user does not do it). ``req_q`` falls at the first edge at which the
  synchronized acknowledge is 1; ``src_busy`` = ``req_q`` or synchronized
  acknowledge. ``data_q`` changes only when ``src_busy`` = 0. ``src_valid``
  while ``src_rst`` is 1 still loads ``data_q`` but raises no request: it is
  dropped.
* Destination: the crossing *takes* a transfer at the destination edge at
  which the synchronized request is 1 and ``ack_q`` is still 0 (take);
  ``ack_q`` follows the synchronized request one clock later. ``dst_valid``
  and ``dst_data`` are flops of ``dst_clk`` and change only at its edges:
  ``valid_q`` is loaded at every edge with take and not ``dst_rst``, so
  ``dst_valid`` is 1 for exactly one destination clock, the clock after the
  edge that took the transfer; ``word_q`` is loaded from ``data_q`` at every
  edge with take (whatever ``dst_rst``) and holds until the next one, so
  ``dst_data`` is the transferred word whenever ``dst_valid`` = 1. The user
  acts on ``dst_valid`` at the edge that ends that clock.
* Latency, counted from the source edge that raises ``req_q``: the
  destination takes the transfer at its third rising edge after it (a
  fourth if the first stage goes metastable and resolves to 0), and the user
  acts at the fourth (fifth). ``src_busy`` lasts at most 6 destination + 5
  source clock periods (8 + 7 with metastability at each of the four
  synchronizer stages).
* Reset: ``src_rst`` and ``dst_rst`` each come from a ``reset_sync`` with
  ``ASSERT_AT_ONCE`` = 1 (asserted at once, released at the 2nd edge of its
  clock after the pin rises, `Reset conditioning`_), both driven by one pin
  term, so that a block resets both sides whenever either
  domain is reset (see the watchdog's reset table). No minimum reset width
  and no order of the two releases is needed:

  - while ``src_rst`` is 1 the destination's synchronizer sees no request,
    and while ``dst_rst`` is 1 the source's synchronizer sees no
    acknowledge, from the moment the reset asserts, before any clock edge.
    These two gates feed only a ``sync_2ff``, whose first stage is the one
    flop made to take an asynchronous input;
  - no destination edge at which ``dst_rst`` is 1 takes a delivery
    (``valid_q`` loads 0 there);
  - the reset reaches no output combinationally: ``dst_valid``, ``dst_data``
    and ``src_busy`` are flop outputs and change only at their clock's
    edges. A reset that asserts between two destination edges so cannot
    change what a user that it does not reach takes at the next edge: a
    ``dst_valid`` = 1 set before the reset asserted is taken whole there,
    and a user that the reset reaches is cleared at that edge anyway.
    Where the assertion falls within the setup and hold window of an edge,
    the flops that the reset clears (``valid_q``, ``ack_q``, the
    synchronizers) can be caught. Of these a user reads only ``valid_q``,
    which has a whole destination clock to resolve first; a ``word_q`` load
    that the others may still enable at the next edge comes after the user
    has taken ``dst_valid`` there. The crossing so hands a user one flop
    that the reset reaches and a word that no reset reaches: the whole
    transfer or none;
  - ``req_q``, ``ack_q``, ``valid_q`` and each ``sync_2ff`` clear at their
    own clock's edges in reset, so each half is flushed before its side
    leaves reset;
  - ``data_q`` and ``word_q`` have no reset, and no reset is a term of
    their loads, so an asserting reset cannot split either word: ``data_q``
    loads whenever ``src_valid`` = 1 and ``src_busy`` = 0, in reset too,
    so never under a request in flight (a destination that may still hold
    an older request is in reset by the same pin term, and takes nothing to
    a user), and ``word_q`` loads at every take.

  A transfer in flight at a reset is so delivered once, whole, or not at
  all; a request from before a reset is never taken after it. Until the
  first take ``dst_data`` is undefined; the user reads it only with
  ``dst_valid``.

``cdc_handshake_checker`` (bound to every instance) asserts the four-phase
order in both clocks and the reset rules above, among them that
``dst_valid`` and ``dst_data`` change only at a ``dst_clk`` edge (an
immediate assertion on every change of either, against the time of the last
``dst_clk`` rising edge) and that ``dst_valid`` = 1 exactly in the clock after
an edge with take and ``dst_rst`` = 0. SymbiYosys proves, with two free
clocks and a reset pin that falls and rises at any time, each side through
its own ``reset_sync`` (``formal/lib``), that the word loads at every load,
in reset too, and at no other edge; that every load out of reset is
delivered at most once, whole, never taken after a later reset, and not
overtaken by a later load, and a load in reset never; that ``dst_valid`` and
``dst_data`` change only at ``dst_clk`` edges; and that the source cannot
load while the destination out of reset may still sample the word. The clocks may stop, so the proof is of safety only: that a delivery
comes is shown by the benches.

Known issues
============

* The ``cdc_handshake`` bench never puts an edge of the reset pin at the
  instant of a clock edge and has no metastability, so a take at the 4th
  destination edge (a delivery at the 5th) is never exercised. No zero-delay
  simulation, nor the proof (``formal/lib``, whose flops take the value of
  the step before their edge), shows a flop caught in its setup and hold
  window by itself: the reset-window benches of the verification plan model
  that window for the three consumers named there; elsewhere the rule it
  rests on is checked instead (each ``reset_sync`` output changes only at an
  edge of its clock; ``data_q`` takes ``src_data`` at every load, in reset
  too). The proof has arbitrary edge orders but proves safety only.
* Each companion file list names the ``rtl/lib`` files its block uses, so
  that the block builds alone. A bench that compiles a companion list
  together with the sequencer's lists reads ``sync_2ff`` and ``reset_sync``
  twice: Verilator warns (MODDUP), which fails a build without
  ``-Wno-fatal`` (the test runner passes it); slang accepts it.
