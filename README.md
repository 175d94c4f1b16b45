# overseer-seq

A small sequencer for interlock and process-safety cabinets, in hand-written,
synthesizable SystemVerilog. It executes a 14-bit PIC16F-style instruction set
(after "PIC16FCORE Extended - a PIC16F microcontroller core in VHDL") in a
strict four-phase cycle, every instruction four clocks, and carries a UART
maintenance port with a framed, CRC-checked command protocol.

- Clock 36.864 MHz (sky130hd), 9.216 MIPS; UART 115200 baud 8N1 at `BAUD_DIV` 20.
- Data RAM in flops, `RAM_BANKS` x 128 bytes (1..16, default 2); 8-level stack;
  four IRQ pins; ten MMIO registers at 22..31; external program memory of
  2048 x 14 bits on `rom_addr`/`rom_data` with a write strobe for loading.
- Host commands: INFO, HALT, RUN, STEP, RESET_CORE, STATUS, REG_READ,
  REG_WRITE, PROG_WRITE, PROG_READ, MMIO_READ, MMIO_WRITE; every bad frame is
  answered with a NAK and leaves the block unchanged.

The specification is in `doc/` (start at `doc/index.rst`).

## What works

Every unit of the specification is in RTL, wired into `overseer_seq_top` with
its bound checker, and run by `make test` at unit and top level:

- the core: all instructions of the specification's table in four clocks each,
  MOVLB banking, INDF/FSR, the SFR file, computed jumps through PCL/PCH, the
  8-level stack, four IRQ pins with vector 0x008 and RETFIE, the five faults,
  and run control (boot strap, HALT, RUN, STEP, RESET_CORE);
- the UART receiver (16x oversampling, 7-sample vote at mid-bit, false-start
  rejection, framing error, break, overrun) and transmitter;
- the frame protocol with CRC-16: all twelve commands, every NAK cause,
  inter-byte timeout, idle gap, retransmission and busy;
- the ten MMIO registers with CPU > host > field priority, and the
  program-memory port for loading and reading program words while halted.

The measured targets are printed by `make test` on lines marked `FIGURE`
(clocks per instruction, halt latency, command latency, baud tolerance, glitch
target). `make lint` and `make elab` are clean. `make mutants` (30 deliberate
faults in copies of the tree) and `make gls` (the synthesized netlist in
Icarus) run; their results are in `doc/verification.rst`. Not built yet: the
coverage and formal targets, and a signed-off layout; these and every other
open point are in the known-issues list at the end of `doc/verification.rst`.

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, Python 3.11.
The test command:

    make lint test elab

`.ci/run` runs it as CI does: it creates `build/venv`, installs the pinned
Python packages of `tests/requirements.txt` there (cocotb 2.1.0,
cocotbext-uart 0.1.4, and pytest, which cocotb imports), checks that the tools
are on PATH, and runs the command above with that venv's Python. The targets
one by one:

| target | what it checks |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Werror` on the whole design with its checkers; Verible format check of every `.sv` file. Waivers, each with its reason, in `rtl/lint/verilator.vlt`. |
| `make test` | every cocotb bench on Verilator, fixed seeds, assertions on, random initial state; prints the measured targets (lines marked `FIGURE`). `python3 tests/run.py --list` lists the benches; `python3 tests/run.py NAME` runs one. |
| `make elab` | Yosys reads the design as synthesis does (no checkers) at RAM_BANKS 2 and 16: no latch, no combinational loop, no undriven or multiply driven net, no inferred memory. |
| `make format` | rewrites every `.sv` file in Verible's format. |
| `make pnr` | the stock OpenROAD flow on sky130hd with `flow/config.mk` (needs `$FLOW_HOME`), then `make pnr-report`; outside CI, see the known issues for its state. |
| `make pnr-report` | reads the finished layout's reports: cells, area, worst setup and hold slack at the slow and fast corners, routed nets, router DRC and antenna counts; fails on a missing or unreadable report and on any missed target. |
| `make gls` | one top-level test of the flow's synthesized netlist (`build/pnr/.../1_2_yosys.v`, or `GLS_NETLIST=...`) in Icarus with the kit's cell models, from X: every control output known after reset, then INFO, PROG_WRITE, RUN, MMIO writes on the pins, HALT, STATUS against the frame model. Needs `$PDK_ROOT` and the netlist (`make pnr`, or its synthesis step); outside CI. |
| `make mutants` | 30 deliberate one-line RTL faults, each applied to a copy of the tree under `build/mutants/` and run against its bench (`MUTANT_JOBS`, default 4); writes the table `doc/mutants.rst`. |

## Layout

| path | contents |
|---|---|
| `rtl/pkg/` | `overseer_pkg`: every named constant |
| `rtl/if/` | interfaces with modports between the units |
| `rtl/lib/` | two-flop synchronizer, reset synchronizer, 1R1W flop RAM |
| `rtl/uart/` | baud generator, UART receiver and transmitter |
| `rtl/host/` | CRC-16, frame receiver, command executor, frame transmitter, program-memory port |
| `rtl/mmio/` | MMIO registers |
| `rtl/core/` | the sequencer core and its units |
| `rtl/top/` | `overseer_seq_top`, flat ports |
| `rtl/*/check/` | checker modules with the assertions, attached with `bind` |
| `rtl/overseer_seq.f`, `rtl/overseer_seq_check.f` | file lists used by every tool |
| `tests/` | cocotb benches (`tests/<area>/benches.py`), models (`tests/model/`), shared helpers (`tests/lib/`), top-level harness (`tests/tb/`), test programs (`tests/cases/`) |
| `doc/` | the specification |
| `scripts/elab.tcl` | the Yosys elaboration check |
| `scripts/filelist.sh` | prints the sources of a file list (used by `make pnr`) |
| `scripts/mutants.py` | draws, applies and runs the deliberate faults of `make mutants`; generates `doc/mutants.rst` |
| `scripts/pnr_corners.tcl`, `scripts/pnr_report.py` | per-corner slack and net count of the layout; the report reader of `make pnr-report` |
| `tests/gls/` | the gate-level runner and test of `make gls` |
| `flow/` | OpenROAD flow settings (`config.mk`) and timing constraints (`constraint.sdc`) for `make pnr` |
| `tests/tb/sim.vlt` | simulation-only Verilator control file (nets the core benches force) |
