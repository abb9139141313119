#!/usr/bin/env python3
import argparse
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
PORT_CHECKS = {
    "no_input_delay": "ports",
    "no_output_delay": "ports",
    "unconstrained_endpoints": "pins",
}


def fail(unit, reason):
    print(f"layout of {unit}: FAILED, {reason}")
    sys.exit(1)


def sdc_clocks(unit, sdc):
    """Period of every clock that the SDC creates, with its variables resolved."""
    if not sdc.is_file():
        fail(unit, f"{sdc} is missing")
    text = sdc.read_text().replace("\\\n", " ")
    variables = {}
    clocks = {}
    for line in text.splitlines():
        words = line.split()
        if len(words) == 3 and words[0] == "set":
            variables[words[1]] = words[2]
        if not words or words[0] != "create_clock":
            continue
        name = re.search(r"-name (\S+)", line)
        period = re.search(r"-period (\S+)", line)
        if not name or not period:
            fail(unit, f"clock not understood in {sdc}: {line}")
        value = period.group(1)
        if value.startswith("$"):
            value = variables.get(value[1:], "")
        try:
            clocks[name.group(1)] = float(value)
        except ValueError:
            fail(unit, f"period not understood in {sdc}: {line}")
    if not clocks:
        fail(unit, f"{sdc} creates no clock")
    return clocks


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


def port_delay_gaps(unit, ports_report, constraints, clocks):
    """Ports of the layout without a min or a max delay, rise or fall, on a
    clock of the SDC, read from the constraints as the layout holds them."""
    for path in (ports_report, constraints):
        if not path.is_file():
            fail(unit, f"{path} is missing")
    ports = {"input": set(), "output": set()}
    for line in ports_report.read_text().splitlines():
        port = re.fullmatch(r"(input|output) (\S+)", line)
        if not port:
            fail(unit, f"line not understood in {ports_report}: {line}")
        ports[port.group(1)].add(port.group(2))
    if not ports["input"] or not ports["output"]:
        fail(unit, f"{ports_report} lists no inputs or no outputs")

    needed = {(bound, edge) for bound in ("min", "max") for edge in ("rise", "fall")}
    given = {name: set() for names in ports.values() for name in names}
    option = re.compile(r" -(min|max|rise|fall|add_delay)\b| -clock \[get_clocks \{([^}]*)\}\]"
                        r"| -reference_pin \[get_pins \{[^}]*\}\]")
    for line in constraints.read_text().splitlines():
        delay = re.fullmatch(r"set_(input|output)_delay -?[0-9.]+(.*) \[get_ports \{([^}]*)\}\]", line)
        if not delay:
            if re.match(r"set_(input|output)_delay\b", line):
                fail(unit, f"port delay not understood in {constraints}: {line}")
            continue
        words = {"min", "max", "rise", "fall"}
        position = 0
        clock = None
        seen = set()
        options = delay.group(2)
        while position < len(options):
            match = option.match(options, position)
            if not match:
                fail(unit, f"port delay not understood in {constraints}: {line}")
            if match.group(2) is not None:
                clock = match.group(2)
            elif match.group(1) in words:
                seen.add(match.group(1))
            position = match.end()
        if clock not in clocks:
            fail(unit, f"port delay on a clock that the SDC does not create in {constraints}: {line}")
        bounds = [bound for bound in ("min", "max") if bound in seen] or ["min", "max"]
        edges = [edge for edge in ("rise", "fall") if edge in seen] or ["rise", "fall"]
        for name in delay.group(3).split():
            if name not in ports[delay.group(1)]:
                fail(unit, f"port delay on a port that is no {delay.group(1)} in {constraints}: {line}")
            given[name].update((bound, edge) for bound in bounds for edge in edges)
    gaps = {kind: sorted(name for name in names if needed - given[name])
            for kind, names in ports.items()}
    return ports, gaps


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--max-skew", type=float, required=True)
    parser.add_argument("--sdc", type=Path, required=True)
    parser.add_argument("work_dir", type=Path)
    parser.add_argument("unit")
    args = parser.parse_args()
    work_dir = args.work_dir
    unit = args.unit
    logs = work_dir / "logs" / "asap7" / unit / "base"
    reports = work_dir / "reports" / "asap7" / unit / "base"
    clocks = sdc_clocks(unit, args.sdc)

    # ROUTER VIOLATIONS
    route_metrics = logs / "5_2_route.json"
    if not route_metrics.is_file():
        fail(unit, f"{route_metrics} is missing")
    try:
        metrics = json.loads(route_metrics.read_text())
    except json.JSONDecodeError as error:
        fail(unit, f"{route_metrics} does not parse: {error}")
    if "detailedroute__route__drc_errors" not in metrics:
        fail(unit, "the route metrics have no violation count")
    violations = int(metrics["detailedroute__route__drc_errors"])

    # SLACK, CELLS, NETS, CLOCKS AND PORTS
    corner_report = reports / "6_corner_slack.rpt"
    if not corner_report.is_file():
        fail(unit, f"{corner_report} is missing")
    slacks = {}
    periods = {}
    checks = {}
    figures = {}
    patterns = {
        "corner": r"corner (\S+) setup (-?[0-9.]+) hold (-?[0-9.]+)",
        "cells": r"cells (\d+) macros (\d+)",
        "die": r"die (\d+)",
        "nets": r"nets (\d+) unrouted (\d+)",
        "clock": r"clock (\S+) period ([0-9.]+)",
        "check": r"check (\S+) (ports|pins) (\d+) lines (\d+)",
    }
    for line in corner_report.read_text().splitlines():
        for name, pattern in patterns.items():
            match = re.fullmatch(pattern, line)
            if match:
                break
        else:
            fail(unit, f"line not understood in {corner_report}: {line}")
        key = match.group(1) if name in ("corner", "clock", "check") else None
        table = {"corner": slacks, "clock": periods, "check": checks}.get(name, figures)
        if (key if key is not None else name) in table:
            fail(unit, f"line given twice in {corner_report}: {line}")
        if name == "corner":
            slacks[key] = (float(match.group(2)), float(match.group(3)))
        elif name == "clock":
            periods[key] = float(match.group(2))
        elif name == "check":
            if PORT_CHECKS.get(key) != match.group(2):
                fail(unit, f"line not understood in {corner_report}: {line}")
            checks[key] = (int(match.group(3)), int(match.group(4)))
        else:
            figures[name] = tuple(int(group) for group in match.groups())
    for name in ("cells", "die", "nets"):
        if name not in figures:
            fail(unit, f"no {name} figure in {corner_report}")
    for corner in CORNERS:
        if corner not in slacks:
            fail(unit, f"no slack at corner {corner}")
    for check in PORT_CHECKS:
        if check not in checks:
            fail(unit, f"no result of the {check} check in {corner_report}")
    cells, macros = figures["cells"]
    nets, unrouted = figures["nets"]

    # CLOCK PERIOD
    # The layout must hold the clocks of the SDC, each at its own period.
    if set(periods) != set(clocks):
        fail(unit, f"the layout has clocks {sorted(periods)}, the SDC {sorted(clocks)}")
    for clock, period in clocks.items():
        if abs(periods[clock] - period) > 0.05:
            fail(unit, f"clock {clock} was timed at {periods[clock]:g} ps, the SDC gives {period:g} ps")

    # PORT DELAYS
    ports, gaps = port_delay_gaps(unit, reports / "6_ports.rpt", reports / "6_constraints.sdc", clocks)

    # CLOCK TREE SKEW
    # The skew report adds the clock uncertainty, which is taken off again.
    skew = clock_skew(unit, reports / "6_finish.rpt")

    slack_text = ", ".join(
        f"{corner} setup {slacks[corner][0]:.1f} ps hold {slacks[corner][1]:.1f} ps"
        for corner in CORNERS)
    clock_text = ", ".join(f"{clock} at {period:g} ps" for clock, period in sorted(periods.items()))
    print(f"layout of {unit}: {cells} cells ({macros} macros), "
          f"die {figures['die'][0]} um2, {nets - unrouted} of {nets} nets routed, "
          f"{violations} router violations, {slack_text}, clock skew {skew:.1f} ps, "
          f"{clock_text}, {len(ports['input'])} inputs and {len(ports['output'])} outputs")

    problems = []
    if violations:
        problems.append("router violations")
    if unrouted:
        problems.append("unrouted nets")
    if skew > args.max_skew:
        problems.append(f"clock skew over {args.max_skew:g} ps")

    # A worst slack of a period or more means that nothing was timed.
    shortest = min(clocks.values())
    for corner in CORNERS:
        for index, kind in enumerate(("setup", "hold")):
            slack = slacks[corner][index]
            if slack < 0:
                problems.append(f"negative {kind} slack at {corner}")
            elif not math.isfinite(slack) or slack >= shortest:
                problems.append(f"no {kind} path timed at {corner}")

    for check, (names, lines) in checks.items():
        if names or lines:
            problems.append(f"{check} check found {names} {PORT_CHECKS[check]} "
                            f"in {lines} lines (6_check_{check}.rpt)")
    for kind, names in gaps.items():
        if names:
            problems.append(f"{len(names)} {kind}s without a min and a max delay, "
                            f"first {names[0]}")
    if problems:
        fail(unit, ", ".join(problems))
    print(f"layout of {unit}: passed")


if __name__ == "__main__":
    main()
