"""Build and run the cocotb benches on Verilator, in parallel, on fixed seeds.

Each tests/<area>/benches.py defines BENCHES, a list of dicts (see Bench).
Expected failures are listed, each with its reason, in tests/known_failures.txt.
"""

import argparse
import fcntl
import hashlib
import importlib.util
import os
import re
import resource
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
BUILD = REPO / "build" / "sim"

# Assertions on, random initial state of every flop and RAM word. Line, branch and user
# (SVA cover) coverage are collected in every run for make coverage; they cost no
# measurable time. cocotb passes --public-flat-rw, which makes every variable writable
# from Python and so re-evaluates all combinational logic at every clock edge:
# tests/tb/sim.vlt makes the variables readable and only the bench's top (top.vlt), the
# RAM storage and the forced nets writable, which about halves the run time. The model's
# per-clock code and Verilator's runtime library are compiled with -O3 (OPT_FAST and
# OPT_GLOBAL; Verilator's default is -Os): about a third faster again. The model's
# construction code (OPT_SLOW) stays unoptimized, which saves a fifth of the build time.
MAKE_FLAGS = "OPT_FAST=-O3 OPT_GLOBAL=-O3"
VERILATOR_ARGS = [
    "--assert",
    "--x-initial", "unique",
    "--x-assign", "unique",
    "--coverage-line",
    "--coverage-user",
    "--no-public-flat-rw",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    str(REPO / "tests" / "tb" / "sim.vlt"),
]
# In build/sim/<bench>/, beside results.xml and the logs:
COVERAGE_FILE = "coverage.dat"
TIMING_FILE = "timing.txt"  # build and test seconds, wall and CPU


def file_list(path):
    """Source files of a repository-relative file list, by scripts/filelist.sh."""
    listed = subprocess.run(
        [str(REPO / "scripts" / "filelist.sh"), path],
        cwd=REPO, capture_output=True, text=True, check=True,
    )
    return [REPO / line for line in listed.stdout.splitlines()]


# The sequencer's design and checker lists; a companion block's bench names its own.
SEQUENCER_LISTS = ["rtl/overseer_seq.f", "rtl/overseer_seq_check.f"]


@dataclass
class Bench:
    name: str  # unique, also its folder build/sim/<name>
    toplevel: str
    test_module: str  # python module in the bench's folder
    folder: Path
    sources: list = field(default_factory=list)  # testbench sources, repo-relative
    parameters: dict = field(default_factory=dict)
    environment: dict = field(default_factory=dict)  # more variables for its tests
    file_lists: list = field(default_factory=lambda: list(SEQUENCER_LISTS))  # design + checkers
    seed: int = 1
    timeout_s: int = 900
    # Test functions to run (default: all), or to leave to another bench of the same module.
    tests: list = field(default_factory=list)
    skip_tests: list = field(default_factory=list)

    def test_filter(self):
        """cocotb's COCOTB_TEST_FILTER regular expression for tests / skip_tests, or None."""
        names = "|".join(re.escape(name) for name in self.tests or self.skip_tests)
        if self.tests:
            return rf"\.({names})$"
        if self.skip_tests:
            return rf"^(?!.*\.({names})$)"
        return None


def discover():
    benches = []
    for path in sorted((REPO / "tests").glob("*/benches.py")):
        spec = importlib.util.spec_from_file_location(f"benches_{path.parent.name}", path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        for entry in module.BENCHES:
            benches.append(Bench(folder=path.parent, **entry))
    names = [bench.name for bench in benches]
    duplicated = {name for name in names if names.count(name) > 1}
    if duplicated:
        sys.exit(f"duplicate bench names: {sorted(duplicated)}")
    # A test one bench skips must be run by another bench of the same module.
    for bench in benches:
        if bench.tests and bench.skip_tests:
            sys.exit(f"{bench.name}: give tests or skip_tests, not both")
        for test in bench.skip_tests:
            if not any(other.folder == bench.folder and other.test_module == bench.test_module
                       and test in other.tests for other in benches):
                sys.exit(f"{bench.name} skips {test}, which no other bench runs")
    return benches


def known_failures():
    """bench::test -> reason, from tests/known_failures.txt."""
    listed = {}
    path = REPO / "tests" / "known_failures.txt"
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        key, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"known_failures.txt: no reason given for {key}")
        listed[key] = reason.strip()
    return listed


def children_cpu_s():
    """CPU seconds of the finished child processes (compiler, simulator): unlike wall time,
    not stretched by other work on the machine."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def build_folder(bench):
    """Benches with the same top, sources and parameters share one simulator build."""
    key = repr((bench.toplevel, sorted(bench.parameters.items()), bench.file_lists,
                bench.sources))
    return BUILD / "models" / f"{bench.toplevel}_{hashlib.sha1(key.encode()).hexdigest()[:10]}"


def run_one(bench):
    """Build (or reuse) the bench's simulator and run its tests in their own process;
    writes its wall and CPU times."""
    from cocotb_tools.runner import get_runner

    runner = get_runner("verilator")
    os.environ["MAKEFLAGS"] = MAKE_FLAGS  # read by the make that cocotb runs
    build_dir = build_folder(bench)
    bench_dir = BUILD / bench.name
    build_dir.mkdir(parents=True, exist_ok=True)
    bench_dir.mkdir(parents=True, exist_ok=True)
    started = time.monotonic(), children_cpu_s()
    # One build at a time per folder; a bench that waited finds it up to date.
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        # The bench's top (its harness, or a block's flat top) is driven by cocotb.
        top_rules = build_dir / "top.vlt"
        rule = f'`verilator_config\npublic_flat_rw -module "{bench.toplevel}" -var "*"\n'
        if not top_rules.is_file() or top_rules.read_text() != rule:
            top_rules.write_text(rule)
        sources = [source for path in bench.file_lists for source in file_list(path)] + [
            REPO / source for source in bench.sources]
        # Verilator control files first: the runner takes the language from the last source.
        sources.sort(key=lambda path: Path(path).suffix != ".vlt")
        runner.build(
            sources=sources,
            hdl_toplevel=bench.toplevel,
            build_args=VERILATOR_ARGS + [str(top_rules)],
            parameters=bench.parameters,
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            log_file=bench_dir / "build.log",
        )
    built = time.monotonic(), children_cpu_s()
    runner.test(
        test_module=bench.test_module,
        hdl_toplevel=bench.toplevel,
        build_dir=build_dir,
        test_dir=bench.folder,
        seed=bench.seed,
        test_filter=bench.test_filter(),
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{bench.seed}",
                  f"+verilator+coverage+file+{bench_dir / COVERAGE_FILE}"],
        # The bench's parameters reach its tests as BENCH_<NAME>, e.g. BENCH_BAUD_DIV.
        extra_env={"PYTHONPATH": f"{REPO / 'tests'}:{bench.folder}", "BENCH_NAME": bench.name,
                   **{f"BENCH_{name}": str(value) for name, value in bench.parameters.items()},
                   **{name: str(value) for name, value in bench.environment.items()}},
        results_xml=str(bench_dir / "results.xml"),
        log_file=bench_dir / "test.log",
    )
    ended = time.monotonic(), children_cpu_s()
    (bench_dir / TIMING_FILE).write_text(
        f"{built[0] - started[0]:.1f} {ended[0] - built[0]:.1f} "
        f"{built[1] - started[1]:.1f} {ended[1] - built[1]:.1f}\n")


def results_of(xml_path):
    """List of (test name, passed) and the simulated time in ns from a cocotb results file."""
    outcomes = []
    sim_ns = 0.0
    for case in ElementTree.parse(xml_path).getroot().iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        outcomes.append((case.get("name"), not failed))
        for item in case.iter("property"):
            if item.get("name") == "sim_time_duration":
                sim_ns += float(item.get("value"))
    return outcomes, sim_ns


def run_in_subprocess(bench):
    """Returns bench, outcomes (None when it crashed), output, and the wall times."""
    command = [sys.executable, __file__, "--inner", bench.name]
    build_dir = BUILD / bench.name
    xml_path = build_dir / "results.xml"
    # Never read a stale result or coverage file.
    for stale in (xml_path, build_dir / COVERAGE_FILE, build_dir / TIMING_FILE):
        stale.unlink(missing_ok=True)
    started = time.monotonic()
    try:
        completed = subprocess.run(
            command, capture_output=True, text=True, timeout=bench.timeout_s, check=False
        )
    except subprocess.TimeoutExpired:
        return bench, None, f"time-out after {bench.timeout_s} s", None
    wall_s = time.monotonic() - started
    if completed.returncode != 0 or not xml_path.is_file():
        tail = (completed.stdout + completed.stderr)[-3000:]
        return bench, None, f"bench crashed (exit {completed.returncode}):\n{tail}", None
    outcomes, sim_ns = results_of(xml_path)
    timing = (wall_s, *(float(value) for value in (build_dir / TIMING_FILE).read_text().split()),
              sim_ns)
    # The simulator's output, FIGURE lines included, goes to the bench's test log.
    return bench, outcomes, (build_dir / "test.log").read_text(errors="replace"), timing


def print_timings(timings, total_s, jobs):
    """Wall and CPU seconds and simulated time per bench, longest first; also kept in
    build/sim/timings.txt."""
    lines = [f"{'bench':30s} {'wall s':>7s} {'build s':>7s} {'run s':>7s} {'build cpu':>9s} "
             f"{'run cpu':>8s} {'sim ms':>7s} {'sim ms/cpu s':>12s}"]
    for name, wall_s, build_s, test_s, build_cpu, test_cpu, sim_ns in sorted(
            timings, key=lambda row: -row[1]):
        lines.append(f"{name:30s} {wall_s:7.1f} {build_s:7.1f} {test_s:7.1f} {build_cpu:9.1f} "
                     f"{test_cpu:8.1f} {sim_ns / 1e6:7.1f} {sim_ns / 1e6 / max(test_cpu, 0.1):12.2f}")
    lines.append(f"{len(timings)} benches in {total_s:.0f} s wall with {jobs} jobs; summed "
                 f"{sum(row[1] for row in timings):.0f} s wall, "
                 f"{sum(row[4] + row[5] for row in timings):.0f} s CPU")
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / "timings.txt").write_text("\n".join(lines) + "\n")
    print("\n" + "\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("benches", nargs="*", help="bench names (default: all)")
    parser.add_argument("--list", action="store_true", help="list the benches")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--inner", help=argparse.SUPPRESS)
    args = parser.parse_args()

    benches = discover()
    if args.inner:
        bench = next(bench for bench in benches if bench.name == args.inner)
        run_one(bench)
        return 0
    if args.list:
        for bench in benches:
            print(f"{bench.name:28s} {bench.toplevel:24s} {bench.folder.name}/{bench.test_module}")
        return 0
    if args.benches:
        unknown = set(args.benches) - {bench.name for bench in benches}
        if unknown:
            sys.exit(f"unknown benches: {sorted(unknown)}")
        benches = [bench for bench in benches if bench.name in args.benches]
    if not benches:
        sys.exit("no benches found")

    # Longest benches first (their time-out is the hint), so that the pool
    # does not end on one long bench.
    benches.sort(key=lambda bench: -bench.timeout_s)
    expected = known_failures()
    problems = []
    timings = []
    started = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for bench, outcomes, output, timing in pool.map(run_in_subprocess, benches):
            if timing:
                timings.append((bench.name, *timing))
            # Figures printed by the tests carry the prefix FIGURE.
            for line in output.splitlines():
                if "FIGURE" in line:
                    print(f"[{bench.name}] {line.strip()}")
            # bench::* lists a whole bench, a crash of its simulation included.
            whole = expected.get(f"{bench.name}::*")
            if outcomes is None:
                if whole is not None:
                    print(f"KNOWN FAILURE: {whole}\n         {bench.name} (bench did not finish)")
                    continue
                problems.append(f"{bench.name}: {output}")
                continue
            if not outcomes:
                problems.append(f"{bench.name}: no test ran")
            missing = set(bench.tests) - {test for test, _ in outcomes}
            if missing:
                problems.append(f"{bench.name}: listed tests did not run: {sorted(missing)}")
            for test, passed in outcomes:
                key = f"{bench.name}::{test}"
                if key not in expected and whole is not None:
                    expected[key] = whole
                if passed:
                    verdict = "PASS" if key not in expected else "PASS (listed as known failure)"
                elif key in expected:
                    verdict = f"KNOWN FAILURE: {expected[key]}"
                else:
                    verdict = "FAIL"
                    problems.append(key)
                print(f"{verdict:8s} {key}")
    print_timings(timings, time.monotonic() - started, args.jobs)
    if problems:
        print("\nFAILED:\n  " + "\n  ".join(problems))
        return 1
    print(f"\nall {len(benches)} benches passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
