"""make mutants: deliberate one-line faults in copies of the tree, each run against its bench.

Candidate lines are the statements of the design's RTL (file lists below; no packages,
interfaces, checkers, declarations or comments), split into control and datapath. shuf draws
the lines from a fixed seed, so the draw is re-made the same way after the RTL changes. Each
fault goes into its own copy under build/mutants/<n>/; the product is never modified. A fault
runs the tests that caught it in the table as last generated first, and its benches' tests only
if it survives them; each run ends at its first failing test.

The companion blocks' draw (--companions) is stratified by block, so that every block gets
at least four faults: for each class, shuf (same seed) first draws COMPANION_PER_BLOCK_CLASS
lines within each block, then the rest of the class across all blocks from the lines not
yet drawn. A fault may name several benches, run in turn up to the first that fails.
"""

import argparse
import os
import random
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
WORK = REPO / "build" / "mutants"
TABLE = REPO / "doc" / "mutants.rst"
SEED = 2026
PER_CLASS = 15  # control and datapath
PER_BLOCK_CLASS = 0  # the sequencer's draw is not stratified by unit
FILE_LISTS = ["rtl/overseer_seq.f"]  # the companion blocks have their own draw (--companions)
BENCH_OF_DIR = {}  # a bench for every file under a folder
SKIPPED_FILES = re.compile(r"^rtl/(pkg|if)/|_if\.sv$")  # packages and interfaces only

# The shortest bench that exercises each unit: "bench" or "bench::test,test".
FRAME_TESTS = "top_commands::test_worked_examples,test_every_command"
BENCH_OF = {
    "rtl/lib/sync_2ff.sv": "uart_rx",
    "rtl/lib/reset_sync.sv": "core_control_banks2",
    "rtl/lib/ram_1r1w_flop.sv": "core_isa_banks1",
    "rtl/uart/baud_gen.sv": "uart_baud_div20",
    "rtl/uart/uart_rx.sv": "uart_rx",
    "rtl/uart/uart_tx.sv": "uart_tx",
    "rtl/host/crc16.sv": "crc16",
    "rtl/host/frame_rx.sv": "top_commands::test_worked_examples,test_nak_frame_checks,"
                            "test_nak_framing_break_timeout,test_nak_timeout",
    "rtl/host/cmd_exec.sv": "top_commands::test_worked_examples,test_every_command,"
                            "test_step_and_run_program,test_nak_bad_argument,"
                            "test_nak_core_running_and_faulted,test_nak_busy,test_retransmission,"
                            "test_read_ends_retransmission",
    "rtl/host/frame_tx.sv": FRAME_TESTS,
    "rtl/host/prog_mem_port.sv": FRAME_TESTS,
    "rtl/core/core_ports.sv": FRAME_TESTS,
    "rtl/top/overseer_seq_top.sv": FRAME_TESTS,
    "rtl/mmio/mmio_regs.sv": "mmio_regs",
    "rtl/core/irq_ctrl.sv": "core_irq_banks1 core_irq_halted_banks1",
    "rtl/core/run_ctrl.sv": "core_control_banks2",
    "rtl/core/phase_gen.sv": "core_control_banks2",
}
CORE_BENCH = "core_isa_banks1"  # the other units of rtl/core/

# The companion blocks' own draw (--companions): one design list per block (the block is
# named by the list's folder; a library wrapper belongs to the block whose list names it),
# the shared sequencer library left to the sequencer's draw, and the benches of each file:
# "bench", "bench::test,test", or several of these separated by spaces, run in turn until
# one fails. The driver's bench is the one at safe value 0xA5, so that both gate kinds of its
# safe path exist; the input capture's FIFO and timebase need the FIFO bench beside the
# release 1.0 one (both are built at CHANNELS 4, so they share one build).
COMPANION_LISTS = ["rtl/wdt/wdt.f", "rtl/mmio_bridge/mmio_bridge.f", "rtl/icap/icap.f",
                   "rtl/safe_out/safe_out.f", "rtl/lockstep/seq_lockstep.f",
                   "rtl/rom_scrub/rom_scrub.f", "rtl/dualch/dualch.f"]
COMPANION_SKIPPED = re.compile(r"^rtl/(pkg|if|regport|core|host|uart|mmio|top)/|_if\.sv$|_pkg\.sv$"
                               r"|^rtl/lib/(sync_2ff|reset_sync|ram_1r1w_flop)\.sv$")
COMPANION_PER_CLASS = 15
# The stratified draw: this many lines of each class from every block first.
COMPANION_PER_BLOCK_CLASS = 2
# Benches of one block with the same parameters share one build and are named together.
WDT_BENCHES = "wdt_directed wdt_clock_monitor"
ICAP_BENCHES = "icap_c4 icap_fifo_c4"
ICAP_FIFO_BENCHES = "icap_fifo_c4 icap_c4"
COMPANION_BENCH_OF = {
    # The unit bench and the watchdog's reset benches are the ones that cut transfers by resets.
    "rtl/lib/cdc_handshake.sv": "cdc_handshake wdt_reset wdt_handover " + WDT_BENCHES,
    "rtl/wdt/wdt_clock_mon.sv": "wdt_clock_monitor wdt_directed",
    "rtl/lib/ram_1rnw_flop.sv": ICAP_FIFO_BENCHES,
    "rtl/icap/icap_fifo.sv": ICAP_FIFO_BENCHES,
    "rtl/icap/icap_timebase.sv": ICAP_FIFO_BENCHES,
    "rtl/lib/async_pulse_catch.sv": "safe_out_o8_a5",
    "rtl/lockstep/overseer_seq_lockstep.sv": "lockstep_pair_faults",
}
COMPANION_BENCH_OF_DIR = {"rtl/wdt/": WDT_BENCHES, "rtl/mmio_bridge/": "mmio_bridge_t4",
                          "rtl/icap/": ICAP_BENCHES, "rtl/safe_out/": "safe_out_o8_a5",
                          "rtl/lockstep/": "lockstep_cmp_pair_groups",
                          "rtl/rom_scrub/": "rom_scrub_async rom_scrub_sync",
                          "rtl/dualch/": "dualch_p2"}
# Companion survivors proved equivalent or waived (at most two), as EQUIVALENT and WAIVED.
# eqy proves a companion fault on the top of its block (the first list that names its file).
COMPANION_TOPS = {"rtl/wdt/wdt.f": "overseer_wdt",
                  "rtl/mmio_bridge/mmio_bridge.f": "mmio_bridge",
                  "rtl/icap/icap.f": "overseer_icap",
                  "rtl/safe_out/safe_out.f": "overseer_safe_out",
                  "rtl/lockstep/seq_lockstep.f": "overseer_seq_lockstep",
                  "rtl/rom_scrub/rom_scrub.f": "overseer_rom_scrub",
                  "rtl/dualch/dualch.f": "overseer_dualch"}
COMPANION_EQUIVALENT = {
    ("rtl/wdt/wdt_regs.sv", "status_byte                   = '0;",
     "status_byte                   = '1;"):
        "the default of STATUS, whose eight bits are all assigned after it (the "
        "specification's STATUS table)",
}
COMPANION_WAIVED = {}
# Faults whose unit bench misses them, by file and old text: the sharper bench that runs.
BENCH_OVERRIDE = {
    # The skip-and-interrupt resume PC: only the interrupt bench ends a skip with an entry.
    ("rtl/core/pc_stack.sv", "assign after_skipped_pc = next_pc + 1'b1;"): "core_irq_banks1",
}
# Survivors proved equivalent or waived, by (file, old text, new text): the reason.
EQUIVALENT = {  # each is proved again by eqy on the whole top when it survives
    ("rtl/core/decoder.sv", "default: dec.undefined = 1'b1;", "default: dec.undefined = 1'b0;"):
        "the default arm of a case that lists all four values of the 2-bit class",
    ("rtl/host/cmd_exec.sv", "respond_status = StatusAck;", "respond_status = '0;"):
        "StatusAck is 0: the same value",
    ("rtl/uart/uart_rx.sv", "sample_idx_d = SampleParked;", "sample_idx_d = '0;"):
        "SampleParked is 0: the same value",
}
WAIVED = {  # at most two
    ("rtl/host/cmd_exec.sv", "ram_wdata_d = ram_wdata_q;", "ram_wdata_d = '1;"):
        "the held value is used only in the clock after the REG_WRITE executes, and the host's "
        "RAM write is always granted in that clock: REG_WRITE needs a halted core, and no frame "
        "completes during the RAM initialization after reset (the specification's Initialization "
        "after reset); a sequential proof is not in this harness",
    ("rtl/host/frame_tx.sv", "default:     next_byte = '0;", "default:     next_byte = '1;"):
        "the default arm covers TX_IDLE and TX_DRAIN, where neither the output byte nor the CRC "
        "loads next_byte, and the seven unused codes of the 4-bit state, which reset and the "
        "state machine never enter; eqy's induction starts from any state, so it cannot use "
        "that, and a proof from reset is not in this harness",
}

CONTROL_FILES = ("decoder.sv", "run_ctrl.sv", "phase_gen.sv", "irq_ctrl.sv", "reset_sync.sv")
DATAPATH_FILES = ("alu.sv", "crc16.sv", "ram_1r1w_flop.sv", "sync_2ff.sv")
CONTROL_NAME = re.compile(r"fault|count|_left|index|idx|pending|busy|\bis_|_is_|has_|_ok\b"
                          r"|_ok_[dq]\b|valid|ready|strobe|_req|clear|enable|_en\b|write_\w+$")
DATA_NAME = re.compile(r"data|result|sum|operand|shift|crc|byte|payload|addr|pc|w_q|value|mask"
                       r"|buf|seq|length|code|intreg|stack|register|storage|status|fsr|bank"
                       r"|arg|word|insn|target|carry|zero|negative|overflow|decimal|bit\b")
DECLARATION = re.compile(r"^\s*(module|endmodule|import|input|output|inout|logic|localparam|"
                         r"parameter|typedef|genvar|for\b|always|end\b(?! else if)|endcase|begin|"
                         r"default: ;|"
                         r"\)|\.|\(\*|[\w:]+ \w+;|\w+\s*[,;]$|\$)")
SWAP = {"==": "!=", "!=": "==", "&&": "||", "||": "&&", "&": "|", "|": "&", "^": "&",
        "+": "-", "-": "+", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
BINARY = re.compile(r"(?<= )(==|!=|&&|\|\||<=|>=|<|>|\+|-|&|\||\^)(?= )")
LITERAL = re.compile(r"(\d+)'([bdh])([0-9a-fA-F_]+)|'([01])\b")


def sh(command, **kwargs):
    return subprocess.run(command, cwd=REPO, capture_output=True, text=True, check=True, **kwargs)


def listed_files():
    files = []
    for file_list in FILE_LISTS:
        files += sh(["scripts/filelist.sh", file_list]).stdout.split()
    return files


def design_files():
    return [path for path in listed_files() if not SKIPPED_FILES.search(path)]


def enum_signals():
    """Names declared with an enumerated type: a stuck value would need a cast."""
    names = set()
    for path in (REPO / "rtl").rglob("*.sv"):
        names |= set(re.findall(r"^\s*\w+_e\s+(\w+)\s*;", path.read_text(), re.M))
    return names


ENUMS = enum_signals()


def code_of(line):
    return line.split("//")[0].rstrip()


def depth0(text, start, end):
    """True when text[start:end] lies outside every bracket and brace."""
    depth = 0
    for char in text[:start]:
        depth += char in "[{"
        depth -= char in "]}"
    return depth == 0


def region(code):
    """(start, end) of the part of a statement a fault may change: an if condition, or the
    right-hand side of an assignment; None for other lines."""
    condition = re.match(r"^\s*(?:end\s+else\s+|else\s+)?if \(", code)
    if condition:
        return condition.end() - 1, code.rfind(")") + 1
    assignment = re.search(r"(?<![<>=!])(<=|=)(?!=)\s", code)
    if assignment and not code.lstrip().startswith(("case", "unique")):
        return assignment.end(), len(code)
    return None


def mutations(code, continuation):
    """Every fault of the operator set that applies to one line: (operator, new code)."""
    found = []
    span = (0, len(code)) if continuation else region(code)
    if span is None:
        return found
    start, end = span
    head = code[:start]
    body = code[start:end]
    tail = code[end:]
    if re.match(r"^\s*(?:end\s+else\s+|else\s+)?if \(", code) \
            and body.count("(") == body.count(")"):
        found.append(("invert condition", f"{head}(!{body}){tail}"))
    for match in BINARY.finditer(body):
        if depth0(body, match.start(), match.end()):
            new = body[:match.start()] + SWAP[match.group(1)] + body[match.end():]
            found.append(("swap operator", head + new + tail))
    for match in LITERAL.finditer(body):
        if match.group(4):
            new_literal = "'1" if match.group(4) == "0" else "'0"
        else:
            width, base, digits = int(match.group(1)), match.group(2), match.group(3)
            value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base])
            new_value = (value + 1) % (1 << width) if width > 1 or value == 0 else 0
            digit_format = {"b": "b", "d": "d", "h": "x"}[base]
            new_literal = f"{width}'{base}{new_value:{digit_format}}"
        found.append(("constant by one", head + body[:match.start()] + new_literal
                      + body[match.end():] + tail))
    for match in re.finditer(r"[!~](?!=)", body):
        found.append(("drop negation", head + body[:match.start()] + body[match.end():]
                      + tail))
    statement = re.fullmatch(r"(.*?(?<![<>=!])(?:<=|=) )(.+);", code)
    target = statement and re.search(r"(\w+)(\[[^=]*\])?\s*(<=|=) $", statement.group(1))
    if statement and not continuation and not LITERAL.fullmatch(statement.group(2).strip()) \
            and not (target and target.group(1) in ENUMS):
        found.append(("stick", f"{statement.group(1)}'{random.Random(code).choice('01')};"))
    if continuation and re.match(r"^\s*(\||&|\|\||&&) ", code) and not code.rstrip().endswith(";"):
        found.append(("drop term", ""))
    return [(operator, new) for operator, new in found if new != code]


def candidates():
    """(file, line number, text, class, continuation) of every line a fault may go on."""
    result = []
    for path in design_files():
        lines = (REPO / path).read_text().splitlines()
        name = Path(path).name
        statement_lhs = None  # left-hand side of an assignment continued on the next lines
        depth = 0
        reset_depth = None  # block depth of the reset branch being read
        for number, line in enumerate(lines, 1):
            code = code_of(line)
            line_depth = depth
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if reset_depth is not None and min(depth, line_depth) <= reset_depth:
                reset_depth = None
            if re.match(r"^\s*if \(rst\b", code):
                reset_depth = line_depth
                in_reset = False
            else:
                in_reset = reset_depth is not None
            continuation = statement_lhs is not None
            if continuation:
                lhs = statement_lhs
                if code.endswith(";"):
                    statement_lhs = None
            else:
                if not code.strip() or DECLARATION.match(code) or "begin : g_" in code:
                    continue
                if region(code) is None:
                    continue
                target = re.match(r"^\s*(?:assign\s+|[\w, ]+:\s+)?([\w.\[\]]+)", code)
                lhs = target.group(1) if target else ""
                if not re.match(r"^\s*(end\s+)?(else\s+)?if \(", code) and not code.endswith(";"):
                    statement_lhs = lhs
            # Observation points and lint sinks are not design logic.
            # Reset values are not drawn (see the table's preamble).
            if in_reset or re.match(r"(\w+\.)?(obs_|unused_)", lhs) \
                    or not mutations(code, continuation):
                continue
            is_condition = re.match(r"^\s*(end\s+)?(else\s+)?if \(", code)
            if name in CONTROL_FILES:
                kind = "control"
            elif name in DATAPATH_FILES:
                kind = "datapath"
            elif is_condition or CONTROL_NAME.search(lhs) or not DATA_NAME.search(lhs):
                kind = "control"
            else:
                kind = "datapath"
            result.append((path, number, line, kind, continuation))
    return result


def shuf(keys, count):
    """count of keys by shuf, from a keystream seeded by SEED, as the coreutils manual
    suggests: a periodic source such as the output of yes draws lines in clusters."""
    if count <= 0:
        return []
    return subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(openssl enc -aes-256-ctr "
                       f"-pass pass:{SEED} -nosalt </dev/zero 2>/dev/null)"],
        input="\n".join(keys) + "\n", capture_output=True, text=True, check=True,
    ).stdout.split()


def block_of():
    """The block of each design file: the folder of the first file list that names it."""
    blocks = {}
    for file_list in FILE_LISTS:
        for path in sh(["scripts/filelist.sh", file_list]).stdout.split():
            blocks.setdefault(path, Path(file_list).parent.name)
    return blocks


def block_quotas(every):
    """The stratified draw's quota of each block and class: PER_BLOCK_CLASS lines of each
    class, a class short of lines made up from the block's other class."""
    blocks = block_of()
    available = {}
    for path, _, _, kind, _ in every:
        counts = available.setdefault(blocks[path], {"control": 0, "datapath": 0})
        counts[kind] += 1
    quotas = {}
    for block in dict.fromkeys(blocks.values()):
        counts = available.get(block, {"control": 0, "datapath": 0})
        base = {kind: min(PER_BLOCK_CLASS, counts[kind]) for kind in counts}
        quota = {kind: min(counts[kind], base[kind] + PER_BLOCK_CLASS - base[other])
                 for kind, other in (("control", "datapath"), ("datapath", "control"))}
        if sum(quota.values()) < 2 * PER_BLOCK_CLASS:
            sys.exit(f"mutants: block {block} has {sum(counts.values())} candidate lines, "
                     f"fewer than {2 * PER_BLOCK_CLASS}")
        quotas[block] = quota
    return blocks, quotas


def draw():
    """The faults: PER_CLASS lines of each class by shuf from SEED, one fault per line.
    With PER_BLOCK_CLASS (the companion draw), stratified: first shuf within each block and
    class (the block's quota), then the rest of each class by shuf across all blocks from the
    lines not yet drawn."""
    faults = []
    every = candidates()
    if PER_BLOCK_CLASS:
        blocks, quotas = block_quotas(every)
    for kind in ("control", "datapath"):
        keys = [f"{path}:{number}" for path, number, _, line_kind, _ in every if line_kind == kind]
        if not PER_BLOCK_CLASS:
            drawn = shuf(keys, PER_CLASS)
        else:
            drawn = []
            for block, quota in quotas.items():
                drawn += shuf([key for key in keys if blocks[key.split(":")[0]] == block],
                              quota[kind])
            if len(drawn) > PER_CLASS:
                sys.exit(f"mutants: the block quotas take {len(drawn)} {kind} lines, "
                         f"more than {PER_CLASS}")
            drawn += shuf([key for key in keys if key not in drawn], PER_CLASS - len(drawn))
        for key in drawn:
            path, number, line, _, continuation = next(
                entry for entry in every if f"{entry[0]}:{entry[1]}" == key)
            # The operator is chosen from the line's own text, so it does not move when
            # other lines change.
            options = mutations(code_of(line), continuation)
            chooser = random.Random(f"{SEED}:{path}:{line.strip()}")
            operator = chooser.choice(sorted({operator for operator, _ in options}))
            new = chooser.choice([new for name, new in options if name == operator])
            comment = line[len(code_of(line)):]
            new_line = new + comment if new else ""
            bench = BENCH_OVERRIDE.get((path, line.strip()), BENCH_OF.get(path))
            if bench is None and path.startswith("rtl/core/"):
                bench = CORE_BENCH
            for folder, folder_bench in BENCH_OF_DIR.items():
                if bench is None and path.startswith(folder):
                    bench = folder_bench
            if bench is None:
                sys.exit(f"mutants: no bench named for {path} in BENCH_OF")
            faults.append(dict(path=path, number=number, kind=kind, operator=operator,
                               old=line, new=new_line, bench=bench))
    for index, fault in enumerate(faults, 1):
        fault["index"] = index
    return faults


def make_copy(folder, fault=None):
    if folder.exists():
        shutil.rmtree(folder)
    tracked = sh(["git", "ls-files", "--cached", "--others", "--exclude-standard"]).stdout
    for relative in tracked.split("\n"):
        if relative and (REPO / relative).is_file():
            (folder / relative).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(REPO / relative, folder / relative)
    if fault:
        target = folder / fault["path"]
        lines = target.read_text().split("\n")
        assert lines[fault["number"] - 1] == fault["old"], "the drawn line moved"
        lines[fault["number"] - 1] = fault["new"]
        target.write_text("\n".join(lines))


def known_failures():
    path = REPO / "tests" / "known_failures.txt"
    return {line.split()[0] for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#")}


def run_bench(folder, spec, timeout_s, results=None):
    """Run one bench, or some of its tests, in a copy, stopping at the first failing test:
    (verdict, note, seconds), the verdict "pass", "fail", "build error", "time-out" or
    "crash"; the note of a failure names the test that failed. results: a folder of its own
    for the bench's results, for runs of one bench side by side in one copy."""
    bench, _, tests = spec.partition("::")
    build = (results or folder / "build" / "sim") / bench
    environment = dict(os.environ)
    if results:
        environment["SIM_RESULTS_DIR"] = str(results)
    environment.pop("COCOTB_TEST_FILTER", None)
    if tests:
        environment["COCOTB_TEST_FILTER"] = r"\.(" + "|".join(tests.split(",")) + ")$"
    # The Verilator runtime library of every copy's builds is compiled once; each fault's
    # build gets one core.
    environment["SIM_RUNTIME_DIR"] = str(REPO / "build" / "sim" / "runtime")
    environment["SIM_BUILD_JOBS"] = "1"
    listed = {key for key in known_failures() if key.startswith(f"{bench}::")}
    if not listed:  # a listed failure must not end the run of the other tests
        environment["COCOTB_MAX_FAILURES"] = "1"
    started = time.monotonic()
    try:
        completed = subprocess.run(
            [sys.executable, "tests/run.py", bench, "--jobs", "1"], cwd=folder, env=environment,
            capture_output=True, text=True, timeout=timeout_s, check=False)
    except subprocess.TimeoutExpired:
        return "time-out", f"no verdict within {timeout_s} s", time.monotonic() - started
    elapsed = time.monotonic() - started
    results = build / "results.xml"
    if results.is_file():
        cases = list(ElementTree.parse(results).getroot().iter("testcase"))
        # In the order they ran: after the first failure cocotb scores the rest failed too.
        failed = [case.get("name") for case in cases
                  if case.find("failure") is not None or case.find("error") is not None]
        failed = [name for name in failed if f"{bench}::{name}" not in listed]
        ran = [case.get("name") for case in cases]
        if not ran or (tests and sorted(ran) != sorted(tests.split(","))):
            return "crash", f"tests run: {ran}", elapsed
        return ("fail", failed[0], elapsed) if failed else ("pass", "", elapsed)
    log = (build / "test.log").read_text(errors="replace") if (build / "test.log").is_file() else ""
    if not log:
        return "build error", (completed.stdout + completed.stderr)[-300:], elapsed
    if re.search(r"Assertion failed|%Error|\$stop|\$fatal", log):
        return "fail", "a checker stopped the simulation", elapsed
    return "crash", (completed.stdout + completed.stderr)[-300:], elapsed


def previous_killers():
    """(file, old text, new text) -> "bench::test,..." of the faults the table (as last
    generated) names as killed, with the tests that caught them."""
    killers = {}
    if not TABLE.is_file():
        return killers
    rows = re.findall(r"^   \* - (.*)\n((?:     - .*\n)+)", TABLE.read_text(), re.M)
    for first, rest in rows[1:]:
        values = [first] + re.findall(r"^     - (.*)$", rest, re.M)
        if len(values) != 8 or values[7] != "killed" or "::" not in values[6]:
            continue
        bench, _, names = values[6].partition("::")
        tests = [name.strip() for name in names.split(",")]
        if all(re.fullmatch(r"\w+", name) for name in tests):
            path = "rtl/" + values[1].rpartition(":")[0]
            killers[(path, values[4], values[5])] = f"{bench}::{','.join(tests)}"
    return killers


def first_spec(fault, killers):
    """The tests that killed this fault last time, when they are tests of one of its benches
    now."""
    found = killers.get((fault["path"], cell(fault["old"]), cell(fault["new"])))
    if not found:
        return None
    for spec in fault["bench"].split():
        bench, _, tests = spec.partition("::")
        if found.partition("::")[0] != bench:
            continue
        names = found.partition("::")[2].split(",")
        if tests and not set(names) <= set(tests.split(",")):
            return None
        return found if found != spec else None
    return None


def proved_equivalent(folder, path):
    """eqy on overseer_seq_top (a companion fault: on its block's top), the clean copy
    against the faulty one."""
    top, paths = "overseer_seq_top", listed_files()
    if FILE_LISTS == COMPANION_LISTS:
        top, paths = next((COMPANION_TOPS[name], listed)
                          for name in FILE_LISTS
                          for listed in [sh(["scripts/filelist.sh", name]).stdout.split()]
                          if path in listed)

    def design(root):
        # Packages and interfaces too: they are not drawn from, but the design needs them.
        files = " ".join(str(root / path) for path in paths)
        return f"read_slang {files} --top {top}\nprep -top {top}\nmemory_map\n"
    config = folder / "equivalence.eqy"
    config.write_text(f"[gold]\n{design(WORK / 'clean')}\n[gate]\n{design(folder)}\n"
                      "[strategy sat]\nuse sat\ndepth 5\n")
    completed = subprocess.run(["eqy", "-f", str(config), "-d", str(folder / "eqy")],
                               capture_output=True, text=True, check=False)
    return completed.returncode == 0 and "Successfully proved designs equivalent" in (
        completed.stdout + completed.stderr)


def judge(fault, outcome):
    key = (fault["path"], fault["old"].strip(), fault["new"].strip())
    verdict, note, _ = outcome
    if verdict == "fail":
        return "killed", note
    if verdict == "pass":
        if key in EQUIVALENT:
            if proved_equivalent(WORK / str(fault["index"]), fault["path"]):
                return "equivalent", f"proved by eqy: {EQUIVALENT[key]}"
            return "SURVIVED", f"eqy did not prove it equivalent ({EQUIVALENT[key]})"
        if key in WAIVED:
            return "waived", WAIVED[key]
        return "SURVIVED", ""
    return "UNJUDGED", f"{verdict}: {note}"


def cell(text):
    return "``" + text.strip().replace("`", "'") + "``" if text.strip() else "(line removed)"


def write_table(faults):
    rows = [[str(fault["index"]), f"{fault['path'].removeprefix('rtl/')}:{fault['number']}",
             fault["kind"], fault["operator"], cell(fault["old"]), cell(fault["new"]),
             fault["caught_by"].partition("::")[0] + "::" + fault["note"]
             if fault["result"] == "killed" and fault["note"] else fault["bench"],
             fault["result"] + ("" if fault["result"] == "killed" else f" ({fault['note']})"
                                if fault["note"] else "")] for fault in faults]
    header = ["#", "file:line", "class", "operator", "old text", "new text",
              "test that catches it", "result"]
    killed = sum(fault["result"] == "killed" for fault in faults)
    lines = [".. Generated by scripts/mutants.py (make mutants); do not edit by hand.", "",
             "These are deliberate test faults. Each one was applied to its own copy of the",
             f"tree under ``{WORK.relative_to(REPO)}/``, never to the product RTL, and "
             f"{'its benches were' if PER_BLOCK_CLASS else 'its bench was'} run",
             f"there. Seed {SEED}, {PER_CLASS} control and {PER_CLASS} datapath lines;",
             f"{killed} of {len(faults)} faults killed.", "",
             ".. list-table:: Deliberate test faults and the tests that catch them",
             "   :header-rows: 1", ""]
    if PER_BLOCK_CLASS:
        blocks = block_of()
        per_block = {}
        for fault in faults:
            counts = per_block.setdefault(blocks[fault["path"]], {"control": 0, "datapath": 0})
            counts[fault["kind"]] += 1
        at = lines.index(".. list-table:: Deliberate test faults and the tests that catch them")
        lines[at:at] = [
            "The draw is stratified by block: shuf, from the same keystream, first draws",
            f"{PER_BLOCK_CLASS} control and {PER_BLOCK_CLASS} datapath lines within each block "
            "(a block short of",
            "lines of one class makes them up from its other class), then the rest of each",
            "class across all blocks from the lines not yet drawn. A library wrapper counts",
            "with the block whose file list names it. A fault that names several benches",
            "runs them in turn, up to the first that fails. Lines per block (control +",
            "datapath): " + ", ".join(f"{block} {counts['control']} + {counts['datapath']}"
                                      for block, counts in per_block.items()) + ".", ""]
    for row in [header] + rows:
        lines.append(f"   * - {row[0]}")
        lines += [f"     - {value}" for value in row[1:]]
    TABLE.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--list", action="store_true", help="print the draw, run nothing")
    parser.add_argument("--timeout-factor", type=float, default=4.0,
                        help="a fault's wall-clock limit, in times its bench's clean run")
    parser.add_argument("--companions", action="store_true",
                        help="the companion blocks' draw and table instead of the sequencer's")
    args = parser.parse_args()
    if args.companions:
        global FILE_LISTS, SKIPPED_FILES, PER_CLASS, BENCH_OF, TABLE, WORK
        global PER_BLOCK_CLASS, EQUIVALENT, WAIVED
        FILE_LISTS, SKIPPED_FILES = COMPANION_LISTS, COMPANION_SKIPPED
        PER_CLASS, BENCH_OF = COMPANION_PER_CLASS, COMPANION_BENCH_OF
        PER_BLOCK_CLASS = COMPANION_PER_BLOCK_CLASS
        EQUIVALENT, WAIVED = COMPANION_EQUIVALENT, COMPANION_WAIVED
        BENCH_OF_DIR.update(COMPANION_BENCH_OF_DIR)
        TABLE, WORK = REPO / "doc" / "mutants_companion.rst", REPO / "build" / "mutants_companion"
    faults = draw()
    if args.list:
        for fault in faults:
            print(f"{fault['index']:2d} {fault['kind']:8s} {fault['path']}:{fault['number']} "
                  f"[{fault['operator']}] {fault['bench']}\n   - {fault['old'].strip()}\n"
                  f"   + {fault['new'].strip()}")
        return 0
    # Each fault runs first the tests that killed it last time (the table names them), then,
    # if it survives them, its benches' tests in turn; each stops at the first failing test.
    # Every such run is made once on an unmodified copy first: its tests must pass on the
    # product, and its time sets the fault's wall-clock limit.
    killers = previous_killers()
    for fault in faults:
        fault["specs"] = [spec for spec in [first_spec(fault, killers)] + fault["bench"].split()
                          if spec]
    clean_specs = sorted({spec for fault in faults for spec in fault["specs"]})
    make_copy(WORK / "clean")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        clean = dict(zip(clean_specs, pool.map(
            lambda spec: run_bench(WORK / "clean", spec, 3600,
                                   WORK / "clean" / "build" / "runs" / str(clean_specs.index(spec))),
            clean_specs)))
        broken = {spec: outcome for spec, outcome in clean.items() if outcome[0] != "pass"}
        # Last time's killing tests that do not pass as a run of their own (renamed, or
        # depending on the tests before them) are left out; the benches' tests must pass.
        for fault in faults:
            fault["specs"] = [spec for spec in fault["specs"]
                              if spec not in broken or spec in fault["bench"].split()]
        broken = {spec: outcome for spec, outcome in broken.items()
                  if any(spec in fault["bench"].split() for fault in faults)}
        if broken:
            for spec, outcome in broken.items():
                print(f"clean run of {spec}: {outcome[0]} {outcome[1]}")
            return 1

        def run_fault(fault):
            folder = WORK / str(fault["index"])
            make_copy(folder, fault)
            seconds = 0.0
            # The limit of each of a fault's runs counts the clean runs of all of them: of
            # runs that share one simulator build, only the first clean run paid for it.
            clean_s = sum(clean[spec][2] for spec in fault["specs"])
            for spec in fault["specs"]:  # in turn, up to the first that does not pass
                limit = int(60 + args.timeout_factor * clean_s)
                outcome = run_bench(folder, spec, limit)
                fault["caught_by"], seconds = spec, seconds + outcome[2]
                if outcome[0] != "pass":
                    break
            outcome = outcome[:2] + (seconds,)
            fault["result"], fault["note"] = judge(fault, outcome)
            print(f"mutant {fault['index']:2d} {fault['path']}:{fault['number']} "
                  f"{fault['kind']:8s} {fault['operator']:16s} {fault['caught_by']:20.60s} "
                  f"{fault['result']} {fault['note'][:60]} ({outcome[2]:.0f} s)", flush=True)
            return fault

        faults = list(pool.map(run_fault, faults))
    write_table(faults)
    survivors = [fault for fault in faults if fault["result"] == "SURVIVED"]
    unjudged = [fault for fault in faults if fault["result"] == "UNJUDGED"]
    waived = [fault for fault in faults if fault["result"] == "waived"]
    killed = sum(fault["result"] == "killed" for fault in faults)
    print(f"\n{killed} killed, {len(survivors)} survived, {len(waived)} waived, "
          f"{sum(fault['result'] == 'equivalent' for fault in faults)} equivalent, "
          f"{len(unjudged)} unjudged of {len(faults)}; table in {TABLE.relative_to(REPO)}")
    return 1 if survivors or unjudged or len(waived) > 2 or len(WAIVED) > 2 else 0


if __name__ == "__main__":
    sys.exit(main())
