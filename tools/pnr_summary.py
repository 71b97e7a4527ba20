#!/usr/bin/env python3
# Summary of one layout run

import argparse
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
SLACK_LINE = re.compile(r"^\S+ \(\S+\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
GROUP_LINE = re.compile(r"^(max|min)_delay/(setup|hold) group \S+$")
SDC_DELAY = re.compile(
    r"^set_(input|output)_delay\s+(-?[\d.]+)\s.*-(min|max)\b.*\[get_ports \{(\S+)\}\]\s*$")
PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(.+);")


class Missing(Exception):
    pass


def read_json(path, key):
    try:
        with open(path) as handle:
            data = json.load(handle)
    except (OSError, ValueError) as error:
        raise Missing(f"{os.path.basename(path)} unreadable: {error}")
    if key not in data:
        raise Missing(f"{key} missing from {os.path.basename(path)}")
    value = data[key]
    if not isinstance(value, (int, float)):
        raise Missing(f"{key} in {os.path.basename(path)} is not a number: {value!r}")
    return value


def read_corners(path):
    """Worst slack of each corner and check, over all path groups."""
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise Missing(f"per-corner report unreadable: {error}")
    if not lines or lines[-1] != "end":
        raise Missing(f"{os.path.basename(path)} is cut short")
    slacks = {}
    groups = {}
    routed = None
    section = None
    for line in lines:
        if line.startswith("section "):
            section = tuple(line.split()[1:3])
            slacks[section] = []
            groups[section] = 0
        elif line.startswith("routed "):
            routed = line.split()[1] == "1"
        elif section and GROUP_LINE.match(line):
            groups[section] += 1
        else:
            match = SLACK_LINE.match(line.strip())
            if match and section:
                slacks[section].append(float(match.group(3)))
    worst = {}
    for corner in CORNERS:
        for check in ("max", "min"):
            values = slacks.get((corner, check))
            if not values:
                raise Missing(f"no {check} slack for corner {corner} in {os.path.basename(path)}")
            if len(values) != groups[(corner, check)]:
                raise Missing(f"{groups[(corner, check)]} path groups but {len(values)} "
                              f"readable slacks for {check} at {corner}")
            worst[(corner, check)] = min(values)
    if routed is None:
        raise Missing(f"{os.path.basename(path)} has no routing line")
    return worst, routed


def read_constraint_gaps(path):
    try:
        with open(path) as handle:
            lines = [line.strip() for line in handle]
    except OSError as error:
        raise Missing(f"constraint check unreadable: {error}")
    if not lines or lines[-1] != "end":
        raise Missing(f"{os.path.basename(path)} is cut short")
    return [line for line in lines[:-1] if line and not line.startswith("[WARNING STA-1122]")]


def netlist_ports(path):
    """Bits of every port of the routed netlist's top module."""
    ports = {"input": set(), "output": set()}
    try:
        with open(path) as handle:
            header = True
            for line in handle:
                if header:
                    header = not line.rstrip().endswith(");")
                    continue
                if re.match(r"^\s*(assign|wire|reg)\b", line):
                    break
                match = PORT_DECL.match(line)
                if not match or match.group(1) == "inout":
                    continue
                high, low = match.group(2), match.group(3)
                for name in match.group(4).split(","):
                    name = name.strip()
                    if high is None:
                        ports[match.group(1)].add(name)
                    else:
                        step = 1 if int(high) >= int(low) else -1
                        for bit in range(int(low), int(high) + step, step):
                            ports[match.group(1)].add(f"{name}[{bit}]")
    except OSError as error:
        raise Missing(f"routed netlist unreadable: {error}")
    if not ports["input"] or not ports["output"]:
        raise Missing("no ports found in the routed netlist")
    return ports


def sdc_port_delays(path):
    delays = {}
    try:
        with open(path) as handle:
            for line in handle:
                match = SDC_DELAY.match(line.strip())
                if match:
                    delays.setdefault((match.group(1), match.group(4)), set()).add(match.group(3))
    except OSError as error:
        raise Missing(f"final constraints unreadable: {error}")
    return delays


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work")
    parser.add_argument("top")
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--seconds", type=int)
    args = parser.parse_args()
    top = args.top
    logs = os.path.join(args.work, "logs", "asap7", top, "base")
    results = os.path.join(args.work, "results", "asap7", top, "base")
    reports = os.path.join(args.work, "reports", "asap7", top, "base")
    failures = []

    def fail(text):
        failures.append(text)
        print(f"pnr: {top}: FAILED, {text}")

    # Read the size of the layout
    final = os.path.join(logs, "6_report.json")
    try:
        cells = read_json(final, "finish__design__instance__count__stdcell")
        macros = read_json(final, "finish__design__instance__count__macros")
        area = read_json(final, "finish__design__instance__area")
        utilization = read_json(final, "finish__design__instance__utilization") * 100
        print(f"pnr: {top}: {cells + macros} cells ({macros} macros, fill left out), "
              f"area {area:.1f} um2, utilization {utilization:.1f}%")
    except Missing as error:
        fail(str(error))
        cells = macros = area = utilization = None

    # Read the router's figures
    route = os.path.join(logs, "5_2_route.json")
    drc = None
    for key, label in (("detailedroute__route__drc_errors", "router DRC violations"),
                       ("detailedroute__antenna__violating__nets", "antenna violations")):
        try:
            value = read_json(route, key)
        except Missing as error:
            fail(str(error))
            continue
        if key.endswith("drc_errors"):
            drc = value
        print(f"pnr: {top}: {label} {value}")
        if value != 0:
            fail(f"{value} {label}")

    # Read the electrical limits after routing
    before = len(failures)
    for key, label in (("finish__timing__drv__max_slew", "slew limit violations"),
                       ("finish__timing__drv__max_cap", "capacitance limit violations"),
                       ("finish__timing__drv__max_fanout", "fan-out limit violations")):
        try:
            value = read_json(final, key)
        except Missing as error:
            fail(str(error))
            continue
        if value != 0:
            fail(f"{value} {label}")
    if len(failures) == before:
        print(f"pnr: {top}: no slew, capacitance or fan-out limit violated")

    # Read the slack of each corner
    worst = {}
    try:
        worst, routed = read_corners(os.path.join(reports, "6_corners.rpt"))
        print(f"pnr: {top}: every net routed" if routed else f"pnr: {top}: nets left unrouted")
        if not routed:
            fail("nets left unrouted")
        for corner in CORNERS:
            for check, label in (("max", "setup"), ("min", "hold")):
                value = worst[(corner, check)]
                print(f"pnr: {top}: {corner} worst {label} slack {value:.2f} ps")
                if value < 0:
                    fail(f"negative {label} slack at {corner}")
    except Missing as error:
        fail(str(error))

    # Compare with the flow's own worst slack over all corners
    if worst:
        for check, key in (("max", "finish__timing__setup__ws"), ("min", "finish__timing__hold__ws")):
            try:
                flow_value = read_json(final, key)
            except Missing as error:
                fail(str(error))
                continue
            ours = min(worst[(corner, check)] for corner in CORNERS)
            if abs(ours - flow_value) > 0.01:
                fail(f"{key} is {flow_value} but the corner reports give {ours}")

    # Check that every port has a minimum and a maximum delay
    try:
        gaps = read_constraint_gaps(os.path.join(reports, "6_constraints.rpt"))
        for line in gaps:
            fail(f"constraint check: {line}")
        ports = netlist_ports(os.path.join(results, "6_final.v"))
        delays = sdc_port_delays(os.path.join(results, "6_final.sdc"))
        missing = [f"{kind} {name}"
                   for kind in ("input", "output")
                   for name in sorted(ports[kind])
                   if name != args.clock and delays.get((kind, name)) != {"min", "max"}]
        for port in missing[:10]:
            fail(f"{port} lacks a minimum or maximum delay")
        if missing:
            fail(f"{len(missing)} ports lack a minimum or maximum delay")
        else:
            inputs = len(ports["input"] - {args.clock})
            print(f"pnr: {top}: min and max delay on all {inputs} input and "
                  f"{len(ports['output'])} output bits")
    except Missing as error:
        fail(str(error))

    # Check that the layout reached GDS
    if not glob.glob(os.path.join(results, "6_final.gds")):
        fail("no final GDS")

    if args.seconds is not None:
        print(f"pnr: {top}: layout run time {args.seconds // 60} min {args.seconds % 60} s")
    if not failures and worst:
        print(f"pnr: {top}: row | {cells + macros} | {area:.0f} | {utilization:.1f}% | "
              + " | ".join(f"{worst[(corner, check)]:.1f}"
                           for corner in CORNERS for check in ("max", "min"))
              + f" | {drc}")
    print(f"pnr: {top} {'PASSED' if not failures else 'FAILED'}")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
