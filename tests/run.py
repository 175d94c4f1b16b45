"""Build and run the cocotb benches on Verilator, in parallel, on fixed seeds.

Each tests/<area>/benches.py defines BENCHES, a list of dicts (see Bench).
Expected failures are listed, each with its reason, in tests/known_failures.txt.
Benches that need the same model (top, sources, elaboration parameters) share one build:
each model is built once, and its benches start as soon as it is built.
"""

import argparse
import fcntl
import hashlib
import heapq
import importlib.util
import itertools
import os
import re
import resource
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
BUILD = REPO / "build" / "sim"
# Each bench's results, logs and coverage data, in <RESULTS>/<bench>/; make mutants gives
# the runs of one bench that it makes side by side folders of their own.
RESULTS = Path(os.environ.get("SIM_RESULTS_DIR", BUILD))
# The Verilator runtime library, compiled once and copied into every model (it does not
# depend on the model); make mutants points its copies of the tree at one folder.
RUNTIME = Path(os.environ.get("SIM_RUNTIME_DIR", BUILD / "runtime"))

# Assertions on, random initial state of every flop and RAM word. Line, branch and user
# (SVA cover) coverage are collected in every run for make coverage; they cost no
# measurable time. cocotb passes --public-flat-rw, which makes every variable writable
# from Python and so re-evaluates all combinational logic at every clock edge:
# tests/tb/sim.vlt makes the variables readable and only the bench's top (top.vlt), the
# RAM storage and the forced nets writable, which about halves the run time. Build
# settings, measured on the sequencer's harness: the model's per-clock code at Verilator's
# default -Os (OPT_FAST) runs as fast as at -O2 or -O3 (the glitch bench about a tenth
# faster) and compiles in less time; its construction code (OPT_SLOW) stays unoptimized.
# --output-groups 2 compiles the many small per-interface files in two groups, not one by
# one each with the precompiled header: about a third less compile time. Functions split at
# 1000 statements (--output-split-cfuncs) compile in a third less time again, and in less
# than half at RAM_BANKS 16, whose checkers unroll into one very long function; the glitch
# bench runs within a few per cent as fast. The runtime library is compiled once
# (share_runtime), at -O3 (OPT_GLOBAL), as cocotb calls into it.
MAKE_FLAGS = "OPT_GLOBAL=-O3"
VERILATOR_ARGS = [
    "--output-groups", "2",
    "--output-split-cfuncs", "1000",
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
# Parameters that a harness reads at run time, as a plusarg of the same name, instead of at
# elaboration: benches that differ only in them run on one build.
RUN_TIME_PARAMETERS = {"tb_overseer_seq": {"ROM_SYNC_READ"}}
CORES = len(os.sched_getaffinity(0))  # as nproc counts them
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
    # Files of those lists that this bench leaves out, repo-relative (a bench that deposits
    # into reset_sync flops off the clock edge leaves out their checkers' bind file).
    left_out: list = field(default_factory=list)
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

    def build_parameters(self):
        """The parameters given to Verilator; the run-time ones go to the simulator."""
        run_time = RUN_TIME_PARAMETERS.get(self.toplevel, set())
        return {name: value for name, value in self.parameters.items() if name not in run_time}

    def plusargs(self):
        run_time = RUN_TIME_PARAMETERS.get(self.toplevel, set())
        return [f"+{name}={value}" for name, value in self.parameters.items() if name in run_time]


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
    """Benches with the same top, sources and elaboration parameters share one build."""
    key = repr((bench.toplevel, sorted(bench.build_parameters().items()), bench.file_lists,
                bench.left_out, bench.sources))
    return BUILD / "models" / f"{bench.toplevel}_{hashlib.sha1(key.encode()).hexdigest()[:10]}"


def share_runtime(build_dir):
    """Put Verilator's runtime library objects into a freshly verilated model folder: from
    RUNTIME when they were compiled with the same commands before, else compiled here and
    kept there. Runs before make; the copies are newer than Vtop.mk, so make takes them as
    up to date."""
    classes = (build_dir / "Vtop_classes.mk").read_text()
    names = []
    for block in re.findall(r"^VM_GLOBAL_(?:FAST|SLOW) \+= \\\n((?:  \S+ \\\n)*)", classes, re.M):
        names += block.split()[::2]
    objects = [f"{name}.o" for name in names]
    makefile = build_dir / "Vtop.mk"
    if all((build_dir / name).is_file()
           and (build_dir / name).stat().st_mtime >= makefile.stat().st_mtime
           for name in objects):
        return
    make = ["make", "--no-print-directory", "-f", "Vtop.mk", "-j1"]
    # The compile commands, with the sources' dates, name the objects' contents.
    commands = subprocess.run(make + ["-n", "-B"] + objects, cwd=build_dir, capture_output=True,
                              text=True, check=True).stdout
    sources = sorted(set(re.findall(r"\s(/\S+\.cpp)\b", commands)))
    stamp = commands + "".join(f"{path} {os.stat(path).st_mtime_ns}\n" for path in sources)
    shared = RUNTIME / hashlib.sha1(stamp.encode()).hexdigest()[:16]
    RUNTIME.mkdir(parents=True, exist_ok=True)
    with open(f"{shared}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not (shared / "complete").is_file():
            # Every core: the other builds that need it wait for it.
            subprocess.run(make[:-1] + [f"-j{CORES}"] + objects, cwd=build_dir, check=True)
            shared.mkdir(exist_ok=True)
            for name in objects:
                for path in (build_dir / name, build_dir / name.replace(".o", ".d")):
                    if path.is_file():
                        shutil.copyfile(path, shared / path.name)
            (shared / "commands.txt").write_text(stamp)
            (shared / "complete").write_text("")
        for path in shared.iterdir():
            if path.suffix in (".o", ".d"):
                shutil.copyfile(path, build_dir / path.name)


# Below this much generated C++ a model compiles fastest as one file (make's
# VM_PARALLEL_BUILDS=0, about a third of the CPU time for the unit tops), which Verilator
# gives up once it splits functions; above it in parallel files (the sequencer's harness
# takes the same CPU time either way, 16 RAM banks two thirds).
SERIAL_BUILD_BYTES = 2_000_000


def finish_build(build_dir, make):
    """After Verilator: the runtime library, then make (cocotb's command), as one file or in
    parallel by the model's size, SIM_BUILD_JOBS jobs."""
    share_runtime(build_dir)
    make[make.index("-j") + 1] = os.environ.get("SIM_BUILD_JOBS", "2")
    generated = sum(path.stat().st_size for path in build_dir.glob("Vtop*.cpp"))
    if generated < SERIAL_BUILD_BYTES:
        make.append("VM_PARALLEL_BUILDS=0")
    subprocess.run(make, check=True)


def verilator_runner():
    """cocotb's Verilator runner, with finish_build in place of its make command."""
    from cocotb_tools.runner import Verilator

    class SharedRuntimeVerilator(Verilator):
        def _build_command(self):
            verilate, make = super()._build_command()
            return [verilate, [sys.executable, __file__, "--finish-build", str(self.build_dir),
                               *make]]

    return SharedRuntimeVerilator()


def build(bench, log_file):
    """Build (or find up to date) the bench's model."""
    runner = verilator_runner()
    os.environ["MAKEFLAGS"] = MAKE_FLAGS  # read by the make that cocotb runs
    build_dir = build_folder(bench)
    build_dir.mkdir(parents=True, exist_ok=True)
    # One build at a time per folder; a bench that waited finds it up to date.
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        # The bench's top (its harness, or a block's flat top) is driven by cocotb.
        top_rules = build_dir / "top.vlt"
        rule = f'`verilator_config\npublic_flat_rw -module "{bench.toplevel}" -var "*"\n'
        if not top_rules.is_file() or top_rules.read_text() != rule:
            top_rules.write_text(rule)
        listed = [source for path in bench.file_lists for source in file_list(path)]
        left_out = {REPO / name for name in bench.left_out}
        missing = left_out - set(listed)
        assert not missing, f"{bench.name}: left_out {sorted(map(str, missing))} not in its lists"
        sources = [source for source in listed if source not in left_out] + [
            REPO / source for source in bench.sources]
        # Verilator control files first: the runner takes the language from the last source.
        sources.sort(key=lambda path: Path(path).suffix != ".vlt")
        runner.build(
            sources=sources,
            hdl_toplevel=bench.toplevel,
            build_args=VERILATOR_ARGS + [str(top_rules)],
            parameters=bench.build_parameters(),
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            log_file=log_file,
        )
    return runner, build_dir


def build_one(bench):
    """Build the model of a bench (and of every bench that shares it); writes its times."""
    build_dir = build_folder(bench)
    build_dir.mkdir(parents=True, exist_ok=True)
    started = time.monotonic(), children_cpu_s()
    build(bench, build_dir / "build.log")
    ended = time.monotonic(), children_cpu_s()
    timing_path = Path(os.environ.get("SIM_BUILD_TIMING", build_dir / TIMING_FILE))
    timing_path.write_text(f"{ended[0] - started[0]:.1f} {ended[1] - started[1]:.1f}\n")


def run_one(bench):
    """Build (or find up to date) the bench's simulator and run its tests in their own
    process; writes its wall and CPU times."""
    bench_dir = RESULTS / bench.name
    bench_dir.mkdir(parents=True, exist_ok=True)
    started = time.monotonic(), children_cpu_s()
    runner, build_dir = build(bench, bench_dir / "build.log")
    built = time.monotonic(), children_cpu_s()
    runner.test(
        test_module=bench.test_module,
        hdl_toplevel=bench.toplevel,
        build_dir=build_dir,
        test_dir=bench.folder,
        seed=bench.seed,
        test_filter=bench.test_filter(),
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{bench.seed}",
                  f"+verilator+coverage+file+{bench_dir / COVERAGE_FILE}"] + bench.plusargs(),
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


def build_in_subprocess(bench, timeout_s):
    """Returns (None, build CPU seconds), or (why the model of bench could not be built,
    None). The times go to a file of this process's own: runs of one bench side by side in
    one copy (make mutants) share the model's folder."""
    build_dir = build_folder(bench)
    timing_path = build_dir / f"{TIMING_FILE}.{os.getpid()}"
    timing_path.unlink(missing_ok=True)
    try:
        completed = subprocess.run([sys.executable, __file__, "--inner-build", bench.name],
                                   capture_output=True, text=True, timeout=timeout_s,
                                   check=False, env={**os.environ,
                                                     "SIM_BUILD_TIMING": str(timing_path)})
    except subprocess.TimeoutExpired:
        return f"build time-out after {timeout_s} s", None
    if completed.returncode != 0 or not timing_path.is_file():
        tail = (completed.stdout + completed.stderr)[-3000:]
        return f"build failed (exit {completed.returncode}):\n{tail}", None
    cpu_s = float(timing_path.read_text().split()[1])
    timing_path.unlink()
    return None, cpu_s


def run_in_subprocess(bench):
    """Returns bench, outcomes (None when it crashed), output, and the wall times."""
    command = [sys.executable, __file__, "--inner", bench.name]
    build_dir = RESULTS / bench.name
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


def schedule(benches, jobs, report):
    """Builds each model once and runs its benches as soon as it is built, jobs tasks at a
    time: the longest benches (their time-out is the hint) and the builds they wait for
    first, so that the pool does not end on one long bench. report(bench, outcomes, output,
    timing) gets each bench's result as it ends; returns the builds' timing rows."""
    models = {}
    for bench in benches:
        models.setdefault(build_folder(bench), []).append(bench)
    ready = []  # heap of (-priority, order, task)
    order = itertools.count()
    condition = threading.Condition()
    unfinished = [len(benches)]
    build_rows = []

    def push(priority, task):
        heapq.heappush(ready, (-priority, next(order), task))
        condition.notify()

    def finished(count):
        unfinished[0] -= count
        condition.notify_all()

    with condition:
        for folder, sharing in models.items():
            # A build before the runs of the same hint: its benches wait for it.
            push(max(bench.timeout_s for bench in sharing) + 1, ("build", folder, sharing))

    def worker():
        while True:
            with condition:
                while not ready and unfinished[0]:
                    condition.wait()
                if not unfinished[0]:
                    return
                _, _, task = heapq.heappop(ready)
            if task[0] == "run":
                result = run_in_subprocess(task[1])
                with condition:
                    report(*result)
                    finished(1)
                continue
            _, folder, sharing = task
            started = time.monotonic()
            failure, cpu_s = build_in_subprocess(sharing[0],
                                                 max(bench.timeout_s for bench in sharing))
            wall_s = time.monotonic() - started
            with condition:
                if failure:
                    for bench in sharing:
                        report(bench, None, failure, None)
                    finished(len(sharing))
                    continue
                build_rows.append((f"build {folder.name}", wall_s, wall_s, 0.0, cpu_s, 0.0, 0.0))
                for bench in sharing:
                    push(bench.timeout_s, ("run", bench))

    threads = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return build_rows


def print_timings(timings, builds, total_s, jobs):
    """Wall and CPU seconds and simulated time per bench, longest first, then per model
    build; also kept in build/sim/timings.txt."""
    lines = [f"{'bench':30s} {'wall s':>7s} {'build s':>7s} {'run s':>7s} {'build cpu':>9s} "
             f"{'run cpu':>8s} {'sim ms':>7s} {'sim ms/cpu s':>12s}"]
    rows = sorted(timings, key=lambda row: -row[1]) + sorted(builds, key=lambda row: -row[1])
    for name, wall_s, build_s, test_s, build_cpu, test_cpu, sim_ns in rows:
        lines.append(f"{name:30s} {wall_s:7.1f} {build_s:7.1f} {test_s:7.1f} {build_cpu:9.1f} "
                     f"{test_cpu:8.1f} {sim_ns / 1e6:7.1f} {sim_ns / 1e6 / max(test_cpu, 0.1):12.2f}")
    every = timings + builds
    lines.append(f"{len(timings)} benches on {len(builds)} builds in {total_s:.0f} s wall with "
                 f"{jobs} jobs; summed {sum(row[1] for row in every):.0f} s wall, "
                 f"{sum(row[4] + row[5] for row in every):.0f} s CPU (builds "
                 f"{sum(row[4] for row in builds):.0f} s)")
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / "timings.txt").write_text("\n".join(lines) + "\n")
    print("\n" + "\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("benches", nargs="*", help="bench names (default: all)")
    parser.add_argument("--list", action="store_true", help="list the benches")
    parser.add_argument("--jobs", type=int, default=CORES)
    parser.add_argument("--inner", help=argparse.SUPPRESS)
    parser.add_argument("--inner-build", help=argparse.SUPPRESS)
    if sys.argv[1:2] == ["--finish-build"]:  # a build step: folder, then make's command
        finish_build(Path(sys.argv[2]), sys.argv[3:])
        return 0
    args = parser.parse_args()

    benches = discover()
    if args.inner or args.inner_build:
        bench = next(bench for bench in benches if bench.name in (args.inner, args.inner_build))
        (run_one if args.inner else build_one)(bench)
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

    # make's parallelism inside a build: the cores left to each build that runs at once.
    builds = min(args.jobs, len({build_folder(bench) for bench in benches}))
    os.environ.setdefault("SIM_BUILD_JOBS", str(max(1, CORES // builds)))
    expected = known_failures()
    problems = []
    timings = []

    def report(bench, outcomes, output, timing):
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
                return
            problems.append(f"{bench.name}: {output}")
            print(f"FAIL     {bench.name}: {output.splitlines()[0] if output else ''}")
            return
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
        sys.stdout.flush()

    started = time.monotonic()
    builds = schedule(benches, args.jobs, report)
    print_timings(timings, builds, time.monotonic() - started, args.jobs)
    if problems:
        print("\nFAILED:\n  " + "\n  ".join(problems))
        return 1
    print(f"\nall {len(benches)} benches passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
