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
outputs, lockstep comparator and sequencer pair, program-memory CRC scrubber:
release 1.1; dual-channel safety input monitor: release 1.2) are described
below.

## Release 1.0 status

Release 1.0 of the sequencer: every feature of the specification is in the
RTL and tested, and every release figure below meets its target. Every
figure was measured on this commit's RTL by the make target named beside it,
the layout by `make pnr BLOCK=seq` and the gate-level test by `make gls` on
that layout's synthesized netlist. The known-issues list at the end
of `doc/verification.rst` names no data corruption and no hang; what it lists
are test gaps and documented limits.

| figure | target (specification) | measured | make target |
|---|---|---|---|
| clocks per instruction | exactly 4, every class | 4 for byte, bit, literal, jump, return, skip, squashed slot, interrupt entry, fault; 9.216 MIPS | `make test` (`core_irq_banks1`) |
| halt latency | within one instruction | at most 4 clocks from the request (Q1 4, Q2 3, Q3 2, Q4 1); HALT frame end to request at most 2 clocks | `make test` (`core_control_banks2`, `top_halt_latency`, `top_halt_banks16_sync`) |
| glitch target | >= 99 % of frames with glitches up to 3/16 bit received, no corrupted frame executed | 1000 of 1000 frames (100 %), 0 corrupted frames executed, `BAUD_DIV` 20 | `make test` (`top_glitch_a` .. `d`) |
| baud tolerance | +/-2 % | 265 of 265 characters at -2.01 % and at +2.00 % | `make test` (`uart_rx`) |
| setup / hold slack, slow corner (ss, 100 C, 1.60 V) | >= 0 at 27.127 ns | +6.058 ns / +0.809 ns | `make pnr BLOCK=seq` (`make pnr-report`) |
| setup / hold slack, fast corner (ff, -40 C, 1.95 V) | >= 0 at 27.127 ns | +18.461 ns / +0.251 ns | `make pnr BLOCK=seq` (`make pnr-report`) |
| routing | every net routed, no DRC or antenna violation | 15,714 of 15,714 nets, 0 DRC, 0 antenna | `make pnr BLOCK=seq` (`make pnr-report`) |
| area, cells | - | 211,534 um^2 of standard cells (24,259 instances with taps, fill and diodes; 15,274 cells after synthesis) on a 808.8 x 808.8 um die | `make pnr BLOCK=seq` (`make pnr-report`) |
| gate-level test | netlist from X: control outputs known after reset, INFO, PROG_WRITE + RUN, MMIO write on the pins, HALT, STATUS | passes on the layout's synthesized netlist: 864 flops known 8 clocks and the 2,304 RAM flops 266 clocks after reset; 7.7 ms of block time in 156 s | `make gls` |

## Release 1.1 and 1.2 status: the companion blocks

Release 1.1 is the companion blocks of the sequencer (register port, MMIO
bridge, watchdog, input capture, safe-state driver, lockstep comparator and
pair, program-memory CRC scrubber), release 1.2 the dual-channel safety input
monitor. Every feature of their chapters is in the RTL and tested. Layouts:
sky130hd, 36.864 MHz (27.127 ns) on `clk` (and on `wdt_clk`), both corners,
every port with a delay, each block by `make pnr BLOCK=<block>` on this
commit's RTL; gate-level: `make gls BLOCK=<block>` on the layout's
synthesized netlist, from X, with the flop probe. The slack columns are
setup / hold; the targets are >= 0 at both corners, every net routed, no
router DRC or antenna violation. Every block meets them.

| block (`BLOCK`) | cells (instances with taps, fill, diodes) | cell area / die, um^2 | slow corner slack, ns | fast corner slack, ns | nets routed, DRC, antenna | gate-level (`make gls`) |
|---|---|---|---|---|---|---|
| `mmio_bridge` | 432 | 3,249 / 11,378 | +2.655 / +0.777 | +5.427 / +0.244 | 392 of 392, 0, 0 | passes, 44 flops known after reset |
| `overseer_wdt` (`wdt`) | 3,425 | 26,343 / 89,195 | +7.996 / +0.719 | +11.730 / +0.221 | 2,449 of 2,449, 0, 0 | passes, 380 flops known (the start and service crossing's two word registers, data without reset, excepted) |
| `overseer_icap` (`icap`) | 8,095 | 64,382 / 204,992 | +6.300 / +0.785 | +11.239 / +0.246 | 5,594 of 5,594, 0, 0 | passes, 385 flops known (the FIFO storage, unreset data, excepted) |
| `overseer_safe_out` (`safe_out`) | 2,478 | 17,223 / 59,482 | +8.344 / +0.713 | +9.552 / +0.217 | 1,918 of 1,918, 0, 0 | passes, 247 flops known |
| `lockstep_cmp` (`lockstep`) | 669 | 5,199 / 18,949 | +11.205 / +0.655 | +12.797 / +0.197 | 564 of 564, 0, 0 | passes, 100 flops known |
| `overseer_seq_lockstep` (`seq_lockstep`) | 51,127 (15,246 and 15,504 cells in the two copies) | 440,033 / 1,334,590 | +4.073 / +0.642 | +12.645 / +0.193 | 33,234 of 33,234, 0, 0 | passes, 2,097 flops known 10 clocks and the 4,608 RAM flops 268 clocks after reset; 7.7 ms of block time in 322 s |
| `overseer_rom_scrub` (`rom_scrub`) | 2,296 | 16,896 / 58,161 | +0.227 / +0.779 | +2.366 / +0.244 | 1,728 of 1,728, 0, 0 | passes, 256 flops known |
| `overseer_dualch` (`dualch`, release 1.2) | 3,250 | 22,365 / 76,710 | +8.060 / +0.785 | +11.694 / +0.246 | 2,521 of 2,521, 0, 0 | passes, 325 flops known |

The register port's same-clock read, from the same layouts (`make
pnr-report`): the bridge's constraints leave it 0.250 P to its target pins
and 0.250 P from `tgt_rdata`, at both corners, and every target's (the
watchdog, input capture, safe-state driver, `lockstep_cmp`, the lockstep pair,
the scrubber and the dual-channel monitor) 0.500 P from `reg_addr` and
`reg_read` to `reg_rdata`: one period in all.

Pass-through and asynchronous paths, from the same layouts (`make
pnr-report`): the scrubber's sequencer-to-memory path takes 3.164 ns at the
slow corner (1.024 ns fast) and its memory-to-sequencer path 0.701 ns
(0.247 ns), each within the 0.125-period (3.391 ns) budget that its
constraints give it; the safe-state driver's `safe_req_n` to `out_drive` path
takes 1.327 ns slow (0.448 ns fast) against its chapter's 10 ns.

Measured targets of the companion benches (`make test`, lines marked
`FIGURE`): a full 2,048-word scrubber pass in 8,192 clocks with gap 0, at the
block's pins and with the sequencer running (`rom_scrub_*`,
`scrub_system_*`); the input capture's event FIFO sustains one event per 5
clocks without loss with the five-read loop, one per clock with EVENT_0 read
every clock (`icap_fifo_*`); a `safe_req_n` pulse of 1 ps latched at 16
offsets across the clock in zero-delay simulation (`safe_out_*`); the
watchdog's clock monitor trips on a stopped, slow and fast `wdt_clk` at four
clock ratios (`wdt_clock_monitor`); the dual-channel monitor drops a release
in the clock after a channel leaves OK (`dualch_*`); the lockstep comparator
flags a single-flop fault of the shadow 1 clock and of the master `DELAY` + 1
clocks after it, in every compare group, with its syndrome (`lockstep_pair_faults`
at `DELAY` 3, `lockstep_cmp_*` at `DELAY` 1, 2, 3 and 15; the requirement:
within `DELAY` + 1); a reset pin falling in the hold window of an edge, each
flop it reaches taking it at that edge or the next, never gives a consumer on
another reset a half-reset group: no program-memory write, target write or
read, field write or copy of the watchdog's CAUSE that is not whole
(`top_reset_window`, `mmio_bridge_reset_window_*`, `wdt_reset_window`).

## Verification figures of this commit

| figure | target (specification) | measured | make target |
|---|---|---|---|
| coverage | 90 % of lines and branches, every cover point | sequencer and companion blocks together: lines 2,458 of 2,459, branches 1,110 of 1,114 (99.6 %); every file at least 99.1 % / 96.6 % (`frame_rx`), every companion file 100 % / 100 %; 48 of 48 cover points hit; 17 exclusions with reasons | `make coverage` |
| formal | complete proofs of the key control properties | 34 of 34 SymbiYosys tasks PASS (k-induction or PDR), sequencer and companion blocks | `make formal` |
| mutants, sequencer | 30 one-line faults, at most two waived | 25 killed, 3 proved equivalent by `eqy`, 2 waived with reasons, 0 survived (the draw's control half is new on this RTL) | `make mutants` |
| mutants, companion blocks | 30 one-line faults over the companion blocks, at least four a block, at most two waived | 30 killed, none equivalent or waived (15 control, 15 datapath, at least four in each of the seven blocks) | `make mutants` |
| CI time | 8 cores: ten minutes for `lint test elab`, thirty in all; 2 cores (`taskset -c 0,1`): 75 minutes | 2 cores: `.ci/run` 32 min 3 s on a clean clone with an empty HOME (`make test` 861 s); 8 cores: 11 min 26 s in all, `make test` 202 s, `make lint` 12 s, `make elab` 17 s (idle machine) | `.ci/run` |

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
`doc/safe_out.rst`, `doc/lockstep.rst`, `doc/rom_scrub.rst`,
`doc/dualch.rst`), model and benches. They share the
register port (`rtl/regport/`) and the `rtl/lib` wrappers; the sequencer's top
does not change for them.

| block | top | file lists | does |
|---|---|---|---|
| register port | `reg_port_if` (interface) | `rtl/regport/regport.f`, `rtl/regport/check.f` | 8-bit synchronous port: address (4 to 6 bits), write and read strobes, read data in the strobe's clock |
| safe-state output driver | `overseer_safe_out` | `rtl/safe_out/safe_out.f`, `rtl/safe_out/check.f` | `OUTPUTS` (1..8, default 8) outputs with parameter safe values; settle-timed readback compare, staggered test pulses, timers on a programmable prescaler (tick 1 to 65,536 clocks); safe state on readback or test-pulse fault, watchdog trip, lockstep error, safe request, a software request by register write, or one of `FAULT_INPUTS` (default 2) external fault inputs; left by a two-byte unlock with no cause active; `safe_req_n` forces the safe values through one gate per output without a clock, and a pulse of any width is latched by the `rtl/lib` wrapper `async_pulse_catch` (chapter `doc/safe_out.rst`) |
| MMIO bridge | `mmio_bridge` | `rtl/mmio_bridge/mmio_bridge.f`, `rtl/mmio_bridge/check.f` | a sequencer program reaches up to four register ports through MMIO registers 28..31; read data and status return through the field write port, a lost field write is retried |
| windowed watchdog | `overseer_wdt` | `rtl/wdt/wdt.f`, `rtl/wdt/check.f` | counter and windows on its own `wdt_clk`; two-byte key; trips on early service, bad key, timeout; cause register, reset-request pulse, early warning, lock, freeze while halted; a clock monitor in the `clk` domain trips `trip` with cause CLOCK on a stopped, slow or fast `wdt_clk`; register address 5 bits |
| debounced input capture | `overseer_icap` | `rtl/icap/icap.f`, `rtl/icap/check.f` | `CHANNELS` (1..8, default 4) synchronized inputs, debounced in ticks of one shared 16-bit prescaler; edge select, 16-bit timestamp captures with overrun flag (old capture kept), atomic reads, PENDING and MASK, one `irq` output per channel for the sequencer's IRQ pins; a 32-bit timebase with debug load; a sequence-of-events FIFO of `EVENT_DEPTH` (default 16) entries {channel, level, 32-bit time}, every event of a clock pushed in channel order, popped atomically, with fill count, saturating EVENT_LOST and a not-empty interrupt `event_irq` |
| lockstep comparator | `lockstep_cmp` | `rtl/lockstep/lockstep.f`, `rtl/lockstep/check.f` | compares a master's outputs, delayed `DELAY` clocks, with a shadow's in up to eight groups; latches the first mismatch with a per-group syndrome; walking self-test of the compare network on command |
| lockstep sequencer pair | `overseer_seq_lockstep` | `rtl/lockstep/seq_lockstep.f`, `rtl/lockstep/seq_check.f` | two `overseer_seq_top` copies, the shadow `DELAY` clocks behind on one synchronized input stage; only the master drives the pins; every output compared in five groups |
| program-memory CRC scrubber | `overseer_rom_scrub` | `rtl/rom_scrub/rom_scrub.f`, `rtl/rom_scrub/check.f` | bus shim between the sequencer's program-memory pins and the memory, one multiplexer level and no register on the sequencer's paths; reads one word in the Q3/Q4 clocks of each instruction slot, dropping its select in any fetch clock; CRC-32 passes over START..END, continuous with a gap or single; REF with LEARN and LOCK; latched ERROR on `crc_error` (mismatch, write while locked), MODIFIED on a program load, self-test inversion, `pass_done` (chapter `doc/rom_scrub.rst`) |
| dual-channel safety input monitor (release 1.2) | `overseer_dualch` | `rtl/dualch/dualch.f`, `rtl/dualch/check.f` | `PAIRS` (1..4, default 2) contact pairs, each input synchronized and debounced; equivalent or antivalent; discrepancy time; a demand on both channels before it arms again; automatic start or a monitored manual reset button (held between MIN and MAX, released on its falling edge); `pair_release`, latched `pair_fault`, `pair_irq`; configuration LOCK (chapter `doc/dualch.rst`) |

Each block is in `make lint`, `make test`, `make elab`, `make coverage`
(through its benches' file lists), `make formal` (its proofs under
`formal/<block>/`), `make mutants` (a draw of its own, 30 faults over the
seven blocks, at least four each, `doc/mutants_companion.rst`), `make pnr
BLOCK=<block>` and `make gls BLOCK=<block>`. Their benches (`tests/wdt/`,
`tests/bridge/`, `tests/icap/`, `tests/safe_out/`, `tests/lockstep/`,
`tests/rom_scrub/`, `tests/dualch/`) compare every output with the block's
model clock by clock; the system benches (`tests/system/`,
`tests/icap_system/`, `tests/scrub_system/`, `tests/dualch_system/`) run
sequencer programs that reach the blocks through `mmio_bridge`: a serviced
watchdog, a stalled and an early service that trip it, a stopped `wdt_clk`
found by the clock monitor; the driver's outputs commanded and forced safe by
a watchdog trip, a software request and a fault input; input captures and
the event FIFO drained by interrupt routines; the sequencer fetching through
the scrubber from both memory types while a program runs it, a corrupted
word found by the next pass and `crc_error` forcing the driver safe; a pair
fault of the dual-channel monitor forcing the driver safe. The lockstep pair
runs the whole `top_commands` module and interrupt-driven programs with no
false mismatch and detects a flop fault in each compare group of either copy.
Each block's known issues are at the end of its chapter.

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
| `make test` | every cocotb bench on Verilator, fixed seeds, assertions on, random initial state; each distinct model (top, sources, elaboration parameters) is built once and every bench that uses it runs on that build, as many at a time as `nproc` counts cores; prints the measured targets (lines marked `FIGURE`). `python3 tests/run.py --list` lists the benches; `python3 tests/run.py NAME` runs one. |
| `make elab` | Yosys reads the sequencer (RAM_BANKS 2 and 16) and each companion top as synthesis does (no checkers): no latch, no combinational loop, no undriven or multiply driven net, no inferred memory; and synthesizes the lockstep pair with both copies kept apart, printing their cell counts. |
| `make coverage` | line and branch coverage of the design RTL (no checkers, harnesses or benches), merged over every bench of the last `make test`, whole and per file, and the test plan's cover points; fails below 90 %, on an unhit cover point not named in the known issues, and on missing, stale or unparsed data. Report in `build/coverage/report.txt`. |
| `make formal` | every task of every `formal/**/*.sby` with SymbiYosys (k-induction or PDR), as many at a time as `nproc` counts cores (`FORMAL_JOBS`); fails on any status but PASS and on a file without a prove task. |
| `make mutants` | 30 deliberate one-line RTL faults in the sequencer and 30 in the companion blocks, each applied to a copy of the tree under `build/mutants/` (`build/mutants_companion/`) and run against the tests that caught it in the last generated table, then, if it survives them, against its benches, each run ending at the first failing test (`MUTANT_JOBS` at a time, default `nproc`); writes the generated tables `doc/mutants.rst` and `doc/mutants_companion.rst`; fails on a survivor that is neither proved equivalent by `eqy` nor waived (two at most, each with its reason) and on a run that cannot be judged. |
| `make pnr` | the stock OpenROAD flow on sky130hd for one block, `BLOCK=` `seq` (default), `mmio_bridge`, `lockstep`, `seq_lockstep`, `wdt`, `safe_out`, `icap`, `rom_scrub`, `dualch`: `flow/<block>/config.mk` (shared settings in `flow/common.mk`) and `flow/<block>/constraint.sdc` (needs `$FLOW_HOME`), then `make pnr-report BLOCK=`; `make pnr-all` runs every block in turn; outside CI. |
| `make pnr-report` | reads a finished layout's reports (`BLOCK=`): cells, area, worst setup and hold slack at the slow and fast corners, routed nets, router DRC and antenna counts, the pair's cells per copy, the pass-through delays, the register port's read budgets (master out + in + the slave's 0.5 P within one period, a slave within 0.5 P); fails on a missing or unreadable report section and on any missed target. |
| `make gls` | one top-level test of the block's synthesized netlist (`BLOCK=`, `GLS_NETLIST`, default the flow's `1_2_yosys.v`) in Icarus with the kit's cell models, from X: every control output and every reset flop known after reset (a flop probe generated from the netlist), then one test against the block's model (for the sequencer: INFO, PROG_WRITE, RUN, MMIO writes on the pins, HALT, STATUS against the frame model); outside CI. |
| `make format` | rewrites every `.sv` file in Verible's format. |

CI time. `.ci/run` on clean clones with an empty HOME, on 2026-12-20, on
this 8-core machine. Pinned to two CPUs (`taskset -c 0,1`): 32 min 3 s
(rc 0), of which `make test` 861 s (86 benches on 45 model builds, 1,672 CPU
seconds, 584 of them builds); a gate-level run was pinned to four other CPUs
for its first minutes, nothing else ran. On all 8 CPUs, with nothing beside
it: 11 min 26 s in all (rc 0), `make test` 202 s with 8 jobs (1,424 CPU
seconds); `make lint` 12 s and `make elab` 17 s, timed after it on the same
clone.
`tests/run.py` prints each bench's and each build's wall and CPU seconds and
simulated time (also in `build/sim/timings.txt`).

## Layout

| path | contents |
|---|---|
| `rtl/pkg/` | `overseer_pkg`: every named constant |
| `rtl/if/` | interfaces with modports between the units |
| `rtl/lib/` | two-flop synchronizer, reset synchronizer, 1R1W flop RAM, flop RAM with several write ports, four-phase handshake crossing, asynchronous pulse catcher (their checkers in `rtl/lib/check/`) |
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
| `rtl/rom_scrub/` | `overseer_rom_scrub` companion block |
| `rtl/dualch/` | `overseer_dualch` companion block (release 1.2) |
| `rtl/*/check/` | checker modules with the assertions, attached with `bind` |
| `rtl/overseer_seq.f`, `rtl/overseer_seq_check.f` | file lists used by every tool |
| `tests/` | cocotb benches (`tests/<area>/benches.py`), models (`tests/model/`), shared helpers (`tests/lib/`: cover points, line glitches, the register-port bench environment), top-level harness (`tests/tb/`), system harnesses (`tests/system/`, `tests/scrub_system/`, `tests/dualch_system/`, `tests/icap_system/`), test programs (`tests/cases/`) |
| `doc/` | the specification |
| `formal/wdt/`, `formal/mmio_bridge/`, `formal/lib/`, `formal/lockstep/`, `formal/icap/`, `formal/safe_out/`, `formal/rom_scrub/`, `formal/dualch/` | SymbiYosys proofs of the companion blocks and the handshake crossing |
| `formal/core/`, `formal/core_debug/`, `formal/host_core/`, `formal/cmd_exec/`, `formal/frame_rx/`, `formal/uart_rx/`, `formal/mmio_regs/`, `formal/common/` | proof harnesses of the sequencer's units and small groups of them |
| `scripts/formal.sh` | runs the proofs for `make formal` |
| `scripts/elab.tcl` | the Yosys elaboration check |
| `scripts/filelist.sh` | prints the sources of a file list (used by `make pnr`) |
| `scripts/mutants.py` | draws, applies and runs the deliberate faults of `make mutants`; generates `doc/mutants.rst` and `doc/mutants_companion.rst` |
| `scripts/pnr_corners.tcl`, `scripts/pnr_report.py` | per-corner slack and net count of the layout; the report reader of `make pnr-report` |
| `tests/gls/` | the gate-level runner of `make gls`, its block table (`blocks.py`) and one test per block |
| `flow/` | OpenROAD flow settings shared by every block (`common.mk`) and per block (`flow/<block>/config.mk`), with each block's timing constraints (`flow/<block>/constraint.sdc`), for `make pnr` |
| `tests/tb/sim.vlt` | simulation-only Verilator control file: what cocotb may read and write |
| `tests/coverage_exclusions.txt` | every coverage exclusion with its reason |
| `tests/known_failures.txt` | failing tests that do not fail `make test`, each with its reason (none today) |
