"""Read the OpenROAD flow's reports of make pnr and check the layout against its targets.

Prints the cell count and area, the worst setup and hold slack per corner, the routed signal
nets, and the router's DRC and antenna violation counts. Exits non-zero on a missing report,
a section it cannot parse, or a missed target: negative slack, an unrouted net, a DRC or an
antenna violation. The per-corner slack and the nets come from 6_corners.rpt, written by
scripts/pnr_corners.tcl from the finished layout.
"""

import json
import re
import sys
from pathlib import Path

STAGE_DIR = Path("sky130hd", "overseer_seq", "base")
CORNERS = ("slow", "fast")


class Unreadable(Exception):
    pass


def text_of(path):
    if not path.is_file():
        raise Unreadable(f"missing report {path}")
    return path.read_text(errors="replace")


def metric(path, key):
    metrics = json.loads(text_of(path))
    if key not in metrics:
        raise Unreadable(f"{path.name}: no {key}")
    return metrics[key]


def last_number(path, pattern):
    found = re.findall(pattern, text_of(path), re.M)
    if not found:
        raise Unreadable(f"{path.name}: no line matching {pattern!r}")
    return int(found[-1])


def corner_slack(text, corner, check):
    """Worst slack of one corner and check in 6_corners.rpt: the smallest over the groups of
    its report_checks -format slack_only table."""
    section = re.search(rf"^corner {corner} {check}\n(.*?)(?=^corner |^signal nets |\Z)", text,
                        re.M | re.S)
    if not section:
        raise Unreadable(f"6_corners.rpt: no {corner} {check} section")
    rows = re.findall(r"^(\S+)\s+(-?\d+\.\d+)\s*$", section.group(1), re.M)
    if not rows:
        raise Unreadable(f"6_corners.rpt: no slack in the {corner} {check} section")
    return min(float(slack) for _, slack in rows)


def main(work):
    logs = Path(work, "logs", STAGE_DIR)
    reports = Path(work, "reports", STAGE_DIR)
    misses = []
    try:
        cells = metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
        area = metric(logs / "6_report.json", "finish__design__instance__area__stdcell")
        print(f"cells      {cells} standard-cell instances (taps, fill and diodes included)")
        die = metric(logs / "6_report.json", "finish__design__die__area")
        print(f"area       {area:.0f} um^2 of standard cells on a die of {die:.0f} um^2")
        corners = text_of(reports / "6_corners.rpt")
        for corner in CORNERS:
            setup = corner_slack(corners, corner, "setup")
            hold = corner_slack(corners, corner, "hold")
            print(f"{corner:10s} worst setup slack {setup:.3f} ns, worst hold slack {hold:.3f} ns")
            misses += [f"{corner} {check} slack {slack:.3f} ns"
                       for check, slack in (("setup", setup), ("hold", hold)) if slack < 0]
        nets = re.search(r"^signal nets (\d+) routed (\d+)$", corners, re.M)
        if not nets:
            raise Unreadable("6_corners.rpt: no net count")
        signal, routed = int(nets.group(1)), int(nets.group(2))
        print(f"nets       {routed} of {signal} signal nets routed, {signal - routed} unrouted")
        drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
        # The flow's last antenna check, after the router's repair.
        antenna = last_number(logs / "5_2_route.log",
                              r"\[INFO ANT-0002\] Found (\d+) net violations")
        print(f"router     {drc} DRC violations, {antenna} nets with antenna violations")
    except (Unreadable, ValueError) as problem:
        print(f"pnr-report: {problem}")
        return 1
    misses += [f"{signal - routed} unrouted nets"] * (routed != signal)
    misses += [f"{drc} DRC violations"] * (drc != 0)
    misses += [f"{antenna} antenna violations"] * (antenna != 0)
    if signal == 0:
        misses.append("no signal net in the layout")
    print("targets    " + ("met" if not misses else "MISSED: " + "; ".join(misses)))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else "build/pnr"))
