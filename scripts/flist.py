#!/usr/bin/env python3
# File list check

import argparse
import os
import sys


def expand(path, seen=None):
    """Return (sources, include folders) of a file list, following -f."""
    seen = seen if seen is not None else set()
    sources, incdirs = [], []
    if path in seen:
        return sources, incdirs
    seen.add(path)
    with open(path) as handle:
        for raw in handle:
            line = raw.split("//")[0].split("#")[0].strip()
            if not line:
                continue
            line = os.path.expandvars(line)
            if line.startswith("+incdir+"):
                incdirs.extend(d for d in line[len("+incdir+"):].split("+") if d)
            elif line.startswith(("-f ", "-F ")):
                inner = line[3:].strip()
                if line.startswith("-F "):
                    inner = os.path.join(os.path.dirname(path), inner)
                more_src, more_inc = expand(inner, seen)
                sources += more_src
                incdirs += more_inc
            elif line.startswith(("+", "-")):
                continue
            else:
                sources.append(line)
    return sources, incdirs


def main():
    parser = argparse.ArgumentParser(description="Check or print a file list")
    parser.add_argument("flist")
    parser.add_argument("--check", action="store_true",
                        help="fail if a listed file or folder is missing")
    args = parser.parse_args()

    # Read the list
    if not os.path.isfile(args.flist):
        print(f"missing file list: {args.flist}")
        return 1
    if "IMF_ROOT" not in os.environ:
        print("IMF_ROOT is not set")
        return 1
    sources, incdirs = expand(args.flist)

    # Report missing inputs
    missing = [s for s in sources if not os.path.isfile(s)]
    missing += [d for d in incdirs if not os.path.isdir(d)]
    if not args.check:
        print("\n".join(sources))
    for item in missing:
        print(f"missing input of {os.path.basename(args.flist)}: {item}")
    if missing:
        print(f"{len(missing)} input(s) of {args.flist} missing")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
