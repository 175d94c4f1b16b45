# overseer-seq

A small sequencer for interlock and process-safety cabinets, in hand-written,
synthesizable SystemVerilog. It executes a 14-bit PIC16F-style instruction set
(after "PIC16FCORE Extended - a PIC16F microcontroller core in VHDL") in a
strict four-phase cycle, every instruction four clocks, and carries a UART
maintenance port with a framed, CRC-checked command protocol.

- Clock 36.864 MHz (sky130hd), 9.216 MIPS; UART 115200 baud 8N1 at `BAUD_DIV` 20.
- Data RAM in flops, `RAM_BANKS` x 128 bytes (1..16, default 2), one even-parity
  bit a byte, cleared by hardware after every block reset; 8-level stack;
  four IRQ pins; ten MMIO registers at 22..31; external program memory of
  2048 x 14 bits on `rom_addr`/`rom_data` with a write strobe for loading.
- Host commands: INFO, HALT, RUN, STEP, RESET_CORE, STATUS, REG_READ,
  REG_WRITE, PROG_WRITE, PROG_READ, MMIO_READ, MMIO_WRITE; every bad frame is
  answered with a NAK and leaves the block unchanged. Two hardware
  breakpoints and a halt-cause register in the debug space.

The specification is in `doc/` (start at `doc/index.rst`). The companion IP
blocks of the same family (watchdog, MMIO bridge, input capture, safe-state
outputs, lockstep comparator and sequencer pair) are described below.

## Release 1.0 status

Release 1.0 of the sequencer: every feature of the specification is in the
RTL and tested, and every release figure below meets its target, each
measured on this commit's RTL by the make target named beside it. `make pnr` takes
`overseer_seq_top` to a clean layout at both corners; `make gls` runs the
layout's synthesized netlist from X. The known-issues list at the end of
`doc/verification.rst` names no data corruption and no hang; what it lists
are test gaps and documented limits.

| figure | target (specification) | measured | make target |
|---|---|---|---|
| clocks per instruction | exactly 4, every class | 4 for byte, bit, literal, jump, return, skip, squashed slot, interrupt entry, fault; 9.216 MIPS | `make test` (`core_irq_banks1`) |
| halt latency | within one instruction | at most 4 clocks from the request (Q1 4, Q2 3, Q3 2, Q4 1); HALT frame end to request at most 2 clocks | `make test` (`core_control_banks2`, `top_halt_latency`, `top_halt_banks16_sync`) |
| glitch target | >= 99 % of frames with glitches up to 3/16 bit received, no corrupted frame executed | 1000 of 1000 frames (100 %), 0 corrupted frames executed, `BAUD_DIV` 20 | `make test` (`top_glitch_a` .. `d`) |
| baud tolerance | +/-2 % | 265 of 265 characters at -2.01 % and at +2.00 % | `make test` (`uart_rx`) |
| coverage | 90 % of lines and branches, every cover point | lines 99.9 % (1892 of 1893), branches 99.4 % (791 of 796), every file at least 99.1 % / 96.3 %; 48 of 48 cover points hit; 19 exclusions with reasons | `make coverage` |
| formal | complete proofs of the key control properties | 17 of 17 SymbiYosys tasks PASS (k-induction or PDR), sequencer and companion blocks | `make formal` |
| mutants | 30 one-line faults, at most two waived | sequencer: 27 killed, 1 proved equivalent by `eqy`, 2 waived with reasons, 0 survived; companion blocks' own draw: 10 of 10 killed | `make mutants` |
| setup / hold slack, slow corner (ss, 100 C, 1.60 V) | >= 0 at 27.127 ns | +5.384 ns / +0.715 ns | `make pnr` (`make pnr-report`) |
| setup / hold slack, fast corner (ff, -40 C, 1.95 V) | >= 0 at 27.127 ns | +18.521 ns / +0.219 ns | `make pnr` (`make pnr-report`) |
| routing | every net routed, no DRC or antenna violation | 15,769 of 15,769 nets, 0 DRC, 0 antenna | `make pnr` (`make pnr-report`) |
| area, cells | - | 211,838 um^2 of standard cells (24,329 instances with taps, fill and diodes; 15,313 cells after synthesis) on a 808.9 x 808.9 um die | `make pnr` (`make pnr-report`) |
| gate-level test | netlist from X: control outputs known after reset, INFO, PROG_WRITE + RUN, MMIO write on the pins, HALT, STATUS | passes on the layout's synthesized netlist | `make gls` |
| CI time, 8 cores | ten minutes for `lint test elab`, thirty in all | `.ci/run` 22 min 51 s in all on a clean clone with an empty HOME; `make lint` 13 s, `make test` 489 s, `make elab` 21 s: 8 min 43 s for the three | `.ci/run` |

## What works

Every unit of the specification is in RTL, wired into `overseer_seq_top` with
its bound checker, and run by `make test` at unit and top level:

- the core: all instructions of the specification's table in four clocks each,
  MOVLB banking, INDF/FSR, the SFR file, computed jumps through PCL/PCH, the
  8-level stack, four IRQ pins with vector 0x008 and RETFIE, the six faults
  (RAM parity included), run control (boot strap, HALT, RUN, STEP,
  RESET_CORE), two PC breakpoints and the halt cause;
- defined state after reset: the RAM initialization (zero with good parity,
  `RAM_BANKS` x 128 clocks, before the core can start) and reset stack
  entries;
- data RAM parity on every core operand read and host read, with the
  one-shot inversion arm that makes both error paths reachable through the
  protocol;
- the UART receiver (16x oversampling, 7-sample vote at mid-bit, false-start
  rejection, framing error, break, overrun) and transmitter;
- the frame protocol with CRC-16: all twelve commands, every NAK cause
  (NakRamParity included), inter-byte timeout, idle gap, retransmission and
  busy; REG_READ of core registers sampled in one clock; the payload buffer
  held by `cmd_exec` while it reads it;
- the ten MMIO registers with CPU > host > field priority, and the
  program-memory port for loading and reading program words while halted.

Models written from the specification give every expected value: the ISA
model (`tests/model/isa_model.py`), the frame model
(`tests/model/frame_model.py`), `binascii.crc_hqx` for the CRC and
cocotbext-uart for the line. `doc/verification.rst` has the benches, the test
plan's cover points, the formal properties, the mutation table
(`doc/mutants.rst`, generated) and the known-issues list.

## Companion IP

Companion blocks are separate IPs beside the sequencer, each with its own
directory, file list, flat-port top, checkers, chapter of the specification
(`doc/companion.rst`, `doc/mmio_bridge.rst`, `doc/wdt.rst`, `doc/icap.rst`,
`doc/safe_out.rst`, `doc/lockstep.rst`), model and benches. They share the
register port (`rtl/regport/`) and the `rtl/lib` wrappers; the sequencer's top
does not change for them.

| block | top | file lists | does |
|---|---|---|---|
| register port | `reg_port_if` (interface) | `rtl/regport/regport.f`, `rtl/regport/check.f` | 8-bit synchronous port: address (4 to 6 bits), write and read strobes, read data in the strobe's clock |
| safe-state output driver | `overseer_safe_out` | `rtl/safe_out/safe_out.f`, `rtl/safe_out/check.f` | `OUTPUTS` (1..8, default 8) outputs with parameter safe values; settle-timed readback compare, staggered test pulses, safe state on readback or test-pulse fault, watchdog trip, lockstep error or safe request, left by a two-byte unlock with no cause active; `safe_req_n` also forces the safe values through one gate per output without a clock (chapter `doc/safe_out.rst`) |
| MMIO bridge | `mmio_bridge` | `rtl/mmio_bridge/mmio_bridge.f`, `rtl/mmio_bridge/check.f` | a sequencer program reaches up to four register ports through MMIO registers 28..31; read data and status return through the field write port, a lost field write is retried |
| windowed watchdog | `overseer_wdt` | `rtl/wdt/wdt.f`, `rtl/wdt/check.f` | counter and windows on its own `wdt_clk`; two-byte key; trips on early service, bad key, timeout; cause register, reset-request pulse, early warning, lock, freeze while halted |
| debounced input capture | `overseer_icap` | `rtl/icap/icap.f`, `rtl/icap/check.f` | `CHANNELS` (1..8, default 4) synchronized inputs, debounced in ticks of one shared 16-bit prescaler; edge select, 16-bit timestamp captures with overrun flag (old capture kept), atomic 16-bit reads, PENDING and MASK, one `irq` output per channel for the sequencer's IRQ pins |
| lockstep comparator | `lockstep_cmp` | `rtl/lockstep/lockstep.f`, `rtl/lockstep/check.f` | compares a master's outputs, delayed `DELAY` clocks, with a shadow's in up to eight groups; latches the first mismatch with a per-group syndrome; walking self-test of the compare network on command |
| lockstep sequencer pair | `overseer_seq_lockstep` | `rtl/lockstep/seq_lockstep.f`, `rtl/lockstep/seq_check.f` | two `overseer_seq_top` copies, the shadow `DELAY` clocks behind on one synchronized input stage; only the master drives the pins; every output compared in five groups |

Each block is in `make lint`, `make test`, `make elab`, `make coverage`
(through its benches' file lists), `make formal` (its proofs under
`formal/<block>/`) and `make mutants` (a draw of its own, 10 faults over the
five blocks, `doc/mutants_companion.rst`). Not yet: `make pnr` lays out the
sequencer only. Their benches (`tests/wdt/`, `tests/bridge/`,
`tests/icap/`, `tests/safe_out/`, `tests/lockstep/`) compare every output with
the block's model clock by clock; the system benches (`tests/system/`,
`tests/icap_system/`) run sequencer programs that reach the blocks through
`mmio_bridge`: a serviced watchdog, a stalled and an early service that trip
it, the driver's outputs commanded and forced safe by a watchdog trip, and
input captures stored by an interrupt routine. The lockstep pair runs the
command flow and random programs with no false mismatch and detects a flop
fault in each compare group of either copy. Each block's known issues are at
the end of its chapter.

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys
with yices and ABC, eqy, Python 3.11; the OpenROAD flow and Icarus Verilog for
`make pnr` and `make gls`. The test command:

    make lint test elab coverage formal mutants

`.ci/run` runs it as CI does: it creates `build/venv`, installs the pinned
Python packages of `tests/requirements.txt` there (cocotb 2.1.0,
cocotbext-uart 0.1.4, and pytest, which cocotb imports), checks that the tools
are on PATH, and runs the command above with that venv's Python. The targets
one by one:

| target | what it checks |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Werror` on the sequencer and on each companion top, with and without checkers; Verible format check of every `.sv` file. Waivers, each with its reason, in `rtl/lint/verilator.vlt`, `rtl/lockstep/lockstep.vlt` and one inline in `rtl/mmio_bridge/mmio_bridge.sv`. |
| `make test` | every cocotb bench on Verilator, fixed seeds, assertions on, random initial state; prints the measured targets (lines marked `FIGURE`). `python3 tests/run.py --list` lists the benches; `python3 tests/run.py NAME` runs one. |
| `make elab` | Yosys reads the sequencer (RAM_BANKS 2 and 16) and each companion top as synthesis does (no checkers): no latch, no combinational loop, no undriven or multiply driven net, no inferred memory; and synthesizes the lockstep pair with both copies kept apart, printing their cell counts. |
| `make coverage` | line and branch coverage of the design RTL (no checkers, harnesses or benches), merged over every bench of the last `make test`, whole and per file, and the test plan's cover points; fails below 90 %, on an unhit cover point not named in the known issues, and on missing, stale or unparsed data. Report in `build/coverage/report.txt`. |
| `make formal` | every task of every `formal/**/*.sby` with SymbiYosys (k-induction or PDR), four at a time; fails on any status but PASS and on a file without a prove task. |
| `make mutants` | 30 deliberate one-line RTL faults in the sequencer and 10 in the companion blocks, each applied to a copy of the tree under `build/mutants/` (`build/mutants_companion/`) and run against its bench (`MUTANT_JOBS`, default 4); writes the generated tables `doc/mutants.rst` and `doc/mutants_companion.rst`; fails on a survivor that is neither proved equivalent by `eqy` nor waived (two at most, each with its reason) and on a run that cannot be judged. |
| `make pnr` | the stock OpenROAD flow on sky130hd with `flow/config.mk` and `flow/constraint.sdc` (needs `$FLOW_HOME`), then `make pnr-report`; outside CI. |
| `make pnr-report` | reads the finished layout's reports: cells, area, worst setup and hold slack at the slow and fast corners, routed nets, router DRC and antenna counts; fails on a missing or unreadable report and on any missed target. |
| `make gls` | one top-level test of the flow's synthesized netlist (`GLS_NETLIST`, default the flow's `1_2_yosys.v`) in Icarus with the kit's cell models, from X: every control output and every reset flop known after reset, then INFO, PROG_WRITE, RUN, MMIO writes on the pins, HALT, STATUS against the frame model; outside CI. |
| `make format` | rewrites every `.sv` file in Verible's format. |

CI time. `.ci/run` on a clean clone, with an empty HOME, on this machine
(8 cores, otherwise idle) took 22 min 51 s (rc 0): `make test` 489 s with 8
jobs (54 benches, 3,711 CPU seconds), `make lint` 13 s and `make elab` 21 s
(timed apart on the same tree), so 8 min 43 s for `make lint test elab`;
`make coverage` and `make formal` under a minute together, and `make mutants`
with 4 jobs (30 sequencer and 10 companion faults) most of the rest, about
13 minutes. An earlier run of the same targets with a layout beside it took
26 min 33 s. On a 2-core machine the run is estimated (from the CPU seconds,
not measured) at about one hour, inside CI's 120-minute limit.
`tests/run.py` prints each bench's wall and CPU seconds and simulated time
(also in `build/sim/timings.txt`).

## Layout

| path | contents |
|---|---|
| `rtl/pkg/` | `overseer_pkg`: every named constant |
| `rtl/if/` | interfaces with modports between the units |
| `rtl/lib/` | two-flop synchronizer, reset synchronizer, 1R1W flop RAM, four-phase handshake crossing (its checker in `rtl/lib/check/`) |
| `rtl/uart/` | baud generator, UART receiver and transmitter |
| `rtl/host/` | CRC-16, frame receiver, command executor, frame transmitter, program-memory port |
| `rtl/mmio/` | MMIO registers |
| `rtl/core/` | the sequencer core and its units |
| `rtl/top/` | `overseer_seq_top`, flat ports |
| `rtl/regport/` | companion register port: package, interface, protocol checker |
| `rtl/mmio_bridge/` | `mmio_bridge` companion block |
| `rtl/wdt/` | `overseer_wdt` companion block |
| `rtl/icap/` | `overseer_icap` companion block |
| `rtl/safe_out/` | `overseer_safe_out` companion block |
| `rtl/lockstep/` | `lockstep_cmp` companion block and the `overseer_seq_lockstep` pair |
| `rtl/*/check/` | checker modules with the assertions, attached with `bind` |
| `rtl/overseer_seq.f`, `rtl/overseer_seq_check.f` | file lists used by every tool |
| `tests/` | cocotb benches (`tests/<area>/benches.py`), models (`tests/model/`), shared helpers (`tests/lib/`), top-level harness (`tests/tb/`), system harness (`tests/system/`), test programs (`tests/cases/`) |
| `doc/` | the specification |
| `formal/wdt/`, `formal/mmio_bridge/`, `formal/lib/`, `formal/lockstep/`, `formal/icap/`, `formal/safe_out/` | SymbiYosys proofs of the companion blocks and the handshake crossing |
| `formal/core/`, `formal/core_debug/`, `formal/host_core/`, `formal/cmd_exec/`, `formal/frame_rx/`, `formal/uart_rx/`, `formal/mmio_regs/`, `formal/common/` | proof harnesses of the sequencer's units and small groups of them |
| `scripts/formal.sh` | runs the proofs for `make formal` |
| `scripts/elab.tcl` | the Yosys elaboration check |
| `scripts/filelist.sh` | prints the sources of a file list (used by `make pnr`) |
| `scripts/mutants.py` | draws, applies and runs the deliberate faults of `make mutants`; generates `doc/mutants.rst` |
| `scripts/pnr_corners.tcl`, `scripts/pnr_report.py` | per-corner slack and net count of the layout; the report reader of `make pnr-report` |
| `tests/gls/` | the gate-level runner and test of `make gls` |
| `flow/` | OpenROAD flow settings (`config.mk`) and timing constraints (`constraint.sdc`) for `make pnr` |
| `tests/tb/sim.vlt` | simulation-only Verilator control file: what cocotb may read and write |
| `tests/coverage_exclusions.txt` | every coverage exclusion with its reason |
| `tests/known_failures.txt` | failing tests that do not fail `make test`, each with its reason (none today) |
