##########################
overseer-seq specification
##########################

overseer-seq is a small sequencer for interlock and process-safety cabinets.
It executes a 14-bit PIC16F-style instruction set in a strict four-phase
cycle, keeps its data RAM in flops, fetches from an external program memory,
and has a UART maintenance port with a framed, CRC-checked command protocol.

This specification governs the RTL, the reference models and the tests.
Every named constant below is a name from the package ``overseer_pkg``; the
package and this document carry the same values.

.. contents:: Contents
   :depth: 2

===========
Conventions
===========

* Numbers: ``0x`` hexadecimal, ``b`` binary; bit fields ``[msb:lsb]``.
* "Clock n" is the clock period that follows rising edge n; a register loaded
  "at edge n" shows its new value in clock n.
* A *boundary* is the rising edge that ends Q4 of an instruction slot.
* A *bit time* is 16 ticks of the baud generator (16 x ``BAUD_DIV`` clocks).
* Limits such as "4 clocks" or "30 bit times" are this specification's own.

===================
Reference documents
===================

* "PIC16FCORE Extended - a PIC16F microcontroller core in VHDL": the ISA
  source (block diagram, instruction table, data memory map, SFR table, MMIO
  example).
* "PICCPU - a VHDL model of the PIC16C5X": background for the Q1..Q4 phase
  ring and the ALU-centred datapath. Its 12-bit ISA is not used.

Where this specification departs from a reference document it says so
(`Departures from the reference`_).

.. include:: overview.rst
.. include:: cycle.rst
.. include:: isa.rst
.. include:: memory_map.rst
.. include:: control.rst
.. include:: host_port.rst
.. include:: mmio.rst
.. include:: companion.rst
.. include:: mmio_bridge.rst
.. include:: safe_out.rst
.. include:: wdt.rst
.. include:: icap.rst
.. include:: lockstep.rst
.. include:: rom_scrub.rst
.. include:: dualch.rst
.. include:: verification.rst
