#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(unit, reason):
    print(f"layout of {unit}: FAILED, {reason}")
    sys.exit(1)


def clock_skew(unit, finish_report):
    """Worst skew of the final clock tree, without the SDC's uncertainty."""
    if not finish_report.is_file():
        fail(unit, f"{finish_report} is missing")
    lines = finish_report.read_text().splitlines()
    try:
        start = lines.index("finish report_clock_skew") + 2
    except ValueError:
        fail(unit, f"{finish_report} has no clock skew section")
    skews = []
    clock = None
    for line in lines[start:]:
        if line.startswith("====="):
            break
        text = line.strip()
        if not text or set(text) == {"-"}:
            continue
        if text.startswith("Clock "):
            clock = {"name": text.split()[1]}
            continue
        term = re.fullmatch(r"(-?[0-9.]+) (source latency|target latency|clock uncertainty"
                            r"|CRPR|setup skew)\b.*", text)
        if clock is None or not term:
            fail(unit, f"line not understood in the clock skew section of {finish_report}: {line}")
        clock[term.group(2)] = float(term.group(1))
        if term.group(2) == "setup skew":
            if not {"source latency", "target latency"} <= clock.keys():
                fail(unit, f"the clock skew of {clock['name']} has no latencies")
            tree = clock["source latency"] + clock["target latency"] + clock.get("CRPR", 0.0)
            total = tree + clock.get("clock uncertainty", 0.0)
            if abs(total - clock["setup skew"]) > 0.05:
                fail(unit, f"the clock skew terms of {clock['name']} do not add up")
            skews.append(tree)
            clock = None
    if clock is not None or not skews:
        fail(unit, f"the clock skew section of {finish_report} gives no skew")
    return max(skews)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--max-skew", type=float, required=True)
    parser.add_argument("work_dir", type=Path)
    parser.add_argument("unit")
    args = parser.parse_args()
    work_dir = args.work_dir
    unit = args.unit
    logs = work_dir / "logs" / "asap7" / unit / "base"
    reports = work_dir / "reports" / "asap7" / unit / "base"

    # ROUTER VIOLATIONS
    route_metrics = logs / "5_2_route.json"
    if not route_metrics.is_file():
        fail(unit, f"{route_metrics} is missing")
    metrics = json.loads(route_metrics.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        fail(unit, "the route metrics have no violation count")
    violations = int(metrics["detailedroute__route__drc_errors"])

    # SLACK, CELLS AND NETS
    corner_report = reports / "6_corner_slack.rpt"
    if not corner_report.is_file():
        fail(unit, f"{corner_report} is missing")
    slacks = {}
    figures = {}
    for line in corner_report.read_text().splitlines():
        corner = re.fullmatch(r"corner (\S+) setup (-?[0-9.]+) hold (-?[0-9.]+)", line)
        cells = re.fullmatch(r"cells (\d+) macros (\d+)", line)
        die = re.fullmatch(r"die (\d+)", line)
        nets = re.fullmatch(r"nets (\d+) unrouted (\d+)", line)
        if corner:
            slacks[corner.group(1)] = (float(corner.group(2)), float(corner.group(3)))
        elif cells:
            figures["cells"], figures["macros"] = int(cells.group(1)), int(cells.group(2))
        elif die:
            figures["die"] = int(die.group(1))
        elif nets:
            figures["nets"], figures["unrouted"] = int(nets.group(1)), int(nets.group(2))
        else:
            fail(unit, f"line not understood in {corner_report}: {line}")
    for name in ("cells", "die", "nets"):
        if name not in figures:
            fail(unit, f"no {name} figure in {corner_report}")
    for corner in CORNERS:
        if corner not in slacks:
            fail(unit, f"no slack at corner {corner}")
    unrouted = figures["unrouted"]

    # CLOCK TREE SKEW
    # The skew report adds the clock uncertainty, which is taken off again.
    skew = clock_skew(unit, reports / "6_finish.rpt")

    slack_text = ", ".join(
        f"{corner} setup {slacks[corner][0]:.1f} ps hold {slacks[corner][1]:.1f} ps"
        for corner in CORNERS)
    print(f"layout of {unit}: {figures['cells']} cells ({figures['macros']} macros), "
          f"die {figures['die']} um2, {figures['nets'] - unrouted} of {figures['nets']} nets routed, "
          f"{violations} router violations, {slack_text}, clock skew {skew:.1f} ps")

    problems = []
    if violations:
        problems.append("router violations")
    if unrouted:
        problems.append("unrouted nets")
    if skew > args.max_skew:
        problems.append(f"clock skew over {args.max_skew:g} ps")
    for corner in CORNERS:
        if slacks[corner][0] < 0:
            problems.append(f"negative setup slack at {corner}")
        if slacks[corner][1] < 0:
            problems.append(f"negative hold slack at {corner}")
    if problems:
        fail(unit, ", ".join(problems))
    print(f"layout of {unit}: passed")


if __name__ == "__main__":
    main()
