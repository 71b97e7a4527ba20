#!/usr/bin/env python3
# Summary of one layout run

import glob
import json
import os
import sys

# Metrics of the final stage and of detailed routing, with the limit each
# must meet. The flow takes the worst slack over every corner it times.
CHECKS = [
    ("6_report.json", "finish__timing__setup__ws", "setup slack (ps)", 0.0),
    ("6_report.json", "finish__timing__hold__ws", "hold slack (ps)", 0.0),
    ("5_2_route.json", "detailedroute__route__drc_errors", "router DRC errors", None),
    ("5_2_route.json", "detailedroute__antenna__violating__nets", "antenna nets", None),
]


def main():
    work, top = sys.argv[1], sys.argv[2]
    logs = glob.glob(os.path.join(work, "logs", "asap7", top, "*"))
    if len(logs) != 1:
        print(f"pnr: {top} FAILED, no single log folder under {work}/logs")
        return 1
    status = 0
    for name, key, label, least in CHECKS:
        path = os.path.join(logs[0], name)
        try:
            with open(path) as handle:
                value = json.load(handle)[key]
        except (OSError, KeyError, ValueError) as error:
            print(f"pnr: {top} FAILED, {key} unreadable in {name}: {error}")
            status = 1
            continue
        good = value >= least if least is not None else value == 0
        print(f"pnr: {top}: {label} {value} {'ok' if good else 'FAILED'}")
        if not good:
            status = 1
    gds = glob.glob(os.path.join(work, "results", "asap7", top, "*", "6_final.gds"))
    if not gds:
        print(f"pnr: {top} FAILED, no final GDS")
        status = 1
    print(f"pnr: {top} {'passed' if status == 0 else 'FAILED'}")
    return status


if __name__ == "__main__":
    sys.exit(main())
