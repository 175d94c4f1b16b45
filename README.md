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
target). `make lint` and `make elab` are clean. `make coverage` reports line
and branch coverage of the design RTL and the test plan's cover points.
`make formal` proves the sequencer's key control properties (the "Formal"
section of `doc/verification.rst`) and the companion blocks' proofs.
`make mutants` plants 30 deliberate faults in copies of the tree: 26 killed,
2 proved equivalent by `eqy`, 2 waived with their reasons. `make gls` runs the
synthesized netlist in Icarus. The results and limits of each are in
`doc/verification.rst`. Not built yet: a signed-off layout; this and every
other open point are in the known-issues list at the end of
`doc/verification.rst`.

## Companion IP

Companion blocks are separate IPs beside the sequencer, each with its own
directory, file list, flat-port top, checkers and chapter of the
specification (`doc/companion.rst`, `doc/mmio_bridge.rst`, `doc/wdt.rst`,
`doc/icap.rst`, `doc/lockstep.rst`).
They share the register port (`rtl/regport/`) and the `rtl/lib` wrappers; the
sequencer's top does not change for them.

| block | top | file lists | does |
|---|---|---|---|
| register port | `reg_port_if` (interface) | `rtl/regport/regport.f`, `rtl/regport/check.f` | 8-bit synchronous port: address (4 to 6 bits), write and read strobes, read data in the strobe's clock |
| safe-state output driver | `overseer_safe_out` | `rtl/safe_out/safe_out.f`, `rtl/safe_out/check.f` | `OUTPUTS` (1..8, default 8) outputs with parameter safe values; settle-timed readback compare, staggered test pulses, safe state on readback or test-pulse fault, watchdog trip, lockstep error or safe request, left by a two-byte unlock with no cause active; `safe_req_n` also forces the safe values through one gate per output without a clock (chapter `doc/safe_out.rst`) |
| MMIO bridge | `mmio_bridge` | `rtl/mmio_bridge/mmio_bridge.f`, `rtl/mmio_bridge/check.f` | a sequencer program reaches up to four register ports through MMIO registers 28..31; read data and status return through the field write port, a lost field write is retried |
| windowed watchdog | `overseer_wdt` | `rtl/wdt/wdt.f`, `rtl/wdt/check.f` | counter and windows on its own `wdt_clk`; two-byte key; trips on early service, bad key, timeout; cause register, reset-request pulse, early warning, lock, freeze while halted |
| debounced input capture | `overseer_icap` | `rtl/icap/icap.f`, `rtl/icap/check.f` | `CHANNELS` (1..8, default 4) synchronized inputs, debounced in ticks of one shared 16-bit prescaler; edge select, 16-bit timestamp captures with overrun flag (old capture kept), atomic 16-bit reads, PENDING and MASK, one `irq` output per channel for the sequencer's IRQ pins |
| lockstep comparator | `lockstep_cmp` | `rtl/lockstep/lockstep.f`, `rtl/lockstep/check.f` | compares a master's outputs, delayed `DELAY` clocks, with a shadow's in up to eight groups; latches the first mismatch with a per-group syndrome; walking self-test of the compare network on command |
| lockstep sequencer pair | `overseer_seq_lockstep` | `rtl/lockstep/seq_lockstep.f`, `rtl/lockstep/seq_check.f` | two `overseer_seq_top` copies, the shadow `DELAY` clocks behind on one synchronized input stage; only the master drives the pins; every output compared in five groups |

What works, as run on this branch:

- `make lint`: Verilator `-Wall` and slang `-Werror` on `overseer_wdt` and
  `mmio_bridge` with and without their checkers (the bridge also at
  `TARGETS=1`, `RETRY_LIMIT=0`), and the Verible format check, are clean.
- `make elab`: Yosys reads both tops as synthesis does (the bridge at both
  parameter sets): no latch, combinational loop, undriven or multiply driven
  net, or inferred memory.
- Formal: `sby -f wdt_core.sby`, run in `formal/wdt/`, proves on `wdt_core`
  by k-induction, with every input free after reset, that the watchdog never
  trips without a cause, trips at every cause, records exactly the causes of
  the trip edge, and never changes them afterwards. The same properties are
  concurrent assertions in the bound checker.
- `overseer_safe_out` (`rtl/safe_out/`, `formal/safe_out/`): `make lint`
  runs Verilator `-Wall` and slang `-Werror` on it at 8 outputs with and
  without its checkers, at 3 outputs (safe value 101b) with them and at 1
  output (safe value 1) without, clean; `make elab` reads it at the same
  three parameter sets, clean. `sby -f overseer_safe_out.sby` in
  `formal/safe_out/` proves on the top by k-induction (depth 6, every pin
  free after an initial reset, safe value 0xA5) that in the safe state, and
  while `safe_req_n` or the reset forces it, every output equals its safe
  value, and that the safe state is left only by an unlock with no cause
  active; its cover task reaches the unlock, a test pulse and each fault.
  The same properties are concurrent assertions in the bound checkers. The
  proof was run on six copies with a planted fault each and failed on each.
- Formal: `sby -f bridge_seq.sby` in `formal/mmio_bridge/` proves (PDR) the
  bridge's busy bound, strobe rules, retry rule and status byte;
  `sby -f cdc_handshake.sby` in `formal/lib/` proves (PDR, two free clocks)
  that the handshake crossing delivers every load exactly once and never
  loads while the destination may sample. Each proof was also run on a copy
  with a planted fault, and failed there.
- `overseer_icap` (`rtl/icap/`, `formal/icap/`): `make lint` runs Verilator
  `-Wall` and slang `-Werror` on it at `CHANNELS` = 4 and 1 with its checkers
  and at 8 without, clean; `make elab` reads it at `CHANNELS` = 4, 1 and 8,
  clean. `sby -f overseer_icap.sby` in `formal/icap/` proves on the top by
  k-induction (depth 8, every pin free after an initial reset,
  `CHANNELS` = 4) that no interrupt comes without a capture, captures and overruns
  come only from events with the event's timestamp and level, and the
  debounce rule holds; the same properties are concurrent assertions in the
  bound checkers. The proof was run on four copies with a planted fault
  each, and failed on each.
- `make lint` and `make elab` also cover `lockstep_cmp` (with and without
  its checkers, and at `GROUPS=1 DELAY=1`) and `overseer_seq_lockstep` (at
  `DELAY` 2 and 3 with the checkers of both copies); the lint waivers of the
  pair, each with its reason, are in `rtl/lockstep/lockstep.vlt`. `make elab`
  also synthesizes the pair with the hierarchy kept (`keep_hierarchy` on both
  copies), prints each copy's cell count (about 17,350 cells each, generic
  gates, `RAM_BANKS` 2) and fails unless both copies are separate instances
  within 1% of each other.
- Formal: `sby -f lockstep_cmp.sby` and `sby -f lockstep_cmp_seq.sby`, run in
  `formal/lockstep/`, prove by k-induction on `lockstep_cmp` with its delay
  line, for two group sets, that with the shadow side equal to the master
  side of `DELAY` clocks earlier neither error output rises, COMPARING
  follows the enable rule, and the self-test injects exactly one bit inside
  the expected group. The first was also run on copies with planted faults
  and failed on each.

Tests of the companion blocks, with models written from their chapters
(`tests/model/reg_port.py`, `wdt_model.py`, `bridge_model.py`,
`icap_model.py`, `safe_out_model.py`, `lockstep_model.py`):
- `wdt_directed` and `wdt_sweep` (`tests/wdt/`): the register port and the
  COUNT read side effect, enable by register and strap, every trip cause,
  the window edges mid-tick and at exact edges, the warning point, lock,
  freeze, reset of either domain, nine clock ratios from 1:7 to 7:1 with a
  random phase, and random configurations; every output edge is compared
  with the model;
- `mmio_bridge_t4` and `mmio_bridge_t3` (`tests/bridge/`): the bridge on the
  sequencer's MMIO registers, compared with its model clock by clock: every
  command and target, BAD_CMD, OVERRUN, lost field writes, reset in a
  command, random sequences;
- `system_wdt` (`tests/system/`, harness `tb_system.sv` with `SAFE_OUT` = 0):
  the sequencer, the bridge and the watchdog running
  `tests/cases/wdt_service.asm`: a serviced loop does not trip, a stalled
  program trips LATE and an early service trips EARLY, as the model says; the
  assembler's INCLUDE against the programs' text with the files pasted in;
- `icap_c4`, `icap_c1` and `icap_c8` (`tests/icap/`, one per `CHANNELS`
  value): the register port, the interrupt latency (printed on `FIGURE`
  lines), the debounce threshold at D - 1, D and D + 1 tick clocks,
  bouncing inputs, every edge select, overrun, atomic reads across a carry,
  TIME wrap, reset in operation, all channels at once, random sequences;
  every read and every `irq` change is compared with the model clock by
  clock;
- `icap_system` (`tests/icap_system/`, harness `tb_icap_system.sv`): the
  sequencer, the bridge and
  `overseer_icap` with its `irq` on the sequencer's `irq` pins; the
  interrupt routine reads each capture through the bridge into RAM, read
  back by REG_READ and compared with the model replayed on the recorded pins
  and register-port strobes;
- `safe_out_o8`, `safe_out_o3`, `safe_out_o8_a5`, `safe_out_random_o8` and
  `safe_out_random_o3` (`tests/safe_out/`, model `tests/model/safe_out_model.py`):
  `overseer_safe_out` at its defaults (8 outputs, safe value 0), at 3 outputs
  with safe value 101b and (directed tests) at 8 outputs with 0xA5, compared with its clock-level model in every clock (`out_drive`,
  `safe_state`, every read): the register port, readback stuck on and off, a
  short between two outputs, the settle thresholds, test-pulse timing and
  stagger against the chapter's formulas, test-pulse faults, every cause alone
  and together, the asynchronous path and the reset with the clock stopped, the
  unlock rules, reset in operation, and random sequences on four fixed seeds;
- `system_safe_out` (`tests/system/`, harness `tb_system.sv` with `SAFE_OUT` =
  1): the sequencer, the bridge, the watchdog and the driver running
  `tests/cases/safe_out_wdt.asm`: the program configures and unlocks the driver
  and writes its COMMAND through the bridge; a serviced loop keeps it
  unlocked, a stalled program trips the watchdog, whose trip forces the safe
  state;
- `lockstep_cmp_default`, `lockstep_cmp_pair_groups`, `lockstep_cmp_one_bit`,
  `lockstep_cmp_random_a`, `lockstep_cmp_random_b` (`tests/lockstep/`,
  model `tests/model/lockstep_model.py`): `lockstep_cmp` at five parameter
  sets (up to 8 groups, `DELAY` 1 to 15), every output compared with the
  model in every clock: register map, enable timing around each side's
  release, latency and syndrome of a difference on either side in every
  group, self-test pass, abandon and fail paths (a forced mismatch signal),
  random sequences;
- `lockstep_pair` and `lockstep_pair_faults` (`tests/lockstep/`, harness
  `tb_overseer_seq_lockstep.sv`, BAUD_DIV 4): `overseer_seq_lockstep` runs the
  command flow and random programs against the frame and ISA models with no
  false mismatch, the self-test on the running pair, resets in operation with
  the reset table's timing; a flop inverted in each group of each copy and
  stuck outputs are detected after 1 (shadow) or `DELAY` + 1 (master) clocks
  with the group's syndrome. `lockstep_pair` (all checkers) is a known
  failure at power-up (see the chapter's known issues); `lockstep_pair_faults`
  runs every pair test without the copies' checkers and passes. The lockstep
  benches were also run, without the lockstep checkers, on copies of the RTL
  with one planted fault each (enable one clock early, injected group not
  excluded from the real mismatch, syndrome taking later mismatches, verdict
  ignoring the detection, clean clocks excluded as well, the shadow's input
  delay one clock long, the shadow's reset released one clock early) and
  failed on each; these runs are not part of `make test`.

The system harnesses wire the sequencer, its program memory and the bridge
once, in `tests/system/tb_seq_bridge.sv` (instance `u_harness`), and add the
companion blocks on its target ports; their tests share
`tests/system/system_harness.py` (program images and loading, the bridge's
RDATA, a watcher of a target port), and their programs share the bridge's
read and write routines (`tests/cases/bridge_access.asm`) and the watchdog's
(`tests/cases/wdt_routines.asm`) through the assembler's INCLUDE.

Not yet: mutation and layout runs of the companion blocks (`make coverage`
counts their RTL through their benches). Their
known issues are listed at the end of each block's chapter.

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys with yices and ABC (for `make formal`), Python 3.11.
The test command:

    make lint test elab coverage

`.ci/run` runs it as CI does: it creates `build/venv`, installs the pinned
Python packages of `tests/requirements.txt` there (cocotb 2.1.0,
cocotbext-uart 0.1.4, and pytest, which cocotb imports), checks that the tools
are on PATH, and runs the command above with that venv's Python. The targets
one by one:

| target | what it checks |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Werror` on the sequencer and on each companion top, with and without checkers; Verible format check of every `.sv` file. Waivers, each with its reason, in `rtl/lint/verilator.vlt`, and one inline in `rtl/mmio_bridge/mmio_bridge.sv` (the MMIO pins it does not read). |
| `make test` | every cocotb bench on Verilator, fixed seeds, assertions on, random initial state; prints the measured targets (lines marked `FIGURE`). `python3 tests/run.py --list` lists the benches; `python3 tests/run.py NAME` runs one. |
| `make elab` | Yosys reads the sequencer (RAM_BANKS 2 and 16) and each companion top as synthesis does (no checkers): no latch, no combinational loop, no undriven or multiply driven net, no inferred memory; and synthesizes the lockstep pair with both copies kept apart, printing their cell counts. |
| `make formal` | every task of every `formal/**/*.sby` with SymbiYosys (k-induction or PDR), four at a time, one line each with its status and time; fails on any status but PASS and on a file without a prove task. Run by `.ci/run` after the command above. |
| `make coverage` | line and branch coverage of the design RTL (no checkers, harnesses or benches), merged over every bench of the last `make test`, whole and per file, and the test plan's cover points; fails below 90 %, on an unhit cover point not named in the known issues, and on missing, stale or unparsed data. Report in `build/coverage/report.txt`, exclusions with their reasons in `tests/coverage_exclusions.txt`. |
| `make elab` | Yosys reads the sequencer (RAM_BANKS 2 and 16) and each companion top as synthesis does (no checkers): no latch, no combinational loop, no undriven or multiply driven net, no inferred memory. |
| `make format` | rewrites every `.sv` file in Verible's format. |
| `make pnr` | the stock OpenROAD flow on sky130hd with `flow/config.mk` (needs `$FLOW_HOME`), then `make pnr-report`; outside CI, see the known issues for its state. |
| `make pnr-report` | reads the finished layout's reports: cells, area, worst setup and hold slack at the slow and fast corners, routed nets, router DRC and antenna counts; fails on a missing or unreadable report and on any missed target. |
| `make gls` | one top-level test of the flow's synthesized netlist (`build/pnr/.../1_2_yosys.v`, or `GLS_NETLIST=...`) in Icarus with the kit's cell models, from X: every control output known after reset, then INFO, PROG_WRITE, RUN, MMIO writes on the pins, HALT, STATUS against the frame model. Needs `$PDK_ROOT` and the netlist (`make pnr`, or its synthesis step); outside CI. |
| `make mutants` | 30 deliberate one-line RTL faults, each applied to a copy of the tree under `build/mutants/` and run against its bench (`MUTANT_JOBS`, default 4); writes the table `doc/mutants.rst`; fails on a survivor that is neither proved equivalent by `eqy` nor waived (two at most, each with its reason) and on a run that cannot be judged. Run by `.ci/run` after `make formal`. |

CI time. Measured on this machine (8 cores) while a layout and other builds
loaded it (load average 35 to 48), so the wall times are upper bounds:
`make lint` 7 s, `make elab` 11 s, `make test` with 4 jobs 24 min 51 s,
`make coverage` 2 s. `tests/run.py` prints each bench's wall and CPU seconds
and simulated time (also in `build/sim/timings.txt`); the 47 benches take
3,014 CPU seconds in all (2,304 of them the 32 simulator builds; benches with
the same top and parameters share one), so about 6 min 20 s of `make test`
on 8 idle cores and about 25 min on 2; the longest bench (build and run)
takes 184 s. `.ci/run` adds the venv set-up. `make mutants` (run by
`.ci/run` after `make formal`, with `MUTANT_JOBS` 4) took 19 min 29 s on the
same machine under a load of 25 to 35, with 56 min of CPU time, so about half
an hour on 2 idle cores (estimated from the CPU time, not measured).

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
| `tests/tb/sim.vlt` | simulation-only Verilator control file (nets the core benches force) |
