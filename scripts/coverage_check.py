#!/usr/bin/env python3
# Coverage summary and check

import argparse
import os
import re
import sys
from collections import defaultdict

KINDS = ("line", "branch", "cover")


def read_points(path):
    """Yield (fields, count) of each point of a merged coverage data file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for raw in handle:
            match = pattern.match(raw.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                key, _, value = item.partition("\x02")
                if key:
                    fields[key] = value
            yield fields, int(match.group(2))


def line_set(spec, fallback):
    """Expand a line list such as 6-7,11."""
    lines = set()
    for part in (spec or str(fallback)).split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    """Read `file | line regex | kind | reason` rows."""
    rows, errors = [], []
    if not path:
        return rows, errors
    if not os.path.isfile(path):
        return rows, [f"missing exclusion file {path}"]
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = [p.strip() for p in line.split("|")]
            if len(parts) != 4 or not parts[3]:
                errors.append(f"{path}:{number}: want file | regex | kind | "
                              f"reason")
                continue
            if parts[2] not in KINDS + ("all",):
                errors.append(f"{path}:{number}: unknown kind {parts[2]}")
                continue
            rows.append({"file": parts[0], "regex": re.compile(parts[1]),
                         "kind": parts[2], "reason": parts[3],
                         "where": f"{os.path.basename(path)}:{number}",
                         "used": 0})
    return rows, errors


def main():
    parser = argparse.ArgumentParser(description="Check RTL coverage")
    parser.add_argument("--root", required=True)
    parser.add_argument("--dat", required=True,
                        help="merged coverage data")
    parser.add_argument("--info", default="",
                        help="lcov file, checked to exist")
    parser.add_argument("--exclude", default="")
    parser.add_argument("--include", default="rtl/",
                        help="only files below this folder count")
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()

    if not os.path.isfile(args.dat):
        print(f"coverage: no data file {args.dat}")
        return 1
    exclusions, errors = read_exclusions(args.exclude)
    for error in errors:
        print(f"coverage: {error}")
    if errors:
        return 1

    include = os.path.join(os.path.realpath(args.root), args.include)
    sources = {}

    def text_of(path, line):
        if path not in sources:
            with open(path, errors="replace") as handle:
                sources[path] = handle.read().splitlines()
        lines = sources[path]
        return lines[line - 1] if 0 < line <= len(lines) else ""

    def excluded(kind, relative, text):
        for row in exclusions:
            if row["kind"] in (kind, "all") and \
                    re.fullmatch(row["file"], relative) and \
                    row["regex"].search(text):
                row["used"] += 1
                return True
        return False

    # Gather points of rtl/, merged over instances
    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in read_points(args.dat):
        path = os.path.realpath(os.path.join(args.root, fields.get("f", "")))
        if not path.startswith(include):
            continue
        relative = os.path.relpath(path, args.root)
        line = int(fields.get("l", "0"))
        kind = fields.get("t", "")
        if kind == "line":
            for number in line_set(fields.get("S"), line):
                lines[(relative, number, path)] += count
            if fields.get("o", "block") != "block":
                key = (relative, line, fields.get("o"), fields.get("S"), path)
                branches[key] += count
        elif kind != "toggle":
            name = fields.get("o", "") or fields.get("page", "")
            covers[(relative, line, name, path)] += count

    # Drop excluded points
    line_total = line_hit = branch_total = branch_hit = 0
    missed_lines, missed_branches, missed_covers = [], [], []
    for (relative, number, path), count in sorted(lines.items()):
        if excluded("line", relative, text_of(path, number)):
            continue
        line_total += 1
        line_hit += count > 0
        if not count:
            missed_lines.append(f"{relative}:{number}")
    for (relative, number, arm, _, path), count in sorted(
            branches.items(), key=lambda item: item[0][:3]):
        if excluded("branch", relative, text_of(path, number)):
            continue
        branch_total += 1
        branch_hit += count > 0
        if not count:
            missed_branches.append(f"{relative}:{number} {arm}")
    cover_total = 0
    for (relative, number, name, path), count in sorted(covers.items()):
        if excluded("cover", relative, text_of(path, number)):
            continue
        cover_total += 1
        if not count:
            missed_covers.append(f"{relative}:{number} {name}")

    # Report
    for label, items in (("line", missed_lines), ("branch", missed_branches),
                         ("cover point", missed_covers)):
        for item in items[:200]:
            print(f"missed {label}: {item}")
        if len(items) > 200:
            print(f"missed {label}: {len(items) - 200} more")
    for row in exclusions:
        print(f"excluded {row['used']} point(s) by {row['where']}: "
              f"{row['reason']}")
        if not row["used"]:
            print(f"coverage: exclusion {row['where']} matched nothing")
    if args.info and not os.path.isfile(args.info):
        print(f"coverage: no lcov file {args.info}")
        return 1
    if not line_total or not branch_total:
        print("coverage: no line or branch point of rtl/ in the data")
        return 1
    line_pct = 100.0 * line_hit / line_total
    branch_pct = 100.0 * branch_hit / branch_total
    print(f"line coverage:   {line_pct:5.1f}% ({line_hit} of {line_total})")
    print(f"branch coverage: {branch_pct:5.1f}% ({branch_hit} of "
          f"{branch_total})")
    print(f"cover points:    {cover_total - len(missed_covers)} of "
          f"{cover_total} hit")
    failed = line_pct < args.min or branch_pct < args.min or missed_covers
    print(f"coverage: {'FAILED' if failed else 'passed'} against "
          f"{args.min:g}% and every cover point")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
