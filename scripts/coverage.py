"""make coverage: line and branch coverage of the design's RTL and the test plan's cover
points, from the data that make test leaves in build/sim/<bench>/ (coverage.dat, test.log).

Design files: every file of a bench's file lists except the checker lists (a list whose
name contains "check"), so a companion block's RTL is counted through its benches' lists;
a file of a design list under rtl/ that no bench names fails the target.
Points are merged over the benches by file, line, column, type and kind, whatever the
instance. Lines: the line of every Verilator line or branch point and the lines of its range;
a line is hit when one point that covers it is. Branches: every arm of a decision, that is every point but a
line point of kind "block": Verilator's branch points (both arms of an if, both arms of
?:) and its line points of kind if, else, elsif and case (arms of if/else-if chains and
case items). Exclusions: tests/coverage_exclusions.txt. Cover points: the ids of the test plan's
table, hit when every bin that tests/lib/cover.py gives it was reported hit by a bench ("COVER
<id> <bin> <count>" lines of the test logs). Fails on a figure below the target, an unhit cover
point that the known-issues list does not name, missing or stale data, or a line it cannot
parse.
"""

import re
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(REPO / "tests"))
import run  # noqa: E402  (bench discovery and file lists of make test)
from lib import cover  # noqa: E402  (the cover points' bins)

TARGET = 90.0
EXCLUSIONS = REPO / "tests" / "coverage_exclusions.txt"
PLAN = REPO / "doc" / "verification.rst"
REPORT = REPO / "build" / "coverage" / "report.txt"
POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"^COVER (\S+) (\S+) (\d+)$")
EXCLUSION = re.compile(r'^(\S+?):(\d+)(?::(\S+))? "([^"]+)" (.+)$')

problems = []


def parse_points(path):
    """Coverage points of one coverage.dat: dicts of its fields, count included."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = POINT.match(line)
        if not match:
            problems.append(f"{path}:{number}: unparsed line")
            continue
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01") if item)
        fields["count"] = int(match[2])
        points.append(fields)
    return points


def line_set(point):
    """A point's own line (where its decision starts) and its range ("S", e.g. "12-14,17"),
    as verilator_coverage --write-info counts them."""
    lines = {int(point["l"])}
    for part in point.get("S", point["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def ranges(numbers):
    """'3-5 9' for [3, 4, 5, 9]."""
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return " ".join(f"{first}-{last}" if last > first else f"{first}" for first, last in spans)


def design_files(lists):
    """Files of the design lists among the given ones, less those of the checker lists."""
    design, checkers = set(), set()
    for listed in lists:
        files = {path.resolve() for path in run.file_list(listed)}
        (checkers if "check" in Path(listed).name else design).update(files)
    return design - checkers


def read_exclusions(sources):
    """(file, line, kind or None) -> reason; the line must still hold the quoted text."""
    exclusions = {}
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = EXCLUSION.match(line)
        if not match:
            problems.append(f"{EXCLUSIONS.name}:{number}: unparsed line")
            continue
        path, line_number, kind, text, reason = match.groups()
        source = (REPO / path).resolve()
        lines = sources.get(source)
        if lines is None or not 0 < int(line_number) <= len(lines):
            problems.append(f"{EXCLUSIONS.name}:{number}: {path}:{line_number} is no design line")
        elif text not in lines[int(line_number) - 1]:
            problems.append(f"{EXCLUSIONS.name}:{number}: {path}:{line_number} no longer holds "
                            f'"{text}"')
        exclusions[(source, int(line_number), kind)] = reason
    return exclusions


def plan_cover_ids():
    text = PLAN.read_text()
    table = text.split("\nCover points\n", 1)[1].split("\nMake targets\n", 1)[0]
    ids = re.findall(r"^([A-Z]+-\d+) ", table, re.MULTILINE)
    known = text.split("\nKnown issues\n", 1)[1]
    listed = set(re.findall(r"cover point ([A-Z]+-\d+)", known))
    if not ids:
        problems.append(f"{PLAN.name}: no cover point table found")
    return ids, listed


def main():
    benches = run.discover()
    design = design_files({listed for bench in benches for listed in bench.file_lists})
    every_list = {str(path.relative_to(REPO)) for path in (REPO / "rtl").rglob("*.f")}
    for source in sorted(design_files(every_list) - design):
        problems.append(f"{source.relative_to(REPO)}: in no bench's file lists, so never run")
    merged = {}
    covers = defaultdict(int)  # the checkers' cover properties: (file, line) -> count
    bins = defaultdict(lambda: defaultdict(int))
    for bench in benches:
        folder = run.RESULTS / bench.name
        data, log = folder / run.COVERAGE_FILE, folder / "test.log"
        if not data.is_file() or not log.is_file():
            problems.append(f"{bench.name}: no coverage data or test log (run make test)")
            continue
        inputs = [source for listed in bench.file_lists for source in run.file_list(listed)]
        inputs += [REPO / source for source in bench.sources]
        if any(source.stat().st_mtime > data.stat().st_mtime for source in inputs):
            problems.append(f"{bench.name}: coverage data older than its sources (run make test)")
        for point in parse_points(data):
            source = Path(point["f"]).resolve()
            if point["t"] == "user":
                covers[(source, int(point["l"]))] += point["count"]
            if source not in design or point["t"] not in ("line", "branch"):
                continue
            key = (source, int(point["l"]), point.get("n"), point["t"], point["o"])
            entry = merged.setdefault(key, {"lines": line_set(point), "count": 0})
            entry["count"] += point["count"]
        for line in log.read_text(errors="replace").splitlines():
            if line.startswith("COVER"):
                match = COVER.match(line.strip())
                if not match:
                    problems.append(f"{bench.name}: unparsed cover line: {line.strip()}")
                    continue
                bins[match[1]][match[2]] += int(match[3])

    sources = {path: path.read_text().splitlines() for path in design}
    exclusions = read_exclusions(sources)
    used = set()
    lines = defaultdict(dict)  # file -> line -> hit
    branches = defaultdict(list)  # file -> [hit]
    missed_branches = defaultdict(list)  # file -> ["line:kind"]
    for (source, line, _, kind, name), entry in sorted(merged.items(), key=str):
        reason_key = next((key for key in ((source, line, name), (source, line, None))
                           if key in exclusions), None)
        if reason_key:
            used.add(reason_key)
            continue
        hit = entry["count"] > 0
        for covered in entry["lines"]:
            lines[source][covered] = lines[source].get(covered, False) or hit
        if kind == "branch" or name != "block":
            branches[source].append(hit)
            if not hit:
                missed_branches[source].append(f"{line}:{name}")
    for key in set(exclusions) - used:
        problems.append(f"exclusion {key[0].relative_to(REPO)}:{key[1]} matches no point")

    report = [f"{'unit (file)':44s} {'lines':>15s} {'branches':>15s}"]
    failing = []

    def figure(label, hits):
        share = 100.0 * sum(hits) / len(hits) if hits else None
        if share is not None and share < TARGET:
            failing.append(label)
        return f"{sum(hits):5d}/{len(hits):<5d} {share:5.1f}%" if hits else f"{'-':>15s}"

    for source in sorted(set(lines) | set(branches)):
        name = str(source.relative_to(REPO))
        report.append(f"{name:44s} {figure(name + ' lines', list(lines[source].values()))} "
                      f"{figure(name + ' branches', branches[source])}")
    all_lines = [hit for per_file in lines.values() for hit in per_file.values()]
    all_branches = [hit for per_file in branches.values() for hit in per_file]
    report.append(f"{'design total':44s} {figure('total lines', all_lines)} "
                  f"{figure('total branches', all_branches)}")
    report.append(f"{len(exclusions)} exclusions ({EXCLUSIONS.relative_to(REPO)}), "
                  f"target {TARGET:.0f} % for every figure")
    for source in sorted(lines):
        missed = sorted(line for line, hit in lines[source].items() if not hit)
        if missed:
            report.append(f"  unhit lines {source.relative_to(REPO)}: {ranges(missed)}")
    for source in sorted(missed_branches):
        report.append(f"  unhit branches {source.relative_to(REPO)}: "
                      f"{' '.join(missed_branches[source])}")

    unhit = [f"{source.relative_to(REPO)}:{line}" for (source, line), count
             in sorted(covers.items()) if not count]
    report.append(f"checker cover properties (not counted in the target): "
                  f"{len(covers) - len(unhit)} of {len(covers)} hit"
                  + (f"; not hit: {' '.join(unhit)}" if unhit else ""))
    ids, listed = plan_cover_ids()
    report.append("\ntest plan cover points")
    for cover_id in ids:
        declared = cover.BINS.get(cover_id, [])
        missed = [name for name in declared if not bins[cover_id].get(name)]
        hit = bool(declared) and not missed
        verdict = "hit" if hit else "KNOWN ISSUE, not hit" if cover_id in listed else "NOT HIT"
        detail = (f"missed bins: {' '.join(missed)}" if missed and len(missed) < len(declared)
                  else f"no bin hit of {len(declared)}" if declared else "no bins declared")
        report.append(f"  {cover_id:8s} {verdict:22s} "
                      f"{f'{len(declared)} bins' if hit else detail}")
        if not hit and cover_id not in listed:
            failing.append(f"cover point {cover_id}")
    for cover_id in sorted(set(cover.BINS) - set(ids)):
        problems.append(f"cover point {cover_id} of tests/lib/cover.py is not in the test plan")
    for cover_id, names in bins.items():
        for name in set(names) - set(cover.BINS.get(cover_id, [])):
            problems.append(f"a bench reports bin {name} that {cover_id} does not declare")

    REPORT.parent.mkdir(parents=True, exist_ok=True)
    REPORT.write_text("\n".join(report) + "\n")
    print("\n".join(report))
    if problems or failing:
        print("\nFAILED:\n  " + "\n  ".join(problems + [f"below target or not hit: {label}"
                                                      for label in failing]))
        return 1
    print("\ncoverage target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
