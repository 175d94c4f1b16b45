=============
MMIO window
=============

Ten 8-bit registers at SFR numbers 22..31 (``SfrMmioFirst`` ..
``SfrMmioLast``; index i = 0..9 is register 22+i, ``MmioCount`` = 10), after
"PIC16FCORE Extended - a PIC16F microcontroller core in VHDL" (SFR table,
MMIO example). All reset to 0. ``mmio_regs`` owns them.

Ports
=====

::

             CPU (mmio_cpu_if)         host (mmio_host_if)        field (pins)
             Q3 read_strobe            cmd_exec MMIO_READ         field_wr_addr/data/strobe
             Q4 write_strobe           cmd_exec MMIO_WRITE        (synchronous to clk)
                    |                        |                           |
                    v                        v                           v
             +-------------------------------------------------------------------+
             |  per register: CPU  >  host  >  field       ten 8-bit registers   |
             +-------------------------------------------------------------------+
                 |  mmio_value[8*i +: 8] = register 22+i       | write_lost (host)
                 |  mmio_write_event[i], mmio_read_event[i]    | field_wr_lost
                 v                                             v

=======  ================================  ===============================================
port     strobes                           notes
=======  ================================  ===============================================
CPU      ``write_strobe`` in Q4 of an      index = S_F - 22; ``read_data`` combinational;
         instruction that writes the       suppressed when the instruction faults
         register, ``read_strobe`` in Q3
         of one that reads it
host     one-clock strobes from            ``write_lost`` = 1 in the strobe clock when a
         ``cmd_exec``                      CPU write to the same register wins
field    ``field_wr_strobe`` with          address outside 22..31: ignored (no write, no
         ``field_wr_addr``, ``_data``      lost pulse); a field write raises no event
=======  ================================  ===============================================

Write priority
==============

A write lands at the edge ending its strobe clock. In the same clock, on the
same register, the CPU wins, then the host, then the field side. Writes to
different registers in the same clock all land.

=====================  =============  ===================================  ==========
writers (same clock)   register gets  host                                 field
=====================  =============  ===================================  ==========
CPU + host             CPU value      ``write_lost`` = 1: ``NakMmioLost``  \-
CPU + field            CPU value      \-                                   lost pulse
host + field           host value     ACK                                  lost pulse
CPU + host + field     CPU value      ``NakMmioLost``                      lost pulse
=====================  =============  ===================================  ==========

Timing
======

One column per clock; CPU and host write register i in clock 0, the field
side writes it in clock 0 as well::

   clock                  0        1        2
   cpu write_strobe       1        0        0
   host write_strobe      1        0        0
   host write_lost        1        0        0      (combinational, strobe clock)
   field_wr_strobe        1        0        0
   register i / value     old      CPU      CPU
   mmio_write_event[i]    0        1        0      (the clock after the strobe)
   field_wr_lost          0        1        0      (the clock after the strobe)

* Reads are combinational: a read in the clock of a write sees the old value.
* ``mmio_write_event[i]`` and ``mmio_read_event[i]`` are registered: high for
  one clock, the clock after a CPU or host write (read) strobe of register i;
  the write event coincides with the first clock that shows the new value. A
  clock with several strobes on one register gives one pulse. A losing host
  write does not add a pulse of its own.
* ``field_wr_lost`` is registered: one clock, the clock after the losing field
  strobe.
* A host MMIO_WRITE with ACK has left its value in the register; the CPU may
  overwrite it in any later clock.

Pins
====

``mmio_value[8*i +: 8]`` = register 22+i, i = 0..9 (80 bits), straight from
the register flops. ``mmio_write_event[i]``, ``mmio_read_event[i]`` and
``field_wr_lost`` are flop outputs too.
