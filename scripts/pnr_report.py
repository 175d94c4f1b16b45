"""Read the OpenROAD flow's reports of make pnr for one block and check the layout against
its targets.

Usage: pnr_report.py WORK_HOME flow/<block>/config.mk

Prints the cell count and area, the worst setup and hold slack per corner, the routed signal
nets, and the router's DRC and antenna violation counts; where the block's config.mk asks for
them, the cells of each kept copy (OVERSEER_COPIES), the delay of each pass-through group
(OVERSEER_PASSTHROUGH) and the register port's read budgets (OVERSEER_REGPORT) per corner.
Exits non-zero on a missing report, a section it cannot parse, or a missed target: negative
slack, an unrouted net, a DRC or an antenna violation, a copy missing or more than 5 % smaller
than the other (buffering and repair differ per copy), a register-port master whose out and
in budgets leave the slave less than its share of the period, a slave given more than that
share.
The per-corner figures and the nets come from 6_corners.rpt, written by
scripts/pnr_corners.tcl from the finished layout.
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
COPY_TOLERANCE = 0.05
# The register port's same-clock read is one period P in all, and the slave's share of it is
# 0.5 P (companion blocks' chapter, "Register port", "Protocol").
SLAVE_SHARE = 0.5
# The budgets are taken at the ideal clock edges (scripts/pnr_corners.tcl), so the clock
# tree's insertion delay and the flops' setup time do not enter them: those are the block's
# own use of its budget, checked by its setup slack. A correct split adds up to 1 P exactly
# and a wrong one is off by a multiple of 0.25 P; the tolerance covers only the rounding of
# the report's figures (three digits in ns) and of the period.
BUDGET_TOLERANCE = 0.001


class Unreadable(Exception):
    pass


def text_of(path):
    if not path.is_file():
        raise Unreadable(f"missing report {path}")
    return path.read_text(errors="replace")


def setting(config_text, name, required=True):
    found = re.search(rf"^export {name}\s*=\s*(.*)$", config_text, re.M)
    if not found:
        if required:
            raise Unreadable(f"config.mk: no {name}")
        return None
    return found.group(1).strip()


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
    section = re.search(
        rf"^corner {corner} {check}\n(.*?)(?=^corner |^passthrough |^regport |^copy |^signal nets "
        rf"|\Z)",
        text, re.M | re.S)
    if not section:
        raise Unreadable(f"6_corners.rpt: no {corner} {check} section")
    rows = re.findall(r"^(\S+)\s+(-?\d+\.\d+)\s*$", section.group(1), re.M)
    if not rows:
        raise Unreadable(f"6_corners.rpt: no slack in the {corner} {check} section")
    return min(float(slack) for _, slack in rows)


def setting_words(config_text, name):
    """The words of an optional config.mk setting, a {braced} port list counted as one word;
    None when it is not set."""
    value = setting(config_text, name, required=False)
    return None if value is None else re.findall(r"\{[^}]*\}|\S+", value)


def passthrough_groups(config_text):
    """The group names of OVERSEER_PASSTHROUGH ("name {from} {to} ..."), in order."""
    words = setting_words(config_text, "OVERSEER_PASSTHROUGH")
    if words is None:
        return []
    if len(words) % 3:
        raise Unreadable("config.mk: OVERSEER_PASSTHROUGH is not name/from/to triples")
    return words[0::3]


def regport_side(config_text):
    """OVERSEER_REGPORT: "master {outputs} {inputs}" or "slave {inputs} {outputs}"; the side,
    or None for a block without a register port."""
    words = setting_words(config_text, "OVERSEER_REGPORT")
    if words is None:
        return None
    if len(words) != 3 or words[0] not in ("master", "slave"):
        raise Unreadable("config.mk: OVERSEER_REGPORT is not master|slave {ports} {ports}")
    return words[0]


def regport_budget(text, kind, corner):
    """One budget line of 6_corners.rpt: (budget, period, from, to), in ns."""
    found = re.search(rf"^regport {kind} {corner} budget (-?\d+\.\d+) period (\d+\.\d+) "
                      rf"fraction -?\d+\.\d+ from (\S+) to (\S+)$", text, re.M)
    if not found:
        raise Unreadable(f"6_corners.rpt: no register-port {kind} {corner} budget")
    budget, period = float(found.group(1)), float(found.group(2))
    if period <= 0:
        raise Unreadable(f"6_corners.rpt: register-port {kind} {corner} period {period}")
    return budget, period, found.group(3), found.group(4)


def regport_misses(text, side):
    """Print the register port's budgets per corner; the misses."""
    misses = []
    kinds = ("out", "in") if side == "master" else ("through",)
    for corner in CORNERS:
        share = 0.0
        for kind in kinds:
            budget, period, start, end = regport_budget(text, kind, corner)
            share += budget / period
            print(f"{'regport':10s} {side} {kind} {corner}: {budget:.3f} ns = "
                  f"{budget / period:.3f} P ({start} to {end})")
        if side == "master":
            total = share + SLAVE_SHARE
            print(f"{'regport':10s} master {corner}: out + in + slave's {SLAVE_SHARE} P = "
                  f"{total:.3f} P of 1 P")
            if total > 1 + BUDGET_TOLERANCE:
                misses.append(f"register-port read {corner} {total:.3f} P, over 1 P")
        elif share > SLAVE_SHARE + BUDGET_TOLERANCE:
            misses.append(f"register-port slave {corner} {share:.3f} P over {SLAVE_SHARE} P")
    return misses


def main(work, config):
    config_text = text_of(Path(config))
    stage = Path("sky130hd", setting(config_text, "DESIGN_NICKNAME"), "base")
    logs = Path(work, "logs", stage)
    reports = Path(work, "reports", stage)
    misses = []
    try:
        print(f"block      {setting(config_text, 'DESIGN_NAME')}")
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
        for group in passthrough_groups(config_text):
            for corner in CORNERS:
                found = re.search(rf"^passthrough {group} {corner} delay (-?\d+\.\d+) "
                                  rf"slack (-?\d+\.\d+) from (\S+) to (\S+)$", corners, re.M)
                if not found:
                    raise Unreadable(f"6_corners.rpt: no pass-through {group} {corner} section")
                delay, slack = float(found.group(1)), float(found.group(2))
                print(f"{'through':10s} {group} {corner}: {delay:.3f} ns, {found.group(3)} to "
                      f"{found.group(4)}, slack {slack:.3f} ns against its budget")
        side = regport_side(config_text)
        if side is not None:
            misses += regport_misses(corners, side)
        copies = (setting(config_text, "OVERSEER_COPIES", required=False) or "").split()
        copy_cells = {}
        for copy in copies:
            found = re.search(rf"^copy {re.escape(copy)} cells (\d+)$", corners, re.M)
            if not found:
                raise Unreadable(f"6_corners.rpt: no cell count of {copy}")
            copy_cells[copy] = int(found.group(1))
            print(f"{'copy':10s} {copy} {copy_cells[copy]} cells in the layout")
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
    if copy_cells:
        largest = max(copy_cells.values())
        misses += [f"copy {copy} has {count} cells of {largest}"
                   for copy, count in copy_cells.items()
                   if count == 0 or count < largest * (1 - COPY_TOLERANCE)]
    print("targets    " + ("met" if not misses else "MISSED: " + "; ".join(misses)))
    return 1 if misses else 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py WORK_HOME flow/<block>/config.mk")
    sys.exit(main(sys.argv[1], sys.argv[2]))
