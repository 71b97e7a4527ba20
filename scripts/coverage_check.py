#!/usr/bin/env python3
# Coverage summary and check

import argparse
import os
import re
import sys
from collections import defaultdict

# Point types of the simulator's data file that the build produces
POINT_TYPES = ("line", "branch", "user", "covergroup")
KINDS = ("line", "branch", "cover", "bin")
KIND_OF_TYPE = {"line": "line", "branch": "branch", "user": "cover",
                "covergroup": "bin"}
# Covergroup bins that are not counted
UNCOUNTED_BINS = ("ignore", "illegal")
LIST_LIMIT = 200


class DataError(Exception):
    pass


def read_points(path):
    """Yield (fields, count) of each point of a merged coverage data file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                raise DataError(f"{path}:{number}: unreadable line")
            fields = {}
            for item in match.group(1).split("\x01"):
                key, _, value = item.partition("\x02")
                if key:
                    fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise DataError(f"{path}:{number}: point without '{key}'")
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
    """Read `file | regex | kind | reason` rows. The regex matches the source
    line of a point, or the name of a covergroup bin for kind bin."""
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


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(label, hit, total):
    return (f"{label:<26} {percent(hit, total):5.1f}% "
            f"({hit} of {total})")


def print_missed(label, items):
    for item in items[:LIST_LIMIT]:
        print(f"missed {label}: {item}")
    if len(items) > LIST_LIMIT:
        print(f"missed {label}: {len(items) - LIST_LIMIT} more")


def main():
    parser = argparse.ArgumentParser(description="Check RTL coverage")
    parser.add_argument("--root", required=True)
    parser.add_argument("--dat", required=True,
                        help="merged coverage data")
    parser.add_argument("--info", default="",
                        help="lcov file, checked to exist")
    parser.add_argument("--exclude", default="")
    parser.add_argument("--include", default="rtl/",
                        help="folder whose lines and branches count")
    parser.add_argument("--plan", action="append", default=[],
                        help="folder of test-plan cover points, repeatable "
                             "(dv/tests/ and dv/tb/ when none is given)")
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()
    plan_dirs = args.plan or ["dv/tests/", "dv/tb/"]

    if not os.path.isfile(args.dat):
        print(f"coverage: FAILED, no data file {args.dat}")
        return 1
    if args.info and not os.path.isfile(args.info):
        print(f"coverage: FAILED, no lcov file {args.info}")
        return 1
    exclusions, errors = read_exclusions(args.exclude)
    for error in errors:
        print(f"coverage: {error}")
    if errors:
        print("coverage: FAILED, exclusion file refused")
        return 1

    root = os.path.realpath(args.root)
    include = os.path.join(root, args.include)
    plans = [os.path.join(root, folder) for folder in plan_dirs]
    sources = {}

    def text_of(path, line):
        if path not in sources:
            if not os.path.isfile(path):
                raise DataError(f"source {path} of the data is missing")
            with open(path, errors="replace") as handle:
                sources[path] = handle.read().splitlines()
        lines = sources[path]
        if not 0 < line <= len(lines):
            raise DataError(f"{path} has no line {line}, the data is stale")
        return lines[line - 1]

    def excluded(kind, relative, text):
        for row in exclusions:
            if kind == "bin" and row["kind"] != "bin":
                continue
            if row["kind"] in (kind, "all") and \
                    re.fullmatch(row["file"], relative) and \
                    row["regex"].search(text):
                row["used"] += 1
                return True
        return False

    # Sort the points by type and folder, merged over instances
    print(f"coverage: reading {args.dat}")
    lines = defaultdict(int)
    branches = defaultdict(int)
    rtl_covers = defaultdict(int)
    plan_covers = defaultdict(int)
    plan_bins = defaultdict(int)
    type_counts = defaultdict(int)
    other_covers = 0
    try:
        for fields, count in read_points(args.dat):
            kind = fields["t"]
            type_counts[kind] += 1
            if kind not in POINT_TYPES:
                raise DataError(f"point of unknown type '{kind}' at "
                                f"{fields['f']}:{fields['l']}")
            path = os.path.realpath(os.path.join(root, fields["f"]))
            relative = os.path.relpath(path, root)
            line = int(fields["l"])
            threshold = int(fields.get("s") or 1)
            if kind == "covergroup":
                if "h" not in fields:
                    raise DataError(f"covergroup bin without a name at "
                                    f"{fields['f']}:{fields['l']}")
                if fields.get("bin_type") in UNCOUNTED_BINS:
                    continue
                if any(path.startswith(plan) for plan in plans):
                    plan_bins[(relative, line, fields["h"], path)] += count
                else:
                    other_covers += 1
                continue
            if kind == "user":
                key = (relative, line, fields.get("o", ""), path, threshold)
                if path.startswith(include):
                    rtl_covers[key] += count
                elif any(path.startswith(plan) for plan in plans):
                    plan_covers[key] += count
                else:
                    other_covers += 1
                continue
            if not path.startswith(include):
                continue
            if kind == "line":
                for number in line_set(fields.get("S"), line):
                    lines[(relative, number, path)] += count
            else:
                key = (relative, line, fields.get("n", "0"),
                       fields.get("o", ""), path, threshold)
                branches[key] += count
    except (DataError, OSError, ValueError) as error:
        print(f"coverage: {error}")
        print("coverage: FAILED, the data could not be read")
        return 1
    print("coverage: points by type: " + ", ".join(
        f"{kind} {type_counts[kind]}" for kind in sorted(type_counts)))
    if other_covers:
        print(f"coverage: {other_covers} cover point(s) outside "
              f"{args.include} and the test plan are not counted")

    # Drop excluded points and count the rest
    try:
        line_hit = line_total = 0
        missed_lines = []
        per_file = defaultdict(lambda: [0, 0, 0, 0])
        for (relative, number, path), count in sorted(lines.items()):
            if excluded("line", relative, text_of(path, number)):
                continue
            line_total += 1
            line_hit += count > 0
            per_file[relative][0] += count > 0
            per_file[relative][1] += 1
            if not count:
                missed_lines.append(f"{relative}:{number}")

        branch_hit = branch_total = 0
        missed_branches = []
        for key, count in sorted(branches.items(),
                                 key=lambda item: item[0][:4]):
            relative, number, column, arm, path, threshold = key
            if excluded("branch", relative, text_of(path, number)):
                continue
            branch_total += 1
            branch_hit += count >= threshold
            per_file[relative][2] += count >= threshold
            per_file[relative][3] += 1
            if count < threshold:
                missed_branches.append(f"{relative}:{number}:{column} {arm}")

        cover_figures = {}
        for label, covers in (("rtl", rtl_covers), ("plan", plan_covers)):
            hit, missed, listed = 0, [], []
            for key, count in sorted(covers.items()):
                relative, number, name, path, threshold = key
                if excluded("cover", relative, text_of(path, number)):
                    continue
                hit += count >= threshold
                listed.append(f"{relative}:{number} {name} {count}")
                if count < threshold:
                    missed.append(f"{relative}:{number} {name}")
            cover_figures[label] = (hit, len(listed), missed, listed)

        # Covergroup bins, excluded by their name
        bin_hit, bin_missed, bin_listed = 0, [], []
        for key, count in sorted(plan_bins.items(), key=lambda item: item[0][2]):
            relative, number, name, path = key
            text_of(path, number)
            if excluded("bin", relative, name):
                bin_listed.append(f"{name} {count} excluded")
                continue
            bin_hit += count > 0
            bin_listed.append(f"{name} {count}")
            if not count:
                bin_missed.append(f"{relative}:{number} {name}")
        bin_total = len(bin_listed) - sum(item.endswith(" excluded")
                                          for item in bin_listed)
    except (DataError, OSError) as error:
        print(f"coverage: {error}")
        print("coverage: FAILED, a source line could not be read")
        return 1

    # Report
    print(f"coverage: {'file':<28} {'lines':>15} {'branches':>15}")
    for relative in sorted(per_file):
        lh, lt, bh, bt = per_file[relative]
        branch_text = f"{bh}/{bt}" if bt else "-"
        print(f"coverage: {relative:<28} {f'{lh}/{lt}':>15} "
              f"{branch_text:>15}")
    for label, key in (("rtl cover point", "rtl"),
                       ("test-plan cover point", "plan")):
        for item in cover_figures[key][3]:
            print(f"{label}: {item}")
    for item in bin_listed:
        print(f"covergroup bin: {item}")
    print_missed("line", missed_lines)
    print_missed("branch", missed_branches)
    print_missed("rtl cover point", cover_figures["rtl"][2])
    print_missed("test-plan cover point", cover_figures["plan"][2])
    print_missed("covergroup bin", bin_missed)
    for row in exclusions:
        print(f"excluded {row['used']} point(s) by {row['where']}: "
              f"{row['reason']}")
        if not row["used"]:
            print(f"coverage: exclusion {row['where']} matched nothing")

    failures = []
    if not line_total or not branch_total:
        failures.append(f"no line or branch point of {args.include} in the "
                        f"data")
    if not bin_total:
        failures.append("no covergroup bin of the test plan in the data")
    rtl_hit, rtl_total, rtl_missed, _ = cover_figures["rtl"]
    plan_hit, plan_total, plan_missed, _ = cover_figures["plan"]
    print(figure(f"lines of {args.include}:", line_hit, line_total))
    print(figure(f"branches of {args.include}:", branch_hit, branch_total))
    print(figure(f"cover points of {args.include}:", rtl_hit, rtl_total))
    if plan_total:
        print(figure("test-plan cover points:", plan_hit, plan_total))
    print(figure("covergroup bins:", bin_hit, bin_total))
    if line_total and percent(line_hit, line_total) < args.min:
        failures.append(f"lines below {args.min:g}%")
    if branch_total and percent(branch_hit, branch_total) < args.min:
        failures.append(f"branches below {args.min:g}%")
    if rtl_missed:
        failures.append(f"{len(rtl_missed)} cover point(s) of "
                        f"{args.include} missed")
    if plan_missed:
        failures.append(f"{len(plan_missed)} test-plan cover point(s) "
                        f"missed")
    if bin_missed:
        failures.append(f"{len(bin_missed)} covergroup bin(s) missed")
    for failure in failures:
        print(f"coverage: {failure}")
    print(f"coverage: {'FAILED' if failures else 'passed'} against "
          f"{args.min:g}% of lines and branches, every cover point and "
          f"every covergroup bin")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
