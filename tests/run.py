"""Build and run the cocotb benches on Verilator, in parallel, on fixed seeds.

Each tests/<area>/benches.py defines BENCHES, a list of dicts (see Bench).
Expected failures are listed, each with its reason, in tests/known_failures.txt.
"""

import argparse
import importlib.util
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
BUILD = REPO / "build" / "sim"

# Assertions on, random initial state of every flop and RAM word.
VERILATOR_ARGS = [
    "--assert",
    "--x-initial", "unique",
    "--x-assign", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    str(REPO / "tests" / "tb" / "sim.vlt"),
]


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
    name: str  # unique, also the build folder
    toplevel: str
    test_module: str  # python module in the bench's folder
    folder: Path
    sources: list = field(default_factory=list)  # testbench sources, repo-relative
    parameters: dict = field(default_factory=dict)
    file_lists: list = field(default_factory=lambda: list(SEQUENCER_LISTS))  # design + checkers
    seed: int = 1
    timeout_s: int = 900
    environment: dict = field(default_factory=dict)  # variables for the test process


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


def run_one(bench):
    """Build and run one bench in its own process; returns its results.xml path."""
    from cocotb_tools.runner import get_runner

    runner = get_runner("verilator")
    build_dir = BUILD / bench.name
    runner.build(
        sources=[source for path in bench.file_lists for source in file_list(path)]
        + [REPO / source for source in bench.sources],
        hdl_toplevel=bench.toplevel,
        build_args=VERILATOR_ARGS,
        parameters=bench.parameters,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        log_file=build_dir / "build.log",
    )
    return runner.test(
        test_module=bench.test_module,
        hdl_toplevel=bench.toplevel,
        build_dir=build_dir,
        test_dir=bench.folder,
        seed=bench.seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{bench.seed}"],
        extra_env={"PYTHONPATH": f"{REPO / 'tests'}:{bench.folder}", **bench.environment},
        results_xml=str(build_dir / "results.xml"),
        log_file=build_dir / "test.log",
    )


def results_of(xml_path):
    """List of (test name, passed) from a cocotb results file."""
    outcomes = []
    for case in ElementTree.parse(xml_path).getroot().iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        outcomes.append((case.get("name"), not failed))
    return outcomes


def run_in_subprocess(bench):
    command = [sys.executable, __file__, "--inner", bench.name]
    xml_path = BUILD / bench.name / "results.xml"
    xml_path.unlink(missing_ok=True)  # never read a stale result
    try:
        completed = subprocess.run(
            command, capture_output=True, text=True, timeout=bench.timeout_s, check=False
        )
    except subprocess.TimeoutExpired:
        return bench, None, f"time-out after {bench.timeout_s} s"
    if completed.returncode != 0 or not xml_path.is_file():
        tail = (completed.stdout + completed.stderr)[-3000:]
        return bench, None, f"bench crashed (exit {completed.returncode}):\n{tail}"
    # The simulator's output, FIGURE lines included, goes to the bench's test log.
    test_log = BUILD / bench.name / "test.log"
    return bench, results_of(xml_path), test_log.read_text(errors="replace")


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
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for bench, outcomes, output in pool.map(run_in_subprocess, benches):
            # Figures printed by the tests carry the prefix FIGURE.
            for line in output.splitlines():
                if "FIGURE" in line:
                    print(f"[{bench.name}] {line.strip()}")
            if outcomes is None:
                problems.append(f"{bench.name}: {output}")
                continue
            if not outcomes:
                problems.append(f"{bench.name}: no test ran")
            for test, passed in outcomes:
                key = f"{bench.name}::{test}"
                if passed:
                    verdict = "PASS" if key not in expected else "PASS (listed as known failure)"
                elif key in expected:
                    verdict = f"KNOWN FAILURE: {expected[key]}"
                else:
                    verdict = "FAIL"
                    problems.append(key)
                print(f"{verdict:8s} {key}")
    if problems:
        print("\nFAILED:\n  " + "\n  ".join(problems))
        return 1
    print(f"\nall {len(benches)} benches passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
